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

  // Each copy drives its own part of the unit. Every copy is a one-bit
  // register whose process carries the keep attribute, because synthesis
  // merges the bits of a vector and flops with one input whatever the
  // attributes of their wires say.
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      reg stage_reg;

      (* keep *)
      always @(posedge clk) begin
        stage_reg <= rst_n;
      end

      assign rst_n_local[copy] = stage_reg;
    end
  endgenerate

endmodule
