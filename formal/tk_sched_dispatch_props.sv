// Conservation proofs of the scheduler with dispatch

module tk_sched_dispatch_props
  import tk_pkg::*;
(
  input logic                            clk,
  input logic                            rst_n,
  input logic                            flush,
  input logic [CYCLE_W-1:0]              now,
  input tk_carrier_cfg_t [CARRIERS-1:0]  regs_all_cfg,
  input logic                            llrbuf_sched_trigger_valid,
  input logic [CARRIER_W-1:0]            llrbuf_sched_trigger_carrier,
  input logic                            llrbuf_sched_trigger_bank,
  input logic                            sched_llrbuf_done_valid,
  input logic [CARRIER_W-1:0]            sched_llrbuf_done_carrier,
  input logic                            sched_llrbuf_done_bank,
  input logic [ATTEMPT_W:0]              expand_list_attempt_count,
  input logic [ATTEMPT_W:0]              expand_list_valid_count,
  input logic [ATTEMPT_MAX-1:0]          expand_list_valid_map,
  input logic                            list_plan_start,
  input logic [CYCLE_W-1:0]              list_plan_deadline,
  input logic                            plan_list_done,
  input logic                            plan_list_miss,
  input logic [ATTEMPT_MAX-1:0]          plan_list_core_map,
  input logic                            list_release_take_valid,
  input logic [CARRIER_W-1:0]            list_release_take_carrier,
  input logic [CYCLE_W-1:0]              list_release_take_start,
  input logic [CYCLE_W-1:0]              list_release_take_end,
  input logic [ATTEMPT_W:0]              list_release_take_count,
  input logic [CARRIERS-1:0]             list_release_cut,
  input logic                            list_plan_commit,
  input logic [CARRIER_W-1:0]            list_plan_carrier,
  input logic [CARRIERS-1:0]             release_reject_handover,
  input logic                            list_dispatch_admit,
  input logic                            list_dispatch_bank,
  input logic                            sched_rrec_valid,
  input logic                            rrec_sched_ready,
  input logic                            rrec_sched_done,
  input logic [CARRIER_W-1:0]            rrec_carrier,
  input logic [ATTEMPT_W-1:0]            rrec_attempt,
  input logic                            sched_fset_load_valid,
  input logic                            fset_sched_load_ready,
  input logic                            fset_sched_load_done,
  input logic [1:0]                      sched_core_start_valid,
  input logic [1:0]                      core_sched_start_ready,
  input tk_core_job_t [1:0]              sched_core_job,
  input logic                            dispatch_empty,
  input logic                            dispatch_top_done_valid,
  input logic [CARRIER_W-1:0]            dispatch_top_done_carrier,
  input logic                            dispatch_top_done_bank,
  input logic                            sched_out_release_valid,
  input logic                            out_sched_release_ready,
  input logic [CARRIER_W-1:0]            sched_out_release_carrier,
  input logic [ATTEMPT_W-1:0]            sched_out_release_attempt,
  input logic                            sched_out_release_last,
  input logic                            sched_out_release_reject,
  input logic                            sched_out_release_list_reject,
  input logic [CYCLE_W-1:0]              sched_out_release_cycle,
  input logic                            out_sched_list_done_valid,
  input logic [CARRIER_W-1:0]            out_sched_list_done_carrier,
  input logic [CARRIERS-1:0]             window_held,
  input logic [CARRIERS-1:0][CYCLE_W-1:0] window_start,
  input logic [CARRIERS-1:0][CYCLE_W-1:0] window_end
);

  localparam logic [CYCLE_W-1:0] RANGE = CYCLE_W'(1) << 24;
  localparam int LOAD_MIN = 2;

  // Start from reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  // Check the release rules, with the output unit's list-done assumed there
  tk_sched_release_rules u_rules (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .init(init_q),
    .now(now),
    .take_valid(list_release_take_valid),
    .take_carrier(list_release_take_carrier),
    .take_start(list_release_take_start),
    .take_end(list_release_take_end),
    .take_count(list_release_take_count),
    .cut(list_release_cut),
    .admit_valid(list_plan_commit),
    .admit_carrier(list_plan_carrier),
    .handover(release_reject_handover),
    .sched_out_release_valid(sched_out_release_valid),
    .out_sched_release_ready(out_sched_release_ready),
    .sched_out_release_carrier(sched_out_release_carrier),
    .sched_out_release_attempt(sched_out_release_attempt),
    .sched_out_release_last(sched_out_release_last),
    .sched_out_release_reject(sched_out_release_reject),
    .sched_out_release_list_reject(sched_out_release_list_reject),
    .sched_out_release_cycle(sched_out_release_cycle),
    .out_sched_list_done_valid(out_sched_list_done_valid),
    .out_sched_list_done_carrier(out_sched_list_done_carrier),
    .window_held(window_held),
    .window_start(window_start),
    .window_end(window_end)
  );

