// =============================================================================
// slec_egress.v
// Send-out: mute, bypass, G.711 compression
// =============================================================================

`include "slec_defs.vh"

module slec_egress #(
    parameter NUM_CHANNELS = 512,
    parameter CH_W         = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1,
    parameter FIFO_DEPTH   = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire                     cf_valid,
    output wire                     cf_ready,
    input  wire [         CH_W-1:0] cf_channel,
    input  wire [`SLEC_FRAME_W-1:0] cf_data,
    input  wire [`SLEC_FRAME_W-1:0] cf_raw,
    // verilator lint_off UNUSEDSIGNAL
    // Receive-in flags do not affect send-out.
    input  wire [`SLEC_FLAGS_W-1:0] cf_flags,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [  `SLEC_LAW_W-1:0] cf_law,
    input  wire                     cf_bypass,
    input  wire                     cf_mute,

    output wire [ `SLEC_AXIS_W-1:0] m_axis_sout_tdata,
    output wire [`SLEC_TUSER_W-1:0] m_axis_sout_tuser,
    output wire                     m_axis_sout_tlast,
    output wire                     m_axis_sout_tvalid,
    input  wire                     m_axis_sout_tready
);

  // -------------------------------------------------------------------------
  // Reset stage
  // -------------------------------------------------------------------------
  wire rst_n_local;

  slec_reset_stage #(
      .COPIES(1)
  ) u_reset_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_n_local(rst_n_local)
  );

  // -------------------------------------------------------------------------
  // Parameters
  // -------------------------------------------------------------------------
  localparam SAMPLES = `SLEC_FRAME_SAMPLES;
  localparam SAMPLE_W = `SLEC_SAMPLE_W;
  localparam FRAME_W = `SLEC_FRAME_W;
  localparam CODE_W = 8;
  localparam CODES_W = SAMPLES * CODE_W;
  localparam BEAT_W = `SLEC_AXIS_W;
  localparam LAW_W = `SLEC_LAW_W;
  localparam ENTRY_W = FRAME_W + LAW_W + CH_W;
  localparam PTR_W = (FIFO_DEPTH > 1) ? $clog2(FIFO_DEPTH) : 1;
  localparam COUNT_W = $clog2(FIFO_DEPTH + 1);

  localparam [1:0] LAST_BEAT_LINEAR = 2'd3;
  localparam [1:0] LAST_BEAT_G711 = 2'd1;

  localparam [COUNT_W-1:0] CREDITS_FULL = FIFO_DEPTH[COUNT_W-1:0];
  localparam [PTR_W-1:0] PTR_LAST = FIFO_DEPTH[PTR_W-1:0] - 1'b1;

  // -------------------------------------------------------------------------
  // Input acceptance
  // -------------------------------------------------------------------------
  // Credits count FIFO entries not yet claimed by a frame in the pipeline,
  // so cf_ready depends on registers only.
  reg                active_reg;
  reg  [COUNT_W-1:0] credits_reg;
  wire               accept;
  wire               pop;

  assign cf_ready = active_reg && (credits_reg != {COUNT_W{1'b0}});
  assign accept   = cf_valid && cf_ready;

  always @(posedge clk) begin
    if (!rst_n_local) begin
      active_reg  <= 1'b0;
      credits_reg <= CREDITS_FULL;
    end else begin
      active_reg <= 1'b1;
      case ({
        accept, pop
      })
        2'b10:   credits_reg <= credits_reg - 1'b1;
        2'b01:   credits_reg <= credits_reg + 1'b1;
        default: credits_reg <= credits_reg;
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Payload selection
  // -------------------------------------------------------------------------
  // G.711 payloads are eight codes in the low 64 bits, code i in bits
  // 8i+7:8i, so beat k is bits 32k+31:32k for every law.
  wire               is_g711;
  wire               is_ulaw;
  wire               sin_absent;
  wire [ CODE_W-1:0] silence_code;
  wire [CODES_W-1:0] raw_codes;
  reg  [FRAME_W-1:0] direct_payload;
  wire               use_codes;

  assign is_g711      = (cf_law != `SLEC_LAW_LINEAR);
  assign is_ulaw      = (cf_law == `SLEC_LAW_ULAW);
  assign sin_absent   = cf_flags[`SLEC_FLAG_SIN_MISSING] || cf_flags[`SLEC_FLAG_SIN_LATE];
  assign silence_code = is_ulaw ? `SLEC_ULAW_SILENCE : `SLEC_ALAW_SILENCE;
  assign use_codes    = is_g711 && !cf_mute && !cf_bypass;

  genvar i;
  generate
    for (i = 0; i < SAMPLES; i = i + 1) begin : g_raw
      assign raw_codes[i*CODE_W+:CODE_W] = cf_raw[i*SAMPLE_W+:CODE_W];
    end
  endgenerate

  always @(*) begin
    if (cf_mute || (cf_bypass && sin_absent)) begin
      direct_payload = is_g711 ? {{(FRAME_W - CODES_W){1'b0}},
                                        {SAMPLES{silence_code}}} :
                                       {FRAME_W{1'b0}};
    end else if (cf_bypass) begin
      direct_payload = is_g711 ? {{(FRAME_W - CODES_W) {1'b0}}, raw_codes} : cf_raw;
    end else begin
      direct_payload = cf_data;
    end
  end

  // -------------------------------------------------------------------------
  // Compressors
  // -------------------------------------------------------------------------
  wire [CODES_W-1:0] codes;

  generate
    for (i = 0; i < SAMPLES; i = i + 1) begin : g_codec
      slec_egress_g711 u_g711 (
          .clk   (clk),
          .sample(cf_data[i*SAMPLE_W +: SAMPLE_W]),
          .law_mu(is_ulaw),
          .code  (codes[i*CODE_W +: CODE_W])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Side pipeline, aligned with the compressors
  // -------------------------------------------------------------------------
  reg               s1_valid_reg;
  reg [   CH_W-1:0] s1_channel_reg;
  reg [  LAW_W-1:0] s1_law_reg;
  reg               s1_use_codes_reg;
  reg [FRAME_W-1:0] s1_payload_reg;
  reg               s2_valid_reg;
  reg [   CH_W-1:0] s2_channel_reg;
  reg [  LAW_W-1:0] s2_law_reg;
  reg               s2_use_codes_reg;
  reg [FRAME_W-1:0] s2_payload_reg;

  always @(posedge clk) begin
    if (!rst_n_local) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= accept;
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s1_channel_reg   <= cf_channel;
    s1_law_reg       <= cf_law;
    s1_use_codes_reg <= use_codes;
    s1_payload_reg   <= direct_payload;
    s2_channel_reg   <= s1_channel_reg;
    s2_law_reg       <= s1_law_reg;
    s2_use_codes_reg <= s1_use_codes_reg;
    s2_payload_reg   <= s1_payload_reg;
  end

  // -------------------------------------------------------------------------
  // Output FIFO
  // -------------------------------------------------------------------------
  reg  [ENTRY_W-1:0] fifo_mem       [0:FIFO_DEPTH-1];
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [COUNT_W-1:0] fifo_count_reg;
  wire [FRAME_W-1:0] wr_payload;
  wire [ENTRY_W-1:0] head;
  wire               fifo_empty;

  assign wr_payload = s2_use_codes_reg ? {{(FRAME_W - CODES_W) {1'b0}}, codes} : s2_payload_reg;
  assign head       = fifo_mem[rd_ptr_reg];
  assign fifo_empty = (fifo_count_reg == {COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      fifo_mem[wr_ptr_reg] <= {s2_channel_reg, s2_law_reg, wr_payload};
    end
  end

  always @(posedge clk) begin
    if (!rst_n_local) begin
      wr_ptr_reg     <= {PTR_W{1'b0}};
      rd_ptr_reg     <= {PTR_W{1'b0}};
      fifo_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (s2_valid_reg) begin
        wr_ptr_reg <= (wr_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      case ({
        s2_valid_reg, pop
      })
        2'b10:   fifo_count_reg <= fifo_count_reg + 1'b1;
        2'b01:   fifo_count_reg <= fifo_count_reg - 1'b1;
        default: fifo_count_reg <= fifo_count_reg;
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Beat serializer
  // -------------------------------------------------------------------------
  wire [FRAME_W-1:0] head_payload;
  wire [  LAW_W-1:0] head_law;
  wire [   CH_W-1:0] head_channel;
  wire [        1:0] head_last_beat;
  wire               load;
  wire               head_done;

  reg  [        1:0] beat_reg;
  reg                out_valid_reg;
  reg  [ BEAT_W-1:0] out_data_reg;
  reg  [   CH_W-1:0] out_channel_reg;
  reg                out_last_reg;

  assign head_payload   = head[FRAME_W-1:0];
  assign head_law       = head[FRAME_W+:LAW_W];
  assign head_channel   = head[FRAME_W+LAW_W+:CH_W];
  assign head_last_beat = (head_law == `SLEC_LAW_LINEAR) ? LAST_BEAT_LINEAR : LAST_BEAT_G711;
  assign load           = !out_valid_reg || m_axis_sout_tready;
  assign head_done      = (beat_reg == head_last_beat);
  assign pop            = load && !fifo_empty && head_done;

  always @(posedge clk) begin
    if (!rst_n_local) begin
      beat_reg      <= 2'd0;
      out_valid_reg <= 1'b0;
    end else if (load) begin
      out_valid_reg <= !fifo_empty;
      if (!fifo_empty) begin
        beat_reg <= head_done ? 2'd0 : beat_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (load && !fifo_empty) begin
      out_data_reg    <= head_payload[beat_reg*BEAT_W +: BEAT_W];
      out_channel_reg <= head_channel;
      out_last_reg    <= head_done;
    end
  end

  assign m_axis_sout_tdata  = out_data_reg;
  assign m_axis_sout_tuser  = {{(`SLEC_TUSER_W - CH_W) {1'b0}}, out_channel_reg};
  assign m_axis_sout_tlast  = out_last_reg;
  assign m_axis_sout_tvalid = out_valid_reg;

endmodule
