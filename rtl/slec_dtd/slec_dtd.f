rtl/slec_dtd/slec_dtd_log.v
rtl/slec_dtd/slec_dtd_fifo.v
rtl/slec_dtd/slec_dtd_queue.v
rtl/slec_dtd/slec_dtd_state.v
rtl/slec_dtd/slec_dtd_beat.v
rtl/slec_dtd/slec_dtd.v
