// =============================================================================
// slec_ingress_hpf.v
// DC-blocking high-pass filter over one frame
// =============================================================================

`include "slec_defs.vh"

module slec_ingress_hpf (
    input wire clk,
    input wire rst_n,

    input wire                      start,
    input wire                      hpf_en,
    input wire [ `SLEC_FRAME_W-1:0] samples,
    input wire [`SLEC_SAMPLE_W-1:0] state_u,
    input wire [              25:0] state_s,

    output wire                      done,
    output wire [ `SLEC_FRAME_W-1:0] filtered,
    output wire [ `SLEC_LEVEL_W-1:0] level,
    output wire [`SLEC_SAMPLE_W-1:0] next_u,
    output wire [              25:0] next_s
);

  localparam SAMPLE_W = `SLEC_SAMPLE_W;
  localparam FRAME_W = `SLEC_FRAME_W;
  localparam NUM_SAMPLES = `SLEC_FRAME_SAMPLES;
  localparam LEVEL_W = `SLEC_LEVEL_W;
  localparam ACCUMULATOR_W = 26;
  localparam DIFFERENCE_W = SAMPLE_W + 1;
  localparam ROUND_W = ACCUMULATOR_W + 1;
  localparam SATURATION_MAX = 16'sh7FFF;
  localparam SATURATION_MIN = 16'sh8000;

  integer                    k;

  // -------------------------------------------------------------------------
  // Differences
  // -------------------------------------------------------------------------
  reg     [DIFFERENCE_W-1:0] diff_reg   [0:NUM_SAMPLES-1];
  reg     [     FRAME_W-1:0] input_reg;
  reg                        hpf_en_reg;
  reg     [    SAMPLE_W-1:0] last_reg;

  wire    [    SAMPLE_W-1:0] sample_at  [0:NUM_SAMPLES-1];
  wire    [    SAMPLE_W-1:0] previous_at[0:NUM_SAMPLES-1];

  genvar g;
  generate
    for (g = 0; g < NUM_SAMPLES; g = g + 1) begin : g_diff
      assign sample_at[g] = samples[g*SAMPLE_W+:SAMPLE_W];
      if (g == 0) begin : g_first
        assign previous_at[g] = state_u;
      end else begin : g_rest
        assign previous_at[g] = samples[(g-1)*SAMPLE_W+:SAMPLE_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (start) begin
      for (k = 0; k < NUM_SAMPLES; k = k + 1) begin
        diff_reg[k] <= {sample_at[k][SAMPLE_W-1], sample_at[k]} -
                               {previous_at[k][SAMPLE_W-1], previous_at[k]};
      end
      input_reg  <= samples;
      hpf_en_reg <= hpf_en;
      last_reg   <= samples[FRAME_W-1-:SAMPLE_W];
    end
  end

  // -------------------------------------------------------------------------
  // Recursion, one sample per cycle
  // -------------------------------------------------------------------------
  reg run_reg;
  reg [2:0] step_reg;
  reg [ACCUMULATOR_W-1:0] accumulator_reg;

  wire [DIFFERENCE_W-1:0] diff_now = diff_reg[step_reg];
  wire [ACCUMULATOR_W-1:0] diff_term = {diff_now[DIFFERENCE_W-1], diff_now, 8'd0};
  wire [ACCUMULATOR_W-1:0] acc_decay = {
    {8{accumulator_reg[ACCUMULATOR_W-1]}}, accumulator_reg[ACCUMULATOR_W-1:8]
  };
  wire [ACCUMULATOR_W-1:0] acc_next = diff_term + accumulator_reg - acc_decay;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg  <= 1'b0;
      step_reg <= 3'd0;
    end else if (start) begin
      run_reg  <= 1'b1;
      step_reg <= 3'd0;
    end else if (run_reg) begin
      run_reg  <= (step_reg != 3'd7);
      step_reg <= step_reg + 3'd1;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      accumulator_reg <= state_s;
    end else if (run_reg) begin
      accumulator_reg <= acc_next;
    end
  end

  // -------------------------------------------------------------------------
  // Rounding and output selection
  // -------------------------------------------------------------------------
  reg out_run_reg;
  reg [2:0] out_step_reg;
  reg [FRAME_W-1:0] out_reg;

  // Adding 128 before the shift is the same as adding bit 7 after it
  wire [ROUND_W-9:0]           shifted = {accumulator_reg[ACCUMULATOR_W-1], accumulator_reg[ACCUMULATOR_W-1:8]} +
                                           {{(ROUND_W - 9) {1'b0}}, accumulator_reg[7]};
  wire over = !shifted[ROUND_W-9] && (|shifted[ROUND_W-10:SAMPLE_W-1]);
  wire under = shifted[ROUND_W-9] && !(&shifted[ROUND_W-10:SAMPLE_W-1]);
  wire [SAMPLE_W-1:0] saturated = over ? SATURATION_MAX : (under ? SATURATION_MIN : shifted[SAMPLE_W-1:0]);
  wire [SAMPLE_W-1:0] unfiltered = input_reg[out_step_reg*SAMPLE_W+:SAMPLE_W];
  wire [SAMPLE_W-1:0] chosen = hpf_en_reg ? saturated : unfiltered;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_run_reg  <= 1'b0;
      out_step_reg <= 3'd0;
    end else begin
      out_run_reg  <= run_reg;
      out_step_reg <= step_reg;
    end
  end

  always @(posedge clk) begin
    if (out_run_reg) begin
      out_reg <= {chosen, out_reg[FRAME_W-1:SAMPLE_W]};
    end
  end

  // -------------------------------------------------------------------------
  // Frame level
  // -------------------------------------------------------------------------
  reg                 sum_run_reg;
  reg                 sum_first_reg;
  reg                 done_reg;
  reg  [ LEVEL_W-1:0] level_reg;

  wire [SAMPLE_W-1:0] newest = out_reg[FRAME_W-1-:SAMPLE_W];
  wire                negative = newest[SAMPLE_W-1];
  wire [ LEVEL_W-1:0] magnitude_term = {3'd0, negative ? ~newest : newest};
  wire [ LEVEL_W-1:0] level_base = sum_first_reg ? {LEVEL_W{1'b0}} : level_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_run_reg   <= 1'b0;
      sum_first_reg <= 1'b0;
      done_reg      <= 1'b0;
    end else begin
      sum_run_reg   <= out_run_reg;
      sum_first_reg <= out_run_reg && (out_step_reg == 3'd0);
      done_reg      <= sum_run_reg && !out_run_reg;
    end
  end

  // Absolute value folded into the add as invert plus carry in
  always @(posedge clk) begin
    if (sum_run_reg) begin
      level_reg <= level_base + magnitude_term + {{(LEVEL_W - 1) {1'b0}}, negative};
    end
  end

  assign done     = done_reg;
  assign filtered = out_reg;
  assign level    = level_reg;
  assign next_u   = last_reg;
  assign next_s   = accumulator_reg;

endmodule
