// =============================================================================
// slec_egress.v
// Send-out: mute, bypass, G.711 compression
// =============================================================================

`include "slec_defs.vh"

// verilator lint_off UNUSEDSIGNAL
// Ports are fixed ahead of the logic.
module slec_egress #(
    parameter NUM_CHANNELS = 512,
    parameter CH_W         = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1
) (
    input wire clk,
    input wire rst_n,

    input  wire                     cf_valid,
    output wire                     cf_ready,
    input  wire [         CH_W-1:0] cf_channel,
    input  wire [`SLEC_FRAME_W-1:0] cf_data,
    input  wire [`SLEC_FRAME_W-1:0] cf_raw,
    input  wire [`SLEC_FLAGS_W-1:0] cf_flags,
    input  wire [  `SLEC_LAW_W-1:0] cf_law,
    input  wire                     cf_bypass,
    input  wire                     cf_mute,

    output wire [ `SLEC_AXIS_W-1:0] m_axis_sout_tdata,
    output wire [`SLEC_TUSER_W-1:0] m_axis_sout_tuser,
    output wire                     m_axis_sout_tlast,
    output wire                     m_axis_sout_tvalid,
    input  wire                     m_axis_sout_tready
);

  assign cf_ready           = 1'b0;
  assign m_axis_sout_tdata  = {`SLEC_AXIS_W{1'b0}};
  assign m_axis_sout_tuser  = {`SLEC_TUSER_W{1'b0}};
  assign m_axis_sout_tlast  = 1'b0;
  assign m_axis_sout_tvalid = 1'b0;

endmodule
// verilator lint_on UNUSEDSIGNAL
