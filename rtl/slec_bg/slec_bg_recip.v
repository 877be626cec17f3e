// =============================================================================
// slec_bg_recip.v
// Pipelined reciprocal with table seed and Newton step
// =============================================================================

`include "slec_defs.vh"

module slec_bg_recip #(
    parameter IN_W = 48
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            in_valid,
    input  wire [IN_W-1:0] in_value,
    output wire            out_valid,
    output wire [    15:0] out_recip,
    output wire [     5:0] out_exponent
);

  localparam LATENCY = 7;
  localparam TABLE_SIZE = 128;

  // ---------------------------------------------------------------------------
  // Seed table
  // ---------------------------------------------------------------------------
  // Entry j is the reciprocal of the middle of mantissa interval j, rounded.
  // The division is on constants and is evaluated at elaboration.
  wire [15:0] seed_table[0:TABLE_SIZE-1];

  genvar j;
  generate
    for (j = 0; j < TABLE_SIZE; j = j + 1) begin : g_seed
      localparam [63:0] MIDDLE = 64'd32896 + 64'd256 * j;
      localparam [63:0] ENTRY = ((64'd1 << 32) / MIDDLE + 64'd1) >> 1;
      assign seed_table[j] = ENTRY[15:0];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Valid chain
  // ---------------------------------------------------------------------------
  reg [LATENCY-1:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_reg[LATENCY-1];

  // ---------------------------------------------------------------------------
  // Leading one
  // ---------------------------------------------------------------------------
  reg     [     5:0] lead_next;
  reg     [IN_W-1:0] value1_reg;
  reg     [     5:0] exponent1_reg;
  integer            bit_index;

  always @(*) begin
    lead_next = 6'd0;
    for (bit_index = 0; bit_index < IN_W; bit_index = bit_index + 1) begin
      if (in_value[bit_index]) begin
        lead_next = bit_index[5:0];
      end
    end
  end

  always @(posedge clk) begin
    value1_reg    <= in_value;
    exponent1_reg <= lead_next;
  end

  // ---------------------------------------------------------------------------
  // Mantissa
  // ---------------------------------------------------------------------------
  reg [15:0] mantissa2_reg;
  reg [5:0] exponent2_reg;
  wire [IN_W+15:0] widened = {16'd0, value1_reg};
  // verilator lint_off UNUSEDSIGNAL
  // Every bit above 15 is zero because the leading one lands on bit 15.
  wire [IN_W+15:0] aligned = (widened << 15) >> exponent1_reg;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    mantissa2_reg <= aligned[15:0];
    exponent2_reg <= exponent1_reg;
  end

  // ---------------------------------------------------------------------------
  // Seed lookup
  // ---------------------------------------------------------------------------
  reg [15:0] mantissa3_reg;
  reg [15:0] seed3_reg;
  reg [ 5:0] exponent3_reg;

  always @(posedge clk) begin
    mantissa3_reg <= mantissa2_reg;
    seed3_reg     <= seed_table[mantissa2_reg[14:8]];
    exponent3_reg <= exponent2_reg;
  end

  // ---------------------------------------------------------------------------
  // Newton step
  // ---------------------------------------------------------------------------
  reg [31:0] check4_reg;
  reg [15:0] seed4_reg;
  reg [5:0] exponent4_reg;
  reg [15:0] error5_reg;
  reg [15:0] seed5_reg;
  reg [5:0] exponent5_reg;
  reg [31:0] correction6_reg;
  reg [15:0] seed6_reg;
  reg [5:0] exponent6_reg;
  reg [15:0] recip7_reg;
  reg [5:0] exponent7_reg;

  // verilator lint_off UNUSEDSIGNAL
  // The >> 9 drops bits 8:0, and bits 31:25 repeat the sign because abs(t) is below 2^23.
  wire [31:0] error_full = 32'h8000_0000 - check4_reg;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // Bit 32 repeats the sign because abs(r0 (t >> 9)) is below 2^30.
  wire signed [32:0] correction_next = $signed({1'b0, seed5_reg}) * $signed(error5_reg);
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // Bits 31:18 repeat the sign because the correction lies within -253 to 254.
  wire signed [31:0] correction_shifted = $signed(correction6_reg) >>> 22;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // Bit 17 is always zero because r1 lies within 2^15 to 2^16 - 1.
  wire [17:0] refined = {2'b00, seed6_reg} + correction_shifted[17:0];
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    check4_reg      <= mantissa3_reg * seed3_reg;
    seed4_reg       <= seed3_reg;
    exponent4_reg   <= exponent3_reg;

    error5_reg      <= error_full[24:9];
    seed5_reg       <= seed4_reg;
    exponent5_reg   <= exponent4_reg;

    correction6_reg <= correction_next[31:0];
    seed6_reg       <= seed5_reg;
    exponent6_reg   <= exponent5_reg;

    recip7_reg      <= refined[16] ? 16'hFFFF : refined[15:0];
    exponent7_reg   <= exponent6_reg;
  end

  assign out_recip    = recip7_reg;
  assign out_exponent = exponent7_reg;

endmodule
