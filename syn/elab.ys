# =============================================================================
# elab.ys
# Whole-design elaboration checks
# =============================================================================

# The RAM macros stay black boxes, as they are in synthesis
read_slang -Irtl/include -f rtl/slec.f -f rtl/common/sim/fakeram_sim.f --top slec_top --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram_256x128
hierarchy -check -top slec_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert -noinit
