// =============================================================================
// slec_mem_rb.v
// Readback of one memory element at lowest priority
// =============================================================================

`include "slec_defs.vh"

module slec_mem_rb #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_TAPS     = 1024,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS),
    parameter WORD_W       = $clog2(NUM_TAPS / `SLEC_WORD_TAPS),
    parameter HIST_WORDS   = NUM_TAPS / `SLEC_FRAME_SAMPLES + 1,
    parameter HIST_SHIFT   = $clog2(NUM_TAPS / `SLEC_FRAME_SAMPLES),
    parameter HIST_ADDR_W  = $clog2(NUM_CHANNELS * HIST_WORDS),
    parameter FILL_W       = $clog2(HIST_WORDS + 1),
    parameter HEAD_W       = $clog2(HIST_WORDS)
) (
    input wire clk,
    input wire rst_n,

    input wire                     accept_enable,
    input wire [`SLEC_PHASE_W-1:0] seq_phase,

    input  wire                       rb_req_valid,
    output wire                       rb_req_ready,
    input  wire [`SLEC_RB_KIND_W-1:0] rb_req_kind,
    input  wire [                8:0] rb_req_index,
    input  wire [`SLEC_RB_ELEM_W-1:0] rb_req_element,
    output reg                        rb_rsp_valid,
    output reg  [`SLEC_RB_DATA_W-1:0] rb_rsp_data,
    output reg                        rb_rsp_error,

    input wire [             NUM_CHANNELS-1:0] fgv_bits,
    input wire [             NUM_CHANNELS-1:0] parkv_bits,
    input wire [      NUM_CHANNELS*FILL_W-1:0] fill_bits,
    input wire [NUM_CHANNELS*`SLEC_TAIL_W-1:0] tail_bits,
    input wire [                NUM_SLOTS-1:0] bgv_bits,
    input wire [   NUM_SLOTS*`SLEC_TAIL_W-1:0] bg_tail_bits,
    input wire [                   HEAD_W-1:0] head,

    input  wire                        fg_free,
    input  wire                        park_free,
    input  wire                        hist_free,
    input  wire [                 1:0] bg_free,
    output wire                        fg_ce,
    output wire                        park_ce,
    output wire                        hist_ce,
    output wire [                 1:0] bg_ce,
    output wire [     CH_W+WORD_W-1:0] coef_addr,
    output wire [     SL_W+WORD_W-2:0] bg_addr,
    output wire [     HIST_ADDR_W-1:0] hist_addr,
    output wire                        read_ok,
    output wire [                 8:0] read_index,
    output wire [`SLEC_ECC_WORD_W-1:0] read_word,

    input wire [  `SLEC_FG_WORD_W-1:0] fg_data,
    input wire                         fg_good,
    input wire                         fg_error,
    input wire [  `SLEC_FG_WORD_W-1:0] park_data,
    input wire                         park_good,
    input wire                         park_error,
    input wire [`SLEC_HIST_WORD_W-1:0] hist_data,
    input wire                         hist_good,
    input wire                         hist_error,
    input wire [  `SLEC_BG_WORD_W-1:0] bg0_data,
    input wire                         bg0_good,
    input wire                         bg0_error,
    input wire [  `SLEC_BG_WORD_W-1:0] bg1_data,
    input wire                         bg1_good,
    input wire                         bg1_error
);

  // ---------------------------------------------------------------------------
  // Targets
  // ---------------------------------------------------------------------------
  localparam TARGET_W = 5;
  localparam TARGET_FG = 0;
  localparam TARGET_PARK = 1;
  localparam TARGET_HIST = 2;
  localparam TARGET_BG0 = 3;
  localparam TARGET_BG1 = 4;

  // verilator lint_off WIDTHTRUNC
  // Build sizes as sized constants, each of which fits its width.
  localparam [HEAD_W-1:0] HIST_WORDS_HEAD = HIST_WORDS;
  localparam [`SLEC_RB_ELEM_W:0] TAP_LIMIT = NUM_TAPS;
  localparam [`SLEC_RB_ELEM_W:0] LAG_LIMIT = HIST_WORDS * `SLEC_FRAME_SAMPLES;
  localparam [9:0] CHANNEL_LIMIT = NUM_CHANNELS;
  localparam [9:0] SLOT_LIMIT = NUM_SLOTS;
  // verilator lint_on WIDTHTRUNC

  // ---------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------
  reg                        busy_reg;
  reg                        decoded_reg;
  reg                        issued_reg;
  reg  [`SLEC_RB_KIND_W-1:0] kind_reg;
  reg  [                8:0] index_reg;
  reg  [`SLEC_RB_ELEM_W-1:0] element_reg;
  wire                       accept;
  wire                       issue;
  reg                        flight1_reg;
  reg                        flight2_reg;
  reg                        flight3_reg;
  reg                        flight4_reg;

  assign rb_req_ready = accept_enable && !busy_reg;
  assign accept       = rb_req_valid && rb_req_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg    <= 1'b0;
      decoded_reg <= 1'b0;
      issued_reg  <= 1'b0;
      flight1_reg <= 1'b0;
      flight2_reg <= 1'b0;
      flight3_reg <= 1'b0;
      flight4_reg <= 1'b0;
    end else begin
      if (accept) begin
        busy_reg <= 1'b1;
      end else if (flight4_reg) begin
        busy_reg <= 1'b0;
      end
      decoded_reg <= accept ? 1'b0 : (busy_reg || decoded_reg) && !flight4_reg;
      if (accept || flight4_reg) begin
        issued_reg <= 1'b0;
      end else if (issue) begin
        issued_reg <= 1'b1;
      end
      flight1_reg <= issue;
      flight2_reg <= flight1_reg;
      flight3_reg <= flight2_reg;
      flight4_reg <= flight3_reg;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      kind_reg    <= rb_req_kind;
      index_reg   <= rb_req_index;
      element_reg <= rb_req_element;
    end
  end

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  reg [TARGET_W-1:0] target_reg;
  reg static_ok_reg;
  reg [CH_W-1:0] channel_reg;
  reg [SL_W-1:0] slot_reg;
  reg [CH_W+WORD_W-1:0] coef_addr_reg;
  reg [SL_W+WORD_W-2:0] bg_addr_reg;
  reg [HIST_ADDR_W-1:0] hist_base_reg;
  reg [HEAD_W-1:0] lag_reg;
  reg [3:0] lane_reg;
  reg [`SLEC_TAIL_W-1:0] block_reg;
  reg [WORD_W-1:0] word_reg;

  wire [CH_W-1:0] request_channel = index_reg[CH_W-1:0];
  wire [SL_W-1:0] request_slot = index_reg[SL_W-1:0];
  wire [WORD_W-1:0] request_word = element_reg[WORD_W+3:4];
  wire channel_ok = {1'b0, index_reg} < CHANNEL_LIMIT;
  wire slot_ok = {1'b0, index_reg} < SLOT_LIMIT;
  wire tap_ok = {1'b0, element_reg} < TAP_LIMIT;
  wire lag_ok = {1'b0, element_reg} < LAG_LIMIT;
  wire [HIST_ADDR_W-1:0] request_hist_base = ({{(HIST_ADDR_W - CH_W) {1'b0}}, request_channel} << HIST_SHIFT)
                                           + {{(HIST_ADDR_W - CH_W) {1'b0}}, request_channel};

  always @(posedge clk) begin
    if (busy_reg && !decoded_reg) begin
      channel_reg   <= request_channel;
      slot_reg      <= request_slot;
      coef_addr_reg <= {request_channel, request_word};
      bg_addr_reg   <= {request_slot, request_word[WORD_W-1:1]};
      hist_base_reg <= request_hist_base;
      lane_reg      <= element_reg[3:0];
      word_reg      <= request_word;
      block_reg     <= element_reg[10:6];
      lag_reg       <= lag_ok ? element_reg[HEAD_W+2:3] : {HEAD_W{1'b0}};
      target_reg    <= {TARGET_W{1'b0}};
      case (kind_reg)
        `SLEC_RB_FG: begin
          target_reg[TARGET_FG] <= 1'b1;
          static_ok_reg    <= channel_ok && tap_ok;
        end
        `SLEC_RB_PARK: begin
          target_reg[TARGET_PARK] <= 1'b1;
          static_ok_reg           <= channel_ok && tap_ok;
        end
        `SLEC_RB_BG: begin
          target_reg[TARGET_BG0] <= !request_word[0];
          target_reg[TARGET_BG1] <= request_word[0];
          static_ok_reg          <= slot_ok && tap_ok;
        end
        default: begin
          target_reg[TARGET_HIST] <= 1'b1;
          static_ok_reg           <= channel_ok && lag_ok;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  // History is not read during COMMIT, where fill counts run ahead of the
  // head until the pass ends.
  wire [TARGET_W-1:0] free_bits;
  wire [HEAD_W-1:0] hist_word;
  wire [FILL_W-1:0] channel_fill = fill_bits[channel_reg*FILL_W+:FILL_W];
  wire [`SLEC_TAIL_W-1:0] channel_tail = tail_bits[channel_reg*`SLEC_TAIL_W+:`SLEC_TAIL_W];
  wire [`SLEC_TAIL_W-1:0] slot_tail = bg_tail_bits[slot_reg*`SLEC_TAIL_W+:`SLEC_TAIL_W];
  reg dynamic_ok;

  assign free_bits[TARGET_FG] = fg_free;
  assign free_bits[TARGET_PARK] = park_free;
  assign free_bits[TARGET_HIST] = hist_free && (seq_phase != `SLEC_PHASE_COMMIT);
  assign free_bits[TARGET_BG0] = bg_free[0];
  assign free_bits[TARGET_BG1] = bg_free[1];

  assign issue = decoded_reg && !issued_reg && |(target_reg & free_bits);
  assign hist_word = (head >= lag_reg) ? head - lag_reg : head + HIST_WORDS_HEAD - lag_reg;

  always @(*) begin
    case (1'b1)
      target_reg[TARGET_FG]:   dynamic_ok = fgv_bits[channel_reg] && (block_reg < channel_tail);
      target_reg[TARGET_PARK]: dynamic_ok = parkv_bits[channel_reg] && (block_reg < channel_tail);
      target_reg[TARGET_HIST]: dynamic_ok = lag_reg < channel_fill;
      default:                 dynamic_ok = bgv_bits[slot_reg] && (block_reg < slot_tail);
    endcase
  end

  assign fg_ce = issue && target_reg[TARGET_FG];
  assign park_ce = issue && target_reg[TARGET_PARK];
  assign hist_ce = issue && target_reg[TARGET_HIST];
  assign bg_ce = {issue && target_reg[TARGET_BG1], issue && target_reg[TARGET_BG0]};
  assign coef_addr = coef_addr_reg;
  assign bg_addr = bg_addr_reg;
  assign hist_addr = hist_base_reg + {{(HIST_ADDR_W - HEAD_W) {1'b0}}, hist_word};

  // Read tags for the decoders and the error log
  assign read_ok = static_ok_reg && dynamic_ok;
  assign read_index = target_reg[TARGET_BG0] || target_reg[TARGET_BG1]
                    ? {{(9 - SL_W) {1'b0}}, slot_reg} : {{(9 - CH_W) {1'b0}}, channel_reg};
  assign read_word  = target_reg[TARGET_HIST] ? {{(`SLEC_ECC_WORD_W - HEAD_W) {1'b0}}, lag_reg}
                                              : {{(`SLEC_ECC_WORD_W - WORD_W) {1'b0}}, word_reg};

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  // The decoder of the target memory answers in stage 4. Its flags already
  // carry the validity of the read.
  reg                        good;
  reg                        error;
  reg  [`SLEC_RB_DATA_W-1:0] value;
  wire [                2:0] sample = ~lane_reg[2:0];

  // Coefficients and samples of 16 bits are sign-extended to 24
  always @(*) begin
    case (1'b1)
      target_reg[TARGET_FG]: begin
        good  = fg_good;
        error = fg_error;
        value = {{8{fg_data[lane_reg*16+15]}}, fg_data[lane_reg*16+:16]};
      end
      target_reg[TARGET_PARK]: begin
        good  = park_good;
        error = park_error;
        value = {{8{park_data[lane_reg*16+15]}}, park_data[lane_reg*16+:16]};
      end
      target_reg[TARGET_HIST]: begin
        good  = hist_good;
        error = hist_error;
        value = {{8{hist_data[sample*16+15]}}, hist_data[sample*16+:16]};
      end
      target_reg[TARGET_BG1]: begin
        good  = bg1_good;
        error = bg1_error;
        value = bg1_data[lane_reg*24+:24];
      end
      default: begin
        good  = bg0_good;
        error = bg0_error;
        value = bg0_data[lane_reg*24+:24];
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_rsp_valid <= 1'b0;
      rb_rsp_error <= 1'b0;
    end else begin
      rb_rsp_valid <= flight4_reg;
      rb_rsp_error <= flight4_reg && error;
    end
  end

  always @(posedge clk) begin
    if (flight4_reg) begin
      rb_rsp_data <= good ? value : {`SLEC_RB_DATA_W{1'b0}};
    end
  end

endmodule
