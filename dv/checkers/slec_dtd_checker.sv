// =============================================================================
// slec_dtd_checker.sv
// Detector handshake, queue, order and latency assertions
// =============================================================================

`include "slec_defs.vh"

module slec_dtd_checker #(
    parameter NUM_CHANNELS = 512,
    parameter CH_W         = $clog2(NUM_CHANNELS)
) (
    input wire clk,
    input wire rst_n,

    input wire            init_valid,
    input wire [CH_W-1:0] init_index,
    input wire            apply_valid,
    input wire [CH_W-1:0] apply_channel,
    input wire            apply_restart,
    input wire            tone_fst_valid,
    input wire [CH_W-1:0] tone_fst_channel,
    input wire [    39:0] tone_fst_bits,
    input wire            fg_fst_valid,
    input wire            bg_fst_valid,

    input wire            dtd_fst_valid,
    input wire [CH_W-1:0] dtd_fst_channel,
    input wire [    39:0] dtd_fst_bits,
    input wire            dtd_fst_near_end,
    input wire            dtd_fst_path_change,

    input wire        cls_valid,
    input wire        cls_ready,
    input wire [31:0] cls_bits,
    input wire        cls_urgent,
    input wire        stat_valid,
    input wire        stat_ready,
    input wire [47:0] stat_bits,
    input wire [ 2:0] stat_id,
    input wire [31:0] stat_value,

    input wire            cls_push,
    input wire [     2:0] cls_free,
    input wire            queue_push,
    input wire [CH_W+1:0] queue_used
);

  localparam LATENCY = 8;
  localparam PATH_FRAMES = 64;
  localparam DEPTH = 4;
  localparam QUEUE_DEPTH = NUM_CHANNELS + 4;

  // ---------------------------------------------------------------------------
  // Armed after the first reset
  // ---------------------------------------------------------------------------
  reg  armed_reg;
  reg  held_reg;
  wire off = !rst_n || !armed_reg;

  initial armed_reg = 1'b0;
  initial held_reg = 1'b0;

  // Reset copies start from random values, so arming waits for the reset to
  // be low at two edges in a row. Every copy shares the second sample.
  logic reset_was_low_reg = 1'b0;

  always @(posedge clk) begin
    reset_was_low_reg <= !rst_n;
  end

  // Outputs are checked in reset only from its second cycle, because the
  // first reset edge may meet the start of simulation
  always @(posedge clk) begin
    if (!rst_n && reset_was_low_reg) begin
      armed_reg <= 1'b1;
      held_reg  <= armed_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  a_beat_alone :
  assert property (@(posedge clk) disable iff (off)
    tone_fst_valid |-> !fg_fst_valid && !bg_fst_valid && !apply_valid && !init_valid);

  a_init_alone :
  assert property (@(posedge clk) disable iff (off)
    init_valid |-> !apply_valid && !fg_fst_valid && !bg_fst_valid);

  // Beats one cycle apart are in ascending channel order
  a_beat_order :
  assert property (@(posedge clk) disable iff (off) tone_fst_valid && $past(
      tone_fst_valid
  ) |-> tone_fst_channel > $past(
      tone_fst_channel
  ));

  // ---------------------------------------------------------------------------
  // Frame-state latency and forwarding
  // ---------------------------------------------------------------------------
  // Cycles since reset, saturating
  reg [LATENCY:0] live_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= {(LATENCY + 1) {1'b0}};
    end else begin
      live_reg <= {live_reg[LATENCY-1:0], 1'b1};
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (off) live_reg[LATENCY] |-> dtd_fst_valid == $past(
      tone_fst_valid, LATENCY
  ));

  a_forward :
  assert property (@(posedge clk) disable iff (off)
    dtd_fst_valid && live_reg[LATENCY] |-> dtd_fst_channel == $past(
      tone_fst_channel, LATENCY
  ) && dtd_fst_bits == $past(
      tone_fst_bits, LATENCY
  ));

  // A path change is never declared with near-end speech in the same frame
  a_path_quiet :
  assert property (@(posedge clk) disable iff (off)
    dtd_fst_valid && dtd_fst_path_change |-> !dtd_fst_near_end);

  // ---------------------------------------------------------------------------
  // One declaration per change
  // ---------------------------------------------------------------------------
  // Beats of each channel since its last declaration, saturating. A restart
  // of the channel allows a declaration at its next beat.
  logic [6:0] since_reg  [NUM_CHANNELS];
  logic       repeat_reg;

  always @(posedge clk) begin
    repeat_reg <= 1'b0;
    if (init_valid) begin
      since_reg[init_index] <= 7'(PATH_FRAMES);
    end
    if (apply_valid && apply_restart) begin
      since_reg[apply_channel] <= 7'(PATH_FRAMES);
    end
    if (dtd_fst_valid && !off) begin
      if (dtd_fst_path_change) begin
        repeat_reg <= since_reg[dtd_fst_channel] < 7'(PATH_FRAMES);
        since_reg[dtd_fst_channel] <= 7'd0;
      end else if (since_reg[dtd_fst_channel] < 7'(PATH_FRAMES)) begin
        since_reg[dtd_fst_channel] <= since_reg[dtd_fst_channel] + 7'd1;
      end
    end
  end

  // PATH_HOLD blocks a second declaration for the 64 beats that follow one
  a_path_once :
  assert property (@(posedge clk) disable iff (off) !repeat_reg);

  // ---------------------------------------------------------------------------
  // Output handshakes hold until taken
  // ---------------------------------------------------------------------------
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

  a_cls_urgent :
  assert property (@(posedge clk) disable iff (off) cls_valid |-> cls_urgent);

  a_stat_id :
  assert property (@(posedge clk) disable iff (off)
    stat_valid |-> stat_id == `SLEC_STAT_STATE || stat_id == `SLEC_STAT_NEAR_FRAMES);

  a_stat_state_bits :
  assert property (@(posedge clk) disable iff (off)
    stat_valid && stat_id == `SLEC_STAT_STATE |-> (stat_value & ~`SLEC_STATE_MASK_DETECT) == 32'd0);

  a_stat_count :
  assert property (@(posedge clk) disable iff (off)
    stat_valid && stat_id == `SLEC_STAT_NEAR_FRAMES |-> stat_value != 32'd0 && stat_value < 32'd256);

  // ---------------------------------------------------------------------------
  // Class FIFO
  // ---------------------------------------------------------------------------
  a_cls_room :
  assert property (@(posedge clk) disable iff (off) cls_push |-> cls_free != 3'd0);

  a_cls_free_range :
  assert property (@(posedge clk) disable iff (off) cls_free <= DEPTH);

  a_cls_valid_free :
  assert property (@(posedge clk) disable iff (off) cls_valid == (cls_free != DEPTH));

  // ---------------------------------------------------------------------------
  // Report queue
  // ---------------------------------------------------------------------------
  a_queue_room :
  assert property (@(posedge clk) disable iff (off) queue_push |-> queue_used < QUEUE_DEPTH);

  a_queue_range :
  assert property (@(posedge clk) disable iff (off) queue_used <= QUEUE_DEPTH);

  // Every record of a PROCESS must be out of the RAM before the next COMMIT,
  // because the depth covers only one record per channel
  a_queue_empty_at_beat :
  assert property (@(posedge clk) disable iff (off) tone_fst_valid |-> queue_used == 0);

  // ---------------------------------------------------------------------------
  // Nothing leaves during reset
  // ---------------------------------------------------------------------------
  a_reset_outputs :
  assert property (@(posedge clk) disable iff (!held_reg) $past(
      !rst_n
  ) |-> !cls_valid && !stat_valid && !dtd_fst_valid);

endmodule

bind slec_dtd slec_dtd_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_slec_dtd_checker (
    .clk                (clk),
    .rst_n              (rst_n_local[RESET_UNIT]),
    .init_valid         (init_valid),
    .init_index         (init_index),
    .apply_valid        (apply_valid),
    .apply_channel      (apply_channel),
    .apply_restart      (apply_new_call || apply_tail_change),
    .tone_fst_valid     (tone_fst_valid),
    .tone_fst_channel   (tone_fst_channel),
    .tone_fst_bits      (40'({tone_fst_x_level, tone_fst_z_level, tone_fst_disabled})),
    .fg_fst_valid       (fg_fst_valid),
    .bg_fst_valid       (bg_fst_valid),
    .dtd_fst_valid      (dtd_fst_valid),
    .dtd_fst_channel    (dtd_fst_channel),
    .dtd_fst_bits       (40'({dtd_fst_x_level, dtd_fst_z_level, dtd_fst_tone_disabled})),
    .dtd_fst_near_end   (dtd_fst_near_end),
    .dtd_fst_path_change(dtd_fst_path_change),
    .cls_valid          (cls_valid),
    .cls_ready          (cls_ready),
    .cls_bits           (32'({cls_channel, cls_urgent, cls_active})),
    .cls_urgent         (cls_urgent),
    .stat_valid         (stat_valid),
    .stat_ready         (stat_ready),
    .stat_bits          (48'({stat_channel, stat_id, stat_value})),
    .stat_id            (stat_id),
    .stat_value         (stat_value),
    .cls_push           (cls_push),
    .cls_free           (cls_free),
    .queue_push         (push_valid_reg),
    .queue_used         ((CH_W + 2)'(queue_used))
);

// -----------------------------------------------------------------------------
// Cover points of the detector
// -----------------------------------------------------------------------------
module slec_dtd_cover (
    input wire clk,
    input wire rst_n,
    input wire fst_valid,
    input wire near_end,
    input wire path_change
);

  logic armed_reg = 1'b0;
  logic reset_was_low_reg = 1'b0;

  always @(posedge clk) begin
    reset_was_low_reg <= !rst_n;
    if (!rst_n && reset_was_low_reg) armed_reg <= 1'b1;
  end

  wire off = !rst_n || !armed_reg;

  c_near_end_declared :
  cover property (@(posedge clk) disable iff (off) fst_valid && near_end);

  c_path_change_declared :
  cover property (@(posedge clk) disable iff (off) fst_valid && path_change);

endmodule

bind slec_dtd slec_dtd_cover u_slec_dtd_cover (
    .clk        (clk),
    .rst_n      (rst_n_local[RESET_UNIT]),
    .fst_valid  (dtd_fst_valid),
    .near_end   (dtd_fst_near_end),
    .path_change(dtd_fst_path_change)
);
