// =============================================================================
// slec_top_invariants.sv
// Foreground, ownership and region invariants across units
// =============================================================================

`include "slec_defs.vh"

module slec_top_invariants #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_TAPS     = 1024,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter CH_W         = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1,
    parameter SL_W         = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1,
    parameter WORD_W       = $clog2(NUM_TAPS / `SLEC_WORD_TAPS),
    parameter HIST_AW      = $clog2(NUM_CHANNELS * (NUM_TAPS / `SLEC_FRAME_SAMPLES + 1))
) (
    input logic clk,
    input logic rst_n,

    // Sequencer
    input logic [`SLEC_PHASE_W-1:0] seq_phase,
    input logic                     seq_process_start,
    input logic                     seq_boundary_start,
    input logic                     seq_frame_lost,
    input logic                     seq_hist_start,

    // Initialization and apply broadcast
    input logic                   init_valid,
    input logic [       CH_W-1:0] init_index,
    input logic                   apply_valid,
    input logic [       CH_W-1:0] apply_channel,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the transfer and tail fields are shadowed.
    input logic [`SLEC_CFG_W-1:0] apply_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   apply_new_call,
    input logic                   apply_tail_change,

    // Grant and release events
    input logic            grant_valid,
    input logic [CH_W-1:0] grant_channel,
    input logic [SL_W-1:0] grant_slot,
    input logic            release_valid,
    input logic [CH_W-1:0] release_channel,
    input logic [SL_W-1:0] release_slot,

    // Slot stream
    input logic            slot_valid,
    input logic            slot_ready,
    input logic [SL_W-1:0] slot_index,
    input logic [CH_W-1:0] slot_channel,
    input logic            slot_occupied,
    input logic            slot_last,

    // Transfer requests and copy commands
    input logic                    xfer_done,
    input logic                    xfer_req_valid,
    input logic                    xfer_req_ready,
    input logic [        CH_W-1:0] xfer_req_channel,
    input logic [        SL_W-1:0] xfer_req_slot,
    input logic [`SLEC_TAIL_W-1:0] xfer_req_tail,
    input logic                    copy_cmd_valid,
    input logic                    copy_cmd_ready,
    input logic [`SLEC_COPY_W-1:0] copy_cmd_kind,
    input logic [        CH_W-1:0] copy_cmd_channel,
    input logic [        SL_W-1:0] copy_cmd_slot,
    input logic [`SLEC_TAIL_W-1:0] copy_cmd_tail,
    input logic                    copy_done,

    // Transfer control evaluation stage
    input logic            eval_write,
    input logic [CH_W-1:0] eval_channel,
    input logic            eval_end,
    input logic            eval_qualify,
    input logic            eval_request,

    // History commit
    input logic            hist_wr_valid,
    input logic            hist_wr_ready,
    input logic [CH_W-1:0] hist_wr_channel,
    input logic            hist_advance,

    // Background engine
    input logic            bg_coef_rd_req_valid,
    input logic [SL_W-1:0] bg_coef_rd_req_slot,
    input logic            bg_coef_rd_req_warm,
    input logic [CH_W-1:0] bg_coef_rd_req_channel,
    input logic            bg_coef_wr_valid,
    input logic [SL_W-1:0] bg_coef_wr_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // Word bits above the build's tail are unused at reduced sizes.
    input logic [     5:0] bg_coef_wr_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            bg_coef_wr_park,
    input logic [CH_W-1:0] bg_coef_wr_channel,
    input logic            bg_bgv_set_valid,
    input logic [SL_W-1:0] bg_bgv_set_slot,
    input logic            bg_hist_req_valid,
    input logic            bg_hist_req_ready,
    input logic [CH_W-1:0] bg_hist_req_channel,
    input logic            bg_sin_req_valid,
    input logic            bg_sin_req_ready,
    input logic [CH_W-1:0] bg_sin_req_channel,
    input logic            bg_fst_valid,
    input logic [CH_W-1:0] bg_fst_channel,
    input logic [SL_W-1:0] bg_run_slot,
    input logic [CH_W-1:0] bg_run_channel,
    input logic [SL_W-1:0] bg_prefetch_slot,

    // Memory ports
    input logic                         copy_start,
    input logic                         copy_fg_ce,
    input logic                         copy_fg_we,
    input logic [                  1:0] copy_bg_ce,
    input logic                         fg_ram_ce,
    input logic                         fg_ram_we,
    input logic [      CH_W+WORD_W-1:0] fg_ram_addr,
    input logic [`SLEC_FG_STORED_W-1:0] fg_ram_wdata,
    input logic                         park_ram_ce,
    input logic                         park_ram_we,
    input logic [      CH_W+WORD_W-1:0] park_ram_addr,
    input logic [`SLEC_FG_STORED_W-1:0] park_ram_wdata,
    input logic [                  1:0] bg_ram_ce,
    input logic [                  1:0] bg_ram_we,
    input logic [2*(SL_W+WORD_W-1)-1:0] bg_ram_addr,
    input logic                         hist_ram_ce,
    input logic                         hist_ram_we,
    input logic [          HIST_AW-1:0] hist_ram_addr,
    input logic [     NUM_CHANNELS-1:0] fgv_bits,

    // Foreground coefficient reads of the replica
    input logic                       fg_coef_req_valid,
    input logic [           CH_W-1:0] fg_coef_req_channel,
    input logic [                5:0] fg_coef_req_word,
    input logic                       fg_coef_rsp_valid,
    input logic [`SLEC_FG_WORD_W-1:0] fg_coef_rsp_data,

    // Error injection request
    input logic                        inject_valid,
    input logic [ `SLEC_ECC_MEM_W-1:0] inject_mem,
    input logic [   `SLEC_TUSER_W-1:0] inject_index,
    input logic [`SLEC_ECC_WORD_W-1:0] inject_word,
    input logic [ `SLEC_ECC_BIT_W-1:0] inject_first,
    input logic                        inject_first_en,
    input logic [ `SLEC_ECC_BIT_W-1:0] inject_second,
    input logic                        inject_second_en,
    input logic                        inject_done
);

  localparam FG_WORDS = NUM_TAPS / `SLEC_WORD_TAPS;
  localparam FG_S = `SLEC_FG_STORED_W;
  localparam FG_CODES = `SLEC_FG_CODES;
  localparam RD_LAT = `SLEC_FG_RD_LAT;
  localparam HIST_WORDS = NUM_TAPS / `SLEC_FRAME_SAMPLES + 1;
  localparam BG_AW = SL_W + WORD_W - 1;
  localparam QUEUE = 8;
  localparam QUEUE_W = 3;
  localparam [`SLEC_COPY_W-1:0] TRANSFER = `SLEC_COPY_TRANSFER;
  localparam [`SLEC_COPY_W-1:0] CLEAR = `SLEC_COPY_CLEAR;

  // ===========================================================================
  // Arming
  // ===========================================================================
  // Shadow state is only meaningful once a reset has been seen, because the
  // design starts from random values.
  // Reset copies start from random values, so arming waits for the reset to
  // be low at two edges in a row. Every copy shares the second sample.
  logic reset_was_low_reg = 1'b0;

  always @(posedge clk) begin
    reset_was_low_reg <= !rst_n;
  end

  logic armed_reg;
  wire  off = !rst_n || !armed_reg;

  initial armed_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && reset_was_low_reg) armed_reg <= 1'b1;
  end

  logic [`SLEC_PHASE_W-1:0] phase_prev_reg;

  always_ff @(posedge clk) phase_prev_reg <= seq_phase;

  wire in_boundary = (seq_phase == `SLEC_PHASE_BOUNDARY);
  wire in_process = (seq_phase == `SLEC_PHASE_PROCESS);
  wire in_idle = (seq_phase == `SLEC_PHASE_IDLE);
  wire enter_idle = in_idle && phase_prev_reg != `SLEC_PHASE_IDLE;
  wire leave_boundary = (phase_prev_reg == `SLEC_PHASE_BOUNDARY) && !in_boundary;

  function automatic logic [6:0] tail_words(input logic [`SLEC_TAIL_W-1:0] tail);
    logic [6:0] words = {tail, 2'b00};
    return (words > 7'(FG_WORDS)) ? 7'(FG_WORDS) : words;
  endfunction

  // ===========================================================================
  // Channel configuration shadow
  // ===========================================================================
  logic [NUM_CHANNELS-1:0] enable_reg;
  logic [NUM_CHANNELS-1:0] inhibit_reg;
  logic [`SLEC_TAIL_W-1:0] tail_reg[NUM_CHANNELS];
  logic [3:0] d_reg[NUM_CHANNELS];
  logic [1:0] msel_reg[NUM_CHANNELS];

  wire [1:0] apply_msel = apply_cfg[`SLEC_CFG_MSEL_MSB:`SLEC_CFG_MSEL_LSB];
  wire apply_reset = apply_valid && (apply_new_call || apply_tail_change);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_reg  <= '0;
      inhibit_reg <= '0;
    end else if (init_valid) begin
      enable_reg[init_index]  <= 1'b0;
      inhibit_reg[init_index] <= 1'b0;
      tail_reg[init_index]    <= '0;
      d_reg[init_index]       <= '0;
      msel_reg[init_index]    <= '0;
    end else if (apply_valid) begin
      enable_reg[apply_channel]  <= apply_cfg[`SLEC_CFG_ENABLE];
      inhibit_reg[apply_channel] <= apply_cfg[`SLEC_CFG_INHIBIT];
      tail_reg[apply_channel]    <= apply_cfg[`SLEC_CFG_TAIL_MSB:`SLEC_CFG_TAIL_LSB];
      d_reg[apply_channel]       <= apply_cfg[`SLEC_CFG_D_MSB:`SLEC_CFG_D_LSB];
      msel_reg[apply_channel]    <= apply_msel;
    end
  end

  // ===========================================================================
  // Slot ownership
  // ===========================================================================
  logic [   NUM_SLOTS-1:0] slot_used_reg;
  logic [        CH_W-1:0] slot_owner_reg    [   NUM_SLOTS];
  logic [NUM_CHANNELS-1:0] channel_holds_reg;
  logic [        SL_W-1:0] channel_slot_reg  [NUM_CHANNELS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_used_reg     <= '0;
      channel_holds_reg <= '0;
    end else begin
      if (release_valid) begin
        slot_used_reg[release_slot]        <= 1'b0;
        channel_holds_reg[release_channel] <= 1'b0;
      end
      if (grant_valid) begin
        slot_used_reg[grant_slot]        <= 1'b1;
        slot_owner_reg[grant_slot]       <= grant_channel;
        channel_holds_reg[grant_channel] <= 1'b1;
        channel_slot_reg[grant_channel]  <= grant_slot;
      end
    end
  end

  a_grant_slot_free :
  assert property (@(posedge clk) disable iff (off) grant_valid |-> !slot_used_reg[grant_slot]);

  a_grant_channel_free :
  assert property (@(posedge clk) disable iff (off)
    grant_valid |-> !channel_holds_reg[grant_channel]);

  a_release_pair :
  assert property (@(posedge clk) disable iff (off)
    release_valid |-> slot_used_reg[release_slot] && channel_holds_reg[release_channel]
                      && slot_owner_reg[release_slot] == release_channel
                      && channel_slot_reg[release_channel] == release_slot);

  a_ownership_in_boundary :
  assert property (@(posedge clk) disable iff (off) grant_valid || release_valid |-> in_boundary);

  // ---------------------------------------------------------------------------
  // Slot stream of the period
  // ---------------------------------------------------------------------------
  logic [          SL_W:0] stream_next_reg;
  logic [   NUM_SLOTS-1:0] stream_occupied_reg;
  logic [        CH_W-1:0] stream_channel_reg                     [   NUM_SLOTS];
  logic [NUM_CHANNELS-1:0] stream_named_reg;
  logic [        SL_W-1:0] stream_slot_reg                        [NUM_CHANNELS];

  wire                     stream_take = slot_valid && slot_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || seq_process_start) begin
      stream_next_reg     <= '0;
      stream_occupied_reg <= '0;
      stream_named_reg    <= '0;
    end else if (stream_take) begin
      stream_next_reg                 <= stream_next_reg + 1'b1;
      stream_occupied_reg[slot_index] <= slot_occupied;
      stream_channel_reg[slot_index]  <= slot_channel;
      if (slot_occupied) begin
        stream_named_reg[slot_channel] <= 1'b1;
        stream_slot_reg[slot_channel]  <= slot_index;
      end
    end
  end

  a_stream_in_process :
  assert property (@(posedge clk) disable iff (off) stream_take |-> in_process);

  a_stream_order :
  assert property (@(posedge clk) disable iff (off)
    stream_take |-> stream_next_reg == {1'b0, slot_index}
                    && slot_last == (32'(slot_index) == NUM_SLOTS - 1));

  a_stream_owner :
  assert property (@(posedge clk) disable iff (off)
    stream_take |-> slot_occupied == slot_used_reg[slot_index]
                    && (!slot_occupied || slot_owner_reg[slot_index] == slot_channel));

  a_stream_channel_once :
  assert property (@(posedge clk) disable iff (off)
    stream_take && slot_occupied |-> !stream_named_reg[slot_channel]);

  // ===========================================================================
  // Qualifying intervals and transfer requests
  // ===========================================================================
  logic [NUM_CHANNELS-1:0] spoiled_reg;
  logic [NUM_CHANNELS-1:0] ended_now_reg;
  logic [NUM_CHANNELS-1:0] request_owed_reg;
  logic [NUM_CHANNELS-1:0] copy_owed_reg;
  logic [3:0] qualified_reg[NUM_CHANNELS];
  logic [6:0] frames_reg[NUM_CHANNELS];
  logic [SL_W-1:0] request_slot_reg[NUM_CHANNELS];
  logic [SL_W-1:0] copy_slot_reg[NUM_CHANNELS];

  wire [3:0] eval_qualified = qualified_reg[eval_channel];
  wire [4:0] eval_count = {1'b0, eval_qualified} + 5'd1;
  wire eval_due = eval_count >= {1'b0, d_reg[eval_channel]};
  wire [6:0] eval_frames = frames_reg[eval_channel] + 7'd1;
  wire [6:0] eval_length = 7'd8 << msel_reg[eval_channel];
  wire eval_expect = eval_end && eval_qualify && eval_due;

  wire request_take = xfer_req_valid && xfer_req_ready;
  wire command_take = copy_cmd_valid && copy_cmd_ready;
  wire command_transfer = command_take && copy_cmd_kind == TRANSFER;
  wire grant_spoils = grant_valid && !ended_now_reg[grant_channel];
  wire release_spoils = release_valid && !ended_now_reg[release_channel];

  // A grant in the BOUNDARY that ended the channel's interval opens the next
  // interval with the slot, so only later grants and releases spoil it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spoiled_reg      <= '1;
      ended_now_reg    <= '0;
      request_owed_reg <= '0;
      copy_owed_reg    <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        qualified_reg[c] <= '0;
        frames_reg[c]    <= '0;
      end
    end else begin
      if (seq_boundary_start) begin
        ended_now_reg <= '0;
        if (seq_frame_lost) spoiled_reg <= '1;
      end

      if (apply_valid && (apply_reset || apply_msel != msel_reg[apply_channel])) begin
        spoiled_reg[apply_channel]   <= 1'b1;
        qualified_reg[apply_channel] <= '0;
      end
      if (grant_spoils) spoiled_reg[grant_channel] <= 1'b1;
      if (release_spoils) spoiled_reg[release_channel] <= 1'b1;

      if (eval_write) begin
        if (eval_end) begin
          spoiled_reg[eval_channel]   <= 1'b0;
          ended_now_reg[eval_channel] <= 1'b1;
          frames_reg[eval_channel]    <= '0;
          qualified_reg[eval_channel] <= (eval_qualify && !eval_due) ? eval_count[3:0] : 4'd0;
        end else begin
          if (!channel_holds_reg[eval_channel]) spoiled_reg[eval_channel] <= 1'b1;
          if (frames_reg[eval_channel] != 7'h7F) frames_reg[eval_channel] <= eval_frames;
        end
      end

      if (request_take) request_owed_reg[xfer_req_channel] <= 1'b0;
      if (eval_write && eval_expect) begin
        request_owed_reg[eval_channel] <= 1'b1;
        request_slot_reg[eval_channel] <= channel_slot_reg[eval_channel];
      end

      if (command_transfer) copy_owed_reg[copy_cmd_channel] <= 1'b0;
      if (request_take) begin
        copy_owed_reg[xfer_req_channel] <= 1'b1;
        copy_slot_reg[xfer_req_channel] <= xfer_req_slot;
      end
    end
  end

  a_qualify_held :
  assert property (@(posedge clk) disable iff (off)
    eval_write && eval_end && eval_qualify |-> channel_holds_reg[eval_channel]
                                               && !spoiled_reg[eval_channel]);

  a_qualify_config :
  assert property (@(posedge clk) disable iff (off)
    eval_write && eval_end && eval_qualify |-> enable_reg[eval_channel]
                                               && !inhibit_reg[eval_channel]);

  a_qualify_length :
  assert property (@(posedge clk) disable iff (off)
    eval_write && eval_end && eval_qualify |-> eval_frames == eval_length);

  a_request_after_d :
  assert property (@(posedge clk) disable iff (off) eval_write |-> eval_request == eval_expect);

  a_request_owed :
  assert property (@(posedge clk) disable iff (off)
    request_take |-> request_owed_reg[xfer_req_channel]
                     && request_slot_reg[xfer_req_channel] == xfer_req_slot
                     && xfer_req_tail == tail_reg[xfer_req_channel]);

  a_request_slot_held :
  assert property (@(posedge clk) disable iff (off)
    request_take |-> channel_holds_reg[xfer_req_channel]
                     && slot_used_reg[xfer_req_slot]
                     && slot_owner_reg[xfer_req_slot] == xfer_req_channel);

  a_requests_sent :
  assert property (@(posedge clk) disable iff (off) xfer_done |-> request_owed_reg == '0);

  // ===========================================================================
  // Copy commands against their causes
  // ===========================================================================
  logic [NUM_CHANNELS-1:0] clear_owed_reg;
  logic [SL_W-1:0] clear_slot_reg[NUM_CHANNELS];

  // The allocation queues a CLEAR in the cycle that registers its grant
  // event, so the command can be accepted in the same cycle as the event.
  wire command_clear = command_take && copy_cmd_kind == CLEAR;
  wire clear_now = grant_valid && grant_channel == copy_cmd_channel && grant_slot == copy_cmd_slot;
  wire clear_early = command_clear && grant_valid && grant_channel == copy_cmd_channel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_owed_reg <= '0;
    end else begin
      if (command_clear) clear_owed_reg[copy_cmd_channel] <= 1'b0;
      if (grant_valid && !clear_early) begin
        clear_owed_reg[grant_channel] <= 1'b1;
        clear_slot_reg[grant_channel] <= grant_slot;
      end
    end
  end

  a_command_tail :
  assert property (@(posedge clk) disable iff (off)
    command_take |-> copy_cmd_tail == tail_reg[copy_cmd_channel]);

  a_transfer_requested :
  assert property (@(posedge clk) disable iff (off)
    command_transfer |-> copy_owed_reg[copy_cmd_channel]
                         && copy_slot_reg[copy_cmd_channel] == copy_cmd_slot);

  a_clear_granted :
  assert property (@(posedge clk) disable iff (off)
    command_clear |-> clear_now || (clear_owed_reg[copy_cmd_channel]
                                    && clear_slot_reg[copy_cmd_channel] == copy_cmd_slot));

  a_boundary_complete :
  assert property (@(posedge clk) disable iff (off)
    leave_boundary |-> copy_owed_reg == '0 && clear_owed_reg == '0);

  // ===========================================================================
  // Copy engine accesses
  // ===========================================================================
  // The engine takes commands in order. Reads belong to the command started
  // last. Writes belong to the oldest command not yet done, which holds
  // because every write of a command lands before its done pulse. A CLEAR
  // owes no write.
  logic [`SLEC_COPY_W-1:0] queue_kind[QUEUE];
  logic [CH_W-1:0] queue_channel[QUEUE];
  logic [SL_W-1:0] queue_slot[QUEUE];
  logic [6:0] queue_words[QUEUE];
  logic [QUEUE_W:0] push_ptr_reg;
  logic [QUEUE_W:0] start_ptr_reg;
  logic [QUEUE_W:0] done_ptr_reg;
  logic [6:0] written_reg;

  wire [QUEUE_W-1:0] rd_index = QUEUE_W'(start_ptr_reg - 1'b1);
  wire [QUEUE_W-1:0] wr_index = done_ptr_reg[QUEUE_W-1:0];
  wire open_command = start_ptr_reg != done_ptr_reg;
  wire [`SLEC_COPY_W-1:0] rd_kind = queue_kind[rd_index];
  wire [SL_W-1:0] rd_slot = queue_slot[rd_index];
  wire [6:0] rd_words = queue_words[rd_index];
  wire [`SLEC_COPY_W-1:0] wr_kind = queue_kind[wr_index];
  wire [CH_W-1:0] wr_channel = queue_channel[wr_index];
  wire [6:0] wr_words = queue_words[wr_index];

  wire rd_from_bg = open_command && rd_kind == TRANSFER;
  wire wr_transfer = open_command && wr_kind == TRANSFER;

  wire copy_fg_write = copy_fg_ce && copy_fg_we;
  wire copy_write = copy_fg_write;
  wire transfer_last = copy_fg_write && wr_transfer && written_reg + 7'd1 == wr_words;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_ptr_reg  <= '0;
      start_ptr_reg <= '0;
      done_ptr_reg  <= '0;
      written_reg   <= '0;
    end else begin
      if (command_take) begin
        queue_kind[push_ptr_reg[QUEUE_W-1:0]] <= copy_cmd_kind;
        queue_channel[push_ptr_reg[QUEUE_W-1:0]] <= copy_cmd_channel;
        queue_slot[push_ptr_reg[QUEUE_W-1:0]] <= copy_cmd_slot;
        queue_words[push_ptr_reg[QUEUE_W-1:0]] <= command_clear ? 7'd0 : tail_words(copy_cmd_tail);
        push_ptr_reg <= push_ptr_reg + 1'b1;
      end
      if (copy_start) start_ptr_reg <= start_ptr_reg + 1'b1;
      if (copy_done) begin
        done_ptr_reg <= done_ptr_reg + 1'b1;
        written_reg  <= '0;
      end else if (copy_write) begin
        written_reg <= written_reg + 7'd1;
      end
    end
  end

  a_copy_start_owed :
  assert property (@(posedge clk) disable iff (off) copy_start |-> start_ptr_reg != push_ptr_reg);

  a_copy_done_whole :
  assert property (@(posedge clk) disable iff (off)
    copy_done |-> open_command && written_reg == wr_words);

  a_copy_write_owed :
  assert property (@(posedge clk) disable iff (off)
    copy_write |-> open_command && written_reg < wr_words);

  // ===========================================================================
  // Error injection
  // ===========================================================================
  // slec_mem makes a pending injection in the first cycle of IDLE, ahead of
  // every scrub visit, so the first model or history write after that cycle
  // is the injection write. No tag from slec_mem is needed to tell it apart.
  logic inject_armed_reg;
  logic inject_seen_reg;
  logic [7:0] head_reg;

  wire fg_write = fg_ram_ce && fg_ram_we;
  wire park_write = park_ram_ce && park_ram_we;
  wire [1:0] bg_write = bg_ram_ce & bg_ram_we;
  wire hist_write = hist_ram_ce && hist_ram_we;
  wire inject_now = inject_armed_reg && (fg_write || park_write || |bg_write || hist_write);

  wire [CH_W+WORD_W-1:0] inject_coef_addr = {inject_index[CH_W-1:0], inject_word[WORD_W-1:0]};
  wire inject_coef_range = 32'(inject_index) < NUM_CHANNELS && 32'(inject_word) < FG_WORDS;
  wire inject_slot_range = 32'(inject_index) < NUM_SLOTS && 32'(inject_word) < FG_WORDS;
  wire [HIST_AW-1:0] inject_hist_addr = HIST_AW'(32'(inject_index) * HIST_WORDS +
                                                 (32'(head_reg) + HIST_WORDS - 32'(inject_word)) % HIST_WORDS);
  wire [FG_S-1:0] inject_mask = (inject_first_en ? FG_S'(1) << inject_first : '0) |
                                (inject_second_en ? FG_S'(1) << inject_second : '0);

  wire inject_bg_hit = inject_word[0] ? bg_write[1] && bg_ram_addr[BG_AW+:BG_AW] ==
                                        {inject_index[SL_W-1:0], inject_word[WORD_W-1:1]}
                                      : bg_write[0] && bg_ram_addr[0+:BG_AW] ==
                                        {inject_index[SL_W-1:0], inject_word[WORD_W-1:1]};

  logic inject_hit;

  always_comb begin
    case (inject_mem)
      `SLEC_ECC_MEM_FG:
      inject_hit = fg_write && inject_coef_range && fg_ram_addr == inject_coef_addr;
      `SLEC_ECC_MEM_PARK:
      inject_hit = park_write && inject_coef_range && park_ram_addr == inject_coef_addr;
      `SLEC_ECC_MEM_BG: inject_hit = inject_slot_range && inject_bg_hit;
      default:
      inject_hit = hist_write && 32'(inject_word) < HIST_WORDS && hist_ram_addr == inject_hist_addr;
    endcase
  end

  wire fg_inject_write = inject_now && inject_mem == `SLEC_ECC_MEM_FG && fg_write;
  wire park_inject_write = inject_now && inject_mem == `SLEC_ECC_MEM_PARK && park_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_armed_reg <= 1'b0;
      inject_seen_reg  <= 1'b0;
    end else begin
      if (enter_idle && inject_valid) begin
        inject_armed_reg <= 1'b1;
      end else if (inject_now || seq_process_start) begin
        inject_armed_reg <= 1'b0;
      end
      if (!inject_valid) begin
        inject_seen_reg <= 1'b0;
      end else if (inject_now) begin
        inject_seen_reg <= 1'b1;
      end
    end
  end

  a_inject_target :
  assert property (@(posedge clk) disable iff (off)
    inject_now |-> inject_hit && !in_process && !in_boundary);

  a_inject_landed :
  assert property (@(posedge clk) disable iff (off) inject_done |-> inject_seen_reg || inject_now);

  // ---------------------------------------------------------------------------
  // Foreground memory
  // ---------------------------------------------------------------------------
  // A shadow of every stored word written since reset. A write other than a
  // transfer or the injection is a scrub write, which must keep the decoded
  // word of a known word with no double error and store it clean.
  logic [FG_S-1:0] fg_shadow[NUM_CHANNELS*FG_WORDS];
  logic [NUM_CHANNELS*FG_WORDS-1:0] fg_known_reg;

  wire fg_scrub_write = fg_write && !copy_fg_write && !fg_inject_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fg_known_reg <= '0;
    end else if (fg_write) begin
      fg_known_reg[fg_ram_addr] <= 1'b1;
    end
    if (fg_write) fg_shadow[fg_ram_addr] <= fg_ram_wdata;
  end

  wire [32*FG_CODES-1:0] fg_old_data;
  wire [   FG_CODES-1:0] fg_old_uncorrectable;
  wire [32*FG_CODES-1:0] fg_new_data;
  wire [   FG_CODES-1:0] fg_new_corrected;
  wire [   FG_CODES-1:0] fg_new_uncorrectable;

  slec_ecc_dec #(
      .CODES(FG_CODES)
  ) u_fg_old (
      .stored       (fg_shadow[fg_ram_addr]),
      .data         (fg_old_data),
      .corrected    (),
      .uncorrectable(fg_old_uncorrectable),
      .syndrome     ()
  );

  slec_ecc_dec #(
      .CODES(FG_CODES)
  ) u_fg_new (
      .stored       (fg_ram_wdata),
      .data         (fg_new_data),
      .corrected    (fg_new_corrected),
      .uncorrectable(fg_new_uncorrectable),
      .syndrome     ()
  );

  a_fg_write_in_boundary :
  assert property (@(posedge clk) disable iff (off) copy_fg_write |-> in_boundary);

  a_fg_write_by_transfer :
  assert property (@(posedge clk) disable iff (off) copy_fg_write |-> wr_transfer);

  a_fg_scrub_keeps :
  assert property (@(posedge clk) disable iff (off)
    fg_scrub_write |-> !in_process && !in_boundary && fg_known_reg[fg_ram_addr]
                       && fg_old_uncorrectable == '0 && fg_new_data == fg_old_data
                       && fg_new_corrected == '0 && fg_new_uncorrectable == '0);

  // Every word the replica reads is the decoded word of the last transfer
  // into it. A word holding a double error reads as zero and is left out
  // until a transfer rewrites it.
  logic [RD_LAT-1:0] fg_read_pending_reg;
  logic [CH_W+WORD_W-1:0] fg_read_addr_reg[RD_LAT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fg_read_pending_reg <= '0;
    end else begin
      fg_read_pending_reg <= {fg_read_pending_reg[RD_LAT-2:0], fg_coef_req_valid};
    end
    fg_read_addr_reg[0] <= {fg_coef_req_channel, fg_coef_req_word[WORD_W-1:0]};
    for (int stage = 1; stage < RD_LAT; stage++) begin
      fg_read_addr_reg[stage] <= fg_read_addr_reg[stage-1];
    end
  end

  wire [CH_W+WORD_W-1:0] fg_read_addr = fg_read_addr_reg[RD_LAT-1];
  wire [32*FG_CODES-1:0] fg_read_data;
  wire [   FG_CODES-1:0] fg_read_uncorrectable;

  slec_ecc_dec #(
      .CODES(FG_CODES)
  ) u_fg_read (
      .stored       (fg_shadow[fg_read_addr]),
      .data         (fg_read_data),
      .corrected    (),
      .uncorrectable(fg_read_uncorrectable),
      .syndrome     ()
  );

  a_fg_read_matches :
  assert property (@(posedge clk) disable iff (off)
    fg_coef_rsp_valid |-> fg_read_pending_reg[RD_LAT-1] && fg_known_reg[fg_read_addr]
                          && (fg_read_uncorrectable != '0 || fg_coef_rsp_data == fg_read_data));

  a_fg_write_order :
  assert property (@(posedge clk) disable iff (off)
    copy_fg_write |-> fg_ram_ce && fg_ram_we && fg_ram_addr == {wr_channel, written_reg[WORD_W-1:0]});

  a_fg_no_copy_read :
  assert property (@(posedge clk) disable iff (off) copy_fg_ce |-> copy_fg_we);

  // FG-valid rises only in the cycle after the last word of a transfer into
  // that channel, and falls only after a new call or tail change of it, or
  // after a reset. slec_mem clears the flags with a reset copy that falls
  // and rises with this checker's own, so after a one-cycle pulse the flags
  // fall in the first cycle in which the checks are on again.
  logic                    transfer_done_reg;
  logic [        CH_W-1:0] transfer_channel_reg;
  logic [NUM_CHANNELS-1:0] fgv_prev_reg;
  logic [NUM_CHANNELS-1:0] fgv_clear_mask_reg;

  always_ff @(posedge clk) begin
    transfer_done_reg    <= transfer_last;
    transfer_channel_reg <= wr_channel;
    fgv_prev_reg         <= fgv_bits;
    fgv_clear_mask_reg   <= rst_n ? '0 : '1;
    if (init_valid) fgv_clear_mask_reg[init_index] <= 1'b1;
    if (apply_reset) fgv_clear_mask_reg[apply_channel] <= 1'b1;
  end

  wire [NUM_CHANNELS-1:0] fgv_rise = fgv_bits & ~fgv_prev_reg;
  wire [NUM_CHANNELS-1:0] fgv_fall = ~fgv_bits & fgv_prev_reg;
  wire [NUM_CHANNELS-1:0] fgv_set_mask = transfer_done_reg ? (NUM_CHANNELS'(1) << transfer_channel_reg) : '0;

  a_fgv_set_by_transfer :
  assert property (@(posedge clk) disable iff (off)
    fgv_rise != '0 |-> (fgv_rise & ~fgv_set_mask) == '0 && phase_prev_reg == `SLEC_PHASE_BOUNDARY);

  a_fgv_clear_by_reset :
  assert property (@(posedge clk) disable iff (off) (fgv_fall & ~fgv_clear_mask_reg) == '0);

  // ---------------------------------------------------------------------------
  // Park and background memories
  // ---------------------------------------------------------------------------
  // Park is written by sweep 7 and read by sweep 0 of a warm slot, both for
  // the channel that holds the slot. A park write reaches the RAM two cycles
  // after its request, once it has been rounded.
  a_park_write_holder :
  assert property (@(posedge clk) disable iff (off)
    bg_coef_wr_valid && bg_coef_wr_park |-> in_process && stream_named_reg[bg_coef_wr_channel]
                                            && stream_slot_reg[bg_coef_wr_channel] == bg_coef_wr_slot);

  a_warm_read_holder :
  assert property (@(posedge clk) disable iff (off)
    bg_coef_rd_req_valid && bg_coef_rd_req_warm |-> in_process
                                                    && stream_named_reg[bg_coef_rd_req_channel]
                                                    && stream_slot_reg[bg_coef_rd_req_channel] == bg_coef_rd_req_slot);

  logic              park_write1_reg;
  logic              park_write2_reg;
  logic [  CH_W-1:0] park_channel1_reg;
  logic [  CH_W-1:0] park_channel2_reg;
  logic [WORD_W-1:0] park_word1_reg;
  logic [WORD_W-1:0] park_word2_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      park_write1_reg <= 1'b0;
      park_write2_reg <= 1'b0;
    end else begin
      park_write1_reg <= bg_coef_wr_valid && bg_coef_wr_park;
      park_write2_reg <= park_write1_reg;
    end
    park_channel1_reg <= bg_coef_wr_channel;
    park_channel2_reg <= park_channel1_reg;
    park_word1_reg    <= bg_coef_wr_word[WORD_W-1:0];
    park_word2_reg    <= park_word1_reg;
  end

  a_park_write_region :
  assert property (@(posedge clk) disable iff (off)
    park_write && in_process |-> park_write2_reg && park_ram_addr == {park_channel2_reg, park_word2_reg});

  // Writes outside PROCESS are the scrubber's or the injection, as for the
  // foreground memory
  logic [FG_S-1:0] park_shadow[NUM_CHANNELS*FG_WORDS];
  logic [NUM_CHANNELS*FG_WORDS-1:0] park_known_reg;

  wire park_scrub_write = park_write && !in_process && !park_inject_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      park_known_reg <= '0;
    end else if (park_write) begin
      park_known_reg[park_ram_addr] <= 1'b1;
    end
    if (park_write) park_shadow[park_ram_addr] <= park_ram_wdata;
  end

  wire [32*FG_CODES-1:0] park_old_data;
  wire [   FG_CODES-1:0] park_old_uncorrectable;
  wire [32*FG_CODES-1:0] park_new_data;
  wire [   FG_CODES-1:0] park_new_corrected;
  wire [   FG_CODES-1:0] park_new_uncorrectable;

  slec_ecc_dec #(
      .CODES(FG_CODES)
  ) u_park_old (
      .stored       (park_shadow[park_ram_addr]),
      .data         (park_old_data),
      .corrected    (),
      .uncorrectable(park_old_uncorrectable),
      .syndrome     ()
  );

  slec_ecc_dec #(
      .CODES(FG_CODES)
  ) u_park_new (
      .stored       (park_ram_wdata),
      .data         (park_new_data),
      .corrected    (park_new_corrected),
      .uncorrectable(park_new_uncorrectable),
      .syndrome     ()
  );

  a_park_scrub_keeps :
  assert property (@(posedge clk) disable iff (off)
    park_scrub_write |-> !in_boundary && park_known_reg[park_ram_addr]
                         && park_old_uncorrectable == '0 && park_new_data == park_old_data
                         && park_new_corrected == '0 && park_new_uncorrectable == '0);

  // An injection inverts exactly the named stored bits of a known word
  a_inject_bits :
  assert property (@(posedge clk) disable iff (off)
    fg_inject_write || park_inject_write
    |-> (!fg_inject_write || !fg_known_reg[fg_ram_addr]
         || fg_ram_wdata == (fg_shadow[fg_ram_addr] ^ inject_mask))
        && (!park_inject_write || !park_known_reg[park_ram_addr]
            || park_ram_wdata == (park_shadow[park_ram_addr] ^ inject_mask)));

  a_park_write_taken :
  assert property (@(posedge clk) disable iff (off) park_write2_reg |-> park_ram_ce && park_ram_we);

  genvar b;
  generate
    for (b = 0; b < 2; b++) begin : g_bank
      wire [  SL_W-1:0] bank_slot = bg_ram_addr[b*BG_AW+WORD_W-1+:SL_W];
      wire [WORD_W-1:0] bank_word = {bg_ram_addr[b*BG_AW+:WORD_W-1], 1'(b)};
      wire              bank_copy = copy_bg_ce[b];

      a_bg_copy_read_region :
      assert property (@(posedge clk) disable iff (off)
        bank_copy |-> bg_ram_ce[b] && !bg_ram_we[b] && rd_from_bg
                      && bank_slot == rd_slot && 7'(bank_word) < rd_words);

      a_bg_write_owner :
      assert property (@(posedge clk) disable iff (off)
        bg_write[b] && !inject_now |-> in_process && !bank_copy);
    end
  endgenerate

  // ===========================================================================
  // Background engine against the slot stream
  // ===========================================================================
  a_bg_read_slot :
  assert property (@(posedge clk) disable iff (off)
    bg_coef_rd_req_valid |-> in_process && stream_named_reg[bg_run_channel]
                             && stream_slot_reg[bg_run_channel] == bg_coef_rd_req_slot);

  a_bg_write_slot :
  assert property (@(posedge clk) disable iff (off)
    bg_coef_wr_valid |-> in_process && stream_named_reg[bg_run_channel]
                         && stream_slot_reg[bg_run_channel] == bg_coef_wr_slot);

  a_bg_valid_slot :
  assert property (@(posedge clk) disable iff (off)
    bg_bgv_set_valid |-> stream_named_reg[bg_run_channel]
                         && stream_slot_reg[bg_run_channel] == bg_bgv_set_slot);

  a_bg_history_channel :
  assert property (@(posedge clk) disable iff (off)
    bg_hist_req_valid && bg_hist_req_ready |-> stream_occupied_reg[bg_prefetch_slot]
                                               && stream_channel_reg[bg_prefetch_slot] == bg_hist_req_channel);

  a_bg_send_in_channel :
  assert property (@(posedge clk) disable iff (off)
    bg_sin_req_valid && bg_sin_req_ready |-> stream_occupied_reg[bg_prefetch_slot]
                                             && stream_channel_reg[bg_prefetch_slot] == bg_sin_req_channel);

  a_bg_level_channel :
  assert property (@(posedge clk) disable iff (off)
    bg_fst_valid |-> stream_occupied_reg[bg_run_slot] && stream_channel_reg[bg_run_slot] == bg_fst_channel
                     && bg_run_channel == bg_fst_channel);

  // ===========================================================================
  // History commit
  // ===========================================================================
  logic               commit_active_reg;
  logic [     CH_W:0] commit_next_reg;
  logic               commit_write_reg;
  logic [   CH_W-1:0] commit_channel_reg;

  wire                commit_take = hist_wr_valid && hist_wr_ready;
  wire  [        7:0] head_next = (32'(head_reg) == HIST_WORDS - 1) ? 8'd0 : head_reg + 8'd1;
  wire  [HIST_AW-1:0] commit_addr = HIST_AW'(32'(commit_channel_reg) * HIST_WORDS + 32'(head_next));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_active_reg <= 1'b0;
      commit_next_reg   <= '0;
      commit_write_reg  <= 1'b0;
      head_reg          <= '0;
    end else begin
      commit_write_reg <= commit_take;
      if (seq_hist_start) begin
        commit_active_reg <= 1'b1;
        commit_next_reg   <= '0;
      end else if (commit_take) begin
        commit_next_reg <= commit_next_reg + 1'b1;
      end
      if (hist_advance) begin
        commit_active_reg <= 1'b0;
        head_reg          <= head_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit_take) commit_channel_reg <= hist_wr_channel;
  end

  a_commit_order :
  assert property (@(posedge clk) disable iff (off)
    commit_take |-> commit_active_reg && commit_next_reg == {1'b0, hist_wr_channel});

  a_commit_whole :
  assert property (@(posedge clk) disable iff (off)
    hist_advance |-> commit_active_reg && 32'(commit_next_reg) == NUM_CHANNELS);

  a_hist_write_channel :
  assert property (@(posedge clk) disable iff (off)
    hist_write && !inject_now |-> commit_write_reg && hist_ram_addr == commit_addr);

  a_hist_write_taken :
  assert property (@(posedge clk) disable iff (off)
    commit_write_reg |-> hist_ram_ce && hist_ram_we);

endmodule


bind slec_top slec_top_invariants #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_TAPS    (NUM_TAPS),
    .NUM_SLOTS   (NUM_SLOTS)
) u_invariants (
    .clk                   (clk),
    .rst_n                 (u_sched.rst_n_local[0]),
    .seq_phase             (seq_phase),
    .seq_process_start     (seq_process_start),
    .seq_boundary_start    (seq_boundary_start),
    .seq_frame_lost        (seq_frame_lost),
    .seq_hist_start        (seq_hist_start),
    .init_valid            (init_valid),
    .init_index            (init_index),
    .apply_valid           (apply_valid),
    .apply_channel         (apply_channel),
    .apply_cfg             (apply_cfg),
    .apply_new_call        (apply_new_call),
    .apply_tail_change     (apply_tail_change),
    .grant_valid           (grant_valid),
    .grant_channel         (grant_channel),
    .grant_slot            (grant_slot),
    .release_valid         (release_valid),
    .release_channel       (release_channel),
    .release_slot          (release_slot),
    .slot_valid            (slot_valid),
    .slot_ready            (slot_ready),
    .slot_index            (slot_index),
    .slot_channel          (slot_channel),
    .slot_occupied         (slot_occupied),
    .slot_last             (slot_last),
    .xfer_done             (xfer_done),
    .xfer_req_valid        (xfer_req_valid),
    .xfer_req_ready        (xfer_req_ready),
    .xfer_req_channel      (xfer_req_channel),
    .xfer_req_slot         (xfer_req_slot),
    .xfer_req_tail         (xfer_req_tail),
    .copy_cmd_valid        (copy_cmd_valid),
    .copy_cmd_ready        (copy_cmd_ready),
    .copy_cmd_kind         (copy_cmd_kind),
    .copy_cmd_channel      (copy_cmd_channel),
    .copy_cmd_slot         (copy_cmd_slot),
    .copy_cmd_tail         (copy_cmd_tail),
    .copy_done             (copy_done),
    .eval_write            (u_xfer.pass_write),
    .eval_channel          (u_xfer.s5_channel_reg),
    .eval_end              (u_xfer.s5_end_reg),
    .eval_qualify          (u_xfer.s5_qualify),
    .eval_request          (u_xfer.s5_xfer),
    .hist_wr_valid         (hist_wr_valid),
    .hist_wr_ready         (hist_wr_ready),
    .hist_wr_channel       (hist_wr_channel),
    .hist_advance          (hist_advance),
    .bg_coef_rd_req_valid  (bg_coef_rd_req_valid),
    .bg_coef_rd_req_slot   (bg_coef_rd_req_slot),
    .bg_coef_rd_req_warm   (bg_coef_rd_req_warm),
    .bg_coef_rd_req_channel(bg_coef_rd_req_channel),
    .bg_coef_wr_valid      (bg_coef_wr_valid),
    .bg_coef_wr_slot       (bg_coef_wr_slot),
    .bg_coef_wr_word       (bg_coef_wr_word),
    .bg_coef_wr_park       (bg_coef_wr_park),
    .bg_coef_wr_channel    (bg_coef_wr_channel),
    .bg_bgv_set_valid      (bg_bgv_set_valid),
    .bg_bgv_set_slot       (bg_bgv_set_slot),
    .bg_hist_req_valid     (bg_hist_req_valid),
    .bg_hist_req_ready     (bg_hist_req_ready),
    .bg_hist_req_channel   (bg_hist_req_channel),
    .bg_sin_req_valid      (bg_sin_req_valid),
    .bg_sin_req_ready      (bg_sin_req_ready),
    .bg_sin_req_channel    (bg_sin_req_channel),
    .bg_fst_valid          (bg_fst_valid),
    .bg_fst_channel        (bg_fst_channel),
    .bg_run_slot           (u_bg.run_slot_reg),
    .bg_run_channel        (u_bg.run_channel_reg),
    .bg_prefetch_slot      (u_bg.pf_slot_reg),
    .copy_start            (u_mem.u_copy.start),
    .copy_fg_ce            (u_mem.copy_fg_ce),
    .copy_fg_we            (u_mem.copy_fg_we),
    .copy_bg_ce            (u_mem.copy_bg_ce),
    .fg_ram_ce             (u_mem.fg_ce),
    .fg_ram_we             (u_mem.fg_we),
    .fg_ram_addr           (u_mem.fg_addr),
    .fg_ram_wdata          (u_mem.u_fg_ram.wdata),
    .park_ram_ce           (u_mem.park_ce),
    .park_ram_we           (u_mem.park_we),
    .park_ram_addr         (u_mem.park_addr),
    .park_ram_wdata        (u_mem.u_park_ram.wdata),
    .bg_ram_ce             (u_mem.bg_ce),
    .bg_ram_we             (u_mem.bg_we),
    .bg_ram_addr           (u_mem.bg_addr),
    .hist_ram_ce           (u_mem.hist_ce),
    .hist_ram_we           (u_mem.hist_we),
    .hist_ram_addr         (u_mem.hist_addr),
    .fgv_bits              (u_mem.fgv_bits),
    .fg_coef_req_valid     (fg_coef_req_valid),
    .fg_coef_req_channel   (fg_coef_req_channel),
    .fg_coef_req_word      (fg_coef_req_word),
    .fg_coef_rsp_valid     (fg_coef_rsp_valid),
    .fg_coef_rsp_data      (fg_coef_rsp_data),
    .inject_valid          (inject_valid),
    .inject_mem            (inject_mem),
    .inject_index          (inject_index),
    .inject_word           (inject_word),
    .inject_first          (inject_first),
    .inject_first_en       (inject_first_en),
    .inject_second         (inject_second),
    .inject_second_en      (inject_second_en),
    .inject_done           (inject_done)
);

// -----------------------------------------------------------------------------
// Cover points across units
// -----------------------------------------------------------------------------
module slec_top_cover (
    input wire clk,
    input wire rst_n,
    input wire overrun,
    input wire nlp_done_held
);

  logic armed_reg = 1'b0;
  logic reset_was_low_reg = 1'b0;

  always @(posedge clk) begin
    reset_was_low_reg <= !rst_n;
    if (!rst_n && reset_was_low_reg) armed_reg <= 1'b1;
  end

  c_overrun_nlp_stall :
  cover property (@(posedge clk) disable iff (!rst_n || !armed_reg) overrun && nlp_done_held);

endmodule

bind slec_top slec_top_cover u_slec_top_cover (
    .clk          (clk),
    .rst_n        (u_sched.rst_n_local[0]),
    .overrun      (u_sched.u_seq.seq_overrun),
    .nlp_done_held(u_nlp.done_pending_reg && !u_nlp.frames_empty)
);
