// Scheduler trigger checks and list expansion

module tk_sched_expand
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
  output logic [CARRIER_W-1:0]             sched_regs_cand_carrier,
  output logic [CAND_W-1:0]                sched_regs_cand_index,
  input  tk_cand_t                         regs_sched_cand,
  output logic [CARRIERS-1:0]              sched_regs_expanding,
  output logic [CARRIERS-1:0]              sched_regs_in_flight,
  output logic [CARRIERS-1:0]              sched_regs_reject,
  input  logic                             llrbuf_sched_trigger_valid,
  input  logic [CARRIER_W-1:0]             llrbuf_sched_trigger_carrier,
  input  logic                             llrbuf_sched_trigger_bank,
  output logic                             sched_fset_pred_valid,
  input  logic                             fset_sched_pred_ready,
  output tk_set_key_t                      sched_fset_pred_key,
  input  logic                             fset_sched_pred_valid,
  input  logic [3:0]                       fset_sched_pred_code_log,
  input  tk_rm_e                           fset_sched_pred_rm,
  input  logic [COST_W-1:0]                fset_sched_pred_cycles,
  input  logic [1:0]                       fset_sched_pred_entry,
  input  logic                             fset_sched_pred_pinned,
  output logic                             sched_fset_unpin_valid,
  output logic [1:0]                       sched_fset_unpin_entry,
  output logic                             sched_out_ctx_valid,
  output logic [CARRIER_W-1:0]             sched_out_ctx_carrier,
  output tk_list_ctx_t                     sched_out_ctx,
  output logic                             sched_out_reject_valid,
  output logic [CARRIER_W-1:0]             sched_out_reject_carrier,
  output tk_reason_e                       sched_out_reject_reason,
  output logic [31:0]                      sched_out_reject_timestamp,
  output logic [1:0]                       sched_out_reject_list_log,
  output logic                             expand_mem_req,
  output logic [STORE_ADDR_W-1:0]          expand_mem_addr,
  output tk_attempt_t                      expand_mem_attempt,
  output logic                             expand_mem_pinned,
  output logic [1:0]                       expand_mem_entry,
  output logic [3:0]                       expand_mem_code_log,
  output tk_rm_e                           expand_mem_rm,
  input  logic                             mem_expand_grant,
  input  logic [CARRIERS-1:0]              release_expand_busy,
  input  logic [CARRIERS-1:0]              release_expand_reject_waiting,
  input  logic                             release_expand_overlap,
  input  logic                             release_expand_gap_done,
  output logic                             expand_release_query_valid,
  output logic [CYCLE_W-1:0]               expand_release_query_deadline,
  output logic [ATTEMPT_W:0]               expand_release_query_count,
  output logic                             expand_release_gap_valid,
  output logic [CYCLE_W-1:0]               expand_release_gap_deadline,
  output logic                             expand_release_gap_seen,
  output logic                             expand_release_insert_list,
  output logic                             expand_release_insert_reject,
  output logic [CARRIER_W-1:0]             expand_release_carrier,
  output logic                             expand_plan_start,
  output logic [ATTEMPT_W:0]               expand_plan_count,
  output logic [ATTEMPT_MAX-1:0]           expand_plan_valid_map,
  output logic [CYCLE_W-1:0]               expand_plan_deadline,
  output logic [CARRIER_W-1:0]             expand_plan_carrier,
  output logic                             expand_plan_commit,
  input  logic                             plan_expand_done,
  input  logic                             plan_expand_miss,
  input  logic [ATTEMPT_MAX-1:0]           plan_expand_core_map,
  output logic                             expand_dispatch_admit,
  output logic [CARRIER_W-1:0]             expand_dispatch_carrier,
  output logic [ATTEMPT_MAX-1:0]           expand_dispatch_valid_map,
  output logic [ATTEMPT_MAX-1:0]           expand_dispatch_core_map,
  output tk_list_ctx_t                     expand_dispatch_ctx,
  output logic                             expand_dispatch_bank,
  output logic [1:0]                       expand_dispatch_window_base,
  output logic                             expand_top_done_req,
  output logic [CARRIER_W-1:0]             expand_top_done_carrier,
  output logic                             expand_top_done_bank,
  input  logic                             top_expand_done_ack
);

  localparam int unsigned TrigDepth = 2 * CARRIERS;
  localparam int unsigned TrigPtrW = $clog2(TrigDepth);
  localparam int unsigned PendDepth = 8;
  localparam int unsigned PendPtrW = $clog2(PendDepth);
  localparam logic [7:0] SizeMax = 8'(A_MAX);
  localparam logic [7:0] SizeMinDci = 8'(A_MIN_DCI);
  localparam logic [8:0] CrcLength = 9'(CRC_W);
  localparam logic [E_W-1:0] CceLlrs = E_W'(CCE_LLRS);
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

  // Expanded attempt waiting for its prediction
  typedef struct packed {
    logic valid;
    tk_set_key_t key;
    tk_attempt_t attempt;
  } pending_t;

  // Returned prediction
  typedef struct packed {
    logic [3:0] code_log;
    tk_rm_e rm;
    logic [COST_W-1:0] cycles;
    logic [1:0] entry;
    logic pinned;
  } prediction_t;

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
  tk_carrier_cfg_t cfg_q;
  tk_reason_e reason_q;
  logic gap_used_q;

  // Arrival stage
  logic arrive_valid_q;
  logic [CARRIER_W-1:0] arrive_carrier_q;
  logic arrive_bank_q;
  logic [CYCLE_W-1:0] arrive_lead_q;
  logic [CYCLE_W-1:0] arrive_deadline_q;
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
      arrive_carrier_q <= '0;
      arrive_bank_q <= 1'b0;
      arrive_lead_q <= '0;
      arrive_deadline_q <= '0;
      arrive_timestamp_q <= '0;
      arrive_list_log_q <= '0;
      arrive_window_base_q <= '0;
      arrive_window_count_q <= '0;
      arrive_seen_q <= 1'b0;
    end else if (flush) begin
      arrive_valid_q <= 1'b0;
    end else begin
      arrive_valid_q <= llrbuf_sched_trigger_valid;
      if (llrbuf_sched_trigger_valid) begin
        arrive_carrier_q <= llrbuf_sched_trigger_carrier;
        arrive_bank_q <= llrbuf_sched_trigger_bank;
        arrive_lead_q <= now + ReleaseLead;
        arrive_deadline_q <= slot_cycle + arrive_cfg.deadline_offset;
        arrive_timestamp_q <= slot_seen ? slot_count : 32'd0;
        arrive_list_log_q <= arrive_cfg.list_log;
        arrive_window_base_q <= arrive_cfg.window_base;
        arrive_window_count_q <= arrive_cfg.window_count;
        arrive_seen_q <= slot_seen;
      end
    end
  end

  // Trigger checks in the order of the specification
  logic [CARRIERS-1:0][1:0] queued_q;
  logic arrive_late;
  logic arrive_in_flight;
  trigger_t arrive_entry;

  assign arrive_late = $signed(arrive_lead_q - arrive_deadline_q) > 0;
  assign arrive_in_flight = release_expand_busy[arrive_carrier_q]
                            || queued_q[arrive_carrier_q] != 2'd0;

  always_comb begin
    arrive_entry = '{
      carrier: arrive_carrier_q,
      bank: arrive_bank_q,
      deadline: arrive_deadline_q,
      timestamp: arrive_timestamp_q,
      list_log: arrive_list_log_q,
      window_base: arrive_window_base_q,
      window_count: arrive_window_count_q,
      seen: arrive_seen_q,
      reason: REASON_NONE
    };
    if (!arrive_seen_q) begin
      arrive_entry.reason = REJECT_NO_SLOT;
    end else if (arrive_in_flight) begin
      arrive_entry.reason = REJECT_IN_FLIGHT;
    end else if (arrive_late) begin
      arrive_entry.reason = REJECT_LATE_TRIGGER;
    end
  end

  // Trigger queue, deep enough for both banks of every carrier
  trigger_t trig_mem_q[TrigDepth];
  logic [TrigPtrW:0] trig_wr_q;
  logic [TrigPtrW:0] trig_rd_q;
  logic trig_empty;
  logic trig_pop;
  trigger_t trig_head;
  logic list_end;

  assign trig_empty = trig_wr_q == trig_rd_q;
  assign trig_head = trig_mem_q[trig_rd_q[TrigPtrW-1:0]];
  assign trig_pop = state_q == LIST_IDLE && !trig_empty;

  always_ff @(posedge clk) begin
    if (arrive_valid_q) begin
      trig_mem_q[trig_wr_q[TrigPtrW-1:0]] <= arrive_entry;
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
      if (arrive_valid_q) begin
        trig_wr_q <= trig_wr_q + 1'b1;
      end
      if (trig_pop) begin
        trig_rd_q <= trig_rd_q + 1'b1;
      end
    end
  end

  // Lists of each carrier between trigger and decision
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
    assign sched_regs_in_flight[c] = release_expand_busy[c] || queued_q[c] != 2'd0;
  end

  // Candidate walk
  tk_cand_t cand_q;
  logic [CAND_W-1:0] cand_index_q;
  logic [SIZES-1:0] size_left_q;
  logic cand_last_q;
  logic [CAND_W-1:0] fetch_index_q;
  logic [ATTEMPT_W:0] attempt_count_q;
  logic too_many_q;
  logic walk_done_q;
  tk_carrier_cfg_t load_cfg;
  tk_mode_e load_mode;
  tk_mode_e mode_q;

  assign load_cfg = regs_all_cfg[cur_q.carrier];
  assign load_mode = load_cfg.mode == MODE_BCAST ? MODE_BCAST
                     : load_cfg.mode == MODE_KNOWN ? MODE_KNOWN : MODE_BLIND;
  assign sched_regs_cand_carrier = cur_q.carrier;
  assign sched_regs_cand_index = fetch_index_q;

  for (genvar c = 0; c < CARRIERS; c++) begin : g_expanding
    assign sched_regs_expanding[c] = (state_q == LIST_LOAD || state_q == LIST_EXPAND)
                                     && cur_q.carrier == CARRIER_W'(c);
  end

  function automatic logic [SIZES-1:0] lowest_size(input logic [SIZES-1:0] mask);
    return mask & (~mask + 1'b1);
  endfunction

  function automatic logic [RNTIS-1:0] lowest_rnti(input logic [RNTIS-1:0] mask);
    return mask & (~mask + 1'b1);
  endfunction

  function automatic logic [SIZE_W-1:0] size_code(input logic [SIZES-1:0] onehot);
    logic [SIZE_W-1:0] code;
    code = '0;
    for (int s = 0; s < SIZES; s++) begin
      if (onehot[s]) begin
        code = SIZE_W'(s);
      end
    end
    return code;
  endfunction

  // Emission of one candidate-size pair per cycle
  logic [PendPtrW:0] pend_count;
  logic x1_valid_q;
  logic walk_room;
  logic cand_has;
  logic [SIZES-1:0] size_pick;
  logic [SIZES-1:0] size_rest;
  logic walk_emit;
  logic walk_advance;
  logic walk_step;

  assign walk_room = pend_count + (PendPtrW + 1)'(x1_valid_q)
                     < (PendPtrW + 1)'(PendDepth - 1);
  assign cand_has = cand_q.valid && size_left_q != '0;
  assign size_pick = lowest_size(size_left_q);
  assign size_rest = size_left_q & ~size_pick;
  assign walk_step = state_q == LIST_EXPAND && !walk_done_q && walk_room;
  assign walk_emit = walk_step && cand_has && attempt_count_q != (ATTEMPT_W + 1)'(ATTEMPT_MAX);
  assign walk_advance = walk_step && (!cand_has || size_rest == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q <= '0;
      cand_index_q <= '0;
      size_left_q <= '0;
      cand_last_q <= 1'b0;
      fetch_index_q <= '0;
      attempt_count_q <= '0;
      too_many_q <= 1'b0;
      walk_done_q <= 1'b0;
      mode_q <= MODE_BLIND;
    end else if (flush) begin
      cand_q <= '0;
      size_left_q <= '0;
      cand_last_q <= 1'b0;
      fetch_index_q <= '0;
      attempt_count_q <= '0;
      too_many_q <= 1'b0;
      walk_done_q <= 1'b0;
      mode_q <= MODE_BLIND;
    end else if (state_q == LIST_LOAD) begin
      cand_q <= regs_sched_cand;
      cand_index_q <= '0;
      size_left_q <= load_mode == MODE_BLIND ? regs_sched_cand.size_mask
                     : lowest_size(regs_sched_cand.size_mask);
      cand_last_q <= load_mode != MODE_BLIND;
      fetch_index_q <= CAND_W'(1);
      attempt_count_q <= '0;
      too_many_q <= 1'b0;
      walk_done_q <= 1'b0;
      mode_q <= load_mode;
    end else if (walk_step) begin
      if (cand_has && !walk_emit) begin
        too_many_q <= 1'b1;
        walk_done_q <= 1'b1;
      end else begin
        if (walk_emit) begin
          attempt_count_q <= attempt_count_q + 1'b1;
          size_left_q <= size_rest;
        end
        if (walk_advance) begin
          if (cand_last_q) begin
            walk_done_q <= 1'b1;
          end else begin
            cand_q <= regs_sched_cand;
            cand_index_q <= fetch_index_q;
            size_left_q <= regs_sched_cand.size_mask;
            cand_last_q <= fetch_index_q == CAND_W'(CAND_MAX - 1);
            fetch_index_q <= fetch_index_q + 1'b1;
          end
        end
      end
    end else if (state_q == LIST_IDLE) begin
      fetch_index_q <= '0;
    end
  end

  // Raw attempt register
  logic [CAND_W-1:0] x1_cand_q;
  logic [SIZE_W-1:0] x1_size_index_q;
  logic [CCE_W-1:0] x1_first_cce_q;
  logic [2:0] x1_al_code_q;
  logic [7:0] x1_size_q;
  logic [RNTIS-1:0] x1_rnti_mask_q;
  logic [RNTIS-1:0] emit_rnti;
  logic [SIZE_W-1:0] emit_size_index;

  assign emit_rnti = cand_q.rnti_mask & cfg_q.rnti_enable;
  assign emit_size_index = size_code(size_pick);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x1_valid_q <= 1'b0;
      x1_cand_q <= '0;
      x1_size_index_q <= '0;
      x1_first_cce_q <= '0;
      x1_al_code_q <= '0;
      x1_size_q <= '0;
      x1_rnti_mask_q <= '0;
    end else if (flush) begin
      x1_valid_q <= 1'b0;
    end else begin
      x1_valid_q <= walk_emit;
      if (walk_emit) begin
        x1_cand_q <= cand_index_q;
        x1_size_index_q <= emit_size_index;
        x1_first_cce_q <= cand_q.first_cce;
        x1_al_code_q <= cand_q.al_code;
        x1_size_q <= cfg_q.sizes[emit_size_index];
        x1_rnti_mask_q <= mode_q == MODE_BCAST ? '0
                          : mode_q == MODE_KNOWN ? lowest_rnti(emit_rnti) : emit_rnti;
      end
    end
  end

  // Validity rules, first match wins
  logic [7:0] x1_range_end;
  logic [7:0] x1_range_limit;
  logic [8:0] x1_k;
  logic [E_W-1:0] x1_e;
  tk_reason_e x1_reason;
  pending_t x1_pending;

  assign x1_range_end = {1'b0, x1_first_cce_q} + 8'(al_cces(x1_al_code_q));
  assign x1_range_limit = {cur_q.window_count, 5'd0};
  assign x1_k = (mode_q != MODE_BCAST && x1_size_q < SizeMinDci ? {1'b0, SizeMinDci}
                 : {1'b0, x1_size_q}) + CrcLength;
  assign x1_e = CceLlrs << x1_al_code_q;

  always_comb begin
    x1_reason = REASON_NONE;
    if (x1_size_q == 8'd0 || x1_size_q > SizeMax) begin
      x1_reason = INVALID_SIZE;
    end else if (x1_al_code_q > 3'd4) begin
      x1_reason = INVALID_AL;
    end else if (x1_range_end > x1_range_limit) begin
      x1_reason = INVALID_CCE_RANGE;
    end else if ({2'b0, x1_k} > x1_e) begin
      x1_reason = INVALID_K_OVER_E;
    end
    x1_pending.valid = x1_reason == REASON_NONE;
    x1_pending.key = '{bcast: mode_q == MODE_BCAST, k: x1_k[K_W-1:0], e: x1_e};
    x1_pending.attempt = '{
      cand_index: x1_cand_q,
      size_index: x1_size_index_q,
      first_cce: x1_first_cce_q,
      al_code: x1_al_code_q,
      payload_size: x1_size_q,
      rnti_mask: x1_rnti_mask_q,
      invalid_reason: x1_reason,
      predicted: '0
    };
  end

  // Attempts in expansion order
  pending_t pend_mem_q[PendDepth];
  logic [PendPtrW:0] pend_wr_q;
  logic [PendPtrW:0] pend_req_q;
  logic [PendPtrW:0] pend_rd_q;
  logic pend_req_valid;
  tk_set_key_t pend_req_key;
  logic pend_head_valid;
  tk_attempt_t pend_head_attempt;
  logic pend_req_open;
  logic pend_req_step;
  logic pend_write_ready;
  logic pend_pop;

  assign pend_count = pend_wr_q - pend_rd_q;
  assign pend_req_valid = pend_mem_q[pend_req_q[PendPtrW-1:0]].valid;
  assign pend_req_key = pend_mem_q[pend_req_q[PendPtrW-1:0]].key;
  assign pend_head_valid = pend_mem_q[pend_rd_q[PendPtrW-1:0]].valid;
  assign pend_head_attempt = pend_mem_q[pend_rd_q[PendPtrW-1:0]].attempt;
  assign pend_req_open = pend_req_q != pend_wr_q;
  assign sched_fset_pred_valid = pend_req_open && pend_req_valid;
  assign sched_fset_pred_key = pend_req_key;
  assign pend_req_step = pend_req_open && (!pend_req_valid || fset_sched_pred_ready);

  always_ff @(posedge clk) begin
    if (x1_valid_q) begin
      pend_mem_q[pend_wr_q[PendPtrW-1:0]] <= x1_pending;
    end
  end

  // Predictions, returned in request order
  prediction_t pred_mem_q[PendDepth];
  logic [PendPtrW:0] pred_wr_q;
  logic [PendPtrW:0] pred_rd_q;
  prediction_t pred_head;
  logic pred_ready;

  assign pred_head = pred_mem_q[pred_rd_q[PendPtrW-1:0]];
  assign pred_ready = pred_wr_q != pred_rd_q;

  always_ff @(posedge clk) begin
    if (fset_sched_pred_valid) begin
      pred_mem_q[pred_wr_q[PendPtrW-1:0]] <= '{
        code_log: fset_sched_pred_code_log,
        rm: fset_sched_pred_rm,
        cycles: fset_sched_pred_cycles,
        entry: fset_sched_pred_entry,
        pinned: fset_sched_pred_pinned
      };
    end
  end

  // Memory writer
  logic [ATTEMPT_W-1:0] write_index_q;
  logic [ATTEMPT_W:0] valid_count_q;
  logic [ATTEMPT_MAX-1:0] valid_map_q;
  logic [ATTEMPT_MAX-1:0] pinned_map_q;
  logic [ATTEMPT_MAX-1:0][1:0] entry_map_q;

  assign pend_write_ready = pend_rd_q != pend_req_q && (!pend_head_valid || pred_ready);
  assign expand_mem_req = pend_write_ready;
  assign pend_pop = pend_write_ready && mem_expand_grant;
  assign expand_mem_addr = {cur_q.carrier, 5'd0} + {1'b0, cur_q.carrier, 4'd0}
                           + {2'b0, write_index_q};

  always_comb begin
    expand_mem_attempt = pend_head_attempt;
    expand_mem_pinned = 1'b0;
    expand_mem_entry = '0;
    expand_mem_code_log = '0;
    expand_mem_rm = RM_REPEAT;
    if (pend_head_valid) begin
      expand_mem_attempt.predicted = pred_head.cycles;
      expand_mem_pinned = pred_head.pinned;
      expand_mem_entry = pred_head.entry;
      expand_mem_code_log = pred_head.code_log;
      expand_mem_rm = pred_head.rm;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_wr_q <= '0;
      pend_req_q <= '0;
      pend_rd_q <= '0;
      pred_wr_q <= '0;
      pred_rd_q <= '0;
    end else if (flush) begin
      pend_wr_q <= '0;
      pend_req_q <= '0;
      pend_rd_q <= '0;
      pred_wr_q <= '0;
      pred_rd_q <= '0;
    end else begin
      if (x1_valid_q) begin
        pend_wr_q <= pend_wr_q + 1'b1;
      end
      if (pend_req_step) begin
        pend_req_q <= pend_req_q + 1'b1;
      end
      if (pend_pop) begin
        pend_rd_q <= pend_rd_q + 1'b1;
      end
      if (fset_sched_pred_valid) begin
        pred_wr_q <= pred_wr_q + 1'b1;
      end
      if (pend_pop && pend_head_valid) begin
        pred_rd_q <= pred_rd_q + 1'b1;
      end
    end
  end

  // Unpin walk over the pinned map
  logic [ATTEMPT_MAX-1:0] unpin_pick;

  assign unpin_pick = pinned_map_q & (~pinned_map_q + 1'b1);

  always_comb begin
    sched_fset_unpin_entry = '0;
    for (int a = 0; a < ATTEMPT_MAX; a++) begin
      if (unpin_pick[a]) begin
        sched_fset_unpin_entry = entry_map_q[a];
      end
    end
  end

  assign sched_fset_unpin_valid = state_q == LIST_UNPIN && pinned_map_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
      valid_count_q <= '0;
      valid_map_q <= '0;
      pinned_map_q <= '0;
      entry_map_q <= '0;
    end else if (flush) begin
      write_index_q <= '0;
      valid_count_q <= '0;
      valid_map_q <= '0;
      pinned_map_q <= '0;
      entry_map_q <= '0;
    end else if (state_q == LIST_LOAD) begin
      write_index_q <= '0;
      valid_count_q <= '0;
      valid_map_q <= '0;
      pinned_map_q <= '0;
    end else if (pend_pop) begin
      write_index_q <= write_index_q + 1'b1;
      if (pend_head_valid) begin
        valid_count_q <= valid_count_q + 1'b1;
        valid_map_q[write_index_q] <= 1'b1;
        pinned_map_q[write_index_q] <= pred_head.pinned;
        entry_map_q[write_index_q] <= pred_head.entry;
      end
    end else if (sched_fset_unpin_valid) begin
      pinned_map_q <= pinned_map_q & ~unpin_pick;
    end else if (state_q == LIST_IDLE) begin
      pinned_map_q <= '0;
    end
  end

  // List sequence
  logic drained;
  logic plan_admit;
  logic plan_reject;
  tk_reason_e plan_reason;
  logic notify_unpin;

  assign drained = walk_done_q && !x1_valid_q && pend_count == '0;
  assign plan_admit = state_q == LIST_PLAN && plan_expand_done && !plan_expand_miss
                      && !release_expand_overlap;
  assign plan_reject = state_q == LIST_PLAN && plan_expand_done && !plan_admit;
  assign plan_reason = plan_expand_miss ? REJECT_DEADLINE : REJECT_WINDOW;
  assign notify_unpin = pinned_map_q != '0;
  assign list_end = plan_admit || state_q == LIST_NOTIFY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LIST_IDLE;
      cur_q <= '0;
      cfg_q <= '0;
      reason_q <= REASON_NONE;
      gap_used_q <= 1'b0;
    end else if (flush) begin
      state_q <= LIST_IDLE;
      cur_q <= '0;
      reason_q <= REASON_NONE;
      gap_used_q <= 1'b0;
    end else begin
      case (state_q)
        LIST_IDLE: begin
          if (trig_pop) begin
            cur_q <= trig_head;
            reason_q <= trig_head.reason;
            gap_used_q <= 1'b0;
            state_q <= trig_head.reason == REASON_NONE ? LIST_LOAD : LIST_REJECT;
          end
        end
        LIST_LOAD: begin
          cfg_q <= load_cfg;
          state_q <= LIST_EXPAND;
        end
        LIST_EXPAND: begin
          if (walk_done_q) begin
            state_q <= LIST_DRAIN;
          end
        end
        LIST_DRAIN: begin
          if (drained) begin
            if (too_many_q) begin
              reason_q <= REJECT_TOO_MANY;
              state_q <= LIST_REJECT;
            end else if (attempt_count_q == '0) begin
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
            reason_q <= plan_reason;
            state_q <= LIST_REJECT;
          end
        end
        LIST_REJECT: begin
          if (release_expand_reject_waiting[cur_q.carrier]) begin
            state_q <= LIST_NOTIFY;
          end else begin
            state_q <= LIST_GAP;
          end
        end
        LIST_GAP: begin
          if (release_expand_gap_done) begin
            gap_used_q <= 1'b1;
            state_q <= LIST_NOTIFY;
          end
        end
        LIST_NOTIFY: begin
          state_q <= notify_unpin ? LIST_UNPIN : LIST_IDLE;
        end
        LIST_UNPIN: begin
          if (pinned_map_q == '0) begin
            state_q <= LIST_IDLE;
          end
        end
        default: begin
          state_q <= LIST_IDLE;
        end
      endcase
    end
  end

  // Planner and window checks
  logic drain_to_plan;

  assign drain_to_plan = state_q == LIST_DRAIN && drained && !too_many_q
                         && attempt_count_q != '0;
  assign expand_plan_start = drain_to_plan;
  assign expand_plan_count = valid_count_q;
  assign expand_plan_valid_map = valid_map_q;
  assign expand_plan_deadline = cur_q.deadline;
  assign expand_plan_carrier = cur_q.carrier;
  assign expand_plan_commit = plan_admit;
  assign expand_release_query_valid = drain_to_plan;
  assign expand_release_query_deadline = cur_q.deadline;
  assign expand_release_query_count = attempt_count_q;
  assign expand_release_gap_valid = state_q == LIST_REJECT
                                    && !release_expand_reject_waiting[cur_q.carrier];
  assign expand_release_gap_deadline = cur_q.deadline;
  assign expand_release_gap_seen = cur_q.seen;
  assign expand_release_insert_list = plan_admit;
  assign expand_release_insert_reject = state_q == LIST_NOTIFY && gap_used_q;
  assign expand_release_carrier = cur_q.carrier;

  // List context
  tk_list_ctx_t ctx;

  assign ctx = '{
    mode: mode_q,
    list_log: cfg_q.list_log,
    early_term: cfg_q.early_term,
    deadline: cur_q.deadline,
    threshold: cfg_q.threshold,
    rnti_enable: cfg_q.rnti_enable,
    rnti: cfg_q.rnti,
    timestamp: cur_q.timestamp,
    attempt_count: attempt_count_q
  };

  assign expand_dispatch_admit = plan_admit && valid_count_q != '0;
  assign expand_dispatch_carrier = cur_q.carrier;
  assign expand_dispatch_valid_map = valid_map_q;
  assign expand_dispatch_core_map = plan_expand_core_map;
  assign expand_dispatch_ctx = ctx;
  assign expand_dispatch_bank = cur_q.bank;
  assign expand_dispatch_window_base = cur_q.window_base;

  // Events to tk_out and the registers
  logic notify;

  assign notify = state_q == LIST_NOTIFY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_out_ctx_valid <= 1'b0;
      sched_out_ctx_carrier <= '0;
      sched_out_ctx <= '0;
      sched_out_reject_valid <= 1'b0;
      sched_out_reject_carrier <= '0;
      sched_out_reject_reason <= REASON_NONE;
      sched_out_reject_timestamp <= '0;
      sched_out_reject_list_log <= '0;
      sched_regs_reject <= '0;
    end else if (flush) begin
      sched_out_ctx_valid <= 1'b0;
      sched_out_reject_valid <= 1'b0;
      sched_regs_reject <= '0;
    end else begin
      sched_out_ctx_valid <= plan_admit;
      if (plan_admit) begin
        sched_out_ctx_carrier <= cur_q.carrier;
        sched_out_ctx <= ctx;
      end
      sched_out_reject_valid <= notify;
      sched_regs_reject <= '0;
      if (notify) begin
        sched_out_reject_carrier <= cur_q.carrier;
        sched_out_reject_reason <= reason_q;
        sched_out_reject_timestamp <= cur_q.timestamp;
        sched_out_reject_list_log <= cur_q.list_log;
        sched_regs_reject[cur_q.carrier] <= 1'b1;
      end
    end
  end

  // List-done requests, held until the merge takes them
  logic done_now;

  assign done_now = notify || (plan_admit && valid_count_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expand_top_done_req <= 1'b0;
      expand_top_done_carrier <= '0;
      expand_top_done_bank <= 1'b0;
    end else if (flush) begin
      expand_top_done_req <= 1'b0;
    end else if (done_now) begin
      expand_top_done_req <= 1'b1;
      expand_top_done_carrier <= cur_q.carrier;
      expand_top_done_bank <= cur_q.bank;
    end else if (top_expand_done_ack) begin
      expand_top_done_req <= 1'b0;
    end
  end

  // Fields read elsewhere or not at all
  logic unused_fields;

  assign unused_fields = ^{cfg_q.enable, cfg_q.mode, cfg_q.window_base, cfg_q.window_count,
                           cfg_q.deadline_offset, cfg_q.sizes, cand_q.reserved,
                           cand_q.reserved_al, cand_q.size_mask, arrive_cfg.enable,
                           arrive_cfg.mode, arrive_cfg.early_term, arrive_cfg.threshold,
                           arrive_cfg.sizes, arrive_cfg.rnti_enable, arrive_cfg.rnti,
                           load_cfg.enable, cur_q.reason};

endmodule : tk_sched_expand
