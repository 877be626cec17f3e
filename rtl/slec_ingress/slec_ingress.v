// =============================================================================
// slec_ingress.v
// Frame assembly, expansion, filtering and history commit
// =============================================================================

`include "slec_defs.vh"

module slec_ingress #(
    parameter NUM_CHANNELS = 512,
    parameter CH_W         = $clog2(NUM_CHANNELS)
) (
    input wire clk,
    input wire rst_n,

    // Initialization stream
    input wire            init_valid,
    input wire [CH_W-1:0] init_index,
    input wire            init_busy,

    // Receive-in
    input  wire [ `SLEC_AXIS_W-1:0] s_axis_rin_tdata,
    input  wire [`SLEC_TUSER_W-1:0] s_axis_rin_tuser,
    input  wire                     s_axis_rin_tlast,
    input  wire                     s_axis_rin_tvalid,
    output wire                     s_axis_rin_tready,

    // Send-in
    input  wire [ `SLEC_AXIS_W-1:0] s_axis_sin_tdata,
    input  wire [`SLEC_TUSER_W-1:0] s_axis_sin_tuser,
    input  wire                     s_axis_sin_tlast,
    input  wire                     s_axis_sin_tvalid,
    output wire                     s_axis_sin_tready,

    // Sequencer
    input wire                     seq_tick,
    input wire                     seq_rx_start,
    input wire [ `SLEC_BANK_W-1:0] seq_rx_rin_bank,
    input wire [ `SLEC_BANK_W-1:0] seq_rx_sin_bank,
    input wire                     seq_hist_start,
    input wire [`SLEC_HKIND_W-1:0] seq_hist_kind,
    input wire [ `SLEC_BANK_W-1:0] seq_hist_rin_bank,
    input wire [ `SLEC_BANK_W-1:0] seq_process_sin_bank,

    // Reception pass
    input  wire                   rxcfg_valid,
    input  wire [       CH_W-1:0] rxcfg_channel,
    input  wire                   rxcfg_enable,
    input  wire [`SLEC_LAW_W-1:0] rxcfg_law,
    input  wire                   rxcfg_hpf,
    input  wire                   rxcfg_new_call,
    input  wire                   rxcfg_last,
    output wire                   rx_done,

    // History commit
    output wire                     hist_wr_valid,
    input  wire                     hist_wr_ready,
    output wire [         CH_W-1:0] hist_wr_channel,
    output wire [`SLEC_FRAME_W-1:0] hist_wr_data,
    output wire                     hist_advance,
    output wire                     hist_done,

    // Foreground send-in port
    input  wire                     fg_sin_req_valid,
    output wire                     fg_sin_req_ready,
    input  wire [         CH_W-1:0] fg_sin_req_channel,
    output wire                     fg_sin_rsp_valid,
    output wire [`SLEC_FRAME_W-1:0] fg_sin_rsp_z,
    output wire [`SLEC_FRAME_W-1:0] fg_sin_rsp_raw,
    output wire [`SLEC_FLAGS_W-1:0] fg_sin_rsp_flags,

    // Background send-in port
    input  wire                     bg_sin_req_valid,
    output wire                     bg_sin_req_ready,
    input  wire [         CH_W-1:0] bg_sin_req_channel,
    output wire                     bg_sin_rsp_valid,
    output wire [`SLEC_FRAME_W-1:0] bg_sin_rsp_z,
    output wire [`SLEC_FLAGS_W-1:0] bg_sin_rsp_flags,

    // Frame levels
    output wire                     fst_valid,
    output wire [         CH_W-1:0] fst_channel,
    output wire [`SLEC_LEVEL_W-1:0] fst_x_level,
    output wire [`SLEC_LEVEL_W-1:0] fst_z_level,
    output wire [`SLEC_FRAME_W-1:0] fst_x_data,
    output wire [`SLEC_FRAME_W-1:0] fst_z_data,

    // Frame events
    output wire                     ev_valid,
    input  wire                     ev_ready,
    output wire [`SLEC_TUSER_W-1:0] ev_channel,
    output wire                     ev_stream,
    output wire [   `SLEC_EV_W-1:0] ev_code
);

  // -------------------------------------------------------------------------
  // Reset stage
  // -------------------------------------------------------------------------
  // The two receivers sit at their ports, so each takes its own copy.
  localparam RESET_UNIT = 0;
  localparam RESET_RIN = 1;
  localparam RESET_SIN = 2;
  localparam RESET_COMMIT = 3;
  localparam RESET_COPIES = 4;

  wire [RESET_COPIES-1:0] rst_n_local;

  slec_reset_stage #(
      .COPIES(RESET_COPIES)
  ) u_reset_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_n_local(rst_n_local)
  );

  localparam FRAME_W = `SLEC_FRAME_W;
  localparam LEVEL_W = `SLEC_LEVEL_W;
  localparam TUSER_W = `SLEC_TUSER_W;
  localparam EV_W = `SLEC_EV_W;
  localparam FLAG_W = 2;

  localparam [1:0] OWNER_NONE = 2'd0;
  localparam [1:0] OWNER_FG = 2'd1;
  localparam [1:0] OWNER_BG = 2'd2;

  // -------------------------------------------------------------------------
  // Reception pass control
  // -------------------------------------------------------------------------
  // The sequencer loses a tick that arrives after the previous tick and
  // before the cycle of its rx_done, which is exactly while rx_busy_reg is
  // set. Such a tick is ignored here and never reaches the receivers.
  reg  fill_valid_reg;
  reg  rx_busy_reg;
  reg  rx_last_reg;
  reg  rx_done_reg;

  wire rin_drained;
  wire sin_drained;
  wire tick_taken = seq_tick && !rx_busy_reg;
  wire accept_en = rst_n_local[RESET_UNIT] && !init_busy && fill_valid_reg && !rx_busy_reg;
  wire rx_finish = rx_busy_reg && rx_last_reg && rin_drained && sin_drained && !rx_done_reg;

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      fill_valid_reg <= 1'b0;
      rx_busy_reg    <= 1'b0;
      rx_last_reg    <= 1'b0;
      rx_done_reg    <= 1'b0;
    end else begin
      rx_done_reg <= rx_finish;
      if (seq_rx_start) begin
        fill_valid_reg <= 1'b1;
      end
      if (tick_taken || seq_rx_start) begin
        rx_busy_reg <= 1'b1;
        rx_last_reg <= 1'b0;
      end else if (rx_finish) begin
        rx_busy_reg <= 1'b0;
        rx_last_reg <= 1'b0;
      end else if (rxcfg_valid && rxcfg_last) begin
        rx_last_reg <= 1'b1;
      end
    end
  end

  assign rx_done = rx_done_reg;

  // -------------------------------------------------------------------------
  // Receive-in
  // -------------------------------------------------------------------------
  wire                    rin_rd_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Receive-in keeps no raw lanes, so this port is always zero.
  wire [     FRAME_W-1:0] rin_raw_unused;
  // verilator lint_on UNUSEDSIGNAL
  wire [`SLEC_BANK_W-1:0] rin_rd_bank;
  wire [        CH_W-1:0] pass_channel;
  wire [     FRAME_W-1:0] rin_z;
  wire [     LEVEL_W-1:0] rin_level;
  wire                    rin_enable;
  wire                    rin_present;
  wire                    rin_late;
  wire                    rin_ev_valid;
  wire                    rin_ev_ready;
  wire [     TUSER_W-1:0] rin_ev_channel;
  wire [        EV_W-1:0] rin_ev_code;

  slec_ingress_rx #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CH_W        (CH_W),
      .HAS_RAW     (0)
  ) u_rin (
      .clk           (clk),
      .rst_n         (rst_n_local[RESET_RIN]),
      .init_valid    (init_valid),
      .init_index    (init_index),
      .s_axis_tdata  (s_axis_rin_tdata),
      .s_axis_tuser  (s_axis_rin_tuser),
      .s_axis_tlast  (s_axis_rin_tlast),
      .s_axis_tvalid (s_axis_rin_tvalid),
      .s_axis_tready (s_axis_rin_tready),
      .accept_en     (accept_en),
      .seq_tick      (tick_taken),
      .seq_rx_start  (seq_rx_start),
      .seq_rx_bank   (seq_rx_rin_bank),
      .rxcfg_valid   (rxcfg_valid),
      .rxcfg_channel (rxcfg_channel),
      .rxcfg_enable  (rxcfg_enable),
      .rxcfg_law     (rxcfg_law),
      .rxcfg_hpf     (rxcfg_hpf),
      .rxcfg_new_call(rxcfg_new_call),
      .drained       (rin_drained),
      .rd_valid      (rin_rd_valid),
      .rd_bank       (rin_rd_bank),
      .rd_channel    (pass_channel),
      .rd_z          (rin_z),
      .rd_raw        (rin_raw_unused),
      .rd_level      (rin_level),
      .rd_enable     (rin_enable),
      .rd_present    (rin_present),
      .rd_late       (rin_late),
      .ev_valid      (rin_ev_valid),
      .ev_ready      (rin_ev_ready),
      .ev_channel    (rin_ev_channel),
      .ev_code       (rin_ev_code)
  );

  // -------------------------------------------------------------------------
  // Send-in
  // -------------------------------------------------------------------------
  wire                    pass_sin_rd;
  wire [`SLEC_BANK_W-1:0] pass_sin_bank;
  wire                    sin_rd_valid;
  wire [`SLEC_BANK_W-1:0] sin_rd_bank;
  wire [        CH_W-1:0] sin_rd_channel;
  wire [     FRAME_W-1:0] sin_z;
  wire [     FRAME_W-1:0] sin_raw;
  wire [     LEVEL_W-1:0] sin_level;
  wire                    sin_enable;
  wire                    sin_present;
  wire                    sin_late;
  wire                    sin_ev_valid;
  wire                    sin_ev_ready;
  wire [     TUSER_W-1:0] sin_ev_channel;
  wire [        EV_W-1:0] sin_ev_code;

  slec_ingress_rx #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CH_W        (CH_W),
      .HAS_RAW     (1)
  ) u_sin (
      .clk           (clk),
      .rst_n         (rst_n_local[RESET_SIN]),
      .init_valid    (init_valid),
      .init_index    (init_index),
      .s_axis_tdata  (s_axis_sin_tdata),
      .s_axis_tuser  (s_axis_sin_tuser),
      .s_axis_tlast  (s_axis_sin_tlast),
      .s_axis_tvalid (s_axis_sin_tvalid),
      .s_axis_tready (s_axis_sin_tready),
      .accept_en     (accept_en),
      .seq_tick      (tick_taken),
      .seq_rx_start  (seq_rx_start),
      .seq_rx_bank   (seq_rx_sin_bank),
      .rxcfg_valid   (rxcfg_valid),
      .rxcfg_channel (rxcfg_channel),
      .rxcfg_enable  (rxcfg_enable),
      .rxcfg_law     (rxcfg_law),
      .rxcfg_hpf     (rxcfg_hpf),
      .rxcfg_new_call(rxcfg_new_call),
      .drained       (sin_drained),
      .rd_valid      (sin_rd_valid),
      .rd_bank       (sin_rd_bank),
      .rd_channel    (sin_rd_channel),
      .rd_z          (sin_z),
      .rd_raw        (sin_raw),
      .rd_level      (sin_level),
      .rd_enable     (sin_enable),
      .rd_present    (sin_present),
      .rd_late       (sin_late),
      .ev_valid      (sin_ev_valid),
      .ev_ready      (sin_ev_ready),
      .ev_channel    (sin_ev_channel),
      .ev_code       (sin_ev_code)
  );

  // -------------------------------------------------------------------------
  // History commit pass
  // -------------------------------------------------------------------------
  wire            flags_write;
  wire [CH_W-1:0] flags_channel;
  wire            flags_late;
  wire            flags_missing;
  wire            pass_ev_valid;
  wire            pass_ev_ready;
  wire [CH_W-1:0] pass_ev_channel;
  wire            pass_ev_stream;
  wire [EV_W-1:0] pass_ev_code;

  slec_ingress_commit #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .CH_W        (CH_W)
  ) u_commit (
      .clk                 (clk),
      .rst_n               (rst_n_local[RESET_COMMIT]),
      .seq_hist_start      (seq_hist_start),
      .seq_hist_kind       (seq_hist_kind),
      .seq_hist_rin_bank   (seq_hist_rin_bank),
      .seq_process_sin_bank(seq_process_sin_bank),
      .rin_rd_valid        (rin_rd_valid),
      .rin_rd_bank         (rin_rd_bank),
      .sin_rd_valid        (pass_sin_rd),
      .sin_rd_bank         (pass_sin_bank),
      .rd_channel          (pass_channel),
      .rin_z               (rin_z),
      .rin_level           (rin_level),
      .rin_enable          (rin_enable),
      .rin_present         (rin_present),
      .rin_late            (rin_late),
      .sin_z               (sin_z),
      .sin_level           (sin_level),
      .sin_enable          (sin_enable),
      .sin_present         (sin_present),
      .sin_late            (sin_late),
      .hist_wr_valid       (hist_wr_valid),
      .hist_wr_ready       (hist_wr_ready),
      .hist_wr_channel     (hist_wr_channel),
      .hist_wr_data        (hist_wr_data),
      .hist_advance        (hist_advance),
      .hist_done           (hist_done),
      .fst_valid           (fst_valid),
      .fst_channel         (fst_channel),
      .fst_x_level         (fst_x_level),
      .fst_z_level         (fst_z_level),
      .fst_x_data          (fst_x_data),
      .fst_z_data          (fst_z_data),
      .flags_write         (flags_write),
      .flags_channel       (flags_channel),
      .flags_late          (flags_late),
      .flags_missing       (flags_missing),
      .ev_valid            (pass_ev_valid),
      .ev_ready            (pass_ev_ready),
      .ev_channel          (pass_ev_channel),
      .ev_stream           (pass_ev_stream),
      .ev_code             (pass_ev_code)
  );

  // -------------------------------------------------------------------------
  // Send-in read ports
  // -------------------------------------------------------------------------
  reg [1:0] owner_d1_reg;
  reg [1:0] owner_d2_reg;
  reg [FLAG_W-1:0] rin_flags_reg;

  wire port_blocked = !rst_n_local[RESET_UNIT] || init_busy || pass_sin_rd || flags_write || init_valid;
  wire fg_fire = fg_sin_req_valid && fg_sin_req_ready;
  wire bg_fire = bg_sin_req_valid && bg_sin_req_ready;
  wire flags_ce = init_valid || flags_write || fg_fire || bg_fire;
  wire flags_we = init_valid || flags_write;
  wire [CH_W-1:0]      flags_addr = init_valid ? init_index :
                                      flags_write ? flags_channel :
                                      fg_fire ? fg_sin_req_channel : bg_sin_req_channel;
  wire [FLAG_W-1:0] flags_wdata = init_valid ? {FLAG_W{1'b0}} : {flags_late, flags_missing};
  wire [FLAG_W-1:0] flags_rdata;

  assign fg_sin_req_ready = !port_blocked;
  assign bg_sin_req_ready = !port_blocked && !fg_sin_req_valid;
  assign sin_rd_valid = pass_sin_rd || fg_fire || bg_fire;
  assign sin_rd_bank = pass_sin_rd ? pass_sin_bank : seq_process_sin_bank;
  assign sin_rd_channel   = pass_sin_rd ? pass_channel :
                              fg_fire ? fg_sin_req_channel : bg_sin_req_channel;

  slec_ram_sp #(
      .WIDTH(FLAG_W),
      .DEPTH(NUM_CHANNELS)
  ) u_flags_ram (
      .clk  (clk),
      .ce   (flags_ce),
      .we   (flags_we),
      .addr (flags_addr),
      .wdata(flags_wdata),
      .rdata(flags_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      owner_d1_reg <= OWNER_NONE;
      owner_d2_reg <= OWNER_NONE;
    end else begin
      owner_d1_reg <= fg_fire ? OWNER_FG : (bg_fire ? OWNER_BG : OWNER_NONE);
      owner_d2_reg <= owner_d1_reg;
    end
  end

  always @(posedge clk) begin
    if (owner_d1_reg != OWNER_NONE) begin
      rin_flags_reg <= flags_rdata;
    end
  end

  wire [`SLEC_FLAGS_W-1:0] rsp_flags;
  assign rsp_flags[`SLEC_FLAG_SIN_MISSING] = sin_enable && !sin_present && !sin_late;
  assign rsp_flags[`SLEC_FLAG_SIN_LATE]    = sin_enable && !sin_present && sin_late;
  assign rsp_flags[`SLEC_FLAG_RIN_MISSING] = rin_flags_reg[0];
  assign rsp_flags[`SLEC_FLAG_RIN_LATE]    = rin_flags_reg[1];

  assign fg_sin_rsp_valid                  = (owner_d2_reg == OWNER_FG);
  assign fg_sin_rsp_z                      = sin_z;
  assign fg_sin_rsp_raw                    = sin_raw;
  assign fg_sin_rsp_flags                  = rsp_flags;
  assign bg_sin_rsp_valid                  = (owner_d2_reg == OWNER_BG);
  assign bg_sin_rsp_z                      = sin_z;
  assign bg_sin_rsp_flags                  = rsp_flags;

  // -------------------------------------------------------------------------
  // Event merge
  // -------------------------------------------------------------------------
  // The commit pass goes first so that COMMIT keeps its budget. The two
  // streams share what is left in turn.
  reg                ev_valid_reg;
  reg  [TUSER_W-1:0] ev_channel_reg;
  reg                ev_stream_reg;
  reg  [   EV_W-1:0] ev_code_reg;
  reg                prefer_sin_reg;

  wire               ev_load = !ev_valid_reg || ev_ready;
  wire               grant_pass = ev_load && pass_ev_valid;
  wire               stream_turn_sin = sin_ev_valid && (prefer_sin_reg || !rin_ev_valid);
  wire               grant_rin = ev_load && !pass_ev_valid && rin_ev_valid && !stream_turn_sin;
  wire               grant_sin = ev_load && !pass_ev_valid && stream_turn_sin;

  assign pass_ev_ready = grant_pass;
  assign rin_ev_ready  = grant_rin;
  assign sin_ev_ready  = grant_sin;

  always @(posedge clk) begin
    if (!rst_n_local[RESET_UNIT]) begin
      ev_valid_reg   <= 1'b0;
      prefer_sin_reg <= 1'b0;
    end else begin
      if (ev_load) begin
        ev_valid_reg <= grant_pass || grant_rin || grant_sin;
      end
      if (grant_rin) begin
        prefer_sin_reg <= 1'b1;
      end else if (grant_sin) begin
        prefer_sin_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (grant_pass) begin
      ev_channel_reg <= {{(TUSER_W - CH_W) {1'b0}}, pass_ev_channel};
      ev_stream_reg  <= pass_ev_stream;
      ev_code_reg    <= pass_ev_code;
    end else if (grant_rin) begin
      ev_channel_reg <= rin_ev_channel;
      ev_stream_reg  <= `SLEC_STREAM_RIN;
      ev_code_reg    <= rin_ev_code;
    end else if (grant_sin) begin
      ev_channel_reg <= sin_ev_channel;
      ev_stream_reg  <= `SLEC_STREAM_SIN;
      ev_code_reg    <= sin_ev_code;
    end
  end

  assign ev_valid   = ev_valid_reg;
  assign ev_channel = ev_channel_reg;
  assign ev_stream  = ev_stream_reg;
  assign ev_code    = ev_code_reg;

endmodule
