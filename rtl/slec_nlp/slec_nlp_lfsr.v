// =============================================================================
// slec_nlp_lfsr.v
// Comfort noise LFSR advanced by one frame
// =============================================================================

module slec_nlp_lfsr #(
    parameter SEED_W = 32,
    parameter STEPS  = 64
) (
    input  wire [SEED_W-1:0] seed,
    output reg  [SEED_W-1:0] seed_next,
    output reg  [ STEPS-1:0] bits
);

  reg     feedback;
  integer step;

  // Unrolled steps
  // The loop flattens into a fixed XOR network, so the frame takes one cycle.
  always @(*) begin
    seed_next = seed;
    bits      = {STEPS{1'b0}};
    for (step = 0; step < STEPS; step = step + 1) begin
      feedback   = seed_next[31] ^ seed_next[21] ^ seed_next[1] ^ seed_next[0];
      seed_next  = {seed_next[SEED_W-2:0], feedback};
      bits[step] = feedback;
    end
  end

endmodule
