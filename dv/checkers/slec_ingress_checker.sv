// =============================================================================
// slec_ingress_checker.sv
// Assertions for slec_ingress and its stream receivers
// =============================================================================

module slec_ingress_checker #(
    parameter CH_W = 9
) (
    input logic            clk,
    input logic            rst_n,
    input logic            port_rst_n,
    input logic            init_busy,
    input logic            s_axis_rin_tready,
    input logic            s_axis_sin_tready,
    input logic            seq_tick,
    input logic            rx_busy,
    input logic            rx_done,
    input logic            hist_wr_valid,
    input logic            hist_wr_ready,
    input logic [CH_W-1:0] hist_wr_channel,
    input logic [   127:0] hist_wr_data,
    input logic            hist_advance,
    input logic            hist_done,
    input logic            fg_sin_rsp_valid,
    input logic            bg_sin_rsp_valid,
    input logic            ev_valid,
    input logic            ev_ready,
    input logic [     8:0] ev_channel,
    input logic            ev_stream,
    input logic [     3:0] ev_code,
    input logic            rin_tvalid,
    input logic            rin_tlast,
    input logic [    31:0] rin_tdata,
    input logic [     8:0] rin_tuser,
    input logic            sin_tvalid,
    input logic            sin_tlast,
    input logic [    31:0] sin_tdata,
    input logic [     8:0] sin_tuser,
    input logic            seq_hist_start,
    input logic            seq_rx_start,
    input logic            rxcfg_valid,
    input logic            rxcfg_last,
    input logic            rin_drained,
    input logic            sin_drained,
    input logic            fg_req_valid,
    input logic            fg_req_ready,
    input logic [CH_W-1:0] fg_req_channel,
    input logic            bg_req_valid,
    input logic            bg_req_ready,
    input logic [CH_W-1:0] bg_req_channel
);

  // Checks start at the first reset, because state before it is random
  // Reset copies start from random values, so arming waits for the reset to
  // be low at two edges in a row. Every copy shares the second sample.
  logic reset_was_low_reg = 1'b0;

  always @(posedge clk) begin
    reset_was_low_reg <= !rst_n;
  end

  logic armed = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && reset_was_low_reg) begin
      armed <= 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Stream acceptance
  // -------------------------------------------------------------------------
  a_ready_in_reset :
  assert property (@(posedge clk) disable iff (!armed) (!rst_n || init_busy) |-> !s_axis_rin_tready && !s_axis_sin_tready);

  a_ready_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rx_busy |-> !s_axis_rin_tready && !s_axis_sin_tready);

  // A tick that meets a reception pass closes a period with no frame and
  // starts no pass of its own. A pass therefore starts only for a tick that
  // found the ports open, in its own cycle or later. The running pass still
  // ends once every channel has been listed and the receivers have drained,
  // and its end opens the ports whatever ticks met it.
  logic pass_owed_reg;
  logic pass_listed_reg;
  wire  tick_open = seq_tick && !rx_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_owed_reg   <= 1'b0;
      pass_listed_reg <= 1'b0;
    end else begin
      if (tick_open) begin
        pass_owed_reg <= !seq_rx_start;
      end else if (seq_rx_start) begin
        pass_owed_reg <= 1'b0;
      end
      if (rx_done) begin
        pass_listed_reg <= 1'b0;
      end else if (rxcfg_valid && rxcfg_last) begin
        pass_listed_reg <= 1'b1;
      end
    end
  end

  a_pass_for_open_tick :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) seq_rx_start |-> pass_owed_reg || tick_open);

  a_pass_ends :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) pass_listed_reg && !rx_done && rin_drained && sin_drained |=> rx_done);

  a_pass_end_opens :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rx_done |-> !rx_busy);

  // Input side of the streams, as the sources must behave. A source drops
  // its beat when the block port enters reset, one cycle before the unit.
  a_rin_source_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !port_rst_n || !armed) rin_tvalid && !s_axis_rin_tready |=> rin_tvalid && $stable(
      rin_tdata
  ) && $stable(
      rin_tuser
  ) && $stable(
      rin_tlast
  ));

  a_sin_source_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !port_rst_n || !armed) sin_tvalid && !s_axis_sin_tready |=> sin_tvalid && $stable(
      sin_tdata
  ) && $stable(
      sin_tuser
  ) && $stable(
      sin_tlast
  ));

  a_rx_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rx_done |=> !rx_done);

  // -------------------------------------------------------------------------
  // History commit
  // -------------------------------------------------------------------------
  a_hist_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) hist_wr_valid && !hist_wr_ready |=> hist_wr_valid && $stable(
      hist_wr_channel
  ) && $stable(
      hist_wr_data
  ));

  // One history pass at a time
  logic pass_active;
  always @(posedge clk) begin
    if (!rst_n) begin
      pass_active <= 1'b0;
    end else if (seq_hist_start) begin
      pass_active <= 1'b1;
    end else if (hist_done) begin
      pass_active <= 1'b0;
    end
  end

  a_pass_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) seq_hist_start |-> !pass_active);

  a_write_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) hist_wr_valid |-> pass_active);

  a_hist_done_after_advance :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) hist_advance |=> hist_done);

  a_no_write_at_advance :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) hist_advance |-> !hist_wr_valid);

  // -------------------------------------------------------------------------
  // Read ports and events
  // -------------------------------------------------------------------------
  a_fg_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) fg_req_valid && !fg_req_ready |=> fg_req_valid && $stable(
      fg_req_channel
  ));

  a_bg_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) bg_req_valid && !bg_req_ready |=> bg_req_valid && $stable(
      bg_req_channel
  ));

  a_ports_in_reset :
  assert property (@(posedge clk) disable iff (!armed) (!rst_n || init_busy) |-> !fg_req_ready && !bg_req_ready);

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !(fg_sin_rsp_valid && bg_sin_rsp_valid));

  a_event_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) ev_valid && !ev_ready |=> ev_valid && $stable(
      ev_channel
  ) && $stable(
      ev_stream
  ) && $stable(
      ev_code
  ));

  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) ev_valid |-> ev_code >= 4'd1 && ev_code <= 4'd5);

