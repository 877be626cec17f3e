// =============================================================================
// slec_sched_seq.v
// Frame timer and phase sequencer
// =============================================================================

`include "slec_defs.vh"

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

  // -------------------------------------------------------------------------
  // Parameters
  // -------------------------------------------------------------------------
  localparam BANK_W = `SLEC_BANK_W;
  localparam FRAME_CYCLES_W = `SLEC_FRAME_CYCLES_W;
  localparam QUANTUM_W = `SLEC_QUANTUM_W;
  localparam SILENT_W = 8;
  localparam SILENT_MAX = 8'd129;

  localparam [BANK_W-1:0] BANK_0 = 2'd0;
  localparam [BANK_W-1:0] BANK_1 = 2'd1;
  localparam [BANK_W-1:0] BANK_2 = 2'd2;

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] STATE_IDLE = 4'd0;
  localparam [STATE_W-1:0] STATE_KEPT_APPLY = 4'd1;
  localparam [STATE_W-1:0] STATE_KEPT_APPLY_WAIT = 4'd2;
  localparam [STATE_W-1:0] STATE_KEPT_HIST_WAIT = 4'd3;
  localparam [STATE_W-1:0] STATE_SILENT = 4'd4;
  localparam [STATE_W-1:0] STATE_SILENT_WAIT = 4'd5;
  localparam [STATE_W-1:0] STATE_FRAME_APPLY = 4'd6;
  localparam [STATE_W-1:0] STATE_FRAME_APPLY_WAIT = 4'd7;
  localparam [STATE_W-1:0] STATE_FRAME_HIST_WAIT = 4'd8;
  localparam [STATE_W-1:0] STATE_PROCESS_WAIT = 4'd9;
  localparam [STATE_W-1:0] STATE_BOUNDARY_WAIT = 4'd10;

  // -------------------------------------------------------------------------
  // Bank rules
  // -------------------------------------------------------------------------
  // Each stream has three banks. The roles are fill (reception open), ready
  // (held tick) and process (COMMIT and PROCESS). Receive-in also has a kept
  // bank, the first lost period of an overrun, both while it waits for the
  // next COMMIT and while that COMMIT writes it. third(a, b) is the bank
  // that is neither a nor b.
  //
  //   event               receive-in                 send-in
  //   ------------------  -------------------------  -------------------------
  //   tick taken in IDLE  process = fill             process = fill
  //                       fill    = third(fill,      fill    = third(fill,
  //                                       process)                   process)
  //   held tick           ready   = fill             ready   = fill
  //                       fill    = third(fill,      fill    = third(fill,
  //                                       process)                   process)
  //   first lost tick     kept    = ready            fill    = ready
  //                       ready   = fill             ready   = fill
  //                       fill    = third(ready,
  //                                       fill)
  //   later lost tick     fill    = ready            fill    = ready
  //                       ready   = fill             ready   = fill
  //                       silent count + 1
  //   pending tick taken  process = ready            process = ready
  //
  // The new receive-in fill bank can still be in use by the running COMMIT
  // (a kept bank before its LOST pass, a process bank before its FRAME
  // pass), so the reception pass is deferred until it is free.
  //
  // A tick that meets an unfinished reception pass (stale) rotates nothing,
  // because the fill bank has not received anything yet. Its period is
  // lost as one silent frame placed before the fill bank. While a tick is
  // pending that silent frame comes after the ready bank, so it is counted
  // apart and joins the silent count when the ready bank moves on. A lost
  // tick keeps the ready bank only when no silent frame precedes it.

  // -------------------------------------------------------------------------
  // Frame timer
  // -------------------------------------------------------------------------
  reg                      running_reg;
  reg                      tick_reg;
  reg [FRAME_CYCLES_W-1:0] count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      tick_reg    <= 1'b0;
      count_reg   <= {FRAME_CYCLES_W{1'b0}};
    end else if (init_busy) begin
      running_reg <= 1'b0;
      tick_reg    <= 1'b0;
      count_reg   <= {FRAME_CYCLES_W{1'b0}};
    end else if (!running_reg || count_reg == {FRAME_CYCLES_W{1'b0}}) begin
      running_reg <= 1'b1;
      tick_reg    <= 1'b1;
      count_reg   <= frame_cycles - 1'b1;
    end else begin
      tick_reg  <= 1'b0;
      count_reg <= count_reg - 1'b1;
    end
  end

  assign frame_tick = tick_reg;
  assign seq_tick   = tick_reg;

  // -------------------------------------------------------------------------
  // State
  // -------------------------------------------------------------------------
  reg [      STATE_W-1:0] state_reg;
  reg [`SLEC_PHASE_W-1:0] phase_reg;
  reg                     pending_reg;

  reg [       BANK_W-1:0] fill_rin_reg;
  reg [       BANK_W-1:0] ready_rin_reg;
  reg [       BANK_W-1:0] process_rin_reg;
  reg                     process_rin_busy_reg;
  reg [       BANK_W-1:0] fill_sin_reg;
  reg [       BANK_W-1:0] ready_sin_reg;
  reg [       BANK_W-1:0] process_sin_reg;
  reg                     process_sin_busy_reg;

  reg                     next_kept_valid_reg;
  reg [       BANK_W-1:0] next_kept_bank_reg;
  reg [     SILENT_W-1:0] next_silent_reg;
  reg [     SILENT_W-1:0] trail_silent_reg;
  reg                     next_lost_reg;
  reg                     commit_kept_valid_reg;
  reg [       BANK_W-1:0] commit_kept_bank_reg;
  reg [     SILENT_W-1:0] commit_silent_reg;

  reg                     rx_req_reg;
  reg                     rx_busy_reg;

  reg                     frame_lost_reg;
  reg [    QUANTUM_W-1:0] quantum_count_reg;
  reg [    QUANTUM_W-1:0] quantum_len_reg;
  reg                     quantum_end_reg;

  reg                     rx_start_reg;
  reg                     apply_start_reg;
  reg [       BANK_W-1:0] apply_bank_reg;
  reg                     hist_start_reg;
  reg [`SLEC_HKIND_W-1:0] hist_kind_reg;
  reg [       BANK_W-1:0] hist_bank_reg;
  reg                     process_start_reg;
  reg                     boundary_start_reg;
  reg                     overrun_reg;
  reg                     lost_reg;

  // -------------------------------------------------------------------------
  // Tick classification
  // -------------------------------------------------------------------------
  function [BANK_W-1:0] third;
    input [BANK_W-1:0] a;
    input [BANK_W-1:0] b;
    begin
      if (a != BANK_0 && b != BANK_0) begin
        third = BANK_0;
      end else if (a != BANK_1 && b != BANK_1) begin
        third = BANK_1;
      end else begin
        third = BANK_2;
      end
    end
  endfunction

  // Silent frames saturate at one full history
  function [SILENT_W-1:0] silent_sum;
    input [SILENT_W-1:0] a;
    input [SILENT_W-1:0] b;
    reg [SILENT_W:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      silent_sum = (sum > {1'b0, SILENT_MAX}) ? SILENT_MAX : sum[SILENT_W-1:0];
    end
  endfunction

  wire rx_complete;
  wire in_idle;
  wire boundary_end;
  wire tick_stale;
  wire tick_fresh;
  wire tick_held;
  wire tick_lost;
  wire take_pending;

  assign rx_complete  = !rx_req_reg && (!rx_busy_reg || rx_done);
  assign in_idle      = (state_reg == STATE_IDLE);
  assign boundary_end = (state_reg == STATE_BOUNDARY_WAIT) && boundary_done;

  assign tick_stale   = tick_reg && !rx_complete;
  assign tick_fresh   = tick_reg && rx_complete && in_idle && !pending_reg;
  assign tick_held    = tick_reg && rx_complete && !in_idle && !pending_reg;
  assign tick_lost    = tick_reg && rx_complete && pending_reg;

  // A tick in the cycle that ends BOUNDARY is held, and the take follows
  // from IDLE one cycle later so that one cycle never rotates twice.
  assign take_pending = pending_reg && !tick_reg && (boundary_end || in_idle);

  // -------------------------------------------------------------------------
  // Pass arbitration
  // -------------------------------------------------------------------------
  // csr runs one pass at a time. A reception pass whose banks are free goes
  // first, an apply pass otherwise.
  wire rin_fill_busy;
  wire sin_fill_busy;
  wire apply_running;
  wire rx_go;
  wire apply_ok;

  assign rin_fill_busy = (process_rin_busy_reg && process_rin_reg == fill_rin_reg) ||
                           (commit_kept_valid_reg && commit_kept_bank_reg == fill_rin_reg);
  assign sin_fill_busy = process_sin_busy_reg && process_sin_reg == fill_sin_reg;
  assign apply_running = (state_reg == STATE_KEPT_APPLY_WAIT) || (state_reg == STATE_FRAME_APPLY_WAIT);
  assign rx_go = rx_req_reg && !rin_fill_busy && !sin_fill_busy && !apply_running;
  assign apply_ok = !rx_busy_reg && !(rx_req_reg && !rin_fill_busy && !sin_fill_busy);

  // -------------------------------------------------------------------------
  // Sequencer
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg             <= STATE_IDLE;
      phase_reg             <= `SLEC_PHASE_IDLE;
      pending_reg           <= 1'b0;
      fill_rin_reg          <= BANK_0;
      ready_rin_reg         <= BANK_2;
      process_rin_reg       <= BANK_1;
      process_rin_busy_reg  <= 1'b0;
      fill_sin_reg          <= BANK_0;
      ready_sin_reg         <= BANK_2;
      process_sin_reg       <= BANK_1;
      process_sin_busy_reg  <= 1'b0;
      next_kept_valid_reg   <= 1'b0;
      next_kept_bank_reg    <= BANK_0;
      next_silent_reg       <= {SILENT_W{1'b0}};
      trail_silent_reg      <= {SILENT_W{1'b0}};
      next_lost_reg         <= 1'b0;
      commit_kept_valid_reg <= 1'b0;
      commit_kept_bank_reg  <= BANK_0;
      commit_silent_reg     <= {SILENT_W{1'b0}};
      rx_req_reg            <= 1'b0;
      rx_busy_reg           <= 1'b0;
      frame_lost_reg        <= 1'b0;
      quantum_count_reg     <= {QUANTUM_W{1'b0}};
      quantum_len_reg       <= {QUANTUM_W{1'b0}};
      quantum_end_reg       <= 1'b0;
      rx_start_reg          <= 1'b0;
      apply_start_reg       <= 1'b0;
      apply_bank_reg        <= BANK_0;
      hist_start_reg        <= 1'b0;
      hist_kind_reg         <= `SLEC_HKIND_FRAME;
      hist_bank_reg         <= BANK_0;
      process_start_reg     <= 1'b0;
      boundary_start_reg    <= 1'b0;
      overrun_reg           <= 1'b0;
      lost_reg              <= 1'b0;
    end else begin
      rx_start_reg       <= 1'b0;
      apply_start_reg    <= 1'b0;
      hist_start_reg     <= 1'b0;
      process_start_reg  <= 1'b0;
      boundary_start_reg <= 1'b0;
      overrun_reg        <= tick_held;
      lost_reg           <= tick_lost || tick_stale;

      // Reception pass
      if (rx_go) begin
        rx_req_reg   <= 1'b0;
        rx_busy_reg  <= 1'b1;
        rx_start_reg <= 1'b1;
      end else if (rx_busy_reg && rx_done) begin
        rx_busy_reg <= 1'b0;
      end

      // Tick handling
      if (tick_stale) begin
        if (pending_reg) begin
          trail_silent_reg <= silent_sum(trail_silent_reg, 8'd1);
        end else begin
          next_lost_reg   <= 1'b1;
          next_silent_reg <= silent_sum(next_silent_reg, 8'd1);
        end
      end

      if (tick_held) begin
        pending_reg   <= 1'b1;
        ready_rin_reg <= fill_rin_reg;
        fill_rin_reg  <= third(fill_rin_reg, process_rin_reg);
        ready_sin_reg <= fill_sin_reg;
        fill_sin_reg  <= third(fill_sin_reg, process_sin_reg);
        rx_req_reg    <= 1'b1;
      end

      if (tick_lost) begin
        next_lost_reg <= 1'b1;
        ready_sin_reg <= fill_sin_reg;
        fill_sin_reg  <= ready_sin_reg;
        ready_rin_reg <= fill_rin_reg;
        if (next_kept_valid_reg || next_silent_reg != {SILENT_W{1'b0}}) begin
          fill_rin_reg <= ready_rin_reg;
          next_silent_reg <= silent_sum(next_silent_reg, trail_silent_reg + 1'b1);
        end else begin
          next_kept_valid_reg <= 1'b1;
          next_kept_bank_reg  <= ready_rin_reg;
          fill_rin_reg        <= third(ready_rin_reg, fill_rin_reg);
          next_silent_reg     <= trail_silent_reg;
        end
        trail_silent_reg <= {SILENT_W{1'b0}};
        rx_req_reg       <= 1'b1;
      end

      // Phase steps
      case (state_reg)
        STATE_IDLE: begin
          if (tick_fresh || take_pending) begin
            state_reg <= STATE_KEPT_APPLY;
            phase_reg <= `SLEC_PHASE_COMMIT;
          end
        end

        STATE_KEPT_APPLY: begin
          if (!commit_kept_valid_reg) begin
            state_reg <= STATE_SILENT;
          end else if (apply_ok) begin
            apply_start_reg <= 1'b1;
            apply_bank_reg  <= commit_kept_bank_reg;
            state_reg       <= STATE_KEPT_APPLY_WAIT;
          end
        end

        STATE_KEPT_APPLY_WAIT: begin
          if (apply_done) begin
            hist_start_reg <= 1'b1;
            hist_kind_reg  <= `SLEC_HKIND_LOST;
            hist_bank_reg  <= commit_kept_bank_reg;
            state_reg      <= STATE_KEPT_HIST_WAIT;
          end
        end

        STATE_KEPT_HIST_WAIT: begin
          if (hist_done) begin
            commit_kept_valid_reg <= 1'b0;
            state_reg             <= STATE_SILENT;
          end
        end

        STATE_SILENT: begin
          if (commit_silent_reg != {SILENT_W{1'b0}}) begin
            hist_start_reg    <= 1'b1;
            hist_kind_reg     <= `SLEC_HKIND_SILENT;
            hist_bank_reg     <= process_rin_reg;
            commit_silent_reg <= commit_silent_reg - 1'b1;
            state_reg         <= STATE_SILENT_WAIT;
          end else begin
            state_reg <= STATE_FRAME_APPLY;
          end
        end

        STATE_SILENT_WAIT: begin
          if (hist_done) begin
            state_reg <= STATE_SILENT;
          end
        end

        STATE_FRAME_APPLY: begin
          if (apply_ok) begin
            apply_start_reg <= 1'b1;
            apply_bank_reg  <= process_rin_reg;
            state_reg       <= STATE_FRAME_APPLY_WAIT;
          end
        end

        STATE_FRAME_APPLY_WAIT: begin
          if (apply_done) begin
            hist_start_reg <= 1'b1;
            hist_kind_reg  <= `SLEC_HKIND_FRAME;
            hist_bank_reg  <= process_rin_reg;
            state_reg      <= STATE_FRAME_HIST_WAIT;
          end
        end

        STATE_FRAME_HIST_WAIT: begin
          if (hist_done) begin
            process_rin_busy_reg <= 1'b0;
            process_start_reg    <= 1'b1;
            state_reg            <= STATE_PROCESS_WAIT;
            phase_reg            <= `SLEC_PHASE_PROCESS;
          end
        end

        STATE_PROCESS_WAIT: begin
          if (process_done) begin
            process_sin_busy_reg <= 1'b0;
            boundary_start_reg   <= 1'b1;
            state_reg            <= STATE_BOUNDARY_WAIT;
            phase_reg            <= `SLEC_PHASE_BOUNDARY;
            if (quantum_count_reg == {QUANTUM_W{1'b0}}) begin
              quantum_len_reg <= quantum_frames;
              quantum_end_reg <= ({1'b0, quantum_count_reg} + 1'b1 >= {1'b0, quantum_frames});
            end else begin
              quantum_end_reg <= ({1'b0, quantum_count_reg} + 1'b1 >= {1'b0, quantum_len_reg});
            end
          end
        end

        STATE_BOUNDARY_WAIT: begin
          if (boundary_done) begin
            frame_lost_reg    <= 1'b0;
            quantum_end_reg   <= 1'b0;
            quantum_count_reg <= quantum_end_reg ? {QUANTUM_W{1'b0}} : quantum_count_reg + 1'b1;
            if (take_pending) begin
              state_reg <= STATE_KEPT_APPLY;
              phase_reg <= `SLEC_PHASE_COMMIT;
            end else begin
              state_reg <= STATE_IDLE;
              phase_reg <= `SLEC_PHASE_IDLE;
            end
          end
        end

        default: begin
          state_reg <= STATE_IDLE;
          phase_reg <= `SLEC_PHASE_IDLE;
        end
      endcase

      // Take a tick: the banks move into COMMIT
      if (tick_fresh || take_pending) begin
        process_rin_busy_reg  <= 1'b1;
        process_sin_busy_reg  <= 1'b1;
        commit_kept_valid_reg <= next_kept_valid_reg;
        commit_kept_bank_reg  <= next_kept_bank_reg;
        commit_silent_reg     <= next_silent_reg;
        frame_lost_reg        <= next_lost_reg;
        next_kept_valid_reg   <= 1'b0;
        next_silent_reg       <= trail_silent_reg;
        next_lost_reg         <= (trail_silent_reg != {SILENT_W{1'b0}});
        trail_silent_reg      <= {SILENT_W{1'b0}};
      end

      if (tick_fresh) begin
        process_rin_reg <= fill_rin_reg;
        fill_rin_reg <= third(fill_rin_reg, process_rin_reg);
        process_sin_reg <= fill_sin_reg;
        fill_sin_reg <= third(fill_sin_reg, process_sin_reg);
        rx_req_reg <= 1'b1;
      end

      if (take_pending) begin
        pending_reg <= 1'b0;
        process_rin_reg <= ready_rin_reg;
        process_sin_reg <= ready_sin_reg;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  assign seq_rx_start         = rx_start_reg;
  assign seq_rx_rin_bank      = fill_rin_reg;
  assign seq_rx_sin_bank      = fill_sin_reg;
  assign seq_apply_start      = apply_start_reg;
  assign seq_apply_rin_bank   = apply_bank_reg;
  assign seq_hist_start       = hist_start_reg;
  assign seq_hist_kind        = hist_kind_reg;
  assign seq_hist_rin_bank    = hist_bank_reg;
  assign seq_process_start    = process_start_reg;
  assign seq_process_sin_bank = process_sin_reg;
  assign seq_boundary_start   = boundary_start_reg;
  assign seq_quantum_end      = quantum_end_reg;
  assign seq_frame_lost       = frame_lost_reg;
  assign seq_phase            = phase_reg;
  assign seq_pending          = pending_reg;
  assign seq_overrun          = overrun_reg;
  assign seq_lost             = lost_reg;

endmodule
