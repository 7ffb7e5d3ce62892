// Scheduler list expansion and attempt memory writes

module tk_sched_expand
  import tk_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             flush,
  input  tk_carrier_cfg_t [CARRIERS-1:0]   regs_all_cfg,
  output logic [CARRIER_W-1:0]             sched_regs_cand_carrier,
  output logic [CAND_W-1:0]                sched_regs_cand_index,
  input  tk_cand_t                         regs_sched_cand,
  output logic                             sched_fset_pred_valid,
  input  logic                             fset_sched_pred_ready,
  output tk_set_key_t                      sched_fset_pred_key,
  input  logic                             fset_sched_pred_valid,
  input  logic [3:0]                       fset_sched_pred_code_log,
  input  tk_rm_e                           fset_sched_pred_rm,
  input  logic [LIST_LOGS-1:0][COST_W-1:0] fset_sched_pred_cycles,
  input  logic [1:0]                       fset_sched_pred_entry,
  input  logic                             fset_sched_pred_pinned,
  output logic                             sched_fset_unpin_valid,
  output logic [1:0]                       sched_fset_unpin_entry,
  input  logic                             list_expand_idle,
  input  logic                             list_expand_load,
  input  logic                             list_expand_walk,
  input  logic                             list_expand_abort,
  input  logic                             list_expand_unpin,
  input  logic [CARRIER_W-1:0]             list_expand_carrier,
  input  logic                             list_expand_bank,
  input  logic [1:0]                       list_expand_window_base,
  input  logic [2:0]                       list_expand_window_count,
  input  logic [BANKS-1:0][QUARTERS*QUARTER_CCES-1:0] llrbuf_sched_complete,
  output logic                             expand_list_walk_done,
  output logic                             expand_list_drained,
  output logic [ATTEMPT_W:0]               expand_list_attempt_count,
  output logic [ATTEMPT_W:0]               expand_list_valid_count,
  output logic [ATTEMPT_MAX-1:0]           expand_list_valid_map,
  output logic                             expand_list_pinned,
  output tk_mode_e                         expand_list_mode,
  output tk_carrier_cfg_t                  expand_list_cfg,
  output logic                             expand_mem_req,
  output logic [STORE_ADDR_W-1:0]          expand_mem_addr,
  output tk_attempt_t                      expand_mem_attempt,
  output logic                             expand_mem_pinned,
  output logic [1:0]                       expand_mem_entry,
  output logic [3:0]                       expand_mem_code_log,
  output tk_rm_e                           expand_mem_rm,
  input  logic                             mem_expand_grant
);

  localparam int unsigned WindowCces = QUARTERS * QUARTER_CCES;
  localparam int unsigned PendDepth = 8;
  localparam int unsigned PendPtrW = $clog2(PendDepth);
  localparam logic [7:0] SizeMax = 8'(A_MAX);
  localparam logic [7:0] SizeMinDci = 8'(A_MIN_DCI);
  localparam logic [8:0] CrcLength = 9'(CRC_W);
  localparam logic [E_W-1:0] CceLlrs = E_W'(CCE_LLRS);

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

  // Settings of the list, copied at the load
  tk_carrier_cfg_t cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else if (list_expand_load) begin
      cfg_q <= regs_all_cfg[list_expand_carrier];
    end
  end

  // Candidate walk
  tk_cand_t cand_q;
  logic [CAND_W-1:0] cand_index_q;
  logic [SIZES-1:0] size_left_q;
  logic cand_last_q;
  logic [CAND_W-1:0] fetch_index_q;
  logic [ATTEMPT_W:0] attempt_count_q;
  logic walk_done_q;
  tk_carrier_cfg_t load_cfg;
  tk_mode_e load_mode;
  tk_mode_e mode_q;

  assign load_cfg = regs_all_cfg[list_expand_carrier];
  assign load_mode = load_cfg.mode == MODE_BCAST ? MODE_BCAST
                     : load_cfg.mode == MODE_KNOWN ? MODE_KNOWN : MODE_BLIND;
  assign sched_regs_cand_carrier = list_expand_carrier;
  assign sched_regs_cand_index = fetch_index_q;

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

  // Make one attempt in two cycles or pass one candidate in one. The idle cycle after each
  // attempt keeps the requests no closer than a cached prediction takes, so that a list whose
  // sets are all cached expands in a fixed time.
  logic [PendPtrW:0] pend_count;
  logic x1_valid_q;
  logic walk_room;
  logic walk_rest_q;
  logic cand_has;
  logic [SIZES-1:0] size_pick;
  logic [SIZES-1:0] size_rest;
  logic walk_emit;
  logic walk_advance;
  logic walk_step;

  assign walk_room = pend_count + (PendPtrW + 1)'(x1_valid_q)
                     < (PendPtrW + 1)'(PendDepth - 1);
  assign cand_has = cand_q.valid && size_left_q != '0
                    && attempt_count_q != (ATTEMPT_W + 1)'(ATTEMPT_MAX);
  assign size_pick = lowest_size(size_left_q);
  assign size_rest = size_left_q & ~size_pick;
  assign walk_step = list_expand_walk && !walk_done_q && !walk_rest_q && walk_room;
  assign walk_emit = walk_step && cand_has;
  assign walk_advance = walk_step && !cand_has;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_index_q <= '0;
      attempt_count_q <= '0;
      walk_done_q <= 1'b0;
      walk_rest_q <= 1'b0;
    end else if (flush) begin
      fetch_index_q <= '0;
      attempt_count_q <= '0;
      walk_done_q <= 1'b0;
      walk_rest_q <= 1'b0;
    end else if (list_expand_load) begin
      fetch_index_q <= CAND_W'(1);
      attempt_count_q <= '0;
      walk_done_q <= 1'b0;
      walk_rest_q <= 1'b0;
    end else if (list_expand_abort) begin
      walk_done_q <= 1'b1;
      walk_rest_q <= 1'b0;
    end else begin
      walk_rest_q <= walk_emit;
      if (walk_emit) begin
        attempt_count_q <= attempt_count_q + 1'b1;
      end
      if (walk_advance) begin
        if (cand_last_q) begin
          walk_done_q <= 1'b1;
        end else begin
          fetch_index_q <= fetch_index_q + 1'b1;
        end
      end
      if (list_expand_idle) begin
        fetch_index_q <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q <= '0;
      cand_index_q <= '0;
      size_left_q <= '0;
      cand_last_q <= 1'b0;
      mode_q <= MODE_BLIND;
    end else if (list_expand_load) begin
      cand_q <= regs_sched_cand;
      cand_index_q <= '0;
      size_left_q <= load_mode == MODE_BLIND ? regs_sched_cand.size_mask
                     : lowest_size(regs_sched_cand.size_mask);
      cand_last_q <= load_mode != MODE_BLIND;
      mode_q <= load_mode;
    end else begin
      if (walk_emit) begin
        size_left_q <= size_rest;
      end
      if (walk_advance && !cand_last_q) begin
        cand_q <= regs_sched_cand;
        cand_index_q <= fetch_index_q;
        size_left_q <= regs_sched_cand.size_mask;
        cand_last_q <= fetch_index_q == CAND_W'(CAND_MAX - 1);
      end
    end
  end

  // Complete flags of the list's window, taken at the load. The LLR sink keeps them stable
  // while the bank is searched.
  logic [WindowCces-1:0] window_flags_q;
  logic [CCE_W-1:0] window_shift;

  assign window_shift = {list_expand_window_base, 5'd0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_flags_q <= '0;
    end else if (list_expand_load) begin
      window_flags_q <= llrbuf_sched_complete[list_expand_bank] >> window_shift;
    end
  end

  // Flag a candidate range with a CCE that was not written completely
  logic [QUARTER_CCES/2-1:0] span;
  logic [WindowCces-1:0] span_mask;
  logic emit_incomplete;

  assign span = (QUARTER_CCES / 2)'((17'(1) << al_cces(cand_q.al_code)) - 1'b1);
  assign span_mask = WindowCces'(span) << cand_q.first_cce;
  assign emit_incomplete = (span_mask & ~window_flags_q) != '0;

  // Raw attempt register
  logic [CAND_W-1:0] x1_cand_q;
  logic [SIZE_W-1:0] x1_size_index_q;
  logic [CCE_W-1:0] x1_first_cce_q;
  logic [2:0] x1_al_code_q;
  logic [7:0] x1_size_q;
  logic [RNTIS-1:0] x1_rnti_mask_q;
  logic x1_incomplete_q;
  logic [RNTIS-1:0] emit_rnti;
  logic [SIZE_W-1:0] emit_size_index;

  assign emit_rnti = cand_q.rnti_mask & cfg_q.rnti_enable;
  assign emit_size_index = size_code(size_pick);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x1_valid_q <= 1'b0;
    end else if (flush) begin
      x1_valid_q <= 1'b0;
    end else begin
      x1_valid_q <= walk_emit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x1_cand_q <= '0;
      x1_size_index_q <= '0;
      x1_first_cce_q <= '0;
      x1_al_code_q <= '0;
      x1_size_q <= '0;
      x1_rnti_mask_q <= '0;
      x1_incomplete_q <= 1'b0;
    end else if (walk_emit) begin
        x1_cand_q <= cand_index_q;
        x1_size_index_q <= emit_size_index;
        x1_first_cce_q <= cand_q.first_cce;
        x1_al_code_q <= cand_q.al_code;
        x1_size_q <= cfg_q.sizes[emit_size_index];
        x1_rnti_mask_q <= mode_q == MODE_BCAST ? '0
                          : mode_q == MODE_KNOWN ? lowest_rnti(emit_rnti) : emit_rnti;
        x1_incomplete_q <= emit_incomplete;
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
  assign x1_range_limit = {list_expand_window_count, 5'd0};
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
    end else if (x1_incomplete_q) begin
      x1_reason = INVALID_INCOMPLETE;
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
  logic pend_req_send;
  logic pend_req_step;
  logic drop_q;
  logic req_hold_q;
  logic [PendPtrW:0] outstanding_q;
  logic pend_write_ready;
  logic pend_pop;

  assign pend_count = pend_wr_q - pend_rd_q;
  assign pend_req_valid = pend_mem_q[pend_req_q[PendPtrW-1:0]].valid;
  assign pend_req_key = pend_mem_q[pend_req_q[PendPtrW-1:0]].key;
  assign pend_head_valid = pend_mem_q[pend_rd_q[PendPtrW-1:0]].valid;
  assign pend_head_attempt = pend_mem_q[pend_rd_q[PendPtrW-1:0]].attempt;
  assign pend_req_open = pend_req_q != pend_wr_q;
  assign pend_req_send = pend_req_valid && (!drop_q || req_hold_q);
  assign sched_fset_pred_valid = pend_req_open && pend_req_send;
  assign sched_fset_pred_key = pend_req_key;
  assign pend_req_step = pend_req_open && (!pend_req_send || fset_sched_pred_ready);

  // Drop the list's requests not yet presented once it is rejected, keeping the one that is
  // presented until it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
      req_hold_q <= 1'b0;
      outstanding_q <= '0;
    end else if (flush) begin
      drop_q <= 1'b0;
      req_hold_q <= 1'b0;
      outstanding_q <= '0;
    end else begin
      if (list_expand_load) begin
        drop_q <= 1'b0;
      end else if (list_expand_abort) begin
        drop_q <= 1'b1;
      end
      req_hold_q <= sched_fset_pred_valid && !fset_sched_pred_ready;
      outstanding_q <= outstanding_q + (PendPtrW + 1)'(sched_fset_pred_valid
                                                     && fset_sched_pred_ready)
                       - (PendPtrW + 1)'(fset_sched_pred_valid);
    end
  end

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
        cycles: fset_sched_pred_cycles[cfg_q.list_log],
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

  assign pend_write_ready = !drop_q && pend_rd_q != pend_req_q
                            && (!pend_head_valid || pred_ready);
  assign expand_mem_req = pend_write_ready;

  // Take every answer of a dropped list, keeping its pin for the unpin walk
  logic drop_take;

  assign drop_take = drop_q && pred_ready;
  assign pend_pop = pend_write_ready && mem_expand_grant;
  assign expand_mem_addr = {list_expand_carrier, 5'd0} + {1'b0, list_expand_carrier, 4'd0}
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
      if (drop_q) begin
        pend_rd_q <= pend_req_q;
      end else if (pend_pop) begin
        pend_rd_q <= pend_rd_q + 1'b1;
      end
      if (fset_sched_pred_valid) begin
        pred_wr_q <= pred_wr_q + 1'b1;
      end
      if ((pend_pop && pend_head_valid) || drop_take) begin
        pred_rd_q <= pred_rd_q + 1'b1;
      end
    end
  end

  // Unpin walk over the pinned map
  logic [ATTEMPT_MAX-1:0] unpin_pick;

  // Find the lowest pinned attempt with a prefix OR rather than an increment, so that
  // synthesis does not build a carry chain across the whole map.
  always_comb begin
    logic below;
    below = 1'b0;
    for (int a = 0; a < ATTEMPT_MAX; a++) begin
      unpin_pick[a] = pinned_map_q[a] && !below;
      below = below || pinned_map_q[a];
    end
  end

  // Select its entry from the one-hot pick, and register the unpin so that the set cache counts
  // it from a flop
  logic unpin_take;
  logic [1:0] unpin_entry;

  always_comb begin
    unpin_entry = '0;
    for (int a = 0; a < ATTEMPT_MAX; a++) begin
      unpin_entry = unpin_entry | ({2{unpin_pick[a]}} & entry_map_q[a]);
    end
  end

  assign unpin_take = list_expand_unpin && pinned_map_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_fset_unpin_valid <= 1'b0;
      sched_fset_unpin_entry <= '0;
    end else if (flush) begin
      sched_fset_unpin_valid <= 1'b0;
    end else begin
      sched_fset_unpin_valid <= unpin_take;
      if (unpin_take) begin
        sched_fset_unpin_entry <= unpin_entry;
      end
    end
  end

  // Note each written attempt a cycle later, off the path of the memory grant
  logic written_q;
  logic written_valid_q;
  logic written_pinned_q;
  logic [1:0] written_entry_q;
  logic [ATTEMPT_W-1:0] written_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
      written_q <= 1'b0;
      written_valid_q <= 1'b0;
    end else if (flush) begin
      write_index_q <= '0;
      written_q <= 1'b0;
      written_valid_q <= 1'b0;
    end else begin
      written_q <= pend_pop;
      written_valid_q <= pend_pop && pend_head_valid;
      if (list_expand_load) begin
        write_index_q <= '0;
      end else if (pend_pop || (drop_take && pred_head.pinned)) begin
        write_index_q <= write_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_pinned_q <= 1'b0;
      written_entry_q <= '0;
      written_index_q <= '0;
    end else if (pend_pop) begin
      written_pinned_q <= pred_head.pinned;
      written_entry_q <= pred_head.entry;
      written_index_q <= write_index_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_count_q <= '0;
      valid_map_q <= '0;
      pinned_map_q <= '0;
      entry_map_q <= '0;
    end else if (flush) begin
      valid_count_q <= '0;
      valid_map_q <= '0;
      pinned_map_q <= '0;
      entry_map_q <= '0;
    end else if (list_expand_load) begin
      valid_count_q <= '0;
      valid_map_q <= '0;
      pinned_map_q <= '0;
    end else if (written_valid_q || drop_take) begin
      if (written_valid_q) begin
        valid_count_q <= valid_count_q + 1'b1;
        valid_map_q[written_index_q] <= 1'b1;
        pinned_map_q[written_index_q] <= written_pinned_q;
        entry_map_q[written_index_q] <= written_entry_q;
      end
      if (drop_take && pred_head.pinned) begin
        pinned_map_q[write_index_q] <= 1'b1;
        entry_map_q[write_index_q] <= pred_head.entry;
      end
    end else if (unpin_take) begin
      pinned_map_q <= pinned_map_q & ~unpin_pick;
    end else if (list_expand_idle) begin
      pinned_map_q <= '0;
    end
  end

  // Results for the list sequence
  assign expand_list_walk_done = walk_done_q;
  assign expand_list_drained = walk_done_q && !x1_valid_q && pend_count == '0 && !written_q
                               && outstanding_q == '0 && !pred_ready;
  assign expand_list_attempt_count = attempt_count_q;
  assign expand_list_valid_count = valid_count_q;
  assign expand_list_valid_map = valid_map_q;
  assign expand_list_pinned = pinned_map_q != '0;
  assign expand_list_mode = mode_q;
  assign expand_list_cfg = cfg_q;

  // Fields read elsewhere or not at all
  logic unused_fields;

  assign unused_fields = ^{cand_q.reserved, cand_q.reserved_al, cand_q.size_mask,
                           load_cfg.enable, load_cfg.list_log, load_cfg.early_term,
                           load_cfg.window_base, load_cfg.window_count,
                           load_cfg.deadline_offset, load_cfg.threshold, load_cfg.sizes,
                           load_cfg.rnti_enable, load_cfg.rnti};

endmodule : tk_sched_expand
