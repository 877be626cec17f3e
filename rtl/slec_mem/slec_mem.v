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
    output wire                         bg_hist_rsp_error,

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
    output wire                       bg_coef_rd_rsp_error,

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
    input wire [   `SLEC_TAIL_W-1:0] bg_bgv_set_tail,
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
    output wire                       rb_rsp_error,

    input wire [`SLEC_ECC_SCRUB_W-1:0] ecc_scrub_words,

    input  wire                        inject_valid,
    input  wire [ `SLEC_ECC_MEM_W-1:0] inject_mem,
    input  wire [                 8:0] inject_index,
    input  wire [`SLEC_ECC_WORD_W-1:0] inject_word,
    input  wire [ `SLEC_ECC_BIT_W-1:0] inject_first,
    input  wire                        inject_first_en,
    input  wire [ `SLEC_ECC_BIT_W-1:0] inject_second,
    input  wire                        inject_second_en,
    output wire                        inject_done,

    input  wire                         ecc_clear_valid,
    input  wire [   `SLEC_ECC_MEMS-1:0] ecc_clear_mask,
    output wire [`SLEC_ECC_MEMS*32-1:0] ecc_count,
    output wire [`SLEC_ECC_MEMS*32-1:0] ecc_capture,
    output wire                         ecc_corrected,
    output wire                         ecc_uncorrectable,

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
  localparam RESET_LOG = 4;
  localparam RESET_SCRUB = 5;
  localparam RESET_COPIES = 6;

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
  localparam FG_S = `SLEC_FG_STORED_W;
  localparam BG_S = `SLEC_BG_STORED_W;
  localparam HIST_S = `SLEC_HIST_STORED_W;
  localparam LOG_WORD_W = `SLEC_ECC_WORD_W;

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
  wire [   NUM_SLOTS*`SLEC_TAIL_W-1:0] bg_tail_bits;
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
      .bgv_set_tail      (bg_bgv_set_tail),
      .bgv_clr_valid     (bgv_clr_valid),
      .bgv_clr_slot      (bgv_clr_slot),
      .copy_bgv_clr_valid(copy_bgv_clr_valid),
      .copy_bgv_clr_slot (copy_bgv_clr_slot),
      .fgv_bits          (fgv_bits),
      .parkv_bits        (parkv_bits),
      .fill_bits         (fill_bits),
      .tail_bits         (tail_bits),
      .bgv_bits          (bgv_bits),
      .bg_tail_bits      (bg_tail_bits),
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
  // Address helpers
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

  // A region holds TAIL x 4 words
  function in_tail;
    input [WORD_W-1:0] word;
    input [`SLEC_TAIL_W-1:0] tail;
    begin
      in_tail = {{(`SLEC_TAIL_W + 2 - WORD_W) {1'b0}}, word} < {tail, 2'b00};
    end
  endfunction



  // ---------------------------------------------------------------------------
  // Request stage
  // ---------------------------------------------------------------------------
  // Every request is registered here and drives its memory in the next
  // cycle. Write data is encoded before its register, so the write still
  // reaches the memory in that cycle. The ports with a fixed latency always
  // win their memory.
  wire                   bg_hist_fire;
  wire                   readback_accept_enable = active;
  wire [     HIST_S-1:0] hist_wr_stored;
  wire [       BG_S-1:0] bg_wr_stored;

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
  reg  [     HIST_S-1:0] hist_write_data1_reg;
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
  reg  [       BG_S-1:0] bg_write_data1_reg;

  wire                   scrub_hist_hold;

  assign hist_wr_ready = active && !fg_hist_req_valid && !scrub_hist_hold;
  assign hist_write_fire = hist_wr_valid && hist_wr_ready;
  assign bg_hist_req_ready = active && !fg_hist_req_valid && !hist_wr_valid
                           && (seq_phase != `SLEC_PHASE_COMMIT);
  assign bg_hist_fire = bg_hist_req_valid && bg_hist_req_ready;

  slec_ecc_enc #(
      .CODES(`SLEC_HIST_CODES)
  ) u_hist_enc (
      .data  (hist_wr_data),
      .stored(hist_wr_stored)
  );

  slec_ecc_enc #(
      .CODES(`SLEC_BG_CODES)
  ) u_bg_enc (
      .data  (bg_coef_wr_data),
      .stored(bg_wr_stored)
  );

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
      hist_write_data1_reg <= hist_wr_stored;
    end
    if (bg_coef_wr_valid) begin
      bg_write_slot1_reg <= bg_coef_wr_slot;
      bg_write_channel1_reg <= bg_coef_wr_channel;
      bg_write_word1_reg <= bg_coef_wr_word[WORD_W-1:0];
      bg_write_data1_reg <= bg_wr_stored;
    end
  end

  // Validity of the stage 1 reads, as the flags stand after the events of
  // the request cycle
  wire [FILL_W-1:0] fg_hist_fill = fill_bits[fg_hist_channel1_reg*FILL_W+:FILL_W];
  wire [FILL_W-1:0] bg_hist_fill = fill_bits[bg_hist_channel1_reg*FILL_W+:FILL_W];
  wire [`SLEC_TAIL_W-1:0] coef_tail = tail_bits[coef_channel1_reg*`SLEC_TAIL_W+:`SLEC_TAIL_W];
  wire [`SLEC_TAIL_W-1:0] warm_tail = tail_bits[bg_read_channel1_reg*`SLEC_TAIL_W+:`SLEC_TAIL_W];
  wire [ `SLEC_TAIL_W-1:0] read_slot_tail = bg_tail_bits[bg_read_slot1_reg*`SLEC_TAIL_W+:`SLEC_TAIL_W];
  wire coef_ok1 = fgv_bits[coef_channel1_reg] && in_tail(coef_word1_reg, coef_tail);
  wire fg_hist_ok1 = {1'b0, fg_hist_lag1_reg} < {{(`SLEC_LAG_W + 1 - FILL_W) {1'b0}}, fg_hist_fill};
  wire bg_hist_ok1 = {1'b0, bg_hist_lag1_reg} < {{(`SLEC_LAG_W + 1 - FILL_W) {1'b0}}, bg_hist_fill};
  wire warm_ok1 = parkv_bits[bg_read_channel1_reg] && in_tail(bg_read_word1_reg, warm_tail);
  wire bg_read_ok1 = bgv_bits[bg_read_slot1_reg] && in_tail(bg_read_word1_reg, read_slot_tail);

  // ---------------------------------------------------------------------------
  // Decoded read data
  // ---------------------------------------------------------------------------
  wire [FG_S-1:0] fg_rdata;
  wire [FG_S-1:0] park_rdata;
  wire [HIST_S-1:0] hist_rdata;
  wire [2*BG_S-1:0] bg_rdata;
  wire [FG_W-1:0] fg_data;
  wire [FG_W-1:0] park_data;
  wire [HIST_W-1:0] hist_data;
  wire [2*BG_W-1:0] bg_data;
  wire fg_good;
  wire park_good;
  wire hist_good;
  wire [1:0] bg_good;
  wire fg_error;
  wire park_error;
  wire hist_error;
  wire [1:0] bg_error;

  // ---------------------------------------------------------------------------
  // Copy engine
  // ---------------------------------------------------------------------------
  wire copy_fg_ce;
  wire copy_fg_we;
  wire [FG_ADDR_W-1:0] copy_fg_addr;
  wire [FG_S-1:0] copy_fg_wdata;
  wire [1:0] copy_bg_ce;
  wire [BG_ADDR_W-1:0] copy_bg_addr;
  wire [SL_W-1:0] copy_bg_slot;
  wire [WORD_W-1:0] copy_bg_word;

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
      .bg_tail_bits    (bg_tail_bits),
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
      .bg_slot         (copy_bg_slot),
      .bg_word         (copy_bg_word),
      .bg0_data        (bg_data[0+:BG_W]),
      .bg0_good        (bg_good[0]),
      .bg1_data        (bg_data[BG_W+:BG_W]),
      .bg1_good        (bg_good[1])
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
  wire                   readback_ok;
  wire [            8:0] readback_index;
  wire [ LOG_WORD_W-1:0] readback_word;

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
      .rb_rsp_error  (rb_rsp_error),
      .fgv_bits      (fgv_bits),
      .parkv_bits    (parkv_bits),
      .fill_bits     (fill_bits),
      .tail_bits     (tail_bits),
      .bgv_bits      (bgv_bits),
      .bg_tail_bits  (bg_tail_bits),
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
      .read_ok       (readback_ok),
      .read_index    (readback_index),
      .read_word     (readback_word),
      .fg_data       (fg_data),
      .fg_good       (fg_good),
      .fg_error      (fg_error),
      .park_data     (park_data),
      .park_good     (park_good),
      .park_error    (park_error),
      .hist_data     (hist_data),
      .hist_good     (hist_good),
      .hist_error    (hist_error),
      .bg0_data      (bg_data[0+:BG_W]),
      .bg0_good      (bg_good[0]),
      .bg0_error     (bg_error[0]),
      .bg1_data      (bg_data[BG_W+:BG_W]),
      .bg1_good      (bg_good[1]),
      .bg1_error     (bg_error[1])
  );

  // ---------------------------------------------------------------------------
  // Scrubber and injection
  // ---------------------------------------------------------------------------
  // Lowest priority on every memory, after readback
  wire                   scrub_fg_ce;
  wire                   scrub_park_ce;
  wire                   scrub_hist_ce;
  wire [            1:0] scrub_bg_ce;
  wire                   scrub_write;
  wire                   scrub_fg_read;
  wire                   scrub_park_read;

  wire [  FG_ADDR_W-1:0] scrub_coef_addr;
  wire [  BG_ADDR_W-1:0] scrub_bg_addr;
  wire [HIST_ADDR_W-1:0] scrub_hist_addr;
  wire [            8:0] scrub_index;
  wire [ LOG_WORD_W-1:0] scrub_word;
  wire [       FG_S-1:0] scrub_fg_wdata;
  wire [       FG_S-1:0] scrub_park_wdata;
  wire [       BG_S-1:0] scrub_wide_wdata;
  wire                   fg_fixed;
  wire                   park_fixed;

  slec_mem_scrub #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS    (NUM_TAPS),
      .NUM_SLOTS   (NUM_SLOTS),
      .CH_W        (CH_W),
      .SL_W        (SL_W),
      .WORD_W      (WORD_W),
      .HIST_WORDS  (HIST_WORDS),
      .HIST_SHIFT  (HIST_SHIFT),
      .HIST_ADDR_W (HIST_ADDR_W),
      .HEAD_W      (HEAD_W)
  ) u_scrub (
      .clk             (clk),
      .rst_n           (rst_n_local[RESET_SCRUB]),
      .seq_phase       (seq_phase),
      .scrub_words     (ecc_scrub_words),
      .inject_valid    (inject_valid),
      .inject_mem      (inject_mem),
      .inject_index    (inject_index),
      .inject_word     (inject_word),
      .inject_first    (inject_first),
      .inject_first_en (inject_first_en),
      .inject_second   (inject_second),
      .inject_second_en(inject_second_en),
      .inject_done     (inject_done),
      .fgv_bits        (fgv_bits),
      .parkv_bits      (parkv_bits),
      .tail_bits       (tail_bits),
      .head            (head),
      .fg_free         (fg_free && !readback_fg_ce),
      .park_free       (park_free && !readback_park_ce),
      .hist_free       (hist_free && !readback_hist_ce),
      .bg_free         (bg_free & ~readback_bg_ce),
      .fg_ce           (scrub_fg_ce),
      .park_ce         (scrub_park_ce),
      .hist_ce         (scrub_hist_ce),
      .bg_ce           (scrub_bg_ce),
      .write           (scrub_write),
      .fg_read         (scrub_fg_read),
      .park_read       (scrub_park_read),

      .coef_addr (scrub_coef_addr),
      .bg_addr   (scrub_bg_addr),
      .hist_addr (scrub_hist_addr),
      .read_index(scrub_index),
      .read_word (scrub_word),
      .fg_wdata  (scrub_fg_wdata),
      .park_wdata(scrub_park_wdata),
      .wide_wdata(scrub_wide_wdata),
      .hist_hold (scrub_hist_hold),
      .fg_data   (fg_data),
      .fg_fixed  (fg_fixed),
      .park_data (park_data),
      .park_fixed(park_fixed),
      .fg_rdata  (fg_rdata),
      .park_rdata(park_rdata),
      .hist_rdata(hist_rdata),
      .bg0_rdata (bg_rdata[0+:BG_S]),
      .bg1_rdata (bg_rdata[BG_S+:BG_S])
  );

  // ---------------------------------------------------------------------------
  // Foreground memory
  // ---------------------------------------------------------------------------
  reg                  fg_ce;
  reg                  fg_we;
  reg [ FG_ADDR_W-1:0] fg_addr;
  reg [      FG_S-1:0] fg_wdata;
  reg                  fg_read;
  reg                  fg_read_ok;
  reg [           8:0] fg_read_index;
  reg [LOG_WORD_W-1:0] fg_read_word;

  assign fg_free = !coef_valid1_reg && !copy_fg_ce;

  always @(*) begin
    fg_ce         = 1'b1;
    fg_we         = 1'b0;
    fg_addr       = {coef_channel1_reg, coef_word1_reg};
    fg_wdata      = copy_fg_wdata;
    fg_read       = 1'b1;
    fg_read_ok    = coef_ok1;
    fg_read_index = {{(9 - CH_W) {1'b0}}, coef_channel1_reg};
    fg_read_word  = {{(LOG_WORD_W - WORD_W) {1'b0}}, coef_word1_reg};
    if (coef_valid1_reg) begin
      fg_addr = {coef_channel1_reg, coef_word1_reg};
    end else if (copy_fg_ce) begin
      fg_we   = copy_fg_we;
      fg_addr = copy_fg_addr;
      fg_read = 1'b0;
    end else if (readback_fg_ce) begin
      fg_addr       = readback_coef_addr;
      fg_read_ok    = readback_ok;
      fg_read_index = readback_index;
      fg_read_word  = readback_word;
    end else if (scrub_fg_ce) begin
      fg_we         = scrub_write;
      fg_addr       = scrub_coef_addr;
      fg_wdata      = scrub_fg_wdata;
      fg_read       = scrub_fg_read;
      fg_read_ok    = 1'b1;
      fg_read_index = scrub_index;
      fg_read_word  = scrub_word;
    end else begin
      fg_ce   = 1'b0;
      fg_read = 1'b0;
    end
  end

  slec_ram_sp #(
      .WIDTH       (FG_S),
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

  wire [`SLEC_FG_CODES-1:0] fg_code_corrected;
  wire [`SLEC_FG_CODES-1:0] fg_code_uncorrectable;
  wire [`SLEC_FG_CODES*`SLEC_ECC_CHECK_W-1:0] fg_syndrome;
  wire [8:0] fg_log_index;
  wire [LOG_WORD_W-1:0] fg_log_word;

  slec_mem_decode #(
      .CODES(`SLEC_FG_CODES)
  ) u_fg_decode (
      .clk                   (clk),
      .rst_n                 (rst_n_local[RESET_UNIT]),
      .read_valid            (fg_read),
      .read_ok               (fg_read_ok),
      .read_index            (fg_read_index),
      .read_word             (fg_read_word),
      .stored                (fg_rdata),
      .data_reg              (fg_data),
      .good_reg              (fg_good),
      .error_reg             (fg_error),
      .fixed_reg             (fg_fixed),
      .code_corrected_reg    (fg_code_corrected),
      .code_uncorrectable_reg(fg_code_uncorrectable),
      .syndrome_reg          (fg_syndrome),
      .index_reg             (fg_log_index),
      .word_reg              (fg_log_word)
  );

  // ---------------------------------------------------------------------------
  // Park memory
  // ---------------------------------------------------------------------------
  // A park write is rounded and encoded in stage 2 and reaches the memory one
  // cycle after its background write. slec_bg never reads park in that cycle.
  // The data bits of the encoded background word sit in fixed places, so the
  // rounding takes them from the stored word.
  reg                   park_write_valid2_reg;
  reg  [ FG_ADDR_W-1:0] park_write_addr2_reg;
  reg  [      FG_S-1:0] park_write_data2_reg;
  wire [      BG_W-1:0] park_source;
  wire [      FG_W-1:0] park_rounded;
  wire [      FG_S-1:0] park_stored;
  reg                   park_ce;
  reg                   park_we;
  reg  [ FG_ADDR_W-1:0] park_addr;
  reg  [      FG_S-1:0] park_wdata;
  reg                   park_read;
  reg                   park_read_ok;
  reg  [           8:0] park_read_index;
  reg  [LOG_WORD_W-1:0] park_read_word;

  genvar g;
  generate
    for (g = 0; g < `SLEC_BG_CODES; g = g + 1) begin : g_park_source
      assign park_source[g*`SLEC_ECC_DATA_W+:`SLEC_ECC_DATA_W] =
          bg_write_data1_reg[g*`SLEC_ECC_CODE_W+:`SLEC_ECC_DATA_W];
    end
  endgenerate

  slec_mem_round u_park_round (
      .wide_word  (park_source),
      .narrow_word(park_rounded)
  );

  slec_ecc_enc #(
      .CODES(`SLEC_FG_CODES)
  ) u_park_enc (
      .data  (park_rounded),
      .stored(park_stored)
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
      park_write_data2_reg <= park_stored;
    end
  end

  assign park_free = !park_write_valid2_reg && !bg_read_warm1_reg;

  always @(*) begin
    park_ce         = 1'b1;
    park_we         = 1'b0;
    park_addr       = readback_coef_addr;
    park_wdata      = park_write_data2_reg;
    park_read       = 1'b1;
    park_read_ok    = readback_ok;
    park_read_index = readback_index;
    park_read_word  = readback_word;
    if (park_write_valid2_reg) begin
      park_we   = 1'b1;
      park_addr = park_write_addr2_reg;
      park_read = 1'b0;
    end else if (bg_read_warm1_reg) begin
      park_addr       = {bg_read_channel1_reg, bg_read_word1_reg};
      park_read_ok    = warm_ok1;
      park_read_index = {{(9 - CH_W) {1'b0}}, bg_read_channel1_reg};
      park_read_word  = {{(LOG_WORD_W - WORD_W) {1'b0}}, bg_read_word1_reg};
    end else if (readback_park_ce) begin
      park_addr = readback_coef_addr;
    end else if (scrub_park_ce) begin
      park_we         = scrub_write;
      park_addr       = scrub_coef_addr;
      park_wdata      = scrub_park_wdata;
      park_read       = scrub_park_read;
      park_read_ok    = 1'b1;
      park_read_index = scrub_index;
      park_read_word  = scrub_word;
    end else begin
      park_ce   = 1'b0;
      park_read = 1'b0;
    end
  end

  slec_ram_sp #(
      .WIDTH       (FG_S),
      .DEPTH       (NUM_CHANNELS * FG_WORDS),
      .READ_LATENCY(RAM_LATENCY)
  ) u_park_ram (
      .clk  (clk),
      .ce   (park_ce),
      .we   (park_we),
      .addr (park_addr),
      .wdata(park_wdata),
      .rdata(park_rdata)
  );

  wire [`SLEC_FG_CODES-1:0] park_code_corrected;
  wire [`SLEC_FG_CODES-1:0] park_code_uncorrectable;
  wire [`SLEC_FG_CODES*`SLEC_ECC_CHECK_W-1:0] park_syndrome;
  wire [8:0] park_log_index;
  wire [LOG_WORD_W-1:0] park_log_word;

  slec_mem_decode #(
      .CODES(`SLEC_FG_CODES)
  ) u_park_decode (
      .clk                   (clk),
      .rst_n                 (rst_n_local[RESET_UNIT]),
      .read_valid            (park_read),
      .read_ok               (park_read_ok),
      .read_index            (park_read_index),
      .read_word             (park_read_word),
      .stored                (park_rdata),
      .data_reg              (park_data),
      .good_reg              (park_good),
      .error_reg             (park_error),
      .fixed_reg             (park_fixed),
      .code_corrected_reg    (park_code_corrected),
      .code_uncorrectable_reg(park_code_uncorrectable),
      .syndrome_reg          (park_syndrome),
      .index_reg             (park_log_index),
      .word_reg              (park_log_word)
  );

  // ---------------------------------------------------------------------------
  // History memory
  // ---------------------------------------------------------------------------
  reg                   hist_ce;
  reg                   hist_we;
  reg [HIST_ADDR_W-1:0] hist_addr;
  reg [     HIST_S-1:0] hist_wdata;
  reg                   hist_read;
  reg                   hist_read_ok;
  reg [            8:0] hist_read_index;
  reg [ LOG_WORD_W-1:0] hist_read_word;

  assign hist_free = !fg_hist_valid1_reg && !hist_write_valid1_reg && !bg_hist_valid1_reg;

  always @(*) begin
    hist_ce         = 1'b1;
    hist_we         = 1'b0;
    hist_addr       = readback_hist_addr;
    hist_wdata      = hist_write_data1_reg;
    hist_read       = 1'b1;
    hist_read_ok    = readback_ok;
    hist_read_index = readback_index;
    hist_read_word  = readback_word;
    if (fg_hist_valid1_reg) begin
      hist_addr = hist_base(fg_hist_channel1_reg) +
          {{(HIST_ADDR_W - HEAD_W) {1'b0}}, fg_hist_word1_reg};
      hist_read_ok = fg_hist_ok1;
      hist_read_index = {{(9 - CH_W) {1'b0}}, fg_hist_channel1_reg};
      hist_read_word = fg_hist_lag1_reg;
    end else if (hist_write_valid1_reg) begin
      hist_we = 1'b1;
      hist_addr = hist_base(hist_write_channel1_reg) +
          {{(HIST_ADDR_W - HEAD_W) {1'b0}}, hist_write_word1_reg};
      hist_read = 1'b0;
    end else if (bg_hist_valid1_reg) begin
      hist_addr = hist_base(bg_hist_channel1_reg) +
          {{(HIST_ADDR_W - HEAD_W) {1'b0}}, bg_hist_word1_reg};
      hist_read_ok = bg_hist_ok1;
      hist_read_index = {{(9 - CH_W) {1'b0}}, bg_hist_channel1_reg};
      hist_read_word = bg_hist_lag1_reg;
    end else if (readback_hist_ce) begin
      hist_addr = readback_hist_addr;
    end else if (scrub_hist_ce) begin
      hist_we    = scrub_write;
      hist_addr  = scrub_hist_addr;
      hist_wdata = scrub_wide_wdata[HIST_S-1:0];
      hist_read  = 1'b0;
    end else begin
      hist_ce   = 1'b0;
      hist_read = 1'b0;
    end
  end

  slec_ram_sp #(
      .WIDTH       (HIST_S),
      .DEPTH       (HIST_DEPTH),
      .READ_LATENCY(RAM_LATENCY)
  ) u_hist_ram (
      .clk  (clk),
      .ce   (hist_ce),
      .we   (hist_we),
      .addr (hist_addr),
      .wdata(hist_wdata),
      .rdata(hist_rdata)
  );

  wire [`SLEC_HIST_CODES-1:0] hist_code_corrected;
  wire [`SLEC_HIST_CODES-1:0] hist_code_uncorrectable;
  wire [`SLEC_HIST_CODES*`SLEC_ECC_CHECK_W-1:0] hist_syndrome;
  wire [8:0] hist_log_index;
  wire [LOG_WORD_W-1:0] hist_log_word;
  wire hist_fixed;

  slec_mem_decode #(
      .CODES(`SLEC_HIST_CODES)
  ) u_hist_decode (
      .clk                   (clk),
      .rst_n                 (rst_n_local[RESET_UNIT]),
      .read_valid            (hist_read),
      .read_ok               (hist_read_ok),
      .read_index            (hist_read_index),
      .read_word             (hist_read_word),
      .stored                (hist_rdata),
      .data_reg              (hist_data),
      .good_reg              (hist_good),
      .error_reg             (hist_error),
      .fixed_reg             (hist_fixed),
      .code_corrected_reg    (hist_code_corrected),
      .code_uncorrectable_reg(hist_code_uncorrectable),
      .syndrome_reg          (hist_syndrome),
      .index_reg             (hist_log_index),
      .word_reg              (hist_log_word)
  );

  // ---------------------------------------------------------------------------
  // Background memory, two banks by word parity
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // Both banks' controls side by side, for the bound checker.
  wire [                                   1:0] bg_ce;
  wire [                                   1:0] bg_we;
  wire [                       2*BG_ADDR_W-1:0] bg_addr;
  // verilator lint_on UNUSEDSIGNAL
  wire [                                   1:0] bg_fixed;
  wire [                  2*`SLEC_BG_CODES-1:0] bg_code_corrected;
  wire [                  2*`SLEC_BG_CODES-1:0] bg_code_uncorrectable;
  wire [2*`SLEC_BG_CODES*`SLEC_ECC_CHECK_W-1:0] bg_syndrome;
  wire [                               2*9-1:0] bg_log_index;
  wire [                      2*LOG_WORD_W-1:0] bg_log_word;

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bg_bank
      wire read_hit = bg_read_valid1_reg && !bg_read_warm1_reg && (bg_read_word1_reg[0] == b);
      wire write_hit = bg_write_valid1_reg && (bg_write_word1_reg[0] == b);
      reg bank_ce;
      reg bank_we;
      reg [BG_ADDR_W-1:0] bank_addr;
      reg [BG_S-1:0] bank_wdata;
      reg bank_read;
      reg bank_read_ok;
      reg [8:0] bank_read_index;
      reg [LOG_WORD_W-1:0] bank_read_word;

      assign bg_free[b] = !read_hit && !write_hit && !copy_bg_ce[b];

      always @(*) begin
        bank_ce         = 1'b1;
        bank_we         = 1'b0;
        bank_addr       = readback_bg_addr;
        bank_wdata      = bg_write_data1_reg;
        bank_read       = 1'b1;
        bank_read_ok    = readback_ok;
        bank_read_index = readback_index;
        bank_read_word  = readback_word;
        if (write_hit) begin
          bank_we   = 1'b1;
          bank_addr = {bg_write_slot1_reg, bg_write_word1_reg[WORD_W-1:1]};
          bank_read = 1'b0;
        end else if (read_hit) begin
          bank_addr       = {bg_read_slot1_reg, bg_read_word1_reg[WORD_W-1:1]};
          bank_read_ok    = bg_read_ok1;
          bank_read_index = {{(9 - SL_W) {1'b0}}, bg_read_slot1_reg};
          bank_read_word  = {{(LOG_WORD_W - WORD_W) {1'b0}}, bg_read_word1_reg};
        end else if (copy_bg_ce[b]) begin
          bank_addr       = copy_bg_addr;
          bank_read_ok    = 1'b1;
          bank_read_index = {{(9 - SL_W) {1'b0}}, copy_bg_slot};
          bank_read_word  = {{(LOG_WORD_W - WORD_W) {1'b0}}, copy_bg_word};
        end else if (readback_bg_ce[b]) begin
          bank_addr = readback_bg_addr;
        end else if (scrub_bg_ce[b]) begin
          bank_we    = scrub_write;
          bank_addr  = scrub_bg_addr;
          bank_wdata = scrub_wide_wdata;
          bank_read  = 1'b0;
        end else begin
          bank_ce   = 1'b0;
          bank_read = 1'b0;
        end
      end

      assign bg_ce[b]                        = bank_ce;
      assign bg_we[b]                        = bank_we;
      assign bg_addr[b*BG_ADDR_W+:BG_ADDR_W] = bank_addr;

      slec_ram_sp #(
          .WIDTH       (BG_S),
          .DEPTH       (NUM_SLOTS * FG_WORDS / 2),
          .READ_LATENCY(RAM_LATENCY)
      ) u_bg_ram (
          .clk  (clk),
          .ce   (bank_ce),
          .we   (bank_we),
          .addr (bank_addr),
          .wdata(bank_wdata),
          .rdata(bg_rdata[b*BG_S+:BG_S])
      );

      slec_mem_decode #(
          .CODES(`SLEC_BG_CODES)
      ) u_decode (
          .clk(clk),
          .rst_n(rst_n_local[RESET_UNIT]),
          .read_valid(bank_read),
          .read_ok(bank_read_ok),
          .read_index(bank_read_index),
          .read_word(bank_read_word),
          .stored(bg_rdata[b*BG_S+:BG_S]),
          .data_reg(bg_data[b*BG_W+:BG_W]),
          .good_reg(bg_good[b]),
          .error_reg(bg_error[b]),
          .fixed_reg(bg_fixed[b]),
          .code_corrected_reg(bg_code_corrected[b*`SLEC_BG_CODES+:`SLEC_BG_CODES]),
          .code_uncorrectable_reg(bg_code_uncorrectable[b*`SLEC_BG_CODES+:`SLEC_BG_CODES]),
          .syndrome_reg          (bg_syndrome[b*`SLEC_BG_CODES*`SLEC_ECC_CHECK_W+:`SLEC_BG_CODES*`SLEC_ECC_CHECK_W]),
          .index_reg(bg_log_index[b*9+:9]),
          .word_reg(bg_log_word[b*LOG_WORD_W+:LOG_WORD_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------
  // Lanes 0 foreground, 1 and 2 background banks, 3 history, 4 park. Codes
  // are padded to the background's twelve.
  localparam LANES = 5;
  localparam MAX_CODES = `SLEC_BG_CODES;
  localparam CHECK_W = `SLEC_ECC_CHECK_W;
  localparam FG_PAD = MAX_CODES - `SLEC_FG_CODES;
  localparam HIST_PAD = MAX_CODES - `SLEC_HIST_CODES;

  slec_mem_log #(
      .LANES    (LANES),
      .MAX_CODES(MAX_CODES)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n_local[RESET_LOG]),
      .lane_fixed({park_fixed, hist_fixed, bg_fixed, fg_fixed}),
      .lane_error({park_error, hist_error, bg_error, fg_error}),
      .lane_code_corrected({
        {FG_PAD{1'b0}},
        park_code_corrected,
        {HIST_PAD{1'b0}},
        hist_code_corrected,
        bg_code_corrected,
        {FG_PAD{1'b0}},
        fg_code_corrected
      }),
      .lane_code_uncorrectable({
        {FG_PAD{1'b0}},
        park_code_uncorrectable,
        {HIST_PAD{1'b0}},
        hist_code_uncorrectable,
        bg_code_uncorrectable,
        {FG_PAD{1'b0}},
        fg_code_uncorrectable
      }),
      .lane_syndrome({
        {(FG_PAD * CHECK_W) {1'b0}},
        park_syndrome,
        {(HIST_PAD * CHECK_W) {1'b0}},
        hist_syndrome,
        bg_syndrome,
        {(FG_PAD * CHECK_W) {1'b0}},
        fg_syndrome
      }),
      .lane_index({park_log_index, hist_log_index, bg_log_index, fg_log_index}),
      .lane_word({park_log_word, hist_log_word, bg_log_word, fg_log_word}),
      .clear_valid(ecc_clear_valid),
      .clear_mask(ecc_clear_mask),
      .ecc_count(ecc_count),
      .ecc_capture(ecc_capture),
      .ecc_corrected(ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Fixed-latency responses
  // ---------------------------------------------------------------------------
  // The memories return registered data in stage 4 and the decoders register
  // it in stage 5, where it is zeroed or selected by bank on the way to the
  // port. The decoder flags carry the validity of each read.
  reg fgv_valid2_reg;
  reg fgv_valid3_reg;
  reg fgv_valid4_reg;
  reg fgv_valid5_reg;
  reg fgv_set2_reg;
  reg fgv_set3_reg;
  reg fgv_set4_reg;
  reg fgv_set5_reg;
  reg coef_valid2_reg;
  reg coef_valid3_reg;
  reg coef_valid4_reg;
  reg coef_valid5_reg;
  reg fg_hist_valid2_reg;
  reg fg_hist_valid3_reg;
  reg fg_hist_valid4_reg;
  reg fg_hist_valid5_reg;
  reg bg_hist_valid2_reg;
  reg bg_hist_valid3_reg;
  reg bg_hist_valid4_reg;
  reg bg_hist_valid5_reg;
  reg bg_read_valid2_reg;
  reg bg_read_valid3_reg;
  reg bg_read_valid4_reg;
  reg bg_read_valid5_reg;
  reg bg_read_bank2_reg;
  reg bg_read_bank3_reg;
  reg bg_read_bank4_reg;
  reg bg_read_bank5_reg;
  reg bg_read_warm2_reg;
  reg bg_read_warm3_reg;
  reg bg_read_warm4_reg;
  reg bg_read_warm5_reg;

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      fgv_valid2_reg <= 1'b0;
      fgv_valid3_reg <= 1'b0;
      fgv_valid4_reg <= 1'b0;
      fgv_valid5_reg <= 1'b0;
      coef_valid2_reg <= 1'b0;
      coef_valid3_reg <= 1'b0;
      coef_valid4_reg <= 1'b0;
      coef_valid5_reg <= 1'b0;
      fg_hist_valid2_reg <= 1'b0;
      fg_hist_valid3_reg <= 1'b0;
      fg_hist_valid4_reg <= 1'b0;
      fg_hist_valid5_reg <= 1'b0;
      bg_hist_valid2_reg <= 1'b0;
      bg_hist_valid3_reg <= 1'b0;
      bg_hist_valid4_reg <= 1'b0;
      bg_hist_valid5_reg <= 1'b0;
      bg_read_valid2_reg <= 1'b0;
      bg_read_valid3_reg <= 1'b0;
      bg_read_valid4_reg <= 1'b0;
      bg_read_valid5_reg <= 1'b0;
    end else begin
      fgv_valid2_reg <= fgv_valid1_reg;
      fgv_valid3_reg <= fgv_valid2_reg;
      fgv_valid4_reg <= fgv_valid3_reg;
      fgv_valid5_reg <= fgv_valid4_reg;
      coef_valid2_reg <= coef_valid1_reg;
      coef_valid3_reg <= coef_valid2_reg;
      coef_valid4_reg <= coef_valid3_reg;
      coef_valid5_reg <= coef_valid4_reg;
      fg_hist_valid2_reg <= fg_hist_valid1_reg;
      fg_hist_valid3_reg <= fg_hist_valid2_reg;
      fg_hist_valid4_reg <= fg_hist_valid3_reg;
      fg_hist_valid5_reg <= fg_hist_valid4_reg;
      bg_hist_valid2_reg <= bg_hist_valid1_reg;
      bg_hist_valid3_reg <= bg_hist_valid2_reg;
      bg_hist_valid4_reg <= bg_hist_valid3_reg;
      bg_hist_valid5_reg <= bg_hist_valid4_reg;
      bg_read_valid2_reg <= bg_read_valid1_reg;
      bg_read_valid3_reg <= bg_read_valid2_reg;
      bg_read_valid4_reg <= bg_read_valid3_reg;
      bg_read_valid5_reg <= bg_read_valid4_reg;
    end
  end

  always @(posedge clk) begin
    fgv_set2_reg <= fgv_bits[fgv_channel1_reg];
    fgv_set3_reg <= fgv_set2_reg;
    fgv_set4_reg <= fgv_set3_reg;
    fgv_set5_reg <= fgv_set4_reg;
    bg_read_bank2_reg <= bg_read_word1_reg[0];
    bg_read_bank3_reg <= bg_read_bank2_reg;
    bg_read_bank4_reg <= bg_read_bank3_reg;
    bg_read_bank5_reg <= bg_read_bank4_reg;
    bg_read_warm2_reg <= bg_read_warm1_reg;
    bg_read_warm3_reg <= bg_read_warm2_reg;
    bg_read_warm4_reg <= bg_read_warm3_reg;
    bg_read_warm5_reg <= bg_read_warm4_reg;
  end

  // A warm read returns the park word as Q1.23, each tap shifted left by 8
  wire [BG_W-1:0] park_wide;

  genvar j;
  generate
    for (j = 0; j < `SLEC_WORD_TAPS; j = j + 1) begin : g_park_wide
      assign park_wide[j*`SLEC_BG_COEF_W+:`SLEC_BG_COEF_W] = {
        park_data[j*`SLEC_FG_COEF_W+:`SLEC_FG_COEF_W], 8'h00
      };
    end
  endgenerate

  wire [BG_W-1:0] bank_read_data = bg_read_bank5_reg ? bg_data[BG_W+:BG_W] : bg_data[0+:BG_W];
  wire bank_read_good = bg_read_bank5_reg ? bg_good[1] : bg_good[0];
  wire bank_read_error = bg_read_bank5_reg ? bg_error[1] : bg_error[0];
  wire [BG_W-1:0] bg_read_data = bg_read_warm5_reg ? park_wide : bank_read_data;
  wire bg_read_good = bg_read_warm5_reg ? park_good : bank_read_good;
  wire bg_read_error = bg_read_warm5_reg ? park_error : bank_read_error;

  assign fg_fgv_rsp_valid     = fgv_valid5_reg;
  assign fg_fgv_rsp_set       = fgv_set5_reg;
  assign fg_coef_rsp_valid    = coef_valid5_reg;
  assign fg_coef_rsp_data     = fg_good ? fg_data : {FG_W{1'b0}};
  assign fg_hist_rsp_valid    = fg_hist_valid5_reg;
  assign fg_hist_rsp_data     = hist_good ? hist_data : {HIST_W{1'b0}};
  assign bg_hist_rsp_valid    = bg_hist_valid5_reg;
  assign bg_hist_rsp_data     = hist_good ? hist_data : {HIST_W{1'b0}};
  assign bg_hist_rsp_error    = bg_hist_valid5_reg && hist_error;
  assign bg_coef_rd_rsp_valid = bg_read_valid5_reg;
  assign bg_coef_rd_rsp_data  = bg_read_good ? bg_read_data : {BG_W{1'b0}};
  assign bg_coef_rd_rsp_error = bg_read_valid5_reg && bg_read_error;

endmodule
