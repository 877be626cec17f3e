// =============================================================================
// slec_sched_stream.v
// Slot table, pending slot resets and the slot stream
// =============================================================================

module slec_sched_stream #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS)
) (
    input wire clk,
    input wire rst_n,

    input wire            table_wr_valid,
    input wire [SL_W-1:0] table_wr_slot,
    input wire            table_wr_occupied,
    input wire [CH_W-1:0] table_wr_channel,

    input wire            reset_set_valid,
    input wire [SL_W-1:0] reset_set_slot,
    input wire            warm_set_valid,
    input wire [SL_W-1:0] warm_set_slot,
    input wire            warm_clr_valid,
    input wire [SL_W-1:0] warm_clr_slot,

    input wire seq_process_start,
    input wire seq_frame_lost,

    output wire            slot_valid,
    input  wire            slot_ready,
    output wire [SL_W-1:0] slot_index,
    output wire [CH_W-1:0] slot_channel,
    output wire            slot_occupied,
    output wire            slot_reset,
    output wire            slot_warm,
    output wire            slot_last
);

  localparam ENTRY_W = CH_W + 1;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_PTR_W = 2;
  localparam QUEUE_COUNT_W = 3;
  localparam [SL_W-1:0] LAST_SLOT = NUM_SLOTS[SL_W-1:0] - 1'b1;

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  reg active_reg;
  reg issuing_reg;
  reg [SL_W-1:0] rd_slot_reg;
  reg rd_pending_reg;
  reg [SL_W-1:0] rd_pending_slot_reg;
  reg frame_lost_reg;
  reg [QUEUE_COUNT_W-1:0] queue_count_reg;
  wire [ENTRY_W-1:0] ram_rdata;

  wire queue_room = (queue_count_reg + {{(QUEUE_COUNT_W - 1) {1'b0}}, rd_pending_reg}) <
                    QUEUE_DEPTH[QUEUE_COUNT_W-1:0];
  wire fetch = issuing_reg && !table_wr_valid && queue_room;
  wire handshake = slot_valid && slot_ready;

  slec_ram_sp #(
      .WIDTH(ENTRY_W),
      .DEPTH(NUM_SLOTS)
  ) u_ram (
      .clk  (clk),
      .ce   (table_wr_valid || fetch),
      .we   (table_wr_valid),
      .addr (table_wr_valid ? table_wr_slot : rd_slot_reg),
      .wdata({table_wr_occupied, table_wr_channel}),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      issuing_reg    <= 1'b0;
      rd_slot_reg    <= {SL_W{1'b0}};
      rd_pending_reg <= 1'b0;
      frame_lost_reg <= 1'b0;
    end else begin
      if (seq_process_start) begin
        active_reg     <= 1'b1;
        issuing_reg    <= 1'b1;
        rd_slot_reg    <= {SL_W{1'b0}};
        frame_lost_reg <= seq_frame_lost;
      end else begin
        if (fetch) begin
          rd_slot_reg <= rd_slot_reg + 1'b1;
          if (rd_slot_reg == LAST_SLOT) begin
            issuing_reg <= 1'b0;
          end
        end
        if (handshake && slot_last) begin
          active_reg <= 1'b0;
        end
      end
      rd_pending_reg <= fetch;
    end
  end

  always @(posedge clk) begin
    rd_pending_slot_reg <= rd_slot_reg;
  end

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  reg [       SL_W-1:0] queue_slot_reg [0:QUEUE_DEPTH-1];
  reg [    ENTRY_W-1:0] queue_entry_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_PTR_W-1:0] queue_wr_reg;
  reg [QUEUE_PTR_W-1:0] queue_rd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_reg    <= {QUEUE_PTR_W{1'b0}};
      queue_rd_reg    <= {QUEUE_PTR_W{1'b0}};
      queue_count_reg <= {QUEUE_COUNT_W{1'b0}};
    end else begin
      if (rd_pending_reg) begin
        queue_wr_reg <= queue_wr_reg + 1'b1;
      end
      if (handshake) begin
        queue_rd_reg <= queue_rd_reg + 1'b1;
      end
      queue_count_reg <= queue_count_reg + {{(QUEUE_COUNT_W - 1) {1'b0}}, rd_pending_reg} -
          {{(QUEUE_COUNT_W - 1) {1'b0}}, handshake};
    end
  end

  always @(posedge clk) begin
    if (rd_pending_reg) begin
      queue_slot_reg[queue_wr_reg]  <= rd_pending_slot_reg;
      queue_entry_reg[queue_wr_reg] <= ram_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Pending slot resets
  // ---------------------------------------------------------------------------
  reg [NUM_SLOTS-1:0] reset_pending_reg;
  reg [NUM_SLOTS-1:0] warm_pending_reg;

  wire [SL_W-1:0] head_slot = queue_slot_reg[queue_rd_reg];
  wire [ENTRY_W-1:0] head_entry = queue_entry_reg[queue_rd_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_pending_reg <= {NUM_SLOTS{1'b0}};
      warm_pending_reg  <= {NUM_SLOTS{1'b0}};
    end else begin
      if (handshake) begin
        reset_pending_reg[head_slot] <= 1'b0;
        warm_pending_reg[head_slot]  <= 1'b0;
      end
      if (reset_set_valid) begin
        reset_pending_reg[reset_set_slot] <= 1'b1;
      end

      // A path-change reset of a new slot must start from zero, not from park
      if (warm_set_valid) begin
        warm_pending_reg[warm_set_slot] <= 1'b1;
      end else if (warm_clr_valid) begin
        warm_pending_reg[warm_clr_slot] <= 1'b0;
      end
    end
  end

  assign slot_valid    = active_reg && (queue_count_reg != {QUEUE_COUNT_W{1'b0}});
  assign slot_index    = head_slot;
  assign slot_channel  = head_entry[CH_W-1:0];
  assign slot_occupied = head_entry[CH_W];
  assign slot_reset    = reset_pending_reg[head_slot] || frame_lost_reg;
  assign slot_warm     = warm_pending_reg[head_slot];
  assign slot_last     = (head_slot == LAST_SLOT);

endmodule
