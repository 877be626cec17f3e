// =============================================================================
// slec_bg_lane.v
// One tap lane of the background sweep
// =============================================================================

`include "slec_defs.vh"

module slec_bg_lane #(
    parameter IPNLMS_EN = 1
) (
    input wire clk,

    // Tap inputs (lane stage 0)
    input wire [`SLEC_BG_COEF_W-1:0] coef_in,
    input wire [ `SLEC_SAMPLE_W-1:0] sample_update,
    input wire [ `SLEC_SAMPLE_W-1:0] sample_filter,

    // Sweep constants, stable while a sweep is in the lane
    input wire [15:0] step_mantissa,
    input wire [ 5:0] step_shift,
    input wire [15:0] gain_mantissa,
    input wire [ 5:0] gain_shift,
    input wire [ 6:0] gain_base,
    input wire        proportionate,
    input wire        power_sweep,

    // Results
    output wire [`SLEC_BG_COEF_W-1:0] coef_out,
    output wire [               31:0] filter_product,
    output wire [               25:0] residual_term,
    output wire [               15:0] coef_magnitude,
    output wire [               31:0] power_term
);

  localparam COEF_W = `SLEC_BG_COEF_W;
  localparam SAMPLE_W = `SLEC_SAMPLE_W;
  localparam signed [27:0] CLAMP_HIGH = 28'sh3FF_FFFF;
  localparam signed [27:0] CLAMP_LOW = -28'sh400_0000;

  // ---------------------------------------------------------------------------
  // Stage 1: step product and coefficient as read
  // ---------------------------------------------------------------------------
  reg signed [31:0] product1_reg;
  reg [15:0] magnitude1_reg;
  reg signed [COEF_W-1:0] coef1_reg;
  reg signed [SAMPLE_W-1:0] filter1_reg;

  // verilator lint_off UNUSEDSIGNAL
  // The low byte is dropped by the rounding shift.
  wire signed [COEF_W:0] coef_rounded_in = $signed(coef_in) + 25'sd128;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [COEF_W-8:0] coef_scaled_in = coef_rounded_in[COEF_W:8];
  wire signed [15:0] coef_q15_in = (coef_scaled_in > 17'sd32767) ? 16'sd32767 :
                                   coef_scaled_in[15:0];
  wire [15:0] coef_q15_abs = coef_q15_in[15] ? (16'd0 - coef_q15_in) : coef_q15_in;

  always @(posedge clk) begin
    product1_reg   <= $signed(step_mantissa) * $signed(sample_update);
    magnitude1_reg <= coef_q15_abs;
    coef1_reg      <= $signed(coef_in);
    filter1_reg    <= $signed(sample_filter);
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 4: proportionate gain
  // ---------------------------------------------------------------------------
  reg signed  [        31:0] product4_reg;
  wire signed [        15:0] rounded4;
  wire        [        15:0] gain4;
  reg signed  [  COEF_W-1:0] coef4_reg;
  reg signed  [SAMPLE_W-1:0] filter4_reg;

  generate
    if (IPNLMS_EN != 0) begin : g_gain
      reg signed  [        31:0] product2_reg;
      reg signed  [        31:0] product3_reg;
      reg signed  [        15:0] rounded4_reg;
      reg         [        15:0] gain4_reg;
      reg signed  [        15:0] rounded2_reg;
      reg signed  [        15:0] rounded3_reg;
      reg         [        31:0] gain_raw2_reg;
      reg         [        15:0] gain_prop3_reg;
      reg signed  [  COEF_W-1:0] coef2_reg;
      reg signed  [  COEF_W-1:0] coef3_reg;
      reg signed  [SAMPLE_W-1:0] filter2_reg;
      reg signed  [SAMPLE_W-1:0] filter3_reg;

      // verilator lint_off UNUSEDSIGNAL
      // Bits 31:16 of rs(p1, 15) repeat the sign because abs(S_M) is at most 32,767.
      wire signed [        31:0] rounded_full = (product1_reg + 32'sd16384) >>> 15;
      // verilator lint_on UNUSEDSIGNAL
      wire        [        31:0] gain_shifted = gain_raw2_reg >> gain_shift;
      wire        [        16:0] gain_sum = {1'b0, gain_prop3_reg} + {10'd0, gain_base};

      always @(posedge clk) begin
        rounded2_reg   <= rounded_full[15:0];
        gain_raw2_reg  <= gain_mantissa * magnitude1_reg;
        product2_reg   <= product1_reg;
        coef2_reg      <= coef1_reg;
        filter2_reg    <= filter1_reg;

        gain_prop3_reg <= (|gain_shifted[31:16]) ? 16'hFFFF : gain_shifted[15:0];
        rounded3_reg   <= rounded2_reg;
        product3_reg   <= product2_reg;
        coef3_reg      <= coef2_reg;
        filter3_reg    <= filter2_reg;

        gain4_reg      <= gain_sum[16] ? 16'hFFFF : gain_sum[15:0];
        rounded4_reg   <= rounded3_reg;
        product4_reg   <= product3_reg;
        coef4_reg      <= coef3_reg;
        filter4_reg    <= filter3_reg;
      end

      assign rounded4 = rounded4_reg;
      assign gain4    = gain4_reg;
    end else begin : g_no_gain
      reg signed [        31:0] product2_reg;
      reg signed [        31:0] product3_reg;
      reg signed [  COEF_W-1:0] coef2_reg;
      reg signed [  COEF_W-1:0] coef3_reg;
      reg signed [SAMPLE_W-1:0] filter2_reg;
      reg signed [SAMPLE_W-1:0] filter3_reg;

      always @(posedge clk) begin
        product2_reg <= product1_reg;
        coef2_reg    <= coef1_reg;
        filter2_reg  <= filter1_reg;
        product3_reg <= product2_reg;
        coef3_reg    <= coef2_reg;
        filter3_reg  <= filter2_reg;
        product4_reg <= product3_reg;
        coef4_reg    <= coef3_reg;
        filter4_reg  <= filter3_reg;
      end

      // verilator lint_off UNUSEDSIGNAL
      // Builds without IPNLMS_EN have no gain path.
      wire unused_gain = &{1'b0, gain_mantissa, gain_shift, gain_base, magnitude1_reg};
      // verilator lint_on UNUSEDSIGNAL

      assign rounded4 = 16'sd0;
      assign gain4    = 16'd0;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 5: update product and its shift
  // ---------------------------------------------------------------------------
  reg signed  [        33:0] update5_reg;
  reg signed  [         6:0] shift5_reg;
  reg signed  [  COEF_W-1:0] coef5_reg;
  reg signed  [SAMPLE_W-1:0] filter5_reg;

  wire                       use_gain = (IPNLMS_EN != 0) && proportionate;
  wire signed [        32:0] gain_product = rounded4 * $signed({1'b0, gain4});

  always @(posedge clk) begin
    update5_reg <= use_gain ? {gain_product[32], gain_product} : {{2{product4_reg[31]}}, product4_reg};
    shift5_reg <= use_gain ? ($signed({1'b0, step_shift}) - 7'sd9) : $signed({1'b0, step_shift});
    coef5_reg <= coef4_reg;
    filter5_reg <= filter4_reg;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: shift to one extra fraction bit, saturating
  // ---------------------------------------------------------------------------
  reg signed [27:0] half6_reg;
  reg round6_reg;
  reg signed [COEF_W-1:0] coef6_reg;
  reg signed [SAMPLE_W-1:0] filter6_reg;

  wire shift_right = (shift5_reg > 7'sd0);
  wire [5:0] right_amount = shift5_reg[5:0] - 6'd1;
  wire [3:0] left_amount = 4'd1 - shift5_reg[3:0];
  wire signed [33:0] right_value = update5_reg >>> right_amount;
  wire signed [47:0] left_value = {{14{update5_reg[33]}}, update5_reg} <<< left_amount;
  wire signed [47:0] shifted_value = shift_right ? {{14{right_value[33]}}, right_value} : left_value;

  always @(posedge clk) begin
    if (shifted_value > $signed({{20{CLAMP_HIGH[27]}}, CLAMP_HIGH})) begin
      half6_reg <= CLAMP_HIGH;
    end else if (shifted_value < $signed({{20{CLAMP_LOW[27]}}, CLAMP_LOW})) begin
      half6_reg <= CLAMP_LOW;
    end else begin
      half6_reg <= shifted_value[27:0];
    end
    round6_reg  <= shift_right;
    coef6_reg   <= coef5_reg;
    filter6_reg <= filter5_reg;
  end

  // ---------------------------------------------------------------------------
  // Stages 7 and 8: round and add
  // ---------------------------------------------------------------------------
  reg signed [26:0] delta7_reg;
  reg signed [COEF_W-1:0] coef7_reg;
  reg signed [SAMPLE_W-1:0] filter7_reg;
  reg signed [COEF_W-1:0] coef8_reg;
  reg signed [SAMPLE_W-1:0] filter8_reg;

  // verilator lint_off UNUSEDSIGNAL
  // The clamp keeps bit 28 a copy of the sign, and the halving drops bit 0.
  wire signed [28:0] half_rounded = {half6_reg[27], half6_reg} + {28'd0, round6_reg};
  // verilator lint_on UNUSEDSIGNAL
  wire signed [27:0] coef_sum = {{4{coef7_reg[COEF_W-1]}}, coef7_reg} + {delta7_reg[26], delta7_reg};

  always @(posedge clk) begin
    delta7_reg  <= half_rounded[27:1];
    coef7_reg   <= coef6_reg;
    filter7_reg <= filter6_reg;

    if (coef_sum > 28'sh07F_FFFF) begin
      coef8_reg <= 24'h7F_FFFF;
    end else if (coef_sum < -28'sh080_0000) begin
      coef8_reg <= 24'h80_0000;
    end else begin
      coef8_reg <= coef_sum[COEF_W-1:0];
    end
    filter8_reg <= filter7_reg;
  end

  assign coef_out = coef8_reg;

  // ---------------------------------------------------------------------------
  // Stages 9 and 10: rounded coefficient, residual and filter products
  // ---------------------------------------------------------------------------
  reg signed  [        15:0] coef9_reg;
  reg signed  [         9:0] residual9_reg;
  reg signed  [SAMPLE_W-1:0] filter9_reg;
  reg signed  [        31:0] product10_reg;
  reg signed  [        25:0] residual10_reg;
  reg         [        15:0] magnitude10_reg;
  reg signed  [SAMPLE_W-1:0] filter10_reg;

  // verilator lint_off UNUSEDSIGNAL
  // The low byte is dropped by the rounding shift.
  wire signed [    COEF_W:0] coef_rounded = $signed(coef8_reg) + 25'sd128;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [  COEF_W-8:0] coef_scaled = coef_rounded[COEF_W:8];
  wire signed [        15:0] coef_q15 = (coef_scaled > 17'sd32767) ? 16'sd32767 : coef_scaled[15:0];
  wire signed [        15:0] coef_operand = power_sweep ? filter9_reg : coef9_reg;

  // The residual h - 256 rnd16(h) spans -128 to 255, so ten bits taken
  // modulo 2^10 hold it exactly, the saturated coefficient included.
  wire        [         9:0] residual = coef8_reg[9:0] - {coef_q15[1:0], 8'd0};

  always @(posedge clk) begin
    coef9_reg       <= coef_q15;
    residual9_reg   <= residual;
    filter9_reg     <= filter8_reg;

    product10_reg   <= coef_operand * filter9_reg;
    residual10_reg  <= residual9_reg * filter9_reg;
    magnitude10_reg <= coef9_reg[15] ? (16'd0 - coef9_reg) : coef9_reg;
    filter10_reg    <= filter9_reg;
  end

  assign filter_product = product10_reg;
  assign residual_term  = residual10_reg;
  assign coef_magnitude = magnitude10_reg;

  // ---------------------------------------------------------------------------
  // Stages 11 and 12: weighted power term
  // ---------------------------------------------------------------------------
  generate
    if (IPNLMS_EN != 0) begin : g_power_term
      reg  [15:0] echo11_reg;
      reg  [15:0] level11_reg;
      reg  [31:0] term12_reg;

      wire [31:0] product_abs = product10_reg[31] ? (32'd0 - product10_reg) : product10_reg;
      // verilator lint_off UNUSEDSIGNAL
      // abs(hr f) is at most 2^30, so the rounded value fits in 16 bits.
      wire [31:0] echo_rounded = (product_abs + 32'd16384) >> 15;
      // verilator lint_on UNUSEDSIGNAL

      always @(posedge clk) begin
        echo11_reg  <= echo_rounded[15:0];
        level11_reg <= filter10_reg[15] ? (16'd0 - filter10_reg) : filter10_reg;
        term12_reg  <= echo11_reg * level11_reg;
      end

      assign power_term = term12_reg;
    end else begin : g_no_power_term
      // verilator lint_off UNUSEDSIGNAL
      // Builds without IPNLMS_EN form no Q.
      wire unused_filter = &{1'b0, filter10_reg};
      // verilator lint_on UNUSEDSIGNAL

      assign power_term = 32'd0;
    end
  endgenerate

endmodule
