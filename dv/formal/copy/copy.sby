[tasks]
prove
witness

[options]
prove: mode prove
prove: depth 1
witness: mode bmc
witness: expect fail
witness: depth 16

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DINVARIANTS -I. slec_ecc_enc.v slec_mem_round.v slec_mem_copy.v slec_mem_flags.v slec_mem_copy_formal.sv --top slec_mem_copy_formal
witness: read_slang -DWITNESS -I. slec_ecc_enc.v slec_mem_round.v slec_mem_copy.v slec_mem_flags.v slec_mem_copy_formal.sv --top slec_mem_copy_formal
prep -flatten -top slec_mem_copy_formal
memory_map
opt -fast

[files]
../../../rtl/include/slec_defs.vh
../../../rtl/common/slec_ecc_enc.v
../../../rtl/slec_mem/slec_mem_round.v
../../../rtl/slec_mem/slec_mem_copy.v
../../../rtl/slec_mem/slec_mem_flags.v
slec_mem_copy_formal.sv
