rtl/slec_csr/slec_csr_events.v
