rtl/slec_csr/slec_csr_cfg.v
