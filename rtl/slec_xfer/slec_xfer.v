// =============================================================================
// slec_xfer.v
// Transfer control: interval levels, conditions, ERL and ERLE
// =============================================================================

`include "slec_defs.vh"

module slec_xfer #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS)
) (
    input wire clk,
    input wire rst_n,

    input wire            init_valid,
    input wire [CH_W-1:0] init_index,

    input wire                   apply_valid,
    input wire [       CH_W-1:0] apply_channel,
    // verilator lint_off UNUSEDSIGNAL
    // Only the transfer fields, ENABLE, INHIBIT, TAIL and NEAR_GATE are kept
    input wire [`SLEC_CFG_W-1:0] apply_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input wire                   apply_new_call,
    input wire                   apply_tail_change,

    input  wire seq_boundary_start,
    input  wire seq_frame_lost,
    output wire xfer_done,

    input wire                     dtd_fst_valid,
    input wire [         CH_W-1:0] dtd_fst_channel,
    input wire [`SLEC_LEVEL_W-1:0] dtd_fst_x_level,
    input wire [`SLEC_LEVEL_W-1:0] dtd_fst_z_level,
    input wire                     dtd_fst_tone_disabled,
    input wire                     dtd_fst_near_end,
    input wire                     dtd_fst_path_change,
    input wire                     fg_fst_valid,
    input wire [         CH_W-1:0] fg_fst_channel,
    input wire [`SLEC_LEVEL_W-1:0] fg_fst_level,
    input wire                     bg_fst_valid,
    input wire [         CH_W-1:0] bg_fst_channel,
    input wire [`SLEC_LEVEL_W-1:0] bg_fst_level,
    input wire                     bg_fst_error,

    input wire            grant_valid,
    input wire [CH_W-1:0] grant_channel,
    input wire [SL_W-1:0] grant_slot,
    input wire            release_valid,
    input wire [CH_W-1:0] release_channel,
    input wire [SL_W-1:0] release_slot,

    output wire                    xfer_req_valid,
    input  wire                    xfer_req_ready,
    output wire [        CH_W-1:0] xfer_req_channel,
    output wire [        SL_W-1:0] xfer_req_slot,
    output wire [`SLEC_TAIL_W-1:0] xfer_req_tail,

    output wire            cls_valid,
    input  wire            cls_ready,
    output wire [CH_W-1:0] cls_channel,
    output wire            cls_urgent,
    output wire            cls_active,

    output wire                       stat_valid,
    input  wire                       stat_ready,
    output wire [           CH_W-1:0] stat_channel,
    output wire [`SLEC_STAT_ID_W-1:0] stat_id,
    output wire [               31:0] stat_value
);

  // ===========================================================================
  // Reset stage
  // ===========================================================================
  // Each bank sits next to its own RAM, so each takes its own copy.
  localparam RESET_UNIT = 0;
  localparam RESET_FRAME_XZ = 1;
  localparam RESET_FRAME_EF = 2;
  localparam RESET_FRAME_EB = 3;
  localparam RESET_NEW_CALL = 4;
  localparam RESET_SLOT = 5;
  localparam RESET_STATE = 6;
  localparam RESET_OUT = 7;
  localparam RESET_COPIES = 8;

  wire [RESET_COPIES-1:0] rst_n_local;

  slec_reset_stage #(
      .COPIES(RESET_COPIES)
  ) u_reset_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_n_local(rst_n_local)
  );

  // ===========================================================================
  // Widths and word layouts
  // ===========================================================================
  localparam LEVEL_W = `SLEC_LEVEL_W;
  localparam SUM_W = 28;
  localparam COUNT_W = 4;
  localparam HANG_W = 10;
  localparam FRAME_COUNT_W = 6;
  localparam PRODUCT_W = SUM_W + 8;
  localparam QUARTER_W = 7;
  localparam STEP_W = QUARTER_W + 1;

  // Configuration word
  localparam CFG_ENABLE = 0;
  localparam CFG_INHIBIT = 1;
  localparam CFG_TAIL_LSB = 2;
  localparam CFG_THETA_LSB = CFG_TAIL_LSB + `SLEC_TAIL_W;
  localparam CFG_GAMMA_LSB = CFG_THETA_LSB + 8;
  localparam CFG_MSEL_LSB = CFG_GAMMA_LSB + 8;
  localparam CFG_D_LSB = CFG_MSEL_LSB + 2;
  localparam CFG_HANG_LSB = CFG_D_LSB + COUNT_W;
  localparam CFG_ERLE_LSB = CFG_HANG_LSB + HANG_W;
  localparam CFG_TAIL_CHANGE = CFG_ERLE_LSB + 8;
  localparam CFG_NEAR_GATE = CFG_TAIL_CHANGE + 1;
  localparam CFG_PATH_HANG = CFG_NEAR_GATE + 1;
  localparam CFG_W = CFG_PATH_HANG + 1;

  // Frame word of the COMMIT strobe
  localparam FRAME_X_LSB = 0;
  localparam FRAME_Z_LSB = LEVEL_W;
  localparam FRAME_TONE = 2 * LEVEL_W;
  localparam FRAME_NEAR = FRAME_TONE + 1;
  localparam FRAME_PATH = FRAME_NEAR + 1;
  localparam FRAME_XZ_W = FRAME_PATH + 1;

  // Interval state word
  localparam STATE_SUM_X_LSB = 0;
  localparam STATE_SUM_Z_LSB = SUM_W;
  localparam STATE_SUM_EF_LSB = 2 * SUM_W;
  localparam STATE_SUM_EB_LSB = 3 * SUM_W;
  localparam STATE_COUNT_LSB = 4 * SUM_W;
  localparam STATE_HANG_LSB = STATE_COUNT_LSB + COUNT_W;
  localparam STATE_SPOILED = STATE_HANG_LSB + HANG_W;
  localparam STATE_FIRST = STATE_SPOILED + 1;
  localparam STATE_MSEL_LSB = STATE_FIRST + 1;
  localparam STATE_PATH_LAST = STATE_MSEL_LSB + 2;
  localparam STATE_ERLE_LAST_LSB = STATE_PATH_LAST + 1;
  localparam STATE_DROPPED = STATE_ERLE_LAST_LSB + STEP_W;
  localparam STATE_W = STATE_DROPPED + 1;

  // Slot word
  localparam SLOT_HOLD = SL_W;
  localparam SLOT_CHANGED = SL_W + 1;
  localparam SLOT_WORD_W = SL_W + 2;

  // ERLE_LAST starts at its floor, so that no frame drops before a reference exists
  localparam [STEP_W-1:0] ERLE_LAST_FLOOR = {1'b1, {(STEP_W - 1) {1'b0}}};
  localparam signed [STEP_W:0] ERLE_DROP = 9'sd8;
  localparam DROP_FLOOR_LOG = 11;
  localparam [STATE_W-1:0] STATE_INIT = ({{(STATE_W - 1) {1'b0}}, 1'b1} << STATE_SPOILED) |
                                        ({{(STATE_W - STEP_W) {1'b0}}, ERLE_LAST_FLOOR}
                                         << STATE_ERLE_LAST_LSB);
  localparam [CH_W-1:0] LAST_CHANNEL = {CH_W{1'b1}};

  // Leading-one position and the two bits below it
  function automatic [QUARTER_W-1:0] quarter_log;
    input [SUM_W-1:0] value;
    reg [SUM_W+1:0] widened;
    integer i;
    begin
      widened = {value, 2'b00};
      quarter_log = {QUARTER_W{1'b0}};
      for (i = 1; i < SUM_W; i = i + 1) begin
        if (value[i]) begin
          quarter_log = {i[QUARTER_W-3:0], widened[i+:2]};
        end
      end
    end
  endfunction

  // ===========================================================================
  // Pass control
  // ===========================================================================
  reg                      busy_reg;
  reg                      issue_active_reg;
  reg  [         CH_W-1:0] issue_channel_reg;
  reg                      lost_reg;
  reg  [FRAME_COUNT_W-1:0] frame_reg;
  reg                      done_reg;

  wire                     advance;
  wire                     pass_read = issue_active_reg && advance;
  wire                     pass_write;
  wire                     pipe_busy;
  wire                     out_empty;
  wire                     pass_finish = busy_reg && !issue_active_reg && !pipe_busy && out_empty;

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      busy_reg          <= 1'b0;
      issue_active_reg  <= 1'b0;
      issue_channel_reg <= {CH_W{1'b0}};
      lost_reg          <= 1'b0;
      frame_reg         <= {FRAME_COUNT_W{1'b0}};
      done_reg          <= 1'b0;
    end else begin
      done_reg <= pass_finish;
      if (seq_boundary_start && !busy_reg) begin
        busy_reg          <= 1'b1;
        issue_active_reg  <= 1'b1;
        issue_channel_reg <= {CH_W{1'b0}};
        lost_reg          <= seq_frame_lost;
      end else begin
        if (pass_read) begin
          issue_channel_reg <= issue_channel_reg + 1'b1;
          if (issue_channel_reg == LAST_CHANNEL) begin
            issue_active_reg <= 1'b0;
          end
        end
        if (pass_finish) begin
          busy_reg  <= 1'b0;
          frame_reg <= frame_reg + 1'b1;
        end
      end
    end
  end

  assign xfer_done = done_reg;

  // ===========================================================================
  // Per-channel memories
  // ===========================================================================
  wire [CH_W-1:0] write_channel;

  // Frame levels and flags of the period
  wire [FRAME_XZ_W-1:0] frame_xz_rdata;
  wire [LEVEL_W-1:0] frame_ef_rdata;
  wire [LEVEL_W:0] frame_eb_rdata;
  wire clear_write = init_valid || pass_write;
  wire [FRAME_XZ_W-1:0] frame_xz_strobe = {
    dtd_fst_path_change, dtd_fst_near_end, dtd_fst_tone_disabled, dtd_fst_z_level, dtd_fst_x_level
  };

  slec_xfer_bank #(
      .WIDTH       (FRAME_XZ_W),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CH_W        (CH_W)
  ) u_frame_xz (
      .clk       (clk),
      .rst_n     (rst_n_local[RESET_FRAME_XZ]),
      .rd_en     (pass_read),
      .rd_channel(issue_channel_reg),
      .wr_en     (clear_write || dtd_fst_valid),
      .wr_channel(clear_write ? write_channel : dtd_fst_channel),
      .wr_data   (clear_write ? {FRAME_XZ_W{1'b0}} : frame_xz_strobe),
      .rd_data   (frame_xz_rdata)
  );

  slec_xfer_bank #(
      .WIDTH       (LEVEL_W),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CH_W        (CH_W)
  ) u_frame_ef (
      .clk       (clk),
      .rst_n     (rst_n_local[RESET_FRAME_EF]),
      .rd_en     (pass_read),
      .rd_channel(issue_channel_reg),
      .wr_en     (clear_write || fg_fst_valid),
      .wr_channel(clear_write ? write_channel : fg_fst_channel),
      .wr_data   (clear_write ? {LEVEL_W{1'b0}} : fg_fst_level),
      .rd_data   (frame_ef_rdata)
  );

  // The e_b word carries the uncorrectable-read flag of the slot-frame
  slec_xfer_bank #(
      .WIDTH       (LEVEL_W + 1),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CH_W        (CH_W)
  ) u_frame_eb (
      .clk       (clk),
      .rst_n     (rst_n_local[RESET_FRAME_EB]),
      .rd_en     (pass_read),
      .rd_channel(issue_channel_reg),
      .wr_en     (clear_write || bg_fst_valid),
      .wr_channel(clear_write ? write_channel : bg_fst_channel),
      .wr_data   (clear_write ? {(LEVEL_W + 1) {1'b0}} : {bg_fst_error, bg_fst_level}),
      .rd_data   (frame_eb_rdata)
  );

  // New-call flags
  wire new_call_rdata;

  slec_xfer_bank #(
      .WIDTH       (1),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CH_W        (CH_W)
  ) u_new_call (
      .clk       (clk),
      .rst_n     (rst_n_local[RESET_NEW_CALL]),
      .rd_en     (pass_read),
      .rd_channel(issue_channel_reg),
      .wr_en     (clear_write || (apply_valid && apply_new_call)),
      .wr_channel(clear_write ? write_channel : apply_channel),
      .wr_data   (!clear_write),
      .rd_data   (new_call_rdata)
  );

  // Slot held and change bits
  wire [SLOT_WORD_W-1:0] slot_rdata;
  wire [SLOT_WORD_W-1:0] slot_pass_data;
  wire [SLOT_WORD_W-1:0] slot_write_data = init_valid ? {SLOT_WORD_W{1'b0}} :
                                       pass_write ? slot_pass_data :
                                       grant_valid ? {2'b11, grant_slot} : {2'b10, release_slot};

  slec_xfer_bank #(
      .WIDTH       (SLOT_WORD_W),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CH_W        (CH_W)
  ) u_slot (
      .clk       (clk),
      .rst_n     (rst_n_local[RESET_SLOT]),
      .rd_en     (pass_read),
      .rd_channel(issue_channel_reg),
      .wr_en     (clear_write || grant_valid || release_valid),
      .wr_channel(clear_write ? write_channel : grant_valid ? grant_channel : release_channel),
      .wr_data   (slot_write_data),
      .rd_data   (slot_rdata)
  );

  // Interval state
  wire [STATE_W-1:0] state_rdata;
  wire [STATE_W-1:0] state_pass_data;

  slec_xfer_bank #(
      .WIDTH       (STATE_W),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CH_W        (CH_W)
  ) u_state (
      .clk       (clk),
      .rst_n     (rst_n_local[RESET_STATE]),
      .rd_en     (pass_read),
      .rd_channel(issue_channel_reg),
      .wr_en     (clear_write),
      .wr_channel(write_channel),
      .wr_data   (init_valid ? STATE_INIT : state_pass_data),
      .rd_data   (state_rdata)
  );

  // Transfer configuration
  wire [CFG_W-1:0] apply_word;
  wire [CFG_W-1:0] cfg_rdata;
  wire             cfg_write = init_valid || apply_valid;

  assign apply_word[CFG_ENABLE] = apply_cfg[`SLEC_CFG_ENABLE];
  assign apply_word[CFG_INHIBIT] = apply_cfg[`SLEC_CFG_INHIBIT];
  assign apply_word[CFG_TAIL_LSB+:`SLEC_TAIL_W] = apply_cfg[`SLEC_CFG_TAIL_MSB:`SLEC_CFG_TAIL_LSB];
  assign apply_word[CFG_THETA_LSB+:8] = apply_cfg[`SLEC_CFG_THETA_MSB:`SLEC_CFG_THETA_LSB];
  assign apply_word[CFG_GAMMA_LSB+:8] = apply_cfg[`SLEC_CFG_GAMMA_MSB:`SLEC_CFG_GAMMA_LSB];
  assign apply_word[CFG_MSEL_LSB+:2] = apply_cfg[`SLEC_CFG_MSEL_MSB:`SLEC_CFG_MSEL_LSB];
  assign apply_word[CFG_D_LSB+:COUNT_W] = apply_cfg[`SLEC_CFG_D_MSB:`SLEC_CFG_D_LSB];
  assign apply_word[CFG_HANG_LSB+:HANG_W] = apply_cfg[`SLEC_CFG_HANG_MSB:`SLEC_CFG_HANG_LSB];
  assign apply_word[CFG_ERLE_LSB+:8] = apply_cfg[`SLEC_CFG_ERLE_MSB:`SLEC_CFG_ERLE_LSB];
  assign apply_word[CFG_TAIL_CHANGE] = apply_tail_change;
  assign apply_word[CFG_NEAR_GATE] = apply_cfg[`SLEC_CFG_NEAR_GATE];
  assign apply_word[CFG_PATH_HANG] = apply_cfg[`SLEC_CFG_PATH_HANG];

  slec_ram_sp #(
      .WIDTH(CFG_W),
      .DEPTH(NUM_CHANNELS)
  ) u_cfg (
      .clk  (clk),
      .ce   (cfg_write || pass_read),
      .we   (cfg_write),
      .addr (init_valid ? init_index : apply_valid ? apply_channel : issue_channel_reg),
      .wdata(init_valid ? {CFG_W{1'b0}} : apply_word),
      .rdata(cfg_rdata)
  );

  // ===========================================================================
  // Pipeline
  // ===========================================================================
  reg                   s1_valid_reg;
  reg [       CH_W-1:0] s1_channel_reg;

  // ---------------------------------------------------------------------------
  // Stage 2: registered RAM words, interval sums
  // ---------------------------------------------------------------------------
  reg                   s2_valid_reg;
  reg [       CH_W-1:0] s2_channel_reg;
  reg [ FRAME_XZ_W-1:0] s2_frame_xz_reg;
  reg [    LEVEL_W-1:0] s2_frame_ef_reg;
  reg [    LEVEL_W-1:0] s2_frame_eb_reg;
  reg                   s2_frame_eb_error_reg;
  reg                   s2_new_call_reg;
  reg [SLOT_WORD_W-1:0] s2_slot_reg;
  reg [    STATE_W-1:0] s2_state_reg;
  reg [      CFG_W-1:0] s2_cfg_reg;

  always @(posedge clk) begin
    if (advance) begin
      s2_channel_reg        <= s1_channel_reg;
      s2_frame_xz_reg       <= frame_xz_rdata;
      s2_frame_ef_reg       <= frame_ef_rdata;
      s2_frame_eb_reg       <= frame_eb_rdata[LEVEL_W-1:0];
      s2_frame_eb_error_reg <= frame_eb_rdata[LEVEL_W];
      s2_new_call_reg       <= new_call_rdata;
      s2_slot_reg           <= slot_rdata;
      s2_state_reg          <= state_rdata;
      s2_cfg_reg            <= cfg_rdata;
    end
  end

  wire [1:0] s2_msel = s2_cfg_reg[CFG_MSEL_LSB+:2];
  wire s2_hold = s2_slot_reg[SLOT_HOLD];
  wire s2_first = s2_state_reg[STATE_FIRST];

  wire [SUM_W-1:0] s2_base_lx = s2_new_call_reg ? {SUM_W{1'b0}} : s2_state_reg[STATE_SUM_X_LSB+:SUM_W];
  wire [SUM_W-1:0] s2_base_lz = s2_new_call_reg ? {SUM_W{1'b0}} : s2_state_reg[STATE_SUM_Z_LSB+:SUM_W];
  wire [SUM_W-1:0] s2_base_lef = s2_new_call_reg ? {SUM_W{1'b0}} : s2_state_reg[STATE_SUM_EF_LSB+:SUM_W];
  wire [SUM_W-1:0] s2_base_leb = s2_new_call_reg ? {SUM_W{1'b0}} : s2_state_reg[STATE_SUM_EB_LSB+:SUM_W];

  wire [SUM_W-1:0] s2_lx = s2_base_lx +
      {{(SUM_W - LEVEL_W) {1'b0}}, s2_frame_xz_reg[FRAME_X_LSB+:LEVEL_W]};
  wire [SUM_W-1:0] s2_lz = s2_base_lz +
      {{(SUM_W - LEVEL_W) {1'b0}}, s2_frame_xz_reg[FRAME_Z_LSB+:LEVEL_W]};
  wire [SUM_W-1:0] s2_lef = s2_base_lef + {{(SUM_W - LEVEL_W) {1'b0}}, s2_frame_ef_reg};
  wire [SUM_W-1:0] s2_leb = s2_base_leb + {{(SUM_W - LEVEL_W) {1'b0}}, s2_frame_eb_reg};

  // Detector flags of the frame
  wire s2_tone_disabled = s2_frame_xz_reg[FRAME_TONE];
  wire s2_near_gated = s2_frame_xz_reg[FRAME_NEAR] && s2_cfg_reg[CFG_NEAR_GATE];
  wire s2_path_change = s2_frame_xz_reg[FRAME_PATH] && s2_cfg_reg[CFG_PATH_HANG];

  // A path change ends a running hangover where PATH_HANG allows it
  wire [HANG_W-1:0] s2_hang_stored = s2_state_reg[STATE_HANG_LSB+:HANG_W];
  wire [HANG_W-1:0] s2_hang_left = (s2_new_call_reg || s2_path_change) ? {HANG_W{1'b0}} :
                                   s2_hang_stored;
  wire s2_hang_was = (s2_hang_stored != {HANG_W{1'b0}});

  wire [STEP_W-1:0] s2_erle_last = s2_new_call_reg ? ERLE_LAST_FLOOR :
                                   s2_state_reg[STATE_ERLE_LAST_LSB+:STEP_W];
  wire s2_dropped = !s2_new_call_reg && s2_state_reg[STATE_DROPPED];
  wire s2_frame_loud = |s2_frame_xz_reg[FRAME_Z_LSB+DROP_FLOOR_LOG+:LEVEL_W-DROP_FLOOR_LOG];

  wire s2_bad = s2_state_reg[STATE_SPOILED] || s2_new_call_reg ||
                s2_cfg_reg[CFG_TAIL_CHANGE] || lost_reg ||
                !s2_cfg_reg[CFG_ENABLE] || s2_cfg_reg[CFG_INHIBIT] ||
                (s2_msel != s2_state_reg[STATE_MSEL_LSB+:2]) || !s2_hold ||
                (s2_slot_reg[SLOT_CHANGED] && !s2_first) ||
                s2_tone_disabled || s2_near_gated || s2_state_reg[STATE_PATH_LAST] ||
                s2_frame_eb_error_reg;

  // Staggered interval end
  // verilator lint_off UNUSEDSIGNAL
  // Only the low bits of the channel set its phase
  wire [CH_W+FRAME_COUNT_W-1:0] s2_channel_wide = {{FRAME_COUNT_W{1'b0}}, s2_channel_reg};
  // verilator lint_on UNUSEDSIGNAL
  wire [FRAME_COUNT_W-1:0] s2_phase = frame_reg + s2_channel_wide[FRAME_COUNT_W-1:0];
  reg s2_end;

  always @(*) begin
    case (s2_msel)
      2'd0:    s2_end = (s2_phase[2:0] == 3'd0);
      2'd1:    s2_end = (s2_phase[3:0] == 4'd0);
      2'd2:    s2_end = (s2_phase[4:0] == 5'd0);
      default: s2_end = (s2_phase[5:0] == 6'd0);
    endcase
  end

  // ---------------------------------------------------------------------------
  // Stage 3: products and the third condition
  // ---------------------------------------------------------------------------
  reg               s3_valid_reg;
  reg [   CH_W-1:0] s3_channel_reg;
  reg [  SUM_W-1:0] s3_lx_reg;
  reg [  SUM_W-1:0] s3_lz_reg;
  reg [  SUM_W-1:0] s3_lef_reg;
  reg [  SUM_W-1:0] s3_leb_reg;
  reg               s3_end_reg;
  reg               s3_bad_reg;
  reg               s3_path_reg;
  reg [ HANG_W-1:0] s3_hang_left_reg;
  reg               s3_hang_was_reg;
  reg [COUNT_W-1:0] s3_count_reg;
  reg [     SL_W:0] s3_slot_reg;
  reg [  CFG_W-1:0] s3_cfg_reg;
  reg [ STEP_W-1:0] s3_erle_last_reg;
  reg               s3_dropped_reg;
  reg               s3_frame_loud_reg;
  reg [LEVEL_W-1:0] s3_frame_z_reg;
  reg [LEVEL_W-1:0] s3_frame_eb_reg;

  always @(posedge clk) begin
    if (advance) begin
      s3_channel_reg    <= s2_channel_reg;
      s3_lx_reg         <= s2_lx;
      s3_lz_reg         <= s2_lz;
      s3_lef_reg        <= s2_lef;
      s3_leb_reg        <= s2_leb;
      s3_end_reg        <= s2_end;
      s3_bad_reg        <= s2_bad;
      s3_path_reg       <= s2_frame_xz_reg[FRAME_PATH];
      s3_hang_left_reg  <= s2_hang_left;
      s3_hang_was_reg   <= s2_hang_was;
      s3_count_reg      <= s2_state_reg[STATE_COUNT_LSB+:COUNT_W];
      s3_slot_reg       <= s2_slot_reg[SL_W:0];
      s3_cfg_reg        <= s2_cfg_reg;
      s3_erle_last_reg  <= s2_erle_last;
      s3_dropped_reg    <= s2_dropped;
      s3_frame_loud_reg <= s2_frame_loud;
      s3_frame_z_reg    <= s2_frame_xz_reg[FRAME_Z_LSB+:LEVEL_W];
      s3_frame_eb_reg   <= s2_frame_eb_reg;
    end
  end

  wire [          1:0] s3_msel = s3_cfg_reg[CFG_MSEL_LSB+:2];
  wire [PRODUCT_W-1:0] s3_theta_lef = s3_cfg_reg[CFG_THETA_LSB+:8] * s3_lef_reg;
  wire [PRODUCT_W-1:0] s3_gamma_lz = s3_cfg_reg[CFG_GAMMA_LSB+:8] * s3_lz_reg;
  wire [PRODUCT_W-1:0] s3_erle_lef = s3_cfg_reg[CFG_ERLE_LSB+:8] * s3_lef_reg;
  wire                 s3_c3_raw = (s3_lz_reg < s3_lx_reg);

  // Quarter-octave logs of z and e_b, of the interval and of the frame
  wire [    SUM_W-1:0] s3_frame_z_wide = {{(SUM_W - LEVEL_W) {1'b0}}, s3_frame_z_reg};
  wire [    SUM_W-1:0] s3_frame_eb_wide = {{(SUM_W - LEVEL_W) {1'b0}}, s3_frame_eb_reg};
  wire [QUARTER_W-1:0] s3_quarter_z = quarter_log(s3_lz_reg);
  wire [QUARTER_W-1:0] s3_quarter_eb = quarter_log(s3_leb_reg);
  wire [QUARTER_W-1:0] s3_frame_quarter_z = quarter_log(s3_frame_z_wide);
  wire [QUARTER_W-1:0] s3_frame_quarter_eb = quarter_log(s3_frame_eb_wide);
  reg                  s3_active;

  // Far end active at an average absolute sample of 64 or more
  always @(*) begin
    case (s3_msel)
      2'd0:    s3_active = |s3_lx_reg[SUM_W-1:12];
      2'd1:    s3_active = |s3_lx_reg[SUM_W-1:13];
      2'd2:    s3_active = |s3_lx_reg[SUM_W-1:14];
      default: s3_active = |s3_lx_reg[SUM_W-1:15];
    endcase
  end

  // ---------------------------------------------------------------------------
  // Stage 4: first, second and urgency compares
  // ---------------------------------------------------------------------------
  reg                 s4_valid_reg;
  reg [     CH_W-1:0] s4_channel_reg;
  reg [    SUM_W-1:0] s4_lx_reg;
  reg [    SUM_W-1:0] s4_lz_reg;
  reg [    SUM_W-1:0] s4_lef_reg;
  reg [    SUM_W-1:0] s4_leb_reg;
  reg [PRODUCT_W-1:0] s4_theta_lef_reg;
  reg [PRODUCT_W-1:0] s4_gamma_lz_reg;
  reg [PRODUCT_W-1:0] s4_erle_lef_reg;
  reg                 s4_c3_raw_reg;
  reg                 s4_active_reg;
  reg                 s4_end_reg;
  reg                 s4_bad_reg;
  reg                 s4_path_reg;
  reg [   HANG_W-1:0] s4_hang_left_reg;
  reg                 s4_hang_was_reg;
  reg [  COUNT_W-1:0] s4_count_reg;
  reg [       SL_W:0] s4_slot_reg;
  reg [    CFG_W-1:0] s4_cfg_reg;
  reg [QUARTER_W-1:0] s4_quarter_z_reg;
  reg [QUARTER_W-1:0] s4_quarter_eb_reg;
  reg [QUARTER_W-1:0] s4_frame_quarter_z_reg;
  reg [QUARTER_W-1:0] s4_frame_quarter_eb_reg;
  reg                 s4_frame_loud_reg;
  reg                 s4_dropped_reg;
  reg [   STEP_W-1:0] s4_erle_last_reg;

  always @(posedge clk) begin
    if (advance) begin
      s4_channel_reg          <= s3_channel_reg;
      s4_lx_reg               <= s3_lx_reg;
      s4_lz_reg               <= s3_lz_reg;
      s4_lef_reg              <= s3_lef_reg;
      s4_leb_reg              <= s3_leb_reg;
      s4_theta_lef_reg        <= s3_theta_lef;
      s4_gamma_lz_reg         <= s3_gamma_lz;
      s4_erle_lef_reg         <= s3_erle_lef;
      s4_c3_raw_reg           <= s3_c3_raw;
      s4_active_reg           <= s3_active;
      s4_end_reg              <= s3_end_reg;
      s4_bad_reg              <= s3_bad_reg;
      s4_path_reg             <= s3_path_reg;
      s4_hang_left_reg        <= s3_hang_left_reg;
      s4_hang_was_reg         <= s3_hang_was_reg;
      s4_count_reg            <= s3_count_reg;
      s4_slot_reg             <= s3_slot_reg;
      s4_cfg_reg              <= s3_cfg_reg;
      s4_quarter_z_reg        <= s3_quarter_z;
      s4_quarter_eb_reg       <= s3_quarter_eb;
      s4_frame_quarter_z_reg  <= s3_frame_quarter_z;
      s4_frame_quarter_eb_reg <= s3_frame_quarter_eb;
      s4_frame_loud_reg       <= s3_frame_loud_reg;
      s4_dropped_reg          <= s3_dropped_reg;
      s4_erle_last_reg        <= s3_erle_last_reg;
    end
  end

  wire [PRODUCT_W-1:0] s4_leb_scaled = {s4_leb_reg, 8'd0};
  wire [PRODUCT_W-1:0] s4_lz_wide = {8'd0, s4_lz_reg};
  wire s4_c1 = (s4_leb_scaled < s4_theta_lef_reg);
  wire s4_c2 = (s4_leb_scaled < s4_gamma_lz_reg);
  wire s4_urgent = s4_active_reg && (s4_lz_wide < s4_erle_lef_reg);

  // Background ERLE of the interval and of the frame
  wire [STEP_W-1:0] s4_quarter_z_wide = {1'b0, s4_quarter_z_reg};
  wire [STEP_W-1:0] s4_quarter_eb_wide = {1'b0, s4_quarter_eb_reg};
  wire [STEP_W-1:0] s4_frame_quarter_z_wide = {1'b0, s4_frame_quarter_z_reg};
  wire [STEP_W-1:0] s4_frame_quarter_eb_wide = {1'b0, s4_frame_quarter_eb_reg};
  wire signed [STEP_W-1:0] s4_erle_step = s4_quarter_z_wide - s4_quarter_eb_wide;
  wire signed [STEP_W-1:0] s4_frame_step = s4_frame_quarter_z_wide - s4_frame_quarter_eb_wide;
  wire signed [STEP_W:0] s4_frame_raised = {s4_frame_step[STEP_W-1], s4_frame_step} + ERLE_DROP;
  wire signed [STEP_W:0] s4_erle_reference = {s4_erle_last_reg[STEP_W-1], s4_erle_last_reg};

  // A frame whose background ERLE falls by more than 12 dB spoils the interval
  wire s4_frame_drop;

  assign s4_frame_drop = s4_cfg_reg[CFG_NEAR_GATE] && s4_frame_loud_reg &&
                         (s4_frame_raised < s4_erle_reference);

  // ---------------------------------------------------------------------------
  // Stage 5: qualification, count, hangover and write-back
  // ---------------------------------------------------------------------------
  reg               s5_valid_reg;
  reg [   CH_W-1:0] s5_channel_reg;
  reg [  SUM_W-1:0] s5_lx_reg;
  reg [  SUM_W-1:0] s5_lz_reg;
  reg [  SUM_W-1:0] s5_lef_reg;
  reg [  SUM_W-1:0] s5_leb_reg;
  reg               s5_c1_reg;
  reg               s5_c2_reg;
  reg               s5_c3_raw_reg;
  reg               s5_urgent_reg;
  reg               s5_active_reg;
  reg               s5_end_reg;
  reg               s5_bad_reg;
  reg               s5_path_reg;
  reg [ HANG_W-1:0] s5_hang_left_reg;
  reg               s5_hang_was_reg;
  reg [COUNT_W-1:0] s5_count_reg;
  reg [     SL_W:0] s5_slot_reg;
  reg [  CFG_W-1:0] s5_cfg_reg;
  reg               s5_dropped_reg;
  reg [ STEP_W-1:0] s5_erle_step_reg;
  reg [ STEP_W-1:0] s5_erle_last_reg;

  always @(posedge clk) begin
    if (advance) begin
      s5_channel_reg   <= s4_channel_reg;
      s5_lx_reg        <= s4_lx_reg;
      s5_lz_reg        <= s4_lz_reg;
      s5_lef_reg       <= s4_lef_reg;
      s5_leb_reg       <= s4_leb_reg;
      s5_c1_reg        <= s4_c1;
      s5_c2_reg        <= s4_c2;
      s5_c3_raw_reg    <= s4_c3_raw_reg;
      s5_urgent_reg    <= s4_urgent;
      s5_active_reg    <= s4_active_reg;
      s5_end_reg       <= s4_end_reg;
      s5_bad_reg       <= s4_bad_reg;
      s5_path_reg      <= s4_path_reg;
      s5_hang_left_reg <= s4_hang_left_reg;
      s5_hang_was_reg  <= s4_hang_was_reg;
      s5_count_reg     <= s4_count_reg;
      s5_slot_reg      <= s4_slot_reg;
      s5_cfg_reg       <= s4_cfg_reg;
      s5_dropped_reg   <= s4_dropped_reg || s4_frame_drop;
      s5_erle_step_reg <= s4_erle_step;
      s5_erle_last_reg <= s4_erle_last_reg;
    end
  end

  wire s5_enable = s5_cfg_reg[CFG_ENABLE];
  wire [COUNT_W-1:0] s5_d = s5_cfg_reg[CFG_D_LSB+:COUNT_W];
  wire              s5_qualify = !s5_bad_reg && s5_c1_reg && s5_c2_reg && s5_c3_raw_reg &&
                                 (s5_hang_left_reg == {HANG_W{1'b0}}) && !s5_dropped_reg;
  wire [COUNT_W:0] s5_count_inc = {1'b0, s5_count_reg} + 1'b1;
  wire s5_xfer = s5_end_reg && s5_qualify && (s5_count_inc >= {1'b0, s5_d});
  wire [HANG_W-1:0] s5_hang_down = (s5_hang_left_reg == {HANG_W{1'b0}}) ? {HANG_W{1'b0}} :
                                   s5_hang_left_reg - 1'b1;
  wire s5_hang_start = s5_end_reg && s5_enable && !s5_c3_raw_reg;

  wire [ COUNT_W-1:0] s5_count_next = !s5_end_reg ? s5_count_reg :
                                  (s5_qualify && !s5_xfer) ? s5_count_inc[COUNT_W-1:0] : {COUNT_W{1'b0}};
  wire [HANG_W-1:0] s5_hang_next = s5_hang_start ? s5_cfg_reg[CFG_HANG_LSB+:HANG_W] : s5_hang_down;
  wire s5_hang_now = (s5_hang_next != {HANG_W{1'b0}});
  wire s5_hang_change = (s5_hang_now != s5_hang_was_reg);
  wire s5_interval = s5_end_reg && s5_enable;
  wire [4*SUM_W-1:0] s5_sums_next = s5_end_reg ? {(4 * SUM_W) {1'b0}} :
                                    {s5_leb_reg, s5_lef_reg, s5_lz_reg, s5_lx_reg};
  wire s5_erle_update = s5_interval && s5_active_reg && !s5_bad_reg;
  wire [STEP_W-1:0] s5_erle_last_next = s5_erle_update ? s5_erle_step_reg : s5_erle_last_reg;

  assign state_pass_data = {
    !s5_end_reg && s5_dropped_reg,
    s5_erle_last_next,
    s5_path_reg,
    s5_cfg_reg[CFG_MSEL_LSB+:2],
    s5_end_reg,
    !s5_end_reg && s5_bad_reg,
    s5_hang_next,
    s5_count_next,
    s5_sums_next
  };
  assign slot_pass_data = {1'b0, s5_slot_reg};

  // Five cycles after the read, so always in the other bank
  assign pass_write = s5_valid_reg && advance;
  assign write_channel = init_valid ? init_index : s5_channel_reg;

  // ---------------------------------------------------------------------------
  // ERL and ERLE, ready in stage 8
  // ---------------------------------------------------------------------------
  wire [15:0] s8_erl;
  wire [15:0] s8_erle;

  slec_xfer_db #(
      .SUM_W(SUM_W)
  ) u_db (
      .clk     (clk),
      .advance (advance),
      .level_x (s3_lx_reg),
      .level_z (s3_lz_reg),
      .level_ef(s3_lef_reg),
      .erl     (s8_erl),
      .erle    (s8_erle)
  );

  // ---------------------------------------------------------------------------
  // Stages 6 to 8: record fields
  // ---------------------------------------------------------------------------
  reg                    s6_valid_reg;
  reg [        CH_W-1:0] s6_channel_reg;
  reg                    s6_record_reg;
  reg                    s6_interval_reg;
  reg                    s6_hang_change_reg;
  reg                    s6_hang_reg;
  reg                    s6_xfer_reg;
  reg                    s6_urgent_reg;
  reg                    s6_active_reg;
  reg [        SL_W-1:0] s6_slot_reg;
  reg [`SLEC_TAIL_W-1:0] s6_tail_reg;

  always @(posedge clk) begin
    if (advance) begin
      s6_channel_reg <= s5_channel_reg;
      s6_record_reg  <= s5_interval || s5_hang_change;
      s6_interval_reg <= s5_interval;
      s6_hang_change_reg <= s5_hang_change;
      s6_hang_reg    <= s5_hang_now;
      s6_xfer_reg    <= s5_xfer;
      s6_urgent_reg  <= s5_urgent_reg;
      s6_active_reg  <= s5_active_reg;
      s6_slot_reg    <= s5_slot_reg[SL_W-1:0];
      s6_tail_reg    <= s5_cfg_reg[CFG_TAIL_LSB+:`SLEC_TAIL_W];
    end
  end

  reg                    s7_valid_reg;
  reg [        CH_W-1:0] s7_channel_reg;
  reg                    s7_record_reg;
  reg                    s7_interval_reg;
  reg                    s7_hang_change_reg;
  reg                    s7_hang_reg;
  reg                    s7_xfer_reg;
  reg                    s7_urgent_reg;
  reg                    s7_active_reg;
  reg [        SL_W-1:0] s7_slot_reg;
  reg [`SLEC_TAIL_W-1:0] s7_tail_reg;

  always @(posedge clk) begin
    if (advance) begin
      s7_channel_reg <= s6_channel_reg;
      s7_record_reg  <= s6_record_reg;
      s7_interval_reg <= s6_interval_reg;
      s7_hang_change_reg   <= s6_hang_change_reg;
      s7_hang_reg    <= s6_hang_reg;
      s7_xfer_reg    <= s6_xfer_reg;
      s7_urgent_reg  <= s6_urgent_reg;
      s7_active_reg  <= s6_active_reg;
      s7_slot_reg    <= s6_slot_reg;
      s7_tail_reg    <= s6_tail_reg;
    end
  end

  reg                    s8_valid_reg;
  reg [        CH_W-1:0] s8_channel_reg;
  reg                    s8_record_reg;
  reg                    s8_interval_reg;
  reg                    s8_hang_change_reg;
  reg                    s8_hang_reg;
  reg                    s8_xfer_reg;
  reg                    s8_urgent_reg;
  reg                    s8_active_reg;
  reg [        SL_W-1:0] s8_slot_reg;
  reg [`SLEC_TAIL_W-1:0] s8_tail_reg;

  always @(posedge clk) begin
    if (advance) begin
      s8_channel_reg <= s7_channel_reg;
      s8_record_reg  <= s7_record_reg;
      s8_interval_reg <= s7_interval_reg;
      s8_hang_change_reg   <= s7_hang_change_reg;
      s8_hang_reg    <= s7_hang_reg;
      s8_xfer_reg    <= s7_xfer_reg;
      s8_urgent_reg  <= s7_urgent_reg;
      s8_active_reg  <= s7_active_reg;
      s8_slot_reg    <= s7_slot_reg;
      s8_tail_reg    <= s7_tail_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage valid bits and stall
  // ---------------------------------------------------------------------------
  wire out_full;
  wire record_push = s8_valid_reg && s8_record_reg;

  assign advance = !(record_push && out_full);
  assign pipe_busy = s1_valid_reg || s2_valid_reg || s3_valid_reg || s4_valid_reg ||
                     s5_valid_reg || s6_valid_reg || s7_valid_reg || s8_valid_reg;

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      s1_valid_reg   <= 1'b0;
      s1_channel_reg <= {CH_W{1'b0}};
      s2_valid_reg   <= 1'b0;
      s3_valid_reg   <= 1'b0;
      s4_valid_reg   <= 1'b0;
      s5_valid_reg   <= 1'b0;
      s6_valid_reg   <= 1'b0;
      s7_valid_reg   <= 1'b0;
      s8_valid_reg   <= 1'b0;
    end else if (advance) begin
      s1_valid_reg   <= issue_active_reg;
      s1_channel_reg <= issue_channel_reg;
      s2_valid_reg   <= s1_valid_reg;
      s3_valid_reg   <= s2_valid_reg;
      s4_valid_reg   <= s3_valid_reg;
      s5_valid_reg   <= s4_valid_reg;
      s6_valid_reg   <= s5_valid_reg;
      s7_valid_reg   <= s6_valid_reg;
      s8_valid_reg   <= s7_valid_reg;
    end
  end

  // ===========================================================================
  // Output queue and ports
  // ===========================================================================
  slec_xfer_out #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_SLOTS   (NUM_SLOTS),
      .CH_W        (CH_W),
      .SL_W        (SL_W)
  ) u_out (
      .clk             (clk),
      .rst_n           (rst_n_local[RESET_OUT]),
      .push            (record_push && advance),
      .push_channel    (s8_channel_reg),
      .push_slot       (s8_slot_reg),
      .push_tail       (s8_tail_reg),
      .push_interval   (s8_interval_reg),
      .push_hang_change(s8_hang_change_reg),
      .push_hang       (s8_hang_reg),
      .push_xfer       (s8_xfer_reg),
      .push_urgent     (s8_urgent_reg),
      .push_active     (s8_active_reg),
      .push_erl        (s8_erl),
      .push_erle       (s8_erle),
      .full            (out_full),
      .empty           (out_empty),
      .xfer_req_valid  (xfer_req_valid),
      .xfer_req_ready  (xfer_req_ready),
      .xfer_req_channel(xfer_req_channel),
      .xfer_req_slot   (xfer_req_slot),
      .xfer_req_tail   (xfer_req_tail),
      .cls_valid       (cls_valid),
      .cls_ready       (cls_ready),
      .cls_channel     (cls_channel),
      .cls_urgent      (cls_urgent),
      .cls_active      (cls_active),
      .stat_valid      (stat_valid),
      .stat_ready      (stat_ready),
      .stat_channel    (stat_channel),
      .stat_id         (stat_id),
      .stat_value      (stat_value)
  );

endmodule
