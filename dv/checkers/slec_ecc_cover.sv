// =============================================================================
// slec_ecc_cover.sv
// Cover points of the error correction
// =============================================================================

module slec_ecc_cover (
    input wire clk,
    input wire rst_n,

    input wire inject_done,
    input wire ecc_corrected,
    input wire ecc_uncorrectable,
    input wire ecc_clear_valid,
    input wire bg_coef_error,
    input wire bg_hist_error,
    input wire rb_error
);

  // Covers count only after the first reset, as in the other checkers
  logic armed_reg = 1'b0;
  logic reset_was_low_reg = 1'b0;

  always @(posedge clk) begin
    reset_was_low_reg <= !rst_n;
    if (!rst_n && reset_was_low_reg) armed_reg <= 1'b1;
  end

  wire off = !rst_n || !armed_reg;

  // An error has been logged since reset
  reg  logged_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      logged_reg <= 1'b0;
    end else if (ecc_corrected || ecc_uncorrectable) begin
      logged_reg <= 1'b1;
    end
  end

  c_ecc_injection :
  cover property (@(posedge clk) disable iff (off) inject_done);

  c_ecc_corrected :
  cover property (@(posedge clk) disable iff (off) ecc_corrected);

  c_ecc_uncorrectable :
  cover property (@(posedge clk) disable iff (off) ecc_uncorrectable);

  c_ecc_clear_after_error :
  cover property (@(posedge clk) disable iff (off) ecc_clear_valid && logged_reg);

  c_ecc_bg_word_zero :
  cover property (@(posedge clk) disable iff (off) bg_coef_error);

  c_ecc_bg_history_zero :
  cover property (@(posedge clk) disable iff (off) bg_hist_error);

  c_ecc_readback_error :
  cover property (@(posedge clk) disable iff (off) rb_error);

endmodule

bind slec_mem slec_ecc_cover u_slec_ecc_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .inject_done      (inject_done),
    .ecc_corrected    (ecc_corrected),
    .ecc_uncorrectable(ecc_uncorrectable),
    .ecc_clear_valid  (ecc_clear_valid),
    .bg_coef_error    (bg_coef_rd_rsp_valid && bg_coef_rd_rsp_error),
    .bg_hist_error    (bg_hist_rsp_valid && bg_hist_rsp_error),
    .rb_error         (rb_rsp_valid && rb_rsp_error)
);
