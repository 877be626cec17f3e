// =============================================================================
// slec_gate_top.v
// Parameter shell around the synthesized block netlist
// =============================================================================

`include "slec_defs.vh"

// The netlist has lost its parameters, which the testbench reads from the
// top level. The values given here must be those of the synthesis.
module slec_gate_top #(
    parameter NUM_CHANNELS = 8,
    parameter NUM_TAPS     = 64,
    parameter NUM_SLOTS    = 4,
    parameter NUM_GROUPS   = 8,
    parameter TONE_EN      = 1,
    parameter CNG_EN       = 1,
    parameter IPNLMS_EN    = 1,
    parameter FRAME_INIT   = 4096,
    parameter QUANTUM_INIT = 64
) (
    input wire clk,
    input wire rst_n,

    input  wire [ `SLEC_AXIS_W-1:0] s_axis_rin_tdata,
    input  wire [`SLEC_TUSER_W-1:0] s_axis_rin_tuser,
    input  wire                     s_axis_rin_tlast,
    input  wire                     s_axis_rin_tvalid,
    output wire                     s_axis_rin_tready,

    input  wire [ `SLEC_AXIS_W-1:0] s_axis_sin_tdata,
    input  wire [`SLEC_TUSER_W-1:0] s_axis_sin_tuser,
    input  wire                     s_axis_sin_tlast,
    input  wire                     s_axis_sin_tvalid,
    output wire                     s_axis_sin_tready,

    output wire [ `SLEC_AXIS_W-1:0] m_axis_sout_tdata,
    output wire [`SLEC_TUSER_W-1:0] m_axis_sout_tuser,
    output wire                     m_axis_sout_tlast,
    output wire                     m_axis_sout_tvalid,
    input  wire                     m_axis_sout_tready,

    input  wire [`SLEC_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [                31:0] s_apb_pwdata,
    input  wire [                 3:0] s_apb_pstrb,
    input  wire [                 2:0] s_apb_pprot,
    output wire                        s_apb_pready,
    output wire [                31:0] s_apb_prdata,
    output wire                        s_apb_pslverr,

    output wire irq,
    output wire frame_tick
);

  slec_top_netlist u_netlist (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_rin_tdata  (s_axis_rin_tdata),
      .s_axis_rin_tuser  (s_axis_rin_tuser),
      .s_axis_rin_tlast  (s_axis_rin_tlast),
      .s_axis_rin_tvalid (s_axis_rin_tvalid),
      .s_axis_rin_tready (s_axis_rin_tready),
      .s_axis_sin_tdata  (s_axis_sin_tdata),
      .s_axis_sin_tuser  (s_axis_sin_tuser),
      .s_axis_sin_tlast  (s_axis_sin_tlast),
      .s_axis_sin_tvalid (s_axis_sin_tvalid),
      .s_axis_sin_tready (s_axis_sin_tready),
      .m_axis_sout_tdata (m_axis_sout_tdata),
      .m_axis_sout_tuser (m_axis_sout_tuser),
      .m_axis_sout_tlast (m_axis_sout_tlast),
      .m_axis_sout_tvalid(m_axis_sout_tvalid),
      .m_axis_sout_tready(m_axis_sout_tready),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_pready      (s_apb_pready),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pslverr     (s_apb_pslverr),
      .irq               (irq),
      .frame_tick        (frame_tick)
  );

endmodule
