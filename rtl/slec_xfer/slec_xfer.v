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
    // Only the transfer fields, ENABLE, INHIBIT and TAIL are kept
    input wire [`SLEC_CFG_W-1:0] apply_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input wire                   apply_new_call,
    input wire                   apply_tail_change,

    input  wire seq_boundary_start,
    input  wire seq_frame_lost,
    output wire xfer_done,

    input wire                     ingress_fst_valid,
    input wire [         CH_W-1:0] ingress_fst_channel,
    input wire [`SLEC_LEVEL_W-1:0] ingress_fst_x_level,
    input wire [`SLEC_LEVEL_W-1:0] ingress_fst_z_level,
    input wire                     fg_fst_valid,
    input wire [         CH_W-1:0] fg_fst_channel,
    input wire [`SLEC_LEVEL_W-1:0] fg_fst_level,
    input wire                     bg_fst_valid,
    input wire [         CH_W-1:0] bg_fst_channel,
    input wire [`SLEC_LEVEL_W-1:0] bg_fst_level,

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

    output wire                       cls_valid,
    input  wire                       cls_ready,
    output wire [           CH_W-1:0] cls_channel,
    output wire [`SLEC_CLS_SRC_W-1:0] cls_source,
    output wire                       cls_urgent,
    output wire                       cls_active,

    output wire                       stat_valid,
    input  wire                       stat_ready,
    output wire [           CH_W-1:0] stat_channel,
    output wire [`SLEC_STAT_ID_W-1:0] stat_id,
    output wire [               31:0] stat_value,

    output wire                     ev_valid,
    input  wire                     ev_ready,
    output wire [`SLEC_TUSER_W-1:0] ev_channel,
    output wire                     ev_stream,
    output wire [   `SLEC_EV_W-1:0] ev_code
);

  // ===========================================================================
  // Widths and word layouts
  // ===========================================================================
  localparam LEVEL_W = `SLEC_LEVEL_W;
  localparam SUM_W = 28;
  localparam CNT_W = 4;
  localparam HANG_W = 10;
  localparam FRAME_W = 6;
  localparam PROD_W = SUM_W + 8;

  // Configuration word
  localparam CF_ENABLE = 0;
  localparam CF_INHIBIT = 1;
  localparam CF_TAIL_LSB = 2;
  localparam CF_THETA_LSB = CF_TAIL_LSB + `SLEC_TAIL_W;
  localparam CF_GAMMA_LSB = CF_THETA_LSB + 8;
  localparam CF_MSEL_LSB = CF_GAMMA_LSB + 8;
  localparam CF_D_LSB = CF_MSEL_LSB + 2;
  localparam CF_HANG_LSB = CF_D_LSB + CNT_W;
  localparam CF_ERLE_LSB = CF_HANG_LSB + HANG_W;
  localparam CF_TC = CF_ERLE_LSB + 8;
  localparam CFG_W = CF_TC + 1;

  // Interval state word
  localparam ST_LX_LSB = 0;
  localparam ST_LZ_LSB = SUM_W;
  localparam ST_LEF_LSB = 2 * SUM_W;
  localparam ST_LEB_LSB = 3 * SUM_W;
  localparam ST_CNT_LSB = 4 * SUM_W;
  localparam ST_HG_LSB = ST_CNT_LSB + CNT_W;
  localparam ST_SP = ST_HG_LSB + HANG_W;
  localparam ST_FIRST = ST_SP + 1;
  localparam ST_MR_LSB = ST_FIRST + 1;
  localparam STATE_W = ST_MR_LSB + 2;

  // Slot word
  localparam SW_HOLD = SL_W;
  localparam SW_CHG = SL_W + 1;
  localparam SLOTW_W = SL_W + 2;

  localparam [STATE_W-1:0] STATE_INIT = {{(STATE_W - 1) {1'b0}}, 1'b1} << ST_SP;
  localparam [CH_W-1:0] LAST_CHANNEL = {CH_W{1'b1}};

  // ===========================================================================
  // Pass control
  // ===========================================================================
  reg                busy_reg;
  reg                issue_active_reg;
  reg  [   CH_W-1:0] issue_channel_reg;
  reg                lost_reg;
  reg  [FRAME_W-1:0] frame_reg;
  reg                done_reg;

  wire               advance;
  wire               pass_read = issue_active_reg && advance;
  wire               pass_write;
  wire               pipe_busy;
  wire               out_empty;
  wire               pass_finish = busy_reg && !issue_active_reg && !pipe_busy && out_empty;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg          <= 1'b0;
      issue_active_reg  <= 1'b0;
      issue_channel_reg <= {CH_W{1'b0}};
      lost_reg          <= 1'b0;
      frame_reg         <= {FRAME_W{1'b0}};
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
  wire [     CH_W-1:0] write_channel;

  // Frame levels of the period
  wire [2*LEVEL_W-1:0] fxz_rdata;
  wire [  LEVEL_W-1:0] fef_rdata;
  wire [  LEVEL_W-1:0] feb_rdata;
  wire                 clear_write = init_valid || pass_write;

  slec_xfer_bank #(
      .WIDTH       (2 * LEVEL_W),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CH_W        (CH_W)
  ) u_fxz (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(pass_read),
      .rd_channel(issue_channel_reg),
      .wr_en(clear_write || ingress_fst_valid),
      .wr_channel(clear_write ? write_channel : ingress_fst_channel),
      .wr_data(clear_write ? {(2 * LEVEL_W) {1'b0}} : {ingress_fst_z_level, ingress_fst_x_level}),
      .rd_data(fxz_rdata)
  );

  slec_xfer_bank #(
      .WIDTH       (LEVEL_W),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CH_W        (CH_W)
  ) u_fef (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (pass_read),
      .rd_channel(issue_channel_reg),
      .wr_en     (clear_write || fg_fst_valid),
      .wr_channel(clear_write ? write_channel : fg_fst_channel),
      .wr_data   (clear_write ? {LEVEL_W{1'b0}} : fg_fst_level),
      .rd_data   (fef_rdata)
  );

  slec_xfer_bank #(
      .WIDTH       (LEVEL_W),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CH_W        (CH_W)
  ) u_feb (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (pass_read),
      .rd_channel(issue_channel_reg),
      .wr_en     (clear_write || bg_fst_valid),
      .wr_channel(clear_write ? write_channel : bg_fst_channel),
      .wr_data   (clear_write ? {LEVEL_W{1'b0}} : bg_fst_level),
      .rd_data   (feb_rdata)
  );

  // New-call flags
  wire nc_rdata;

  slec_xfer_bank #(
      .WIDTH       (1),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CH_W        (CH_W)
  ) u_nc (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (pass_read),
      .rd_channel(issue_channel_reg),
      .wr_en     (clear_write || (apply_valid && apply_new_call)),
      .wr_channel(clear_write ? write_channel : apply_channel),
      .wr_data   (!clear_write),
      .rd_data   (nc_rdata)
  );

  // Slot held and change bits
  wire [SLOTW_W-1:0] slot_rdata;
  wire [SLOTW_W-1:0] slot_pass_data;
  wire [SLOTW_W-1:0] slot_write_data = init_valid ? {SLOTW_W{1'b0}} :
                                       pass_write ? slot_pass_data :
                                       grant_valid ? {2'b11, grant_slot} : {2'b10, release_slot};

  slec_xfer_bank #(
      .WIDTH       (SLOTW_W),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CH_W        (CH_W)
  ) u_slot (
      .clk       (clk),
      .rst_n     (rst_n),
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
      .rst_n     (rst_n),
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

  assign apply_word[CF_ENABLE]                 = apply_cfg[`SLEC_CFG_ENABLE];
  assign apply_word[CF_INHIBIT]                = apply_cfg[`SLEC_CFG_INHIBIT];
  assign apply_word[CF_TAIL_LSB+:`SLEC_TAIL_W] = apply_cfg[`SLEC_CFG_TAIL_MSB:`SLEC_CFG_TAIL_LSB];
  assign apply_word[CF_THETA_LSB+:8]           = apply_cfg[`SLEC_CFG_THETA_MSB:`SLEC_CFG_THETA_LSB];
  assign apply_word[CF_GAMMA_LSB+:8]           = apply_cfg[`SLEC_CFG_GAMMA_MSB:`SLEC_CFG_GAMMA_LSB];
  assign apply_word[CF_MSEL_LSB+:2]            = apply_cfg[`SLEC_CFG_MSEL_MSB:`SLEC_CFG_MSEL_LSB];
  assign apply_word[CF_D_LSB+:CNT_W]           = apply_cfg[`SLEC_CFG_D_MSB:`SLEC_CFG_D_LSB];
  assign apply_word[CF_HANG_LSB+:HANG_W]       = apply_cfg[`SLEC_CFG_HANG_MSB:`SLEC_CFG_HANG_LSB];
  assign apply_word[CF_ERLE_LSB+:8]            = apply_cfg[`SLEC_CFG_ERLE_MSB:`SLEC_CFG_ERLE_LSB];
  assign apply_word[CF_TC]                     = apply_tail_change;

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
  reg                 s1_valid_reg;
  reg [     CH_W-1:0] s1_channel_reg;

  // ---------------------------------------------------------------------------
  // Stage 2: registered RAM words, interval sums
  // ---------------------------------------------------------------------------
  reg                 s2_valid_reg;
  reg [     CH_W-1:0] s2_channel_reg;
  reg [2*LEVEL_W-1:0] s2_fxz_reg;
  reg [  LEVEL_W-1:0] s2_fef_reg;
  reg [  LEVEL_W-1:0] s2_feb_reg;
  reg                 s2_nc_reg;
  reg [  SLOTW_W-1:0] s2_slot_reg;
  reg [  STATE_W-1:0] s2_state_reg;
  reg [    CFG_W-1:0] s2_cfg_reg;

  always @(posedge clk) begin
    if (advance) begin
      s2_channel_reg <= s1_channel_reg;
      s2_fxz_reg     <= fxz_rdata;
      s2_fef_reg     <= fef_rdata;
      s2_feb_reg     <= feb_rdata;
      s2_nc_reg      <= nc_rdata;
      s2_slot_reg    <= slot_rdata;
      s2_state_reg   <= state_rdata;
      s2_cfg_reg     <= cfg_rdata;
    end
  end

  wire [1:0] s2_msel = s2_cfg_reg[CF_MSEL_LSB+:2];
  wire s2_hold = s2_slot_reg[SW_HOLD];
  wire s2_first = s2_state_reg[ST_FIRST];

  wire [SUM_W-1:0] s2_base_lx = s2_nc_reg ? {SUM_W{1'b0}} : s2_state_reg[ST_LX_LSB+:SUM_W];
  wire [SUM_W-1:0] s2_base_lz = s2_nc_reg ? {SUM_W{1'b0}} : s2_state_reg[ST_LZ_LSB+:SUM_W];
  wire [SUM_W-1:0] s2_base_lef = s2_nc_reg ? {SUM_W{1'b0}} : s2_state_reg[ST_LEF_LSB+:SUM_W];
  wire [SUM_W-1:0] s2_base_leb = s2_nc_reg ? {SUM_W{1'b0}} : s2_state_reg[ST_LEB_LSB+:SUM_W];

  wire [SUM_W-1:0] s2_lx = s2_base_lx + {{(SUM_W - LEVEL_W) {1'b0}}, s2_fxz_reg[0+:LEVEL_W]};
  wire [SUM_W-1:0] s2_lz = s2_base_lz + {{(SUM_W - LEVEL_W) {1'b0}}, s2_fxz_reg[LEVEL_W+:LEVEL_W]};
  wire [SUM_W-1:0] s2_lef = s2_base_lef + {{(SUM_W - LEVEL_W) {1'b0}}, s2_fef_reg};
  wire [SUM_W-1:0] s2_leb = s2_base_leb + {{(SUM_W - LEVEL_W) {1'b0}}, s2_feb_reg};

  wire [HANG_W-1:0] s2_hang_left = s2_nc_reg ? {HANG_W{1'b0}} : s2_state_reg[ST_HG_LSB+:HANG_W];

  // Staggered interval end
  // verilator lint_off UNUSEDSIGNAL
  // Only the low bits of the channel set its phase
  wire [CH_W+FRAME_W-1:0] s2_channel_wide = {{FRAME_W{1'b0}}, s2_channel_reg};
  // verilator lint_on UNUSEDSIGNAL
  wire [FRAME_W-1:0] s2_phase = frame_reg + s2_channel_wide[FRAME_W-1:0];
  reg s2_end;

  always @(*) begin
    case (s2_msel)
      2'd0:    s2_end = (s2_phase[2:0] == 3'd0);
      2'd1:    s2_end = (s2_phase[3:0] == 4'd0);
      2'd2:    s2_end = (s2_phase[4:0] == 5'd0);
      default: s2_end = (s2_phase[5:0] == 6'd0);
    endcase
  end

  wire s2_bad = s2_state_reg[ST_SP] || s2_nc_reg || s2_cfg_reg[CF_TC] || lost_reg ||
                !s2_cfg_reg[CF_ENABLE] || s2_cfg_reg[CF_INHIBIT] ||
                (s2_msel != s2_state_reg[ST_MR_LSB+:2]) || !s2_hold ||
                (s2_slot_reg[SW_CHG] && !s2_first);

  // ---------------------------------------------------------------------------
  // Stage 3: products and the third condition
  // ---------------------------------------------------------------------------
  reg s3_valid_reg;
  reg [CH_W-1:0] s3_channel_reg;
  reg [SUM_W-1:0] s3_lx_reg;
  reg [SUM_W-1:0] s3_lz_reg;
  reg [SUM_W-1:0] s3_lef_reg;
  reg [SUM_W-1:0] s3_leb_reg;
  reg s3_end_reg;
  reg s3_bad_reg;
  reg [HANG_W-1:0] s3_hang_left_reg;
  reg [CNT_W-1:0] s3_cnt_reg;
  reg [SL_W:0] s3_slot_reg;
  reg [CFG_W-1:0] s3_cfg_reg;

  always @(posedge clk) begin
    if (advance) begin
      s3_channel_reg   <= s2_channel_reg;
      s3_lx_reg        <= s2_lx;
      s3_lz_reg        <= s2_lz;
      s3_lef_reg       <= s2_lef;
      s3_leb_reg       <= s2_leb;
      s3_end_reg       <= s2_end;
      s3_bad_reg       <= s2_bad;
      s3_hang_left_reg <= s2_hang_left;
      s3_cnt_reg       <= s2_state_reg[ST_CNT_LSB+:CNT_W];
      s3_slot_reg      <= s2_slot_reg[SL_W:0];
      s3_cfg_reg       <= s2_cfg_reg;
    end
  end

  wire [       1:0] s3_msel = s3_cfg_reg[CF_MSEL_LSB+:2];
  wire [PROD_W-1:0] s3_theta_lef = s3_cfg_reg[CF_THETA_LSB+:8] * s3_lef_reg;
  wire [PROD_W-1:0] s3_gamma_lz = s3_cfg_reg[CF_GAMMA_LSB+:8] * s3_lz_reg;
  wire [PROD_W-1:0] s3_erle_lef = s3_cfg_reg[CF_ERLE_LSB+:8] * s3_lef_reg;
  wire              s3_c3_raw = (s3_lz_reg < s3_lx_reg);
  reg               s3_active;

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
  reg              s4_valid_reg;
  reg [  CH_W-1:0] s4_channel_reg;
  reg [ SUM_W-1:0] s4_lx_reg;
  reg [ SUM_W-1:0] s4_lz_reg;
  reg [ SUM_W-1:0] s4_lef_reg;
  reg [ SUM_W-1:0] s4_leb_reg;
  reg [PROD_W-1:0] s4_theta_lef_reg;
  reg [PROD_W-1:0] s4_gamma_lz_reg;
  reg [PROD_W-1:0] s4_erle_lef_reg;
  reg              s4_c3_raw_reg;
  reg              s4_active_reg;
  reg              s4_end_reg;
  reg              s4_bad_reg;
  reg [HANG_W-1:0] s4_hang_left_reg;
  reg [ CNT_W-1:0] s4_cnt_reg;
  reg [    SL_W:0] s4_slot_reg;
  reg [ CFG_W-1:0] s4_cfg_reg;

  always @(posedge clk) begin
    if (advance) begin
      s4_channel_reg   <= s3_channel_reg;
      s4_lx_reg        <= s3_lx_reg;
      s4_lz_reg        <= s3_lz_reg;
      s4_lef_reg       <= s3_lef_reg;
      s4_leb_reg       <= s3_leb_reg;
      s4_theta_lef_reg <= s3_theta_lef;
      s4_gamma_lz_reg  <= s3_gamma_lz;
      s4_erle_lef_reg  <= s3_erle_lef;
      s4_c3_raw_reg    <= s3_c3_raw;
      s4_active_reg    <= s3_active;
      s4_end_reg       <= s3_end_reg;
      s4_bad_reg       <= s3_bad_reg;
      s4_hang_left_reg <= s3_hang_left_reg;
      s4_cnt_reg       <= s3_cnt_reg;
      s4_slot_reg      <= s3_slot_reg;
      s4_cfg_reg       <= s3_cfg_reg;
    end
  end

  wire [PROD_W-1:0] s4_leb_scaled = {s4_leb_reg, 8'd0};
  wire [PROD_W-1:0] s4_lz_wide = {8'd0, s4_lz_reg};
  wire              s4_c1 = (s4_leb_scaled < s4_theta_lef_reg);
  wire              s4_c2 = (s4_leb_scaled < s4_gamma_lz_reg);
  wire              s4_urgent = s4_active_reg && (s4_lz_wide < s4_erle_lef_reg);

  // ---------------------------------------------------------------------------
  // Stage 5: qualification, count, hangover and write-back
  // ---------------------------------------------------------------------------
  reg               s5_valid_reg;
  reg  [  CH_W-1:0] s5_channel_reg;
  reg  [ SUM_W-1:0] s5_lx_reg;
  reg  [ SUM_W-1:0] s5_lz_reg;
  reg  [ SUM_W-1:0] s5_lef_reg;
  reg  [ SUM_W-1:0] s5_leb_reg;
  reg               s5_c1_reg;
  reg               s5_c2_reg;
  reg               s5_c3_raw_reg;
  reg               s5_urgent_reg;
  reg               s5_active_reg;
  reg               s5_end_reg;
  reg               s5_bad_reg;
  reg  [HANG_W-1:0] s5_hang_left_reg;
  reg  [ CNT_W-1:0] s5_cnt_reg;
  reg  [    SL_W:0] s5_slot_reg;
  reg  [ CFG_W-1:0] s5_cfg_reg;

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
      s5_hang_left_reg <= s4_hang_left_reg;
      s5_cnt_reg       <= s4_cnt_reg;
      s5_slot_reg      <= s4_slot_reg;
      s5_cfg_reg       <= s4_cfg_reg;
    end
  end

  wire s5_enable = s5_cfg_reg[CF_ENABLE];
  wire [CNT_W-1:0] s5_d = s5_cfg_reg[CF_D_LSB+:CNT_W];
  wire              s5_qualify = !s5_bad_reg && s5_c1_reg && s5_c2_reg && s5_c3_raw_reg &&
                                 (s5_hang_left_reg == {HANG_W{1'b0}});
  wire [CNT_W:0] s5_cnt_inc = {1'b0, s5_cnt_reg} + 1'b1;
  wire s5_xfer = s5_end_reg && s5_qualify && (s5_cnt_inc >= {1'b0, s5_d});
  wire [HANG_W-1:0] s5_hang_down = (s5_hang_left_reg == {HANG_W{1'b0}}) ? {HANG_W{1'b0}} :
                                   s5_hang_left_reg - 1'b1;
  wire s5_hang_start = s5_end_reg && s5_enable && !s5_c3_raw_reg;

  wire [ CNT_W-1:0] s5_cnt_next = !s5_end_reg ? s5_cnt_reg :
                                  (s5_qualify && !s5_xfer) ? s5_cnt_inc[CNT_W-1:0] : {CNT_W{1'b0}};
  wire [HANG_W-1:0] s5_hang_next = s5_hang_start ? s5_cfg_reg[CF_HANG_LSB+:HANG_W] : s5_hang_down;
  wire [4*SUM_W-1:0] s5_sums_next = s5_end_reg ? {(4 * SUM_W) {1'b0}} :
                                    {s5_leb_reg, s5_lef_reg, s5_lz_reg, s5_lx_reg};

  assign state_pass_data = {
    s5_cfg_reg[CF_MSEL_LSB+:2],
    s5_end_reg,
    !s5_end_reg && s5_bad_reg,
    s5_hang_next,
    s5_cnt_next,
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
  reg                    s6_xfer_reg;
  reg                    s6_urgent_reg;
  reg                    s6_active_reg;
  reg [        SL_W-1:0] s6_slot_reg;
  reg [`SLEC_TAIL_W-1:0] s6_tail_reg;

  always @(posedge clk) begin
    if (advance) begin
      s6_channel_reg <= s5_channel_reg;
      s6_record_reg  <= s5_end_reg && s5_enable;
      s6_xfer_reg    <= s5_xfer;
      s6_urgent_reg  <= s5_urgent_reg;
      s6_active_reg  <= s5_active_reg;
      s6_slot_reg    <= s5_slot_reg[SL_W-1:0];
      s6_tail_reg    <= s5_cfg_reg[CF_TAIL_LSB+:`SLEC_TAIL_W];
    end
  end

  reg                    s7_valid_reg;
  reg [        CH_W-1:0] s7_channel_reg;
  reg                    s7_record_reg;
  reg                    s7_xfer_reg;
  reg                    s7_urgent_reg;
  reg                    s7_active_reg;
  reg [        SL_W-1:0] s7_slot_reg;
  reg [`SLEC_TAIL_W-1:0] s7_tail_reg;

  always @(posedge clk) begin
    if (advance) begin
      s7_channel_reg <= s6_channel_reg;
      s7_record_reg  <= s6_record_reg;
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
  reg                    s8_xfer_reg;
  reg                    s8_urgent_reg;
  reg                    s8_active_reg;
  reg [        SL_W-1:0] s8_slot_reg;
  reg [`SLEC_TAIL_W-1:0] s8_tail_reg;

  always @(posedge clk) begin
    if (advance) begin
      s8_channel_reg <= s7_channel_reg;
      s8_record_reg  <= s7_record_reg;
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
    if (!rst_n) begin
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
      .rst_n           (rst_n),
      .push            (record_push && advance),
      .push_channel    (s8_channel_reg),
      .push_slot       (s8_slot_reg),
      .push_tail       (s8_tail_reg),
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
      .cls_source      (cls_source),
      .cls_urgent      (cls_urgent),
      .cls_active      (cls_active),
      .stat_valid      (stat_valid),
      .stat_ready      (stat_ready),
      .stat_channel    (stat_channel),
      .stat_id         (stat_id),
      .stat_value      (stat_value),
      .ev_valid        (ev_valid),
      .ev_ready        (ev_ready),
      .ev_channel      (ev_channel),
      .ev_stream       (ev_stream),
      .ev_code         (ev_code)
  );

endmodule
