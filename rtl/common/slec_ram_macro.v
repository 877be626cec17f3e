// =============================================================================
// slec_ram_macro.v
// One ASAP7 fakeram macro selected by kind
// =============================================================================

module slec_ram_macro #(
    parameter KIND   = 0,
    parameter WIDTH  = 39,
    parameter ADDR_W = 11
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // Macro kinds, dimensions in slec_ram_tile
  // ---------------------------------------------------------------------------
  localparam KIND_2048X39 = 0;
  localparam KIND_256X256 = 1;
  localparam KIND_256X128 = 2;
  localparam KIND_64X256 = 3;
  localparam KIND_256X32 = 4;

  generate
    if (KIND == KIND_2048X39) begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (KIND == KIND_256X256) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (KIND == KIND_256X128) begin : g_256x128
      fakeram_256x128 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (KIND == KIND_64X256) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (KIND == KIND_256X32) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
  endgenerate

endmodule
