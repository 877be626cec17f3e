// =============================================================================
// slec_dtd_fifo.v
// Flop FIFO taking up to two entries a cycle
// =============================================================================

module slec_dtd_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter CNT_W = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    input wire             push_first,
    input wire [WIDTH-1:0] first_data,
    input wire             push_second,
    input wire [WIDTH-1:0] second_data,

    output wire             pop_valid,
    input  wire             pop_ready,
    output wire [WIDTH-1:0] pop_data,

    output wire [CNT_W-1:0] free
);

  reg [WIDTH-1:0] data_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [CNT_W-1:0] count_reg;

  // ---------------------------------------------------------------------------
  // Pointers and count
  // ---------------------------------------------------------------------------
  wire pop = pop_ready && (count_reg != {CNT_W{1'b0}});
  wire [CNT_W-1:0] pushes = {{(CNT_W - 1) {1'b0}}, push_first} + {{(CNT_W - 1) {1'b0}}, push_second};

  function [PTR_W-1:0] next_ptr;
    input [PTR_W-1:0] ptr;
    begin
      next_ptr = (ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  wire [PTR_W-1:0] second_ptr = push_first ? next_ptr(wr_ptr_reg) : wr_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      if (push_second) begin
        wr_ptr_reg <= next_ptr(second_ptr);
      end else if (push_first) begin
        wr_ptr_reg <= next_ptr(wr_ptr_reg);
      end
      if (pop) begin
        rd_ptr_reg <= next_ptr(rd_ptr_reg);
      end
      count_reg <= count_reg + pushes - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (push_first) begin
      data_reg[wr_ptr_reg] <= first_data;
    end
    if (push_second) begin
      data_reg[second_ptr] <= second_data;
    end
  end

  assign pop_valid = (count_reg != {CNT_W{1'b0}});
  assign pop_data  = data_reg[rd_ptr_reg];
  assign free      = DEPTH[CNT_W-1:0] - count_reg;

endmodule
