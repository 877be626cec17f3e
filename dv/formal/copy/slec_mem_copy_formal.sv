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
    input wire [      NUM_SLOTS-1:0] any_bgv_set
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
      assume (cmd_kind == `SLEC_COPY_TRANSFER || cmd_kind == `SLEC_COPY_CLEAR);
    end
  end

  // BG-valid is set freely outside BOUNDARY, as slec_bg does in PROCESS, and
  // cleared only by the engine.
  wire                 bgv_clr_valid;
  wire [     SL_W-1:0] bgv_clr_slot;
  reg  [NUM_SLOTS-1:0] bgv_reg = {NUM_SLOTS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      bgv_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      if (!in_boundary) begin
        bgv_reg <= bgv_reg | any_bgv_set;
      end
      if (bgv_clr_valid) begin
        bgv_reg[bgv_clr_slot] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  // Only lane 0 of a background word is non-zero, and it rounds to 1, so a
  // written foreground word is non-zero exactly when it was read from the
  // background.
  localparam [`SLEC_BG_WORD_W-1:0] BG_PATTERN = {{(`SLEC_BG_WORD_W - 24) {1'b0}}, 24'h000100};

  wire                        fgv_set_valid;
  wire [            CH_W-1:0] fgv_set_channel;
  wire                        fg_ce;
  wire                        fg_we;
  wire [     CH_W+WORD_W-1:0] fg_addr;
  wire [ `SLEC_FG_WORD_W-1:0] fg_wdata;
  wire [                 1:0] bg_ce;
  wire [     SL_W+WORD_W-2:0] bg_addr;

  slec_mem_copy #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS    (NUM_TAPS),
      .NUM_SLOTS   (NUM_SLOTS),
      .CH_W        (CH_W),
      .SL_W        (SL_W),
      .WORD_W      (WORD_W)
  ) u_copy (
      .clk             (clk),
      .rst_n           (rst_n),
      .accept_enable   (rst_n),
      .seq_phase       (phase_reg),
      .copy_cmd_valid  (cmd_valid),
      .copy_cmd_ready  (copy_cmd_ready),
      .copy_cmd_kind   (cmd_kind),
      .copy_cmd_channel(cmd_channel),
      .copy_cmd_slot   (cmd_slot),
      .copy_cmd_tail   (cmd_tail),
      .copy_done       (copy_done),
      .copy_idle       (copy_idle),
      .bgv_bits        (bgv_reg),
      .fgv_set_valid   (fgv_set_valid),
      .fgv_set_channel (fgv_set_channel),
      .bgv_clr_valid   (bgv_clr_valid),
      .bgv_clr_slot    (bgv_clr_slot),
      .fg_ce           (fg_ce),
      .fg_we           (fg_we),
      .fg_addr         (fg_addr),
      .fg_wdata        (fg_wdata),
      .bg_ce           (bg_ce),
      .bg_addr         (bg_addr),
      .bg0_rdata       (BG_PATTERN),
      .bg1_rdata       (BG_PATTERN)
  );

  // ---------------------------------------------------------------------------
  // Command record
  // ---------------------------------------------------------------------------
  // Every command gets a sequence number. TRANSFERs and CLEARs are also kept
  // in queues of their own, so that writes and clears each belong to the
  // oldest command of their kind. A TRANSFER must read the background
  // exactly when BG-valid of its slot is set after every command ahead of
  // it, so its expected source is taken at acceptance from the flag and the
  // CLEARs of that slot still owed.
  reg  [             3:0] q_head = 4'd0;
  reg  [             3:0] q_tail = 4'd0;
  reg                     q_made           [0:QUEUE-1];
  reg  [        CH_W-1:0] t_channel        [0:QUEUE-1];
  reg  [             6:0] t_words          [0:QUEUE-1];
  reg                     t_source         [0:QUEUE-1];
  reg  [             2:0] t_number         [0:QUEUE-1];
  reg  [             3:0] t_head = 4'd0;
  reg  [             3:0] t_tail = 4'd0;
  reg  [        SL_W-1:0] c_slot           [0:QUEUE-1];
  reg  [             2:0] c_number         [0:QUEUE-1];
  reg  [             3:0] c_head = 4'd0;
  reg  [             3:0] c_tail = 4'd0;
  reg  [             3:0] clears_owed      [0:NUM_SLOTS-1];
  reg  [             6:0] written = 7'd0;
  reg  [             5:0] stall = 6'd0;

  wire                    fire = cmd_valid && copy_cmd_ready;
  wire                    fire_clear = fire && (cmd_kind == `SLEC_COPY_CLEAR);
  wire                    fg_write = fg_ce && fg_we;
  wire                    queued = (q_head != q_tail);
  wire                    w_owed = (t_head != t_tail);
  wire                    c_owed = (c_head != c_tail);
  wire [        CH_W-1:0] w_channel = t_channel[t_head[2:0]];
  wire [             6:0] w_words = t_words[t_head[2:0]];
  wire                    w_source = t_source[t_head[2:0]];
  wire                    w_last = (written + 7'd1 == w_words);

  integer s;

  always @(posedge clk) begin
    if (!rst_n) begin
      q_head  <= 4'd0;
      q_tail  <= 4'd0;
      t_head  <= 4'd0;
      t_tail  <= 4'd0;
      c_head  <= 4'd0;
      c_tail  <= 4'd0;
      written <= 7'd0;
      stall   <= 6'd0;
      for (s = 0; s < NUM_SLOTS; s = s + 1) begin
        clears_owed[s] <= 4'd0;
      end
    end else begin
      if (fire) begin
        q_made[q_tail[2:0]] <= 1'b0;
        q_tail              <= q_tail + 4'd1;
      end
      if (fire && !fire_clear) begin
        t_channel[t_tail[2:0]] <= cmd_channel;
        t_words[t_tail[2:0]]   <= {cmd_tail, 2'b00};
        t_source[t_tail[2:0]]  <= bgv_reg[cmd_slot] && clears_owed[cmd_slot] == 4'd0;
        t_number[t_tail[2:0]]  <= q_tail[2:0];
        t_tail                 <= t_tail + 4'd1;
      end
      if (fire_clear) begin
        c_slot[c_tail[2:0]]   <= cmd_slot;
        c_number[c_tail[2:0]] <= q_tail[2:0];
        c_tail                <= c_tail + 4'd1;
      end
      for (s = 0; s < NUM_SLOTS; s = s + 1) begin
        clears_owed[s] <= clears_owed[s] + {3'd0, fire_clear && cmd_slot == s}
                        - {3'd0, bgv_clr_valid && bgv_clr_slot == s};
      end
      if (fg_write) begin
        written <= w_last ? 7'd0 : written + 7'd1;
        if (w_last) begin
          q_made[t_number[t_head[2:0]]] <= 1'b1;
          t_head <= t_head + 4'd1;
        end
      end
      if (bgv_clr_valid) begin
        q_made[c_number[c_head[2:0]]] <= 1'b1;
        c_head <= c_head + 4'd1;
      end
      if (copy_done) begin
        q_head <= q_head + 4'd1;
      end
      stall <= (fg_write || bgv_clr_valid || copy_done || !queued) ? 6'd0 : stall + 6'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (rst_n) begin
      // The engine writes only the foreground, only in BOUNDARY and never
      // without a TRANSFER
      assert (!fg_ce || fg_we);
      assert (!fg_write || (in_boundary && w_owed));
      assert (!(bg_ce[0] && bg_ce[1]));

      // Writes go in order to the region of the oldest TRANSFER, from the
      // source that its place in the command order gives
      assert (!fg_write || fg_addr == {w_channel, written[WORD_W-1:0]});
      assert (!fg_write || ((fg_wdata != {`SLEC_FG_WORD_W{1'b0}}) == w_source));

      // FG-valid only with the last write of a whole tail
      assert (!fgv_set_valid || (fg_write && w_last && fgv_set_channel == w_channel));

      // A CLEAR makes no access of its own and clears only its own slot
      assert (!bgv_clr_valid || (in_boundary && c_owed && bgv_clr_slot == c_slot[c_head[2:0]]));

      // One done per command, in order, idle only when nothing is owed
      assert (!copy_done || (queued && q_made[q_head[2:0]]));
      assert (!copy_idle || !queued);
      assert (q_tail - q_head <= 4'd8);

      // Progress within a bound while commands wait in BOUNDARY
      assert (stall < STALL_BOUND);
    end
  end

endmodule
