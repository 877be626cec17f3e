// =============================================================================
// slec_mem_checker.sv
// Assertions for the memory unit
// =============================================================================

`include "slec_defs.vh"

module slec_mem_checker #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_TAPS     = 1024,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS)
) (
    input logic clk,
    input logic rst_n,

    input logic [`SLEC_PHASE_W-1:0] seq_phase,

    // Ports
    input logic                         hist_wr_valid,
    input logic                         hist_wr_ready,
    input logic [             CH_W-1:0] hist_wr_channel,
    input logic [`SLEC_HIST_WORD_W-1:0] hist_wr_data,
    input logic                         hist_advance,
    input logic                         fg_fgv_req_valid,
    input logic                         fg_fgv_rsp_valid,
    input logic                         fg_coef_req_valid,
    input logic                         fg_coef_rsp_valid,
    input logic                         fg_hist_req_valid,
    input logic                         fg_hist_rsp_valid,
    input logic                         bg_hist_req_valid,
    input logic                         bg_hist_req_ready,
    input logic [             CH_W-1:0] bg_hist_req_channel,
    input logic [      `SLEC_LAG_W-1:0] bg_hist_req_lag,
    input logic                         bg_hist_rsp_valid,
    input logic                         bg_coef_rd_req_valid,
    input logic                         bg_coef_rd_req_parity,
    input logic                         bg_coef_rd_req_warm,
    input logic                         bg_coef_rd_rsp_valid,
    input logic                         bg_coef_wr_valid,
    input logic                         bg_coef_wr_parity,
    input logic                         bg_coef_wr_park,
    input logic [             CH_W-1:0] bg_coef_wr_channel,
    input logic [                  5:0] bg_coef_wr_word,
    input logic                         bg_parkv_set_valid,
    input logic [             CH_W-1:0] bg_parkv_set_channel,
    input logic [     `SLEC_TAIL_W-1:0] bg_parkv_set_tail,
    input logic                         parkv_clr_valid,
    input logic [             CH_W-1:0] parkv_clr_channel,
    input logic                         copy_cmd_valid,
    input logic                         copy_cmd_ready,
    input logic [     `SLEC_COPY_W-1:0] copy_cmd_kind,
    input logic [             CH_W-1:0] copy_cmd_channel,
    input logic [             SL_W-1:0] copy_cmd_slot,
    input logic [     `SLEC_TAIL_W-1:0] copy_cmd_tail,
    input logic                         rb_req_valid,
    input logic                         rb_req_ready,
    input logic [  `SLEC_RB_KIND_W-1:0] rb_req_kind,
    input logic [                  8:0] rb_req_index,
    input logic [  `SLEC_RB_ELEM_W-1:0] rb_req_element,
    input logic                         rb_rsp_valid,
    input logic                         mem_stat_valid,
    input logic                         mem_stat_ready,
    input logic [             CH_W-1:0] mem_stat_channel,
    input logic [                 31:0] mem_stat_value,

    // Memory controls
    // Only the address bits that name a region are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                           fg_ce,
    input logic [   $clog2(NUM_CHANNELS*NUM_TAPS/16)-1:0] fg_addr,
    input logic                                           park_ce,
    input logic                                           park_we,
    input logic [   $clog2(NUM_CHANNELS*NUM_TAPS/16)-1:0] park_addr,
    input logic                                           hist_ce,
    input logic                                           hist_we,
    input logic [$clog2(NUM_CHANNELS*(NUM_TAPS/8+1))-1:0] hist_addr,
    input logic [                                    1:0] bg_ce,
    input logic [    2*$clog2(NUM_SLOTS*NUM_TAPS/32)-1:0] bg_addr,
    input logic                                           fg_we,
    input logic [                  `SLEC_FG_STORED_W-1:0] fg_wdata,
    input logic [                  `SLEC_FG_STORED_W-1:0] fg_rdata,
    input logic [                  `SLEC_FG_STORED_W-1:0] park_wdata,
    input logic [                  `SLEC_FG_STORED_W-1:0] park_rdata,
    input logic [                                    1:0] bg_we,

    /* verilator lint_on UNUSEDSIGNAL */

    // Scrubber and injection
    input logic       scrub_fg_ce,
    input logic       scrub_park_ce,
    input logic       scrub_hist_ce,
    input logic [1:0] scrub_bg_ce,
    input logic       scrub_write,
    input logic       scrub_fg_read,
    input logic       scrub_park_read,
    input logic       inject_write,
    input logic       inject_read,
    input logic       scrub_hist_hold,
    input logic       readback_fg_ce,
    input logic       readback_park_ce,
    input logic       readback_hist_ce,
    input logic [1:0] readback_bg_ce,
    input logic       copy_fg_any,
    input logic       park_write2_valid,

    // Request stage
    input logic                           coef_valid1_reg,
    input logic [               CH_W-1:0] coef_channel1_reg,
    input logic                           fg_hist_valid1_reg,
    input logic [               CH_W-1:0] fg_hist_channel1_reg,
    input logic                           hist_write_valid1_reg,
    input logic [               CH_W-1:0] hist_write_channel1_reg,
    input logic                           bg_hist_valid1_reg,
    input logic [               CH_W-1:0] bg_hist_channel1_reg,
    input logic                           bg_read_valid1_reg,
    input logic                           bg_read_warm1_reg,
    input logic [               SL_W-1:0] bg_read_slot1_reg,
    input logic [               CH_W-1:0] bg_read_channel1_reg,
    input logic                           bg_read_bank1,
    input logic                           bg_write_valid1_reg,
    input logic [               SL_W-1:0] bg_write_slot1_reg,
    input logic                           bg_write_bank1,
    input logic                           bg_write_park1_reg,
    input logic [               CH_W-1:0] bg_write_channel1_reg,
    input logic [$clog2(NUM_TAPS/16)-1:0] bg_write_word1_reg,

    // Copy engine
    input logic                                copy_fg_ce,
    input logic                                copy_fg_we,
    input logic [CH_W+$clog2(NUM_TAPS/16)-1:0] copy_fg_addr,
    input logic [                         1:0] copy_bg_ce,
    input logic [SL_W+$clog2(NUM_TAPS/16)-2:0] copy_bg_addr,
    input logic                                copy_fgv_set_valid,
    input logic [                    CH_W-1:0] copy_fgv_set_channel,
    input logic                                copy_bgv_clr_valid,
    input logic [                    SL_W-1:0] copy_bgv_clr_slot,
    input logic                                copy_done,
    input logic                                copy_idle,

    // Copy engine state
    input logic [                                    2:0] copy_fifo_count,
    input logic [                                    1:0] copy_fifo_read,
    input logic [                                    1:0] copy_fifo_write,
    input logic [`SLEC_COPY_W+CH_W+SL_W+`SLEC_TAIL_W-1:0] copy_fifo_mem     [  4],
    input logic                                           copy_busy,
    input logic [                       `SLEC_TAIL_W+1:0] copy_word,
    input logic [                       `SLEC_TAIL_W+1:0] copy_words,
    input logic [                               CH_W-1:0] copy_channel,
    input logic [                               SL_W-1:0] copy_slot,
    input logic [                                    5:1] copy_stage_valid,
    input logic [                                    5:1] copy_stage_write,
    input logic [                                    5:1] copy_stage_last,
    input logic [                                    4:1] copy_stage_read,
    input logic [                               CH_W-1:0] copy_stage_channel[1:5],
    input logic [                $clog2(NUM_TAPS/16)-1:0] copy_stage_word   [1:5],

    // Flags
    input logic [NUM_CHANNELS-1:0] fgv_bits,
    input logic [NUM_CHANNELS-1:0] parkv_bits,
    input logic [   NUM_SLOTS-1:0] bgv_bits,
    input logic [NUM_SLOTS*`SLEC_TAIL_W-1:0] bg_tail_bits
);

  localparam FG_WORDS = NUM_TAPS / `SLEC_WORD_TAPS;
  localparam WORD_W = $clog2(FG_WORDS);
  localparam BG_ADDR_W = SL_W + WORD_W - 1;
  localparam HIST_WORDS = NUM_TAPS / `SLEC_FRAME_SAMPLES + 1;
  localparam READ_LATENCY = `SLEC_FG_RD_LAT;
  localparam BG_READ_LATENCY = `SLEC_BG_RD_LAT;

  // ---------------------------------------------------------------------------
  // Fixed latencies
  // ---------------------------------------------------------------------------
  // Counts cycles since the end of the last reset, so that the properties
  // looking back across a reset or the start of simulation stay quiet. Both
  // start known, because nothing else sets them before the first reset.
  // Reset copies start from random values, so arming waits for the reset to
  // be low at two edges in a row. Every copy shares the second sample.
  logic reset_was_low_reg = 1'b0;

  always @(posedge clk) begin
    reset_was_low_reg <= !rst_n;
  end

  /* verilator lint_off PROCASSINIT */
  int unsigned since_reset = 0;
  logic        seen_reset = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= 0;
      seen_reset  <= seen_reset || reset_was_low_reg;
    end else if (since_reset < 64) begin
      since_reset <= since_reset + 1;
    end
  end

  wire settled = seen_reset && rst_n && since_reset >= 8;

  a_fgv_latency :
  assert property (@(posedge clk) disable iff (!settled) fg_fgv_rsp_valid == $past(
      fg_fgv_req_valid, READ_LATENCY
  ));
  a_coef_latency :
  assert property (@(posedge clk) disable iff (!settled) fg_coef_rsp_valid == $past(
      fg_coef_req_valid, READ_LATENCY
  ));
  a_fg_hist_latency :
  assert property (@(posedge clk) disable iff (!settled) fg_hist_rsp_valid == $past(
      fg_hist_req_valid, READ_LATENCY
  ));
  a_bg_coef_latency :
  assert property (@(posedge clk) disable iff (!settled) bg_coef_rd_rsp_valid == $past(
      bg_coef_rd_req_valid, BG_READ_LATENCY
  ));
  a_bg_hist_latency :
  assert property (@(posedge clk) disable iff (!settled) bg_hist_rsp_valid == $past(
      bg_hist_req_valid && bg_hist_req_ready, READ_LATENCY
  ));

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_no_accept_in_reset :
  assert property (@(posedge clk)
    seen_reset && !rst_n |-> !hist_wr_ready && !bg_hist_req_ready && !rb_req_ready && !copy_cmd_ready);

  a_no_stat_in_reset :
  assert property (@(posedge clk) seen_reset && !rst_n |-> !mem_stat_valid);

  a_stat_stable :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    mem_stat_valid && !mem_stat_ready |=> mem_stat_valid && $stable(
      mem_stat_channel
  ) && $stable(
      mem_stat_value
  ));

  a_stat_flags_only :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    mem_stat_valid |-> (mem_stat_value & ~`SLEC_STATE_MASK_MEM) == 32'd0);

  a_hist_wr_stable :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    hist_wr_valid && !hist_wr_ready |=> hist_wr_valid && $stable(
      hist_wr_channel
  ) && $stable(
      hist_wr_data
  ));
  a_bg_hist_stable :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    bg_hist_req_valid && !bg_hist_req_ready |=> bg_hist_req_valid && $stable(
      bg_hist_req_channel
  ) && $stable(
      bg_hist_req_lag
  ));
  a_rb_stable :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    rb_req_valid && !rb_req_ready |=> rb_req_valid && $stable(
      rb_req_kind
  ) && $stable(
      rb_req_index
  ) && $stable(
      rb_req_element
  ));
  a_copy_stable :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    copy_cmd_valid && !copy_cmd_ready |=> copy_cmd_valid && $stable(
      copy_cmd_kind
  ) && $stable(
      copy_cmd_channel
  ) && $stable(
      copy_cmd_slot
  ) && $stable(
      copy_cmd_tail
  ));

  // One readback in flight, answered exactly once
  logic rb_open;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rb_open <= 1'b0;
    end else if (rb_req_valid && rb_req_ready) begin
      rb_open <= 1'b1;
    end else if (rb_rsp_valid) begin
      rb_open <= 1'b0;
    end
  end

  a_rb_one_open :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n) rb_open && !rb_rsp_valid |-> !rb_req_ready);
  a_rb_rsp_owed :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n) rb_rsp_valid |-> rb_open);

  // ---------------------------------------------------------------------------
  // Priority and phase rules
  // ---------------------------------------------------------------------------
  a_fg_hist_first :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    fg_hist_req_valid |-> !hist_wr_ready && !bg_hist_req_ready);
  a_fg_hist_not_in_commit :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    fg_hist_req_valid |-> seq_phase != `SLEC_PHASE_COMMIT);
  a_bg_hist_not_in_commit :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    bg_hist_req_ready |-> seq_phase != `SLEC_PHASE_COMMIT);
  a_advance_in_commit :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    hist_advance |-> seq_phase == `SLEC_PHASE_COMMIT);
  a_bg_banks_differ :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    bg_coef_rd_req_valid && bg_coef_wr_valid |-> bg_coef_rd_req_parity != bg_coef_wr_parity);

  // ---------------------------------------------------------------------------
  // Regions
  // ---------------------------------------------------------------------------
  a_fg_coef_region :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    coef_valid1_reg |-> fg_ce && fg_addr[CH_W+WORD_W-1:WORD_W] == coef_channel1_reg);

  function automatic logic in_hist_region(logic [CH_W-1:0] channel, int unsigned addr);
    int unsigned base = channel * HIST_WORDS;
    return addr >= base && addr < base + HIST_WORDS;
  endfunction

  a_fg_hist_region :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    fg_hist_valid1_reg |-> hist_ce && !hist_we && in_hist_region(
      fg_hist_channel1_reg, int'(hist_addr)
  ));
  a_hist_wr_region :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    !fg_hist_valid1_reg && hist_write_valid1_reg |-> hist_ce && hist_we && in_hist_region(
      hist_write_channel1_reg, int'(hist_addr)
  ));
  a_bg_hist_region :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    !fg_hist_valid1_reg && !hist_write_valid1_reg && bg_hist_valid1_reg |-> hist_ce && !hist_we
                                                && in_hist_region(
      bg_hist_channel1_reg, int'(hist_addr)
  ));
  a_fg_hist_no_write :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n) !(fg_hist_valid1_reg && hist_write_valid1_reg));

  a_bg_read_region :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    bg_read_valid1_reg && !bg_read_warm1_reg |-> bg_ce[bg_read_bank1] && bg_addr[bg_read_bank1*BG_ADDR_W+WORD_W-1+:SL_W] == bg_read_slot1_reg);
  a_bg_write_region :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    bg_write_valid1_reg |-> bg_ce[bg_write_bank1] && bg_addr[bg_write_bank1*BG_ADDR_W+WORD_W-1+:SL_W] == bg_write_slot1_reg);

  // ---------------------------------------------------------------------------
  // Park path
  // ---------------------------------------------------------------------------
  // The park word is rounded in stage 2 and written one cycle after its
  // background write.
  logic              park_write2_reg;
  logic [  CH_W-1:0] park_channel2_reg;
  logic [WORD_W-1:0] park_word2_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      park_write2_reg <= 1'b0;
    end else begin
      park_write2_reg <= bg_write_park1_reg;
    end
    park_channel2_reg <= bg_write_channel1_reg;
    park_word2_reg    <= bg_write_word1_reg;
  end

  a_park_write_in_process :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    bg_coef_wr_valid && bg_coef_wr_park |-> seq_phase == `SLEC_PHASE_PROCESS);
  a_warm_read_in_process :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    bg_coef_rd_req_valid && bg_coef_rd_req_warm |-> seq_phase == `SLEC_PHASE_PROCESS);
  a_park_write_region :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n || !settled)
    park_write2_reg |-> park_ce && park_we && park_addr == {park_channel2_reg, park_word2_reg});

  a_warm_read_region :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    bg_read_warm1_reg |-> park_ce && !park_we && park_addr[CH_W+WORD_W-1:WORD_W] == bg_read_channel1_reg);
  a_park_read_write_apart :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n) !(park_write2_reg && bg_read_warm1_reg));
  a_parkv_after_last_word :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n || !settled)
    bg_parkv_set_valid |-> $past(
      bg_coef_wr_valid && bg_coef_wr_park
  ) && $past(
      bg_coef_wr_channel
  ) == bg_parkv_set_channel && 32'($past(
      bg_coef_wr_word
  )) == 32'(bg_parkv_set_tail) * 4 - 1);

  // A path change clears park-valid at its apply beat and nothing else, so
  // a later warm read of the channel returns zero.
  a_parkv_clear_in_commit :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    parkv_clr_valid |-> seq_phase == `SLEC_PHASE_COMMIT);
  a_parkv_clear_taken :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    parkv_clr_valid |=> !parkv_bits[$past(
      parkv_clr_channel
  )]);

  // A transfer comes only from a slot that wrote its park region in the
  // PROCESS before it. FG-valid outlives park-valid only after a park clear,
  // until the next park-valid set or FG-valid clear of the channel.
  logic [NUM_CHANNELS-1:0] park_cleared_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      park_cleared_reg <= '0;
    end else begin
      park_cleared_reg <= park_cleared_reg & fgv_bits & ~parkv_bits;
      if (parkv_clr_valid) park_cleared_reg[parkv_clr_channel] <= 1'b1;
    end
  end

  a_fgv_set_needs_parkv :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    copy_fgv_set_valid |-> parkv_bits[copy_fgv_set_channel]);
  a_fgv_needs_parkv :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    (fgv_bits & ~parkv_bits & ~park_cleared_reg) == '0);

  // ---------------------------------------------------------------------------
  // Copy engine
  // ---------------------------------------------------------------------------
  localparam MAX_TAIL = NUM_TAPS / 64;
  localparam QUEUE = 16;

  wire copy_any = copy_fg_ce || (|copy_bg_ce);

  a_copy_in_boundary :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    copy_any || copy_bgv_clr_valid |-> seq_phase == `SLEC_PHASE_BOUNDARY);
  a_copy_cmd_in_boundary :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    copy_cmd_valid |-> seq_phase == `SLEC_PHASE_BOUNDARY);
  a_copy_tail_legal :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    copy_cmd_valid |-> copy_cmd_tail >= 1 && int'(copy_cmd_tail) <= MAX_TAIL);
  a_copy_idle_in_boundary_end :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n) $past(
      seq_phase
  ) == `SLEC_PHASE_BOUNDARY && seq_phase !=
  `SLEC_PHASE_BOUNDARY
  |-> $past(
      copy_idle
  ));
  a_copy_no_engine_fg :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    !(copy_fg_ce && coef_valid1_reg));
  a_copy_no_engine_bg :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    !((|copy_bg_ce) && (bg_read_valid1_reg || bg_write_valid1_reg)));
  a_copy_fg_write_only :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n) copy_fg_ce |-> copy_fg_we);

  // Accepted commands, oldest first. Writes belong to the oldest TRANSFER
  // not yet written, and clears to the oldest CLEAR not yet made.
  logic [`SLEC_COPY_W-1:0] q_kind[QUEUE];
  logic [CH_W-1:0] q_channel[QUEUE];
  logic [SL_W-1:0] q_slot[QUEUE];
  logic [6:0] q_words[QUEUE];
  logic q_made[QUEUE];
  logic q_source[QUEUE];
  logic [`SLEC_TAIL_W-1:0] q_source_tail[QUEUE];
  int unsigned q_head;
  int unsigned q_tail;
  int unsigned w_ptr;
  int unsigned c_ptr;
  int unsigned written;

  wire copy_write = copy_fg_ce && copy_fg_we;
  wire [CH_W-1:0] w_channel = q_channel[w_ptr%QUEUE];
  wire [6:0] w_words = q_words[w_ptr%QUEUE];
  wire w_owed = w_ptr < q_tail && q_kind[w_ptr%QUEUE] != `SLEC_COPY_CLEAR;
  wire w_last = written + 1 == int'(w_words);
  wire c_owed = c_ptr < q_tail && q_kind[c_ptr%QUEUE] == `SLEC_COPY_CLEAR;

  // Next TRANSFER and next CLEAR at or after a queue position
  function automatic int unsigned next_of(int unsigned from, logic clear, int unsigned limit);
    int unsigned index = from;
    for (int i = 0; i < QUEUE; i++) begin
      if (index < limit && (q_kind[index%QUEUE] == `SLEC_COPY_CLEAR) != clear) index++;
    end
    return index;
  endfunction

  // A CLEAR of the slot accepted and not yet made
  function automatic logic clear_owed(logic [SL_W-1:0] slot);
    for (int i = 0; i < QUEUE; i++) begin
      if (q_head + i < q_tail && q_kind[(q_head+i)%QUEUE] == `SLEC_COPY_CLEAR &&
          !q_made[(q_head+i)%QUEUE] && q_slot[(q_head+i)%QUEUE] == slot)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_head  <= 0;
      q_tail  <= 0;
      w_ptr   <= 0;
      c_ptr   <= 0;
      written <= 0;
    end else begin
      automatic int unsigned tail_next;
      automatic int unsigned w_next;
      automatic int unsigned c_next;
      tail_next = q_tail;
      w_next = next_of(w_ptr, 1'b0, q_tail);
      c_next = next_of(c_ptr, 1'b1, q_tail);
      if (copy_cmd_valid && copy_cmd_ready) begin
        q_kind[q_tail%QUEUE]    <= copy_cmd_kind;
        q_channel[q_tail%QUEUE] <= copy_cmd_channel;
        q_slot[q_tail%QUEUE]    <= copy_cmd_slot;
        q_words[q_tail%QUEUE]   <= 7'(copy_cmd_tail) * 4;
        q_made[q_tail%QUEUE]    <= 1'b0;
        q_source[q_tail%QUEUE]  <= bgv_bits[copy_cmd_slot] && !clear_owed(copy_cmd_slot);
        q_source_tail[q_tail%QUEUE] <= bg_tail_bits[copy_cmd_slot*`SLEC_TAIL_W+:`SLEC_TAIL_W];
        tail_next = q_tail + 1;
      end
      if (copy_write) begin
        if (w_last) begin
          q_made[w_ptr%QUEUE] <= 1'b1;
          w_next = next_of(w_ptr + 1, 1'b0, q_tail);
          written <= 0;
        end else begin
          written <= written + 1;
        end
      end
      if (copy_bgv_clr_valid) begin
        q_made[c_ptr%QUEUE] <= 1'b1;
        c_next = next_of(c_ptr + 1, 1'b1, q_tail);
      end
      if (copy_done) q_head <= q_head + 1;
      q_tail <= tail_next;
      w_ptr  <= w_next;
      c_ptr  <= c_next;
    end
  end

  a_copy_write_owed :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n) copy_write |-> w_owed);
  a_copy_fg_write_region :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    copy_write |-> copy_fg_addr == {w_channel, WORD_W'(written)});
  a_copy_fgv_after_whole_transfer :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    copy_fgv_set_valid |-> copy_write && w_last && copy_fgv_set_channel == w_channel);
  a_copy_clear_owed :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    copy_bgv_clr_valid |-> c_owed && copy_bgv_clr_slot == q_slot[c_ptr%QUEUE]);
  a_copy_done_in_order :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    copy_done |-> q_head < q_tail && q_made[q_head%QUEUE]);
  a_copy_idle_means_done :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    copy_idle |-> q_head == q_tail);

  // Reads of a running copy stay in the slots of the TRANSFERs in the queue
  function automatic logic queued_slot(logic [SL_W-1:0] slot);
    for (int i = 0; i < QUEUE; i++) begin
      if (q_head + i < q_tail && q_kind[(q_head+i)%QUEUE] !=
          `SLEC_COPY_CLEAR
          && q_slot[(q_head+i)%QUEUE] == slot)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  a_copy_bg_read_region :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n) (|copy_bg_ce) |-> queued_slot(
      copy_bg_addr[SL_W+WORD_W-2:WORD_W-1]
  ));

  // ---------------------------------------------------------------------------
  // Copy engine state against the accepted commands
  // ---------------------------------------------------------------------------
  // The command of each pipeline stage is found by counting the last beats
  // older than it. Stage 0 is the TRANSFER that issues reads.
  int unsigned stage_command  [6];
  int unsigned fifo_first;
  logic        copy_fifo_ok;
  logic        copy_made_ok;
  logic        copy_stages_ok;

  function automatic logic command_matches(int unsigned number,
                                           logic [`SLEC_COPY_W+CH_W+SL_W+`SLEC_TAIL_W-1:0] entry);
    return entry == {q_kind[number%QUEUE], q_channel[number%QUEUE], q_slot[number%QUEUE],
                     `SLEC_TAIL_W'(q_words[number%QUEUE] / 4)};
  endfunction

  always_comb begin
    automatic logic [5:0] valid = {copy_stage_valid, copy_busy};
    automatic logic [5:0] write = {copy_stage_write, 1'b1};
    automatic logic [5:0] last = {copy_stage_last, 1'b0};
    automatic int unsigned word[6];
    automatic logic [CH_W-1:0] channel[6];

    word[0] = int'(copy_word);
    channel[0] = copy_channel;
    for (int k = 1; k < 6; k++) begin
      word[k] = int'(copy_stage_word[k]);
      channel[k] = copy_stage_channel[k];
    end
    stage_command[5] = q_head + int'(copy_done);
    for (int k = 5; k > 0; k--) stage_command[k-1] = stage_command[k] + int'(valid[k] && last[k]);
    fifo_first = q_tail - int'(copy_fifo_count);

    // Queued commands
    copy_fifo_ok = copy_fifo_count <= 4 && copy_fifo_write == copy_fifo_read + copy_fifo_count[1:0];
    for (int i = 0; i < 4; i++) begin
      if (i < int'(copy_fifo_count)) begin
        copy_fifo_ok &= command_matches(fifo_first + i, copy_fifo_mem[2'(int'(copy_fifo_read)+i)]);
        copy_fifo_ok &= !q_made[(fifo_first+i)%QUEUE];
      end
    end

    // A CLEAR is made as it starts, a TRANSFER with its last write. The loop
    // is bounded by QUEUE because a forced fault can wrap the FIFO count and
    // put fifo_first far beyond q_head.
    copy_made_ok = 1'b1;
    for (int i = 0; i < QUEUE; i++) begin
      automatic int unsigned number = q_head + i;
      if (number < fifo_first) begin
        copy_made_ok &= q_made[number%QUEUE] ==
            (q_kind[number%QUEUE] == `SLEC_COPY_CLEAR || (copy_done && number == q_head));
      end
    end

    // Issue and pipeline stages
    copy_stages_ok = !copy_busy || (q_kind[stage_command[0]%QUEUE] != `SLEC_COPY_CLEAR &&
        copy_words == q_words[stage_command[0]%QUEUE] && copy_word < copy_words &&
        copy_slot == q_slot[stage_command[0]%QUEUE]);
    for (int k = 0; k < 6; k++) begin
      automatic int unsigned number = stage_command[k];
      if (valid[k] && !write[k]) begin
        copy_stages_ok &= q_kind[number%QUEUE] == `SLEC_COPY_CLEAR && last[k];
      end
      if (valid[k] && write[k]) begin
        copy_stages_ok &= q_kind[number%QUEUE] != `SLEC_COPY_CLEAR;
        copy_stages_ok &= channel[k] == q_channel[number%QUEUE];
        copy_stages_ok &= word[k] < int'(q_words[number%QUEUE]);
        if (k > 0) copy_stages_ok &= last[k] == (word[k] + 1 == int'(q_words[number%QUEUE]));
        if (k > 0 && !last[k])
          copy_stages_ok &= valid[k-1] && write[k-1] && word[k-1] == word[k] + 1;
        if (k < 5 && word[k] != 0) copy_stages_ok &= valid[k+1] && write[k+1] && !last[k+1];
      end
    end
    if (copy_busy && copy_word == 0) copy_stages_ok &= !valid[1];
  end

  a_copy_work_in_boundary :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    copy_fifo_count != 0 || copy_busy || copy_stage_valid != 0 || copy_done
    |-> seq_phase == `SLEC_PHASE_BOUNDARY);
  a_copy_commands_in_engine :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    q_tail - q_head <= 9 && stage_command[0] + int'(copy_busy) == fifo_first);
  a_copy_queue_matches :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n) copy_fifo_ok);
  a_copy_made_matches :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n) copy_made_ok);
  a_copy_stages_match :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n) copy_stages_ok);
  // A TRANSFER reads the background exactly when BG-valid of its slot was
  // set at acceptance and no CLEAR of that slot was owed ahead of it
  a_copy_source_order :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    copy_stage_valid[4] && copy_stage_write[4] |-> copy_stage_read[4] ==
      (q_source[stage_command[4]%QUEUE] &&
       int'(copy_stage_word[4]) < 4 * int'(q_source_tail[stage_command[4]%QUEUE])));

  // Progress while commands are owed
  int unsigned copy_stall;

  always_ff @(posedge clk) begin
    if (!rst_n || q_head == q_tail || copy_write || copy_bgv_clr_valid || copy_done) begin
      copy_stall <= 0;
    end else begin
      copy_stall <= copy_stall + 1;
    end
  end

  a_copy_progress :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n) copy_stall < 8);

  a_copy_written_matches :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    (written == 0 || (copy_stage_valid[5] && copy_stage_write[5] &&
                      int'(copy_stage_word[5]) == written)) &&
    (!(copy_stage_valid[5] && copy_stage_write[5]) || (w_ptr == stage_command[5] && w_owed)));

  // ---------------------------------------------------------------------------
  // Scrubber and injection
  // ---------------------------------------------------------------------------
  localparam FG_S = `SLEC_FG_STORED_W;
  localparam FG_W = `SLEC_FG_WORD_W;
  localparam FG_ADDR_W = CH_W + WORD_W;

  wire maint_any = scrub_fg_ce || scrub_park_ce || scrub_hist_ce || (|scrub_bg_ce);

  a_maint_in_idle_or_commit :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    maint_any |-> seq_phase == `SLEC_PHASE_IDLE || seq_phase == `SLEC_PHASE_COMMIT);

  // Lowest priority: an access is made only where no other requester asks
  a_maint_fg_last :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    scrub_fg_ce |-> !coef_valid1_reg && !copy_fg_any && !readback_fg_ce);
  a_maint_park_last :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    scrub_park_ce |-> !park_write2_valid && !bg_read_warm1_reg && !readback_park_ce);
  a_maint_hist_last :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    scrub_hist_ce |-> !fg_hist_valid1_reg && !hist_write_valid1_reg && !bg_hist_valid1_reg
                      && !readback_hist_ce);
  a_maint_bg_last :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    (|scrub_bg_ce) |-> (scrub_bg_ce & (readback_bg_ce | copy_bg_ce)) == 2'b00
                       && !bg_read_valid1_reg && !bg_write_valid1_reg);

  // Every write of the foreground and park memories belongs to its owner: a
  // copy, a park write, a scrub write-back or an injection
  a_fg_write_owned :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n || !settled)
    fg_ce && fg_we |-> copy_fg_any || (scrub_fg_ce && scrub_write));
  a_park_write_owned :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n || !settled)
    park_ce && park_we |-> park_write2_valid || (scrub_park_ce && scrub_write));
  a_hist_write_owned :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n || !settled)
    hist_ce && hist_we |-> hist_write_valid1_reg && !fg_hist_valid1_reg || (scrub_hist_ce && inject_write));
  a_bg_write_owned :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n || !settled)
    (|bg_we) |-> bg_write_valid1_reg || ((|scrub_bg_ce) && inject_write));

  // The history commit waits while an injection into history is open, so it
  // neither passes nor meets it
  logic inject_hist_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_hist_open <= 1'b0;
    end else if (scrub_hist_ce && inject_read) begin
      inject_hist_open <= 1'b1;
    end else if (scrub_hist_ce && inject_write) begin
      inject_hist_open <= 1'b0;
    end
  end

  a_inject_hist_alone :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    inject_hist_open |-> !hist_wr_ready && !(hist_ce && hist_we && !scrub_hist_ce));
  a_inject_hist_hold :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    inject_hist_open |-> scrub_hist_hold);

  // A scrub write-back leaves the decoded word as the scrub read found it,
  // with fresh check bits, and nothing else writes the word in between
  logic                 scrub_fg_pipe       [1:3];
  logic                 scrub_park_pipe     [1:3];
  logic [FG_ADDR_W-1:0] scrub_fg_addr_pipe  [1:3];
  logic [FG_ADDR_W-1:0] scrub_park_addr_pipe[1:3];
  logic                 scrub_fg_open;
  logic                 scrub_park_open;
  logic [FG_ADDR_W-1:0] scrub_fg_addr;
  logic [FG_ADDR_W-1:0] scrub_park_addr;
  logic [     FG_S-1:0] scrub_fg_raw;
  logic [     FG_S-1:0] scrub_park_raw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_fg_pipe   <= '{default: 1'b0};
      scrub_park_pipe <= '{default: 1'b0};
      scrub_fg_open   <= 1'b0;
      scrub_park_open <= 1'b0;
    end else begin
      scrub_fg_pipe   <= '{scrub_fg_read, scrub_fg_pipe[1], scrub_fg_pipe[2]};
      scrub_park_pipe <= '{scrub_park_read, scrub_park_pipe[1], scrub_park_pipe[2]};
      if (scrub_fg_pipe[3]) begin
        scrub_fg_open <= 1'b1;
        scrub_fg_addr <= scrub_fg_addr_pipe[3];
        scrub_fg_raw  <= fg_rdata;
      end else if (scrub_fg_ce && scrub_write) begin
        scrub_fg_open <= 1'b0;
      end
      if (scrub_park_pipe[3]) begin
        scrub_park_open <= 1'b1;
        scrub_park_addr <= scrub_park_addr_pipe[3];
        scrub_park_raw  <= park_rdata;
      end else if (scrub_park_ce && scrub_write) begin
        scrub_park_open <= 1'b0;
      end
    end
    scrub_fg_addr_pipe   <= '{fg_addr, scrub_fg_addr_pipe[1], scrub_fg_addr_pipe[2]};
    scrub_park_addr_pipe <= '{park_addr, scrub_park_addr_pipe[1], scrub_park_addr_pipe[2]};
  end

  wire [FG_W-1:0] fg_written_data;
  wire [FG_W-1:0] fg_found_data;
  wire [FG_W-1:0] park_written_data;
  wire [FG_W-1:0] park_found_data;
  wire [7:0] fg_written_flags;
  wire [7:0] park_written_flags;
  wire [7:0] fg_found_bad;
  wire [7:0] park_found_bad;

  slec_ecc_dec #(
      .CODES(`SLEC_FG_CODES)
  ) u_fg_written (
      .stored       (fg_wdata),
      .data         (fg_written_data),
      .corrected    (fg_written_flags),
      .uncorrectable(),
      .syndrome     ()
  );
  slec_ecc_dec #(
      .CODES(`SLEC_FG_CODES)
  ) u_fg_found (
      .stored       (scrub_fg_raw),
      .data         (fg_found_data),
      .corrected    (),
      .uncorrectable(fg_found_bad),
      .syndrome     ()
  );
  slec_ecc_dec #(
      .CODES(`SLEC_FG_CODES)
  ) u_park_written (
      .stored       (park_wdata),
      .data         (park_written_data),
      .corrected    (park_written_flags),
      .uncorrectable(),
      .syndrome     ()
  );
  slec_ecc_dec #(
      .CODES(`SLEC_FG_CODES)
  ) u_park_found (
      .stored       (scrub_park_raw),
      .data         (park_found_data),
      .corrected    (),
      .uncorrectable(park_found_bad),
      .syndrome     ()
  );

  a_scrub_fg_keeps_word :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    scrub_fg_ce && scrub_write && !inject_write |-> scrub_fg_open && fg_addr == scrub_fg_addr &&
      fg_found_bad == 8'd0 && fg_written_flags == 8'd0 && fg_written_data == fg_found_data &&
      fg_wdata[31:0] == fg_written_data[31:0]);
  a_scrub_park_keeps_word :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    scrub_park_ce && scrub_write && !inject_write |-> scrub_park_open &&
      park_addr == scrub_park_addr && park_found_bad == 8'd0 && park_written_flags == 8'd0 &&
      park_written_data == park_found_data);
  a_scrub_fg_alone :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    scrub_fg_open && fg_ce && fg_we && !scrub_fg_ce |-> fg_addr != scrub_fg_addr);
  a_scrub_park_alone :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    scrub_park_open && park_ce && park_we && !scrub_park_ce |-> park_addr != scrub_park_addr);

  // A foreground read in the cycle after a write of its address returns the
  // written word, as readback after the last write of a transfer must
  logic                 fg_written_reg;
  logic [FG_ADDR_W-1:0] fg_written_addr_reg;
  logic [     FG_S-1:0] fg_written_word_reg;
  logic                 fg_raw_pipe         [1:3];
  logic [     FG_S-1:0] fg_raw_word_pipe    [1:3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fg_written_reg <= 1'b0;
      fg_raw_pipe    <= '{default: 1'b0};
    end else begin
      fg_written_reg <= fg_ce && fg_we;
      fg_raw_pipe <= '{
          fg_ce && !fg_we && fg_written_reg && fg_addr == fg_written_addr_reg,
          fg_raw_pipe[1],
          fg_raw_pipe[2]
      };
    end
    fg_written_addr_reg <= fg_addr;
    fg_written_word_reg <= fg_wdata;
    fg_raw_word_pipe    <= '{fg_written_word_reg, fg_raw_word_pipe[1], fg_raw_word_pipe[2]};
  end

  a_fg_read_after_write :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    fg_raw_pipe[3] |-> fg_rdata == fg_raw_word_pipe[3]);

  // The bank rule holds at the macros
  a_bg_bank_rule_macro :
  assert property (@(posedge clk) disable iff (!seen_reset || !rst_n)
    bg_read_valid1_reg && !bg_read_warm1_reg && bg_write_valid1_reg |-> bg_read_bank1 != bg_write_bank1);

