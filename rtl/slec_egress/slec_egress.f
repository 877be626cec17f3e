rtl/slec_egress/slec_egress_g711.v
rtl/slec_egress/slec_egress.v
