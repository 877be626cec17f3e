// =============================================================================
// slec_xfer_db.v
// ERL and ERLE of an interval in Q8.8 dB
// =============================================================================

module slec_xfer_db #(
    parameter SUM_W = 28
) (
    input  wire             clk,
    input  wire             advance,
    input  wire [SUM_W-1:0] level_x,
    input  wire [SUM_W-1:0] level_z,
    input  wire [SUM_W-1:0] level_ef,
    output wire [     15:0] erl,
    output wire [     15:0] erle
);

  localparam LOG_W = 13;
  localparam DIFFERENCE_W = LOG_W + 1;
  localparam SCALED_W = DIFFERENCE_W + 12;
  localparam KEPT_W = SCALED_W - 8;

  // 20 log10(2) in units of 2^-8
  localparam signed [11:0] DB_PER_OCTAVE = 12'sd1541;
  localparam signed [SCALED_W-1:0] ROUND_HALF = 128;

  // ---------------------------------------------------------------------------
  // Logarithms, three stages
  // ---------------------------------------------------------------------------
  wire [LOG_W-1:0] log_x;
  wire [LOG_W-1:0] log_z;
  wire [LOG_W-1:0] log_ef;

  slec_xfer_log #(
      .VALUE_W(SUM_W),
      .LOG_W  (LOG_W)
  ) u_log_x (
      .clk      (clk),
      .advance  (advance),
      .value    (level_x),
      .log_value(log_x)
  );

  slec_xfer_log #(
      .VALUE_W(SUM_W),
      .LOG_W  (LOG_W)
  ) u_log_z (
      .clk      (clk),
      .advance  (advance),
      .value    (level_z),
      .log_value(log_z)
  );

  slec_xfer_log #(
      .VALUE_W(SUM_W),
      .LOG_W  (LOG_W)
  ) u_log_ef (
      .clk      (clk),
      .advance  (advance),
      .value    (level_ef),
      .log_value(log_ef)
  );

  // ---------------------------------------------------------------------------
  // Differences
  // ---------------------------------------------------------------------------
  reg signed [DIFFERENCE_W-1:0] difference_erl_reg;
  reg signed [DIFFERENCE_W-1:0] difference_erle_reg;

  always @(posedge clk) begin
    if (advance) begin
      difference_erl_reg  <= $signed({1'b0, log_x}) - $signed({1'b0, log_z});
      difference_erle_reg <= $signed({1'b0, log_z}) - $signed({1'b0, log_ef});
    end
  end

  // ---------------------------------------------------------------------------
  // Scale to dB and round
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // The bits below 2^8 are dropped by the shift
  wire signed [SCALED_W-1:0] scaled_erl = difference_erl_reg * DB_PER_OCTAVE + ROUND_HALF;
  wire signed [SCALED_W-1:0] scaled_erle = difference_erle_reg * DB_PER_OCTAVE + ROUND_HALF;
  // verilator lint_on UNUSEDSIGNAL

  reg [KEPT_W-1:0] kept_erl_reg;
  reg [KEPT_W-1:0] kept_erle_reg;

  always @(posedge clk) begin
    if (advance) begin
      kept_erl_reg  <= scaled_erl[SCALED_W-1:8];
      kept_erle_reg <= scaled_erle[SCALED_W-1:8];
    end
  end

  // ---------------------------------------------------------------------------
  // Saturation
  // ---------------------------------------------------------------------------
  wire erl_sign = kept_erl_reg[KEPT_W-1];
  wire erle_sign = kept_erle_reg[KEPT_W-1];
  wire erl_fits = (kept_erl_reg[KEPT_W-1:15] == {(KEPT_W - 15) {erl_sign}});
  wire erle_fits = (kept_erle_reg[KEPT_W-1:15] == {(KEPT_W - 15) {erle_sign}});

  assign erl  = erl_fits ? kept_erl_reg[15:0] : {erl_sign, {15{!erl_sign}}};
  assign erle = erle_fits ? kept_erle_reg[15:0] : {erle_sign, {15{!erle_sign}}};

endmodule
