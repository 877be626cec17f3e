// =============================================================================
// slec_csr_stat_merge.v
// Round-robin merge of the statistics streams
// =============================================================================

`include "slec_defs.vh"

module slec_csr_stat_merge #(
    parameter SOURCES = 6,
    parameter CH_W    = 9,
    parameter SRC_W   = $clog2(SOURCES)
) (
    input wire clk,
    input wire rst_n,

    input  wire [                SOURCES-1:0] in_valid,
    output wire [                SOURCES-1:0] in_ready,
    input  wire [           SOURCES*CH_W-1:0] in_channel,
    input  wire [SOURCES*`SLEC_STAT_ID_W-1:0] in_id,
    input  wire [             SOURCES*32-1:0] in_value,

    output wire                       out_valid,
    input  wire                       out_ready,
    output wire [          SRC_W-1:0] out_source,
    output wire [           CH_W-1:0] out_channel,
    output wire [`SLEC_STAT_ID_W-1:0] out_id,
    output wire [               31:0] out_value
);

  // -------------------------------------------------------------------------
  // Grant
  // -------------------------------------------------------------------------
  // A grant that has not been taken is held, so the output stays stable while
  // it waits. Sources after the last grant rank first in the next one.
  reg     [        SOURCES-1:0] after_last_reg;
  reg                           locked_reg;
  reg     [        SOURCES-1:0] locked_grant_reg;

  wire    [        SOURCES-1:0] rotated = in_valid & after_last_reg;
  wire    [        SOURCES-1:0] candidates = (rotated != 0) ? rotated : in_valid;
  wire    [        SOURCES-1:0] first = candidates & (~candidates + 1'b1);
  wire    [        SOURCES-1:0] grant = locked_reg ? locked_grant_reg : first;

  // Granted payload
  reg     [          SRC_W-1:0] source;
  reg     [           CH_W-1:0] channel;
  reg     [`SLEC_STAT_ID_W-1:0] id;
  reg     [               31:0] value;
  integer                       index;

  always @(*) begin
    source  = {SRC_W{1'b0}};
    channel = {CH_W{1'b0}};
    id      = {`SLEC_STAT_ID_W{1'b0}};
    value   = 32'd0;
    for (index = 0; index < SOURCES; index = index + 1) begin
      if (grant[index]) begin
        source  = source | index[SRC_W-1:0];
        channel = channel | in_channel[index*CH_W+:CH_W];
        id      = id | in_id[index*`SLEC_STAT_ID_W+:`SLEC_STAT_ID_W];
        value   = value | in_value[index*32+:32];
      end
    end
  end

  assign out_valid   = |in_valid;
  assign out_source  = source;
  assign out_channel = channel;
  assign out_id      = id;
  assign out_value   = value;
  assign in_ready    = out_ready ? grant : {SOURCES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      after_last_reg   <= {SOURCES{1'b0}};
      locked_reg       <= 1'b0;
      locked_grant_reg <= {SOURCES{1'b0}};
    end else begin
      locked_reg       <= out_valid && !out_ready;
      locked_grant_reg <= grant;
      if (out_valid && out_ready) begin
        after_last_reg <= ~(grant | (grant - 1'b1));
      end
    end
  end

endmodule
