// =============================================================================
// slec_xfer_log.v
// Pipelined integer log2 of an interval sum
// =============================================================================

module slec_xfer_log #(
    parameter VALUE_W = 28,
    parameter LOG_W   = 13
) (
    input  wire               clk,
    input  wire               advance,
    input  wire [VALUE_W-1:0] value,
    output wire [  LOG_W-1:0] log_value
);

  localparam EXPONENT_W = 5;
  localparam MANTISSA_W = 16;
  localparam WIDE_W = VALUE_W + MANTISSA_W;

  // ---------------------------------------------------------------------------
  // Leading one
  // ---------------------------------------------------------------------------
  wire [VALUE_W-1:0] clamped = (value == {VALUE_W{1'b0}}) ? {{(VALUE_W - 1) {1'b0}}, 1'b1} : value;

  reg [EXPONENT_W-1:0] exponent;
  integer i;

  always @(*) begin
    exponent = {EXPONENT_W{1'b0}};
    for (i = 0; i < VALUE_W; i = i + 1) begin
      if (clamped[i]) begin
        exponent = i[EXPONENT_W-1:0];
      end
    end
  end

  reg [   VALUE_W-1:0] value_reg;
  reg [EXPONENT_W-1:0] exponent_reg;

  always @(posedge clk) begin
    if (advance) begin
      value_reg    <= clamped;
      exponent_reg <= exponent;
    end
  end

  // ---------------------------------------------------------------------------
  // Normalize to a 16-bit mantissa
  // ---------------------------------------------------------------------------
  wire [    WIDE_W-1:0] widened = {{MANTISSA_W{1'b0}}, value_reg} << (MANTISSA_W - 1);
  // verilator lint_off UNUSEDSIGNAL
  // Only the eight bits below the leading one are kept
  wire [    WIDE_W-1:0] aligned = widened >> exponent_reg;
  // verilator lint_on UNUSEDSIGNAL
  wire [           7:0] fraction = aligned[14:7];

  reg  [           7:0] fraction_reg;
  reg  [EXPONENT_W-1:0] exponent_aligned_reg;

  always @(posedge clk) begin
    if (advance) begin
      fraction_reg         <= fraction;
      exponent_aligned_reg <= exponent_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Correction table and sum
  // ---------------------------------------------------------------------------
  reg [4:0] correction;

  always @(*) begin
    case (fraction_reg[7:4])
      4'd0:    correction = 5'd3;
      4'd1:    correction = 5'd9;
      4'd2:    correction = 5'd14;
      4'd3:    correction = 5'd17;
      4'd4:    correction = 5'd20;
      4'd5:    correction = 5'd21;
      4'd6:    correction = 5'd22;
      4'd7:    correction = 5'd22;
      4'd8:    correction = 5'd21;
      4'd9:    correction = 5'd20;
      4'd10:   correction = 5'd18;
      4'd11:   correction = 5'd16;
      4'd12:   correction = 5'd13;
      4'd13:   correction = 5'd10;
      4'd14:   correction = 5'd6;
      default: correction = 5'd2;
    endcase
  end

  reg [LOG_W-1:0] log_reg;

  always @(posedge clk) begin
    if (advance) begin
      log_reg <= {exponent_aligned_reg, fraction_reg} + {{(LOG_W - 5) {1'b0}}, correction};
    end
  end

  assign log_value = log_reg;

endmodule
