// =============================================================================
// slec_csr_stat_merge.v
// Round-robin merge of two statistics streams
// =============================================================================

`include "slec_defs.vh"

module slec_csr_stat_merge #(
    parameter CH_W = 9
) (
    input wire clk,
    input wire rst_n,

    input  wire                       a_valid,
    output wire                       a_ready,
    input  wire [           CH_W-1:0] a_channel,
    input  wire [`SLEC_STAT_ID_W-1:0] a_id,
    input  wire [               31:0] a_value,

    input  wire                       b_valid,
    output wire                       b_ready,
    input  wire [           CH_W-1:0] b_channel,
    input  wire [`SLEC_STAT_ID_W-1:0] b_id,
    input  wire [               31:0] b_value,

    output wire                       out_valid,
    input  wire                       out_ready,
    output wire [           CH_W-1:0] out_channel,
    output wire [`SLEC_STAT_ID_W-1:0] out_id,
    output wire [               31:0] out_value
);

  // -------------------------------------------------------------------------
  // Grant
  // -------------------------------------------------------------------------
  // The grant only moves after a completed transfer, so a source that is
  // waiting keeps its payload on the output until it is taken.
  reg  prefer_b_reg;
  wire grant_b;

  assign grant_b     = b_valid & (prefer_b_reg | !a_valid);
  assign out_valid   = a_valid | b_valid;
  assign out_channel = grant_b ? b_channel : a_channel;
  assign out_id      = grant_b ? b_id : a_id;
  assign out_value   = grant_b ? b_value : a_value;
  assign a_ready     = out_ready & !grant_b;
  assign b_ready     = out_ready & grant_b;

  always @(posedge clk) begin
    if (!rst_n) begin
      prefer_b_reg <= 1'b0;
    end else if (out_valid && out_ready) begin
      prefer_b_reg <= !grant_b;
    end
  end

endmodule
