rtl/slec_egress/slec_egress.v
