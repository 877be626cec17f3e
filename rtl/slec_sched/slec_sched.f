-f rtl/slec_sched/slec_sched_alloc.f
rtl/slec_sched/slec_sched_seq.v
rtl/slec_sched/slec_sched.v
