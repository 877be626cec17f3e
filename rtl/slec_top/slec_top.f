rtl/slec_top/slec_top.v
