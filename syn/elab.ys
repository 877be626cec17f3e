# =============================================================================
# elab.ys
# Whole-design elaboration checks
# =============================================================================

read_slang -Irtl/include -f rtl/slec.f --top slec_top
hierarchy -check -top slec_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert -noinit
