// =============================================================================
// slec_fg_fifo.v
// Flop FIFO with a multi-entry read window
// =============================================================================

module slec_fg_fifo #(
    parameter WIDTH   = 32,
    // Pointers wrap freely, so DEPTH must be a power of two
    parameter DEPTH   = 4,
    // Entries visible at the head, 2 lets the reader take two at once
    parameter WINDOW  = 1,
    parameter PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    push,
    input  wire [       WIDTH-1:0] push_data,
    // pop[n] takes entry n of the window, and implies pop[n-1]
    input  wire [      WINDOW-1:0] pop,
    output wire [WINDOW*WIDTH-1:0] head,
    output wire [     COUNT_W-1:0] count
);

  reg [WIDTH-1:0] entry_reg[0:DEPTH-1];
  reg [PTR_W-1:0] read_ptr_reg;
  reg [PTR_W-1:0] write_ptr_reg;
  reg [COUNT_W-1:0] count_reg;

  reg [PTR_W-1:0] read_ptr_next;
  reg [COUNT_W-1:0] count_next;

  integer n;

  // Pop and push accounting
  always @(*) begin
    read_ptr_next = read_ptr_reg;
    count_next    = count_reg + push;
    for (n = 0; n < WINDOW; n = n + 1) begin
      if (pop[n]) begin
        read_ptr_next = read_ptr_next + 1'b1;
        count_next    = count_next - 1'b1;
      end
    end
  end

  // Storage
  always @(posedge clk) begin
    if (push) begin
      entry_reg[write_ptr_reg] <= push_data;
    end
  end

  // Pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      read_ptr_reg  <= {PTR_W{1'b0}};
      write_ptr_reg <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
    end else begin
      read_ptr_reg  <= read_ptr_next;
      write_ptr_reg <= write_ptr_reg + push;
      count_reg     <= count_next;
    end
  end

  // Read window
  genvar w;
  generate
    for (w = 0; w < WINDOW; w = w + 1) begin : g_window
      wire [PTR_W-1:0] offset = w;
      assign head[WIDTH*w+:WIDTH] = entry_reg[read_ptr_reg+offset];
    end
  endgenerate

  assign count = count_reg;

endmodule
