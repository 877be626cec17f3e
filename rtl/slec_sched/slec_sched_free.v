// =============================================================================
// slec_sched_free.v
// Free-slot FIFO with a prefetched head
// =============================================================================

module slec_sched_free #(
    parameter NUM_SLOTS = 256,
    parameter SL_W      = $clog2(NUM_SLOTS)
) (
    input wire clk,
    input wire rst_n,

    input wire            push_valid,
    input wire [SL_W-1:0] push_slot,

    input  wire            pop,
    output wire            head_valid,
    output wire [SL_W-1:0] head_slot,
    output wire [  SL_W:0] free_count
);

  // The head queue count shares the width of the slot count, so NUM_SLOTS
  // must be at least 4.
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_PTR_W = 2;
  localparam COUNT_W = SL_W + 1;

  // ---------------------------------------------------------------------------
  // RAM part
  // ---------------------------------------------------------------------------
  reg [SL_W-1:0] wr_ptr_reg;
  reg [SL_W-1:0] rd_ptr_reg;
  reg [SL_W:0] ram_count_reg;
  reg rd_pending_reg;
  reg [COUNT_W-1:0] queue_count_reg;
  wire [SL_W-1:0] ram_rdata;

  // A push owns the port, so the prefetch waits for a cycle without one
  wire queue_room = (queue_count_reg + {{SL_W{1'b0}}, rd_pending_reg}) < QUEUE_DEPTH[COUNT_W-1:0];
  wire fetch = !push_valid && (ram_count_reg != {(SL_W + 1) {1'b0}}) && queue_room;

  slec_ram_sp #(
      .WIDTH(SL_W),
      .DEPTH(NUM_SLOTS)
  ) u_ram (
      .clk  (clk),
      .ce   (push_valid || fetch),
      .we   (push_valid),
      .addr (push_valid ? wr_ptr_reg : rd_ptr_reg),
      .wdata(push_slot),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg     <= {SL_W{1'b0}};
      rd_ptr_reg     <= {SL_W{1'b0}};
      ram_count_reg  <= {(SL_W + 1) {1'b0}};
      rd_pending_reg <= 1'b0;
    end else begin
      if (push_valid) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (fetch) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      ram_count_reg  <= ram_count_reg + {{SL_W{1'b0}}, push_valid} - {{SL_W{1'b0}}, fetch};
      rd_pending_reg <= fetch;
    end
  end

  // ---------------------------------------------------------------------------
  // Head queue
  // ---------------------------------------------------------------------------
  reg  [       SL_W-1:0] queue_reg                                               [0:QUEUE_DEPTH-1];
  reg  [QUEUE_PTR_W-1:0] queue_wr_reg;
  reg  [QUEUE_PTR_W-1:0] queue_rd_reg;

  wire                   queue_pop = pop && (queue_count_reg != {COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_reg    <= {QUEUE_PTR_W{1'b0}};
      queue_rd_reg    <= {QUEUE_PTR_W{1'b0}};
      queue_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (rd_pending_reg) begin
        queue_wr_reg <= queue_wr_reg + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_reg <= queue_rd_reg + 1'b1;
      end
      queue_count_reg <= queue_count_reg + {{SL_W{1'b0}}, rd_pending_reg} -
          {{SL_W{1'b0}}, queue_pop};
    end
  end

  always @(posedge clk) begin
    if (rd_pending_reg) begin
      queue_reg[queue_wr_reg] <= ram_rdata;
    end
  end

  assign head_valid = (queue_count_reg != {COUNT_W{1'b0}});
  assign head_slot  = queue_reg[queue_rd_reg];
  assign free_count = ram_count_reg + {{SL_W{1'b0}}, rd_pending_reg} + queue_count_reg;

endmodule
