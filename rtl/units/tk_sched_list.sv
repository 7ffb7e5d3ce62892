// Scheduler trigger checks and list sequence

module tk_sched_list
  import tk_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             flush,
  input  logic [CYCLE_W-1:0]               now,
  input  logic [CARRIERS-1:0]              region_seen,
  input  logic [CARRIERS-1:0][CYCLE_W-1:0] region_cycle,
  input  logic [CARRIERS-1:0][31:0]        region_count,
  input  tk_carrier_cfg_t [CARRIERS-1:0]   regs_all_cfg,
  input  logic [CARRIERS-1:0][7:0]         regs_sched_attempt_count,
  output logic [CARRIERS-1:0]              sched_regs_expanding,
  output logic [CARRIERS-1:0]              sched_regs_in_flight,
  input  logic                             llrbuf_sched_trigger_valid,
  input  logic [CARRIER_W-1:0]             llrbuf_sched_trigger_carrier,
  input  logic                             llrbuf_sched_trigger_bank,
  input  logic [1:0]                       llrbuf_sched_trigger_window_base,
  input  logic [2:0]                       llrbuf_sched_trigger_window_count,
  output logic                             sched_out_ctx_valid,
  output logic [CARRIER_W-1:0]             sched_out_ctx_carrier,
  output tk_list_ctx_t                     sched_out_ctx,
  output logic                             list_expand_idle,
  output logic                             list_expand_load,
  output logic                             list_expand_walk,
  output logic                             list_expand_abort,
  output logic                             list_expand_unpin,
  output logic [CARRIER_W-1:0]             list_expand_carrier,
  output logic                             list_expand_bank,
  output logic [1:0]                       list_expand_window_base,
  output logic [2:0]                       list_expand_window_count,
  input  logic                             expand_list_walk_done,
  input  logic                             expand_list_drained,
  input  logic [ATTEMPT_W:0]               expand_list_attempt_count,
  input  logic [ATTEMPT_W:0]               expand_list_valid_count,
  input  logic [ATTEMPT_MAX-1:0]           expand_list_valid_map,
  input  logic                             expand_list_pinned,
  input  tk_mode_e                         expand_list_mode,
  input  tk_carrier_cfg_t                  expand_list_cfg,
  input  logic [CARRIERS-1:0]              release_list_busy,
  input  logic                             release_list_window_hit,
  output logic                             list_release_probe_valid,
  output logic [CYCLE_W-1:0]               list_release_probe_start,
  output logic [CYCLE_W-1:0]               list_release_probe_end,
  output logic                             list_release_take_valid,
  output logic [CARRIER_W-1:0]             list_release_take_carrier,
  output logic [CYCLE_W-1:0]               list_release_take_start,
  output logic [CYCLE_W-1:0]               list_release_take_end,
  output logic [CYCLE_W-1:0]               list_release_take_first_end,
  output logic [ATTEMPT_W:0]               list_release_take_count,
  output logic [CARRIERS-1:0]              list_release_cut,
  output logic                             list_plan_start,
  output logic                             list_plan_abort,
  output logic [ATTEMPT_W:0]               list_plan_count,
  output logic [ATTEMPT_MAX-1:0]           list_plan_valid_map,
  output logic [CYCLE_W-1:0]               list_plan_deadline,
  output logic [CARRIER_W-1:0]             list_plan_carrier,
  output logic                             list_plan_commit,
  input  logic                             plan_list_done,
  input  logic                             plan_list_miss,
  input  logic [ATTEMPT_MAX-1:0]           plan_list_core_map,
  output logic                             list_dispatch_admit,
  output logic [CARRIER_W-1:0]             list_dispatch_carrier,
  output logic [ATTEMPT_MAX-1:0]           list_dispatch_valid_map,
  output logic [ATTEMPT_W:0]               list_dispatch_count,
  output logic [ATTEMPT_MAX-1:0]           list_dispatch_core_map,
  output tk_list_ctx_t                     list_dispatch_ctx,
  output logic                             list_dispatch_bank,
  output logic                             list_check_reject_valid,
  output logic [CARRIER_W-1:0]             list_check_reject_carrier,
  output tk_reason_e                       list_check_reject_reason,
  output logic [CYCLE_W-1:0]               list_check_reject_base,
  output logic [31:0]                      list_check_reject_timestamp,
  output logic [1:0]                       list_check_reject_list_log,
  output logic [CARRIERS-1:0]              list_reject_valid,
  output tk_reason_e [CARRIERS-1:0]        list_reject_reason,
  output logic [CARRIERS-1:0][31:0]        list_reject_timestamp,
  output logic [CARRIERS-1:0][1:0]         list_reject_list_log,
  output logic [CARRIERS*BANKS-1:0]        list_top_done_mask
);

  localparam int unsigned CheckStages = TRIGGER_CHECK - 2;
  localparam logic [CYCLE_W-1:0] ArriveToCheck = CheckStages - 1;
  localparam logic [CYCLE_W-1:0] AdmitLead = ADMIT_LEAD;
  localparam logic [CYCLE_W-1:0] RejectLatency = REJECT_LATENCY;
  localparam logic [CYCLE_W-1:0] RecordCycles = RECORD_BEATS;
  localparam int unsigned LengthW = 11;
  localparam int unsigned PadCycles = 3;

  function automatic logic is_before(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    return $signed(a - b) < 0;
  endfunction

  // Trigger on its way to the check, and a list that passed it
  typedef struct packed {
    logic [CARRIER_W-1:0] carrier;
    logic bank;
    logic seen;
    logic late;
    logic lead_next;
    logic empty;
    logic too_many;
    logic deadline_carry;
    logic [CYCLE_W-1:0] check;
    logic [CYCLE_W-1:0] cycle;
    logic [CYCLE_W-1:0] offset;
    logic [CYCLE_W-1:0] deadline;
    logic [CYCLE_W-1:0] lead;
    logic [CYCLE_W-1:0] lead_last;
    logic [CYCLE_W-1:0] reject_min;
    logic [CYCLE_W-1:0] window_end;
    logic [CYCLE_W-1:0] first_end;
    logic [7:0] count;
    logic [LengthW-1:0] length;
    logic [31:0] timestamp;
    logic [1:0] list_log;
    logic [1:0] window_base;
    logic [2:0] window_count;
  } trigger_t;

  typedef struct packed {
    logic bank;
    logic [CYCLE_W-1:0] deadline;
    logic [CYCLE_W-1:0] lead_last;
    logic [31:0] timestamp;
    logic [1:0] list_log;
    logic [1:0] window_base;
    logic [2:0] window_count;
  } slot_t;

  typedef enum logic [2:0] {
    LIST_IDLE,
    LIST_LOAD,
    LIST_EXPAND,
    LIST_DRAIN,
    LIST_PLAN,
    LIST_RESULT,
    LIST_DROP,
    LIST_UNPIN
  } list_state_e;

  // Take the trigger with its carrier's offset and region slot
  logic [CheckStages-1:0] stage_valid_q;
  trigger_t [CheckStages-1:0] stage_q;
  tk_carrier_cfg_t arrive_cfg;
  trigger_t arrive;

  assign arrive_cfg = regs_all_cfg[llrbuf_sched_trigger_carrier];

  always_comb begin
    arrive = '0;
    arrive.carrier = llrbuf_sched_trigger_carrier;
    arrive.bank = llrbuf_sched_trigger_bank;
    arrive.seen = region_seen[llrbuf_sched_trigger_carrier];
    arrive.check = now + ArriveToCheck + 1'b1;
    arrive.cycle = region_cycle[llrbuf_sched_trigger_carrier];
    arrive.offset = arrive_cfg.deadline_offset;
    arrive.timestamp = arrive.seen ? region_count[llrbuf_sched_trigger_carrier] : 32'd0;
    arrive.list_log = arrive_cfg.list_log;
    arrive.window_base = llrbuf_sched_trigger_window_base;
    arrive.window_count = llrbuf_sched_trigger_window_count;
  end

  // Form the deadline, the lead cycle, the release window and the earliest release of a
  // rejection record over the stages, one 32-bit sum or compare per path and stage and the
  // deadline in two halves. The attempt count is taken in the stage after the arrival, which is
  // safe because the carrier's swap is held from its region's first beat.
  localparam int unsigned HalfW = CYCLE_W / 2;

  trigger_t [CheckStages-1:0] stage_next;
  logic [7:0] count_arrive;
  logic [HalfW:0] deadline_low;

  assign count_arrive = regs_sched_attempt_count[stage_q[0].carrier];
  assign deadline_low = {1'b0, stage_q[0].cycle[HalfW-1:0]} + {1'b0, stage_q[0].offset[HalfW-1:0]};

  always_comb begin
    stage_next[0] = arrive;
    for (int i = 1; i < CheckStages; i++) begin
      stage_next[i] = stage_q[i-1];
    end
    stage_next[1].deadline[HalfW-1:0] = deadline_low[HalfW-1:0];
    stage_next[1].deadline_carry = deadline_low[HalfW];
    stage_next[1].reject_min = stage_q[0].check + RejectLatency;
    stage_next[1].count = count_arrive;
    stage_next[1].length = LengthW'({count_arrive, 2'b00}) + LengthW'(count_arrive);
    stage_next[2].deadline[CYCLE_W-1:HalfW] = stage_q[1].cycle[CYCLE_W-1:HalfW]
                                              + stage_q[1].offset[CYCLE_W-1:HalfW]
                                              + HalfW'(stage_q[1].deadline_carry);
    stage_next[3].lead = stage_q[2].deadline - AdmitLead;
    stage_next[3].window_end = stage_q[2].deadline + CYCLE_W'(stage_q[2].length);
    if (stage_q[2].seen && is_before(stage_q[2].reject_min, stage_q[2].deadline)) begin
      stage_next[3].reject_min = stage_q[2].deadline;
    end
    stage_next[4].lead_last = stage_q[3].lead - 1'b1;
    stage_next[4].first_end = stage_q[3].deadline + RecordCycles;
    stage_next[5].late = !is_before(stage_q[4].check, stage_q[4].lead);
    stage_next[5].lead_next = !is_before(stage_q[4].check, stage_q[4].lead_last);
    stage_next[5].empty = stage_q[4].count == '0;
    stage_next[5].too_many = stage_q[4].count > 8'(ATTEMPT_MAX);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else if (flush) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[CheckStages-2:0], llrbuf_sched_trigger_valid};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      if (llrbuf_sched_trigger_valid) begin
        stage_q[0] <= stage_next[0];
      end
      for (int i = 1; i < CheckStages; i++) begin
        if (stage_valid_q[i-1]) begin
          stage_q[i] <= stage_next[i];
        end
      end
    end
  end

  // Check the trigger, first rule first
  logic check_valid;
  trigger_t check;
  logic check_late;
  logic check_in_flight;
  tk_reason_e check_reason;
  logic check_pass;
  logic [CARRIERS-1:0] slot_valid_q;

  assign check_valid = stage_valid_q[CheckStages-1];
  assign check = stage_q[CheckStages-1];
  assign check_late = check.late;
  assign check_in_flight = release_list_busy[check.carrier];

  always_comb begin
    check_reason = REASON_NONE;
    if (!check.seen) begin
      check_reason = REJECT_NO_SLOT;
    end else if (check_in_flight) begin
      check_reason = REJECT_IN_FLIGHT;
    end else if (check_late) begin
      check_reason = REJECT_LATE_TRIGGER;
    end else if (check.empty) begin
      check_reason = REJECT_EMPTY;
    end else if (check.too_many) begin
      check_reason = REJECT_TOO_MANY;
    end else if (release_list_window_hit) begin
      check_reason = REJECT_WINDOW;
    end
  end

  assign check_pass = check_valid && check_reason == REASON_NONE;
  assign list_check_reject_valid = check_valid && check_reason != REASON_NONE;
  assign list_check_reject_carrier = check.carrier;
  assign list_check_reject_reason = check_reason;
  assign list_check_reject_base = check.reject_min;
  assign list_check_reject_timestamp = check.timestamp;
  assign list_check_reject_list_log = check.list_log;

  // Window of the next check, compared with the table a cycle ahead, and the window that a
  // passing list takes
  assign list_release_probe_valid = stage_valid_q[CheckStages-2];
  assign list_release_probe_start = stage_q[CheckStages-2].deadline;
  assign list_release_probe_end = stage_q[CheckStages-2].window_end;
  assign list_release_take_valid = check_pass;
  assign list_release_take_carrier = check.carrier;
  assign list_release_take_start = check.deadline;
  assign list_release_take_end = check.window_end;
  assign list_release_take_first_end = check.first_end;
  assign list_release_take_count = check.count[ATTEMPT_W:0];

  // Lists that passed their checks and are undecided, one per carrier, in check order
  slot_t [CARRIERS-1:0] slot_q;
  logic [CARRIERS-1:0] slot_lead_q;
  logic [CARRIERS-1:0][CARRIERS-1:0] slot_older_q;
  logic [CARRIERS-1:0] slot_pick;
  logic [CARRIERS-1:0] slot_clear;
  logic [CARRIERS-1:0] lead_reject;
  list_state_e state_q;
  logic [CARRIER_W-1:0] cur_q;
  slot_t cur;
  logic take;

  assign cur = slot_q[cur_q];

  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      slot_pick[c] = slot_valid_q[c] && !slot_lead_q[c];
      for (int d = 0; d < CARRIERS; d++) begin
        if (d != c && slot_valid_q[d] && slot_older_q[d][c]) begin
          slot_pick[c] = 1'b0;
        end
      end
    end
  end

  assign take = state_q == LIST_IDLE && slot_pick != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_lead_q <= '0;
      slot_older_q <= '0;
    end else if (flush) begin
      slot_valid_q <= '0;
      slot_lead_q <= '0;
      slot_older_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (check_pass && check.carrier == CARRIER_W'(c)) begin
          slot_valid_q[c] <= 1'b1;
          slot_lead_q[c] <= check.lead_next;
          for (int d = 0; d < CARRIERS; d++) begin
            if (d != c) begin
              slot_older_q[d][c] <= slot_valid_q[d] && !slot_clear[d];
              slot_older_q[c][d] <= 1'b0;
            end
          end
        end else begin
          if (slot_clear[c]) begin
            slot_valid_q[c] <= 1'b0;
          end
          slot_lead_q[c] <= slot_valid_q[c] && !is_before(now, slot_q[c].lead_last);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (check_pass && check.carrier == CARRIER_W'(c)) begin
          slot_q[c] <= '{
            bank: check.bank,
            deadline: check.deadline,
            lead_last: check.lead_last,
            timestamp: check.timestamp,
            list_log: check.list_log,
            window_base: check.window_base,
            window_count: check.window_count
          };
        end
      end
    end
  end

  // Sequence one list at a time through expansion and planning
  logic plan_admit;
  logic plan_outcome;
  logic cur_lead;
  logic cur_open;
  logic drain_to_plan;
  logic [1:0] pad_q;

  assign cur_open = state_q inside {LIST_LOAD, LIST_EXPAND, LIST_DRAIN, LIST_PLAN};
  assign cur_lead = cur_open && slot_valid_q[cur_q] && slot_lead_q[cur_q];
  assign plan_outcome = state_q == LIST_PLAN && plan_list_done && !cur_lead;

  assign plan_admit = plan_outcome && !plan_list_miss;
  assign drain_to_plan = state_q == LIST_DRAIN && pad_q == '0 && expand_list_drained && !cur_lead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LIST_IDLE;
      cur_q <= '0;
      pad_q <= '0;
    end else if (flush) begin
      state_q <= LIST_IDLE;
      pad_q <= '0;
    end else begin
      if (cur_lead) begin
        state_q <= LIST_DROP;
      end else begin
        case (state_q)
          LIST_IDLE: begin
            for (int c = 0; c < CARRIERS; c++) begin
              if (slot_pick[c]) begin
                cur_q <= CARRIER_W'(c);
              end
            end
            if (take) begin
              state_q <= LIST_LOAD;
            end
          end
          LIST_LOAD: begin
            state_q <= LIST_EXPAND;
          end
          LIST_EXPAND: begin
            pad_q <= 2'(PadCycles);
            if (expand_list_walk_done) begin
              state_q <= LIST_DRAIN;
            end
          end
          LIST_DRAIN: begin
            if (pad_q != '0) begin
              pad_q <= pad_q - 1'b1;
            end
            if (drain_to_plan) begin
              state_q <= LIST_PLAN;
            end
          end
          LIST_PLAN: begin
            if (plan_outcome) begin
              state_q <= plan_list_miss ? LIST_RESULT : LIST_IDLE;
            end
          end
          LIST_RESULT: begin
            state_q <= expand_list_pinned ? LIST_UNPIN : LIST_IDLE;
          end
          LIST_DROP: begin
            if (expand_list_drained) begin
              state_q <= LIST_UNPIN;
            end
          end
          LIST_UNPIN: begin
            if (!expand_list_pinned) begin
              state_q <= LIST_IDLE;
            end
          end
          default: begin
            state_q <= LIST_IDLE;
          end
        endcase
      end
    end
  end

  // Decisions of this cycle
  logic plan_reject;

  assign plan_reject = state_q == LIST_RESULT;

  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      lead_reject[c] = slot_valid_q[c] && slot_lead_q[c]
                       && !(plan_reject && cur_q == CARRIER_W'(c));
      slot_clear[c] = lead_reject[c]
                      || ((plan_admit || plan_reject) && cur_q == CARRIER_W'(c));
      list_reject_valid[c] = lead_reject[c] || (plan_reject && cur_q == CARRIER_W'(c));
      list_reject_reason[c] = lead_reject[c] ? REJECT_UNDECIDED : REJECT_DEADLINE;
      list_reject_timestamp[c] = slot_q[c].timestamp;
      list_reject_list_log[c] = slot_q[c].list_log;
    end
  end

  // Hold each carrier's swap from its trigger until its table walk has ended or its list has
  // been rejected. A carrier has at most one trigger per bank open.
  logic [CARRIERS-1:0][1:0] hold_q;
  logic [CARRIERS-1:0] walked_q;
  logic [CARRIERS-1:0][1:0] hold_drop;
  logic walk_end;

  assign walk_end = state_q == LIST_EXPAND && expand_list_walk_done && !cur_lead;

  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      hold_drop[c] = 2'(list_check_reject_valid && check.carrier == CARRIER_W'(c))
                     + 2'(lead_reject[c] && !walked_q[c])
                     + 2'(walk_end && cur_q == CARRIER_W'(c));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
      walked_q <= '0;
    end else if (flush) begin
      hold_q <= '0;
      walked_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        hold_q[c] <= hold_q[c] - hold_drop[c]
                     + 2'(llrbuf_sched_trigger_valid
                          && llrbuf_sched_trigger_carrier == CARRIER_W'(c));
        if (check_pass && check.carrier == CARRIER_W'(c)) begin
          walked_q[c] <= 1'b0;
        end else if (walk_end && cur_q == CARRIER_W'(c)) begin
          walked_q[c] <= 1'b1;
        end
      end
    end
  end

  // Count the triggers of each carrier still on their way to the check
  logic [CARRIERS-1:0][1:0] checking_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= '0;
    end else if (flush) begin
      checking_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        checking_q[c] <= checking_q[c]
            + 2'(llrbuf_sched_trigger_valid && llrbuf_sched_trigger_carrier == CARRIER_W'(c))
            - 2'(check_valid && check.carrier == CARRIER_W'(c));
      end
    end
  end

  for (genvar c = 0; c < CARRIERS; c++) begin : g_in_flight
    assign sched_regs_in_flight[c] = release_list_busy[c] || checking_q[c] != '0;
    assign sched_regs_expanding[c] = hold_q[c] != '0
                                     || (llrbuf_sched_trigger_valid
                                         && llrbuf_sched_trigger_carrier == CARRIER_W'(c));
  end

  // Expansion control
  assign list_expand_idle = state_q == LIST_IDLE;
  assign list_expand_load = state_q == LIST_LOAD && !cur_lead;
  assign list_expand_walk = state_q == LIST_EXPAND;
  assign list_expand_abort = cur_lead;
  assign list_expand_unpin = state_q == LIST_UNPIN;
  assign list_expand_carrier = cur_q;
  assign list_expand_bank = cur.bank;
  assign list_expand_window_base = cur.window_base;
  assign list_expand_window_count = cur.window_count;

  // Planner, and the part of a rejected list's window that it gives back
  assign list_plan_start = drain_to_plan;
  assign list_plan_abort = cur_lead;
  assign list_plan_count = expand_list_valid_count;
  assign list_plan_valid_map = expand_list_valid_map;
  assign list_plan_deadline = cur.deadline;
  assign list_plan_carrier = cur_q;
  assign list_plan_commit = plan_admit;
  assign list_release_cut = list_reject_valid;

  // List context
  tk_list_ctx_t ctx;

  assign ctx = '{
    mode: expand_list_mode,
    list_log: expand_list_cfg.list_log,
    early_term: expand_list_cfg.early_term,
    deadline: cur.deadline,
    threshold: expand_list_cfg.threshold,
    rnti_enable: expand_list_cfg.rnti_enable,
    rnti: expand_list_cfg.rnti,
    timestamp: cur.timestamp,
    attempt_count: expand_list_attempt_count,
    window_base: cur.window_base,
    window_count: cur.window_count
  };

  assign list_dispatch_admit = plan_admit && expand_list_valid_count != '0;
  assign list_dispatch_carrier = cur_q;
  assign list_dispatch_valid_map = expand_list_valid_map;
  assign list_dispatch_count = expand_list_valid_count;
  assign list_dispatch_core_map = plan_list_core_map;
  assign list_dispatch_ctx = ctx;
  assign list_dispatch_bank = cur.bank;

  // Context to tk_out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_out_ctx_valid <= 1'b0;
    end else if (flush) begin
      sched_out_ctx_valid <= 1'b0;
    end else begin
      sched_out_ctx_valid <= plan_admit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_out_ctx_carrier <= '0;
      sched_out_ctx <= '0;
    end else if (plan_admit) begin
      sched_out_ctx_carrier <= cur_q;
      sched_out_ctx <= ctx;
    end
  end

  // List-done of every list that needs no read, taken by the merge in tk_sched_base
  always_comb begin
    list_top_done_mask = '0;
    if (list_check_reject_valid) begin
      list_top_done_mask[{check.carrier, check.bank}] = 1'b1;
    end
    for (int c = 0; c < CARRIERS; c++) begin
      if (list_reject_valid[c]) begin
        list_top_done_mask[{CARRIER_W'(c), slot_q[c].bank}] = 1'b1;
      end
    end
    if (plan_admit && expand_list_valid_count == '0) begin
      list_top_done_mask[{cur_q, cur.bank}] = 1'b1;
    end
  end

  // Fields read elsewhere or not at all
  logic unused_fields;

  assign unused_fields = ^{expand_list_cfg.enable, expand_list_cfg.mode,
                           expand_list_cfg.window_base, expand_list_cfg.window_count,
                           expand_list_cfg.deadline_offset, expand_list_cfg.sizes,
                           arrive_cfg.enable, arrive_cfg.mode, arrive_cfg.early_term,
                           arrive_cfg.window_base, arrive_cfg.window_count,
                           arrive_cfg.threshold, arrive_cfg.sizes, arrive_cfg.rnti_enable,
                           arrive_cfg.rnti, check.cycle, check.offset, check.lead, check.check,
                           check.deadline_carry, check.count[7:ATTEMPT_W+1], check.length,
                           cur.lead_last, cur.list_log};

endmodule : tk_sched_list
