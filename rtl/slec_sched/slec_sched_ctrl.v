// =============================================================================
// slec_sched_ctrl.v
// Boundary sequence of the slot allocation
// =============================================================================

module slec_sched_ctrl #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_GROUPS   = 8,
    parameter CH_W         = $clog2(NUM_CHANNELS)
) (
    input wire clk,
    input wire rst_n,

    input wire seq_process_start,
    input wire seq_boundary_start,
    input wire seq_quantum_end,

    input  wire [NUM_GROUPS*9-1:0] group_reserve,
    output wire [NUM_GROUPS*9-1:0] reserve,

    input  wire xfer_req_valid,
    output wire xfer_req_ready,
    input  wire xfer_done_in,
    output wire xfer_push,
    input  wire copy_full,
    input  wire queues_empty,
    input  wire copy_accept,
    input  wire copy_done,

    output wire cls_open,
    input  wire cls_pending,
    input  wire pipe_busy,

    output wire       pass_start,
    output wire [2:0] pass_kind,
    output wire       pass_quantum,
    input  wire       pass_done,

    output wire thresh_start,
    output wire thresh_mode,
    input  wire thresh_done,

    input  wire            cut_last_valid,
    input  wire [CH_W-1:0] cut_last_channel,
    output wire [CH_W-1:0] pointer,
    output wire [    15:0] frame_now,

    output wire alloc_done
);

  localparam [2:0] PASS_HIST = 3'd0;
  localparam [2:0] PASS_RELEASE = 3'd1;
  localparam [2:0] PASS_GRANT_Q = 3'd2;
  localparam [2:0] PASS_SCAN = 3'd3;
  localparam [2:0] PASS_GRANT_F = 3'd4;

  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_XFER = 4'd1;
  localparam [3:0] STATE_HIST = 4'd2;
  localparam [3:0] STATE_THRESH_Q = 4'd3;
  localparam [3:0] STATE_RELEASE = 4'd4;
  localparam [3:0] STATE_GRANT_Q = 4'd5;
  localparam [3:0] STATE_SCAN = 4'd6;
  localparam [3:0] STATE_THRESH_F = 4'd7;
  localparam [3:0] STATE_GRANT_F = 4'd8;
  localparam [3:0] STATE_DRAIN = 4'd9;

  localparam OUTSTANDING_W = CH_W + 2;

  reg [3:0] state_reg;
  reg quantum_reg;
  reg xfer_seen_reg;
  reg cls_open_reg;
  reg pass_start_reg;
  reg [2:0] pass_kind_reg;
  reg thresh_start_reg;
  reg thresh_mode_reg;
  reg done_reg;
  reg [CH_W-1:0] pointer_reg;
  reg [15:0] frame_reg;
  reg [NUM_GROUPS*9-1:0] reserve_reg;
  reg [OUTSTANDING_W-1:0] outstanding_reg;

  wire xfer_done_now = xfer_done_in && ((state_reg != STATE_IDLE) || seq_boundary_start);
  wire xfer_seen = xfer_seen_reg || xfer_done_now;

  // ---------------------------------------------------------------------------
  // Boundary sequence
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= STATE_IDLE;
      quantum_reg      <= 1'b0;
      xfer_seen_reg    <= 1'b0;
      cls_open_reg     <= 1'b0;
      pass_start_reg   <= 1'b0;
      pass_kind_reg    <= PASS_HIST;
      thresh_start_reg <= 1'b0;
      thresh_mode_reg  <= 1'b0;
      done_reg         <= 1'b0;
      pointer_reg      <= {CH_W{1'b0}};
      frame_reg        <= 16'd0;
      reserve_reg      <= {(NUM_GROUPS * 9) {1'b0}};
    end else begin
      pass_start_reg   <= 1'b0;
      thresh_start_reg <= 1'b0;
      done_reg         <= 1'b0;
      xfer_seen_reg    <= xfer_seen;

      if (seq_process_start) begin
        cls_open_reg <= 1'b1;
      end

      case (state_reg)
        STATE_IDLE: begin
          if (seq_boundary_start) begin
            quantum_reg <= seq_quantum_end;
            reserve_reg <= group_reserve;
            frame_reg   <= frame_reg + 1'b1;
            state_reg   <= STATE_XFER;
          end
        end

        // Transfers first, then every class input drains
        STATE_XFER: begin
          if (xfer_seen && !cls_pending) begin
            cls_open_reg <= 1'b0;
          end
          if (xfer_seen_reg && !cls_open_reg && !pipe_busy) begin
            pass_start_reg <= 1'b1;
            if (quantum_reg) begin
              pass_kind_reg <= PASS_HIST;
              state_reg     <= STATE_HIST;
            end else begin
              pass_kind_reg <= PASS_SCAN;
              state_reg     <= STATE_SCAN;
            end
          end
        end

        STATE_HIST: begin
          if (pass_done) begin
            thresh_start_reg <= 1'b1;
            thresh_mode_reg  <= 1'b1;
            state_reg        <= STATE_THRESH_Q;
          end
        end

        STATE_THRESH_Q: begin
          if (thresh_done) begin
            pass_start_reg <= 1'b1;
            pass_kind_reg  <= PASS_RELEASE;
            state_reg      <= STATE_RELEASE;
          end
        end

        STATE_RELEASE: begin
          if (pass_done) begin
            pass_start_reg <= 1'b1;
            pass_kind_reg  <= PASS_GRANT_Q;
            state_reg      <= STATE_GRANT_Q;
          end
        end

        STATE_GRANT_Q: begin
          if (pass_done) begin
            pass_start_reg <= 1'b1;
            pass_kind_reg  <= PASS_SCAN;
            state_reg      <= STATE_SCAN;
          end
        end

        STATE_SCAN: begin
          if (pass_done) begin
            thresh_start_reg <= 1'b1;
            thresh_mode_reg  <= 1'b0;
            state_reg        <= STATE_THRESH_F;
          end
        end

        STATE_THRESH_F: begin
          if (thresh_done) begin
            pass_start_reg <= 1'b1;
            pass_kind_reg  <= PASS_GRANT_F;
            state_reg      <= STATE_GRANT_F;
          end
        end

        STATE_GRANT_F: begin
          if (pass_done) begin
            state_reg <= STATE_DRAIN;
          end
        end

        STATE_DRAIN: begin
          if (queues_empty && (outstanding_reg == {OUTSTANDING_W{1'b0}})) begin
            done_reg      <= 1'b1;
            xfer_seen_reg <= 1'b0;
            state_reg     <= STATE_IDLE;
          end
        end

        default: state_reg <= STATE_IDLE;
      endcase

      // The last pick of the release pass lands with its pass_done, so the
      // tie pointer moves one cycle later, before the grant pass reads it.
      if (state_reg == STATE_GRANT_Q && pass_start_reg) begin
        pointer_reg <= cut_last_valid ? cut_last_channel + 1'b1 : pointer_reg + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Copy commands in flight
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {OUTSTANDING_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_reg + {{(OUTSTANDING_W - 1) {1'b0}}, copy_accept} -
          {{(OUTSTANDING_W - 1) {1'b0}}, copy_done};
    end
  end

  assign reserve        = reserve_reg;
  assign xfer_req_ready = (state_reg == STATE_XFER) && !copy_full;
  assign xfer_push      = xfer_req_valid && xfer_req_ready;
  assign cls_open       = cls_open_reg;
  assign pass_start     = pass_start_reg;
  assign pass_kind      = pass_kind_reg;
  assign pass_quantum   = quantum_reg;
  assign thresh_start   = thresh_start_reg;
  assign thresh_mode    = thresh_mode_reg;
  assign pointer        = pointer_reg;
  assign frame_now      = frame_reg;
  assign alloc_done     = done_reg;

endmodule
