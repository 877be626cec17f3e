// =============================================================================
// slec_ingress_rx.v
// One input stream: frame assembly, validation, banks
// =============================================================================

`include "slec_defs.vh"

module slec_ingress_rx #(
    parameter NUM_CHANNELS = 512,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter HAS_RAW      = 1
) (
    input wire clk,
    input wire rst_n,

    input wire            init_valid,
    input wire [CH_W-1:0] init_index,

    input  wire [ `SLEC_AXIS_W-1:0] s_axis_tdata,
    input  wire [`SLEC_TUSER_W-1:0] s_axis_tuser,
    input  wire                     s_axis_tlast,
    input  wire                     s_axis_tvalid,
    output wire                     s_axis_tready,
    input  wire                     accept_en,

    input wire                    seq_tick,
    input wire                    seq_rx_start,
    input wire [`SLEC_BANK_W-1:0] seq_rx_bank,

    input  wire                   rxcfg_valid,
    input  wire [       CH_W-1:0] rxcfg_channel,
    input  wire                   rxcfg_enable,
    input  wire [`SLEC_LAW_W-1:0] rxcfg_law,
    input  wire                   rxcfg_hpf,
    input  wire                   rxcfg_new_call,
    output wire                   drained,

    input  wire                     rd_valid,
    input  wire [ `SLEC_BANK_W-1:0] rd_bank,
    input  wire [         CH_W-1:0] rd_channel,
    output wire [`SLEC_FRAME_W-1:0] rd_z,
    output wire [`SLEC_FRAME_W-1:0] rd_raw,
    output wire [`SLEC_LEVEL_W-1:0] rd_level,
    output wire                     rd_enable,
    output wire                     rd_present,
    output wire                     rd_late,

    output wire                     ev_valid,
    input  wire                     ev_ready,
    output wire [`SLEC_TUSER_W-1:0] ev_channel,
    output wire [   `SLEC_EV_W-1:0] ev_code
);

  // -------------------------------------------------------------------------
  // Widths and word layout
  // -------------------------------------------------------------------------
  localparam AXIS_W = `SLEC_AXIS_W;
  localparam TUSER_W = `SLEC_TUSER_W;
  localparam FRAME_W = `SLEC_FRAME_W;
  localparam SAMPLE_W = `SLEC_SAMPLE_W;
  localparam LEVEL_W = `SLEC_LEVEL_W;
  localparam BANK_W = `SLEC_BANK_W;
  localparam LAW_W = `SLEC_LAW_W;
  localparam NUM_BANKS = `SLEC_NUM_BANKS;
  localparam ACCUMULATOR_W = 26;
  localparam STATE_W = SAMPLE_W + ACCUMULATOR_W;
  localparam ZERO_DEPTH = 8;
  localparam ZERO_PTR_W = 3;
  localparam RAW_W = HAS_RAW ? FRAME_W : 0;

  localparam WORD_Z = 0;
  localparam WORD_LEVEL = WORD_Z + FRAME_W;
  localparam WORD_PRESENT = WORD_LEVEL + LEVEL_W;
  localparam WORD_LATE = WORD_PRESENT + 1;
  localparam WORD_ENABLE = WORD_LATE + 1;
  localparam WORD_LAW = WORD_ENABLE + 1;
  localparam WORD_HPF = WORD_LAW + LAW_W;
  localparam WORD_RAW = WORD_HPF + 1;
  localparam WORD_W = WORD_RAW + RAW_W;

  localparam [2:0] LINEAR_BEATS = 3'd4;
  localparam [2:0] G711_BEATS = 3'd2;
  localparam [2:0] LONG_BEATS = 3'd5;

  // -------------------------------------------------------------------------
  // Engine states
  // -------------------------------------------------------------------------
  localparam [2:0] ENGINE_IDLE = 3'd0;
  localparam [2:0] ENGINE_READ = 3'd1;
  localparam [2:0] ENGINE_CHECK = 3'd2;
  localparam [2:0] ENGINE_START = 3'd3;
  localparam [2:0] ENGINE_FILTER = 3'd4;
  localparam [2:0] ENGINE_WRITE = 3'd5;
  localparam [2:0] ENGINE_DROP = 3'd6;

  localparam [1:0] JOB_FRAME = 2'd0;
  localparam [1:0] JOB_RANGE = 2'd1;
  localparam [1:0] JOB_LATE = 2'd2;

  genvar b;
  genvar g;

  // -------------------------------------------------------------------------
  // Banks owned by this stream
  // -------------------------------------------------------------------------
  reg [BANK_W-1:0] fill_bank_reg;
  reg [BANK_W-1:0] closing_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_bank_reg    <= {BANK_W{1'b0}};
      closing_bank_reg <= {BANK_W{1'b0}};
    end else begin
      if (seq_tick) begin
        closing_bank_reg <= fill_bank_reg;
      end
      if (seq_rx_start) begin
        fill_bank_reg <= seq_rx_bank;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Frame assembly
  // -------------------------------------------------------------------------
  reg assembly_in_frame_reg;
  reg assembly_complete_reg;
  reg assembly_long_reg;
  reg [2:0] assembly_count_reg;
  reg [TUSER_W-1:0] assembly_tuser_reg;
  reg [BANK_W-1:0] assembly_bank_reg;
  reg assembly_zero_reg;
  reg [FRAME_W-1:0] assembly_beats_reg;

  reg hold_valid_reg;
  reg hold_bad_reg;
  reg [2:0] hold_count_reg;
  reg [TUSER_W-1:0] hold_tuser_reg;
  reg [BANK_W-1:0] hold_bank_reg;
  reg hold_zero_reg;
  reg [FRAME_W-1:0] hold_beats_reg;

  wire beat = s_axis_tvalid && s_axis_tready;
  wire tuser_change = assembly_in_frame_reg && (s_axis_tuser != assembly_tuser_reg);
  wire continues = assembly_in_frame_reg && !tuser_change;
  wire [2:0]         next_count = continues ? ((assembly_count_reg == LONG_BEATS) ? LONG_BEATS :
                                                 assembly_count_reg + 3'd1) : 3'd1;
  wire next_long = continues && (assembly_long_reg || (next_count == LONG_BEATS));
  wire [1:0] beat_slot = continues ? assembly_count_reg[1:0] : 2'd0;
  wire beat_stored = !continues || (assembly_count_reg < LINEAR_BEATS);

  wire close_by_tlast = beat && s_axis_tlast && continues;
  wire close_by_change = beat && tuser_change;
  wire single_beat_frame = beat && !continues && s_axis_tlast;
  wire move_complete = assembly_complete_reg && !hold_valid_reg;

  wire engine_take;
  wire zero_req;
  wire [CH_W-1:0] zero_channel;
  wire zero_hit_hold;
  wire zero_hit_assembly;

  assign s_axis_tready = accept_en && !hold_valid_reg && !assembly_complete_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      assembly_in_frame_reg <= 1'b0;
      assembly_complete_reg <= 1'b0;
      assembly_long_reg     <= 1'b0;
      assembly_count_reg    <= 3'd0;
      assembly_zero_reg     <= 1'b0;
    end else if (beat) begin
      assembly_in_frame_reg <= !s_axis_tlast;
      assembly_complete_reg <= single_beat_frame && tuser_change;
      assembly_long_reg     <= next_long;
      assembly_count_reg    <= next_count;
      assembly_zero_reg     <= 1'b0;
    end else if (move_complete) begin
      assembly_complete_reg <= 1'b0;
      assembly_zero_reg     <= 1'b0;
    end else if (zero_hit_assembly) begin
      assembly_zero_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (beat) begin
      assembly_tuser_reg <= s_axis_tuser;
      assembly_bank_reg  <= fill_bank_reg;
      if (beat_stored) begin
        assembly_beats_reg[beat_slot*AXIS_W+:AXIS_W] <= s_axis_tdata;
      end
    end
  end

  // Hold register in front of the engine
  wire hold_load_frame = close_by_tlast || close_by_change || move_complete;
  wire hold_load_beat = single_beat_frame && !tuser_change;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      hold_zero_reg  <= 1'b0;
    end else if (hold_load_frame || hold_load_beat) begin
      hold_valid_reg <= 1'b1;
      hold_zero_reg  <= move_complete && (assembly_zero_reg || zero_hit_assembly);
    end else if (engine_take) begin
      hold_valid_reg <= 1'b0;
      hold_zero_reg  <= 1'b0;
    end else if (zero_hit_hold) begin
      hold_zero_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (close_by_tlast) begin
      hold_bad_reg   <= next_long;
      hold_count_reg <= next_count;
      hold_tuser_reg <= assembly_tuser_reg;
      hold_bank_reg  <= fill_bank_reg;
      hold_beats_reg <= assembly_beats_reg;
      if (beat_stored) begin
        hold_beats_reg[beat_slot*AXIS_W+:AXIS_W] <= s_axis_tdata;
      end
    end else if (close_by_change || move_complete) begin
      hold_bad_reg   <= close_by_change || assembly_long_reg;
      hold_count_reg <= assembly_count_reg;
      hold_tuser_reg <= assembly_tuser_reg;
      hold_bank_reg  <= close_by_change ? fill_bank_reg : assembly_bank_reg;
      hold_beats_reg <= assembly_beats_reg;
    end else if (hold_load_beat) begin
      hold_bad_reg   <= 1'b0;
      hold_count_reg <= 3'd1;
      hold_tuser_reg <= s_axis_tuser;
      hold_bank_reg  <= fill_bank_reg;
      hold_beats_reg <= {{(FRAME_W - AXIS_W) {1'b0}}, s_axis_tdata};
    end
  end

  // -------------------------------------------------------------------------
  // Late frame at the tick
  // -------------------------------------------------------------------------
  reg               late_check_reg;
  reg               late_valid_reg;
  reg  [  CH_W-1:0] late_channel_reg;
  reg  [BANK_W-1:0] late_bank_reg;

  wire              assembly_in_range = ((assembly_tuser_reg >> CH_W) == 0);
  wire              late_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      late_check_reg <= 1'b0;
      late_valid_reg <= 1'b0;
    end else begin
      late_check_reg <= seq_tick;
      if (late_check_reg && assembly_in_frame_reg && assembly_in_range) begin
        late_valid_reg <= 1'b1;
      end else if (late_take) begin
        late_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (late_check_reg) begin
      late_channel_reg <= assembly_tuser_reg[CH_W-1:0];
      late_bank_reg    <= closing_bank_reg;
    end
  end

  // -------------------------------------------------------------------------
  // Validation and filter engine
  // -------------------------------------------------------------------------
  reg  [           2:0] state_reg;
  reg  [           1:0] job_kind_reg;
  reg                   job_bad_reg;
  reg  [           2:0] job_count_reg;
  reg  [   TUSER_W-1:0] job_tuser_reg;
  reg  [    BANK_W-1:0] job_bank_reg;
  reg                   job_zero_reg;
  reg                   job_state_done_reg;
  reg  [   FRAME_W-1:0] job_beats_reg;
  reg  [    WORD_W-1:0] word_reg;
  reg  [   STATE_W-1:0] filter_state_reg;
  reg  [   FRAME_W-1:0] expanded_reg;
  // verilator lint_off UNUSEDSIGNAL
  // The receive-in instance has no raw lanes.
  reg  [   FRAME_W-1:0] raw_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg                   drop_event_reg;
  reg  [`SLEC_EV_W-1:0] drop_code_reg;

  reg                   ev_valid_reg;
  reg  [   TUSER_W-1:0] ev_channel_reg;
  reg  [`SLEC_EV_W-1:0] ev_code_reg;

  wire                  hold_in_range = ((hold_tuser_reg >> CH_W) == 0);
  wire                  engine_idle = (state_reg == ENGINE_IDLE);
  wire                  event_free = !ev_valid_reg;

  assign engine_take = engine_idle && hold_valid_reg && (hold_in_range || event_free);
  assign late_take   = engine_idle && !hold_valid_reg && !assembly_complete_reg && late_valid_reg;

  wire [   CH_W-1:0] job_channel = job_tuser_reg[CH_W-1:0];
  wire               range_take = engine_take && !hold_in_range;
  wire               read_take = (engine_take && hold_in_range) || late_take;
  wire [   CH_W-1:0] read_channel = late_take ? late_channel_reg : hold_tuser_reg[CH_W-1:0];
  wire [ BANK_W-1:0] read_bank = late_take ? late_bank_reg : hold_bank_reg;

  // Word fields
  wire               word_enable = word_reg[WORD_ENABLE];
  wire               word_present = word_reg[WORD_PRESENT];
  wire [  LAW_W-1:0] word_law = word_reg[WORD_LAW+:LAW_W];
  wire               word_linear = (word_law == `SLEC_LAW_LINEAR);
  wire [        2:0] law_beats = word_linear ? LINEAR_BEATS : G711_BEATS;
  wire               job_malformed = job_bad_reg || (job_count_reg != law_beats);

  // Expansion
  wire [FRAME_W-1:0] g711_samples;
  wire [FRAME_W-1:0] g711_raw;
  generate
    for (g = 0; g < `SLEC_FRAME_SAMPLES; g = g + 1) begin : g_expand
      slec_ingress_g711 u_g711 (
          .code  (job_beats_reg[g*8+:8]),
          .ulaw  (word_law == `SLEC_LAW_ULAW),
          .sample(g711_samples[g*SAMPLE_W+:SAMPLE_W])
      );
      assign g711_raw[g*SAMPLE_W+:SAMPLE_W] = {8'd0, job_beats_reg[g*8+:8]};
    end
  endgenerate

  // Filter
  wire                     hpf_done;
  wire [      FRAME_W-1:0] hpf_filtered;
  wire [      LEVEL_W-1:0] hpf_level;
  wire [     SAMPLE_W-1:0] hpf_next_u;
  wire [ACCUMULATOR_W-1:0] hpf_next_s;

  slec_ingress_hpf u_hpf (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (state_reg == ENGINE_START),
      .hpf_en  (word_reg[WORD_HPF]),
      .samples (expanded_reg),
      .state_u (filter_state_reg[ACCUMULATOR_W+:SAMPLE_W]),
      .state_s (filter_state_reg[ACCUMULATOR_W-1:0]),
      .done    (hpf_done),
      .filtered(hpf_filtered),
      .level   (hpf_level),
      .next_u  (hpf_next_u),
      .next_s  (hpf_next_s)
  );

  wire               zero_hit_job = zero_req && !engine_idle && (job_kind_reg == JOB_FRAME) &&
                                      !job_state_done_reg && (job_channel == zero_channel);
  // A zero that arrives in the last cycle of a dropped job is written now
  wire drop_zero = job_zero_reg || zero_hit_job;
  wire               state_write = (((state_reg == ENGINE_WRITE) && !job_state_done_reg) ||
                                      ((state_reg == ENGINE_DROP) && drop_zero &&
                                       !job_state_done_reg));
  wire               word_write = (state_reg == ENGINE_WRITE) ||
                                    ((state_reg == ENGINE_CHECK) && (job_kind_reg == JOB_LATE) &&
                                     word_enable && !word_present);
  wire drop_event_push = (state_reg == ENGINE_DROP) && drop_event_reg && event_free;
  wire               drop_finished = (state_reg == ENGINE_DROP) &&
                                       (!drop_event_reg || event_free) &&
                                       (!drop_zero || job_state_done_reg || state_write);
  wire write_finished = (state_reg == ENGINE_WRITE) && (job_state_done_reg || state_write);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ENGINE_IDLE;
    end else begin
      case (state_reg)
        ENGINE_IDLE: begin
          if (read_take) begin
            state_reg <= ENGINE_READ;
          end
        end
        ENGINE_READ: state_reg <= ENGINE_CHECK;
        ENGINE_CHECK: begin
          if (job_kind_reg == JOB_LATE) begin
            state_reg <= ENGINE_IDLE;
          end else if (!word_enable || job_malformed || word_present) begin
            state_reg <= ENGINE_DROP;
          end else begin
            state_reg <= ENGINE_START;
          end
        end
        ENGINE_START: state_reg <= ENGINE_FILTER;
        ENGINE_FILTER: begin
          if (hpf_done) begin
            state_reg <= ENGINE_WRITE;
          end
        end
        ENGINE_WRITE: begin
          if (write_finished) begin
            state_reg <= ENGINE_IDLE;
          end
        end
        ENGINE_DROP: begin
          if (drop_finished) begin
            state_reg <= ENGINE_IDLE;
          end
        end
        default: state_reg <= ENGINE_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      job_kind_reg       <= JOB_FRAME;
      job_zero_reg       <= 1'b0;
      job_state_done_reg <= 1'b0;
      drop_event_reg     <= 1'b0;
    end else begin
      if (engine_take) begin
        job_kind_reg       <= hold_in_range ? JOB_FRAME : JOB_RANGE;
        job_zero_reg       <= hold_zero_reg || zero_hit_hold;
        job_state_done_reg <= 1'b0;
      end else if (late_take) begin
        job_kind_reg       <= JOB_LATE;
        job_zero_reg       <= 1'b0;
        job_state_done_reg <= 1'b0;
      end else begin
        if (zero_hit_job) begin
          job_zero_reg <= 1'b1;
        end
        if (state_write) begin
          job_state_done_reg <= 1'b1;
        end
      end
      if (state_reg == ENGINE_CHECK) begin
        drop_event_reg <= word_enable && (job_kind_reg == JOB_FRAME);
      end else if (drop_event_push) begin
        drop_event_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (engine_take) begin
      job_bad_reg   <= hold_bad_reg;
      job_count_reg <= hold_count_reg;
      job_tuser_reg <= hold_tuser_reg;
      job_bank_reg  <= hold_bank_reg;
      job_beats_reg <= hold_beats_reg;
    end else if (late_take) begin
      job_bad_reg   <= 1'b0;
      job_count_reg <= 3'd0;
      job_tuser_reg <= {{(TUSER_W - CH_W) {1'b0}}, late_channel_reg};
      job_bank_reg  <= late_bank_reg;
    end
    if (state_reg == ENGINE_CHECK) begin
      expanded_reg  <= word_linear ? job_beats_reg : g711_samples;
      raw_reg       <= word_linear ? job_beats_reg : g711_raw;
      drop_code_reg <= job_malformed ? `SLEC_EV_MALFORMED : `SLEC_EV_OVERFLOW;
    end
  end

  // -------------------------------------------------------------------------
  // Event register
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      ev_valid_reg <= 1'b0;
    end else if (range_take || drop_event_push) begin
      ev_valid_reg <= 1'b1;
    end else if (ev_ready) begin
      ev_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (range_take) begin
      ev_channel_reg <= hold_tuser_reg;
      ev_code_reg    <= `SLEC_EV_RANGE;
    end else if (drop_event_push) begin
      ev_channel_reg <= job_tuser_reg;
      ev_code_reg    <= drop_code_reg;
    end
  end

  assign ev_valid   = ev_valid_reg;
  assign ev_channel = ev_channel_reg;
  assign ev_code    = ev_code_reg;

  // -------------------------------------------------------------------------
  // Filter state memory
  // -------------------------------------------------------------------------
  wire zero_direct;
  wire zero_pending;
  wire [CH_W-1:0] zero_pending_channel;
  wire zero_pop = zero_pending && !init_valid && !read_take && !state_write;
  wire state_ce = init_valid || zero_pop || read_take || state_write;
  wire state_we = init_valid || zero_pop || state_write;
  wire [CH_W-1:0]    state_addr = init_valid ? init_index :
                                    read_take ? read_channel :
                                    state_write ? job_channel : zero_pending_channel;
  wire state_zero = init_valid || zero_pop || job_zero_reg || zero_hit_job;
  wire [STATE_W-1:0] state_wdata = state_zero ? {STATE_W{1'b0}} : {hpf_next_u, hpf_next_s};
  wire [STATE_W-1:0] state_rdata;

  slec_ram_sp #(
      .WIDTH(STATE_W),
      .DEPTH(NUM_CHANNELS)
  ) u_state_ram (
      .clk  (clk),
      .ce   (state_ce),
      .we   (state_we),
      .addr (state_addr),
      .wdata(state_wdata),
      .rdata(state_rdata)
  );

  // -------------------------------------------------------------------------
  // New-call zero from the reception pass
  // -------------------------------------------------------------------------
  // Frames that ended before the tick still own the old filter state, so a
  // zero for their channel is carried by the job and written when it ends.
  assign zero_req = rxcfg_valid && rxcfg_new_call;
  assign zero_channel = rxcfg_channel;
  assign zero_hit_hold = zero_req && hold_valid_reg && hold_in_range &&
                           (hold_tuser_reg[CH_W-1:0] == zero_channel);
  assign zero_hit_assembly  = zero_req && assembly_complete_reg && assembly_in_range &&
                           (assembly_tuser_reg[CH_W-1:0] == zero_channel);
  assign zero_direct = zero_req && !zero_hit_hold && !zero_hit_assembly && !zero_hit_job;

  // Other zeros wait in a queue while the engine uses the port. Only the
  // few jobs pending at the tick touch the port during a pass, so the queue
  // never holds more than two accesses per job.
  reg  [CH_W-1:0]    zero_queue_reg [0:ZERO_DEPTH-1];
  reg  [ZERO_PTR_W-1:0] zero_wr_ptr_reg;
  reg  [ZERO_PTR_W-1:0] zero_rd_ptr_reg;
  reg  [ZERO_PTR_W:0] zero_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      zero_wr_ptr_reg <= {ZERO_PTR_W{1'b0}};
      zero_rd_ptr_reg <= {ZERO_PTR_W{1'b0}};
      zero_count_reg  <= {(ZERO_PTR_W + 1) {1'b0}};
    end else begin
      if (zero_direct) begin
        zero_wr_ptr_reg <= zero_wr_ptr_reg + 1'b1;
      end
      if (zero_pop) begin
        zero_rd_ptr_reg <= zero_rd_ptr_reg + 1'b1;
      end
      zero_count_reg <= zero_count_reg + {{ZERO_PTR_W{1'b0}}, zero_direct} -
                              {{ZERO_PTR_W{1'b0}}, zero_pop};
    end
  end

  always @(posedge clk) begin
    if (zero_direct) begin
      zero_queue_reg[zero_wr_ptr_reg] <= zero_channel;
    end
  end

  assign zero_pending         = (zero_count_reg != 0);
  assign zero_pending_channel = zero_queue_reg[zero_rd_ptr_reg];

  // -------------------------------------------------------------------------
  // Bank memories
  // -------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // The receive-in instance has no raw lanes.
  wire [FRAME_W-1:0] silence_raw = (rxcfg_law == `SLEC_LAW_ALAW) ? {8{8'h00, `SLEC_ALAW_SILENCE}} :
                                     (rxcfg_law == `SLEC_LAW_ULAW) ? {8{8'h00, `SLEC_ULAW_SILENCE}} :
                                     {FRAME_W{1'b0}};
  // verilator lint_on UNUSEDSIGNAL
  wire [WORD_W-1:0] idle_word;
  wire [WORD_W-1:0] pass_word;
  wire [WORD_W-1:0] late_word;
  wire [WORD_W-1:0] frame_word;
  wire [WORD_W-1:0] bank_rdata[0:NUM_BANKS-1];

  generate
    if (HAS_RAW) begin : g_raw
      assign idle_word = {WORD_W{1'b0}};
      assign pass_word = {
        silence_raw,
        rxcfg_hpf,
        rxcfg_law,
        rxcfg_enable,
        1'b0,
        1'b0,
        {LEVEL_W{1'b0}},
        {FRAME_W{1'b0}}
      };
      assign frame_word = {
        raw_reg, word_reg[WORD_HPF], word_law, word_enable, 1'b0, 1'b1, hpf_level, hpf_filtered
      };
    end else begin : g_no_raw
      assign idle_word = {WORD_W{1'b0}};
      assign pass_word = {
        rxcfg_hpf, rxcfg_law, rxcfg_enable, 1'b0, 1'b0, {LEVEL_W{1'b0}}, {FRAME_W{1'b0}}
      };
      assign frame_word = {
        word_reg[WORD_HPF], word_law, word_enable, 1'b0, 1'b1, hpf_level, hpf_filtered
      };
    end
  endgenerate

  assign late_word = word_reg | ({{(WORD_W - 1) {1'b0}}, 1'b1} << WORD_LATE);

  reg [BANK_W-1:0] rd_bank_d1_reg;
  reg              rd_valid_d1_reg;
  reg              engine_read_d1_reg;
  reg [WORD_W-1:0] rd_word_reg;

  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      wire pass_hit = rxcfg_valid && (fill_bank_reg == b);
      wire engine_read_hit = read_take && (read_bank == b);
      wire engine_write_hit = word_write && (job_bank_reg == b);
      wire external_hit = rd_valid && (rd_bank == b);
      wire ce = init_valid || pass_hit || engine_read_hit || engine_write_hit || external_hit;
      wire we = init_valid || pass_hit || (engine_write_hit && !engine_read_hit);
      wire [CH_W-1:0] addr = init_valid ? init_index :
                                   pass_hit ? rxcfg_channel :
                                   engine_read_hit ? read_channel :
                                   engine_write_hit ? job_channel : rd_channel;
      wire [WORD_W-1:0] wdata = init_valid ? idle_word :
                                      pass_hit ? pass_word :
                                      (state_reg == ENGINE_WRITE) ? frame_word : late_word;

      slec_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(NUM_CHANNELS)
      ) u_bank_ram (
          .clk  (clk),
          .ce   (ce),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  // Register the memory outputs before use
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_d1_reg    <= 1'b0;
      engine_read_d1_reg <= 1'b0;
    end else begin
      rd_valid_d1_reg    <= rd_valid;
      engine_read_d1_reg <= read_take;
    end
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      rd_bank_d1_reg <= rd_bank;
    end
    if (rd_valid_d1_reg) begin
      rd_word_reg <= bank_rdata[rd_bank_d1_reg];
    end
    if (engine_read_d1_reg) begin
      word_reg         <= bank_rdata[job_bank_reg];
      filter_state_reg <= state_rdata;
    end
  end

  assign rd_z       = rd_word_reg[WORD_Z+:FRAME_W];
  assign rd_level   = rd_word_reg[WORD_LEVEL+:LEVEL_W];
  assign rd_enable  = rd_word_reg[WORD_ENABLE];
  assign rd_present = rd_word_reg[WORD_PRESENT];
  assign rd_late    = rd_word_reg[WORD_LATE];

  generate
    if (HAS_RAW) begin : g_rd_raw
      assign rd_raw = rd_word_reg[WORD_RAW+:FRAME_W];
    end else begin : g_rd_no_raw
      assign rd_raw = {FRAME_W{1'b0}};
    end
  endgenerate

  assign drained = !hold_valid_reg && !assembly_complete_reg && engine_idle && !late_valid_reg &&
                     !zero_pending &&
                     !late_check_reg;

endmodule
