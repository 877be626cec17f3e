// =============================================================================
// slec_sched_alloc.v
// Slot allocation: tables, passes and streams
// =============================================================================

`include "slec_defs.vh"

module slec_sched_alloc #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter NUM_GROUPS   = 8,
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

    input wire [NUM_GROUPS*9-1:0] group_reserve,

    input  wire seq_process_start,
    input  wire seq_boundary_start,
    input  wire seq_quantum_end,
    input  wire seq_frame_lost,
    output wire alloc_done,

    input  wire                       cls_valid,
    output wire                       cls_ready,
    input  wire [           CH_W-1:0] cls_channel,
    input  wire [`SLEC_CLS_SRC_W-1:0] cls_source,
    input  wire                       cls_urgent,
    input  wire                       cls_active,

    output wire            slot_valid,
    input  wire            slot_ready,
    output wire [SL_W-1:0] slot_index,
    output wire [CH_W-1:0] slot_channel,
    output wire            slot_occupied,
    output wire            slot_reset,
    output wire            slot_last,

    output wire            grant_valid,
    output wire [CH_W-1:0] grant_channel,
    output wire [SL_W-1:0] grant_slot,
    output wire            release_valid,
    output wire [CH_W-1:0] release_channel,
    output wire [SL_W-1:0] release_slot,

    input  wire                    xfer_req_valid,
    output wire                    xfer_req_ready,
    input  wire [        CH_W-1:0] xfer_req_channel,
    input  wire [        SL_W-1:0] xfer_req_slot,
    input  wire [`SLEC_TAIL_W-1:0] xfer_req_tail,
    input  wire                    xfer_done_in,

    output wire                    copy_cmd_valid,
    input  wire                    copy_cmd_ready,
    output wire [`SLEC_COPY_W-1:0] copy_cmd_kind,
    output wire [        CH_W-1:0] copy_cmd_channel,
    output wire [        SL_W-1:0] copy_cmd_slot,
    output wire [`SLEC_TAIL_W-1:0] copy_cmd_tail,
    input  wire                    copy_done,

    output wire            bgv_clr_valid,
    output wire [SL_W-1:0] bgv_clr_slot,

    output wire                       stat_valid,
    input  wire                       stat_ready,
    output wire [           CH_W-1:0] stat_channel,
    output wire [`SLEC_STAT_ID_W-1:0] stat_id,
    output wire [               31:0] stat_value
);

  // verilator lint_off UNUSEDSIGNAL
  // Port list only: the allocation logic is not connected yet.
  wire unused_inputs = &{1'b0, init_valid, init_index, apply_valid, apply_channel, apply_cfg,
                         apply_new_call, apply_tail_change, group_reserve, seq_process_start,
                         seq_boundary_start, seq_quantum_end, seq_frame_lost, cls_valid,
                         cls_channel, cls_source, cls_urgent, cls_active, slot_ready,
                         xfer_req_valid, xfer_req_channel, xfer_req_slot, xfer_req_tail,
                         xfer_done_in, copy_cmd_ready, copy_done, stat_ready};
  // verilator lint_on UNUSEDSIGNAL

  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= seq_boundary_start;
    end
  end

  assign alloc_done       = done_reg;
  assign cls_ready        = 1'b0;
  assign slot_valid       = 1'b0;
  assign slot_index       = {SL_W{1'b0}};
  assign slot_channel     = {CH_W{1'b0}};
  assign slot_occupied    = 1'b0;
  assign slot_reset       = 1'b0;
  assign slot_last        = 1'b0;
  assign grant_valid      = 1'b0;
  assign grant_channel    = {CH_W{1'b0}};
  assign grant_slot       = {SL_W{1'b0}};
  assign release_valid    = 1'b0;
  assign release_channel  = {CH_W{1'b0}};
  assign release_slot     = {SL_W{1'b0}};
  assign xfer_req_ready   = 1'b0;
  assign copy_cmd_valid   = 1'b0;
  assign copy_cmd_kind    = `SLEC_COPY_TRANSFER;
  assign copy_cmd_channel = {CH_W{1'b0}};
  assign copy_cmd_slot    = {SL_W{1'b0}};
  assign copy_cmd_tail    = {`SLEC_TAIL_W{1'b0}};
  assign bgv_clr_valid    = 1'b0;
  assign bgv_clr_slot     = {SL_W{1'b0}};
  assign stat_valid       = 1'b0;
  assign stat_channel     = {CH_W{1'b0}};
  assign stat_id          = `SLEC_STAT_STATE;
  assign stat_value       = 32'd0;

endmodule
