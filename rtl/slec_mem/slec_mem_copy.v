// =============================================================================
// slec_mem_copy.v
// Copy engine for transfer, park and warm load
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

    input wire [NUM_CHANNELS-1:0] fgv_bits,
    input wire [NUM_CHANNELS-1:0] parkv_bits,
    input wire [   NUM_SLOTS-1:0] bgv_bits,

    output wire            fgv_set_valid,
    output wire [CH_W-1:0] fgv_set_channel,
    output wire            parkv_set_valid,
    output wire [CH_W-1:0] parkv_set_channel,
    output wire            bgv_set_valid,
    output wire [SL_W-1:0] bgv_set_slot,

    output wire                       fg_ce,
    output wire                       fg_we,
    output wire [    CH_W+WORD_W-1:0] fg_addr,
    output wire [`SLEC_FG_WORD_W-1:0] fg_wdata,
    output wire                       park_ce,
    output wire                       park_we,
    output wire [    CH_W+WORD_W-1:0] park_addr,
    output wire [`SLEC_FG_WORD_W-1:0] park_wdata,
    output wire [                1:0] bg_ce,
    output wire                       bg_we,
    output wire [    SL_W+WORD_W-2:0] bg_addr,
    output wire [`SLEC_BG_WORD_W-1:0] bg_wdata,

    input wire [`SLEC_FG_WORD_W-1:0] fg_rdata,
    input wire [`SLEC_FG_WORD_W-1:0] park_rdata,
    input wire [`SLEC_BG_WORD_W-1:0] bg0_rdata,
    input wire [`SLEC_BG_WORD_W-1:0] bg1_rdata
);


  // ---------------------------------------------------------------------------
  // Sizes and encodings
  // ---------------------------------------------------------------------------
  localparam FG_WORDS = NUM_TAPS / `SLEC_WORD_TAPS;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_ADDR_W = 2;
  localparam COMMAND_W = `SLEC_COPY_W + CH_W + SL_W + `SLEC_TAIL_W;
  localparam COUNT_W = `SLEC_TAIL_W + 2;
  localparam LANES = `SLEC_WORD_TAPS;
  localparam FG_BITS = `SLEC_FG_COEF_W;
  localparam BG_BITS = `SLEC_BG_COEF_W;

  localparam SOURCE_W = 2;
  localparam [SOURCE_W-1:0] SOURCE_BG = 2'd0;
  localparam [SOURCE_W-1:0] SOURCE_FG = 2'd1;
  localparam [SOURCE_W-1:0] SOURCE_PARK = 2'd2;
  localparam [SOURCE_W-1:0] SOURCE_ZERO = 2'd3;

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
  // A command that reverses the direction of the previous one (to or from the
  // background) waits for the previous writes to drain, so that it reads
  // what they wrote and sees the flags they set.
  wire [`SLEC_COPY_W-1:0] head_kind = fifo_head[COMMAND_W-1-:`SLEC_COPY_W];
  wire [        CH_W-1:0] head_channel = fifo_head[SL_W+`SLEC_TAIL_W+:CH_W];
  wire [        SL_W-1:0] head_slot = fifo_head[`SLEC_TAIL_W+:SL_W];
  wire [`SLEC_TAIL_W-1:0] head_tail = fifo_head[`SLEC_TAIL_W-1:0];
  wire                    head_to_bg = (head_kind == `SLEC_COPY_WARM);
  wire [     COUNT_W-1:0] head_words_full = {head_tail, 2'b00};
  wire [     COUNT_W-1:0] head_words;

  reg                     busy_reg;
  reg  [`SLEC_COPY_W-1:0] kind_reg;
  reg  [        CH_W-1:0] channel_reg;
  reg  [        SL_W-1:0] slot_reg;
  reg  [     COUNT_W-1:0] words_reg;
  reg  [     COUNT_W-1:0] word_reg;
  reg  [    SOURCE_W-1:0] source_reg;
  reg                     to_bg_reg;
  reg                     valid1_reg;
  reg                     valid2_reg;
  reg                     valid3_reg;
  reg                     done_reg;
  wire                    pipe_busy = valid1_reg || valid2_reg || valid3_reg;
  wire                    issue;
  wire                    last_issue;
  wire                    start;

  // Tails beyond the build are clipped so that no access leaves the region
  assign head_words = (head_words_full > WORDS_MAX) ? WORDS_MAX : head_words_full;

  assign start = !busy_reg && (fifo_count_reg != 0) && (seq_phase == `SLEC_PHASE_BOUNDARY)
               && !(pipe_busy && (head_to_bg != to_bg_reg));
  assign fifo_pop = start;
  assign issue = busy_reg;
  assign last_issue = busy_reg && (word_reg == words_reg - 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      to_bg_reg <= 1'b0;
    end else if (start) begin
      busy_reg  <= (head_words != {COUNT_W{1'b0}});
      to_bg_reg <= head_to_bg;
    end else if (last_issue) begin
      busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      kind_reg    <= head_kind;
      channel_reg <= head_channel;
      slot_reg    <= head_slot;
      words_reg   <= head_words;
      word_reg    <= {COUNT_W{1'b0}};
      if (!head_to_bg) begin
        source_reg <= bgv_bits[head_slot] ? SOURCE_BG : SOURCE_ZERO;
      end else if (parkv_bits[head_channel]) begin
        source_reg <= SOURCE_PARK;
      end else if (fgv_bits[head_channel]) begin
        source_reg <= SOURCE_FG;
      end else begin
        source_reg <= SOURCE_ZERO;
      end
    end else if (issue) begin
      word_reg <= word_reg + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------
  wire [      WORD_W-1:0] issue_word = word_reg[WORD_W-1:0];
  wire                    read_bg = issue && (source_reg == SOURCE_BG);
  wire                    read_fg = issue && (source_reg == SOURCE_FG);
  wire                    read_park = issue && (source_reg == SOURCE_PARK);

  // ---------------------------------------------------------------------------
  // Pipeline tags
  // ---------------------------------------------------------------------------
  // The read is in the memory pipeline in stages 1 and 2. Its word arrives
  // registered in stage 3, where it is converted and written.
  reg  [`SLEC_COPY_W-1:0] kind1_reg;
  reg  [`SLEC_COPY_W-1:0] kind2_reg;
  reg  [`SLEC_COPY_W-1:0] kind3_reg;
  reg  [        CH_W-1:0] channel1_reg;
  reg  [        CH_W-1:0] channel2_reg;
  reg  [        CH_W-1:0] channel3_reg;
  reg  [        SL_W-1:0] slot1_reg;
  reg  [        SL_W-1:0] slot2_reg;
  reg  [        SL_W-1:0] slot3_reg;
  reg  [      WORD_W-1:0] word1_reg;
  reg  [      WORD_W-1:0] word2_reg;
  reg  [      WORD_W-1:0] word3_reg;
  reg  [    SOURCE_W-1:0] source1_reg;
  reg  [    SOURCE_W-1:0] source2_reg;
  reg  [    SOURCE_W-1:0] source3_reg;
  reg                     last1_reg;
  reg                     last2_reg;
  reg                     last3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
      valid2_reg <= 1'b0;
      valid3_reg <= 1'b0;
      done_reg   <= 1'b0;
    end else begin
      valid1_reg <= issue;
      valid2_reg <= valid1_reg;
      valid3_reg <= valid2_reg;
      done_reg   <= valid3_reg && last3_reg;
    end
  end

  always @(posedge clk) begin
    kind1_reg    <= kind_reg;
    channel1_reg <= channel_reg;
    slot1_reg    <= slot_reg;
    word1_reg    <= issue_word;
    source1_reg  <= source_reg;
    last1_reg    <= last_issue;
    kind2_reg    <= kind1_reg;
    channel2_reg <= channel1_reg;
    slot2_reg    <= slot1_reg;
    word2_reg    <= word1_reg;
    source2_reg  <= source1_reg;
    last2_reg    <= last1_reg;
    kind3_reg    <= kind2_reg;
    channel3_reg <= channel2_reg;
    slot3_reg    <= slot2_reg;
    word3_reg    <= word2_reg;
    source3_reg  <= source2_reg;
    last3_reg    <= last2_reg;
  end

  // ---------------------------------------------------------------------------
  // Conversion
  // ---------------------------------------------------------------------------
  // Background to foreground rounds (b + 128) >> 8 and saturates to 16 bits,
  // foreground to background shifts left by 8.
  wire [`SLEC_BG_WORD_W-1:0] bg_source = word3_reg[0] ? bg1_rdata : bg0_rdata;
  wire [`SLEC_FG_WORD_W-1:0] fg_source = (source3_reg == SOURCE_PARK) ? park_rdata : fg_rdata;
  wire [`SLEC_FG_WORD_W-1:0] narrow_word;
  wire [`SLEC_BG_WORD_W-1:0] wide_word;

  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_lane
      // verilator lint_off UNUSEDSIGNAL
      // The low byte is dropped by the rounding shift.
      wire signed [BG_BITS:0] rounded = $signed(
          {bg_source[j*BG_BITS+BG_BITS-1], bg_source[j*BG_BITS+:BG_BITS]}
      ) + 25'sd128;
      // verilator lint_on UNUSEDSIGNAL
      wire signed [BG_BITS-8:0] shifted = rounded[BG_BITS:8];
      wire [1:0] top = shifted[BG_BITS-8:FG_BITS-1];
      wire too_high = (top == 2'b01);
      wire too_low = (top == 2'b10);
      wire [FG_BITS-1:0] narrow = too_high ? 16'h7FFF : too_low ? 16'h8000 : shifted[FG_BITS-1:0];

      assign narrow_word[j*FG_BITS+:FG_BITS] = (source3_reg == SOURCE_BG) ? narrow : {FG_BITS{1'b0}};
      assign wide_word[j*BG_BITS+:BG_BITS] = (source3_reg == SOURCE_FG || source3_reg == SOURCE_PARK)
                                           ? {fg_source[j*FG_BITS+:FG_BITS], 8'h00}
                                           : {BG_BITS{1'b0}};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Writes and flags
  // ---------------------------------------------------------------------------
  wire write_fg = valid3_reg && (kind3_reg == `SLEC_COPY_TRANSFER);
  wire write_park = valid3_reg && (kind3_reg == `SLEC_COPY_PARK);
  wire write_bg = valid3_reg && (kind3_reg == `SLEC_COPY_WARM);

  assign fg_ce = read_fg || write_fg;
  assign fg_we = write_fg;
  assign fg_addr = write_fg ? {channel3_reg, word3_reg} : {channel_reg, issue_word};
  assign fg_wdata = narrow_word;
  assign park_ce = read_park || write_park;
  assign park_we = write_park;
  assign park_addr = write_park ? {channel3_reg, word3_reg} : {channel_reg, issue_word};
  assign park_wdata = narrow_word;
  assign bg_ce[0] = (read_bg && !issue_word[0]) || (write_bg && !word3_reg[0]);
  assign bg_ce[1] = (read_bg && issue_word[0]) || (write_bg && word3_reg[0]);
  assign bg_we = write_bg;
  assign bg_addr           = write_bg ? {slot3_reg, word3_reg[WORD_W-1:1]}
                                      : {slot_reg, issue_word[WORD_W-1:1]};
  assign bg_wdata = wide_word;

  assign fgv_set_valid = write_fg && last3_reg;
  assign fgv_set_channel = channel3_reg;
  assign parkv_set_valid = write_park && last3_reg;
  assign parkv_set_channel = channel3_reg;
  assign bgv_set_valid = write_bg && last3_reg;
  assign bgv_set_slot = slot3_reg;

  assign copy_done = done_reg;
  assign copy_idle = !copy_cmd_valid && (fifo_count_reg == 0) && !busy_reg && !pipe_busy && !done_reg;

endmodule
