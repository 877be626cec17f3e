// =============================================================================
// slec_sched_fifo.v
// Small flop FIFO for the allocation queues
// =============================================================================

module slec_sched_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    input wire             push_valid,
    input wire [WIDTH-1:0] push_data,

    output wire             pop_valid,
    input  wire             pop_ready,
    output wire [WIDTH-1:0] pop_data,

    output wire [COUNT_W-1:0] count
);

  reg [WIDTH-1:0] data_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;

  wire push = push_valid && (count_reg != DEPTH[COUNT_W-1:0]);
  wire pop = pop_ready && (count_reg != {COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (push) begin
      data_reg[wr_ptr_reg] <= push_data;
    end
  end

  assign pop_valid = (count_reg != {COUNT_W{1'b0}});
  assign pop_data  = data_reg[rd_ptr_reg];
  assign count     = count_reg;

endmodule
