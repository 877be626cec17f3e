// =============================================================================
// slec_ingress_g711.v
// G.711 A-law and mu-law expander
// =============================================================================

`include "slec_defs.vh"

module slec_ingress_g711 (
    input  wire [               7:0] code,
    input  wire                      ulaw,
    output wire [`SLEC_SAMPLE_W-1:0] sample
);

  localparam SAMPLE_W = `SLEC_SAMPLE_W;
  localparam ALAW_XOR = 8'h55;
  localparam ULAW_BIAS = 16'd132;

  // -------------------------------------------------------------------------
  // A-law
  // -------------------------------------------------------------------------
  wire [         7:0] alaw_ix = code ^ ALAW_XOR;
  wire [         2:0] alaw_exp = alaw_ix[6:4];
  wire [         3:0] alaw_mant = alaw_ix[3:0];
  wire [         8:0] alaw_base = {(alaw_exp != 3'd0), alaw_mant, 4'b1000};
  wire [         2:0] alaw_shift = (alaw_exp > 3'd1) ? (alaw_exp - 3'd1) : 3'd0;
  wire [SAMPLE_W-1:0] alaw_mag = {7'd0, alaw_base} << alaw_shift;
  wire [SAMPLE_W-1:0] alaw_sample = alaw_ix[7] ? alaw_mag : (~alaw_mag + 16'd1);

  // -------------------------------------------------------------------------
  // mu-law
  // -------------------------------------------------------------------------
  // 0x84 + 8 * mant needs no adder because the mantissa lands on zero bits.
  wire [         6:0] ulaw_m = ~code[6:0];
  wire [         2:0] ulaw_exp = ulaw_m[6:4];
  wire [         7:0] ulaw_base = {1'b1, ulaw_m[3:0], 3'b100};
  wire [SAMPLE_W-1:0] ulaw_scaled = {8'd0, ulaw_base} << ulaw_exp;
  wire [SAMPLE_W-1:0] ulaw_pos = ulaw_scaled - ULAW_BIAS;
  wire [SAMPLE_W-1:0] ulaw_neg = ULAW_BIAS - ulaw_scaled;
  wire [SAMPLE_W-1:0] ulaw_sample = code[7] ? ulaw_pos : ulaw_neg;

  assign sample = ulaw ? ulaw_sample : alaw_sample;

endmodule
