rtl/slec_ingress/slec_ingress.v
