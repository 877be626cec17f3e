// =============================================================================
// slec_sched.v
// Scheduler: frame sequencer and slot allocation
// =============================================================================

`include "slec_defs.vh"

module slec_sched #(
    parameter NUM_CHANNELS = 512,
    // verilator lint_off UNUSEDPARAM
    // Sized for the slot allocation, which is placed beside the sequencer.
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter NUM_GROUPS   = 8
    // verilator lint_on UNUSEDPARAM
) (
    input wire clk,
    input wire rst_n,

    input wire                            init_busy,
    input wire [`SLEC_FRAME_CYCLES_W-1:0] frame_cycles,
    input wire [     `SLEC_QUANTUM_W-1:0] quantum_frames,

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
    input wire process_done,
    input wire boundary_done
);

  // -------------------------------------------------------------------------
  // Boundary completion
  // -------------------------------------------------------------------------
  // The allocation done is a fixed pulse one cycle after BOUNDARY starts
  // until the slot allocation is connected here. Both dones are caught in
  // sticky flags because they can arrive in either order.
  reg  alloc_done_reg;
  reg  alloc_seen_reg;
  reg  unit_seen_reg;
  wire in_boundary;
  wire alloc_seen;
  wire unit_seen;
  wire seq_boundary_done;

  assign in_boundary       = (seq_phase == `SLEC_PHASE_BOUNDARY);
  assign alloc_seen        = alloc_seen_reg | (alloc_done_reg & in_boundary);
  assign unit_seen         = unit_seen_reg | (boundary_done & in_boundary);
  assign seq_boundary_done = in_boundary & alloc_seen & unit_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_done_reg <= 1'b0;
      alloc_seen_reg <= 1'b0;
      unit_seen_reg  <= 1'b0;
    end else begin
      alloc_done_reg <= seq_boundary_start;
      if (seq_boundary_done) begin
        alloc_seen_reg <= 1'b0;
        unit_seen_reg  <= 1'b0;
      end else begin
        alloc_seen_reg <= alloc_seen;
        unit_seen_reg  <= unit_seen;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Sequencer
  // -------------------------------------------------------------------------
  slec_sched_seq u_seq (
      .clk                 (clk),
      .rst_n               (rst_n),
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
      .hist_done           (hist_done),
      .process_done        (process_done),
      .boundary_done       (seq_boundary_done)
  );

endmodule
