[tasks]
ownership
reserve
reserve_witness
bound

[options]
ownership: mode prove
ownership: depth 4
reserve: mode bmc
reserve: depth 98
reserve_witness: mode bmc
reserve_witness: expect fail
reserve_witness: aigsmt none
reserve_witness: depth 98
bound: mode bmc
bound: depth 180

[engines]
ownership: smtbmc yices
reserve: abc bmc3
reserve_witness: abc bmc3
bound: abc bmc3

[script]
ownership: read_slang -USYNTHESIS -DINVARIANTS -DCHECK_OWNERSHIP -I. slec_ram_sp.v slec_sched_fifo.v slec_sched_free.v slec_sched_stream.v slec_sched_thresh.v slec_sched_pass.v slec_sched_ctrl.v slec_sched_alloc.v slec_sched_alloc_formal.sv --top slec_sched_alloc_formal
reserve: read_slang -USYNTHESIS -DCHECK_RESERVE -DFIXED_GROUPS --blackboxed-module slec_sched_stream -I. slec_ram_sp.v slec_sched_fifo.v slec_sched_free.v slec_sched_stream.v slec_sched_thresh.v slec_sched_pass.v slec_sched_ctrl.v slec_sched_alloc.v slec_sched_alloc_formal.sv --top slec_sched_alloc_formal
reserve_witness: read_slang -USYNTHESIS -DWITNESS_RESERVE -DFIXED_GROUPS --blackboxed-module slec_sched_stream -I. slec_ram_sp.v slec_sched_fifo.v slec_sched_free.v slec_sched_stream.v slec_sched_thresh.v slec_sched_pass.v slec_sched_ctrl.v slec_sched_alloc.v slec_sched_alloc_formal.sv --top slec_sched_alloc_formal
bound: read_slang -USYNTHESIS -DCHECK_BOUND -I. slec_ram_sp.v slec_sched_fifo.v slec_sched_free.v slec_sched_stream.v slec_sched_thresh.v slec_sched_pass.v slec_sched_ctrl.v slec_sched_alloc.v slec_sched_alloc_formal.sv --top slec_sched_alloc_formal
reserve: cutpoint -blackbox
reserve_witness: cutpoint -blackbox
prep -top slec_sched_alloc_formal
flatten
memory_map -formal
reserve: techmap
reserve_witness: techmap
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
