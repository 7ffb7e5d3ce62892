// Scheduler planning and stored resource times

module tk_sched_plan
  import tk_pkg::*;
(
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         flush,
  input  logic [CYCLE_W-1:0]           now,
  input  logic                         list_plan_start,
  input  logic                         list_plan_abort,
  input  logic [ATTEMPT_W:0]           list_plan_count,
  input  logic [ATTEMPT_MAX-1:0]       list_plan_valid_map,
  input  logic [CYCLE_W-1:0]           list_plan_deadline,
  input  logic [CARRIER_W-1:0]         list_plan_carrier,
  input  logic                         list_plan_commit,
  output logic                         plan_list_done,
  output logic                         plan_list_miss,
  output logic [ATTEMPT_MAX-1:0]       plan_list_core_map,
  output logic                         plan_mem_req,
  output logic [STORE_ADDR_W-1:0]      plan_mem_addr,
  input  tk_attempt_t                  mem_plan_attempt,
  input  logic                         mem_plan_pinned,
  input  logic [3:0]                   mem_plan_code_log,
  output logic                         plan_check_valid,
  output logic [CARRIER_W-1:0]         plan_check_carrier,
  output logic [ATTEMPT_W-1:0]         plan_check_attempt,
  output logic [CYCLE_W-1:0]           plan_check_start,
  output logic                         plan_check_core
);

  // Plan from DISPATCH_LEAD past the commit, which follows PLAN_INIT by a fixed count
  localparam int unsigned InitToCommit = 4;
  localparam logic [CYCLE_W-1:0] PlanAhead = InitToCommit + DISPATCH_LEAD;
  localparam int unsigned PlanShift = $clog2(PLAN_CYCLES_PER_ATTEMPT);
  localparam logic [CYCLE_W-1:0] ResultLatency = RESULT_LATENCY;
  localparam int unsigned CostW = 9;
  localparam logic [CostW-1:0] SetLoadCost = CostW'(SET_LOAD_CYCLES);
  localparam logic [CostW-1:0] SetFullCost = CostW'(SET_GEN_CYCLES + SET_LOAD_CYCLES);
  localparam logic [CostW-1:0] FillCost = CostW'(RREC_FILL_LATENCY);

  // Resource slots
  localparam int unsigned CoreFree0 = 0;
  localparam int unsigned CoreFree1 = 1;
  localparam int unsigned RrecFree = 2;
  localparam int unsigned SetFree = 3;
  localparam int unsigned CoreStarted0 = 4;
  localparam int unsigned CoreStarted1 = 5;
  localparam int unsigned Resources = 6;

  typedef enum logic [3:0] {
    PLAN_IDLE,
    PLAN_INIT,
    PLAN_RESOLVE,
    PLAN_S0,
    PLAN_S1,
    PLAN_S2,
    PLAN_S3,
    PLAN_FINAL,
    PLAN_DONE
  } plan_state_e;

  function automatic logic is_before(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    return $signed(a - b) < 0;
  endfunction

  function automatic logic [CYCLE_W-1:0] later(input logic [CYCLE_W-1:0] a,
                                               input logic [CYCLE_W-1:0] b);
    return is_before(a, b) ? b : a;
  endfunction

  function automatic logic [ATTEMPT_W-1:0] first_index(input logic [ATTEMPT_MAX-1:0] map);
    logic [ATTEMPT_W-1:0] index;
    index = '0;
    for (int a = ATTEMPT_MAX - 1; a >= 0; a--) begin
      if (map[a]) begin
        index = ATTEMPT_W'(a);
      end
    end
    return index;
  endfunction

  plan_state_e state_q;
  logic [CARRIER_W-1:0] carrier_q;
  logic [ATTEMPT_W:0] count_q;
  logic [ATTEMPT_MAX-1:0] remain_q;
  logic [CYCLE_W-1:0] deadline_q;
  logic [CYCLE_W-1:0] plan_now_q;
  logic [CYCLE_W-1:0] limit_q;
  logic [ATTEMPT_W-1:0] index_q;
  logic [ATTEMPT_W-1:0] next_index;

  // Committed times and their busy flags
  logic [Resources-1:0][CYCLE_W-1:0] time_q;
  logic [Resources-1:0] busy_q;

  // Recurrence state
  logic [CYCLE_W-1:0] core_free_q[2];
  logic [CYCLE_W-1:0] core_started_q[2];
  logic [CYCLE_W-1:0] rrec_free_q;
  logic [CYCLE_W-1:0] set_free_q;

  // Attempt pipeline
  logic [COST_W-1:0] length_q;
  logic [COST_W:0] length_turn_q;
  logic [CostW-1:0] rrec_cost_q;
  logic [CostW-1:0] set_cost_q;
  logic core_q;
  logic [CYCLE_W-1:0] rrec_base_q;
  logic [CYCLE_W-1:0] set_base_q;
  logic [CYCLE_W-1:0] core_ready_q;
  logic [CYCLE_W-1:0] rrec_end_q;
  logic [CYCLE_W-1:0] set_end_q;
  logic [CYCLE_W-1:0] start_q;
  logic [CYCLE_W-1:0] end_q;
  logic end_check_q;
  logic miss_q;
  logic [ATTEMPT_MAX-1:0] core_map_q;

  // Rate-recovery cost 7 AL + N / 16 + 4
  logic [CostW-1:0] read_al;
  logic [CostW-1:0] read_rrec_cost;

  assign read_al = CostW'(al_cces(mem_plan_attempt.al_code));
  assign read_rrec_cost = (read_al << 3) - read_al
                          + (CostW'(1) << (mem_plan_code_log - 4'd4)) + FillCost;

  // Choose the core with the earlier free time, core 0 on a tie
  logic pick_one;

  assign pick_one = is_before(core_free_q[1], core_free_q[0]);
  assign next_index = first_index(remain_q);
  assign plan_mem_req = (state_q == PLAN_RESOLVE || state_q == PLAN_S3) && remain_q != '0;
  assign plan_mem_addr = {carrier_q, 5'd0} + {1'b0, carrier_q, 4'd0} + {2'b0, next_index};

  // Sequence and miss flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PLAN_IDLE;
      remain_q <= '0;
      end_check_q <= 1'b0;
      miss_q <= 1'b0;
    end else if (flush || list_plan_abort) begin
      state_q <= PLAN_IDLE;
      remain_q <= '0;
      end_check_q <= 1'b0;
      miss_q <= 1'b0;
    end else begin
      end_check_q <= state_q == PLAN_S3;
      if (end_check_q && is_before(limit_q, end_q)) begin
        miss_q <= 1'b1;
      end
      case (state_q)
        PLAN_IDLE: begin
          remain_q <= list_plan_valid_map;
          if (list_plan_start) begin
            miss_q <= 1'b0;
            state_q <= PLAN_INIT;
          end
        end
        PLAN_INIT: begin
          state_q <= PLAN_RESOLVE;
        end
        PLAN_RESOLVE: begin
          state_q <= remain_q != '0 ? PLAN_S0 : PLAN_FINAL;
        end
        PLAN_S0: begin
          remain_q[index_q] <= 1'b0;
          state_q <= PLAN_S1;
        end
        PLAN_S1: begin
          state_q <= PLAN_S2;
        end
        PLAN_S2: begin
          state_q <= PLAN_S3;
        end
        PLAN_S3: begin
          state_q <= remain_q != '0 ? PLAN_S0 : PLAN_FINAL;
        end
        PLAN_FINAL: begin
          state_q <= PLAN_DONE;
        end
        PLAN_DONE: begin
          state_q <= PLAN_IDLE;
        end
        default: begin
          state_q <= PLAN_IDLE;
        end
      endcase
    end
  end

  // Recurrence, one attempt every four cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_q <= '0;
      count_q <= '0;
      deadline_q <= '0;
      plan_now_q <= '0;
      limit_q <= '0;
      index_q <= '0;
      core_free_q <= '{default: '0};
      core_started_q <= '{default: '0};
      rrec_free_q <= '0;
      set_free_q <= '0;
      length_q <= '0;
      length_turn_q <= '0;
      rrec_cost_q <= '0;
      set_cost_q <= '0;
      core_q <= 1'b0;
      rrec_base_q <= '0;
      set_base_q <= '0;
      core_ready_q <= '0;
      rrec_end_q <= '0;
      set_end_q <= '0;
      start_q <= '0;
      end_q <= '0;
      core_map_q <= '0;
    end else begin
      case (state_q)
        // Load the list's fields in every idle cycle, which keeps the wide enables off the
        // path from the expansion's drain flag to the planner start.
        PLAN_IDLE: begin
          carrier_q <= list_plan_carrier;
          count_q <= list_plan_count;
          deadline_q <= list_plan_deadline;
          core_map_q <= '0;
        end
        PLAN_INIT: begin
          plan_now_q <= now + (CYCLE_W'(count_q) << PlanShift) + PlanAhead;
          limit_q <= deadline_q - ResultLatency;
        end
        PLAN_RESOLVE: begin
          core_free_q[0] <= busy_q[CoreFree0] ? later(time_q[CoreFree0], plan_now_q)
                            : plan_now_q;
          core_free_q[1] <= busy_q[CoreFree1] ? later(time_q[CoreFree1], plan_now_q)
                            : plan_now_q;
          rrec_free_q <= busy_q[RrecFree] ? later(time_q[RrecFree], plan_now_q) : plan_now_q;
          set_free_q <= busy_q[SetFree] ? later(time_q[SetFree], plan_now_q) : plan_now_q;
          core_started_q[0] <= busy_q[CoreStarted0] ? later(time_q[CoreStarted0], plan_now_q)
                               : plan_now_q;
          core_started_q[1] <= busy_q[CoreStarted1] ? later(time_q[CoreStarted1], plan_now_q)
                               : plan_now_q;
          index_q <= next_index;
        end
        PLAN_S0: begin
          length_q <= mem_plan_attempt.predicted;
          length_turn_q <= {1'b0, mem_plan_attempt.predicted} + (COST_W + 1)'(CORE_TURNAROUND);
          rrec_cost_q <= read_rrec_cost;
          set_cost_q <= mem_plan_pinned ? SetLoadCost : SetFullCost;
          core_q <= pick_one;
          rrec_base_q <= pick_one ? later(rrec_free_q, core_started_q[1])
                         : later(rrec_free_q, core_started_q[0]);
          set_base_q <= pick_one ? later(set_free_q, core_started_q[1])
                        : later(set_free_q, core_started_q[0]);
        end
        PLAN_S1: begin
          rrec_end_q <= rrec_base_q + CYCLE_W'(rrec_cost_q);
          set_end_q <= set_base_q + CYCLE_W'(set_cost_q);
          core_ready_q <= core_free_q[core_q];
        end
        PLAN_S2: begin
          start_q <= later(later(core_ready_q, rrec_end_q), set_end_q);
        end
        PLAN_S3: begin
          end_q <= start_q + CYCLE_W'(length_q);
          core_free_q[core_q] <= start_q + CYCLE_W'(length_turn_q);
          core_started_q[core_q] <= start_q;
          rrec_free_q <= rrec_end_q;
          set_free_q <= set_end_q;
          core_map_q[index_q] <= core_q;
          index_q <= next_index;
        end
        default: begin
        end
      endcase
    end
  end

  assign plan_list_done = state_q == PLAN_DONE;
  assign plan_list_miss = miss_q;
  assign plan_list_core_map = core_map_q;

  // Stored times, cleared when the counter reaches them
  logic commit_times;

  assign commit_times = list_plan_commit && count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= '0;
      busy_q <= '0;
    end else if (flush) begin
      time_q <= '0;
      busy_q <= '0;
    end else if (commit_times) begin
      time_q[CoreFree0] <= core_free_q[0];
      time_q[CoreFree1] <= core_free_q[1];
      time_q[RrecFree] <= rrec_free_q;
      time_q[SetFree] <= set_free_q;
      time_q[CoreStarted0] <= core_started_q[0];
      time_q[CoreStarted1] <= core_started_q[1];
      busy_q <= '1;
    end else begin
      for (int r = 0; r < Resources; r++) begin
        if (busy_q[r] && time_q[r] == now) begin
          busy_q[r] <= 1'b0;
        end
      end
    end
  end

  // Planned starts for the checker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_check_valid <= 1'b0;
      plan_check_carrier <= '0;
      plan_check_attempt <= '0;
      plan_check_start <= '0;
      plan_check_core <= 1'b0;
    end else if (flush) begin
      plan_check_valid <= 1'b0;
    end else begin
      plan_check_valid <= state_q == PLAN_S3;
      if (state_q == PLAN_S3) begin
        plan_check_carrier <= carrier_q;
        plan_check_attempt <= index_q;
        plan_check_start <= start_q;
        plan_check_core <= core_q;
      end
    end
  end

  // Fields read elsewhere
  logic unused_fields;

  assign unused_fields = ^{mem_plan_attempt.cand_index, mem_plan_attempt.size_index,
                           mem_plan_attempt.first_cce, mem_plan_attempt.payload_size,
                           mem_plan_attempt.rnti_mask, mem_plan_attempt.invalid_reason};

endmodule : tk_sched_plan
