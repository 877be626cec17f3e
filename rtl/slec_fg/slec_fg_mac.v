// =============================================================================
// slec_fg_mac.v
// Sixteen MAC lanes and eight accumulators
// =============================================================================

`include "slec_defs.vh"

module slec_fg_mac #(
    parameter META_W       = 13,
    parameter COEF_COUNT_W = 2,
    parameter HIST_COUNT_W = 3,
    parameter RESULT_W     = `SLEC_ACC_W - 14
) (
    input wire clk,
    input wire rst_n,

    // Next job
    input  wire                    job_valid,
    input  wire                    job_fgv,
    input  wire [`SLEC_TAIL_W-1:0] job_tail,
    input  wire [      META_W-1:0] job_meta,
    input  wire                    frame_ok,
    output wire                    job_start,

    // Coefficient words
    input  wire [   COEF_COUNT_W-1:0] coef_count,
    input  wire [`SLEC_FG_WORD_W-1:0] coef_head,
    output wire                       coef_pop,

    // History words, oldest lag first
    input  wire [     HIST_COUNT_W-1:0] hist_count,
    input  wire [`SLEC_HIST_WORD_W-1:0] hist_head,
    input  wire [`SLEC_HIST_WORD_W-1:0] hist_next,
    output wire [                  1:0] hist_pop,

    // Finished accumulators
    output wire                                    result_valid,
    output wire [`SLEC_FRAME_SAMPLES*RESULT_W-1:0] result_acc,
    output wire [                      META_W-1:0] result_meta,
    output wire                                    busy
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam SAMPLE_W = `SLEC_SAMPLE_W;
  localparam OUTPUTS = `SLEC_FRAME_SAMPLES;
  localparam ACC_W = `SLEC_ACC_W;
  localparam PRODUCT_W = 2 * SAMPLE_W;
  localparam PAIR_W = PRODUCT_W + 1;
  localparam WINDOW_W = (OUTPUTS + 2) * SAMPLE_W;
  localparam FEED_W = (OUTPUTS - 2) * SAMPLE_W;
  localparam COEF_W = `SLEC_FG_WORD_W;
  localparam HIST_W = `SLEC_HIST_WORD_W;
  localparam CYCLE_W = `SLEC_TAIL_W + 5;
  localparam PHASE_W = 3;

  // ---------------------------------------------------------------------------
  // Cycle sequencing
  // ---------------------------------------------------------------------------
  // A job of T blocks runs 32 T MAC cycles. Cycle j takes taps 2j and 2j+1,
  // a new coefficient word every 8 cycles and a new history word every 4.
  reg                run_reg;
  reg  [PHASE_W-1:0] phase_reg;
  reg  [CYCLE_W-1:0] remaining_reg;
  reg  [ META_W-1:0] run_meta_reg;

  wire [CYCLE_W-1:0] job_cycles = {job_tail, 5'd0};
  wire               need_coef = (phase_reg == 3'd0);
  wire               need_hist = (phase_reg[1:0] == 2'd0);
  wire               coef_ready = (coef_count != {COEF_COUNT_W{1'b0}});
  wire               hist_ready = (hist_count != {HIST_COUNT_W{1'b0}});
  wire               hist_pair_ready = (hist_count > {{(HIST_COUNT_W - 1) {1'b0}}, 1'b1});

  wire               run_step = run_reg & (~need_coef | coef_ready) & (~need_hist | hist_ready);
  wire               run_last = (remaining_reg == {{(CYCLE_W - 1) {1'b0}}, 1'b1});
  wire               start_ok = job_valid & frame_ok & (~job_fgv | (coef_ready & hist_pair_ready));

  assign job_start = ~run_reg & start_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg       <= 1'b0;
      phase_reg     <= {PHASE_W{1'b0}};
      remaining_reg <= {CYCLE_W{1'b0}};
    end else if (job_start) begin
      run_reg       <= job_fgv;
      phase_reg     <= 3'd1;
      remaining_reg <= job_cycles - 1'b1;
    end else if (run_step) begin
      run_reg       <= ~run_last;
      phase_reg     <= phase_reg + 1'b1;
      remaining_reg <= remaining_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (job_start) begin
      run_meta_reg <= job_meta;
    end
  end

  assign coef_pop = (job_start & job_fgv) | (run_step & need_coef);
  assign hist_pop = {job_start & job_fgv, (job_start & job_fgv) | (run_step & need_hist)};

  // ---------------------------------------------------------------------------
  // Operand registers
  // ---------------------------------------------------------------------------
  // The window holds x(8p-2j-2) to x(8p-2j+7), oldest low, and sample 0 takes
  // no product. A job without FG-valid loads zeros, not words it never fetched.
  reg [         WINDOW_W-1:0] window_reg;
  reg [           FEED_W-1:0] feed_reg;
  reg [       2*SAMPLE_W-1:0] pair_reg;
  reg [COEF_W-2*SAMPLE_W-1:0] rest_reg;

  always @(posedge clk) begin
    if (job_start) begin
      window_reg <= job_fgv ? {hist_head, hist_next[HIST_W-1-:2*SAMPLE_W]} : {WINDOW_W{1'b0}};
      feed_reg   <= hist_next[FEED_W-1:0];
      pair_reg   <= job_fgv ? coef_head[2*SAMPLE_W-1:0] : {2 * SAMPLE_W{1'b0}};
      rest_reg   <= coef_head[COEF_W-1:2*SAMPLE_W];
    end else if (run_step) begin
      if (need_hist) begin
        window_reg <= {window_reg[WINDOW_W-2*SAMPLE_W-1:0], hist_head[HIST_W-1-:2*SAMPLE_W]};
        feed_reg   <= hist_head[FEED_W-1:0];
      end else begin
        window_reg <= {window_reg[WINDOW_W-2*SAMPLE_W-1:0], feed_reg[FEED_W-1-:2*SAMPLE_W]};
        feed_reg   <= {feed_reg[FEED_W-2*SAMPLE_W-1:0], {2 * SAMPLE_W{1'b0}}};
      end
      if (need_coef) begin
        pair_reg <= coef_head[2*SAMPLE_W-1:0];
        rest_reg <= coef_head[COEF_W-1:2*SAMPLE_W];
      end else begin
        pair_reg <= rest_reg[2*SAMPLE_W-1:0];
        rest_reg <= {{2 * SAMPLE_W{1'b0}}, rest_reg[COEF_W-2*SAMPLE_W-1:2*SAMPLE_W]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline tokens
  // ---------------------------------------------------------------------------
  reg              operand_valid_reg;
  reg              operand_first_reg;
  reg              operand_last_reg;
  reg [META_W-1:0] operand_meta_reg;
  reg              product_valid_reg;
  reg              product_first_reg;
  reg              product_last_reg;
  reg [META_W-1:0] product_meta_reg;
  reg              sum_valid_reg;
  reg              sum_first_reg;
  reg              sum_last_reg;
  reg [META_W-1:0] sum_meta_reg;
  reg              result_valid_reg;
  reg [META_W-1:0] result_meta_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      operand_valid_reg <= 1'b0;
      operand_first_reg <= 1'b0;
      operand_last_reg  <= 1'b0;
      product_valid_reg <= 1'b0;
      product_first_reg <= 1'b0;
      product_last_reg  <= 1'b0;
      sum_valid_reg     <= 1'b0;
      sum_first_reg     <= 1'b0;
      sum_last_reg      <= 1'b0;
      result_valid_reg  <= 1'b0;
    end else begin
      operand_valid_reg <= job_start | run_step;
      operand_first_reg <= job_start;
      operand_last_reg  <= (job_start & ~job_fgv) | (run_step & run_last);
      product_valid_reg <= operand_valid_reg;
      product_first_reg <= operand_first_reg;
      product_last_reg  <= operand_last_reg;
      sum_valid_reg     <= product_valid_reg;
      sum_first_reg     <= product_first_reg;
      sum_last_reg      <= product_last_reg;
      result_valid_reg  <= sum_valid_reg & sum_last_reg;
    end
  end

  always @(posedge clk) begin
    operand_meta_reg <= job_start ? job_meta : run_meta_reg;
    product_meta_reg <= operand_meta_reg;
    sum_meta_reg     <= product_meta_reg;
    if (sum_valid_reg & sum_last_reg) begin
      result_meta_reg <= sum_meta_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  wire signed [SAMPLE_W-1:0] coef_even = pair_reg[SAMPLE_W-1:0];
  wire signed [SAMPLE_W-1:0] coef_odd = pair_reg[2*SAMPLE_W-1:SAMPLE_W];

  genvar o;
  generate
    for (o = 0; o < OUTPUTS; o = o + 1) begin : g_lane
      wire signed [SAMPLE_W-1:0] sample_even = window_reg[SAMPLE_W*(o+2)+:SAMPLE_W];
      wire signed [SAMPLE_W-1:0] sample_odd = window_reg[SAMPLE_W*(o+1)+:SAMPLE_W];
      reg signed [PRODUCT_W-1:0] product_even_reg;
      reg signed [PRODUCT_W-1:0] product_odd_reg;
      reg signed [PAIR_W-1:0] pair_sum_reg;
      reg signed [ACC_W-1:0] acc_reg;
      reg [RESULT_W-1:0] result_reg;

      wire signed [ACC_W-1:0] acc_base = sum_first_reg ? {ACC_W{1'b0}} : acc_reg;
      wire signed [ACC_W-1:0] acc_next = acc_base + {{(ACC_W - PAIR_W) {pair_sum_reg[PAIR_W-1]}}, pair_sum_reg};

      // Multiply
      always @(posedge clk) begin
        product_even_reg <= coef_even * sample_even;
        product_odd_reg  <= coef_odd * sample_odd;
      end

      // Pair sum
      always @(posedge clk) begin
        pair_sum_reg <= {product_even_reg[PRODUCT_W-1], product_even_reg} +
                        {product_odd_reg[PRODUCT_W-1], product_odd_reg};
      end

      // Accumulate, then hand over to the result bank. The result keeps the
      // bits above 2^14, which is all the rounding needs.
      always @(posedge clk) begin
        if (sum_valid_reg) begin
          acc_reg <= acc_next;
        end
        if (sum_valid_reg & sum_last_reg) begin
          result_reg <= acc_next[ACC_W-1:ACC_W-RESULT_W];
        end
      end

      assign result_acc[RESULT_W*o+:RESULT_W] = result_reg;
    end
  endgenerate

  assign result_valid = result_valid_reg;
  assign result_meta = result_meta_reg;
  assign busy = run_reg | operand_valid_reg | product_valid_reg | sum_valid_reg | result_valid_reg;

endmodule
