// =============================================================================
// slec_fg_post.v
// Replica rounding, cancellation and frame level
// =============================================================================

`include "slec_defs.vh"

module slec_fg_post #(
    parameter CH_W      = 9,
    parameter META_W    = 13,
    parameter SIN_DEPTH = 8,
    parameter CF_DEPTH  = 4,
    parameter RESULT_W  = `SLEC_ACC_W - 14
) (
    input wire clk,
    input wire rst_n,

    // Send-in responses
    input  wire                     sin_reserve,
    output wire                     sin_credit,
    input  wire                     sin_rsp_valid,
    input  wire [`SLEC_FRAME_W-1:0] sin_rsp_z,
    input  wire [`SLEC_FRAME_W-1:0] sin_rsp_raw,
    input  wire [`SLEC_FLAGS_W-1:0] sin_rsp_flags,

    // MAC side
    input  wire                                    job_start,
    output wire                                    frame_ok,
    input  wire                                    result_valid,
    input  wire [`SLEC_FRAME_SAMPLES*RESULT_W-1:0] result_acc,
    input  wire [                      META_W-1:0] result_meta,

    // Cancelled frames
    output wire                     cf_valid,
    input  wire                     cf_ready,
    output wire [         CH_W-1:0] cf_channel,
    output wire [`SLEC_FRAME_W-1:0] cf_data,
    output wire [`SLEC_FRAME_W-1:0] cf_raw,
    output wire [`SLEC_FLAGS_W-1:0] cf_flags,
    output wire [  `SLEC_LAW_W-1:0] cf_law,
    output wire                     cf_bypass,
    output wire                     cf_mute,

    // Frame level
    output wire                     fst_valid,
    output wire [         CH_W-1:0] fst_channel,
    output wire [`SLEC_LEVEL_W-1:0] fst_level,
    output wire                     busy
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam SAMPLE_W = `SLEC_SAMPLE_W;
  localparam OUTPUTS = `SLEC_FRAME_SAMPLES;
  localparam FRAME_W = `SLEC_FRAME_W;
  localparam FLAGS_W = `SLEC_FLAGS_W;
  localparam LEVEL_W = `SLEC_LEVEL_W;
  localparam ROUND_W = RESULT_W - 1;
  localparam DIFF_W = SAMPLE_W + 1;
  localparam ABS_W = SAMPLE_W;
  localparam SIN_PTR_W = $clog2(SIN_DEPTH);
  localparam SIN_COUNT_W = $clog2(SIN_DEPTH + 1);
  localparam CF_COUNT_W = $clog2(CF_DEPTH + 1);
  localparam CF_W = FRAME_W + META_W;

  localparam signed [SAMPLE_W-1:0] SAMPLE_MAX = 16'sh7FFF;
  localparam signed [SAMPLE_W-1:0] SAMPLE_MIN = 16'sh8000;

  wire                   cf_accept = cf_valid & cf_ready;

  // ---------------------------------------------------------------------------
  // Send-in buffer
  // ---------------------------------------------------------------------------
  // Entries are reserved when the request is issued and freed when the frame
  // leaves on cf_*. z is read by the subtract stage through its own pointer,
  // and raw and flags are read at the head next to the outgoing frame.
  reg  [    FRAME_W-1:0] sin_z_reg                       [0:SIN_DEPTH-1];
  reg  [    FRAME_W-1:0] sin_raw_reg                     [0:SIN_DEPTH-1];
  reg  [    FLAGS_W-1:0] sin_flags_reg                   [0:SIN_DEPTH-1];
  reg  [  SIN_PTR_W-1:0] sin_write_ptr_reg;
  reg  [  SIN_PTR_W-1:0] sin_z_ptr_reg;
  reg  [  SIN_PTR_W-1:0] sin_head_ptr_reg;
  reg  [SIN_COUNT_W-1:0] sin_reserved_reg;
  reg  [SIN_COUNT_W-1:0] sin_unclaimed_reg;
  reg  [ CF_COUNT_W-1:0] frames_open_reg;
  reg                    round_valid_reg;

  always @(posedge clk) begin
    if (sin_rsp_valid) begin
      sin_z_reg[sin_write_ptr_reg]     <= sin_rsp_z;
      sin_raw_reg[sin_write_ptr_reg]   <= sin_rsp_raw;
      sin_flags_reg[sin_write_ptr_reg] <= sin_rsp_flags;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sin_write_ptr_reg <= {SIN_PTR_W{1'b0}};
      sin_z_ptr_reg     <= {SIN_PTR_W{1'b0}};
      sin_head_ptr_reg  <= {SIN_PTR_W{1'b0}};
      sin_reserved_reg  <= {SIN_COUNT_W{1'b0}};
      sin_unclaimed_reg <= {SIN_COUNT_W{1'b0}};
      frames_open_reg   <= {CF_COUNT_W{1'b0}};
    end else begin
      sin_write_ptr_reg <= sin_write_ptr_reg + sin_rsp_valid;
      sin_z_ptr_reg     <= sin_z_ptr_reg + round_valid_reg;
      sin_head_ptr_reg  <= sin_head_ptr_reg + cf_accept;
      sin_reserved_reg  <= sin_reserved_reg + sin_reserve - cf_accept;
      sin_unclaimed_reg <= sin_unclaimed_reg + sin_rsp_valid - job_start;
      frames_open_reg   <= frames_open_reg + job_start - cf_accept;
    end
  end

  assign sin_credit = (sin_reserved_reg < SIN_DEPTH);
  assign frame_ok   = (sin_unclaimed_reg != {SIN_COUNT_W{1'b0}}) & (frames_open_reg < CF_DEPTH);

  wire [      FRAME_W-1:0] z_frame = sin_z_reg[sin_z_ptr_reg];

  // ---------------------------------------------------------------------------
  // Rounding and cancellation
  // ---------------------------------------------------------------------------
  reg  [       META_W-1:0] round_meta_reg;
  reg                      diff_valid_reg;
  reg  [       META_W-1:0] diff_meta_reg;
  reg                      abs_valid_reg;
  reg  [         CH_W-1:0] abs_channel_reg;

  wire [      FRAME_W-1:0] error_frame;
  wire [OUTPUTS*ABS_W-1:0] error_abs;

  always @(posedge clk) begin
    if (!rst_n) begin
      round_valid_reg <= 1'b0;
      diff_valid_reg  <= 1'b0;
      abs_valid_reg   <= 1'b0;
    end else begin
      round_valid_reg <= result_valid;
      diff_valid_reg  <= round_valid_reg;
      abs_valid_reg   <= diff_valid_reg;
    end
  end

  always @(posedge clk) begin
    round_meta_reg  <= result_meta;
    diff_meta_reg   <= round_meta_reg;
    abs_channel_reg <= diff_meta_reg[CH_W-1:0];
  end

  genvar o;
  generate
    for (o = 0; o < OUTPUTS; o = o + 1) begin : g_sample
      wire [RESULT_W-1:0] acc_upper = result_acc[RESULT_W*o+:RESULT_W];
      wire signed [SAMPLE_W-1:0] z = z_frame[SAMPLE_W*o+:SAMPLE_W];
      reg signed [ROUND_W-1:0] round_reg;
      reg signed [DIFF_W-1:0] diff_reg;
      reg [ABS_W-1:0] abs_reg;

      // (acc + 2^14) >>> 15, as the upper bits plus the rounding bit
      always @(posedge clk) begin
        round_reg <= acc_upper[ROUND_W:1] + {{(ROUND_W - 1) {1'b0}}, acc_upper[0]};
      end

      // Saturate the replica and subtract it
      wire round_high = ~round_reg[ROUND_W-1] & (|round_reg[ROUND_W-2:SAMPLE_W-1]);
      wire round_low = round_reg[ROUND_W-1] & ~(&round_reg[ROUND_W-2:SAMPLE_W-1]);
      wire signed [SAMPLE_W-1:0] replica = round_high ? SAMPLE_MAX :
                                           round_low ? SAMPLE_MIN : round_reg[SAMPLE_W-1:0];

      always @(posedge clk) begin
        diff_reg <= {z[SAMPLE_W-1], z} - {replica[SAMPLE_W-1], replica};
      end

      // Saturate the error and take its magnitude
      wire diff_high = ~diff_reg[DIFF_W-1] & diff_reg[DIFF_W-2];
      wire diff_low = diff_reg[DIFF_W-1] & ~diff_reg[DIFF_W-2];
      wire signed [SAMPLE_W-1:0] error = diff_high ? SAMPLE_MAX :
                                         diff_low ? SAMPLE_MIN : diff_reg[SAMPLE_W-1:0];

      // The magnitude is unsigned, so -32768 maps to 32768 without overflow
      always @(posedge clk) begin
        abs_reg <= error[SAMPLE_W-1] ? (~error + 1'b1) : error;
      end

      assign error_frame[SAMPLE_W*o+:SAMPLE_W] = error;
      assign error_abs[ABS_W*o+:ABS_W]         = abs_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Cancelled frame queue
  // ---------------------------------------------------------------------------
  // Space is reserved when the MAC starts a job, so a push never finds the
  // queue full.
  wire [CF_W-1:0] cf_head;
  wire [CF_COUNT_W-1:0] cf_count;

  slec_fg_fifo #(
      .WIDTH(CF_W),
      .DEPTH(CF_DEPTH)
  ) u_cf_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (diff_valid_reg),
      .push_data({error_frame, diff_meta_reg}),
      .pop      (cf_accept),
      .head     (cf_head),
      .count    (cf_count)
  );

  assign cf_valid   = (cf_count != {CF_COUNT_W{1'b0}});
  assign cf_data    = cf_head[CF_W-1:META_W];
  assign cf_channel = cf_head[CH_W-1:0];
  assign cf_law     = cf_head[CH_W+:`SLEC_LAW_W];
  assign cf_bypass  = cf_head[CH_W+`SLEC_LAW_W];
  assign cf_mute    = cf_head[CH_W+`SLEC_LAW_W+1];
  assign cf_raw     = sin_raw_reg[sin_head_ptr_reg];
  assign cf_flags   = sin_flags_reg[sin_head_ptr_reg];

  // ---------------------------------------------------------------------------
  // Frame level
  // ---------------------------------------------------------------------------
  reg                   pair_valid_reg;
  reg     [   CH_W-1:0] pair_channel_reg;
  reg     [    ABS_W:0] pair_reg         [0:3];
  reg                   quad_valid_reg;
  reg     [   CH_W-1:0] quad_channel_reg;
  reg     [  ABS_W+1:0] quad_reg         [0:1];
  reg                   fst_valid_reg;
  reg     [   CH_W-1:0] fst_channel_reg;
  reg     [LEVEL_W-1:0] fst_level_reg;

  integer               k;

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_valid_reg <= 1'b0;
      quad_valid_reg <= 1'b0;
      fst_valid_reg  <= 1'b0;
    end else begin
      pair_valid_reg <= abs_valid_reg;
      quad_valid_reg <= pair_valid_reg;
      fst_valid_reg  <= quad_valid_reg;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < 4; k = k + 1) begin
      pair_reg[k] <= {1'b0, error_abs[ABS_W*2*k+:ABS_W]} + {1'b0, error_abs[ABS_W*(2*k+1)+:ABS_W]};
    end
    for (k = 0; k < 2; k = k + 1) begin
      quad_reg[k] <= {1'b0, pair_reg[2*k]} + {1'b0, pair_reg[2*k+1]};
    end
    fst_level_reg    <= {1'b0, quad_reg[0]} + {1'b0, quad_reg[1]};
    pair_channel_reg <= abs_channel_reg;
    quad_channel_reg <= pair_channel_reg;
    fst_channel_reg  <= quad_channel_reg;
  end

  assign fst_valid = fst_valid_reg;
  assign fst_channel = fst_channel_reg;
  assign fst_level = fst_level_reg;
  assign busy = (frames_open_reg != {CF_COUNT_W{1'b0}}) | round_valid_reg | diff_valid_reg |
                abs_valid_reg | pair_valid_reg | quad_valid_reg | fst_valid_reg;

endmodule
