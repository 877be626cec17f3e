rtl/slec_sched/slec_sched_fifo.v
rtl/slec_sched/slec_sched_free.v
rtl/slec_sched/slec_sched_stream.v
rtl/slec_sched/slec_sched_thresh.v
rtl/slec_sched/slec_sched_pass.v
rtl/slec_sched/slec_sched_ctrl.v
rtl/slec_sched/slec_sched_alloc.v
