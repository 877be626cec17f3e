[tasks]
ownership
ownership_ready
sharing
sharing_ready
bound

[options]
mode bmc
ownership: depth 150
ownership_ready: depth 250
sharing: depth 300
sharing_ready: depth 300
bound: depth 200

[engines]
abc bmc3

[script]
ownership: read_slang -USYNTHESIS -DCHECK_OWNERSHIP -I. slec_ram_sp.v slec_sched_fifo.v slec_sched_free.v slec_sched_stream.v slec_sched_thresh.v slec_sched_pass.v slec_sched_ctrl.v slec_sched_alloc.v slec_sched_alloc_formal.sv --top slec_sched_alloc_formal
ownership_ready: read_slang -USYNTHESIS -DCHECK_OWNERSHIP -DENV_READY -I. slec_ram_sp.v slec_sched_fifo.v slec_sched_free.v slec_sched_stream.v slec_sched_thresh.v slec_sched_pass.v slec_sched_ctrl.v slec_sched_alloc.v slec_sched_alloc_formal.sv --top slec_sched_alloc_formal
sharing: read_slang -USYNTHESIS -DCHECK_SHARING -I. slec_ram_sp.v slec_sched_fifo.v slec_sched_free.v slec_sched_stream.v slec_sched_thresh.v slec_sched_pass.v slec_sched_ctrl.v slec_sched_alloc.v slec_sched_alloc_formal.sv --top slec_sched_alloc_formal
sharing_ready: read_slang -USYNTHESIS -DCHECK_SHARING -DENV_READY -I. slec_ram_sp.v slec_sched_fifo.v slec_sched_free.v slec_sched_stream.v slec_sched_thresh.v slec_sched_pass.v slec_sched_ctrl.v slec_sched_alloc.v slec_sched_alloc_formal.sv --top slec_sched_alloc_formal
bound: read_slang -USYNTHESIS -DCHECK_BOUND -I. slec_ram_sp.v slec_sched_fifo.v slec_sched_free.v slec_sched_stream.v slec_sched_thresh.v slec_sched_pass.v slec_sched_ctrl.v slec_sched_alloc.v slec_sched_alloc_formal.sv --top slec_sched_alloc_formal
prep -top slec_sched_alloc_formal
flatten
memory_map -formal
techmap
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
