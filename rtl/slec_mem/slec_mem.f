rtl/slec_mem/slec_mem.v
