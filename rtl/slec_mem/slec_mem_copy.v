// =============================================================================
// slec_mem_copy.v
// Copy engine for transfer, park and warm load
// =============================================================================

`include "slec_defs.vh"

module slec_mem_copy #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_TAPS     = 1024,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS),
    parameter WORD_W       = $clog2(NUM_TAPS / `SLEC_WORD_TAPS)
) (
    input wire clk,
    input wire rst_n,

    input wire                     accept_enable,
    input wire [`SLEC_PHASE_W-1:0] seq_phase,

    input  wire                    copy_cmd_valid,
    output wire                    copy_cmd_ready,
    input  wire [`SLEC_COPY_W-1:0] copy_cmd_kind,
    input  wire [        CH_W-1:0] copy_cmd_channel,
    input  wire [        SL_W-1:0] copy_cmd_slot,
    input  wire [`SLEC_TAIL_W-1:0] copy_cmd_tail,
    output wire                    copy_done,
    output wire                    copy_idle,

    input wire [NUM_CHANNELS-1:0] fgv_bits,
    input wire [NUM_CHANNELS-1:0] parkv_bits,
    input wire [   NUM_SLOTS-1:0] bgv_bits,

    output wire            fgv_set_valid,
    output wire [CH_W-1:0] fgv_set_channel,
    output wire            parkv_set_valid,
    output wire [CH_W-1:0] parkv_set_channel,
    output wire            bgv_set_valid,
    output wire [SL_W-1:0] bgv_set_slot,

    output wire                       fg_ce,
    output wire                       fg_we,
    output wire [    CH_W+WORD_W-1:0] fg_addr,
    output wire [`SLEC_FG_WORD_W-1:0] fg_wdata,
    output wire                       park_ce,
    output wire                       park_we,
    output wire [    CH_W+WORD_W-1:0] park_addr,
    output wire [`SLEC_FG_WORD_W-1:0] park_wdata,
    output wire [                1:0] bg_ce,
    output wire                       bg_we,
    output wire [    SL_W+WORD_W-2:0] bg_addr,
    output wire [`SLEC_BG_WORD_W-1:0] bg_wdata,

    input wire [`SLEC_FG_WORD_W-1:0] fg_rdata,
    input wire [`SLEC_FG_WORD_W-1:0] park_rdata,
    input wire [`SLEC_BG_WORD_W-1:0] bg0_rdata,
    input wire [`SLEC_BG_WORD_W-1:0] bg1_rdata
);

  // verilator lint_off UNUSEDSIGNAL
  // The engine is not built yet: commands are taken and never completed.
  wire unused_inputs = ^{
    rst_n, seq_phase, copy_cmd_valid, copy_cmd_kind, copy_cmd_channel,
    copy_cmd_slot, copy_cmd_tail, fgv_bits, parkv_bits, bgv_bits, fg_rdata,
    park_rdata, bg0_rdata, bg1_rdata, clk
  };
  // verilator lint_on UNUSEDSIGNAL

  assign copy_cmd_ready    = accept_enable;
  assign copy_done         = 1'b0;
  assign copy_idle         = 1'b1;
  assign fgv_set_valid     = 1'b0;
  assign fgv_set_channel   = {CH_W{1'b0}};
  assign parkv_set_valid   = 1'b0;
  assign parkv_set_channel = {CH_W{1'b0}};
  assign bgv_set_valid     = 1'b0;
  assign bgv_set_slot      = {SL_W{1'b0}};
  assign fg_ce             = 1'b0;
  assign fg_we             = 1'b0;
  assign fg_addr           = {(CH_W + WORD_W) {1'b0}};
  assign fg_wdata          = {`SLEC_FG_WORD_W{1'b0}};
  assign park_ce           = 1'b0;
  assign park_we           = 1'b0;
  assign park_addr         = {(CH_W + WORD_W) {1'b0}};
  assign park_wdata        = {`SLEC_FG_WORD_W{1'b0}};
  assign bg_ce             = 2'b00;
  assign bg_we             = 1'b0;
  assign bg_addr           = {(SL_W + WORD_W - 1) {1'b0}};
  assign bg_wdata          = {`SLEC_BG_WORD_W{1'b0}};

endmodule
