// =============================================================================
// slec_ecc_dec.v
// Hsiao (39,32) SECDED decoder and correction
// =============================================================================

module slec_ecc_dec #(
    parameter CODES = 1
) (
    input  wire [39*CODES-1:0] stored,
    output wire [32*CODES-1:0] data,
    output wire [   CODES-1:0] corrected,
    output wire [   CODES-1:0] uncorrectable,
    output wire [ 7*CODES-1:0] syndrome
);

  localparam DATA_W = 32;
  localparam CHECK_W = 7;
  localparam CODE_W = 39;

  // ---------------------------------------------------------------------------
  // Check matrix
  // ---------------------------------------------------------------------------
  // Must match slec_ecc_enc. Data bit i takes the i-th 7-bit value with three
  // bits set, ascending.
  function [DATA_W*CHECK_W-1:0] column_table;
    input integer count;
    integer value;
    integer position;
    integer weight;
    integer found;
    begin
      column_table = {(DATA_W * CHECK_W) {1'b0}};
      found        = 0;
      for (value = 0; value < 128; value = value + 1) begin
        // The weight is counted in a loop because the Yosys Verilog front
        // end sizes a sum of bit selects here to one bit, which empties the
        // matrix.
        weight = 0;
        for (position = 0; position < CHECK_W; position = position + 1) begin
          weight = weight + ((value >> position) & 1);
        end
        if (weight == 3 && found < count) begin
          column_table[found*CHECK_W+:CHECK_W] = value[CHECK_W-1:0];
          found                                = found + 1;
        end
      end
    end
  endfunction

  function [CHECK_W*DATA_W-1:0] row_table;
    input [DATA_W*CHECK_W-1:0] columns;
    integer index;
    integer check;
    begin
      for (check = 0; check < CHECK_W; check = check + 1) begin
        for (index = 0; index < DATA_W; index = index + 1) begin
          row_table[check*DATA_W+index] = columns[index*CHECK_W+check];
        end
      end
    end
  endfunction

  localparam [DATA_W*CHECK_W-1:0] COLUMNS = column_table(DATA_W);
  localparam [CHECK_W*DATA_W-1:0] ROWS = row_table(COLUMNS);

  // ---------------------------------------------------------------------------
  // Codewords
  // ---------------------------------------------------------------------------
  genvar g;
  genvar i;
  genvar j;
  generate
    for (g = 0; g < CODES; g = g + 1) begin : g_code
      wire [ DATA_W-1:0] group = stored[g*CODE_W+:DATA_W];
      wire [CHECK_W-1:0] check = stored[g*CODE_W+DATA_W+:CHECK_W];
      wire [CHECK_W-1:0] code_syndrome;
      wire [ DATA_W-1:0] data_hit;
      wire [CHECK_W-1:0] check_hit;

      // Syndrome
      for (j = 0; j < CHECK_W; j = j + 1) begin : g_syndrome
        assign code_syndrome[j] = check[j] ^ (^(group & ROWS[j*DATA_W+:DATA_W]));
      end

      // Column match
      for (i = 0; i < DATA_W; i = i + 1) begin : g_data_hit
        assign data_hit[i] = (code_syndrome == COLUMNS[i*CHECK_W+:CHECK_W]);
      end

      for (j = 0; j < CHECK_W; j = j + 1) begin : g_check_hit
        assign check_hit[j] = (code_syndrome == (7'd1 << j));
      end

      // Outcome
      assign data[g*DATA_W+:DATA_W]       = group ^ data_hit;
      assign corrected[g]                 = |{data_hit, check_hit};
      assign uncorrectable[g]             = |code_syndrome && !corrected[g];
      assign syndrome[g*CHECK_W+:CHECK_W] = code_syndrome;
    end
  endgenerate

endmodule
