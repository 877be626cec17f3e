// =============================================================================
// slec_nlp.v
// Residual echo suppression with comfort noise
// =============================================================================

`include "slec_defs.vh"

module slec_nlp #(
    parameter NUM_CHANNELS = 512,
    parameter CH_W         = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1,
    parameter CNG_EN       = 1
) (
    input wire clk,
    input wire rst_n,

    input wire            init_valid,
    input wire [CH_W-1:0] init_index,

    input wire                   apply_valid,
    input wire [       CH_W-1:0] apply_channel,
    // verilator lint_off UNUSEDSIGNAL
    // Only the NLP fields of the broadcast are kept.
    input wire [`SLEC_CFG_W-1:0] apply_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input wire                   apply_new_call,
    input wire                   apply_tail_change,

    input wire                     dtd_fst_valid,
    input wire [         CH_W-1:0] dtd_fst_channel,
    input wire [`SLEC_LEVEL_W-1:0] dtd_fst_x_level,
    // verilator lint_off UNUSEDSIGNAL
    // The suppression rule uses no send-in level.
    input wire [`SLEC_LEVEL_W-1:0] dtd_fst_z_level,
    // verilator lint_on UNUSEDSIGNAL
    input wire                     dtd_fst_tone_disabled,
    input wire [`SLEC_LEVEL_W-1:0] dtd_fst_far_level,
    input wire                     dtd_fst_near_end,
    // verilator lint_off UNUSEDSIGNAL
    // The suppression rule does not act on a path change.
    input wire                     dtd_fst_path_change,
    // verilator lint_on UNUSEDSIGNAL

    input  wire                     fg_cf_valid,
    output wire                     fg_cf_ready,
    input  wire [         CH_W-1:0] fg_cf_channel,
    input  wire [`SLEC_FRAME_W-1:0] fg_cf_data,
    input  wire [`SLEC_FRAME_W-1:0] fg_cf_raw,
    input  wire [`SLEC_FLAGS_W-1:0] fg_cf_flags,
    input  wire [  `SLEC_LAW_W-1:0] fg_cf_law,
    input  wire                     fg_cf_bypass,
    input  wire                     fg_cf_mute,
    input  wire                     fg_done,

    output wire                     cf_valid,
    input  wire                     cf_ready,
    output wire [         CH_W-1:0] cf_channel,
    output wire [`SLEC_FRAME_W-1:0] cf_data,
    output wire [`SLEC_FRAME_W-1:0] cf_raw,
    output wire [`SLEC_FLAGS_W-1:0] cf_flags,
    output wire [  `SLEC_LAW_W-1:0] cf_law,
    output wire                     cf_bypass,
    output wire                     cf_mute,
    output wire                     nlp_done,

    output wire                       stat_valid,
    input  wire                       stat_ready,
    output wire [           CH_W-1:0] stat_channel,
    output wire [`SLEC_STAT_ID_W-1:0] stat_id,
    output wire [               31:0] stat_value
);

  // -------------------------------------------------------------------------
  // Reset stage
  // -------------------------------------------------------------------------
  localparam RESET_UNIT = 0;
  localparam RESET_RULE = 1;
  localparam RESET_OUT = 2;
  localparam RESET_STAT = 3;
  localparam RESET_COPIES = 4;

  wire [RESET_COPIES-1:0] rst_n_local;

  slec_reset_stage #(
      .COPIES(RESET_COPIES)
  ) u_reset_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_n_local(rst_n_local)
  );

  // -------------------------------------------------------------------------
  // Parameters
  // -------------------------------------------------------------------------
  localparam SAMPLES = `SLEC_FRAME_SAMPLES;
  localparam SAMPLE_W = `SLEC_SAMPLE_W;
  localparam FRAME_W = `SLEC_FRAME_W;
  localparam LEVEL_W = `SLEC_LEVEL_W;
  localparam NOISE_W = 23;
  localparam SEED_W = 32;
  localparam OUT_DEPTH = 4;
  localparam OUT_IDX_W = 2;
  localparam OUT_COUNT_W = 3;
  localparam STAT_DEPTH = 4;
  localparam STAT_COUNT_W = 3;
  localparam RESET_DEPTH = 8;
  localparam RESET_PTR_W = 3;
  localparam RESET_COUNT_W = 4;

  localparam [SEED_W-1:0] SEED_BASE = 32'h5EED_0000;
  localparam [LEVEL_W-1:0] FAR_MIN = 19'd512;

  // Config word
  localparam CFG_NLP = 0;
  localparam CFG_CNG = 1;
  localparam CFG_MARGIN_LSB = 2;
  localparam CFG_ATTACK_LSB = 10;
  localparam CFG_RELEASE_LSB = 14;
  localparam CFG_TAIL_LSB = 22;
  localparam CFG_WORD_W = 27;

  // Snapshot word
  localparam SNAP_NEAR = 0;
  localparam SNAP_TONE = 1;
  localparam SNAP_ACTIVE = 2;
  localparam SNAP_FAR_LSB = 3;
  localparam SNAP_WORD_W = SNAP_FAR_LSB + LEVEL_W;

  // State word, the seed field exists only with the generator
  localparam ST_FIRST = 0;
  localparam ST_SUPPRESS = 1;
  localparam ST_COUNT_LSB = 2;
  localparam ST_HOLD_LSB = 10;
  localparam ST_REF_LSB = 18;
  localparam ST_NOISE_LSB = ST_REF_LSB + LEVEL_W;
  localparam ST_SEED_LSB = ST_NOISE_LSB + NOISE_W;
  localparam STATE_WORD_W = ST_SEED_LSB + ((CNG_EN != 0) ? SEED_W : 0);

  // -------------------------------------------------------------------------
  // Input register
  // -------------------------------------------------------------------------
  // fg_cf_ready comes from registers only. A frame waits here until its
  // three RAM reads can be issued, which caps the stream at one frame every
  // two cycles.
  reg                      active_reg;
  reg                      in_valid_reg;
  reg  [         CH_W-1:0] in_channel_reg;
  reg  [      FRAME_W-1:0] in_data_reg;
  reg  [      FRAME_W-1:0] in_raw_reg;
  reg  [`SLEC_FLAGS_W-1:0] in_flags_reg;
  reg  [  `SLEC_LAW_W-1:0] in_law_reg;
  reg                      in_bypass_reg;
  reg                      in_mute_reg;

  wire                     issue;

  assign fg_cf_ready = active_reg && !in_valid_reg;

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      active_reg   <= 1'b0;
      in_valid_reg <= 1'b0;
    end else begin
      active_reg <= 1'b1;
      if (fg_cf_valid && fg_cf_ready) begin
        in_valid_reg <= 1'b1;
      end else if (issue) begin
        in_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (fg_cf_valid && fg_cf_ready) begin
      in_channel_reg <= fg_cf_channel;
      in_data_reg    <= fg_cf_data;
      in_raw_reg     <= fg_cf_raw;
      in_flags_reg   <= fg_cf_flags;
      in_law_reg     <= fg_cf_law;
      in_bypass_reg  <= fg_cf_bypass;
      in_mute_reg    <= fg_cf_mute;
    end
  end

  // -------------------------------------------------------------------------
  // State resets from the apply broadcast
  // -------------------------------------------------------------------------
  // A reset is written only while no frame is in flight, so it always lands
  // after the write-back of an earlier frame of the same channel. Frames are
  // held back while one waits, which bounds the queue at five entries.
  wire apply_reset = apply_valid && (apply_new_call || apply_tail_change);
  wire pipe_busy;
  reg [CH_W-1:0] reset_queue_reg[0:RESET_DEPTH-1];
  reg [RESET_PTR_W-1:0] reset_read_reg;
  reg [RESET_PTR_W-1:0] reset_write_reg;
  reg [RESET_COUNT_W-1:0] reset_count_reg;
  wire reset_queued = reset_count_reg != {RESET_COUNT_W{1'b0}};
  wire reset_slot = !pipe_busy && !init_valid;
  wire reset_direct = reset_slot && apply_reset && !reset_queued;
  wire reset_pop = reset_slot && reset_queued;
  wire reset_push = apply_reset && !reset_direct;
  wire reset_write = reset_direct || reset_pop;
  wire [CH_W-1:0] reset_channel = reset_queued ? reset_queue_reg[reset_read_reg] : apply_channel;

  always @(posedge clk) begin
    if (reset_push) begin
      reset_queue_reg[reset_write_reg] <= apply_channel;
    end
  end

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      reset_read_reg  <= {RESET_PTR_W{1'b0}};
      reset_write_reg <= {RESET_PTR_W{1'b0}};
      reset_count_reg <= {RESET_COUNT_W{1'b0}};
    end else begin
      reset_read_reg  <= reset_read_reg + reset_pop;
      reset_write_reg <= reset_write_reg + reset_push;
      reset_count_reg <= reset_count_reg + reset_push - reset_pop;
    end
  end

  // -------------------------------------------------------------------------
  // Issue
  // -------------------------------------------------------------------------
  wire                    out_free;
  wire [   OUT_IDX_W-1:0] out_index;
  wire                    rule_valid;
  reg  [STAT_COUNT_W-1:0] stat_reserved_reg;
  wire                    stat_pop;

  assign issue = in_valid_reg && !init_valid && !apply_valid && !dtd_fst_valid && !rule_valid &&
      !reset_queued && out_free && (stat_reserved_reg != STAT_DEPTH[STAT_COUNT_W-1:0]);

  // -------------------------------------------------------------------------
  // Config RAM
  // -------------------------------------------------------------------------
  wire [CFG_WORD_W-1:0] cfg_apply_word = {
    apply_cfg[`SLEC_CFG_TAIL_MSB:`SLEC_CFG_TAIL_LSB],
    apply_cfg[`SLEC_CFG_NLP_RELEASE_MSB:`SLEC_CFG_NLP_RELEASE_LSB],
    apply_cfg[`SLEC_CFG_NLP_ATTACK_MSB:`SLEC_CFG_NLP_ATTACK_LSB],
    apply_cfg[`SLEC_CFG_NLP_MARGIN_MSB:`SLEC_CFG_NLP_MARGIN_LSB],
    apply_cfg[`SLEC_CFG_CNG],
    apply_cfg[`SLEC_CFG_NLP]
  };
  wire cfg_write = init_valid || apply_valid;
  wire [CFG_WORD_W-1:0] cfg_rdata;

  slec_ram_sp #(
      .WIDTH (CFG_WORD_W),
      .DEPTH (NUM_CHANNELS),
      .ADDR_W(CH_W)
  ) u_cfg_ram (
      .clk  (clk),
      .ce   (cfg_write || issue),
      .we   (cfg_write),
      .addr (init_valid ? init_index : (apply_valid ? apply_channel : in_channel_reg)),
      .wdata(init_valid ? {CFG_WORD_W{1'b0}} : cfg_apply_word),
      .rdata(cfg_rdata)
  );

  // -------------------------------------------------------------------------
  // Snapshot RAM
  // -------------------------------------------------------------------------
  wire [SNAP_WORD_W-1:0] snap_dtd_word = {
    dtd_fst_far_level, dtd_fst_x_level >= FAR_MIN, dtd_fst_tone_disabled, dtd_fst_near_end
  };
  wire snap_write = init_valid || dtd_fst_valid;
  wire [SNAP_WORD_W-1:0] snap_rdata;

  slec_ram_sp #(
      .WIDTH (SNAP_WORD_W),
      .DEPTH (NUM_CHANNELS),
      .ADDR_W(CH_W)
  ) u_snap_ram (
      .clk  (clk),
      .ce   (snap_write || issue),
      .we   (snap_write),
      .addr (init_valid ? init_index : (dtd_fst_valid ? dtd_fst_channel : in_channel_reg)),
      .wdata(init_valid ? {SNAP_WORD_W{1'b0}} : snap_dtd_word),
      .rdata(snap_rdata)
  );

  // -------------------------------------------------------------------------
  // State RAM
  // -------------------------------------------------------------------------
  wire [        CH_W-1:0] rule_channel;
  wire                    rule_suppress;
  wire [             7:0] rule_count;
  wire [             7:0] rule_hold;
  wire [     NOISE_W-1:0] rule_noise;
  wire [     LEVEL_W-1:0] rule_ref;
  wire [        CH_W-1:0] clear_channel = init_valid ? init_index : reset_channel;

  // verilator lint_off UNUSEDSIGNAL
  // Generator signals are left unused when CNG_EN is 0.
  wire [      SEED_W-1:0] rule_seed;
  wire [      SEED_W-1:0] clear_seed = SEED_BASE + {{(SEED_W - CH_W) {1'b0}}, clear_channel};
  wire [            63:0] rule_bits;
  wire [            15:0] rule_amplitude;
  wire                    rule_fill;
  // verilator lint_on UNUSEDSIGNAL
  wire [STATE_WORD_W-1:0] clear_word;
  wire [STATE_WORD_W-1:0] rule_word;

  generate
    if (CNG_EN != 0) begin : g_seed_field
      assign clear_word = {clear_seed, {NOISE_W{1'b0}}, {LEVEL_W{1'b0}}, 8'd0, 8'd0, 1'b0, 1'b1};
      assign rule_word = {
        rule_seed, rule_noise, rule_ref, rule_hold, rule_count, rule_suppress, 1'b0
      };
    end else begin : g_no_seed_field
      assign clear_word = {{NOISE_W{1'b0}}, {LEVEL_W{1'b0}}, 8'd0, 8'd0, 1'b0, 1'b1};
      assign rule_word  = {rule_noise, rule_ref, rule_hold, rule_count, rule_suppress, 1'b0};
    end
  endgenerate

  wire                    state_clear = init_valid || reset_write;
  wire                    state_write = state_clear || rule_valid;
  wire [STATE_WORD_W-1:0] state_rdata;

  slec_ram_sp #(
      .WIDTH (STATE_WORD_W),
      .DEPTH (NUM_CHANNELS),
      .ADDR_W(CH_W)
  ) u_state_ram (
      .clk  (clk),
      .ce   (state_write || issue),
      .we   (state_write),
      .addr (state_clear ? clear_channel : (rule_valid ? rule_channel : in_channel_reg)),
      .wdata(state_clear ? clear_word : rule_word),
      .rdata(state_rdata)
  );

  // -------------------------------------------------------------------------
  // Stage 1 register
  // -------------------------------------------------------------------------
  reg                 s1_valid_reg;
  reg [     CH_W-1:0] s1_channel_reg;
  reg [OUT_IDX_W-1:0] s1_index_reg;
  reg [  FRAME_W-1:0] s1_data_reg;
  reg                 s1_bypass_reg;
  reg                 s1_mute_reg;

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      s1_channel_reg <= in_channel_reg;
      s1_index_reg   <= out_index;
      s1_data_reg    <= in_data_reg;
      s1_bypass_reg  <= in_bypass_reg;
      s1_mute_reg    <= in_mute_reg;
    end
  end

  wire [SEED_W-1:0] state_seed;

  generate
    if (CNG_EN != 0) begin : g_seed_read
      assign state_seed = state_rdata[ST_SEED_LSB+:SEED_W];
    end else begin : g_no_seed_read
      assign state_seed = {SEED_W{1'b0}};
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Rule pipeline
  // -------------------------------------------------------------------------
  wire [OUT_IDX_W-1:0] rule_index;
  wire                 rule_tone_disabled;
  wire                 rule_send_state;
  wire                 rule_send_clipped;
  wire                 rule_send_noise;
  wire                 rule_busy;

  slec_nlp_rule #(
      .CH_W  (CH_W),
      .IDX_W (OUT_IDX_W),
      .CNG_EN(CNG_EN)
  ) u_rule (
      .clk              (clk),
      .rst_n            (rst_n_local[RESET_RULE]),
      .in_valid         (s1_valid_reg),
      .in_channel       (s1_channel_reg),
      .in_index         (s1_index_reg),
      .in_data          (s1_data_reg),
      .in_bypass        (s1_bypass_reg),
      .in_mute          (s1_mute_reg),
      .in_nlp           (cfg_rdata[CFG_NLP]),
      .in_cng           (cfg_rdata[CFG_CNG]),
      .in_margin        (cfg_rdata[CFG_MARGIN_LSB+:8]),
      .in_attack        (cfg_rdata[CFG_ATTACK_LSB+:4]),
      .in_release       (cfg_rdata[CFG_RELEASE_LSB+:8]),
      .in_tail          (cfg_rdata[CFG_TAIL_LSB+:5]),
      .in_far_level     (snap_rdata[SNAP_FAR_LSB+:LEVEL_W]),
      .in_far_active    (snap_rdata[SNAP_ACTIVE]),
      .in_near_end      (snap_rdata[SNAP_NEAR]),
      .in_tone_disabled (snap_rdata[SNAP_TONE]),
      .in_noise         (state_rdata[ST_NOISE_LSB+:NOISE_W]),
      .in_seed          (state_seed),
      .in_suppress      (state_rdata[ST_SUPPRESS]),
      .in_count         (state_rdata[ST_COUNT_LSB+:8]),
      .in_hold          (state_rdata[ST_HOLD_LSB+:8]),
      .in_ref           (state_rdata[ST_REF_LSB+:LEVEL_W]),
      .in_first         (state_rdata[ST_FIRST]),
      .out_valid        (rule_valid),
      .out_channel      (rule_channel),
      .out_index        (rule_index),
      .out_suppress     (rule_suppress),
      .out_count        (rule_count),
      .out_hold         (rule_hold),
      .out_noise        (rule_noise),
      .out_seed         (rule_seed),
      .out_ref          (rule_ref),
      .out_bits         (rule_bits),
      .out_amplitude    (rule_amplitude),
      .out_fill         (rule_fill),
      .out_tone_disabled(rule_tone_disabled),
      .out_send_state   (rule_send_state),
      .out_send_clipped (rule_send_clipped),
      .out_send_noise   (rule_send_noise),
      .busy             (rule_busy)
  );

  assign pipe_busy = s1_valid_reg || rule_busy;

  // -------------------------------------------------------------------------
  // Comfort noise samples
  // -------------------------------------------------------------------------
  wire [FRAME_W-1:0] fill_data;

  genvar k;
  generate
    for (k = 0; k < SAMPLES; k = k + 1) begin : g_sample
      if (CNG_EN != 0) begin : g_noise
        wire [7:0] random = {
          rule_bits[8*k],
          rule_bits[8*k+1],
          rule_bits[8*k+2],
          rule_bits[8*k+3],
          rule_bits[8*k+4],
          rule_bits[8*k+5],
          rule_bits[8*k+6],
          rule_bits[8*k+7]
        };
        // 2r + 1 - 256 is r with its top bit inverted and a one appended
        wire signed [8:0] uniform = {~random[7], random[6:0], 1'b1};
        // verilator lint_off UNUSEDSIGNAL
        // The low eleven bits are the discarded fraction.
        wire signed [25:0] product = uniform * $signed({1'b0, rule_amplitude});
        // verilator lint_on UNUSEDSIGNAL
        wire [15:0] scaled = {product[25], product[25:11]};
        assign fill_data[SAMPLE_W*k+:SAMPLE_W] = rule_fill ? scaled : {SAMPLE_W{1'b0}};
      end else begin : g_silence
        assign fill_data[SAMPLE_W*k+:SAMPLE_W] = {SAMPLE_W{1'b0}};
      end
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Output buffer
  // -------------------------------------------------------------------------
  wire [ OUT_COUNT_W-1:0] out_count;
  // verilator lint_off UNUSEDSIGNAL
  // The statistics count is read by the bound checker.
  wire [STAT_COUNT_W-1:0] stat_count;
  // verilator lint_on UNUSEDSIGNAL

  slec_nlp_out #(
      .CH_W   (CH_W),
      .DEPTH  (OUT_DEPTH),
      .IDX_W  (OUT_IDX_W),
      .COUNT_W(OUT_COUNT_W)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n_local[RESET_OUT]),
      .alloc        (issue),
      .alloc_index  (out_index),
      .alloc_free   (out_free),
      .alloc_channel(in_channel_reg),
      .alloc_data   (in_data_reg),
      .alloc_raw    (in_raw_reg),
      .alloc_flags  (in_flags_reg),
      .alloc_law    (in_law_reg),
      .alloc_bypass (in_bypass_reg),
      .alloc_mute   (in_mute_reg),
      .done_valid   (rule_valid),
      .done_index   (rule_index),
      .done_replace (rule_suppress),
      .done_data    (fill_data),
      .done_bypass  (rule_tone_disabled),
      .cf_valid     (cf_valid),
      .cf_ready     (cf_ready),
      .cf_channel   (cf_channel),
      .cf_data      (cf_data),
      .cf_raw       (cf_raw),
      .cf_flags     (cf_flags),
      .cf_law       (cf_law),
      .cf_bypass    (cf_bypass),
      .cf_mute      (cf_mute),
      .count        (out_count)
  );

  // -------------------------------------------------------------------------
  // End of PROCESS
  // -------------------------------------------------------------------------
  // fg_done is held back until every accepted frame has left on cf_* and so
  // has written its state back. The next COMMIT rewrites the config,
  // snapshot and state words that a waiting frame would still read.
  reg  done_pending_reg;
  wire frames_empty = !in_valid_reg && (out_count == {OUT_COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      done_pending_reg <= 1'b0;
    end else begin
      done_pending_reg <= fg_done || (done_pending_reg && !frames_empty);
    end
  end

  assign nlp_done = done_pending_reg && frames_empty;

  // -------------------------------------------------------------------------
  // Statistics
  // -------------------------------------------------------------------------
  // An entry is reserved at issue and returned when the frame pushes nothing
  // or when its entry leaves the queue.
  wire stat_push = rule_valid && (rule_send_state || rule_send_clipped || rule_send_noise);
  wire stat_unused = rule_valid && !stat_push;

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      stat_reserved_reg <= {STAT_COUNT_W{1'b0}};
    end else begin
      stat_reserved_reg <= stat_reserved_reg + issue - stat_unused - stat_pop;
    end
  end

  slec_nlp_stat #(
      .CH_W   (CH_W),
      .DEPTH  (STAT_DEPTH),
      .PTR_W  (2),
      .COUNT_W(STAT_COUNT_W)
  ) u_stat (
      .clk             (clk),
      .rst_n           (rst_n_local[RESET_STAT]),
      .push            (stat_push),
      .push_channel    (rule_channel),
      .push_state      (rule_send_state),
      .push_clipped    (rule_send_clipped),
      .push_noise      (rule_send_noise),
      .push_suppress   (rule_suppress),
      .push_noise_level(rule_noise[NOISE_W-1:4]),
      .stat_valid      (stat_valid),
      .stat_ready      (stat_ready),
      .stat_channel    (stat_channel),
      .stat_id         (stat_id),
      .stat_value      (stat_value),
      .pop             (stat_pop),
      .count           (stat_count)
  );

endmodule
