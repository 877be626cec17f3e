rtl/slec_sched/slec_sched_alloc.v
