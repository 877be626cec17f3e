`verilator_config
// =============================================================================
// top_public.vlt
// Signals the top-level testbenches reach through VPI
// =============================================================================

// Only these modules are made visible to the testbench. Every other module
// stays private, so that Verilator can keep its signals in locals, and a
// top-level run takes about a third less CPU time than with every signal
// public. A testbench that reaches into another module must add it here.
public_flat_rw -module "slec_top"       -var "*"
public_flat_rw -module "slec_bg"        -var "*"
public_flat_rw -module "slec_fg"        -var "*"
public_flat_rw -module "slec_mem"       -var "*"
public_flat_rw -module "slec_mem_copy"  -var "*"
public_flat_rw -module "slec_mem_flags" -var "*"
public_flat_rw -module "slec_nlp"       -var "*"
public_flat_rw -module "slec_xfer"      -var "*"

// The RAM array alone, so that a test can place an upset in a stored word
public_flat_rw -module "slec_ram_sp"    -var "mem"
