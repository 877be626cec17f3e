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

  reg  [     2:0] phase_reg = PH_RESET;
  reg  [CH_W-1:0] count_reg = {CH_W{1'b0}};
  reg             quantum_reg = 1'b0;
  reg             lost_reg = 1'b0;
  reg             xfer_sent_reg = 1'b0;
  reg  [CH_W+1:0] outstanding_reg = {(CH_W + 2) {1'b0}};
  reg  [     1:0] done_wait_reg = 2'd0;
  reg  [     1:0] copy_wait_reg = 2'd0;
  reg  [     1:0] stat_wait_reg = 2'd0;
  reg  [     1:0] slot_wait_reg = 2'd0;

  wire            rst_n = (phase_reg != PH_RESET);

  wire            slot_valid;
  wire            slot_last;
  wire            alloc_done;
  wire            cls_ready;
  wire            xfer_req_ready;
  wire            copy_cmd_valid;
  wire            stat_valid;

  wire            in_process = (phase_reg == PH_PROCESS);
  wire            xfer_valid = (phase_reg == PH_XFER) && any_xfer_valid && !xfer_sent_reg;
  wire            copy_take = rst_n && copy_cmd_valid && any_copy_ready;
  wire            copy_done = rst_n && any_copy_done && (outstanding_reg != 0);

  // The engine takes and finishes nothing while the block is in reset.
  // Fair environment: every wait ends within three cycles
  always @(*) begin
    if (copy_wait_reg == 2'd3) assume (any_copy_ready);
    if (stat_wait_reg == 2'd3) assume (any_stat_ready);
    if (slot_wait_reg == 2'd3) assume (any_slot_ready);
    if (done_wait_reg == 2'd3 && outstanding_reg != 0) assume (any_copy_done);
    assume (any_group < NUM_GROUPS);
`ifdef FIXED_GROUPS
    assume (any_group == {2'd0, count_reg[CH_W-1]});
`endif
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
    copy_wait_reg <= (copy_cmd_valid && !any_copy_ready) ? copy_wait_reg + 1'b1 : 2'd0;
    stat_wait_reg <= (stat_valid && !any_stat_ready) ? stat_wait_reg + 1'b1 : 2'd0;
    slot_wait_reg <= (slot_valid && !any_slot_ready) ? slot_wait_reg + 1'b1 : 2'd0;
    done_wait_reg <= (outstanding_reg != 0 && !copy_done) ? done_wait_reg + 1'b1 : 2'd0;
    outstanding_reg <= outstanding_reg + {{(CH_W + 1) {1'b0}}, copy_take} -
        {{(CH_W + 1) {1'b0}}, copy_done};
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
      .group_reserve     (any_reserve),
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
      .parkv_clr_valid   (),
      .parkv_clr_channel (),
      .stat_valid        (stat_valid),
      .stat_ready        (any_stat_ready),
      .stat_channel      (),
      .stat_id           (),
      .stat_value        ()
  );

`ifdef INVARIANTS
  // ---------------------------------------------------------------------------
  // Strengthening invariants for the induction of the ownership proof
  // ---------------------------------------------------------------------------
  localparam HOLD_BIT = 16;
  localparam WIN_BIT = 18;
  localparam SLOT_LSB = 42;
  localparam GROUP_LSB = 3;
  localparam [1:0] OP_APPLY = 2'd1;
  localparam [1:0] OP_CLS = 2'd2;
  localparam [2:0] PASS_HIST = 3'd0;
  localparam [2:0] PASS_RELEASE = 3'd1;
  localparam [1:0] OP_PASS = 2'd0;
  localparam [3:0] CTRL_IDLE = 4'd0;
  localparam [3:0] CTRL_XFER = 4'd1;
  localparam [3:0] CTRL_HIST = 4'd2;
  localparam [3:0] CTRL_THRESH_Q = 4'd3;
  localparam [3:0] CTRL_RELEASE = 4'd4;
  localparam [3:0] CTRL_GRANT_Q = 4'd5;
  localparam [3:0] CTRL_SCAN = 4'd6;
  localparam [3:0] CTRL_THRESH_F = 4'd7;
  localparam [3:0] CTRL_GRANT_F = 4'd8;
  localparam [3:0] CTRL_LAST = 4'd9;

  wire inv_on = (phase_reg != PH_RESET);
  wire in_init = (phase_reg == PH_INIT);
  wire [3:0] ctrl_state = u_dut.u_ctrl.state_reg;
  wire [2:0] state_kind = (ctrl_state == CTRL_HIST) ? 3'd0 : (ctrl_state == CTRL_RELEASE) ? 3'd1 :
      (ctrl_state == CTRL_GRANT_Q) ? 3'd2 : (ctrl_state == CTRL_SCAN) ? 3'd3 : 3'd4;
  wire                      pass_state = (ctrl_state == CTRL_HIST) || (ctrl_state == CTRL_RELEASE) ||
      (ctrl_state == CTRL_GRANT_Q) || (ctrl_state == CTRL_SCAN) || (ctrl_state == CTRL_GRANT_F);
  wire                      between_boundaries = (phase_reg == PH_INIT) ||
      (phase_reg == PH_COMMIT) || (phase_reg == PH_PROCESS_START) ||
      (phase_reg == PH_PROCESS) || (phase_reg == PH_BOUNDARY_START);

  // Shadow ownership of the bound properties
  wire [NUM_SLOTS-1:0] used = u_dut.u_props.slot_used_reg;
  wire [NUM_SLOTS*CH_W-1:0] owner = u_dut.u_props.slot_owner_reg;
  wire [NUM_CHANNELS-1:0] holds = u_dut.u_props.chan_holds_reg;
  wire [NUM_CHANNELS*SL_W-1:0] held_slot = u_dut.u_props.chan_slot_reg;
  wire [NUM_CHANNELS*3-1:0] groups = u_dut.u_props.chan_group_reg;

  // Events registered but not yet seen by the shadow
  wire ev_grant = u_dut.u_pass.grant_valid_reg;
  wire ev_release = u_dut.u_pass.release_valid_reg;
  wire [CH_W-1:0] ev_channel = u_dut.u_pass.event_channel_reg;
  wire [SL_W-1:0] ev_grant_slot = u_dut.u_pass.grant_slot_reg;

  // Pass pipeline
  wire s1_valid = u_dut.u_pass.s1_valid_reg;
  wire s2_valid = u_dut.u_pass.s2_valid_reg;
  wire s3_valid = u_dut.u_pass.s3_valid_reg;
  wire [CH_W-1:0] s1_channel = u_dut.u_pass.s1_channel_reg;
  wire [CH_W-1:0] s2_channel = u_dut.u_pass.s2_channel_reg;
  wire [CH_W-1:0] s3_channel = u_dut.u_pass.s3_channel_reg;
  wire [1:0] s1_op = u_dut.u_pass.s1_op_reg;
  wire s1_last = u_dut.u_pass.s1_valid_reg && u_dut.u_pass.s1_last_reg;
  wire s2_last = u_dut.u_pass.s2_valid_reg && u_dut.u_pass.s2_last_reg;
  wire s3_last = u_dut.u_pass.s3_valid_reg && u_dut.u_pass.s3_last_reg;
  wire [1:0] s2_op = u_dut.u_pass.s2_op_reg;
  wire [1:0] s3_op = u_dut.u_pass.s3_op_reg;
  wire [SLOT_LSB+SL_W-1:0] s2_entry = u_dut.u_pass.s2_entry_reg;
  wire [SLOT_LSB+SL_W-1:0] s3_entry = u_dut.u_pass.s3_entry_reg;
  wire [2:0] kind = u_dut.u_pass.kind_reg;
  wire pass_active = u_dut.u_pass.pass_active_reg;
  wire pass_busy = u_dut.u_pass.pass_busy_reg;

  // Channel table and its read ports
  wire [SLOT_LSB+SL_W-1:0] entry[0:NUM_CHANNELS-1];
  wire [SLOT_LSB+SL_W-1:0] bank_rdata[0:1];
  assign bank_rdata[0] = u_dut.u_pass.g_bank[0].u_ram.read_reg;
  assign bank_rdata[1] = u_dut.u_pass.g_bank[1].u_ram.read_reg;

  genvar gc;
  generate
    for (gc = 0; gc < NUM_CHANNELS; gc = gc + 1) begin : g_entry
      if (gc % 2 == 0) begin : g_even
        assign entry[gc] = u_dut.u_pass.g_bank[0].u_ram.mem[gc/2];
      end else begin : g_odd
        assign entry[gc] = u_dut.u_pass.g_bank[1].u_ram.mem[gc/2];
      end
    end
  endgenerate

  // Free-slot FIFO
  wire [SL_W-1:0] free_mem                                                 [0:NUM_SLOTS-1];
  wire [SL_W-1:0] free_queue                                               [          0:3];
  wire [SL_W-1:0] free_rdata = u_dut.u_free.u_ram.read_reg;
  wire [SL_W-1:0] free_wr = u_dut.u_free.wr_ptr_reg;
  wire [SL_W-1:0] free_rd = u_dut.u_free.rd_ptr_reg;
  wire [  SL_W:0] free_ram_count = u_dut.u_free.ram_count_reg;
  wire            free_pending = u_dut.u_free.rd_pending_reg;
  wire [     1:0] free_queue_wr = u_dut.u_free.queue_wr_reg;
  wire [     1:0] free_queue_rd = u_dut.u_free.queue_rd_reg;
  wire [  SL_W:0] free_queue_count = u_dut.u_free.queue_count_reg;

  // Slot table and slot stream
  wire [  CH_W:0] stream_mem                                               [0:NUM_SLOTS-1];
  wire [  CH_W:0] stream_entry                                             [          0:3];
  wire [SL_W-1:0] stream_slot                                              [          0:3];
  wire [  CH_W:0] stream_rdata = u_dut.u_stream.u_ram.read_reg;
  wire            stream_active = u_dut.u_stream.active_reg;
  wire            stream_issuing = u_dut.u_stream.issuing_reg;
  wire [SL_W-1:0] stream_rd_slot = u_dut.u_stream.rd_slot_reg;
  wire            stream_pending = u_dut.u_stream.rd_pending_reg;
  wire [SL_W-1:0] stream_pending_slot = u_dut.u_stream.rd_pending_slot_reg;
  wire [     2:0] stream_count = u_dut.u_stream.queue_count_reg;
  wire [     1:0] stream_queue_wr = u_dut.u_stream.queue_wr_reg;
  wire [     1:0] stream_queue_rd = u_dut.u_stream.queue_rd_reg;

  genvar gs;
  generate
    for (gs = 0; gs < NUM_SLOTS; gs = gs + 1) begin : g_slot
      assign free_mem[gs]   = u_dut.u_free.u_ram.mem[gs];
      assign stream_mem[gs] = u_dut.u_stream.u_ram.mem[gs];
    end
    for (gs = 0; gs < 4; gs = gs + 1) begin : g_queue
      assign free_queue[gs]   = u_dut.u_free.queue_reg[gs];
      assign stream_entry[gs] = u_dut.u_stream.queue_entry_reg[gs];
      assign stream_slot[gs]  = u_dut.u_stream.queue_slot_reg[gs];
    end
  endgenerate

  // Copies of each slot in the FIFO
  integer            i;
  integer            s;
  integer            c;
  reg     [     3:0] occurrences                        [0:NUM_SLOTS-1];
  reg     [     2:0] stream_fetched;
  reg     [     2:0] stream_handed;
  reg     [     3:0] issued;
  reg     [     3:0] processed;
  wire    [CH_W-1:0] pointer = u_dut.u_ctrl.pointer_reg;

  always @(*) begin
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin
      occurrences[s] = 4'd0;
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        if ({1'b0, SL_W'(i - free_rd)} < free_ram_count && free_mem[i] == s)
          occurrences[s] = occurrences[s] + 1'b1;
      end
      if (free_pending && free_rdata == s) occurrences[s] = occurrences[s] + 1'b1;
      for (i = 0; i < 4; i = i + 1) begin
        if ({1'b0, 2'(i - free_queue_rd)} < free_queue_count && free_queue[i] == s)
          occurrences[s] = occurrences[s] + 1'b1;
      end
    end
    issued = pass_active ? {1'b0, u_dut.u_pass.index_reg} : 4'd8;
    processed = issued - s1_valid - s2_valid - s3_valid;
    stream_fetched = stream_issuing ? {1'b0, stream_rd_slot} : 3'd4;
    stream_handed = stream_fetched - {2'd0, stream_pending} - stream_count;
  end

  always @(*) begin
    if (inv_on) begin
      assert (u_dut.u_props.armed_reg);

      // Shadow agrees with itself
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        if (holds[c]) begin
          assert (used[held_slot[c*SL_W+:SL_W]]);
          assert (owner[held_slot[c*SL_W+:SL_W]*CH_W+:CH_W] == c);
        end
      end
      for (s = 0; s < NUM_SLOTS; s = s + 1) begin
        if (used[s]) begin
          assert (holds[owner[s*CH_W+:CH_W]]);
          assert (held_slot[owner[s*CH_W+:CH_W]*SL_W+:SL_W] == s);
        end
      end

      // Registered events
      assert (u_dut.u_pass.free_push_valid_reg == ev_release);
      assert (u_dut.u_pass.table_wr_valid_reg == (ev_grant || ev_release));
      assert (u_dut.u_pass.table_wr_occupied_reg == ev_grant || !u_dut.u_pass.table_wr_valid_reg);
      if ((ev_grant || ev_release) && s3_valid) assert (s3_channel != ev_channel);

      // Pipeline order
      if (s1_valid) assert (s1_op != 2'd3);
      if (s2_valid) assert (s2_op != 2'd3);
      if (s3_valid) assert (s3_op != 2'd3);
      if (s1_valid && s3_valid) assert (s2_valid);
      if (s1_valid && s2_valid) assert (s1_channel == s2_channel + 1'b1);
      if (s2_valid && s3_valid) assert (s2_channel == s3_channel + 1'b1);
      if (s1_valid && s1_op == OP_CLS) assert (!s2_valid && !s3_valid);
      if (s2_valid && s2_op == OP_CLS) assert (!s1_valid && !s3_valid);
      if (s3_valid && s3_op == OP_CLS) assert (!s1_valid && !s2_valid);
      if (s1_valid && s1_op == OP_PASS) assert (pass_busy);
      if (s2_valid && s2_op == OP_PASS) assert (pass_busy);
      if (s3_valid && s3_op == OP_PASS) assert (pass_busy);
      if (pass_active) assert (pass_busy);
      if (ctrl_state > CTRL_XFER) assert (!u_dut.u_ctrl.cls_open_reg);
      if (pass_busy) begin
        assert (!s1_valid || s1_op == OP_PASS);
        assert (!s2_valid || s2_op == OP_PASS);
        assert (!s3_valid || s3_op == OP_PASS);
      end
      if (s1_last) assert (s1_op == OP_PASS);
      if (s2_last) assert (s2_op == OP_PASS && !s1_valid);
      if (s3_last) assert (s3_op == OP_PASS && !s1_valid && !s2_valid);
      if (pass_active) assert (!s1_last && !s2_last && !s3_last);
      if (pass_active) begin
        assert (s1_valid == (issued >= 1));
        assert (s2_valid == (issued >= 2));
        assert (s3_valid == (issued >= 3));
      end
      if (pass_busy && s1_valid) assert (s1_channel == CH_W'(pointer + issued - 1));
      if (pass_busy && s2_valid) assert (s2_channel == CH_W'(pointer + issued - 1 - s1_valid));
      if (pass_busy && s3_valid)
        assert (s3_channel == CH_W'(pointer + issued - 1 - s1_valid - s2_valid));
      if (pass_busy && !pass_active) assert (s1_last || s2_last || s3_last);
      if (u_dut.u_ctrl.pass_start_reg) begin
        assert (!s1_valid && !s2_valid && !s3_valid && !pass_active);
      end
      assert (ctrl_state <= CTRL_LAST);
      if (pass_busy) assert (kind == state_kind);
      if (u_dut.u_ctrl.pass_start_reg) assert (u_dut.u_ctrl.pass_kind_reg == state_kind);
      if (pass_state) assert (u_dut.u_ctrl.pass_start_reg != pass_busy);
      if (!pass_state) assert (!u_dut.u_ctrl.pass_start_reg && !pass_busy);
      if (s3_valid && s3_op == OP_PASS && kind != PASS_HIST && kind != PASS_RELEASE &&
          u_dut.u_pass.s3_candidate_reg)
        assert (!s3_entry[HOLD_BIT]);

      // Phases of the environment
      if (between_boundaries) begin
        assert (ctrl_state == CTRL_IDLE);
        assert (!pass_busy && !u_dut.u_ctrl.pass_start_reg && !u_dut.u_ctrl.done_reg);
        assert (!ev_grant && !ev_release);
      end
      if (in_init || phase_reg == PH_COMMIT) begin
        assert (!s1_valid || s1_op == OP_APPLY);
        assert (!s2_valid || s2_op == OP_APPLY);
        assert (!s3_valid || s3_op == OP_APPLY);
      end
      if (in_init) assert (!s1_valid && !s2_valid && !s3_valid);
      if ((s1_valid && s1_op == OP_APPLY) || (s2_valid && s2_op == OP_APPLY) ||
          (s3_valid && s3_op == OP_APPLY))
        assert (phase_reg == PH_COMMIT || phase_reg == PH_PROCESS_START || phase_reg == PH_PROCESS);
      if (phase_reg == PH_COMMIT && s1_valid) assert (s1_channel == count_reg - 1'b1);
      assert (stream_active == (phase_reg == PH_PROCESS));
      if (!stream_active) assert (!stream_issuing && !stream_pending && stream_count == 0);

      // Channel table against the shadow
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        if (in_init) begin
          if (c < count_reg) assert (entry[c] == 0);
        end else begin
          assert (entry[c][HOLD_BIT] == (holds[c] ?
              !(ev_release && ev_channel == c) : (ev_grant && ev_channel == c)));
          if (entry[c][HOLD_BIT]) begin
            assert (entry[c][SLOT_LSB+:SL_W] == ((ev_grant && ev_channel == c) ?
                ev_grant_slot : held_slot[c*SL_W+:SL_W]));
          end
          if (entry[c][WIN_BIT]) begin
            assert (!entry[c][HOLD_BIT]);
            assert (ctrl_state == CTRL_RELEASE || ctrl_state == CTRL_GRANT_Q);
            if (ctrl_state == CTRL_GRANT_Q && pass_busy) assert (CH_W'(c - pointer) >= processed);
          end
        end
      end
      if (s1_valid) assert (bank_rdata[s1_channel[0]] == entry[s1_channel]);
      if (s2_valid) assert (s2_entry == entry[s2_channel]);
      if (s3_valid) assert (s3_entry == entry[s3_channel]);
      if (in_init) begin
        assert (holds == 0 && used == 0 && groups == 0);
      end

      // Group fields, thresholds and copies
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        if (!in_init || c < count_reg) assert (entry[c][GROUP_LSB+:3] < NUM_GROUPS);
        if (!(s1_valid && s1_op == OP_APPLY && s1_channel == c) &&
            !(s2_valid && s2_op == OP_APPLY && s2_channel == c) &&
            !(s3_valid && s3_op == OP_APPLY && s3_channel == c) && !in_init)
          assert (groups[c*3+:3] == entry[c][GROUP_LSB+:3]);
      end
      if (ctrl_state != CTRL_THRESH_Q && ctrl_state != CTRL_THRESH_F) begin
        assert (u_dut.u_thresh.state_reg == 3'd0);
        assert (!u_dut.u_thresh.done_reg && !u_dut.u_ctrl.thresh_start_reg);
      end
      assert (outstanding_reg == u_dut.u_ctrl.outstanding_reg);
      if (between_boundaries) begin
        assert (outstanding_reg == 0 && u_dut.u_copy_queue.count_reg == 0);
      end

      // Free-slot FIFO holds every free slot once
      assert (free_ram_count <= NUM_SLOTS);
      assert (free_wr == free_rd + free_ram_count[SL_W-1:0]);
      assert ({1'b0, free_queue_count} + {3'd0, free_pending} + {1'b0, free_ram_count} <= NUM_SLOTS);
      assert (free_queue_wr == free_queue_rd + free_queue_count[1:0]);
      for (s = 0; s < NUM_SLOTS; s = s + 1) begin
        if (in_init) begin
          assert (occurrences[s] == ((s < count_reg) ? 4'd1 : 4'd0));
        end else begin
          assert (occurrences[s] == ((used[s] || (ev_grant && ev_grant_slot == s)) ? 4'd0 : 4'd1));
        end
      end

      // Slot table and the stream queue
      for (s = 0; s < NUM_SLOTS; s = s + 1) begin
        if (in_init) begin
          if (s < count_reg) assert (stream_mem[s] == 0);
        end else begin
          assert (stream_mem[s] == {used[s], used[s] ? owner[s*CH_W+:CH_W] : {CH_W{1'b0}}});
        end
      end
      assert (stream_count + {2'd0, stream_pending} <= 4);
      assert (stream_queue_wr == stream_queue_rd + stream_count[1:0]);
      if (stream_active) begin
        assert (stream_fetched >= {2'd0, stream_pending} + stream_count);
        if (stream_pending) begin
          assert (stream_pending_slot == 2'(stream_fetched - 1'b1));
          assert (stream_rdata == stream_mem[stream_pending_slot]);
        end
        for (i = 0; i < 4; i = i + 1) begin
          if ({1'b0, 2'(i - stream_queue_rd)} < stream_count) begin
            assert (stream_slot[i] == 2'(stream_handed + 2'(i - stream_queue_rd)));
            assert (stream_entry[i] == stream_mem[stream_slot[i]]);
          end
        end
      end
    end
  end
`endif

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
  localparam [3:0] ST_GRANT_Q = 4'd5;
  localparam [3:0] ST_SCAN = 4'd6;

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
  reg [3:0]    state_prev2_reg;
  integer g;
  integer c;

  always @(posedge clk) begin
    state_prev_reg  <= ctrl_state;
    state_prev2_reg <= state_prev_reg;
    if (hist_clear && hist_quantum) begin
      for (g = 0; g < NUM_GROUPS; g = g + 1) demand_reg[g] <= {(CH_W + 1) {1'b0}};
    end else if (req_strobe && ctrl_state == ST_HIST) begin
      demand_reg[req_group] <= demand_reg[req_group] + 1'b1;
    end
  end

  reg     [CH_W:0] held       [0:NUM_GROUPS-1];
  reg              reserve_ok;
  integer          need;

  always @(*) begin
    reserve_ok = 1'b1;
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      held[g] = {(CH_W + 1) {1'b0}};
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        if (chan_holds_reg[c] && chan_group_reg[c*3+:3] == g) held[g] = held[g] + 1'b1;
      end
      need = (reserve[g*9+:9] < demand_reg[g]) ? reserve[g*9+:9] : demand_reg[g];
      if (held[g] < need) reserve_ok = 1'b0;
    end
  end

  // The grants of the quantum-end grant pass reach the shadow two cycles
  // after the scan pass starts, and its first release reaches it later.
  wire quantum_granted = ctrl_quantum && (ctrl_state == ST_SCAN) &&
      (state_prev_reg == ST_SCAN) && (state_prev2_reg == ST_GRANT_Q);

`ifdef CHECK_RESERVE
  always @(posedge clk) begin
    if (on && quantum_granted) assert (reserve_ok);
  end
`endif

  // Witness of the reservation check, with more requesters than slots and a
  // reservation in use. The task that runs it is expected to fail.
`ifdef WITNESS_RESERVE
  integer demand_total;
  always @(*) begin
    demand_total = 0;
    for (g = 0; g < NUM_GROUPS; g = g + 1) demand_total = demand_total + demand_reg[g];
  end
  always @(posedge clk) begin
    if (on) assert (!(quantum_granted && reserve_ok && reserve != 0 && demand_total > NUM_SLOTS));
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
    .clk               (clk),
    .rst_n             (rst_n),
    .apply_valid       (apply_valid),
    .apply_channel     (apply_channel),
    .apply_group       (apply_cfg[`SLEC_CFG_GROUP_MSB:`SLEC_CFG_GROUP_LSB]),
    .seq_boundary_start(seq_boundary_start),
    .alloc_done        (alloc_done),
    .slot_valid        (slot_valid),
    .slot_index        (slot_index),
    .slot_channel      (slot_channel),
    .slot_occupied     (slot_occupied),
    .grant_valid       (grant_valid),
    .grant_channel     (grant_channel),
    .grant_slot        (grant_slot),
    .release_valid     (release_valid),
    .release_channel   (release_channel),
    .release_slot      (release_slot),
    .ctrl_quantum      (u_ctrl.quantum_reg),
    .ctrl_state        (u_ctrl.state_reg),
    .bank0_read        (u_pass.g_bank[0].read_hit),
    .bank0_write       (u_pass.g_bank[0].write_hit || u_pass.g_bank[0].init_hit),
    .bank1_read        (u_pass.g_bank[1].read_hit),
    .bank1_write       (u_pass.g_bank[1].write_hit || u_pass.g_bank[1].init_hit),
    .free_count        (u_free.free_count),
    .free_push         (u_free.push_valid),
    .free_pop          (u_free.queue_pop),
    .reserve           (u_ctrl.reserve_reg),
    .hist_clear        (u_pass.hist_clear),
    .hist_quantum      (u_pass.pass_kind == 3'd0),
    .req_strobe        (u_pass.req_valid),
    .req_group         (3'(u_pass.req_group))
);
