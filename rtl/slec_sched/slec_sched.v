// =============================================================================
// slec_sched.v
// Scheduler: frame sequencer and slot allocation
// =============================================================================

`include "slec_defs.vh"

module slec_sched #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter NUM_GROUPS   = 8,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS)
) (
    input wire clk,
    input wire rst_n,

    input wire                            init_valid,
    input wire [                CH_W-1:0] init_index,
    input wire                            init_busy,
    input wire [`SLEC_FRAME_CYCLES_W-1:0] frame_cycles,
    input wire [     `SLEC_QUANTUM_W-1:0] quantum_frames,
    input wire [        NUM_GROUPS*9-1:0] group_reserve,

    output wire                     frame_tick,
    output wire                     seq_tick,
    output wire                     seq_rx_start,
    output wire [ `SLEC_BANK_W-1:0] seq_rx_rin_bank,
    output wire [ `SLEC_BANK_W-1:0] seq_rx_sin_bank,
    output wire                     seq_apply_start,
    output wire [ `SLEC_BANK_W-1:0] seq_apply_rin_bank,
    output wire                     seq_hist_start,
    output wire [`SLEC_HKIND_W-1:0] seq_hist_kind,
    output wire [ `SLEC_BANK_W-1:0] seq_hist_rin_bank,
    output wire                     seq_process_start,
    output wire [ `SLEC_BANK_W-1:0] seq_process_sin_bank,
    output wire                     seq_boundary_start,
    output wire                     seq_quantum_end,
    output wire                     seq_frame_lost,
    output wire [`SLEC_PHASE_W-1:0] seq_phase,
    output wire                     seq_pending,
    output wire                     seq_overrun,
    output wire                     seq_lost,

    input wire rx_done,
    input wire apply_done,
    input wire hist_done,
    input wire fg_done,
    input wire bg_done,
    input wire xfer_done,

    input wire                   apply_valid,
    input wire [       CH_W-1:0] apply_channel,
    input wire [`SLEC_CFG_W-1:0] apply_cfg,
    input wire                   apply_new_call,
    input wire                   apply_tail_change,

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

  // -------------------------------------------------------------------------
  // Reset stage
  // -------------------------------------------------------------------------
  localparam RESET_UNIT = 0;
  localparam RESET_SEQ = 1;
  localparam RESET_ALLOC = 2;
  localparam RESET_COPIES = 3;

  wire [RESET_COPIES-1:0] rst_n_local;

  slec_reset_stage #(
      .COPIES(RESET_COPIES)
  ) u_reset_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_n_local(rst_n_local)
  );

  // -------------------------------------------------------------------------
  // Phase completion
  // -------------------------------------------------------------------------
  // Engine done pulses arrive in any order, so each is held in a sticky flag
  // until the phase it belongs to completes.
  reg  fg_seen_reg;
  reg  bg_seen_reg;
  wire fg_seen;
  wire bg_seen;
  wire seq_process_done;
  wire alloc_done;

  assign fg_seen          = fg_seen_reg | fg_done;
  assign bg_seen          = bg_seen_reg | bg_done;
  assign seq_process_done = (seq_phase == `SLEC_PHASE_PROCESS) & fg_seen & bg_seen;

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      fg_seen_reg <= 1'b0;
      bg_seen_reg <= 1'b0;
    end else if (seq_process_done) begin
      fg_seen_reg <= 1'b0;
      bg_seen_reg <= 1'b0;
    end else begin
      fg_seen_reg <= fg_seen;
      bg_seen_reg <= bg_seen;
    end
  end

  // -------------------------------------------------------------------------
  // History pass completion
  // -------------------------------------------------------------------------
  // The end of a history pass is delayed by the depth of the frame-state chain
  // (tone disabler and detector, 11 cycles), so that PROCESS starts only after
  // the NLP has stored every frame beat of the period.
  localparam HIST_DRAIN = 16;

  reg  [HIST_DRAIN-1:0] hist_done_delay_reg;
  wire                  hist_done_drained = hist_done_delay_reg[HIST_DRAIN-1];

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      hist_done_delay_reg <= {HIST_DRAIN{1'b0}};
    end else begin
      hist_done_delay_reg <= {hist_done_delay_reg[HIST_DRAIN-2:0], hist_done};
    end
  end

  // -------------------------------------------------------------------------
  // Sequencer
  // -------------------------------------------------------------------------
  slec_sched_seq u_seq (
      .clk                 (clk),
      .rst_n               (rst_n_local[RESET_SEQ]),
      .init_busy           (init_busy),
      .frame_cycles        (frame_cycles),
      .quantum_frames      (quantum_frames),
      .frame_tick          (frame_tick),
      .seq_tick            (seq_tick),
      .seq_rx_start        (seq_rx_start),
      .seq_rx_rin_bank     (seq_rx_rin_bank),
      .seq_rx_sin_bank     (seq_rx_sin_bank),
      .seq_apply_start     (seq_apply_start),
      .seq_apply_rin_bank  (seq_apply_rin_bank),
      .seq_hist_start      (seq_hist_start),
      .seq_hist_kind       (seq_hist_kind),
      .seq_hist_rin_bank   (seq_hist_rin_bank),
      .seq_process_start   (seq_process_start),
      .seq_process_sin_bank(seq_process_sin_bank),
      .seq_boundary_start  (seq_boundary_start),
      .seq_quantum_end     (seq_quantum_end),
      .seq_frame_lost      (seq_frame_lost),
      .seq_phase           (seq_phase),
      .seq_pending         (seq_pending),
      .seq_overrun         (seq_overrun),
      .seq_lost            (seq_lost),
      .rx_done             (rx_done),
      .apply_done          (apply_done),
      .hist_done           (hist_done_drained),
      .process_done        (seq_process_done),
      .boundary_done       (alloc_done)
  );


  // -------------------------------------------------------------------------
  // Slot allocation
  // -------------------------------------------------------------------------
  slec_sched_alloc #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_SLOTS   (NUM_SLOTS),
      .NUM_GROUPS  (NUM_GROUPS)
  ) u_alloc (
      .clk               (clk),
      .rst_n             (rst_n_local[RESET_ALLOC]),
      .init_valid        (init_valid),
      .init_index        (init_index),
      .apply_valid       (apply_valid),
      .apply_channel     (apply_channel),
      .apply_cfg         (apply_cfg),
      .apply_new_call    (apply_new_call),
      .apply_tail_change (apply_tail_change),
      .group_reserve     (group_reserve),
      .seq_process_start (seq_process_start),
      .seq_boundary_start(seq_boundary_start),
      .seq_quantum_end   (seq_quantum_end),
      .seq_frame_lost    (seq_frame_lost),
      .alloc_done        (alloc_done),
      .xfer_cls_valid    (xfer_cls_valid),
      .xfer_cls_ready    (xfer_cls_ready),
      .xfer_cls_channel  (xfer_cls_channel),
      .xfer_cls_urgent   (xfer_cls_urgent),
      .xfer_cls_active   (xfer_cls_active),
      .dtd_cls_valid     (dtd_cls_valid),
      .dtd_cls_ready     (dtd_cls_ready),
      .dtd_cls_channel   (dtd_cls_channel),
      .dtd_cls_urgent    (dtd_cls_urgent),
      .dtd_cls_active    (dtd_cls_active),
      .tone_cls_valid    (tone_cls_valid),
      .tone_cls_ready    (tone_cls_ready),
      .tone_cls_channel  (tone_cls_channel),
      .tone_cls_urgent   (tone_cls_urgent),
      .tone_cls_active   (tone_cls_active),
      .slot_valid        (slot_valid),
      .slot_ready        (slot_ready),
      .slot_index        (slot_index),
      .slot_channel      (slot_channel),
      .slot_occupied     (slot_occupied),
      .slot_reset        (slot_reset),
      .slot_warm         (slot_warm),
      .slot_last         (slot_last),
      .grant_valid       (grant_valid),
      .grant_channel     (grant_channel),
      .grant_slot        (grant_slot),
      .release_valid     (release_valid),
      .release_channel   (release_channel),
      .release_slot      (release_slot),
      .xfer_req_valid    (xfer_req_valid),
      .xfer_req_ready    (xfer_req_ready),
      .xfer_req_channel  (xfer_req_channel),
      .xfer_req_slot     (xfer_req_slot),
      .xfer_req_tail     (xfer_req_tail),
      .xfer_done_in      (xfer_done),
      .copy_cmd_valid    (copy_cmd_valid),
      .copy_cmd_ready    (copy_cmd_ready),
      .copy_cmd_kind     (copy_cmd_kind),
      .copy_cmd_channel  (copy_cmd_channel),
      .copy_cmd_slot     (copy_cmd_slot),
      .copy_cmd_tail     (copy_cmd_tail),
      .copy_done         (copy_done),
      .bgv_clr_valid     (bgv_clr_valid),
      .bgv_clr_slot      (bgv_clr_slot),
      .parkv_clr_valid   (parkv_clr_valid),
      .parkv_clr_channel (parkv_clr_channel),
      .stat_valid        (stat_valid),
      .stat_ready        (stat_ready),
      .stat_channel      (stat_channel),
      .stat_id           (stat_id),
      .stat_value        (stat_value)
  );

endmodule
