rtl/common/slec_ram_sp.v
