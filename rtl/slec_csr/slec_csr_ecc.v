// =============================================================================
// slec_csr_ecc.v
// Error correction registers and injection request
// =============================================================================

`include "slec_defs.vh"

module slec_csr_ecc #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_TAPS     = 1024,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [                  3:0] acc_sel,
    // verilator lint_off UNUSEDSIGNAL
    // Bits between the register fields are ignored on write
    input  wire [                 31:0] acc_wdata,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                         acc_commit,
    output reg                          acc_known,
    output reg                          acc_writable,
    output reg                          acc_value_bad,
    output reg  [                 31:0] acc_rdata,
    output wire [`SLEC_ECC_SCRUB_W-1:0] ecc_scrub_words,
    output wire                         ecc_clear_valid,
    output wire [   `SLEC_ECC_MEMS-1:0] ecc_clear_mask,
    output wire                         inject_valid,
    output wire [  `SLEC_ECC_MEM_W-1:0] inject_mem,
    output wire [    `SLEC_TUSER_W-1:0] inject_index,
    output wire [ `SLEC_ECC_WORD_W-1:0] inject_word,
    output wire [  `SLEC_ECC_BIT_W-1:0] inject_first,
    output wire                         inject_first_en,
    output wire [  `SLEC_ECC_BIT_W-1:0] inject_second,
    output wire                         inject_second_en,
    input  wire                         inject_done,
    input  wire [`SLEC_ECC_MEMS*32-1:0] ecc_count,
    input  wire [`SLEC_ECC_MEMS*32-1:0] ecc_capture
);

  // -------------------------------------------------------------------------
  // Constants
  // -------------------------------------------------------------------------
  localparam SEL_SCRUB = 4'd2;
  localparam SEL_CLEAR = 4'd3;
  localparam SEL_ADDR = 4'd4;
  localparam SEL_BITS = 4'd5;
  localparam SEL_CTRL = 4'd6;
  localparam BANK_COUNT = 2'd2;
  localparam BANK_CAPTURE = 2'd3;

  localparam INDEX_W = `SLEC_TUSER_W;
  localparam WORD_W = `SLEC_ECC_WORD_W;
  localparam BIT_W = `SLEC_ECC_BIT_W;

  localparam CODE_WORDS = NUM_TAPS / 16;
  localparam HIST_WORDS = NUM_TAPS / 8 + 1;
  localparam [INDEX_W:0] CHANNEL_COUNT = NUM_CHANNELS[INDEX_W:0];
  localparam [INDEX_W:0] SLOT_COUNT = NUM_SLOTS[INDEX_W:0];
  localparam [WORD_W:0] CODE_WORD_COUNT = CODE_WORDS[WORD_W:0];
  localparam [WORD_W:0] HIST_WORD_COUNT = HIST_WORDS[WORD_W:0];
  localparam [BIT_W:0] FG_BITS = `SLEC_FG_STORED_W;
  localparam [BIT_W:0] BG_BITS = `SLEC_BG_STORED_W;
  localparam [BIT_W:0] HIST_BITS = `SLEC_HIST_STORED_W;

  // -------------------------------------------------------------------------
  // Plain registers
  // -------------------------------------------------------------------------
  reg  [`SLEC_ECC_SCRUB_W-1:0] scrub_words_reg;
  reg  [  `SLEC_ECC_MEM_W-1:0] target_mem_reg;
  reg  [          INDEX_W-1:0] target_index_reg;
  reg  [           WORD_W-1:0] target_word_reg;
  reg  [            BIT_W-1:0] target_first_reg;
  reg                          target_first_en_reg;
  reg  [            BIT_W-1:0] target_second_reg;
  reg                          target_second_en_reg;

  wire                         write_scrub = acc_commit && (acc_sel == SEL_SCRUB);
  wire                         write_clear = acc_commit && (acc_sel == SEL_CLEAR);
  wire                         write_addr = acc_commit && (acc_sel == SEL_ADDR);
  wire                         write_bits = acc_commit && (acc_sel == SEL_BITS);
  wire                         write_start = acc_commit && (acc_sel == SEL_CTRL) && acc_wdata[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_words_reg      <= `SLEC_ECC_SCRUB_RESET;
      target_mem_reg       <= `SLEC_ECC_MEM_FG;
      target_index_reg     <= {INDEX_W{1'b0}};
      target_word_reg      <= {WORD_W{1'b0}};
      target_first_reg     <= {BIT_W{1'b0}};
      target_first_en_reg  <= 1'b0;
      target_second_reg    <= {BIT_W{1'b0}};
      target_second_en_reg <= 1'b0;
    end else begin
      if (write_scrub) begin
        scrub_words_reg <= acc_wdata[`SLEC_ECC_SCRUB_W-1:0];
      end
      if (write_addr) begin
        target_mem_reg   <= acc_wdata[31:30];
        target_index_reg <= acc_wdata[24:16];
        target_word_reg  <= acc_wdata[7:0];
      end
      if (write_bits) begin
        target_first_reg     <= acc_wdata[8:0];
        target_first_en_reg  <= acc_wdata[15];
        target_second_reg    <= acc_wdata[24:16];
        target_second_en_reg <= acc_wdata[31];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Target range check
  // -------------------------------------------------------------------------
  reg [INDEX_W:0] index_limit;
  reg [ WORD_W:0] word_limit;
  reg [  BIT_W:0] bit_limit;

  always @(*) begin
    case (target_mem_reg)
      `SLEC_ECC_MEM_BG: begin
        index_limit = SLOT_COUNT;
        word_limit  = CODE_WORD_COUNT;
        bit_limit   = BG_BITS;
      end
      `SLEC_ECC_MEM_HIST: begin
        index_limit = CHANNEL_COUNT;
        word_limit  = HIST_WORD_COUNT;
        bit_limit   = HIST_BITS;
      end
      default: begin
        index_limit = CHANNEL_COUNT;
        word_limit  = CODE_WORD_COUNT;
        bit_limit   = FG_BITS;
      end
    endcase
  end

  wire target_bad = ({1'b0, target_index_reg} >= index_limit) ||
        ({1'b0, target_word_reg} >= word_limit) ||
        (target_first_en_reg && ({1'b0, target_first_reg} >= bit_limit)) ||
        (target_second_en_reg && ({1'b0, target_second_reg} >= bit_limit));

  // -------------------------------------------------------------------------
  // Injection request
  // -------------------------------------------------------------------------
  reg busy_reg;
  reg [`SLEC_ECC_MEM_W-1:0] inject_mem_reg;
  reg [INDEX_W-1:0] inject_index_reg;
  reg [WORD_W-1:0] inject_word_reg;
  reg [BIT_W-1:0] inject_first_reg;
  reg inject_first_en_reg;
  reg [BIT_W-1:0] inject_second_reg;
  reg inject_second_en_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
    end else if (write_start) begin
      busy_reg <= 1'b1;
    end else if (inject_done) begin
      busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      inject_mem_reg       <= `SLEC_ECC_MEM_FG;
      inject_index_reg     <= {INDEX_W{1'b0}};
      inject_word_reg      <= {WORD_W{1'b0}};
      inject_first_reg     <= {BIT_W{1'b0}};
      inject_first_en_reg  <= 1'b0;
      inject_second_reg    <= {BIT_W{1'b0}};
      inject_second_en_reg <= 1'b0;
    end else if (write_start) begin
      inject_mem_reg       <= target_mem_reg;
      inject_index_reg     <= target_index_reg;
      inject_word_reg      <= target_word_reg;
      inject_first_reg     <= target_first_reg;
      inject_first_en_reg  <= target_first_en_reg;
      inject_second_reg    <= target_second_reg;
      inject_second_en_reg <= target_second_en_reg;
    end
  end

  assign inject_valid     = busy_reg;
  assign inject_mem       = inject_mem_reg;
  assign inject_index     = inject_index_reg;
  assign inject_word      = inject_word_reg;
  assign inject_first     = inject_first_reg;
  assign inject_first_en  = inject_first_en_reg;
  assign inject_second    = inject_second_reg;
  assign inject_second_en = inject_second_en_reg;

  // -------------------------------------------------------------------------
  // Log clear pulse
  // -------------------------------------------------------------------------
  reg                      clear_valid_reg;
  reg [`SLEC_ECC_MEMS-1:0] clear_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_valid_reg <= 1'b0;
      clear_mask_reg  <= {`SLEC_ECC_MEMS{1'b0}};
    end else begin
      clear_valid_reg <= write_clear;
      clear_mask_reg  <= write_clear ? acc_wdata[`SLEC_ECC_MEMS-1:0] : {`SLEC_ECC_MEMS{1'b0}};
    end
  end

  assign ecc_scrub_words = scrub_words_reg;
  assign ecc_clear_valid = clear_valid_reg;
  assign ecc_clear_mask  = clear_mask_reg;

  // -------------------------------------------------------------------------
  // Register decode
  // -------------------------------------------------------------------------
  // ECC_COUNT and ECC_CAPTURE are read from the log ports as they stand in
  // the decode cycle, with no copy in this unit.
  wire [`SLEC_ECC_MEM_W-1:0] log_mem = acc_sel[1:0];
  wire [1:0] log_bank = acc_sel[3:2];

  always @(*) begin
    acc_known     = 1'b1;
    acc_writable  = 1'b0;
    acc_value_bad = 1'b0;
    acc_rdata     = 32'd0;
    if (log_bank == BANK_COUNT) begin
      acc_rdata = ecc_count[log_mem*32+:32];
    end else if (log_bank == BANK_CAPTURE) begin
      acc_rdata = ecc_capture[log_mem*32+:32];
    end else begin
      case (acc_sel)
        SEL_SCRUB: begin
          acc_writable = 1'b1;
          acc_rdata    = {{(32 - `SLEC_ECC_SCRUB_W) {1'b0}}, scrub_words_reg};
        end
        SEL_CLEAR: acc_writable = 1'b1;
        SEL_ADDR: begin
          acc_writable = 1'b1;
          acc_rdata = {target_mem_reg, 5'd0, target_index_reg, 8'd0, target_word_reg};
        end
        SEL_BITS: begin
          acc_writable = 1'b1;
          acc_rdata = {
            target_second_en_reg,
            6'd0,
            target_second_reg,
            target_first_en_reg,
            6'd0,
            target_first_reg
          };
        end
        SEL_CTRL: begin
          acc_writable  = 1'b1;
          acc_value_bad = acc_wdata[0] && (busy_reg || target_bad);
          acc_rdata     = {31'd0, busy_reg};
        end
        default:   acc_known = 1'b0;
      endcase
    end
  end

endmodule
