// =============================================================================
// slec_csr_checker.sv
// APB, pass and stream assertions for slec_csr
// =============================================================================

`include "slec_defs.vh"

module slec_csr_checker #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_TAPS     = 1024,
    parameter NUM_SLOTS    = 256,
    parameter NUM_GROUPS   = 8,
    parameter COUNT_W      = 10,
    parameter CH_W         = 9
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          s_apb_psel,
    input wire                          s_apb_penable,
    input wire                          s_apb_pready,
    input wire                          s_apb_pslverr,
    input wire [                  17:0] s_apb_paddr,
    input wire                          s_apb_pwrite,
    input wire [                  31:0] s_apb_pwdata,
    input wire [                  31:0] s_apb_prdata,
    input wire                          init_valid,
    input wire                          init_busy,
    input wire                          seq_rx_start,
    input wire [                   1:0] seq_rx_rin_bank,
    input wire                          seq_apply_start,
    input wire [                   1:0] seq_apply_rin_bank,
    input wire                          rxcfg_valid,
    input wire [              CH_W-1:0] rxcfg_channel,
    input wire                          rxcfg_last,
    input wire                          apply_valid,
    input wire [              CH_W-1:0] apply_channel,
    input wire                          apply_last,
    input wire                          apply_done,
    input wire                          ev_valid,
    input wire                          ev_ready,
    input wire [                   8:0] ev_channel,
    input wire                          ev_stream,
    input wire [                   3:0] ev_code,
    input wire                          stat_valid,
    input wire                          stat_ready,
    input wire [              CH_W-1:0] stat_channel,
    input wire [                   2:0] stat_id,
    input wire [                  31:0] stat_value,
    input wire [                   5:0] source_valid,
    input wire [                   5:0] source_ready,
    input wire [     6*(CH_W+3+32)-1:0] source_payload,
    input wire                          merged_valid,
    input wire                          merged_ready,
    input wire [         CH_W+3+32-1:0] merged_payload,
    input wire [                   2:0] update_level,
    input wire                          update_enqueue,
    input wire                          update_pop,
    input wire                          update_room,
    input wire                          rb_req_valid,
    input wire                          rb_req_ready,
    input wire [                   1:0] rb_req_kind,
    input wire [                   8:0] rb_req_index,
    input wire [                  10:0] rb_req_element,
    input wire                          rb_rsp_valid,
    input wire                          rb_rsp_error,
    input wire                          rb_waiting,
    input wire                          inject_valid,
    input wire [                   1:0] inject_mem,
    input wire [                   8:0] inject_index,
    input wire [                   7:0] inject_word,
    input wire [                   8:0] inject_first,
    input wire                          inject_first_en,
    input wire [                   8:0] inject_second,
    input wire                          inject_second_en,
    input wire                          inject_done,
    input wire                          ecc_clear_valid,
    input wire [                   3:0] ecc_clear_mask,
    input wire                          rx_wait,
    input wire                          apply_wait,
    input wire                          pass_active,
    input wire                          pass_kind,
    input wire                          pass_drained,
    input wire                          acc_grant,
    input wire [                   5:0] event_level,
    input wire                          count_write,
    input wire                          count_issue,
    input wire                          stat_write,
    input wire                          stat_issue,
    input wire [      NUM_GROUPS*9-1:0] group_reserve,
    input wire [NUM_GROUPS*COUNT_W-1:0] enabled_count,
    input wire                          ctrl_commit,
    input wire [              CH_W-1:0] init_index,
    input wire [                  15:0] quantum_frames,
    input wire [                   7:0] span_largest_code
);

  localparam [CH_W-1:0] LAST = NUM_CHANNELS - 1;

  // Checks start with the first reset, because state before it is random
  // Reset copies start from random values, so arming waits for the reset to
  // be low at two edges in a row. Every copy shares the second sample.
  logic reset_was_low_reg = 1'b0;

  always @(posedge clk) begin
    reset_was_low_reg <= !rst_n;
  end

  logic armed = 1'b0;

  always @(posedge clk) begin
    armed <= armed || (!rst_n && reset_was_low_reg);
  end


  // -------------------------------------------------------------------------
  // APB
  // -------------------------------------------------------------------------
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        s_apb_pready |-> s_apb_psel && s_apb_penable);
  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) s_apb_pslverr |-> s_apb_pready);
  a_pready_init :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) init_busy |-> !s_apb_pready);
  a_pready_reset :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |=> !s_apb_pready);
  a_init_valid_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) init_valid |-> init_busy);

  // -------------------------------------------------------------------------
  // Sequencer contract and passes
  // -------------------------------------------------------------------------
  a_no_start_in_init :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        init_busy |-> !seq_rx_start && !seq_apply_start);
  a_rx_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) seq_rx_start |-> seq_rx_rin_bank != 2'd3);
  a_apply_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        seq_apply_start |-> seq_apply_rin_bank != 2'd3);
  a_rx_not_stacked :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) seq_rx_start |-> !rx_wait);
  a_apply_not_stacked :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) seq_apply_start |-> !apply_wait);
  a_rx_not_running :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        seq_rx_start |-> !(pass_active && pass_kind == 1'b0));
  a_apply_not_running :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        seq_apply_start |-> !(pass_active && pass_kind == 1'b1));
  a_one_pass :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !(rxcfg_valid && apply_valid));
  a_rx_sequence :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        rxcfg_valid && !rxcfg_last |=> rxcfg_valid && rxcfg_channel == $past(
      rxcfg_channel
  ) + 1'b1);
  a_rx_last :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        rxcfg_valid |-> rxcfg_last == (rxcfg_channel == LAST));
  a_apply_sequence :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        apply_valid && !apply_last |=> apply_valid && apply_channel == $past(
      apply_channel
  ) + 1'b1);
  a_apply_last :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        apply_valid |-> apply_last == (apply_channel == LAST));
  a_apply_done :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) apply_last |=> apply_done);
  a_grant_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        acc_grant |-> pass_drained && !pass_active);

  // -------------------------------------------------------------------------
  // Streams hold while stalled
  // -------------------------------------------------------------------------
  a_ev_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        ev_valid && !ev_ready |=> ev_valid && $stable(
      {ev_channel, ev_stream, ev_code}
  ));
  a_ev_channel :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        ev_valid && ev_code >= 4'd1 && ev_code <= 4'd4 |-> ev_channel < NUM_CHANNELS);
  a_stat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        stat_valid && !stat_ready |=> stat_valid && $stable(
      {stat_channel, stat_id, stat_value}
  ));
  a_merged_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        merged_valid && !merged_ready |=> merged_valid && $stable(
      merged_payload
  ));
  a_merged_one :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $onehot0(source_ready));
  a_merged_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        (source_ready & ~source_valid) == 6'd0);

  genvar source;
  generate
    for (source = 0; source < 6; source = source + 1) begin : g_source
      a_source_hold :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
            source_valid[source] && !source_ready[source] |=>
            source_valid[source] && $stable(
          source_payload[source*(CH_W+35)+:CH_W+35]
      ));
    end
  endgenerate

  a_rb_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        rb_req_valid && !rb_req_ready |=>
        rb_req_valid && $stable(
      {rb_req_kind, rb_req_index, rb_req_element}
  ));
  a_rb_response :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rb_rsp_valid |-> rb_waiting);

  a_rb_error :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        rb_rsp_valid && rb_rsp_error && rb_waiting |=> s_apb_pslverr && s_apb_prdata == 32'd0);

  // -------------------------------------------------------------------------
  // Error injection request
  // -------------------------------------------------------------------------
  localparam [17:0] INJECT_CTRL = `SLEC_REG_INJECT_CTRL;
  localparam [17:0] ECC_CLEAR = `SLEC_REG_ECC_CLEAR;

  localparam [9:0] CHANNEL_LIMIT = NUM_CHANNELS;
  localparam [9:0] SLOT_LIMIT = NUM_SLOTS;
  localparam [8:0] CODE_WORD_LIMIT = NUM_TAPS / 16;
  localparam [8:0] HIST_WORD_LIMIT = NUM_TAPS / 8 + 1;

  wire inject_payload_ok;
  wire [9:0] index_limit = (inject_mem == `SLEC_ECC_MEM_BG) ? SLOT_LIMIT : CHANNEL_LIMIT;
  wire [8:0] word_limit = (inject_mem == `SLEC_ECC_MEM_HIST) ? HIST_WORD_LIMIT : CODE_WORD_LIMIT;
  wire [9:0] bit_limit = (inject_mem == `SLEC_ECC_MEM_BG) ? 10'd`SLEC_BG_STORED_W :
        (inject_mem == `SLEC_ECC_MEM_HIST) ? 10'd`SLEC_HIST_STORED_W : 10'd`SLEC_FG_STORED_W;

  assign inject_payload_ok = ({1'b0, inject_index} < index_limit) &&
        ({1'b0, inject_word} < word_limit) &&
        (!inject_first_en || {1'b0, inject_first} < bit_limit) &&
        (!inject_second_en || {1'b0, inject_second} < bit_limit);

  wire ctrl_done = s_apb_pready && s_apb_paddr == INJECT_CTRL;

  a_inject_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        inject_valid && !inject_done |=> inject_valid && $stable(
      {
        inject_mem,
        inject_index,
        inject_word,
        inject_first,
        inject_first_en,
        inject_second,
        inject_second_en
      }
  ));
  a_inject_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) inject_done |-> inject_valid);
  a_inject_done_ends :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        inject_valid && inject_done |=> !inject_valid);
  a_inject_target :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        inject_valid |-> inject_payload_ok);
  a_inject_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        !inject_valid ##1 inject_valid |->
        ctrl_done && s_apb_pwrite && s_apb_pwdata[0] && !s_apb_pslverr);
  a_inject_busy_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        ctrl_done && s_apb_pwrite && s_apb_pwdata[0] && $past(
      inject_valid
  ) |-> s_apb_pslverr);
  a_inject_busy_read :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        ctrl_done && !s_apb_pwrite |-> s_apb_prdata == {31'd0, $past(
      inject_valid
  )});
  a_inject_reset :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |=> !inject_valid);

  // -------------------------------------------------------------------------
  // Error log clear
  // -------------------------------------------------------------------------
  a_clear_write :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        ecc_clear_valid |-> s_apb_pready && s_apb_pwrite && !s_apb_pslverr &&
        s_apb_paddr == ECC_CLEAR && ecc_clear_mask == s_apb_pwdata[3:0]);
  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        ecc_clear_valid |=> !ecc_clear_valid);
  a_clear_reset :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |=> !ecc_clear_valid);

  // -------------------------------------------------------------------------
  // Internal invariants
  // -------------------------------------------------------------------------
  a_event_level :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) event_level <= 6'd32);
  a_count_port :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !(count_write && count_issue));
  a_stat_port :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !(stat_write && stat_issue));

  // -------------------------------------------------------------------------
  // Update event queue
  // -------------------------------------------------------------------------
  a_update_level :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) update_level <= 3'd4);
  a_update_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        update_enqueue && !update_pop |-> update_level < 3'd4);
  a_update_room :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        merged_valid && merged_ready |-> update_room);

  // -------------------------------------------------------------------------
  // Group sharing rule
  // -------------------------------------------------------------------------
  function automatic int reserve_total(input logic [NUM_GROUPS*9-1:0] reserve);
    int total = 0;
    for (int g = 0; g < NUM_GROUPS; g++) total += int'(reserve[g*9+:9]);
    return total;
  endfunction

  function automatic int count_total(input logic [NUM_GROUPS*COUNT_W-1:0] count);
    int total = 0;
    for (int g = 0; g < NUM_GROUPS; g++) total += int'(count[g*COUNT_W+:COUNT_W]);
    return total;
  endfunction

  function automatic int share_total(input logic [NUM_GROUPS*9-1:0] reserve,
                                     input logic [NUM_GROUPS*COUNT_W-1:0] count);
    int total = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      int doubled = 2 * int'(reserve[g*9+:9]);
      int enabled = int'(count[g*COUNT_W+:COUNT_W]);
      total += (doubled > enabled) ? doubled : enabled;
    end
    return total;
  endfunction

  a_share_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) share_total(
      group_reserve, enabled_count
  ) <= 2 * NUM_SLOTS);
  a_reserve_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) reserve_total(
      group_reserve
  ) <= NUM_SLOTS);
  a_count_total :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) count_total(
      enabled_count
  ) <= NUM_CHANNELS);
  a_count_init :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) init_busy |=> count_total(
      enabled_count
  ) == 0);
  a_count_source :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
        !init_busy && !ctrl_commit |=> $stable(
      enabled_count
  ));

  // -------------------------------------------------------------------------
  // Transfer rule
  // -------------------------------------------------------------------------
  // The checker keeps ENABLE and the transfer span (D + 1) x M / 8 of every
  // channel from the init stream and the accepted APB writes, and no accepted
  // write may leave an enabled channel whose span exceeds QUANTUM. The
  // QUANTUM output takes an accepted write at the edge that raises PREADY.
  localparam [10:0] SPAN_RESET = 11'd64;
  localparam [17:0] QUANTUM_ADDR = `SLEC_REG_QUANTUM;

  logic        shadow_enable[NUM_CHANNELS];
  logic [10:0] shadow_span  [NUM_CHANNELS];

  function automatic logic [10:0] xfer_span(input logic [31:0] xfer);
    logic [10:0] intervals = {7'd0, xfer[23:20]} + 11'd1;
    logic [10:0] interval_frames = 11'd8 << xfer[17:16];
    return 11'(intervals * interval_frames);
  endfunction

  function automatic int shadow_largest();
    int largest = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (shadow_enable[c] && int'(shadow_span[c]) > largest) largest = int'(shadow_span[c]);
    end
    return largest;
  endfunction

  wire accepted = s_apb_pready && s_apb_pwrite && !s_apb_pslverr;
  wire channel_write = accepted && s_apb_paddr[17:16] == 2'd1;
  wire [CH_W-1:0] write_channel = s_apb_paddr[CH_W+4:5];
  wire ctrl_accepted = channel_write && s_apb_paddr[4:2] == 3'd0;
  wire xfer_accepted = channel_write && s_apb_paddr[4:2] == 3'd2;
  wire quantum_accepted = accepted && s_apb_paddr == QUANTUM_ADDR;

  always @(posedge clk) begin
    if (init_valid) begin
      shadow_enable[init_index] <= 1'b0;
      shadow_span[init_index]   <= SPAN_RESET;
    end else begin
      if (ctrl_accepted) begin
        shadow_enable[write_channel] <= s_apb_pwdata[0];
      end
      if (xfer_accepted) begin
        shadow_span[write_channel] <= xfer_span(s_apb_pwdata);
      end
    end
  end

  a_transfer_enable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed || init_busy)
        ctrl_accepted && s_apb_pwdata[0] |-> shadow_span[write_channel] <= quantum_frames);
  a_transfer_span :
  assert property (@(posedge clk) disable iff (!rst_n || !armed || init_busy)
        xfer_accepted && shadow_enable[write_channel] |->
        xfer_span(
      s_apb_pwdata
  ) <= quantum_frames);
  a_transfer_quantum :
  assert property (@(posedge clk) disable iff (!rst_n || !armed || init_busy)
        quantum_accepted |-> shadow_largest() <= int'(quantum_frames));
  a_transfer_largest :
  assert property (@(posedge clk) disable iff (!rst_n || !armed || init_busy)
        {span_largest_code, 3'd0} <= quantum_frames);

endmodule

bind slec_csr slec_csr_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_TAPS    (NUM_TAPS),
    .NUM_SLOTS   (NUM_SLOTS),
    .NUM_GROUPS  (NUM_GROUPS),
    .COUNT_W     (COUNT_W),
    .CH_W        (CH_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n_local[RESET_UNIT]),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_prdata(s_apb_prdata),
    .init_valid(init_valid),
    .init_busy(init_busy),
    .seq_rx_start(seq_rx_start),
    .seq_rx_rin_bank(seq_rx_rin_bank),
    .seq_apply_start(seq_apply_start),
    .seq_apply_rin_bank(seq_apply_rin_bank),
    .rxcfg_valid(rxcfg_valid),
    .rxcfg_channel(rxcfg_channel),
    .rxcfg_last(rxcfg_last),
    .apply_valid(apply_valid),
    .apply_channel(apply_channel),
    .apply_last(apply_last),
    .apply_done(apply_done),
    .ev_valid(ev_valid),
    .ev_ready(ev_ready),
    .ev_channel(ev_channel),
    .ev_stream(ev_stream),
    .ev_code(ev_code),
    .stat_valid(stat_valid),
    .stat_ready(stat_ready),
    .stat_channel(stat_channel),
    .stat_id(stat_id),
    .stat_value(stat_value),
    .source_valid({
      tone_stat_valid, nlp_stat_valid, dtd_stat_valid, mem_stat_valid, xfer_stat_valid, stat_valid
    }),
    .source_ready({
      tone_stat_ready, nlp_stat_ready, dtd_stat_ready, mem_stat_ready, xfer_stat_ready, stat_ready
    }),
    .source_payload({
      tone_stat_channel,
      tone_stat_id,
      tone_stat_value,
      nlp_stat_channel,
      nlp_stat_id,
      nlp_stat_value,
      dtd_stat_channel,
      dtd_stat_id,
      dtd_stat_value,
      mem_stat_channel,
      mem_stat_id,
      mem_stat_value,
      xfer_stat_channel,
      xfer_stat_id,
      xfer_stat_value,
      stat_channel,
      stat_id,
      stat_value
    }),
    .merged_valid(merged_stat_valid),
    .merged_ready(merged_stat_ready),
    .merged_payload({merged_stat_channel, merged_stat_id, merged_stat_value}),
    .update_level(u_events.update_level_reg),
    .update_enqueue(u_events.update_enqueue),
    .update_pop(u_events.update_pop),
    .update_room(event_room),
    .rb_req_valid(rb_req_valid),
    .rb_req_ready(rb_req_ready),
    .rb_req_kind(rb_req_kind),
    .rb_req_index(rb_req_index),
    .rb_req_element(rb_req_element),
    .rb_rsp_valid(rb_rsp_valid),
    .rb_rsp_error(rb_rsp_error),
    .inject_valid(inject_valid),
    .inject_mem(inject_mem),
    .inject_index(inject_index),
    .inject_word(inject_word),
    .inject_first(inject_first),
    .inject_first_en(inject_first_en),
    .inject_second(inject_second),
    .inject_second_en(inject_second_en),
    .inject_done(inject_done),
    .ecc_clear_valid(ecc_clear_valid),
    .ecc_clear_mask(ecc_clear_mask),
    .rb_waiting(state_reg == STATE_RB_RSP),
    .rx_wait(u_cfg.rx_wait_reg),
    .apply_wait(u_cfg.apply_wait_reg),
    .pass_active(u_cfg.pass_active_reg),
    .pass_kind(u_cfg.pass_kind_reg),
    .pass_drained(u_cfg.pass_drained),
    .acc_grant(u_cfg.acc_grant),
    .event_level(u_events.level_reg),
    .count_write(u_stats.u_count_rmw.write_valid_reg),
    .count_issue(u_stats.u_count_rmw.issue),
    .stat_write(u_stats.u_stat_rmw.write_valid_reg),
    .stat_issue(u_stats.u_stat_rmw.issue),
    .group_reserve(reserve_reg),
    .enabled_count(enabled_count_reg),
    .ctrl_commit(ctrl_commit),
    .init_index(init_index),
    .quantum_frames(quantum_frames),
    .span_largest_code(span_largest_code)
);
