rtl/slec_fg/slec_fg.v
