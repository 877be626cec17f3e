[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 17

[engines]
abc bmc3

[script]
read_slang -I. slec_mem_round.v slec_mem_copy.v slec_mem_copy_formal.sv --top slec_mem_copy_formal
prep -flatten -top slec_mem_copy_formal
memory_map
opt -fast

[files]
../../../rtl/include/slec_defs.vh
../../../rtl/slec_mem/slec_mem_round.v
../../../rtl/slec_mem/slec_mem_copy.v
slec_mem_copy_formal.sv
