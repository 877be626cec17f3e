# =============================================================================
# slec_mem_route.tcl
# Global routing capacity of slec_mem
# =============================================================================

# The platform derates every routing layer by 25 %. At that setting the global
# router of slec_mem ended its 30 congestion iterations with five overflowing
# gcells, beside the macro pin edges of the middle row, and proposed 12 %.
set_global_routing_layer_adjustment M2-M7 0.12
