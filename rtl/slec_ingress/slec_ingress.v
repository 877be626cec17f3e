// =============================================================================
// slec_ingress.v
// Frame assembly, expansion, filtering and history commit
// =============================================================================

`include "slec_defs.vh"

module slec_ingress #(
    parameter NUM_CHANNELS = 512,
    parameter CH_W         = $clog2(NUM_CHANNELS)
) (
    input wire clk,
    input wire rst_n,

    // Initialization stream
    input wire            init_valid,
    input wire [CH_W-1:0] init_index,
    input wire            init_busy,

    // Receive-in
    input  wire [ `SLEC_AXIS_W-1:0] s_axis_rin_tdata,
    input  wire [`SLEC_TUSER_W-1:0] s_axis_rin_tuser,
    input  wire                     s_axis_rin_tlast,
    input  wire                     s_axis_rin_tvalid,
    output wire                     s_axis_rin_tready,

    // Send-in
    input  wire [ `SLEC_AXIS_W-1:0] s_axis_sin_tdata,
    input  wire [`SLEC_TUSER_W-1:0] s_axis_sin_tuser,
    input  wire                     s_axis_sin_tlast,
    input  wire                     s_axis_sin_tvalid,
    output wire                     s_axis_sin_tready,

    // Sequencer
    input wire                     seq_tick,
    input wire                     seq_rx_start,
    input wire [ `SLEC_BANK_W-1:0] seq_rx_rin_bank,
    input wire [ `SLEC_BANK_W-1:0] seq_rx_sin_bank,
    input wire                     seq_hist_start,
    input wire [`SLEC_HKIND_W-1:0] seq_hist_kind,
    input wire [ `SLEC_BANK_W-1:0] seq_hist_rin_bank,
    input wire [ `SLEC_BANK_W-1:0] seq_process_sin_bank,

    // Reception pass
    input  wire                   rxcfg_valid,
    input  wire [       CH_W-1:0] rxcfg_channel,
    input  wire                   rxcfg_enable,
    input  wire [`SLEC_LAW_W-1:0] rxcfg_law,
    input  wire                   rxcfg_hpf,
    input  wire                   rxcfg_new_call,
    input  wire                   rxcfg_last,
    output wire                   rx_done,

    // History commit
    output wire                     hist_wr_valid,
    input  wire                     hist_wr_ready,
    output wire [         CH_W-1:0] hist_wr_channel,
    output wire [`SLEC_FRAME_W-1:0] hist_wr_data,
    output wire                     hist_advance,
    output wire                     hist_done,

    // Foreground send-in port
    input  wire                     fg_sin_req_valid,
    output wire                     fg_sin_req_ready,
    input  wire [         CH_W-1:0] fg_sin_req_channel,
    output wire                     fg_sin_rsp_valid,
    output wire [`SLEC_FRAME_W-1:0] fg_sin_rsp_z,
    output wire [`SLEC_FRAME_W-1:0] fg_sin_rsp_raw,
    output wire [`SLEC_FLAGS_W-1:0] fg_sin_rsp_flags,

    // Background send-in port
    input  wire                     bg_sin_req_valid,
    output wire                     bg_sin_req_ready,
    input  wire [         CH_W-1:0] bg_sin_req_channel,
    output wire                     bg_sin_rsp_valid,
    output wire [`SLEC_FRAME_W-1:0] bg_sin_rsp_z,
    output wire [`SLEC_FLAGS_W-1:0] bg_sin_rsp_flags,

    // Frame levels
    output wire                     fst_valid,
    output wire [         CH_W-1:0] fst_channel,
    output wire [`SLEC_LEVEL_W-1:0] fst_x_level,
    output wire [`SLEC_LEVEL_W-1:0] fst_z_level,

    // Frame events
    output wire                     ev_valid,
    input  wire                     ev_ready,
    output wire [`SLEC_TUSER_W-1:0] ev_channel,
    output wire                     ev_stream,
    output wire [   `SLEC_EV_W-1:0] ev_code
);

  // Placeholder outputs until the datapath lands
  assign s_axis_rin_tready = 1'b0;
  assign s_axis_sin_tready = 1'b0;
  assign rx_done           = 1'b0;
  assign hist_wr_valid     = 1'b0;
  assign hist_wr_channel   = {CH_W{1'b0}};
  assign hist_wr_data      = {`SLEC_FRAME_W{1'b0}};
  assign hist_advance      = 1'b0;
  assign hist_done         = 1'b0;
  assign fg_sin_req_ready  = 1'b0;
  assign fg_sin_rsp_valid  = 1'b0;
  assign fg_sin_rsp_z      = {`SLEC_FRAME_W{1'b0}};
  assign fg_sin_rsp_raw    = {`SLEC_FRAME_W{1'b0}};
  assign fg_sin_rsp_flags  = {`SLEC_FLAGS_W{1'b0}};
  assign bg_sin_req_ready  = 1'b0;
  assign bg_sin_rsp_valid  = 1'b0;
  assign bg_sin_rsp_z      = {`SLEC_FRAME_W{1'b0}};
  assign bg_sin_rsp_flags  = {`SLEC_FLAGS_W{1'b0}};
  assign fst_valid         = 1'b0;
  assign fst_channel       = {CH_W{1'b0}};
  assign fst_x_level       = {`SLEC_LEVEL_W{1'b0}};
  assign fst_z_level       = {`SLEC_LEVEL_W{1'b0}};
  assign ev_valid          = 1'b0;
  assign ev_channel        = {`SLEC_TUSER_W{1'b0}};
  assign ev_stream         = 1'b0;
  assign ev_code           = {`SLEC_EV_W{1'b0}};

  // verilator lint_off UNUSEDSIGNAL
  // Inputs are consumed once the datapath is in place.
  wire unused_inputs = &{1'b0, clk, rst_n, init_valid, init_index, init_busy,
                           s_axis_rin_tdata, s_axis_rin_tuser, s_axis_rin_tlast,
                           s_axis_rin_tvalid, s_axis_sin_tdata, s_axis_sin_tuser,
                           s_axis_sin_tlast, s_axis_sin_tvalid, seq_tick,
                           seq_rx_start, seq_rx_rin_bank, seq_rx_sin_bank,
                           seq_hist_start, seq_hist_kind, seq_hist_rin_bank,
                           seq_process_sin_bank, rxcfg_valid, rxcfg_channel,
                           rxcfg_enable, rxcfg_law, rxcfg_hpf, rxcfg_new_call,
                           rxcfg_last, hist_wr_ready, fg_sin_req_valid,
                           fg_sin_req_channel, bg_sin_req_valid,
                           bg_sin_req_channel, ev_ready};
  // verilator lint_on UNUSEDSIGNAL

endmodule
