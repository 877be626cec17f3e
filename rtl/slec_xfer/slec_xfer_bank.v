// =============================================================================
// slec_xfer_bank.v
// Per-channel RAM split into two banks by channel parity
// =============================================================================

module slec_xfer_bank #(
    parameter WIDTH        = 32,
    parameter NUM_CHANNELS = 512,
    parameter CH_W         = $clog2(NUM_CHANNELS)
) (
    input wire clk,
    input wire rst_n,

    input  wire             rd_en,
    input  wire [ CH_W-1:0] rd_channel,
    input  wire             wr_en,
    input  wire [ CH_W-1:0] wr_channel,
    input  wire [WIDTH-1:0] wr_data,
    output wire [WIDTH-1:0] rd_data
);

  localparam DEPTH = NUM_CHANNELS / 2;
  localparam ADDR_W = CH_W - 1;

  wire [WIDTH-1:0] bank_rdata  [0:1];
  reg              rd_bank_reg;

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire bank_wr = wr_en && (wr_channel[0] == b);
      wire bank_rd = rd_en && (rd_channel[0] == b);

      // A write wins a same-bank collision, which the pass never causes
      slec_ram_sp #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk  (clk),
          .ce   (bank_wr || bank_rd),
          .we   (bank_wr),
          .addr (bank_wr ? wr_channel[CH_W-1:1] : rd_channel[CH_W-1:1]),
          .wdata(wr_data),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  // Bank of the last read
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_bank_reg <= 1'b0;
    end else if (rd_en) begin
      rd_bank_reg <= rd_channel[0];
    end
  end

  assign rd_data = bank_rdata[rd_bank_reg];

endmodule
