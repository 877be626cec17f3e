// =============================================================================
// slec_bg.v
// Background adaptation engine
// =============================================================================

`include "slec_defs.vh"

module slec_bg #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_TAPS     = 1024,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter IPNLMS_EN    = 1,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS)
) (
    input wire clk,
    input wire rst_n,

    // Initialization stream
    input wire            init_valid,
    input wire [CH_W-1:0] init_index,

    // Apply broadcast
    input wire                   apply_valid,
    input wire [       CH_W-1:0] apply_channel,
    input wire [`SLEC_CFG_W-1:0] apply_cfg,
    input wire                   apply_new_call,
    input wire                   apply_tail_change,

    // Sequencer
    input  wire seq_process_start,
    input  wire seq_frame_lost,
    output wire bg_done,
    output wire bg_busy,

    // Slot stream
    input  wire            slot_valid,
    output wire            slot_ready,
    input  wire [SL_W-1:0] slot_index,
    input  wire [CH_W-1:0] slot_channel,
    input  wire            slot_occupied,
    input  wire            slot_reset,
    input  wire            slot_warm,
    input  wire            slot_last,

    // Send-in read port
    output wire                     bg_sin_req_valid,
    input  wire                     bg_sin_req_ready,
    output wire [         CH_W-1:0] bg_sin_req_channel,
    input  wire                     bg_sin_rsp_valid,
    input  wire [`SLEC_FRAME_W-1:0] bg_sin_rsp_z,
    input  wire [`SLEC_FLAGS_W-1:0] bg_sin_rsp_flags,

    // History read
    output wire                         bg_hist_req_valid,
    input  wire                         bg_hist_req_ready,
    output wire [             CH_W-1:0] bg_hist_req_channel,
    output wire [      `SLEC_LAG_W-1:0] bg_hist_req_lag,
    input  wire                         bg_hist_rsp_valid,
    input  wire [`SLEC_HIST_WORD_W-1:0] bg_hist_rsp_data,
    input  wire                         bg_hist_rsp_error,

    // Coefficient read
    output wire                       bg_coef_rd_req_valid,
    output wire [           SL_W-1:0] bg_coef_rd_req_slot,
    output wire [                5:0] bg_coef_rd_req_word,
    output wire                       bg_coef_rd_req_warm,
    output wire [           CH_W-1:0] bg_coef_rd_req_channel,
    input  wire                       bg_coef_rd_rsp_valid,
    input  wire [`SLEC_BG_WORD_W-1:0] bg_coef_rd_rsp_data,
    input  wire                       bg_coef_rd_rsp_error,

    // Coefficient write, BG-valid and park-valid
    output wire                       bg_coef_wr_valid,
    output wire [           SL_W-1:0] bg_coef_wr_slot,
    output wire [                5:0] bg_coef_wr_word,
    output wire [`SLEC_BG_WORD_W-1:0] bg_coef_wr_data,
    output wire                       bg_coef_wr_park,
    output wire [           CH_W-1:0] bg_coef_wr_channel,
    output wire                       bg_bgv_set_valid,
    output wire [           SL_W-1:0] bg_bgv_set_slot,
    output wire [   `SLEC_TAIL_W-1:0] bg_bgv_set_tail,
    output wire                       bg_parkv_set_valid,
    output wire [           CH_W-1:0] bg_parkv_set_channel,

    // Frame level of e_b
    output wire                     fst_valid,
    output wire [         CH_W-1:0] fst_channel,
    output wire [`SLEC_LEVEL_W-1:0] fst_level,
    output wire                     fst_error
);

  // ---------------------------------------------------------------------------
  // Reset stage
  // ---------------------------------------------------------------------------
  localparam RESET_UNIT = 0;
  localparam RESET_STEP = 1;
  localparam RESET_COPIES = 2;

  wire [RESET_COPIES-1:0] rst_n_local;

  slec_reset_stage #(
      .COPIES(RESET_COPIES)
  ) u_reset_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_n_local(rst_n_local)
  );

  // The slot stream carries every reset, and a missing send-in frame already
  // arrives as silence, so these inputs are not needed here. Only MU, A, FLOOR,
  // TAIL and IPNLMS of the configuration are kept.
  // verilator lint_off UNUSEDSIGNAL
  wire unused_inputs = &{1'b0, apply_cfg, apply_new_call, apply_tail_change, bg_sin_rsp_flags};
  // verilator lint_on UNUSEDSIGNAL

  localparam COUNT_W = 8;
  localparam COEF_W = `SLEC_BG_COEF_W;
  localparam SAMPLE_W = `SLEC_SAMPLE_W;
  localparam LANES = `SLEC_WORD_TAPS;
  localparam PAIRS = NUM_TAPS / 16 + 1;
  localparam PAIR_W = $clog2(PAIRS);
  localparam CFG_BITS = 34;
  localparam STATE_BITS = 93;
  localparam integer TAIL_BLOCKS = NUM_TAPS / `SLEC_TAIL_BLOCK;

  // Sweep timing, in cycles from the first read request of a sweep. The
  // write of a word leaves WRITE_AT cycles after its read, and this distance
  // must stay odd so that a read and a write in one cycle fall in opposite
  // banks.
  localparam [COUNT_W-1:0] WINDOW_AT = 8'd2;
  localparam [COUNT_W-1:0] LANE_IN = 8'd6;
  localparam [COUNT_W-1:0] WRITE_AT = 8'd15;
  localparam [COUNT_W-1:0] FILTER_SUM_AT = 8'd20;
  localparam [COUNT_W-1:0] WEIGHTED_SUM_AT = 8'd22;
  localparam integer STEP_LEAD = 5;

  // ---------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------
  localparam [2:0] PF_IDLE = 3'd0;
  localparam [2:0] PF_READ = 3'd1;
  localparam [2:0] PF_WAIT = 3'd2;
  localparam [2:0] PF_TAKE = 3'd3;
  localparam [2:0] PF_LOAD = 3'd4;
  localparam [2:0] PF_FULL = 3'd5;

  localparam [1:0] RUN_IDLE = 2'd0;
  localparam [1:0] RUN_SWEEP = 2'd1;
  localparam [1:0] RUN_STEP = 2'd2;
  localparam [1:0] RUN_SAVE = 2'd3;

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  reg busy_reg;
  reg stream_done_reg;
  reg done_reg;
  reg [2:0] pf_state_reg;
  reg [1:0] run_state_reg;
  reg run_buffer_reg;
  reg sin_pending_reg;
  reg sin_received_reg;
  reg [7:0] hist_sent_reg;
  reg [7:0] hist_received_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [2:0] sample_reg;
  reg power_sweep_reg;
  reg step_start_reg;
  reg bgv_reg;
  reg parkv_reg;
  reg fst_reg;
  reg pf_history_error_reg;
  reg run_history_error_reg;
  reg run_error_reg;
  reg write_valid_reg;
  reg [5:0] write_word_reg;
  reg [`SLEC_BG_WORD_W-1:0] write_data_reg;
  reg write_park_reg;

  // ---------------------------------------------------------------------------
  // Prefetch context
  // ---------------------------------------------------------------------------
  reg [SL_W-1:0] pf_slot_reg;
  reg [CH_W-1:0] pf_channel_reg;
  reg pf_reset_reg;
  reg pf_warm_reg;
  reg [CFG_BITS-1:0] pf_cfg_reg;
  reg [STATE_BITS-1:0] pf_state_word_reg;
  reg [127:0] pf_z_reg;

  // ---------------------------------------------------------------------------
  // Sweep context
  // ---------------------------------------------------------------------------
  reg [SL_W-1:0] run_slot_reg;
  reg [CH_W-1:0] run_channel_reg;
  reg run_reset_reg;
  reg run_warm_reg;
  reg run_power_swept_reg;
  reg [7:0] run_mu_reg;
  reg [3:0] run_proportion_reg;
  reg [15:0] run_floor_reg;
  reg [4:0] run_tail_reg;
  reg run_proportionate_reg;
  reg [47:0] run_power_reg;
  reg [15:0] run_step_mantissa_reg;
  reg [5:0] run_step_shift_reg;
  reg [15:0] run_gain_mantissa_reg;
  reg [5:0] run_gain_shift_reg;
  reg [127:0] run_z_reg;
  reg [`SLEC_LEVEL_W-1:0] run_level_reg;
  reg [SAMPLE_W-1:0] sample_new_reg;
  reg [SAMPLE_W-1:0] sample_old_reg;

  wire [6:0] run_words = {run_tail_reg, 2'b00};

  // Power sweep after a reset or a history error
  wire pf_power_sweep = pf_reset_reg || pf_state_word_reg[STATE_BITS-1];
  wire [7:0] pf_lags = {pf_cfg_reg[32:28], 3'b000} + 8'd1;

  // ---------------------------------------------------------------------------
  // Configuration memory
  // ---------------------------------------------------------------------------
  wire state_init = init_valid && ({{(32 - CH_W) {1'b0}}, init_index} < NUM_SLOTS);
  wire state_save = (run_state_reg == RUN_SAVE);
  wire state_write = state_init || state_save;
  wire [CFG_BITS-1:0] cfg_apply_word = {
    apply_cfg[`SLEC_CFG_IPNLMS],
    apply_cfg[`SLEC_CFG_TAIL_MSB:`SLEC_CFG_TAIL_LSB],
    apply_cfg[`SLEC_CFG_FLOOR_MSB:`SLEC_CFG_FLOOR_LSB],
    apply_cfg[`SLEC_CFG_A_MSB:`SLEC_CFG_A_LSB],
    apply_cfg[`SLEC_CFG_MU_MSB:`SLEC_CFG_MU_LSB]
  };
  wire [CFG_BITS-1:0] cfg_reset_word = {1'b0, TAIL_BLOCKS[4:0], 16'd16, 4'd0, 8'd128};
  wire cfg_write = init_valid || apply_valid;
  wire cfg_read = (pf_state_reg == PF_READ) && !cfg_write && !state_write;
  wire [CFG_BITS-1:0] cfg_rdata;
  reg [CFG_BITS-1:0] cfg_rdata_reg;

  slec_ram_sp #(
      .WIDTH(CFG_BITS),
      .DEPTH(NUM_CHANNELS)
  ) u_cfg_ram (
      .clk  (clk),
      .ce   (cfg_write || cfg_read),
      .we   (cfg_write),
      .addr (init_valid ? init_index : (apply_valid ? apply_channel : pf_channel_reg)),
      .wdata(init_valid ? cfg_reset_word : cfg_apply_word),
      .rdata(cfg_rdata)
  );

  // ---------------------------------------------------------------------------
  // Slot state memory
  // ---------------------------------------------------------------------------
  wire [STATE_BITS-1:0] state_save_word = {
    run_history_error_reg,
    run_gain_shift_reg,
    run_gain_mantissa_reg,
    run_step_shift_reg,
    run_step_mantissa_reg,
    run_power_reg
  };
  wire [STATE_BITS-1:0] state_rdata;
  reg [STATE_BITS-1:0] state_rdata_reg;

  slec_ram_sp #(
      .WIDTH(STATE_BITS),
      .DEPTH(NUM_SLOTS)
  ) u_state_ram (
      .clk  (clk),
      .ce   (state_write || cfg_read),
      .we   (state_write),
      .addr (state_init ? init_index[SL_W-1:0] : (state_save ? run_slot_reg : pf_slot_reg)),
      .wdata(state_init ? {STATE_BITS{1'b0}} : state_save_word),
      .rdata(state_rdata)
  );

  always @(posedge clk) begin
    cfg_rdata_reg   <= cfg_rdata;
    state_rdata_reg <= state_rdata;
  end

  // ---------------------------------------------------------------------------
  // Slot stream and prefetch
  // ---------------------------------------------------------------------------
  wire slot_take = slot_valid && slot_ready;
  wire hist_take = bg_hist_req_valid && bg_hist_req_ready;
  wire sin_take = bg_sin_req_valid && bg_sin_req_ready;
  wire switch_slot = (pf_state_reg == PF_FULL) && (run_state_reg == RUN_IDLE);

  assign slot_ready = busy_reg && !stream_done_reg && (pf_state_reg == PF_IDLE);

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      pf_state_reg      <= PF_IDLE;
      sin_pending_reg   <= 1'b0;
      sin_received_reg  <= 1'b0;
      hist_sent_reg     <= 8'd0;
      hist_received_reg <= 8'd0;
    end else begin
      case (pf_state_reg)
        PF_IDLE: begin
          if (slot_take && slot_occupied) begin
            pf_state_reg      <= PF_READ;
            sin_pending_reg   <= 1'b1;
            sin_received_reg  <= 1'b0;
            hist_sent_reg     <= 8'd0;
            hist_received_reg <= 8'd0;
          end
        end
        PF_READ: begin
          if (cfg_read) begin
            pf_state_reg <= PF_WAIT;
          end
        end
        PF_WAIT: pf_state_reg <= PF_TAKE;
        PF_TAKE: pf_state_reg <= PF_LOAD;
        PF_LOAD: begin
          if (sin_received_reg && (hist_received_reg == pf_lags)) begin
            pf_state_reg <= PF_FULL;
          end
        end
        PF_FULL: begin
          if (switch_slot) begin
            pf_state_reg <= PF_IDLE;
          end
        end
        default: pf_state_reg <= PF_IDLE;
      endcase

      if (sin_take) begin
        sin_pending_reg <= 1'b0;
      end
      if (bg_sin_rsp_valid) begin
        sin_received_reg <= 1'b1;
      end
      if (hist_take) begin
        hist_sent_reg <= hist_sent_reg + 8'd1;
      end
      if (bg_hist_rsp_valid) begin
        hist_received_reg <= hist_received_reg + 8'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (slot_take && slot_occupied) begin
      pf_slot_reg    <= slot_index;
      pf_channel_reg <= slot_channel;
      pf_reset_reg   <= slot_reset || seq_frame_lost;
      pf_warm_reg    <= slot_warm;
    end
    if (pf_state_reg == PF_TAKE) begin
      pf_cfg_reg        <= cfg_rdata_reg;
      pf_state_word_reg <= state_rdata_reg;
    end
    if (bg_sin_rsp_valid) begin
      pf_z_reg <= bg_sin_rsp_z;
    end
  end

  assign bg_sin_req_valid    = sin_pending_reg;
  assign bg_sin_req_channel  = pf_channel_reg;
  assign bg_hist_req_valid   = (pf_state_reg == PF_LOAD) && (hist_sent_reg != pf_lags);
  assign bg_hist_req_channel = pf_channel_reg;
  assign bg_hist_req_lag     = hist_sent_reg;

  // ---------------------------------------------------------------------------
  // Window memories: two buffers, even and odd lags
  // ---------------------------------------------------------------------------
  wire [PAIR_W-1:0] read_pair = count_reg[PAIR_W-1:0] - WINDOW_AT[PAIR_W-1:0];
  wire                     window_read = (run_state_reg == RUN_SWEEP) && (count_reg >= WINDOW_AT) &&
                                         (count_reg <= {1'b0, run_words} + WINDOW_AT);
  wire [`SLEC_FRAME_W-1:0] window_rdata[0:3];
  reg [`SLEC_FRAME_W-1:0] pair_even_reg;
  reg [`SLEC_FRAME_W-1:0] pair_odd_reg;
  reg [`SLEC_FRAME_W-1:0] older_even_reg;
  reg [`SLEC_FRAME_W-1:0] older_odd_reg;

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_window
      localparam BUFFER = bank / 2;
      localparam PARITY = bank % 2;
      wire load_here = bg_hist_rsp_valid && (run_buffer_reg != BUFFER[0]) &&
                       (hist_received_reg[0] == PARITY[0]);
      wire read_here = window_read && (run_buffer_reg == BUFFER[0]);

      slec_ram_sp #(
          .WIDTH(`SLEC_FRAME_W),
          .DEPTH(PAIRS)
      ) u_window_ram (
          .clk  (clk),
          .ce   (load_here || read_here),
          .we   (load_here),
          .addr (load_here ? hist_received_reg[PAIR_W:1] : read_pair),
          .wdata(bg_hist_rsp_data),
          .rdata(window_rdata[bank])
      );
    end
  endgenerate

  always @(posedge clk) begin
    pair_even_reg  <= window_rdata[{run_buffer_reg, 1'b0}];
    pair_odd_reg   <= window_rdata[{run_buffer_reg, 1'b1}];
    older_even_reg <= pair_even_reg;
    older_odd_reg  <= pair_odd_reg;
  end

  // ---------------------------------------------------------------------------
  // Lane samples
  // ---------------------------------------------------------------------------
  // Entry r of the span is x(8p + 7 - 16w - r) for word w. The filter sample
  // of lane t is entry t + 7 - k and its update sample the next one.
  wire [SAMPLE_W-1:0] span                                   [     0:23];
  reg  [SAMPLE_W-1:0] update_sample_reg                      [0:LANES-1];
  reg  [SAMPLE_W-1:0] filter_sample_reg                      [0:LANES-1];
  wire [         4:0] span_base = 5'd7 - {2'b00, sample_reg};

  genvar r;
  generate
    for (r = 0; r < 8; r = r + 1) begin : g_span
      assign span[r]    = older_even_reg[(7-r)*SAMPLE_W+:SAMPLE_W];
      assign span[r+8]  = older_odd_reg[(7-r)*SAMPLE_W+:SAMPLE_W];
      assign span[r+16] = pair_even_reg[(7-r)*SAMPLE_W+:SAMPLE_W];
    end
  endgenerate

  integer lane;
  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      filter_sample_reg[lane] <= span[span_base+lane[4:0]];
      update_sample_reg[lane] <= span[span_base+lane[4:0]+5'd1];
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  reg  [`SLEC_BG_WORD_W-1:0] coef_word_reg;
  wire [`SLEC_BG_WORD_W-1:0] coef_updated;
  wire [       32*LANES-1:0] filter_products;
  wire [       26*LANES-1:0] residual_terms;
  wire [       17*LANES-1:0] coef_magnitudes;
  wire [       32*LANES-1:0] power_terms;
  wire [                6:0] gain_base = 7'd32 - {run_proportion_reg[3], run_proportion_reg, 2'b00};

  always @(posedge clk) begin
    coef_word_reg <= bg_coef_rd_rsp_data;
  end

  genvar t;
  generate
    for (t = 0; t < LANES; t = t + 1) begin : g_lane
      wire [15:0] magnitude;

      slec_bg_lane #(
          .IPNLMS_EN(IPNLMS_EN)
      ) u_lane (
          .clk           (clk),
          .coef_in       (coef_word_reg[t*COEF_W+:COEF_W]),
          .sample_update (update_sample_reg[t]),
          .sample_filter (filter_sample_reg[t]),
          .step_mantissa (run_step_mantissa_reg),
          .step_shift    (run_step_shift_reg),
          .gain_mantissa (run_gain_mantissa_reg),
          .gain_shift    (run_gain_shift_reg),
          .gain_base     (gain_base),
          .proportionate (run_proportionate_reg),
          .power_sweep   (power_sweep_reg),
          .coef_out      (coef_updated[t*COEF_W+:COEF_W]),
          .filter_product(filter_products[t*32+:32]),
          .residual_term (residual_terms[t*26+:26]),
          .coef_magnitude(magnitude),
          .power_term    (power_terms[t*32+:32])
      );

      assign coef_magnitudes[t*17+:17] = {1'b0, magnitude};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Sums over the tail
  // ---------------------------------------------------------------------------
  wire [COUNT_W-1:0] words_count = {1'b0, run_words};
  wire [       47:0] filter_acc;
  wire [       35:0] residual_acc;
  wire [       25:0] magnitude_acc;
  wire [       47:0] weighted_acc;

  slec_bg_acc #(
      .IPNLMS_EN      (IPNLMS_EN),
      .COUNT_W        (COUNT_W),
      .FILTER_SUM_AT  (FILTER_SUM_AT),
      .WEIGHTED_SUM_AT(WEIGHTED_SUM_AT)
  ) u_acc (
      .clk            (clk),
      .count          (count_reg),
      .words          (words_count),
      .filter_products(filter_products),
      .residual_terms (residual_terms),
      .coef_magnitudes(coef_magnitudes),
      .power_terms    (power_terms),
      .filter_acc     (filter_acc),
      .residual_acc   (residual_acc),
      .magnitude_acc  (magnitude_acc),
      .weighted_acc   (weighted_acc)
  );

  // ---------------------------------------------------------------------------
  // Step of each sample
  // ---------------------------------------------------------------------------
  wire        step_early;
  wire        step_valid;
  wire [15:0] step_error;
  wire [47:0] step_power;
  wire [15:0] step_mantissa;
  wire [ 5:0] step_shift;
  wire [15:0] step_gain_mantissa;
  wire [ 5:0] step_gain_shift;
  wire [15:0] error_magnitude = step_error[15] ? (16'd0 - step_error) : step_error;

  // The next sweep starts STEP_LEAD cycles before its step is ready. The step,
  // gains and sample number are then valid from count STEP_LEAD (LANE_IN - 1),
  // in which the window samples of word 0 are selected.
  slec_bg_step #(
      .IPNLMS_EN(IPNLMS_EN),
      .EARLY    (STEP_LEAD)
  ) u_step (
      .clk           (clk),
      .rst_n         (rst_n_local[RESET_STEP]),
      .in_valid      (step_start_reg),
      .filter_sum    (filter_acc),
      .residual_sum  (residual_acc),
      .magnitude_sum (magnitude_acc),
      .weighted_sum  (weighted_acc),
      .power_previous(run_power_reg),
      .power_direct  (run_power_swept_reg && (sample_reg == 3'd0)),
      .sample_new    (sample_new_reg),
      .sample_old    (sample_old_reg),
      .send_in       (run_z_reg[sample_reg*SAMPLE_W+:SAMPLE_W]),
      .mu            (run_mu_reg),
      .proportion    (run_proportion_reg),
      .power_floor   (run_floor_reg),
      .tail          (run_tail_reg),
      .proportionate (run_proportionate_reg),
      .out_early     (step_early),
      .out_valid     (step_valid),
      .error         (step_error),
      .power         (step_power),
      .step_mantissa (step_mantissa),
      .step_shift    (step_shift),
      .gain_mantissa (step_gain_mantissa),
      .gain_shift    (step_gain_shift)
  );

  // ---------------------------------------------------------------------------
  // Sweep sequencing
  // ---------------------------------------------------------------------------
  // An NLMS slot does not use the weighted sum, so its sweep ends as soon as
  // the filter, residual and L1 sums are complete, two cycles earlier.
  wire [COUNT_W-1:0] sums_at = run_proportionate_reg ? WEIGHTED_SUM_AT : FILTER_SUM_AT;
  wire [COUNT_W-1:0] write_word = count_reg - (WRITE_AT - 8'd1);
  wire write_next = (run_state_reg == RUN_SWEEP) && !power_sweep_reg &&
                    (count_reg >= WRITE_AT - 8'd1) && (write_word < words_count);
  wire sweep_end = (run_state_reg == RUN_SWEEP) && !power_sweep_reg &&
                   (count_reg == words_count + sums_at);
  wire power_end = (run_state_reg == RUN_SWEEP) && power_sweep_reg &&
                   (count_reg == words_count + FILTER_SUM_AT);

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      run_state_reg   <= RUN_IDLE;
      run_buffer_reg  <= 1'b0;
      count_reg       <= {COUNT_W{1'b0}};
      sample_reg      <= 3'd0;
      power_sweep_reg <= 1'b0;
      step_start_reg  <= 1'b0;
      bgv_reg         <= 1'b0;
      parkv_reg       <= 1'b0;
      write_valid_reg <= 1'b0;
    end else begin
      step_start_reg <= sweep_end;
      bgv_reg <= sweep_end && run_reset_reg && (sample_reg == 3'd0);
      parkv_reg <= write_valid_reg && write_park_reg &&
                   ({2'b00, write_word_reg} == words_count - 8'd1);
      write_valid_reg <= write_next;
      case (run_state_reg)
        RUN_IDLE: begin
          if (switch_slot) begin
            run_state_reg   <= RUN_SWEEP;
            run_buffer_reg  <= !run_buffer_reg;
            count_reg       <= {COUNT_W{1'b0}};
            sample_reg      <= 3'd0;
            power_sweep_reg <= pf_power_sweep;
          end
        end
        RUN_SWEEP: begin
          count_reg <= count_reg + 8'd1;
          if (power_end) begin
            power_sweep_reg <= 1'b0;
            count_reg       <= {COUNT_W{1'b0}};
          end
          if (sweep_end) begin
            run_state_reg <= RUN_STEP;
          end
        end
        RUN_STEP: begin
          if (step_early && (sample_reg != 3'd7)) begin
            run_state_reg <= RUN_SWEEP;
            count_reg     <= {COUNT_W{1'b0}};
          end
          if (step_valid && (sample_reg == 3'd7)) begin
            run_state_reg <= RUN_SAVE;
          end
        end
        RUN_SAVE: run_state_reg <= RUN_IDLE;
        default:  run_state_reg <= RUN_IDLE;
      endcase

      if (step_valid && (sample_reg != 3'd7)) begin
        sample_reg <= sample_reg + 3'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sweep context
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (switch_slot) begin
      run_slot_reg          <= pf_slot_reg;
      run_channel_reg       <= pf_channel_reg;
      run_reset_reg         <= pf_reset_reg;
      run_warm_reg          <= pf_warm_reg;
      run_power_swept_reg   <= pf_power_sweep;
      run_mu_reg            <= pf_cfg_reg[7:0];
      run_proportion_reg    <= pf_cfg_reg[11:8];
      run_floor_reg         <= pf_cfg_reg[27:12];
      run_tail_reg          <= pf_cfg_reg[32:28];
      run_proportionate_reg <= pf_cfg_reg[33] && (IPNLMS_EN != 0);
      run_power_reg         <= pf_state_word_reg[47:0];
      run_step_mantissa_reg <= pf_reset_reg ? 16'd0 : pf_state_word_reg[63:48];
      run_step_shift_reg    <= pf_reset_reg ? 6'd0 : pf_state_word_reg[69:64];
      run_gain_mantissa_reg <= pf_reset_reg ? 16'd0 : pf_state_word_reg[85:70];
      run_gain_shift_reg    <= pf_reset_reg ? 6'd0 : pf_state_word_reg[91:86];
      run_z_reg             <= pf_z_reg;
      run_level_reg         <= {`SLEC_LEVEL_W{1'b0}};
    end
    if (power_end) begin
      run_power_reg <= filter_acc;
    end
    if (sweep_end) begin
      run_warm_reg <= 1'b0;
    end
    if (step_valid) begin
      run_power_reg         <= step_power;
      run_step_mantissa_reg <= step_mantissa;
      run_step_shift_reg    <= step_shift;
      run_gain_mantissa_reg <= step_gain_mantissa;
      run_gain_shift_reg    <= step_gain_shift;
      run_level_reg         <= run_level_reg + {3'd0, error_magnitude};
    end
    if (count_reg == LANE_IN) begin
      sample_new_reg <= filter_sample_reg[0];
    end
    if (count_reg == words_count + LANE_IN - 8'd1) begin
      sample_old_reg <= update_sample_reg[LANES-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Write stage
  // ---------------------------------------------------------------------------
  // slec_mem encodes the write data before its request register, so every
  // write field leaves from a flop here.
  always @(posedge clk) begin
    write_word_reg <= write_word[5:0];
    write_data_reg <= coef_updated;
    write_park_reg <= (sample_reg == 3'd7);
  end

  // ---------------------------------------------------------------------------
  // Uncorrectable reads
  // ---------------------------------------------------------------------------
  // A history error belongs to the slot being prefetched. The zeroed samples
  // would stay in the running power, so the flag is also saved with the slot
  // state to force a power sweep in its next frame.
  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      pf_history_error_reg  <= 1'b0;
      run_history_error_reg <= 1'b0;
      run_error_reg         <= 1'b0;
    end else begin
      if (slot_take && slot_occupied) begin
        pf_history_error_reg <= 1'b0;
      end else if (bg_hist_rsp_valid && bg_hist_rsp_error) begin
        pf_history_error_reg <= 1'b1;
      end

      if (switch_slot) begin
        run_history_error_reg <= pf_history_error_reg;
        run_error_reg         <= pf_history_error_reg;
      end else if (bg_coef_rd_rsp_valid && bg_coef_rd_rsp_error) begin
        run_error_reg <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Memory ports
  // ---------------------------------------------------------------------------
  // Sweep 0 of a warm slot reads the park region of its channel, and sweep 7
  // of every slot also writes it.
  assign bg_coef_rd_req_valid = (run_state_reg == RUN_SWEEP) && !power_sweep_reg &&
                                (count_reg < words_count);
  assign bg_coef_rd_req_slot = run_slot_reg;
  assign bg_coef_rd_req_word = count_reg[5:0];
  assign bg_coef_rd_req_warm = run_warm_reg;
  assign bg_coef_rd_req_channel = run_channel_reg;
  assign bg_coef_wr_valid = write_valid_reg;
  assign bg_coef_wr_slot = run_slot_reg;
  assign bg_coef_wr_word = write_word_reg;
  assign bg_coef_wr_data = write_data_reg;
  assign bg_coef_wr_park = write_park_reg;
  assign bg_coef_wr_channel = run_channel_reg;
  assign bg_bgv_set_valid = bgv_reg;
  assign bg_bgv_set_slot = run_slot_reg;
  assign bg_bgv_set_tail = run_tail_reg;
  assign bg_parkv_set_valid = parkv_reg;
  assign bg_parkv_set_channel = run_channel_reg;

  // ---------------------------------------------------------------------------
  // Period control
  // ---------------------------------------------------------------------------
  wire all_done = busy_reg && stream_done_reg && (pf_state_reg == PF_IDLE) &&
                  (run_state_reg == RUN_IDLE) && !fst_reg;

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      busy_reg        <= 1'b0;
      stream_done_reg <= 1'b0;
      done_reg        <= 1'b0;
      fst_reg         <= 1'b0;
    end else begin
      done_reg <= all_done;
      fst_reg  <= (run_state_reg == RUN_SAVE);
      if (seq_process_start) begin
        busy_reg        <= 1'b1;
        stream_done_reg <= 1'b0;
      end else if (all_done) begin
        busy_reg <= 1'b0;
      end
      if (slot_take && slot_last) begin
        stream_done_reg <= 1'b1;
      end
    end
  end

  assign bg_done     = done_reg;
  assign bg_busy     = busy_reg;
  assign fst_valid   = fst_reg;
  assign fst_channel = run_channel_reg;
  assign fst_level   = run_level_reg;
  assign fst_error   = fst_reg && run_error_reg;

endmodule
