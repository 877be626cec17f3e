-f rtl/common/common.f
-f rtl/slec_csr/slec_csr.f
-f rtl/slec_sched/slec_sched.f
-f rtl/slec_ingress/slec_ingress.f
-f rtl/slec_mem/slec_mem.f
-f rtl/slec_fg/slec_fg.f
-f rtl/slec_bg/slec_bg.f
-f rtl/slec_xfer/slec_xfer.f
-f rtl/slec_dtd/slec_dtd.f
-f rtl/slec_egress/slec_egress.f
-f rtl/slec_top/slec_top.f
-f rtl/slec_tone/slec_tone.f
-f rtl/slec_nlp/slec_nlp.f
