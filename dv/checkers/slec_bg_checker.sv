// =============================================================================
// slec_bg_checker.sv
// Assertions on the background engine ports
// =============================================================================

`include "slec_defs.vh"

module slec_bg_checker #(
    parameter CH_W   = 9,
    parameter SL_W   = 8,
    parameter RD_LAT = 5
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    bg_busy,
    input wire                    bg_done,
    input wire                    slot_valid,
    input wire                    slot_ready,
    input wire                    bg_sin_req_valid,
    input wire                    bg_sin_req_ready,
    input wire [        CH_W-1:0] bg_sin_req_channel,
    input wire                    bg_hist_req_valid,
    input wire                    bg_hist_req_ready,
    input wire [        CH_W-1:0] bg_hist_req_channel,
    input wire [             7:0] bg_hist_req_lag,
    input wire                    bg_coef_rd_req_valid,
    input wire [        SL_W-1:0] bg_coef_rd_req_slot,
    input wire [             5:0] bg_coef_rd_req_word,
    input wire                    bg_coef_rd_req_warm,
    input wire                    bg_coef_rd_rsp_valid,
    input wire                    bg_coef_wr_valid,
    input wire [        SL_W-1:0] bg_coef_wr_slot,
    input wire [             5:0] bg_coef_wr_word,
    input wire                    bg_coef_wr_park,
    input wire                    bg_bgv_set_valid,
    input wire [        SL_W-1:0] bg_bgv_set_slot,
    input wire [`SLEC_TAIL_W-1:0] bg_bgv_set_tail,
    input wire                    bg_parkv_set_valid,
    input wire                    fst_valid,
    input wire                    fst_error
);

  // The distance is counted at the port. It is odd, so a read and a write in
  // one cycle always address opposite banks.
  localparam WRITE_DISTANCE = 15;
  localparam BGV_LEAD = 8;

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
  // The write trails its read by 15 cycles, and a delay line that short costs little.
  write_follows_read :
  assert property (@(posedge clk) disable iff (off) bg_coef_wr_valid |-> $past(
      bg_coef_rd_req_valid, WRITE_DISTANCE
  ) && $past(
      bg_coef_rd_req_word, WRITE_DISTANCE
  ) == bg_coef_wr_word && $past(
      bg_coef_rd_req_slot, WRITE_DISTANCE
  ) == bg_coef_wr_slot);
  // verilator lint_on TICKCOUNT

  // Responses come back a fixed latency after the request
  coef_response_latency :
  assert property (@(posedge clk) disable iff (off) bg_coef_rd_rsp_valid |-> $past(
      bg_coef_rd_req_valid, RD_LAT
  ));

  park_read_write_apart :
  assert property (@(posedge clk) disable iff (off)
    !(bg_coef_rd_req_valid && bg_coef_rd_req_warm && bg_coef_wr_valid && bg_coef_wr_park));

  parkv_after_last_park_write :
  assert property (@(posedge clk) disable iff (off) bg_parkv_set_valid |-> $past(
      bg_coef_wr_valid && bg_coef_wr_park
  ) && !(bg_coef_wr_valid && bg_coef_wr_park));

  bgv_tail_set :
  assert property (@(posedge clk) disable iff (off) bg_bgv_set_valid |-> bg_bgv_set_tail != 0);

  fst_error_with_valid :
  assert property (@(posedge clk) disable iff (off) fst_error |-> fst_valid);

  traffic_in_process :
  assert property (@(posedge clk) disable iff (off)
    bg_coef_rd_req_valid || bg_coef_wr_valid || bg_bgv_set_valid || fst_valid ||
      bg_hist_req_valid || bg_sin_req_valid |-> bg_busy);

  // ---------------------------------------------------------------------------
  // BG-valid ahead of the next read of the slot
  // ---------------------------------------------------------------------------
  reg [SL_W-1:0] bgv_slot_reg;
  reg [     3:0] bgv_age_reg;

  always @(posedge clk) begin
    if (off) begin
      bgv_age_reg <= BGV_LEAD[3:0];
    end else if (bg_bgv_set_valid) begin
      bgv_slot_reg <= bg_bgv_set_slot;
      bgv_age_reg  <= 4'd1;
    end else if (bgv_age_reg < BGV_LEAD[3:0]) begin
      bgv_age_reg <= bgv_age_reg + 4'd1;
    end
  end

  bgv_before_read :
  assert property (@(posedge clk) disable iff (off)
    bg_coef_rd_req_valid && (bgv_age_reg < BGV_LEAD[3:0]) |-> bg_coef_rd_req_slot != bgv_slot_reg);

  bgv_not_with_read :
  assert property (@(posedge clk) disable iff (off)
    bg_bgv_set_valid && bg_coef_rd_req_valid |-> bg_coef_rd_req_slot != bg_bgv_set_slot);

  bgv_after_writes :
  assert property (@(posedge clk) disable iff (off)
    bg_bgv_set_valid |-> !bg_coef_wr_valid || bg_coef_wr_slot != bg_bgv_set_slot);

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
    .CH_W  (CH_W),
    .SL_W  (SL_W),
    .RD_LAT(`SLEC_BG_RD_LAT)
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
    .bg_coef_rd_req_warm (bg_coef_rd_req_warm),
    .bg_coef_rd_rsp_valid(bg_coef_rd_rsp_valid),
    .bg_coef_wr_valid    (bg_coef_wr_valid),
    .bg_coef_wr_slot     (bg_coef_wr_slot),
    .bg_coef_wr_word     (bg_coef_wr_word),
    .bg_coef_wr_park     (bg_coef_wr_park),
    .bg_bgv_set_valid    (bg_bgv_set_valid),
    .bg_bgv_set_slot     (bg_bgv_set_slot),
    .bg_bgv_set_tail     (bg_bgv_set_tail),
    .bg_parkv_set_valid  (bg_parkv_set_valid),
    .fst_valid           (fst_valid),
    .fst_error           (fst_error)
);

// -----------------------------------------------------------------------------
// Cover points of the background engine
// -----------------------------------------------------------------------------
module slec_bg_cover #(
    parameter NUM_SLOTS = 256,
    parameter CH_W      = 9,
    parameter SL_W      = 8
) (
    input wire clk,
    input wire rst_n,

    input wire            slot_valid,
    input wire            slot_ready,
    input wire [SL_W-1:0] slot_index,
    input wire [CH_W-1:0] slot_channel,
    input wire            slot_occupied,
    input wire            slot_reset,
    input wire [SL_W-1:0] run_slot,
    input wire            floor_used,
    input wire            step_start,
    input wire [    15:0] send_in
);

  logic armed_reg = 1'b0;
  logic reset_was_low_reg = 1'b0;

  always @(posedge clk) begin
    reset_was_low_reg <= !rst_n;
    if (!rst_n && reset_was_low_reg) armed_reg <= 1'b1;
  end

  wire off = !rst_n || !armed_reg;

  // Owner of each slot and whether its last frames ran at the power floor
  reg [CH_W-1:0] owner_reg[0:NUM_SLOTS-1];
  reg at_floor_reg[0:NUM_SLOTS-1];
  integer s;

  wire entry_taken = slot_valid && slot_ready && slot_occupied;
  wire new_owner = entry_taken && (owner_reg[slot_index] != slot_channel);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < NUM_SLOTS; s = s + 1) begin
        owner_reg[s]    <= {CH_W{1'b0}};
        at_floor_reg[s] <= 1'b0;
      end
    end else begin
      if (new_owner) begin
        owner_reg[slot_index]    <= slot_channel;
        at_floor_reg[slot_index] <= 1'b0;
      end
      if (floor_used) at_floor_reg[run_slot] <= 1'b1;
    end
  end

  c_power_floor :
  cover property (@(posedge clk) disable iff (off) floor_used);

  c_clipped_send_in :
  cover property (@(posedge clk) disable iff (off)
    step_start && (send_in == 16'h7FFF || send_in == 16'h8000));

  c_handover_from_floor :
  cover property (@(posedge clk) disable iff (off)
    new_owner && slot_reset && at_floor_reg[slot_index]);

endmodule

bind slec_bg slec_bg_cover #(
    .NUM_SLOTS(NUM_SLOTS),
    .CH_W     (CH_W),
    .SL_W     (SL_W)
) u_slec_bg_cover (
    .clk          (clk),
    .rst_n        (rst_n_local[RESET_UNIT]),
    .slot_valid   (slot_valid),
    .slot_ready   (slot_ready),
    .slot_index   (slot_index),
    .slot_channel (slot_channel),
    .slot_occupied(slot_occupied),
    .slot_reset   (slot_reset),
    .run_slot     (run_slot_reg),
    .floor_used   (u_step.valid_reg[17] && (u_step.norm17_reg < u_step.floor_value)),
    .step_start   (step_start_reg),
    .send_in      (run_z_reg[sample_reg*16+:16])
);
