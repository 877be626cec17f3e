// =============================================================================
// slec_dtd_state.v
// Per-channel state word with one read and one write
// =============================================================================

module slec_dtd_state #(
    parameter WIDTH        = 32,
    parameter NUM_CHANNELS = 512,
    parameter CH_W         = $clog2(NUM_CHANNELS)
) (
    input wire clk,
    input wire rst_n,

    input  wire             rd_en,
    input  wire [ CH_W-1:0] rd_channel,
    output wire [WIDTH-1:0] rd_data,

    input wire             wr_en,
    input wire             wr_init,
    input wire [ CH_W-1:0] wr_channel,
    input wire [WIDTH-1:0] wr_data
);

  // ---------------------------------------------------------------------------
  // Copy table
  // ---------------------------------------------------------------------------
  // Each copy is a full single-port RAM. A write goes to the copy that the
  // read of the same cycle leaves free, and the table remembers it.
  reg  [NUM_CHANNELS-1:0] newest_reg;
  reg                     rd_copy_reg;

  wire                    rd_copy = newest_reg[rd_channel];
  wire                    wr_copy = wr_init ? 1'b0 : (rd_en ? !rd_copy : 1'b0);

  always @(posedge clk) begin
    if (!rst_n) begin
      newest_reg  <= {NUM_CHANNELS{1'b0}};
      rd_copy_reg <= 1'b0;
    end else begin
      if (wr_en) begin
        newest_reg[wr_channel] <= wr_copy;
      end
      if (rd_en) begin
        rd_copy_reg <= rd_copy;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Copies
  // ---------------------------------------------------------------------------
  wire [WIDTH-1:0] copy_rdata[0:1];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_copy
      wire copy_wr = wr_en && (wr_copy == b);
      wire copy_rd = rd_en && (rd_copy == b);

      slec_ram_sp #(
          .WIDTH (WIDTH),
          .DEPTH (NUM_CHANNELS),
          .ADDR_W(CH_W)
      ) u_ram (
          .clk  (clk),
          .ce   (copy_wr || copy_rd),
          .we   (copy_wr),
          .addr (copy_wr ? wr_channel : rd_channel),
          .wdata(wr_data),
          .rdata(copy_rdata[b])
      );
    end
  endgenerate

  assign rd_data = copy_rdata[rd_copy_reg];

endmodule
