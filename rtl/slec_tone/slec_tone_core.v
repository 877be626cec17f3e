// =============================================================================
// slec_tone_core.v
// Tone detector pipeline, channel state and update queues
// =============================================================================

`include "slec_defs.vh"

module slec_tone_core #(
    parameter NUM_CHANNELS = 512,
    parameter CH_W         = $clog2(NUM_CHANNELS)
) (
    input wire clk,
    input wire rst_n,

    input wire            init_valid,
    input wire [CH_W-1:0] init_index,

    input wire                   apply_valid,
    input wire [       CH_W-1:0] apply_channel,
    input wire [`SLEC_CFG_W-1:0] apply_cfg,
    input wire                   apply_new_call,
    input wire                   apply_tail_change,

    input wire [31:0] tone_frequency,
    input wire [31:0] tone_release,
    input wire        seq_lost,

    input wire                     ingress_fst_valid,
    input wire [         CH_W-1:0] ingress_fst_channel,
    input wire [`SLEC_LEVEL_W-1:0] ingress_fst_x_level,
    input wire [`SLEC_LEVEL_W-1:0] ingress_fst_z_level,
    input wire [`SLEC_FRAME_W-1:0] ingress_fst_x_data,
    input wire [`SLEC_FRAME_W-1:0] ingress_fst_z_data,

    output wire                     tone_fst_valid,
    output wire [         CH_W-1:0] tone_fst_channel,
    output wire [`SLEC_LEVEL_W-1:0] tone_fst_x_level,
    output wire [`SLEC_LEVEL_W-1:0] tone_fst_z_level,
    output wire                     tone_fst_disabled,

    output wire            cls_valid,
    input  wire            cls_ready,
    output wire [CH_W-1:0] cls_channel,
    output wire            cls_urgent,
    output wire            cls_active,

    output wire                       stat_valid,
    input  wire                       stat_ready,
    output wire [           CH_W-1:0] stat_channel,
    output wire [`SLEC_STAT_ID_W-1:0] stat_id,
    output wire [               31:0] stat_value
);

  localparam LEVEL_W = `SLEC_LEVEL_W;
  localparam FRAME_W = `SLEC_FRAME_W;
  localparam CFG_W = 26;
  localparam STREAM_W = 16;
  localparam CTL_W = 1 + 10 + 2 * STREAM_W;
  localparam SUMS_W = 144;
  localparam QUIET_W = 10;

  // Configuration word fields
  localparam CF_TONE = 0;
  localparam CF_LEVEL = 1;
  localparam CF_PURITY = 9;
  localparam CF_REVERSAL = 17;
  localparam CF_MIN_TIME = 18;

  // Control word fields
  localparam CT_X = 0;
  localparam CT_Z = STREAM_W;
  localparam CT_QUIET = 2 * STREAM_W;
  localparam CT_DIS = 2 * STREAM_W + QUIET_W;

  // ===========================================================================
  // Pass control and reference
  // ===========================================================================
  reg armed_reg;
  reg read_copy_reg;
  reg [15:0] phase_reg;
  reg [15:0] step_reg;
  reg [1:0] position_reg;
  reg [15:0] release_level_reg;
  reg [9:0] release_time_reg;
  reg open_d1_reg;

  wire pass_open = apply_valid && armed_reg;
  wire block_end = (position_reg == 2'd3);

  // A lost period in the opening cycle adds its frame with the old step too
  wire [15:0] frame_advance = {step_reg[12:0], 3'b000};
  wire [15:0] phase_advance = (pass_open && seq_lost) ? {frame_advance[14:0], 1'b0} : frame_advance;

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg         <= 1'b1;
      read_copy_reg     <= 1'b1;
      phase_reg         <= 16'd0;
      step_reg          <= 16'd0;
      position_reg      <= 2'd3;
      release_level_reg <= 16'd0;
      release_time_reg  <= 10'd0;
      open_d1_reg       <= 1'b0;
    end else begin
      open_d1_reg <= pass_open;
      if (ingress_fst_valid) begin
        armed_reg <= 1'b1;
      end else if (pass_open) begin
        armed_reg <= 1'b0;
      end
      if (pass_open || seq_lost) begin
        phase_reg <= phase_reg + phase_advance;
      end
      if (pass_open) begin
        read_copy_reg     <= !read_copy_reg;
        step_reg          <= tone_frequency[15:0];
        position_reg      <= position_reg + 2'd1;
        release_level_reg <= tone_release[15:0];
        release_time_reg  <= tone_release[25:16];
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Reserved register bits and the configuration fields of other units are ignored.
  wire unused_inputs = &{1'b0, tone_frequency[31:16], tone_release[31:26], apply_cfg};
  // verilator lint_on UNUSEDSIGNAL

  wire [63:0] coef_cos;
  wire [63:0] coef_sin;

  slec_tone_ref u_ref (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (open_d1_reg),
      .phase   (phase_reg),
      .step    (step_reg),
      .coef_cos(coef_cos),
      .coef_sin(coef_sin)
  );

  // ===========================================================================
  // Reset-pending and reported flags
  // ===========================================================================
  reg  [NUM_CHANNELS-1:0] pending_reg;
  reg  [NUM_CHANNELS-1:0] sent_class_reg;
  reg  [NUM_CHANNELS-1:0] sent_present_reg;
  reg  [NUM_CHANNELS-1:0] sent_disabled_reg;

  reg                     s1_valid_reg;
  reg  [        CH_W-1:0] s1_channel_reg;
  reg                     s13_valid_reg;
  reg  [        CH_W-1:0] s13_channel_reg;
  wire                    class_push;
  wire                    state_push;
  wire                    new_disabled;
  wire                    new_present;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg       <= {NUM_CHANNELS{1'b0}};
      sent_class_reg    <= {NUM_CHANNELS{1'b0}};
      sent_present_reg  <= {NUM_CHANNELS{1'b0}};
      sent_disabled_reg <= {NUM_CHANNELS{1'b0}};
    end else if (init_valid) begin
      pending_reg[init_index]       <= 1'b0;
      sent_class_reg[init_index]    <= 1'b0;
      sent_present_reg[init_index]  <= 1'b0;
      sent_disabled_reg[init_index] <= 1'b0;
    end else begin
      if (apply_valid && (apply_new_call || apply_tail_change)) begin
        pending_reg[apply_channel] <= 1'b1;
      end else if (s1_valid_reg) begin
        pending_reg[s1_channel_reg] <= 1'b0;
      end
      if (class_push) begin
        sent_class_reg[s13_channel_reg] <= new_disabled;
      end
      if (state_push) begin
        sent_present_reg[s13_channel_reg]  <= new_present;
        sent_disabled_reg[s13_channel_reg] <= new_disabled;
      end
    end
  end

  // ===========================================================================
  // Stage 1: beat registered
  // ===========================================================================
  reg [LEVEL_W-1:0] s1_x_level_reg;
  reg [LEVEL_W-1:0] s1_z_level_reg;
  reg [FRAME_W-1:0] s1_x_data_reg;
  reg [FRAME_W-1:0] s1_z_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= ingress_fst_valid;
    end
    s1_channel_reg <= ingress_fst_channel;
    s1_x_level_reg <= ingress_fst_x_level;
    s1_z_level_reg <= ingress_fst_z_level;
    s1_x_data_reg  <= ingress_fst_x_data;
    s1_z_data_reg  <= ingress_fst_z_data;
  end

  // ===========================================================================
  // Configuration and control RAMs, read in stage 1
  // ===========================================================================
  wire [CFG_W-1:0] apply_word = {
    apply_cfg[`SLEC_CFG_TONE_MIN_MSB:`SLEC_CFG_TONE_MIN_LSB],
    apply_cfg[`SLEC_CFG_TONE_REVERSAL],
    apply_cfg[`SLEC_CFG_TONE_PURITY_MSB:`SLEC_CFG_TONE_PURITY_LSB],
    apply_cfg[`SLEC_CFG_TONE_LEVEL_MSB:`SLEC_CFG_TONE_LEVEL_LSB],
    apply_cfg[`SLEC_CFG_TONE]
  };

  wire cfg_write = init_valid || apply_valid;
  wire [CFG_W-1:0] cfg_rdata;

  // An apply write wins over a beat read, and the checker shows they never meet
  slec_ram_sp #(
      .WIDTH (CFG_W),
      .DEPTH (NUM_CHANNELS),
      .ADDR_W(CH_W)
  ) u_cfg_ram (
      .clk  (clk),
      .ce   (cfg_write || s1_valid_reg),
      .we   (cfg_write),
      .addr (init_valid ? init_index : apply_valid ? apply_channel : s1_channel_reg),
      .wdata(init_valid ? {CFG_W{1'b0}} : apply_word),
      .rdata(cfg_rdata)
  );

  wire                s7_valid;
  wire [    CH_W-1:0] s7_channel;
  wire [  SUMS_W-1:0] x_sums_out;
  wire [  SUMS_W-1:0] z_sums_out;
  reg                 s5_valid_reg;
  reg  [    CH_W-1:0] s5_channel_reg;
  reg  [   CTL_W-1:0] ctl_wdata;
  wire [   CTL_W-1:0] ctl_rdata_copy [0:1];
  wire [2*SUMS_W-1:0] sums_rdata_copy[0:1];

  // Two copies that swap roles at each pass, so a pass only reads one and
  // only writes the other whatever the spacing of its beats.
  genvar copy;
  generate
    for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
      wire ctl_init = init_valid && (copy == 0);
      wire ctl_wr = ctl_init || (s13_valid_reg && (read_copy_reg != copy));
      wire ctl_rd = s1_valid_reg && (read_copy_reg == copy);
      wire sums_wr = ctl_init || (s7_valid && (read_copy_reg != copy));
      wire sums_rd = s5_valid_reg && (read_copy_reg == copy);

      slec_ram_sp #(
          .WIDTH (CTL_W),
          .DEPTH (NUM_CHANNELS),
          .ADDR_W(CH_W)
      ) u_ctl_ram (
          .clk  (clk),
          .ce   (ctl_wr || ctl_rd),
          .we   (ctl_wr),
          .addr (ctl_init ? init_index : ctl_wr ? s13_channel_reg : s1_channel_reg),
          .wdata(ctl_init ? {CTL_W{1'b0}} : ctl_wdata),
          .rdata(ctl_rdata_copy[copy])
      );

      slec_ram_sp #(
          .WIDTH (2 * SUMS_W),
          .DEPTH (NUM_CHANNELS),
          .ADDR_W(CH_W)
      ) u_sums_ram (
          .clk  (clk),
          .ce   (sums_wr || sums_rd),
          .we   (sums_wr),
          .addr (ctl_init ? init_index : sums_wr ? s7_channel : s5_channel_reg),
          .wdata(ctl_init ? {2 * SUMS_W{1'b0}} : {z_sums_out, x_sums_out}),
          .rdata(sums_rdata_copy[copy])
      );
    end
  endgenerate

  wire [   CTL_W-1:0] ctl_rdata = ctl_rdata_copy[read_copy_reg];
  wire [2*SUMS_W-1:0] sums_rdata = sums_rdata_copy[read_copy_reg];

  // ===========================================================================
  // Stage 2: flags looked up, RAM data next cycle
  // ===========================================================================
  reg                 s2_valid_reg;
  reg  [    CH_W-1:0] s2_channel_reg;
  reg  [ LEVEL_W-1:0] s2_x_level_reg;
  reg  [ LEVEL_W-1:0] s2_z_level_reg;
  reg                 s2_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
    s2_channel_reg <= s1_channel_reg;
    s2_x_level_reg <= s1_x_level_reg;
    s2_z_level_reg <= s1_z_level_reg;
    s2_pending_reg <= pending_reg[s1_channel_reg];
  end

  wire               s2_enable = cfg_rdata[CF_TONE];
  wire               s2_reset = s2_pending_reg || !s2_enable;

  // ---------------------------------------------------------------------------
  // Forwarded stream
  // ---------------------------------------------------------------------------
  reg                fst_valid_reg;
  reg  [   CH_W-1:0] fst_channel_reg;
  reg  [LEVEL_W-1:0] fst_x_level_reg;
  reg  [LEVEL_W-1:0] fst_z_level_reg;
  reg                fst_disabled_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fst_valid_reg <= 1'b0;
    end else begin
      fst_valid_reg <= s2_valid_reg;
    end
    fst_channel_reg  <= s2_channel_reg;
    fst_x_level_reg  <= s2_x_level_reg;
    fst_z_level_reg  <= s2_z_level_reg;
    fst_disabled_reg <= ctl_rdata[CT_DIS] && !s2_reset;
  end

  assign tone_fst_valid    = fst_valid_reg;
  assign tone_fst_channel  = fst_channel_reg;
  assign tone_fst_x_level  = fst_x_level_reg;
  assign tone_fst_z_level  = fst_z_level_reg;
  assign tone_fst_disabled = fst_disabled_reg;

  // ===========================================================================
  // Stage 3: state with reset applied
  // ===========================================================================
  reg               s3_valid_reg;
  reg [   CH_W-1:0] s3_channel_reg;
  reg [LEVEL_W-1:0] s3_x_level_reg;
  reg [LEVEL_W-1:0] s3_z_level_reg;
  reg [  CFG_W-1:0] s3_cfg_reg;
  reg               s3_pending_reg;
  reg [  CTL_W-1:0] s3_ctl_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
    s3_channel_reg <= s2_channel_reg;
    s3_x_level_reg <= s2_x_level_reg;
    s3_z_level_reg <= s2_z_level_reg;
    s3_cfg_reg     <= cfg_rdata;
    s3_pending_reg <= s2_pending_reg;
    s3_ctl_reg     <= s2_reset ? {CTL_W{1'b0}} : ctl_rdata;
  end

  // ===========================================================================
  // Stage 4: release
  // ===========================================================================
  wire s3_disabled = s3_ctl_reg[CT_DIS];
  wire [QUIET_W-1:0] s3_quiet = s3_ctl_reg[CT_QUIET+:QUIET_W];
  wire               quiet_frame = (s3_x_level_reg < {3'b000, release_level_reg}) &&
                                   (s3_z_level_reg < {3'b000, release_level_reg});
  wire [QUIET_W:0] quiet_count = {1'b0, s3_quiet} + 1'b1;

  reg release_disabled;
  reg [QUIET_W-1:0] release_quiet;

  always @(*) begin
    release_disabled = s3_disabled;
    release_quiet    = s3_quiet;
    if (s3_disabled) begin
      if (!quiet_frame) begin
        release_quiet = {QUIET_W{1'b0}};
      end else if (quiet_count >= {1'b0, release_time_reg}) begin
        release_disabled = 1'b0;
        release_quiet    = {QUIET_W{1'b0}};
      end else if (!quiet_count[QUIET_W]) begin
        release_quiet = quiet_count[QUIET_W-1:0];
      end
    end
  end

  reg               s4_valid_reg;
  reg [   CH_W-1:0] s4_channel_reg;
  reg [LEVEL_W-1:0] s4_x_level_reg;
  reg [LEVEL_W-1:0] s4_z_level_reg;
  reg [  CFG_W-1:0] s4_cfg_reg;
  reg               s4_pending_reg;
  reg [  CTL_W-1:0] s4_ctl_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
    s4_channel_reg <= s3_channel_reg;
    s4_x_level_reg <= s3_x_level_reg;
    s4_z_level_reg <= s3_z_level_reg;
    s4_cfg_reg     <= s3_cfg_reg;
    s4_pending_reg <= s3_pending_reg;
    s4_ctl_reg     <= {release_disabled, release_quiet, s3_ctl_reg[2*STREAM_W-1:0]};
  end

  // ===========================================================================
  // Stages 5 and 6: carried while the correlation completes
  // ===========================================================================
  reg [LEVEL_W-1:0] s5_x_level_reg;
  reg [LEVEL_W-1:0] s5_z_level_reg;
  reg [  CFG_W-1:0] s5_cfg_reg;
  reg               s5_pending_reg;
  reg [  CTL_W-1:0] s5_ctl_reg;

  reg               s6_valid_reg;
  reg [   CH_W-1:0] s6_channel_reg;
  reg [LEVEL_W-1:0] s6_x_level_reg;
  reg [LEVEL_W-1:0] s6_z_level_reg;
  reg [  CFG_W-1:0] s6_cfg_reg;
  reg               s6_pending_reg;
  reg [  CTL_W-1:0] s6_ctl_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s5_valid_reg <= 1'b0;
      s6_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
      s6_valid_reg <= s5_valid_reg;
    end
    s5_channel_reg <= s4_channel_reg;
    s5_x_level_reg <= s4_x_level_reg;
    s5_z_level_reg <= s4_z_level_reg;
    s5_cfg_reg     <= s4_cfg_reg;
    s5_pending_reg <= s4_pending_reg;
    s5_ctl_reg     <= s4_ctl_reg;
    s6_channel_reg <= s5_channel_reg;
    s6_x_level_reg <= s5_x_level_reg;
    s6_z_level_reg <= s5_z_level_reg;
    s6_cfg_reg     <= s5_cfg_reg;
    s6_pending_reg <= s5_pending_reg;
    s6_ctl_reg     <= s5_ctl_reg;
  end

  // ===========================================================================
  // Correlation and stream tests
  // ===========================================================================
  wire [14:0] x_frame_i;
  wire [14:0] x_frame_q;
  wire [14:0] z_frame_i;
  wire [14:0] z_frame_q;

  slec_tone_corr u_x_corr (
      .clk     (clk),
      .data    (s1_x_data_reg),
      .coef_cos(coef_cos),
      .coef_sin(coef_sin),
      .frame_i (x_frame_i),
      .frame_q (x_frame_q)
  );

  slec_tone_corr u_z_corr (
      .clk     (clk),
      .data    (s1_z_data_reg),
      .coef_cos(coef_cos),
      .coef_sin(coef_sin),
      .frame_i (z_frame_i),
      .frame_q (z_frame_q)
  );

  wire                s6_enable = s6_cfg_reg[CF_TONE];
  wire                s6_clear = s6_pending_reg || !s6_enable;
  wire [   CTL_W-1:0] s12_ctl;
  wire [STREAM_W-1:0] x_state_out;
  wire [STREAM_W-1:0] z_state_out;
  wire                x_present;
  wire                z_present;
  wire                x_qualify;
  wire                z_qualify;

  slec_tone_stream u_x_stream (
      .clk         (clk),
      .clear       (s6_clear),
      .enable      (s6_enable),
      .block_end   (block_end),
      .sums_in     (sums_rdata[0+:SUMS_W]),
      .frame_i     (x_frame_i),
      .frame_q     (x_frame_q),
      .level       (s6_x_level_reg),
      .cfg_level   (s6_cfg_reg[CF_LEVEL+:8]),
      .cfg_purity  (s6_cfg_reg[CF_PURITY+:8]),
      .cfg_reversal(s6_cfg_reg[CF_REVERSAL]),
      .cfg_min_time(s6_cfg_reg[CF_MIN_TIME+:8]),
      .sums_out    (x_sums_out),
      .state_in    (s12_ctl[CT_X+:STREAM_W]),
      .state_out   (x_state_out),
      .present     (x_present),
      .qualify     (x_qualify)
  );

  slec_tone_stream u_z_stream (
      .clk         (clk),
      .clear       (s6_clear),
      .enable      (s6_enable),
      .block_end   (block_end),
      .sums_in     (sums_rdata[SUMS_W+:SUMS_W]),
      .frame_i     (z_frame_i),
      .frame_q     (z_frame_q),
      .level       (s6_z_level_reg),
      .cfg_level   (s6_cfg_reg[CF_LEVEL+:8]),
      .cfg_purity  (s6_cfg_reg[CF_PURITY+:8]),
      .cfg_reversal(s6_cfg_reg[CF_REVERSAL]),
      .cfg_min_time(s6_cfg_reg[CF_MIN_TIME+:8]),
      .sums_out    (z_sums_out),
      .state_in    (s12_ctl[CT_Z+:STREAM_W]),
      .state_out   (z_state_out),
      .present     (z_present),
      .qualify     (z_qualify)
  );

  // ===========================================================================
  // Stages 7 to 12: channel state carried beside the stream tests
  // ===========================================================================
  localparam CARRY = 6;

  reg     [ CH_W-1:0] carry_channel_reg[0:CARRY-1];
  reg     [CTL_W-1:0] carry_ctl_reg    [0:CARRY-1];
  reg     [CARRY-1:0] carry_valid_reg;

  integer             st;

  always @(posedge clk) begin
    if (!rst_n) begin
      carry_valid_reg <= {CARRY{1'b0}};
    end else begin
      carry_valid_reg <= {carry_valid_reg[CARRY-2:0], s6_valid_reg};
    end
    carry_channel_reg[0] <= s6_channel_reg;
    carry_ctl_reg[0]     <= s6_ctl_reg;
    for (st = 1; st < CARRY; st = st + 1) begin
      carry_channel_reg[st] <= carry_channel_reg[st-1];
      carry_ctl_reg[st]     <= carry_ctl_reg[st-1];
    end
  end

  assign s7_valid   = carry_valid_reg[0];
  assign s7_channel = carry_channel_reg[0];
  assign s12_ctl    = carry_ctl_reg[CARRY-1];

  // ===========================================================================
  // Stage 13: detection, write-back and updates
  // ===========================================================================
  reg               s13_disabled_reg;
  reg [QUIET_W-1:0] s13_quiet_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s13_valid_reg <= 1'b0;
    end else begin
      s13_valid_reg <= carry_valid_reg[CARRY-1];
    end
    s13_channel_reg  <= carry_channel_reg[CARRY-1];
    s13_disabled_reg <= s12_ctl[CT_DIS];
    s13_quiet_reg    <= s12_ctl[CT_QUIET+:QUIET_W];
  end

  wire detect = (x_qualify || z_qualify) && !s13_disabled_reg;

  assign new_disabled = s13_disabled_reg || detect;
  assign new_present  = x_present || z_present;

  always @(*) begin
    ctl_wdata = {new_disabled, detect ? {QUIET_W{1'b0}} : s13_quiet_reg, z_state_out, x_state_out};
  end

  wire class_offer = s13_valid_reg && (new_disabled != sent_class_reg[s13_channel_reg]);
  wire state_offer = s13_valid_reg && ((new_present != sent_present_reg[s13_channel_reg]) ||
                                       (new_disabled != sent_disabled_reg[s13_channel_reg]));
  wire class_full;
  wire state_full;

  assign class_push = class_offer && !class_full;
  assign state_push = state_offer && !state_full;

  // ---------------------------------------------------------------------------
  // Update queues
  // ---------------------------------------------------------------------------
  wire [  CH_W:0] class_head;
  wire [CH_W+1:0] state_head;

  slec_tone_fifo #(
      .WIDTH(CH_W + 1)
  ) u_class_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (class_push),
      .push_data({s13_channel_reg, !new_disabled}),
      .full     (class_full),
      .m_valid  (cls_valid),
      .m_ready  (cls_ready),
      .m_data   (class_head)
  );

  slec_tone_fifo #(
      .WIDTH(CH_W + 2)
  ) u_state_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (state_push),
      .push_data({s13_channel_reg, new_disabled, new_present}),
      .full     (state_full),
      .m_valid  (stat_valid),
      .m_ready  (stat_ready),
      .m_data   (state_head)
  );

  assign cls_channel = class_head[CH_W:1];
  assign cls_active = class_head[0];
  assign cls_urgent = 1'b0;

  assign stat_channel = state_head[CH_W+1:2];
  assign stat_id = `SLEC_STAT_STATE;
  assign stat_value = {13'd0, state_head[1], state_head[0], {`SLEC_STATE_TONE_PRESENT{1'b0}}};

endmodule
