// =============================================================================
// slec_sched_pass.v
// Channel table and its streaming passes
// =============================================================================

`include "slec_defs.vh"

module slec_sched_pass #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter NUM_GROUPS   = 8,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS),
    parameter GROUP_W      = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1,
    parameter VAL_W        = (CH_W + 1 > 10) ? CH_W + 1 : 10,
    parameter LEVEL_W      = 4
) (
    input wire clk,
    input wire rst_n,

    input wire            init_valid,
    input wire [CH_W-1:0] init_index,

    input wire                   apply_valid,
    input wire [       CH_W-1:0] apply_channel,
    // verilator lint_off UNUSEDSIGNAL
    // Only the fields that decide a request are kept.
    input wire [`SLEC_CFG_W-1:0] apply_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input wire                   apply_new_call,
    input wire                   apply_tail_change,

    input  wire                       cls_open,
    input  wire                       cls_valid,
    output wire                       cls_ready,
    input  wire [           CH_W-1:0] cls_channel,
    input  wire [`SLEC_CLS_SRC_W-1:0] cls_source,
    input  wire                       cls_urgent,
    input  wire                       cls_active,
    output wire                       pipe_busy,

    input  wire            pass_start,
    input  wire [     2:0] pass_kind,
    input  wire            pass_quantum,
    input  wire [CH_W-1:0] pointer,
    input  wire [    15:0] frame_now,
    output wire            pass_done,

    input wire [        NUM_GROUPS-1:0] reserved_valid,
    input wire [NUM_GROUPS*LEVEL_W-1:0] reserved_level,
    input wire [  NUM_GROUPS*VAL_W-1:0] reserved_count,
    input wire [NUM_GROUPS*LEVEL_W-1:0] general_level,
    input wire [  NUM_GROUPS*VAL_W-1:0] general_count,
    input wire                          cut_valid,
    input wire [           LEVEL_W-1:0] cut_level,
    input wire [             VAL_W-1:0] cut_count,

    input wire copy_full,
    input wire stat_full,

    input  wire [  SL_W:0] free_count,
    input  wire            free_head_valid,
    input  wire [SL_W-1:0] free_head_slot,
    output wire            free_pop,
    output wire            free_push_valid,
    output wire [SL_W-1:0] free_push_slot,

    output wire               hist_clear,
    output wire               candidate_valid,
    output wire [GROUP_W-1:0] candidate_group,
    output wire [LEVEL_W-1:0] candidate_level,
    output wire               req_valid,
    output wire [GROUP_W-1:0] req_group,
    output wire               hold_valid,
    output wire [GROUP_W-1:0] hold_group,

    output wire            table_wr_valid,
    output wire [SL_W-1:0] table_wr_slot,
    output wire            table_wr_occupied,
    output wire [CH_W-1:0] table_wr_channel,
    output wire            reset_set_valid,
    output wire [SL_W-1:0] reset_set_slot,
    output wire            bgv_clr_valid,
    output wire [SL_W-1:0] bgv_clr_slot,
    output wire            parkv_clr_valid,
    output wire [CH_W-1:0] parkv_clr_channel,

    output wire            grant_valid,
    output wire [CH_W-1:0] grant_channel,
    output wire [SL_W-1:0] grant_slot,
    output wire            release_valid,
    output wire [CH_W-1:0] release_channel,
    output wire [SL_W-1:0] release_slot,

    output wire                    copy_push_valid,
    output wire [`SLEC_COPY_W-1:0] copy_push_kind,
    output wire [        CH_W-1:0] copy_push_channel,
    output wire [        SL_W-1:0] copy_push_slot,
    output wire [`SLEC_TAIL_W-1:0] copy_push_tail,

    output wire            stat_push_valid,
    output wire [CH_W-1:0] stat_push_channel,
    output wire            stat_push_time_valid,
    output wire [    15:0] stat_push_time,
    output wire            stat_push_state_valid,
    output wire [    15:0] stat_push_state,

    output wire            cut_last_valid,
    output wire [CH_W-1:0] cut_last_channel
);

  // ---------------------------------------------------------------------------
  // Pass kinds and operations
  // ---------------------------------------------------------------------------
  localparam [2:0] PASS_HIST = 3'd0;
  localparam [2:0] PASS_RELEASE = 3'd1;
  localparam [2:0] PASS_GRANT_Q = 3'd2;
  localparam [2:0] PASS_SCAN = 3'd3;
  localparam [2:0] PASS_GRANT_F = 3'd4;

  localparam [1:0] OP_PASS = 2'd0;
  localparam [1:0] OP_APPLY = 2'd1;
  localparam [1:0] OP_CLASS = 2'd2;

  // ---------------------------------------------------------------------------
  // Entry fields
  // ---------------------------------------------------------------------------
  localparam FIELD_ENABLE = 0;
  localparam FIELD_BYPASS = 1;
  localparam FIELD_INHIBIT = 2;
  localparam FIELD_GROUP = 3;
  localparam FIELD_TAIL = 6;
  localparam FIELD_STICKY = 11;
  localparam FIELD_ERLE = 12;
  localparam FIELD_TONE_OFF = 13;
  localparam FIELD_ACT_CUR = 14;
  localparam FIELD_ACT_PREV = 15;
  localparam FIELD_HOLD = 16;
  localparam FIELD_HELD_FULL = 17;
  localparam FIELD_WIN = 18;
  localparam FIELD_AGE = 19;
  localparam FIELD_GRANT_GROUP = 21;
  localparam FIELD_REP_CLASS = 24;
  localparam FIELD_STAMP = 26;
  localparam FIELD_SLOT = 42;
  localparam FIELD_PATH_RESET = FIELD_SLOT + SL_W;
  localparam ENTRY_W = FIELD_PATH_RESET + 1;
  localparam BANK_DEPTH = NUM_CHANNELS / 2;
  localparam BANK_W = CH_W - 1;

  localparam PAYLOAD_W = 13;
  localparam [CH_W-1:0] LAST_INDEX = NUM_CHANNELS[CH_W-1:0] - 1'b1;
  localparam [LEVEL_W-1:0] LEVEL_URGENT_HOLD = 4'd4;
  localparam [LEVEL_W-1:0] LEVEL_TRACK_HOLD = 4'd9;
  localparam [LEVEL_W-1:0] LEVEL_URGENT_NEW = 4'd3;
  localparam [LEVEL_W-1:0] LEVEL_TRACK_NEW = 4'd8;

  integer g;

  // ---------------------------------------------------------------------------
  // Pass control
  // ---------------------------------------------------------------------------
  reg pass_active_reg;
  reg pass_busy_reg;
  reg [2:0] kind_reg;
  reg quantum_reg;
  reg [CH_W-1:0] index_reg;

  wire grant_kind = (kind_reg == PASS_GRANT_Q) || (kind_reg == PASS_GRANT_F);
  wire free_wait = grant_kind && (free_count != {(SL_W + 1) {1'b0}}) && !free_head_valid;
  wire stall = pass_busy_reg && (copy_full || stat_full || free_wait);
  wire advance = !stall;

  // ---------------------------------------------------------------------------
  // Stage 0: operation select
  // ---------------------------------------------------------------------------
  reg s1_valid_reg;
  reg [1:0] s1_op_reg;
  reg [CH_W-1:0] s1_channel_reg;
  reg s1_last_reg;
  reg [PAYLOAD_W-1:0] s1_payload_reg;
  reg s2_valid_reg;
  reg [1:0] s2_op_reg;
  reg [CH_W-1:0] s2_channel_reg;
  reg s2_last_reg;
  reg [PAYLOAD_W-1:0] s2_payload_reg;
  reg s3_valid_reg;
  reg [1:0] s3_op_reg;
  reg [CH_W-1:0] s3_channel_reg;
  reg s3_last_reg;
  reg [PAYLOAD_W-1:0] s3_payload_reg;

  // A class update waits for an empty pipeline, so it never meets the
  // write-back of an apply beat or reads an entry that is still in flight.
  assign pipe_busy = s1_valid_reg || s2_valid_reg || s3_valid_reg;
  assign cls_ready = cls_open && !pipe_busy;

  wire                 cls_take = cls_valid && cls_ready && !apply_valid;
  wire                 pass_issue = pass_active_reg && advance;
  wire                 s0_valid = apply_valid || cls_take || pass_issue;

  reg  [          1:0] s0_op;
  reg  [     CH_W-1:0] s0_channel;
  reg  [PAYLOAD_W-1:0] s0_payload;

  always @(*) begin
    if (apply_valid) begin
      s0_op = OP_APPLY;
      s0_channel = apply_channel;
      s0_payload = {
        apply_tail_change,
        apply_new_call,
        apply_cfg[`SLEC_CFG_TAIL_MSB:`SLEC_CFG_TAIL_LSB],
        apply_cfg[`SLEC_CFG_GROUP_MSB:`SLEC_CFG_GROUP_LSB],
        apply_cfg[`SLEC_CFG_INHIBIT],
        apply_cfg[`SLEC_CFG_BYPASS],
        apply_cfg[`SLEC_CFG_ENABLE]
      };
    end else if (cls_take) begin
      s0_op = OP_CLASS;
      s0_channel = cls_channel;
      s0_payload = {{(PAYLOAD_W - 4) {1'b0}}, cls_active, cls_urgent, cls_source};
    end else begin
      s0_op = OP_PASS;
      s0_channel = pointer + index_reg;
      s0_payload = {PAYLOAD_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_active_reg <= 1'b0;
      pass_busy_reg   <= 1'b0;
      kind_reg        <= PASS_HIST;
      quantum_reg     <= 1'b0;
      index_reg       <= {CH_W{1'b0}};
    end else begin
      if (pass_start) begin
        pass_active_reg <= 1'b1;
        pass_busy_reg   <= 1'b1;
        kind_reg        <= pass_kind;
        quantum_reg     <= pass_quantum;
        index_reg       <= {CH_W{1'b0}};
      end else begin
        if (pass_issue) begin
          index_reg <= index_reg + 1'b1;
          if (index_reg == LAST_INDEX) begin
            pass_active_reg <= 1'b0;
          end
        end
        if (pass_done) begin
          pass_busy_reg <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  wire [ENTRY_W-1:0] bank_rdata[0:1];
  reg [ENTRY_W-1:0] s2_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
    end else if (advance) begin
      s1_valid_reg <= s0_valid;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      s1_op_reg      <= s0_op;
      s1_channel_reg <= s0_channel;
      s1_last_reg    <= pass_issue && (index_reg == LAST_INDEX);
      s1_payload_reg <= s0_payload;
      s2_op_reg      <= s1_op_reg;
      s2_channel_reg <= s1_channel_reg;
      s2_last_reg    <= s1_last_reg;
      s2_payload_reg <= s1_payload_reg;
      s2_entry_reg   <= bank_rdata[s1_channel_reg[0]];
      s3_op_reg      <= s2_op_reg;
      s3_channel_reg <= s2_channel_reg;
      s3_last_reg    <= s2_last_reg;
      s3_payload_reg <= s2_payload_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: class and rank
  // ---------------------------------------------------------------------------
  wire s2_entry_hold = s2_entry_reg[FIELD_HOLD];
  wire s2_entry_full = s2_entry_hold && s2_entry_reg[FIELD_HELD_FULL];
  wire [1:0] s2_entry_age = s2_entry_reg[FIELD_AGE+:2];
  wire [GROUP_W-1:0] s2_entry_group = s2_entry_reg[FIELD_GROUP+:GROUP_W];
  wire quantum_pass = (kind_reg == PASS_HIST) || (kind_reg == PASS_RELEASE);

  wire s2_entry_active = s2_entry_reg[FIELD_ACT_CUR] || (s2_entry_reg[FIELD_ACT_PREV] && !quantum_pass);
  wire s2_entry_sticky = s2_entry_reg[FIELD_STICKY] && !(quantum_pass && s2_entry_full);
  wire s2_entry_request = s2_entry_reg[FIELD_ENABLE] && !s2_entry_reg[FIELD_BYPASS] &&
      !s2_entry_reg[FIELD_INHIBIT] && !s2_entry_reg[FIELD_TONE_OFF] && s2_entry_active;
  wire s2_entry_urgent = s2_entry_sticky || s2_entry_reg[FIELD_ERLE];

  reg [`SLEC_CLASS_W-1:0] s2_entry_class;
  reg [LEVEL_W-1:0] s2_entry_level;

  always @(*) begin
    if (!s2_entry_request) begin
      s2_entry_class = `SLEC_CLASS_IDLE;
    end else if (s2_entry_urgent) begin
      s2_entry_class = `SLEC_CLASS_URGENT;
    end else begin
      s2_entry_class = `SLEC_CLASS_TRACKING;
    end
    // A slot granted in mid-quantum ranks as waiting, so that its holder can
    // win the whole quantum that its transfer needs.
    if (s2_entry_urgent) begin
      s2_entry_level = s2_entry_full ? LEVEL_URGENT_HOLD : LEVEL_URGENT_NEW - {2'b00, s2_entry_age};
    end else begin
      s2_entry_level = s2_entry_full ? LEVEL_TRACK_HOLD : LEVEL_TRACK_NEW - {2'b00, s2_entry_age};
    end
  end

  wire                     e2_candidate = s2_entry_request && (quantum_pass || !s2_entry_hold);
  wire [      LEVEL_W-1:0] e2_res_level = reserved_level[s2_entry_group*LEVEL_W+:LEVEL_W];
  wire [      LEVEL_W-1:0] e2_gen_level = general_level[s2_entry_group*LEVEL_W+:LEVEL_W];

  reg                      s3_request_reg;
  reg                      s3_sticky_reg;
  reg                      s3_candidate_reg;
  reg  [`SLEC_CLASS_W-1:0] s3_class_reg;
  reg  [      LEVEL_W-1:0] s3_level_reg;
  reg                      s3_res_valid_reg;
  reg                      s3_res_below_reg;
  reg                      s3_res_at_reg;
  reg                      s3_gen_below_reg;
  reg                      s3_gen_at_reg;
  reg                      s3_cut_at_reg;
  reg  [      ENTRY_W-1:0] s3_entry_reg;

  always @(posedge clk) begin
    if (advance) begin
      s3_entry_reg     <= s2_entry_reg;
      s3_request_reg   <= s2_entry_request;
      s3_sticky_reg    <= s2_entry_sticky;
      s3_candidate_reg <= e2_candidate;
      s3_class_reg     <= s2_entry_class;
      s3_level_reg     <= s2_entry_level;
      s3_res_valid_reg <= reserved_valid[s2_entry_group];
      s3_res_below_reg <= s2_entry_level < e2_res_level;
      s3_res_at_reg    <= s2_entry_level == e2_res_level;
      s3_gen_below_reg <= s2_entry_level < e2_gen_level;
      s3_gen_at_reg    <= s2_entry_level == e2_gen_level;
      s3_cut_at_reg    <= cut_valid && (s2_entry_level == cut_level);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: selection counters
  // ---------------------------------------------------------------------------
  reg [VAL_W-1:0] res_left_reg[0:NUM_GROUPS-1];
  reg [VAL_W-1:0] gen_left_reg[0:NUM_GROUPS-1];
  reg [VAL_W-1:0] cut_left_reg;
  reg cut_seen_reg;
  reg [CH_W-1:0] cut_channel_reg;

  wire [GROUP_W-1:0] e3_group = s3_entry_reg[FIELD_GROUP+:GROUP_W];
  wire res_open = res_left_reg[e3_group] != {VAL_W{1'b0}};
  wire gen_open = gen_left_reg[e3_group] != {VAL_W{1'b0}};
  wire cut_open = cut_left_reg != {VAL_W{1'b0}};

  wire pick_reserved = s3_candidate_reg && s3_res_valid_reg &&
      (s3_res_below_reg || (s3_res_at_reg && res_open));
  wire pick_general = s3_candidate_reg && !pick_reserved &&
      (s3_gen_below_reg || (s3_gen_at_reg && gen_open && (!s3_cut_at_reg || cut_open)));
  wire pick = pick_reserved || pick_general;

  wire s3_pass = s3_valid_reg && (s3_op_reg == OP_PASS);
  wire select_pass = (kind_reg == PASS_RELEASE) || (kind_reg == PASS_GRANT_F);
  wire count_step = s3_pass && select_pass && advance;

  always @(posedge clk) begin
    if (!rst_n) begin
      cut_seen_reg <= 1'b0;
    end else if (pass_start) begin
      cut_seen_reg <= 1'b0;
    end else if (count_step && pick_general && s3_cut_at_reg) begin
      cut_seen_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pass_start) begin
      for (g = 0; g < NUM_GROUPS; g = g + 1) begin
        res_left_reg[g] <= reserved_count[g*VAL_W+:VAL_W];
        gen_left_reg[g] <= general_count[g*VAL_W+:VAL_W];
      end
      cut_left_reg <= cut_count;
    end else if (count_step) begin
      if (s3_candidate_reg && s3_res_valid_reg && s3_res_at_reg && res_open) begin
        res_left_reg[e3_group] <= res_left_reg[e3_group] - 1'b1;
      end
      if (pick_general && s3_gen_at_reg) begin
        gen_left_reg[e3_group] <= gen_left_reg[e3_group] - 1'b1;
      end
      if (pick_general && s3_cut_at_reg) begin
        cut_left_reg    <= cut_left_reg - 1'b1;
        cut_channel_reg <= s3_channel_reg;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: entry update and events
  // ---------------------------------------------------------------------------
  wire                       e3_hold = s3_entry_reg[FIELD_HOLD];
  wire                       e3_full = e3_hold && s3_entry_reg[FIELD_HELD_FULL];
  wire [           SL_W-1:0] e3_slot = s3_entry_reg[FIELD_SLOT+:SL_W];
  wire [               15:0] e3_stamp = s3_entry_reg[FIELD_STAMP+:16];
  wire [                1:0] e3_age = s3_entry_reg[FIELD_AGE+:2];
  wire [   `SLEC_TAIL_W-1:0] e3_tail = s3_entry_reg[FIELD_TAIL+:`SLEC_TAIL_W];
  wire [                1:0] e3_rep_class = s3_entry_reg[FIELD_REP_CLASS+:2];
  wire [                1:0] age_up = (e3_age == 2'd3) ? 2'd3 : e3_age + 1'b1;
  wire                       free_ok = free_count != {(SL_W + 1) {1'b0}};
  wire                       p_enable = s3_payload_reg[0];
  wire                       p_bypass = s3_payload_reg[1];
  wire                       p_inhibit = s3_payload_reg[2];
  wire [                2:0] p_group = s3_payload_reg[5:3];
  wire [   `SLEC_TAIL_W-1:0] p_tail = s3_payload_reg[10:6];
  wire                       p_new_call = s3_payload_reg[11];
  wire                       p_tail_change = s3_payload_reg[12];
  wire [`SLEC_CLS_SRC_W-1:0] c_source = s3_payload_reg[1:0];
  wire                       c_urgent = s3_payload_reg[2];
  wire                       c_active = s3_payload_reg[3];

  reg  [        ENTRY_W-1:0] new_entry;
  reg                        do_write;
  reg                        do_release;
  reg                        do_grant;
  reg                        do_model_reset;
  reg                        do_park_clear;
  reg                        send_time;
  reg                        send_state;
  reg                        count_cand;
  reg                        count_req;
  reg                        count_hold;

  always @(*) begin
    new_entry      = s3_entry_reg;
    do_write       = 1'b0;
    do_release     = 1'b0;
    do_grant       = 1'b0;
    do_model_reset = 1'b0;
    do_park_clear  = 1'b0;
    send_time      = 1'b0;
    send_state     = 1'b0;
    count_cand     = 1'b0;
    count_req      = 1'b0;
    count_hold     = 1'b0;

    case (s3_op_reg)
      // Apply broadcast
      OP_APPLY: begin
        do_write                            = 1'b1;
        new_entry[FIELD_ENABLE]             = p_enable;
        new_entry[FIELD_BYPASS]             = p_bypass;
        new_entry[FIELD_INHIBIT]            = p_inhibit;
        new_entry[FIELD_GROUP+:3]           = p_group;
        new_entry[FIELD_TAIL+:`SLEC_TAIL_W] = p_tail;
        if (p_new_call) begin
          new_entry[FIELD_STICKY]    = 1'b1;
          new_entry[FIELD_ACT_CUR]   = 1'b1;
          new_entry[FIELD_ERLE]      = 1'b0;
          new_entry[FIELD_TONE_OFF]  = 1'b0;
          new_entry[FIELD_HELD_FULL] = 1'b0;
        end
        new_entry[FIELD_PATH_RESET] = 1'b0;
        do_model_reset = (p_new_call || p_tail_change || s3_entry_reg[FIELD_PATH_RESET]) && e3_hold;

        // The park region still holds the old path, so it is dropped even
        // when the slot is gone and a later grant would warm-load it.
        do_park_clear = s3_entry_reg[FIELD_PATH_RESET];
      end

      // Class update
      OP_CLASS: begin
        do_write = 1'b1;
        case (c_source)
          `SLEC_CLS_XFER: begin
            new_entry[FIELD_ERLE] = c_urgent;
            if (c_active) begin
              new_entry[FIELD_ACT_CUR] = 1'b1;
            end
          end
          `SLEC_CLS_DTD: begin
            if (c_urgent) begin
              new_entry[FIELD_STICKY]     = 1'b1;
              new_entry[FIELD_HELD_FULL]  = 1'b0;
              new_entry[FIELD_PATH_RESET] = 1'b1;
            end
          end
          `SLEC_CLS_TONE: begin
            new_entry[FIELD_TONE_OFF] = !c_active;
          end
          default: begin
            do_write = 1'b0;
          end
        endcase
      end

      // Passes
      default: begin
        case (kind_reg)
          PASS_HIST: begin
            count_cand = s3_candidate_reg;
            count_req  = s3_request_reg;
          end

          PASS_RELEASE: begin
            do_write                   = 1'b1;
            new_entry[FIELD_STICKY]    = s3_sticky_reg;
            new_entry[FIELD_AGE+:2]    = (s3_request_reg && !pick && !e3_full) ? age_up : 2'd0;
            new_entry[FIELD_HELD_FULL] = pick;
            new_entry[FIELD_ACT_PREV]  = s3_entry_reg[FIELD_ACT_CUR];
            new_entry[FIELD_ACT_CUR]   = 1'b0;
            if (e3_hold && !pick) begin
              do_release = 1'b1;
            end else if (e3_hold) begin
              new_entry[FIELD_GRANT_GROUP+:3] = s3_entry_reg[FIELD_GROUP+:3];
              new_entry[FIELD_STAMP+:16]      = frame_now;
              send_time                       = 1'b1;
            end else if (pick) begin
              new_entry[FIELD_WIN] = 1'b1;
            end
          end

          PASS_GRANT_Q: begin
            if (s3_entry_reg[FIELD_WIN]) begin
              do_write             = 1'b1;
              new_entry[FIELD_WIN] = 1'b0;
              do_grant             = free_ok;
            end
          end

          PASS_SCAN: begin
            do_write   = 1'b1;
            do_release = e3_hold && !s3_request_reg;
            if (do_release) begin
              new_entry[FIELD_HELD_FULL] = 1'b0;
            end
            send_state = s3_class_reg != e3_rep_class;
            count_cand = s3_candidate_reg;
            count_req  = s3_request_reg;
            count_hold = e3_hold && s3_request_reg;
          end

          PASS_GRANT_F: begin
            if (pick) begin
              do_write = 1'b1;
              do_grant = free_ok;
            end
          end

          default: begin
            do_write = 1'b0;
          end
        endcase

        if (do_release) begin
          new_entry[FIELD_HOLD] = 1'b0;
          new_entry[FIELD_SLOT+:SL_W] = {SL_W{1'b0}};
          send_time = 1'b1;
          send_state = 1'b1;
        end
        if (do_grant) begin
          new_entry[FIELD_HOLD]           = 1'b1;
          new_entry[FIELD_SLOT+:SL_W]     = free_head_slot;
          new_entry[FIELD_GRANT_GROUP+:3] = s3_entry_reg[FIELD_GROUP+:3];
          new_entry[FIELD_STAMP+:16]      = frame_now;
          new_entry[FIELD_HELD_FULL]      = quantum_reg;
          if (quantum_reg) begin
            new_entry[FIELD_AGE+:2] = 2'd0;
          end
          send_state = 1'b1;
        end
        if (send_state) begin
          new_entry[FIELD_REP_CLASS+:2] = s3_class_reg;
        end
      end
    endcase
  end

  wire s3_fire = s3_valid_reg && advance;
  wire s3_write = s3_fire && do_write;
  wire s3_pass_fire = s3_fire && (s3_op_reg == OP_PASS);

  assign pass_done = s3_pass_fire && s3_last_reg;

  // ---------------------------------------------------------------------------
  // Channel table banks
  // ---------------------------------------------------------------------------
  // Stage 3 writes back three entries behind stage 0, so the write and the
  // read of one cycle always fall in opposite banks.
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire init_hit = init_valid && (init_index[0] == bank);
      wire read_hit = s0_valid && advance && (s0_channel[0] == bank);
      wire write_hit = s3_write && (s3_channel_reg[0] == bank);
      reg [BANK_W-1:0] addr;

      always @(*) begin
        if (init_hit) begin
          addr = init_index[CH_W-1:1];
        end else if (write_hit) begin
          addr = s3_channel_reg[CH_W-1:1];
        end else begin
          addr = s0_channel[CH_W-1:1];
        end
      end

      slec_ram_sp #(
          .WIDTH(ENTRY_W),
          .DEPTH(BANK_DEPTH)
      ) u_ram (
          .clk  (clk),
          .ce   (init_hit || read_hit || write_hit),
          .we   (init_hit || write_hit),
          .addr (addr),
          .wdata(init_hit ? {ENTRY_W{1'b0}} : new_entry),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Registered events
  // ---------------------------------------------------------------------------
  reg            grant_valid_reg;
  reg            release_valid_reg;
  reg            bgv_clr_valid_reg;
  reg            parkv_clr_valid_reg;
  reg            table_wr_valid_reg;
  reg            table_wr_occupied_reg;
  reg            free_push_valid_reg;
  reg [CH_W-1:0] event_channel_reg;
  reg [SL_W-1:0] grant_slot_reg;
  reg [SL_W-1:0] release_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_valid_reg     <= 1'b0;
      release_valid_reg   <= 1'b0;
      bgv_clr_valid_reg   <= 1'b0;
      parkv_clr_valid_reg <= 1'b0;
      table_wr_valid_reg  <= 1'b0;
      free_push_valid_reg <= 1'b0;
    end else begin
      grant_valid_reg     <= s3_pass_fire && do_grant;
      release_valid_reg   <= s3_pass_fire && do_release;
      bgv_clr_valid_reg   <= s3_fire && do_model_reset;
      parkv_clr_valid_reg <= s3_fire && do_park_clear;
      table_wr_valid_reg  <= s3_pass_fire && (do_grant || do_release);
      free_push_valid_reg <= s3_pass_fire && do_release;
    end
  end

  always @(posedge clk) begin
    event_channel_reg     <= s3_channel_reg;
    grant_slot_reg        <= free_head_slot;
    release_slot_reg      <= e3_slot;
    table_wr_occupied_reg <= do_grant;
  end

  assign grant_valid = grant_valid_reg;
  assign grant_channel = event_channel_reg;
  assign grant_slot = grant_slot_reg;
  assign release_valid = release_valid_reg;
  assign release_channel = event_channel_reg;
  assign release_slot = release_slot_reg;
  assign bgv_clr_valid = bgv_clr_valid_reg;
  assign bgv_clr_slot = release_slot_reg;
  assign parkv_clr_valid = parkv_clr_valid_reg;
  assign parkv_clr_channel = event_channel_reg;
  assign table_wr_valid = table_wr_valid_reg;
  assign table_wr_slot = table_wr_occupied_reg ? grant_slot_reg : release_slot_reg;
  assign table_wr_occupied = table_wr_occupied_reg;
  assign table_wr_channel = table_wr_occupied_reg ? event_channel_reg : {CH_W{1'b0}};
  assign reset_set_valid = grant_valid_reg || bgv_clr_valid_reg;
  assign reset_set_slot = grant_valid_reg ? grant_slot_reg : release_slot_reg;
  assign free_push_valid = free_push_valid_reg;
  assign free_push_slot = release_slot_reg;
  assign free_pop = s3_pass_fire && do_grant;

  wire [7:0] state_slot;

  generate
    if (SL_W < 8) begin : g_slot_pad
      assign state_slot = {{(8 - SL_W) {1'b0}}, new_entry[FIELD_SLOT+:SL_W]};
    end else begin : g_slot_full
      assign state_slot = new_entry[FIELD_SLOT+:8];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Queue pushes and histogram strobes
  // ---------------------------------------------------------------------------
  // A release needs no command, because slec_bg wrote the park region in
  // the last sweep of the PROCESS that just ended.
  assign copy_push_valid = s3_pass_fire && do_grant;
  assign copy_push_kind = `SLEC_COPY_CLEAR;
  assign copy_push_channel = s3_channel_reg;
  assign copy_push_slot = free_head_slot;
  assign copy_push_tail = e3_tail;

  assign stat_push_valid = s3_pass_fire && (send_time || send_state);
  assign stat_push_channel = s3_channel_reg;
  assign stat_push_time_valid = send_time;
  assign stat_push_time = frame_now - e3_stamp;
  assign stat_push_state_valid = send_state;
  assign stat_push_state = {state_slot, 5'd0, new_entry[FIELD_HOLD], s3_class_reg};

  assign hist_clear = pass_start && ((pass_kind == PASS_HIST) || (pass_kind == PASS_SCAN));
  assign candidate_valid = s3_pass_fire && count_cand;
  assign candidate_group = e3_group;
  assign candidate_level = s3_level_reg;
  assign req_valid = s3_pass_fire && count_req;
  assign req_group = e3_group;
  assign hold_valid = s3_pass_fire && count_hold;
  assign hold_group = s3_entry_reg[FIELD_GRANT_GROUP+:GROUP_W];

  assign cut_last_valid = cut_seen_reg;
  assign cut_last_channel = cut_channel_reg;

endmodule
