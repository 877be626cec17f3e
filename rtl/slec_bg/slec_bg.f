rtl/slec_bg/slec_bg.v
