// =============================================================================
// slec_sched_alloc_checker.sv
// Slot allocation handshake, ownership and sharing assertions
// =============================================================================

`include "slec_defs.vh"

module slec_sched_alloc_checker #(
    parameter NUM_CHANNELS = 512,
    parameter NUM_SLOTS    = NUM_CHANNELS / 2,
    parameter NUM_GROUPS   = 8,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS),
    parameter VAL_W        = (CH_W + 1 > 10) ? CH_W + 1 : 10
) (
    input wire clk,
    input wire rst_n,

    input wire            apply_valid,
    input wire [CH_W-1:0] apply_channel,
    input wire            apply_enable,
    input wire [     2:0] apply_group,
    input wire            cls_valid,
    input wire            cls_ready,
    input wire            xfer_cls_valid,
    input wire            xfer_cls_ready,
    input wire [CH_W+1:0] xfer_cls_bits,
    input wire            dtd_cls_valid,
    input wire            dtd_cls_ready,
    input wire [CH_W+1:0] dtd_cls_bits,
    input wire            tone_cls_valid,
    input wire            tone_cls_ready,
    input wire [CH_W+1:0] tone_cls_bits,
    input wire            alloc_done,

    input wire            slot_valid,
    input wire            slot_ready,
    input wire [SL_W-1:0] slot_index,
    input wire [CH_W-1:0] slot_channel,
    input wire            slot_occupied,
    input wire            slot_reset,
    input wire            slot_last,

    input wire            grant_valid,
    input wire [CH_W-1:0] grant_channel,
    input wire [SL_W-1:0] grant_slot,
    input wire            release_valid,
    input wire [CH_W-1:0] release_channel,
    input wire [SL_W-1:0] release_slot,

    input wire            xfer_req_valid,
    input wire            xfer_req_ready,
    input wire            copy_cmd_valid,
    input wire            copy_cmd_ready,
    input wire [    31:0] copy_cmd_bits,
    input wire            copy_done,
    input wire [CH_W+1:0] copy_outstanding,
    input wire            stat_valid,
    input wire            stat_ready,
    input wire [    47:0] stat_bits,

    input wire [     3:0] ctrl_state,
    input wire            ctrl_quantum,
    input wire            pass_busy,
    input wire            pass_advance,
    input wire            bank0_read,
    input wire            bank0_write,
    input wire            bank1_read,
    input wire            bank1_write,
    input wire            release_step,
    input wire [     1:0] release_class,
    input wire            release_full,
    input wire            release_pick,
    input wire [CH_W-1:0] release_channel_step,
    input wire            entry_step,
    input wire            entry_full,
    input wire [     1:0] entry_age,
    input wire [  SL_W:0] free_count,
    input wire            free_push,
    input wire            free_pop,

    input wire [NUM_GROUPS*9-1:0] reserve,
    input wire                    hist_clear,
    input wire                    hist_quantum,
    input wire                    req_strobe,
    input wire [             2:0] req_group
);

  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_THRESH_Q = 4'd3;
  localparam [3:0] STATE_RELEASE = 4'd4;
  localparam PASS_LIMIT = NUM_CHANNELS + 4;

  // -------------------------------------------------------------------------
  // Armed after the first reset
  // -------------------------------------------------------------------------
  reg   armed_reg;
  wire  off = !rst_n || !armed_reg;

  // Reset copies start from random values, so arming waits for the reset to
  // be low at two edges in a row. Every copy shares the second sample.
  logic reset_was_low_reg = 1'b0;

  always @(posedge clk) begin
    reset_was_low_reg <= !rst_n;
  end

  initial armed_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && reset_was_low_reg) begin
      armed_reg <= 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Handshakes hold until taken
  // -------------------------------------------------------------------------
  a_slot_hold :
  assert property (@(posedge clk) disable iff (off)
    slot_valid && !slot_ready |=> slot_valid && $stable(
      {slot_index, slot_channel, slot_occupied, slot_reset, slot_last}
  ));

  a_copy_hold :
  assert property (@(posedge clk) disable iff (off)
    copy_cmd_valid && !copy_cmd_ready |=> copy_cmd_valid && $stable(
      copy_cmd_bits
  ));

  a_stat_hold :
  assert property (@(posedge clk) disable iff (off)
    stat_valid && !stat_ready |=> stat_valid && $stable(
      stat_bits
  ));

  // -------------------------------------------------------------------------
  // Input protocol
  // -------------------------------------------------------------------------
  a_apply_in_order :
  assert property (@(posedge clk) disable iff (off)
    apply_valid && (apply_channel != CH_W'(NUM_CHANNELS - 1)) |=>
      apply_valid && (apply_channel == $past(
      apply_channel
  ) + 1'b1));

  a_apply_quiet :
  assert property (@(posedge clk) disable iff (off)
    apply_valid |-> !pass_busy && (ctrl_state == STATE_IDLE));

  a_cls_window :
  assert property (@(posedge clk) disable iff (off) cls_valid && cls_ready |-> !pass_busy);

  a_cls_before_passes :
  assert property (@(posedge clk) disable iff (off)
    xfer_cls_valid || dtd_cls_valid || tone_cls_valid |-> !pass_busy);

  a_cls_one_taken :
  assert property (@(posedge clk) disable iff (off) $onehot0(
      {
        xfer_cls_valid && xfer_cls_ready,
        dtd_cls_valid && dtd_cls_ready,
        tone_cls_valid && tone_cls_ready
      }
  ));

  a_xfer_cls_hold :
  assert property (@(posedge clk) disable iff (off)
    xfer_cls_valid && !xfer_cls_ready |=> xfer_cls_valid && $stable(
      xfer_cls_bits
  ));

  a_dtd_cls_hold :
  assert property (@(posedge clk) disable iff (off)
    dtd_cls_valid && !dtd_cls_ready |=> dtd_cls_valid && $stable(
      dtd_cls_bits
  ));

  a_tone_cls_hold :
  assert property (@(posedge clk) disable iff (off)
    tone_cls_valid && !tone_cls_ready |=> tone_cls_valid && $stable(
      tone_cls_bits
  ));

  a_copy_done_expected :
  assert property (@(posedge clk) disable iff (off) copy_done |-> copy_outstanding != 0);

  a_xfer_window :
  assert property (@(posedge clk) disable iff (off)
    xfer_req_valid && xfer_req_ready |-> !pass_busy);

  // -------------------------------------------------------------------------
  // Channel table banks and free slots
  // -------------------------------------------------------------------------
  a_bank0 :
  assert property (@(posedge clk) disable iff (off) !(bank0_read && bank0_write));
  a_bank1 :
  assert property (@(posedge clk) disable iff (off) !(bank1_read && bank1_write));

  a_free_push :
  assert property (@(posedge clk) disable iff (off)
    free_push |-> free_count < (SL_W + 1)'(NUM_SLOTS));

  a_free_pop :
  assert property (@(posedge clk) disable iff (off) free_pop |-> free_count != 0);

  // -------------------------------------------------------------------------
  // Exclusive ownership
  // -------------------------------------------------------------------------
  reg                slot_used_reg [   0:NUM_SLOTS-1];
  reg     [CH_W-1:0] slot_owner_reg[   0:NUM_SLOTS-1];
  reg                chan_holds_reg[0:NUM_CHANNELS-1];
  reg     [SL_W-1:0] chan_slot_reg [0:NUM_CHANNELS-1];
  reg     [     2:0] chan_group_reg[0:NUM_CHANNELS-1];
  integer            i;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        slot_used_reg[i] <= 1'b0;
      end
      for (i = 0; i < NUM_CHANNELS; i = i + 1) begin
        chan_holds_reg[i] <= 1'b0;
        chan_group_reg[i] <= 3'd0;
      end
    end else begin
      if (release_valid) begin
        slot_used_reg[release_slot]     <= 1'b0;
        chan_holds_reg[release_channel] <= 1'b0;
      end
      if (grant_valid) begin
        slot_used_reg[grant_slot]     <= 1'b1;
        slot_owner_reg[grant_slot]    <= grant_channel;
        chan_holds_reg[grant_channel] <= 1'b1;
        chan_slot_reg[grant_channel]  <= grant_slot;
      end
      if (apply_valid) begin
        chan_group_reg[apply_channel] <= apply_group;
      end
    end
  end

  a_one_event :
  assert property (@(posedge clk) disable iff (off) !(grant_valid && release_valid));

  a_grant_free_slot :
  assert property (@(posedge clk) disable iff (off)
    grant_valid |-> !slot_used_reg[grant_slot] && !chan_holds_reg[grant_channel]);

  a_release_owned :
  assert property (@(posedge clk) disable iff (off)
    release_valid |-> slot_used_reg[release_slot] && chan_holds_reg[release_channel] &&
      (slot_owner_reg[release_slot] == release_channel) &&
      (chan_slot_reg[release_channel] == release_slot));

  a_stream_matches :
  assert property (@(posedge clk) disable iff (off)
    slot_valid |-> (slot_occupied == slot_used_reg[slot_index]) &&
      (!slot_occupied || slot_owner_reg[slot_index] == slot_channel));

  // -------------------------------------------------------------------------
  // Passes make progress
  // -------------------------------------------------------------------------
  reg [CH_W+1:0] pass_cycles_reg;

  always @(posedge clk) begin
    if (!rst_n || !pass_busy) begin
      pass_cycles_reg <= {(CH_W + 2) {1'b0}};
    end else if (pass_advance) begin
      pass_cycles_reg <= pass_cycles_reg + 1'b1;
    end
  end

  a_pass_length :
  assert property (@(posedge clk) disable iff (off) pass_cycles_reg <= (CH_W + 2)'(PASS_LIMIT));

  // -------------------------------------------------------------------------
  // Reservations after a quantum end
  // -------------------------------------------------------------------------
  // Group arrays cover the whole 3-bit group field.
  localparam GROUP_SPAN = 8;

  reg     [VAL_W-1:0] demand_reg      [0:GROUP_SPAN-1];
  reg     [VAL_W-1:0] held_count      [0:GROUP_SPAN-1];
  reg                 reserve_ok;
  reg                 bound_ok_reg;
  reg                 bound_prev_reg;
  integer             g;
  integer             need_held;
  integer             need_bound;
  integer             total;

  // Requesters per group, counted during the quantum-end histogram pass
  reg     [      3:0] state_prev_reg;

  reg     [      3:0] state_prev2_reg;

  always @(posedge clk) begin
    state_prev_reg  <= ctrl_state;
    state_prev2_reg <= state_prev_reg;
    if (hist_clear && hist_quantum) begin
      for (g = 0; g < GROUP_SPAN; g = g + 1) begin
        demand_reg[g] <= {VAL_W{1'b0}};
      end
    end else if (req_strobe && ctrl_state == 4'd2) begin
      demand_reg[req_group] <= demand_reg[req_group] + 1'b1;
    end
  end

  wire quantum_granted = ctrl_quantum && (ctrl_state == 4'd6) && (state_prev_reg == 4'd6) &&
      (state_prev2_reg == 4'd5);

  always @(*) begin
    reserve_ok = 1'b1;
    for (g = 0; g < GROUP_SPAN; g = g + 1) begin
      held_count[g] = {VAL_W{1'b0}};
    end
    if ((alloc_done && ctrl_quantum) || quantum_granted) begin
      for (i = 0; i < NUM_CHANNELS; i = i + 1) begin
        if (chan_holds_reg[i]) begin
          held_count[chan_group_reg[i]] = held_count[chan_group_reg[i]] + 1'b1;
        end
      end
    end
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      need_held = (32'(reserve[g*9+:9]) < 32'(demand_reg[g])) ? 32'(reserve[g*9+:9]) :
          32'(demand_reg[g]);
      if (32'(held_count[g]) < need_held) begin
        reserve_ok = 1'b0;
      end
    end
  end

  // The grant events of the last pass land one cycle after its end, so the
  // count is taken when alloc_done pulses.
  a_reserve_held :
  assert property (@(posedge clk) disable iff (off) alloc_done && ctrl_quantum |-> reserve_ok);

  // The same count right after the quantum-end grant pass, before the scan
  // pass can release anything. Its grants reach the shadow two cycles after
  // the scan pass starts.
  a_reserve_granted :
  assert property (@(posedge clk) disable iff (off) quantum_granted |-> reserve_ok);

  // -------------------------------------------------------------------------
  // An urgent channel does not lose two quantum ends in a row
  // -------------------------------------------------------------------------
  // The bound is only promised while the sum of max(2 min(R, D), D) over the
  // groups stays within twice the slot count. A loss counts only when neither
  // the reservations nor any group changed and no channel was disabled since
  // the quantum end before it, and it is checked only when neither the
  // reservations nor any group changed before the next one. A holder counts
  // as waiting until its slot has been held across a quantum end, so a grant
  // in mid-quantum keeps a loss pending.
  reg                        lost_urgent_reg  [0:NUM_CHANNELS-1];
  reg                        enabled_reg      [0:NUM_CHANNELS-1];
  reg     [             2:0] seen_group_reg   [0:NUM_CHANNELS-1];
  reg     [NUM_GROUPS*9-1:0] seen_reserve_reg;
  reg                        layout_kept_reg;
  reg                        protect_reg;
  reg                        disabled_reg;
  reg                        moved;
  integer                    k;

  always @(*) begin
    moved = 1'b0;
    for (k = 0; k < NUM_CHANNELS; k = k + 1) begin
      if (seen_group_reg[k] != chan_group_reg[k]) begin
        moved = 1'b1;
      end
    end
  end

  always @(*) begin
    total = 0;
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      need_bound = (32'(reserve[g*9+:9]) < 32'(demand_reg[g])) ? 32'(reserve[g*9+:9]) :
          32'(demand_reg[g]);
      total = total + ((2 * need_bound > 32'(demand_reg[g])) ? 2 * need_bound : 32'(demand_reg[g]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_CHANNELS; i = i + 1) begin
        lost_urgent_reg[i] <= 1'b0;
        enabled_reg[i]     <= 1'b0;
        seen_group_reg[i]  <= 3'd0;
      end
      seen_reserve_reg <= {(NUM_GROUPS * 9) {1'b0}};
      layout_kept_reg  <= 1'b0;
      protect_reg      <= 1'b0;
      disabled_reg     <= 1'b0;
      bound_ok_reg     <= 1'b0;
      bound_prev_reg   <= 1'b0;
    end else begin
      if (apply_valid) begin
        enabled_reg[apply_channel] <= apply_enable;
        if (enabled_reg[apply_channel] && !apply_enable) begin
          disabled_reg <= 1'b1;
        end
      end
      if (ctrl_state == STATE_RELEASE && state_prev_reg == STATE_THRESH_Q) begin
        bound_ok_reg     <= (total <= 2 * NUM_SLOTS);
        bound_prev_reg   <= bound_ok_reg;
        layout_kept_reg  <= !moved && (reserve == seen_reserve_reg);
        protect_reg      <= !moved && (reserve == seen_reserve_reg) && !disabled_reg;
        disabled_reg     <= 1'b0;
        seen_reserve_reg <= reserve;
        for (i = 0; i < NUM_CHANNELS; i = i + 1) begin
          seen_group_reg[i] <= chan_group_reg[i];
        end
      end
      if (release_step) begin
        lost_urgent_reg[release_channel_step] <=
            (release_class == 2'd2) && !release_full && !release_pick && protect_reg;
      end
      if (grant_valid && ctrl_quantum) begin
        lost_urgent_reg[grant_channel] <= 1'b0;
      end
    end
  end

  a_urgent_two_quanta :
  assert property (@(posedge clk) disable iff (off)
    release_step && bound_ok_reg && bound_prev_reg && layout_kept_reg &&
      lost_urgent_reg[release_channel_step] &&
      (release_class == 2'd2) && !release_full |-> release_pick);

  // Waiting quantum ends are counted only outside a whole holding
  a_full_holder_age :
  assert property (@(posedge clk) disable iff (off) entry_step && entry_full |-> entry_age == 2'd0);

  // -------------------------------------------------------------------------
  // Applied layout keeps the sharing rule
  // -------------------------------------------------------------------------
  // slec_csr must hand over only layouts that its sharing check admitted. The
  // unit testbench drives free layouts and defines SLEC_SCHED_FREE_LAYOUT.
`ifndef SLEC_SCHED_FREE_LAYOUT
  reg     [VAL_W-1:0] layout_enabled [0:GROUP_SPAN-1];
  integer             layout_total;
  integer             layout_reserve;

  always @(*) begin
    for (g = 0; g < GROUP_SPAN; g = g + 1) begin
      layout_enabled[g] = {VAL_W{1'b0}};
    end
    for (k = 0; k < NUM_CHANNELS; k = k + 1) begin
      if (enabled_reg[k]) begin
        layout_enabled[chan_group_reg[k]] = layout_enabled[chan_group_reg[k]] + 1'b1;
      end
    end
    layout_total = 0;
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      layout_reserve = 2 * 32'(reserve[g*9+:9]);
      layout_total = layout_total + ((layout_reserve > 32'(layout_enabled[g])) ?
          layout_reserve : 32'(layout_enabled[g]));
    end
  end

  a_layout_shared :
  assert property (@(posedge clk) disable iff (off)
    ctrl_state == STATE_RELEASE && state_prev_reg == STATE_THRESH_Q |->
      layout_total <= 2 * NUM_SLOTS);
`endif

endmodule

bind slec_sched_alloc slec_sched_alloc_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_SLOTS   (NUM_SLOTS),
    .NUM_GROUPS  (NUM_GROUPS)
) u_slec_sched_alloc_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .apply_valid         (apply_valid),
    .apply_channel       (apply_channel),
    .apply_enable        (apply_cfg[`SLEC_CFG_ENABLE]),
    .apply_group         (apply_cfg[`SLEC_CFG_GROUP_MSB:`SLEC_CFG_GROUP_LSB]),
    .cls_valid           (cls_valid),
    .cls_ready           (cls_ready),
    .xfer_cls_valid      (xfer_cls_valid),
    .xfer_cls_ready      (xfer_cls_ready),
    .xfer_cls_bits       ({xfer_cls_channel, xfer_cls_urgent, xfer_cls_active}),
    .dtd_cls_valid       (dtd_cls_valid),
    .dtd_cls_ready       (dtd_cls_ready),
    .dtd_cls_bits        ({dtd_cls_channel, dtd_cls_urgent, dtd_cls_active}),
    .tone_cls_valid      (tone_cls_valid),
    .tone_cls_ready      (tone_cls_ready),
    .tone_cls_bits       ({tone_cls_channel, tone_cls_urgent, tone_cls_active}),
    .alloc_done          (alloc_done),
    .slot_valid          (slot_valid),
    .slot_ready          (slot_ready),
    .slot_index          (slot_index),
    .slot_channel        (slot_channel),
    .slot_occupied       (slot_occupied),
    .slot_reset          (slot_reset),
    .slot_last           (slot_last),
    .grant_valid         (grant_valid),
    .grant_channel       (grant_channel),
    .grant_slot          (grant_slot),
    .release_valid       (release_valid),
    .release_channel     (release_channel),
    .release_slot        (release_slot),
    .xfer_req_valid      (xfer_req_valid),
    .xfer_req_ready      (xfer_req_ready),
    .copy_cmd_valid      (copy_cmd_valid),
    .copy_cmd_ready      (copy_cmd_ready),
    .copy_cmd_bits       (32'({copy_cmd_kind, copy_cmd_channel, copy_cmd_slot, copy_cmd_tail})),
    .copy_done           (copy_done),
    .copy_outstanding    (u_ctrl.outstanding_reg),
    .stat_valid          (stat_valid),
    .stat_ready          (stat_ready),
    .stat_bits           (48'({stat_channel, stat_id, stat_value})),
    .ctrl_state          (u_ctrl.state_reg),
    .ctrl_quantum        (u_ctrl.quantum_reg),
    .pass_busy           (u_pass.pass_busy_reg),
    .pass_advance        (u_pass.advance),
    .bank0_read          (u_pass.g_bank[0].read_hit),
    .bank0_write         (u_pass.g_bank[0].write_hit || u_pass.g_bank[0].init_hit),
    .bank1_read          (u_pass.g_bank[1].read_hit),
    .bank1_write         (u_pass.g_bank[1].write_hit || u_pass.g_bank[1].init_hit),
    .release_step        (u_pass.count_step && u_pass.kind_reg == 3'd1),
    .release_class       (u_pass.s3_class_reg),
    .release_full        (u_pass.e3_full),
    .release_pick        (u_pass.pick),
    .release_channel_step(u_pass.s3_channel_reg),
    .entry_step          (u_pass.s3_pass_fire),
    .entry_full          (u_pass.e3_full),
    .entry_age           (u_pass.e3_age),
    .free_count          (u_free.free_count),
    .free_push           (u_free.push_valid),
    .free_pop            (u_free.queue_pop),
    .reserve             (u_ctrl.reserve_reg),
    .hist_clear          (u_pass.hist_clear),
    .hist_quantum        (u_pass.pass_kind == 3'd0),
    .req_strobe          (u_pass.req_valid),
    .req_group           (3'(u_pass.req_group))
);

// -----------------------------------------------------------------------------
// Cover points of the slot allocation
// -----------------------------------------------------------------------------
module slec_sched_alloc_cover #(
    parameter NUM_CHANNELS = 512,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = 8
) (
    input wire clk,
    input wire rst_n,

    input wire            apply_valid,
    input wire [CH_W-1:0] apply_channel,
    input wire [     2:0] apply_group,
    input wire [     1:0] apply_law,
    input wire            apply_tail_change,
    input wire            seq_boundary_start,
    input wire            xfer_req_valid,
    input wire            xfer_req_ready,
    input wire [CH_W-1:0] xfer_req_channel,
    input wire            grant_valid,
    input wire [CH_W-1:0] grant_channel,
    input wire            release_valid,
    input wire [CH_W-1:0] release_channel,
    input wire            stat_valid,
    input wire            stat_ready,
    input wire [CH_W-1:0] stat_channel,
    input wire [     2:0] stat_id,
    input wire [     1:0] stat_class,

    input wire [   3:0] ctrl_state,
    input wire          ctrl_quantum,
    input wire          release_step,
    input wire [   1:0] release_class,
    input wire          release_hold,
    input wire          release_full,
    input wire          release_pick,
    input wire [SL_W:0] free_count,
    input wire          caps
);

  localparam [3:0] STATE_THRESH_Q = 4'd3;
  localparam [3:0] STATE_RELEASE = 4'd4;
  localparam [3:0] STATE_GRANT_Q = 4'd5;
  localparam [3:0] STATE_SCAN = 4'd6;
  localparam [3:0] STATE_GRANT_F = 4'd8;
  localparam [3:0] STATE_DRAIN = 4'd9;
  localparam [1:0] IDLE = `SLEC_CLASS_IDLE;
  localparam [1:0] TRACKING = `SLEC_CLASS_TRACKING;
  localparam [1:0] URGENT = `SLEC_CLASS_URGENT;

  // ---------------------------------------------------------------------------
  // Armed after the first reset
  // ---------------------------------------------------------------------------
  logic armed_reg = 1'b0;
  logic reset_was_low_reg = 1'b0;

  always @(posedge clk) begin
    reset_was_low_reg <= !rst_n;
    if (!rst_n && reset_was_low_reg) armed_reg <= 1'b1;
  end

  wire             off = !rst_n || !armed_reg;

  // ---------------------------------------------------------------------------
  // Channel shadows
  // ---------------------------------------------------------------------------
  reg              holds_reg                  [0:NUM_CHANNELS-1];
  reg     [   2:0] group_reg                  [0:NUM_CHANNELS-1];
  reg     [   1:0] law_reg                    [0:NUM_CHANNELS-1];
  reg              transferred_reg            [0:NUM_CHANNELS-1];
  reg     [   1:0] class_reg                  [0:NUM_CHANNELS-1];
  reg     [CH_W:0] urgent_count_reg;
  reg              empty_at_release_reg;
  reg     [   3:0] state_prev_reg;
  integer          c;

  always @(posedge clk) begin
    state_prev_reg <= ctrl_state;
    if (!rst_n) begin
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        holds_reg[c]       <= 1'b0;
        group_reg[c]       <= 3'd0;
        law_reg[c]         <= 2'd0;
        transferred_reg[c] <= 1'b0;
        class_reg[c]       <= IDLE;
      end
      urgent_count_reg     <= {(CH_W + 1) {1'b0}};
      empty_at_release_reg <= 1'b0;
    end else begin
      if (release_valid) holds_reg[release_channel] <= 1'b0;
      if (grant_valid) holds_reg[grant_channel] <= 1'b1;
      if (apply_valid) begin
        group_reg[apply_channel] <= apply_group;
        law_reg[apply_channel]   <= apply_law;
      end

      if (seq_boundary_start) begin
        for (c = 0; c < NUM_CHANNELS; c = c + 1) transferred_reg[c] <= 1'b0;
      end else if (xfer_req_valid && xfer_req_ready) begin
        transferred_reg[xfer_req_channel] <= 1'b1;
      end

      if (stat_valid && stat_ready && stat_id == `SLEC_STAT_STATE) begin
        class_reg[stat_channel] <= stat_class;
      end

      if (ctrl_state == STATE_THRESH_Q) begin
        urgent_count_reg     <= {(CH_W + 1) {1'b0}};
        empty_at_release_reg <= (free_count == {(SL_W + 1) {1'b0}});
      end else if (release_step && release_class == URGENT) begin
        urgent_count_reg <= urgent_count_reg + 1'b1;
      end
    end
  end

  wire state_update = stat_valid && stat_ready && stat_id == `SLEC_STAT_STATE;
  wire [1:0] class_before = class_reg[stat_channel];

  // ---------------------------------------------------------------------------
  // Corner cases
  // ---------------------------------------------------------------------------
  c_transfer_in_eviction :
  cover property (@(posedge clk) disable iff (off)
    release_valid && ctrl_quantum && transferred_reg[release_channel]);

  c_group_change_holding :
  cover property (@(posedge clk) disable iff (off)
    apply_valid && holds_reg[apply_channel] && apply_group != group_reg[apply_channel]);

  c_law_change_holding :
  cover property (@(posedge clk) disable iff (off)
    apply_valid && holds_reg[apply_channel] && apply_law != law_reg[apply_channel]);

  c_tail_change_holding :
  cover property (@(posedge clk) disable iff (off)
    apply_valid && holds_reg[apply_channel] && apply_tail_change);

  c_all_urgent :
  cover property (@(posedge clk) disable iff (off)
    ctrl_state == STATE_GRANT_Q && state_prev_reg == STATE_RELEASE &&
      urgent_count_reg == (CH_W + 1)'(NUM_CHANNELS));

  // ---------------------------------------------------------------------------
  // Class transitions, as reported in STATE updates
  // ---------------------------------------------------------------------------
  c_idle_to_tracking :
  cover property (@(posedge clk) disable iff (off)
    state_update && class_before == IDLE && stat_class == TRACKING);

  c_idle_to_urgent :
  cover property (@(posedge clk) disable iff (off)
    state_update && class_before == IDLE && stat_class == URGENT);

  c_tracking_to_urgent :
  cover property (@(posedge clk) disable iff (off)
    state_update && class_before == TRACKING && stat_class == URGENT);

  c_tracking_to_idle :
  cover property (@(posedge clk) disable iff (off)
    state_update && class_before == TRACKING && stat_class == IDLE);

  c_urgent_to_tracking :
  cover property (@(posedge clk) disable iff (off)
    state_update && class_before == URGENT && stat_class == TRACKING);

  c_urgent_to_idle :
  cover property (@(posedge clk) disable iff (off)
    state_update && class_before == URGENT && stat_class == IDLE);

  // ---------------------------------------------------------------------------
  // Review cases
  // ---------------------------------------------------------------------------
  // Quantum-end grants land in the grant pass or the first cycles of the scan
  // pass, which releases but never grants.
  c_grant_from_released :
  cover property (@(posedge clk) disable iff (off)
    grant_valid && ctrl_quantum && empty_at_release_reg &&
      (ctrl_state == STATE_GRANT_Q || ctrl_state == STATE_SCAN));

  c_frame_grant :
  cover property (@(posedge clk) disable iff (off)
    grant_valid && !ctrl_quantum && (ctrl_state == STATE_GRANT_F || ctrl_state == STATE_DRAIN));

  c_caps_on :
  cover property (@(posedge clk) disable iff (off) ctrl_state == STATE_RELEASE && caps);

  // Slots granted in mid-quantum at the next quantum end
  c_partial_holder_kept :
  cover property (@(posedge clk) disable iff (off)
    release_step && release_class == URGENT && release_hold && !release_full && release_pick);

  c_partial_holder_lost :
  cover property (@(posedge clk) disable iff (off)
    release_step && release_class == URGENT && release_hold && !release_full && !release_pick);

endmodule

bind slec_sched_alloc slec_sched_alloc_cover #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .SL_W        (SL_W)
) u_slec_sched_alloc_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .apply_valid       (apply_valid),
    .apply_channel     (apply_channel),
    .apply_group       (apply_cfg[`SLEC_CFG_GROUP_MSB:`SLEC_CFG_GROUP_LSB]),
    .apply_law         (apply_cfg[`SLEC_CFG_LAW_MSB:`SLEC_CFG_LAW_LSB]),
    .apply_tail_change (apply_tail_change),
    .seq_boundary_start(seq_boundary_start),
    .xfer_req_valid    (xfer_req_valid),
    .xfer_req_ready    (xfer_req_ready),
    .xfer_req_channel  (xfer_req_channel),
    .grant_valid       (grant_valid),
    .grant_channel     (grant_channel),
    .release_valid     (release_valid),
    .release_channel   (release_channel),
    .stat_valid        (stat_valid),
    .stat_ready        (stat_ready),
    .stat_channel      (stat_channel),
    .stat_id           (stat_id),
    .stat_class        (stat_value[`SLEC_STATE_CLASS_MSB:`SLEC_STATE_CLASS_LSB]),
    .ctrl_state        (u_ctrl.state_reg),
    .ctrl_quantum      (u_ctrl.quantum_reg),
    .release_step      (u_pass.count_step && u_pass.kind_reg == 3'd1),
    .release_class     (u_pass.s3_class_reg),
    .release_hold      (u_pass.e3_hold),
    .release_full      (u_pass.e3_full),
    .release_pick      (u_pass.pick),
    .free_count        (u_free.free_count),
    .caps              (u_thresh.caps_reg)
);
