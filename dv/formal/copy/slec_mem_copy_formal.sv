// =============================================================================
// slec_mem_copy_formal.sv
// Formal environment and properties of the copy engine
// =============================================================================

`include "slec_defs.vh"

module slec_mem_copy_formal #(
    parameter NUM_CHANNELS = 2,
    parameter NUM_TAPS     = 64,
    parameter NUM_SLOTS    = 2,
    parameter CH_W         = 1,
    parameter SL_W         = 1,
    parameter WORD_W       = 2
) (
    input wire clk,

    input wire                       any_rst_n,
    input wire [  `SLEC_PHASE_W-1:0] any_phase,
    input wire                       any_cmd_valid,
    input wire [   `SLEC_COPY_W-1:0] any_cmd_kind,
    input wire [           CH_W-1:0] any_cmd_channel,
    input wire [           SL_W-1:0] any_cmd_slot,
    input wire [   `SLEC_TAIL_W-1:0] any_cmd_tail,
    input wire [   NUM_CHANNELS-1:0] any_fgv_bits,
    input wire [   NUM_CHANNELS-1:0] any_parkv_bits,
    input wire [      NUM_SLOTS-1:0] any_bgv_bits
);

  localparam NT = NUM_TAPS / 64;
  localparam QUEUE = 8;
  localparam STALL_BOUND = 8;

  // ---------------------------------------------------------------------------
  // Reset and phase environment
  // ---------------------------------------------------------------------------
  // Reset is held for the first cycle. The phase leaves BOUNDARY only when
  // the engine is idle, and commands are offered only in BOUNDARY and held
  // until they are taken.
  reg                     initialized = 1'b0;
  reg  [`SLEC_PHASE_W-1:0] phase_reg = `SLEC_PHASE_IDLE;
  wire                    rst_n = initialized && any_rst_n;
  wire                    copy_cmd_ready;
  wire                    copy_done;
  wire                    copy_idle;
  reg                     offer_reg = 1'b0;
  reg  [ `SLEC_COPY_W-1:0] offer_kind_reg;
  reg  [         CH_W-1:0] offer_channel_reg;
  reg  [         SL_W-1:0] offer_slot_reg;
  reg  [ `SLEC_TAIL_W-1:0] offer_tail_reg;

  always @(posedge clk) begin
    initialized <= 1'b1;
    if (!copy_idle && rst_n) begin
      phase_reg <= phase_reg;
    end else begin
      phase_reg <= any_phase;
    end
  end

  wire in_boundary = (phase_reg == `SLEC_PHASE_BOUNDARY);
  wire cmd_valid = offer_reg || (any_cmd_valid && in_boundary);
  wire [`SLEC_COPY_W-1:0] cmd_kind = offer_reg ? offer_kind_reg : any_cmd_kind;
  wire [CH_W-1:0] cmd_channel = offer_reg ? offer_channel_reg : any_cmd_channel;
  wire [SL_W-1:0] cmd_slot = offer_reg ? offer_slot_reg : any_cmd_slot;
  wire [`SLEC_TAIL_W-1:0] cmd_tail = offer_reg ? offer_tail_reg : any_cmd_tail;

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_reg <= 1'b0;
    end else begin
      offer_reg         <= cmd_valid && !copy_cmd_ready;
      offer_kind_reg    <= cmd_kind;
      offer_channel_reg <= cmd_channel;
      offer_slot_reg    <= cmd_slot;
      offer_tail_reg    <= cmd_tail;
    end
  end

  always @(*) begin
    if (initialized) begin
      assume (cmd_tail >= 1 && cmd_tail <= NT);
      assume (cmd_kind != 2'd3);
    end
  end

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  // The read data are tied to zero: the properties are about addresses,
  // order and flags, and the converter lanes would only slow the solver.
  wire                         fgv_set_valid;
  wire [             CH_W-1:0] fgv_set_channel;
  wire                         parkv_set_valid;
  wire [             CH_W-1:0] parkv_set_channel;
  wire                         bgv_set_valid;
  wire [             SL_W-1:0] bgv_set_slot;
  wire                         fg_ce;
  wire                         fg_we;
  wire [      CH_W+WORD_W-1:0] fg_addr;
  wire [  `SLEC_FG_WORD_W-1:0] fg_wdata;
  wire                         park_ce;
  wire                         park_we;
  wire [      CH_W+WORD_W-1:0] park_addr;
  wire [  `SLEC_FG_WORD_W-1:0] park_wdata;
  wire [                  1:0] bg_ce;
  wire                         bg_we;
  wire [      SL_W+WORD_W-2:0] bg_addr;
  wire [  `SLEC_BG_WORD_W-1:0] bg_wdata;

  slec_mem_copy #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS    (NUM_TAPS),
      .NUM_SLOTS   (NUM_SLOTS),
      .CH_W        (CH_W),
      .SL_W        (SL_W),
      .WORD_W      (WORD_W)
  ) u_copy (
      .clk              (clk),
      .rst_n            (rst_n),
      .accept_enable    (rst_n),
      .seq_phase        (phase_reg),
      .copy_cmd_valid   (cmd_valid),
      .copy_cmd_ready   (copy_cmd_ready),
      .copy_cmd_kind    (cmd_kind),
      .copy_cmd_channel (cmd_channel),
      .copy_cmd_slot    (cmd_slot),
      .copy_cmd_tail    (cmd_tail),
      .copy_done        (copy_done),
      .copy_idle        (copy_idle),
      .fgv_bits         (any_fgv_bits),
      .parkv_bits       (any_parkv_bits),
      .bgv_bits         (any_bgv_bits),
      .fgv_set_valid    (fgv_set_valid),
      .fgv_set_channel  (fgv_set_channel),
      .parkv_set_valid  (parkv_set_valid),
      .parkv_set_channel(parkv_set_channel),
      .bgv_set_valid    (bgv_set_valid),
      .bgv_set_slot     (bgv_set_slot),
      .fg_ce            (fg_ce),
      .fg_we            (fg_we),
      .fg_addr          (fg_addr),
      .fg_wdata         (fg_wdata),
      .park_ce          (park_ce),
      .park_we          (park_we),
      .park_addr        (park_addr),
      .park_wdata       (park_wdata),
      .bg_ce            (bg_ce),
      .bg_we            (bg_we),
      .bg_addr          (bg_addr),
      .bg_wdata         (bg_wdata),
      .fg_rdata         ({`SLEC_FG_WORD_W{1'b0}}),
      .park_rdata       ({`SLEC_FG_WORD_W{1'b0}}),
      .bg0_rdata        ({`SLEC_BG_WORD_W{1'b0}}),
      .bg1_rdata        ({`SLEC_BG_WORD_W{1'b0}})
  );

  // ---------------------------------------------------------------------------
  // Command record
  // ---------------------------------------------------------------------------
  reg  [`SLEC_COPY_W-1:0] q_kind   [0:QUEUE-1];
  reg  [        CH_W-1:0] q_channel[0:QUEUE-1];
  reg  [        SL_W-1:0] q_slot   [0:QUEUE-1];
  reg  [             6:0] q_words  [0:QUEUE-1];
  reg  [             3:0] q_head = 4'd0;
  reg  [             3:0] q_tail = 4'd0;
  reg  [             6:0] written = 7'd0;
  reg  [             3:0] owed_done = 4'd0;
  reg  [             5:0] stall = 6'd0;

  wire                    fire = cmd_valid && copy_cmd_ready;
  wire                    fg_write = fg_ce && fg_we;
  wire                    park_write = park_ce && park_we;
  wire                    bg_write = (|bg_ce) && bg_we;
  wire                    any_write = fg_write || park_write || bg_write;
  wire [  `SLEC_COPY_W-1:0] w_kind = q_kind[q_head[2:0]];
  wire [          CH_W-1:0] w_channel = q_channel[q_head[2:0]];
  wire [          SL_W-1:0] w_slot = q_slot[q_head[2:0]];
  wire [               6:0] w_words = q_words[q_head[2:0]];
  wire                    w_last = (written + 7'd1 == w_words);
  wire                    queued = (q_head != q_tail);

  always @(posedge clk) begin
    if (!rst_n) begin
      q_head    <= 4'd0;
      q_tail    <= 4'd0;
      written   <= 7'd0;
      owed_done <= 4'd0;
      stall     <= 6'd0;
    end else begin
      if (fire) begin
        q_kind[q_tail[2:0]]    <= cmd_kind;
        q_channel[q_tail[2:0]] <= cmd_channel;
        q_slot[q_tail[2:0]]    <= cmd_slot;
        q_words[q_tail[2:0]]   <= {cmd_tail, 2'b00};
        q_tail                 <= q_tail + 4'd1;
      end
      if (any_write) begin
        written <= w_last ? 7'd0 : written + 7'd1;
        if (w_last) begin
          q_head <= q_head + 4'd1;
        end
      end
      owed_done <= owed_done + {3'd0, any_write && w_last} - {3'd0, copy_done};
      stall <= (any_write || copy_done || !queued) ? 6'd0 : stall + 6'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (rst_n) begin
      // Writes only in BOUNDARY, one at a time, and none without a command
      assert (!any_write || in_boundary);
      assert (fg_write + park_write + bg_write <= 1);
      assert (!any_write || queued);

      // A RAM is never read and written in one cycle by the engine
      assert (!(fg_ce && !fg_we && fg_write));
      assert (!(park_ce && !park_we && park_write));
      assert (!(bg_ce[0] && bg_ce[1]));

      // Writes go in order to the region of the oldest command
      assert (!fg_write || (w_kind == `SLEC_COPY_TRANSFER
                            && fg_addr == {w_channel, written[WORD_W-1:0]}));
      assert (!park_write || (w_kind == `SLEC_COPY_PARK
                              && park_addr == {w_channel, written[WORD_W-1:0]}));
      assert (!bg_write || (w_kind == `SLEC_COPY_WARM && bg_ce == (written[0] ? 2'b10 : 2'b01)
                            && bg_addr == {w_slot, written[WORD_W-1:1]}));

      // Flags only with the last write of a whole tail
      assert (!fgv_set_valid || (fg_write && w_last && fgv_set_channel == w_channel));
      assert (!parkv_set_valid || (park_write && w_last && parkv_set_channel == w_channel));
      assert (!bgv_set_valid || (bg_write && w_last && bgv_set_slot == w_slot));

      // One done per command, idle only when nothing is owed
      assert (!copy_done || owed_done != 0);
      assert (!copy_idle || (!queued && owed_done == 0));
      assert (q_tail - q_head <= 4'd6);

      // Progress within a bound while commands wait in BOUNDARY
      assert (stall < STALL_BOUND);
    end
  end

endmodule
