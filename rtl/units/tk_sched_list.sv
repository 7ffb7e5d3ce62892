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
  output logic [CARRIERS-1:0]              sched_regs_expanding,
  output logic [CARRIERS-1:0]              sched_regs_in_flight,
  output logic [CARRIERS-1:0]              sched_regs_reject,
  input  logic                             llrbuf_sched_trigger_valid,
  input  logic [CARRIER_W-1:0]             llrbuf_sched_trigger_carrier,
  input  logic                             llrbuf_sched_trigger_bank,
  input  logic [1:0]                       llrbuf_sched_trigger_window_base,
  input  logic [2:0]                       llrbuf_sched_trigger_window_count,
  output logic                             sched_out_ctx_valid,
  output logic [CARRIER_W-1:0]             sched_out_ctx_carrier,
  output tk_list_ctx_t                     sched_out_ctx,
  output logic                             sched_out_reject_valid,
  output logic [CARRIER_W-1:0]             sched_out_reject_carrier,
  output tk_reason_e                       sched_out_reject_reason,
  output logic [31:0]                      sched_out_reject_timestamp,
  output logic [1:0]                       sched_out_reject_list_log,
  output logic                             list_expand_idle,
  output logic                             list_expand_load,
  output logic                             list_expand_walk,
  output logic                             list_expand_unpin,
  output logic [CARRIER_W-1:0]             list_expand_carrier,
  output logic                             list_expand_bank,
  output logic [1:0]                       list_expand_window_base,
  output logic [2:0]                       list_expand_window_count,
  input  logic                             expand_list_walk_done,
  input  logic                             expand_list_drained,
  input  logic                             expand_list_too_many,
  input  logic [ATTEMPT_W:0]               expand_list_attempt_count,
  input  logic [ATTEMPT_W:0]               expand_list_valid_count,
  input  logic [ATTEMPT_MAX-1:0]           expand_list_valid_map,
  input  logic                             expand_list_pinned,
  input  tk_mode_e                         expand_list_mode,
  input  tk_carrier_cfg_t                  expand_list_cfg,
  input  logic [CARRIERS-1:0]              release_list_busy,
  input  logic [CARRIERS-1:0]              release_list_reject_waiting,
  input  logic [CARRIERS-1:0]              release_list_reject_held,
  input  logic                             release_list_overlap,
  input  logic                             release_list_gap_done,
  output logic                             list_release_query_valid,
  output logic [CYCLE_W-1:0]               list_release_query_deadline,
  output logic [ATTEMPT_W:0]               list_release_query_count,
  output logic                             list_release_gap_valid,
  output logic [CYCLE_W-1:0]               list_release_gap_deadline,
  output logic                             list_release_gap_seen,
  output logic                             list_release_insert_list,
  output logic                             list_release_insert_reject,
  output logic [CARRIER_W-1:0]             list_release_carrier,
  output logic                             list_plan_start,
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
  output logic                             list_top_done_valid,
  output logic [CARRIER_W-1:0]             list_top_done_carrier,
  output logic                             list_top_done_bank
);

  localparam int unsigned TrigDepth = 2 * CARRIERS;
  localparam int unsigned TrigPtrW = $clog2(TrigDepth);
  localparam logic [CYCLE_W-1:0] ReleaseLead = RELEASE_LEAD;
  localparam int unsigned HalfW = CYCLE_W / 2;

  // Queued trigger, checked on arrival
  typedef struct packed {
    logic [CARRIER_W-1:0] carrier;
    logic bank;
    logic [CYCLE_W-1:0] deadline;
    logic [31:0] timestamp;
    logic [1:0] list_log;
    logic [1:0] window_base;
    logic [2:0] window_count;
    logic seen;
    tk_reason_e reason;
  } trigger_t;

  typedef enum logic [3:0] {
    LIST_IDLE,
    LIST_LOAD,
    LIST_EXPAND,
    LIST_DRAIN,
    LIST_PLAN,
    LIST_REJECT,
    LIST_GAP,
    LIST_NOTIFY,
    LIST_UNPIN
  } list_state_e;

  list_state_e state_q;
  trigger_t cur_q;
  tk_reason_e reason_q;
  logic gap_used_q;
  logic [CARRIERS-1:0][1:0] queued_q;

  // Keep the release lead ahead of the counter
  logic [CYCLE_W-1:0] lead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q <= ReleaseLead;
    end else begin
      lead_q <= now + ReleaseLead + 1'b1;
    end
  end

  // Register the trigger with its carrier's offset and region slot
  logic arrive_valid_q;
  logic [CARRIER_W-1:0] arrive_carrier_q;
  logic arrive_bank_q;
  logic [CYCLE_W-1:0] arrive_offset_q;
  logic [CYCLE_W-1:0] arrive_cycle_q;
  logic [CYCLE_W-1:0] arrive_lead_q;
  logic [31:0] arrive_timestamp_q;
  logic [1:0] arrive_list_log_q;
  logic [1:0] arrive_window_base_q;
  logic [2:0] arrive_window_count_q;
  logic arrive_seen_q;
  tk_carrier_cfg_t arrive_cfg;
  logic arrive_region_seen;

  assign arrive_cfg = regs_all_cfg[llrbuf_sched_trigger_carrier];
  assign arrive_region_seen = region_seen[llrbuf_sched_trigger_carrier];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_valid_q <= 1'b0;
    end else if (flush) begin
      arrive_valid_q <= 1'b0;
    end else begin
      arrive_valid_q <= llrbuf_sched_trigger_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_carrier_q <= '0;
      arrive_bank_q <= 1'b0;
      arrive_offset_q <= '0;
      arrive_cycle_q <= '0;
      arrive_lead_q <= '0;
      arrive_timestamp_q <= '0;
      arrive_list_log_q <= '0;
      arrive_window_base_q <= '0;
      arrive_window_count_q <= '0;
      arrive_seen_q <= 1'b0;
    end else if (llrbuf_sched_trigger_valid) begin
      arrive_carrier_q <= llrbuf_sched_trigger_carrier;
      arrive_bank_q <= llrbuf_sched_trigger_bank;
      arrive_offset_q <= arrive_cfg.deadline_offset;
      arrive_cycle_q <= region_cycle[llrbuf_sched_trigger_carrier];
      arrive_lead_q <= lead_q;
      arrive_timestamp_q <= arrive_region_seen ? region_count[llrbuf_sched_trigger_carrier]
                            : 32'd0;
      arrive_list_log_q <= arrive_cfg.list_log;
      arrive_window_base_q <= llrbuf_sched_trigger_window_base;
      arrive_window_count_q <= llrbuf_sched_trigger_window_count;
      arrive_seen_q <= arrive_region_seen;
    end
  end

  // Add the deadline and the late margin in two halves over two cycles, so that no carry runs
  // through 32 bits in one cycle. The margin D - lead is the carry-save sum of the slot cycle,
  // the offset and the inverted lead, plus one.
  logic sum_valid_q;
  logic [HalfW:0] sum_deadline_low_q;
  logic sum_margin_low_carry_q;
  logic [HalfW-1:0] sum_cycle_high_q;
  logic [HalfW-1:0] sum_offset_high_q;
  logic [HalfW-1:0] sum_save_high_q;
  logic [HalfW-1:0] sum_carry_high_q;
  logic sum_in_flight_q;
  trigger_t sum_entry_q;
  logic [CYCLE_W-1:0] margin_save;
  logic [CYCLE_W-1:0] margin_carry;
  logic [HalfW:0] margin_low;

  assign margin_save = arrive_cycle_q ^ arrive_offset_q ^ ~arrive_lead_q;
  assign margin_carry = {(arrive_cycle_q[CYCLE_W-2:0] & arrive_offset_q[CYCLE_W-2:0])
                         | (arrive_cycle_q[CYCLE_W-2:0] & ~arrive_lead_q[CYCLE_W-2:0])
                         | (arrive_offset_q[CYCLE_W-2:0] & ~arrive_lead_q[CYCLE_W-2:0]), 1'b1};
  assign margin_low = {1'b0, margin_save[HalfW-1:0]} + {1'b0, margin_carry[HalfW-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
    end else if (flush) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= arrive_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_deadline_low_q <= '0;
      sum_margin_low_carry_q <= 1'b0;
      sum_cycle_high_q <= '0;
      sum_offset_high_q <= '0;
      sum_save_high_q <= '0;
      sum_carry_high_q <= '0;
      sum_in_flight_q <= 1'b0;
      sum_entry_q <= '0;
    end else if (arrive_valid_q) begin
      sum_deadline_low_q <= {1'b0, arrive_cycle_q[HalfW-1:0]}
                            + {1'b0, arrive_offset_q[HalfW-1:0]};
      sum_margin_low_carry_q <= margin_low[HalfW];
      sum_cycle_high_q <= arrive_cycle_q[CYCLE_W-1:HalfW];
      sum_offset_high_q <= arrive_offset_q[CYCLE_W-1:HalfW];
      sum_save_high_q <= margin_save[CYCLE_W-1:HalfW];
      sum_carry_high_q <= margin_carry[CYCLE_W-1:HalfW];
      sum_in_flight_q <= release_list_busy[arrive_carrier_q]
                         || queued_q[arrive_carrier_q] != 2'd0;
      sum_entry_q <= '{
        carrier: arrive_carrier_q,
        bank: arrive_bank_q,
        deadline: '0,
        timestamp: arrive_timestamp_q,
        list_log: arrive_list_log_q,
        window_base: arrive_window_base_q,
        window_count: arrive_window_count_q,
        seen: arrive_seen_q,
        reason: REASON_NONE
      };
    end
  end

  // Finish both sums and check the trigger
  logic push_valid_q;
  trigger_t push_entry_q;
  logic push_late_q;
  logic push_in_flight_q;
  trigger_t push_entry;
  trigger_t push_next;
  logic [HalfW-1:0] margin_high;

  assign margin_high = sum_save_high_q + sum_carry_high_q + HalfW'(sum_margin_low_carry_q);

  always_comb begin
    push_next = sum_entry_q;
    push_next.deadline = {sum_cycle_high_q + sum_offset_high_q + HalfW'(sum_deadline_low_q[HalfW]),
                          sum_deadline_low_q[HalfW-1:0]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid_q <= 1'b0;
    end else if (flush) begin
      push_valid_q <= 1'b0;
    end else begin
      push_valid_q <= sum_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_entry_q <= '0;
      push_late_q <= 1'b0;
      push_in_flight_q <= 1'b0;
    end else if (sum_valid_q) begin
      push_entry_q <= push_next;
      push_late_q <= margin_high[HalfW-1];
      push_in_flight_q <= sum_in_flight_q;
    end
  end

  // Take the first reason in rule order
  always_comb begin
    push_entry = push_entry_q;
    if (!push_entry_q.seen) begin
      push_entry.reason = REJECT_NO_SLOT;
    end else if (push_in_flight_q) begin
      push_entry.reason = REJECT_IN_FLIGHT;
    end else if (push_late_q) begin
      push_entry.reason = REJECT_LATE_TRIGGER;
    end
  end

  // Trigger queue, deep enough for both banks of every carrier. A checked trigger passes the
  // empty queue straight to an idle sequence.
  trigger_t trig_mem_q[TrigDepth];
  logic [TrigPtrW:0] trig_wr_q;
  logic [TrigPtrW:0] trig_rd_q;
  logic trig_empty;
  logic trig_pop;
  logic trig_bypass;
  logic trig_take;
  trigger_t trig_head;
  logic list_end;

  assign trig_empty = trig_wr_q == trig_rd_q;
  assign trig_head = trig_empty ? push_entry : trig_mem_q[trig_rd_q[TrigPtrW-1:0]];
  assign trig_pop = state_q == LIST_IDLE && !trig_empty;
  assign trig_bypass = state_q == LIST_IDLE && trig_empty && push_valid_q;
  assign trig_take = trig_pop || trig_bypass;

  always_ff @(posedge clk) begin
    if (push_valid_q && !trig_bypass) begin
      trig_mem_q[trig_wr_q[TrigPtrW-1:0]] <= push_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_wr_q <= '0;
      trig_rd_q <= '0;
    end else if (flush) begin
      trig_wr_q <= '0;
      trig_rd_q <= '0;
    end else begin
      if (push_valid_q && !trig_bypass) begin
        trig_wr_q <= trig_wr_q + 1'b1;
      end
      if (trig_pop) begin
        trig_rd_q <= trig_rd_q + 1'b1;
      end
    end
  end

  // Count the lists of each carrier between trigger and decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else if (flush) begin
      queued_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        case ({arrive_valid_q && arrive_carrier_q == CARRIER_W'(c),
               list_end && cur_q.carrier == CARRIER_W'(c)})
          2'b10: queued_q[c] <= queued_q[c] + 2'd1;
          2'b01: queued_q[c] <= queued_q[c] - 2'd1;
          default: queued_q[c] <= queued_q[c];
        endcase
      end
    end
  end

  // Hold each carrier's swap from its trigger until its table walk has ended or its trigger
  // has been rejected. Predictions and planning read only the settings copied at the load, so
  // the hold ends with the walk. A carrier has at most one trigger per bank open.
  logic [CARRIERS-1:0][1:0] hold_q;
  logic hold_drop;
  logic [CARRIER_W-1:0] hold_drop_carrier;

  assign hold_drop = (trig_take && trig_head.reason != REASON_NONE)
                     || (state_q == LIST_EXPAND && expand_list_walk_done);
  assign hold_drop_carrier = state_q == LIST_IDLE ? trig_head.carrier : cur_q.carrier;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else if (flush) begin
      hold_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        case ({llrbuf_sched_trigger_valid && llrbuf_sched_trigger_carrier == CARRIER_W'(c),
               hold_drop && hold_drop_carrier == CARRIER_W'(c)})
          2'b10: hold_q[c] <= hold_q[c] + 2'd1;
          2'b01: hold_q[c] <= hold_q[c] - 2'd1;
          default: hold_q[c] <= hold_q[c];
        endcase
      end
    end
  end

  for (genvar c = 0; c < CARRIERS; c++) begin : g_in_flight
    assign sched_regs_in_flight[c] = release_list_busy[c] || queued_q[c] != 2'd0;
    assign sched_regs_expanding[c] = hold_q[c] != 2'd0
                                     || (llrbuf_sched_trigger_valid
                                         && llrbuf_sched_trigger_carrier == CARRIER_W'(c));
  end

  // Expansion control
  assign list_expand_idle = state_q == LIST_IDLE;
  assign list_expand_load = state_q == LIST_LOAD;
  assign list_expand_walk = state_q == LIST_EXPAND;
  assign list_expand_unpin = state_q == LIST_UNPIN;
  assign list_expand_carrier = cur_q.carrier;
  assign list_expand_bank = cur_q.bank;
  assign list_expand_window_base = cur_q.window_base;
  assign list_expand_window_count = cur_q.window_count;

  // A waiting rejection record can be taken between the decision and the notice. The notice then
  // goes back through the gap search because tk_out must not count into a record already taken.
  logic plan_admit;
  logic plan_reject;
  logic notify;
  logic waiting;
  logic reject_held;

  assign plan_admit = state_q == LIST_PLAN && plan_list_done && !plan_list_miss
                      && !release_list_overlap;
  assign plan_reject = state_q == LIST_PLAN && plan_list_done && !plan_admit;
  assign waiting = release_list_reject_waiting[cur_q.carrier];
  assign reject_held = release_list_reject_held[cur_q.carrier];
  assign notify = state_q == LIST_NOTIFY && (gap_used_q || waiting);
  assign list_end = plan_admit || notify;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LIST_IDLE;
      cur_q <= '0;
      reason_q <= REASON_NONE;
      gap_used_q <= 1'b0;
    end else if (flush) begin
      state_q <= LIST_IDLE;
      reason_q <= REASON_NONE;
      gap_used_q <= 1'b0;
    end else begin
      case (state_q)
        LIST_IDLE: begin
          if (trig_take) begin
            cur_q <= trig_head;
            reason_q <= trig_head.reason;
            gap_used_q <= 1'b0;
            state_q <= trig_head.reason == REASON_NONE ? LIST_LOAD : LIST_REJECT;
          end
        end
        LIST_LOAD: begin
          state_q <= LIST_EXPAND;
        end
        LIST_EXPAND: begin
          if (expand_list_walk_done) begin
            state_q <= LIST_DRAIN;
          end
        end
        LIST_DRAIN: begin
          if (expand_list_drained) begin
            if (expand_list_too_many) begin
              reason_q <= REJECT_TOO_MANY;
              state_q <= LIST_REJECT;
            end else if (expand_list_attempt_count == '0) begin
              reason_q <= REJECT_EMPTY;
              state_q <= LIST_REJECT;
            end else begin
              state_q <= LIST_PLAN;
            end
          end
        end
        LIST_PLAN: begin
          if (plan_admit) begin
            state_q <= LIST_IDLE;
          end else if (plan_reject) begin
            reason_q <= plan_list_miss ? REJECT_DEADLINE : REJECT_WINDOW;
            state_q <= LIST_REJECT;
          end
        end
        LIST_REJECT: begin
          if (waiting) begin
            state_q <= LIST_NOTIFY;
          end else if (!reject_held) begin
            state_q <= LIST_GAP;
          end
        end
        LIST_GAP: begin
          if (release_list_gap_done) begin
            gap_used_q <= 1'b1;
            state_q <= LIST_NOTIFY;
          end
        end
        LIST_NOTIFY: begin
          if (!notify) begin
            state_q <= LIST_REJECT;
          end else begin
            state_q <= expand_list_pinned ? LIST_UNPIN : LIST_IDLE;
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

  // Planner and window requests
  logic drain_to_plan;

  assign drain_to_plan = state_q == LIST_DRAIN && expand_list_drained && !expand_list_too_many
                         && expand_list_attempt_count != '0;
  assign list_plan_start = drain_to_plan;
  assign list_plan_count = expand_list_valid_count;
  assign list_plan_valid_map = expand_list_valid_map;
  assign list_plan_deadline = cur_q.deadline;
  assign list_plan_carrier = cur_q.carrier;
  assign list_plan_commit = plan_admit;
  assign list_release_query_valid = drain_to_plan;
  assign list_release_query_deadline = cur_q.deadline;
  assign list_release_query_count = expand_list_attempt_count;
  assign list_release_gap_valid = state_q == LIST_REJECT && !waiting && !reject_held;
  assign list_release_gap_deadline = cur_q.deadline;
  assign list_release_gap_seen = cur_q.seen;
  assign list_release_insert_list = plan_admit;
  assign list_release_insert_reject = notify && gap_used_q;
  assign list_release_carrier = cur_q.carrier;

  // List context
  tk_list_ctx_t ctx;

  assign ctx = '{
    mode: expand_list_mode,
    list_log: expand_list_cfg.list_log,
    early_term: expand_list_cfg.early_term,
    deadline: cur_q.deadline,
    threshold: expand_list_cfg.threshold,
    rnti_enable: expand_list_cfg.rnti_enable,
    rnti: expand_list_cfg.rnti,
    timestamp: cur_q.timestamp,
    attempt_count: expand_list_attempt_count,
    window_base: cur_q.window_base,
    window_count: cur_q.window_count
  };

  assign list_dispatch_admit = plan_admit && expand_list_valid_count != '0;
  assign list_dispatch_carrier = cur_q.carrier;
  assign list_dispatch_valid_map = expand_list_valid_map;
  assign list_dispatch_count = expand_list_valid_count;
  assign list_dispatch_core_map = plan_list_core_map;
  assign list_dispatch_ctx = ctx;
  assign list_dispatch_bank = cur_q.bank;

  // Events to tk_out and the registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_out_ctx_valid <= 1'b0;
      sched_out_reject_valid <= 1'b0;
      sched_regs_reject <= '0;
    end else if (flush) begin
      sched_out_ctx_valid <= 1'b0;
      sched_out_reject_valid <= 1'b0;
      sched_regs_reject <= '0;
    end else begin
      sched_out_ctx_valid <= plan_admit;
      sched_out_reject_valid <= notify;
      sched_regs_reject <= '0;
      if (notify) begin
        sched_regs_reject[cur_q.carrier] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_out_ctx_carrier <= '0;
      sched_out_ctx <= '0;
    end else if (plan_admit) begin
      sched_out_ctx_carrier <= cur_q.carrier;
      sched_out_ctx <= ctx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_out_reject_carrier <= '0;
      sched_out_reject_reason <= REASON_NONE;
      sched_out_reject_timestamp <= '0;
      sched_out_reject_list_log <= '0;
    end else if (notify) begin
      sched_out_reject_carrier <= cur_q.carrier;
      sched_out_reject_reason <= reason_q;
      sched_out_reject_timestamp <= cur_q.timestamp;
      sched_out_reject_list_log <= cur_q.list_log;
    end
  end

  // List-done of a list that needs no read, taken by the merge in tk_sched_base
  assign list_top_done_valid = notify || (plan_admit && expand_list_valid_count == '0);
  assign list_top_done_carrier = cur_q.carrier;
  assign list_top_done_bank = cur_q.bank;

  // Fields read elsewhere or not at all
  logic unused_fields;

  assign unused_fields = ^{expand_list_cfg.enable, expand_list_cfg.mode,
                           expand_list_cfg.window_base, expand_list_cfg.window_count,
                           expand_list_cfg.deadline_offset, expand_list_cfg.sizes,
                           arrive_cfg.enable, arrive_cfg.mode, arrive_cfg.early_term,
                           arrive_cfg.window_base, arrive_cfg.window_count,
                           arrive_cfg.threshold, arrive_cfg.sizes, arrive_cfg.rnti_enable,
                           arrive_cfg.rnti, cur_q.reason, margin_low[HalfW-1:0]};

endmodule : tk_sched_list
