// =============================================================================
// slec_ecc_formal.sv
// Single-error correction and double-error detection of one codeword
// =============================================================================

module slec_ecc_formal (
    input wire [31:0] data,
    input wire [ 5:0] first,
    input wire [ 5:0] second
);

  localparam CODE_W = 39;

  wire [CODE_W-1:0] stored;
  wire [CODE_W-1:0] one_error = stored ^ (39'd1 << first);
  wire [CODE_W-1:0] two_errors = one_error ^ (39'd1 << second);

  wire [      31:0] clean_data;
  wire              clean_corrected;
  wire              clean_uncorrectable;
  wire [      31:0] single_data;
  wire              single_corrected;
  wire              single_uncorrectable;
  wire              double_corrected;
  wire              double_uncorrectable;

  slec_ecc_enc u_enc (
      .data  (data),
      .stored(stored)
  );

  slec_ecc_dec u_clean (
      .stored       (stored),
      .data         (clean_data),
      .corrected    (clean_corrected),
      .uncorrectable(clean_uncorrectable),
      .syndrome     ()
  );

  slec_ecc_dec u_single (
      .stored       (one_error),
      .data         (single_data),
      .corrected    (single_corrected),
      .uncorrectable(single_uncorrectable),
      .syndrome     ()
  );

  slec_ecc_dec u_double (
      .stored       (two_errors),
      .data         (),
      .corrected    (double_corrected),
      .uncorrectable(double_uncorrectable),
      .syndrome     ()
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(*) begin
    assume (first < CODE_W);
    assume (second < CODE_W);
    assume (first != second);

`ifdef WITNESS
    assert (!double_uncorrectable);
`else
    assert (clean_data == data && !clean_corrected && !clean_uncorrectable);
    assert (single_data == data && single_corrected && !single_uncorrectable);
    assert (double_uncorrectable && !double_corrected);
`endif
  end

endmodule