endmodule


bind slec_mem slec_mem_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_TAPS    (NUM_TAPS),
    .NUM_SLOTS   (NUM_SLOTS),
    .CH_W        (CH_W),
    .SL_W        (SL_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n_local[RESET_UNIT]),
    .seq_phase(seq_phase),
    .hist_wr_valid(hist_wr_valid),
    .hist_wr_ready(hist_wr_ready),
    .hist_wr_channel(hist_wr_channel),
    .hist_wr_data(hist_wr_data),
    .hist_advance(hist_advance),
    .fg_fgv_req_valid(fg_fgv_req_valid),
    .fg_fgv_rsp_valid(fg_fgv_rsp_valid),
    .fg_coef_req_valid(fg_coef_req_valid),
    .fg_coef_rsp_valid(fg_coef_rsp_valid),
    .fg_hist_req_valid(fg_hist_req_valid),
    .fg_hist_rsp_valid(fg_hist_rsp_valid),
    .bg_hist_req_valid(bg_hist_req_valid),
    .bg_hist_req_ready(bg_hist_req_ready),
    .bg_hist_req_channel(bg_hist_req_channel),
    .bg_hist_req_lag(bg_hist_req_lag),
    .bg_hist_rsp_valid(bg_hist_rsp_valid),
    .bg_coef_rd_req_valid(bg_coef_rd_req_valid),
    .bg_coef_rd_req_parity(bg_coef_rd_req_word[0]),
    .bg_coef_rd_req_warm(bg_coef_rd_req_warm),
    .bg_coef_rd_rsp_valid(bg_coef_rd_rsp_valid),
    .bg_coef_wr_valid(bg_coef_wr_valid),
    .bg_coef_wr_parity(bg_coef_wr_word[0]),
    .bg_coef_wr_park(bg_coef_wr_park),
    .bg_coef_wr_channel(bg_coef_wr_channel),
    .bg_coef_wr_word(bg_coef_wr_word),
    .bg_parkv_set_valid(bg_parkv_set_valid),
    .bg_parkv_set_channel(bg_parkv_set_channel),
    .bg_parkv_set_tail(tail_bits[bg_parkv_set_channel*`SLEC_TAIL_W+:`SLEC_TAIL_W]),
    .parkv_clr_valid(parkv_clr_valid),
    .parkv_clr_channel(parkv_clr_channel),
    .copy_cmd_valid(copy_cmd_valid),
    .copy_cmd_ready(copy_cmd_ready),
    .copy_cmd_kind(copy_cmd_kind),
    .copy_cmd_channel(copy_cmd_channel),
    .copy_cmd_slot(copy_cmd_slot),
    .copy_cmd_tail(copy_cmd_tail),
    .rb_req_valid(rb_req_valid),
    .rb_req_ready(rb_req_ready),
    .rb_req_kind(rb_req_kind),
    .rb_req_index(rb_req_index),
    .rb_req_element(rb_req_element),
    .rb_rsp_valid(rb_rsp_valid),
    .mem_stat_valid(mem_stat_valid),
    .mem_stat_ready(mem_stat_ready),
    .mem_stat_channel(mem_stat_channel),
    .mem_stat_value(mem_stat_value),
    .fg_ce(fg_ce),
    .fg_addr(fg_addr),
    .park_ce(park_ce),
    .park_we(park_we),
    .park_addr(park_addr),
    .hist_ce(hist_ce),
    .hist_we(hist_we),
    .hist_addr(hist_addr),
    .bg_ce(bg_ce),
    .bg_addr(bg_addr),
    .fg_we(fg_we),
    .fg_wdata(fg_wdata),
    .fg_rdata(fg_rdata),
    .park_wdata(park_wdata),
    .park_rdata(park_rdata),
    .bg_we(bg_we),
    .scrub_fg_ce(scrub_fg_ce),
    .scrub_park_ce(scrub_park_ce),
    .scrub_hist_ce(scrub_hist_ce),
    .scrub_bg_ce(scrub_bg_ce),
    .scrub_write(scrub_write),
    .scrub_fg_read(scrub_fg_read),
    .scrub_park_read(scrub_park_read),
    .inject_write(u_scrub.inject_write_issue),
    .inject_read(u_scrub.inject_read_issue),
    .scrub_hist_hold(scrub_hist_hold),
    .readback_fg_ce(readback_fg_ce),
    .readback_park_ce(readback_park_ce),
    .readback_hist_ce(readback_hist_ce),
    .readback_bg_ce(readback_bg_ce),
    .copy_fg_any(copy_fg_ce),
    .park_write2_valid(park_write_valid2_reg),
    .coef_valid1_reg(coef_valid1_reg),
    .coef_channel1_reg(coef_channel1_reg),
    .fg_hist_valid1_reg(fg_hist_valid1_reg),
    .fg_hist_channel1_reg(fg_hist_channel1_reg),
    .hist_write_valid1_reg(hist_write_valid1_reg),
    .hist_write_channel1_reg(hist_write_channel1_reg),
    .bg_hist_valid1_reg(bg_hist_valid1_reg),
    .bg_hist_channel1_reg(bg_hist_channel1_reg),
    .bg_read_valid1_reg(bg_read_valid1_reg),
    .bg_read_warm1_reg(bg_read_warm1_reg),
    .bg_read_slot1_reg(bg_read_slot1_reg),
    .bg_read_channel1_reg(bg_read_channel1_reg),
    .bg_read_bank1(bg_read_word1_reg[0]),
    .bg_write_valid1_reg(bg_write_valid1_reg),
    .bg_write_slot1_reg(bg_write_slot1_reg),
    .bg_write_bank1(bg_write_word1_reg[0]),
    .bg_write_park1_reg(bg_write_park1_reg),
    .bg_write_channel1_reg(bg_write_channel1_reg),
    .bg_write_word1_reg(bg_write_word1_reg),
    .copy_fg_ce(copy_fg_ce),
    .copy_fg_we(copy_fg_we),
    .copy_fg_addr(copy_fg_addr),
    .copy_bg_ce(copy_bg_ce),
    .copy_bg_addr(copy_bg_addr),
    .copy_fgv_set_valid(copy_fgv_set_valid),
    .copy_fgv_set_channel(copy_fgv_set_channel),
    .copy_bgv_clr_valid(copy_bgv_clr_valid),
    .copy_bgv_clr_slot(copy_bgv_clr_slot),
    .copy_done(copy_done),
    .copy_fifo_count(u_copy.fifo_count_reg),
    .copy_fifo_read(u_copy.fifo_read_reg),
    .copy_fifo_write(u_copy.fifo_write_reg),
    .copy_fifo_mem(u_copy.fifo_mem),
    .copy_busy(u_copy.busy_reg),
    .copy_word(u_copy.word_reg),
    .copy_words(u_copy.words_reg),
    .copy_channel(u_copy.channel_reg),
    .copy_slot(u_copy.slot_reg),
    .copy_stage_valid({
      u_copy.valid5_reg, u_copy.valid4_reg, u_copy.valid3_reg, u_copy.valid2_reg, u_copy.valid1_reg
    }),
    .copy_stage_write({
      u_copy.write5_reg, u_copy.write4_reg, u_copy.write3_reg, u_copy.write2_reg, u_copy.write1_reg
    }),
    .copy_stage_last({
      u_copy.last5_reg, u_copy.last4_reg, u_copy.last3_reg, u_copy.last2_reg, u_copy.last1_reg
    }),
    .copy_stage_read({u_copy.read4_reg, u_copy.read3_reg, u_copy.read2_reg, u_copy.read1_reg}),
    .copy_stage_channel(
    '{
        u_copy.channel1_reg,
        u_copy.channel2_reg,
        u_copy.channel3_reg,
        u_copy.channel4_reg,
        u_copy.channel5_reg
    }
    ),
    .copy_stage_word(
    '{u_copy.word1_reg, u_copy.word2_reg, u_copy.word3_reg, u_copy.word4_reg, u_copy.word5_reg}
    ),
    .copy_idle(copy_idle),
    .fgv_bits(fgv_bits),
    .parkv_bits(parkv_bits),
    .bgv_bits(bgv_bits),
    .bg_tail_bits(bg_tail_bits)
);

