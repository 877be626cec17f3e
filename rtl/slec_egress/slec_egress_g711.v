// =============================================================================
// slec_egress_g711.v
// Two-stage G.711 A-law and mu-law compressor
// =============================================================================

`include "slec_defs.vh"

module slec_egress_g711 (
    input  wire                      clk,
    // verilator lint_off UNUSEDSIGNAL
    // Bits 1:0 are below the finest step of both laws.
    input  wire [`SLEC_SAMPLE_W-1:0] sample,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                      law_mu,
    output wire [               7:0] code
);

  localparam ALAW_MAG_W = 11;
  localparam ULAW_MAG_W = 13;
  localparam [ULAW_MAG_W:0] ULAW_BIAS = 14'd33;
  localparam [ULAW_MAG_W-1:0] ULAW_CLIP = 13'h1FFF;

  // -------------------------------------------------------------------------
  // Stage 1: sign and magnitude
  // -------------------------------------------------------------------------
  // A negative sample is complemented, not negated, to match the reference
  // code, so -1 and 0 land in the same segment. The two low bits never
  // reach a code.
  wire [`SLEC_SAMPLE_W-2:2] magnitude;
  wire [      ULAW_MAG_W:0] ulaw_biased;

  assign magnitude   = sample[15] ? ~sample[14:2] : sample[14:2];
  assign ulaw_biased = {1'b0, magnitude[14:2]} + ULAW_BIAS;

  reg                  positive_reg;
  reg                  law_mu_reg;
  reg [ALAW_MAG_W-1:0] alaw_mag_reg;
  reg [ULAW_MAG_W-1:1] ulaw_mag_reg;

  always @(posedge clk) begin
    positive_reg <= !sample[15];
    law_mu_reg <= law_mu;
    alaw_mag_reg <= magnitude[14:4];
    ulaw_mag_reg <= ulaw_biased[ULAW_MAG_W] ? ULAW_CLIP[ULAW_MAG_W-1:1] :
                    ulaw_biased[ULAW_MAG_W-1:1];
  end

  // -------------------------------------------------------------------------
  // Stage 2: segment and mantissa
  // -------------------------------------------------------------------------
  reg [2:0] alaw_exp;
  reg [3:0] alaw_mant;
  reg [2:0] ulaw_seg_code;
  reg [3:0] ulaw_mant;

  always @(*) begin
    casez (alaw_mag_reg[10:4])
      7'b1??????: begin
        alaw_exp  = 3'd7;
        alaw_mant = alaw_mag_reg[9:6];
      end
      7'b01?????: begin
        alaw_exp  = 3'd6;
        alaw_mant = alaw_mag_reg[8:5];
      end
      7'b001????: begin
        alaw_exp  = 3'd5;
        alaw_mant = alaw_mag_reg[7:4];
      end
      7'b0001???: begin
        alaw_exp  = 3'd4;
        alaw_mant = alaw_mag_reg[6:3];
      end
      7'b00001??: begin
        alaw_exp  = 3'd3;
        alaw_mant = alaw_mag_reg[5:2];
      end
      7'b000001?: begin
        alaw_exp  = 3'd2;
        alaw_mant = alaw_mag_reg[4:1];
      end
      7'b0000001: begin
        alaw_exp  = 3'd1;
        alaw_mant = alaw_mag_reg[3:0];
      end
      default: begin
        alaw_exp  = 3'd0;
        alaw_mant = alaw_mag_reg[3:0];
      end
    endcase
  end

  // The code carries 8 - seg, and seg is one above the bit length of a >> 6
  always @(*) begin
    casez (ulaw_mag_reg[12:6])
      7'b1??????: begin
        ulaw_seg_code = 3'd0;
        ulaw_mant = ulaw_mag_reg[11:8];
      end
      7'b01?????: begin
        ulaw_seg_code = 3'd1;
        ulaw_mant = ulaw_mag_reg[10:7];
      end
      7'b001????: begin
        ulaw_seg_code = 3'd2;
        ulaw_mant = ulaw_mag_reg[9:6];
      end
      7'b0001???: begin
        ulaw_seg_code = 3'd3;
        ulaw_mant = ulaw_mag_reg[8:5];
      end
      7'b00001??: begin
        ulaw_seg_code = 3'd4;
        ulaw_mant = ulaw_mag_reg[7:4];
      end
      7'b000001?: begin
        ulaw_seg_code = 3'd5;
        ulaw_mant = ulaw_mag_reg[6:3];
      end
      7'b0000001: begin
        ulaw_seg_code = 3'd6;
        ulaw_mant = ulaw_mag_reg[5:2];
      end
      default: begin
        ulaw_seg_code = 3'd7;
        ulaw_mant = ulaw_mag_reg[4:1];
      end
    endcase
  end

  wire [7:0] alaw_code;
  wire [7:0] ulaw_code;

  assign alaw_code = {positive_reg, alaw_exp, alaw_mant} ^ 8'h55;
  assign ulaw_code = {positive_reg, ulaw_seg_code, ~ulaw_mant};

  reg [7:0] code_reg;

  always @(posedge clk) begin
    code_reg <= law_mu_reg ? ulaw_code : alaw_code;
  end

  assign code = code_reg;

endmodule