endmodule

module slec_ingress_rx_checker #(
    parameter CH_W = 9
) (
    input logic       clk,
    input logic       rst_n,
    input logic       init_valid,
    input logic       rxcfg_valid,
    input logic [1:0] fill_bank,
    input logic       read_take,
    input logic [1:0] read_bank,
    input logic       word_write,
    input logic [1:0] job_bank,
    input logic       rd_valid,
    input logic [1:0] rd_bank,
    input logic       hold_load,
    input logic       hold_valid,
    input logic       engine_take,
    input logic       late_set,
    input logic       late_valid,
    input logic       event_push,
    input logic       event_valid,
    input logic       zero_overflow,
    input logic       zero_pop,
    input logic       engine_port
);

  // Checks start at the first reset, because state before it is random
  // Reset copies start from random values, so arming waits for the reset to
  // be low at two edges in a row. Every copy shares the second sample.
  logic reset_was_low_reg = 1'b0;

  always @(posedge clk) begin
    reset_was_low_reg <= !rst_n;
  end

  logic armed = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && reset_was_low_reg) begin
      armed <= 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // One requester per bank memory and cycle
  // -------------------------------------------------------------------------
  a_init_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) init_valid |-> !rd_valid && !read_take && !word_write && !rxcfg_valid);

  a_read_vs_pass :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rd_valid && rxcfg_valid |-> rd_bank != fill_bank);

  a_read_vs_engine_read :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rd_valid && read_take |-> rd_bank != read_bank);

  a_read_vs_engine_write :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rd_valid && word_write |-> rd_bank != job_bank);

  a_pass_vs_engine_read :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rxcfg_valid && read_take |-> fill_bank != read_bank);

  a_pass_vs_engine_write :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rxcfg_valid && word_write |-> fill_bank != job_bank);

  // -------------------------------------------------------------------------
  // Registers are never overwritten while full
  // -------------------------------------------------------------------------
  a_hold_free :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) hold_load |-> !hold_valid || engine_take);

  a_late_free :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) late_set |-> !late_valid);

  a_event_free :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) event_push |-> !event_valid);

  a_zero_queue :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !zero_overflow);

  a_zero_port :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) zero_pop |-> !engine_port);

