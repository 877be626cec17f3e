// =============================================================================
// slec_dtd_beat.v
// Near-end and path-change decisions for one frame beat
// =============================================================================

`include "slec_defs.vh"

module slec_dtd_beat #(
    parameter NUM_CHANNELS = 512,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter STATE_W      = 225,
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
    output wire [STATE_W-1:0] wr_data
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
  localparam QF_W = 14;
  localparam PCNT_W = 2;
  localparam PH_W = 7;
  localparam RN_W = 8;
  localparam MARGIN_W = 12;
  localparam S_W = 16;

  // Reporting fields
  localparam ST_RN_LSB = 0;
  localparam ST_RQ = ST_RN_LSB + RN_W;
  localparam ST_RS_LSB = ST_RQ + 1;
  localparam ST_CS_LSB = ST_RS_LSB + 2;
  localparam REPORT_W = ST_CS_LSB + 2;

  // Detector fields
  localparam ST_FN_LSB = REPORT_W;
  localparam ST_FC_LSB = ST_FN_LSB + BLOCK_W;
  localparam ST_FM_LSB = ST_FC_LSB + LEVEL_W;
  localparam ST_EN_LSB = ST_FM_LSB + BLOCKS * LEVEL_W;
  localparam ST_EC_LSB = ST_EN_LSB + BLOCK_W;
  localparam ST_EM_LSB = ST_EC_LSB + ERL_W;
  localparam ST_HC_LSB = ST_EM_LSB + BLOCKS * ERL_W;
  localparam ST_NEP = ST_HC_LSB + HOLD_W;
  localparam ST_PV = ST_NEP + 1;
  localparam ST_LZP_LSB = ST_PV + 1;
  localparam ST_QF_LSB = ST_LZP_LSB + LOG_W;
  localparam ST_PCNT_LSB = ST_QF_LSB + QF_W;
  localparam ST_PH_LSB = ST_PCNT_LSB + PCNT_W;
  localparam ST_CP = ST_PH_LSB + PH_W;
  localparam DETECT_W = ST_CP + 1 - REPORT_W;

  // Configuration word
  localparam CF_NEAR_MARGIN_LSB = 0;
  localparam CF_NEAR_HOLD_LSB = 8;
  localparam CF_PATH_MARGIN_LSB = 16;

  // Constants
  localparam [ERL_W-1:0] ERL_RESET = 12'd256;
  localparam [ERL_W-1:0] ERL_MAX = 12'd2560;
  localparam [BLOCK_W-1:0] BLOCK_LAST = 5'd31;
  localparam [LEVEL_W-1:0] ACTIVE_LEVEL = 19'd512;
  localparam [11:0] QUARTER_DB = 12'd2721;
  localparam [PH_W-1:0] PATH_FRAMES = 7'd64;
  localparam [PCNT_W-1:0] PATH_COUNT_LAST = 2'd3;

  // Error sums are raised to a floor of four LSB a sample, because the ratio
  // of two sums of a few LSB swings by tens of dB between frames on a
  // converged channel and reads as a path change.
  localparam ERROR_FLOOR = 32;

  localparam BLOCKS_W = BLOCK_W + LEVEL_W + BLOCKS * LEVEL_W + BLOCK_W + ERL_W + BLOCKS * ERL_W;

  localparam [DETECT_W-1:0] DETECT_RESET = {
    {(DETECT_W - BLOCKS_W) {1'b0}},
    {BLOCKS{ERL_RESET}},
    ERL_MAX,
    {BLOCK_W{1'b0}},
    {(BLOCKS * LEVEL_W + LEVEL_W + BLOCK_W) {1'b0}}
  };

  // ===========================================================================
  // Cycle 1: reset of a marked channel, first levels of the block trees
  // ===========================================================================
  reg               s1_valid;
  reg [   CH_W-1:0] s1_channel;
  reg [LEVEL_W-1:0] s1_x;
  reg [LEVEL_W-1:0] s1_z;
  reg               s1_tone_disabled;
  reg               s1_mark;
  reg               s1_bg_seen;
  reg               s1_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= beat_valid;
    end
    s1_channel       <= beat_channel;
    s1_x             <= beat_x_level;
    s1_z             <= beat_z_level;
    s1_tone_disabled <= beat_tone_disabled;
    s1_mark          <= beat_mark;
    s1_bg_seen       <= beat_bg_seen;
    s1_pending       <= beat_pending;
  end

  wire [STATE_W-1:0] s1_word = s1_mark ? {DETECT_RESET, state_rdata[REPORT_W-1:0]} : state_rdata;
  wire [LEVEL_W-1:0] s1_fc = s1_word[ST_FC_LSB+:LEVEL_W];
  wire [LEVEL_W-1:0] s1_fm0 = s1_word[ST_FM_LSB+:LEVEL_W];
  wire [LEVEL_W-1:0] s1_fm1 = s1_word[ST_FM_LSB+LEVEL_W+:LEVEL_W];
  wire [LEVEL_W-1:0] s1_fm2 = s1_word[ST_FM_LSB+2*LEVEL_W+:LEVEL_W];
  wire [LEVEL_W-1:0] s1_fm3 = s1_word[ST_FM_LSB+3*LEVEL_W+:LEVEL_W];
  wire [ERL_W-1:0] s1_ec = s1_word[ST_EC_LSB+:ERL_W];
  wire [ERL_W-1:0] s1_em0 = s1_word[ST_EM_LSB+:ERL_W];
  wire [ERL_W-1:0] s1_em1 = s1_word[ST_EM_LSB+ERL_W+:ERL_W];
  wire [ERL_W-1:0] s1_em2 = s1_word[ST_EM_LSB+2*ERL_W+:ERL_W];
  wire [ERL_W-1:0] s1_em3 = s1_word[ST_EM_LSB+3*ERL_W+:ERL_W];

  // Far-end maximum and ERL minimum in pairs
  wire [LEVEL_W-1:0] s1_far_block = (s1_x > s1_fc) ? s1_x : s1_fc;
  wire [LEVEL_W-1:0] s1_far_new = (s1_fm0 > s1_fm1) ? s1_fm0 : s1_fm1;
  wire [LEVEL_W-1:0] s1_far_old = (s1_fm2 > s1_fm3) ? s1_fm2 : s1_fm3;
  wire [ERL_W-1:0] s1_erl_new = (s1_ec < s1_em0) ? s1_ec : s1_em0;
  wire [ERL_W-1:0] s1_erl_mid = (s1_em1 < s1_em2) ? s1_em1 : s1_em2;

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
      .value    (s1_z),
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
  reg                s2_valid;
  reg [    CH_W-1:0] s2_channel;
  reg [ LEVEL_W-1:0] s2_x;
  reg [ LEVEL_W-1:0] s2_z;
  reg                s2_tone_disabled;
  reg                s2_bg_seen;
  reg                s2_pending;
  reg [ STATE_W-1:0] s2_word;
  reg [ LEVEL_W-1:0] s2_far_block;
  reg [ LEVEL_W-1:0] s2_far_new;
  reg [ LEVEL_W-1:0] s2_far_old;
  reg [   ERL_W-1:0] s2_erl_new;
  reg [   ERL_W-1:0] s2_erl_mid;
  reg [   ERL_W-1:0] s2_erl_old;
  reg                s2_holding;
  reg [  HOLD_W-1:0] s2_near_hold;
  reg [MARGIN_W-1:0] s2_near_margin;
  reg [MARGIN_W-1:0] s2_path_margin;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
    s2_channel       <= s1_channel;
    s2_x             <= s1_x;
    s2_z             <= s1_z;
    s2_tone_disabled <= s1_tone_disabled;
    s2_bg_seen       <= s1_bg_seen;
    s2_pending       <= s1_pending;
    s2_word          <= s1_word;
    s2_far_block     <= s1_far_block;
    s2_far_new       <= s1_far_new;
    s2_far_old       <= s1_far_old;
    s2_erl_new       <= s1_erl_new;
    s2_erl_mid       <= s1_erl_mid;
    s2_erl_old       <= s1_em3;
    s2_holding       <= (s1_word[ST_HC_LSB+:HOLD_W] != {HOLD_W{1'b0}});
    s2_near_hold     <= cfg_rdata[CF_NEAR_HOLD_LSB+:HOLD_W];
    s2_near_margin   <= s1_near_product[19:8];
    s2_path_margin   <= s1_path_product[19:8];
  end

  wire [LEVEL_W-1:0] s2_far_recent = (s2_far_block > s2_far_new) ? s2_far_block : s2_far_new;
  wire [LEVEL_W-1:0] s2_far = (s2_far_recent > s2_far_old) ? s2_far_recent : s2_far_old;
  wire [ERL_W-1:0] s2_erl_recent = (s2_erl_new < s2_erl_mid) ? s2_erl_new : s2_erl_mid;
  wire [ERL_W-1:0] s2_erl = (s2_erl_recent < s2_erl_old) ? s2_erl_recent : s2_erl_old;

  // A held declaration needs only half the margin
  wire [MARGIN_W-1:0] s2_near_threshold = s2_holding ? {1'b0, s2_near_margin[MARGIN_W-1:1]} : s2_near_margin;

  wire [QF_W-1:0] s2_qf_best = s2_word[ST_QF_LSB+:QF_W];

  // ===========================================================================
  // Cycle 3: far-end log starts, logs of send-in and errors finish
  // ===========================================================================
  reg s3_valid;
  reg [CH_W-1:0] s3_channel;
  reg [LEVEL_W-1:0] s3_x;
  reg [LEVEL_W-1:0] s3_z;
  reg s3_tone_disabled;
  reg s3_bg_seen;
  reg s3_pending;
  reg [STATE_W-1:0] s3_word;
  reg [HOLD_W-1:0] s3_near_hold;
  reg [MARGIN_W-1:0] s3_path_margin;
  reg [MARGIN_W-1:0] s3_near_threshold;
  reg [LEVEL_W-1:0] s3_far_new;
  reg [LEVEL_W-1:0] s3_far_block;
  reg s3_far_active;
  reg s3_z_loud;
  reg [ERL_W-1:0] s3_erl;
  reg [S_W-1:0] s3_qf_floor;
  reg [S_W-1:0] s3_qf_decay;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
    s3_channel <= s2_channel;
    s3_x <= s2_x;
    s3_z <= s2_z;
    s3_tone_disabled <= s2_tone_disabled;
    s3_bg_seen <= s2_bg_seen;
    s3_pending <= s2_pending;
    s3_word <= s2_word;
    s3_near_hold <= s2_near_hold;
    s3_path_margin <= s2_path_margin;
    s3_near_threshold <= s2_near_threshold;
    s3_far_new <= s2_far;
    s3_far_block <= s2_far_block;
    s3_far_active <= (s2_far >= ACTIVE_LEVEL);
    s3_z_loud <= (s2_z >= ACTIVE_LEVEL);
    s3_erl <= s2_erl;
    s3_qf_floor       <= {{(S_W - QF_W) {s2_qf_best[QF_W-1]}}, s2_qf_best} - {{(S_W - MARGIN_W) {1'b0}}, s2_path_margin};
    s3_qf_decay <= {{(S_W - QF_W) {s2_qf_best[QF_W-1]}}, s2_qf_best} - 16'd1;
  end

  // Far-end log is ready in cycle 6
  wire [LOG_W-1:0] log_far;

  slec_dtd_log u_log_far (
      .clk      (clk),
      .value    (s3_far_new),
      .log_value(log_far)
  );

  // ===========================================================================
  // Cycle 4: thresholds in terms of the logs
  // ===========================================================================
  reg                s4_valid;
  reg [    CH_W-1:0] s4_channel;
  reg [ LEVEL_W-1:0] s4_x;
  reg [ LEVEL_W-1:0] s4_z;
  reg                s4_tone_disabled;
  reg                s4_bg_seen;
  reg                s4_pending;
  reg [ STATE_W-1:0] s4_word;
  reg [  HOLD_W-1:0] s4_near_hold;
  reg [MARGIN_W-1:0] s4_path_margin;
  reg [ LEVEL_W-1:0] s4_far_new;
  reg [ LEVEL_W-1:0] s4_far_block;
  reg                s4_far_active;
  reg                s4_z_loud;
  reg [     S_W-1:0] s4_erl_near;
  reg [     S_W-1:0] s4_qf_floor;
  reg [     S_W-1:0] s4_qf_decay;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
    s4_channel <= s3_channel;
    s4_x <= s3_x;
    s4_z <= s3_z;
    s4_tone_disabled <= s3_tone_disabled;
    s4_bg_seen <= s3_bg_seen;
    s4_pending <= s3_pending;
    s4_word <= s3_word;
    s4_near_hold <= s3_near_hold;
    s4_path_margin <= s3_path_margin;
    s4_far_new <= s3_far_new;
    s4_far_block <= s3_far_block;
    s4_far_active <= s3_far_active;
    s4_z_loud <= s3_z_loud;
    s4_erl_near      <= {{(S_W - ERL_W) {1'b0}}, s3_erl} - {{(S_W - MARGIN_W) {1'b0}}, s3_near_threshold};
    s4_qf_floor <= s3_qf_floor;
    s4_qf_decay <= s3_qf_decay;
  end

  wire [   LOG_W-1:0] s4_lzp = s4_word[ST_LZP_LSB+:LOG_W];

  // ===========================================================================
  // Cycle 5: path-change comparisons
  // ===========================================================================
  reg                 s5_valid;
  reg  [    CH_W-1:0] s5_channel;
  reg  [ LEVEL_W-1:0] s5_x;
  reg  [ LEVEL_W-1:0] s5_z;
  reg                 s5_tone_disabled;
  reg                 s5_bg_seen;
  reg                 s5_pending;
  reg  [ STATE_W-1:0] s5_word;
  reg  [  HOLD_W-1:0] s5_near_hold;
  reg  [MARGIN_W-1:0] s5_path_margin;
  reg  [ LEVEL_W-1:0] s5_far_new;
  reg  [ LEVEL_W-1:0] s5_far_block;
  reg                 s5_far_active;
  reg                 s5_z_loud;
  reg  [   LOG_W-1:0] s5_log_z;
  reg  [     S_W-1:0] s5_near_limit;
  reg  [     S_W-1:0] s5_qf;
  reg  [     S_W-1:0] s5_qb;
  reg  [     S_W-1:0] s5_qf_floor;
  reg  [     S_W-1:0] s5_qf_decay;

  always @(posedge clk) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
    s5_channel       <= s4_channel;
    s5_x             <= s4_x;
    s5_z             <= s4_z;
    s5_tone_disabled <= s4_tone_disabled;
    s5_bg_seen       <= s4_bg_seen;
    s5_pending       <= s4_pending;
    s5_word          <= s4_word;
    s5_near_hold     <= s4_near_hold;
    s5_path_margin   <= s4_path_margin;
    s5_far_new       <= s4_far_new;
    s5_far_block     <= s4_far_block;
    s5_far_active    <= s4_far_active;
    s5_z_loud        <= s4_z_loud;
    s5_log_z         <= log_z;
    s5_near_limit    <= s4_erl_near + {{(S_W - LOG_W) {1'b0}}, log_z};
    s5_qf            <= {{(S_W - LOG_W) {1'b0}}, s4_lzp} - {{(S_W - LOG_W) {1'b0}}, log_ef};
    s5_qb            <= {{(S_W - LOG_W) {1'b0}}, s4_lzp} - {{(S_W - LOG_W) {1'b0}}, log_eb};
    s5_qf_floor      <= s4_qf_floor;
    s5_qf_decay      <= s4_qf_decay;
  end

  wire [    S_W-1:0] s5_gain = s5_qb - s5_qf;

  // ===========================================================================
  // Cycle 6: comparisons against the far-end log
  // ===========================================================================
  reg                s6_valid;
  reg  [   CH_W-1:0] s6_channel;
  reg  [LEVEL_W-1:0] s6_x;
  reg  [LEVEL_W-1:0] s6_z;
  reg                s6_tone_disabled;
  reg                s6_bg_seen;
  reg                s6_pending;
  reg  [STATE_W-1:0] s6_word;
  reg  [ HOLD_W-1:0] s6_near_hold;
  reg  [LEVEL_W-1:0] s6_far_new;
  reg  [LEVEL_W-1:0] s6_far_block;
  reg                s6_far_active;
  reg                s6_z_loud;
  reg  [  LOG_W-1:0] s6_log_z;
  reg  [    S_W-1:0] s6_near_limit;
  reg  [   QF_W-1:0] s6_qf;
  reg                s6_qf_dropped;
  reg                s6_bg_better;
  reg                s6_qf_above;
  reg  [   QF_W-1:0] s6_qf_decay;

  always @(posedge clk) begin
    if (!rst_n) begin
      s6_valid <= 1'b0;
    end else begin
      s6_valid <= s5_valid;
    end
    s6_channel       <= s5_channel;
    s6_x             <= s5_x;
    s6_z             <= s5_z;
    s6_tone_disabled <= s5_tone_disabled;
    s6_bg_seen       <= s5_bg_seen;
    s6_pending       <= s5_pending;
    s6_word          <= s5_word;
    s6_near_hold     <= s5_near_hold;
    s6_far_new       <= s5_far_new;
    s6_far_block     <= s5_far_block;
    s6_far_active    <= s5_far_active;
    s6_z_loud        <= s5_z_loud;
    s6_log_z         <= s5_log_z;
    s6_near_limit    <= s5_near_limit;
    s6_qf            <= s5_qf[QF_W-1:0];
    s6_qf_dropped    <= ($signed(s5_qf) < $signed(s5_qf_floor));
    s6_bg_better     <= ($signed(s5_gain) > $signed({{(S_W - MARGIN_W) {1'b0}}, s5_path_margin}));
    s6_qf_above      <= ($signed(s5_qf) > $signed(s5_qf_decay));
    s6_qf_decay      <= s5_qf_decay[QF_W-1:0];
  end

  wire [    S_W-1:0] s6_log_far = {{(S_W - LOG_W) {1'b0}}, log_far};
  wire [    S_W-1:0] s6_loss = s6_log_far - {{(S_W - LOG_W) {1'b0}}, s6_log_z};
  wire [    S_W-1:0] s6_loss_max = {{(S_W - ERL_W) {1'b0}}, ERL_MAX};

  // ===========================================================================
  // Cycle 7: decisions and new state
  // ===========================================================================
  reg                s7_valid;
  reg  [   CH_W-1:0] s7_channel;
  reg  [LEVEL_W-1:0] s7_x;
  reg  [LEVEL_W-1:0] s7_z;
  reg                s7_tone_disabled;
  reg                s7_bg_seen;
  reg                s7_pending;
  reg  [STATE_W-1:0] s7_word;
  reg  [ HOLD_W-1:0] s7_near_hold;
  reg  [LEVEL_W-1:0] s7_far_new;
  reg  [LEVEL_W-1:0] s7_far_block;
  reg                s7_far_active;
  reg                s7_z_loud;
  reg  [  LOG_W-1:0] s7_log_z;
  reg                s7_near_below;
  reg  [  ERL_W-1:0] s7_loss;
  reg  [   QF_W-1:0] s7_qf;
  reg                s7_qf_dropped;
  reg                s7_bg_better;
  reg                s7_qf_above;
  reg  [   QF_W-1:0] s7_qf_decay;

  always @(posedge clk) begin
    if (!rst_n) begin
      s7_valid <= 1'b0;
    end else begin
      s7_valid <= s6_valid;
    end
    s7_channel       <= s6_channel;
    s7_x             <= s6_x;
    s7_z             <= s6_z;
    s7_tone_disabled <= s6_tone_disabled;
    s7_bg_seen       <= s6_bg_seen;
    s7_pending       <= s6_pending;
    s7_word          <= s6_word;
    s7_near_hold     <= s6_near_hold;
    s7_far_new       <= s6_far_new;
    s7_far_block     <= s6_far_block;
    s7_far_active    <= s6_far_active;
    s7_z_loud        <= s6_z_loud;
    s7_log_z         <= s6_log_z;
    s7_near_below    <= ($signed(s6_log_far) < $signed(s6_near_limit));
    s7_qf            <= s6_qf;
    s7_qf_dropped    <= s6_qf_dropped;
    s7_bg_better     <= s6_bg_better;
    s7_qf_above      <= s6_qf_above;
    s7_qf_decay      <= s6_qf_decay;
    if (s6_loss[S_W-1]) begin
      s7_loss <= {ERL_W{1'b0}};
    end else if (s6_loss > s6_loss_max) begin
      s7_loss <= ERL_MAX;
    end else begin
      s7_loss <= s6_loss[ERL_W-1:0];
    end
  end

  // Old fields
  wire [BLOCK_W-1:0] far_count = s7_word[ST_FN_LSB+:BLOCK_W];
  wire [BLOCKS*LEVEL_W-1:0] far_blocks = s7_word[ST_FM_LSB+:BLOCKS*LEVEL_W];
  wire [BLOCK_W-1:0] erl_count = s7_word[ST_EN_LSB+:BLOCK_W];
  wire [ERL_W-1:0] erl_block = s7_word[ST_EC_LSB+:ERL_W];
  wire [BLOCKS*ERL_W-1:0] erl_blocks = s7_word[ST_EM_LSB+:BLOCKS*ERL_W];
  wire [HOLD_W-1:0] hold_count = s7_word[ST_HC_LSB+:HOLD_W];
  wire near_last = s7_word[ST_NEP];
  wire seen = s7_word[ST_PV];
  wire [QF_W-1:0] qf_best = s7_word[ST_QF_LSB+:QF_W];
  wire [PCNT_W-1:0] path_count = s7_word[ST_PCNT_LSB+:PCNT_W];
  wire [PH_W-1:0] path_hold = s7_word[ST_PH_LSB+:PH_W];
  wire class_waiting = s7_word[ST_CP];
  wire [RN_W-1:0] report_count = s7_word[ST_RN_LSB+:RN_W];
  wire report_state = s7_word[ST_RQ];
  wire [1:0] report_bits = s7_word[ST_RS_LSB+:2];
  wire [1:0] csr_bits = s7_word[ST_CS_LSB+:2];

  // Near-end speech
  wire near_raw = s7_z_loud && s7_near_below;
  wire near = near_raw || (hold_count != {HOLD_W{1'b0}});
  wire [HOLD_W-1:0] hold_count_new = near_raw ? s7_near_hold :
      (hold_count != {HOLD_W{1'b0}}) ? hold_count - 1'b1 : {HOLD_W{1'b0}};

  // Far-end blocks
  wire far_shift = (far_count == BLOCK_LAST);
  wire [BLOCK_W-1:0] far_count_new = far_shift ? {BLOCK_W{1'b0}} : far_count + 1'b1;
  wire [LEVEL_W-1:0] far_block_new = far_shift ? {LEVEL_W{1'b0}} : s7_far_block;
  wire [BLOCKS*LEVEL_W-1:0] far_blocks_new = far_shift ?
      {far_blocks[(BLOCKS-1)*LEVEL_W-1:0], s7_far_block} : far_blocks;

  // ERL blocks, fed only by far-end single talk
  wire erl_update = s7_far_active && s7_z_loud && !near;
  wire erl_shift = erl_update && (erl_count == BLOCK_LAST);
  wire [ERL_W-1:0] erl_least = (s7_loss < erl_block) ? s7_loss : erl_block;
  wire [BLOCK_W-1:0] erl_count_new = erl_shift ? {BLOCK_W{1'b0}} :
      erl_update ? erl_count + 1'b1 : erl_count;
  wire [ERL_W-1:0] erl_block_new = erl_shift ? ERL_MAX : erl_update ? erl_least : erl_block;
  wire [BLOCKS*ERL_W-1:0] erl_blocks_new = erl_shift ?
      {erl_blocks[(BLOCKS-1)*ERL_W-1:0], erl_least} : erl_blocks;

  // Path change
  wire quiet = !near && !near_last;
  wire evaluated = seen && s7_far_active && quiet;
  wire hit = evaluated && s7_bg_seen && s7_qf_dropped && s7_bg_better;
  wire path_change = hit && (path_count == PATH_COUNT_LAST);

  reg [PCNT_W-1:0] path_count_new;

  always @(*) begin
    if (!quiet || path_change) begin
      path_count_new = {PCNT_W{1'b0}};
    end else if (hit) begin
      path_count_new = path_count + 1'b1;
    end else if (evaluated && s7_bg_seen && (path_count != {PCNT_W{1'b0}})) begin
      path_count_new = path_count - 1'b1;
    end else begin
      path_count_new = path_count;
    end
  end

  wire [QF_W-1:0] qf_new = path_change ? s7_qf : evaluated ? (s7_qf_above ? s7_qf : s7_qf_decay) : qf_best;
  wire [PH_W-1:0] path_hold_new = path_change ? PATH_FRAMES :
      (path_hold != {PH_W{1'b0}}) ? path_hold - 1'b1 : {PH_W{1'b0}};

  // Report record
  wire [1:0] frame_bits = {path_hold_new != {PH_W{1'b0}}, near};
  wire [1:0] csr_bits_new = (!s7_pending && report_state) ? report_bits : csr_bits;
  wire [RN_W:0] count_sum = (s7_pending ? {1'b0, report_count} : {(RN_W + 1) {1'b0}}) + {{RN_W{1'b0}}, near};
  wire [RN_W-1:0] report_count_new = count_sum[RN_W] ? {RN_W{1'b1}} : count_sum[RN_W-1:0];

  wire [STATE_W-2:0] word_new = {
    path_hold_new,
    path_count_new,
    qf_new,
    s7_log_z,
    1'b1,
    near,
    hold_count_new,
    erl_blocks_new,
    erl_block_new,
    erl_count_new,
    far_blocks_new,
    far_block_new,
    far_count_new,
    csr_bits_new,
    frame_bits,
    frame_bits != csr_bits_new,
    report_count_new
  };

  // ===========================================================================
  // Cycle 8: outputs and write-back
  // ===========================================================================
  reg s8_valid;
  reg [CH_W-1:0] s8_channel;
  reg [STATE_W-2:0] s8_word;
  reg s8_class_want;

  always @(posedge clk) begin
    if (!rst_n) begin
      s8_valid      <= 1'b0;
      dtd_fst_valid <= 1'b0;
    end else begin
      s8_valid      <= s7_valid;
      dtd_fst_valid <= s7_valid;
    end
    s8_channel            <= s7_channel;
    s8_word               <= word_new;
    s8_class_want         <= path_change || class_waiting;
    dtd_fst_channel       <= s7_channel;
    dtd_fst_x_level       <= s7_x;
    dtd_fst_z_level       <= s7_z;
    dtd_fst_tone_disabled <= s7_tone_disabled;
    dtd_fst_far_level     <= s7_far_new;
    dtd_fst_near_end      <= near;
    dtd_fst_path_change   <= path_change;
  end

  // A class update that finds the FIFO full waits in CP for the next beat
  assign cls_push   = s8_valid && s8_class_want && cls_room;
  assign wr_valid   = s8_valid;
  assign wr_channel = s8_channel;
  assign wr_data    = {s8_class_want && !cls_room, s8_word};

endmodule
