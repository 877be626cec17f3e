// =============================================================================
// slec_nlp_stat.v
// Statistics queue, one frame's updates per entry
// =============================================================================

`include "slec_defs.vh"

module slec_nlp_stat #(
    parameter CH_W    = 9,
    // Pointers wrap freely, so DEPTH must be a power of two
    parameter DEPTH   = 4,
    parameter PTR_W   = $clog2(DEPTH),
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    input wire                     push,
    input wire [         CH_W-1:0] push_channel,
    input wire                     push_state,
    input wire                     push_clipped,
    input wire                     push_noise,
    input wire                     push_suppress,
    input wire [`SLEC_LEVEL_W-1:0] push_noise_level,

    output wire                       stat_valid,
    input  wire                       stat_ready,
    output wire [           CH_W-1:0] stat_channel,
    output reg  [`SLEC_STAT_ID_W-1:0] stat_id,
    output reg  [               31:0] stat_value,

    output wire               pop,
    output wire [COUNT_W-1:0] count
);

  localparam ENTRY_W = CH_W + 3 + 1 + `SLEC_LEVEL_W;

  reg  [      ENTRY_W-1:0] entry_reg                                      [0:DEPTH-1];
  reg  [        PTR_W-1:0] read_ptr_reg;
  reg  [        PTR_W-1:0] write_ptr_reg;
  reg  [      COUNT_W-1:0] count_reg;
  reg  [              2:0] sent_reg;

  wire [      ENTRY_W-1:0] head = entry_reg[read_ptr_reg];
  wire [              2:0] wanted = head[`SLEC_LEVEL_W+3:`SLEC_LEVEL_W+1];
  wire [              2:0] pending = wanted & ~sent_reg;
  wire                     suppress = head[`SLEC_LEVEL_W];
  wire [`SLEC_LEVEL_W-1:0] noise_level = head[`SLEC_LEVEL_W-1:0];
  reg  [              2:0] pick;

  // -------------------------------------------------------------------------
  // Queue
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (push) begin
      entry_reg[write_ptr_reg] <= {
        push_channel, push_state, push_clipped, push_noise, push_suppress, push_noise_level
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_ptr_reg  <= {PTR_W{1'b0}};
      write_ptr_reg <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
    end else begin
      read_ptr_reg  <= read_ptr_reg + pop;
      write_ptr_reg <= write_ptr_reg + push;
      count_reg     <= count_reg + push - pop;
    end
  end

  // -------------------------------------------------------------------------
  // Serializer
  // -------------------------------------------------------------------------
  // Order within a frame: STATE, NEAR_CLIPPED, NOISE
  always @(*) begin
    if (pending[2]) begin
      pick       = 3'b100;
      stat_id    = `SLEC_STAT_STATE;
      stat_value = {15'd0, suppress, 16'd0};
    end else if (pending[1]) begin
      pick       = 3'b010;
      stat_id    = `SLEC_STAT_NEAR_CLIPPED;
      stat_value = 32'd1;
    end else begin
      pick       = 3'b001;
      stat_id    = `SLEC_STAT_NOISE;
      stat_value = {{(32 - `SLEC_LEVEL_W) {1'b0}}, noise_level};
    end
  end

  wire take = stat_valid && stat_ready;

  assign pop = take && ((pending & ~pick) == 3'b000);

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_reg <= 3'b000;
    end else if (pop) begin
      sent_reg <= 3'b000;
    end else if (take) begin
      sent_reg <= sent_reg | pick;
    end
  end

  assign stat_valid   = count_reg != {COUNT_W{1'b0}};
  assign stat_channel = head[ENTRY_W-1-:CH_W];
  assign count        = count_reg;

endmodule
