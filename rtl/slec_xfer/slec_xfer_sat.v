// =============================================================================
// slec_xfer_sat.v
// Saturation of a signed value to 16 bits
// =============================================================================

module slec_xfer_sat #(
    parameter IN_W = 18
) (
    input  wire [IN_W-1:0] value,
    output wire [    15:0] saturated
);

  wire sign = value[IN_W-1];
  wire fits = (value[IN_W-1:15] == {(IN_W - 15) {sign}});

  assign saturated = fits ? value[15:0] : {sign, {15{!sign}}};

endmodule
