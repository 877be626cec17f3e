[tasks]
ownership
sharing
sharing_ready
bound

[options]
ownership: mode prove
ownership: depth 4
sharing: mode bmc
sharing: depth 125
sharing_ready: mode bmc
sharing_ready: depth 125
bound: mode bmc
bound: depth 200

[engines]
ownership: smtbmc yices
sharing: abc bmc3
sharing_ready: abc bmc3
bound: abc bmc3

[script]
ownership: read_slang -USYNTHESIS -DCHECK_OWNERSHIP --blackboxed-module slec_sched_thresh -I. slec_ram_sp.v slec_sched_fifo.v slec_sched_free.v slec_sched_stream.v slec_sched_thresh.v slec_sched_pass.v slec_sched_ctrl.v slec_sched_alloc.v slec_sched_alloc_formal.sv --top slec_sched_alloc_formal
sharing: read_slang -USYNTHESIS -DCHECK_SHARING --blackboxed-module slec_sched_stream -I. slec_ram_sp.v slec_sched_fifo.v slec_sched_free.v slec_sched_stream.v slec_sched_thresh.v slec_sched_pass.v slec_sched_ctrl.v slec_sched_alloc.v slec_sched_alloc_formal.sv --top slec_sched_alloc_formal
sharing_ready: read_slang -USYNTHESIS -DCHECK_SHARING -DENV_READY --blackboxed-module slec_sched_stream -I. slec_ram_sp.v slec_sched_fifo.v slec_sched_free.v slec_sched_stream.v slec_sched_thresh.v slec_sched_pass.v slec_sched_ctrl.v slec_sched_alloc.v slec_sched_alloc_formal.sv --top slec_sched_alloc_formal
bound: read_slang -USYNTHESIS -DCHECK_BOUND -I. slec_ram_sp.v slec_sched_fifo.v slec_sched_free.v slec_sched_stream.v slec_sched_thresh.v slec_sched_pass.v slec_sched_ctrl.v slec_sched_alloc.v slec_sched_alloc_formal.sv --top slec_sched_alloc_formal
ownership: cutpoint -blackbox
sharing: cutpoint -blackbox
sharing_ready: cutpoint -blackbox
prep -top slec_sched_alloc_formal
flatten
memory_map -formal
sharing: techmap
sharing_ready: techmap
bound: techmap
opt -fast
setundef -anyseq

[files]
../../../rtl/include/slec_defs.vh
../../../rtl/common/slec_ram_sp.v
../../../rtl/slec_sched/slec_sched_fifo.v
../../../rtl/slec_sched/slec_sched_free.v
../../../rtl/slec_sched/slec_sched_stream.v
../../../rtl/slec_sched/slec_sched_thresh.v
../../../rtl/slec_sched/slec_sched_pass.v
../../../rtl/slec_sched/slec_sched_ctrl.v
../../../rtl/slec_sched/slec_sched_alloc.v
slec_sched_alloc_formal.sv
