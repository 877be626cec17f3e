// =============================================================================
// slec_csr_span.v
// Enabled channel counts per transfer span, and the largest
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
  // Only the 39 codes (D + 1) x 2^MSEL that a legal CH_XFER can give have a
  // count.
  localparam D_MAX = 15;
  localparam MSEL_MAX = 3;
  localparam CODES = ((D_MAX + 1) << MSEL_MAX) + 1;
  localparam POSITION_W = 4;
  localparam CHUNK = 1 << POSITION_W;
  localparam CHUNKS = (CODES + CHUNK - 1) / CHUNK;
  localparam CHUNK_INDEX_W = $clog2(CHUNKS);
  localparam LARGEST_W = CHUNK_INDEX_W + POSITION_W;
  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};
  localparam [COUNT_W-1:0] COUNT_UP = 1;
  localparam [COUNT_W-1:0] COUNT_DOWN = {COUNT_W{1'b1}};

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
  wire [CHUNKS*CHUNK-1:0] present;

  genvar code_index;
  generate
    for (code_index = 0; code_index < CHUNKS * CHUNK; code_index = code_index + 1) begin : g_code
      if ((code_index < CODES) && code_used(code_index)) begin : g_used
        localparam [CODE_W-1:0] CODE = code_index;

        reg [COUNT_W-1:0] count_reg;

        wire enters = enter && (enter_code == CODE);
        wire leaves = leave && (leave_code == CODE);
        wire [COUNT_W-1:0] count_step = (enters == leaves) ? COUNT_ZERO :
              (enters ? COUNT_UP : COUNT_DOWN);
        wire [COUNT_W-1:0] count_next = count_reg + count_step;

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
  // Largest code
  // -------------------------------------------------------------------------
  reg [CHUNKS*CHUNK-1:0] present_reg;
  reg [CHUNKS-1:0] chunk_any_reg;
  reg [CHUNKS*POSITION_W-1:0] chunk_top_reg;
  reg [LARGEST_W-1:0] largest_next;
  reg [CODE_W-1:0] largest_reg;

  // Stage 1: codes in use
  always @(posedge clk) begin
    present_reg <= present;
  end

  // Stage 2: highest code of each chunk of 16
  genvar chunk_index;
  generate
    for (chunk_index = 0; chunk_index < CHUNKS; chunk_index = chunk_index + 1) begin : g_chunk
      wire [CHUNK-1:0] chunk_bits = present_reg[chunk_index*CHUNK+:CHUNK];

      reg [POSITION_W-1:0] top;
      integer position;

      always @(*) begin
        top = {POSITION_W{1'b0}};
        for (position = 0; position < CHUNK; position = position + 1) begin
          if (chunk_bits[position]) begin
            top = position[POSITION_W-1:0];
          end
        end
      end

      always @(posedge clk) begin
        chunk_any_reg[chunk_index]                        <= |chunk_bits;
        chunk_top_reg[chunk_index*POSITION_W+:POSITION_W] <= top;
      end
    end
  endgenerate

  // Stage 3: highest chunk, zero with no channel counted
  integer chunk;

  always @(*) begin
    largest_next = {LARGEST_W{1'b0}};
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
      if (chunk_any_reg[chunk]) begin
        largest_next = {chunk[CHUNK_INDEX_W-1:0], chunk_top_reg[chunk*POSITION_W+:POSITION_W]};
      end
    end
  end

  always @(posedge clk) begin
    largest_reg <= largest_next[CODE_W-1:0];
  end

  assign largest_code = largest_reg;

endmodule
