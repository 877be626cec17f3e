// =============================================================================
// slec_xfer_out.v
// Evaluation record queue and output ports
// =============================================================================

`include "slec_defs.vh"

module slec_xfer_out #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS)
) (
    input wire clk,
    input wire rst_n,

    input  wire                    push,
    input  wire [        CH_W-1:0] push_channel,
    input  wire [        SL_W-1:0] push_slot,
    input  wire [`SLEC_TAIL_W-1:0] push_tail,
    input  wire                    push_xfer,
    input  wire                    push_urgent,
    input  wire                    push_active,
    input  wire [            15:0] push_erl,
    input  wire [            15:0] push_erle,
    output wire                    full,
    output wire                    empty,

    output wire                    xfer_req_valid,
    input  wire                    xfer_req_ready,
    output wire [        CH_W-1:0] xfer_req_channel,
    output wire [        SL_W-1:0] xfer_req_slot,
    output wire [`SLEC_TAIL_W-1:0] xfer_req_tail,

    output wire                       cls_valid,
    input  wire                       cls_ready,
    output wire [           CH_W-1:0] cls_channel,
    output wire [`SLEC_CLS_SRC_W-1:0] cls_source,
    output wire                       cls_urgent,
    output wire                       cls_active,

    output wire                       stat_valid,
    input  wire                       stat_ready,
    output wire [           CH_W-1:0] stat_channel,
    output wire [`SLEC_STAT_ID_W-1:0] stat_id,
    output wire [               31:0] stat_value,

    output wire                     ev_valid,
    input  wire                     ev_ready,
    output wire [`SLEC_TUSER_W-1:0] ev_channel,
    output wire                     ev_stream,
    output wire [   `SLEC_EV_W-1:0] ev_code
);

  localparam DEPTH = 4;
  localparam PTR_W = 2;
  localparam COUNT_W = 3;

  // Record fields
  localparam R_ERLE_LSB = 0;
  localparam R_ERL_LSB = 16;
  localparam R_ACTIVE = 32;
  localparam R_URGENT = 33;
  localparam R_XFER = 34;
  localparam R_TAIL_LSB = 35;
  localparam R_SLOT_LSB = R_TAIL_LSB + `SLEC_TAIL_W;
  localparam R_CHANNEL_LSB = R_SLOT_LSB + SL_W;
  localparam RECORD_W = R_CHANNEL_LSB + CH_W;

  // Statistics beats
  localparam [1:0] BEAT_ERL = 2'd0;
  localparam [1:0] BEAT_ERLE = 2'd1;
  localparam [1:0] BEAT_COUNT = 2'd2;
  localparam [1:0] BEAT_NONE = 2'd3;

  // ---------------------------------------------------------------------------
  // Record queue
  // ---------------------------------------------------------------------------
  reg [RECORD_W-1:0] record_reg[0:DEPTH-1];
  reg [PTR_W-1:0] read_ptr_reg;
  reg [PTR_W-1:0] write_ptr_reg;
  reg [COUNT_W-1:0] count_reg;

  wire [RECORD_W-1:0] push_record = {
    push_channel, push_slot, push_tail, push_xfer, push_urgent, push_active, push_erl, push_erle
  };
  wire [RECORD_W-1:0] head = record_reg[read_ptr_reg];
  wire head_valid = (count_reg != {COUNT_W{1'b0}});
  wire head_xfer = head[R_XFER];
  wire pop;

  always @(posedge clk) begin
    if (push) begin
      record_reg[write_ptr_reg] <= push_record;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_ptr_reg  <= {PTR_W{1'b0}};
      write_ptr_reg <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (pop) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  assign full  = (count_reg == DEPTH[COUNT_W-1:0]);
  assign empty = !head_valid;

  // ---------------------------------------------------------------------------
  // Parts of the head record
  // ---------------------------------------------------------------------------
  reg  [1:0] beat_reg;
  reg        cls_sent_reg;
  reg        req_sent_reg;
  reg        ev_sent_reg;

  wire [1:0] beat_last = head_xfer ? BEAT_COUNT : BEAT_ERLE;
  wire       stat_fire = stat_valid && stat_ready;
  wire       cls_fire = cls_valid && cls_ready;
  wire       req_fire = xfer_req_valid && xfer_req_ready;
  wire       ev_fire = ev_valid && ev_ready;

  wire       stat_finished = (beat_reg == BEAT_NONE) || (stat_fire && (beat_reg == beat_last));
  wire       cls_finished = cls_sent_reg || cls_fire;
  wire       req_finished = !head_xfer || req_sent_reg || req_fire;
  wire       ev_finished = !head_xfer || ev_sent_reg || ev_fire;

  assign pop = head_valid && stat_finished && cls_finished && req_finished && ev_finished;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg     <= BEAT_ERL;
      cls_sent_reg <= 1'b0;
      req_sent_reg <= 1'b0;
      ev_sent_reg  <= 1'b0;
    end else if (pop) begin
      beat_reg     <= BEAT_ERL;
      cls_sent_reg <= 1'b0;
      req_sent_reg <= 1'b0;
      ev_sent_reg  <= 1'b0;
    end else begin
      if (stat_fire) begin
        beat_reg <= (beat_reg == beat_last) ? BEAT_NONE : beat_reg + 1'b1;
      end
      if (cls_fire) begin
        cls_sent_reg <= 1'b1;
      end
      if (req_fire) begin
        req_sent_reg <= 1'b1;
      end
      if (ev_fire) begin
        ev_sent_reg <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  wire [              CH_W-1:0] head_channel = head[R_CHANNEL_LSB+:CH_W];
  wire [                  15:0] head_erl = head[R_ERL_LSB+:16];
  wire [                  15:0] head_erle = head[R_ERLE_LSB+:16];

  // verilator lint_off UNUSEDSIGNAL
  // Zero-extended channel, legal also when CH_W equals the TUSER width
  wire [CH_W+`SLEC_TUSER_W-1:0] channel_wide = {{`SLEC_TUSER_W{1'b0}}, head_channel};
  // verilator lint_on UNUSEDSIGNAL

  assign xfer_req_valid = head_valid && head_xfer && !req_sent_reg;
  assign xfer_req_channel = head_channel;
  assign xfer_req_slot = head[R_SLOT_LSB+:SL_W];
  assign xfer_req_tail = head[R_TAIL_LSB+:`SLEC_TAIL_W];

  assign cls_valid = head_valid && !cls_sent_reg;
  assign cls_channel = head_channel;
  assign cls_source = `SLEC_CLS_XFER;
  assign cls_urgent = head[R_URGENT];
  assign cls_active = head[R_ACTIVE];

  assign stat_valid = head_valid && (beat_reg != BEAT_NONE);
  assign stat_channel = head_channel;
  assign stat_id          = (beat_reg == BEAT_ERL) ? `SLEC_STAT_ERL :
                            (beat_reg == BEAT_ERLE) ? `SLEC_STAT_ERLE : `SLEC_STAT_XFER_COUNT;
  assign stat_value       = (beat_reg == BEAT_ERL) ? {{16{head_erl[15]}}, head_erl} :
                            (beat_reg == BEAT_ERLE) ? {{16{head_erle[15]}}, head_erle} : 32'd1;

  assign ev_valid = head_valid && head_xfer && !ev_sent_reg;
  assign ev_channel = channel_wide[`SLEC_TUSER_W-1:0];
  assign ev_stream = `SLEC_STREAM_RIN;
  assign ev_code = `SLEC_EV_TRANSFER;

endmodule
