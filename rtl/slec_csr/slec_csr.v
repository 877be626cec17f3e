// =============================================================================
// slec_csr.v
// APB registers, configuration passes and statistics
// =============================================================================

`include "slec_defs.vh"

module slec_csr #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_TAPS     = 1024,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter NUM_GROUPS   = 8,
    parameter TONE_EN      = 1,
    parameter CNG_EN       = 1,
    parameter IPNLMS_EN    = 1,
    parameter FRAME_INIT   = 450000,
    parameter QUANTUM_INIT = 256,
    parameter CH_W         = $clog2(NUM_CHANNELS)
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [    `SLEC_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire                            s_apb_psel,
    input  wire                            s_apb_penable,
    input  wire                            s_apb_pwrite,
    input  wire [                    31:0] s_apb_pwdata,
    input  wire [                     3:0] s_apb_pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // Protection attributes carry no meaning for this block
    input  wire [                     2:0] s_apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output wire                            s_apb_pready,
    output wire [                    31:0] s_apb_prdata,
    output wire                            s_apb_pslverr,
    output wire                            irq,
    output wire                            init_valid,
    output wire [                CH_W-1:0] init_index,
    output wire                            init_busy,
    output wire [`SLEC_FRAME_CYCLES_W-1:0] frame_cycles,
    output wire [     `SLEC_QUANTUM_W-1:0] quantum_frames,
    output wire [        NUM_GROUPS*9-1:0] group_reserve,
    output wire [                    31:0] tone_frequency,
    output wire [                    31:0] tone_release,
    input  wire                            seq_rx_start,
    input  wire [        `SLEC_BANK_W-1:0] seq_rx_rin_bank,
    input  wire                            seq_apply_start,
    input  wire [        `SLEC_BANK_W-1:0] seq_apply_rin_bank,
    input  wire [       `SLEC_PHASE_W-1:0] seq_phase,
    input  wire                            seq_pending,
    input  wire                            seq_overrun,
    input  wire                            seq_lost,
    output wire                            rxcfg_valid,
    output wire [                CH_W-1:0] rxcfg_channel,
    output wire                            rxcfg_enable,
    output wire [         `SLEC_LAW_W-1:0] rxcfg_law,
    output wire                            rxcfg_hpf,
    output wire                            rxcfg_new_call,
    output wire                            rxcfg_last,
    output wire                            apply_valid,
    output wire [                CH_W-1:0] apply_channel,
    output wire [         `SLEC_CFG_W-1:0] apply_cfg,
    output wire                            apply_new_call,
    output wire                            apply_tail_change,
    output wire                            apply_last,
    output wire                            apply_done,
    input  wire                            ev_valid,
    output wire                            ev_ready,
    input  wire [       `SLEC_TUSER_W-1:0] ev_channel,
    input  wire                            ev_stream,
    input  wire [          `SLEC_EV_W-1:0] ev_code,
    input  wire                            stat_valid,
    output wire                            stat_ready,
    input  wire [                CH_W-1:0] stat_channel,
    input  wire [     `SLEC_STAT_ID_W-1:0] stat_id,
    input  wire [                    31:0] stat_value,
    input  wire                            xfer_stat_valid,
    output wire                            xfer_stat_ready,
    input  wire [                CH_W-1:0] xfer_stat_channel,
    input  wire [     `SLEC_STAT_ID_W-1:0] xfer_stat_id,
    input  wire [                    31:0] xfer_stat_value,
    input  wire                            mem_stat_valid,
    output wire                            mem_stat_ready,
    input  wire [                CH_W-1:0] mem_stat_channel,
    input  wire [     `SLEC_STAT_ID_W-1:0] mem_stat_id,
    input  wire [                    31:0] mem_stat_value,
    input  wire                            dtd_stat_valid,
    output wire                            dtd_stat_ready,
    input  wire [                CH_W-1:0] dtd_stat_channel,
    input  wire [     `SLEC_STAT_ID_W-1:0] dtd_stat_id,
    input  wire [                    31:0] dtd_stat_value,
    input  wire                            nlp_stat_valid,
    output wire                            nlp_stat_ready,
    input  wire [                CH_W-1:0] nlp_stat_channel,
    input  wire [     `SLEC_STAT_ID_W-1:0] nlp_stat_id,
    input  wire [                    31:0] nlp_stat_value,
    input  wire                            tone_stat_valid,
    output wire                            tone_stat_ready,
    input  wire [                CH_W-1:0] tone_stat_channel,
    input  wire [     `SLEC_STAT_ID_W-1:0] tone_stat_id,
    input  wire [                    31:0] tone_stat_value,
    output wire                            rb_req_valid,
    input  wire                            rb_req_ready,
    output wire [     `SLEC_RB_KIND_W-1:0] rb_req_kind,
    output wire [       `SLEC_TUSER_W-1:0] rb_req_index,
    output wire [     `SLEC_RB_ELEM_W-1:0] rb_req_element,
    input  wire                            rb_rsp_valid,
    input  wire [     `SLEC_RB_DATA_W-1:0] rb_rsp_data,
    input  wire                            rb_rsp_error,
    output wire [   `SLEC_ECC_SCRUB_W-1:0] ecc_scrub_words,
    output wire                            ecc_clear_valid,
    output wire [      `SLEC_ECC_MEMS-1:0] ecc_clear_mask,
    output wire                            inject_valid,
    output wire [     `SLEC_ECC_MEM_W-1:0] inject_mem,
    output wire [       `SLEC_TUSER_W-1:0] inject_index,
    output wire [    `SLEC_ECC_WORD_W-1:0] inject_word,
    output wire [     `SLEC_ECC_BIT_W-1:0] inject_first,
    output wire                            inject_first_en,
    output wire [     `SLEC_ECC_BIT_W-1:0] inject_second,
    output wire                            inject_second_en,
    input  wire                            inject_done,
    input  wire [   `SLEC_ECC_MEMS*32-1:0] ecc_count,
    input  wire [   `SLEC_ECC_MEMS*32-1:0] ecc_capture,
    input  wire                            ecc_corrected,
    input  wire                            ecc_uncorrectable
);

  // -------------------------------------------------------------------------
  // Reset stage
  // -------------------------------------------------------------------------
  localparam RESET_UNIT = 0;
  localparam RESET_CFG = 1;
  localparam RESET_STATS = 2;
  localparam RESET_EVENTS = 3;
  localparam RESET_COPIES = 4;

  wire [RESET_COPIES-1:0] rst_n_local;

  slec_reset_stage #(
      .COPIES(RESET_COPIES)
  ) u_reset_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_n_local(rst_n_local)
  );

  // -------------------------------------------------------------------------
  // Constants
  // -------------------------------------------------------------------------
  localparam NT = NUM_TAPS / `SLEC_TAIL_BLOCK;
  localparam HIST_ELEMENTS = NUM_TAPS + `SLEC_FRAME_SAMPLES;
  localparam RESERVE_W = 9;
  localparam SUM_W = RESERVE_W + 4;
  localparam GROUP_SEL_W = 3;
  localparam [SUM_W-1:0] SLOT_LIMIT = NUM_SLOTS[SUM_W-1:0];
  localparam TERM_W = RESERVE_W + 1;
  localparam COUNT_W = TERM_W;
  localparam PAIRS = (NUM_GROUPS + 1) / 2;
  localparam PAIR_W = TERM_W + 1;
  localparam SHARE_W = TERM_W + 3;
  localparam SHARE_LIMIT_VALUE = 2 * NUM_SLOTS;
  localparam [SHARE_W-1:0] SHARE_LIMIT = SHARE_LIMIT_VALUE[SHARE_W-1:0];

  localparam [31:0] BUILD_VALUE = NUM_CHANNELS | (NT << 16) | ((TONE_EN != 0 ? 1 : 0) << 24) |
        ((CNG_EN != 0 ? 1 : 0) << 25) | ((IPNLMS_EN != 0 ? 1 : 0) << 26);
  localparam [3:0] GROUP_COUNT = NUM_GROUPS[3:0];
  localparam [`SLEC_TAIL_W-1:0] TAIL_MAX = NT[`SLEC_TAIL_W-1:0];
  localparam [`SLEC_TUSER_W:0] CHANNEL_COUNT = NUM_CHANNELS[`SLEC_TUSER_W:0];
  localparam [`SLEC_TUSER_W:0] SLOT_COUNT = NUM_SLOTS[`SLEC_TUSER_W:0];
  localparam [`SLEC_RB_ELEM_W:0] TAP_LIMIT = NUM_TAPS[`SLEC_RB_ELEM_W:0];
  localparam [`SLEC_RB_ELEM_W:0] HIST_LIMIT = HIST_ELEMENTS[`SLEC_RB_ELEM_W:0];
  localparam [31:0] SLOTS_VALUE = NUM_SLOTS | (NUM_GROUPS << 16);

  localparam REGION_GLOBAL = 2'd0;
  localparam REGION_CONFIG = 2'd1;
  localparam REGION_STATS = 2'd2;
  localparam REGION_STATS2 = 2'd3;

  localparam REG_CTRL = 3'd0;
  localparam REG_XFER = 3'd2;
  localparam REG_CMD = 3'd4;
  localparam REG_ERRORS = 3'd6;
  localparam REG_NEAR_CLIPPED = 3'd2;

  // Statistics sources, in round-robin order
  localparam SOURCES = 6;
  localparam SRC_W = 3;
  localparam SRC_SCHED = 3'd0;
  localparam SRC_XFER = 3'd1;
  localparam SRC_MEM = 3'd2;
  localparam SRC_DETECT = 3'd3;
  localparam SRC_NLP = 3'd4;
  localparam SRC_TONE = 3'd5;

  localparam STATE_W = `SLEC_STATE_TONE_DISABLED + 1;
  localparam [31:0] MASK_SCHED = `SLEC_STATE_MASK_SCHED;
  localparam [31:0] MASK_XFER = `SLEC_STATE_MASK_XFER;
  localparam [31:0] MASK_MEM = `SLEC_STATE_MASK_MEM;
  localparam [31:0] MASK_DETECT = `SLEC_STATE_MASK_DETECT;
  localparam [31:0] MASK_NLP = `SLEC_STATE_MASK_NLP;
  localparam [31:0] MASK_TONE = `SLEC_STATE_MASK_TONE;

  localparam STATE_IDLE = 3'd0;
  localparam STATE_DECODE = 3'd1;
  localparam STATE_CONFIG = 3'd2;
  localparam STATE_STATS = 3'd3;
  localparam STATE_RB_REQ = 3'd4;
  localparam STATE_RB_RSP = 3'd5;
  localparam STATE_CHECK = 3'd6;
  localparam STATE_FETCH = 3'd7;

  // Transfer rule: span code (D + 1) x 2^MSEL, span H = code x 8 frames
  localparam MSEL_W = 2;
  localparam D_W = 4;
  localparam SPAN_CODE_W = 8;
  localparam SPAN_SHIFT = 3;
  localparam SPAN_W = SPAN_CODE_W + SPAN_SHIFT;
  localparam SPAN_COUNT_W = CH_W + 1;
  localparam [D_W:0] D_STEP = 1;

  // -------------------------------------------------------------------------
  // Submodule connections
  // -------------------------------------------------------------------------
  wire cfg_acc_valid;
  wire cfg_acc_grant;
  wire cfg_idle;
  wire [NUM_GROUPS*RESERVE_W-1:0] reserve_applied;
  wire cfg_rdata_valid;
  wire [31:0] cfg_rdata;
  wire stats_acc_valid;
  wire stats_acc_clear;
  wire stats_done;
  wire [31:0] stats_rdata;
  wire event_room;
  wire update_event_valid;
  wire [CH_W-1:0] update_event_channel;
  wire [3:0] update_event_mask;
  wire irq_clear;
  wire irq_enable_write;
  wire event_pop;
  wire event_status_read;
  wire [`SLEC_IRQ_W-1:0] irq_status;
  wire [`SLEC_IRQ_W-1:0] irq_enable;
  wire [31:0] event_head;
  wire [31:0] event_status;
  wire [31:0] overrun_count;
  wire [31:0] lost_count;
  wire [31:0] range_count;
  wire ecc_known;
  wire ecc_writable;
  wire ecc_value_bad;
  wire [31:0] ecc_rdata;

  // -------------------------------------------------------------------------
  // APB request capture
  // -------------------------------------------------------------------------
  reg [2:0] state_reg;
  reg [`SLEC_APB_ADDR_W-1:0] req_addr_reg;
  reg req_write_reg;
  reg [31:0] req_wdata_reg;
  reg [3:0] req_strb_reg;
  reg cfg_granted_reg;
  reg pready_reg;
  reg [31:0] prdata_reg;
  reg pslverr_reg;

  wire launch = s_apb_psel && s_apb_penable && (state_reg == STATE_IDLE) && !pready_reg &&
        !init_busy;

  always @(posedge clk) begin
    if (launch) begin
      req_addr_reg  <= s_apb_paddr;
      req_write_reg <= s_apb_pwrite;
      req_wdata_reg <= s_apb_pwdata;
      req_strb_reg  <= s_apb_pstrb;
    end
  end

  // -------------------------------------------------------------------------
  // Address decode
  // -------------------------------------------------------------------------
  wire [1:0] region = req_addr_reg[17:16];
  wire [10:0] channel_field = req_addr_reg[15:5];
  wire [2:0] reg_sel = req_addr_reg[4:2];
  wire [CH_W-1:0] req_channel = channel_field[CH_W-1:0];
  wire aligned = (req_addr_reg[1:0] == 2'd0);
  wire channel_ok = (channel_field[10:CH_W] == 0);
  wire strobe_bad = req_write_reg && (req_strb_reg != 4'hF);
  wire [15:0] offset = req_addr_reg[15:0];
  wire group_hit = (offset[15:5] == 11'd2);
  wire [GROUP_SEL_W-1:0] group_sel = offset[4:2];
  wire group_ok = ({1'b0, group_sel} < GROUP_COUNT);
  wire ecc_hit = (offset[15:6] == 10'd2) && (offset[5:3] != 3'd0);

  // Field checks of channel writes
  wire [`SLEC_LAW_W-1:0] write_law = req_wdata_reg[2:1];
  wire [2:0] write_group = req_wdata_reg[14:12];
  wire [`SLEC_TAIL_W-1:0] write_tail = req_wdata_reg[20:16];
  wire [MSEL_W-1:0] write_msel = req_wdata_reg[17:16];
  wire [D_W-1:0] write_d = req_wdata_reg[23:20];
  wire ctrl_bad = (write_law == 2'd3) || (write_tail == 0) || (write_tail > TAIL_MAX) ||
        ({1'b0, write_group} >= GROUP_COUNT);
  wire xfer_bad = (write_d == {D_W{1'b0}});
  wire command_new_call = req_wdata_reg[0];
  wire command_clear = req_wdata_reg[1];

  // Group reservations
  reg [NUM_GROUPS*RESERVE_W-1:0] reserve_reg;
  reg [SUM_W-1:0] reserve_sum_reg;
  wire [         RESERVE_W-1:0] reserve_old = group_ok ?
        reserve_reg[group_sel*RESERVE_W+:RESERVE_W] : {RESERVE_W{1'b0}};
  wire [RESERVE_W-1:0] reserve_new = req_wdata_reg[RESERVE_W-1:0];
  wire [SUM_W-1:0] reserve_sum_next = reserve_sum_reg - {4'd0, reserve_old} + {4'd0, reserve_new};
  wire reserve_bad = !group_ok || (reserve_sum_next > SLOT_LIMIT);

  // Writes that go through the sharing and transfer checks
  wire ctrl_write = (region == REGION_CONFIG) && (reg_sel == REG_CTRL) && req_write_reg;
  wire xfer_write = (region == REGION_CONFIG) && (reg_sel == REG_XFER) && req_write_reg;
  wire rule_write = ctrl_write || xfer_write;
  wire reserve_write = (region == REGION_GLOBAL) && group_hit && req_write_reg;
  wire quantum_write = (region == REGION_GLOBAL) && ({2'd0, offset} == `SLEC_REG_QUANTUM) &&
        req_write_reg;

  // Readback window
  reg [`SLEC_RB_KIND_W-1:0] rb_kind_reg;
  reg [`SLEC_TUSER_W-1:0] rb_index_reg;
  reg [`SLEC_RB_ELEM_W-1:0] rb_element_reg;
  wire rb_index_ok = (rb_kind_reg == `SLEC_RB_BG) ? ({1'b0, rb_index_reg} < SLOT_COUNT) :
        ({1'b0, rb_index_reg} < CHANNEL_COUNT);
  wire rb_element_ok = (rb_kind_reg == `SLEC_RB_HIST) ? ({1'b0, rb_element_reg} < HIST_LIMIT) :
        ({1'b0, rb_element_reg} < TAP_LIMIT);

  // -------------------------------------------------------------------------
  // Global register decode
  // -------------------------------------------------------------------------
  reg [`SLEC_FRAME_CYCLES_W-1:0] frame_cycles_reg;
  reg [`SLEC_QUANTUM_W-1:0] quantum_reg;
  reg [31:0] tone_frequency_reg;
  reg [31:0] tone_release_reg;

  reg global_known;
  reg global_writable;
  reg global_value_bad;
  reg [31:0] global_rdata;

  always @(*) begin
    global_known     = 1'b1;
    global_writable  = 1'b0;
    global_value_bad = 1'b0;
    global_rdata     = 32'd0;
    if (group_hit) begin
      global_writable  = 1'b1;
      global_value_bad = reserve_bad;
      global_rdata     = {{(32 - RESERVE_W) {1'b0}}, reserve_old};
    end else if (ecc_hit) begin
      global_known     = ecc_known;
      global_writable  = ecc_writable;
      global_value_bad = ecc_value_bad;
      global_rdata     = ecc_rdata;
    end else if (offset[15:8] != 8'd0) begin
      global_known = 1'b0;
    end else begin
      case ({
        2'd0, offset
      })
        `SLEC_REG_ID:            global_rdata = `SLEC_ID_VALUE;
        `SLEC_REG_BUILD:         global_rdata = BUILD_VALUE;
        `SLEC_REG_SLOTS:         global_rdata = SLOTS_VALUE;
        `SLEC_REG_FRAME_CYCLES: begin
          global_writable = 1'b1;
          global_value_bad = (req_wdata_reg[`SLEC_FRAME_CYCLES_W-1:0] < `SLEC_FRAME_CYCLES_MIN);
          global_rdata = {{(32 - `SLEC_FRAME_CYCLES_W) {1'b0}}, frame_cycles_reg};
        end
        `SLEC_REG_QUANTUM: begin
          global_writable  = 1'b1;
          global_value_bad = (req_wdata_reg[`SLEC_QUANTUM_W-1:0] == 0);
          global_rdata     = {{(32 - `SLEC_QUANTUM_W) {1'b0}}, quantum_reg};
        end
        `SLEC_REG_STATUS:        global_rdata = {29'd0, seq_pending, seq_phase};
        `SLEC_REG_IRQ_STATUS: begin
          global_writable = 1'b1;
          global_rdata    = {{(32 - `SLEC_IRQ_W) {1'b0}}, irq_status};
        end
        `SLEC_REG_IRQ_ENABLE: begin
          global_writable = 1'b1;
          global_rdata    = {{(32 - `SLEC_IRQ_W) {1'b0}}, irq_enable};
        end
        `SLEC_REG_EVENT:         global_rdata = event_head;
        `SLEC_REG_EVENT_STATUS:  global_rdata = event_status;
        `SLEC_REG_OVERRUN_COUNT: global_rdata = overrun_count;
        `SLEC_REG_LOST_COUNT:    global_rdata = lost_count;
        `SLEC_REG_RANGE_COUNT:   global_rdata = range_count;
        `SLEC_REG_TONE_FREQ: begin
          global_writable = 1'b1;
          global_rdata    = tone_frequency_reg;
        end
        `SLEC_REG_TONE_RELEASE: begin
          global_writable = 1'b1;
          global_rdata    = tone_release_reg;
        end
        `SLEC_REG_RB_ADDR: begin
          global_writable = 1'b1;
          global_rdata    = {rb_kind_reg, 5'd0, rb_index_reg, 5'd0, rb_element_reg};
        end
        `SLEC_REG_RB_DATA:       global_rdata = 32'd0;
        default:                 global_known = 1'b0;
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Access outcome
  // -------------------------------------------------------------------------
  wire decode = (state_reg == STATE_DECODE);
  wire global_region = (region == REGION_GLOBAL);
  wire config_region = (region == REGION_CONFIG);
  wire stats_region = (region == REGION_STATS);
  wire stats2_region = (region == REGION_STATS2);
  wire is_rb_data = global_region && ({2'd0, offset} == `SLEC_REG_RB_DATA);

  reg  access_error;

  always @(*) begin
    if (!aligned || strobe_bad) begin
      access_error = 1'b1;
    end else if (global_region) begin
      access_error = !global_known ||
                (req_write_reg && (!global_writable || global_value_bad)) ||
                (is_rb_data && !req_write_reg && !(rb_index_ok && rb_element_ok));
    end else if (config_region) begin
      access_error = !channel_ok || (req_write_reg && (reg_sel == REG_CTRL) && ctrl_bad) ||
                (req_write_reg && (reg_sel == REG_XFER) && xfer_bad);
    end else if (stats_region) begin
      access_error = !channel_ok || (reg_sel > REG_ERRORS) || req_write_reg;
    end else begin
      access_error = !channel_ok || (reg_sel > REG_NEAR_CLIPPED) || req_write_reg;
    end
  end

  wire global_write = decode && !access_error && global_region && req_write_reg;
  wire global_read = decode && !access_error && global_region && !req_write_reg;
  wire config_command = config_region && (reg_sel == REG_CMD);
  wire go_config = !access_error && config_region &&
        (config_command ? (req_write_reg && command_new_call) : 1'b1);
  wire go_clear = !access_error && config_command && req_write_reg && command_clear;
  wire go_stats = !access_error && (stats_region || stats2_region);
  wire go_readback = !access_error && is_rb_data && !req_write_reg;
  wire go_check = !access_error && (reserve_write || quantum_write);

  assign irq_clear         = global_write && ({2'd0, offset} == `SLEC_REG_IRQ_STATUS);
  assign irq_enable_write  = global_write && ({2'd0, offset} == `SLEC_REG_IRQ_ENABLE);
  assign event_pop         = global_read && ({2'd0, offset} == `SLEC_REG_EVENT);
  assign event_status_read = global_read && ({2'd0, offset} == `SLEC_REG_EVENT_STATUS);

  // -------------------------------------------------------------------------
  // Group sharing check
  // -------------------------------------------------------------------------
  // A CH_CTRL or CH_XFER write reads the old shadow CH_CTRL and then the shadow
  // CH_XFER of its channel through the normal access grant before it writes,
  // and a pass can run between the grants. The old words stay valid because
  // only these writes and the init stream write CTRL and XFER.
  reg check_start;
  reg checked_reg;
  reg old_enable_reg;
  reg [GROUP_SEL_W-1:0] old_group_reg;
  reg [3:0] check_stage_reg;
  reg check_held_reg;
  reg [NUM_GROUPS*COUNT_W-1:0] enabled_count_reg;
  wire [NUM_GROUPS*COUNT_W-1:0] count_next;
  wire [2*PAIRS*TERM_W-1:0] share_term;
  reg [2*PAIRS*TERM_W-1:0] share_term_reg;
  reg [PAIRS*PAIR_W-1:0] pair_sum_reg;
  reg [SHARE_W-1:0] share_total;
  reg share_bad_reg;
  reg span_bad_reg;

  wire new_enable = req_wdata_reg[0];
  wire fetch_pending = rule_write && !checked_reg;
  wire ctrl_read_done = (state_reg == STATE_CONFIG) && fetch_pending && cfg_rdata_valid;
  wire xfer_read_done = (state_reg == STATE_FETCH) && cfg_rdata_valid;
  wire ctrl_commit = (state_reg == STATE_CONFIG) && ctrl_write && checked_reg && cfg_acc_grant;
  wire xfer_commit = (state_reg == STATE_CONFIG) && xfer_write && checked_reg && cfg_acc_grant;
  wire rule_commit = ctrl_commit || xfer_commit;
  wire check_done = check_stage_reg[3] || check_held_reg;
  wire share_refused = share_bad_reg && (ctrl_write || reserve_write);
  wire check_refused = share_refused || span_bad_reg;

  // A reservation lands only between configuration passes, as CH_CTRL writes
  // do, so that the reception pass takes it with the same shadow state.
  wire reserve_commit = (state_reg == STATE_CHECK) && check_done && !check_refused &&
        reserve_write && cfg_idle;
  wire quantum_commit = (state_reg == STATE_CHECK) && check_done && !check_refused && quantum_write;

  // Candidate counts and terms
  genvar group_index;
  generate
    for (group_index = 0; group_index < 2 * PAIRS; group_index = group_index + 1) begin : g_group
      if (group_index < NUM_GROUPS) begin : g_used
        localparam [GROUP_SEL_W-1:0] GROUP = group_index;

        wire [COUNT_W-1:0] count = enabled_count_reg[group_index*COUNT_W+:COUNT_W];
        wire joins = ctrl_write && new_enable && (write_group == GROUP);
        wire leaves = ctrl_write && old_enable_reg && (old_group_reg == GROUP);
        wire [COUNT_W-1:0] count_candidate = count + {{(COUNT_W - 1) {1'b0}}, joins} -
              {{(COUNT_W - 1) {1'b0}}, leaves};
        wire [RESERVE_W-1:0] reserve_candidate = (reserve_write && (group_sel == GROUP)) ?
              reserve_new : reserve_reg[group_index*RESERVE_W+:RESERVE_W];
        wire [TERM_W-1:0] reserve_doubled = {reserve_candidate, 1'b0};

        assign count_next[group_index*COUNT_W+:COUNT_W] = count_candidate;
        assign share_term[group_index*TERM_W+:TERM_W] = (reserve_doubled > count_candidate) ?
              reserve_doubled : count_candidate;
      end else begin : g_pad
        assign share_term[group_index*TERM_W+:TERM_W] = {TERM_W{1'b0}};
      end
    end
  endgenerate

  // Pair sums, then total and compare
  integer pair;

  always @(*) begin
    share_total = {SHARE_W{1'b0}};
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      share_total = share_total + {{(SHARE_W - PAIR_W) {1'b0}}, pair_sum_reg[pair*PAIR_W+:PAIR_W]};
    end
  end

  genvar pair_index;
  generate
    for (pair_index = 0; pair_index < PAIRS; pair_index = pair_index + 1) begin : g_pair
      always @(posedge clk) begin
        pair_sum_reg[pair_index*PAIR_W+:PAIR_W] <=
            {1'b0, share_term_reg[2*pair_index*TERM_W+:TERM_W]} +
            {1'b0, share_term_reg[(2*pair_index+1)*TERM_W+:TERM_W]};
      end
    end
  endgenerate

  always @(posedge clk) begin
    share_term_reg <= share_term;
    share_bad_reg  <= (share_total > SHARE_LIMIT);
    if (ctrl_read_done) begin
      old_enable_reg <= cfg_rdata[0];
      old_group_reg  <= cfg_rdata[14:12];
    end
  end

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      check_stage_reg   <= 4'd0;
      checked_reg       <= 1'b0;
      enabled_count_reg <= {(NUM_GROUPS * COUNT_W) {1'b0}};
    end else begin
      check_stage_reg <= {check_stage_reg[2:0], check_start};
      if (launch) begin
        checked_reg <= 1'b0;
      end else if (state_reg == STATE_CHECK) begin
        checked_reg <= 1'b1;
      end
      if (init_busy) begin
        enabled_count_reg <= {(NUM_GROUPS * COUNT_W) {1'b0}};
      end else if (ctrl_commit) begin
        enabled_count_reg <= count_next;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Transfer rule check
  // -------------------------------------------------------------------------
  // The span H = (D + 1) x M / 8 frames of a channel is kept as its code
  // (D + 1) x 2^MSEL, so H = code x 8. A checked write is refused when the
  // span it leaves enabled, or for QUANTUM the largest enabled span, exceeds
  // the limit. The check runs beside the sharing check, from registers that
  // hold through CHECK, in two stages.
  reg [SPAN_CODE_W-1:0] old_code_reg;
  reg span_apply_reg;
  reg [SPAN_W-1:0] span_candidate_reg;
  reg [`SLEC_QUANTUM_W-1:0] span_limit_reg;
  reg span_enter_reg;
  reg [SPAN_CODE_W-1:0] span_enter_code_reg;
  wire [SPAN_CODE_W-1:0] span_largest_code;

  function automatic [SPAN_CODE_W-1:0] span_code;
    input [MSEL_W-1:0] msel;
    input [D_W-1:0] d;
    reg [D_W:0] intervals;
    begin
      intervals = {1'b0, d} + D_STEP;
      span_code = {{(SPAN_CODE_W - D_W - 1) {1'b0}}, intervals} << msel;
    end
  endfunction

  wire [MSEL_W-1:0] read_msel = cfg_rdata[17:16];
  wire [D_W-1:0] read_d = cfg_rdata[23:20];
  wire [SPAN_CODE_W-1:0] read_code = span_code(read_msel, read_d);
  wire [SPAN_CODE_W-1:0] write_code = span_code(write_msel, write_d);
  wire [`SLEC_QUANTUM_W-1:0] write_quantum = req_wdata_reg[`SLEC_QUANTUM_W-1:0];

  // The channel's enable and code after a CH_CTRL or CH_XFER write
  wire span_enter = xfer_write ? old_enable_reg : new_enable;
  wire [SPAN_CODE_W-1:0] span_enter_code = xfer_write ? write_code : old_code_reg;

  // A CH_CTRL write that sets ENABLE, a CH_XFER write to an enabled channel
  // and a QUANTUM write are checked
  wire span_apply = quantum_write || (ctrl_write && new_enable && !old_enable_reg) ||
        (xfer_write && old_enable_reg);
  wire [SPAN_CODE_W-1:0] span_candidate_code = quantum_write ? span_largest_code : span_enter_code;
  wire [`SLEC_QUANTUM_W-1:0] span_limit = quantum_write ? write_quantum : quantum_reg;
  wire [`SLEC_QUANTUM_W-1:0] span_candidate_wide = {
    {(`SLEC_QUANTUM_W - SPAN_W) {1'b0}}, span_candidate_reg
  };

  always @(posedge clk) begin
    span_apply_reg      <= span_apply;
    span_candidate_reg  <= {span_candidate_code, {SPAN_SHIFT{1'b0}}};
    span_limit_reg      <= span_limit;
    span_bad_reg        <= span_apply_reg && (span_candidate_wide > span_limit_reg);
    span_enter_reg      <= span_enter;
    span_enter_code_reg <= span_enter_code;
    if (xfer_read_done) begin
      old_code_reg <= read_code;
    end
  end

  slec_csr_span #(
      .CODE_W (SPAN_CODE_W),
      .COUNT_W(SPAN_COUNT_W)
  ) u_span (
      .clk         (clk),
      .rst_n       (rst_n_local[RESET_UNIT]),
      .clear       (init_busy),
      .update      (rule_commit),
      .leave       (old_enable_reg),
      .leave_code  (old_code_reg),
      .enter       (span_enter_reg),
      .enter_code  (span_enter_code_reg),
      .largest_code(span_largest_code)
  );

  // -------------------------------------------------------------------------
  // Access state machine
  // -------------------------------------------------------------------------
  wire        cfg_acc_write = req_write_reg && !fetch_pending;

  reg         respond;
  reg  [31:0] respond_data;
  reg         respond_error;
  reg  [ 2:0] state_next;

  always @(*) begin
    state_next    = state_reg;
    respond       = 1'b0;
    respond_data  = 32'd0;
    respond_error = 1'b0;
    check_start   = 1'b0;
    case (state_reg)
      STATE_IDLE: begin
        if (launch) begin
          state_next = STATE_DECODE;
        end
      end
      STATE_DECODE: begin
        if (go_config) begin
          state_next = STATE_CONFIG;
        end else if (go_clear || go_stats) begin
          state_next = STATE_STATS;
        end else if (go_readback) begin
          state_next = STATE_RB_REQ;
        end else if (go_check) begin
          state_next  = STATE_CHECK;
          check_start = 1'b1;
        end else begin
          state_next    = STATE_IDLE;
          respond       = 1'b1;
          respond_error = access_error;
          respond_data  = global_read ? global_rdata : 32'd0;
        end
      end
      STATE_CONFIG: begin
        if (cfg_acc_write && (cfg_acc_grant || cfg_granted_reg)) begin
          if (config_command && command_clear) begin
            state_next = STATE_STATS;
          end else begin
            state_next = STATE_IDLE;
            respond    = 1'b1;
          end
        end else if (ctrl_read_done) begin
          state_next = STATE_FETCH;
        end else if (!req_write_reg && cfg_rdata_valid) begin
          state_next   = STATE_IDLE;
          respond      = 1'b1;
          respond_data = cfg_rdata;
        end
      end
      STATE_FETCH: begin
        if (xfer_read_done) begin
          state_next  = STATE_CHECK;
          check_start = 1'b1;
        end
      end
      STATE_CHECK: begin
        if (check_done) begin
          if (check_refused) begin
            state_next    = STATE_IDLE;
            respond       = 1'b1;
            respond_error = 1'b1;
          end else if (rule_write) begin
            state_next = STATE_CONFIG;
          end else if (quantum_write || cfg_idle) begin
            state_next = STATE_IDLE;
            respond    = 1'b1;
          end
        end
      end
      STATE_STATS: begin
        if (stats_done) begin
          state_next   = STATE_IDLE;
          respond      = 1'b1;
          respond_data = req_write_reg ? 32'd0 : stats_rdata;
        end
      end
      STATE_RB_REQ: begin
        if (rb_req_ready) begin
          state_next = STATE_RB_RSP;
        end
      end
      STATE_RB_RSP: begin
        if (rb_rsp_valid) begin
          state_next    = STATE_IDLE;
          respond       = 1'b1;
          respond_error = rb_rsp_error;
          if (!rb_rsp_error) begin
            respond_data = {{(32 - `SLEC_RB_DATA_W) {rb_rsp_data[`SLEC_RB_DATA_W-1]}}, rb_rsp_data};
          end
        end
      end
      default: state_next = STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      state_reg       <= STATE_IDLE;
      check_held_reg  <= 1'b0;
      cfg_granted_reg <= 1'b0;
      pready_reg      <= 1'b0;
      pslverr_reg     <= 1'b0;
      prdata_reg      <= 32'd0;
    end else begin
      state_reg      <= state_next;
      check_held_reg <= (state_next == STATE_CHECK) && check_done;
      pready_reg     <= respond;
      pslverr_reg    <= respond && respond_error;
      prdata_reg     <= respond_data;
      if (((state_reg != STATE_CONFIG) && (state_reg != STATE_FETCH)) || ctrl_read_done) begin
        cfg_granted_reg <= 1'b0;
      end else if (cfg_acc_grant) begin
        cfg_granted_reg <= 1'b1;
      end
    end
  end

  assign s_apb_pready  = pready_reg;
  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pslverr = pslverr_reg;

  // -------------------------------------------------------------------------
  // Global registers
  // -------------------------------------------------------------------------
  wire rb_element_step = (state_reg == STATE_RB_RSP) && rb_rsp_valid;

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      frame_cycles_reg   <= FRAME_INIT[`SLEC_FRAME_CYCLES_W-1:0];
      quantum_reg        <= QUANTUM_INIT[`SLEC_QUANTUM_W-1:0];
      tone_frequency_reg <= `SLEC_TONE_FREQ_RESET;
      tone_release_reg   <= `SLEC_TONE_RELEASE_RESET;
      reserve_reg        <= {(NUM_GROUPS * RESERVE_W) {1'b0}};
      reserve_sum_reg    <= {SUM_W{1'b0}};
      rb_kind_reg        <= `SLEC_RB_FG;
      rb_index_reg       <= {`SLEC_TUSER_W{1'b0}};
      rb_element_reg     <= {`SLEC_RB_ELEM_W{1'b0}};
    end else begin
      if (global_write && ({2'd0, offset} == `SLEC_REG_FRAME_CYCLES)) begin
        frame_cycles_reg <= req_wdata_reg[`SLEC_FRAME_CYCLES_W-1:0];
      end
      if (quantum_commit) begin
        quantum_reg <= write_quantum;
      end
      if (global_write && ({2'd0, offset} == `SLEC_REG_TONE_FREQ)) begin
        tone_frequency_reg <= req_wdata_reg;
      end
      if (global_write && ({2'd0, offset} == `SLEC_REG_TONE_RELEASE)) begin
        tone_release_reg <= req_wdata_reg;
      end
      if (reserve_commit) begin
        reserve_reg[group_sel*RESERVE_W+:RESERVE_W] <= reserve_new;
        reserve_sum_reg                             <= reserve_sum_next;
      end
      if (global_write && ({2'd0, offset} == `SLEC_REG_RB_ADDR)) begin
        rb_kind_reg    <= req_wdata_reg[31:30];
        rb_index_reg   <= req_wdata_reg[24:16];
        rb_element_reg <= req_wdata_reg[10:0];
      end else if (rb_element_step) begin
        rb_element_reg <= rb_element_reg + 1'b1;
      end
    end
  end

  assign frame_cycles   = frame_cycles_reg;
  assign quantum_frames = quantum_reg;
  assign group_reserve  = reserve_applied;
  assign tone_frequency = tone_frequency_reg;
  assign tone_release   = tone_release_reg;

  // -------------------------------------------------------------------------
  // Readback request
  // -------------------------------------------------------------------------
  assign rb_req_valid   = (state_reg == STATE_RB_REQ);
  assign rb_req_kind    = rb_kind_reg;
  assign rb_req_index   = rb_index_reg;
  assign rb_req_element = rb_element_reg;

  // -------------------------------------------------------------------------
  // Error correction registers
  // -------------------------------------------------------------------------
  slec_csr_ecc #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS    (NUM_TAPS),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_ecc (
      .clk             (clk),
      .rst_n           (rst_n_local[RESET_UNIT]),
      .acc_sel         (offset[5:2]),
      .acc_wdata       (req_wdata_reg),
      .acc_commit      (global_write && ecc_hit),
      .acc_known       (ecc_known),
      .acc_writable    (ecc_writable),
      .acc_value_bad   (ecc_value_bad),
      .acc_rdata       (ecc_rdata),
      .ecc_scrub_words (ecc_scrub_words),
      .ecc_clear_valid (ecc_clear_valid),
      .ecc_clear_mask  (ecc_clear_mask),
      .inject_valid    (inject_valid),
      .inject_mem      (inject_mem),
      .inject_index    (inject_index),
      .inject_word     (inject_word),
      .inject_first    (inject_first),
      .inject_first_en (inject_first_en),
      .inject_second   (inject_second),
      .inject_second_en(inject_second_en),
      .inject_done     (inject_done),
      .ecc_count       (ecc_count),
      .ecc_capture     (ecc_capture)
  );

  // -------------------------------------------------------------------------
  // Shadow configuration and passes
  // -------------------------------------------------------------------------
  assign cfg_acc_valid = ((state_reg == STATE_CONFIG) || (state_reg == STATE_FETCH)) &&
        !cfg_granted_reg;

  // The checks read CH_CTRL and then CH_XFER of the channel before the write
  wire [2:0] cfg_acc_reg = (state_reg == STATE_FETCH) ? REG_XFER :
        (fetch_pending ? REG_CTRL : reg_sel);

  slec_csr_cfg #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS    (NUM_TAPS),
      .RESERVE_W   (NUM_GROUPS * RESERVE_W),
      .CH_W        (CH_W)
  ) u_cfg (
      .clk               (clk),
      .rst_n             (rst_n_local[RESET_CFG]),
      .init_valid        (init_valid),
      .init_index        (init_index),
      .init_busy         (init_busy),
      .acc_valid         (cfg_acc_valid),
      .acc_write         (cfg_acc_write),
      .acc_reg           (cfg_acc_reg),
      .acc_channel       (req_channel),
      .acc_wdata         (req_wdata_reg),
      .acc_grant         (cfg_acc_grant),
      .acc_rdata_valid   (cfg_rdata_valid),
      .acc_rdata         (cfg_rdata),
      .acc_idle          (cfg_idle),
      .reserve_shadow    (reserve_reg),
      .reserve_applied   (reserve_applied),
      .seq_rx_start      (seq_rx_start),
      .seq_rx_rin_bank   (seq_rx_rin_bank),
      .seq_apply_start   (seq_apply_start),
      .seq_apply_rin_bank(seq_apply_rin_bank),
      .rxcfg_valid       (rxcfg_valid),
      .rxcfg_channel     (rxcfg_channel),
      .rxcfg_enable      (rxcfg_enable),
      .rxcfg_law         (rxcfg_law),
      .rxcfg_hpf         (rxcfg_hpf),
      .rxcfg_new_call    (rxcfg_new_call),
      .rxcfg_last        (rxcfg_last),
      .apply_valid       (apply_valid),
      .apply_channel     (apply_channel),
      .apply_cfg         (apply_cfg),
      .apply_new_call    (apply_new_call),
      .apply_tail_change (apply_tail_change),
      .apply_last        (apply_last),
      .apply_done        (apply_done)
  );

  // -------------------------------------------------------------------------
  // Statistics
  // -------------------------------------------------------------------------
  assign stats_acc_valid = (state_reg == STATE_STATS);
  assign stats_acc_clear = config_region;


  // -------------------------------------------------------------------------
  // Statistics sources
  // -------------------------------------------------------------------------
  wire                               merged_stat_valid;
  wire                               merged_stat_ready;
  wire [                  SRC_W-1:0] merged_stat_source;
  wire [                   CH_W-1:0] merged_stat_channel;
  wire [        `SLEC_STAT_ID_W-1:0] merged_stat_id;
  wire [                       31:0] merged_stat_value;
  wire [                SOURCES-1:0] source_ready;
  reg  [                STATE_W-1:0] merged_stat_mask;

  // Packed by source number
  wire [                SOURCES-1:0] source_valid;
  wire [           SOURCES*CH_W-1:0] source_channel;
  wire [SOURCES*`SLEC_STAT_ID_W-1:0] source_id;
  wire [             SOURCES*32-1:0] source_value;

  assign source_valid = {
    tone_stat_valid, nlp_stat_valid, dtd_stat_valid, mem_stat_valid, xfer_stat_valid, stat_valid
  };
  assign source_channel = {
    tone_stat_channel,
    nlp_stat_channel,
    dtd_stat_channel,
    mem_stat_channel,
    xfer_stat_channel,
    stat_channel
  };
  assign source_id = {tone_stat_id, nlp_stat_id, dtd_stat_id, mem_stat_id, xfer_stat_id, stat_id};
  assign source_value = {
    tone_stat_value, nlp_stat_value, dtd_stat_value, mem_stat_value, xfer_stat_value, stat_value
  };

  slec_csr_stat_merge #(
      .SOURCES(SOURCES),
      .CH_W   (CH_W),
      .SRC_W  (SRC_W)
  ) u_stat_merge (
      .clk        (clk),
      .rst_n      (rst_n_local[RESET_STATS]),
      .in_valid   (source_valid),
      .in_ready   (source_ready),
      .in_channel (source_channel),
      .in_id      (source_id),
      .in_value   (source_value),
      .out_valid  (merged_stat_valid),
      .out_ready  (merged_stat_ready),
      .out_source (merged_stat_source),
      .out_channel(merged_stat_channel),
      .out_id     (merged_stat_id),
      .out_value  (merged_stat_value)
  );

  assign stat_ready      = source_ready[SRC_SCHED];
  assign xfer_stat_ready = source_ready[SRC_XFER];
  assign mem_stat_ready  = source_ready[SRC_MEM];
  assign dtd_stat_ready  = source_ready[SRC_DETECT];
  assign nlp_stat_ready  = source_ready[SRC_NLP];
  assign tone_stat_ready = source_ready[SRC_TONE];

  // ST_STATE bits each source owns
  always @(*) begin
    case (merged_stat_source)
      SRC_SCHED:  merged_stat_mask = MASK_SCHED[STATE_W-1:0];
      SRC_XFER:   merged_stat_mask = MASK_XFER[STATE_W-1:0];
      SRC_MEM:    merged_stat_mask = MASK_MEM[STATE_W-1:0];
      SRC_DETECT: merged_stat_mask = MASK_DETECT[STATE_W-1:0];
      SRC_NLP:    merged_stat_mask = MASK_NLP[STATE_W-1:0];
      SRC_TONE:   merged_stat_mask = MASK_TONE[STATE_W-1:0];
      default:    merged_stat_mask = {STATE_W{1'b0}};
    endcase
  end

  slec_csr_stats #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CH_W        (CH_W)
  ) u_stats (
      .clk                 (clk),
      .rst_n               (rst_n_local[RESET_STATS]),
      .init_valid          (init_valid),
      .init_index          (init_index),
      .init_busy           (init_busy),
      .ev_valid            (ev_valid),
      .ev_ready            (ev_ready),
      .ev_channel          (ev_channel[CH_W-1:0]),
      .ev_code             (ev_code),
      .stat_valid          (merged_stat_valid),
      .stat_ready          (merged_stat_ready),
      .stat_channel        (merged_stat_channel),
      .stat_id             (merged_stat_id),
      .stat_value          (merged_stat_value),
      .stat_mask           (merged_stat_mask),
      .event_room          (event_room),
      .update_event_valid  (update_event_valid),
      .update_event_channel(update_event_channel),
      .update_event_mask   (update_event_mask),
      .acc_valid           (stats_acc_valid),
      .acc_clear           (stats_acc_clear),
      .acc_reg             ({region[0], reg_sel}),
      .acc_channel         (req_channel),
      .acc_done            (stats_done),
      .acc_rdata           (stats_rdata)
  );

  // -------------------------------------------------------------------------
  // Interrupts and events
  // -------------------------------------------------------------------------
  slec_csr_events u_events (
      .clk              (clk),
      .rst_n            (rst_n_local[RESET_EVENTS]),
      .ev_take          (ev_valid && ev_ready),
      .ev_channel       (ev_channel),
      .ev_stream        (ev_stream),
      .ev_code          (ev_code),
      .update_valid     (update_event_valid),
      .update_channel   ({{(`SLEC_TUSER_W - CH_W) {1'b0}}, update_event_channel}),
      .update_mask      (update_event_mask),
      .update_room      (event_room),
      .seq_overrun      (seq_overrun),
      .seq_lost         (seq_lost),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .irq_clear        (irq_clear),
      .irq_enable_write (irq_enable_write),
      .irq_wdata        (req_wdata_reg[`SLEC_IRQ_W-1:0]),
      .event_pop        (event_pop),
      .event_status_read(event_status_read),
      .irq_status       (irq_status),
      .irq_enable       (irq_enable),
      .event_head       (event_head),
      .event_status     (event_status),
      .overrun_count    (overrun_count),
      .lost_count       (lost_count),
      .range_count      (range_count),
      .irq              (irq)
  );

endmodule
