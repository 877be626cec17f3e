// =============================================================================
// slec_mem_copy.v
// Copy engine for transfers and slot clears
// =============================================================================

`include "slec_defs.vh"

module slec_mem_copy #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_TAPS     = 1024,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS),
    parameter WORD_W       = $clog2(NUM_TAPS / `SLEC_WORD_TAPS)
) (
    input wire clk,
    input wire rst_n,

    input wire                     accept_enable,
    input wire [`SLEC_PHASE_W-1:0] seq_phase,

    input  wire                    copy_cmd_valid,
    output wire                    copy_cmd_ready,
    input  wire [`SLEC_COPY_W-1:0] copy_cmd_kind,
    input  wire [        CH_W-1:0] copy_cmd_channel,
    input  wire [        SL_W-1:0] copy_cmd_slot,
    input  wire [`SLEC_TAIL_W-1:0] copy_cmd_tail,
    output wire                    copy_done,
    output wire                    copy_idle,

    input wire [             NUM_SLOTS-1:0] bgv_bits,
    input wire [NUM_SLOTS*`SLEC_TAIL_W-1:0] bg_tail_bits,

    output wire            fgv_set_valid,
    output wire [CH_W-1:0] fgv_set_channel,
    output wire            bgv_clr_valid,
    output wire [SL_W-1:0] bgv_clr_slot,

    output wire                         fg_ce,
    output wire                         fg_we,
    output wire [      CH_W+WORD_W-1:0] fg_addr,
    output wire [`SLEC_FG_STORED_W-1:0] fg_wdata,
    output wire [                  1:0] bg_ce,
    output wire [      SL_W+WORD_W-2:0] bg_addr,
    output wire [             SL_W-1:0] bg_slot,
    output wire [           WORD_W-1:0] bg_word,

    input wire [`SLEC_BG_WORD_W-1:0] bg0_data,
    input wire                       bg0_good,
    input wire [`SLEC_BG_WORD_W-1:0] bg1_data,
    input wire                       bg1_good
);


  // ---------------------------------------------------------------------------
  // Sizes and encodings
  // ---------------------------------------------------------------------------
  localparam FG_WORDS = NUM_TAPS / `SLEC_WORD_TAPS;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_ADDR_W = 2;
  localparam COMMAND_W = `SLEC_COPY_W + CH_W + SL_W + `SLEC_TAIL_W;
  localparam COUNT_W = `SLEC_TAIL_W + 2;

  // verilator lint_off WIDTHTRUNC
  // FG_WORDS is at most 64, so it fits in COUNT_W bits.
  localparam [COUNT_W-1:0] WORDS_MAX = FG_WORDS;
  // verilator lint_on WIDTHTRUNC

  // ---------------------------------------------------------------------------
  // Command queue
  // ---------------------------------------------------------------------------
  reg  [  COMMAND_W-1:0] fifo_mem       [0:FIFO_DEPTH-1];
  reg  [FIFO_ADDR_W-1:0] fifo_read_reg;
  reg  [FIFO_ADDR_W-1:0] fifo_write_reg;
  reg  [  FIFO_ADDR_W:0] fifo_count_reg;
  wire                   fifo_push;
  wire                   fifo_pop;
  wire [  COMMAND_W-1:0] fifo_head;

  assign copy_cmd_ready = accept_enable && (fifo_count_reg != FIFO_DEPTH);
  assign fifo_push      = copy_cmd_valid && copy_cmd_ready;
  assign fifo_head      = fifo_mem[fifo_read_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_read_reg  <= {FIFO_ADDR_W{1'b0}};
      fifo_write_reg <= {FIFO_ADDR_W{1'b0}};
      fifo_count_reg <= {(FIFO_ADDR_W + 1) {1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_write_reg <= fifo_write_reg + 1'b1;
      end
      if (fifo_pop) begin
        fifo_read_reg <= fifo_read_reg + 1'b1;
      end
      fifo_count_reg <= fifo_count_reg + {{FIFO_ADDR_W{1'b0}}, fifo_push} - {{FIFO_ADDR_W{1'b0}}, fifo_pop};
    end
  end

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_write_reg] <= {copy_cmd_kind, copy_cmd_channel, copy_cmd_slot, copy_cmd_tail};
    end
  end

  // ---------------------------------------------------------------------------
  // Command start
  // ---------------------------------------------------------------------------
  wire [`SLEC_COPY_W-1:0] head_kind = fifo_head[COMMAND_W-1-:`SLEC_COPY_W];
  wire [CH_W-1:0] head_channel = fifo_head[SL_W+`SLEC_TAIL_W+:CH_W];
  wire [SL_W-1:0] head_slot = fifo_head[`SLEC_TAIL_W+:SL_W];
  wire [`SLEC_TAIL_W-1:0] head_tail = fifo_head[`SLEC_TAIL_W-1:0];
  wire head_clear = (head_kind == `SLEC_COPY_CLEAR);
  wire [COUNT_W-1:0] head_words_full = {head_tail, 2'b00};
  wire [COUNT_W-1:0] head_words;

  reg busy_reg;
  reg [CH_W-1:0] channel_reg;
  reg [SL_W-1:0] slot_reg;
  reg [COUNT_W-1:0] words_reg;
  reg [COUNT_W-1:0] word_reg;
  reg source_bg_reg;
  reg [`SLEC_TAIL_W-1:0] source_tail_reg;
  reg valid1_reg;
  reg valid2_reg;
  reg valid3_reg;
  reg valid4_reg;
  reg valid5_reg;
  reg done_reg;
  wire pipe_busy = valid1_reg || valid2_reg || valid3_reg || valid4_reg || valid5_reg;
  wire issue;
  wire last_issue;
  wire start;
  wire clear_start;

  // Tails beyond the build are clipped so that no access leaves the region
  assign head_words = (head_words_full > WORDS_MAX) ? WORDS_MAX : head_words_full;

  // A CLEAR issues nothing and enters the pipeline from the start cycle, so
  // the next command can start in the following cycle.
  assign start = !busy_reg && (fifo_count_reg != 0) && (seq_phase == `SLEC_PHASE_BOUNDARY);
  assign clear_start = start && head_clear;
  assign fifo_pop = start;
  assign issue = busy_reg;
  assign last_issue = busy_reg && (word_reg == words_reg - 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
    end else if (start) begin
      busy_reg <= !head_clear && (head_words != {COUNT_W{1'b0}});
    end else if (last_issue) begin
      busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      channel_reg <= head_channel;
      slot_reg    <= head_slot;
      words_reg   <= head_words;
      word_reg    <= {COUNT_W{1'b0}};
      source_bg_reg <= bgv_bits[head_slot];
      source_tail_reg <= bg_tail_bits[head_slot*`SLEC_TAIL_W+:`SLEC_TAIL_W];
    end else if (issue) begin
      word_reg <= word_reg + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------
  // Words at or above the tail that made the slot valid were never written,
  // so they are not read and go to the foreground as zero.
  wire [WORD_W-1:0] issue_word = word_reg[WORD_W-1:0];
  wire              in_source = ({1'b0, word_reg} < {1'b0, source_tail_reg, 2'b00});
  wire              read_bg = issue && source_bg_reg && in_source;

  // ---------------------------------------------------------------------------
  // Pipeline tags
  // ---------------------------------------------------------------------------
  // The read is in the memory in stages 1 and 2 and arrives registered in
  // stage 3. The decoder registers it in stage 4, and stage 5 holds the
  // rounded and encoded word that is written.
  reg  [  CH_W-1:0] channel1_reg;
  reg  [  CH_W-1:0] channel2_reg;
  reg  [  CH_W-1:0] channel3_reg;
  reg  [  CH_W-1:0] channel4_reg;
  reg  [  CH_W-1:0] channel5_reg;
  reg               write1_reg;
  reg               write2_reg;
  reg               write3_reg;
  reg               write4_reg;
  reg               write5_reg;
  reg  [WORD_W-1:0] word1_reg;
  reg  [WORD_W-1:0] word2_reg;
  reg  [WORD_W-1:0] word3_reg;
  reg  [WORD_W-1:0] word4_reg;
  reg  [WORD_W-1:0] word5_reg;
  reg               read1_reg;
  reg               read2_reg;
  reg               read3_reg;
  reg               read4_reg;
  reg               last1_reg;
  reg               last2_reg;
  reg               last3_reg;
  reg               last4_reg;
  reg               last5_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
      valid2_reg <= 1'b0;
      valid3_reg <= 1'b0;
      valid4_reg <= 1'b0;
      valid5_reg <= 1'b0;
      done_reg   <= 1'b0;
    end else begin
      valid1_reg <= issue || clear_start;
      valid2_reg <= valid1_reg;
      valid3_reg <= valid2_reg;
      valid4_reg <= valid3_reg;
      valid5_reg <= valid4_reg;
      done_reg   <= valid5_reg && last5_reg;
    end
  end

  always @(posedge clk) begin
    channel1_reg <= channel_reg;
    write1_reg   <= issue;
    word1_reg    <= issue_word;
    read1_reg    <= read_bg;
    last1_reg    <= last_issue || clear_start;
    channel2_reg <= channel1_reg;
    write2_reg   <= write1_reg;
    word2_reg    <= word1_reg;
    read2_reg    <= read1_reg;
    last2_reg    <= last1_reg;
    channel3_reg <= channel2_reg;
    write3_reg   <= write2_reg;
    word3_reg    <= word2_reg;
    read3_reg    <= read2_reg;
    last3_reg    <= last2_reg;
    channel4_reg <= channel3_reg;
    write4_reg   <= write3_reg;
    word4_reg    <= word3_reg;
    read4_reg    <= read3_reg;
    last4_reg    <= last3_reg;
    channel5_reg <= channel4_reg;
    write5_reg   <= write4_reg;
    word5_reg    <= word4_reg;
    last5_reg    <= last4_reg;
  end

  // ---------------------------------------------------------------------------
  // Conversion and encoding
  // ---------------------------------------------------------------------------
  // The bank decoders are shared with readback, so a word is taken only when
  // this engine read it. An uncorrectable word is written as zero.
  wire bank_good = word4_reg[0] ? bg1_good : bg0_good;
  wire [`SLEC_BG_WORD_W-1:0] bank_data = word4_reg[0] ? bg1_data : bg0_data;
  wire [  `SLEC_BG_WORD_W-1:0] source_word = (read4_reg && bank_good) ? bank_data : {`SLEC_BG_WORD_W{1'b0}};
  wire [`SLEC_FG_WORD_W-1:0] rounded_word;
  wire [`SLEC_FG_STORED_W-1:0] encoded_word;
  reg [`SLEC_FG_STORED_W-1:0] write_data5_reg;

  slec_mem_round u_round (
      .wide_word  (source_word),
      .narrow_word(rounded_word)
  );

  slec_ecc_enc #(
      .CODES(`SLEC_FG_CODES)
  ) u_enc (
      .data  (rounded_word),
      .stored(encoded_word)
  );

  always @(posedge clk) begin
    if (valid4_reg && write4_reg) begin
      write_data5_reg <= encoded_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Writes and flags
  // ---------------------------------------------------------------------------
  // A CLEAR acts on BG-valid as it starts. A TRANSFER ahead of it has
  // already latched its source flag, and one behind it must read zero.
  wire write_fg = valid5_reg && write5_reg;

  assign fg_ce = write_fg;
  assign fg_we = write_fg;
  assign fg_addr = {channel5_reg, word5_reg};
  assign fg_wdata = write_data5_reg;
  assign bg_ce[0] = read_bg && !issue_word[0];
  assign bg_ce[1] = read_bg && issue_word[0];
  assign bg_addr = {slot_reg, issue_word[WORD_W-1:1]};
  assign bg_slot = slot_reg;
  assign bg_word = issue_word;

  assign fgv_set_valid = write_fg && last5_reg;
  assign fgv_set_channel = channel5_reg;
  assign bgv_clr_valid = clear_start;
  assign bgv_clr_slot = head_slot;

  assign copy_done = done_reg;
  assign copy_idle       = !copy_cmd_valid && (fifo_count_reg == 0) && !busy_reg && !pipe_busy && !done_reg;

endmodule
