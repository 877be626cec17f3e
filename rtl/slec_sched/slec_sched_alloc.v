// =============================================================================
// slec_sched_alloc.v
// Slot allocation: tables, passes and streams
// =============================================================================

`include "slec_defs.vh"

module slec_sched_alloc #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter NUM_GROUPS   = 8,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS)
) (
    input wire clk,
    input wire rst_n,

    input wire            init_valid,
    input wire [CH_W-1:0] init_index,

    input wire                   apply_valid,
    input wire [       CH_W-1:0] apply_channel,
    input wire [`SLEC_CFG_W-1:0] apply_cfg,
    input wire                   apply_new_call,
    input wire                   apply_tail_change,

    input wire [NUM_GROUPS*9-1:0] group_reserve,

    input  wire seq_process_start,
    input  wire seq_boundary_start,
    input  wire seq_quantum_end,
    input  wire seq_frame_lost,
    output wire alloc_done,

    input  wire            xfer_cls_valid,
    output wire            xfer_cls_ready,
    input  wire [CH_W-1:0] xfer_cls_channel,
    input  wire            xfer_cls_urgent,
    input  wire            xfer_cls_active,

    input  wire            dtd_cls_valid,
    output wire            dtd_cls_ready,
    input  wire [CH_W-1:0] dtd_cls_channel,
    input  wire            dtd_cls_urgent,
    input  wire            dtd_cls_active,

    input  wire            tone_cls_valid,
    output wire            tone_cls_ready,
    input  wire [CH_W-1:0] tone_cls_channel,
    input  wire            tone_cls_urgent,
    input  wire            tone_cls_active,

    output wire            slot_valid,
    input  wire            slot_ready,
    output wire [SL_W-1:0] slot_index,
    output wire [CH_W-1:0] slot_channel,
    output wire            slot_occupied,
    output wire            slot_reset,
    output wire            slot_warm,
    output wire            slot_last,

    output wire            grant_valid,
    output wire [CH_W-1:0] grant_channel,
    output wire [SL_W-1:0] grant_slot,
    output wire            release_valid,
    output wire [CH_W-1:0] release_channel,
    output wire [SL_W-1:0] release_slot,

    input  wire                    xfer_req_valid,
    output wire                    xfer_req_ready,
    input  wire [        CH_W-1:0] xfer_req_channel,
    input  wire [        SL_W-1:0] xfer_req_slot,
    input  wire [`SLEC_TAIL_W-1:0] xfer_req_tail,
    input  wire                    xfer_done_in,

    output wire                    copy_cmd_valid,
    input  wire                    copy_cmd_ready,
    output wire [`SLEC_COPY_W-1:0] copy_cmd_kind,
    output wire [        CH_W-1:0] copy_cmd_channel,
    output wire [        SL_W-1:0] copy_cmd_slot,
    output wire [`SLEC_TAIL_W-1:0] copy_cmd_tail,
    input  wire                    copy_done,

    output wire            bgv_clr_valid,
    output wire [SL_W-1:0] bgv_clr_slot,
    output wire            parkv_clr_valid,
    output wire [CH_W-1:0] parkv_clr_channel,

    output wire                       stat_valid,
    input  wire                       stat_ready,
    output wire [           CH_W-1:0] stat_channel,
    output wire [`SLEC_STAT_ID_W-1:0] stat_id,
    output wire [               31:0] stat_value
);

  localparam GROUP_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam VAL_W = (CH_W + 1 > 10) ? CH_W + 1 : 10;
  localparam LEVEL_W = 4;
  localparam COPY_W = `SLEC_COPY_W + CH_W + SL_W + `SLEC_TAIL_W;
  localparam STAT_W = CH_W + 34;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_COUNT_W = 3;

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  wire [      NUM_GROUPS*9-1:0] reserve;
  wire                          xfer_push;
  wire                          cls_open;
  wire                          cls_pending;
  wire                          pipe_busy;
  wire                          pass_start;
  wire [                   2:0] pass_kind;
  wire                          pass_quantum;
  wire                          pass_done;
  wire                          thresh_start;
  wire                          thresh_mode;
  wire                          thresh_done;
  wire                          cut_last_valid;
  wire [              CH_W-1:0] cut_last_channel;
  wire [              CH_W-1:0] pointer;
  wire [                  15:0] frame_now;

  wire [        NUM_GROUPS-1:0] reserved_valid;
  wire [NUM_GROUPS*LEVEL_W-1:0] reserved_level;
  wire [  NUM_GROUPS*VAL_W-1:0] reserved_count;
  wire [NUM_GROUPS*LEVEL_W-1:0] general_level;
  wire [  NUM_GROUPS*VAL_W-1:0] general_count;
  wire                          cut_valid;
  wire [           LEVEL_W-1:0] cut_level;
  wire [             VAL_W-1:0] cut_count;

  wire                          hist_clear;
  wire                          candidate_valid;
  wire [           GROUP_W-1:0] candidate_group;
  wire [           LEVEL_W-1:0] candidate_level;
  wire                          req_valid;
  wire [           GROUP_W-1:0] req_group;
  wire                          hold_valid;
  wire [           GROUP_W-1:0] hold_group;

  wire [                SL_W:0] free_count;
  wire                          free_head_valid;
  wire [              SL_W-1:0] free_head_slot;
  wire                          free_pop;
  wire                          pass_free_push_valid;
  wire [              SL_W-1:0] pass_free_push_slot;

  wire                          pass_table_wr_valid;
  wire [              SL_W-1:0] pass_table_wr_slot;
  wire                          pass_table_wr_occupied;
  wire [              CH_W-1:0] pass_table_wr_channel;
  wire                          reset_set_valid;
  wire [              SL_W-1:0] reset_set_slot;

  wire                          pass_copy_valid;
  wire [      `SLEC_COPY_W-1:0] pass_copy_kind;
  wire [              CH_W-1:0] pass_copy_channel;
  wire [              SL_W-1:0] pass_copy_slot;
  wire [      `SLEC_TAIL_W-1:0] pass_copy_tail;

  wire                          stat_push_valid;
  wire [              CH_W-1:0] stat_push_channel;
  wire                          stat_push_time_valid;
  wire [                  15:0] stat_push_time;
  wire                          stat_push_state_valid;
  wire [                  15:0] stat_push_state;

  wire [     QUEUE_COUNT_W-1:0] copy_count;
  wire [     QUEUE_COUNT_W-1:0] stat_count;
  wire                          copy_full = (copy_count == QUEUE_DEPTH[QUEUE_COUNT_W-1:0]);
  wire                          stat_full = (stat_count == QUEUE_DEPTH[QUEUE_COUNT_W-1:0]);

  // BOUNDARY also waits for the statistics queue, so that every update of the
  // period has reached csr before STATUS shows IDLE.
  wire                          copy_empty = (copy_count == {QUEUE_COUNT_W{1'b0}});
  wire                          stat_empty = (stat_count == {QUEUE_COUNT_W{1'b0}});
  wire                          queues_empty = copy_empty && stat_empty;

  // ---------------------------------------------------------------------------
  // Class update arbiter
  // ---------------------------------------------------------------------------
  // Fixed priority, transfer control first because its queue holds up its own
  // BOUNDARY pass. The three sources write disjoint fields of the entry, so
  // their order never changes the outcome.
  wire                          cls_valid;
  wire                          cls_ready;
  reg  [              CH_W-1:0] cls_channel;
  reg  [   `SLEC_CLS_SRC_W-1:0] cls_source;
  reg                           cls_urgent;
  reg                           cls_active;

  assign cls_valid      = xfer_cls_valid || dtd_cls_valid || tone_cls_valid;
  assign cls_pending    = cls_valid;
  assign xfer_cls_ready = cls_ready;
  assign dtd_cls_ready  = cls_ready && !xfer_cls_valid;
  assign tone_cls_ready = cls_ready && !xfer_cls_valid && !dtd_cls_valid;

  always @(*) begin
    if (xfer_cls_valid) begin
      cls_channel = xfer_cls_channel;
      cls_source  = `SLEC_CLS_XFER;
      cls_urgent  = xfer_cls_urgent;
      cls_active  = xfer_cls_active;
    end else if (dtd_cls_valid) begin
      cls_channel = dtd_cls_channel;
      cls_source  = `SLEC_CLS_DTD;
      cls_urgent  = dtd_cls_urgent;
      cls_active  = dtd_cls_active;
    end else begin
      cls_channel = tone_cls_channel;
      cls_source  = `SLEC_CLS_TONE;
      cls_urgent  = tone_cls_urgent;
      cls_active  = tone_cls_active;
    end
  end

  // ---------------------------------------------------------------------------
  // Boundary sequence
  // ---------------------------------------------------------------------------
  slec_sched_ctrl #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_GROUPS  (NUM_GROUPS),
      .CH_W        (CH_W)
  ) u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_process_start (seq_process_start),
      .seq_boundary_start(seq_boundary_start),
      .seq_quantum_end   (seq_quantum_end),
      .group_reserve     (group_reserve),
      .reserve           (reserve),
      .xfer_req_valid    (xfer_req_valid),
      .xfer_req_ready    (xfer_req_ready),
      .xfer_done_in      (xfer_done_in),
      .xfer_push         (xfer_push),
      .copy_full         (copy_full),
      .queues_empty      (queues_empty),
      .copy_accept       (copy_cmd_valid && copy_cmd_ready),
      .copy_done         (copy_done),
      .cls_open          (cls_open),
      .cls_pending       (cls_pending),
      .pipe_busy         (pipe_busy),
      .pass_start        (pass_start),
      .pass_kind         (pass_kind),
      .pass_quantum      (pass_quantum),
      .pass_done         (pass_done),
      .thresh_start      (thresh_start),
      .thresh_mode       (thresh_mode),
      .thresh_done       (thresh_done),
      .cut_last_valid    (cut_last_valid),
      .cut_last_channel  (cut_last_channel),
      .pointer           (pointer),
      .frame_now         (frame_now),
      .alloc_done        (alloc_done)
  );

  // ---------------------------------------------------------------------------
  // Channel table passes
  // ---------------------------------------------------------------------------
  slec_sched_pass #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_SLOTS   (NUM_SLOTS),
      .NUM_GROUPS  (NUM_GROUPS),
      .CH_W        (CH_W),
      .SL_W        (SL_W),
      .GROUP_W     (GROUP_W),
      .VAL_W       (VAL_W),
      .LEVEL_W     (LEVEL_W)
  ) u_pass (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_valid           (init_valid),
      .init_index           (init_index),
      .apply_valid          (apply_valid),
      .apply_channel        (apply_channel),
      .apply_cfg            (apply_cfg),
      .apply_new_call       (apply_new_call),
      .apply_tail_change    (apply_tail_change),
      .cls_open             (cls_open),
      .cls_valid            (cls_valid),
      .cls_ready            (cls_ready),
      .cls_channel          (cls_channel),
      .cls_source           (cls_source),
      .cls_urgent           (cls_urgent),
      .cls_active           (cls_active),
      .pipe_busy            (pipe_busy),
      .pass_start           (pass_start),
      .pass_kind            (pass_kind),
      .pass_quantum         (pass_quantum),
      .pointer              (pointer),
      .frame_now            (frame_now),
      .pass_done            (pass_done),
      .reserved_valid       (reserved_valid),
      .reserved_level       (reserved_level),
      .reserved_count       (reserved_count),
      .general_level        (general_level),
      .general_count        (general_count),
      .cut_valid            (cut_valid),
      .cut_level            (cut_level),
      .cut_count            (cut_count),
      .copy_full            (copy_full),
      .stat_full            (stat_full),
      .free_count           (free_count),
      .free_head_valid      (free_head_valid),
      .free_head_slot       (free_head_slot),
      .free_pop             (free_pop),
      .free_push_valid      (pass_free_push_valid),
      .free_push_slot       (pass_free_push_slot),
      .hist_clear           (hist_clear),
      .candidate_valid      (candidate_valid),
      .candidate_group      (candidate_group),
      .candidate_level      (candidate_level),
      .req_valid            (req_valid),
      .req_group            (req_group),
      .hold_valid           (hold_valid),
      .hold_group           (hold_group),
      .table_wr_valid       (pass_table_wr_valid),
      .table_wr_slot        (pass_table_wr_slot),
      .table_wr_occupied    (pass_table_wr_occupied),
      .table_wr_channel     (pass_table_wr_channel),
      .reset_set_valid      (reset_set_valid),
      .reset_set_slot       (reset_set_slot),
      .bgv_clr_valid        (bgv_clr_valid),
      .bgv_clr_slot         (bgv_clr_slot),
      .parkv_clr_valid      (parkv_clr_valid),
      .parkv_clr_channel    (parkv_clr_channel),
      .grant_valid          (grant_valid),
      .grant_channel        (grant_channel),
      .grant_slot           (grant_slot),
      .release_valid        (release_valid),
      .release_channel      (release_channel),
      .release_slot         (release_slot),
      .copy_push_valid      (pass_copy_valid),
      .copy_push_kind       (pass_copy_kind),
      .copy_push_channel    (pass_copy_channel),
      .copy_push_slot       (pass_copy_slot),
      .copy_push_tail       (pass_copy_tail),
      .stat_push_valid      (stat_push_valid),
      .stat_push_channel    (stat_push_channel),
      .stat_push_time_valid (stat_push_time_valid),
      .stat_push_time       (stat_push_time),
      .stat_push_state_valid(stat_push_state_valid),
      .stat_push_state      (stat_push_state),
      .cut_last_valid       (cut_last_valid),
      .cut_last_channel     (cut_last_channel)
  );

  // ---------------------------------------------------------------------------
  // Histogram and thresholds
  // ---------------------------------------------------------------------------
  slec_sched_thresh #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_SLOTS   (NUM_SLOTS),
      .NUM_GROUPS  (NUM_GROUPS),
      .CH_W        (CH_W),
      .SL_W        (SL_W),
      .GROUP_W     (GROUP_W),
      .VAL_W       (VAL_W),
      .LEVEL_W     (LEVEL_W)
  ) u_thresh (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (hist_clear),
      .candidate_valid(candidate_valid),
      .candidate_group(candidate_group),
      .candidate_level(candidate_level),
      .req_valid      (req_valid),
      .req_group      (req_group),
      .hold_valid     (hold_valid),
      .hold_group     (hold_group),
      .start          (thresh_start),
      .quantum_mode   (thresh_mode),
      .reserve        (reserve),
      .free_count     (free_count),
      .done           (thresh_done),
      .reserved_valid (reserved_valid),
      .reserved_level (reserved_level),
      .reserved_count (reserved_count),
      .general_level  (general_level),
      .general_count  (general_count),
      .cut_valid      (cut_valid),
      .cut_level      (cut_level),
      .cut_count      (cut_count)
  );

  // ---------------------------------------------------------------------------
  // Free slots
  // ---------------------------------------------------------------------------
  wire init_slot = init_valid && ({1'b0, init_index} < NUM_SLOTS[CH_W:0]);

  slec_sched_free #(
      .NUM_SLOTS(NUM_SLOTS),
      .SL_W     (SL_W)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(init_slot || pass_free_push_valid),
      .push_slot (init_slot ? init_index[SL_W-1:0] : pass_free_push_slot),
      .pop       (free_pop),
      .head_valid(free_head_valid),
      .head_slot (free_head_slot),
      .free_count(free_count)
  );

  // ---------------------------------------------------------------------------
  // Slot table and slot stream
  // ---------------------------------------------------------------------------
  slec_sched_stream #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_SLOTS   (NUM_SLOTS),
      .CH_W        (CH_W),
      .SL_W        (SL_W)
  ) u_stream (
      .clk              (clk),
      .rst_n            (rst_n),
      .table_wr_valid   (init_slot || pass_table_wr_valid),
      .table_wr_slot    (init_slot ? init_index[SL_W-1:0] : pass_table_wr_slot),
      .table_wr_occupied(!init_slot && pass_table_wr_occupied),
      .table_wr_channel (init_slot ? {CH_W{1'b0}} : pass_table_wr_channel),
      .reset_set_valid  (reset_set_valid),
      .reset_set_slot   (reset_set_slot),
      .warm_set_valid   (grant_valid),
      .warm_set_slot    (grant_slot),
      .warm_clr_valid   (bgv_clr_valid),
      .warm_clr_slot    (bgv_clr_slot),
      .seq_process_start(seq_process_start),
      .seq_frame_lost   (seq_frame_lost),
      .slot_valid       (slot_valid),
      .slot_ready       (slot_ready),
      .slot_index       (slot_index),
      .slot_channel     (slot_channel),
      .slot_occupied    (slot_occupied),
      .slot_reset       (slot_reset),
      .slot_warm        (slot_warm),
      .slot_last        (slot_last)
  );

  // ---------------------------------------------------------------------------
  // Copy command queue
  // ---------------------------------------------------------------------------
  wire [COPY_W-1:0] copy_head;

  slec_sched_fifo #(
      .WIDTH(COPY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_copy_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(xfer_push || pass_copy_valid),
      .push_data (xfer_push ?
                  {`SLEC_COPY_TRANSFER, xfer_req_channel, xfer_req_slot, xfer_req_tail} :
                  {pass_copy_kind, pass_copy_channel, pass_copy_slot, pass_copy_tail}),
      .pop_valid(copy_cmd_valid),
      .pop_ready(copy_cmd_ready),
      .pop_data(copy_head),
      .count(copy_count)
  );

  assign copy_cmd_kind    = copy_head[COPY_W-1-:`SLEC_COPY_W];
  assign copy_cmd_channel = copy_head[`SLEC_TAIL_W+SL_W+:CH_W];
  assign copy_cmd_slot    = copy_head[`SLEC_TAIL_W+:SL_W];
  assign copy_cmd_tail    = copy_head[`SLEC_TAIL_W-1:0];

  // ---------------------------------------------------------------------------
  // Statistics queue
  // ---------------------------------------------------------------------------
  // Each entry carries a SLOT_TIME and a STATE update of one channel, which
  // leave one after the other.
  wire [STAT_W-1:0] stat_head;
  wire              stat_head_valid;
  reg               stat_second_reg;

  wire              head_time_valid = stat_head[33];
  wire              head_state_valid = stat_head[16];
  wire              show_time = head_time_valid && !stat_second_reg;
  wire              stat_take = stat_valid && stat_ready;
  wire              stat_pop = stat_take && !(show_time && head_state_valid);

  slec_sched_fifo #(
      .WIDTH(STAT_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_stat_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(stat_push_valid),
      .push_data({
        stat_push_channel,
        stat_push_time_valid,
        stat_push_time,
        stat_push_state_valid,
        stat_push_state
      }),
      .pop_valid(stat_head_valid),
      .pop_ready(stat_pop),
      .pop_data(stat_head),
      .count(stat_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_second_reg <= 1'b0;
    end else if (stat_take) begin
      stat_second_reg <= !stat_pop;
    end
  end

  assign stat_valid   = stat_head_valid;
  assign stat_channel = stat_head[STAT_W-1-:CH_W];
  assign stat_id      = show_time ? `SLEC_STAT_SLOT_TIME : `SLEC_STAT_STATE;
  assign stat_value   = {16'd0, show_time ? stat_head[32:17] : stat_head[15:0]};

endmodule
