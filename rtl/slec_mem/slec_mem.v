// =============================================================================
// slec_mem.v
// Model memories, arbitration, validity flags and readback
// =============================================================================

`include "slec_defs.vh"

module slec_mem #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_TAPS     = 1024,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS)
) (
    input wire clk,
    input wire rst_n,

    input wire                     init_valid,
    input wire [         CH_W-1:0] init_index,
    input wire [`SLEC_PHASE_W-1:0] seq_phase,

    input wire                   apply_valid,
    input wire [       CH_W-1:0] apply_channel,
    // verilator lint_off UNUSEDSIGNAL
    // Only ENABLE and TAIL of the configuration are kept here.
    input wire [`SLEC_CFG_W-1:0] apply_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input wire                   apply_new_call,
    input wire                   apply_tail_change,

    input  wire                         hist_wr_valid,
    output wire                         hist_wr_ready,
    input  wire [             CH_W-1:0] hist_wr_channel,
    input  wire [`SLEC_HIST_WORD_W-1:0] hist_wr_data,
    input  wire                         hist_advance,

    input  wire            fg_fgv_req_valid,
    input  wire [CH_W-1:0] fg_fgv_req_channel,
    output wire            fg_fgv_rsp_valid,
    output wire            fg_fgv_rsp_set,

    input  wire                       fg_coef_req_valid,
    input  wire [           CH_W-1:0] fg_coef_req_channel,
    // verilator lint_off UNUSEDSIGNAL
    // Word bits above the build's tail are unused at reduced sizes.
    input  wire [                5:0] fg_coef_req_word,
    // verilator lint_on UNUSEDSIGNAL
    output wire                       fg_coef_rsp_valid,
    output wire [`SLEC_FG_WORD_W-1:0] fg_coef_rsp_data,

    input  wire                         fg_hist_req_valid,
    input  wire [             CH_W-1:0] fg_hist_req_channel,
    input  wire [      `SLEC_LAG_W-1:0] fg_hist_req_lag,
    output wire                         fg_hist_rsp_valid,
    output wire [`SLEC_HIST_WORD_W-1:0] fg_hist_rsp_data,

    input  wire                         bg_hist_req_valid,
    output wire                         bg_hist_req_ready,
    input  wire [             CH_W-1:0] bg_hist_req_channel,
    input  wire [      `SLEC_LAG_W-1:0] bg_hist_req_lag,
    output wire                         bg_hist_rsp_valid,
    output wire [`SLEC_HIST_WORD_W-1:0] bg_hist_rsp_data,

    input  wire                       bg_coef_rd_req_valid,
    input  wire [           SL_W-1:0] bg_coef_rd_req_slot,
    // verilator lint_off UNUSEDSIGNAL
    // Word bits above the build's tail are unused at reduced sizes.
    input  wire [                5:0] bg_coef_rd_req_word,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                       bg_coef_rd_req_warm,
    input  wire [           CH_W-1:0] bg_coef_rd_req_channel,
    output wire                       bg_coef_rd_rsp_valid,
    output wire [`SLEC_BG_WORD_W-1:0] bg_coef_rd_rsp_data,

    input wire                       bg_coef_wr_valid,
    input wire [           SL_W-1:0] bg_coef_wr_slot,
    // verilator lint_off UNUSEDSIGNAL
    // Word bits above the build's tail are unused at reduced sizes.
    input wire [                5:0] bg_coef_wr_word,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`SLEC_BG_WORD_W-1:0] bg_coef_wr_data,
    input wire                       bg_coef_wr_park,
    input wire [           CH_W-1:0] bg_coef_wr_channel,
    input wire                       bg_bgv_set_valid,
    input wire [           SL_W-1:0] bg_bgv_set_slot,
    input wire                       bg_parkv_set_valid,
    input wire [           CH_W-1:0] bg_parkv_set_channel,
    input wire                       bgv_clr_valid,
    input wire [           SL_W-1:0] bgv_clr_slot,
    input wire                       parkv_clr_valid,
    input wire [           CH_W-1:0] parkv_clr_channel,

    input  wire                    copy_cmd_valid,
    output wire                    copy_cmd_ready,
    input  wire [`SLEC_COPY_W-1:0] copy_cmd_kind,
    input  wire [        CH_W-1:0] copy_cmd_channel,
    input  wire [        SL_W-1:0] copy_cmd_slot,
    input  wire [`SLEC_TAIL_W-1:0] copy_cmd_tail,
    output wire                    copy_done,
    output wire                    copy_idle,

    input  wire                       rb_req_valid,
    output wire                       rb_req_ready,
    input  wire [`SLEC_RB_KIND_W-1:0] rb_req_kind,
    input  wire [                8:0] rb_req_index,
    input  wire [`SLEC_RB_ELEM_W-1:0] rb_req_element,
    output wire                       rb_rsp_valid,
    output wire [`SLEC_RB_DATA_W-1:0] rb_rsp_data,

    output wire                       mem_stat_valid,
    input  wire                       mem_stat_ready,
    output wire [           CH_W-1:0] mem_stat_channel,
    output wire [`SLEC_STAT_ID_W-1:0] mem_stat_id,
    output wire [               31:0] mem_stat_value
);

  // ---------------------------------------------------------------------------
  // Reset stage
  // ---------------------------------------------------------------------------
  localparam RESET_UNIT = 0;
  localparam RESET_FLAGS = 1;
  localparam RESET_COPY = 2;
  localparam RESET_RB = 3;
  localparam RESET_COPIES = 4;

  wire [RESET_COPIES-1:0] rst_n_local;

  slec_reset_stage #(
      .COPIES(RESET_COPIES)
  ) u_reset_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_n_local(rst_n_local)
  );

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam FG_WORDS = NUM_TAPS / `SLEC_WORD_TAPS;
  localparam WORD_W = $clog2(FG_WORDS);
  localparam FG_ADDR_W = CH_W + WORD_W;
  localparam BG_ADDR_W = SL_W + WORD_W - 1;
  localparam HIST_WORDS = NUM_TAPS / `SLEC_FRAME_SAMPLES + 1;
  localparam HIST_SHIFT = $clog2(NUM_TAPS / `SLEC_FRAME_SAMPLES);
  localparam HIST_DEPTH = NUM_CHANNELS * HIST_WORDS;
  localparam HIST_ADDR_W = $clog2(HIST_DEPTH);
  localparam FILL_W = $clog2(HIST_WORDS + 1);
  localparam HEAD_W = $clog2(HIST_WORDS);
  localparam FG_W = `SLEC_FG_WORD_W;
  localparam BG_W = `SLEC_BG_WORD_W;
  localparam HIST_W = `SLEC_HIST_WORD_W;

  // The response stages below are laid out for this latency.
  localparam RAM_LATENCY = 3;

  // verilator lint_off WIDTHTRUNC
  // HIST_WORDS always fits in HEAD_W bits.
  localparam [HEAD_W-1:0] HIST_WORDS_HEAD = HIST_WORDS;
  localparam [`SLEC_LAG_W:0] HIST_WORDS_LAG = HIST_WORDS;
  // verilator lint_on WIDTHTRUNC

  // ---------------------------------------------------------------------------
  // Reset gate for the handshake ports
  // ---------------------------------------------------------------------------
  // The registered term holds the ready outputs low in the cycle after the
  // stage releases, before the unit's flops have run, and the stage term
  // covers the first cycle of a reset.
  reg  active_reg;
  wire active = active_reg && rst_n_local[RESET_UNIT];

  always @(posedge clk) begin
    active_reg <= rst_n_local[RESET_UNIT];
  end

  // ---------------------------------------------------------------------------
  // Validity flags
  // ---------------------------------------------------------------------------
  wire [             NUM_CHANNELS-1:0] fgv_bits;
  wire [             NUM_CHANNELS-1:0] parkv_bits;
  wire [      NUM_CHANNELS*FILL_W-1:0] fill_bits;
  wire [NUM_CHANNELS*`SLEC_TAIL_W-1:0] tail_bits;
  wire [                NUM_SLOTS-1:0] bgv_bits;
  wire [                   HEAD_W-1:0] head;
  wire [                   HEAD_W-1:0] head_next;
  wire                                 hist_write_fire;
  wire                                 copy_fgv_set_valid;
  wire [                     CH_W-1:0] copy_fgv_set_channel;
  wire                                 copy_bgv_clr_valid;
  wire [                     SL_W-1:0] copy_bgv_clr_slot;
  wire                                 report_valid;
  wire                                 report_fgv;
  wire                                 report_parkv;

  slec_mem_flags #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_SLOTS   (NUM_SLOTS),
      .HIST_WORDS  (HIST_WORDS),
      .CH_W        (CH_W),
      .SL_W        (SL_W),
      .FILL_W      (FILL_W),
      .HEAD_W      (HEAD_W)
  ) u_flags (
      .clk               (clk),
      .rst_n             (rst_n_local[RESET_FLAGS]),
      .init_valid        (init_valid),
      .init_index        (init_index),
      .apply_valid       (apply_valid),
      .apply_channel     (apply_channel),
      .apply_enable      (apply_cfg[`SLEC_CFG_ENABLE]),
      .apply_tail        (apply_cfg[`SLEC_CFG_TAIL_MSB:`SLEC_CFG_TAIL_LSB]),
      .apply_reset       (apply_new_call || apply_tail_change),
      .hist_write_valid  (hist_write_fire),
      .hist_write_channel(hist_wr_channel),
      .hist_advance      (hist_advance),
      .fgv_set_valid     (copy_fgv_set_valid),
      .fgv_set_channel   (copy_fgv_set_channel),
      .parkv_set_valid   (bg_parkv_set_valid),
      .parkv_set_channel (bg_parkv_set_channel),
      .parkv_clr_valid   (parkv_clr_valid),
      .parkv_clr_channel (parkv_clr_channel),
      .bgv_set_valid     (bg_bgv_set_valid),
      .bgv_set_slot      (bg_bgv_set_slot),
      .bgv_clr_valid     (bgv_clr_valid),
      .bgv_clr_slot      (bgv_clr_slot),
      .copy_bgv_clr_valid(copy_bgv_clr_valid),
      .copy_bgv_clr_slot (copy_bgv_clr_slot),
      .fgv_bits          (fgv_bits),
      .parkv_bits        (parkv_bits),
      .fill_bits         (fill_bits),
      .tail_bits         (tail_bits),
      .bgv_bits          (bgv_bits),
      .head_reg          (head),
      .head_next_reg     (head_next),
      .report_valid      (report_valid),
      .report_ready      (mem_stat_ready && active),
      .report_channel    (mem_stat_channel),
      .report_fgv        (report_fgv),
      .report_parkv      (report_parkv)
  );

  // Flag changes as ST_STATE updates
  reg [31:0] state_image;

  always @(*) begin
    state_image                         = 32'd0;
    state_image[`SLEC_STATE_FG_VALID]   = report_fgv;
    state_image[`SLEC_STATE_PARK_VALID] = report_parkv;
  end

  assign mem_stat_valid = report_valid && active;
  assign mem_stat_id    = `SLEC_STAT_STATE;
  assign mem_stat_value = state_image;

  // ---------------------------------------------------------------------------
  // History word of a lag
  // ---------------------------------------------------------------------------
  // A lag beyond the history is read as lag 0 and returned as zero by the
  // fill count check, so the access stays inside the channel's region.
  function [HEAD_W-1:0] lag_word;
    input [HEAD_W-1:0] head_word;
    input [`SLEC_LAG_W-1:0] lag;
    reg [HEAD_W-1:0] lag_in;
    begin
      lag_in   = ({1'b0, lag} < HIST_WORDS_LAG) ? lag[HEAD_W-1:0] : {HEAD_W{1'b0}};
      lag_word = (head_word >= lag_in) ? head_word - lag_in : head_word + HIST_WORDS_HEAD - lag_in;
    end
  endfunction

  function [HIST_ADDR_W-1:0] hist_base;
    input [CH_W-1:0] channel;
    begin
      hist_base = ({{(HIST_ADDR_W - CH_W) {1'b0}}, channel} << HIST_SHIFT)
                + {{(HIST_ADDR_W - CH_W) {1'b0}}, channel};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Request stage
  // ---------------------------------------------------------------------------
  // Every request is registered here and drives its memory in the next
  // cycle. The ports with a fixed latency always win their memory.
  wire                   bg_hist_fire;
  wire                   readback_accept_enable = active;

  reg                    fgv_valid1_reg;
  reg  [       CH_W-1:0] fgv_channel1_reg;
  reg                    coef_valid1_reg;
  reg  [       CH_W-1:0] coef_channel1_reg;
  reg  [     WORD_W-1:0] coef_word1_reg;
  reg                    fg_hist_valid1_reg;
  reg  [       CH_W-1:0] fg_hist_channel1_reg;
  reg  [     HEAD_W-1:0] fg_hist_word1_reg;
  reg  [`SLEC_LAG_W-1:0] fg_hist_lag1_reg;
  reg                    bg_hist_valid1_reg;
  reg  [       CH_W-1:0] bg_hist_channel1_reg;
  reg  [     HEAD_W-1:0] bg_hist_word1_reg;
  reg  [`SLEC_LAG_W-1:0] bg_hist_lag1_reg;
  reg                    hist_write_valid1_reg;
  reg  [       CH_W-1:0] hist_write_channel1_reg;
  reg  [     HEAD_W-1:0] hist_write_word1_reg;
  reg  [     HIST_W-1:0] hist_write_data1_reg;
  reg                    bg_read_valid1_reg;
  reg                    bg_read_warm1_reg;
  reg  [       SL_W-1:0] bg_read_slot1_reg;
  reg  [       CH_W-1:0] bg_read_channel1_reg;
  reg  [     WORD_W-1:0] bg_read_word1_reg;
  reg                    bg_write_valid1_reg;
  reg                    bg_write_park1_reg;
  reg  [       SL_W-1:0] bg_write_slot1_reg;
  reg  [       CH_W-1:0] bg_write_channel1_reg;
  reg  [     WORD_W-1:0] bg_write_word1_reg;
  reg  [       BG_W-1:0] bg_write_data1_reg;

  assign hist_wr_ready = active && !fg_hist_req_valid;
  assign hist_write_fire = hist_wr_valid && hist_wr_ready;
  assign bg_hist_req_ready = active && !fg_hist_req_valid && !hist_wr_valid
                           && (seq_phase != `SLEC_PHASE_COMMIT);
  assign bg_hist_fire = bg_hist_req_valid && bg_hist_req_ready;

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      fgv_valid1_reg <= 1'b0;
      coef_valid1_reg <= 1'b0;
      fg_hist_valid1_reg <= 1'b0;
      bg_hist_valid1_reg <= 1'b0;
      hist_write_valid1_reg <= 1'b0;
      bg_read_valid1_reg <= 1'b0;
      bg_read_warm1_reg <= 1'b0;
      bg_write_valid1_reg <= 1'b0;
      bg_write_park1_reg <= 1'b0;
    end else begin
      fgv_valid1_reg <= fg_fgv_req_valid;
      coef_valid1_reg <= fg_coef_req_valid;
      fg_hist_valid1_reg <= fg_hist_req_valid;
      bg_hist_valid1_reg <= bg_hist_fire;
      hist_write_valid1_reg <= hist_write_fire;
      bg_read_valid1_reg <= bg_coef_rd_req_valid;
      bg_read_warm1_reg <= bg_coef_rd_req_valid && bg_coef_rd_req_warm;
      bg_write_valid1_reg <= bg_coef_wr_valid;
      bg_write_park1_reg <= bg_coef_wr_valid && bg_coef_wr_park;
    end
  end

  always @(posedge clk) begin
    fgv_channel1_reg <= fg_fgv_req_channel;
    coef_channel1_reg <= fg_coef_req_channel;
    coef_word1_reg <= fg_coef_req_word[WORD_W-1:0];
    fg_hist_channel1_reg <= fg_hist_req_channel;
    fg_hist_word1_reg <= lag_word(head, fg_hist_req_lag);
    fg_hist_lag1_reg <= fg_hist_req_lag;
    bg_read_slot1_reg <= bg_coef_rd_req_slot;
    bg_read_channel1_reg <= bg_coef_rd_req_channel;
    bg_read_word1_reg <= bg_coef_rd_req_word[WORD_W-1:0];
    if (bg_hist_fire) begin
      bg_hist_channel1_reg <= bg_hist_req_channel;
      bg_hist_word1_reg <= lag_word(head, bg_hist_req_lag);
      bg_hist_lag1_reg <= bg_hist_req_lag;
    end
    if (hist_write_fire) begin
      hist_write_channel1_reg <= hist_wr_channel;
      hist_write_word1_reg <= head_next;
      hist_write_data1_reg <= hist_wr_data;
    end
    if (bg_coef_wr_valid) begin
      bg_write_slot1_reg <= bg_coef_wr_slot;
      bg_write_channel1_reg <= bg_coef_wr_channel;
      bg_write_word1_reg <= bg_coef_wr_word[WORD_W-1:0];
      bg_write_data1_reg <= bg_coef_wr_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Copy engine
  // ---------------------------------------------------------------------------
  wire                 copy_fg_ce;
  wire                 copy_fg_we;
  wire [FG_ADDR_W-1:0] copy_fg_addr;
  wire [     FG_W-1:0] copy_fg_wdata;
  wire [          1:0] copy_bg_ce;
  wire [BG_ADDR_W-1:0] copy_bg_addr;
  wire [     FG_W-1:0] fg_rdata;
  wire [     FG_W-1:0] park_rdata;
  wire [   HIST_W-1:0] hist_rdata;
  wire [   2*BG_W-1:0] bg_rdata;

  slec_mem_copy #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS    (NUM_TAPS),
      .NUM_SLOTS   (NUM_SLOTS),
      .CH_W        (CH_W),
      .SL_W        (SL_W),
      .WORD_W      (WORD_W)
  ) u_copy (
      .clk             (clk),
      .rst_n           (rst_n_local[RESET_COPY]),
      .accept_enable   (active),
      .seq_phase       (seq_phase),
      .copy_cmd_valid  (copy_cmd_valid),
      .copy_cmd_ready  (copy_cmd_ready),
      .copy_cmd_kind   (copy_cmd_kind),
      .copy_cmd_channel(copy_cmd_channel),
      .copy_cmd_slot   (copy_cmd_slot),
      .copy_cmd_tail   (copy_cmd_tail),
      .copy_done       (copy_done),
      .copy_idle       (copy_idle),
      .bgv_bits        (bgv_bits),
      .fgv_set_valid   (copy_fgv_set_valid),
      .fgv_set_channel (copy_fgv_set_channel),
      .bgv_clr_valid   (copy_bgv_clr_valid),
      .bgv_clr_slot    (copy_bgv_clr_slot),
      .fg_ce           (copy_fg_ce),
      .fg_we           (copy_fg_we),
      .fg_addr         (copy_fg_addr),
      .fg_wdata        (copy_fg_wdata),
      .bg_ce           (copy_bg_ce),
      .bg_addr         (copy_bg_addr),
      .bg0_rdata       (bg_rdata[0+:BG_W]),
      .bg1_rdata       (bg_rdata[BG_W+:BG_W])
  );

  // ---------------------------------------------------------------------------
  // Readback
  // ---------------------------------------------------------------------------
  wire                   fg_free;
  wire                   park_free;
  wire                   hist_free;
  wire [            1:0] bg_free;
  wire                   readback_fg_ce;
  wire                   readback_park_ce;
  wire                   readback_hist_ce;
  wire [            1:0] readback_bg_ce;
  wire [  FG_ADDR_W-1:0] readback_coef_addr;
  wire [  BG_ADDR_W-1:0] readback_bg_addr;
  wire [HIST_ADDR_W-1:0] readback_hist_addr;

  slec_mem_rb #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS    (NUM_TAPS),
      .NUM_SLOTS   (NUM_SLOTS),
      .CH_W        (CH_W),
      .SL_W        (SL_W),
      .WORD_W      (WORD_W),
      .HIST_WORDS  (HIST_WORDS),
      .HIST_SHIFT  (HIST_SHIFT),
      .HIST_ADDR_W (HIST_ADDR_W),
      .FILL_W      (FILL_W),
      .HEAD_W      (HEAD_W)
  ) u_rb (
      .clk           (clk),
      .rst_n         (rst_n_local[RESET_RB]),
      .accept_enable (readback_accept_enable),
      .seq_phase     (seq_phase),
      .rb_req_valid  (rb_req_valid),
      .rb_req_ready  (rb_req_ready),
      .rb_req_kind   (rb_req_kind),
      .rb_req_index  (rb_req_index),
      .rb_req_element(rb_req_element),
      .rb_rsp_valid  (rb_rsp_valid),
      .rb_rsp_data   (rb_rsp_data),
      .fgv_bits      (fgv_bits),
      .parkv_bits    (parkv_bits),
      .fill_bits     (fill_bits),
      .tail_bits     (tail_bits),
      .bgv_bits      (bgv_bits),
      .head          (head),
      .fg_free       (fg_free),
      .park_free     (park_free),
      .hist_free     (hist_free),
      .bg_free       (bg_free),
      .fg_ce         (readback_fg_ce),
      .park_ce       (readback_park_ce),
      .hist_ce       (readback_hist_ce),
      .bg_ce         (readback_bg_ce),
      .coef_addr     (readback_coef_addr),
      .bg_addr       (readback_bg_addr),
      .hist_addr     (readback_hist_addr),
      .fg_rdata      (fg_rdata),
      .park_rdata    (park_rdata),
      .hist_rdata    (hist_rdata),
      .bg0_rdata     (bg_rdata[0+:BG_W]),
      .bg1_rdata     (bg_rdata[BG_W+:BG_W])
  );

  // ---------------------------------------------------------------------------
  // Foreground memory
  // ---------------------------------------------------------------------------
  reg                 fg_ce;
  reg                 fg_we;
  reg [FG_ADDR_W-1:0] fg_addr;
  reg [     FG_W-1:0] fg_wdata;

  assign fg_free = !coef_valid1_reg && !copy_fg_ce;

  always @(*) begin
    fg_ce    = 1'b1;
    fg_we    = 1'b0;
    fg_addr  = {coef_channel1_reg, coef_word1_reg};
    fg_wdata = copy_fg_wdata;
    if (coef_valid1_reg) begin
      fg_addr = {coef_channel1_reg, coef_word1_reg};
    end else if (copy_fg_ce) begin
      fg_we   = copy_fg_we;
      fg_addr = copy_fg_addr;
    end else if (readback_fg_ce) begin
      fg_addr = readback_coef_addr;
    end else begin
      fg_ce = 1'b0;
    end
  end

  slec_ram_sp #(
      .WIDTH       (FG_W),
      .DEPTH       (NUM_CHANNELS * FG_WORDS),
      .READ_LATENCY(RAM_LATENCY)
  ) u_fg_ram (
      .clk  (clk),
      .ce   (fg_ce),
      .we   (fg_we),
      .addr (fg_addr),
      .wdata(fg_wdata),
      .rdata(fg_rdata)
  );

  // ---------------------------------------------------------------------------
  // Park memory
  // ---------------------------------------------------------------------------
  // A park write is rounded in stage 2 and reaches the memory one cycle after
  // its background write. slec_bg never reads park in that cycle.
  reg                  park_write_valid2_reg;
  reg  [FG_ADDR_W-1:0] park_write_addr2_reg;
  reg  [     FG_W-1:0] park_write_data2_reg;
  wire [     FG_W-1:0] park_rounded;
  reg                  park_ce;
  reg                  park_we;
  reg  [FG_ADDR_W-1:0] park_addr;

  slec_mem_round u_park_round (
      .wide_word  (bg_write_data1_reg),
      .narrow_word(park_rounded)
  );

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      park_write_valid2_reg <= 1'b0;
    end else begin
      park_write_valid2_reg <= bg_write_park1_reg;
    end
  end

  always @(posedge clk) begin
    if (bg_write_park1_reg) begin
      park_write_addr2_reg <= {bg_write_channel1_reg, bg_write_word1_reg};
      park_write_data2_reg <= park_rounded;
    end
  end

  assign park_free = !park_write_valid2_reg && !bg_read_warm1_reg;

  always @(*) begin
    park_ce   = 1'b1;
    park_we   = 1'b0;
    park_addr = readback_coef_addr;
    if (park_write_valid2_reg) begin
      park_we   = 1'b1;
      park_addr = park_write_addr2_reg;
    end else if (bg_read_warm1_reg) begin
      park_addr = {bg_read_channel1_reg, bg_read_word1_reg};
    end else if (!readback_park_ce) begin
      park_ce = 1'b0;
    end
  end

  slec_ram_sp #(
      .WIDTH       (FG_W),
      .DEPTH       (NUM_CHANNELS * FG_WORDS),
      .READ_LATENCY(RAM_LATENCY)
  ) u_park_ram (
      .clk  (clk),
      .ce   (park_ce),
      .we   (park_we),
      .addr (park_addr),
      .wdata(park_write_data2_reg),
      .rdata(park_rdata)
  );

  // ---------------------------------------------------------------------------
  // History memory
  // ---------------------------------------------------------------------------
  reg                   hist_ce;
  reg                   hist_we;
  reg [HIST_ADDR_W-1:0] hist_addr;

  assign hist_free = !fg_hist_valid1_reg && !hist_write_valid1_reg && !bg_hist_valid1_reg;

  always @(*) begin
    hist_ce   = 1'b1;
    hist_we   = 1'b0;
    hist_addr = readback_hist_addr;
    if (fg_hist_valid1_reg) begin
      hist_addr = hist_base(fg_hist_channel1_reg) +
          {{(HIST_ADDR_W - HEAD_W) {1'b0}}, fg_hist_word1_reg};
    end else if (hist_write_valid1_reg) begin
      hist_we = 1'b1;
      hist_addr = hist_base(hist_write_channel1_reg) +
          {{(HIST_ADDR_W - HEAD_W) {1'b0}}, hist_write_word1_reg};
    end else if (bg_hist_valid1_reg) begin
      hist_addr = hist_base(bg_hist_channel1_reg) +
          {{(HIST_ADDR_W - HEAD_W) {1'b0}}, bg_hist_word1_reg};
    end else if (!readback_hist_ce) begin
      hist_ce = 1'b0;
    end
  end

  slec_ram_sp #(
      .WIDTH       (HIST_W),
      .DEPTH       (HIST_DEPTH),
      .READ_LATENCY(RAM_LATENCY)
  ) u_hist_ram (
      .clk  (clk),
      .ce   (hist_ce),
      .we   (hist_we),
      .addr (hist_addr),
      .wdata(hist_write_data1_reg),
      .rdata(hist_rdata)
  );

  // ---------------------------------------------------------------------------
  // Background memory, two banks by word parity
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // Both banks' controls side by side, for the bound checker.
  wire [            1:0] bg_ce;
  wire [            1:0] bg_we;
  wire [2*BG_ADDR_W-1:0] bg_addr;
  // verilator lint_on UNUSEDSIGNAL

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bg_bank
      wire read_hit = bg_read_valid1_reg && !bg_read_warm1_reg && (bg_read_word1_reg[0] == b);
      wire write_hit = bg_write_valid1_reg && (bg_write_word1_reg[0] == b);
      reg bank_ce;
      reg bank_we;
      reg [BG_ADDR_W-1:0] bank_addr;

      assign bg_free[b] = !read_hit && !write_hit && !copy_bg_ce[b];

      always @(*) begin
        bank_ce   = 1'b1;
        bank_we   = 1'b0;
        bank_addr = readback_bg_addr;
        if (write_hit) begin
          bank_we   = 1'b1;
          bank_addr = {bg_write_slot1_reg, bg_write_word1_reg[WORD_W-1:1]};
        end else if (read_hit) begin
          bank_addr = {bg_read_slot1_reg, bg_read_word1_reg[WORD_W-1:1]};
        end else if (copy_bg_ce[b]) begin
          bank_addr = copy_bg_addr;
        end else if (!readback_bg_ce[b]) begin
          bank_ce = 1'b0;
        end
      end

      assign bg_ce[b]                        = bank_ce;
      assign bg_we[b]                        = bank_we;
      assign bg_addr[b*BG_ADDR_W+:BG_ADDR_W] = bank_addr;

      slec_ram_sp #(
          .WIDTH       (BG_W),
          .DEPTH       (NUM_SLOTS * FG_WORDS / 2),
          .READ_LATENCY(RAM_LATENCY)
      ) u_bg_ram (
          .clk  (clk),
          .ce   (bank_ce),
          .we   (bank_we),
          .addr (bank_addr),
          .wdata(bg_write_data1_reg),
          .rdata(bg_rdata[b*BG_W+:BG_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Fixed-latency responses
  // ---------------------------------------------------------------------------
  // Stage 2 samples the validity of the data read in stage 1. The memories
  // return registered data in stage 4, where it is zeroed or selected by
  // bank on the way to the port.
  reg fgv_valid2_reg;
  reg fgv_valid3_reg;
  reg fgv_valid4_reg;
  reg fgv_set2_reg;
  reg fgv_set3_reg;
  reg fgv_set4_reg;
  reg coef_valid2_reg;
  reg coef_valid3_reg;
  reg coef_valid4_reg;
  reg coef_ok2_reg;
  reg coef_ok3_reg;
  reg coef_ok4_reg;
  reg fg_hist_valid2_reg;
  reg fg_hist_valid3_reg;
  reg fg_hist_valid4_reg;
  reg fg_hist_ok2_reg;
  reg fg_hist_ok3_reg;
  reg fg_hist_ok4_reg;
  reg bg_hist_valid2_reg;
  reg bg_hist_valid3_reg;
  reg bg_hist_valid4_reg;
  reg bg_hist_ok2_reg;
  reg bg_hist_ok3_reg;
  reg bg_hist_ok4_reg;
  reg bg_read_valid2_reg;
  reg bg_read_valid3_reg;
  reg bg_read_valid4_reg;
  reg bg_read_ok2_reg;
  reg bg_read_ok3_reg;
  reg bg_read_ok4_reg;
  reg bg_read_bank2_reg;
  reg bg_read_bank3_reg;
  reg bg_read_bank4_reg;
  reg bg_read_warm2_reg;
  reg bg_read_warm3_reg;
  reg bg_read_warm4_reg;

  wire [FILL_W-1:0] fg_hist_fill = fill_bits[fg_hist_channel1_reg*FILL_W+:FILL_W];
  wire [FILL_W-1:0] bg_hist_fill = fill_bits[bg_hist_channel1_reg*FILL_W+:FILL_W];

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      fgv_valid2_reg <= 1'b0;
      fgv_valid3_reg <= 1'b0;
      fgv_valid4_reg <= 1'b0;
      coef_valid2_reg <= 1'b0;
      coef_valid3_reg <= 1'b0;
      coef_valid4_reg <= 1'b0;
      fg_hist_valid2_reg <= 1'b0;
      fg_hist_valid3_reg <= 1'b0;
      fg_hist_valid4_reg <= 1'b0;
      bg_hist_valid2_reg <= 1'b0;
      bg_hist_valid3_reg <= 1'b0;
      bg_hist_valid4_reg <= 1'b0;
      bg_read_valid2_reg <= 1'b0;
      bg_read_valid3_reg <= 1'b0;
      bg_read_valid4_reg <= 1'b0;
    end else begin
      fgv_valid2_reg <= fgv_valid1_reg;
      fgv_valid3_reg <= fgv_valid2_reg;
      fgv_valid4_reg <= fgv_valid3_reg;
      coef_valid2_reg <= coef_valid1_reg;
      coef_valid3_reg <= coef_valid2_reg;
      coef_valid4_reg <= coef_valid3_reg;
      fg_hist_valid2_reg <= fg_hist_valid1_reg;
      fg_hist_valid3_reg <= fg_hist_valid2_reg;
      fg_hist_valid4_reg <= fg_hist_valid3_reg;
      bg_hist_valid2_reg <= bg_hist_valid1_reg;
      bg_hist_valid3_reg <= bg_hist_valid2_reg;
      bg_hist_valid4_reg <= bg_hist_valid3_reg;
      bg_read_valid2_reg <= bg_read_valid1_reg;
      bg_read_valid3_reg <= bg_read_valid2_reg;
      bg_read_valid4_reg <= bg_read_valid3_reg;
    end
  end

  always @(posedge clk) begin
    fgv_set2_reg <= fgv_bits[fgv_channel1_reg];
    fgv_set3_reg <= fgv_set2_reg;
    fgv_set4_reg <= fgv_set3_reg;
    coef_ok2_reg <= fgv_bits[coef_channel1_reg];
    coef_ok3_reg <= coef_ok2_reg;
    coef_ok4_reg <= coef_ok3_reg;
    fg_hist_ok2_reg   <= {1'b0, fg_hist_lag1_reg} < {{(`SLEC_LAG_W + 1 - FILL_W) {1'b0}}, fg_hist_fill};
    fg_hist_ok3_reg <= fg_hist_ok2_reg;
    fg_hist_ok4_reg <= fg_hist_ok3_reg;
    bg_hist_ok2_reg   <= {1'b0, bg_hist_lag1_reg} < {{(`SLEC_LAG_W + 1 - FILL_W) {1'b0}}, bg_hist_fill};
    bg_hist_ok3_reg <= bg_hist_ok2_reg;
    bg_hist_ok4_reg <= bg_hist_ok3_reg;
    bg_read_ok2_reg <= bg_read_warm1_reg ? parkv_bits[bg_read_channel1_reg]
                                         : bgv_bits[bg_read_slot1_reg];
    bg_read_ok3_reg <= bg_read_ok2_reg;
    bg_read_ok4_reg <= bg_read_ok3_reg;
    bg_read_bank2_reg <= bg_read_word1_reg[0];
    bg_read_bank3_reg <= bg_read_bank2_reg;
    bg_read_bank4_reg <= bg_read_bank3_reg;
    bg_read_warm2_reg <= bg_read_warm1_reg;
    bg_read_warm3_reg <= bg_read_warm2_reg;
    bg_read_warm4_reg <= bg_read_warm3_reg;
  end

  // A warm read returns the park word as Q1.23, each tap shifted left by 8
  wire [BG_W-1:0] park_wide;

  genvar j;
  generate
    for (j = 0; j < `SLEC_WORD_TAPS; j = j + 1) begin : g_park_wide
      assign park_wide[j*`SLEC_BG_COEF_W+:`SLEC_BG_COEF_W] = {
        park_rdata[j*`SLEC_FG_COEF_W+:`SLEC_FG_COEF_W], 8'h00
      };
    end
  endgenerate

  wire [BG_W-1:0] bank_read_data = bg_read_bank4_reg ? bg_rdata[BG_W+:BG_W] : bg_rdata[0+:BG_W];
  wire [BG_W-1:0] bg_read_data = bg_read_warm4_reg ? park_wide : bank_read_data;

  assign fg_fgv_rsp_valid     = fgv_valid4_reg;
  assign fg_fgv_rsp_set       = fgv_set4_reg;
  assign fg_coef_rsp_valid    = coef_valid4_reg;
  assign fg_coef_rsp_data     = coef_ok4_reg ? fg_rdata : {FG_W{1'b0}};
  assign fg_hist_rsp_valid    = fg_hist_valid4_reg;
  assign fg_hist_rsp_data     = fg_hist_ok4_reg ? hist_rdata : {HIST_W{1'b0}};
  assign bg_hist_rsp_valid    = bg_hist_valid4_reg;
  assign bg_hist_rsp_data     = bg_hist_ok4_reg ? hist_rdata : {HIST_W{1'b0}};
  assign bg_coef_rd_rsp_valid = bg_read_valid4_reg;
  assign bg_coef_rd_rsp_data  = bg_read_ok4_reg ? bg_read_data : {BG_W{1'b0}};

endmodule
