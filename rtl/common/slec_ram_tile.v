// =============================================================================
// slec_ram_tile.v
// Single-port RAM tiled onto fakeram macros
// =============================================================================

module slec_ram_tile #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 512,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  localparam FLOP_LIMIT = 4096;
  localparam NUM_KINDS = 5;

  // Area charged per macro for its halo, power straps and pin access, so that
  // a tiling of many small macros loses to one of fewer large ones.
  localparam MACRO_OVERHEAD = 1500;

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        0:       kind_depth = 2048;
        1:       kind_depth = 256;
        2:       kind_depth = 256;
        3:       kind_depth = 64;
        default: kind_depth = 256;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        0:       kind_width = 39;
        1:       kind_width = 256;
        2:       kind_width = 128;
        3:       kind_width = 256;
        default: kind_width = 32;
      endcase
    end
  endfunction

  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        0:       kind_area = 3354;
        1:       kind_area = 2752;
        2:       kind_area = 1376;
        3:       kind_area = 1517;
        default: kind_area = 344;
      endcase
    end
  endfunction

  function integer kind_cost;
    input integer kind;
    integer rows;
    integer cols;
    begin
      rows      = (DEPTH + kind_depth(kind) - 1) / kind_depth(kind);
      cols      = (WIDTH + kind_width(kind) - 1) / kind_width(kind);
      kind_cost = rows * cols * (kind_area(kind) + MACRO_OVERHEAD);
    end
  endfunction

  function integer best_kind;
    input integer unused;
    integer k;
    begin
      best_kind = 0;
      for (k = 1; k < NUM_KINDS; k = k + 1) begin
        if (kind_cost(k) < kind_cost(best_kind)) begin
          best_kind = k;
        end
      end
    end
  endfunction

  localparam KIND = best_kind(0);
  localparam MACRO_DEPTH = kind_depth(KIND);
  localparam MACRO_WIDTH = kind_width(KIND);
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_W = COLS * MACRO_WIDTH;

  generate
    if (WIDTH * DEPTH < FLOP_LIMIT) begin : g_flops

      // -----------------------------------------------------------------------
      // Small memory in flops
      // -----------------------------------------------------------------------
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macros

      // -----------------------------------------------------------------------
      // Macro array
      // -----------------------------------------------------------------------
      wire [       PAD_W-1:0] wdata_pad;
      wire [  ROWS*WIDTH-1:0] row_rdata;
      wire [       ROW_W-1:0] row_sel;
      wire [MACRO_ADDR_W-1:0] macro_addr;

      assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};

      if (ROWS > 1) begin : g_row_sel
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign row_sel    = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row_sel    = 1'b0;
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_ce = ce & (row_sel == r);

        // verilator lint_off UNUSEDSIGNAL
        // Padding columns above WIDTH are written with zero and never read.
        wire [PAD_W-1:0] row_pad;
        // verilator lint_on UNUSEDSIGNAL

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          slec_ram_macro #(
              .KIND  (KIND),
              .WIDTH (MACRO_WIDTH),
              .ADDR_W(MACRO_ADDR_W)
          ) u_macro (
              .clk  (clk),
              .ce   (row_ce),
              .we   (we),
              .addr (macro_addr),
              .wdata(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata(row_pad[c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end

        assign row_rdata[r*WIDTH+:WIDTH] = row_pad[WIDTH-1:0];
      end

      // -----------------------------------------------------------------------
      // Read data hold
      // -----------------------------------------------------------------------
      // The macros drive undefined data in every cycle without a read, so the
      // word read is selected in the cycle after the read and held in flops
      // until the next read. The wrapper has no reset, so read_last_reg just
      // follows ce one cycle later and is known as soon as ce is.
      reg  [ROW_W-1:0] read_row_reg;
      reg              read_last_reg;
      reg  [WIDTH-1:0] hold_reg;
      wire [WIDTH-1:0] read_word = row_rdata[read_row_reg*WIDTH+:WIDTH];

      always @(posedge clk) begin
        read_last_reg <= ce & ~we;
        if (ce & ~we) begin
          read_row_reg <= row_sel;
        end
        if (read_last_reg) begin
          hold_reg <= read_word;
        end
      end

      assign rdata = read_last_reg ? read_word : hold_reg;

    end
  endgenerate

endmodule
