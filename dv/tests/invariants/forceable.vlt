`verilator_config
// =============================================================================
// forceable.vlt
// Signals the invariant fault tests force
// =============================================================================

// -----------------------------------------------------------------------------
// Unit interfaces at the top level
// -----------------------------------------------------------------------------
forceable -module "slec_top" -var "grant_valid"
forceable -module "slec_top" -var "grant_channel"
forceable -module "slec_top" -var "grant_slot"
forceable -module "slec_top" -var "release_slot"
forceable -module "slec_top" -var "slot_valid"
forceable -module "slec_top" -var "slot_ready"
forceable -module "slec_top" -var "slot_index"
forceable -module "slec_top" -var "slot_channel"
forceable -module "slec_top" -var "copy_cmd_kind"
forceable -module "slec_top" -var "copy_cmd_slot"
forceable -module "slec_top" -var "copy_cmd_tail"
forceable -module "slec_top" -var "copy_done"
forceable -module "slec_top" -var "bg_coef_wr_valid"
forceable -module "slec_top" -var "bg_coef_wr_channel"
forceable -module "slec_top" -var "bg_coef_rd_req_warm"
forceable -module "slec_top" -var "bg_coef_rd_req_channel"
forceable -module "slec_top" -var "bg_bgv_set_slot"
forceable -module "slec_top" -var "bg_sin_req_channel"
forceable -module "slec_top" -var "bg_fst_channel"
forceable -module "slec_top" -var "hist_wr_channel"
forceable -module "slec_top" -var "hist_advance"
forceable -module "slec_top" -var "fg_coef_rsp_data"
forceable -module "slec_top" -var "inject_valid"
forceable -module "slec_top" -var "inject_mem"
forceable -module "slec_top" -var "inject_index"
forceable -module "slec_top" -var "inject_word"
forceable -module "slec_top" -var "inject_first"
forceable -module "slec_top" -var "inject_first_en"
forceable -module "slec_top" -var "inject_second"
forceable -module "slec_top" -var "inject_second_en"
forceable -module "slec_top" -var "inject_done"

// -----------------------------------------------------------------------------
// Transfer control evaluation stage
// -----------------------------------------------------------------------------
forceable -module "slec_xfer" -var "s5_end_reg"
forceable -module "slec_xfer" -var "s5_qualify"
forceable -module "slec_xfer" -var "s5_xfer"

// -----------------------------------------------------------------------------
// Memories and copy engine
// -----------------------------------------------------------------------------
forceable -module "slec_mem" -var "fg_ce"
forceable -module "slec_mem" -var "fg_we"
forceable -module "slec_mem" -var "fg_addr"
forceable -module "slec_mem" -var "fg_wdata"
forceable -module "slec_mem" -var "park_ce"
forceable -module "slec_mem" -var "park_we"
forceable -module "slec_mem" -var "hist_we"
forceable -module "slec_mem" -var "hist_write_channel1_reg"
forceable -module "slec_mem" -var "copy_fg_ce"
forceable -module "slec_mem" -var "copy_fg_we"
forceable -module "slec_mem" -var "copy_fgv_set_valid"
forceable -module "slec_mem" -var "park_write_addr2_reg"
forceable -module "slec_mem_flags" -var "apply_reset"
forceable -module "slec_mem_copy" -var "start"
forceable -module "slec_mem_copy" -var "source_bg_reg"
forceable -module "slec_mem_copy" -var "source_tail_reg"
forceable -module "slec_mem_copy" -var "slot_reg"

// -----------------------------------------------------------------------------
// Background engine
// -----------------------------------------------------------------------------
forceable -module "slec_bg" -var "run_slot_reg"
forceable -module "slec_bg" -var "pf_channel_reg"
