rtl/slec_csr/slec_csr.v
