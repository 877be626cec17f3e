// =============================================================================
// slec_bg.v
// Background adaptation engine
// =============================================================================

`include "slec_defs.vh"

module slec_bg #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_TAPS     = 1024,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter IPNLMS_EN    = 1,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS)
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
    input  wire seq_frame_lost,
    output wire bg_done,
    output wire bg_busy,

    // Slot stream
    input  wire            slot_valid,
    output wire            slot_ready,
    input  wire [SL_W-1:0] slot_index,
    input  wire [CH_W-1:0] slot_channel,
    input  wire            slot_occupied,
    input  wire            slot_reset,
    input  wire            slot_last,

    // Send-in read port
    output wire                     bg_sin_req_valid,
    input  wire                     bg_sin_req_ready,
    output wire [         CH_W-1:0] bg_sin_req_channel,
    input  wire                     bg_sin_rsp_valid,
    input  wire [`SLEC_FRAME_W-1:0] bg_sin_rsp_z,
    input  wire [`SLEC_FLAGS_W-1:0] bg_sin_rsp_flags,

    // History read
    output wire                         bg_hist_req_valid,
    input  wire                         bg_hist_req_ready,
    output wire [             CH_W-1:0] bg_hist_req_channel,
    output wire [      `SLEC_LAG_W-1:0] bg_hist_req_lag,
    input  wire                         bg_hist_rsp_valid,
    input  wire [`SLEC_HIST_WORD_W-1:0] bg_hist_rsp_data,

    // Coefficient read
    output wire                       bg_coef_rd_req_valid,
    output wire [           SL_W-1:0] bg_coef_rd_req_slot,
    output wire [                5:0] bg_coef_rd_req_word,
    input  wire                       bg_coef_rd_rsp_valid,
    input  wire [`SLEC_BG_WORD_W-1:0] bg_coef_rd_rsp_data,

    // Coefficient write and BG-valid
    output wire                       bg_coef_wr_valid,
    output wire [           SL_W-1:0] bg_coef_wr_slot,
    output wire [                5:0] bg_coef_wr_word,
    output wire [`SLEC_BG_WORD_W-1:0] bg_coef_wr_data,
    output wire                       bg_bgv_set_valid,
    output wire [           SL_W-1:0] bg_bgv_set_slot,

    // Frame level of e_b
    output wire                     fst_valid,
    output wire [         CH_W-1:0] fst_channel,
    output wire [`SLEC_LEVEL_W-1:0] fst_level
);

  // verilator lint_off UNUSEDSIGNAL
  // Inputs are sunk until the datapath lands
  wire unused_inputs = &{1'b0, init_valid, init_index, apply_valid, apply_channel, apply_cfg,
                         apply_new_call, apply_tail_change, seq_process_start, seq_frame_lost,
                         slot_valid, slot_index, slot_channel, slot_occupied, slot_reset,
                         slot_last, bg_sin_req_ready, bg_sin_rsp_valid, bg_sin_rsp_z,
                         bg_sin_rsp_flags, bg_hist_req_ready, bg_hist_rsp_valid, bg_hist_rsp_data,
                         bg_coef_rd_rsp_valid, bg_coef_rd_rsp_data, clk, rst_n};
  // verilator lint_on UNUSEDSIGNAL

  assign bg_done = 1'b0;
  assign bg_busy = 1'b0;
  assign slot_ready = 1'b0;
  assign bg_sin_req_valid = 1'b0;
  assign bg_sin_req_channel = {CH_W{1'b0}};
  assign bg_hist_req_valid = 1'b0;
  assign bg_hist_req_channel = {CH_W{1'b0}};
  assign bg_hist_req_lag = {`SLEC_LAG_W{1'b0}};
  assign bg_coef_rd_req_valid = 1'b0;
  assign bg_coef_rd_req_slot = {SL_W{1'b0}};
  assign bg_coef_rd_req_word = 6'd0;
  assign bg_coef_wr_valid = 1'b0;
  assign bg_coef_wr_slot = {SL_W{1'b0}};
  assign bg_coef_wr_word = 6'd0;
  assign bg_coef_wr_data = {`SLEC_BG_WORD_W{1'b0}};
  assign bg_bgv_set_valid = 1'b0;
  assign bg_bgv_set_slot = {SL_W{1'b0}};
  assign fst_valid = 1'b0;
  assign fst_channel = {CH_W{1'b0}};
  assign fst_level = {`SLEC_LEVEL_W{1'b0}};

endmodule
