rtl/slec_csr/slec_csr_rmw.v
rtl/slec_csr/slec_csr_stats.v
