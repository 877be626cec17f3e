rtl/slec_mem/slec_mem_flags.v
rtl/slec_mem/slec_mem_rb.v
rtl/slec_mem/slec_mem_round.v
rtl/slec_mem/slec_mem_decode.v
rtl/slec_mem/slec_mem_log.v
rtl/slec_mem/slec_mem_scrub.v
rtl/slec_mem/slec_mem_copy.v
rtl/slec_mem/slec_mem.v
