// =============================================================================
// slec_mem_flags.v
// Validity flags, fill counts and the history head
// =============================================================================

`include "slec_defs.vh"

module slec_mem_flags #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter HIST_WORDS   = 129,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS),
    parameter FILL_W       = $clog2(HIST_WORDS + 1),
    parameter HEAD_W       = $clog2(HIST_WORDS)
) (
    input wire clk,
    input wire rst_n,

    input wire            init_valid,
    input wire [CH_W-1:0] init_index,

    input wire                    apply_valid,
    input wire [        CH_W-1:0] apply_channel,
    input wire                    apply_enable,
    input wire [`SLEC_TAIL_W-1:0] apply_tail,
    input wire                    apply_reset,

    input wire            hist_write_valid,
    input wire [CH_W-1:0] hist_write_channel,
    input wire            hist_advance,

    input wire                    fgv_set_valid,
    input wire [        CH_W-1:0] fgv_set_channel,
    input wire                    parkv_set_valid,
    input wire [        CH_W-1:0] parkv_set_channel,
    input wire                    parkv_clr_valid,
    input wire [        CH_W-1:0] parkv_clr_channel,
    input wire                    bgv_set_valid,
    input wire [        SL_W-1:0] bgv_set_slot,
    input wire [`SLEC_TAIL_W-1:0] bgv_set_tail,
    input wire                    bgv_clr_valid,
    input wire [        SL_W-1:0] bgv_clr_slot,
    input wire                    copy_bgv_clr_valid,
    input wire [        SL_W-1:0] copy_bgv_clr_slot,

    output wire [             NUM_CHANNELS-1:0] fgv_bits,
    output wire [             NUM_CHANNELS-1:0] parkv_bits,
    output wire [      NUM_CHANNELS*FILL_W-1:0] fill_bits,
    output wire [NUM_CHANNELS*`SLEC_TAIL_W-1:0] tail_bits,
    output wire [                NUM_SLOTS-1:0] bgv_bits,
    output wire [   NUM_SLOTS*`SLEC_TAIL_W-1:0] bg_tail_bits,
    output reg  [                   HEAD_W-1:0] head_reg,
    output reg  [                   HEAD_W-1:0] head_next_reg,

    output wire            report_valid,
    input  wire            report_ready,
    output wire [CH_W-1:0] report_channel,
    output wire            report_fgv,
    output wire            report_parkv
);

  // verilator lint_off WIDTHTRUNC
  // Both constants fit their widths by construction.
  localparam [HEAD_W-1:0] LAST_WORD = HIST_WORDS - 1;
  localparam [FILL_W-1:0] FILL_FULL = HIST_WORDS;
  // verilator lint_on WIDTHTRUNC

  // ---------------------------------------------------------------------------
  // History head
  // ---------------------------------------------------------------------------
  // head_next_reg is the word that the next commit writes.
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg      <= {HEAD_W{1'b0}};
      head_next_reg <= {{(HEAD_W - 1) {1'b0}}, 1'b1};
    end else if (hist_advance) begin
      head_reg      <= head_next_reg;
      head_next_reg <= (head_next_reg == LAST_WORD) ? {HEAD_W{1'b0}} : head_next_reg + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Fill count update
  // ---------------------------------------------------------------------------
  // An apply of the same channel in the same cycle is taken first, so its
  // enable and its reset both act on this write.
  wire [NUM_CHANNELS-1:0] enable_bits;
  wire                    write_meets_apply = apply_valid && (apply_channel == hist_write_channel);
  wire                    write_enable;
  wire [      FILL_W-1:0] write_fill_old;
  wire [      FILL_W-1:0] write_fill_base;
  wire [      FILL_W-1:0] write_fill_new;

  assign write_enable = write_meets_apply ? apply_enable : enable_bits[hist_write_channel];
  assign write_fill_old = fill_bits[hist_write_channel*FILL_W+:FILL_W];
  assign write_fill_base = (write_meets_apply && apply_reset) ? {FILL_W{1'b0}} : write_fill_old;
  assign write_fill_new  = (write_enable && (write_fill_base != FILL_FULL))
                         ? write_fill_base + 1'b1 : write_fill_base;

  // ---------------------------------------------------------------------------
  // Flag report scan
  // ---------------------------------------------------------------------------
  // Each channel keeps the flags it last reported. The scan visits one channel
  // a cycle and stops at a channel whose flags differ until the report
  // register is free, so a change is never lost and nothing else waits.
  wire [NUM_CHANNELS-1:0] reported_fgv_bits;
  wire [NUM_CHANNELS-1:0] reported_parkv_bits;
  reg [CH_W-1:0] scan_channel_reg;
  reg report_valid_reg;
  reg [CH_W-1:0] report_channel_reg;
  reg report_fgv_reg;
  reg report_parkv_reg;

  wire scan_fgv = fgv_bits[scan_channel_reg];
  wire scan_parkv = parkv_bits[scan_channel_reg];
  wire scan_differs = (scan_fgv != reported_fgv_bits[scan_channel_reg]) ||
                      (scan_parkv != reported_parkv_bits[scan_channel_reg]);
  wire report_free = !report_valid_reg || report_ready;
  wire report_load = scan_differs && report_free && !init_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_channel_reg <= {CH_W{1'b0}};
      report_valid_reg <= 1'b0;
    end else begin
      if (!scan_differs || report_load) begin
        scan_channel_reg <= scan_channel_reg + 1'b1;
      end
      if (report_load) begin
        report_valid_reg <= 1'b1;
      end else if (report_ready) begin
        report_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (report_load) begin
      report_channel_reg <= scan_channel_reg;
      report_fgv_reg     <= scan_fgv;
      report_parkv_reg   <= scan_parkv;
    end
  end

  assign report_valid   = report_valid_reg;
  assign report_channel = report_channel_reg;
  assign report_fgv     = report_fgv_reg;
  assign report_parkv   = report_parkv_reg;

  // ---------------------------------------------------------------------------
  // Per-channel flags
  // ---------------------------------------------------------------------------
  genvar c;
  generate
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin : g_channel
      reg                     enable_reg;
      reg  [      FILL_W-1:0] fill_reg;
      reg  [`SLEC_TAIL_W-1:0] tail_reg;
      reg                     fgv_reg;
      reg                     parkv_reg;
      reg                     reported_fgv_reg;
      reg                     reported_parkv_reg;
      wire                    init_hit = init_valid && (init_index == c);
      wire                    report_hit = report_load && (scan_channel_reg == c);
      wire                    apply_hit = apply_valid && (apply_channel == c);
      wire                    reset_hit = apply_hit && apply_reset;
      wire                    write_hit = hist_write_valid && (hist_write_channel == c);
      wire                    transfer_hit = fgv_set_valid && (fgv_set_channel == c);
      wire                    park_hit = parkv_set_valid && (parkv_set_channel == c);
      wire                    park_clear_hit = parkv_clr_valid && (parkv_clr_channel == c);

      always @(posedge clk) begin
        if (!rst_n || init_hit) begin
          enable_reg <= 1'b0;
          tail_reg   <= {`SLEC_TAIL_W{1'b0}};
          fill_reg   <= {FILL_W{1'b0}};
          fgv_reg    <= 1'b0;
          parkv_reg  <= 1'b0;
          reported_fgv_reg   <= 1'b0;
          reported_parkv_reg <= 1'b0;
        end else begin
          if (apply_hit) begin
            enable_reg <= apply_enable;
            tail_reg   <= apply_tail;
          end

          if (write_hit) begin
            fill_reg <= write_fill_new;
          end else if (reset_hit) begin
            fill_reg <= {FILL_W{1'b0}};
          end

          if (reset_hit) begin
            fgv_reg <= 1'b0;
          end else if (transfer_hit) begin
            fgv_reg <= 1'b1;
          end

          if (reset_hit || park_clear_hit) begin
            parkv_reg <= 1'b0;
          end else if (park_hit) begin
            parkv_reg <= 1'b1;
          end

          if (report_hit) begin
            reported_fgv_reg   <= fgv_reg;
            reported_parkv_reg <= parkv_reg;
          end
        end
      end

      assign fill_bits[c*FILL_W+:FILL_W]             = fill_reg;
      assign tail_bits[c*`SLEC_TAIL_W+:`SLEC_TAIL_W] = tail_reg;
      assign enable_bits[c]                          = enable_reg;
      assign fgv_bits[c]                             = fgv_reg;
      assign parkv_bits[c]                           = parkv_reg;
      assign reported_fgv_bits[c]                    = reported_fgv_reg;
      assign reported_parkv_bits[c]                  = reported_parkv_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Per-slot flags
  // ---------------------------------------------------------------------------
  // A clear wins over a set in the same cycle. The tail of the set bounds
  // the words that are valid, and goes with the flag.
  genvar s;
  generate
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin : g_slot
      reg bgv_reg;
      reg [`SLEC_TAIL_W-1:0] bg_tail_reg;
      wire init_hit = init_valid && (init_index == s);
      wire clear_hit = (bgv_clr_valid && (bgv_clr_slot == s))
                     || (copy_bgv_clr_valid && (copy_bgv_clr_slot == s));
      wire set_hit = bgv_set_valid && (bgv_set_slot == s);

      always @(posedge clk) begin
        if (!rst_n || init_hit || clear_hit) begin
          bgv_reg     <= 1'b0;
          bg_tail_reg <= {`SLEC_TAIL_W{1'b0}};
        end else if (set_hit) begin
          bgv_reg     <= 1'b1;
          bg_tail_reg <= bgv_set_tail;
        end
      end

      assign bgv_bits[s]                                = bgv_reg;
      assign bg_tail_bits[s*`SLEC_TAIL_W+:`SLEC_TAIL_W] = bg_tail_reg;
    end
  endgenerate

endmodule
