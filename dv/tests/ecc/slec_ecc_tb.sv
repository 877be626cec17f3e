// =============================================================================
// slec_ecc_tb.sv
// Encoder, error mask and decoder for the codec test
// =============================================================================

module slec_ecc_tb #(
    parameter CODES = 1
) (
    input  wire                clk,
    input  wire [32*CODES-1:0] data,
    input  wire [39*CODES-1:0] flip,
    output wire [39*CODES-1:0] stored,
    output wire [32*CODES-1:0] dec_data,
    output wire [   CODES-1:0] corrected,
    output wire [   CODES-1:0] uncorrectable,
    output wire [ 7*CODES-1:0] syndrome
);

  slec_ecc_enc #(
      .CODES(CODES)
  ) u_enc (
      .data  (data),
      .stored(stored)
  );

  slec_ecc_dec #(
      .CODES(CODES)
  ) u_dec (
      .stored       (stored ^ flip),
      .data         (dec_data),
      .corrected    (corrected),
      .uncorrectable(uncorrectable),
      .syndrome     (syndrome)
  );

  // ---------------------------------------------------------------------------
  // Code properties per codeword
  // ---------------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < CODES; g = g + 1) begin : g_code
      wire [38:0] code_flip = flip[g*39+:39];
      wire        no_error = (code_flip == '0);
      wire        one_error = $onehot(code_flip);
      wire        two_errors = ($countones(code_flip) == 2);
      wire [31:0] sent = data[g*32+:32];
      wire [31:0] received = dec_data[g*32+:32];

      a_no_error :
      assert property (@(posedge clk)
          no_error |-> received == sent && !corrected[g] && !uncorrectable[g]);

      a_single_corrected :
      assert property (@(posedge clk)
          one_error |-> received == sent && corrected[g] && !uncorrectable[g]);

      a_double_detected :
      assert property (@(posedge clk) two_errors |-> uncorrectable[g] && !corrected[g]);
    end
  endgenerate

endmodule
