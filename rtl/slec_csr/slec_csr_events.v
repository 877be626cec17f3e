// =============================================================================
// slec_csr_events.v
// Interrupt status, event FIFO and global counters
// =============================================================================

`include "slec_defs.vh"

module slec_csr_events (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     ev_take,
    input  wire [`SLEC_TUSER_W-1:0] ev_channel,
    input  wire                     ev_stream,
    input  wire [   `SLEC_EV_W-1:0] ev_code,
    input  wire                     update_valid,
    input  wire [`SLEC_TUSER_W-1:0] update_channel,
    input  wire [              3:0] update_mask,
    output wire                     update_room,
    input  wire                     seq_overrun,
    input  wire                     seq_lost,
    input  wire                     ecc_corrected,
    input  wire                     ecc_uncorrectable,
    input  wire                     irq_clear,
    input  wire                     irq_enable_write,
    input  wire [  `SLEC_IRQ_W-1:0] irq_wdata,
    input  wire                     event_pop,
    input  wire                     event_status_read,
    output wire [  `SLEC_IRQ_W-1:0] irq_status,
    output wire [  `SLEC_IRQ_W-1:0] irq_enable,
    output wire [             31:0] event_head,
    output wire [             31:0] event_status,
    output wire [             31:0] overrun_count,
    output wire [             31:0] lost_count,
    output wire [             31:0] range_count,
    output wire                     irq
);

  // -------------------------------------------------------------------------
  // Constants
  // -------------------------------------------------------------------------
  localparam DEPTH = 32;
  localparam PTR_W = 5;
  localparam LEVEL_W = PTR_W + 1;
  localparam ENTRY_W = 1 + `SLEC_EV_W + `SLEC_TUSER_W;
  localparam UPDATE_DEPTH = 4;
  localparam UPDATE_PTR_W = 2;
  localparam UPDATE_LEVEL_W = UPDATE_PTR_W + 1;
  localparam UPDATE_ENTRY_W = 4 + `SLEC_TUSER_W;
  localparam [UPDATE_LEVEL_W-1:0] UPDATE_ROOM_LEVEL = UPDATE_DEPTH - 2;

  // -------------------------------------------------------------------------
  // Update event queue
  // -------------------------------------------------------------------------
  // An entry holds one update's channel and its event bits (TRANSFER,
  // PATH_CHANGE, TONE, NEAR_END). Its events go to the FIFO in code order, one
  // in each cycle in which the ingress stream does not push. The statistics
  // ports take an update only while two entries are free, one for the update
  // already in the pipeline and one for the new one.
  reg [UPDATE_ENTRY_W-1:0] update_entry_reg[0:UPDATE_DEPTH-1];
  reg [UPDATE_PTR_W-1:0] update_write_ptr_reg;
  reg [UPDATE_PTR_W-1:0] update_read_ptr_reg;
  reg [UPDATE_LEVEL_W-1:0] update_level_reg;
  reg [3:0] update_sent_reg;

  wire ev_pushes = ev_take && (ev_code != `SLEC_EV_RANGE) && (ev_code >= `SLEC_EV_LATE) &&
        (ev_code <= `SLEC_EV_NEAR_END);
  wire update_enqueue = update_valid && (update_mask != 4'd0);
  wire [UPDATE_ENTRY_W-1:0] update_head = update_entry_reg[update_read_ptr_reg];
  wire [3:0] update_remaining = update_head[`SLEC_TUSER_W+:4] & ~update_sent_reg;
  wire [3:0] update_first = update_remaining & (~update_remaining + 1'b1);
  wire update_last = ((update_remaining & ~update_first) == 4'd0);
  wire update_push = (update_level_reg != 0) && !ev_pushes;
  wire update_pop = update_push && update_last;

  reg [`SLEC_EV_W-1:0] update_code;

  always @(*) begin
    case (update_first)
      4'b0010: update_code = `SLEC_EV_PATH_CHANGE;
      4'b0100: update_code = `SLEC_EV_TONE;
      4'b1000: update_code = `SLEC_EV_NEAR_END;
      default: update_code = `SLEC_EV_TRANSFER;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      update_write_ptr_reg <= {UPDATE_PTR_W{1'b0}};
      update_read_ptr_reg  <= {UPDATE_PTR_W{1'b0}};
      update_level_reg     <= {UPDATE_LEVEL_W{1'b0}};
      update_sent_reg      <= 4'd0;
    end else begin
      if (update_enqueue) begin
        update_write_ptr_reg <= update_write_ptr_reg + 1'b1;
      end
      if (update_pop) begin
        update_read_ptr_reg <= update_read_ptr_reg + 1'b1;
      end
      if (update_enqueue && !update_pop) begin
        update_level_reg <= update_level_reg + 1'b1;
      end else if (update_pop && !update_enqueue) begin
        update_level_reg <= update_level_reg - 1'b1;
      end
      if (update_pop) begin
        update_sent_reg <= 4'd0;
      end else if (update_push) begin
        update_sent_reg <= update_sent_reg | update_first;
      end
    end
  end

  always @(posedge clk) begin
    if (update_enqueue) begin
      update_entry_reg[update_write_ptr_reg] <= {update_mask, update_channel};
    end
  end

  assign update_room = (update_level_reg <= UPDATE_ROOM_LEVEL);

  // -------------------------------------------------------------------------
  // Event FIFO
  // -------------------------------------------------------------------------
  reg [ENTRY_W-1:0] entry_reg[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [LEVEL_W-1:0] level_reg;
  reg overflow_reg;

  wire push = ev_pushes || update_push;
  wire [ENTRY_W-1:0] push_entry = ev_pushes ? {ev_stream, ev_code, ev_channel} :
        {`SLEC_STREAM_RIN, update_code, update_head[`SLEC_TUSER_W-1:0]};
  wire fifo_empty = (level_reg == 0);
  wire pop = event_pop && !fifo_empty;
  wire fifo_full = (level_reg == DEPTH) && !pop;
  wire push_ok = push && !fifo_full;
  wire push_drop = push && fifo_full;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      level_reg     <= {LEVEL_W{1'b0}};
      overflow_reg  <= 1'b0;
    end else begin
      if (push_ok) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (pop) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      if (push_ok && !pop) begin
        level_reg <= level_reg + 1'b1;
      end else if (pop && !push_ok) begin
        level_reg <= level_reg - 1'b1;
      end

      // A drop in the cycle of the clearing read stays visible
      if (push_drop) begin
        overflow_reg <= 1'b1;
      end else if (event_status_read) begin
        overflow_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (push_ok) begin
      entry_reg[write_ptr_reg] <= push_entry;
    end
  end

  wire [ENTRY_W-1:0] head = entry_reg[read_ptr_reg];

  assign event_head = fifo_empty ? 32'd0 :
        {1'b1, 2'd0, head[ENTRY_W-1], head[`SLEC_TUSER_W+:`SLEC_EV_W], 15'd0,
         head[`SLEC_TUSER_W-1:0]};
  assign event_status = {15'd0, overflow_reg, 10'd0, level_reg};

  // -------------------------------------------------------------------------
  // Interrupt status
  // -------------------------------------------------------------------------
  reg [`SLEC_IRQ_W-1:0] status_reg;
  reg [`SLEC_IRQ_W-1:0] enable_reg;
  reg [`SLEC_IRQ_W-1:0] status_set;
  reg                   irq_reg;

  always @(*) begin
    status_set = {`SLEC_IRQ_W{1'b0}};
    status_set[`SLEC_IRQ_OVERRUN] = seq_overrun;
    status_set[`SLEC_IRQ_FRAME_LOST] = seq_lost;
    status_set[`SLEC_IRQ_EVENT_OVERFLOW] = push_drop;
    status_set[`SLEC_IRQ_ECC_CORRECTED] = ecc_corrected;
    status_set[`SLEC_IRQ_ECC_UNCORRECT] = ecc_uncorrectable;
    if (update_valid) begin
      status_set[`SLEC_IRQ_TRANSFER+:4] = update_mask;
    end
    if (ev_take) begin
      case (ev_code)
        `SLEC_EV_LATE:        status_set[`SLEC_IRQ_LATE] = 1'b1;
        `SLEC_EV_MISSING:     status_set[`SLEC_IRQ_MISSING] = 1'b1;
        `SLEC_EV_MALFORMED:   status_set[`SLEC_IRQ_MALFORMED] = 1'b1;
        `SLEC_EV_OVERFLOW:    status_set[`SLEC_IRQ_OVERFLOW] = 1'b1;
        `SLEC_EV_RANGE:       status_set[`SLEC_IRQ_RANGE] = 1'b1;
        `SLEC_EV_TRANSFER:    status_set[`SLEC_IRQ_TRANSFER] = 1'b1;
        `SLEC_EV_PATH_CHANGE: status_set[`SLEC_IRQ_PATH_CHANGE] = 1'b1;
        `SLEC_EV_TONE:        status_set[`SLEC_IRQ_TONE] = 1'b1;
        `SLEC_EV_NEAR_END:    status_set[`SLEC_IRQ_NEAR_END] = 1'b1;
        default:              ;
      endcase
    end
  end

  wire [`SLEC_IRQ_W-1:0] clear_mask = irq_clear ? irq_wdata : {`SLEC_IRQ_W{1'b0}};
  wire [`SLEC_IRQ_W-1:0] status_next = (status_reg & ~clear_mask) | status_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg <= {`SLEC_IRQ_W{1'b0}};
      enable_reg <= {`SLEC_IRQ_W{1'b0}};
      irq_reg    <= 1'b0;
    end else begin
      status_reg <= status_next;
      if (irq_enable_write) begin
        enable_reg <= irq_wdata;
      end
      irq_reg <= |(status_reg & enable_reg);
    end
  end

  assign irq_status = status_reg;
  assign irq_enable = enable_reg;
  assign irq        = irq_reg;

  // -------------------------------------------------------------------------
  // Global counters
  // -------------------------------------------------------------------------
  reg [31:0] overrun_count_reg;
  reg [31:0] lost_count_reg;
  reg [31:0] range_count_reg;

  wire ev_range = ev_take && (ev_code == `SLEC_EV_RANGE);

  always @(posedge clk) begin
    if (!rst_n) begin
      overrun_count_reg <= 32'd0;
      lost_count_reg    <= 32'd0;
      range_count_reg   <= 32'd0;
    end else begin
      if (seq_overrun && (overrun_count_reg != 32'hFFFF_FFFF)) begin
        overrun_count_reg <= overrun_count_reg + 1'b1;
      end
      if (seq_lost && (lost_count_reg != 32'hFFFF_FFFF)) begin
        lost_count_reg <= lost_count_reg + 1'b1;
      end
      if (ev_range && (range_count_reg != 32'hFFFF_FFFF)) begin
        range_count_reg <= range_count_reg + 1'b1;
      end
    end
  end

  assign overrun_count = overrun_count_reg;
  assign lost_count    = lost_count_reg;
  assign range_count   = range_count_reg;

endmodule
