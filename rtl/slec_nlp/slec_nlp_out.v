// =============================================================================
// slec_nlp_out.v
// In-order frame buffer completed by the rule pipeline
// =============================================================================

`include "slec_defs.vh"

module slec_nlp_out #(
    parameter CH_W = 9,
    // Pointers wrap freely, so DEPTH must be a power of two
    parameter DEPTH = 4,
    parameter IDX_W = $clog2(DEPTH),
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    // Allocation at issue
    input  wire                     alloc,
    output wire [        IDX_W-1:0] alloc_index,
    output wire                     alloc_free,
    input  wire [         CH_W-1:0] alloc_channel,
    input  wire [`SLEC_FRAME_W-1:0] alloc_data,
    input  wire [`SLEC_FRAME_W-1:0] alloc_raw,
    input  wire [`SLEC_FLAGS_W-1:0] alloc_flags,
    input  wire [  `SLEC_LAW_W-1:0] alloc_law,
    input  wire                     alloc_bypass,
    input  wire                     alloc_mute,

    // Completion from the last stage
    input wire                     done_valid,
    input wire [        IDX_W-1:0] done_index,
    input wire                     done_replace,
    input wire [`SLEC_FRAME_W-1:0] done_data,
    input wire                     done_bypass,

    output wire                     cf_valid,
    input  wire                     cf_ready,
    output wire [         CH_W-1:0] cf_channel,
    output wire [`SLEC_FRAME_W-1:0] cf_data,
    output wire [`SLEC_FRAME_W-1:0] cf_raw,
    output wire [`SLEC_FLAGS_W-1:0] cf_flags,
    output wire [  `SLEC_LAW_W-1:0] cf_law,
    output wire                     cf_bypass,
    output wire                     cf_mute,

    output wire [COUNT_W-1:0] count
);

  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];

  reg  [         CH_W-1:0] channel_reg                [0:DEPTH-1];
  reg  [`SLEC_FRAME_W-1:0] data_reg                   [0:DEPTH-1];
  reg  [`SLEC_FRAME_W-1:0] raw_reg                    [0:DEPTH-1];
  reg  [`SLEC_FLAGS_W-1:0] flags_reg                  [0:DEPTH-1];
  reg  [  `SLEC_LAW_W-1:0] law_reg                    [0:DEPTH-1];
  reg                      bypass_reg                 [0:DEPTH-1];
  reg                      mute_reg                   [0:DEPTH-1];
  reg  [        DEPTH-1:0] done_reg;

  reg  [        IDX_W-1:0] read_ptr_reg;
  reg  [        IDX_W-1:0] write_ptr_reg;
  reg  [      COUNT_W-1:0] count_reg;

  wire                     pop = cf_valid && cf_ready;

  // -------------------------------------------------------------------------
  // Pointers and count
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      read_ptr_reg  <= {IDX_W{1'b0}};
      write_ptr_reg <= {IDX_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
    end else begin
      read_ptr_reg  <= read_ptr_reg + pop;
      write_ptr_reg <= write_ptr_reg + alloc;
      count_reg     <= count_reg + alloc - pop;
    end
  end

  // -------------------------------------------------------------------------
  // Completion flags
  // -------------------------------------------------------------------------
  genvar n;
  generate
    for (n = 0; n < DEPTH; n = n + 1) begin : g_done
      localparam [IDX_W-1:0] INDEX = n;

      always @(posedge clk) begin
        if (!rst_n) begin
          done_reg[n] <= 1'b0;
        end else if (alloc && write_ptr_reg == INDEX) begin
          done_reg[n] <= 1'b0;
        end else if (done_valid && done_index == INDEX) begin
          done_reg[n] <= 1'b1;
        end
      end
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Entries
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (alloc) begin
      channel_reg[write_ptr_reg] <= alloc_channel;
      raw_reg[write_ptr_reg]     <= alloc_raw;
      flags_reg[write_ptr_reg]   <= alloc_flags;
      law_reg[write_ptr_reg]     <= alloc_law;
      mute_reg[write_ptr_reg]    <= alloc_mute;
    end
  end

  // Data and bypass are written again on completion. That never meets the
  // allocation of the same entry, because an entry is reused only after pop.
  always @(posedge clk) begin
    if (alloc) begin
      data_reg[write_ptr_reg]   <= alloc_data;
      bypass_reg[write_ptr_reg] <= alloc_bypass;
    end
    if (done_valid) begin
      if (done_replace) begin
        data_reg[done_index] <= done_data;
      end
      if (done_bypass) begin
        bypass_reg[done_index] <= 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Head
  // -------------------------------------------------------------------------
  assign alloc_index = write_ptr_reg;
  assign alloc_free  = count_reg != FULL;

  assign cf_valid    = (count_reg != {COUNT_W{1'b0}}) && done_reg[read_ptr_reg];
  assign cf_channel  = channel_reg[read_ptr_reg];
  assign cf_data     = data_reg[read_ptr_reg];
  assign cf_raw      = raw_reg[read_ptr_reg];
  assign cf_flags    = flags_reg[read_ptr_reg];
  assign cf_law      = law_reg[read_ptr_reg];
  assign cf_bypass   = bypass_reg[read_ptr_reg];
  assign cf_mute     = mute_reg[read_ptr_reg];
  assign count       = count_reg;

endmodule
