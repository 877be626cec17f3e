// =============================================================================
// slec_csr_span.v
// Transfer rule: shadow-enabled channels per transfer span, and the largest
// =============================================================================

module slec_csr_span #(
    parameter CODE_W  = 8,
    parameter COUNT_W = 10
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear,
    input  wire              update,
    input  wire              leave,
    input  wire [CODE_W-1:0] leave_code,
    input  wire              enter,
    input  wire [CODE_W-1:0] enter_code,
    output wire [CODE_W-1:0] largest_code
);

  // -------------------------------------------------------------------------
  // Constants
  // -------------------------------------------------------------------------
  // A span code is (D + 1) x 2^MSEL with D from 1 to 15 and MSEL from 0 to 3,
  // so 39 of the codes up to 128 occur, and each has a count.
  localparam D_MAX = 15;
  localparam MSEL_MAX = 3;
  localparam CODES = ((D_MAX + 1) << MSEL_MAX) + 1;
  localparam CHUNK_SEL_W = 4;
  localparam CHUNK = 1 << CHUNK_SEL_W;
  localparam CHUNKS = (CODES + CHUNK - 1) / CHUNK;
  localparam CHUNK_W = 4;
  localparam LARGEST_W = CHUNK_W + CHUNK_SEL_W;
  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};
  localparam [COUNT_W-1:0] COUNT_STEP = 1;

  function automatic code_used;
    input integer code;
    integer msel;
    integer intervals;
    begin
      code_used = 1'b0;
      for (msel = 0; msel <= MSEL_MAX; msel = msel + 1) begin
        intervals = code >> msel;
        if (((intervals << msel) == code) && (intervals >= 2) && (intervals <= D_MAX + 1)) begin
          code_used = 1'b1;
        end
      end
    end
  endfunction

  // -------------------------------------------------------------------------
  // Counts
  // -------------------------------------------------------------------------
  // An update removes a channel from the count of its old code and adds it to
  // the count of its new one. The init stream clears every count.
  wire [CHUNKS*CHUNK-1:0] present;

  genvar code_index;
  generate
    for (code_index = 0; code_index < CHUNKS * CHUNK; code_index = code_index + 1) begin : g_code
      if ((code_index < CODES) && code_used(code_index)) begin : g_used
        localparam [CODE_W-1:0] CODE = code_index;

        reg [COUNT_W-1:0] count_reg;

        wire enters = enter && (enter_code == CODE);
        wire leaves = leave && (leave_code == CODE);
        wire [COUNT_W-1:0] count_up = enters ? COUNT_STEP : COUNT_ZERO;
        wire [COUNT_W-1:0] count_down = leaves ? COUNT_STEP : COUNT_ZERO;
        wire [COUNT_W-1:0] count_next = count_reg + count_up - count_down;

        always @(posedge clk) begin
          if (!rst_n) begin
            count_reg <= COUNT_ZERO;
          end else if (clear) begin
            count_reg <= COUNT_ZERO;
          end else if (update) begin
            count_reg <= count_next;
          end
        end

        assign present[code_index] = (count_reg != COUNT_ZERO);
      end else begin : g_unused
        assign present[code_index] = 1'b0;
      end
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Largest code, in three stages
  // -------------------------------------------------------------------------
  // Codes in use, then the highest one of each chunk of 16, then the highest
  // chunk. The largest code is zero when no channel is counted.
  reg [CHUNKS*CHUNK-1:0] present_reg;
  reg [CHUNKS-1:0] chunk_any_reg;
  reg [CHUNKS*CHUNK_SEL_W-1:0] chunk_top_reg;
  reg [LARGEST_W-1:0] largest;
  reg [CODE_W-1:0] largest_reg;

  always @(posedge clk) begin
    present_reg <= present;
  end

  genvar chunk_index;
  generate
    for (chunk_index = 0; chunk_index < CHUNKS; chunk_index = chunk_index + 1) begin : g_chunk
      wire [CHUNK-1:0] chunk_bits = present_reg[chunk_index*CHUNK+:CHUNK];

      reg [CHUNK_SEL_W-1:0] top;
      integer position;

      always @(*) begin
        top = {CHUNK_SEL_W{1'b0}};
        for (position = 0; position < CHUNK; position = position + 1) begin
          if (chunk_bits[position]) begin
            top = position[CHUNK_SEL_W-1:0];
          end
        end
      end

      always @(posedge clk) begin
        chunk_any_reg[chunk_index]                          <= |chunk_bits;
        chunk_top_reg[chunk_index*CHUNK_SEL_W+:CHUNK_SEL_W] <= top;
      end
    end
  endgenerate

  integer chunk;

  always @(*) begin
    largest = {LARGEST_W{1'b0}};
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
      if (chunk_any_reg[chunk]) begin
        largest = {chunk[CHUNK_W-1:0], chunk_top_reg[chunk*CHUNK_SEL_W+:CHUNK_SEL_W]};
      end
    end
  end

  always @(posedge clk) begin
    largest_reg <= largest[CODE_W-1:0];
  end

  assign largest_code = largest_reg;

endmodule
