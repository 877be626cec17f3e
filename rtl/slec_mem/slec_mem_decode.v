// =============================================================================
// slec_mem_decode.v
// Registered decode stage on one memory's read data
// =============================================================================

`include "slec_defs.vh"

module slec_mem_decode #(
    parameter CODES   = 8,
    parameter INDEX_W = 9,
    parameter WORD_W  = `SLEC_ECC_WORD_W
) (
    input wire clk,
    input wire rst_n,

    input wire               read_valid,
    input wire               read_ok,
    input wire [INDEX_W-1:0] read_index,
    input wire [ WORD_W-1:0] read_word,

    input wire [`SLEC_ECC_CODE_W*CODES-1:0] stored,

    output reg [`SLEC_ECC_DATA_W*CODES-1:0] data_reg,
    output reg                              good_reg,
    output reg                              error_reg,
    output reg                              fixed_reg,

    output reg [                  CODES-1:0] code_corrected_reg,
    output reg [                  CODES-1:0] code_uncorrectable_reg,
    output reg [`SLEC_ECC_CHECK_W*CODES-1:0] syndrome_reg,
    output reg [                INDEX_W-1:0] index_reg,
    output reg [                 WORD_W-1:0] word_reg
);

  localparam DATA_W = `SLEC_ECC_DATA_W * CODES;
  localparam SYNDROME_W = `SLEC_ECC_CHECK_W * CODES;

  // ---------------------------------------------------------------------------
  // Read tags, stages 2 to 4
  // ---------------------------------------------------------------------------
  reg               read2_reg;
  reg               read3_reg;
  reg               read4_reg;
  reg               ok2_reg;
  reg               ok3_reg;
  reg               ok4_reg;
  reg [INDEX_W-1:0] index2_reg;
  reg [INDEX_W-1:0] index3_reg;
  reg [INDEX_W-1:0] index4_reg;
  reg [ WORD_W-1:0] word2_reg;
  reg [ WORD_W-1:0] word3_reg;
  reg [ WORD_W-1:0] word4_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read2_reg <= 1'b0;
      read3_reg <= 1'b0;
      read4_reg <= 1'b0;
    end else begin
      read2_reg <= read_valid;
      read3_reg <= read2_reg;
      read4_reg <= read3_reg;
    end
  end

  always @(posedge clk) begin
    ok2_reg    <= read_ok;
    ok3_reg    <= ok2_reg;
    ok4_reg    <= ok3_reg;
    index2_reg <= read_index;
    index3_reg <= index2_reg;
    index4_reg <= index3_reg;
    word2_reg  <= read_word;
    word3_reg  <= word2_reg;
    word4_reg  <= word3_reg;
  end

  // ---------------------------------------------------------------------------
  // Decoder
  // ---------------------------------------------------------------------------
  wire [    DATA_W-1:0] decoded;
  wire [     CODES-1:0] corrected;
  wire [     CODES-1:0] uncorrectable;
  wire [SYNDROME_W-1:0] syndrome;

  slec_ecc_dec #(
      .CODES(CODES)
  ) u_dec (
      .stored       (stored),
      .data         (decoded),
      .corrected    (corrected),
      .uncorrectable(uncorrectable),
      .syndrome     (syndrome)
  );

  // ---------------------------------------------------------------------------
  // Stage 5
  // ---------------------------------------------------------------------------
  // Every flag is ANDed with the validity of the read, because the words
  // behind invalid reads may never have been written (X at gate level).
  wire counted = read4_reg && ok4_reg;
  wire any_uncorrectable = |uncorrectable;
  wire any_corrected = |corrected;

  always @(posedge clk) begin
    if (!rst_n) begin
      good_reg  <= 1'b0;
      error_reg <= 1'b0;
      fixed_reg <= 1'b0;
    end else begin
      good_reg  <= counted && !any_uncorrectable;
      error_reg <= counted && any_uncorrectable;
      fixed_reg <= counted && any_corrected && !any_uncorrectable;
    end
  end

  always @(posedge clk) begin
    if (read4_reg) begin
      data_reg <= decoded;
    end
    code_corrected_reg     <= corrected & {CODES{counted}};
    code_uncorrectable_reg <= uncorrectable & {CODES{counted}};
    syndrome_reg           <= syndrome & {SYNDROME_W{counted}};
    index_reg              <= index4_reg;
    word_reg               <= word4_reg;
  end

endmodule
