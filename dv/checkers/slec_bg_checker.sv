// =============================================================================
// slec_bg_checker.sv
// Assertions on the background engine ports
// =============================================================================

module slec_bg_checker #(
    parameter CH_W = 9,
    parameter SL_W = 8
) (
    input wire            clk,
    input wire            rst_n,
    input wire            bg_busy,
    input wire            bg_done,
    input wire            slot_valid,
    input wire            slot_ready,
    input wire            bg_sin_req_valid,
    input wire            bg_sin_req_ready,
    input wire [CH_W-1:0] bg_sin_req_channel,
    input wire            bg_hist_req_valid,
    input wire            bg_hist_req_ready,
    input wire [CH_W-1:0] bg_hist_req_channel,
    input wire [     7:0] bg_hist_req_lag,
    input wire            bg_coef_rd_req_valid,
    input wire [SL_W-1:0] bg_coef_rd_req_slot,
    input wire [     5:0] bg_coef_rd_req_word,
    input wire            bg_coef_wr_valid,
    input wire [SL_W-1:0] bg_coef_wr_slot,
    input wire [     5:0] bg_coef_wr_word,
    input wire            bg_bgv_set_valid,
    input wire            fst_valid
);

  localparam WRITE_DISTANCE = 13;

  // ---------------------------------------------------------------------------
  // Arming
  // ---------------------------------------------------------------------------
  // The unit's reset is a flop that starts from a random value, so every check
  // waits for one edge with reset seen low.
  // Reset copies start from random values, so arming waits for the reset to
  // be low at two edges in a row. Every copy shares the second sample.
  logic reset_was_low_reg = 1'b0;

  always @(posedge clk) begin
    reset_was_low_reg <= !rst_n;
  end

  reg reset_seen_reg;

  initial reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && reset_was_low_reg) begin
      reset_seen_reg <= 1'b1;
    end
  end

  wire off = !rst_n || !reset_seen_reg;

  // ---------------------------------------------------------------------------
  // Slot stream from the scheduler holds until taken
  // ---------------------------------------------------------------------------
  slot_entry_held :
  assert property (@(posedge clk) disable iff (off) slot_valid && !slot_ready |=> slot_valid);

  // ---------------------------------------------------------------------------
  // Request handshakes hold until taken
  // ---------------------------------------------------------------------------
  sin_request_held :
  assert property (@(posedge clk) disable iff (off)
    bg_sin_req_valid && !bg_sin_req_ready |=> bg_sin_req_valid && $stable(
      bg_sin_req_channel
  ));

  hist_request_held :
  assert property (@(posedge clk) disable iff (off)
    bg_hist_req_valid && !bg_hist_req_ready |=>
      bg_hist_req_valid && $stable(
      bg_hist_req_channel
  ) && $stable(
      bg_hist_req_lag
  ));

  hist_lag_range :
  assert property (@(posedge clk) disable iff (off)
    bg_hist_req_valid |-> bg_hist_req_lag <= 8'd128);

  // ---------------------------------------------------------------------------
  // Coefficient traffic
  // ---------------------------------------------------------------------------
  opposite_banks :
  assert property (@(posedge clk) disable iff (off)
    bg_coef_rd_req_valid && bg_coef_wr_valid |-> bg_coef_rd_req_word[0] != bg_coef_wr_word[0]);

  // verilator lint_off TICKCOUNT
  write_follows_read :
  assert property (@(posedge clk) disable iff (off) bg_coef_wr_valid |-> $past(
      bg_coef_rd_req_valid, WRITE_DISTANCE
  ) && $past(
      bg_coef_rd_req_word, WRITE_DISTANCE
  ) == bg_coef_wr_word && $past(
      bg_coef_rd_req_slot, WRITE_DISTANCE
  ) == bg_coef_wr_slot);

  traffic_in_process :
  assert property (@(posedge clk) disable iff (off)
    bg_coef_rd_req_valid || bg_coef_wr_valid || bg_bgv_set_valid || fst_valid ||
      bg_hist_req_valid || bg_sin_req_valid |-> bg_busy);

  // ---------------------------------------------------------------------------
  // Period control
  // ---------------------------------------------------------------------------
  done_single :
  assert property (@(posedge clk) disable iff (off) bg_done |=> !bg_done);

  done_ends_busy :
  assert property (@(posedge clk) disable iff (off) bg_done |-> !bg_busy);

  ready_in_process :
  assert property (@(posedge clk) disable iff (off) slot_ready |-> bg_busy);

  idle_in_reset :
  assert property (@(posedge clk)
    reset_seen_reg && !rst_n |=> !bg_busy && !bg_done && !slot_ready && !bg_coef_wr_valid && !fst_valid);

endmodule

bind slec_bg slec_bg_checker #(
    .CH_W(CH_W),
    .SL_W(SL_W)
) u_slec_bg_checker (
    .clk                 (clk),
    .rst_n               (rst_n_local[RESET_UNIT]),
    .bg_busy             (bg_busy),
    .bg_done             (bg_done),
    .slot_valid          (slot_valid),
    .slot_ready          (slot_ready),
    .bg_sin_req_valid    (bg_sin_req_valid),
    .bg_sin_req_ready    (bg_sin_req_ready),
    .bg_sin_req_channel  (bg_sin_req_channel),
    .bg_hist_req_valid   (bg_hist_req_valid),
    .bg_hist_req_ready   (bg_hist_req_ready),
    .bg_hist_req_channel (bg_hist_req_channel),
    .bg_hist_req_lag     (bg_hist_req_lag),
    .bg_coef_rd_req_valid(bg_coef_rd_req_valid),
    .bg_coef_rd_req_slot (bg_coef_rd_req_slot),
    .bg_coef_rd_req_word (bg_coef_rd_req_word),
    .bg_coef_wr_valid    (bg_coef_wr_valid),
    .bg_coef_wr_slot     (bg_coef_wr_slot),
    .bg_coef_wr_word     (bg_coef_wr_word),
    .bg_bgv_set_valid    (bg_bgv_set_valid),
    .fst_valid           (fst_valid)
);
