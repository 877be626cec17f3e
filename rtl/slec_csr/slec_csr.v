// =============================================================================
// slec_csr.v
// APB registers, configuration passes and statistics
// =============================================================================

`include "slec_defs.vh"

// verilator lint_off UNUSED
// Inputs stay unread until the unit logic is filled in

module slec_csr #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_TAPS     = 1024,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter NUM_GROUPS   = 8,
    parameter TONE_EN      = 1,
    parameter CNG_EN       = 1,
    parameter IPNLMS_EN    = 1,
    parameter FRAME_INIT   = 450000,
    parameter QUANTUM_INIT = 256,
    parameter CH_W         = $clog2(NUM_CHANNELS)
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [    `SLEC_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire                            s_apb_psel,
    input  wire                            s_apb_penable,
    input  wire                            s_apb_pwrite,
    input  wire [                    31:0] s_apb_pwdata,
    input  wire [                     3:0] s_apb_pstrb,
    input  wire [                     2:0] s_apb_pprot,
    output wire                            s_apb_pready,
    output wire [                    31:0] s_apb_prdata,
    output wire                            s_apb_pslverr,
    output wire                            irq,
    output wire                            init_valid,
    output wire [                CH_W-1:0] init_index,
    output wire                            init_busy,
    output wire [`SLEC_FRAME_CYCLES_W-1:0] frame_cycles,
    output wire [     `SLEC_QUANTUM_W-1:0] quantum_frames,
    output wire [        NUM_GROUPS*9-1:0] group_reserve,
    input  wire                            seq_rx_start,
    input  wire [        `SLEC_BANK_W-1:0] seq_rx_rin_bank,
    input  wire                            seq_apply_start,
    input  wire [        `SLEC_BANK_W-1:0] seq_apply_rin_bank,
    input  wire [       `SLEC_PHASE_W-1:0] seq_phase,
    input  wire                            seq_pending,
    input  wire                            seq_overrun,
    input  wire                            seq_lost,
    output wire                            rxcfg_valid,
    output wire [                CH_W-1:0] rxcfg_channel,
    output wire                            rxcfg_enable,
    output wire [         `SLEC_LAW_W-1:0] rxcfg_law,
    output wire                            rxcfg_hpf,
    output wire                            rxcfg_new_call,
    output wire                            rxcfg_last,
    output wire                            apply_valid,
    output wire [                CH_W-1:0] apply_channel,
    output wire [         `SLEC_CFG_W-1:0] apply_cfg,
    output wire                            apply_new_call,
    output wire                            apply_tail_change,
    output wire                            apply_last,
    output wire                            apply_done,
    input  wire                            ev_valid,
    output wire                            ev_ready,
    input  wire [       `SLEC_TUSER_W-1:0] ev_channel,
    input  wire                            ev_stream,
    input  wire [          `SLEC_EV_W-1:0] ev_code,
    input  wire                            stat_valid,
    output wire                            stat_ready,
    input  wire [                CH_W-1:0] stat_channel,
    input  wire [     `SLEC_STAT_ID_W-1:0] stat_id,
    input  wire [                    31:0] stat_value,
    output wire                            rb_req_valid,
    input  wire                            rb_req_ready,
    output wire [     `SLEC_RB_KIND_W-1:0] rb_req_kind,
    output wire [       `SLEC_TUSER_W-1:0] rb_req_index,
    output wire [     `SLEC_RB_ELEM_W-1:0] rb_req_element,
    input  wire                            rb_rsp_valid,
    input  wire [     `SLEC_RB_DATA_W-1:0] rb_rsp_data
);

  // Placeholder outputs until the unit is filled in
  assign s_apb_pready      = 1'b0;
  assign s_apb_prdata      = 32'd0;
  assign s_apb_pslverr     = 1'b0;
  assign irq               = 1'b0;
  assign init_valid        = 1'b0;
  assign init_index        = {CH_W{1'b0}};
  assign init_busy         = 1'b1;
  assign frame_cycles      = FRAME_INIT;
  assign quantum_frames    = QUANTUM_INIT;
  assign group_reserve     = {(NUM_GROUPS * 9) {1'b0}};
  assign rxcfg_valid       = 1'b0;
  assign rxcfg_channel     = {CH_W{1'b0}};
  assign rxcfg_enable      = 1'b0;
  assign rxcfg_law         = `SLEC_LAW_LINEAR;
  assign rxcfg_hpf         = 1'b0;
  assign rxcfg_new_call    = 1'b0;
  assign rxcfg_last        = 1'b0;
  assign apply_valid       = 1'b0;
  assign apply_channel     = {CH_W{1'b0}};
  assign apply_cfg         = {`SLEC_CFG_W{1'b0}};
  assign apply_new_call    = 1'b0;
  assign apply_tail_change = 1'b0;
  assign apply_last        = 1'b0;
  assign apply_done        = 1'b0;
  assign ev_ready          = 1'b0;
  assign stat_ready        = 1'b0;
  assign rb_req_valid      = 1'b0;
  assign rb_req_kind       = `SLEC_RB_FG;
  assign rb_req_index      = {`SLEC_TUSER_W{1'b0}};
  assign rb_req_element    = {`SLEC_RB_ELEM_W{1'b0}};

endmodule
