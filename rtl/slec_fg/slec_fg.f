rtl/slec_fg/slec_fg_fifo.v
rtl/slec_fg/slec_fg_mac.v
rtl/slec_fg/slec_fg_post.v
rtl/slec_fg/slec_fg.v