endmodule

module slec_ingress_commit_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] count,
    input logic       push,
    input logic       pop
);

  // Reset copies start from random values, so arming waits for the reset to
  // be low at two edges in a row. Every copy shares the second sample.
  logic reset_was_low_reg = 1'b0;

  always @(posedge clk) begin
    reset_was_low_reg <= !rst_n;
  end

  logic armed = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && reset_was_low_reg) begin
      armed <= 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Result queue
  // -------------------------------------------------------------------------
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) count <= 3'd4);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) count == 3'd4 |-> !push || pop);

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) pop |-> count != 3'd0);

endmodule

bind slec_ingress_commit slec_ingress_commit_checker u_slec_ingress_commit_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .count(count_reg),
    .push (push),
    .pop  (pop)
);

bind slec_ingress slec_ingress_checker #(
    .CH_W(CH_W)
) u_slec_ingress_checker (
    .clk              (clk),
    .rst_n            (rst_n_local[RESET_UNIT]),
    .port_rst_n       (rst_n),
    .init_busy        (init_busy),
    .s_axis_rin_tready(s_axis_rin_tready),
    .s_axis_sin_tready(s_axis_sin_tready),
    .seq_tick         (seq_tick),
    .rx_busy          (rx_busy_reg),
    .rx_done          (rx_done),
    .hist_wr_valid    (hist_wr_valid),
    .hist_wr_ready    (hist_wr_ready),
    .hist_wr_channel  (hist_wr_channel),
    .hist_wr_data     (hist_wr_data),
    .hist_advance     (hist_advance),
    .hist_done        (hist_done),
    .fg_sin_rsp_valid (fg_sin_rsp_valid),
    .bg_sin_rsp_valid (bg_sin_rsp_valid),
    .ev_valid         (ev_valid),
    .ev_ready         (ev_ready),
    .ev_channel       (ev_channel),
    .ev_stream        (ev_stream),
    .ev_code          (ev_code),
    .rin_tvalid       (s_axis_rin_tvalid),
    .rin_tlast        (s_axis_rin_tlast),
    .rin_tdata        (s_axis_rin_tdata),
    .rin_tuser        (s_axis_rin_tuser),
    .sin_tvalid       (s_axis_sin_tvalid),
    .sin_tlast        (s_axis_sin_tlast),
    .sin_tdata        (s_axis_sin_tdata),
    .sin_tuser        (s_axis_sin_tuser),
    .seq_hist_start   (seq_hist_start),
    .seq_rx_start     (seq_rx_start),
    .rxcfg_valid      (rxcfg_valid),
    .rxcfg_last       (rxcfg_last),
    .rin_drained      (rin_drained),
    .sin_drained      (sin_drained),
    .fg_req_valid     (fg_sin_req_valid),
    .fg_req_ready     (fg_sin_req_ready),
    .fg_req_channel   (fg_sin_req_channel),
    .bg_req_valid     (bg_sin_req_valid),
    .bg_req_ready     (bg_sin_req_ready),
    .bg_req_channel   (bg_sin_req_channel)
);

bind slec_ingress_rx slec_ingress_rx_checker #(
    .CH_W(CH_W)
) u_slec_ingress_rx_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_valid   (init_valid),
    .rxcfg_valid  (rxcfg_valid),
    .fill_bank    (fill_bank_reg),
    .read_take    (read_take),
    .read_bank    (read_bank),
    .word_write   (word_write),
    .job_bank     (job_bank_reg),
    .rd_valid     (rd_valid),
    .rd_bank      (rd_bank),
    .hold_load    (hold_load_frame || hold_load_beat),
    .hold_valid   (hold_valid_reg),
    .engine_take  (engine_take),
    .late_set     (late_check_reg && assembly_in_frame_reg && assembly_in_range),
    .late_valid   (late_valid_reg),
    .event_push   (range_take || drop_event_push),
    .event_valid  (ev_valid_reg),
    .zero_overflow(zero_direct && !zero_pop && zero_count_reg[3]),
    .zero_pop     (zero_pop),
    .engine_port  (read_take || state_write)
);
