// =============================================================================
// slec_fg_checker.sv
// Assertions for the foreground engine
// =============================================================================

`include "slec_defs.vh"

module slec_fg_checker #(
    parameter NUM_TAPS   = 1024,
    parameter CH_W       = 9,
    parameter JOB_DEPTH  = 4,
    parameter AG_DEPTH   = 4,
    parameter MAC_DEPTH  = 2,
    parameter COEF_DEPTH = 2,
    parameter HIST_DEPTH = 4,
    parameter SIN_DEPTH  = 8,
    parameter CF_DEPTH   = 4,
    parameter SAMPLE_W   = `SLEC_SAMPLE_W,
    parameter WINDOW_W   = (`SLEC_FRAME_SAMPLES + 2) * SAMPLE_W
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            init_valid,
    input logic                            apply_valid,
    input logic                            apply_enable,
    input logic [        `SLEC_TAIL_W-1:0] apply_tail,
    input logic                            seq_process_start,
    input logic                            fg_done,
    input logic                            fg_busy,
    input logic                            fg_sin_req_valid,
    input logic                            fg_sin_req_ready,
    input logic [                CH_W-1:0] fg_sin_req_channel,
    input logic                            fg_sin_rsp_valid,
    input logic                            fg_fgv_req_valid,
    input logic                            fg_fgv_rsp_valid,
    input logic                            fg_coef_req_valid,
    input logic                            fg_coef_rsp_valid,
    input logic                            fg_hist_req_valid,
    input logic                            fg_hist_rsp_valid,
    input logic                            cf_valid,
    input logic                            cf_ready,
    input logic [                CH_W-1:0] cf_channel,
    input logic [       `SLEC_FRAME_W-1:0] cf_data,
    input logic [       `SLEC_FRAME_W-1:0] cf_raw,
    input logic [       `SLEC_FLAGS_W-1:0] cf_flags,
    input logic [         `SLEC_LAW_W-1:0] cf_law,
    input logic                            cf_bypass,
    input logic                            cf_mute,
    input logic                            fst_valid,
    input logic                            job_push,
    input logic                            dispatch,
    input logic [ $clog2(JOB_DEPTH+1)-1:0] job_count,
    input logic                            fgv_arrive,
    input logic                            ag_start,
    input logic [  $clog2(AG_DEPTH+1)-1:0] ag_count,
    input logic                            mac_job_start,
    input logic                            mac_job_fgv,
    input logic [ $clog2(MAC_DEPTH+1)-1:0] mac_count,
    input logic                            mac_run,
    input logic                            mac_step,
    input logic [            WINDOW_W-1:0] mac_window,
    input logic [          2*SAMPLE_W-1:0] mac_pair,
    input logic                            coef_pop,
    input logic [$clog2(COEF_DEPTH+1)-1:0] coef_count,
    input logic [                     1:0] hist_pop,
    input logic [$clog2(HIST_DEPTH+1)-1:0] hist_count,
    input logic [ $clog2(SIN_DEPTH+1)-1:0] sin_reserved,
    input logic [  $clog2(CF_DEPTH+1)-1:0] cf_count
);

  localparam LAT = `SLEC_FG_RD_LAT;
  localparam TAIL_MAX = NUM_TAPS / `SLEC_TAIL_BLOCK;

  wire  cf_accept = cf_valid & cf_ready;

  // Checking starts with the first reset. Simulation starts from random
  // state, so the reset input itself may read high before the testbench
  // drives it.
  // Reset copies start from random values, so arming waits for the reset to
  // be low at two edges in a row. Every copy shares the second sample.
  logic reset_was_low_reg = 1'b0;

  always @(posedge clk) begin
    reset_was_low_reg <= !rst_n;
  end

  // verilator lint_off PROCASSINIT
  // Checker-only flag, the initializer is what makes it known before reset
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT
  wire  checking = rst_n && reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n && reset_was_low_reg) begin
      reset_seen <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_cf_hold :
  assert property (@(posedge clk) disable iff (!checking)
    cf_valid && !cf_ready |=> cf_valid &&
      $stable(
      {cf_channel, cf_data, cf_raw, cf_flags, cf_law, cf_bypass, cf_mute}
  ));

  a_sin_req_hold :
  assert property (@(posedge clk) disable iff (!checking)
    fg_sin_req_valid && !fg_sin_req_ready |=> fg_sin_req_valid && $stable(
      fg_sin_req_channel
  ));

  // ---------------------------------------------------------------------------
  // Fixed-latency memory ports
  // ---------------------------------------------------------------------------
  a_fgv_latency :
  assert property (@(posedge clk) disable iff (!checking) fg_fgv_req_valid |-> ##LAT fg_fgv_rsp_valid);

  a_fgv_no_stray :
  assert property (@(posedge clk) disable iff (!checking) fg_fgv_rsp_valid |-> $past(
      fg_fgv_req_valid, LAT
  ));

  a_coef_latency :
  assert property (@(posedge clk) disable iff (!checking)
    fg_coef_req_valid |-> ##LAT fg_coef_rsp_valid);

  a_coef_no_stray :
  assert property (@(posedge clk) disable iff (!checking) fg_coef_rsp_valid |-> $past(
      fg_coef_req_valid, LAT
  ));

  a_hist_latency :
  assert property (@(posedge clk) disable iff (!checking)
    fg_hist_req_valid |-> ##LAT fg_hist_rsp_valid);

  a_hist_no_stray :
  assert property (@(posedge clk) disable iff (!checking) fg_hist_rsp_valid |-> $past(
      fg_hist_req_valid, LAT
  ));

  // ---------------------------------------------------------------------------
  // Send-in responses
  // ---------------------------------------------------------------------------
  logic [$clog2(SIN_DEPTH+1):0] sin_outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sin_outstanding <= '0;
    end else begin
      sin_outstanding <= sin_outstanding + (fg_sin_req_valid && fg_sin_req_ready) -
                         fg_sin_rsp_valid;
    end
  end

  a_sin_rsp_requested :
  assert property (@(posedge clk) disable iff (!checking)
    fg_sin_rsp_valid |-> sin_outstanding != 0 || (fg_sin_req_valid && fg_sin_req_ready));

  a_sin_reserved_bound :
  assert property (@(posedge clk) disable iff (!checking) sin_reserved <= SIN_DEPTH);

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  a_job_no_overflow :
  assert property (@(posedge clk) disable iff (!checking)
    job_push |-> job_count < JOB_DEPTH || dispatch);

  a_job_no_underflow :
  assert property (@(posedge clk) disable iff (!checking) dispatch |-> job_count != 0);

  a_ag_no_overflow :
  assert property (@(posedge clk) disable iff (!checking)
    fgv_arrive |-> ag_count < AG_DEPTH || ag_start);

  a_ag_no_underflow :
  assert property (@(posedge clk) disable iff (!checking) ag_start |-> ag_count != 0);

  a_mac_no_overflow :
  assert property (@(posedge clk) disable iff (!checking)
    ag_start |-> mac_count < MAC_DEPTH || mac_job_start);

  a_mac_no_underflow :
  assert property (@(posedge clk) disable iff (!checking) mac_job_start |-> mac_count != 0);

  a_coef_no_overflow :
  assert property (@(posedge clk) disable iff (!checking)
    fg_coef_rsp_valid |-> coef_count < COEF_DEPTH || coef_pop);

  a_coef_no_underflow :
  assert property (@(posedge clk) disable iff (!checking) coef_pop |-> coef_count != 0);

  a_hist_no_overflow :
  assert property (@(posedge clk) disable iff (!checking)
    fg_hist_rsp_valid |-> hist_count < HIST_DEPTH || hist_pop[0]);

  a_hist_no_underflow :
  assert property (@(posedge clk) disable iff (!checking)
    (hist_pop[0] |-> hist_count != 0) and (hist_pop[1] |-> hist_count >= 2 && hist_pop[0]));

  // A job without FG-valid fetches no history, so its lanes must see zeros
  // and never the unwritten words at the head of the history queue.
  a_mac_no_stale_operands :
  assert property (@(posedge clk) disable iff (!checking)
    mac_job_start && !mac_job_fgv |=> mac_window == '0 && mac_pair == '0);

  // The queues cover the read latency. A coefficient word is requested in
  // the cycle after a pop frees its place and is counted LAT + 3 cycles after
  // that pop, while the next job's second history word follows the pop made
  // 4 (HIST_DEPTH - 1) cycles before that job starts.
  initial begin
    a_latency_hidden : assert (LAT + 3 <= 8 * COEF_DEPTH && LAT + 3 <= 4 * (HIST_DEPTH - 1));
  end

  a_mac_no_wait :
  assert property (@(posedge clk) disable iff (!checking) mac_run |-> mac_step);

  a_cf_bound :
  assert property (@(posedge clk) disable iff (!checking) cf_count <= CF_DEPTH);

  // ---------------------------------------------------------------------------
  // Phase
  // ---------------------------------------------------------------------------
  a_start_idle :
  assert property (@(posedge clk) disable iff (!checking) seq_process_start |-> !fg_busy);

  a_table_idle :
  assert property (@(posedge clk) disable iff (!checking) init_valid || apply_valid |-> !fg_busy);

  a_tail_range :
  assert property (@(posedge clk) disable iff (!checking)
    apply_valid && apply_enable |-> apply_tail != 0 && int'(apply_tail) <= TAIL_MAX);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!checking) fg_done |-> $past(fg_busy) && !fg_busy);

  a_frames_in_process :
  assert property (@(posedge clk) disable iff (!checking) cf_valid || fst_valid |-> fg_busy);

  // Cancelled frames leave in ascending channel order within one PROCESS
  logic            cf_seen;
  logic [CH_W-1:0] cf_last_channel;

  always_ff @(posedge clk) begin
    if (!rst_n || seq_process_start) begin
      cf_seen <= 1'b0;
    end else if (cf_accept) begin
      cf_seen         <= 1'b1;
      cf_last_channel <= cf_channel;
    end
  end

  a_cf_order :
  assert property (@(posedge clk) disable iff (!checking)
    cf_accept && cf_seen |-> cf_channel > cf_last_channel);

endmodule

bind slec_fg slec_fg_checker #(
    .NUM_TAPS  (NUM_TAPS),
    .CH_W      (CH_W),
    .JOB_DEPTH (JOB_DEPTH),
    .AG_DEPTH  (AG_DEPTH),
    .MAC_DEPTH (MAC_DEPTH),
    .COEF_DEPTH(COEF_DEPTH),
    .HIST_DEPTH(HIST_DEPTH),
    .SIN_DEPTH (SIN_DEPTH),
    .CF_DEPTH  (CF_DEPTH)
) u_slec_fg_checker (
    .clk               (clk),
    .rst_n             (rst_n_local[RESET_UNIT]),
    .init_valid        (init_valid),
    .apply_valid       (apply_valid),
    .apply_enable      (apply_cfg[`SLEC_CFG_ENABLE]),
    .apply_tail        (apply_cfg[`SLEC_CFG_TAIL_MSB:`SLEC_CFG_TAIL_LSB]),
    .seq_process_start (seq_process_start),
    .fg_done           (fg_done),
    .fg_busy           (fg_busy),
    .fg_sin_req_valid  (fg_sin_req_valid),
    .fg_sin_req_ready  (fg_sin_req_ready),
    .fg_sin_req_channel(fg_sin_req_channel),
    .fg_sin_rsp_valid  (fg_sin_rsp_valid),
    .fg_fgv_req_valid  (fg_fgv_req_valid),
    .fg_fgv_rsp_valid  (fg_fgv_rsp_valid),
    .fg_coef_req_valid (fg_coef_req_valid),
    .fg_coef_rsp_valid (fg_coef_rsp_valid),
    .fg_hist_req_valid (fg_hist_req_valid),
    .fg_hist_rsp_valid (fg_hist_rsp_valid),
    .cf_valid          (cf_valid),
    .cf_ready          (cf_ready),
    .cf_channel        (cf_channel),
    .cf_data           (cf_data),
    .cf_raw            (cf_raw),
    .cf_flags          (cf_flags),
    .cf_law            (cf_law),
    .cf_bypass         (cf_bypass),
    .cf_mute           (cf_mute),
    .fst_valid         (fst_valid),
    .job_push          (job_push),
    .dispatch          (dispatch),
    .job_count         (job_count),
    .fgv_arrive        (fgv_arrive),
    .ag_start          (ag_start),
    .ag_count          (ag_count),
    .mac_job_start     (mac_job_start),
    .mac_job_fgv       (mac_head[JOB_W]),
    .mac_count         (mac_count),
    .mac_run           (u_mac.run_reg),
    .mac_step          (u_mac.run_step),
    .mac_window        (u_mac.window_reg),
    .mac_pair          (u_mac.pair_reg),
    .coef_pop          (coef_pop),
    .coef_count        (coef_count),
    .hist_pop          (hist_pop),
    .hist_count        (hist_count),
    .sin_reserved      (u_post.sin_reserved_reg),
    .cf_count          (u_post.cf_count)
);
