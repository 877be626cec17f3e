// =============================================================================
// slec_dtd.v
// Near-end speech and echo path change detector
// =============================================================================

`include "slec_defs.vh"

module slec_dtd #(
    parameter NUM_CHANNELS = 512,
    parameter CH_W         = $clog2(NUM_CHANNELS)
) (
    input wire clk,
    input wire rst_n,

    input wire            init_valid,
    input wire [CH_W-1:0] init_index,

    input wire                   apply_valid,
    input wire [       CH_W-1:0] apply_channel,
    // verilator lint_off UNUSEDSIGNAL
    // Only the detector fields are kept
    input wire [`SLEC_CFG_W-1:0] apply_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input wire                   apply_new_call,
    input wire                   apply_tail_change,

    input wire                     tone_fst_valid,
    input wire [         CH_W-1:0] tone_fst_channel,
    input wire [`SLEC_LEVEL_W-1:0] tone_fst_x_level,
    input wire [`SLEC_LEVEL_W-1:0] tone_fst_z_level,
    input wire                     tone_fst_disabled,

    input wire                     fg_fst_valid,
    input wire [         CH_W-1:0] fg_fst_channel,
    input wire [`SLEC_LEVEL_W-1:0] fg_fst_level,
    input wire                     bg_fst_valid,
    input wire [         CH_W-1:0] bg_fst_channel,
    input wire [`SLEC_LEVEL_W-1:0] bg_fst_level,

    output wire                     dtd_fst_valid,
    output wire [         CH_W-1:0] dtd_fst_channel,
    output wire [`SLEC_LEVEL_W-1:0] dtd_fst_x_level,
    output wire [`SLEC_LEVEL_W-1:0] dtd_fst_z_level,
    output wire                     dtd_fst_tone_disabled,
    output wire [`SLEC_LEVEL_W-1:0] dtd_fst_far_level,
    output wire                     dtd_fst_near_end,
    output wire                     dtd_fst_path_change,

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
  localparam RESET_UNIT = 0;
  localparam RESET_STATE = 1;
  localparam RESET_BEAT = 2;
  localparam RESET_QUEUE = 3;
  localparam RESET_COPIES = 4;

  wire [RESET_COPIES-1:0] rst_n_local;

  slec_reset_stage #(
      .COPIES(RESET_COPIES)
  ) u_reset_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_n_local(rst_n_local)
  );

  // ===========================================================================
  // Widths and word layout
  // ===========================================================================
  localparam LEVEL_W = `SLEC_LEVEL_W;
  localparam STATE_W = 267;
  localparam CFG_W = 24;
  localparam REPORT_COUNT_W = 8;
  localparam FIFO_DEPTH = 4;
  localparam FREE_W = $clog2(FIFO_DEPTH + 1);
  localparam QUEUE_DEPTH = NUM_CHANNELS + 4;
  localparam QUEUE_USED_W = $clog2(QUEUE_DEPTH + 1);

  // Reporting fields, the low bits of the state word
  localparam ST_REPORT_COUNT_LSB = 0;
  localparam ST_REPORT_UPDATE = ST_REPORT_COUNT_LSB + REPORT_COUNT_W;
  localparam ST_REPORT_BITS_LSB = ST_REPORT_UPDATE + 1;

  // ===========================================================================
  // Per-channel flags
  // ===========================================================================
  // mark: new call or tail change applied, bg_seen: e_b level stored since
  // the last beat, pending: the last record has not met its strobe
  reg  [NUM_CHANNELS-1:0] mark_reg;
  reg  [NUM_CHANNELS-1:0] bg_seen_reg;
  reg  [NUM_CHANNELS-1:0] pending_reg;

  wire                    beat_write;
  wire [        CH_W-1:0] beat_write_channel;
  wire                    report_clear;
  reg  [        CH_W-1:0] report_channel_reg;

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      mark_reg    <= {NUM_CHANNELS{1'b0}};
      bg_seen_reg <= {NUM_CHANNELS{1'b0}};
      pending_reg <= {NUM_CHANNELS{1'b0}};
    end else begin
      if (tone_fst_valid) begin
        mark_reg[tone_fst_channel]    <= 1'b0;
        bg_seen_reg[tone_fst_channel] <= 1'b0;
      end
      if (apply_valid && (apply_new_call || apply_tail_change)) begin
        mark_reg[apply_channel] <= 1'b1;
      end
      if (bg_fst_valid) begin
        bg_seen_reg[bg_fst_channel] <= 1'b1;
      end
      if (report_clear) begin
        pending_reg[report_channel_reg] <= 1'b0;
      end
      if (beat_write) begin
        pending_reg[beat_write_channel] <= 1'b1;
      end
      if (init_valid) begin
        mark_reg[init_index]    <= 1'b0;
        bg_seen_reg[init_index] <= 1'b0;
        pending_reg[init_index] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Configuration and error levels
  // ===========================================================================
  wire [CFG_W-1:0] apply_fields = {
    apply_cfg[`SLEC_CFG_PATH_MARGIN_MSB:`SLEC_CFG_PATH_MARGIN_LSB],
    apply_cfg[`SLEC_CFG_NEAR_HOLD_MSB:`SLEC_CFG_NEAR_HOLD_LSB],
    apply_cfg[`SLEC_CFG_NEAR_MARGIN_MSB:`SLEC_CFG_NEAR_MARGIN_LSB]
  };

  wire [CFG_W-1:0] cfg_rdata;
  wire [LEVEL_W-1:0] ef_rdata;
  wire [LEVEL_W-1:0] eb_rdata;

  wire cfg_write = init_valid || apply_valid;

  slec_ram_sp #(
      .WIDTH (CFG_W),
      .DEPTH (NUM_CHANNELS),
      .ADDR_W(CH_W)
  ) u_cfg_ram (
      .clk  (clk),
      .ce   (cfg_write || tone_fst_valid),
      .we   (cfg_write),
      .addr (init_valid ? init_index : apply_valid ? apply_channel : tone_fst_channel),
      .wdata(init_valid ? {CFG_W{1'b0}} : apply_fields),
      .rdata(cfg_rdata)
  );

  wire ef_write = init_valid || fg_fst_valid;

  slec_ram_sp #(
      .WIDTH (LEVEL_W),
      .DEPTH (NUM_CHANNELS),
      .ADDR_W(CH_W)
  ) u_ef_ram (
      .clk  (clk),
      .ce   (ef_write || tone_fst_valid),
      .we   (ef_write),
      .addr (init_valid ? init_index : fg_fst_valid ? fg_fst_channel : tone_fst_channel),
      .wdata(init_valid ? {LEVEL_W{1'b0}} : fg_fst_level),
      .rdata(ef_rdata)
  );

  wire eb_write = init_valid || bg_fst_valid;

  slec_ram_sp #(
      .WIDTH (LEVEL_W),
      .DEPTH (NUM_CHANNELS),
      .ADDR_W(CH_W)
  ) u_eb_ram (
      .clk  (clk),
      .ce   (eb_write || tone_fst_valid),
      .we   (eb_write),
      .addr (init_valid ? init_index : bg_fst_valid ? bg_fst_channel : tone_fst_channel),
      .wdata(init_valid ? {LEVEL_W{1'b0}} : bg_fst_level),
      .rdata(eb_rdata)
  );

  // ===========================================================================
  // State word
  // ===========================================================================
  wire [STATE_W-1:0] state_rdata;
  wire [STATE_W-1:0] beat_write_data;
  wire [STATE_W-1:0] state_reset;

  slec_dtd_state #(
      .WIDTH       (STATE_W),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CH_W        (CH_W)
  ) u_state (
      .clk       (clk),
      .rst_n     (rst_n_local[RESET_STATE]),
      .rd_en     (tone_fst_valid || fg_fst_valid),
      .rd_channel(tone_fst_valid ? tone_fst_channel : fg_fst_channel),
      .rd_data   (state_rdata),
      .wr_en     (init_valid || beat_write),
      .wr_init   (init_valid),
      .wr_channel(init_valid ? init_index : beat_write_channel),
      .wr_data   (init_valid ? state_reset : beat_write_data)
  );

  // ===========================================================================
  // Beat pipeline
  // ===========================================================================
  wire [FREE_W-1:0] cls_free;
  wire              cls_push;

  slec_dtd_beat #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CH_W        (CH_W),
      .STATE_W     (STATE_W),
      .CFG_W       (CFG_W)
  ) u_beat (
      .clk                  (clk),
      .rst_n                (rst_n_local[RESET_BEAT]),
      .beat_valid           (tone_fst_valid),
      .beat_channel         (tone_fst_channel),
      .beat_x_level         (tone_fst_x_level),
      .beat_z_level         (tone_fst_z_level),
      .beat_tone_disabled   (tone_fst_disabled),
      .beat_mark            (mark_reg[tone_fst_channel]),
      .beat_bg_seen         (bg_seen_reg[tone_fst_channel]),
      .beat_pending         (pending_reg[tone_fst_channel]),
      .state_rdata          (state_rdata),
      .cfg_rdata            (cfg_rdata),
      .ef_rdata             (ef_rdata),
      .eb_rdata             (eb_rdata),
      .dtd_fst_valid        (dtd_fst_valid),
      .dtd_fst_channel      (dtd_fst_channel),
      .dtd_fst_x_level      (dtd_fst_x_level),
      .dtd_fst_z_level      (dtd_fst_z_level),
      .dtd_fst_tone_disabled(dtd_fst_tone_disabled),
      .dtd_fst_far_level    (dtd_fst_far_level),
      .dtd_fst_near_end     (dtd_fst_near_end),
      .dtd_fst_path_change  (dtd_fst_path_change),
      .cls_room             (cls_free != {FREE_W{1'b0}}),
      .cls_push             (cls_push),
      .wr_valid             (beat_write),
      .wr_channel           (beat_write_channel),
      .wr_data              (beat_write_data),
      .reset_word           (state_reset)
  );

  // ===========================================================================
  // Class updates
  // ===========================================================================
  slec_dtd_fifo #(
      .WIDTH(CH_W),
      .DEPTH(FIFO_DEPTH)
  ) u_cls_fifo (
      .clk        (clk),
      .rst_n      (rst_n_local[RESET_UNIT]),
      .push_first (cls_push),
      .first_data (beat_write_channel),
      .push_second(1'b0),
      .second_data({CH_W{1'b0}}),
      .pop_valid  (cls_valid),
      .pop_ready  (cls_ready),
      .pop_data   (cls_channel),
      .free       (cls_free)
  );

  assign cls_urgent = 1'b1;
  assign cls_active = 1'b1;

  // ===========================================================================
  // Reports at the e_f strobe
  // ===========================================================================
  reg report_valid_reg;
  reg report_pending_reg;

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      report_valid_reg <= 1'b0;
    end else begin
      report_valid_reg <= fg_fst_valid;
    end
    report_channel_reg <= fg_fst_channel;
    report_pending_reg <= pending_reg[fg_fst_channel];
  end

  wire [REPORT_COUNT_W-1:0] report_count = state_rdata[ST_REPORT_COUNT_LSB+:REPORT_COUNT_W];
  wire report_update = state_rdata[ST_REPORT_UPDATE];
  wire [1:0] report_bits = state_rdata[ST_REPORT_BITS_LSB+:2];
  wire report_near = (report_count != {REPORT_COUNT_W{1'b0}});

  // A record is always taken at its strobe
  assign report_clear = report_valid_reg && report_pending_reg;

  reg                      push_valid_reg;
  reg [          CH_W-1:0] push_channel_reg;
  reg                      push_state_reg;
  reg [               1:0] push_bits_reg;
  reg [REPORT_COUNT_W-1:0] push_count_reg;

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      push_valid_reg <= 1'b0;
    end else begin
      push_valid_reg <= report_clear && (report_update || report_near);
    end
    push_channel_reg <= report_channel_reg;
    push_state_reg   <= report_update;
    push_bits_reg    <= report_bits;
    push_count_reg   <= report_count;
  end

  // ===========================================================================
  // Report queue
  // ===========================================================================
  // verilator lint_off UNUSEDSIGNAL
  // Queue level, read by the bound checker only
  wire [QUEUE_USED_W-1:0] queue_used;
  // verilator lint_on UNUSEDSIGNAL

  slec_dtd_queue #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CH_W        (CH_W),
      .COUNT_W     (REPORT_COUNT_W),
      .DEPTH       (QUEUE_DEPTH)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n_local[RESET_QUEUE]),
      .push_valid  (push_valid_reg),
      .push_channel(push_channel_reg),
      .push_state  (push_state_reg),
      .push_bits   (push_bits_reg),
      .push_count  (push_count_reg),
      .stat_valid  (stat_valid),
      .stat_ready  (stat_ready),
      .stat_channel(stat_channel),
      .stat_id     (stat_id),
      .stat_value  (stat_value),
      .used        (queue_used)
  );

endmodule
