rtl/slec_csr/slec_csr_rmw.v
rtl/slec_csr/slec_csr_cfg.v
rtl/slec_csr/slec_csr_stats.v
rtl/slec_csr/slec_csr_events.v
rtl/slec_csr/slec_csr_stat_merge.v
rtl/slec_csr/slec_csr_ecc.v
rtl/slec_csr/slec_csr_span.v
rtl/slec_csr/slec_csr.v
