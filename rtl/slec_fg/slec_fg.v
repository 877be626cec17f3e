// =============================================================================
// slec_fg.v
// Foreground convolution and echo cancellation engine
// =============================================================================

`include "slec_defs.vh"

module slec_fg #(
    parameter NUM_CHANNELS = 512,
    // Tails arrive in the apply broadcast, already checked against NUM_TAPS
    // verilator lint_off UNUSEDPARAM
    parameter NUM_TAPS     = 1024,
    // verilator lint_on UNUSEDPARAM
    parameter CH_W         = $clog2(NUM_CHANNELS)
) (
    input wire clk,
    input wire rst_n,

    // Initialization stream
    input wire            init_valid,
    input wire [CH_W-1:0] init_index,

    // Apply broadcast
    input wire                   apply_valid,
    input wire [       CH_W-1:0] apply_channel,
    input wire [`SLEC_CFG_W-1:0] apply_cfg,
    input wire                   apply_new_call,
    input wire                   apply_tail_change,

    // Sequencer
    input  wire seq_process_start,
    output wire fg_done,
    output wire fg_busy,

    // Send-in read port
    output wire                     fg_sin_req_valid,
    input  wire                     fg_sin_req_ready,
    output wire [         CH_W-1:0] fg_sin_req_channel,
    input  wire                     fg_sin_rsp_valid,
    input  wire [`SLEC_FRAME_W-1:0] fg_sin_rsp_z,
    input  wire [`SLEC_FRAME_W-1:0] fg_sin_rsp_raw,
    input  wire [`SLEC_FLAGS_W-1:0] fg_sin_rsp_flags,

    // FG-valid query
    output wire            fg_fgv_req_valid,
    output wire [CH_W-1:0] fg_fgv_req_channel,
    input  wire            fg_fgv_rsp_valid,
    input  wire            fg_fgv_rsp_set,

    // Coefficient read
    output wire                       fg_coef_req_valid,
    output wire [           CH_W-1:0] fg_coef_req_channel,
    output wire [                5:0] fg_coef_req_word,
    input  wire                       fg_coef_rsp_valid,
    input  wire [`SLEC_FG_WORD_W-1:0] fg_coef_rsp_data,

    // History read
    output wire                         fg_hist_req_valid,
    output wire [             CH_W-1:0] fg_hist_req_channel,
    output wire [      `SLEC_LAG_W-1:0] fg_hist_req_lag,
    input  wire                         fg_hist_rsp_valid,
    input  wire [`SLEC_HIST_WORD_W-1:0] fg_hist_rsp_data,

    // Cancelled frames
    output wire                     cf_valid,
    input  wire                     cf_ready,
    output wire [         CH_W-1:0] cf_channel,
    output wire [`SLEC_FRAME_W-1:0] cf_data,
    output wire [`SLEC_FRAME_W-1:0] cf_raw,
    output wire [`SLEC_FLAGS_W-1:0] cf_flags,
    output wire [  `SLEC_LAW_W-1:0] cf_law,
    output wire                     cf_bypass,
    output wire                     cf_mute,

    // Frame level of e_f
    output wire                     fst_valid,
    output wire [         CH_W-1:0] fst_channel,
    output wire [`SLEC_LEVEL_W-1:0] fst_level
);

  // ---------------------------------------------------------------------------
  // Reset stage
  // ---------------------------------------------------------------------------
  // One copy for the control and its FIFOs, one each for the MAC array and
  // the output stage
  localparam RESET_UNIT = 0;
  localparam RESET_MAC = 1;
  localparam RESET_POST = 2;
  localparam RESET_COPIES = 3;

  wire [RESET_COPIES-1:0] rst_n_local;

  slec_reset_stage #(
      .COPIES(RESET_COPIES)
  ) u_reset_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_n_local(rst_n_local)
  );

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam TAIL_W = `SLEC_TAIL_W;
  localparam LAW_W = `SLEC_LAW_W;
  localparam LAT = `SLEC_FG_RD_LAT;
  localparam COEF_W = `SLEC_FG_WORD_W;
  localparam HIST_W = `SLEC_HIST_WORD_W;
  localparam LAG_W = `SLEC_LAG_W;
  localparam WORD_W = 6;
  localparam RESULT_W = `SLEC_ACC_W - 14;

  // Channel table entry
  localparam ENTRY_ENABLE = 0;
  localparam ENTRY_LAW = 1;
  localparam ENTRY_BYPASS = 3;
  localparam ENTRY_MUTE = 4;
  localparam ENTRY_TAIL = 5;
  localparam ENTRY_W = ENTRY_TAIL + TAIL_W;

  // Job fields: meta is {mute, bypass, law, channel}, a job adds the tail
  localparam META_W = CH_W + LAW_W + 2;
  localparam JOB_W = META_W + TAIL_W;

  // Queue depths
  localparam JOB_DEPTH = 4;
  localparam AG_DEPTH = 4;
  localparam MAC_DEPTH = 2;
  localparam COEF_DEPTH = 2;
  localparam HIST_DEPTH = 4;
  localparam SIN_DEPTH = 4;
  localparam CF_DEPTH = 4;

  localparam JOB_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam AG_COUNT_W = $clog2(AG_DEPTH + 1);
  localparam MAC_COUNT_W = $clog2(MAC_DEPTH + 1);
  localparam COEF_COUNT_W = $clog2(COEF_DEPTH + 1);
  localparam HIST_COUNT_W = $clog2(HIST_DEPTH + 1);
  localparam COEF_LEFT_W = TAIL_W + 2;
  localparam HIST_LEFT_W = TAIL_W + 4;

  // ---------------------------------------------------------------------------
  // Phase control
  // ---------------------------------------------------------------------------
  reg  active_reg;
  reg  done_reg;
  wire engine_idle;

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      active_reg <= 1'b0;
      done_reg   <= 1'b0;
    end else begin
      done_reg <= active_reg & engine_idle;
      if (seq_process_start) begin
        active_reg <= 1'b1;
      end else if (engine_idle) begin
        active_reg <= 1'b0;
      end
    end
  end

  assign fg_done = done_reg;
  assign fg_busy = active_reg;

  // ---------------------------------------------------------------------------
  // Channel table
  // ---------------------------------------------------------------------------
  // The engine keeps no per-call state. FG-valid and the history fill count
  // live in slec_mem, so the new-call and tail-change flags need no action.
  // Only TAIL, MUTE, BYPASS, LAW and ENABLE of the configuration are kept.
  // verilator lint_off UNUSEDSIGNAL
  wire unused_apply = &{1'b0, apply_new_call, apply_tail_change, apply_cfg};
  // verilator lint_on UNUSEDSIGNAL

  wire table_write = init_valid | apply_valid;
  wire [CH_W-1:0] table_write_channel = init_valid ? init_index : apply_channel;
  wire [ENTRY_W-1:0] apply_entry = {
    apply_cfg[`SLEC_CFG_TAIL_MSB:`SLEC_CFG_TAIL_LSB],
    apply_cfg[`SLEC_CFG_MUTE],
    apply_cfg[`SLEC_CFG_BYPASS],
    apply_cfg[`SLEC_CFG_LAW_MSB:`SLEC_CFG_LAW_LSB],
    apply_cfg[`SLEC_CFG_ENABLE]
  };
  wire [ENTRY_W-1:0] table_write_entry = init_valid ? {ENTRY_W{1'b0}} : apply_entry;
  wire [ENTRY_W-1:0] table_rdata;

  // ---------------------------------------------------------------------------
  // Channel walk
  // ---------------------------------------------------------------------------
  // Every channel is read once per PROCESS, and enabled ones become jobs. A
  // read is issued only when the job queue can take its result.
  reg walk_active_reg;
  reg [CH_W-1:0] walk_channel_reg;
  reg read_valid_reg;
  reg [CH_W-1:0] read_channel_reg;
  reg entry_valid_reg;
  reg [CH_W-1:0] entry_channel_reg;
  reg [ENTRY_W-1:0] entry_reg;

  wire [JOB_COUNT_W-1:0] job_count;
  wire [JOB_W-1:0] job_head;
  wire [JOB_COUNT_W+1:0] job_slots_used = {2'b00, job_count} + read_valid_reg + entry_valid_reg;
  wire walk_read = walk_active_reg & ~table_write & (job_slots_used < JOB_DEPTH);
  wire walk_final = &walk_channel_reg;

  slec_ram_sp #(
      .WIDTH(ENTRY_W),
      .DEPTH(NUM_CHANNELS)
  ) u_table (
      .clk  (clk),
      .ce   (table_write | walk_read),
      .we   (table_write),
      .addr (table_write ? table_write_channel : walk_channel_reg),
      .wdata(table_write_entry),
      .rdata(table_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      walk_active_reg  <= 1'b0;
      walk_channel_reg <= {CH_W{1'b0}};
      read_valid_reg   <= 1'b0;
      entry_valid_reg  <= 1'b0;
    end else begin
      if (seq_process_start) begin
        walk_active_reg  <= 1'b1;
        walk_channel_reg <= {CH_W{1'b0}};
      end else if (walk_read) begin
        walk_active_reg  <= ~walk_final;
        walk_channel_reg <= walk_channel_reg + 1'b1;
      end
      read_valid_reg  <= walk_read;
      entry_valid_reg <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    read_channel_reg  <= walk_channel_reg;
    entry_channel_reg <= read_channel_reg;
    entry_reg         <= table_rdata;
  end

  wire job_push = entry_valid_reg & entry_reg[ENTRY_ENABLE];
  wire [JOB_W-1:0] job_push_data = {
    entry_reg[ENTRY_TAIL+:TAIL_W],
    entry_reg[ENTRY_MUTE],
    entry_reg[ENTRY_BYPASS],
    entry_reg[ENTRY_LAW+:LAW_W],
    entry_channel_reg
  };
  wire dispatch;

  slec_fg_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n_local[RESET_UNIT]),
      .push     (job_push),
      .push_data(job_push_data),
      .pop      (dispatch),
      .head     (job_head),
      .count    (job_count)
  );

  // ---------------------------------------------------------------------------
  // Dispatch: send-in request and FG-valid query
  // ---------------------------------------------------------------------------
  // The query result returns after a fixed latency, so the job rides a delay
  // line next to it. Stage 0 is the request register itself.
  reg                   sin_req_valid_reg;
  reg  [      CH_W-1:0] sin_req_channel_reg;
  reg                   fgv_req_valid_reg;
  reg  [     JOB_W-1:0] fgv_stage_job_reg                                     [0:LAT];
  reg  [  AG_COUNT_W:0] fgv_pending_reg;

  wire                  sin_credit;
  wire [AG_COUNT_W-1:0] ag_count;
  wire [  AG_COUNT_W:0] ag_slots_used = {1'b0, ag_count} + fgv_pending_reg;
  wire                  sin_port_free = ~sin_req_valid_reg | fg_sin_req_ready;
  wire                  fgv_arrive = fg_fgv_rsp_valid;

  assign dispatch = (job_count != {JOB_COUNT_W{1'b0}}) & sin_port_free & sin_credit &
                    (ag_slots_used < AG_DEPTH);

  integer stage;

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      sin_req_valid_reg <= 1'b0;
      fgv_req_valid_reg <= 1'b0;
      fgv_pending_reg   <= {(AG_COUNT_W + 1) {1'b0}};
    end else begin
      if (dispatch) begin
        sin_req_valid_reg <= 1'b1;
      end else if (fg_sin_req_ready) begin
        sin_req_valid_reg <= 1'b0;
      end
      fgv_req_valid_reg <= dispatch;
      fgv_pending_reg   <= fgv_pending_reg + dispatch - fgv_arrive;
    end
  end

  always @(posedge clk) begin
    if (dispatch) begin
      sin_req_channel_reg <= job_head[CH_W-1:0];
    end
    fgv_stage_job_reg[0] <= job_head;
    for (stage = 1; stage <= LAT; stage = stage + 1) begin
      fgv_stage_job_reg[stage] <= fgv_stage_job_reg[stage-1];
    end
  end

  assign fg_sin_req_valid   = sin_req_valid_reg;
  assign fg_sin_req_channel = sin_req_channel_reg;
  assign fg_fgv_req_valid   = fgv_req_valid_reg;
  assign fg_fgv_req_channel = fgv_stage_job_reg[0][CH_W-1:0];

  // ---------------------------------------------------------------------------
  // Address generator
  // ---------------------------------------------------------------------------
  // Runs ahead of the MAC by as many words as the word queues hold, which is
  // how the next channel's first words arrive before the current one ends.
  wire [JOB_W:0] ag_head;
  wire [MAC_COUNT_W-1:0] mac_count;
  wire [COEF_COUNT_W-1:0] coef_count;
  wire [HIST_COUNT_W-1:0] hist_count;

  reg ag_active_reg;
  reg [CH_W-1:0] ag_channel_reg;
  reg [WORD_W-1:0] coef_word_reg;
  reg [COEF_LEFT_W-1:0] coef_left_reg;
  reg [LAG_W-1:0] hist_lag_reg;
  reg [HIST_LEFT_W-1:0] hist_left_reg;
  reg [COEF_COUNT_W:0] coef_pending_reg;
  reg [HIST_COUNT_W:0] hist_pending_reg;
  reg coef_req_valid_reg;
  reg [CH_W-1:0] coef_req_channel_reg;
  reg [WORD_W-1:0] coef_req_word_reg;
  reg hist_req_valid_reg;
  reg [CH_W-1:0] hist_req_channel_reg;
  reg [LAG_W-1:0] hist_req_lag_reg;

  wire ag_head_fgv = ag_head[JOB_W];
  wire [TAIL_W-1:0] ag_head_tail = ag_head[JOB_W-1-:TAIL_W];
  wire ag_start = ~ag_active_reg & (ag_count != {AG_COUNT_W{1'b0}}) & (mac_count < MAC_DEPTH);
  wire [COEF_COUNT_W:0] coef_slots_used = {1'b0, coef_count} + coef_pending_reg;
  wire [HIST_COUNT_W:0] hist_slots_used = {1'b0, hist_count} + hist_pending_reg;
  wire                    coef_issue = ag_active_reg & (coef_left_reg != {COEF_LEFT_W{1'b0}}) &
                                       (coef_slots_used < COEF_DEPTH);
  wire                    hist_issue = ag_active_reg & (hist_left_reg != {HIST_LEFT_W{1'b0}}) &
                                       (hist_slots_used < HIST_DEPTH);
  wire [COEF_LEFT_W-1:0] coef_left_next = coef_left_reg - coef_issue;
  wire [HIST_LEFT_W-1:0] hist_left_next = hist_left_reg - hist_issue;

  // A tail of T blocks reads 4T coefficient words and 8T+1 history lags
  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      ag_active_reg    <= 1'b0;
      coef_left_reg    <= {COEF_LEFT_W{1'b0}};
      hist_left_reg    <= {HIST_LEFT_W{1'b0}};
      coef_pending_reg <= {(COEF_COUNT_W + 1) {1'b0}};
      hist_pending_reg <= {(HIST_COUNT_W + 1) {1'b0}};
      coef_req_valid_reg <= 1'b0;
      hist_req_valid_reg <= 1'b0;
    end else begin
      if (ag_start) begin
        ag_active_reg <= ag_head_fgv;
        coef_left_reg <= {ag_head_tail, 2'b00};
        hist_left_reg <= {ag_head_tail, 3'b000} + 1'b1;
      end else begin
        ag_active_reg <= ag_active_reg & ((coef_left_next != {COEF_LEFT_W{1'b0}}) |
                                          (hist_left_next != {HIST_LEFT_W{1'b0}}));
        coef_left_reg <= coef_left_next;
        hist_left_reg <= hist_left_next;
      end
      coef_pending_reg   <= coef_pending_reg + coef_issue - fg_coef_rsp_valid;
      hist_pending_reg   <= hist_pending_reg + hist_issue - fg_hist_rsp_valid;
      coef_req_valid_reg <= coef_issue;
      hist_req_valid_reg <= hist_issue;
    end
  end

  always @(posedge clk) begin
    if (ag_start) begin
      ag_channel_reg <= ag_head[CH_W-1:0];
      coef_word_reg  <= {WORD_W{1'b0}};
      hist_lag_reg   <= {LAG_W{1'b0}};
    end else begin
      coef_word_reg <= coef_word_reg + coef_issue;
      hist_lag_reg  <= hist_lag_reg + hist_issue;
    end
    coef_req_channel_reg <= ag_channel_reg;
    coef_req_word_reg    <= coef_word_reg;
    hist_req_channel_reg <= ag_channel_reg;
    hist_req_lag_reg     <= hist_lag_reg;
  end

  assign fg_coef_req_valid   = coef_req_valid_reg;
  assign fg_coef_req_channel = coef_req_channel_reg;
  assign fg_coef_req_word    = coef_req_word_reg;
  assign fg_hist_req_valid   = hist_req_valid_reg;
  assign fg_hist_req_channel = hist_req_channel_reg;
  assign fg_hist_req_lag     = hist_req_lag_reg;

  // ---------------------------------------------------------------------------
  // Job and word queues
  // ---------------------------------------------------------------------------
  wire [     JOB_W:0] mac_head;
  wire                mac_job_start;
  wire [  COEF_W-1:0] coef_head;
  wire                coef_pop;
  wire [2*HIST_W-1:0] hist_window;
  wire [         1:0] hist_pop;

  slec_fg_fifo #(
      .WIDTH(JOB_W + 1),
      .DEPTH(AG_DEPTH)
  ) u_ag_fifo (
      .clk      (clk),
      .rst_n    (rst_n_local[RESET_UNIT]),
      .push     (fgv_arrive),
      .push_data({fg_fgv_rsp_set, fgv_stage_job_reg[LAT]}),
      .pop      (ag_start),
      .head     (ag_head),
      .count    (ag_count)
  );

  slec_fg_fifo #(
      .WIDTH(JOB_W + 1),
      .DEPTH(MAC_DEPTH)
  ) u_mac_fifo (
      .clk      (clk),
      .rst_n    (rst_n_local[RESET_UNIT]),
      .push     (ag_start),
      .push_data(ag_head),
      .pop      (mac_job_start),
      .head     (mac_head),
      .count    (mac_count)
  );

  slec_fg_fifo #(
      .WIDTH(COEF_W),
      .DEPTH(COEF_DEPTH)
  ) u_coef_fifo (
      .clk      (clk),
      .rst_n    (rst_n_local[RESET_UNIT]),
      .push     (fg_coef_rsp_valid),
      .push_data(fg_coef_rsp_data),
      .pop      (coef_pop),
      .head     (coef_head),
      .count    (coef_count)
  );

  slec_fg_fifo #(
      .WIDTH (HIST_W),
      .DEPTH (HIST_DEPTH),
      .WINDOW(2)
  ) u_hist_fifo (
      .clk      (clk),
      .rst_n    (rst_n_local[RESET_UNIT]),
      .push     (fg_hist_rsp_valid),
      .push_data(fg_hist_rsp_data),
      .pop      (hist_pop),
      .head     (hist_window),
      .count    (hist_count)
  );

  // ---------------------------------------------------------------------------
  // MAC lanes and cancellation
  // ---------------------------------------------------------------------------
  wire                                    frame_ok;
  wire                                    result_valid;
  wire [`SLEC_FRAME_SAMPLES*RESULT_W-1:0] result_acc;
  wire [                      META_W-1:0] result_meta;
  wire                                    mac_busy;
  wire                                    post_busy;

  slec_fg_mac #(
      .META_W      (META_W),
      .COEF_COUNT_W(COEF_COUNT_W),
      .HIST_COUNT_W(HIST_COUNT_W),
      .RESULT_W    (RESULT_W)
  ) u_mac (
      .clk         (clk),
      .rst_n       (rst_n_local[RESET_MAC]),
      .job_valid   (mac_count != {MAC_COUNT_W{1'b0}}),
      .job_fgv     (mac_head[JOB_W]),
      .job_tail    (mac_head[JOB_W-1-:TAIL_W]),
      .job_meta    (mac_head[META_W-1:0]),
      .frame_ok    (frame_ok),
      .job_start   (mac_job_start),
      .coef_count  (coef_count),
      .coef_head   (coef_head),
      .coef_pop    (coef_pop),
      .hist_count  (hist_count),
      .hist_head   (hist_window[HIST_W-1:0]),
      .hist_next   (hist_window[2*HIST_W-1:HIST_W]),
      .hist_pop    (hist_pop),
      .result_valid(result_valid),
      .result_acc  (result_acc),
      .result_meta (result_meta),
      .busy        (mac_busy)
  );

  slec_fg_post #(
      .CH_W     (CH_W),
      .META_W   (META_W),
      .SIN_DEPTH(SIN_DEPTH),
      .CF_DEPTH (CF_DEPTH),
      .RESULT_W (RESULT_W)
  ) u_post (
      .clk          (clk),
      .rst_n        (rst_n_local[RESET_POST]),
      .sin_reserve  (dispatch),
      .sin_credit   (sin_credit),
      .sin_rsp_valid(fg_sin_rsp_valid),
      .sin_rsp_z    (fg_sin_rsp_z),
      .sin_rsp_raw  (fg_sin_rsp_raw),
      .sin_rsp_flags(fg_sin_rsp_flags),
      .job_start    (mac_job_start),
      .frame_ok     (frame_ok),
      .result_valid (result_valid),
      .result_acc   (result_acc),
      .result_meta  (result_meta),
      .cf_valid     (cf_valid),
      .cf_ready     (cf_ready),
      .cf_channel   (cf_channel),
      .cf_data      (cf_data),
      .cf_raw       (cf_raw),
      .cf_flags     (cf_flags),
      .cf_law       (cf_law),
      .cf_bypass    (cf_bypass),
      .cf_mute      (cf_mute),
      .fst_valid    (fst_valid),
      .fst_channel  (fst_channel),
      .fst_level    (fst_level),
      .busy         (post_busy)
  );

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  assign engine_idle = ~seq_process_start & ~walk_active_reg & ~read_valid_reg & ~entry_valid_reg &
                       (job_count == {JOB_COUNT_W{1'b0}}) & ~sin_req_valid_reg &
                       (fgv_pending_reg == {(AG_COUNT_W + 1) {1'b0}}) &
                       (ag_count == {AG_COUNT_W{1'b0}}) & ~ag_active_reg &
                       (mac_count == {MAC_COUNT_W{1'b0}}) & ~mac_busy & ~post_busy;

endmodule
