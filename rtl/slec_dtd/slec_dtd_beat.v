// =============================================================================
// slec_dtd_beat.v
// Near-end and path-change decisions for one frame beat
// =============================================================================

`include "slec_defs.vh"

module slec_dtd_beat #(
    parameter NUM_CHANNELS = 512,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter STATE_W      = 267,
    parameter CFG_W        = 24
) (
    input wire clk,
    input wire rst_n,

    input wire                     beat_valid,
    input wire [         CH_W-1:0] beat_channel,
    input wire [`SLEC_LEVEL_W-1:0] beat_x_level,
    input wire [`SLEC_LEVEL_W-1:0] beat_z_level,
    input wire                     beat_tone_disabled,
    input wire                     beat_mark,
    input wire                     beat_bg_seen,
    input wire                     beat_pending,

    input wire [      STATE_W-1:0] state_rdata,
    input wire [        CFG_W-1:0] cfg_rdata,
    input wire [`SLEC_LEVEL_W-1:0] ef_rdata,
    input wire [`SLEC_LEVEL_W-1:0] eb_rdata,

    output reg                     dtd_fst_valid,
    output reg [         CH_W-1:0] dtd_fst_channel,
    output reg [`SLEC_LEVEL_W-1:0] dtd_fst_x_level,
    output reg [`SLEC_LEVEL_W-1:0] dtd_fst_z_level,
    output reg                     dtd_fst_tone_disabled,
    output reg [`SLEC_LEVEL_W-1:0] dtd_fst_far_level,
    output reg                     dtd_fst_near_end,
    output reg                     dtd_fst_path_change,

    input  wire               cls_room,
    output wire               cls_push,
    output wire               wr_valid,
    output wire [   CH_W-1:0] wr_channel,
    output wire [STATE_W-1:0] wr_data,
    output wire [STATE_W-1:0] reset_word
);

  // ===========================================================================
  // Widths and word layout
  // ===========================================================================
  localparam LEVEL_W = `SLEC_LEVEL_W;
  localparam LOG_W = 13;
  localparam ERL_W = 12;
  localparam BLOCK_W = 5;
  localparam BLOCKS = 4;
  localparam HOLD_W = 8;
  localparam ERLE_W = 14;
  localparam PATH_COUNT_W = 2;
  localparam PATH_HOLD_W = 7;
  localparam REPORT_COUNT_W = 8;
  localparam MARGIN_W = 12;
  localparam SUM_W = 16;

  // Reporting fields
  localparam ST_REPORT_COUNT_LSB = 0;
  localparam ST_REPORT_UPDATE = ST_REPORT_COUNT_LSB + REPORT_COUNT_W;
  localparam ST_REPORT_BITS_LSB = ST_REPORT_UPDATE + 1;
  localparam ST_DELIVERED_LSB = ST_REPORT_BITS_LSB + 2;
  localparam REPORT_W = ST_DELIVERED_LSB + 2;

  // Detector fields
  localparam ST_FAR_COUNT_LSB = REPORT_W;
  localparam ST_FAR_CURRENT_LSB = ST_FAR_COUNT_LSB + BLOCK_W;
  localparam ST_FAR_BLOCK_LSB = ST_FAR_CURRENT_LSB + LEVEL_W;
  localparam ST_ERL_COUNT_LSB = ST_FAR_BLOCK_LSB + BLOCKS * LEVEL_W;
  localparam ST_ERL_CURRENT_LSB = ST_ERL_COUNT_LSB + BLOCK_W;
  localparam ST_ERL_BLOCK_LSB = ST_ERL_CURRENT_LSB + ERL_W;
  localparam ST_HOLD_COUNT_LSB = ST_ERL_BLOCK_LSB + BLOCKS * ERL_W;
  localparam ST_NEAR_PREVIOUS = ST_HOLD_COUNT_LSB + HOLD_W;
  localparam ST_PROCESSED = ST_NEAR_PREVIOUS + 1;
  localparam ST_SEND_PREVIOUS_LSB = ST_PROCESSED + 1;
  localparam ST_BEST_ERLE_LSB = ST_SEND_PREVIOUS_LSB + LOG_W;
  localparam ST_PATH_COUNT_LSB = ST_BEST_ERLE_LSB + ERLE_W;
  localparam ST_PATH_HOLD_LSB = ST_PATH_COUNT_LSB + PATH_COUNT_W;
  localparam ST_CANDIDATE_PREVIOUS = ST_PATH_HOLD_LSB + PATH_HOLD_W;
  localparam ST_RECEIVE_PREVIOUS = ST_CANDIDATE_PREVIOUS + 1;
  localparam ST_LOSS_PREVIOUS_LSB = ST_RECEIVE_PREVIOUS + 1;
  localparam ST_FOREGROUND_ERLE_LSB = ST_LOSS_PREVIOUS_LSB + ERL_W;
  localparam ST_BACKGROUND_ERLE_LSB = ST_FOREGROUND_ERLE_LSB + ERLE_W;
  localparam ST_CLASS_PENDING = ST_BACKGROUND_ERLE_LSB + ERLE_W;
  localparam DETECT_W = ST_CLASS_PENDING + 1 - REPORT_W;

  // Configuration word
  localparam CF_NEAR_MARGIN_LSB = 0;
  localparam CF_NEAR_HOLD_LSB = 8;
  localparam CF_PATH_MARGIN_LSB = 16;

  // Constants
  localparam [ERL_W-1:0] ERL_FLOOR = 12'd256;
  localparam [ERL_W-1:0] ERL_MAX = 12'd2560;
  localparam [BLOCK_W-1:0] BLOCK_LAST = 5'd31;
  localparam [LEVEL_W-1:0] ACTIVE_LEVEL = 19'd512;
  localparam [SUM_W-1:0] ECHO_ERLE = 16'd512;
  localparam [11:0] QUARTER_DB = 12'd2721;
  localparam [PATH_HOLD_W-1:0] PATH_FRAMES = 7'd64;
  localparam [PATH_COUNT_W-1:0] PATH_COUNT_LAST = 2'd3;

  // Error sums are raised to a floor of four LSB a sample, because the ratio
  // of two sums of a few LSB swings by tens of dB between frames on a
  // converged channel and reads as a path change.
  localparam ERROR_FLOOR = 32;

  // Reset image of the detector fields
  localparam [DETECT_W-1:0] DETECT_RESET =
      ({{(DETECT_W - ERL_W) {1'b0}}, ERL_MAX} << (ST_ERL_CURRENT_LSB - REPORT_W)) |
      ({{(DETECT_W - BLOCKS * ERL_W) {1'b0}}, {BLOCKS{ERL_FLOOR}}} << (ST_ERL_BLOCK_LSB - REPORT_W));

  assign reset_word = {DETECT_RESET, {REPORT_W{1'b0}}};

  // ===========================================================================
  // Cycle 1: reset of a marked channel, first levels of the block trees
  // ===========================================================================
  reg               s1_valid_reg;
  reg [   CH_W-1:0] s1_channel_reg;
  reg [LEVEL_W-1:0] s1_x_reg;
  reg [LEVEL_W-1:0] s1_z_reg;
  reg               s1_tone_disabled_reg;
  reg               s1_mark_reg;
  reg               s1_bg_seen_reg;
  reg               s1_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= beat_valid;
    end
    s1_channel_reg       <= beat_channel;
    s1_x_reg             <= beat_x_level;
    s1_z_reg             <= beat_z_level;
    s1_tone_disabled_reg <= beat_tone_disabled;
    s1_mark_reg          <= beat_mark;
    s1_bg_seen_reg       <= beat_bg_seen;
    s1_pending_reg       <= beat_pending;
  end

  wire [STATE_W-1:0] s1_word = s1_mark_reg ? {DETECT_RESET, state_rdata[REPORT_W-1:0]} : state_rdata;
  wire [LEVEL_W-1:0] s1_far_current = s1_word[ST_FAR_CURRENT_LSB+:LEVEL_W];
  wire [LEVEL_W-1:0] s1_far_block0 = s1_word[ST_FAR_BLOCK_LSB+:LEVEL_W];
  wire [LEVEL_W-1:0] s1_far_block1 = s1_word[ST_FAR_BLOCK_LSB+LEVEL_W+:LEVEL_W];
  wire [LEVEL_W-1:0] s1_far_block2 = s1_word[ST_FAR_BLOCK_LSB+2*LEVEL_W+:LEVEL_W];
  wire [LEVEL_W-1:0] s1_far_block3 = s1_word[ST_FAR_BLOCK_LSB+3*LEVEL_W+:LEVEL_W];
  wire [ERL_W-1:0] s1_erl_current = s1_word[ST_ERL_CURRENT_LSB+:ERL_W];
  wire [ERL_W-1:0] s1_erl_block0 = s1_word[ST_ERL_BLOCK_LSB+:ERL_W];
  wire [ERL_W-1:0] s1_erl_block1 = s1_word[ST_ERL_BLOCK_LSB+ERL_W+:ERL_W];
  wire [ERL_W-1:0] s1_erl_block2 = s1_word[ST_ERL_BLOCK_LSB+2*ERL_W+:ERL_W];
  wire [ERL_W-1:0] s1_erl_block3 = s1_word[ST_ERL_BLOCK_LSB+3*ERL_W+:ERL_W];

  // Far-end maximum and ERL minimum in pairs
  wire [LEVEL_W-1:0] s1_far_block = (s1_x_reg > s1_far_current) ? s1_x_reg : s1_far_current;
  wire [LEVEL_W-1:0] s1_far_new = (s1_far_block0 > s1_far_block1) ? s1_far_block0 : s1_far_block1;
  wire [LEVEL_W-1:0] s1_far_old = (s1_far_block2 > s1_far_block3) ? s1_far_block2 : s1_far_block3;
  wire [ERL_W-1:0] s1_erl_new = (s1_erl_current < s1_erl_block0) ? s1_erl_current : s1_erl_block0;
  wire [ERL_W-1:0] s1_erl_mid = (s1_erl_block1 < s1_erl_block2) ? s1_erl_block1 : s1_erl_block2;

  // verilator lint_off UNUSEDSIGNAL
  // Rounding drops the low byte
  wire [19:0] s1_near_product = cfg_rdata[CF_NEAR_MARGIN_LSB+:8] * QUARTER_DB + 20'd128;
  wire [19:0] s1_path_product = cfg_rdata[CF_PATH_MARGIN_LSB+:8] * QUARTER_DB + 20'd128;
  // verilator lint_on UNUSEDSIGNAL

  // Send-in and error logs are ready in cycle 4
  wire [LOG_W-1:0] log_z;
  wire [LOG_W-1:0] log_ef;
  wire [LOG_W-1:0] log_eb;

  slec_dtd_log u_log_z (
      .clk      (clk),
      .value    (s1_z_reg),
      .log_value(log_z)
  );

  slec_dtd_log #(
      .FLOOR(ERROR_FLOOR)
  ) u_log_ef (
      .clk      (clk),
      .value    (ef_rdata),
      .log_value(log_ef)
  );

  slec_dtd_log #(
      .FLOOR(ERROR_FLOOR)
  ) u_log_eb (
      .clk      (clk),
      .value    (eb_rdata),
      .log_value(log_eb)
  );

  // ===========================================================================
  // Cycle 2: far-end reference and fixed thresholds
  // ===========================================================================
  reg                s2_valid_reg;
  reg [    CH_W-1:0] s2_channel_reg;
  reg [ LEVEL_W-1:0] s2_x_reg;
  reg [ LEVEL_W-1:0] s2_z_reg;
  reg                s2_tone_disabled_reg;
  reg                s2_bg_seen_reg;
  reg                s2_pending_reg;
  reg [ STATE_W-1:0] s2_word_reg;
  reg [ LEVEL_W-1:0] s2_far_block_reg;
  reg [ LEVEL_W-1:0] s2_far_new_reg;
  reg [ LEVEL_W-1:0] s2_far_old_reg;
  reg [   ERL_W-1:0] s2_erl_new_reg;
  reg [   ERL_W-1:0] s2_erl_mid_reg;
  reg [   ERL_W-1:0] s2_erl_old_reg;
  reg                s2_holding_reg;
  reg [  HOLD_W-1:0] s2_near_hold_reg;
  reg [MARGIN_W-1:0] s2_near_margin_reg;
  reg [MARGIN_W-1:0] s2_path_margin_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
    s2_channel_reg       <= s1_channel_reg;
    s2_x_reg             <= s1_x_reg;
    s2_z_reg             <= s1_z_reg;
    s2_tone_disabled_reg <= s1_tone_disabled_reg;
    s2_bg_seen_reg       <= s1_bg_seen_reg;
    s2_pending_reg       <= s1_pending_reg;
    s2_word_reg          <= s1_word;
    s2_far_block_reg     <= s1_far_block;
    s2_far_new_reg       <= s1_far_new;
    s2_far_old_reg       <= s1_far_old;
    s2_erl_new_reg       <= s1_erl_new;
    s2_erl_mid_reg       <= s1_erl_mid;
    s2_erl_old_reg       <= s1_erl_block3;
    s2_holding_reg       <= (s1_word[ST_HOLD_COUNT_LSB+:HOLD_W] != {HOLD_W{1'b0}});
    s2_near_hold_reg     <= cfg_rdata[CF_NEAR_HOLD_LSB+:HOLD_W];
    s2_near_margin_reg   <= s1_near_product[19:8];
    s2_path_margin_reg   <= s1_path_product[19:8];
  end

  wire [LEVEL_W-1:0] s2_far_recent = (s2_far_block_reg > s2_far_new_reg) ? s2_far_block_reg : s2_far_new_reg;
  wire [LEVEL_W-1:0] s2_far = (s2_far_recent > s2_far_old_reg) ? s2_far_recent : s2_far_old_reg;
  wire [ERL_W-1:0] s2_erl_recent = (s2_erl_new_reg < s2_erl_mid_reg) ? s2_erl_new_reg : s2_erl_mid_reg;
  wire [ERL_W-1:0] s2_erl = (s2_erl_recent < s2_erl_old_reg) ? s2_erl_recent : s2_erl_old_reg;

  // A held declaration needs only half the margin
  wire [MARGIN_W-1:0] s2_near_threshold = s2_holding_reg ?
      {1'b0, s2_near_margin_reg[MARGIN_W-1:1]} : s2_near_margin_reg;

  // Path-change references, sign-extended
  wire [ERLE_W-1:0] s2_best_erle_field = s2_word_reg[ST_BEST_ERLE_LSB+:ERLE_W];
  wire [ERLE_W-1:0] s2_fg_smooth_field = s2_word_reg[ST_FOREGROUND_ERLE_LSB+:ERLE_W];
  wire [ERLE_W-1:0] s2_bg_smooth_field = s2_word_reg[ST_BACKGROUND_ERLE_LSB+:ERLE_W];
  wire [SUM_W-1:0] s2_best_erle = {
    {(SUM_W - ERLE_W) {s2_best_erle_field[ERLE_W-1]}}, s2_best_erle_field
  };
  wire [SUM_W-1:0] s2_fg_smooth = {
    {(SUM_W - ERLE_W) {s2_fg_smooth_field[ERLE_W-1]}}, s2_fg_smooth_field
  };
  wire [SUM_W-1:0] s2_bg_smooth = {
    {(SUM_W - ERLE_W) {s2_bg_smooth_field[ERLE_W-1]}}, s2_bg_smooth_field
  };
  wire [SUM_W-1:0] s2_double_margin = {{(SUM_W - MARGIN_W - 1) {1'b0}}, s2_path_margin_reg, 1'b0};

  // ===========================================================================
  // Cycle 3: far-end log starts, logs of send-in and errors finish
  // ===========================================================================
  reg s3_valid_reg;
  reg [CH_W-1:0] s3_channel_reg;
  reg [LEVEL_W-1:0] s3_x_reg;
  reg [LEVEL_W-1:0] s3_z_reg;
  reg s3_tone_disabled_reg;
  reg s3_bg_seen_reg;
  reg s3_pending_reg;
  reg [STATE_W-1:0] s3_word_reg;
  reg [HOLD_W-1:0] s3_near_hold_reg;
  reg [SUM_W-1:0] s3_double_margin_reg;
  reg [MARGIN_W-1:0] s3_near_threshold_reg;
  reg [LEVEL_W-1:0] s3_far_new_reg;
  reg [LEVEL_W-1:0] s3_far_block_reg;
  reg s3_far_active_reg;
  reg s3_z_loud_reg;
  reg [ERL_W-1:0] s3_erl_reg;
  reg [SUM_W-1:0] s3_fg_smooth_reg;
  reg [SUM_W-1:0] s3_bg_smooth_reg;
  reg [SUM_W-1:0] s3_erle_floor_reg;
  reg [SUM_W-1:0] s3_erle_decay_reg;
  reg [SUM_W-1:0] s3_smooth_gap_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
    s3_channel_reg        <= s2_channel_reg;
    s3_x_reg              <= s2_x_reg;
    s3_z_reg              <= s2_z_reg;
    s3_tone_disabled_reg  <= s2_tone_disabled_reg;
    s3_bg_seen_reg        <= s2_bg_seen_reg;
    s3_pending_reg        <= s2_pending_reg;
    s3_word_reg           <= s2_word_reg;
    s3_near_hold_reg      <= s2_near_hold_reg;
    s3_double_margin_reg  <= s2_double_margin;
    s3_near_threshold_reg <= s2_near_threshold;
    s3_far_new_reg        <= s2_far;
    s3_far_block_reg      <= s2_far_block_reg;
    s3_far_active_reg     <= (s2_far >= ACTIVE_LEVEL);
    s3_z_loud_reg         <= (s2_z_reg >= ACTIVE_LEVEL);
    s3_erl_reg            <= s2_erl;
    s3_fg_smooth_reg      <= s2_fg_smooth;
    s3_bg_smooth_reg      <= s2_bg_smooth;
    s3_erle_floor_reg     <= s2_best_erle - s2_double_margin;
    s3_erle_decay_reg     <= s2_best_erle - 16'd1;
    s3_smooth_gap_reg     <= s2_bg_smooth - s2_fg_smooth;
  end

  // Far-end log is ready in cycle 6
  wire [LOG_W-1:0] log_far;

  slec_dtd_log u_log_far (
      .clk      (clk),
      .value    (s3_far_new_reg),
      .log_value(log_far)
  );

  // ===========================================================================
  // Cycle 4: thresholds in terms of the smoothed foreground ERLE
  // ===========================================================================
  reg               s4_valid_reg;
  reg [   CH_W-1:0] s4_channel_reg;
  reg [LEVEL_W-1:0] s4_x_reg;
  reg [LEVEL_W-1:0] s4_z_reg;
  reg               s4_tone_disabled_reg;
  reg               s4_bg_seen_reg;
  reg               s4_pending_reg;
  reg [STATE_W-1:0] s4_word_reg;
  reg [ HOLD_W-1:0] s4_near_hold_reg;
  reg [LEVEL_W-1:0] s4_far_new_reg;
  reg [LEVEL_W-1:0] s4_far_block_reg;
  reg               s4_far_active_reg;
  reg               s4_z_loud_reg;
  reg [  SUM_W-1:0] s4_erl_near_reg;
  reg [  SUM_W-1:0] s4_fg_smooth_reg;
  reg [  SUM_W-1:0] s4_bg_smooth_reg;
  reg [ ERLE_W-1:0] s4_erle_decay_reg;
  reg [  SUM_W-1:0] s4_floor_gap_reg;
  reg [  SUM_W-1:0] s4_decay_gap_reg;
  reg [  SUM_W-1:0] s4_better_gap_reg;
  reg [  SUM_W-1:0] s4_double_margin_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
    s4_channel_reg <= s3_channel_reg;
    s4_x_reg <= s3_x_reg;
    s4_z_reg <= s3_z_reg;
    s4_tone_disabled_reg <= s3_tone_disabled_reg;
    s4_bg_seen_reg <= s3_bg_seen_reg;
    s4_pending_reg <= s3_pending_reg;
    s4_word_reg <= s3_word_reg;
    s4_near_hold_reg <= s3_near_hold_reg;
    s4_far_new_reg <= s3_far_new_reg;
    s4_far_block_reg <= s3_far_block_reg;
    s4_far_active_reg <= s3_far_active_reg;
    s4_z_loud_reg <= s3_z_loud_reg;
    s4_erl_near_reg      <= {{(SUM_W - ERL_W) {1'b0}}, s3_erl_reg} -
        {{(SUM_W - MARGIN_W) {1'b0}}, s3_near_threshold_reg};
    s4_fg_smooth_reg <= s3_fg_smooth_reg;
    s4_bg_smooth_reg <= s3_bg_smooth_reg;
    s4_erle_decay_reg <= s3_erle_decay_reg[ERLE_W-1:0];
    s4_floor_gap_reg <= s3_fg_smooth_reg - s3_erle_floor_reg;
    s4_decay_gap_reg <= s3_fg_smooth_reg - s3_erle_decay_reg;
    s4_better_gap_reg <= s3_smooth_gap_reg - s3_double_margin_reg;
    s4_double_margin_reg <= s3_double_margin_reg;
  end

  wire [  LOG_W-1:0] s4_send_previous = s4_word_reg[ST_SEND_PREVIOUS_LSB+:LOG_W];

  // ===========================================================================
  // Cycle 5: ERLE of the previous frame against each model
  // ===========================================================================
  reg                s5_valid_reg;
  reg  [   CH_W-1:0] s5_channel_reg;
  reg  [LEVEL_W-1:0] s5_x_reg;
  reg  [LEVEL_W-1:0] s5_z_reg;
  reg                s5_tone_disabled_reg;
  reg                s5_bg_seen_reg;
  reg                s5_pending_reg;
  reg  [STATE_W-1:0] s5_word_reg;
  reg  [ HOLD_W-1:0] s5_near_hold_reg;
  reg  [LEVEL_W-1:0] s5_far_new_reg;
  reg  [LEVEL_W-1:0] s5_far_block_reg;
  reg                s5_far_active_reg;
  reg                s5_z_loud_reg;
  reg  [  LOG_W-1:0] s5_log_z_reg;
  reg  [  SUM_W-1:0] s5_near_limit_reg;
  reg  [  SUM_W-1:0] s5_fg_erle_reg;
  reg  [  SUM_W-1:0] s5_bg_erle_reg;
  reg  [  SUM_W-1:0] s5_fg_smooth_reg;
  reg  [  SUM_W-1:0] s5_bg_smooth_reg;
  reg  [ ERLE_W-1:0] s5_erle_decay_reg;
  reg  [  SUM_W-1:0] s5_floor_gap_reg;
  reg  [  SUM_W-1:0] s5_decay_gap_reg;
  reg  [  SUM_W-1:0] s5_better_gap_reg;
  reg  [  SUM_W-1:0] s5_double_margin_reg;
  reg  [  SUM_W-1:0] s5_error_gap_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
    end
    s5_channel_reg <= s4_channel_reg;
    s5_x_reg <= s4_x_reg;
    s5_z_reg <= s4_z_reg;
    s5_tone_disabled_reg <= s4_tone_disabled_reg;
    s5_bg_seen_reg <= s4_bg_seen_reg;
    s5_pending_reg <= s4_pending_reg;
    s5_word_reg <= s4_word_reg;
    s5_near_hold_reg <= s4_near_hold_reg;
    s5_far_new_reg <= s4_far_new_reg;
    s5_far_block_reg <= s4_far_block_reg;
    s5_far_active_reg <= s4_far_active_reg;
    s5_z_loud_reg <= s4_z_loud_reg;
    s5_log_z_reg <= log_z;
    s5_near_limit_reg <= s4_erl_near_reg + {{(SUM_W - LOG_W) {1'b0}}, log_z};
    s5_fg_erle_reg       <= {{(SUM_W - LOG_W) {1'b0}}, s4_send_previous} -
        {{(SUM_W - LOG_W) {1'b0}}, log_ef};
    s5_bg_erle_reg       <= {{(SUM_W - LOG_W) {1'b0}}, s4_send_previous} -
        {{(SUM_W - LOG_W) {1'b0}}, log_eb};
    s5_fg_smooth_reg <= s4_fg_smooth_reg;
    s5_bg_smooth_reg <= s4_bg_smooth_reg;
    s5_erle_decay_reg <= s4_erle_decay_reg;
    s5_floor_gap_reg <= s4_floor_gap_reg;
    s5_decay_gap_reg <= s4_decay_gap_reg;
    s5_better_gap_reg <= s4_better_gap_reg;
    s5_double_margin_reg <= s4_double_margin_reg;
    s5_error_gap_reg <= {{(SUM_W - LOG_W) {1'b0}}, log_ef} - {{(SUM_W - LOG_W) {1'b0}}, log_eb};
  end

  // ===========================================================================
  // Cycle 6: steps of the smoothed ERLE values
  // ===========================================================================
  reg                s6_valid_reg;
  reg  [   CH_W-1:0] s6_channel_reg;
  reg  [LEVEL_W-1:0] s6_x_reg;
  reg  [LEVEL_W-1:0] s6_z_reg;
  reg                s6_tone_disabled_reg;
  reg                s6_bg_seen_reg;
  reg                s6_pending_reg;
  reg  [STATE_W-1:0] s6_word_reg;
  reg  [ HOLD_W-1:0] s6_near_hold_reg;
  reg  [LEVEL_W-1:0] s6_far_new_reg;
  reg  [LEVEL_W-1:0] s6_far_block_reg;
  reg                s6_far_active_reg;
  reg                s6_z_loud_reg;
  reg  [  LOG_W-1:0] s6_log_z_reg;
  reg  [  SUM_W-1:0] s6_near_limit_reg;
  reg                s6_fg_explained_reg;
  reg                s6_bg_explained_reg;
  reg                s6_bg_far_ahead_reg;
  reg  [  SUM_W-1:0] s6_fg_step_reg;
  reg  [  SUM_W-1:0] s6_bg_step_reg;
  reg  [ ERLE_W-1:0] s6_fg_smooth_reg;
  reg  [ ERLE_W-1:0] s6_bg_smooth_reg;
  reg  [ ERLE_W-1:0] s6_erle_decay_reg;
  reg  [  SUM_W-1:0] s6_floor_gap_reg;
  reg  [  SUM_W-1:0] s6_decay_gap_reg;
  reg  [  SUM_W-1:0] s6_better_gap_reg;

  wire [  SUM_W-1:0] s5_fg_delta = s5_fg_erle_reg - s5_fg_smooth_reg;
  wire [  SUM_W-1:0] s5_bg_delta = s5_bg_erle_reg - s5_bg_smooth_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s6_valid_reg <= 1'b0;
    end else begin
      s6_valid_reg <= s5_valid_reg;
    end
    s6_channel_reg       <= s5_channel_reg;
    s6_x_reg             <= s5_x_reg;
    s6_z_reg             <= s5_z_reg;
    s6_tone_disabled_reg <= s5_tone_disabled_reg;
    s6_bg_seen_reg       <= s5_bg_seen_reg;
    s6_pending_reg       <= s5_pending_reg;
    s6_word_reg          <= s5_word_reg;
    s6_near_hold_reg     <= s5_near_hold_reg;
    s6_far_new_reg       <= s5_far_new_reg;
    s6_far_block_reg     <= s5_far_block_reg;
    s6_far_active_reg    <= s5_far_active_reg;
    s6_z_loud_reg        <= s5_z_loud_reg;
    s6_log_z_reg         <= s5_log_z_reg;
    s6_near_limit_reg    <= s5_near_limit_reg;
    s6_fg_explained_reg  <= ($signed(s5_fg_erle_reg) >= $signed(ECHO_ERLE));
    s6_bg_explained_reg  <= ($signed(s5_bg_erle_reg) >= $signed(ECHO_ERLE));
    s6_bg_far_ahead_reg  <= ($signed(s5_error_gap_reg) > $signed(s5_double_margin_reg));
    s6_fg_step_reg       <= {{2{s5_fg_delta[SUM_W-1]}}, s5_fg_delta[SUM_W-1:2]};
    s6_bg_step_reg       <= {{2{s5_bg_delta[SUM_W-1]}}, s5_bg_delta[SUM_W-1:2]};
    s6_fg_smooth_reg     <= s5_fg_smooth_reg[ERLE_W-1:0];
    s6_bg_smooth_reg     <= s5_bg_smooth_reg[ERLE_W-1:0];
    s6_erle_decay_reg    <= s5_erle_decay_reg;
    s6_floor_gap_reg     <= s5_floor_gap_reg;
    s6_decay_gap_reg     <= s5_decay_gap_reg;
    s6_better_gap_reg    <= s5_better_gap_reg;
  end

  // The smoothed foreground ERLE is compared as gap plus step, so that each
  // comparison is one add after the step is known.
  wire [  SUM_W-1:0] s6_log_far = {{(SUM_W - LOG_W) {1'b0}}, log_far};
  wire [  SUM_W-1:0] s6_loss = s6_log_far - {{(SUM_W - LOG_W) {1'b0}}, s6_log_z_reg};
  wire [  SUM_W-1:0] s6_loss_floor = {{(SUM_W - ERL_W) {1'b0}}, ERL_FLOOR};
  wire [  SUM_W-1:0] s6_loss_max = {{(SUM_W - ERL_W) {1'b0}}, ERL_MAX};
  wire [  SUM_W-1:0] s6_below_floor = s6_floor_gap_reg + s6_fg_step_reg;
  wire [  SUM_W-1:0] s6_above_decay = s6_decay_gap_reg + s6_fg_step_reg;
  wire [  SUM_W-1:0] s6_better = s6_better_gap_reg + s6_bg_step_reg - s6_fg_step_reg;

  // ===========================================================================
  // Cycle 7: decisions and new state
  // ===========================================================================
  reg                s7_valid_reg;
  reg  [   CH_W-1:0] s7_channel_reg;
  reg  [LEVEL_W-1:0] s7_x_reg;
  reg  [LEVEL_W-1:0] s7_z_reg;
  reg                s7_tone_disabled_reg;
  reg                s7_bg_seen_reg;
  reg                s7_pending_reg;
  reg  [STATE_W-1:0] s7_word_reg;
  reg  [ HOLD_W-1:0] s7_near_hold_reg;
  reg  [LEVEL_W-1:0] s7_far_new_reg;
  reg  [LEVEL_W-1:0] s7_far_block_reg;
  reg                s7_far_active_reg;
  reg                s7_z_loud_reg;
  reg  [  LOG_W-1:0] s7_log_z_reg;
  reg                s7_near_below_reg;
  reg  [  ERL_W-1:0] s7_loss_reg;
  reg                s7_fg_explained_reg;
  reg                s7_bg_explained_reg;
  reg                s7_bg_far_ahead_reg;
  reg  [ ERLE_W-1:0] s7_fg_smooth_reg;
  reg  [ ERLE_W-1:0] s7_bg_smooth_reg;
  reg  [ ERLE_W-1:0] s7_fg_smooth_new_reg;
  reg  [ ERLE_W-1:0] s7_bg_smooth_new_reg;
  reg                s7_erle_dropped_reg;
  reg                s7_erle_above_reg;
  reg                s7_bg_better_reg;
  reg  [ ERLE_W-1:0] s7_erle_decay_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s7_valid_reg <= 1'b0;
    end else begin
      s7_valid_reg <= s6_valid_reg;
    end
    s7_channel_reg       <= s6_channel_reg;
    s7_x_reg             <= s6_x_reg;
    s7_z_reg             <= s6_z_reg;
    s7_tone_disabled_reg <= s6_tone_disabled_reg;
    s7_bg_seen_reg       <= s6_bg_seen_reg;
    s7_pending_reg       <= s6_pending_reg;
    s7_word_reg          <= s6_word_reg;
    s7_near_hold_reg     <= s6_near_hold_reg;
    s7_far_new_reg       <= s6_far_new_reg;
    s7_far_block_reg     <= s6_far_block_reg;
    s7_far_active_reg    <= s6_far_active_reg;
    s7_z_loud_reg        <= s6_z_loud_reg;
    s7_log_z_reg         <= s6_log_z_reg;
    s7_near_below_reg    <= ($signed(s6_log_far) < $signed(s6_near_limit_reg));
    s7_fg_explained_reg  <= s6_fg_explained_reg;
    s7_bg_explained_reg  <= s6_bg_explained_reg;
    s7_bg_far_ahead_reg  <= s6_bg_far_ahead_reg;
    s7_fg_smooth_reg     <= s6_fg_smooth_reg;
    s7_bg_smooth_reg     <= s6_bg_smooth_reg;
    s7_fg_smooth_new_reg <= s6_fg_smooth_reg + s6_fg_step_reg[ERLE_W-1:0];
    s7_bg_smooth_new_reg <= s6_bg_smooth_reg + s6_bg_step_reg[ERLE_W-1:0];
    s7_erle_dropped_reg  <= s6_below_floor[SUM_W-1];
    s7_erle_above_reg    <= !s6_above_decay[SUM_W-1] && (s6_above_decay != {SUM_W{1'b0}});
    s7_bg_better_reg     <= !s6_better[SUM_W-1] && (s6_better != {SUM_W{1'b0}});
    s7_erle_decay_reg    <= s6_erle_decay_reg;
    if ($signed(s6_loss) < $signed(s6_loss_floor)) begin
      s7_loss_reg <= ERL_FLOOR;
    end else if ($signed(s6_loss) > $signed(s6_loss_max)) begin
      s7_loss_reg <= ERL_MAX;
    end else begin
      s7_loss_reg <= s6_loss[ERL_W-1:0];
    end
  end

  // Fields of the word
  wire [BLOCK_W-1:0] far_count = s7_word_reg[ST_FAR_COUNT_LSB+:BLOCK_W];
  wire [BLOCKS*LEVEL_W-1:0] far_blocks = s7_word_reg[ST_FAR_BLOCK_LSB+:BLOCKS*LEVEL_W];
  wire [BLOCK_W-1:0] erl_count = s7_word_reg[ST_ERL_COUNT_LSB+:BLOCK_W];
  wire [ERL_W-1:0] erl_current = s7_word_reg[ST_ERL_CURRENT_LSB+:ERL_W];
  wire [BLOCKS*ERL_W-1:0] erl_blocks = s7_word_reg[ST_ERL_BLOCK_LSB+:BLOCKS*ERL_W];
  wire [HOLD_W-1:0] hold_count = s7_word_reg[ST_HOLD_COUNT_LSB+:HOLD_W];
  wire near_previous = s7_word_reg[ST_NEAR_PREVIOUS];
  wire processed = s7_word_reg[ST_PROCESSED];
  wire [ERLE_W-1:0] best_erle = s7_word_reg[ST_BEST_ERLE_LSB+:ERLE_W];
  wire [PATH_COUNT_W-1:0] path_count = s7_word_reg[ST_PATH_COUNT_LSB+:PATH_COUNT_W];
  wire [PATH_HOLD_W-1:0] path_hold = s7_word_reg[ST_PATH_HOLD_LSB+:PATH_HOLD_W];
  wire candidate_previous = s7_word_reg[ST_CANDIDATE_PREVIOUS];
  wire receive_previous = s7_word_reg[ST_RECEIVE_PREVIOUS];
  wire [ERL_W-1:0] loss_previous = s7_word_reg[ST_LOSS_PREVIOUS_LSB+:ERL_W];
  wire class_pending = s7_word_reg[ST_CLASS_PENDING];
  wire [REPORT_COUNT_W-1:0] report_count = s7_word_reg[ST_REPORT_COUNT_LSB+:REPORT_COUNT_W];
  wire report_update = s7_word_reg[ST_REPORT_UPDATE];
  wire [1:0] report_bits = s7_word_reg[ST_REPORT_BITS_LSB+:2];
  wire [1:0] delivered_bits = s7_word_reg[ST_DELIVERED_LSB+:2];

  // Near-end speech, unless the background cancels well ahead of the
  // foreground, which is the louder echo of a changed path
  wire louder = processed && s7_bg_seen_reg && s7_bg_explained_reg && s7_bg_far_ahead_reg;
  wire near_raw = s7_z_loud_reg && s7_near_below_reg && !louder;
  wire near = near_raw || (hold_count != {HOLD_W{1'b0}});
  wire [HOLD_W-1:0] hold_count_new = near_raw ? s7_near_hold_reg :
      (hold_count != {HOLD_W{1'b0}}) ? hold_count - 1'b1 : {HOLD_W{1'b0}};

  // Far-end blocks
  wire far_shift = (far_count == BLOCK_LAST);
  wire [BLOCK_W-1:0] far_count_new = far_shift ? {BLOCK_W{1'b0}} : far_count + 1'b1;
  wire [LEVEL_W-1:0] far_current_new = far_shift ? {LEVEL_W{1'b0}} : s7_far_block_reg;
  wire [BLOCKS*LEVEL_W-1:0] far_blocks_new = far_shift ?
      {far_blocks[(BLOCKS-1)*LEVEL_W-1:0], s7_far_block_reg} : far_blocks;

  // ERL blocks, trained by the previous frame once a model explains it as echo
  wire explained = s7_fg_explained_reg || (s7_bg_seen_reg && s7_bg_explained_reg);
  wire erl_update = processed && candidate_previous && explained;
  wire erl_shift = erl_update && (erl_count == BLOCK_LAST);
  wire [ERL_W-1:0] erl_least = (loss_previous < erl_current) ? loss_previous : erl_current;
  wire [BLOCK_W-1:0] erl_count_new = erl_shift ? {BLOCK_W{1'b0}} :
      erl_update ? erl_count + 1'b1 : erl_count;
  wire [ERL_W-1:0] erl_current_new = erl_shift ? ERL_MAX : erl_update ? erl_least : erl_current;
  wire [BLOCKS*ERL_W-1:0] erl_blocks_new = erl_shift ?
      {erl_blocks[(BLOCKS-1)*ERL_W-1:0], erl_least} : erl_blocks;

  // Path change
  wire quiet = !near && !near_previous;
  wire evaluated = processed && candidate_previous && receive_previous && quiet;

  // The foreground must have stopped cancelling, not merely trail a
  // background that tracks far-end speech better
  wire fg_poor = ($signed(s7_fg_smooth_new_reg) < $signed(ECHO_ERLE[ERLE_W-1:0]));
  wire hit = evaluated && s7_bg_seen_reg && (path_hold == {PATH_HOLD_W{1'b0}}) && fg_poor &&
      s7_erle_dropped_reg && s7_bg_better_reg;
  wire path_change = hit && (path_count == PATH_COUNT_LAST);

  reg [PATH_COUNT_W-1:0] path_count_new;

  always @(*) begin
    if (!quiet || path_change) begin
      path_count_new = {PATH_COUNT_W{1'b0}};
    end else if (hit) begin
      path_count_new = path_count + 1'b1;
    end else if (evaluated && s7_bg_seen_reg && (path_count != {PATH_COUNT_W{1'b0}})) begin
      path_count_new = path_count - 1'b1;
    end else begin
      path_count_new = path_count;
    end
  end

  wire [ERLE_W-1:0] fg_smooth_new = evaluated ? s7_fg_smooth_new_reg : s7_fg_smooth_reg;
  wire [ERLE_W-1:0] bg_smooth_new = (evaluated && s7_bg_seen_reg) ?
      s7_bg_smooth_new_reg : s7_bg_smooth_reg;
  wire [ERLE_W-1:0] best_erle_new = path_change ? s7_fg_smooth_new_reg :
      !evaluated ? best_erle : s7_erle_above_reg ? s7_fg_smooth_new_reg : s7_erle_decay_reg;
  wire [PATH_HOLD_W-1:0] path_hold_new = path_change ? PATH_FRAMES :
      (path_hold != {PATH_HOLD_W{1'b0}}) ? path_hold - 1'b1 : {PATH_HOLD_W{1'b0}};

  // Report record
  wire [1:0] frame_bits = {path_hold_new != {PATH_HOLD_W{1'b0}}, near};
  wire [1:0] delivered_bits_new = (!s7_pending_reg && report_update) ? report_bits : delivered_bits;
  wire [REPORT_COUNT_W:0] count_sum = (s7_pending_reg ? {1'b0, report_count} :
      {(REPORT_COUNT_W + 1) {1'b0}}) + {{REPORT_COUNT_W{1'b0}}, near};
  wire [REPORT_COUNT_W-1:0] report_count_new = count_sum[REPORT_COUNT_W] ?
      {REPORT_COUNT_W{1'b1}} : count_sum[REPORT_COUNT_W-1:0];

  wire [STATE_W-2:0] word_new = {
    bg_smooth_new,
    fg_smooth_new,
    s7_loss_reg,
    s7_x_reg >= ACTIVE_LEVEL,
    s7_far_active_reg && s7_z_loud_reg,
    path_hold_new,
    path_count_new,
    best_erle_new,
    s7_log_z_reg,
    1'b1,
    near,
    hold_count_new,
    erl_blocks_new,
    erl_current_new,
    erl_count_new,
    far_blocks_new,
    far_current_new,
    far_count_new,
    delivered_bits_new,
    frame_bits,
    frame_bits != delivered_bits_new,
    report_count_new
  };

  // ===========================================================================
  // Cycle 8: outputs and write-back
  // ===========================================================================
  reg s8_valid_reg;
  reg [CH_W-1:0] s8_channel_reg;
  reg [STATE_W-2:0] s8_word_reg;
  reg s8_class_want_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s8_valid_reg  <= 1'b0;
      dtd_fst_valid <= 1'b0;
    end else begin
      s8_valid_reg  <= s7_valid_reg;
      dtd_fst_valid <= s7_valid_reg;
    end
    s8_channel_reg        <= s7_channel_reg;
    s8_word_reg           <= word_new;
    s8_class_want_reg     <= path_change || class_pending;
    dtd_fst_channel       <= s7_channel_reg;
    dtd_fst_x_level       <= s7_x_reg;
    dtd_fst_z_level       <= s7_z_reg;
    dtd_fst_tone_disabled <= s7_tone_disabled_reg;
    dtd_fst_far_level     <= s7_far_new_reg;
    dtd_fst_near_end      <= near;
    dtd_fst_path_change   <= path_change;
  end

  // A class update that finds the FIFO full waits in CLASS_PENDING for the
  // next beat
  assign cls_push   = s8_valid_reg && s8_class_want_reg && cls_room;
  assign wr_valid   = s8_valid_reg;
  assign wr_channel = s8_channel_reg;
  assign wr_data    = {s8_class_want_reg && !cls_room, s8_word_reg};

endmodule
