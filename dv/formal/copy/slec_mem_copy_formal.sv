// =============================================================================
// slec_mem_copy_formal.sv
// Formal environment and properties of the copy engine
// =============================================================================

`include "slec_defs.vh"

module slec_mem_copy_formal #(
    parameter NUM_CHANNELS = 2,
    parameter NUM_TAPS     = 128,
    parameter NUM_SLOTS    = 2,
    parameter CH_W         = 1,
    parameter SL_W         = 1,
    parameter WORD_W       = 3
) (
    input wire clk,

    input wire                       any_rst_n,
    input wire [  `SLEC_PHASE_W-1:0] any_phase,
    input wire                       any_cmd_valid,
    input wire [   `SLEC_COPY_W-1:0] any_cmd_kind,
    input wire [           CH_W-1:0] any_cmd_channel,
    input wire [           SL_W-1:0] any_cmd_slot,
    input wire [   `SLEC_TAIL_W-1:0] any_cmd_tail,
    input wire [      NUM_SLOTS-1:0] any_bgv_set,
    input wire [   `SLEC_TAIL_W-1:0] any_bgv_tail,
    input wire                       any_bg_good,
    input wire                       any_apply_valid,
    input wire [           CH_W-1:0] any_apply_channel,
    input wire                       any_apply_reset,
    input wire                       any_parkv_set_valid,
    input wire [           CH_W-1:0] any_parkv_set_channel,
    input wire                       any_parkv_clr_valid,
    input wire [           CH_W-1:0] any_parkv_clr_channel,
    input wire                       any_report_ready
);

  localparam NT = NUM_TAPS / 64;
  localparam QUEUE = 16;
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

  // BG-valid is set freely outside BOUNDARY, as slec_bg does in PROCESS,
  // with any legal tail, and cleared only by the engine.
  wire                              bgv_clr_valid;
  wire [                  SL_W-1:0] bgv_clr_slot;
  reg  [             NUM_SLOTS-1:0] bgv_reg = {NUM_SLOTS{1'b0}};
  reg  [          `SLEC_TAIL_W-1:0] bg_tail_reg  [0:NUM_SLOTS-1];
  wire [NUM_SLOTS*`SLEC_TAIL_W-1:0] bg_tail_bits;
  integer t;

  always @(*) begin
    if (initialized) assume (any_bgv_tail >= 1 && any_bgv_tail <= NT);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bgv_reg <= {NUM_SLOTS{1'b0}};
      for (t = 0; t < NUM_SLOTS; t = t + 1) bg_tail_reg[t] <= {`SLEC_TAIL_W{1'b0}};
    end else begin
      if (!in_boundary) begin
        bgv_reg <= bgv_reg | any_bgv_set;
        for (t = 0; t < NUM_SLOTS; t = t + 1) begin
          if (any_bgv_set[t]) bg_tail_reg[t] <= any_bgv_tail;
        end
      end
      if (bgv_clr_valid) begin
        bgv_reg[bgv_clr_slot]     <= 1'b0;
        bg_tail_reg[bgv_clr_slot] <= {`SLEC_TAIL_W{1'b0}};
      end
    end
  end

  genvar v;
  generate
    for (v = 0; v < NUM_SLOTS; v = v + 1) begin : g_tail
      assign bg_tail_bits[v*`SLEC_TAIL_W+:`SLEC_TAIL_W] = bg_tail_reg[v];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  // Only lane 0 of a background word is non-zero, and it rounds to 1, so a
  // written foreground word is non-zero exactly when it was read from the
  // background and decoded without an uncorrectable error. The decoders'
  // verdict is a free input of the cycle before the write.
  reg good_past_reg = 1'b0;

  always @(posedge clk) begin
    good_past_reg <= any_bg_good;
  end

  localparam [`SLEC_BG_WORD_W-1:0] BG_PATTERN = {{(`SLEC_BG_WORD_W - 24) {1'b0}}, 24'h000100};

  wire                        fgv_set_valid;
  wire [            CH_W-1:0] fgv_set_channel;
  wire                        fg_ce;
  wire                        fg_we;
  wire [     CH_W+WORD_W-1:0] fg_addr;
  wire [`SLEC_FG_STORED_W-1:0] fg_wdata;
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
      .bg_tail_bits    (bg_tail_bits),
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
      .bg_slot         (),
      .bg_word         (),
      .bg0_data        (BG_PATTERN),
      .bg0_good        (any_bg_good),
      .bg1_data        (BG_PATTERN),
      .bg1_good        (any_bg_good)
  );

  // ---------------------------------------------------------------------------
  // Channel flags
  // ---------------------------------------------------------------------------
  // Apply resets and park clears come only in COMMIT and park-valid sets at
  // any time. A new TRANSFER is offered only for a channel with park-valid
  // set, because slec_bg parks every slot in the PROCESS before its transfer.
  wire                    in_commit = (phase_reg == `SLEC_PHASE_COMMIT);
  wire                    apply_valid = in_commit && any_apply_valid;
  wire                    parkv_clr_valid = in_commit && any_parkv_clr_valid;
  wire [NUM_CHANNELS-1:0] fgv_bits;
  wire [NUM_CHANNELS-1:0] parkv_bits;

  always @(*) begin
    if (initialized && any_cmd_valid && in_boundary && !offer_reg &&
        any_cmd_kind == `SLEC_COPY_TRANSFER)
      assume (parkv_bits[any_cmd_channel]);
  end

  slec_mem_flags #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_SLOTS   (NUM_SLOTS),
      .HIST_WORDS  (NUM_TAPS / `SLEC_FRAME_SAMPLES + 1),
      .CH_W        (CH_W),
      .SL_W        (SL_W)
  ) u_flags (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_valid        (1'b0),
      .init_index        ({CH_W{1'b0}}),
      .apply_valid       (apply_valid),
      .apply_channel     (any_apply_channel),
      .apply_enable      (1'b1),
      .apply_tail        (`SLEC_TAIL_W'(NT)),
      .apply_reset       (any_apply_reset),
      .hist_write_valid  (1'b0),
      .hist_write_channel({CH_W{1'b0}}),
      .hist_advance      (1'b0),
      .fgv_set_valid     (fgv_set_valid),
      .fgv_set_channel   (fgv_set_channel),
      .parkv_set_valid   (any_parkv_set_valid),
      .parkv_set_channel (any_parkv_set_channel),
      .parkv_clr_valid   (parkv_clr_valid),
      .parkv_clr_channel (any_parkv_clr_channel),
      .bgv_set_valid     (1'b0),
      .bgv_set_slot      ({SL_W{1'b0}}),
      .bgv_clr_valid     (1'b0),
      .bgv_clr_slot      ({SL_W{1'b0}}),
      .copy_bgv_clr_valid(bgv_clr_valid),
      .copy_bgv_clr_slot (bgv_clr_slot),
      .fgv_bits          (fgv_bits),
      .parkv_bits        (parkv_bits),
      .fill_bits         (),
      .tail_bits         (),
      .bgv_bits          (),
      .head_reg          (),
      .head_next_reg     (),
      .report_valid      (),
      .report_ready      (any_report_ready),
      .report_channel    (),
      .report_fgv        (),
      .report_parkv      ()
  );

  // Channels whose park-valid was last cleared by a park clear while
  // FG-valid stayed set
  reg                    park_clear_seen_reg = 1'b0;
  reg [        CH_W-1:0] park_clear_channel_reg;
  reg [NUM_CHANNELS-1:0] park_cleared_reg = {NUM_CHANNELS{1'b0}};

  always @(posedge clk) begin
    park_clear_seen_reg    <= rst_n && parkv_clr_valid;
    park_clear_channel_reg <= any_parkv_clr_channel;
    if (!rst_n) begin
      park_cleared_reg <= {NUM_CHANNELS{1'b0}};
    end else begin
      park_cleared_reg <= park_cleared_reg & fgv_bits & ~parkv_bits;
      if (parkv_clr_valid) park_cleared_reg[any_parkv_clr_channel] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Command record
  // ---------------------------------------------------------------------------
  // Every command gets a sequence number. TRANSFERs and CLEARs are also kept
  // in queues of their own, so that writes and clears each belong to the
  // oldest command of their kind. A TRANSFER must read the background
  // exactly when BG-valid of its slot is set after every command ahead of
  // it, so its expected source is taken at acceptance from the flag and the
  // CLEARs of that slot still owed.
  reg  [             4:0] q_head = 5'd0;
  reg  [             4:0] q_tail = 5'd0;
  reg                     q_made           [0:QUEUE-1];
  reg  [        CH_W-1:0] t_channel        [0:QUEUE-1];
  reg  [             6:0] t_words          [0:QUEUE-1];
  reg                     t_source         [0:QUEUE-1];
  reg  [`SLEC_TAIL_W-1:0] t_source_tail    [0:QUEUE-1];
  reg  [             3:0] t_number         [0:QUEUE-1];
  reg  [             4:0] t_head = 5'd0;
  reg  [             4:0] t_tail = 5'd0;
  reg  [        SL_W-1:0] c_slot           [0:QUEUE-1];
  reg  [             3:0] c_number         [0:QUEUE-1];
  reg  [             4:0] c_head = 5'd0;
  reg  [             4:0] c_tail = 5'd0;
  reg  [             4:0] clears_owed      [0:NUM_SLOTS-1];
  reg  [             6:0] written = 7'd0;
  reg  [             5:0] stall = 6'd0;

  wire                    fire = cmd_valid && copy_cmd_ready;
  wire                    fire_clear = fire && (cmd_kind == `SLEC_COPY_CLEAR);
  wire                    fg_write = fg_ce && fg_we;
  wire                    queued = (q_head != q_tail);
  wire                    w_owed = (t_head != t_tail);
  wire                    c_owed = (c_head != c_tail);
  wire [        CH_W-1:0] w_channel = t_channel[t_head[3:0]];
  wire [             6:0] w_words = t_words[t_head[3:0]];
  wire                    w_source = t_source[t_head[3:0]];
  wire [`SLEC_TAIL_W-1:0] w_source_tail = t_source_tail[t_head[3:0]];
  wire                    w_read = w_source && (written < {w_source_tail, 2'b00});
  wire                    w_last = (written + 7'd1 == w_words);

  integer s;

  always @(posedge clk) begin
    if (!rst_n) begin
      q_head  <= 5'd0;
      q_tail  <= 5'd0;
      t_head  <= 5'd0;
      t_tail  <= 5'd0;
      c_head  <= 5'd0;
      c_tail  <= 5'd0;
      written <= 7'd0;
      stall   <= 6'd0;
      for (s = 0; s < NUM_SLOTS; s = s + 1) begin
        clears_owed[s] <= 5'd0;
      end
    end else begin
      if (fire) begin
        q_made[q_tail[3:0]] <= 1'b0;
        q_tail              <= q_tail + 5'd1;
      end
      if (fire && !fire_clear) begin
        t_channel[t_tail[3:0]] <= cmd_channel;
        t_words[t_tail[3:0]]   <= {cmd_tail, 2'b00};
        t_source[t_tail[3:0]]  <= bgv_reg[cmd_slot] && clears_owed[cmd_slot] == 5'd0;
        t_source_tail[t_tail[3:0]] <= bg_tail_reg[cmd_slot];
        t_number[t_tail[3:0]]  <= q_tail[3:0];
        t_tail                 <= t_tail + 5'd1;
      end
      if (fire_clear) begin
        c_slot[c_tail[3:0]]   <= cmd_slot;
        c_number[c_tail[3:0]] <= q_tail[3:0];
        c_tail                <= c_tail + 5'd1;
      end
      for (s = 0; s < NUM_SLOTS; s = s + 1) begin
        clears_owed[s] <= clears_owed[s] + {4'd0, fire_clear && cmd_slot == s}
                        - {4'd0, bgv_clr_valid && bgv_clr_slot == s};
      end
      if (fg_write) begin
        written <= w_last ? 7'd0 : written + 7'd1;
        if (w_last) begin
          q_made[t_number[t_head[3:0]]] <= 1'b1;
          t_head <= t_head + 5'd1;
        end
      end
      if (bgv_clr_valid) begin
        q_made[c_number[c_head[3:0]]] <= 1'b1;
        c_head <= c_head + 5'd1;
      end
      if (copy_done) begin
        q_head <= q_head + 5'd1;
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
      assert (!fg_write || ((fg_wdata != {`SLEC_FG_STORED_W{1'b0}}) == (w_read && good_past_reg)));

      // FG-valid only with the last write of a whole tail
      assert (!fgv_set_valid || (fg_write && w_last && fgv_set_channel == w_channel));

      // A transfer sets FG-valid only for a parked channel, a park clear
      // takes effect at once, and FG-valid outlives park-valid only after
      // a park clear
      assert (!fgv_set_valid || parkv_bits[fgv_set_channel]);
      assert (!park_clear_seen_reg || !parkv_bits[park_clear_channel_reg]);
      assert ((fgv_bits & ~parkv_bits & ~park_cleared_reg) == {NUM_CHANNELS{1'b0}});

      // A CLEAR makes no access of its own and clears only its own slot
      assert (!bgv_clr_valid || (in_boundary && c_owed && bgv_clr_slot == c_slot[c_head[3:0]]));

      // One done per command, in order, idle only when nothing is owed
      assert (!copy_done || (queued && q_made[q_head[3:0]]));
      assert (!copy_idle || !queued);
      assert (q_tail - q_head <= 5'd10);

      // Progress within a bound while commands wait in BOUNDARY
      assert (stall < STALL_BOUND);
    end
  end

  // Witness of nine commands owed at once, the most that the invariants
  // allow. The task that runs it is expected to fail.
`ifdef WITNESS
  always @(*) begin
    if (rst_n) assert (q_tail - q_head < 5'd9);
  end
`endif

`ifdef INVARIANTS
  // ---------------------------------------------------------------------------
  // Strengthening invariants for the induction
  // ---------------------------------------------------------------------------
  // Every accepted command is also kept by its sequence number, and each
  // invariant places it in the queue, at the start of the engine, in one
  // pipeline stage or in the done register.
  localparam COMMAND_W = `SLEC_COPY_W + CH_W + SL_W + `SLEC_TAIL_W;

  reg                     record_clear     [0:QUEUE-1];
  reg  [        CH_W-1:0] record_channel   [0:QUEUE-1];
  reg  [        SL_W-1:0] record_slot      [0:QUEUE-1];
  reg  [`SLEC_TAIL_W-1:0] record_tail      [0:QUEUE-1];
  reg                     record_source    [0:QUEUE-1];
  reg  [`SLEC_TAIL_W-1:0] record_source_tail[0:QUEUE-1];

  always @(posedge clk) begin
    if (fire) begin
      record_clear[q_tail[3:0]]   <= fire_clear;
      record_channel[q_tail[3:0]] <= cmd_channel;
      record_slot[q_tail[3:0]]    <= cmd_slot;
      record_tail[q_tail[3:0]]    <= cmd_tail;
      record_source[q_tail[3:0]]  <= bgv_reg[cmd_slot] && clears_owed[cmd_slot] == 5'd0;
      record_source_tail[q_tail[3:0]] <= bg_tail_reg[cmd_slot];
    end
  end

  // Engine state
  wire [             2:0] fifo_count = u_copy.fifo_count_reg;
  wire [             1:0] fifo_read = u_copy.fifo_read_reg;
  wire [             1:0] fifo_write = u_copy.fifo_write_reg;
  wire                    busy = u_copy.busy_reg;
  wire [             6:0] word = u_copy.word_reg;
  wire [             6:0] words = u_copy.words_reg;
  wire                    done = u_copy.done_reg;
  wire [             5:0] stage_valid = {u_copy.valid5_reg, u_copy.valid4_reg, u_copy.valid3_reg,
                                         u_copy.valid2_reg, u_copy.valid1_reg, busy};
  wire [             5:0] stage_write = {u_copy.write5_reg, u_copy.write4_reg, u_copy.write3_reg,
                                         u_copy.write2_reg, u_copy.write1_reg, 1'b1};
  wire [             5:0] stage_last = {u_copy.last5_reg, u_copy.last4_reg, u_copy.last3_reg,
                                        u_copy.last2_reg, u_copy.last1_reg, 1'b0};
  wire                    stage_read   [1:4];
  wire [        CH_W-1:0] stage_channel[0:5];
  wire [             6:0] stage_word   [0:5];

  assign stage_read[1]    = u_copy.read1_reg;
  assign stage_read[2]    = u_copy.read2_reg;
  assign stage_read[3]    = u_copy.read3_reg;
  assign stage_read[4]    = u_copy.read4_reg;
  assign stage_channel[0] = u_copy.channel_reg;
  assign stage_channel[1] = u_copy.channel1_reg;
  assign stage_channel[2] = u_copy.channel2_reg;
  assign stage_channel[3] = u_copy.channel3_reg;
  assign stage_channel[4] = u_copy.channel4_reg;
  assign stage_channel[5] = u_copy.channel5_reg;
  assign stage_word[0]    = word;
  assign stage_word[1]    = {{(7 - WORD_W) {1'b0}}, u_copy.word1_reg};
  assign stage_word[2]    = {{(7 - WORD_W) {1'b0}}, u_copy.word2_reg};
  assign stage_word[3]    = {{(7 - WORD_W) {1'b0}}, u_copy.word3_reg};
  assign stage_word[4]    = {{(7 - WORD_W) {1'b0}}, u_copy.word4_reg};
  assign stage_word[5]    = {{(7 - WORD_W) {1'b0}}, u_copy.word5_reg};

  // Sequence number of the command in each stage, oldest first. Stage 0 is
  // the issuing TRANSFER, whose word is the next to be read.
  reg  [             4:0] stage_command[0:5];
  reg  [             4:0] fifo_first;
  reg  [             4:0] unmade_transfers;
  reg  [             4:0] unmade_clears;
  reg  [             4:0] owed_of_slot [0:NUM_SLOTS-1];
  reg  [             4:0] position;
  reg  [             4:0] number;
  reg  [             4:0] other;
  reg  [   COMMAND_W-1:0] fifo_entry;
  reg                     cleared_ahead;
  reg  [             2:0] progress_due;
  integer k;
  integer i;
  integer j;

  always @(*) begin
    stage_command[5] = q_head + {4'd0, done};
    for (k = 5; k > 0; k = k - 1) begin
      stage_command[k-1] = stage_command[k] + {4'd0, stage_valid[k] && stage_last[k]};
    end
    fifo_first = q_tail - {2'b0, fifo_count};

    // Cycles until the next write, clear or done
    progress_due = 3'd7;
    if (fifo_count != 3'd0 && !busy) progress_due = 3'd6;
    if (busy) progress_due = 3'd5;
    if (stage_valid[1]) progress_due = stage_write[1] ? 3'd4 : 3'd5;
    if (stage_valid[2]) progress_due = stage_write[2] ? 3'd3 : 3'd4;
    if (stage_valid[3]) progress_due = stage_write[3] ? 3'd2 : 3'd3;
    if (stage_valid[4]) progress_due = stage_write[4] ? 3'd1 : 3'd2;
    if (stage_valid[5]) progress_due = stage_write[5] ? 3'd0 : 3'd1;
    if (done || (fifo_count != 3'd0 && !busy && u_copy.head_clear)) progress_due = 3'd0;

    // Commands not yet made, by kind and by cleared slot
    unmade_transfers = 5'd0;
    unmade_clears = 5'd0;
    for (i = 0; i < QUEUE; i = i + 1) begin
      position = q_head + i[4:0];
      if (i[4:0] < q_tail - q_head && !q_made[position[3:0]]) begin
        if (record_clear[position[3:0]]) unmade_clears = unmade_clears + 5'd1;
        else unmade_transfers = unmade_transfers + 5'd1;
      end
    end
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin
      owed_of_slot[s] = 5'd0;
      for (i = 0; i < QUEUE; i = i + 1) begin
        position = q_head + i[4:0];
        if (i[4:0] < q_tail - q_head && !q_made[position[3:0]] && record_clear[position[3:0]] &&
            record_slot[position[3:0]] == s)
          owed_of_slot[s] = owed_of_slot[s] + 5'd1;
      end
    end
  end

  always @(*) begin
    number = 5'd0;
    other = 5'd0;
    fifo_entry = {COMMAND_W{1'b0}};
    cleared_ahead = 1'b0;
    if (initialized) begin
      // Work only in BOUNDARY
      if (offer_reg || fifo_count != 3'd0 ||stage_valid != 6'd0 || done) assert (in_boundary);

      // Progress
      if (!queued) assert (stall == 6'd0);
      if (queued) assert (stall + {3'd0, progress_due} <= 6'd6);

      // Queue pointers and counts
      assert (fifo_count <= 3'd4);
      assert (q_tail - q_head <= 5'd9);
      assert (fifo_write == fifo_read + fifo_count[1:0]);
      assert (stage_command[0] + {4'd0, busy} == fifo_first);
      assert (t_tail - t_head == unmade_transfers);
      assert (c_tail - c_head == unmade_clears);
      for (s = 0; s < NUM_SLOTS; s = s + 1) assert (clears_owed[s] == owed_of_slot[s]);

      // Every TRANSFER owed names a parked channel
      if (offer_reg && offer_kind_reg == `SLEC_COPY_TRANSFER) assert (parkv_bits[offer_channel_reg]);
      for (i = 0; i < QUEUE; i = i + 1) begin
        number = q_head + i[4:0];
        if (i[4:0] < q_tail - q_head && !record_clear[number[3:0]] && !q_made[number[3:0]])
          assert (parkv_bits[record_channel[number[3:0]]]);
      end

      // Queued commands, with the source each TRANSFER will latch
      for (i = 0; i < 4; i = i + 1) begin
        number = fifo_first + i[4:0];
        fifo_entry = u_copy.fifo_mem[2'(fifo_read + i[1:0])];
        if (i[2:0] < fifo_count) begin
          assert (fifo_entry[`SLEC_TAIL_W+SL_W+CH_W+:2] == {1'b0, record_clear[number[3:0]]});
          assert (fifo_entry[`SLEC_TAIL_W+SL_W+:CH_W] == record_channel[number[3:0]]);
          assert (fifo_entry[`SLEC_TAIL_W+:SL_W] == record_slot[number[3:0]]);
          assert (fifo_entry[`SLEC_TAIL_W-1:0] == record_tail[number[3:0]]);
          assert (!q_made[number[3:0]]);
          cleared_ahead = 1'b0;
          for (j = 0; j < i; j = j + 1) begin
            other = fifo_first + j[4:0];
            if (record_clear[other[3:0]] && record_slot[other[3:0]] == record_slot[number[3:0]])
              cleared_ahead = 1'b1;
          end
          if (!record_clear[number[3:0]])
            assert (record_source[number[3:0]] ==
                    (bgv_reg[record_slot[number[3:0]]] && !cleared_ahead));
          if (!record_clear[number[3:0]] && record_source[number[3:0]])
            assert (record_source_tail[number[3:0]] == bg_tail_reg[record_slot[number[3:0]]]);
        end
      end

      // Started commands. A CLEAR is made as it starts and a TRANSFER with
      // its last write, one cycle before its done.
      if (done) assert (queued && q_made[q_head[3:0]]);
      for (i = 0; i < QUEUE; i = i + 1) begin
        number = q_head + i[4:0];
        if (i[4:0] < q_tail - q_head)
          assert (record_tail[number[3:0]] >= 1 && record_tail[number[3:0]] <= NT);
        if (i[4:0] < fifo_first - q_head) begin
          assert (q_made[number[3:0]] == (record_clear[number[3:0]] || (done && i == 0)));
        end
      end

      // Issue and pipeline stages
      if (busy) begin
        assert (!record_clear[stage_command[0][3:0]]);
        assert (words == {record_tail[stage_command[0][3:0]], 2'b00});
        assert (word < words);
        assert (u_copy.slot_reg == record_slot[stage_command[0][3:0]]);
        assert (u_copy.source_bg_reg == record_source[stage_command[0][3:0]]);
        if (u_copy.source_bg_reg)
          assert (u_copy.source_tail_reg == record_source_tail[stage_command[0][3:0]]);
      end
      for (k = 0; k < 6; k = k + 1) begin
        number = stage_command[k];
        if (stage_valid[k]) begin
          assert (stage_write[k] == !record_clear[number[3:0]]);
          if (!stage_write[k]) assert (stage_last[k]);
          if (stage_write[k]) begin
            assert (stage_channel[k] == record_channel[number[3:0]]);
            if (k > 0 && k < 5)
              assert (stage_read[k] == (record_source[number[3:0]] &&
                                        stage_word[k] < {record_source_tail[number[3:0]], 2'b00}));
            assert (stage_word[k] < {record_tail[number[3:0]], 2'b00});
            if (k > 0)
              assert (stage_last[k] == (stage_word[k] + 7'd1 == {record_tail[number[3:0]], 2'b00}));
            if (k > 0 && !stage_last[k])
              assert (stage_valid[k-1] && stage_write[k-1] && stage_word[k-1] == stage_word[k] + 7'd1);
            if (k < 5 && stage_word[k] != 7'd0)
              assert (stage_valid[k+1] && stage_write[k+1] && !stage_last[k+1]);
          end
        end
      end
      if (busy && word == 7'd0) assert (!stage_valid[1]);

      // Writes of the oldest TRANSFER
      if (written != 7'd0) assert (stage_valid[5] && stage_write[5] && stage_word[5] == written);
      if (stage_valid[5] && stage_write[5]) begin
        assert (w_owed && t_number[t_head[3:0]] == stage_command[5][3:0]);
        assert (stage_word[5] == written);
      end
      if (!w_owed) assert (written == 7'd0);

      // TRANSFER and CLEAR queues in command order
      for (i = 0; i < QUEUE; i = i + 1) begin
        if (i[4:0] < t_tail - t_head) begin
          number = {1'b0, t_number[4'(t_head[3:0] + i[3:0])] - q_head[3:0]};
          assert (number < q_tail - q_head);
          number = q_head + number;
          assert (!record_clear[number[3:0]] && !q_made[number[3:0]]);
          assert (t_channel[4'(t_head[3:0] + i[3:0])] == record_channel[number[3:0]]);
          assert (t_words[4'(t_head[3:0] + i[3:0])] == {record_tail[number[3:0]], 2'b00});
          assert (t_source[4'(t_head[3:0] + i[3:0])] == record_source[number[3:0]]);
          if (record_source[number[3:0]])
            assert (t_source_tail[4'(t_head[3:0] + i[3:0])] == record_source_tail[number[3:0]]);
          if (i > 0)
            assert (4'(t_number[4'(t_head[3:0] + i[3:0] - 4'd1)] - q_head[3:0]) <
                    4'(t_number[4'(t_head[3:0] + i[3:0])] - q_head[3:0]));
        end
        if (i[4:0] < c_tail - c_head) begin
          number = {1'b0, c_number[4'(c_head[3:0] + i[3:0])] - q_head[3:0]};
          assert (number < q_tail - q_head);
          number = q_head + number;
          assert (record_clear[number[3:0]] && !q_made[number[3:0]]);
          assert (c_slot[4'(c_head[3:0] + i[3:0])] == record_slot[number[3:0]]);
          if (i > 0)
            assert (4'(c_number[4'(c_head[3:0] + i[3:0] - 4'd1)] - q_head[3:0]) <
                    4'(c_number[4'(c_head[3:0] + i[3:0])] - q_head[3:0]));
        end
      end
    end
  end
`endif

endmodule
