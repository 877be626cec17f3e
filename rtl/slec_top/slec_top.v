// =============================================================================
// slec_top.v
// Stint-LEC line echo canceller top level
// =============================================================================

`include "slec_defs.vh"

module slec_top #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_TAPS     = 1024,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter NUM_GROUPS   = 8,
    parameter TONE_EN      = 1,
    parameter CNG_EN       = 1,
    parameter IPNLMS_EN    = 1,
    parameter FRAME_INIT   = 450000,
    parameter QUANTUM_INIT = 256
) (
    input wire clk,
    input wire rst_n,

    input  wire [ `SLEC_AXIS_W-1:0] s_axis_rin_tdata,
    input  wire [`SLEC_TUSER_W-1:0] s_axis_rin_tuser,
    input  wire                     s_axis_rin_tlast,
    input  wire                     s_axis_rin_tvalid,
    output wire                     s_axis_rin_tready,

    input  wire [ `SLEC_AXIS_W-1:0] s_axis_sin_tdata,
    input  wire [`SLEC_TUSER_W-1:0] s_axis_sin_tuser,
    input  wire                     s_axis_sin_tlast,
    input  wire                     s_axis_sin_tvalid,
    output wire                     s_axis_sin_tready,

    output wire [ `SLEC_AXIS_W-1:0] m_axis_sout_tdata,
    output wire [`SLEC_TUSER_W-1:0] m_axis_sout_tuser,
    output wire                     m_axis_sout_tlast,
    output wire                     m_axis_sout_tvalid,
    input  wire                     m_axis_sout_tready,

    input  wire [`SLEC_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [                31:0] s_apb_pwdata,
    input  wire [                 3:0] s_apb_pstrb,
    input  wire [                 2:0] s_apb_pprot,
    output wire                        s_apb_pready,
    output wire [                31:0] s_apb_prdata,
    output wire                        s_apb_pslverr,

    output wire irq,
    output wire frame_tick
);

  localparam CH_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam SL_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;

  // ---------------------------------------------------------------------------
  // Initialization stream
  // ---------------------------------------------------------------------------
  wire                            init_valid;
  wire [                CH_W-1:0] init_index;
  wire                            init_busy;
  wire [`SLEC_FRAME_CYCLES_W-1:0] frame_cycles;
  wire [     `SLEC_QUANTUM_W-1:0] quantum_frames;
  wire [        NUM_GROUPS*9-1:0] group_reserve;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  wire                            seq_tick;
  wire                            seq_rx_start;
  wire [        `SLEC_BANK_W-1:0] seq_rx_rin_bank;
  wire [        `SLEC_BANK_W-1:0] seq_rx_sin_bank;
  wire                            seq_apply_start;
  wire [        `SLEC_BANK_W-1:0] seq_apply_rin_bank;
  wire                            seq_hist_start;
  wire [       `SLEC_HKIND_W-1:0] seq_hist_kind;
  wire [        `SLEC_BANK_W-1:0] seq_hist_rin_bank;
  wire                            seq_process_start;
  wire [        `SLEC_BANK_W-1:0] seq_process_sin_bank;
  wire                            seq_boundary_start;
  wire                            seq_quantum_end;
  wire                            seq_frame_lost;
  wire [       `SLEC_PHASE_W-1:0] seq_phase;
  wire                            seq_pending;
  wire                            seq_overrun;
  wire                            seq_lost;
  wire                            rx_done;
  wire                            apply_done;
  wire                            hist_done;
  wire                            fg_done;
  wire                            fg_busy;

  // ---------------------------------------------------------------------------
  // Reception pass and apply broadcast
  // ---------------------------------------------------------------------------
  wire                            rxcfg_valid;
  wire [                CH_W-1:0] rxcfg_channel;
  wire                            rxcfg_enable;
  wire [         `SLEC_LAW_W-1:0] rxcfg_law;
  wire                            rxcfg_hpf;
  wire                            rxcfg_new_call;
  wire                            rxcfg_last;

  wire                            apply_valid;
  wire [                CH_W-1:0] apply_channel;
  wire [         `SLEC_CFG_W-1:0] apply_cfg;
  wire                            apply_new_call;
  wire                            apply_tail_change;
  wire                            apply_last;

  // ---------------------------------------------------------------------------
  // History commit
  // ---------------------------------------------------------------------------
  wire                            hist_wr_valid;
  wire                            hist_wr_ready;
  wire [                CH_W-1:0] hist_wr_channel;
  wire [       `SLEC_FRAME_W-1:0] hist_wr_data;
  wire                            hist_advance;

  // ---------------------------------------------------------------------------
  // Send-in read ports
  // ---------------------------------------------------------------------------
  wire                            fg_sin_req_valid;
  wire                            fg_sin_req_ready;
  wire [                CH_W-1:0] fg_sin_req_channel;
  wire                            fg_sin_rsp_valid;
  wire [       `SLEC_FRAME_W-1:0] fg_sin_rsp_z;
  wire [       `SLEC_FRAME_W-1:0] fg_sin_rsp_raw;
  wire [       `SLEC_FLAGS_W-1:0] fg_sin_rsp_flags;

  wire                            bg_sin_req_valid;
  wire                            bg_sin_req_ready;
  wire [                CH_W-1:0] bg_sin_req_channel;
  wire                            bg_sin_rsp_valid;
  wire [       `SLEC_FRAME_W-1:0] bg_sin_rsp_z;
  wire [       `SLEC_FLAGS_W-1:0] bg_sin_rsp_flags;

  // ---------------------------------------------------------------------------
  // Foreground memory ports
  // ---------------------------------------------------------------------------
  wire                            fg_fgv_req_valid;
  wire [                CH_W-1:0] fg_fgv_req_channel;
  wire                            fg_fgv_rsp_valid;
  wire                            fg_fgv_rsp_set;
  wire                            fg_coef_req_valid;
  wire [                CH_W-1:0] fg_coef_req_channel;
  wire [                     5:0] fg_coef_req_word;
  wire                            fg_coef_rsp_valid;
  wire [     `SLEC_FG_WORD_W-1:0] fg_coef_rsp_data;
  wire                            fg_hist_req_valid;
  wire [                CH_W-1:0] fg_hist_req_channel;
  wire [         `SLEC_LAG_W-1:0] fg_hist_req_lag;
  wire                            fg_hist_rsp_valid;
  wire [       `SLEC_FRAME_W-1:0] fg_hist_rsp_data;

  // ---------------------------------------------------------------------------
  // Background memory ports
  // ---------------------------------------------------------------------------
  wire                            bg_hist_req_valid;
  wire                            bg_hist_req_ready;
  wire [                CH_W-1:0] bg_hist_req_channel;
  wire [         `SLEC_LAG_W-1:0] bg_hist_req_lag;
  wire                            bg_hist_rsp_valid;
  wire [       `SLEC_FRAME_W-1:0] bg_hist_rsp_data;
  wire                            bg_hist_rsp_error;
  wire                            bg_coef_rd_req_valid;
  wire [                SL_W-1:0] bg_coef_rd_req_slot;
  wire [                     5:0] bg_coef_rd_req_word;
  wire                            bg_coef_rd_req_warm;
  wire [                CH_W-1:0] bg_coef_rd_req_channel;
  wire                            bg_coef_rd_rsp_valid;
  wire [     `SLEC_BG_WORD_W-1:0] bg_coef_rd_rsp_data;
  wire                            bg_coef_rd_rsp_error;
  wire                            bg_coef_wr_valid;
  wire [                SL_W-1:0] bg_coef_wr_slot;
  wire [                     5:0] bg_coef_wr_word;
  wire [     `SLEC_BG_WORD_W-1:0] bg_coef_wr_data;
  wire                            bg_coef_wr_park;
  wire [                CH_W-1:0] bg_coef_wr_channel;
  wire                            bg_bgv_set_valid;
  wire [                SL_W-1:0] bg_bgv_set_slot;
  wire [        `SLEC_TAIL_W-1:0] bg_bgv_set_tail;
  wire                            bg_parkv_set_valid;
  wire [                CH_W-1:0] bg_parkv_set_channel;
  wire                            bgv_clr_valid;
  wire [                SL_W-1:0] bgv_clr_slot;
  wire                            parkv_clr_valid;
  wire [                CH_W-1:0] parkv_clr_channel;

  // ---------------------------------------------------------------------------
  // Copy commands
  // ---------------------------------------------------------------------------
  wire                            copy_cmd_valid;
  wire                            copy_cmd_ready;
  wire [        `SLEC_COPY_W-1:0] copy_cmd_kind;
  wire [                CH_W-1:0] copy_cmd_channel;
  wire [                SL_W-1:0] copy_cmd_slot;
  wire [        `SLEC_TAIL_W-1:0] copy_cmd_tail;
  wire                            copy_done;
  wire                            copy_idle;

  // ---------------------------------------------------------------------------
  // Cancelled frames, before and after the NLP
  // ---------------------------------------------------------------------------
  wire                            fg_cf_valid;
  wire                            fg_cf_ready;
  wire [                CH_W-1:0] fg_cf_channel;
  wire [       `SLEC_FRAME_W-1:0] fg_cf_data;
  wire [       `SLEC_FRAME_W-1:0] fg_cf_raw;
  wire [       `SLEC_FLAGS_W-1:0] fg_cf_flags;
  wire [         `SLEC_LAW_W-1:0] fg_cf_law;
  wire                            fg_cf_bypass;
  wire                            fg_cf_mute;
  wire                            nlp_done;

  wire                            cf_valid;
  wire                            cf_ready;
  wire [                CH_W-1:0] cf_channel;
  wire [       `SLEC_FRAME_W-1:0] cf_data;
  wire [       `SLEC_FRAME_W-1:0] cf_raw;
  wire [       `SLEC_FLAGS_W-1:0] cf_flags;
  wire [         `SLEC_LAW_W-1:0] cf_law;
  wire                            cf_bypass;
  wire                            cf_mute;

  // ---------------------------------------------------------------------------
  // Frame statistics, events, statistics and readback
  // ---------------------------------------------------------------------------
  wire                            ingress_fst_valid;
  wire [                CH_W-1:0] ingress_fst_channel;
  wire [       `SLEC_LEVEL_W-1:0] ingress_fst_x_level;
  wire [       `SLEC_LEVEL_W-1:0] ingress_fst_z_level;
  wire [       `SLEC_FRAME_W-1:0] ingress_fst_x_data;
  wire [       `SLEC_FRAME_W-1:0] ingress_fst_z_data;
  wire                            tone_fst_valid;
  wire [                CH_W-1:0] tone_fst_channel;
  wire [       `SLEC_LEVEL_W-1:0] tone_fst_x_level;
  wire [       `SLEC_LEVEL_W-1:0] tone_fst_z_level;
  wire                            tone_fst_disabled;
  wire                            dtd_fst_valid;
  wire [                CH_W-1:0] dtd_fst_channel;
  wire [       `SLEC_LEVEL_W-1:0] dtd_fst_x_level;
  wire [       `SLEC_LEVEL_W-1:0] dtd_fst_z_level;
  wire                            dtd_fst_tone_disabled;
  wire                            dtd_fst_near_end;
  wire                            dtd_fst_path_change;
  wire [       `SLEC_LEVEL_W-1:0] dtd_fst_far_level;
  wire                            fg_fst_valid;
  wire [                CH_W-1:0] fg_fst_channel;
  wire [       `SLEC_LEVEL_W-1:0] fg_fst_level;

  wire                            ev_valid;
  wire                            ev_ready;
  wire [       `SLEC_TUSER_W-1:0] ev_channel;
  wire                            ev_stream;
  wire [          `SLEC_EV_W-1:0] ev_code;

  wire                            stat_valid;
  wire                            stat_ready;
  wire [                CH_W-1:0] stat_channel;
  wire [     `SLEC_STAT_ID_W-1:0] stat_id;
  wire [                    31:0] stat_value;

  wire                            rb_req_valid;
  wire                            rb_req_ready;
  wire [     `SLEC_RB_KIND_W-1:0] rb_req_kind;
  wire [       `SLEC_TUSER_W-1:0] rb_req_index;
  wire [     `SLEC_RB_ELEM_W-1:0] rb_req_element;
  wire                            rb_rsp_valid;
  wire [     `SLEC_RB_DATA_W-1:0] rb_rsp_data;
  wire                            rb_rsp_error;

  // ---------------------------------------------------------------------------
  // Error log, scrubber and injection
  // ---------------------------------------------------------------------------
  wire [   `SLEC_ECC_SCRUB_W-1:0] ecc_scrub_words;
  wire                            ecc_clear_valid;
  wire [      `SLEC_ECC_MEMS-1:0] ecc_clear_mask;
  wire                            inject_valid;
  wire [     `SLEC_ECC_MEM_W-1:0] inject_mem;
  wire [       `SLEC_TUSER_W-1:0] inject_index;
  wire [    `SLEC_ECC_WORD_W-1:0] inject_word;
  wire [     `SLEC_ECC_BIT_W-1:0] inject_first;
  wire                            inject_first_en;
  wire [     `SLEC_ECC_BIT_W-1:0] inject_second;
  wire                            inject_second_en;
  wire                            inject_done;
  wire [   `SLEC_ECC_MEMS*32-1:0] ecc_count;
  wire [   `SLEC_ECC_MEMS*32-1:0] ecc_capture;
  wire                            ecc_corrected;
  wire                            ecc_uncorrectable;

  wire                            mem_stat_valid;
  wire                            mem_stat_ready;
  wire [                CH_W-1:0] mem_stat_channel;
  wire [     `SLEC_STAT_ID_W-1:0] mem_stat_id;
  wire [                    31:0] mem_stat_value;

  // ---------------------------------------------------------------------------
  // Slots, classes and transfers
  // ---------------------------------------------------------------------------
  wire                            bg_done;
  wire                            bg_busy;
  wire                            xfer_done;

  wire                            slot_valid;
  wire                            slot_ready;
  wire [                SL_W-1:0] slot_index;
  wire [                CH_W-1:0] slot_channel;
  wire                            slot_occupied;
  wire                            slot_reset;
  wire                            slot_warm;
  wire                            slot_last;

  wire                            grant_valid;
  wire [                CH_W-1:0] grant_channel;
  wire [                SL_W-1:0] grant_slot;
  wire                            release_valid;
  wire [                CH_W-1:0] release_channel;
  wire [                SL_W-1:0] release_slot;

  wire                            xfer_req_valid;
  wire                            xfer_req_ready;
  wire [                CH_W-1:0] xfer_req_channel;
  wire [                SL_W-1:0] xfer_req_slot;
  wire [        `SLEC_TAIL_W-1:0] xfer_req_tail;

  wire                            xfer_cls_valid;
  wire                            xfer_cls_ready;
  wire [                CH_W-1:0] xfer_cls_channel;
  wire                            xfer_cls_urgent;
  wire                            xfer_cls_active;
  wire                            dtd_cls_valid;
  wire                            dtd_cls_ready;
  wire [                CH_W-1:0] dtd_cls_channel;
  wire                            dtd_cls_urgent;
  wire                            dtd_cls_active;
  wire                            tone_cls_valid;
  wire                            tone_cls_ready;
  wire [                CH_W-1:0] tone_cls_channel;
  wire                            tone_cls_urgent;
  wire                            tone_cls_active;

  wire                            bg_fst_valid;
  wire [                CH_W-1:0] bg_fst_channel;
  wire [       `SLEC_LEVEL_W-1:0] bg_fst_level;
  wire                            bg_fst_error;

  wire                            xfer_stat_valid;
  wire                            xfer_stat_ready;
  wire [                CH_W-1:0] xfer_stat_channel;
  wire [     `SLEC_STAT_ID_W-1:0] xfer_stat_id;
  wire [                    31:0] xfer_stat_value;

  wire                            dtd_stat_valid;
  wire                            dtd_stat_ready;
  wire [                CH_W-1:0] dtd_stat_channel;
  wire [     `SLEC_STAT_ID_W-1:0] dtd_stat_id;
  wire [                    31:0] dtd_stat_value;
  wire                            nlp_stat_valid;
  wire                            nlp_stat_ready;
  wire [                CH_W-1:0] nlp_stat_channel;
  wire [     `SLEC_STAT_ID_W-1:0] nlp_stat_id;
  wire [                    31:0] nlp_stat_value;
  wire                            tone_stat_valid;
  wire                            tone_stat_ready;
  wire [                CH_W-1:0] tone_stat_channel;
  wire [     `SLEC_STAT_ID_W-1:0] tone_stat_id;
  wire [                    31:0] tone_stat_value;
  wire [                    31:0] tone_frequency;
  wire [                    31:0] tone_release;

  // ---------------------------------------------------------------------------
  // Configuration and status
  // ---------------------------------------------------------------------------
  slec_csr #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS    (NUM_TAPS),
      .NUM_SLOTS   (NUM_SLOTS),
      .NUM_GROUPS  (NUM_GROUPS),
      .TONE_EN     (TONE_EN),
      .CNG_EN      (CNG_EN),
      .IPNLMS_EN   (IPNLMS_EN),
      .FRAME_INIT  (FRAME_INIT),
      .QUANTUM_INIT(QUANTUM_INIT)
  ) u_csr (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_pready      (s_apb_pready),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pslverr     (s_apb_pslverr),
      .irq               (irq),
      .init_valid        (init_valid),
      .init_index        (init_index),
      .init_busy         (init_busy),
      .frame_cycles      (frame_cycles),
      .quantum_frames    (quantum_frames),
      .group_reserve     (group_reserve),
      .tone_frequency    (tone_frequency),
      .tone_release      (tone_release),
      .seq_rx_start      (seq_rx_start),
      .seq_rx_rin_bank   (seq_rx_rin_bank),
      .seq_apply_start   (seq_apply_start),
      .seq_apply_rin_bank(seq_apply_rin_bank),
      .seq_phase         (seq_phase),
      .seq_pending       (seq_pending),
      .seq_overrun       (seq_overrun),
      .seq_lost          (seq_lost),
      .rxcfg_valid       (rxcfg_valid),
      .rxcfg_channel     (rxcfg_channel),
      .rxcfg_enable      (rxcfg_enable),
      .rxcfg_law         (rxcfg_law),
      .rxcfg_hpf         (rxcfg_hpf),
      .rxcfg_new_call    (rxcfg_new_call),
      .rxcfg_last        (rxcfg_last),
      .apply_valid       (apply_valid),
      .apply_channel     (apply_channel),
      .apply_cfg         (apply_cfg),
      .apply_new_call    (apply_new_call),
      .apply_tail_change (apply_tail_change),
      .apply_last        (apply_last),
      .apply_done        (apply_done),
      .ev_valid          (ev_valid),
      .ev_ready          (ev_ready),
      .ev_channel        (ev_channel),
      .ev_stream         (ev_stream),
      .ev_code           (ev_code),
      .stat_valid        (stat_valid),
      .stat_ready        (stat_ready),
      .stat_channel      (stat_channel),
      .stat_id           (stat_id),
      .stat_value        (stat_value),
      .xfer_stat_valid   (xfer_stat_valid),
      .xfer_stat_ready   (xfer_stat_ready),
      .xfer_stat_channel (xfer_stat_channel),
      .xfer_stat_id      (xfer_stat_id),
      .xfer_stat_value   (xfer_stat_value),
      .mem_stat_valid    (mem_stat_valid),
      .mem_stat_ready    (mem_stat_ready),
      .mem_stat_channel  (mem_stat_channel),
      .mem_stat_id       (mem_stat_id),
      .mem_stat_value    (mem_stat_value),
      .dtd_stat_valid    (dtd_stat_valid),
      .dtd_stat_ready    (dtd_stat_ready),
      .dtd_stat_channel  (dtd_stat_channel),
      .dtd_stat_id       (dtd_stat_id),
      .dtd_stat_value    (dtd_stat_value),
      .nlp_stat_valid    (nlp_stat_valid),
      .nlp_stat_ready    (nlp_stat_ready),
      .nlp_stat_channel  (nlp_stat_channel),
      .nlp_stat_id       (nlp_stat_id),
      .nlp_stat_value    (nlp_stat_value),
      .tone_stat_valid   (tone_stat_valid),
      .tone_stat_ready   (tone_stat_ready),
      .tone_stat_channel (tone_stat_channel),
      .tone_stat_id      (tone_stat_id),
      .tone_stat_value   (tone_stat_value),
      .rb_req_valid      (rb_req_valid),
      .rb_req_ready      (rb_req_ready),
      .rb_req_kind       (rb_req_kind),
      .rb_req_index      (rb_req_index),
      .rb_req_element    (rb_req_element),
      .rb_rsp_valid      (rb_rsp_valid),
      .rb_rsp_data       (rb_rsp_data),
      .rb_rsp_error      (rb_rsp_error),
      .ecc_scrub_words   (ecc_scrub_words),
      .ecc_clear_valid   (ecc_clear_valid),
      .ecc_clear_mask    (ecc_clear_mask),
      .inject_valid      (inject_valid),
      .inject_mem        (inject_mem),
      .inject_index      (inject_index),
      .inject_word       (inject_word),
      .inject_first      (inject_first),
      .inject_first_en   (inject_first_en),
      .inject_second     (inject_second),
      .inject_second_en  (inject_second_en),
      .inject_done       (inject_done),
      .ecc_count         (ecc_count),
      .ecc_capture       (ecc_capture),
      .ecc_corrected     (ecc_corrected),
      .ecc_uncorrectable (ecc_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Frame timer, phases and slots
  // ---------------------------------------------------------------------------
  slec_sched #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_SLOTS   (NUM_SLOTS),
      .NUM_GROUPS  (NUM_GROUPS)
  ) u_sched (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_valid          (init_valid),
      .init_index          (init_index),
      .init_busy           (init_busy),
      .frame_cycles        (frame_cycles),
      .quantum_frames      (quantum_frames),
      .group_reserve       (group_reserve),
      .frame_tick          (frame_tick),
      .seq_tick            (seq_tick),
      .seq_rx_start        (seq_rx_start),
      .seq_rx_rin_bank     (seq_rx_rin_bank),
      .seq_rx_sin_bank     (seq_rx_sin_bank),
      .seq_apply_start     (seq_apply_start),
      .seq_apply_rin_bank  (seq_apply_rin_bank),
      .seq_hist_start      (seq_hist_start),
      .seq_hist_kind       (seq_hist_kind),
      .seq_hist_rin_bank   (seq_hist_rin_bank),
      .seq_process_start   (seq_process_start),
      .seq_process_sin_bank(seq_process_sin_bank),
      .seq_boundary_start  (seq_boundary_start),
      .seq_quantum_end     (seq_quantum_end),
      .seq_frame_lost      (seq_frame_lost),
      .seq_phase           (seq_phase),
      .seq_pending         (seq_pending),
      .seq_overrun         (seq_overrun),
      .seq_lost            (seq_lost),
      .rx_done             (rx_done),
      .apply_done          (apply_done),
      .hist_done           (hist_done),
      .fg_done             (nlp_done),
      .bg_done             (bg_done),
      .xfer_done           (xfer_done),
      .apply_valid         (apply_valid),
      .apply_channel       (apply_channel),
      .apply_cfg           (apply_cfg),
      .apply_new_call      (apply_new_call),
      .apply_tail_change   (apply_tail_change),
      .xfer_cls_valid      (xfer_cls_valid),
      .xfer_cls_ready      (xfer_cls_ready),
      .xfer_cls_channel    (xfer_cls_channel),
      .xfer_cls_urgent     (xfer_cls_urgent),
      .xfer_cls_active     (xfer_cls_active),
      .dtd_cls_valid       (dtd_cls_valid),
      .dtd_cls_ready       (dtd_cls_ready),
      .dtd_cls_channel     (dtd_cls_channel),
      .dtd_cls_urgent      (dtd_cls_urgent),
      .dtd_cls_active      (dtd_cls_active),
      .tone_cls_valid      (tone_cls_valid),
      .tone_cls_ready      (tone_cls_ready),
      .tone_cls_channel    (tone_cls_channel),
      .tone_cls_urgent     (tone_cls_urgent),
      .tone_cls_active     (tone_cls_active),
      .slot_valid          (slot_valid),
      .slot_ready          (slot_ready),
      .slot_index          (slot_index),
      .slot_channel        (slot_channel),
      .slot_occupied       (slot_occupied),
      .slot_reset          (slot_reset),
      .slot_warm           (slot_warm),
      .slot_last           (slot_last),
      .grant_valid         (grant_valid),
      .grant_channel       (grant_channel),
      .grant_slot          (grant_slot),
      .release_valid       (release_valid),
      .release_channel     (release_channel),
      .release_slot        (release_slot),
      .xfer_req_valid      (xfer_req_valid),
      .xfer_req_ready      (xfer_req_ready),
      .xfer_req_channel    (xfer_req_channel),
      .xfer_req_slot       (xfer_req_slot),
      .xfer_req_tail       (xfer_req_tail),
      .copy_cmd_valid      (copy_cmd_valid),
      .copy_cmd_ready      (copy_cmd_ready),
      .copy_cmd_kind       (copy_cmd_kind),
      .copy_cmd_channel    (copy_cmd_channel),
      .copy_cmd_slot       (copy_cmd_slot),
      .copy_cmd_tail       (copy_cmd_tail),
      .copy_done           (copy_done),
      .bgv_clr_valid       (bgv_clr_valid),
      .bgv_clr_slot        (bgv_clr_slot),
      .parkv_clr_valid     (parkv_clr_valid),
      .parkv_clr_channel   (parkv_clr_channel),
      .stat_valid          (stat_valid),
      .stat_ready          (stat_ready),
      .stat_channel        (stat_channel),
      .stat_id             (stat_id),
      .stat_value          (stat_value)
  );

  // ---------------------------------------------------------------------------
  // Frame reception
  // ---------------------------------------------------------------------------
  slec_ingress #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_ingress (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_valid          (init_valid),
      .init_index          (init_index),
      .init_busy           (init_busy),
      .s_axis_rin_tdata    (s_axis_rin_tdata),
      .s_axis_rin_tuser    (s_axis_rin_tuser),
      .s_axis_rin_tlast    (s_axis_rin_tlast),
      .s_axis_rin_tvalid   (s_axis_rin_tvalid),
      .s_axis_rin_tready   (s_axis_rin_tready),
      .s_axis_sin_tdata    (s_axis_sin_tdata),
      .s_axis_sin_tuser    (s_axis_sin_tuser),
      .s_axis_sin_tlast    (s_axis_sin_tlast),
      .s_axis_sin_tvalid   (s_axis_sin_tvalid),
      .s_axis_sin_tready   (s_axis_sin_tready),
      .seq_tick            (seq_tick),
      .seq_rx_start        (seq_rx_start),
      .seq_rx_rin_bank     (seq_rx_rin_bank),
      .seq_rx_sin_bank     (seq_rx_sin_bank),
      .seq_hist_start      (seq_hist_start),
      .seq_hist_kind       (seq_hist_kind),
      .seq_hist_rin_bank   (seq_hist_rin_bank),
      .seq_process_sin_bank(seq_process_sin_bank),
      .rxcfg_valid         (rxcfg_valid),
      .rxcfg_channel       (rxcfg_channel),
      .rxcfg_enable        (rxcfg_enable),
      .rxcfg_law           (rxcfg_law),
      .rxcfg_hpf           (rxcfg_hpf),
      .rxcfg_new_call      (rxcfg_new_call),
      .rxcfg_last          (rxcfg_last),
      .rx_done             (rx_done),
      .hist_wr_valid       (hist_wr_valid),
      .hist_wr_ready       (hist_wr_ready),
      .hist_wr_channel     (hist_wr_channel),
      .hist_wr_data        (hist_wr_data),
      .hist_advance        (hist_advance),
      .hist_done           (hist_done),
      .fg_sin_req_valid    (fg_sin_req_valid),
      .fg_sin_req_ready    (fg_sin_req_ready),
      .fg_sin_req_channel  (fg_sin_req_channel),
      .fg_sin_rsp_valid    (fg_sin_rsp_valid),
      .fg_sin_rsp_z        (fg_sin_rsp_z),
      .fg_sin_rsp_raw      (fg_sin_rsp_raw),
      .fg_sin_rsp_flags    (fg_sin_rsp_flags),
      .bg_sin_req_valid    (bg_sin_req_valid),
      .bg_sin_req_ready    (bg_sin_req_ready),
      .bg_sin_req_channel  (bg_sin_req_channel),
      .bg_sin_rsp_valid    (bg_sin_rsp_valid),
      .bg_sin_rsp_z        (bg_sin_rsp_z),
      .bg_sin_rsp_flags    (bg_sin_rsp_flags),
      .fst_valid           (ingress_fst_valid),
      .fst_channel         (ingress_fst_channel),
      .fst_x_level         (ingress_fst_x_level),
      .fst_z_level         (ingress_fst_z_level),
      .fst_x_data          (ingress_fst_x_data),
      .fst_z_data          (ingress_fst_z_data),
      .ev_valid            (ev_valid),
      .ev_ready            (ev_ready),
      .ev_channel          (ev_channel),
      .ev_stream           (ev_stream),
      .ev_code             (ev_code)
  );

  // ---------------------------------------------------------------------------
  // Model memories
  // ---------------------------------------------------------------------------
  slec_mem #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS    (NUM_TAPS),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_mem (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_valid            (init_valid),
      .init_index            (init_index),
      .seq_phase             (seq_phase),
      .apply_valid           (apply_valid),
      .apply_channel         (apply_channel),
      .apply_cfg             (apply_cfg),
      .apply_new_call        (apply_new_call),
      .apply_tail_change     (apply_tail_change),
      .hist_wr_valid         (hist_wr_valid),
      .hist_wr_ready         (hist_wr_ready),
      .hist_wr_channel       (hist_wr_channel),
      .hist_wr_data          (hist_wr_data),
      .hist_advance          (hist_advance),
      .fg_fgv_req_valid      (fg_fgv_req_valid),
      .fg_fgv_req_channel    (fg_fgv_req_channel),
      .fg_fgv_rsp_valid      (fg_fgv_rsp_valid),
      .fg_fgv_rsp_set        (fg_fgv_rsp_set),
      .fg_coef_req_valid     (fg_coef_req_valid),
      .fg_coef_req_channel   (fg_coef_req_channel),
      .fg_coef_req_word      (fg_coef_req_word),
      .fg_coef_rsp_valid     (fg_coef_rsp_valid),
      .fg_coef_rsp_data      (fg_coef_rsp_data),
      .fg_hist_req_valid     (fg_hist_req_valid),
      .fg_hist_req_channel   (fg_hist_req_channel),
      .fg_hist_req_lag       (fg_hist_req_lag),
      .fg_hist_rsp_valid     (fg_hist_rsp_valid),
      .fg_hist_rsp_data      (fg_hist_rsp_data),
      .bg_hist_req_valid     (bg_hist_req_valid),
      .bg_hist_req_ready     (bg_hist_req_ready),
      .bg_hist_req_channel   (bg_hist_req_channel),
      .bg_hist_req_lag       (bg_hist_req_lag),
      .bg_hist_rsp_valid     (bg_hist_rsp_valid),
      .bg_hist_rsp_data      (bg_hist_rsp_data),
      .bg_hist_rsp_error     (bg_hist_rsp_error),
      .bg_coef_rd_req_valid  (bg_coef_rd_req_valid),
      .bg_coef_rd_req_slot   (bg_coef_rd_req_slot),
      .bg_coef_rd_req_word   (bg_coef_rd_req_word),
      .bg_coef_rd_req_warm   (bg_coef_rd_req_warm),
      .bg_coef_rd_req_channel(bg_coef_rd_req_channel),
      .bg_coef_rd_rsp_valid  (bg_coef_rd_rsp_valid),
      .bg_coef_rd_rsp_data   (bg_coef_rd_rsp_data),
      .bg_coef_rd_rsp_error  (bg_coef_rd_rsp_error),
      .bg_coef_wr_valid      (bg_coef_wr_valid),
      .bg_coef_wr_slot       (bg_coef_wr_slot),
      .bg_coef_wr_word       (bg_coef_wr_word),
      .bg_coef_wr_data       (bg_coef_wr_data),
      .bg_coef_wr_park       (bg_coef_wr_park),
      .bg_coef_wr_channel    (bg_coef_wr_channel),
      .bg_bgv_set_valid      (bg_bgv_set_valid),
      .bg_bgv_set_slot       (bg_bgv_set_slot),
      .bg_bgv_set_tail       (bg_bgv_set_tail),
      .bg_parkv_set_valid    (bg_parkv_set_valid),
      .bg_parkv_set_channel  (bg_parkv_set_channel),
      .bgv_clr_valid         (bgv_clr_valid),
      .bgv_clr_slot          (bgv_clr_slot),
      .parkv_clr_valid       (parkv_clr_valid),
      .parkv_clr_channel     (parkv_clr_channel),
      .copy_cmd_valid        (copy_cmd_valid),
      .copy_cmd_ready        (copy_cmd_ready),
      .copy_cmd_kind         (copy_cmd_kind),
      .copy_cmd_channel      (copy_cmd_channel),
      .copy_cmd_slot         (copy_cmd_slot),
      .copy_cmd_tail         (copy_cmd_tail),
      .copy_done             (copy_done),
      .copy_idle             (copy_idle),
      .rb_req_valid          (rb_req_valid),
      .rb_req_ready          (rb_req_ready),
      .rb_req_kind           (rb_req_kind),
      .rb_req_index          (rb_req_index),
      .rb_req_element        (rb_req_element),
      .rb_rsp_valid          (rb_rsp_valid),
      .rb_rsp_data           (rb_rsp_data),
      .rb_rsp_error          (rb_rsp_error),
      .ecc_scrub_words       (ecc_scrub_words),
      .ecc_clear_valid       (ecc_clear_valid),
      .ecc_clear_mask        (ecc_clear_mask),
      .inject_valid          (inject_valid),
      .inject_mem            (inject_mem),
      .inject_index          (inject_index),
      .inject_word           (inject_word),
      .inject_first          (inject_first),
      .inject_first_en       (inject_first_en),
      .inject_second         (inject_second),
      .inject_second_en      (inject_second_en),
      .inject_done           (inject_done),
      .ecc_count             (ecc_count),
      .ecc_capture           (ecc_capture),
      .ecc_corrected         (ecc_corrected),
      .ecc_uncorrectable     (ecc_uncorrectable),
      .mem_stat_valid        (mem_stat_valid),
      .mem_stat_ready        (mem_stat_ready),
      .mem_stat_channel      (mem_stat_channel),
      .mem_stat_id           (mem_stat_id),
      .mem_stat_value        (mem_stat_value)
  );

  // ---------------------------------------------------------------------------
  // Foreground engine
  // ---------------------------------------------------------------------------
  slec_fg #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS    (NUM_TAPS)
  ) u_fg (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_valid         (init_valid),
      .init_index         (init_index),
      .apply_valid        (apply_valid),
      .apply_channel      (apply_channel),
      .apply_cfg          (apply_cfg),
      .apply_new_call     (apply_new_call),
      .apply_tail_change  (apply_tail_change),
      .seq_process_start  (seq_process_start),
      .fg_done            (fg_done),
      .fg_sin_req_valid   (fg_sin_req_valid),
      .fg_sin_req_ready   (fg_sin_req_ready),
      .fg_sin_req_channel (fg_sin_req_channel),
      .fg_sin_rsp_valid   (fg_sin_rsp_valid),
      .fg_sin_rsp_z       (fg_sin_rsp_z),
      .fg_sin_rsp_raw     (fg_sin_rsp_raw),
      .fg_sin_rsp_flags   (fg_sin_rsp_flags),
      .fg_fgv_req_valid   (fg_fgv_req_valid),
      .fg_fgv_req_channel (fg_fgv_req_channel),
      .fg_fgv_rsp_valid   (fg_fgv_rsp_valid),
      .fg_fgv_rsp_set     (fg_fgv_rsp_set),
      .fg_coef_req_valid  (fg_coef_req_valid),
      .fg_coef_req_channel(fg_coef_req_channel),
      .fg_coef_req_word   (fg_coef_req_word),
      .fg_coef_rsp_valid  (fg_coef_rsp_valid),
      .fg_coef_rsp_data   (fg_coef_rsp_data),
      .fg_hist_req_valid  (fg_hist_req_valid),
      .fg_hist_req_channel(fg_hist_req_channel),
      .fg_hist_req_lag    (fg_hist_req_lag),
      .fg_hist_rsp_valid  (fg_hist_rsp_valid),
      .fg_hist_rsp_data   (fg_hist_rsp_data),
      .cf_valid           (fg_cf_valid),
      .cf_ready           (fg_cf_ready),
      .cf_channel         (fg_cf_channel),
      .cf_data            (fg_cf_data),
      .cf_raw             (fg_cf_raw),
      .cf_flags           (fg_cf_flags),
      .cf_law             (fg_cf_law),
      .cf_bypass          (fg_cf_bypass),
      .cf_mute            (fg_cf_mute),
      .fst_valid          (fg_fst_valid),
      .fst_channel        (fg_fst_channel),
      .fst_level          (fg_fst_level),
      .fg_busy            (fg_busy)
  );

  // ---------------------------------------------------------------------------
  // Background engine
  // ---------------------------------------------------------------------------
  slec_bg #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_TAPS    (NUM_TAPS),
      .NUM_SLOTS   (NUM_SLOTS),
      .IPNLMS_EN   (IPNLMS_EN)
  ) u_bg (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_valid            (init_valid),
      .init_index            (init_index),
      .apply_valid           (apply_valid),
      .apply_channel         (apply_channel),
      .apply_cfg             (apply_cfg),
      .apply_new_call        (apply_new_call),
      .apply_tail_change     (apply_tail_change),
      .seq_process_start     (seq_process_start),
      .seq_frame_lost        (seq_frame_lost),
      .bg_done               (bg_done),
      .bg_busy               (bg_busy),
      .slot_valid            (slot_valid),
      .slot_ready            (slot_ready),
      .slot_index            (slot_index),
      .slot_channel          (slot_channel),
      .slot_occupied         (slot_occupied),
      .slot_reset            (slot_reset),
      .slot_warm             (slot_warm),
      .slot_last             (slot_last),
      .bg_sin_req_valid      (bg_sin_req_valid),
      .bg_sin_req_ready      (bg_sin_req_ready),
      .bg_sin_req_channel    (bg_sin_req_channel),
      .bg_sin_rsp_valid      (bg_sin_rsp_valid),
      .bg_sin_rsp_z          (bg_sin_rsp_z),
      .bg_sin_rsp_flags      (bg_sin_rsp_flags),
      .bg_hist_req_valid     (bg_hist_req_valid),
      .bg_hist_req_ready     (bg_hist_req_ready),
      .bg_hist_req_channel   (bg_hist_req_channel),
      .bg_hist_req_lag       (bg_hist_req_lag),
      .bg_hist_rsp_valid     (bg_hist_rsp_valid),
      .bg_hist_rsp_data      (bg_hist_rsp_data),
      .bg_hist_rsp_error     (bg_hist_rsp_error),
      .bg_coef_rd_req_valid  (bg_coef_rd_req_valid),
      .bg_coef_rd_req_slot   (bg_coef_rd_req_slot),
      .bg_coef_rd_req_word   (bg_coef_rd_req_word),
      .bg_coef_rd_req_warm   (bg_coef_rd_req_warm),
      .bg_coef_rd_req_channel(bg_coef_rd_req_channel),
      .bg_coef_rd_rsp_valid  (bg_coef_rd_rsp_valid),
      .bg_coef_rd_rsp_data   (bg_coef_rd_rsp_data),
      .bg_coef_rd_rsp_error  (bg_coef_rd_rsp_error),
      .bg_coef_wr_valid      (bg_coef_wr_valid),
      .bg_coef_wr_slot       (bg_coef_wr_slot),
      .bg_coef_wr_word       (bg_coef_wr_word),
      .bg_coef_wr_data       (bg_coef_wr_data),
      .bg_coef_wr_park       (bg_coef_wr_park),
      .bg_coef_wr_channel    (bg_coef_wr_channel),
      .bg_bgv_set_valid      (bg_bgv_set_valid),
      .bg_bgv_set_slot       (bg_bgv_set_slot),
      .bg_bgv_set_tail       (bg_bgv_set_tail),
      .bg_parkv_set_valid    (bg_parkv_set_valid),
      .bg_parkv_set_channel  (bg_parkv_set_channel),
      .fst_valid             (bg_fst_valid),
      .fst_channel           (bg_fst_channel),
      .fst_level             (bg_fst_level),
      .fst_error             (bg_fst_error)
  );

  // ---------------------------------------------------------------------------
  // Tone disabler
  // ---------------------------------------------------------------------------
  slec_tone #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .TONE_EN     (TONE_EN)
  ) u_tone (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_valid         (init_valid),
      .init_index         (init_index),
      .apply_valid        (apply_valid),
      .apply_channel      (apply_channel),
      .apply_cfg          (apply_cfg),
      .apply_new_call     (apply_new_call),
      .apply_tail_change  (apply_tail_change),
      .tone_frequency     (tone_frequency),
      .tone_release       (tone_release),
      .seq_lost           (seq_lost),
      .ingress_fst_valid  (ingress_fst_valid),
      .ingress_fst_channel(ingress_fst_channel),
      .ingress_fst_x_level(ingress_fst_x_level),
      .ingress_fst_z_level(ingress_fst_z_level),
      .ingress_fst_x_data (ingress_fst_x_data),
      .ingress_fst_z_data (ingress_fst_z_data),
      .tone_fst_valid     (tone_fst_valid),
      .tone_fst_channel   (tone_fst_channel),
      .tone_fst_x_level   (tone_fst_x_level),
      .tone_fst_z_level   (tone_fst_z_level),
      .tone_fst_disabled  (tone_fst_disabled),
      .cls_valid          (tone_cls_valid),
      .cls_ready          (tone_cls_ready),
      .cls_channel        (tone_cls_channel),
      .cls_urgent         (tone_cls_urgent),
      .cls_active         (tone_cls_active),
      .stat_valid         (tone_stat_valid),
      .stat_ready         (tone_stat_ready),
      .stat_channel       (tone_stat_channel),
      .stat_id            (tone_stat_id),
      .stat_value         (tone_stat_value)
  );

  // ---------------------------------------------------------------------------
  // Near-end and path-change detector
  // ---------------------------------------------------------------------------
  slec_dtd #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dtd (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_valid           (init_valid),
      .init_index           (init_index),
      .apply_valid          (apply_valid),
      .apply_channel        (apply_channel),
      .apply_cfg            (apply_cfg),
      .apply_new_call       (apply_new_call),
      .apply_tail_change    (apply_tail_change),
      .tone_fst_valid       (tone_fst_valid),
      .tone_fst_channel     (tone_fst_channel),
      .tone_fst_x_level     (tone_fst_x_level),
      .tone_fst_z_level     (tone_fst_z_level),
      .tone_fst_disabled    (tone_fst_disabled),
      .fg_fst_valid         (fg_fst_valid),
      .fg_fst_channel       (fg_fst_channel),
      .fg_fst_level         (fg_fst_level),
      .bg_fst_valid         (bg_fst_valid),
      .bg_fst_channel       (bg_fst_channel),
      .bg_fst_level         (bg_fst_level),
      .dtd_fst_valid        (dtd_fst_valid),
      .dtd_fst_channel      (dtd_fst_channel),
      .dtd_fst_x_level      (dtd_fst_x_level),
      .dtd_fst_z_level      (dtd_fst_z_level),
      .dtd_fst_tone_disabled(dtd_fst_tone_disabled),
      .dtd_fst_far_level    (dtd_fst_far_level),
      .dtd_fst_near_end     (dtd_fst_near_end),
      .dtd_fst_path_change  (dtd_fst_path_change),
      .cls_valid            (dtd_cls_valid),
      .cls_ready            (dtd_cls_ready),
      .cls_channel          (dtd_cls_channel),
      .cls_urgent           (dtd_cls_urgent),
      .cls_active           (dtd_cls_active),
      .stat_valid           (dtd_stat_valid),
      .stat_ready           (dtd_stat_ready),
      .stat_channel         (dtd_stat_channel),
      .stat_id              (dtd_stat_id),
      .stat_value           (dtd_stat_value)
  );

  // ---------------------------------------------------------------------------
  // Residual echo suppression
  // ---------------------------------------------------------------------------
  slec_nlp #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CNG_EN      (CNG_EN)
  ) u_nlp (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_valid           (init_valid),
      .init_index           (init_index),
      .apply_valid          (apply_valid),
      .apply_channel        (apply_channel),
      .apply_cfg            (apply_cfg),
      .apply_new_call       (apply_new_call),
      .apply_tail_change    (apply_tail_change),
      .dtd_fst_valid        (dtd_fst_valid),
      .dtd_fst_channel      (dtd_fst_channel),
      .dtd_fst_x_level      (dtd_fst_x_level),
      .dtd_fst_z_level      (dtd_fst_z_level),
      .dtd_fst_tone_disabled(dtd_fst_tone_disabled),
      .dtd_fst_far_level    (dtd_fst_far_level),
      .dtd_fst_near_end     (dtd_fst_near_end),
      .dtd_fst_path_change  (dtd_fst_path_change),
      .fg_cf_valid          (fg_cf_valid),
      .fg_cf_ready          (fg_cf_ready),
      .fg_cf_channel        (fg_cf_channel),
      .fg_cf_data           (fg_cf_data),
      .fg_cf_raw            (fg_cf_raw),
      .fg_cf_flags          (fg_cf_flags),
      .fg_cf_law            (fg_cf_law),
      .fg_cf_bypass         (fg_cf_bypass),
      .fg_cf_mute           (fg_cf_mute),
      .fg_done              (fg_done),
      .nlp_done             (nlp_done),
      .cf_valid             (cf_valid),
      .cf_ready             (cf_ready),
      .cf_channel           (cf_channel),
      .cf_data              (cf_data),
      .cf_raw               (cf_raw),
      .cf_flags             (cf_flags),
      .cf_law               (cf_law),
      .cf_bypass            (cf_bypass),
      .cf_mute              (cf_mute),
      .stat_valid           (nlp_stat_valid),
      .stat_ready           (nlp_stat_ready),
      .stat_channel         (nlp_stat_channel),
      .stat_id              (nlp_stat_id),
      .stat_value           (nlp_stat_value)
  );

  // ---------------------------------------------------------------------------
  // Transfer control
  // ---------------------------------------------------------------------------
  slec_xfer #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_SLOTS   (NUM_SLOTS)
  ) u_xfer (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_valid           (init_valid),
      .init_index           (init_index),
      .apply_valid          (apply_valid),
      .apply_channel        (apply_channel),
      .apply_cfg            (apply_cfg),
      .apply_new_call       (apply_new_call),
      .apply_tail_change    (apply_tail_change),
      .seq_boundary_start   (seq_boundary_start),
      .seq_frame_lost       (seq_frame_lost),
      .xfer_done            (xfer_done),
      .dtd_fst_valid        (dtd_fst_valid),
      .dtd_fst_channel      (dtd_fst_channel),
      .dtd_fst_x_level      (dtd_fst_x_level),
      .dtd_fst_z_level      (dtd_fst_z_level),
      .dtd_fst_tone_disabled(dtd_fst_tone_disabled),
      .dtd_fst_near_end     (dtd_fst_near_end),
      .dtd_fst_path_change  (dtd_fst_path_change),
      .fg_fst_valid         (fg_fst_valid),
      .fg_fst_channel       (fg_fst_channel),
      .fg_fst_level         (fg_fst_level),
      .bg_fst_valid         (bg_fst_valid),
      .bg_fst_channel       (bg_fst_channel),
      .bg_fst_level         (bg_fst_level),
      .bg_fst_error         (bg_fst_error),
      .grant_valid          (grant_valid),
      .grant_channel        (grant_channel),
      .grant_slot           (grant_slot),
      .release_valid        (release_valid),
      .release_channel      (release_channel),
      .release_slot         (release_slot),
      .xfer_req_valid       (xfer_req_valid),
      .xfer_req_ready       (xfer_req_ready),
      .xfer_req_channel     (xfer_req_channel),
      .xfer_req_slot        (xfer_req_slot),
      .xfer_req_tail        (xfer_req_tail),
      .cls_valid            (xfer_cls_valid),
      .cls_ready            (xfer_cls_ready),
      .cls_channel          (xfer_cls_channel),
      .cls_urgent           (xfer_cls_urgent),
      .cls_active           (xfer_cls_active),
      .stat_valid           (xfer_stat_valid),
      .stat_ready           (xfer_stat_ready),
      .stat_channel         (xfer_stat_channel),
      .stat_id              (xfer_stat_id),
      .stat_value           (xfer_stat_value)
  );

  // ---------------------------------------------------------------------------
  // Send-out
  // ---------------------------------------------------------------------------
  slec_egress #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_egress (
      .clk               (clk),
      .rst_n             (rst_n),
      .cf_valid          (cf_valid),
      .cf_ready          (cf_ready),
      .cf_channel        (cf_channel),
      .cf_data           (cf_data),
      .cf_raw            (cf_raw),
      .cf_flags          (cf_flags),
      .cf_law            (cf_law),
      .cf_bypass         (cf_bypass),
      .cf_mute           (cf_mute),
      .m_axis_sout_tdata (m_axis_sout_tdata),
      .m_axis_sout_tuser (m_axis_sout_tuser),
      .m_axis_sout_tlast (m_axis_sout_tlast),
      .m_axis_sout_tvalid(m_axis_sout_tvalid),
      .m_axis_sout_tready(m_axis_sout_tready)
  );

  // ---------------------------------------------------------------------------
  // Outputs without a consumer
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // The busy levels are observed by the capacity measurement. The end of an
  // apply pass, the copy engine's idle level and the quantum-end level serve
  // the unit testbenches and checkers only.
  wire unused_outputs = &{1'b0, seq_quantum_end, apply_last, copy_idle, fg_busy, bg_busy};
  // verilator lint_on UNUSEDSIGNAL

endmodule
