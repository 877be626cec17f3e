// =============================================================================
// slec_tone.v
// Single-tone disabler with phase-reversal detection
// =============================================================================

`include "slec_defs.vh"

module slec_tone #(
    parameter NUM_CHANNELS = 512,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter TONE_EN      = 1
) (
    input wire clk,
    input wire rst_n,

    input wire            init_valid,
    input wire [CH_W-1:0] init_index,

    input wire                   apply_valid,
    input wire [       CH_W-1:0] apply_channel,
    input wire [`SLEC_CFG_W-1:0] apply_cfg,
    input wire                   apply_new_call,
    input wire                   apply_tail_change,

    input wire [31:0] tone_frequency,
    input wire [31:0] tone_release,
    input wire        seq_lost,

    input wire                     ingress_fst_valid,
    input wire [         CH_W-1:0] ingress_fst_channel,
    input wire [`SLEC_LEVEL_W-1:0] ingress_fst_x_level,
    input wire [`SLEC_LEVEL_W-1:0] ingress_fst_z_level,
    input wire [`SLEC_FRAME_W-1:0] ingress_fst_x_data,
    input wire [`SLEC_FRAME_W-1:0] ingress_fst_z_data,

    output wire                     tone_fst_valid,
    output wire [         CH_W-1:0] tone_fst_channel,
    output wire [`SLEC_LEVEL_W-1:0] tone_fst_x_level,
    output wire [`SLEC_LEVEL_W-1:0] tone_fst_z_level,
    output wire                     tone_fst_disabled,

    output wire            cls_valid,
    input  wire            cls_ready,
    output wire [CH_W-1:0] cls_channel,
    output wire            cls_urgent,
    output wire            cls_active,

    output wire                       stat_valid,
    input  wire                       stat_ready,
    output wire [           CH_W-1:0] stat_channel,
    output wire [`SLEC_STAT_ID_W-1:0] stat_id,
    output wire [               31:0] stat_value
);

  generate
    if (TONE_EN == 0) begin : g_off

      // -----------------------------------------------------------------------
      // Forwarding only
      // -----------------------------------------------------------------------
      // verilator lint_off UNUSEDSIGNAL
      // Without TONE_EN the level beat passes through, and every other input is ignored.
      wire unused_inputs = &{1'b0, clk, rst_n, init_valid, init_index, apply_valid,
                             apply_channel, apply_cfg, apply_new_call, apply_tail_change,
                             tone_frequency, tone_release, seq_lost, ingress_fst_x_data,
                             ingress_fst_z_data, cls_ready, stat_ready};
      // verilator lint_on UNUSEDSIGNAL

      assign tone_fst_valid    = ingress_fst_valid;
      assign tone_fst_channel  = ingress_fst_channel;
      assign tone_fst_x_level  = ingress_fst_x_level;
      assign tone_fst_z_level  = ingress_fst_z_level;
      assign tone_fst_disabled = 1'b0;
      assign cls_valid         = 1'b0;
      assign cls_channel       = {CH_W{1'b0}};
      assign cls_urgent        = 1'b0;
      assign cls_active        = 1'b0;
      assign stat_valid        = 1'b0;
      assign stat_channel      = {CH_W{1'b0}};
      assign stat_id           = `SLEC_STAT_STATE;
      assign stat_value        = 32'd0;

    end else begin : g_on

      // -----------------------------------------------------------------------
      // Reset stage
      // -----------------------------------------------------------------------
      wire rst_n_local;

      slec_reset_stage #(
          .COPIES(1)
      ) u_reset_stage (
          .clk        (clk),
          .rst_n      (rst_n),
          .rst_n_local(rst_n_local)
      );

      // -----------------------------------------------------------------------
      // Disabler
      // -----------------------------------------------------------------------
      slec_tone_core #(
          .NUM_CHANNELS(NUM_CHANNELS),
          .CH_W        (CH_W)
      ) u_core (
          .clk                (clk),
          .rst_n              (rst_n_local),
          .init_valid         (init_valid),
          .init_index         (init_index),
          .apply_valid        (apply_valid),
          .apply_channel      (apply_channel),
          .apply_cfg          (apply_cfg),
          .apply_new_call     (apply_new_call),
          .apply_tail_change  (apply_tail_change),
          .tone_frequency     (tone_frequency),
          .tone_release       (tone_release),
          .seq_lost           (seq_lost),
          .ingress_fst_valid  (ingress_fst_valid),
          .ingress_fst_channel(ingress_fst_channel),
          .ingress_fst_x_level(ingress_fst_x_level),
          .ingress_fst_z_level(ingress_fst_z_level),
          .ingress_fst_x_data (ingress_fst_x_data),
          .ingress_fst_z_data (ingress_fst_z_data),
          .tone_fst_valid     (tone_fst_valid),
          .tone_fst_channel   (tone_fst_channel),
          .tone_fst_x_level   (tone_fst_x_level),
          .tone_fst_z_level   (tone_fst_z_level),
          .tone_fst_disabled  (tone_fst_disabled),
          .cls_valid          (cls_valid),
          .cls_ready          (cls_ready),
          .cls_channel        (cls_channel),
          .cls_urgent         (cls_urgent),
          .cls_active         (cls_active),
          .stat_valid         (stat_valid),
          .stat_ready         (stat_ready),
          .stat_channel       (stat_channel),
          .stat_id            (stat_id),
          .stat_value         (stat_value)
      );
    end
  endgenerate

endmodule
