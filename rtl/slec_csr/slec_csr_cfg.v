// =============================================================================
// slec_csr_cfg.v
// Shadow configuration, reception and apply passes
// =============================================================================

`include "slec_defs.vh"

module slec_csr_cfg #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_TAPS     = 1024,
    parameter RESERVE_W    = 72,
    parameter CH_W         = $clog2(NUM_CHANNELS)
) (
    input  wire                    clk,
    input  wire                    rst_n,
    output wire                    init_valid,
    output wire [        CH_W-1:0] init_index,
    output wire                    init_busy,
    input  wire                    acc_valid,
    input  wire                    acc_write,
    input  wire [             2:0] acc_reg,
    input  wire [        CH_W-1:0] acc_channel,
    input  wire [            31:0] acc_wdata,
    output wire                    acc_grant,
    output wire                    acc_rdata_valid,
    output wire [            31:0] acc_rdata,
    output wire                    acc_idle,
    input  wire [   RESERVE_W-1:0] reserve_shadow,
    output wire [   RESERVE_W-1:0] reserve_applied,
    input  wire                    seq_rx_start,
    input  wire [`SLEC_BANK_W-1:0] seq_rx_rin_bank,
    input  wire                    seq_apply_start,
    input  wire [`SLEC_BANK_W-1:0] seq_apply_rin_bank,
    output wire                    rxcfg_valid,
    output wire [        CH_W-1:0] rxcfg_channel,
    output wire                    rxcfg_enable,
    output wire [ `SLEC_LAW_W-1:0] rxcfg_law,
    output wire                    rxcfg_hpf,
    output wire                    rxcfg_new_call,
    output wire                    rxcfg_last,
    output wire                    apply_valid,
    output wire [        CH_W-1:0] apply_channel,
    output wire [ `SLEC_CFG_W-1:0] apply_cfg,
    output wire                    apply_new_call,
    output wire                    apply_tail_change,
    output wire                    apply_last,
    output wire                    apply_done
);

  // -------------------------------------------------------------------------
  // Constants
  // -------------------------------------------------------------------------
  localparam HALF_W = CH_W - 1;
  localparam HALF_DEPTH = NUM_CHANNELS / 2;
  localparam INIT_W = CH_W + 2;
  localparam INIT_CYCLES = NUM_CHANNELS + 8;
  localparam [INIT_W-1:0] INIT_LAST = INIT_CYCLES[INIT_W-1:0] - 1'b1;
  localparam NT = NUM_TAPS / `SLEC_TAIL_BLOCK;
  localparam [CH_W:0] CHANNEL_COUNT = NUM_CHANNELS[CH_W:0];
  localparam [CH_W-1:0] LAST_CHANNEL = CHANNEL_COUNT[CH_W-1:0] - 1'b1;

  localparam CTRL_W = `SLEC_CFG_TAIL_MSB + 1;
  localparam ADAPT_W = `SLEC_CFG_FLOOR_MSB - `SLEC_CFG_MU_LSB + 1;
  localparam XFER_W = `SLEC_CFG_D_MSB - `SLEC_CFG_THETA_LSB + 1;
  localparam TIME_W = `SLEC_CFG_ERLE_MSB - `SLEC_CFG_HANG_LSB + 1;
  localparam DETECT_W = `SLEC_CFG_NEAR_GATE - `SLEC_CFG_NEAR_MARGIN_LSB + 2;
  localparam NLP_W = `SLEC_CFG_NLP_RELEASE_MSB - `SLEC_CFG_NLP_MARGIN_LSB + 1;
  localparam TONE_W = `SLEC_CFG_TONE_MIN_MSB - `SLEC_CFG_TONE_LEVEL_LSB + 1;
  localparam TAG_W = 7;
  localparam STATE_W = `SLEC_TAIL_W + 1;

  localparam REG_CTRL = 3'd0;
  localparam REG_ADAPT = 3'd1;
  localparam REG_XFER = 3'd2;
  localparam REG_TIME = 3'd3;
  localparam REG_CMD = 3'd4;
  localparam REG_DETECT = 3'd5;
  localparam REG_NLP = 3'd6;
  localparam REG_TONE = 3'd7;

  localparam PASS_RX = 1'b0;
  localparam PASS_APPLY = 1'b1;

  // Reset configuration in the SLEC_CFG layout
  localparam [31:0] CTRL_RESET_WORD = (NT << `SLEC_CFG_TAIL_LSB) | (1 << `SLEC_CFG_HPF) |
        (1 << `SLEC_CFG_NLP) | (1 << `SLEC_CFG_CNG) | (1 << `SLEC_CFG_TONE);
  localparam [CTRL_W-1:0] CTRL_RESET = CTRL_RESET_WORD[CTRL_W-1:0];
  localparam [ADAPT_W-1:0] ADAPT_RESET = {16'd16, 4'd0, 8'd128};
  localparam [XFER_W-1:0] XFER_RESET = {4'd3, 2'd1, 8'd32, 8'd224};
  localparam [TIME_W-1:0] TIME_RESET = {8'd8, 10'd128};
  localparam [STATE_W-1:0] STATE_RESET = {1'b0, NT[`SLEC_TAIL_W-1:0]};
  localparam [31:0] DETECT_RESET_WORD = `SLEC_CH_DETECT_RESET;
  localparam [31:0] NLP_RESET_WORD = `SLEC_CH_NLP_RESET;
  localparam [31:0] TONE_RESET_WORD = `SLEC_CH_TONE_RESET;
  localparam [DETECT_W-1:0] DETECT_RESET = DETECT_RESET_WORD[DETECT_W-1:0];
  localparam [NLP_W-1:0] NLP_RESET = {NLP_RESET_WORD[23:16], NLP_RESET_WORD[11:0]};
  localparam [TONE_W-1:0] TONE_RESET = {TONE_RESET_WORD[31:24], TONE_RESET_WORD[16:0]};

  // -------------------------------------------------------------------------
  // Initialization stream
  // -------------------------------------------------------------------------
  reg [INIT_W-1:0] init_count_reg;
  reg              init_busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_count_reg <= {INIT_W{1'b0}};
      init_busy_reg  <= 1'b1;
    end else if (init_busy_reg) begin
      init_count_reg <= init_count_reg + 1'b1;
      if (init_count_reg == INIT_LAST) begin
        init_busy_reg <= 1'b0;
      end
    end
  end

  assign init_busy  = init_busy_reg;
  assign init_valid = init_busy_reg && (init_count_reg[INIT_W-1:CH_W] == 2'd0);
  assign init_index = init_count_reg[CH_W-1:0];

  // -------------------------------------------------------------------------
  // Pass control
  // -------------------------------------------------------------------------
  reg rx_wait_reg;
  reg [`SLEC_BANK_W-1:0] rx_bank_reg;
  reg apply_wait_reg;
  reg [`SLEC_BANK_W-1:0] apply_bank_reg;
  reg pass_active_reg;
  reg pass_kind_reg;
  reg [CH_W-1:0] pass_channel_reg;
  reg [`SLEC_BANK_W-1:0] pass_bank_reg;

  reg s1_valid_reg;
  reg s1_kind_reg;
  reg [CH_W-1:0] s1_channel_reg;
  reg s1_last_reg;
  reg s1_acc_reg;
  reg s2_valid_reg;
  reg s2_kind_reg;
  reg [CH_W-1:0] s2_channel_reg;
  reg s2_last_reg;
  reg wb_valid_reg;
  reg wb_kind_reg;
  reg [CH_W-1:0] wb_channel_reg;

  wire pass_drained = !pass_active_reg && !s1_valid_reg && !s2_valid_reg && !wb_valid_reg;
  wire rx_request = seq_rx_start || rx_wait_reg;
  wire apply_request = seq_apply_start || apply_wait_reg;
  wire pass_begin = pass_drained && (rx_request || apply_request);
  wire [`SLEC_BANK_W-1:0] rx_bank = seq_rx_start ? seq_rx_rin_bank : rx_bank_reg;
  wire [`SLEC_BANK_W-1:0] apply_bank = seq_apply_start ? seq_apply_rin_bank : apply_bank_reg;
  wire [`SLEC_BANK_W-1:0] pass_bank = rx_request ? rx_bank : apply_bank;
  wire pass_issue = pass_active_reg;
  wire pass_end = pass_active_reg && (pass_channel_reg == LAST_CHANNEL);

  // Only whole idle cycles go to APB, so a granted access never splits a pass
  assign acc_idle  = pass_drained && !rx_wait_reg && !apply_wait_reg && !init_busy_reg;
  assign acc_grant = acc_valid && acc_idle;

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_wait_reg      <= 1'b0;
      rx_bank_reg      <= {`SLEC_BANK_W{1'b0}};
      apply_wait_reg   <= 1'b0;
      apply_bank_reg   <= {`SLEC_BANK_W{1'b0}};
      pass_active_reg  <= 1'b0;
      pass_kind_reg    <= PASS_RX;
      pass_channel_reg <= {CH_W{1'b0}};
      pass_bank_reg    <= {`SLEC_BANK_W{1'b0}};
    end else begin
      if (seq_rx_start) begin
        rx_bank_reg <= seq_rx_rin_bank;
      end
      if (seq_apply_start) begin
        apply_bank_reg <= seq_apply_rin_bank;
      end

      // A reception request wins when both wait
      if (pass_begin) begin
        pass_active_reg  <= 1'b1;
        pass_kind_reg    <= rx_request ? PASS_RX : PASS_APPLY;
        pass_channel_reg <= {CH_W{1'b0}};
        pass_bank_reg    <= pass_bank;
      end else if (pass_end) begin
        pass_active_reg <= 1'b0;
      end else if (pass_active_reg) begin
        pass_channel_reg <= pass_channel_reg + 1'b1;
      end

      if (pass_begin && rx_request) begin
        rx_wait_reg <= 1'b0;
      end else if (seq_rx_start) begin
        rx_wait_reg <= 1'b1;
      end
      if (pass_begin && !rx_request) begin
        apply_wait_reg <= 1'b0;
      end else if (seq_apply_start) begin
        apply_wait_reg <= 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Pass pipeline valid bits
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_acc_reg   <= 1'b0;
      s2_valid_reg <= 1'b0;
      wb_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= pass_issue;
      s1_acc_reg   <= acc_grant && !acc_write;
      s2_valid_reg <= s1_valid_reg;
      wb_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s1_kind_reg    <= pass_kind_reg;
    s1_channel_reg <= pass_channel_reg;
    s1_last_reg    <= pass_end;
    s2_kind_reg    <= s1_kind_reg;
    s2_channel_reg <= s1_channel_reg;
    s2_last_reg    <= s1_last_reg;
    wb_kind_reg    <= s2_kind_reg;
    wb_channel_reg <= s2_channel_reg;
  end

  // -------------------------------------------------------------------------
  // Shadow RAMs, one per register
  // -------------------------------------------------------------------------
  wire [CTRL_W-1:0] acc_ctrl_word = {acc_wdata[20:16], acc_wdata[14:12], acc_wdata[10:0]};
  wire [ADAPT_W-1:0] acc_adapt_word = {acc_wdata[31:16], acc_wdata[11:8], acc_wdata[7:0]};
  wire [XFER_W-1:0] acc_xfer_word = {
    acc_wdata[23:20], acc_wdata[17:16], acc_wdata[15:8], acc_wdata[7:0]
  };
  wire [TIME_W-1:0] acc_time_word = {acc_wdata[23:16], acc_wdata[9:0]};
  wire [DETECT_W-1:0] acc_detect_word = acc_wdata[DETECT_W-1:0];
  wire [NLP_W-1:0] acc_nlp_word = {acc_wdata[23:16], acc_wdata[11:0]};
  wire [TONE_W-1:0] acc_tone_word = {acc_wdata[31:24], acc_wdata[16:0]};

  wire acc_shadow = acc_grant && (acc_reg != REG_CMD);
  wire shadow_ce_all = init_valid || (pass_issue && pass_kind_reg == PASS_APPLY);
  wire ctrl_ce = init_valid || pass_issue || (acc_shadow && acc_reg == REG_CTRL);
  wire adapt_ce = shadow_ce_all || (acc_shadow && acc_reg == REG_ADAPT);
  wire xfer_ce = shadow_ce_all || (acc_shadow && acc_reg == REG_XFER);
  wire time_ce = shadow_ce_all || (acc_shadow && acc_reg == REG_TIME);
  wire detect_ce = shadow_ce_all || (acc_shadow && acc_reg == REG_DETECT);
  wire nlp_ce = shadow_ce_all || (acc_shadow && acc_reg == REG_NLP);
  wire tone_ce = shadow_ce_all || (acc_shadow && acc_reg == REG_TONE);
  wire shadow_we = init_valid || (acc_shadow && acc_write);

  reg [CH_W-1:0] shadow_addr;

  always @(*) begin
    if (init_valid) begin
      shadow_addr = init_index;
    end else if (pass_issue) begin
      shadow_addr = pass_channel_reg;
    end else begin
      shadow_addr = acc_channel;
    end
  end

  wire [CTRL_W-1:0] ctrl_rdata;
  wire [ADAPT_W-1:0] adapt_rdata;
  wire [XFER_W-1:0] xfer_rdata;
  wire [TIME_W-1:0] time_rdata;
  wire [DETECT_W-1:0] detect_rdata;
  wire [NLP_W-1:0] nlp_rdata;
  wire [TONE_W-1:0] tone_rdata;

  slec_ram_sp #(
      .WIDTH(CTRL_W),
      .DEPTH(NUM_CHANNELS)
  ) u_ctrl_ram (
      .clk  (clk),
      .ce   (ctrl_ce),
      .we   (shadow_we),
      .addr (shadow_addr),
      .wdata(init_valid ? CTRL_RESET : acc_ctrl_word),
      .rdata(ctrl_rdata)
  );

  slec_ram_sp #(
      .WIDTH(ADAPT_W),
      .DEPTH(NUM_CHANNELS)
  ) u_adapt_ram (
      .clk  (clk),
      .ce   (adapt_ce),
      .we   (shadow_we),
      .addr (shadow_addr),
      .wdata(init_valid ? ADAPT_RESET : acc_adapt_word),
      .rdata(adapt_rdata)
  );

  slec_ram_sp #(
      .WIDTH(XFER_W),
      .DEPTH(NUM_CHANNELS)
  ) u_xfer_ram (
      .clk  (clk),
      .ce   (xfer_ce),
      .we   (shadow_we),
      .addr (shadow_addr),
      .wdata(init_valid ? XFER_RESET : acc_xfer_word),
      .rdata(xfer_rdata)
  );

  slec_ram_sp #(
      .WIDTH(TIME_W),
      .DEPTH(NUM_CHANNELS)
  ) u_time_ram (
      .clk  (clk),
      .ce   (time_ce),
      .we   (shadow_we),
      .addr (shadow_addr),
      .wdata(init_valid ? TIME_RESET : acc_time_word),
      .rdata(time_rdata)
  );

  slec_ram_sp #(
      .WIDTH(DETECT_W),
      .DEPTH(NUM_CHANNELS)
  ) u_detect_ram (
      .clk  (clk),
      .ce   (detect_ce),
      .we   (shadow_we),
      .addr (shadow_addr),
      .wdata(init_valid ? DETECT_RESET : acc_detect_word),
      .rdata(detect_rdata)
  );

  slec_ram_sp #(
      .WIDTH(NLP_W),
      .DEPTH(NUM_CHANNELS)
  ) u_nlp_ram (
      .clk  (clk),
      .ce   (nlp_ce),
      .we   (shadow_we),
      .addr (shadow_addr),
      .wdata(init_valid ? NLP_RESET : acc_nlp_word),
      .rdata(nlp_rdata)
  );

  slec_ram_sp #(
      .WIDTH(TONE_W),
      .DEPTH(NUM_CHANNELS)
  ) u_tone_ram (
      .clk  (clk),
      .ce   (tone_ce),
      .we   (shadow_we),
      .addr (shadow_addr),
      .wdata(init_valid ? TONE_RESET : acc_tone_word),
      .rdata(tone_rdata)
  );

  // -------------------------------------------------------------------------
  // Per-channel pass state, banked by channel parity
  // -------------------------------------------------------------------------
  // Each pass reads a channel and writes it back three cycles later. The odd
  // distance puts the write-back in the bank that the pass is not reading.
  wire               wb_write = wb_valid_reg;
  wire               acc_command = acc_grant && acc_write && (acc_reg == REG_CMD);
  wire [STATE_W-1:0] state_rdata                                                  [0:1];
  wire               pending_rdata                                                [0:1];
  reg  [STATE_W-1:0] wb_state_reg;

  genvar parity;
  generate
    for (parity = 0; parity < 2; parity = parity + 1) begin : g_parity
      wire init_hit = init_valid && (init_index[0] == parity);
      wire issue_hit = pass_issue && (pass_channel_reg[0] == parity);
      wire write_hit = wb_write && (wb_channel_reg[0] == parity);
      wire command_hit = acc_command && acc_wdata[0] && (acc_channel[0] == parity);

      reg [HALF_W-1:0] state_addr;
      reg [HALF_W-1:0] pending_addr;

      always @(*) begin
        if (init_hit) begin
          state_addr = init_index[CH_W-1:1];
        end else if (write_hit) begin
          state_addr = wb_channel_reg[CH_W-1:1];
        end else begin
          state_addr = pass_channel_reg[CH_W-1:1];
        end

        if (init_hit) begin
          pending_addr = init_index[CH_W-1:1];
        end else if (command_hit) begin
          pending_addr = acc_channel[CH_W-1:1];
        end else if (write_hit) begin
          pending_addr = wb_channel_reg[CH_W-1:1];
        end else begin
          pending_addr = pass_channel_reg[CH_W-1:1];
        end
      end

      slec_ram_sp #(
          .WIDTH(STATE_W),
          .DEPTH(HALF_DEPTH)
      ) u_state_ram (
          .clk  (clk),
          .ce   (init_hit || issue_hit || write_hit),
          .we   (init_hit || write_hit),
          .addr (state_addr),
          .wdata(init_hit ? STATE_RESET : wb_state_reg),
          .rdata(state_rdata[parity])
      );

      // Only the reception pass consumes NEW_CALL, so only it clears it
      slec_ram_sp #(
          .WIDTH(1),
          .DEPTH(HALF_DEPTH)
      ) u_pending_ram (
          .clk  (clk),
          .ce   (init_hit || command_hit || issue_hit || (write_hit && wb_kind_reg == PASS_RX)),
          .we   (init_hit || command_hit || (write_hit && wb_kind_reg == PASS_RX)),
          .addr (pending_addr),
          .wdata(command_hit),
          .rdata(pending_rdata[parity])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Reception tags, one RAM per receive-in bank
  // -------------------------------------------------------------------------
  wire [TAG_W-1:0] tag_rdata  [0:`SLEC_NUM_BANKS-1];
  reg  [TAG_W-1:0] wb_tag_reg;

  genvar bank;
  generate
    for (bank = 0; bank < `SLEC_NUM_BANKS; bank = bank + 1) begin : g_bank
      wire tag_write = wb_write && (wb_kind_reg == PASS_RX) && (pass_bank_reg == bank);
      wire tag_read = pass_issue && (pass_kind_reg == PASS_APPLY) && (pass_bank_reg == bank);

      slec_ram_sp #(
          .WIDTH(TAG_W),
          .DEPTH(NUM_CHANNELS)
      ) u_tag_ram (
          .clk  (clk),
          .ce   (init_valid || tag_write || tag_read),
          .we   (init_valid || tag_write),
          .addr (init_valid ? init_index : (tag_write ? wb_channel_reg : pass_channel_reg)),
          .wdata(init_valid ? {TAG_W{1'b0}} : wb_tag_reg),
          .rdata(tag_rdata[bank])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // RAM output registers
  // -------------------------------------------------------------------------
  reg [  CTRL_W-1:0] ctrl_q_reg;
  reg [ ADAPT_W-1:0] adapt_q_reg;
  reg [  XFER_W-1:0] xfer_q_reg;
  reg [  TIME_W-1:0] time_q_reg;
  reg [DETECT_W-1:0] detect_q_reg;
  reg [   NLP_W-1:0] nlp_q_reg;
  reg [  TONE_W-1:0] tone_q_reg;
  reg [ STATE_W-1:0] state_q_reg;
  reg                pending_q_reg;
  reg [   TAG_W-1:0] tag_q_reg;

  always @(posedge clk) begin
    ctrl_q_reg    <= ctrl_rdata;
    adapt_q_reg   <= adapt_rdata;
    xfer_q_reg    <= xfer_rdata;
    time_q_reg    <= time_rdata;
    detect_q_reg  <= detect_rdata;
    nlp_q_reg     <= nlp_rdata;
    tone_q_reg    <= tone_rdata;
    state_q_reg   <= state_rdata[s1_channel_reg[0]];
    pending_q_reg <= pending_rdata[s1_channel_reg[0]];
    tag_q_reg     <= (pass_bank_reg < `SLEC_NUM_BANKS) ? tag_rdata[pass_bank_reg] : {TAG_W{1'b0}};
  end

  // -------------------------------------------------------------------------
  // Pass results
  // -------------------------------------------------------------------------
  wire shadow_enable = ctrl_q_reg[`SLEC_CFG_ENABLE];
  wire [`SLEC_TAIL_W-1:0] shadow_tail = ctrl_q_reg[`SLEC_CFG_TAIL_MSB:`SLEC_CFG_TAIL_LSB];
  wire last_enable = state_q_reg[`SLEC_TAIL_W];
  wire [`SLEC_TAIL_W-1:0] applied_tail = state_q_reg[`SLEC_TAIL_W-1:0];
  wire rx_new_call = shadow_enable && (!last_enable || pending_q_reg);

  wire tag_enable = tag_q_reg[0];
  wire [`SLEC_LAW_W-1:0] tag_law = tag_q_reg[2:1];
  wire tag_new_call = tag_q_reg[3];
  wire [2:0] tag_group = tag_q_reg[6:4];

  // PATH_HANG sits above the tone fields, so the older fields keep their places
  wire [`SLEC_CFG_W-1:0] merged_cfg = {
    detect_q_reg[DETECT_W-1],
    tone_q_reg,
    nlp_q_reg,
    detect_q_reg[DETECT_W-2:0],
    time_q_reg,
    xfer_q_reg,
    adapt_q_reg,
    ctrl_q_reg[CTRL_W-1:`SLEC_CFG_GROUP_MSB+1],
    tag_group,
    ctrl_q_reg[`SLEC_CFG_GROUP_LSB-1:`SLEC_CFG_LAW_MSB+1],
    tag_law,
    tag_enable
  };

  reg rx_valid_reg;
  reg rx_last_reg;
  reg rx_enable_reg;
  reg [`SLEC_LAW_W-1:0] rx_law_reg;
  reg rx_hpf_reg;
  reg rx_new_call_reg;
  reg apply_valid_reg;
  reg apply_last_reg;
  reg apply_done_reg;
  reg [`SLEC_CFG_W-1:0] apply_cfg_reg;
  reg apply_new_call_reg;
  reg apply_tail_change_reg;

  wire s2_rx = s2_valid_reg && (s2_kind_reg == PASS_RX);
  wire s2_apply = s2_valid_reg && (s2_kind_reg == PASS_APPLY);

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_valid_reg    <= 1'b0;
      rx_last_reg     <= 1'b0;
      apply_valid_reg <= 1'b0;
      apply_last_reg  <= 1'b0;
      apply_done_reg  <= 1'b0;
    end else begin
      rx_valid_reg    <= s2_rx;
      rx_last_reg     <= s2_rx && s2_last_reg;
      apply_valid_reg <= s2_apply;
      apply_last_reg  <= s2_apply && s2_last_reg;
      apply_done_reg  <= apply_last_reg;
    end
  end

  always @(posedge clk) begin
    rx_enable_reg <= shadow_enable;
    rx_law_reg <= ctrl_q_reg[`SLEC_CFG_LAW_MSB:`SLEC_CFG_LAW_LSB];
    rx_hpf_reg <= ctrl_q_reg[`SLEC_CFG_HPF];
    rx_new_call_reg <= rx_new_call;
    apply_cfg_reg <= merged_cfg;
    apply_new_call_reg <= tag_enable && tag_new_call;
    apply_tail_change_reg <= !tag_new_call && (shadow_tail != applied_tail);
    wb_tag_reg <= {
      ctrl_q_reg[`SLEC_CFG_GROUP_MSB:`SLEC_CFG_GROUP_LSB],
      rx_new_call,
      ctrl_q_reg[`SLEC_CFG_LAW_MSB:`SLEC_CFG_LAW_LSB],
      shadow_enable
    };
    wb_state_reg          <= (s2_kind_reg == PASS_RX) ? {shadow_enable, applied_tail} :
            {last_enable, shadow_tail};
  end

  assign rxcfg_valid       = rx_valid_reg;
  assign rxcfg_channel     = wb_channel_reg;
  assign rxcfg_enable      = rx_enable_reg;
  assign rxcfg_law         = rx_law_reg;
  assign rxcfg_hpf         = rx_hpf_reg;
  assign rxcfg_new_call    = rx_new_call_reg;
  assign rxcfg_last        = rx_last_reg;
  assign apply_valid       = apply_valid_reg;
  assign apply_channel     = wb_channel_reg;
  assign apply_cfg         = apply_cfg_reg;
  assign apply_new_call    = apply_new_call_reg;
  assign apply_tail_change = apply_tail_change_reg;
  assign apply_last        = apply_last_reg;
  assign apply_done        = apply_done_reg;

  // -------------------------------------------------------------------------
  // Reservation snapshots, one per receive-in bank
  // -------------------------------------------------------------------------
  // The reservations are taken in the first cycle of the reception pass, with
  // ENABLE and GROUP, and reach the scheduler with the apply pass of the same
  // bank. No APB write lands while the pass runs, so the layout that the
  // scheduler uses is one that the sharing check admitted.
  wire [RESERVE_W-1:0] reserve_bank[0:`SLEC_NUM_BANKS-1];
  reg [RESERVE_W-1:0] reserve_applied_reg;

  wire rx_first = pass_issue && (pass_kind_reg == PASS_RX) && (pass_channel_reg == {CH_W{1'b0}});
  wire apply_first = s2_apply && (s2_channel_reg == {CH_W{1'b0}});

  generate
    for (bank = 0; bank < `SLEC_NUM_BANKS; bank = bank + 1) begin : g_reserve
      reg [RESERVE_W-1:0] snapshot_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          snapshot_reg <= {RESERVE_W{1'b0}};
        end else if (rx_first && (pass_bank_reg == bank)) begin
          snapshot_reg <= reserve_shadow;
        end
      end

      assign reserve_bank[bank] = snapshot_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_applied_reg <= {RESERVE_W{1'b0}};
    end else if (apply_first && (pass_bank_reg < `SLEC_NUM_BANKS)) begin
      reserve_applied_reg <= reserve_bank[pass_bank_reg];
    end
  end

  assign reserve_applied = reserve_applied_reg;

  // -------------------------------------------------------------------------
  // APB read data
  // -------------------------------------------------------------------------
  reg [ 2:0] s1_acc_reg_sel;
  reg        acc_rdata_valid_reg;
  reg [31:0] acc_rdata_reg;

  always @(posedge clk) begin
    s1_acc_reg_sel <= acc_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_rdata_valid_reg <= 1'b0;
    end else begin
      acc_rdata_valid_reg <= s1_acc_reg;
    end
  end

  always @(posedge clk) begin
    case (s1_acc_reg_sel)
      REG_CTRL:
      acc_rdata_reg <= {11'd0, ctrl_rdata[18:14], 1'b0, ctrl_rdata[13:11], 1'b0, ctrl_rdata[10:0]};
      REG_ADAPT: acc_rdata_reg <= {adapt_rdata[27:12], 4'd0, adapt_rdata[11:0]};
      REG_XFER: acc_rdata_reg <= {8'd0, xfer_rdata[21:18], 2'd0, xfer_rdata[17:0]};
      REG_TIME: acc_rdata_reg <= {8'd0, time_rdata[17:10], 6'd0, time_rdata[9:0]};
      REG_DETECT: acc_rdata_reg <= {{(32 - DETECT_W) {1'b0}}, detect_rdata};
      REG_NLP: acc_rdata_reg <= {8'd0, nlp_rdata[19:12], 4'd0, nlp_rdata[11:0]};
      REG_TONE: acc_rdata_reg <= {tone_rdata[24:17], 7'd0, tone_rdata[16:0]};
      default: acc_rdata_reg <= 32'd0;
    endcase
  end

  assign acc_rdata_valid = acc_rdata_valid_reg;
  assign acc_rdata       = acc_rdata_reg;

endmodule
