// =============================================================================
// slec_sched_thresh.v
// Rank histogram and selection thresholds
// =============================================================================

module slec_sched_thresh #(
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

    input wire               clear,
    input wire               candidate_valid,
    input wire [GROUP_W-1:0] candidate_group,
    input wire [LEVEL_W-1:0] candidate_level,
    input wire               req_valid,
    input wire [GROUP_W-1:0] req_group,
    input wire               hold_valid,
    input wire [GROUP_W-1:0] hold_group,

    input  wire                    start,
    input  wire                    quantum_mode,
    input  wire [NUM_GROUPS*9-1:0] reserve,
    input  wire [          SL_W:0] free_count,
    output wire                    done,

    output wire [        NUM_GROUPS-1:0] reserved_valid,
    output wire [NUM_GROUPS*LEVEL_W-1:0] reserved_level,
    output wire [  NUM_GROUPS*VAL_W-1:0] reserved_count,
    output wire [NUM_GROUPS*LEVEL_W-1:0] general_level,
    output wire [  NUM_GROUPS*VAL_W-1:0] general_count,
    output wire                          cut_valid,
    output wire [           LEVEL_W-1:0] cut_level,
    output wire [             VAL_W-1:0] cut_count
);

  localparam LEVEL_SLOTS = 16;
  localparam [LEVEL_W-1:0] LEVEL_ALL = 4'd15;
  localparam [LEVEL_W-1:0] LAST_LEVEL = 4'd9;
  localparam [LEVEL_W-1:0] LAST_OVERDUE = 4'd2;
  localparam [LEVEL_W-1:0] LAST_URGENT_WAIT = 4'd3;
  localparam [VAL_W-1:0] SLOTS = NUM_SLOTS[VAL_W-1:0];
  localparam SUM_W = VAL_W + GROUP_W;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_QUOTA = 3'd1;
  localparam [2:0] STATE_SUM = 3'd2;
  localparam [2:0] STATE_INIT = 3'd3;
  localparam [2:0] STATE_SPLIT = 3'd4;
  localparam [2:0] STATE_TOTAL = 3'd5;
  localparam [2:0] STATE_CUT = 3'd6;
  localparam [2:0] STATE_DONE = 3'd7;

  integer             g;

  // ---------------------------------------------------------------------------
  // Histogram
  // ---------------------------------------------------------------------------
  reg     [VAL_W-1:0] hist_reg        [0:NUM_GROUPS*LEVEL_SLOTS-1];
  reg     [VAL_W-1:0] cand_total_reg  [            0:NUM_GROUPS-1];
  reg     [VAL_W-1:0] req_total_reg   [            0:NUM_GROUPS-1];
  reg     [VAL_W-1:0] hold_total_reg  [            0:NUM_GROUPS-1];
  reg     [VAL_W-1:0] req_all_reg;
  reg                 urgent_wait_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      for (g = 0; g < NUM_GROUPS * LEVEL_SLOTS; g = g + 1) begin
        hist_reg[g] <= {VAL_W{1'b0}};
      end
      for (g = 0; g < NUM_GROUPS; g = g + 1) begin
        cand_total_reg[g] <= {VAL_W{1'b0}};
        req_total_reg[g]  <= {VAL_W{1'b0}};
        hold_total_reg[g] <= {VAL_W{1'b0}};
      end
      req_all_reg     <= {VAL_W{1'b0}};
      urgent_wait_reg <= 1'b0;
    end else begin
      if (candidate_valid) begin
        hist_reg[{
          candidate_group, candidate_level
        }] <= hist_reg[{candidate_group, candidate_level}] + 1'b1;
        cand_total_reg[candidate_group] <= cand_total_reg[candidate_group] + 1'b1;
        if (candidate_level <= LAST_URGENT_WAIT) begin
          urgent_wait_reg <= 1'b1;
        end
      end
      if (req_valid) begin
        req_total_reg[req_group] <= req_total_reg[req_group] + 1'b1;
        req_all_reg <= req_all_reg + 1'b1;
      end
      if (hold_valid) begin
        hold_total_reg[hold_group] <= hold_total_reg[hold_group] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold walk
  // ---------------------------------------------------------------------------
  reg  [        2:0] state_reg;
  reg  [LEVEL_W-1:0] level_reg;
  reg                caps_reg;
  reg                exempt_reg;
  reg  [  VAL_W-1:0] general_left_reg;
  reg  [  SUM_W-1:0] quota_sum_reg;
  reg  [  SUM_W-1:0] avail_sum_reg;

  reg  [  VAL_W-1:0] quota_reg                                          [0:NUM_GROUPS-1];
  reg  [  VAL_W-1:0] cap_reg                                            [0:NUM_GROUPS-1];
  reg  [  VAL_W-1:0] quota_left_reg                                     [0:NUM_GROUPS-1];
  reg  [  VAL_W-1:0] cap_left_reg                                       [0:NUM_GROUPS-1];
  reg  [  VAL_W-1:0] rem_reg                                            [0:NUM_GROUPS-1];
  reg  [  VAL_W-1:0] avail_reg                                          [0:NUM_GROUPS-1];
  reg                capped_reg                                         [0:NUM_GROUPS-1];

  reg                res_valid_reg                                      [0:NUM_GROUPS-1];
  reg  [LEVEL_W-1:0] res_level_reg                                      [0:NUM_GROUPS-1];
  reg  [  VAL_W-1:0] res_count_reg                                      [0:NUM_GROUPS-1];
  reg  [LEVEL_W-1:0] gen_level_reg                                      [0:NUM_GROUPS-1];
  reg  [  VAL_W-1:0] gen_count_reg                                      [0:NUM_GROUPS-1];
  reg                cut_valid_reg;
  reg  [LEVEL_W-1:0] cut_level_reg;
  reg  [  VAL_W-1:0] cut_count_reg;
  reg                done_reg;

  // Per-group quota inputs
  reg  [  VAL_W-1:0] reserve_val                                        [0:NUM_GROUPS-1];
  reg  [  VAL_W-1:0] reserve_met                                        [0:NUM_GROUPS-1];
  reg  [  VAL_W-1:0] owed                                               [0:NUM_GROUPS-1];
  reg  [  VAL_W-1:0] quota_next                                         [0:NUM_GROUPS-1];
  reg  [  VAL_W-1:0] cap_next                                           [0:NUM_GROUPS-1];
  reg  [  VAL_W-1:0] level_count                                        [0:NUM_GROUPS-1];
  reg  [  VAL_W-1:0] take_res                                           [0:NUM_GROUPS-1];
  reg  [  VAL_W-1:0] rem_next                                           [0:NUM_GROUPS-1];
  reg  [  VAL_W-1:0] avail_next                                         [0:NUM_GROUPS-1];
  reg                capped_next                                        [0:NUM_GROUPS-1];
  reg  [  SUM_W-1:0] quota_sum_next;
  reg  [  SUM_W-1:0] avail_sum_next;
  reg  [  SUM_W-1:0] free_wide;
  wire [       31:0] level_index = {{(32 - LEVEL_W) {1'b0}}, level_reg};

  always @(*) begin
    quota_sum_next = {SUM_W{1'b0}};
    avail_sum_next = {SUM_W{1'b0}};
    free_wide = {{(SUM_W - SL_W - 1) {1'b0}}, free_count};
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      reserve_val[g] = {{(VAL_W - 9) {1'b0}}, reserve[g*9+:9]};
      reserve_met[g] = (reserve_val[g] < req_total_reg[g]) ? reserve_val[g] : req_total_reg[g];
      owed[g] = (reserve_met[g] > hold_total_reg[g]) ? reserve_met[g] - hold_total_reg[g] :
          {VAL_W{1'b0}};
      if (quantum_mode) begin
        quota_next[g] = reserve_met[g];
        cap_next[g] = (req_total_reg[g] > reserve_val[g] + reserve_met[g]) ?
            req_total_reg[g] - reserve_val[g] : reserve_met[g];
      end else begin
        quota_next[g] = (owed[g] < cand_total_reg[g]) ? owed[g] : cand_total_reg[g];
        cap_next[g]   = quota_next[g];
      end
      quota_sum_next = quota_sum_next + {{GROUP_W{1'b0}}, quota_reg[g]};

      level_count[g] = hist_reg[g*LEVEL_SLOTS+level_index];
      take_res[g] = (quota_left_reg[g] < level_count[g]) ? quota_left_reg[g] : level_count[g];
      rem_next[g] = level_count[g] - take_res[g];
      capped_next[g] = caps_reg && !(exempt_reg && (level_reg <= LAST_OVERDUE));
      avail_next[g] = (capped_next[g] && (cap_left_reg[g] < rem_next[g])) ? cap_left_reg[g] :
          rem_next[g];
      avail_sum_next = avail_sum_next + {{GROUP_W{1'b0}}, avail_reg[g]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= STATE_IDLE;
      level_reg     <= {LEVEL_W{1'b0}};
      done_reg      <= 1'b0;
      cut_valid_reg <= 1'b0;
      caps_reg      <= 1'b0;
      exempt_reg    <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            state_reg <= STATE_QUOTA;
          end
        end

        // Quotas and caps of every group
        STATE_QUOTA: begin
          for (g = 0; g < NUM_GROUPS; g = g + 1) begin
            quota_reg[g] <= quota_next[g];
            cap_reg[g]   <= cap_next[g];
          end
          state_reg <= STATE_SUM;
        end

        STATE_SUM: begin
          quota_sum_reg <= quota_sum_next;
          state_reg     <= STATE_INIT;
        end

        // General count and the mode of the walk
        STATE_INIT: begin
          if (quantum_mode) begin
            general_left_reg <= ({{GROUP_W{1'b0}}, SLOTS} > quota_sum_reg) ?
                SLOTS - quota_sum_reg[VAL_W-1:0] : {VAL_W{1'b0}};
            caps_reg <= urgent_wait_reg && (req_all_reg > SLOTS);
            exempt_reg <= 1'b1;
            for (g = 0; g < NUM_GROUPS; g = g + 1) begin
              quota_left_reg[g] <= quota_reg[g];
              cap_left_reg[g]   <= cap_reg[g] - quota_reg[g];
            end
          end else if (free_wide >= quota_sum_reg) begin
            general_left_reg <= free_wide[VAL_W-1:0] - quota_sum_reg[VAL_W-1:0];
            caps_reg <= 1'b0;
            exempt_reg <= 1'b0;
            for (g = 0; g < NUM_GROUPS; g = g + 1) begin
              quota_left_reg[g] <= quota_reg[g];
              cap_left_reg[g]   <= {VAL_W{1'b0}};
            end
          end else begin
            general_left_reg <= free_wide[VAL_W-1:0];
            caps_reg <= 1'b1;
            exempt_reg <= 1'b0;
            for (g = 0; g < NUM_GROUPS; g = g + 1) begin
              quota_left_reg[g] <= {VAL_W{1'b0}};
              cap_left_reg[g]   <= cap_reg[g];
            end
          end
          for (g = 0; g < NUM_GROUPS; g = g + 1) begin
            res_valid_reg[g] <= 1'b0;
            res_level_reg[g] <= LEVEL_ALL;
            res_count_reg[g] <= {VAL_W{1'b0}};
            gen_level_reg[g] <= LEVEL_ALL;
            gen_count_reg[g] <= {VAL_W{1'b0}};
          end
          cut_valid_reg <= 1'b0;
          cut_level_reg <= {LEVEL_W{1'b0}};
          cut_count_reg <= {VAL_W{1'b0}};
          level_reg     <= {LEVEL_W{1'b0}};
          state_reg     <= STATE_SPLIT;
        end

        // Reserved picks and the remainder at this level
        STATE_SPLIT: begin
          if (level_reg == {LEVEL_W{1'b0}} && general_left_reg == {VAL_W{1'b0}}) begin
            cut_valid_reg <= 1'b1;
            for (g = 0; g < NUM_GROUPS; g = g + 1) begin
              gen_level_reg[g] <= {LEVEL_W{1'b0}};
            end
          end
          for (g = 0; g < NUM_GROUPS; g = g + 1) begin
            if (quota_left_reg[g] != {VAL_W{1'b0}} && quota_left_reg[g] <= level_count[g]) begin
              res_valid_reg[g] <= 1'b1;
              res_level_reg[g] <= level_reg;
              res_count_reg[g] <= quota_left_reg[g];
            end
            quota_left_reg[g] <= quota_left_reg[g] - take_res[g];
            rem_reg[g]        <= rem_next[g];
            avail_reg[g]      <= avail_next[g];
            capped_reg[g]     <= capped_next[g];
          end
          state_reg <= STATE_TOTAL;
        end

        STATE_TOTAL: begin
          avail_sum_reg <= avail_sum_next;
          state_reg     <= STATE_CUT;
        end

        // General picks at this level
        STATE_CUT: begin
          if (!cut_valid_reg) begin
            if (avail_sum_reg >= {{GROUP_W{1'b0}}, general_left_reg}) begin
              cut_valid_reg    <= 1'b1;
              cut_level_reg    <= level_reg;
              cut_count_reg    <= general_left_reg;
              general_left_reg <= {VAL_W{1'b0}};
              for (g = 0; g < NUM_GROUPS; g = g + 1) begin
                if (gen_level_reg[g] == LEVEL_ALL) begin
                  gen_level_reg[g] <= level_reg;
                  gen_count_reg[g] <= avail_reg[g];
                end
              end
            end else begin
              general_left_reg <= general_left_reg - avail_sum_reg[VAL_W-1:0];
              for (g = 0; g < NUM_GROUPS; g = g + 1) begin
                if (capped_reg[g] && avail_reg[g] < rem_reg[g] && gen_level_reg[g] == LEVEL_ALL)
                begin
                  gen_level_reg[g] <= level_reg;
                  gen_count_reg[g] <= avail_reg[g];
                end
              end
            end
          end
          for (g = 0; g < NUM_GROUPS; g = g + 1) begin
            cap_left_reg[g] <= (cap_left_reg[g] > avail_reg[g]) ? cap_left_reg[g] - avail_reg[g] :
                {VAL_W{1'b0}};
          end
          if (level_reg == LAST_LEVEL) begin
            state_reg <= STATE_DONE;
          end else begin
            level_reg <= level_reg + 1'b1;
            state_reg <= STATE_SPLIT;
          end
        end

        STATE_DONE: begin
          done_reg  <= 1'b1;
          state_reg <= STATE_IDLE;
        end

        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  genvar gi;
  generate
    for (gi = 0; gi < NUM_GROUPS; gi = gi + 1) begin : g_out
      assign reserved_valid[gi]                  = res_valid_reg[gi];
      assign reserved_level[gi*LEVEL_W+:LEVEL_W] = res_level_reg[gi];
      assign reserved_count[gi*VAL_W+:VAL_W]     = res_count_reg[gi];
      assign general_level[gi*LEVEL_W+:LEVEL_W]  = gen_level_reg[gi];
      assign general_count[gi*VAL_W+:VAL_W]      = gen_count_reg[gi];
    end
  endgenerate

  assign cut_valid = cut_valid_reg;
  assign cut_level = cut_level_reg;
  assign cut_count = cut_count_reg;
  assign done      = done_reg;

endmodule
