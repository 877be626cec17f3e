// =============================================================================
// slec_reset_stage.v
// Registered copies of the block reset
// =============================================================================

module slec_reset_stage #(
    parameter COPIES = 1
) (
    input  wire              clk,
    input  wire              rst_n,
    output wire [COPIES-1:0] rst_n_local
);

  // Each copy drives its own part of the unit. The keep attribute stops
  // synthesis from merging the copies, which share one input.
  (* keep *) reg [COPIES-1:0] stage_reg;

  always @(posedge clk) begin
    stage_reg <= {COPIES{rst_n}};
  end

  assign rst_n_local = stage_reg;

endmodule
