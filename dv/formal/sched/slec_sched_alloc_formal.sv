// =============================================================================
// slec_sched_alloc_formal.sv
// Formal environment and properties of the slot allocation
// =============================================================================

`include "slec_defs.vh"

// -----------------------------------------------------------------------------
// Environment: reset, initialization, apply, PROCESS and BOUNDARY in turn
// -----------------------------------------------------------------------------
module slec_sched_alloc_formal #(
    parameter NUM_CHANNELS = 8,
    parameter NUM_SLOTS    = 4,
    parameter NUM_GROUPS   = 2,
    parameter CH_W         = $clog2(NUM_CHANNELS),
    parameter SL_W         = $clog2(NUM_SLOTS)
) (
    input wire clk,

    input wire                    any_enable,
    input wire                    any_bypass,
    input wire [             2:0] any_group,
    input wire [             1:0] any_tail,
    input wire                    any_new_call,
    input wire                    any_tail_change,
    input wire                    any_cls_valid,
    input wire [        CH_W-1:0] any_cls_channel,
    input wire [             1:0] any_cls_source,
    input wire                    any_cls_urgent,
    input wire                    any_cls_active,
    input wire                    any_slot_ready,
    input wire                    any_copy_ready,
    input wire                    any_copy_done,
    input wire                    any_stat_ready,
    input wire                    any_xfer_valid,
    input wire [        CH_W-1:0] any_xfer_channel,
    input wire [        SL_W-1:0] any_xfer_slot,
    input wire                    any_quantum_end,
    input wire                    any_frame_lost,
    input wire [NUM_GROUPS*9-1:0] any_reserve
);

  localparam [2:0] PH_RESET = 3'd0;
  localparam [2:0] PH_INIT = 3'd1;
  localparam [2:0] PH_COMMIT = 3'd2;
  localparam [2:0] PH_PROCESS_START = 3'd3;
  localparam [2:0] PH_PROCESS = 3'd4;
  localparam [2:0] PH_BOUNDARY_START = 3'd5;
  localparam [2:0] PH_XFER = 3'd6;
  localparam [2:0] PH_WAIT = 3'd7;
  localparam [CH_W-1:0] LAST_CHANNEL = NUM_CHANNELS[CH_W-1:0] - 1'b1;

  reg  [             2:0] phase_reg = PH_RESET;
  reg  [        CH_W-1:0] count_reg = {CH_W{1'b0}};
  reg                     quantum_reg = 1'b0;
  reg                     lost_reg = 1'b0;
  reg                     xfer_sent_reg = 1'b0;
  reg  [NUM_GROUPS*9-1:0] reserve_reg = {(NUM_GROUPS * 9) {1'b0}};
  reg  [             5:0] outstanding_reg = 6'd0;
  reg  [             1:0] done_wait_reg = 2'd0;
  reg  [             1:0] copy_wait_reg = 2'd0;
  reg  [             1:0] stat_wait_reg = 2'd0;
  reg  [             1:0] slot_wait_reg = 2'd0;

  wire                    rst_n = (phase_reg != PH_RESET);

  wire                    slot_valid;
  wire                    slot_last;
  wire                    alloc_done;
  wire                    cls_ready;
  wire                    xfer_req_ready;
  wire                    copy_cmd_valid;
  wire                    stat_valid;

  wire                    in_process = (phase_reg == PH_PROCESS);
  wire                    xfer_valid = (phase_reg == PH_XFER) && any_xfer_valid && !xfer_sent_reg;
  wire                    copy_take = rst_n && copy_cmd_valid && any_copy_ready;
  wire                    copy_done = rst_n && any_copy_done && (outstanding_reg != 6'd0);

  // The engine takes and finishes nothing while the block is in reset.
  // Fair environment: every wait ends within three cycles
  always @(*) begin
`ifdef ENV_READY
    assume (any_copy_ready && any_stat_ready && any_slot_ready);
    if (outstanding_reg != 6'd0) assume (any_copy_done);
`endif
    if (copy_wait_reg == 2'd3) assume (any_copy_ready);
    if (stat_wait_reg == 2'd3) assume (any_stat_ready);
    if (slot_wait_reg == 2'd3) assume (any_slot_ready);
    if (done_wait_reg == 2'd3 && outstanding_reg != 6'd0) assume (any_copy_done);
    assume (any_group < NUM_GROUPS);
    assume (any_tail != 2'd0);
  end

  // Reservations never exceed the slot count
  integer g;
  reg [9:0] reserve_sum;
  always @(*) begin
    reserve_sum = 10'd0;
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      reserve_sum = reserve_sum + {1'b0, any_reserve[g*9+:9]};
    end
    assume (reserve_sum <= NUM_SLOTS);
  end

  always @(posedge clk) begin
    copy_wait_reg   <= (copy_cmd_valid && !any_copy_ready) ? copy_wait_reg + 1'b1 : 2'd0;
    stat_wait_reg   <= (stat_valid && !any_stat_ready) ? stat_wait_reg + 1'b1 : 2'd0;
    slot_wait_reg   <= (slot_valid && !any_slot_ready) ? slot_wait_reg + 1'b1 : 2'd0;
    done_wait_reg   <= (outstanding_reg != 6'd0 && !copy_done) ? done_wait_reg + 1'b1 : 2'd0;
    outstanding_reg <= outstanding_reg + {5'd0, copy_take} - {5'd0, copy_done};
  end

  always @(posedge clk) begin
    case (phase_reg)
      PH_RESET: begin
        phase_reg <= PH_INIT;
        count_reg <= {CH_W{1'b0}};
      end
      PH_INIT: begin
        count_reg <= count_reg + 1'b1;
        if (count_reg == LAST_CHANNEL) phase_reg <= PH_COMMIT;
      end
      PH_COMMIT: begin
        count_reg <= count_reg + 1'b1;
        if (count_reg == LAST_CHANNEL) phase_reg <= PH_PROCESS_START;
      end
      PH_PROCESS_START: begin
        lost_reg  <= any_frame_lost;
        phase_reg <= PH_PROCESS;
      end
      PH_PROCESS: begin
        if (slot_valid && any_slot_ready && slot_last) phase_reg <= PH_BOUNDARY_START;
      end
      PH_BOUNDARY_START: begin
        quantum_reg   <= any_quantum_end;
        reserve_reg   <= any_reserve;
        xfer_sent_reg <= 1'b0;
        phase_reg     <= PH_XFER;
      end
      PH_XFER: begin
        if (xfer_valid && xfer_req_ready) xfer_sent_reg <= 1'b1;
        if (!xfer_valid) phase_reg <= PH_WAIT;
      end
      default: begin
        if (alloc_done) phase_reg <= PH_COMMIT;
      end
    endcase
  end

  wire [`SLEC_CFG_W-1:0] cfg = {
    {(`SLEC_CFG_W - `SLEC_CFG_TAIL_MSB - 1) {1'b0}},
    3'd0,
    any_tail,
    any_group,
    7'd0,
    any_bypass,
    2'd0,
    any_enable
  };

  slec_sched_alloc #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_SLOTS   (NUM_SLOTS),
      .NUM_GROUPS  (NUM_GROUPS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_valid        (phase_reg == PH_INIT),
      .init_index        (count_reg),
      .apply_valid       (phase_reg == PH_COMMIT),
      .apply_channel     (count_reg),
      .apply_cfg         (cfg),
      .apply_new_call    (any_new_call && any_enable),
      .apply_tail_change (any_tail_change && !any_new_call && any_enable),
      .group_reserve     (reserve_reg),
      .seq_process_start (phase_reg == PH_PROCESS_START),
      .seq_boundary_start(phase_reg == PH_BOUNDARY_START),
      .seq_quantum_end   ((phase_reg == PH_BOUNDARY_START) ? any_quantum_end : quantum_reg),
      .seq_frame_lost    ((phase_reg == PH_PROCESS_START) ? any_frame_lost : lost_reg),
      .alloc_done        (alloc_done),
      .xfer_cls_valid    (in_process && any_cls_valid && (any_cls_source == `SLEC_CLS_XFER)),
      .xfer_cls_ready    (cls_ready),
      .xfer_cls_channel  (any_cls_channel),
      .xfer_cls_urgent   (any_cls_urgent),
      .xfer_cls_active   (any_cls_active),
      .dtd_cls_valid     (in_process && any_cls_valid && (any_cls_source == `SLEC_CLS_DTD)),
      .dtd_cls_ready     (),
      .dtd_cls_channel   (any_cls_channel),
      .dtd_cls_urgent    (any_cls_urgent),
      .dtd_cls_active    (any_cls_active),
      .tone_cls_valid    (in_process && any_cls_valid && (any_cls_source == `SLEC_CLS_TONE)),
      .tone_cls_ready    (),
      .tone_cls_channel  (any_cls_channel),
      .tone_cls_urgent   (any_cls_urgent),
      .tone_cls_active   (any_cls_active),
      .slot_valid        (slot_valid),
      .slot_ready        (any_slot_ready),
      .slot_index        (),
      .slot_channel      (),
      .slot_occupied     (),
      .slot_reset        (),
      .slot_last         (slot_last),
      .grant_valid       (),
      .grant_channel     (),
      .grant_slot        (),
      .release_valid     (),
      .release_channel   (),
      .release_slot      (),
      .xfer_req_valid    (xfer_valid),
      .xfer_req_ready    (xfer_req_ready),
      .xfer_req_channel  (any_xfer_channel),
      .xfer_req_slot     (any_xfer_slot),
      .xfer_req_tail     (5'd1),
      .xfer_done_in      ((phase_reg == PH_XFER) && !xfer_valid),
      .copy_cmd_valid    (copy_cmd_valid),
      .copy_cmd_ready    (any_copy_ready),
      .copy_cmd_kind     (),
      .copy_cmd_channel  (),
      .copy_cmd_slot     (),
      .copy_cmd_tail     (),
      .copy_done         (copy_done),
      .bgv_clr_valid     (),
      .bgv_clr_slot      (),
      .stat_valid        (stat_valid),
      .stat_ready        (any_stat_ready),
      .stat_channel      (),
      .stat_id           (),
      .stat_value        ()
  );

endmodule

// -----------------------------------------------------------------------------
// Properties, bound into the allocation
// -----------------------------------------------------------------------------
module slec_sched_alloc_props #(
    parameter NUM_CHANNELS   = 8,
    parameter NUM_SLOTS      = 4,
    parameter NUM_GROUPS     = 2,
    parameter CH_W           = $clog2(NUM_CHANNELS),
    parameter SL_W           = $clog2(NUM_SLOTS),
    parameter BOUNDARY_LIMIT = 400,
    parameter DWELL_LIMIT    = 100
) (
    input wire clk,
    input wire rst_n,

    input wire            apply_valid,
    input wire [CH_W-1:0] apply_channel,
    input wire [     2:0] apply_group,
    input wire            seq_boundary_start,
    input wire            alloc_done,
    input wire            slot_valid,
    input wire [SL_W-1:0] slot_index,
    input wire [CH_W-1:0] slot_channel,
    input wire            slot_occupied,
    input wire            grant_valid,
    input wire [CH_W-1:0] grant_channel,
    input wire [SL_W-1:0] grant_slot,
    input wire            release_valid,
    input wire [CH_W-1:0] release_channel,
    input wire [SL_W-1:0] release_slot,

    input wire                    ctrl_quantum,
    input wire [             3:0] ctrl_state,
    input wire                    bank0_read,
    input wire                    bank0_write,
    input wire                    bank1_read,
    input wire                    bank1_write,
    input wire                    release_step,
    input wire [             1:0] release_class,
    input wire                    release_hold,
    input wire                    release_pick,
    input wire [        CH_W-1:0] release_channel_step,
    input wire [          SL_W:0] free_count,
    input wire                    free_push,
    input wire                    free_pop,
    input wire [NUM_GROUPS*9-1:0] reserve,
    input wire                    hist_clear,
    input wire                    hist_quantum,
    input wire                    req_strobe,
    input wire [             2:0] req_group
);

  localparam [3:0] ST_HIST = 4'd2;
  localparam [3:0] ST_THRESH_Q = 4'd3;
  localparam [3:0] ST_RELEASE = 4'd4;

  reg armed_reg = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) armed_reg <= 1'b1;
  end
  wire                         on = rst_n && armed_reg;

  // ---------------------------------------------------------------------------
  // Shadow ownership
  // ---------------------------------------------------------------------------
  reg  [        NUM_SLOTS-1:0] slot_used_reg;
  reg  [   NUM_SLOTS*CH_W-1:0] slot_owner_reg;
  reg  [     NUM_CHANNELS-1:0] chan_holds_reg;
  reg  [NUM_CHANNELS*SL_W-1:0] chan_slot_reg;
  reg  [   NUM_CHANNELS*3-1:0] chan_group_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_used_reg  <= {NUM_SLOTS{1'b0}};
      chan_holds_reg <= {NUM_CHANNELS{1'b0}};
      chan_group_reg <= {(NUM_CHANNELS * 3) {1'b0}};
    end else begin
      if (release_valid) begin
        slot_used_reg[release_slot]     <= 1'b0;
        chan_holds_reg[release_channel] <= 1'b0;
      end
      if (grant_valid) begin
        slot_used_reg[grant_slot]               <= 1'b1;
        slot_owner_reg[grant_slot*CH_W+:CH_W]   <= grant_channel;
        chan_holds_reg[grant_channel]           <= 1'b1;
        chan_slot_reg[grant_channel*SL_W+:SL_W] <= grant_slot;
      end
      if (apply_valid) begin
        chan_group_reg[apply_channel*3+:3] <= apply_group;
      end
    end
  end

`ifdef CHECK_OWNERSHIP
  always @(posedge clk) begin
    if (on) begin
      assert (!(grant_valid && release_valid));
      if (grant_valid) begin
        assert (!slot_used_reg[grant_slot]);
        assert (!chan_holds_reg[grant_channel]);
      end
      if (release_valid) begin
        assert (slot_used_reg[release_slot]);
        assert (chan_holds_reg[release_channel]);
        assert (slot_owner_reg[release_slot*CH_W+:CH_W] == release_channel);
        assert (chan_slot_reg[release_channel*SL_W+:SL_W] == release_slot);
      end
      if (slot_valid) begin
        assert (slot_occupied == slot_used_reg[slot_index]);
        if (slot_occupied) assert (slot_owner_reg[slot_index*CH_W+:CH_W] == slot_channel);
      end
      assert (!(bank0_read && bank0_write));
      assert (!(bank1_read && bank1_write));
      if (free_push) assert (free_count < NUM_SLOTS);
      if (free_pop) assert (free_count != 0);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Requesters per group at the quantum end
  // ---------------------------------------------------------------------------
  reg [CH_W:0] demand_reg [0:NUM_GROUPS-1];
  reg [3:0]    state_prev_reg;
  integer g;
  integer c;

  always @(posedge clk) begin
    state_prev_reg <= ctrl_state;
    if (hist_clear && hist_quantum) begin
      for (g = 0; g < NUM_GROUPS; g = g + 1) demand_reg[g] <= {(CH_W + 1) {1'b0}};
    end else if (req_strobe && ctrl_state == ST_HIST) begin
      demand_reg[req_group] <= demand_reg[req_group] + 1'b1;
    end
  end

  reg     [CH_W:0] held       [0:NUM_GROUPS-1];
  reg              reserve_ok;
  integer          need;
  integer          total;

  always @(*) begin
    reserve_ok = 1'b1;
    total = 0;
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      held[g] = {(CH_W + 1) {1'b0}};
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        if (chan_holds_reg[c] && chan_group_reg[c*3+:3] == g) held[g] = held[g] + 1'b1;
      end
      need = (reserve[g*9+:9] < demand_reg[g]) ? reserve[g*9+:9] : demand_reg[g];
      if (held[g] < need) reserve_ok = 1'b0;
      total = total + ((2 * need > demand_reg[g]) ? 2 * need : demand_reg[g]);
    end
  end

`ifdef CHECK_SHARING
  always @(posedge clk) begin
    if (on && alloc_done && ctrl_quantum) assert (reserve_ok);
  end
`endif

  // ---------------------------------------------------------------------------
  // Urgent channels lose at most one quantum end in a row
  // ---------------------------------------------------------------------------
  reg [NUM_CHANNELS-1:0] lost_urgent_reg;
  reg                    bound_ok_reg;
  reg                    bound_prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lost_urgent_reg <= {NUM_CHANNELS{1'b0}};
      bound_ok_reg    <= 1'b0;
      bound_prev_reg  <= 1'b0;
    end else begin
      if (ctrl_state == ST_RELEASE && state_prev_reg == ST_THRESH_Q) begin
        bound_ok_reg   <= (total <= 2 * NUM_SLOTS);
        bound_prev_reg <= bound_ok_reg;
      end
      if (release_step) begin
        lost_urgent_reg[release_channel_step] <=
            (release_class == 2'd2) && !release_hold && !release_pick;
      end
      if (grant_valid) lost_urgent_reg[grant_channel] <= 1'b0;
    end
  end

`ifdef CHECK_SHARING
  always @(posedge clk) begin
    if (on && release_step && bound_ok_reg && bound_prev_reg &&
        lost_urgent_reg[release_channel_step] && release_class == 2'd2 && !release_hold)
      assert (release_pick);
  end
`endif

  // ---------------------------------------------------------------------------
  // BOUNDARY ends within its bound
  // ---------------------------------------------------------------------------
  reg [9:0] boundary_cycles_reg;
  reg       in_boundary_reg;
  reg [7:0] dwell_reg;
  reg [3:0] dwell_state_reg;

  // Cycles spent in one allocation state
  always @(posedge clk) begin
    dwell_state_reg <= ctrl_state;
    if (!rst_n || ctrl_state != dwell_state_reg || ctrl_state == 4'd0) begin
      dwell_reg <= 8'd0;
    end else if (dwell_reg != 8'hFF) begin
      dwell_reg <= dwell_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || alloc_done) begin
      in_boundary_reg     <= 1'b0;
      boundary_cycles_reg <= 10'd0;
    end else if (seq_boundary_start) begin
      in_boundary_reg     <= 1'b1;
      boundary_cycles_reg <= 10'd0;
    end else if (in_boundary_reg) begin
      boundary_cycles_reg <= boundary_cycles_reg + 1'b1;
    end
  end

`ifdef CHECK_BOUND
  always @(posedge clk) begin
    if (on) assert (dwell_reg < DWELL_LIMIT);
    if (on) assert (boundary_cycles_reg < BOUNDARY_LIMIT);
  end
`endif

endmodule

bind slec_sched_alloc slec_sched_alloc_props #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_SLOTS   (NUM_SLOTS),
    .NUM_GROUPS  (NUM_GROUPS)
) u_props (
    .clk                 (clk),
    .rst_n               (rst_n),
    .apply_valid         (apply_valid),
    .apply_channel       (apply_channel),
    .apply_group         (apply_cfg[`SLEC_CFG_GROUP_MSB:`SLEC_CFG_GROUP_LSB]),
    .seq_boundary_start  (seq_boundary_start),
    .alloc_done          (alloc_done),
    .slot_valid          (slot_valid),
    .slot_index          (slot_index),
    .slot_channel        (slot_channel),
    .slot_occupied       (slot_occupied),
    .grant_valid         (grant_valid),
    .grant_channel       (grant_channel),
    .grant_slot          (grant_slot),
    .release_valid       (release_valid),
    .release_channel     (release_channel),
    .release_slot        (release_slot),
    .ctrl_quantum        (u_ctrl.quantum_reg),
    .ctrl_state          (u_ctrl.state_reg),
    .bank0_read          (u_pass.g_bank[0].read_hit),
    .bank0_write         (u_pass.g_bank[0].write_hit || u_pass.g_bank[0].init_hit),
    .bank1_read          (u_pass.g_bank[1].read_hit),
    .bank1_write         (u_pass.g_bank[1].write_hit || u_pass.g_bank[1].init_hit),
    .release_step        (u_pass.count_step && u_pass.kind_reg == 3'd1),
    .release_class       (u_pass.s3_class_reg),
    .release_hold        (u_pass.s3_entry_reg[16]),
    .release_pick        (u_pass.pick),
    .release_channel_step(u_pass.s3_channel_reg),
    .free_count          (u_free.free_count),
    .free_push           (u_free.push_valid),
    .free_pop            (u_free.queue_pop),
    .reserve             (u_ctrl.reserve_reg),
    .hist_clear          (u_pass.hist_clear),
    .hist_quantum        (u_pass.pass_kind == 3'd0),
    .req_strobe          (u_pass.req_valid),
    .req_group           (3'(u_pass.req_group))
);
