// =============================================================================
// slec_bg_acc.v
// Filter, residual and norm sums of one sweep
// =============================================================================

`include "slec_defs.vh"

module slec_bg_acc #(
    parameter               IPNLMS_EN       = 1,
    parameter               COUNT_W         = 8,
    parameter [COUNT_W-1:0] FILTER_SUM_AT   = 8'd19,
    parameter [COUNT_W-1:0] WEIGHTED_SUM_AT = 8'd21,
    parameter               LANES           = `SLEC_WORD_TAPS,
    parameter               PRODUCT_W       = 2 * `SLEC_SAMPLE_W,
    parameter               RESIDUAL_W      = `SLEC_SAMPLE_W + 10,
    parameter               MAGNITUDE_W     = `SLEC_SAMPLE_W + 1,
    parameter               POWER_W         = 2 * `SLEC_SAMPLE_W
) (
    input wire clk,

    input wire [COUNT_W-1:0] count,
    input wire [COUNT_W-1:0] words,

    input wire [  PRODUCT_W*LANES-1:0] filter_products,
    input wire [ RESIDUAL_W*LANES-1:0] residual_terms,
    input wire [MAGNITUDE_W*LANES-1:0] coef_magnitudes,
    input wire [    POWER_W*LANES-1:0] power_terms,

    output reg  [47:0] filter_acc,
    output reg  [35:0] residual_acc,
    output wire [25:0] magnitude_acc,
    output wire [47:0] weighted_acc
);

  localparam [35:0] RESIDUAL_ROUND = 36'd4194304;

  wire [       35:0] filter_word_sum;
  wire [       29:0] residual_word_sum;
  wire [COUNT_W-1:0] filter_word = count - FILTER_SUM_AT;
  wire [COUNT_W-1:0] weighted_word = count - WEIGHTED_SUM_AT;
  wire               filter_in_range = (count >= FILTER_SUM_AT) && (filter_word < words);
  wire               weighted_in_range = (count >= WEIGHTED_SUM_AT) && (weighted_word < words);

  slec_bg_sum #(
      .IN_W(PRODUCT_W)
  ) u_filter_sum (
      .clk     (clk),
      .in_terms(filter_products),
      .out_sum (filter_word_sum)
  );

  slec_bg_sum #(
      .IN_W(RESIDUAL_W)
  ) u_residual_sum (
      .clk     (clk),
      .in_terms(residual_terms),
      .out_sum (residual_word_sum)
  );

  // The residual sum starts at 2^22, the rounding constant of the full product
  always @(posedge clk) begin
    if (filter_in_range) begin
      filter_acc <= ((count == FILTER_SUM_AT) ? 48'd0 : filter_acc) +
                    {{12{filter_word_sum[35]}}, filter_word_sum};
      residual_acc <= ((count == FILTER_SUM_AT) ? RESIDUAL_ROUND : residual_acc) +
                      {{6{residual_word_sum[29]}}, residual_word_sum};
    end
  end

  generate
    if (IPNLMS_EN != 0) begin : g_weighted
      wire [20:0] magnitude_word_sum;
      wire [35:0] weighted_word_sum;
      reg  [25:0] magnitude_acc_reg;
      reg  [47:0] weighted_acc_reg;

      slec_bg_sum #(
          .IN_W(MAGNITUDE_W)
      ) u_magnitude_sum (
          .clk     (clk),
          .in_terms(coef_magnitudes),
          .out_sum (magnitude_word_sum)
      );

      slec_bg_sum #(
          .IN_W(POWER_W)
      ) u_weighted_sum (
          .clk     (clk),
          .in_terms(power_terms),
          .out_sum (weighted_word_sum)
      );

      always @(posedge clk) begin
        if (filter_in_range) begin
          magnitude_acc_reg <= ((count == FILTER_SUM_AT) ? 26'd0 : magnitude_acc_reg) +
                               {5'd0, magnitude_word_sum};
        end
        if (weighted_in_range) begin
          weighted_acc_reg <= ((count == WEIGHTED_SUM_AT) ? 48'd0 : weighted_acc_reg) +
                              {12'd0, weighted_word_sum};
        end
      end

      assign magnitude_acc = magnitude_acc_reg;
      assign weighted_acc  = weighted_acc_reg;
    end else begin : g_no_weighted
      // verilator lint_off UNUSEDSIGNAL
      // Builds without IPNLMS_EN form no L1 or Q sums.
      wire unused_terms = &{1'b0, coef_magnitudes, power_terms, weighted_in_range};
      // verilator lint_on UNUSEDSIGNAL

      assign magnitude_acc = 26'd0;
      assign weighted_acc  = 48'd0;
    end
  endgenerate

endmodule
