rtl/common/slec_reset_stage.v
rtl/common/slec_ram_sp.v
rtl/common/slec_ram_tile.v
rtl/common/slec_ram_macro.v
rtl/common/slec_ecc_enc.v
rtl/common/slec_ecc_dec.v