// -----------------------------------------------------------------------------
// Cover points of the copy engine
// -----------------------------------------------------------------------------
module slec_mem_cover #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_SLOTS    = 256,
    parameter CH_W         = 9,
    parameter SL_W         = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                    warm_read,
    input wire                    park_write,
    input wire [        CH_W-1:0] warm_channel,
    input wire [        SL_W-1:0] warm_slot,
    input wire [        CH_W-1:0] park_channel,
    input wire [NUM_CHANNELS-1:0] fgv_bits,
    input wire [NUM_CHANNELS-1:0] parkv_bits,
    input wire [   NUM_SLOTS-1:0] bgv_bits
);

  logic armed_reg = 1'b0;
  logic reset_was_low_reg = 1'b0;

  always @(posedge clk) begin
    reset_was_low_reg <= !rst_n;
    if (!rst_n && reset_was_low_reg) armed_reg <= 1'b1;
  end

  wire off = !rst_n || !armed_reg;

  // Slots whose BG-valid bit has been set since reset
  reg [NUM_SLOTS-1:0] used_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      used_reg <= used_reg | bgv_bits;
    end
  end

  c_warm_unused_slot :
  cover property (@(posedge clk) disable iff (off)
    warm_read && fgv_bits[warm_channel] && !used_reg[warm_slot] && !bgv_bits[warm_slot]);

  c_warm_from_park :
  cover property (@(posedge clk) disable iff (off) warm_read && parkv_bits[warm_channel]);

  c_park_valid_foreground :
  cover property (@(posedge clk) disable iff (off) park_write && fgv_bits[park_channel]);

  c_warm_after_path_change :
  cover property (@(posedge clk) disable iff (off)
    warm_read && fgv_bits[warm_channel] && !parkv_bits[warm_channel]);

endmodule

bind slec_mem slec_mem_cover #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_SLOTS   (NUM_SLOTS),
    .CH_W        (CH_W),
    .SL_W        (SL_W)
) u_slec_mem_cover (
    .clk         (clk),
    .rst_n       (rst_n_local[RESET_UNIT]),
    .warm_read   (bg_coef_rd_req_valid && bg_coef_rd_req_warm),
    .park_write  (bg_coef_wr_valid && bg_coef_wr_park),
    .warm_channel(bg_coef_rd_req_channel),
    .warm_slot   (bg_coef_rd_req_slot),
    .park_channel(bg_coef_wr_channel),
    .fgv_bits    (fgv_bits),
    .parkv_bits  (parkv_bits),
    .bgv_bits    (bgv_bits)
);
