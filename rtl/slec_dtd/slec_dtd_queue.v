// =============================================================================
// slec_dtd_queue.v
// Report queue in RAM feeding the statistics stream
// =============================================================================

`include "slec_defs.vh"

module slec_dtd_queue #(
    parameter NUM_CHANNELS = 512,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter COUNT_W      = 8,
    parameter DEPTH        = NUM_CHANNELS + 4,
    parameter PTR_W        = $clog2(DEPTH),
    parameter USED_W       = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    input wire               push_valid,
    input wire [   CH_W-1:0] push_channel,
    input wire               push_state,
    input wire [        1:0] push_bits,
    input wire [COUNT_W-1:0] push_count,

    output wire                       stat_valid,
    input  wire                       stat_ready,
    output wire [           CH_W-1:0] stat_channel,
    output wire [`SLEC_STAT_ID_W-1:0] stat_id,
    output wire [               31:0] stat_value,

    output wire [USED_W-1:0] used
);

  localparam ENTRY_W = CH_W + 3 + COUNT_W;

  // ===========================================================================
  // Pointers and fill level
  // ===========================================================================
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [USED_W-1:0] used_reg;
  reg read_busy_reg;

  reg out_valid_reg;
  reg [CH_W-1:0] out_channel_reg;
  reg out_state_reg;
  reg [1:0] out_bits_reg;
  reg [COUNT_W-1:0] out_count_reg;

  // The output register is free when empty or when its last update leaves now
  wire out_last = !out_state_reg || (out_count_reg == {COUNT_W{1'b0}});
  wire out_take = out_valid_reg && stat_ready;
  wire out_free = !out_valid_reg || (stat_ready && out_last);

  // A push owns the RAM in its cycle
  wire pop = (used_reg != {USED_W{1'b0}}) && !push_valid && !read_busy_reg && out_free;

  function [PTR_W-1:0] next_ptr;
    input [PTR_W-1:0] ptr;
    begin
      next_ptr = (ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg    <= {PTR_W{1'b0}};
      rd_ptr_reg    <= {PTR_W{1'b0}};
      used_reg      <= {USED_W{1'b0}};
      read_busy_reg <= 1'b0;
    end else begin
      if (push_valid) begin
        wr_ptr_reg <= next_ptr(wr_ptr_reg);
      end
      if (pop) begin
        rd_ptr_reg <= next_ptr(rd_ptr_reg);
      end
      used_reg <= used_reg + {{(USED_W - 1) {1'b0}}, push_valid} - {{(USED_W - 1) {1'b0}}, pop};
      read_busy_reg <= pop;
    end
  end

  // ===========================================================================
  // Entry storage
  // ===========================================================================
  wire [ENTRY_W-1:0] entry_rdata;

  slec_ram_sp #(
      .WIDTH (ENTRY_W),
      .DEPTH (DEPTH),
      .ADDR_W(PTR_W)
  ) u_ram (
      .clk  (clk),
      .ce   (push_valid || pop),
      .we   (push_valid),
      .addr (push_valid ? wr_ptr_reg : rd_ptr_reg),
      .wdata({push_channel, push_state, push_bits, push_count}),
      .rdata(entry_rdata)
  );

  // ===========================================================================
  // Output register
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (read_busy_reg) begin
      out_valid_reg <= 1'b1;
    end else if (out_take && out_last) begin
      out_valid_reg <= 1'b0;
    end

    if (read_busy_reg) begin
      {out_channel_reg, out_state_reg, out_bits_reg, out_count_reg} <= entry_rdata;
    end else if (out_take) begin
      out_state_reg <= 1'b0;
    end
  end

  // STATE goes ahead of NEAR_FRAMES within a record
  wire [31:0] state_value = {24'd0, out_bits_reg, 6'd0};
  wire [31:0] count_value = {{(32 - COUNT_W) {1'b0}}, out_count_reg};

  assign stat_valid   = out_valid_reg;
  assign stat_channel = out_channel_reg;
  assign stat_id      = out_state_reg ? `SLEC_STAT_STATE : `SLEC_STAT_NEAR_FRAMES;
  assign stat_value   = out_state_reg ? state_value : count_value;
  assign used         = used_reg;

endmodule
