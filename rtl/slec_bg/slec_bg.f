rtl/slec_bg/slec_bg_recip.v
rtl/slec_bg/slec_bg_lane.v
rtl/slec_bg/slec_bg_sum.v
rtl/slec_bg/slec_bg_acc.v
rtl/slec_bg/slec_bg_step.v
rtl/slec_bg/slec_bg.v
