// Scheduler trigger checks and list sequence

module tk_sched_list
  import tk_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             flush,
  input  logic [CYCLE_W-1:0]               now,
  input  logic                             slot_seen,
  input  logic [31:0]                      slot_count,
  input  logic [CYCLE_W-1:0]               slot_cycle,
  input  tk_carrier_cfg_t [CARRIERS-1:0]   regs_all_cfg,
  output logic [CARRIERS-1:0]              sched_regs_expanding,
  output logic [CARRIERS-1:0]              sched_regs_in_flight,
  output logic [CARRIERS-1:0]              sched_regs_reject,
  input  logic                             llrbuf_sched_trigger_valid,
  input  logic [CARRIER_W-1:0]             llrbuf_sched_trigger_carrier,
  input  logic                             llrbuf_sched_trigger_bank,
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
  output logic [1:0]                       list_dispatch_window_base,
  output logic                             list_top_done_req,
  output logic [CARRIER_W-1:0]             list_top_done_carrier,
  output logic                             list_top_done_bank,
  input  logic                             top_list_done_ack
);

  localparam int unsigned TrigDepth = 2 * CARRIERS;
  localparam int unsigned TrigPtrW = $clog2(TrigDepth);
  localparam logic [CYCLE_W-1:0] ReleaseLead = RELEASE_LEAD;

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

  // Keep the release lead ahead of the counter
  logic [CYCLE_W-1:0] lead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q <= ReleaseLead;
    end else begin
      lead_q <= now + ReleaseLead + 1'b1;
    end
  end

  // Register every cycle the trigger's offset and lead past the slot start
  logic arrive_valid_q;
  logic [CARRIER_W-1:0] arrive_carrier_q;
  logic arrive_bank_q;
  logic [CYCLE_W-1:0] arrive_offset_q;
  logic [CYCLE_W-1:0] arrive_slot_cycle_q;
  logic [CYCLE_W-1:0] arrive_since_q;
  logic [31:0] arrive_timestamp_q;
  logic [1:0] arrive_list_log_q;
  logic [1:0] arrive_window_base_q;
  logic [2:0] arrive_window_count_q;
  logic arrive_seen_q;
  tk_carrier_cfg_t arrive_cfg;

  assign arrive_cfg = regs_all_cfg[llrbuf_sched_trigger_carrier];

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
      arrive_slot_cycle_q <= '0;
      arrive_since_q <= '0;
      arrive_timestamp_q <= '0;
      arrive_list_log_q <= '0;
      arrive_window_base_q <= '0;
      arrive_window_count_q <= '0;
      arrive_seen_q <= 1'b0;
    end else begin
      arrive_carrier_q <= llrbuf_sched_trigger_carrier;
      arrive_bank_q <= llrbuf_sched_trigger_bank;
      arrive_offset_q <= arrive_cfg.deadline_offset;
      arrive_slot_cycle_q <= slot_cycle;
      arrive_since_q <= lead_q - slot_cycle;
      arrive_timestamp_q <= slot_seen ? slot_count : 32'd0;
      arrive_list_log_q <= arrive_cfg.list_log;
      arrive_window_base_q <= arrive_cfg.window_base;
      arrive_window_count_q <= arrive_cfg.window_count;
      arrive_seen_q <= slot_seen;
    end
  end

  // Check the trigger a cycle after it arrives
  logic [CARRIERS-1:0][1:0] queued_q;
  logic push_valid_q;
  trigger_t push_entry_q;
  logic push_behind_q;
  logic push_differ_q;
  logic push_late;
  logic push_in_flight_q;
  trigger_t push_entry;
  logic [CYCLE_W-1:0] arrive_margin;

  assign arrive_margin = arrive_since_q - arrive_offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid_q <= 1'b0;
    end else if (flush) begin
      push_valid_q <= 1'b0;
    end else begin
      push_valid_q <= arrive_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_entry_q <= '0;
      push_behind_q <= 1'b1;
      push_differ_q <= 1'b0;
      push_in_flight_q <= 1'b0;
    end else if (arrive_valid_q) begin
      push_entry_q <= '{
        carrier: arrive_carrier_q,
        bank: arrive_bank_q,
        deadline: arrive_slot_cycle_q + arrive_offset_q,
        timestamp: arrive_timestamp_q,
        list_log: arrive_list_log_q,
        window_base: arrive_window_base_q,
        window_count: arrive_window_count_q,
        seen: arrive_seen_q,
        reason: REASON_NONE
      };
      push_behind_q <= arrive_margin[CYCLE_W-1];
      push_differ_q <= arrive_since_q != arrive_offset_q;
      push_in_flight_q <= release_list_busy[arrive_carrier_q]
                          || queued_q[arrive_carrier_q] != 2'd0;
    end
  end

  // Split the signed margin test into its sign and a separate equality so that the comparison
  // does not follow the subtractor's carry chain.
  assign push_late = !push_behind_q && push_differ_q;

  // Take the first reason in the order of the specification
  always_comb begin
    push_entry = push_entry_q;
    if (!push_entry_q.seen) begin
      push_entry.reason = REJECT_NO_SLOT;
    end else if (push_in_flight_q) begin
      push_entry.reason = REJECT_IN_FLIGHT;
    end else if (push_late) begin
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

  for (genvar c = 0; c < CARRIERS; c++) begin : g_in_flight
    assign sched_regs_in_flight[c] = release_list_busy[c] || queued_q[c] != 2'd0;
    assign sched_regs_expanding[c] = (state_q == LIST_LOAD || state_q == LIST_EXPAND)
                                     && cur_q.carrier == CARRIER_W'(c);
  end

  // Expansion control
  assign list_expand_idle = state_q == LIST_IDLE;
  assign list_expand_load = state_q == LIST_LOAD;
  assign list_expand_walk = state_q == LIST_EXPAND;
  assign list_expand_unpin = state_q == LIST_UNPIN;
  assign list_expand_carrier = cur_q.carrier;
  assign list_expand_window_count = cur_q.window_count;

  // A waiting rejection record can be taken between the decision and the notice. The notice then
  // goes back through the gap search because tk_out must not count into a record already taken.
  logic plan_admit;
  logic plan_reject;
  logic notify;
  logic waiting;

  assign plan_admit = state_q == LIST_PLAN && plan_list_done && !plan_list_miss
                      && !release_list_overlap;
  assign plan_reject = state_q == LIST_PLAN && plan_list_done && !plan_admit;
  assign waiting = release_list_reject_waiting[cur_q.carrier];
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
          state_q <= waiting ? LIST_NOTIFY : LIST_GAP;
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
  assign list_release_gap_valid = state_q == LIST_REJECT && !waiting;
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
    attempt_count: expand_list_attempt_count
  };

  assign list_dispatch_admit = plan_admit && expand_list_valid_count != '0;
  assign list_dispatch_carrier = cur_q.carrier;
  assign list_dispatch_valid_map = expand_list_valid_map;
  assign list_dispatch_count = expand_list_valid_count;
  assign list_dispatch_core_map = plan_list_core_map;
  assign list_dispatch_ctx = ctx;
  assign list_dispatch_bank = cur_q.bank;
  assign list_dispatch_window_base = cur_q.window_base;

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

  // Hold list-done requests until the merge takes them
  logic done_now;

  assign done_now = notify || (plan_admit && expand_list_valid_count == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_top_done_req <= 1'b0;
    end else if (flush) begin
      list_top_done_req <= 1'b0;
    end else if (done_now) begin
      list_top_done_req <= 1'b1;
    end else if (top_list_done_ack) begin
      list_top_done_req <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_top_done_carrier <= '0;
      list_top_done_bank <= 1'b0;
    end else if (done_now) begin
      list_top_done_carrier <= cur_q.carrier;
      list_top_done_bank <= cur_q.bank;
    end
  end

  // Fields read elsewhere or not at all
  logic unused_fields;

  assign unused_fields = ^{expand_list_cfg.enable, expand_list_cfg.mode,
                           expand_list_cfg.window_base, expand_list_cfg.window_count,
                           expand_list_cfg.deadline_offset, expand_list_cfg.sizes,
                           arrive_cfg.enable, arrive_cfg.mode, arrive_cfg.early_term,
                           arrive_cfg.threshold, arrive_cfg.sizes, arrive_cfg.rnti_enable,
                           arrive_cfg.rnti, cur_q.reason};

endmodule : tk_sched_list
