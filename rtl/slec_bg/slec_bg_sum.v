// =============================================================================
// slec_bg_sum.v
// Pipelined sum of the 16 lane results
// =============================================================================

module slec_bg_sum #(
    parameter IN_W = 32
) (
    input  wire               clk,
    input  wire [16*IN_W-1:0] in_terms,
    output wire [   IN_W+3:0] out_sum
);

  localparam OUT_W = IN_W + 4;

  // ---------------------------------------------------------------------------
  // Four adder levels, one per stage
  // ---------------------------------------------------------------------------
  wire signed [OUT_W-1:0] term[0:15];

  genvar t;
  generate
    for (t = 0; t < 16; t = t + 1) begin : g_term
      assign term[t] = {{4{in_terms[(t+1)*IN_W-1]}}, in_terms[t*IN_W+:IN_W]};
    end
  endgenerate

  reg signed [OUT_W-1:0] level1_reg [0:7];
  reg signed [OUT_W-1:0] level2_reg [0:3];
  reg signed [OUT_W-1:0] level3_reg [0:1];
  reg signed [OUT_W-1:0] level4_reg;
  integer                k;

  always @(posedge clk) begin
    for (k = 0; k < 8; k = k + 1) begin
      level1_reg[k] <= term[2*k] + term[2*k+1];
    end
    for (k = 0; k < 4; k = k + 1) begin
      level2_reg[k] <= level1_reg[2*k] + level1_reg[2*k+1];
    end
    for (k = 0; k < 2; k = k + 1) begin
      level3_reg[k] <= level2_reg[2*k] + level2_reg[2*k+1];
    end
    level4_reg <= level3_reg[0] + level3_reg[1];
  end

  assign out_sum = level4_reg;

endmodule
