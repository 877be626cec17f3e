// =============================================================================
// slec_sched_seq.v
// Frame timer and phase sequencer
// =============================================================================

`include "slec_defs.vh"

// verilator lint_off UNUSEDSIGNAL
// Ports are fixed ahead of the logic.
module slec_sched_seq (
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

  assign frame_tick           = 1'b0;
  assign seq_tick             = 1'b0;
  assign seq_rx_start         = 1'b0;
  assign seq_rx_rin_bank      = {`SLEC_BANK_W{1'b0}};
  assign seq_rx_sin_bank      = {`SLEC_BANK_W{1'b0}};
  assign seq_apply_start      = 1'b0;
  assign seq_apply_rin_bank   = {`SLEC_BANK_W{1'b0}};
  assign seq_hist_start       = 1'b0;
  assign seq_hist_kind        = `SLEC_HKIND_FRAME;
  assign seq_hist_rin_bank    = {`SLEC_BANK_W{1'b0}};
  assign seq_process_start    = 1'b0;
  assign seq_process_sin_bank = {`SLEC_BANK_W{1'b0}};
  assign seq_boundary_start   = 1'b0;
  assign seq_quantum_end      = 1'b0;
  assign seq_frame_lost       = 1'b0;
  assign seq_phase            = `SLEC_PHASE_IDLE;
  assign seq_pending          = 1'b0;
  assign seq_overrun          = 1'b0;
  assign seq_lost             = 1'b0;

endmodule
// verilator lint_on UNUSEDSIGNAL
