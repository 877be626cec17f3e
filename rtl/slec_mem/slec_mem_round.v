// =============================================================================
// slec_mem_round.v
// Q1.23 background word rounded to Q1.15 taps
// =============================================================================

`include "slec_defs.vh"

module slec_mem_round (
    input  wire [`SLEC_BG_WORD_W-1:0] wide_word,
    output wire [`SLEC_FG_WORD_W-1:0] narrow_word
);

  localparam LANES = `SLEC_WORD_TAPS;
  localparam FG_BITS = `SLEC_FG_COEF_W;
  localparam BG_BITS = `SLEC_BG_COEF_W;

  // (b + 128) >> 8, saturated to 16 bits
  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_lane
      // verilator lint_off UNUSEDSIGNAL
      // The low byte is dropped by the rounding shift.
      wire signed [BG_BITS:0] rounded = $signed(
          {wide_word[j*BG_BITS+BG_BITS-1], wide_word[j*BG_BITS+:BG_BITS]}
      ) + 25'sd128;
      // verilator lint_on UNUSEDSIGNAL
      wire signed [BG_BITS-8:0] shifted = rounded[BG_BITS:8];
      wire [1:0] top = shifted[BG_BITS-8:FG_BITS-1];
      wire too_high = (top == 2'b01);
      wire too_low = (top == 2'b10);

      assign narrow_word[j*FG_BITS+:FG_BITS] = too_high ? 16'h7FFF
                                             : too_low ? 16'h8000 : shifted[FG_BITS-1:0];
    end
  endgenerate

endmodule
