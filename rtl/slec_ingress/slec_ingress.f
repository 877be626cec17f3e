rtl/slec_ingress/slec_ingress_g711.v
rtl/slec_ingress/slec_ingress_hpf.v
rtl/slec_ingress/slec_ingress_rx.v
rtl/slec_ingress/slec_ingress_commit.v
rtl/slec_ingress/slec_ingress.v
