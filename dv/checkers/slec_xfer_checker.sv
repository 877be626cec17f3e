// =============================================================================
// slec_xfer_checker.sv
// Transfer control handshake, window and bank assertions
// =============================================================================

module slec_xfer_checker #(
    parameter NUM_CHANNELS = 512,
    parameter CH_W         = $clog2(NUM_CHANNELS)
) (
    input wire clk,
    input wire rst_n,

    input wire            init_valid,
    input wire            apply_valid,
    input wire            seq_boundary_start,
    input wire            xfer_done,
    input wire            dtd_fst_valid,
    input wire            fg_fst_valid,
    input wire            bg_fst_valid,
    input wire            grant_valid,
    input wire [CH_W-1:0] grant_channel,
    input wire            release_valid,
    input wire [CH_W-1:0] release_channel,

    input wire        xfer_req_valid,
    input wire        xfer_req_ready,
    input wire [31:0] xfer_req_bits,
    input wire        cls_valid,
    input wire        cls_ready,
    input wire [31:0] cls_bits,
    input wire        stat_valid,
    input wire        stat_ready,
    input wire [47:0] stat_bits,

    input wire            busy,
    input wire            pass_read,
    input wire            pass_write,
    input wire [CH_W-1:0] read_channel,
    input wire [CH_W-1:0] write_channel,
    input wire            queue_push,
    input wire            queue_full,
    input wire            queue_empty,

    input wire step,
    input wire frame_eb_error,
    input wire bad
);

  // ---------------------------------------------------------------------------
  // Armed after the first reset
  // ---------------------------------------------------------------------------
  reg   armed_reg;
  wire  off = !rst_n || !armed_reg;

  // Reset copies start from random values, so arming waits for the reset to
  // be low at two edges in a row. Every copy shares the second sample.
  logic reset_was_low_reg = 1'b0;

  always @(posedge clk) begin
    reset_was_low_reg <= !rst_n;
  end

  initial armed_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && reset_was_low_reg) begin
      armed_reg <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Output handshakes hold until taken
  // ---------------------------------------------------------------------------
  a_req_hold :
  assert property (@(posedge clk) disable iff (off)
    xfer_req_valid && !xfer_req_ready |=> xfer_req_valid && $stable(
      xfer_req_bits
  ));

  a_cls_hold :
  assert property (@(posedge clk) disable iff (off)
    cls_valid && !cls_ready |=> cls_valid && $stable(
      cls_bits
  ));

  a_stat_hold :
  assert property (@(posedge clk) disable iff (off)
    stat_valid && !stat_ready |=> stat_valid && $stable(
      stat_bits
  ));

  // ---------------------------------------------------------------------------
  // Outputs only inside BOUNDARY, all drained at done
  // ---------------------------------------------------------------------------
  a_out_in_pass :
  assert property (@(posedge clk) disable iff (off)
    xfer_req_valid || cls_valid || stat_valid |-> busy);

  a_done_drained :
  assert property (@(posedge clk) disable iff (off) xfer_done |-> queue_empty && !busy);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (off) xfer_done |=> !xfer_done);

  // ---------------------------------------------------------------------------
  // One done for every boundary start
  // ---------------------------------------------------------------------------
  reg pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
    end else if (seq_boundary_start) begin
      pending_reg <= 1'b1;
    end else if (xfer_done) begin
      pending_reg <= 1'b0;
    end
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (off) seq_boundary_start |-> !pending_reg && !busy);

  a_done_owed :
  assert property (@(posedge clk) disable iff (off) xfer_done |-> pending_reg);

  // ---------------------------------------------------------------------------
  // Input windows
  // ---------------------------------------------------------------------------
  a_strobe_window :
  assert property (@(posedge clk) disable iff (off)
    dtd_fst_valid || fg_fst_valid || bg_fst_valid |-> !busy && !init_valid);

  a_apply_window :
  assert property (@(posedge clk) disable iff (off) apply_valid |-> !busy && !init_valid);

  a_slot_window :
  assert property (@(posedge clk) disable iff (off)
    grant_valid || release_valid |-> !busy && !init_valid);

  a_grant_release :
  assert property (@(posedge clk) disable iff (off)
    grant_valid && release_valid |-> grant_channel == release_channel);

  a_init_window :
  assert property (@(posedge clk) disable iff (off) init_valid |-> !busy);

  // ---------------------------------------------------------------------------
  // Pass banks and queue
  // ---------------------------------------------------------------------------
  a_bank_split :
  assert property (@(posedge clk) disable iff (off)
    pass_read && pass_write |-> read_channel[0] != write_channel[0]);

  a_write_distance :
  assert property (@(posedge clk) disable iff (off)
    pass_read && pass_write |-> CH_W'(read_channel - write_channel) == CH_W'(5));

  a_queue_room :
  assert property (@(posedge clk) disable iff (off) !(queue_push && queue_full));

  // ---------------------------------------------------------------------------
  // Uncorrectable background reads
  // ---------------------------------------------------------------------------
  a_error_spoils :
  assert property (@(posedge clk) disable iff (off) step && frame_eb_error |-> bad);

