// =============================================================================
// slec_csr_stats.v
// Per-channel statistics and frame event counts
// =============================================================================

`include "slec_defs.vh"

module slec_csr_stats #(
    parameter NUM_CHANNELS = 512,
    parameter CH_W         = $clog2(NUM_CHANNELS)
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               init_valid,
    input  wire [                   CH_W-1:0] init_index,
    input  wire                               init_busy,
    input  wire                               ev_valid,
    output wire                               ev_ready,
    input  wire [                   CH_W-1:0] ev_channel,
    input  wire [             `SLEC_EV_W-1:0] ev_code,
    input  wire                               stat_valid,
    output wire                               stat_ready,
    input  wire [                   CH_W-1:0] stat_channel,
    input  wire [        `SLEC_STAT_ID_W-1:0] stat_id,
    input  wire [                       31:0] stat_value,
    input  wire [`SLEC_STATE_TONE_DISABLED:0] stat_mask,
    input  wire                               event_room,
    output wire                               update_event_valid,
    output wire [                   CH_W-1:0] update_event_channel,
    output wire [                        3:0] update_event_mask,
    input  wire                               acc_valid,
    input  wire                               acc_clear,
    input  wire [                        3:0] acc_reg,
    input  wire [                   CH_W-1:0] acc_channel,
    output wire                               acc_done,
    output wire [                       31:0] acc_rdata
);

  // -------------------------------------------------------------------------
  // Constants
  // -------------------------------------------------------------------------
  localparam COUNT_W = 16;
  localparam COUNT_WORD_W = 4 * COUNT_W;
  localparam STATE_W = `SLEC_STATE_TONE_DISABLED + 1;
  localparam INC_W = 2;
  localparam INC_MAX = 2'd3;

  localparam OP_READ = 2'd0;
  localparam OP_UPDATE = 2'd1;
  localparam OP_CLEAR = 2'd2;

  localparam REG_STATE = 4'd0;
  localparam REG_ERL = 4'd1;
  localparam REG_ERLE = 4'd2;
  localparam REG_SLOT_TIME = 4'd3;
  localparam REG_FRAMES = 4'd5;
  localparam REG_ERRORS = 4'd6;
  localparam REG_NOISE = 4'd8;
  localparam REG_NEAR_FRAMES = 4'd9;
  localparam REG_NEAR_CLIPPED = 4'd10;

  // Statistics word, from the low end
  localparam STATE_LSB = 0;
  localparam ERL_LSB = STATE_LSB + STATE_W;
  localparam ERLE_LSB = ERL_LSB + 16;
  localparam NOISE_LSB = ERLE_LSB + 16;
  localparam SLOT_TIME_LSB = NOISE_LSB + 32;
  localparam XFER_COUNT_LSB = SLOT_TIME_LSB + 32;
  localparam NEAR_FRAMES_LSB = XFER_COUNT_LSB + 32;
  localparam NEAR_CLIPPED_LSB = NEAR_FRAMES_LSB + 32;
  localparam STAT_WORD_W = NEAR_CLIPPED_LSB + 32;
  localparam COUNTS_LSB = SLOT_TIME_LSB;
  localparam COUNTS_W = STAT_WORD_W - COUNTS_LSB;

  // Update event bits, in event code order from TRANSFER
  localparam EVENT_TRANSFER = 0;
  localparam EVENT_PATH_CHANGE = 1;
  localparam EVENT_TONE = 2;
  localparam EVENT_NEAR_END = 3;

  localparam COUNT_OP_W = 2 + 4 * INC_W;
  localparam STAT_OP_W = 2 + STATE_W + `SLEC_STAT_ID_W + 32;

  // -------------------------------------------------------------------------
  // APB operation tracking
  // -------------------------------------------------------------------------
  reg acc_count_sent_reg;
  reg acc_stat_sent_reg;
  reg acc_done_reg;

  wire acc_count_use = acc_clear || (acc_reg == REG_FRAMES) || (acc_reg == REG_ERRORS);
  wire acc_stat_use = acc_clear || !acc_count_use;
  wire acc_count_want = acc_valid && !acc_done_reg && acc_count_use && !acc_count_sent_reg;
  wire acc_stat_want = acc_valid && !acc_done_reg && acc_stat_use && !acc_stat_sent_reg;

  reg gather_valid_reg;
  reg [CH_W-1:0] gather_channel_reg;
  reg [4*INC_W-1:0] gather_inc_reg;

  wire count_slot;
  wire stat_slot;
  wire count_acc_issue = acc_count_want && count_slot && !gather_valid_reg;
  wire stat_acc_issue = acc_stat_want && stat_slot;

  // -------------------------------------------------------------------------
  // Event coalescing
  // -------------------------------------------------------------------------
  // Consecutive events of one channel merge into one update, which keeps a
  // channel-ordered event burst near one event per cycle on a port that can
  // take one read-modify-write every two cycles.

  wire ev_counted = (ev_code >= `SLEC_EV_LATE) && (ev_code <= `SLEC_EV_OVERFLOW);
  wire [1:0] ev_field = ev_code[1:0] - 2'd1;
  wire [INC_W-1:0] gather_field_inc = gather_inc_reg[ev_field*INC_W+:INC_W];
  wire gather_issue = gather_valid_reg && count_slot;
  wire gather_merge = gather_valid_reg && (gather_channel_reg == ev_channel) &&
        (gather_field_inc != INC_MAX);
  wire gather_take = !gather_valid_reg || gather_issue || gather_merge;

  // Events already taken go ahead of an APB operation, and new ones wait for
  // it, so CLR_STATS clears exactly the events accepted before it.
  assign ev_ready = !init_busy && (!ev_counted || (gather_take && !acc_count_want));

  wire ev_count = ev_valid && ev_ready && ev_counted;

  reg [4*INC_W-1:0] ev_inc;
  integer field;

  always @(*) begin
    for (field = 0; field < 4; field = field + 1) begin
      ev_inc[field*INC_W+:INC_W] = (ev_field == field[1:0]) ? 2'd1 : 2'd0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gather_valid_reg <= 1'b0;
    end else if (ev_count) begin
      gather_valid_reg <= 1'b1;
    end else if (gather_issue) begin
      gather_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ev_count) begin
      gather_channel_reg <= ev_channel;
      if (gather_merge && !gather_issue) begin
        gather_inc_reg <= gather_inc_reg + ev_inc;
      end else begin
        gather_inc_reg <= ev_inc;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Frame event counts
  // -------------------------------------------------------------------------
  wire count_stage_valid;
  wire [COUNT_OP_W-1:0] count_stage_op;
  wire [COUNT_WORD_W-1:0] count_stage_data;
  reg [COUNT_WORD_W-1:0] count_update;

  wire [  COUNT_OP_W-1:0] count_issue_op = count_acc_issue ?
        {(acc_clear ? OP_CLEAR : OP_READ), {4 * INC_W{1'b0}}} : {OP_UPDATE, gather_inc_reg};

  slec_csr_rmw #(
      .WIDTH(COUNT_WORD_W),
      .DEPTH(NUM_CHANNELS),
      .OP_W (COUNT_OP_W)
  ) u_count_rmw (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_valid (init_valid),
      .init_addr  (init_index),
      .issue_slot (count_slot),
      .issue_valid(count_acc_issue || gather_issue),
      .issue_addr (count_acc_issue ? acc_channel : gather_channel_reg),
      .issue_op   (count_issue_op),
      .issue_write(!count_acc_issue || acc_clear),
      .stage_valid(count_stage_valid),
      .stage_op   (count_stage_op),
      .stage_data (count_stage_data),
      .update_data(count_update)
  );

  wire [1:0] count_stage_kind = count_stage_op[COUNT_OP_W-1-:2];
  reg [COUNT_W:0] count_sum;

  always @(*) begin
    for (field = 0; field < 4; field = field + 1) begin
      count_sum = {1'b0, count_stage_data[field*COUNT_W+:COUNT_W]} +
                {{(COUNT_W + 1 - INC_W) {1'b0}}, count_stage_op[field*INC_W+:INC_W]};
      if (count_stage_kind == OP_CLEAR) begin
        count_update[field*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      end else if (count_sum[COUNT_W]) begin
        count_update[field*COUNT_W+:COUNT_W] = {COUNT_W{1'b1}};
      end else begin
        count_update[field*COUNT_W+:COUNT_W] = count_sum[COUNT_W-1:0];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Statistics from the engines
  // -------------------------------------------------------------------------
  wire                   stat_stage_valid;
  wire [  STAT_OP_W-1:0] stat_stage_op;
  wire [STAT_WORD_W-1:0] stat_stage_data;
  reg  [STAT_WORD_W-1:0] stat_update;

  assign stat_ready = !init_busy && stat_slot && !acc_stat_want && event_room;

  wire stat_issue = stat_valid && stat_ready;

  wire [STAT_OP_W-1:0] stat_issue_op = stat_acc_issue ?
        {(acc_clear ? OP_CLEAR : OP_READ), {STATE_W{1'b0}}, `SLEC_STAT_ID_W'd0, 32'd0} :
        {OP_UPDATE, stat_mask, stat_id, stat_value};

  slec_csr_rmw #(
      .WIDTH(STAT_WORD_W),
      .DEPTH(NUM_CHANNELS),
      .OP_W (STAT_OP_W)
  ) u_stat_rmw (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_valid (init_valid),
      .init_addr  (init_index),
      .issue_slot (stat_slot),
      .issue_valid(stat_acc_issue || stat_issue),
      .issue_addr (stat_acc_issue ? acc_channel : stat_channel),
      .issue_op   (stat_issue_op),
      .issue_write(!stat_acc_issue || acc_clear),
      .stage_valid(stat_stage_valid),
      .stage_op   (stat_stage_op),
      .stage_data (stat_stage_data),
      .update_data(stat_update)
  );

  wire [1:0] stat_stage_kind = stat_stage_op[STAT_OP_W-1-:2];
  wire [STATE_W-1:0] stat_stage_mask = stat_stage_op[32+`SLEC_STAT_ID_W+:STATE_W];
  wire [`SLEC_STAT_ID_W-1:0] stat_stage_id = stat_stage_op[32+:`SLEC_STAT_ID_W];
  wire [31:0] stat_stage_value = stat_stage_op[31:0];
  wire stat_stage_update = stat_stage_valid && (stat_stage_kind == OP_UPDATE);
  wire [STATE_W-1:0] stage_state = stat_stage_data[STATE_LSB+:STATE_W];
  wire [31:0] stage_slot_time = stat_stage_data[SLOT_TIME_LSB+:32];
  wire [31:0] stage_xfer_count = stat_stage_data[XFER_COUNT_LSB+:32];
  wire [31:0] stage_near_frames = stat_stage_data[NEAR_FRAMES_LSB+:32];
  wire [31:0] stage_near_clipped = stat_stage_data[NEAR_CLIPPED_LSB+:32];

  // Counts
  reg [31:0] stage_count;

  always @(*) begin
    case (stat_stage_id)
      `SLEC_STAT_XFER_COUNT:   stage_count = stage_xfer_count;
      `SLEC_STAT_NEAR_FRAMES:  stage_count = stage_near_frames;
      `SLEC_STAT_NEAR_CLIPPED: stage_count = stage_near_clipped;
      default:                 stage_count = stage_slot_time;
    endcase
  end

  wire [32:0] stat_sum = {1'b0, stage_count} + {1'b0, stat_stage_value};
  wire [31:0] stat_sum_sat = stat_sum[32] ? 32'hFFFF_FFFF : stat_sum[31:0];

  // State bits owned by the sending port
  wire [STATE_W-1:0] state_merged = (stage_state & ~stat_stage_mask) |
        (stat_stage_value[STATE_W-1:0] & stat_stage_mask);
  wire near_end_rise = state_merged[`SLEC_STATE_NEAR_END] && !stage_state[`SLEC_STATE_NEAR_END];
  wire path_change_rise = state_merged[`SLEC_STATE_PATH_CHANGE] &&
        !stage_state[`SLEC_STATE_PATH_CHANGE];
  wire tone_rise = state_merged[`SLEC_STATE_TONE_DISABLED] &&
        !stage_state[`SLEC_STATE_TONE_DISABLED];

  always @(*) begin
    stat_update = stat_stage_data;
    if (stat_stage_kind == OP_CLEAR) begin
      stat_update[COUNTS_LSB+:COUNTS_W] = {COUNTS_W{1'b0}};
    end else begin
      case (stat_stage_id)
        `SLEC_STAT_STATE:        stat_update[STATE_LSB+:STATE_W] = state_merged;
        `SLEC_STAT_ERL:          stat_update[ERL_LSB+:16] = stat_stage_value[15:0];
        `SLEC_STAT_ERLE:         stat_update[ERLE_LSB+:16] = stat_stage_value[15:0];
        `SLEC_STAT_NOISE:        stat_update[NOISE_LSB+:32] = stat_stage_value;
        `SLEC_STAT_SLOT_TIME:    stat_update[SLOT_TIME_LSB+:32] = stat_sum_sat;
        `SLEC_STAT_XFER_COUNT:   stat_update[XFER_COUNT_LSB+:32] = stat_sum_sat;
        `SLEC_STAT_NEAR_FRAMES:  stat_update[NEAR_FRAMES_LSB+:32] = stat_sum_sat;
        `SLEC_STAT_NEAR_CLIPPED: stat_update[NEAR_CLIPPED_LSB+:32] = stat_sum_sat;
        default:                 stat_update = stat_stage_data;
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Events raised by updates
  // -------------------------------------------------------------------------
  reg [CH_W-1:0] stage_channel_reg;
  reg [CH_W-1:0] read_channel_reg;
  reg [3:0] stage_events;

  always @(posedge clk) begin
    read_channel_reg  <= stat_acc_issue ? acc_channel : stat_channel;
    stage_channel_reg <= read_channel_reg;
  end

  always @(*) begin
    stage_events = 4'd0;
    if (stat_stage_update && (stat_stage_id == `SLEC_STAT_STATE)) begin
      stage_events[EVENT_PATH_CHANGE] = path_change_rise;
      stage_events[EVENT_TONE] = tone_rise;
      stage_events[EVENT_NEAR_END] = near_end_rise;
    end
    if (stat_stage_update && (stat_stage_id == `SLEC_STAT_XFER_COUNT)) begin
      stage_events[EVENT_TRANSFER] = (stat_stage_value != 32'd0);
    end
  end

  assign update_event_valid   = (stage_events != 4'd0);
  assign update_event_channel = stage_channel_reg;
  assign update_event_mask    = stage_events;

  // -------------------------------------------------------------------------
  // APB completion
  // -------------------------------------------------------------------------
  reg  [31:0] acc_rdata_reg;

  wire        count_read_done = count_stage_valid && (count_stage_kind == OP_READ);
  wire        stat_read_done = stat_stage_valid && (stat_stage_kind == OP_READ);
  wire        count_sent = acc_count_sent_reg || count_acc_issue || !acc_count_use;
  wire        stat_sent = acc_stat_sent_reg || stat_acc_issue || !acc_stat_use;
  wire        clear_done = acc_valid && !acc_done_reg && acc_clear && count_sent && stat_sent;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_count_sent_reg <= 1'b0;
      acc_stat_sent_reg  <= 1'b0;
      acc_done_reg       <= 1'b0;
    end else if (acc_done_reg) begin
      acc_count_sent_reg <= 1'b0;
      acc_stat_sent_reg  <= 1'b0;
      acc_done_reg       <= 1'b0;
    end else begin
      if (count_acc_issue) begin
        acc_count_sent_reg <= 1'b1;
      end
      if (stat_acc_issue) begin
        acc_stat_sent_reg <= 1'b1;
      end
      acc_done_reg <= clear_done || count_read_done || stat_read_done;
    end
  end

  always @(posedge clk) begin
    if (count_read_done) begin
      acc_rdata_reg <= (acc_reg == REG_ERRORS) ? count_stage_data[63:32] : count_stage_data[31:0];
    end else if (stat_read_done) begin
      case (acc_reg)
        REG_STATE: acc_rdata_reg <= {{(32 - STATE_W) {1'b0}}, stage_state};
        REG_ERL: acc_rdata_reg <= {16'd0, stat_stage_data[ERL_LSB+:16]};
        REG_ERLE: acc_rdata_reg <= {16'd0, stat_stage_data[ERLE_LSB+:16]};
        REG_SLOT_TIME: acc_rdata_reg <= stage_slot_time;
        REG_NOISE: acc_rdata_reg <= stat_stage_data[NOISE_LSB+:32];
        REG_NEAR_FRAMES: acc_rdata_reg <= stage_near_frames;
        REG_NEAR_CLIPPED: acc_rdata_reg <= stage_near_clipped;
        default: acc_rdata_reg <= stage_xfer_count;
      endcase
    end
  end

  assign acc_done  = acc_done_reg;
  assign acc_rdata = acc_rdata_reg;

endmodule
