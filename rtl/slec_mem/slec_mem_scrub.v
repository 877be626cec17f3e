// =============================================================================
// slec_mem_scrub.v
// Patrol scrubber and error injection in IDLE
// =============================================================================

`include "slec_defs.vh"

module slec_mem_scrub #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_TAPS     = 1024,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS),
    parameter WORD_W       = $clog2(NUM_TAPS / `SLEC_WORD_TAPS),
    parameter HIST_WORDS   = NUM_TAPS / `SLEC_FRAME_SAMPLES + 1,
    parameter HIST_SHIFT   = $clog2(NUM_TAPS / `SLEC_FRAME_SAMPLES),
    parameter HIST_ADDR_W  = $clog2(NUM_CHANNELS * HIST_WORDS),
    parameter HEAD_W       = $clog2(HIST_WORDS)
) (
    input wire clk,
    input wire rst_n,

    input wire [    `SLEC_PHASE_W-1:0] seq_phase,
    input wire [`SLEC_ECC_SCRUB_W-1:0] scrub_words,

    input  wire                        inject_valid,
    input  wire [ `SLEC_ECC_MEM_W-1:0] inject_mem,
    // verilator lint_off UNUSEDSIGNAL
    // Index bits above the build's channels are unused at reduced sizes.
    input  wire [                 8:0] inject_index,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [`SLEC_ECC_WORD_W-1:0] inject_word,
    input  wire [ `SLEC_ECC_BIT_W-1:0] inject_first,
    input  wire                        inject_first_en,
    input  wire [ `SLEC_ECC_BIT_W-1:0] inject_second,
    input  wire                        inject_second_en,
    output reg                         inject_done,

    input wire [             NUM_CHANNELS-1:0] fgv_bits,
    input wire [             NUM_CHANNELS-1:0] parkv_bits,
    input wire [NUM_CHANNELS*`SLEC_TAIL_W-1:0] tail_bits,
    input wire [                   HEAD_W-1:0] head,

    input wire       fg_free,
    input wire       park_free,
    input wire       hist_free,
    input wire [1:0] bg_free,

    output wire       fg_ce,
    output wire       park_ce,
    output wire       hist_ce,
    output wire [1:0] bg_ce,
    output wire       write,
    output wire       fg_read,
    output wire       park_read,

    output wire [      CH_W+WORD_W-1:0] coef_addr,
    output wire [      SL_W+WORD_W-2:0] bg_addr,
    output wire [      HIST_ADDR_W-1:0] hist_addr,
    output wire [                  8:0] read_index,
    output wire [ `SLEC_ECC_WORD_W-1:0] read_word,
    output wire [`SLEC_FG_STORED_W-1:0] fg_wdata,
    output wire [`SLEC_FG_STORED_W-1:0] park_wdata,
    output wire [`SLEC_BG_STORED_W-1:0] wide_wdata,
    output wire                         hist_hold,

    input wire [`SLEC_FG_WORD_W-1:0] fg_data,
    input wire                       fg_fixed,
    input wire [`SLEC_FG_WORD_W-1:0] park_data,
    input wire                       park_fixed,

    input wire [  `SLEC_FG_STORED_W-1:0] fg_rdata,
    input wire [  `SLEC_FG_STORED_W-1:0] park_rdata,
    input wire [`SLEC_HIST_STORED_W-1:0] hist_rdata,
    input wire [  `SLEC_BG_STORED_W-1:0] bg0_rdata,
    input wire [  `SLEC_BG_STORED_W-1:0] bg1_rdata
);

  localparam FG_WORDS = NUM_TAPS / `SLEC_WORD_TAPS;
  localparam ADDR_W = CH_W + WORD_W;
  localparam FG_S = `SLEC_FG_STORED_W;
  localparam HIST_S = `SLEC_HIST_STORED_W;
  localparam BG_S = `SLEC_BG_STORED_W;
  localparam WAIT_W = 3;

  // verilator lint_off WIDTHTRUNC
  // Build sizes as sized constants, each of which fits its width.
  localparam [ADDR_W-1:0] LAST_ADDR = NUM_CHANNELS * FG_WORDS - 1;
  localparam [HEAD_W-1:0] HIST_WORDS_HEAD = HIST_WORDS;
  localparam [`SLEC_ECC_WORD_W:0] HIST_WORDS_LAG = HIST_WORDS;
  // verilator lint_on WIDTHTRUNC

  // Cycles from a read to its registered word (stage 4) and to its decoded
  // word (stage 5)
  localparam [WAIT_W-1:0] RAW_WAIT = 3'd3;
  localparam [WAIT_W-1:0] DECODED_WAIT = 3'd4;

  // ---------------------------------------------------------------------------
  // States
  // ---------------------------------------------------------------------------
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] S_REST = 4'd0;
  localparam [STATE_W-1:0] S_INJECT_SETUP = 4'd1;
  localparam [STATE_W-1:0] S_INJECT_ADDR = 4'd2;
  localparam [STATE_W-1:0] S_INJECT_READ = 4'd3;
  localparam [STATE_W-1:0] S_INJECT_WAIT = 4'd4;
  localparam [STATE_W-1:0] S_INJECT_WRITE = 4'd5;
  localparam [STATE_W-1:0] S_VISIT = 4'd6;
  localparam [STATE_W-1:0] S_READ = 4'd7;
  localparam [STATE_W-1:0] S_SCRUB_WAIT = 4'd8;
  localparam [STATE_W-1:0] S_WRITE = 4'd9;

  reg [STATE_W-1:0] state_reg;

  // ---------------------------------------------------------------------------
  // IDLE entry
  // ---------------------------------------------------------------------------
  // The flop starts as IDLE, so the IDLE in which the block leaves reset
  // makes no visits. Every word is invalid then.
  reg [`SLEC_PHASE_W-1:0] phase_last_reg;
  wire in_idle = (seq_phase == `SLEC_PHASE_IDLE);
  wire idle_start = in_idle && (phase_last_reg != `SLEC_PHASE_IDLE);

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_last_reg <= `SLEC_PHASE_IDLE;
    end else begin
      phase_last_reg <= seq_phase;
    end
  end

  // ---------------------------------------------------------------------------
  // Injection target
  // ---------------------------------------------------------------------------
  // History is named by lag, and the head is stable from IDLE until the
  // next commit, which hist_hold keeps waiting.
  reg [`SLEC_ECC_MEM_W-1:0] target_reg;
  reg [CH_W-1:0] target_channel_reg;
  reg [SL_W-1:0] target_slot_reg;
  reg [WORD_W-1:0] target_word_reg;
  reg [HEAD_W-1:0] target_hist_word_reg;
  reg [HIST_ADDR_W-1:0] target_hist_base_reg;
  reg [HIST_ADDR_W-1:0] target_hist_addr_reg;
  wire [      HEAD_W-1:0] lag_in = ({1'b0, inject_word} < HIST_WORDS_LAG)
                                 ? inject_word[HEAD_W-1:0] : {HEAD_W{1'b0}};
  wire [CH_W-1:0] inject_channel = inject_index[CH_W-1:0];

  always @(posedge clk) begin
    if (state_reg == S_INJECT_SETUP) begin
      target_reg <= inject_mem;
      target_channel_reg <= inject_channel;
      target_slot_reg <= inject_index[SL_W-1:0];
      target_word_reg <= inject_word[WORD_W-1:0];
      target_hist_word_reg <= (head >= lag_in) ? head - lag_in : head + HIST_WORDS_HEAD - lag_in;
      target_hist_base_reg <= ({{(HIST_ADDR_W - CH_W) {1'b0}}, inject_channel} << HIST_SHIFT)
                            + {{(HIST_ADDR_W - CH_W) {1'b0}}, inject_channel};
    end
    if (state_reg == S_INJECT_ADDR) begin
      target_hist_addr_reg <= target_hist_base_reg
                            + {{(HIST_ADDR_W - HEAD_W) {1'b0}}, target_hist_word_reg};
    end
  end

  wire target_fg = (target_reg == `SLEC_ECC_MEM_FG);
  wire target_park = (target_reg == `SLEC_ECC_MEM_PARK);
  wire target_hist = (target_reg == `SLEC_ECC_MEM_HIST);
  wire target_bg = (target_reg == `SLEC_ECC_MEM_BG);
  wire target_bank = target_word_reg[0];
  wire target_free = target_fg ? fg_free : target_park ? park_free
                   : target_hist ? hist_free : bg_free[target_bank];

  // Stored bits to invert. Two equal positions invert one bit.
  wire [BG_S-1:0] inject_mask;

  genvar i;
  generate
    for (i = 0; i < BG_S; i = i + 1) begin : g_mask
      assign inject_mask[i] = (inject_first_en && (inject_first == i))
                            || (inject_second_en && (inject_second == i));
    end
  endgenerate

  wire [BG_S-1:0] target_raw = target_fg ? {{(BG_S - FG_S) {1'b0}}, fg_rdata}
                             : target_park ? {{(BG_S - FG_S) {1'b0}}, park_rdata}
                             : target_hist ? {{(BG_S - HIST_S) {1'b0}}, hist_rdata}
                             : target_bank ? bg1_rdata : bg0_rdata;

  // ---------------------------------------------------------------------------
  // Visit pointer
  // ---------------------------------------------------------------------------
  reg [ADDR_W-1:0] pointer_reg;
  reg [`SLEC_ECC_SCRUB_W-1:0] left_reg;
  reg visit_fg_reg;
  reg visit_park_reg;
  wire [CH_W-1:0] pointer_channel = pointer_reg[ADDR_W-1:WORD_W];
  wire [WORD_W-1:0] pointer_word = pointer_reg[WORD_W-1:0];
  wire [`SLEC_TAIL_W-1:0] pointer_tail = tail_bits[pointer_channel*`SLEC_TAIL_W+:`SLEC_TAIL_W];
  wire pointer_in_tail = {{(`SLEC_TAIL_W + 2 - WORD_W) {1'b0}}, pointer_word} < {pointer_tail, 2'b00};

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  reg [WAIT_W-1:0] wait_reg;
  reg fg_pending_reg;
  reg park_pending_reg;
  reg [FG_S-1:0] fg_wdata_reg;
  reg [FG_S-1:0] park_wdata_reg;
  reg [BG_S-1:0] wide_wdata_reg;
  wire [FG_S-1:0] fg_encoded;
  wire [FG_S-1:0] park_encoded;

  wire read_ready = (!visit_fg_reg || fg_free) && (!visit_park_reg || park_free);
  wire read_issue = (state_reg == S_READ) && (visit_fg_reg || visit_park_reg) && read_ready;
  wire fg_write_issue = (state_reg == S_WRITE) && fg_pending_reg && fg_free;
  wire park_write_issue = (state_reg == S_WRITE) && park_pending_reg && park_free;
  wire inject_read_issue = (state_reg == S_INJECT_READ) && target_free;
  wire inject_write_issue = (state_reg == S_INJECT_WRITE) && target_free;
  wire fg_fix = visit_fg_reg && fg_fixed;
  wire park_fix = visit_park_reg && park_fixed;
  wire visit_end = ((state_reg == S_READ) && !visit_fg_reg && !visit_park_reg)
                 || ((state_reg == S_SCRUB_WAIT) && (wait_reg == DECODED_WAIT) && !fg_fix && !park_fix)
                 || ((state_reg == S_WRITE) && (!fg_pending_reg || fg_free)
                     && (!park_pending_reg || park_free));

  slec_ecc_enc #(
      .CODES(`SLEC_FG_CODES)
  ) u_fg_enc (
      .data  (fg_data),
      .stored(fg_encoded)
  );

  slec_ecc_enc #(
      .CODES(`SLEC_FG_CODES)
  ) u_park_enc (
      .data  (park_data),
      .stored(park_encoded)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= S_REST;
      pointer_reg      <= {ADDR_W{1'b0}};
      left_reg         <= {`SLEC_ECC_SCRUB_W{1'b0}};
      fg_pending_reg   <= 1'b0;
      park_pending_reg <= 1'b0;
      inject_done      <= 1'b0;
    end else begin
      inject_done <= inject_write_issue;

      if (idle_start && (state_reg == S_REST)) begin
        left_reg <= scrub_words;
      end else if (visit_end) begin
        left_reg <= left_reg - 1'b1;
      end

      if (visit_end) begin
        pointer_reg <= (pointer_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : pointer_reg + 1'b1;
      end

      if (fg_write_issue) begin
        fg_pending_reg <= 1'b0;
      end else if ((state_reg == S_SCRUB_WAIT) && (wait_reg == DECODED_WAIT)) begin
        fg_pending_reg <= fg_fix;
      end
      if (park_write_issue) begin
        park_pending_reg <= 1'b0;
      end else if ((state_reg == S_SCRUB_WAIT) && (wait_reg == DECODED_WAIT)) begin
        park_pending_reg <= park_fix;
      end

      case (state_reg)
        S_REST: begin
          if (idle_start && inject_valid) begin
            state_reg <= S_INJECT_SETUP;
          end else if (idle_start && (scrub_words != {`SLEC_ECC_SCRUB_W{1'b0}})) begin
            state_reg <= S_VISIT;
          end
        end
        S_INJECT_SETUP: begin
          state_reg <= S_INJECT_ADDR;
        end
        S_INJECT_ADDR: begin
          state_reg <= S_INJECT_READ;
        end
        S_INJECT_READ: begin
          if (inject_read_issue) begin
            state_reg <= S_INJECT_WAIT;
          end
        end
        S_INJECT_WAIT: begin
          if (wait_reg == RAW_WAIT) begin
            state_reg <= S_INJECT_WRITE;
          end
        end
        S_INJECT_WRITE: begin
          if (inject_write_issue) begin
            state_reg <= S_VISIT;
          end
        end
        S_VISIT: begin
          // Visits start only in IDLE
          if (!in_idle || (left_reg == {`SLEC_ECC_SCRUB_W{1'b0}})) begin
            state_reg <= S_REST;
          end else begin
            state_reg <= S_READ;
          end
        end
        S_READ: begin
          if (visit_end) begin
            state_reg <= S_VISIT;
          end else if (read_issue) begin
            state_reg <= S_SCRUB_WAIT;
          end
        end
        S_SCRUB_WAIT: begin
          if (visit_end) begin
            state_reg <= S_VISIT;
          end else if (wait_reg == DECODED_WAIT) begin
            state_reg <= S_WRITE;
          end
        end
        S_WRITE: begin
          if (visit_end) begin
            state_reg <= S_VISIT;
          end
        end
        default: begin
          state_reg <= S_REST;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (inject_read_issue || read_issue) begin
      wait_reg <= {{(WAIT_W - 1) {1'b0}}, 1'b1};
    end else begin
      wait_reg <= wait_reg + 1'b1;
    end

    if (state_reg == S_VISIT) begin
      visit_fg_reg   <= fgv_bits[pointer_channel] && pointer_in_tail;
      visit_park_reg <= parkv_bits[pointer_channel] && pointer_in_tail;
    end

    // Write data: the corrected word with fresh check bits, or the raw word
    // with the injected bits inverted
    if ((state_reg == S_SCRUB_WAIT) && (wait_reg == DECODED_WAIT)) begin
      fg_wdata_reg   <= fg_encoded;
      park_wdata_reg <= park_encoded;
    end else if ((state_reg == S_INJECT_WAIT) && (wait_reg == RAW_WAIT)) begin
      fg_wdata_reg   <= target_raw[FG_S-1:0] ^ inject_mask[FG_S-1:0];
      park_wdata_reg <= target_raw[FG_S-1:0] ^ inject_mask[FG_S-1:0];
    end
    if ((state_reg == S_INJECT_WAIT) && (wait_reg == RAW_WAIT)) begin
      wide_wdata_reg <= target_raw ^ inject_mask;
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  wire inject_access = inject_read_issue || inject_write_issue;

  assign fg_ce = (read_issue && visit_fg_reg) || fg_write_issue || (inject_access && target_fg);
  assign park_ce = (read_issue && visit_park_reg) || park_write_issue
                 || (inject_access && target_park);
  assign hist_ce = inject_access && target_hist;
  assign bg_ce = {
    inject_access && target_bg && target_bank, inject_access && target_bg && !target_bank
  };
  assign write = fg_write_issue || park_write_issue || inject_write_issue;
  assign fg_read = read_issue && visit_fg_reg;
  assign park_read = read_issue && visit_park_reg;

  assign coef_addr = inject_access ? {target_channel_reg, target_word_reg} : pointer_reg;
  assign bg_addr = {target_slot_reg, target_word_reg[WORD_W-1:1]};
  assign hist_addr = target_hist_addr_reg;
  assign read_index = {{(9 - CH_W) {1'b0}}, pointer_channel};
  assign read_word = {{(`SLEC_ECC_WORD_W - WORD_W) {1'b0}}, pointer_word};
  assign fg_wdata = fg_wdata_reg;
  assign park_wdata = park_wdata_reg;
  assign wide_wdata = wide_wdata_reg;

  // The history commit must not pass an injection between its read and its
  // write, so history writes wait from the start of the injection.
  assign hist_hold = ((state_reg == S_INJECT_SETUP) && (inject_mem == `SLEC_ECC_MEM_HIST))
                   || (target_hist && ((state_reg == S_INJECT_ADDR) || (state_reg == S_INJECT_READ)
                                    || (state_reg == S_INJECT_WAIT) || (state_reg == S_INJECT_WRITE)));

endmodule
