// =============================================================================
// slec_ecc_enc.v
// Hsiao (39,32) SECDED encoder
// =============================================================================

module slec_ecc_enc #(
    parameter CODES = 1
) (
    input  wire [32*CODES-1:0] data,
    output wire [39*CODES-1:0] stored
);

  localparam DATA_W = 32;
  localparam CHECK_W = 7;
  localparam CODE_W = 39;

  // ---------------------------------------------------------------------------
  // Check matrix
  // ---------------------------------------------------------------------------
  // Data bit i takes the i-th 7-bit value with three bits set, ascending.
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

  // Row j holds the data bits that feed check bit j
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
  genvar j;
  generate
    for (g = 0; g < CODES; g = g + 1) begin : g_code
      wire [DATA_W-1:0] group = data[g*DATA_W+:DATA_W];

      for (j = 0; j < CHECK_W; j = j + 1) begin : g_check
        assign stored[g*CODE_W+DATA_W+j] = ^(group & ROWS[j*DATA_W+:DATA_W]);
      end

      assign stored[g*CODE_W+:DATA_W] = group;
    end
  endgenerate

endmodule
