// Scheduler dispatch of admitted attempts

module tk_sched_dispatch
  import tk_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             flush,
  input  logic [CYCLE_W-1:0]               now,
  input  logic                             list_dispatch_admit,
  input  logic [CARRIER_W-1:0]             list_dispatch_carrier,
  input  logic [ATTEMPT_MAX-1:0]           list_dispatch_valid_map,
  input  logic [ATTEMPT_W:0]               list_dispatch_count,
  input  logic [ATTEMPT_MAX-1:0]           list_dispatch_core_map,
  input  tk_list_ctx_t                     list_dispatch_ctx,
  input  logic                             list_dispatch_bank,
  output logic                             dispatch_mem_req,
  output logic [STORE_ADDR_W-1:0]          dispatch_mem_addr,
  input  logic                             mem_dispatch_grant,
  input  tk_attempt_t                      mem_dispatch_attempt,
  input  logic                             mem_dispatch_pinned,
  input  logic [1:0]                       mem_dispatch_entry,
  input  logic [3:0]                       mem_dispatch_code_log,
  input  tk_rm_e                           mem_dispatch_rm,
  output logic                             sched_rrec_valid,
  input  logic                             rrec_sched_ready,
  output tk_rrec_job_t                     sched_rrec_job,
  input  logic                             rrec_sched_done,
  output logic                             sched_fset_load_valid,
  input  logic                             fset_sched_load_ready,
  output logic                             sched_fset_load_core,
  output tk_set_key_t                      sched_fset_load_key,
  output logic [1:0]                       sched_fset_load_entry,
  output logic                             sched_fset_load_pinned,
  input  logic                             fset_sched_load_done,
  output logic [1:0]                       sched_core_start_valid,
  input  logic [1:0]                       core_sched_start_ready,
  output tk_core_job_t [1:0]               sched_core_job,
  output logic [1:0]                       sched_core_pending,
  output logic [1:0]                       sched_regs_decode,
  output logic                             dispatch_top_done_valid,
  output logic [CARRIER_W-1:0]             dispatch_top_done_carrier,
  output logic                             dispatch_top_done_bank
);

  localparam int unsigned ListDepth = CARRIERS;
  localparam int unsigned ListPtrW = $clog2(ListDepth);
  localparam int unsigned StageDepth = 4;
  localparam int unsigned StagePtrW = $clog2(StageDepth);
  localparam int unsigned SeqW = 3;
  localparam int unsigned Cores = 2;
  localparam logic [7:0] SizeMinDci = 8'(A_MIN_DCI);
  localparam logic [K_W-1:0] CrcLength = K_W'(CRC_W);
  localparam logic [E_W-1:0] CceLlrs = E_W'(CCE_LLRS);
  localparam logic [CYCLE_W-1:0] TurnAhead = CORE_TURNAROUND + 1;

  // Carrier settings that dispatch needs
  typedef struct packed {
    tk_mode_e mode;
    logic [1:0] list_log;
    logic early_term;
    logic [RNTIS-1:0][RNTI_W-1:0] rnti;
    logic bank;
    logic [1:0] window_base;
  } carrier_ctx_t;

  // Admitted list waiting for fetch
  typedef struct packed {
    logic [CARRIER_W-1:0] carrier;
    logic [ATTEMPT_MAX-1:0] valid_map;
    logic [ATTEMPT_MAX-1:0] core_map;
    logic [ATTEMPT_W:0] count;
  } list_t;

  // Fetched attempt
  typedef struct packed {
    logic [SeqW-1:0] seq;
    logic [CARRIER_W-1:0] carrier;
    logic [ATTEMPT_W-1:0] attempt;
    logic core;
    logic last;
    logic [CCE_W-1:0] first_cce;
    logic [2:0] al_code;
    logic [3:0] code_log;
    tk_rm_e rm;
    tk_set_key_t key;
    logic [RNTIS-1:0] rnti_mask;
    logic [COST_W-1:0] predicted;
    logic pinned;
    logic [1:0] entry;
  } stage_t;

  // Carrier contexts, written at admission
  carrier_ctx_t [CARRIERS-1:0] ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q <= '0;
    end else if (list_dispatch_admit) begin
      ctx_q[list_dispatch_carrier] <= '{
        mode: list_dispatch_ctx.mode,
        list_log: list_dispatch_ctx.list_log,
        early_term: list_dispatch_ctx.early_term,
        rnti: list_dispatch_ctx.rnti,
        bank: list_dispatch_bank,
        window_base: list_dispatch_ctx.window_base
      };
    end
  end

  // Admitted lists in admission order
  list_t list_mem_q[ListDepth];
  logic [ListPtrW:0] list_wr_q;
  logic [ListPtrW:0] list_rd_q;
  logic list_open;
  list_t list_head;
  logic [ATTEMPT_W-1:0] fetch_index;
  logic [ATTEMPT_W:0] fetched_q;
  logic fetch_last;

  assign list_open = list_wr_q != list_rd_q;
  assign list_head = list_mem_q[list_rd_q[ListPtrW-1:0]];
  assign fetch_last = fetched_q + 1'b1 == list_head.count;

  // Keep the head list's attempts left in a register of their own, so that finding the next one
  // and clearing it reads no queue entry. The next list's map is taken as the head moves on.
  logic [ATTEMPT_MAX-1:0] head_map_q;
  logic [ATTEMPT_MAX-1:0] head_pick;
  logic [ListPtrW:0] list_next;
  logic head_next_new;
  logic head_from_admit;

  always_comb begin
    logic below;
    below = 1'b0;
    for (int a = 0; a < ATTEMPT_MAX; a++) begin
      head_pick[a] = head_map_q[a] && !below;
      below = below || head_map_q[a];
    end
  end

  always_comb begin
    fetch_index = '0;
    for (int a = 0; a < ATTEMPT_MAX; a++) begin
      fetch_index = fetch_index | (head_pick[a] ? ATTEMPT_W'(a) : '0);
    end
  end
  assign list_next = list_rd_q + 1'b1;
  assign head_next_new = list_dispatch_admit && list_wr_q == list_next;
  assign head_from_admit = list_dispatch_admit && !list_open;

  // Fetch into the staging queue
  stage_t stage_mem_q[StageDepth];
  logic [StagePtrW:0] stage_wr_q;
  logic [StagePtrW:0] stage_rd_q;
  logic [StagePtrW:0] stage_rrec_q;
  logic [StagePtrW:0] stage_set_q;
  logic [StagePtrW:0] stage_count;
  logic [SeqW-1:0] seq_q;
  logic fetch_busy_q;
  logic [CARRIER_W-1:0] fetch_carrier_q;
  logic [ATTEMPT_W-1:0] fetch_attempt_q;
  logic [ATTEMPT_MAX-1:0] fetch_core_map_q;
  logic fetch_last_q;
  logic fetch_grant;
  logic stage_retire;
  stage_t fetch_entry;

  assign stage_count = stage_wr_q - stage_rd_q;
  assign dispatch_mem_req = list_open
                            && stage_count + (StagePtrW + 1)'(fetch_busy_q)
                               < (StagePtrW + 1)'(StageDepth);
  assign dispatch_mem_addr = {list_head.carrier, 5'd0} + {1'b0, list_head.carrier, 4'd0}
                             + {2'b0, fetch_index};
  assign fetch_grant = dispatch_mem_req && mem_dispatch_grant;

  always_ff @(posedge clk) begin
    if (list_dispatch_admit) begin
      list_mem_q[list_wr_q[ListPtrW-1:0]] <= '{
        carrier: list_dispatch_carrier,
        valid_map: list_dispatch_valid_map,
        core_map: list_dispatch_core_map,
        count: list_dispatch_count
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_map_q <= '0;
    end else if (flush) begin
      head_map_q <= '0;
    end else if (fetch_grant && fetch_last) begin
      head_map_q <= head_next_new ? list_dispatch_valid_map
                    : list_mem_q[list_next[ListPtrW-1:0]].valid_map;
    end else if (fetch_grant) begin
      head_map_q <= head_map_q & ~head_pick;
    end else if (head_from_admit) begin
      head_map_q <= list_dispatch_valid_map;
    end
  end

  always_comb begin
    fetch_entry.seq = seq_q;
    fetch_entry.carrier = fetch_carrier_q;
    fetch_entry.attempt = fetch_attempt_q;
    fetch_entry.core = (fetch_attempt_q < ATTEMPT_W'(ATTEMPT_MAX)) ?
        fetch_core_map_q[fetch_attempt_q] : 1'b0;
    fetch_entry.last = fetch_last_q;
    fetch_entry.first_cce = mem_dispatch_attempt.first_cce;
    fetch_entry.al_code = mem_dispatch_attempt.al_code;
    fetch_entry.code_log = mem_dispatch_code_log;
    fetch_entry.rm = mem_dispatch_rm;
    fetch_entry.key.bcast = ctx_q[fetch_carrier_q].mode == MODE_BCAST;
    fetch_entry.key.e = CceLlrs << mem_dispatch_attempt.al_code;
    fetch_entry.key.k = (!fetch_entry.key.bcast && mem_dispatch_attempt.payload_size < SizeMinDci
                         ? SizeMinDci : mem_dispatch_attempt.payload_size) + CrcLength;
    fetch_entry.rnti_mask = mem_dispatch_attempt.rnti_mask;
    fetch_entry.predicted = mem_dispatch_attempt.predicted;
    fetch_entry.pinned = mem_dispatch_pinned;
    fetch_entry.entry = mem_dispatch_entry;
  end

  always_ff @(posedge clk) begin
    if (fetch_busy_q) begin
      stage_mem_q[stage_wr_q[StagePtrW-1:0]] <= fetch_entry;
    end
  end

  // Rate-recovery and set-load issue, each in admission order
  stage_t rrec_entry;
  stage_t set_entry;
  logic rrec_open;
  logic set_open;
  logic rrec_slot_ok;
  logic set_slot_ok;
  logic rrec_fire;
  logic set_fire;

  // Fill slot of each core: the attempt loaded or loading and not started
  stage_t fill_q[Cores];
  logic [Cores-1:0] fill_valid_q;
  logic [Cores-1:0] fill_rrec_done_q;
  logic [Cores-1:0] fill_set_done_q;
  logic [Cores-1:0] start_now;

  assign rrec_entry = stage_mem_q[stage_rrec_q[StagePtrW-1:0]];
  assign set_entry = stage_mem_q[stage_set_q[StagePtrW-1:0]];
  assign rrec_open = stage_rrec_q != stage_wr_q;
  assign set_open = stage_set_q != stage_wr_q;

  // A fill waits until the previous attempt on its core starts
  assign rrec_slot_ok = !fill_valid_q[rrec_entry.core] || start_now[rrec_entry.core]
                        || fill_q[rrec_entry.core].seq == rrec_entry.seq;
  assign set_slot_ok = !fill_valid_q[set_entry.core] || start_now[set_entry.core]
                       || fill_q[set_entry.core].seq == set_entry.seq;

  assign sched_rrec_valid = rrec_open && rrec_slot_ok;
  assign sched_fset_load_valid = set_open && set_slot_ok;
  assign rrec_fire = sched_rrec_valid && rrec_sched_ready;
  assign set_fire = sched_fset_load_valid && fset_sched_load_ready;

  assign sched_rrec_job = '{
    core: rrec_entry.core,
    bank: ctx_q[rrec_entry.carrier].bank,
    window_base: ctx_q[rrec_entry.carrier].window_base,
    first_cce: rrec_entry.first_cce,
    al_code: rrec_entry.al_code,
    code_log: rrec_entry.code_log,
    rm_mode: rrec_entry.rm,
    e: rrec_entry.key.e
  };
  assign sched_fset_load_core = set_entry.core;
  assign sched_fset_load_key = set_entry.key;
  assign sched_fset_load_entry = set_entry.entry;
  assign sched_fset_load_pinned = set_entry.pinned;

  assign stage_retire = stage_rd_q != stage_rrec_q && stage_rd_q != stage_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_wr_q <= '0;
      list_rd_q <= '0;
      stage_wr_q <= '0;
      stage_rd_q <= '0;
      stage_rrec_q <= '0;
      stage_set_q <= '0;
      seq_q <= '0;
      fetch_busy_q <= 1'b0;
      fetched_q <= '0;
    end else if (flush) begin
      list_wr_q <= '0;
      list_rd_q <= '0;
      stage_wr_q <= '0;
      stage_rd_q <= '0;
      stage_rrec_q <= '0;
      stage_set_q <= '0;
      seq_q <= '0;
      fetch_busy_q <= 1'b0;
      fetched_q <= '0;
    end else begin
      if (list_dispatch_admit) begin
        list_wr_q <= list_wr_q + 1'b1;
      end
      fetch_busy_q <= fetch_grant;
      if (fetch_grant && fetch_last) begin
        list_rd_q <= list_rd_q + 1'b1;
        fetched_q <= '0;
      end else if (fetch_grant) begin
        fetched_q <= fetched_q + 1'b1;
      end
      if (fetch_busy_q) begin
        stage_wr_q <= stage_wr_q + 1'b1;
        seq_q <= seq_q + 1'b1;
      end
      if (rrec_fire) begin
        stage_rrec_q <= stage_rrec_q + 1'b1;
      end
      if (set_fire) begin
        stage_set_q <= stage_set_q + 1'b1;
      end
      if (stage_retire) begin
        stage_rd_q <= stage_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_carrier_q <= '0;
      fetch_attempt_q <= '0;
      fetch_core_map_q <= '0;
      fetch_last_q <= 1'b0;
    end else if (fetch_grant) begin
      fetch_carrier_q <= list_head.carrier;
      fetch_attempt_q <= fetch_index;
      fetch_core_map_q <= list_head.core_map;
      fetch_last_q <= fetch_last;
    end
  end

  // Done order of the two shared units
  logic [1:0] rrec_order_q;
  logic [1:0] rrec_order_count_q;
  logic [1:0] set_order_q;
  logic [1:0] set_order_count_q;
  logic rrec_done_core;
  logic set_done_core;
  logic [Cores-1:0] rrec_done_now;
  logic [Cores-1:0] set_done_now;

  assign rrec_done_core = rrec_order_q[0];
  assign set_done_core = set_order_q[0];

  for (genvar k = 0; k < Cores; k++) begin : g_done_now
    assign rrec_done_now[k] = rrec_sched_done && rrec_done_core == 1'(k);
    assign set_done_now[k] = fset_sched_load_done && set_done_core == 1'(k);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrec_order_q <= '0;
      rrec_order_count_q <= '0;
      set_order_q <= '0;
      set_order_count_q <= '0;
    end else if (flush) begin
      rrec_order_q <= '0;
      rrec_order_count_q <= '0;
      set_order_q <= '0;
      set_order_count_q <= '0;
    end else begin
      case ({rrec_fire, rrec_sched_done})
        2'b10: begin
          rrec_order_q[rrec_order_count_q[0]] <= rrec_entry.core;
          rrec_order_count_q <= rrec_order_count_q + 2'd1;
        end
        2'b01: begin
          rrec_order_q <= {1'b0, rrec_order_q[1]};
          rrec_order_count_q <= rrec_order_count_q - 2'd1;
        end
        2'b11: begin
          if (rrec_order_count_q == 2'd1) begin
            rrec_order_q[0] <= rrec_entry.core;
          end else begin
            rrec_order_q <= {rrec_entry.core, rrec_order_q[1]};
          end
        end
        default: begin
        end
      endcase
      case ({set_fire, fset_sched_load_done})
        2'b10: begin
          set_order_q[set_order_count_q[0]] <= set_entry.core;
          set_order_count_q <= set_order_count_q + 2'd1;
        end
        2'b01: begin
          set_order_q <= {1'b0, set_order_q[1]};
          set_order_count_q <= set_order_count_q - 2'd1;
        end
        2'b11: begin
          if (set_order_count_q == 2'd1) begin
            set_order_q[0] <= set_entry.core;
          end else begin
            set_order_q <= {set_entry.core, set_order_q[1]};
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Start each core on its own job bus
  logic [Cores-1:0] turn_busy_q;
  logic [Cores-1:0][CYCLE_W-1:0] turn_time_q;
  logic [Cores-1:0][CYCLE_W-1:0] turn_next_q;

  for (genvar k = 0; k < Cores; k++) begin : g_start
    logic [CARRIER_W-1:0] job_carrier;

    assign sched_core_start_valid[k] = fill_valid_q[k]
                                       && (fill_rrec_done_q[k] || rrec_done_now[k])
                                       && (fill_set_done_q[k] || set_done_now[k])
                                       && (!turn_busy_q[k] || turn_time_q[k] == now);
    assign start_now[k] = sched_core_start_valid[k] && core_sched_start_ready[k];

    assign job_carrier = fill_q[k].carrier;
    assign sched_core_job[k] = '{
      carrier: job_carrier,
      attempt: fill_q[k].attempt,
      mode: ctx_q[job_carrier].mode,
      list_log: ctx_q[job_carrier].list_log,
      early_term: ctx_q[job_carrier].early_term,
      rnti_mask: fill_q[k].rnti_mask,
      rnti: ctx_q[job_carrier].rnti,
      predicted: fill_q[k].predicted
    };
  end

  // Precompute the turnaround end for a start in the next cycle, because the start decision
  // arrives late. The fill slot is written many cycles before its start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_busy_q <= '0;
      sched_regs_decode <= '0;
    end else if (flush) begin
      turn_busy_q <= '0;
      sched_regs_decode <= '0;
    end else begin
      sched_regs_decode <= start_now;
      for (int k = 0; k < Cores; k++) begin
        if (start_now[k]) begin
          turn_busy_q[k] <= 1'b1;
        end else if (turn_busy_q[k] && turn_time_q[k] == now) begin
          turn_busy_q[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_time_q <= '0;
      turn_next_q <= '0;
    end else begin
      for (int k = 0; k < Cores; k++) begin
        turn_next_q[k] <= now + CYCLE_W'(fill_q[k].predicted) + TurnAhead;
        if (start_now[k]) begin
          turn_time_q[k] <= turn_next_q[k];
        end
      end
    end
  end

  // Attempt pending per core, for the core's clock gates
  // It follows the fill slot's valid flag, but from a flop of its own, so that layout can place
  // it by the port.
  logic [Cores-1:0] pending_q;

  assign sched_core_pending = pending_q;

  // Fill slot updates
  for (genvar k = 0; k < Cores; k++) begin : g_fill
    logic rrec_into;
    logic set_into;
    logic rrec_new;
    logic set_new;

    assign rrec_into = rrec_fire && rrec_entry.core == 1'(k);
    assign set_into = set_fire && set_entry.core == 1'(k);
    assign rrec_new = rrec_into
                      && (!fill_valid_q[k] || start_now[k] || fill_q[k].seq != rrec_entry.seq);
    assign set_new = set_into
                     && (!fill_valid_q[k] || start_now[k] || fill_q[k].seq != set_entry.seq);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_q[k] <= '0;
      end else if (rrec_new || set_new) begin
        fill_q[k] <= rrec_new ? rrec_entry : set_entry;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_valid_q[k] <= 1'b0;
        fill_rrec_done_q[k] <= 1'b0;
        fill_set_done_q[k] <= 1'b0;
      end else if (flush) begin
        fill_valid_q[k] <= 1'b0;
        fill_rrec_done_q[k] <= 1'b0;
        fill_set_done_q[k] <= 1'b0;
      end else if (rrec_new || set_new) begin
        fill_valid_q[k] <= 1'b1;
        fill_rrec_done_q[k] <= 1'b0;
        fill_set_done_q[k] <= 1'b0;
      end else if (start_now[k]) begin
        fill_valid_q[k] <= 1'b0;
        fill_rrec_done_q[k] <= 1'b0;
        fill_set_done_q[k] <= 1'b0;
      end else begin
        if (rrec_done_now[k]) begin
          fill_rrec_done_q[k] <= 1'b1;
        end
        if (set_done_now[k]) begin
          fill_set_done_q[k] <= 1'b1;
        end
      end
    end

    // Raise after the attempt's first load, drop after its start
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[k] <= 1'b0;
      end else if (flush) begin
        pending_q[k] <= 1'b0;
      end else if (rrec_new || set_new) begin
        pending_q[k] <= 1'b1;
      end else if (start_now[k]) begin
        pending_q[k] <= 1'b0;
      end
    end
  end

  // List done after the last rate recovery of the list
  assign dispatch_top_done_valid = rrec_sched_done && fill_q[rrec_done_core].last;
  assign dispatch_top_done_carrier = fill_q[rrec_done_core].carrier;
  assign dispatch_top_done_bank = ctx_q[fill_q[rrec_done_core].carrier].bank;

  // Fields used only elsewhere
  logic unused_fields;

  assign unused_fields = ^{list_dispatch_ctx.deadline, list_dispatch_ctx.threshold,
                           list_dispatch_ctx.rnti_enable, list_dispatch_ctx.timestamp,
                           list_dispatch_ctx.attempt_count, list_dispatch_ctx.window_count,
                           mem_dispatch_attempt.cand_index,
                           mem_dispatch_attempt.size_index, mem_dispatch_attempt.invalid_reason,
                           list_head.valid_map};

endmodule : tk_sched_dispatch
