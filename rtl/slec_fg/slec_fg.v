// =============================================================================
// slec_fg.v
// Foreground convolution and echo cancellation engine
// =============================================================================

`include "slec_defs.vh"

module slec_fg #(
    parameter NUM_CHANNELS = 512,
    // verilator lint_off UNUSEDPARAM
    parameter NUM_TAPS     = 1024,
    // verilator lint_on UNUSEDPARAM
    parameter CH_W         = $clog2(NUM_CHANNELS)
) (
    input wire clk,
    input wire rst_n,

    // Initialization stream
    input wire            init_valid,
    input wire [CH_W-1:0] init_index,

    // Apply broadcast
    input wire                   apply_valid,
    input wire [       CH_W-1:0] apply_channel,
    input wire [`SLEC_CFG_W-1:0] apply_cfg,
    input wire                   apply_new_call,
    input wire                   apply_tail_change,

    // Sequencer
    input  wire seq_process_start,
    output wire fg_done,
    output wire fg_busy,

    // Send-in read port
    output wire                     fg_sin_req_valid,
    input  wire                     fg_sin_req_ready,
    output wire [         CH_W-1:0] fg_sin_req_channel,
    input  wire                     fg_sin_rsp_valid,
    input  wire [`SLEC_FRAME_W-1:0] fg_sin_rsp_z,
    input  wire [`SLEC_FRAME_W-1:0] fg_sin_rsp_raw,
    input  wire [`SLEC_FLAGS_W-1:0] fg_sin_rsp_flags,

    // FG-valid query
    output wire            fg_fgv_req_valid,
    output wire [CH_W-1:0] fg_fgv_req_channel,
    input  wire            fg_fgv_rsp_valid,
    input  wire            fg_fgv_rsp_set,

    // Coefficient read
    output wire                       fg_coef_req_valid,
    output wire [           CH_W-1:0] fg_coef_req_channel,
    output wire [                5:0] fg_coef_req_word,
    input  wire                       fg_coef_rsp_valid,
    input  wire [`SLEC_FG_WORD_W-1:0] fg_coef_rsp_data,

    // History read
    output wire                         fg_hist_req_valid,
    output wire [             CH_W-1:0] fg_hist_req_channel,
    output wire [      `SLEC_LAG_W-1:0] fg_hist_req_lag,
    input  wire                         fg_hist_rsp_valid,
    input  wire [`SLEC_HIST_WORD_W-1:0] fg_hist_rsp_data,

    // Cancelled frames
    output wire                     cf_valid,
    input  wire                     cf_ready,
    output wire [         CH_W-1:0] cf_channel,
    output wire [`SLEC_FRAME_W-1:0] cf_data,
    output wire [`SLEC_FRAME_W-1:0] cf_raw,
    output wire [`SLEC_FLAGS_W-1:0] cf_flags,
    output wire [  `SLEC_LAW_W-1:0] cf_law,
    output wire                     cf_bypass,
    output wire                     cf_mute,

    // Frame level of e_f
    output wire                     fst_valid,
    output wire [         CH_W-1:0] fst_channel,
    output wire [`SLEC_LEVEL_W-1:0] fst_level
);

  // Inputs are sunk until the datapath lands
  // verilator lint_off UNUSEDSIGNAL
  wire unused_inputs = &{1'b0, clk, rst_n, init_valid, init_index, apply_valid, apply_channel,
                           apply_cfg, apply_new_call, apply_tail_change, seq_process_start,
                           fg_sin_req_ready, fg_sin_rsp_valid, fg_sin_rsp_z, fg_sin_rsp_raw,
                           fg_sin_rsp_flags, fg_fgv_rsp_valid, fg_fgv_rsp_set, fg_coef_rsp_valid,
                           fg_coef_rsp_data, fg_hist_rsp_valid, fg_hist_rsp_data, cf_ready};
  // verilator lint_on UNUSEDSIGNAL

  assign fg_done             = 1'b0;
  assign fg_busy             = 1'b0;
  assign fg_sin_req_valid    = 1'b0;
  assign fg_sin_req_channel  = {CH_W{1'b0}};
  assign fg_fgv_req_valid    = 1'b0;
  assign fg_fgv_req_channel  = {CH_W{1'b0}};
  assign fg_coef_req_valid   = 1'b0;
  assign fg_coef_req_channel = {CH_W{1'b0}};
  assign fg_coef_req_word    = 6'd0;
  assign fg_hist_req_valid   = 1'b0;
  assign fg_hist_req_channel = {CH_W{1'b0}};
  assign fg_hist_req_lag     = {`SLEC_LAG_W{1'b0}};
  assign cf_valid            = 1'b0;
  assign cf_channel          = {CH_W{1'b0}};
  assign cf_data             = {`SLEC_FRAME_W{1'b0}};
  assign cf_raw              = {`SLEC_FRAME_W{1'b0}};
  assign cf_flags            = {`SLEC_FLAGS_W{1'b0}};
  assign cf_law              = {`SLEC_LAW_W{1'b0}};
  assign cf_bypass           = 1'b0;
  assign cf_mute             = 1'b0;
  assign fst_valid           = 1'b0;
  assign fst_channel         = {CH_W{1'b0}};
  assign fst_level           = {`SLEC_LEVEL_W{1'b0}};

endmodule
