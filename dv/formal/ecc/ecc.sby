[tasks]
prove
witness

[options]
prove: mode prove
prove: depth 1
witness: mode bmc
witness: expect fail
witness: depth 1

[engines]
smtbmc bitwuzla

[script]
prove: read_slang slec_ecc_enc.v slec_ecc_dec.v slec_ecc_formal.sv --top slec_ecc_formal
witness: read_slang -DWITNESS slec_ecc_enc.v slec_ecc_dec.v slec_ecc_formal.sv --top slec_ecc_formal
prep -flatten -top slec_ecc_formal
opt -fast

[files]
../../../rtl/common/slec_ecc_enc.v
../../../rtl/common/slec_ecc_dec.v
slec_ecc_formal.sv
