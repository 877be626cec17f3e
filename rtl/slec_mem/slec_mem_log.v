// =============================================================================
// slec_mem_log.v
// Error counts and first-error captures per memory
// =============================================================================

`include "slec_defs.vh"

module slec_mem_log #(
    parameter LANES = 5,
    parameter MAX_CODES = `SLEC_BG_CODES,
    // Memory of each lane, lane 0 in the low bits
    parameter [LANES*`SLEC_ECC_MEM_W-1:0] LANE_MEMORY = {
      `SLEC_ECC_MEM_PARK, `SLEC_ECC_MEM_HIST, `SLEC_ECC_MEM_BG, `SLEC_ECC_MEM_BG, `SLEC_ECC_MEM_FG
    }
) (
    input wire clk,
    input wire rst_n,

    input wire [                            LANES-1:0] lane_fixed,
    input wire [                            LANES-1:0] lane_error,
    input wire [                  LANES*MAX_CODES-1:0] lane_code_corrected,
    input wire [                  LANES*MAX_CODES-1:0] lane_code_uncorrectable,
    input wire [LANES*MAX_CODES*`SLEC_ECC_CHECK_W-1:0] lane_syndrome,
    input wire [                          LANES*9-1:0] lane_index,
    input wire [           LANES*`SLEC_ECC_WORD_W-1:0] lane_word,

    input wire                      clear_valid,
    input wire [`SLEC_ECC_MEMS-1:0] clear_mask,

    output wire [`SLEC_ECC_MEMS*32-1:0] ecc_count,
    output wire [`SLEC_ECC_MEMS*32-1:0] ecc_capture,
    output reg                          ecc_corrected,
    output reg                          ecc_uncorrectable
);

  localparam COUNT_W = `SLEC_ECC_COUNT_W;
  localparam CHECK_W = `SLEC_ECC_CHECK_W;
  localparam CW_W = `SLEC_ECC_CW_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Capture word of one read
  // ---------------------------------------------------------------------------
  // CODEWORD is the lowest codeword with the outcome of the whole word.
  function [31:0] capture_of;
    input uncorrectable;
    input [MAX_CODES-1:0] corrected_codes;
    input [MAX_CODES-1:0] uncorrectable_codes;
    input [MAX_CODES*CHECK_W-1:0] syndromes;
    input [8:0] index;
    input [`SLEC_ECC_WORD_W-1:0] word;
    reg [MAX_CODES-1:0] hits;
    reg [CW_W-1:0] code;
    integer g;
    begin
      hits = uncorrectable ? uncorrectable_codes : corrected_codes;
      code = {CW_W{1'b0}};
      for (g = MAX_CODES - 1; g >= 0; g = g - 1) begin
        if (hits[g]) begin
          code = g[CW_W-1:0];
        end
      end
      capture_of                                          = 32'd0;
      capture_of[`SLEC_CAP_VALID]                         = 1'b1;
      capture_of[`SLEC_CAP_UNCORR]                        = uncorrectable;
      capture_of[`SLEC_CAP_INDEX_MSB:`SLEC_CAP_INDEX_LSB] = index;
      capture_of[`SLEC_CAP_WORD_MSB:`SLEC_CAP_WORD_LSB]   = word;
      capture_of[`SLEC_CAP_CW_MSB:`SLEC_CAP_CW_LSB]       = code;
      capture_of[`SLEC_CAP_SYN_MSB:`SLEC_CAP_SYN_LSB]     = syndromes[code*CHECK_W+:CHECK_W];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Lane summaries
  // ---------------------------------------------------------------------------
  wire [LANES*32-1:0] lane_capture;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      assign lane_capture[l*32+:32] = capture_of(
          lane_error[l],
          lane_code_corrected[l*MAX_CODES+:MAX_CODES],
          lane_code_uncorrectable[l*MAX_CODES+:MAX_CODES],
          lane_syndrome[l*MAX_CODES*CHECK_W+:MAX_CODES*CHECK_W],
          lane_index[l*9+:9],
          lane_word[l*`SLEC_ECC_WORD_W+:`SLEC_ECC_WORD_W]
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Per-memory log
  // ---------------------------------------------------------------------------
  // Two lanes of one memory can report in one cycle (the background banks).
  // The lower lane then takes the capture, because the order between a
  // readback and an engine read is free.
  genvar m;
  generate
    for (m = 0; m < `SLEC_ECC_MEMS; m = m + 1) begin : g_memory
      reg     [COUNT_W-1:0] corrected_reg;
      reg     [COUNT_W-1:0] uncorrectable_reg;
      reg     [       31:0] capture_reg;
      reg     [        2:0] corrected_hits;
      reg     [        2:0] uncorrectable_hits;
      reg                   event_hit;
      reg     [       31:0] event_capture;
      wire                  clear_hit = clear_valid && clear_mask[m];
      integer               i;

      always @(*) begin
        corrected_hits     = 3'd0;
        uncorrectable_hits = 3'd0;
        event_hit          = 1'b0;
        event_capture      = 32'd0;
        for (i = LANES - 1; i >= 0; i = i - 1) begin
          if (LANE_MEMORY[i*`SLEC_ECC_MEM_W+:`SLEC_ECC_MEM_W] == m) begin
            corrected_hits     = corrected_hits + {2'd0, lane_fixed[i]};
            uncorrectable_hits = uncorrectable_hits + {2'd0, lane_error[i]};
            if (lane_fixed[i] || lane_error[i]) begin
              event_hit     = 1'b1;
              event_capture = lane_capture[i*32+:32];
            end
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n || clear_hit) begin
          corrected_reg     <= {COUNT_W{1'b0}};
          uncorrectable_reg <= {COUNT_W{1'b0}};
          capture_reg       <= 32'd0;
        end else begin
          corrected_reg     <= saturated(corrected_reg, corrected_hits);
          uncorrectable_reg <= saturated(uncorrectable_reg, uncorrectable_hits);
          if (event_hit && !capture_reg[`SLEC_CAP_VALID]) begin
            capture_reg <= event_capture;
          end
        end
      end

      assign ecc_count[m*32+:32]   = {uncorrectable_reg, corrected_reg};
      assign ecc_capture[m*32+:32] = capture_reg;
    end
  endgenerate

  function [COUNT_W-1:0] saturated;
    input [COUNT_W-1:0] count;
    input [2:0] hits;
    reg [COUNT_W:0] sum;
    begin
      sum       = {1'b0, count} + {{(COUNT_W - 2) {1'b0}}, hits};
      saturated = sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Interrupt pulses
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_corrected     <= 1'b0;
      ecc_uncorrectable <= 1'b0;
    end else begin
      ecc_corrected     <= |lane_fixed;
      ecc_uncorrectable <= |lane_error;
    end
  end

endmodule