`ifdef FORMAL

  function automatic logic is_before(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    return $signed(a - b) < 0;
  endfunction

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Watch one attempt of one carrier. The registers keep their arbitrary power-up value, so the
  // proof covers every choice.
  logic [CARRIER_W-1:0] watch_carrier;
  logic [ATTEMPT_W-1:0] watch_attempt;

  always_ff @(posedge clk) begin
    watch_carrier <= watch_carrier;
    watch_attempt <= watch_attempt;
  end

  always_comb begin
    assume (watch_attempt < ATTEMPT_W'(ATTEMPT_MAX));
  end

  // Keep every deadline within a small range of the counter
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) assume (regs_all_cfg[c].deadline_offset < RANGE);
  end

  // Trigger only a bank that its last list has freed
  logic [CARRIERS-1:0][1:0] trigger_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_open_q <= '0;
    end else if (flush) begin
      trigger_open_q <= '0;
    end else begin
      if (sched_llrbuf_done_valid) begin
        trigger_open_q[sched_llrbuf_done_carrier][sched_llrbuf_done_bank] <= 1'b0;
      end
      if (llrbuf_sched_trigger_valid) begin
        trigger_open_q[llrbuf_sched_trigger_carrier][llrbuf_sched_trigger_bank] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && !flush && llrbuf_sched_trigger_valid) begin
      assume (!trigger_open_q[llrbuf_sched_trigger_carrier][llrbuf_sched_trigger_bank]);
    end
  end

  // Let expansion give at most 48 attempts, a valid count equal to the bits of its valid map,
  // no valid attempt past the count, and hold all three from its drain until the plan answers
  logic plan_busy_q;
  logic [1:0] plan_age_q;
  logic [ATTEMPT_W:0] held_attempt_count_q;
  logic [ATTEMPT_W:0] held_valid_count_q;
  logic [ATTEMPT_MAX-1:0] held_valid_map_q;
  logic [ATTEMPT_W:0] valid_bits;

  always_comb begin
    valid_bits = '0;
    for (int a = 0; a < ATTEMPT_MAX; a++) valid_bits += (ATTEMPT_W + 1)'(expand_list_valid_map[a]);
  end

  always_comb begin
    if (rst_n && !flush && list_plan_start) begin
      assume (expand_list_attempt_count <= (ATTEMPT_W + 1)'(ATTEMPT_MAX));
      assume (expand_list_valid_count == valid_bits);
      for (int a = 0; a < ATTEMPT_MAX; a++) begin
        if (expand_list_valid_map[a]) assume ((ATTEMPT_W + 1)'(a) < expand_list_attempt_count);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (list_plan_start) begin
      held_attempt_count_q <= expand_list_attempt_count;
      held_valid_count_q <= expand_list_valid_count;
      held_valid_map_q <= expand_list_valid_map;
    end
  end

  always_comb begin
    if (rst_n && !flush && plan_busy_q) begin
      assume (expand_list_attempt_count == held_attempt_count_q);
      assume (expand_list_valid_count == held_valid_count_q);
      assume (expand_list_valid_map == held_valid_map_q);
    end
  end

  // Let the planner answer no sooner than its fastest plan, once per start, and meet the
  // deadline with at least the release lead to spare when it admits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_busy_q <= 1'b0;
      plan_age_q <= '0;
    end else if (flush) begin
      plan_busy_q <= 1'b0;
    end else if (list_plan_start) begin
      plan_busy_q <= 1'b1;
      plan_age_q <= '0;
    end else begin
      if (plan_list_done) plan_busy_q <= 1'b0;
      if (plan_age_q != 2'd3) plan_age_q <= plan_age_q + 2'd1;
    end
  end

  always_comb begin
    if (rst_n && !flush && plan_list_done) begin
      assume (plan_busy_q && plan_age_q == 2'd3 && !list_plan_start);
      if (!plan_list_miss) assume (!is_before(list_plan_deadline, now + CYCLE_W'(ADMIT_LEAD)));
    end
  end

  // Let rate recovery and the set loads take one job at a time and report each done once, no
  // sooner than two cycles after its handshake
  logic rrec_fire;
  logic rrec_busy_q;
  logic [1:0] rrec_age_q;
  logic set_fire;
  logic set_busy_q;
  logic [1:0] set_age_q;

  assign rrec_fire = sched_rrec_valid && rrec_sched_ready;
  assign set_fire = sched_fset_load_valid && fset_sched_load_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrec_busy_q <= 1'b0;
      rrec_age_q <= '0;
      set_busy_q <= 1'b0;
      set_age_q <= '0;
    end else if (flush) begin
      rrec_busy_q <= 1'b0;
      set_busy_q <= 1'b0;
    end else begin
      if (rrec_fire) begin
        rrec_busy_q <= 1'b1;
        rrec_age_q <= 2'd1;
      end else begin
        if (rrec_sched_done) rrec_busy_q <= 1'b0;
        if (rrec_age_q != 2'd3) rrec_age_q <= rrec_age_q + 2'd1;
      end
      if (set_fire) begin
        set_busy_q <= 1'b1;
        set_age_q <= 2'd1;
      end else begin
        if (fset_sched_load_done) set_busy_q <= 1'b0;
        if (set_age_q != 2'd3) set_age_q <= set_age_q + 2'd1;
      end
    end
  end

  always_comb begin
    if (rst_n && !flush) begin
      if (rrec_sched_ready) assume (!rrec_busy_q || rrec_sched_done);
      if (rrec_sched_done) assume (rrec_busy_q && rrec_age_q >= 2'(LOAD_MIN));
      if (fset_sched_load_ready) assume (!set_busy_q || fset_sched_load_done);
      if (fset_sched_load_done) assume (set_busy_q && set_age_q >= 2'(LOAD_MIN));
    end
  end

  // Model each core as running its attempt for the predicted length and ending it in the cycle
  // after. The cores' start ready stays free.
  logic [1:0] start_fire;
  logic [1:0] run_q;
  logic [1:0][COST_W-1:0] left_q;
  logic [1:0][CARRIER_W-1:0] run_carrier_q;
  logic [1:0][ATTEMPT_W-1:0] run_attempt_q;
  logic [1:0] end_now;

  for (genvar k = 0; k < 2; k++) begin : g_core
    assign start_fire[k] = sched_core_start_valid[k] && core_sched_start_ready[k];
    assign end_now[k] = run_q[k] && left_q[k] == '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_q[k] <= 1'b0;
        left_q[k] <= '0;
        run_carrier_q[k] <= '0;
        run_attempt_q[k] <= '0;
      end else if (flush) begin
        run_q[k] <= 1'b0;
      end else if (start_fire[k]) begin
        run_q[k] <= 1'b1;
        left_q[k] <= sched_core_job[k].predicted;
        run_carrier_q[k] <= sched_core_job[k].carrier;
        run_attempt_q[k] <= sched_core_job[k].attempt;
      end else if (end_now[k]) begin
        run_q[k] <= 1'b0;
      end else if (run_q[k]) begin
        left_q[k] <= left_q[k] - 1'b1;
      end
    end
  end

  // Follow the watched attempt from its admission to the end of its list
  logic list_live_q;
  logic list_cut_q;
  logic member_q;
  logic valid_q;
  logic core_q;
  logic bank_q;
  logic any_valid_q;
  logic started_q;
  logic ended_q;
  logic read_q;
  logic released_q;
  logic done_q;
  logic rrec_watch_q;
  logic admit_watch;
  logic list_end_watch;
  logic [1:0] start_watch;
  logic [1:0] end_watch;
  logic read_watch;
  logic release_watch;
  logic release_carrier_watch;
  logic done_watch;

  assign admit_watch = list_plan_commit && list_plan_carrier == watch_carrier;
  assign list_end_watch = out_sched_list_done_valid && out_sched_list_done_carrier == watch_carrier;
  for (genvar k = 0; k < 2; k++) begin : g_watch
    assign start_watch[k] = start_fire[k] && sched_core_job[k].carrier == watch_carrier
                            && sched_core_job[k].attempt == watch_attempt;
    assign end_watch[k] = end_now[k] && run_carrier_q[k] == watch_carrier
                          && run_attempt_q[k] == watch_attempt;
  end
  assign read_watch = rrec_sched_done && rrec_watch_q;
  assign release_carrier_watch = sched_out_release_valid && out_sched_release_ready
                                 && !sched_out_release_reject && !sched_out_release_list_reject
                                 && sched_out_release_carrier == watch_carrier;
  assign release_watch = release_carrier_watch && sched_out_release_attempt == watch_attempt;
  assign done_watch = dispatch_top_done_valid && dispatch_top_done_carrier == watch_carrier;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_live_q <= 1'b0;
      list_cut_q <= 1'b0;
      member_q <= 1'b0;
      valid_q <= 1'b0;
      core_q <= 1'b0;
      bank_q <= 1'b0;
      any_valid_q <= 1'b0;
      started_q <= 1'b0;
      ended_q <= 1'b0;
      read_q <= 1'b0;
      released_q <= 1'b0;
      done_q <= 1'b0;
      rrec_watch_q <= 1'b0;
    end else if (flush) begin
      list_live_q <= 1'b0;
      list_cut_q <= 1'b0;
      member_q <= 1'b0;
      valid_q <= 1'b0;
      rrec_watch_q <= 1'b0;
    end else begin
      if (rrec_fire) rrec_watch_q <= rrec_carrier == watch_carrier && rrec_attempt == watch_attempt;
      if (start_watch != '0) started_q <= 1'b1;
      if (end_watch != '0) ended_q <= 1'b1;
      if (read_watch) read_q <= 1'b1;
      if (release_watch) released_q <= 1'b1;
      if (done_watch) done_q <= 1'b1;
      if (list_end_watch) begin
        list_live_q <= 1'b0;
        list_cut_q <= 1'b0;
        member_q <= 1'b0;
        valid_q <= 1'b0;
      end
      if (list_release_cut[watch_carrier]) list_cut_q <= 1'b1;
      if (admit_watch) begin
        list_live_q <= 1'b1;
        member_q <= (ATTEMPT_W + 1)'(watch_attempt) < expand_list_attempt_count;
        valid_q <= expand_list_valid_map[watch_attempt];
        core_q <= plan_list_core_map[watch_attempt];
        bank_q <= list_dispatch_bank;
        any_valid_q <= list_dispatch_admit;
        started_q <= 1'b0;
        ended_q <= 1'b0;
        read_q <= 1'b0;
        released_q <= 1'b0;
        done_q <= 1'b0;
      end
    end
  end

  // Let the output unit end the watched carrier's list only once as many of its attempts have
  // ended as it has valid ones, which the plan, free here, makes sure of
  logic [ATTEMPT_W:0] valid_count_q;
  logic [ATTEMPT_W:0] ended_count_q;
  logic [1:0] end_carrier_watch;

  for (genvar k = 0; k < 2; k++) begin : g_end_carrier
    assign end_carrier_watch[k] = end_now[k] && run_carrier_q[k] == watch_carrier;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_count_q <= '0;
      ended_count_q <= '0;
    end else if (admit_watch) begin
      valid_count_q <= expand_list_valid_count;
      ended_count_q <= '0;
    end else begin
      ended_count_q <= ended_count_q + (ATTEMPT_W + 1)'(end_carrier_watch[0])
                       + (ATTEMPT_W + 1)'(end_carrier_watch[1]);
    end
  end

  always_comb begin
    if (rst_n && !flush && list_end_watch) assume (ended_count_q == valid_count_q);
  end

  // Check that the watched attempt is started once, on its planned core, only when admitted and
  // valid, and never on a core that still runs an attempt
  always_comb begin
    if (rst_n && !init_q && !flush) begin
      for (int k = 0; k < 2; k++) begin
        if (start_watch[k]) begin
          assert (member_q && valid_q && !started_q);
          assert (core_q == 1'(k));
        end
        if (sched_core_start_valid[k]) assert (!run_q[k]);
      end
    end
  end

  // Check that dispatch holds an admitted valid attempt until it starts
  always_comb begin
    if (rst_n && !init_q && !flush && member_q && valid_q && !started_q) assert (!dispatch_empty);
  end

  // Check that the watched attempt ends once and is read before its list's done
  always_comb begin
    if (rst_n && !init_q && !flush) begin
      if (end_watch != '0) assert (started_q && !ended_q);
      if (read_watch) assert (member_q && valid_q && !read_q && !started_q);
      if (done_watch) begin
        assert (list_live_q && any_valid_q && !done_q && dispatch_top_done_bank == bank_q);
        if (member_q && valid_q) assert (read_q || read_watch);
      end
    end
  end

  // Check that every release command of a list is for an admitted attempt, once, and that the
  // list ends with its attempts released and its done sent
  always_comb begin
    if (rst_n && !init_q && !flush) begin
      if (release_carrier_watch) assert (list_live_q);
      if (release_watch) assert (member_q && !released_q);
      if (list_end_watch) begin
        assert (list_live_q != list_cut_q);
        if (member_q) assert (released_q);
        if (any_valid_q) assert (done_q);
      end
      if (admit_watch) assert (!list_live_q && !list_cut_q);
      if (list_release_cut[watch_carrier]) assert (!list_live_q && !list_cut_q);
      if (sched_llrbuf_done_valid) begin
        assert (trigger_open_q[sched_llrbuf_done_carrier][sched_llrbuf_done_bank]);
      end
    end
  end

`ifdef TK_INDUCT

  // Helper invariants of the induction: the core model against the turnaround of dispatch
  localparam logic [CYCLE_W-1:0] TURN_AHEAD = CORE_TURNAROUND + 1;

  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < 2; k++) begin
        if (run_q[k]) begin
          assert (u_dispatch.turn_busy_q[k]);
          assert (u_dispatch.turn_time_q[k] - now > CYCLE_W'(left_q[k]));
          assert (u_dispatch.turn_time_q[k] - now <= CYCLE_W'(left_q[k]) + TURN_AHEAD);
        end
        if (sched_core_start_valid[k]) begin
          assert (u_dispatch.turn_next_q[k]
                  == now - 1'b1 + CYCLE_W'(u_dispatch.fill_q[k].predicted) + TURN_AHEAD);
        end
      end
    end
  end

`endif

`endif

endmodule : tk_sched_dispatch_props

bind tk_sched tk_sched_dispatch_props u_dispatch_props (
  .clk                         (clk),
  .rst_n                       (rst_n),
  .flush                       (flush),
  .now                         (sched_all_now),
  .regs_all_cfg                (regs_all_cfg),
  .llrbuf_sched_trigger_valid  (llrbuf_sched_trigger_valid),
  .llrbuf_sched_trigger_carrier(llrbuf_sched_trigger_carrier),
  .llrbuf_sched_trigger_bank   (llrbuf_sched_trigger_bank),
  .sched_llrbuf_done_valid     (sched_llrbuf_done_valid),
  .sched_llrbuf_done_carrier   (sched_llrbuf_done_carrier),
  .sched_llrbuf_done_bank      (sched_llrbuf_done_bank),
  .expand_list_attempt_count   (expand_list_attempt_count),
  .expand_list_valid_count     (expand_list_valid_count),
  .expand_list_valid_map       (expand_list_valid_map),
  .list_plan_start             (list_plan_start),
  .list_plan_deadline          (list_plan_deadline),
  .plan_list_done              (plan_list_done),
  .plan_list_miss              (plan_list_miss),
  .plan_list_core_map          (plan_list_core_map),
  .list_release_take_valid     (list_release_take_valid),
  .list_release_take_carrier   (list_release_take_carrier),
  .list_release_take_start     (list_release_take_start),
  .list_release_take_end       (list_release_take_end),
  .list_release_take_count     (list_release_take_count),
  .list_release_cut            (list_release_cut),
  .list_plan_commit            (list_plan_commit),
  .list_plan_carrier           (list_plan_carrier),
  .release_reject_handover     (release_reject_handover),
  .list_dispatch_admit         (list_dispatch_admit),
  .list_dispatch_bank          (list_dispatch_bank),
  .sched_rrec_valid            (sched_rrec_valid),
  .rrec_sched_ready            (rrec_sched_ready),
  .rrec_sched_done             (rrec_sched_done),
  .rrec_carrier                (u_dispatch.rrec_entry.carrier),
  .rrec_attempt                (u_dispatch.rrec_entry.attempt),
  .sched_fset_load_valid       (sched_fset_load_valid),
  .fset_sched_load_ready       (fset_sched_load_ready),
  .fset_sched_load_done        (fset_sched_load_done),
  .sched_core_start_valid      (sched_core_start_valid),
  .core_sched_start_ready      (core_sched_start_ready),
  .sched_core_job              (sched_core_job),
  .dispatch_empty              (u_dispatch.list_wr_q == u_dispatch.list_rd_q
                                && !u_dispatch.fetch_busy_q
                                && u_dispatch.stage_wr_q == u_dispatch.stage_rd_q
                                && u_dispatch.fill_valid_q == '0),
  .dispatch_top_done_valid     (dispatch_top_done_valid),
  .dispatch_top_done_carrier   (dispatch_top_done_carrier),
  .dispatch_top_done_bank      (dispatch_top_done_bank),
  .sched_out_release_valid     (sched_out_release_valid),
  .out_sched_release_ready     (out_sched_release_ready),
  .sched_out_release_carrier   (sched_out_release_carrier),
  .sched_out_release_attempt   (sched_out_release_attempt),
  .sched_out_release_last      (sched_out_release_last),
  .sched_out_release_reject    (sched_out_release_reject),
  .sched_out_release_list_reject(sched_out_release_list_reject),
  .sched_out_release_cycle     (sched_out_release_cycle),
  .out_sched_list_done_valid   (out_sched_list_done_valid),
  .out_sched_list_done_carrier (out_sched_list_done_carrier),
  .window_held                 (u_release.held_q),
  .window_start                (u_release.start_q),
  .window_end                  (u_release.end_q)
);
