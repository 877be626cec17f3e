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
    input  wire                    push_interval,
    input  wire                    push_hang_change,
    input  wire                    push_hang,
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

    output wire            cls_valid,
    input  wire            cls_ready,
    output wire [CH_W-1:0] cls_channel,
    output wire            cls_urgent,
    output wire            cls_active,

    output wire                       stat_valid,
    input  wire                       stat_ready,
    output wire [           CH_W-1:0] stat_channel,
    output wire [`SLEC_STAT_ID_W-1:0] stat_id,
    output wire [               31:0] stat_value
);

  localparam DEPTH = 4;
  localparam PTR_W = 2;
  localparam COUNT_W = 3;

  // Record fields
  localparam RECORD_ERLE_LSB = 0;
  localparam RECORD_ERL_LSB = 16;
  localparam RECORD_ACTIVE = 32;
  localparam RECORD_URGENT = 33;
  localparam RECORD_XFER = 34;
  localparam RECORD_HANG = 35;
  localparam RECORD_HANG_CHANGE = 36;
  localparam RECORD_INTERVAL = 37;
  localparam RECORD_TAIL_LSB = 38;
  localparam RECORD_SLOT_LSB = RECORD_TAIL_LSB + `SLEC_TAIL_W;
  localparam RECORD_CHANNEL_LSB = RECORD_SLOT_LSB + SL_W;
  localparam RECORD_W = RECORD_CHANNEL_LSB + CH_W;

  // Statistics beats
  localparam BEAT_W = 3;
  localparam [BEAT_W-1:0] BEAT_ERL = 3'd0;
  localparam [BEAT_W-1:0] BEAT_ERLE = 3'd1;
  localparam [BEAT_W-1:0] BEAT_COUNT = 3'd2;
  localparam [BEAT_W-1:0] BEAT_STATE = 3'd3;
  localparam [BEAT_W-1:0] BEAT_NONE = 3'd4;

  // ---------------------------------------------------------------------------
  // Record queue
  // ---------------------------------------------------------------------------
  reg [RECORD_W-1:0] record_reg[0:DEPTH-1];
  reg [PTR_W-1:0] read_ptr_reg;
  reg [PTR_W-1:0] write_ptr_reg;
  reg [COUNT_W-1:0] count_reg;

  wire [RECORD_W-1:0] push_record = {
    push_channel,
    push_slot,
    push_tail,
    push_interval,
    push_hang_change,
    push_hang,
    push_xfer,
    push_urgent,
    push_active,
    push_erl,
    push_erle
  };
  wire [RECORD_W-1:0] head = record_reg[read_ptr_reg];
  wire [RECORD_W-1:0] after_head = record_reg[read_ptr_reg+1'b1];
  wire head_valid = (count_reg != {COUNT_W{1'b0}});
  wire head_xfer = head[RECORD_XFER];
  wire head_interval = head[RECORD_INTERVAL];
  wire head_hang_change = head[RECORD_HANG_CHANGE];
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
  reg  [BEAT_W-1:0] beat_reg;
  reg  [BEAT_W-1:0] beat_next;
  reg               class_sent_reg;
  reg               request_sent_reg;

  wire              stat_fire = stat_valid && stat_ready;
  wire              class_fire = cls_valid && cls_ready;
  wire              request_fire = xfer_req_valid && xfer_req_ready;

  // Beat order: ERL, ERLE, XFER_COUNT, then STATE
  always @(*) begin
    case (beat_reg)
      BEAT_ERL:   beat_next = BEAT_ERLE;
      BEAT_ERLE:  beat_next = head_xfer ? BEAT_COUNT : head_hang_change ? BEAT_STATE : BEAT_NONE;
      BEAT_COUNT: beat_next = head_hang_change ? BEAT_STATE : BEAT_NONE;
      default:    beat_next = BEAT_NONE;
    endcase
  end

  // The first beat is loaded with the record that becomes the head
  wire [BEAT_W-1:0] push_first = push_interval ? BEAT_ERL : BEAT_STATE;
  wire [BEAT_W-1:0] after_first = after_head[RECORD_INTERVAL] ? BEAT_ERL : BEAT_STATE;
  wire more_queued = (count_reg > {{(COUNT_W - 1) {1'b0}}, 1'b1});

  wire stat_finished = (beat_reg == BEAT_NONE) || (stat_fire && (beat_next == BEAT_NONE));
  wire class_finished = !head_interval || class_sent_reg || class_fire;
  wire request_finished = !head_xfer || request_sent_reg || request_fire;

  assign pop = head_valid && stat_finished && class_finished && request_finished;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg         <= BEAT_ERL;
      class_sent_reg   <= 1'b0;
      request_sent_reg <= 1'b0;
    end else if (pop) begin
      beat_reg         <= more_queued ? after_first : push_first;
      class_sent_reg   <= 1'b0;
      request_sent_reg <= 1'b0;
    end else begin
      if (push && !head_valid) begin
        beat_reg <= push_first;
      end else if (stat_fire) begin
        beat_reg <= beat_next;
      end
      if (class_fire) begin
        class_sent_reg <= 1'b1;
      end
      if (request_fire) begin
        request_sent_reg <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  wire [CH_W-1:0] head_channel = head[RECORD_CHANNEL_LSB+:CH_W];
  wire [    15:0] head_erl = head[RECORD_ERL_LSB+:16];
  wire [    15:0] head_erle = head[RECORD_ERLE_LSB+:16];
  wire [    31:0] head_state = {31'd0, head[RECORD_HANG]} << `SLEC_STATE_HANGOVER;

  assign xfer_req_valid = head_valid && head_xfer && !request_sent_reg;
  assign xfer_req_channel = head_channel;
  assign xfer_req_slot = head[RECORD_SLOT_LSB+:SL_W];
  assign xfer_req_tail = head[RECORD_TAIL_LSB+:`SLEC_TAIL_W];

  assign cls_valid = head_valid && head_interval && !class_sent_reg;
  assign cls_channel = head_channel;
  assign cls_urgent = head[RECORD_URGENT];
  assign cls_active = head[RECORD_ACTIVE];

  assign stat_valid = head_valid && (beat_reg != BEAT_NONE);
  assign stat_channel = head_channel;
  assign stat_id          = (beat_reg == BEAT_STATE) ? `SLEC_STAT_STATE :
                            (beat_reg == BEAT_ERL) ? `SLEC_STAT_ERL :
                            (beat_reg == BEAT_ERLE) ? `SLEC_STAT_ERLE : `SLEC_STAT_XFER_COUNT;
  assign stat_value       = (beat_reg == BEAT_STATE) ? head_state :
                            (beat_reg == BEAT_ERL) ? {{16{head_erl[15]}}, head_erl} :
                            (beat_reg == BEAT_ERLE) ? {{16{head_erle[15]}}, head_erle} : 32'd1;

endmodule
