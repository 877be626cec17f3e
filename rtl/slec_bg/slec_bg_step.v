// =============================================================================
// slec_bg_step.v
// Error, input power, normalization and step of one sample
// =============================================================================

`include "slec_defs.vh"

module slec_bg_step #(
    parameter IPNLMS_EN = 1,
    parameter EARLY     = 5
) (
    input wire clk,
    input wire rst_n,

    // Sweep results, held from in_valid until out_valid
    input wire        in_valid,
    input wire [47:0] filter_sum,
    input wire [35:0] residual_sum,
    input wire [25:0] magnitude_sum,
    input wire [47:0] weighted_sum,
    input wire [47:0] power_previous,
    input wire        power_direct,
    input wire [15:0] sample_new,
    input wire [15:0] sample_old,
    input wire [15:0] send_in,

    // Channel configuration
    input wire [ 7:0] mu,
    input wire [ 3:0] proportion,
    input wire [15:0] power_floor,
    input wire [ 4:0] tail,
    input wire        proportionate,

    // Results
    output wire        out_early,
    output wire        out_valid,
    output wire [15:0] error,
    output wire [47:0] power,
    output wire [15:0] step_mantissa,
    output wire [ 5:0] step_shift,
    output wire [15:0] gain_mantissa,
    output wire [ 5:0] gain_shift
);

  localparam LATENCY = 27;
  localparam [47:0] POWER_MAX = {48{1'b1}};

  // ---------------------------------------------------------------------------
  // Valid chain
  // ---------------------------------------------------------------------------
  reg [LATENCY:1] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-1:1], in_valid};
    end
  end

  assign out_early = valid_reg[LATENCY-EARLY];
  assign out_valid = valid_reg[LATENCY];

  // ---------------------------------------------------------------------------
  // Leading-one helper
  // ---------------------------------------------------------------------------
  function automatic [5:0] lead_one;
    input [47:0] value;
    integer i;
    begin
      lead_one = 6'd0;
      for (i = 0; i < 48; i = i + 1) begin
        if (value[i]) begin
          lead_one = i[5:0];
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stages 1 to 3: e_b and input power
  // ---------------------------------------------------------------------------
  reg signed [32:0] replica1_reg;
  reg signed [32:0] fine1_reg;
  reg [31:0] square_new1_reg;
  reg [31:0] square_old1_reg;
  reg [25:0] l1_biased1_reg;
  reg [5:0] weighted_lead1_reg;
  reg [7:0] gain_scale1_reg;
  reg signed [15:0] replica2_reg;
  reg signed [15:0] fine2_reg;
  reg [47:0] power_added2_reg;
  reg [4:0] weighted_exponent2_reg;
  reg signed [15:0] error3_reg;
  reg signed [15:0] fine_error3_reg;
  reg [47:0] power3_reg;
  reg [15:0] weighted_mantissa3_reg;

  // verilator lint_off UNUSEDSIGNAL
  // The >> 15 and >> 8 drop the low bits, and bit 48 repeats the sign of sums below 2^42.
  wire signed [48:0] replica_full = $signed({filter_sum[47], filter_sum}) + 49'sd16384;
  wire signed [48:0] fine_full = $signed(
      {filter_sum[47], filter_sum}
  ) + $signed(
      {{21{residual_sum[35]}}, residual_sum[35:8]}
  );
  wire unused_residual = &{1'b0, residual_sum[7:0]};
  // verilator lint_on UNUSEDSIGNAL
  wire signed [16:0] error_full = $signed(
      {send_in[15], send_in}
  ) - $signed(
      {replica2_reg[15], replica2_reg}
  );
  wire signed [16:0] fine_error_full = $signed(
      {send_in[15], send_in}
  ) - $signed(
      {fine2_reg[15], fine2_reg}
  );
  // verilator lint_off UNUSEDSIGNAL
  // Q is below 2^41, so Q >> qe has no bit above 15.
  wire [47:0] weighted_shifted = weighted_sum >> weighted_exponent2_reg;
  // verilator lint_on UNUSEDSIGNAL
  wire [4:0] proportion_sum = 5'd8 + {proportion[3], proportion};

  always @(posedge clk) begin
    replica1_reg       <= replica_full[47:15];
    fine1_reg          <= fine_full[47:15];
    square_new1_reg    <= $signed(sample_new) * $signed(sample_new);
    square_old1_reg    <= $signed(sample_old) * $signed(sample_old);
    l1_biased1_reg     <= magnitude_sum + 26'd16;
    weighted_lead1_reg <= lead_one(weighted_sum);
    gain_scale1_reg    <= proportion_sum * {3'd0, tail};

    if (replica1_reg > 33'sd32767) begin
      replica2_reg <= 16'sh7FFF;
    end else if (replica1_reg < -33'sd32768) begin
      replica2_reg <= 16'sh8000;
    end else begin
      replica2_reg <= replica1_reg[15:0];
    end
    if (fine1_reg > 33'sd32767) begin
      fine2_reg <= 16'sh7FFF;
    end else if (fine1_reg < -33'sd32768) begin
      fine2_reg <= 16'sh8000;
    end else begin
      fine2_reg <= fine1_reg[15:0];
    end
    power_added2_reg <= power_previous + {16'd0, square_new1_reg};
    weighted_exponent2_reg <= (weighted_lead1_reg > 6'd15) ? (weighted_lead1_reg[4:0] - 5'd15) : 5'd0;

    if (error_full > 17'sd32767) begin
      error3_reg <= 16'sh7FFF;
    end else if (error_full < -17'sd32768) begin
      error3_reg <= 16'sh8000;
    end else begin
      error3_reg <= error_full[15:0];
    end
    if (fine_error_full > 17'sd32767) begin
      fine_error3_reg <= 16'sh7FFF;
    end else if (fine_error_full < -17'sd32768) begin
      fine_error3_reg <= 16'sh8000;
    end else begin
      fine_error3_reg <= fine_error_full[15:0];
    end
    power3_reg <= power_direct ? power_previous : (power_added2_reg - {16'd0, square_old1_reg});
    weighted_mantissa3_reg <= weighted_shifted[15:0];
  end

  assign error = error3_reg;
  assign power = power3_reg;

  // ---------------------------------------------------------------------------
  // Stages 4 to 7: scaled error, normalized
  // ---------------------------------------------------------------------------
  reg signed [23:0] scaled4_reg;
  reg        [22:0] scaled_abs5_reg;
  reg        [ 5:0] scaled_lead6_reg;
  reg        [22:0] scaled_abs6_reg;
  reg        [15:0] scaled_mantissa7_reg;
  reg        [ 5:0] scaled_lead7_reg;
  reg               scaled_zero7_reg;

  // verilator lint_off UNUSEDSIGNAL
  // Bit 23 is zero because abs(MU e_s) is at most 255 x 32,768, below 2^23.
  wire       [23:0] scaled_magnitude = scaled4_reg[23] ? (24'd0 - scaled4_reg) : scaled4_reg;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // Every bit above 15 is zero because the leading one lands on bit 15.
  wire       [38:0] scaled_aligned = ({16'd0, scaled_abs6_reg} << 15) >> scaled_lead6_reg;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    scaled4_reg          <= $signed({1'b0, mu}) * fine_error3_reg;
    scaled_abs5_reg      <= scaled_magnitude[22:0];
    scaled_lead6_reg     <= lead_one({25'd0, scaled_abs5_reg});
    scaled_abs6_reg      <= scaled_abs5_reg;
    scaled_mantissa7_reg <= scaled_aligned[15:0];
    scaled_lead7_reg     <= scaled_lead6_reg;
    scaled_zero7_reg     <= (scaled_abs6_reg == 23'd0);
  end

  // ---------------------------------------------------------------------------
  // Stages 4 and 5: unweighted share of the IPNLMS power
  // ---------------------------------------------------------------------------
  reg  [51:0] share_low4_reg;
  reg  [51:0] share_high4_reg;
  reg  [47:0] share5_reg;

  wire [ 4:0] share_factor = 5'd8 - {proportion[3], proportion};
  wire [51:0] power_wide = {4'd0, power3_reg};
  // verilator lint_off UNUSEDSIGNAL
  // The >> 4 of the share drops bits 3:0.
  wire [51:0] share_sum = share_low4_reg + share_high4_reg;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    share_low4_reg  <= (share_factor[0] ? power_wide : 52'd0) + (share_factor[1] ? (power_wide << 1) : 52'd0);
    share_high4_reg <= (share_factor[2] ? (power_wide << 2) : 52'd0) +
                       (share_factor[3] ? (power_wide << 3) : 52'd0) +
                       (share_factor[4] ? (power_wide << 4) : 52'd0);
    share5_reg <= share_sum[51:4];
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 9: reciprocal of L1 + eps / 2
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // The step pipeline has a fixed latency and needs no valid from the reciprocal.
  wire        l1_recip_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire [15:0] l1_recip;
  wire [ 5:0] l1_exponent;

  slec_bg_recip #(
      .IN_W(48)
  ) u_recip_l1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_reg[1]),
      .in_value    ({22'd0, l1_biased1_reg}),
      .out_valid   (l1_recip_valid),
      .out_recip   (l1_recip),
      .out_exponent(l1_exponent)
  );

  // ---------------------------------------------------------------------------
  // Stages 10 to 13: gain factor
  // ---------------------------------------------------------------------------
  reg [23:0] gain_full10_reg;
  reg [5:0] gain_lead11_reg;
  reg [23:0] gain_full11_reg;
  reg [3:0] gain_exponent12_reg;
  reg [23:0] gain_full12_reg;
  reg [15:0] gain_mantissa13_reg;
  reg [5:0] gain_shift13_reg;
  // verilator lint_off UNUSEDSIGNAL
  // Bit 6 repeats the sign because the weight shift lies within -46 to 47.
  reg signed [7:0] weight_shift13_reg;
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off UNUSEDSIGNAL
  // G1 >> ge leaves the leading one at bit 15 or below, so bits 23:16 are zero.
  wire [23:0] gain_aligned = gain_full12_reg >> gain_exponent12_reg;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // Bit 6 repeats the sign because 8 + bL - ge lies within -7 to 55.
  wire signed [7:0] gain_shift_full = 8'sd8 + $signed(
      {2'b00, l1_exponent}
  ) - $signed(
      {4'd0, gain_exponent12_reg}
  );
  // verilator lint_on UNUSEDSIGNAL
  wire signed [7:0] weight_shift_full = 8'sd1 + $signed(
      {4'd0, gain_exponent12_reg}
  ) + $signed(
      {3'd0, weighted_exponent2_reg}
  ) - $signed(
      {2'b00, l1_exponent}
  );

  always @(posedge clk) begin
    gain_full10_reg     <= gain_scale1_reg * l1_recip;
    gain_lead11_reg     <= lead_one({24'd0, gain_full10_reg});
    gain_full11_reg     <= gain_full10_reg;
    gain_exponent12_reg <= (gain_lead11_reg > 6'd15) ? (gain_lead11_reg[3:0] - 4'd15) : 4'd0;
    gain_full12_reg     <= gain_full11_reg;
    gain_mantissa13_reg <= gain_aligned[15:0];
    gain_shift13_reg    <= gain_shift_full[7] ? 6'd0 : gain_shift_full[5:0];
    weight_shift13_reg  <= weight_shift_full;
  end

  assign gain_mantissa = (IPNLMS_EN != 0) ? gain_mantissa13_reg : 16'd0;
  assign gain_shift    = (IPNLMS_EN != 0) ? gain_shift13_reg : 6'd0;

  // ---------------------------------------------------------------------------
  // Stages 14 to 18: normalizing power and floor
  // ---------------------------------------------------------------------------
  reg  [31:0] weighted14_reg;
  reg  [47:0] weighted15_reg;
  reg  [48:0] norm16_reg;
  reg  [47:0] norm17_reg;
  reg  [47:0] divisor18_reg;

  wire [ 5:0] left_amount = weight_shift13_reg[5:0];
  wire [ 5:0] right_amount = 6'd0 - weight_shift13_reg[5:0];
  wire [95:0] weighted_left = {64'd0, weighted14_reg} << left_amount;
  wire [31:0] weighted_right = weighted14_reg >> right_amount;
  wire [47:0] floor_value = (power_floor == 16'd0) ? 48'h1_0000 : {16'd0, power_floor, 16'd0};
  wire        use_weighted = (IPNLMS_EN != 0) && proportionate;

  always @(posedge clk) begin
    weighted14_reg <= gain_mantissa13_reg * weighted_mantissa3_reg;

    if (weight_shift13_reg[7]) begin
      weighted15_reg <= {16'd0, weighted_right};
    end else if (|weighted_left[95:48]) begin
      weighted15_reg <= POWER_MAX;
    end else begin
      weighted15_reg <= weighted_left[47:0];
    end

    norm16_reg <= {1'b0, share5_reg} + {1'b0, weighted15_reg};

    if (!use_weighted) begin
      norm17_reg <= power3_reg;
    end else if (norm16_reg[48]) begin
      norm17_reg <= POWER_MAX;
    end else begin
      norm17_reg <= norm16_reg[47:0];
    end

    divisor18_reg <= (norm17_reg > floor_value) ? norm17_reg : floor_value;
  end

  // ---------------------------------------------------------------------------
  // Stages 19 to 25: reciprocal of the divisor
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // The step pipeline has a fixed latency and needs no valid from the reciprocal.
  wire        divisor_recip_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire [15:0] divisor_recip;
  wire [ 5:0] divisor_exponent;

  slec_bg_recip #(
      .IN_W(48)
  ) u_recip_divisor (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_reg[18]),
      .in_value    (divisor18_reg),
      .out_valid   (divisor_recip_valid),
      .out_recip   (divisor_recip),
      .out_exponent(divisor_exponent)
  );

  // ---------------------------------------------------------------------------
  // Stages 26 and 27: step
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // The >> 16 or >> 17 of pr drops bits 15:0.
  reg [31:0] step_product26_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg [15:0] step_mantissa27_reg;
  reg [5:0] step_shift27_reg;

  wire product_high = step_product26_reg[31];
  wire signed [7:0] shift_base = $signed(
      {2'b00, divisor_exponent}
  ) - $signed(
      {2'b00, scaled_lead7_reg}
  );
  // verilator lint_off UNUSEDSIGNAL
  // Bit 6 repeats the sign because b and c are leading-one positions below 48.
  wire signed [7:0] shift_full = product_high ? (shift_base - 8'sd1) : shift_base;
  // verilator lint_on UNUSEDSIGNAL
  wire [14:0] magnitude_full = product_high ? step_product26_reg[31:17] : step_product26_reg[30:16];
  wire [14:0] magnitude = shift_full[7] ? 15'h7FFF : magnitude_full;

  always @(posedge clk) begin
    step_product26_reg <= scaled_mantissa7_reg * divisor_recip;

    if (scaled_zero7_reg) begin
      step_mantissa27_reg <= 16'd0;
      step_shift27_reg    <= 6'd0;
    end else begin
      step_mantissa27_reg <= fine_error3_reg[15] ? (16'd0 - {1'b0, magnitude}) : {1'b0, magnitude};
      step_shift27_reg    <= shift_full[7] ? 6'd0 : shift_full[5:0];
    end
  end

  assign step_mantissa = step_mantissa27_reg;
  assign step_shift    = step_shift27_reg;

endmodule
