// =============================================================================
// slec_tone_corr.v
// Frame correlation of one stream with the reference
// =============================================================================

`include "slec_defs.vh"

module slec_tone_corr (
    input wire clk,

    input  wire [`SLEC_FRAME_W-1:0] data,
    input  wire [             63:0] coef_cos,
    input  wire [             63:0] coef_sin,
    output wire [             14:0] frame_i,
    output wire [             14:0] frame_q
);

  localparam SAMPLES = `SLEC_FRAME_SAMPLES;
  localparam PRODUCT_W = 24;
  localparam SUM_W = 26;

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  reg signed [PRODUCT_W-1:0] product_i_reg[0:SAMPLES-1];
  reg signed [PRODUCT_W-1:0] product_q_reg[0:SAMPLES-1];

  integer k;

  always @(posedge clk) begin
    for (k = 0; k < SAMPLES; k = k + 1) begin
      product_i_reg[k] <= $signed(data[16*k+:16]) * $signed(coef_cos[8*k+:8]);
      product_q_reg[k] <= $signed(data[16*k+:16]) * $signed(coef_sin[8*k+:8]);
    end
  end

  // ---------------------------------------------------------------------------
  // Adder tree
  // ---------------------------------------------------------------------------
  reg signed [SUM_W-1:0] pair_i_reg[0:3];
  reg signed [SUM_W-1:0] pair_q_reg[0:3];
  reg signed [SUM_W-1:0] quad_i_reg[0:1];
  reg signed [SUM_W-1:0] quad_q_reg[0:1];
  reg signed [SUM_W-1:0] sum_i_reg;
  reg signed [SUM_W-1:0] sum_q_reg;

  integer p;

  always @(posedge clk) begin
    for (p = 0; p < 4; p = p + 1) begin
      pair_i_reg[p] <= {{2{product_i_reg[2*p][PRODUCT_W-1]}}, product_i_reg[2*p]} +
                       {{2{product_i_reg[2*p+1][PRODUCT_W-1]}}, product_i_reg[2*p+1]};
      pair_q_reg[p] <= {{2{product_q_reg[2*p][PRODUCT_W-1]}}, product_q_reg[2*p]} +
                       {{2{product_q_reg[2*p+1][PRODUCT_W-1]}}, product_q_reg[2*p+1]};
    end
    for (p = 0; p < 2; p = p + 1) begin
      quad_i_reg[p] <= pair_i_reg[2*p] + pair_i_reg[2*p+1];
      quad_q_reg[p] <= pair_q_reg[2*p] + pair_q_reg[2*p+1];
    end
    sum_i_reg <= quad_i_reg[0] + quad_i_reg[1];
    sum_q_reg <= quad_q_reg[0] + quad_q_reg[1];
  end

  // ---------------------------------------------------------------------------
  // Rounding to the block scale
  // ---------------------------------------------------------------------------
  reg [14:0] frame_i_reg;
  reg [14:0] frame_q_reg;

  // Bits below 2^11 only carry into the kept bits
  // verilator lint_off UNUSEDSIGNAL
  wire [SUM_W-1:0] rounded_i = sum_i_reg + 26'd1024;
  wire [SUM_W-1:0] rounded_q = sum_q_reg + 26'd1024;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    frame_i_reg <= rounded_i[25:11];
    frame_q_reg <= rounded_q[25:11];
  end

  assign frame_i = frame_i_reg;
  assign frame_q = frame_q_reg;

endmodule
