// =============================================================================
// slec_xfer.v
// Transfer control: interval levels, conditions, ERL and ERLE
// =============================================================================

`include "slec_defs.vh"

module slec_xfer #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS)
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

    input  wire seq_boundary_start,
    input  wire seq_frame_lost,
    output wire xfer_done,

    input wire                     ingress_fst_valid,
    input wire [         CH_W-1:0] ingress_fst_channel,
    input wire [`SLEC_LEVEL_W-1:0] ingress_fst_x_level,
    input wire [`SLEC_LEVEL_W-1:0] ingress_fst_z_level,
    input wire                     fg_fst_valid,
    input wire [         CH_W-1:0] fg_fst_channel,
    input wire [`SLEC_LEVEL_W-1:0] fg_fst_level,
    input wire                     bg_fst_valid,
    input wire [         CH_W-1:0] bg_fst_channel,
    input wire [`SLEC_LEVEL_W-1:0] bg_fst_level,

    input wire            grant_valid,
    input wire [CH_W-1:0] grant_channel,
    input wire [SL_W-1:0] grant_slot,
    input wire            release_valid,
    input wire [CH_W-1:0] release_channel,
    input wire [SL_W-1:0] release_slot,

    output wire                    xfer_req_valid,
    input  wire                    xfer_req_ready,
    output wire [        CH_W-1:0] xfer_req_channel,
    output wire [        SL_W-1:0] xfer_req_slot,
    output wire [`SLEC_TAIL_W-1:0] xfer_req_tail,

    output wire                       cls_valid,
    input  wire                       cls_ready,
    output wire [           CH_W-1:0] cls_channel,
    output wire [`SLEC_CLS_SRC_W-1:0] cls_source,
    output wire                       cls_urgent,
    output wire                       cls_active,

    output wire                       stat_valid,
    input  wire                       stat_ready,
    output wire [           CH_W-1:0] stat_channel,
    output wire [`SLEC_STAT_ID_W-1:0] stat_id,
    output wire [               31:0] stat_value,

    output wire                     ev_valid,
    input  wire                     ev_ready,
    output wire [`SLEC_TUSER_W-1:0] ev_channel,
    output wire                     ev_stream,
    output wire [   `SLEC_EV_W-1:0] ev_code
);

  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= seq_boundary_start;
    end
  end

  assign xfer_done        = done_reg;
  assign xfer_req_valid   = 1'b0;
  assign xfer_req_channel = {CH_W{1'b0}};
  assign xfer_req_slot    = {SL_W{1'b0}};
  assign xfer_req_tail    = {`SLEC_TAIL_W{1'b0}};
  assign cls_valid        = 1'b0;
  assign cls_channel      = {CH_W{1'b0}};
  assign cls_source       = `SLEC_CLS_XFER;
  assign cls_urgent       = 1'b0;
  assign cls_active       = 1'b0;
  assign stat_valid       = 1'b0;
  assign stat_channel     = {CH_W{1'b0}};
  assign stat_id          = `SLEC_STAT_ERL;
  assign stat_value       = 32'd0;
  assign ev_valid         = 1'b0;
  assign ev_channel       = {`SLEC_TUSER_W{1'b0}};
  assign ev_stream        = `SLEC_STREAM_RIN;
  assign ev_code          = `SLEC_EV_TRANSFER;

  // Inputs used once the pass is built
  wire unused_inputs = &{1'b0, init_valid, init_index, apply_valid, apply_channel, apply_cfg,
                         apply_new_call, apply_tail_change, seq_frame_lost, ingress_fst_valid,
                         ingress_fst_channel, ingress_fst_x_level, ingress_fst_z_level,
                         fg_fst_valid, fg_fst_channel, fg_fst_level, bg_fst_valid,
                         bg_fst_channel, bg_fst_level, grant_valid, grant_channel, grant_slot,
                         release_valid, release_channel, release_slot, xfer_req_ready,
                         cls_ready, stat_ready, ev_ready};

endmodule
