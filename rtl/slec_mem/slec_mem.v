// =============================================================================
// slec_mem.v
// Model memories, arbitration, validity flags and readback
// =============================================================================

`include "slec_defs.vh"

module slec_mem #(
    parameter NUM_CHANNELS = 512,
    // verilator lint_off UNUSEDPARAM
    // Sizes the memories, which are not built into the skeleton yet.
    parameter NUM_TAPS     = 1024,
    // verilator lint_on UNUSEDPARAM
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS)
) (
    input wire clk,
    input wire rst_n,

    input wire                     init_valid,
    input wire [         CH_W-1:0] init_index,
    input wire [`SLEC_PHASE_W-1:0] seq_phase,

    input wire                   apply_valid,
    input wire [       CH_W-1:0] apply_channel,
    input wire [`SLEC_CFG_W-1:0] apply_cfg,
    input wire                   apply_new_call,
    input wire                   apply_tail_change,

    input  wire                         hist_wr_valid,
    output wire                         hist_wr_ready,
    input  wire [             CH_W-1:0] hist_wr_channel,
    input  wire [`SLEC_HIST_WORD_W-1:0] hist_wr_data,
    input  wire                         hist_advance,

    input  wire            fg_fgv_req_valid,
    input  wire [CH_W-1:0] fg_fgv_req_channel,
    output wire            fg_fgv_rsp_valid,
    output wire            fg_fgv_rsp_set,

    input  wire                       fg_coef_req_valid,
    input  wire [           CH_W-1:0] fg_coef_req_channel,
    input  wire [                5:0] fg_coef_req_word,
    output wire                       fg_coef_rsp_valid,
    output wire [`SLEC_FG_WORD_W-1:0] fg_coef_rsp_data,

    input  wire                         fg_hist_req_valid,
    input  wire [             CH_W-1:0] fg_hist_req_channel,
    input  wire [      `SLEC_LAG_W-1:0] fg_hist_req_lag,
    output wire                         fg_hist_rsp_valid,
    output wire [`SLEC_HIST_WORD_W-1:0] fg_hist_rsp_data,

    input  wire                         bg_hist_req_valid,
    output wire                         bg_hist_req_ready,
    input  wire [             CH_W-1:0] bg_hist_req_channel,
    input  wire [      `SLEC_LAG_W-1:0] bg_hist_req_lag,
    output wire                         bg_hist_rsp_valid,
    output wire [`SLEC_HIST_WORD_W-1:0] bg_hist_rsp_data,

    input  wire                       bg_coef_rd_req_valid,
    input  wire [           SL_W-1:0] bg_coef_rd_req_slot,
    input  wire [                5:0] bg_coef_rd_req_word,
    output wire                       bg_coef_rd_rsp_valid,
    output wire [`SLEC_BG_WORD_W-1:0] bg_coef_rd_rsp_data,

    input wire                       bg_coef_wr_valid,
    input wire [           SL_W-1:0] bg_coef_wr_slot,
    input wire [                5:0] bg_coef_wr_word,
    input wire [`SLEC_BG_WORD_W-1:0] bg_coef_wr_data,
    input wire                       bg_bgv_set_valid,
    input wire [           SL_W-1:0] bg_bgv_set_slot,
    input wire                       bgv_clr_valid,
    input wire [           SL_W-1:0] bgv_clr_slot,

    input  wire                    copy_cmd_valid,
    output wire                    copy_cmd_ready,
    input  wire [`SLEC_COPY_W-1:0] copy_cmd_kind,
    input  wire [        CH_W-1:0] copy_cmd_channel,
    input  wire [        SL_W-1:0] copy_cmd_slot,
    input  wire [`SLEC_TAIL_W-1:0] copy_cmd_tail,
    output wire                    copy_done,
    output wire                    copy_idle,

    input  wire                       rb_req_valid,
    output wire                       rb_req_ready,
    input  wire [`SLEC_RB_KIND_W-1:0] rb_req_kind,
    input  wire [                8:0] rb_req_index,
    input  wire [`SLEC_RB_ELEM_W-1:0] rb_req_element,
    output wire                       rb_rsp_valid,
    output wire [`SLEC_RB_DATA_W-1:0] rb_rsp_data
);

  // verilator lint_off UNUSEDSIGNAL
  // Port skeleton: the memories are not connected yet.
  wire unused_inputs = ^{
    init_valid, init_index, seq_phase, apply_valid, apply_channel, apply_cfg,
    apply_new_call, apply_tail_change, hist_wr_valid, hist_wr_channel,
    hist_wr_data, hist_advance, fg_fgv_req_channel, fg_coef_req_channel,
    fg_coef_req_word, fg_hist_req_channel, fg_hist_req_lag,
    bg_hist_req_valid, bg_hist_req_channel, bg_hist_req_lag,
    bg_coef_rd_req_slot, bg_coef_rd_req_word, bg_coef_wr_valid,
    bg_coef_wr_slot, bg_coef_wr_word, bg_coef_wr_data, bg_bgv_set_valid,
    bg_bgv_set_slot, bgv_clr_valid, bgv_clr_slot, copy_cmd_valid,
    copy_cmd_kind, copy_cmd_channel, copy_cmd_slot, copy_cmd_tail,
    rb_req_kind, rb_req_index, rb_req_element, rb_req_valid
  };
  // verilator lint_on UNUSEDSIGNAL

  reg [`SLEC_FG_RD_LAT-1:0] fgv_pipe_reg;
  reg [`SLEC_FG_RD_LAT-1:0] coef_pipe_reg;
  reg [`SLEC_FG_RD_LAT-1:0] hist_pipe_reg;
  reg [`SLEC_BG_RD_LAT-1:0] bg_coef_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fgv_pipe_reg     <= {`SLEC_FG_RD_LAT{1'b0}};
      coef_pipe_reg    <= {`SLEC_FG_RD_LAT{1'b0}};
      hist_pipe_reg    <= {`SLEC_FG_RD_LAT{1'b0}};
      bg_coef_pipe_reg <= {`SLEC_BG_RD_LAT{1'b0}};
    end else begin
      fgv_pipe_reg     <= {fgv_pipe_reg[`SLEC_FG_RD_LAT-2:0], fg_fgv_req_valid};
      coef_pipe_reg    <= {coef_pipe_reg[`SLEC_FG_RD_LAT-2:0], fg_coef_req_valid};
      hist_pipe_reg    <= {hist_pipe_reg[`SLEC_FG_RD_LAT-2:0], fg_hist_req_valid};
      bg_coef_pipe_reg <= {bg_coef_pipe_reg[`SLEC_BG_RD_LAT-2:0], bg_coef_rd_req_valid};
    end
  end

  assign hist_wr_ready        = 1'b1;
  assign fg_fgv_rsp_valid     = fgv_pipe_reg[`SLEC_FG_RD_LAT-1];
  assign fg_fgv_rsp_set       = 1'b0;
  assign fg_coef_rsp_valid    = coef_pipe_reg[`SLEC_FG_RD_LAT-1];
  assign fg_coef_rsp_data     = {`SLEC_FG_WORD_W{1'b0}};
  assign fg_hist_rsp_valid    = hist_pipe_reg[`SLEC_FG_RD_LAT-1];
  assign fg_hist_rsp_data     = {`SLEC_HIST_WORD_W{1'b0}};
  assign bg_hist_req_ready    = 1'b0;
  assign bg_hist_rsp_valid    = 1'b0;
  assign bg_hist_rsp_data     = {`SLEC_HIST_WORD_W{1'b0}};
  assign bg_coef_rd_rsp_valid = bg_coef_pipe_reg[`SLEC_BG_RD_LAT-1];
  assign bg_coef_rd_rsp_data  = {`SLEC_BG_WORD_W{1'b0}};
  assign copy_cmd_ready       = 1'b1;
  assign copy_done            = 1'b0;
  assign copy_idle            = 1'b1;
  assign rb_req_ready         = 1'b0;
  assign rb_rsp_valid         = 1'b0;
  assign rb_rsp_data          = {`SLEC_RB_DATA_W{1'b0}};

endmodule