endmodule

bind slec_xfer slec_xfer_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_slec_xfer_checker (
    .clk               (clk),
    .rst_n             (rst_n_local[RESET_UNIT]),
    .init_valid        (init_valid),
    .apply_valid       (apply_valid),
    .seq_boundary_start(seq_boundary_start),
    .xfer_done         (xfer_done),
    .dtd_fst_valid     (dtd_fst_valid),
    .fg_fst_valid      (fg_fst_valid),
    .bg_fst_valid      (bg_fst_valid),
    .grant_valid       (grant_valid),
    .grant_channel     (grant_channel),
    .release_valid     (release_valid),
    .release_channel   (release_channel),
    .xfer_req_valid    (xfer_req_valid),
    .xfer_req_ready    (xfer_req_ready),
    .xfer_req_bits     (32'({xfer_req_channel, xfer_req_slot, xfer_req_tail})),
    .cls_valid         (cls_valid),
    .cls_ready         (cls_ready),
    .cls_bits          (32'({cls_channel, cls_urgent, cls_active})),
    .stat_valid        (stat_valid),
    .stat_ready        (stat_ready),
    .stat_bits         (48'({stat_channel, stat_id, stat_value})),
    .busy              (busy_reg),
    .pass_read         (pass_read),
    .pass_write        (pass_write),
    .read_channel      (issue_channel_reg),
    .write_channel     (s5_channel_reg),
    .queue_push        (u_out.push),
    .queue_full        (u_out.full),
    .queue_empty       (u_out.empty),
    .step              (s2_valid_reg && advance),
    .frame_eb_error    (s2_frame_eb_error_reg),
    .bad               (s2_bad)
);

// -----------------------------------------------------------------------------
// Cover points of the transfer control
// -----------------------------------------------------------------------------
module slec_xfer_cover (
    input wire clk,
    input wire rst_n,

    input wire step,
    input wire interval_first,
    input wire path_change,
    input wire near_gated,
    input wire hangover_running,
    input wire slot_changed,
    input wire slot_held,
    input wire uncorrectable,
    input wire request_taken
);

  logic armed_reg = 1'b0;
  logic reset_was_low_reg = 1'b0;

  always @(posedge clk) begin
    reset_was_low_reg <= !rst_n;
    if (!rst_n && reset_was_low_reg) armed_reg <= 1'b1;
  end

  wire off = !rst_n || !armed_reg;

  c_path_change_in_hangover :
  cover property (@(posedge clk) disable iff (off) step && path_change && hangover_running);

  c_near_end_gated :
  cover property (@(posedge clk) disable iff (off) step && near_gated);

  c_release_mid_interval :
  cover property (@(posedge clk) disable iff (off)
    step && slot_changed && !slot_held && !interval_first);

  c_uncorrectable_held :
  cover property (@(posedge clk) disable iff (off) step && uncorrectable && slot_held);

  c_transfer_request :
  cover property (@(posedge clk) disable iff (off) request_taken);

endmodule

bind slec_xfer slec_xfer_cover u_slec_xfer_cover (
    .clk             (clk),
    .rst_n           (rst_n_local[RESET_UNIT]),
    .step            (s2_valid_reg && advance),
    .interval_first  (s2_first),
    .path_change     (s2_frame_xz_reg[FRAME_PATH]),
    .near_gated      (s2_near_gated),
    .hangover_running(s2_hang_was),
    .slot_changed    (s2_slot_reg[SLOT_CHANGED]),
    .slot_held       (s2_hold),
    .uncorrectable   (s2_frame_eb_error_reg),
    .request_taken   (xfer_req_valid && xfer_req_ready)
);
