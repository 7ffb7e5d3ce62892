// Scheduler attempt conservation checker

module tk_sched_dispatch_check
  import tk_pkg::*;
(
  input logic                       clk,
  input logic                       rst_n,
  input logic                       flush,
  input logic                       list_plan_commit,
  input logic [CARRIER_W-1:0]       list_plan_carrier,
  input logic [ATTEMPT_W:0]         expand_list_attempt_count,
  input logic [ATTEMPT_MAX-1:0]     expand_list_valid_map,
  input logic                       list_dispatch_admit,
  input logic                       list_dispatch_bank,
  input logic [ATTEMPT_MAX-1:0]     list_dispatch_core_map,
  input logic                       rrec_fire,
  input logic                       rrec_sched_done,
  input logic [CARRIER_W-1:0]       rrec_carrier,
  input logic [ATTEMPT_W-1:0]       rrec_attempt,
  input logic                       set_fire,
  input logic                       fset_sched_load_done,
  input logic [CARRIER_W-1:0]       set_carrier,
  input logic [ATTEMPT_W-1:0]       set_attempt,
  input logic [1:0]                 sched_core_pending,
  input logic [1:0]                 sched_core_start_valid,
  input logic [1:0]                 core_sched_start_ready,
  input tk_core_job_t [1:0]         sched_core_job,
  input logic [1:0]                 core_sched_busy,
  input logic                       dispatch_empty,
  input logic                       dispatch_top_done_valid,
  input logic [CARRIER_W-1:0]       dispatch_top_done_carrier,
  input logic                       dispatch_top_done_bank,
  input logic                       sched_out_release_valid,
  input logic                       out_sched_release_ready,
  input logic [CARRIER_W-1:0]       sched_out_release_carrier,
  input logic [ATTEMPT_W-1:0]       sched_out_release_attempt,
  input logic                       sched_out_release_reject,
  input logic                       sched_out_release_list_reject,
  input logic                       out_sched_list_done_valid,
  input logic [CARRIER_W-1:0]       out_sched_list_done_carrier
);

  logic reset_active;

  assign reset_active = !rst_n || flush;

  // Attempt states of each carrier's admitted list
  logic [CARRIERS-1:0] live_q;
  logic [CARRIERS-1:0] any_valid_q;
  logic [CARRIERS-1:0] done_q;
  logic [CARRIERS-1:0] bank_q;
  logic [CARRIERS-1:0][ATTEMPT_MAX-1:0] member_q;
  logic [CARRIERS-1:0][ATTEMPT_MAX-1:0] valid_q;
  logic [CARRIERS-1:0][ATTEMPT_MAX-1:0] core_q;
  logic [CARRIERS-1:0][ATTEMPT_MAX-1:0] started_q;
  logic [CARRIERS-1:0][ATTEMPT_MAX-1:0] ended_q;
  logic [CARRIERS-1:0][ATTEMPT_MAX-1:0] read_q;
  logic [CARRIERS-1:0][ATTEMPT_MAX-1:0] released_q;

  // Attempt in rate recovery and on each core
  logic [CARRIER_W-1:0] read_carrier_q;
  logic [ATTEMPT_W-1:0] read_attempt_q;
  logic [1:0] busy_q;
  logic [1:0][CARRIER_W-1:0] run_carrier_q;
  logic [1:0][ATTEMPT_W-1:0] run_attempt_q;
  logic [1:0] start_fire;
  logic [1:0] end_now;
  logic release_fire;
  logic [ATTEMPT_MAX-1:0] admit_members;

  for (genvar k = 0; k < 2; k++) begin : g_core
    assign start_fire[k] = sched_core_start_valid[k] && core_sched_start_ready[k];
    assign end_now[k] = busy_q[k] && !core_sched_busy[k];
  end

  assign release_fire = sched_out_release_valid && out_sched_release_ready
                        && !sched_out_release_reject && !sched_out_release_list_reject;

  // Lists rejected after their check, from their record's command to their last beat
  logic [CARRIERS-1:0] rejected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rejected_q <= '0;
    end else if (flush) begin
      rejected_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (sched_out_release_valid && out_sched_release_ready && sched_out_release_list_reject
            && sched_out_release_carrier == CARRIER_W'(c)) begin
          rejected_q[c] <= 1'b1;
        end else if (out_sched_list_done_valid && out_sched_list_done_carrier == CARRIER_W'(c)) begin
          rejected_q[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int a = 0; a < ATTEMPT_MAX; a++) begin
      admit_members[a] = (ATTEMPT_W + 1)'(a) < expand_list_attempt_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      run_carrier_q <= '0;
      run_attempt_q <= '0;
      read_carrier_q <= '0;
      read_attempt_q <= '0;
    end else begin
      busy_q <= core_sched_busy;
      for (int k = 0; k < 2; k++) begin
        if (start_fire[k]) begin
          run_carrier_q[k] <= sched_core_job[k].carrier;
          run_attempt_q[k] <= sched_core_job[k].attempt;
        end
      end
      if (rrec_fire) begin
        read_carrier_q <= rrec_carrier;
        read_attempt_q <= rrec_attempt;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      any_valid_q <= '0;
      done_q <= '0;
      bank_q <= '0;
      member_q <= '0;
      valid_q <= '0;
      core_q <= '0;
      started_q <= '0;
      ended_q <= '0;
      read_q <= '0;
      released_q <= '0;
    end else if (flush) begin
      live_q <= '0;
      member_q <= '0;
      valid_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (start_fire[k]) started_q[sched_core_job[k].carrier][sched_core_job[k].attempt] <= 1'b1;
        if (end_now[k]) ended_q[run_carrier_q[k]][run_attempt_q[k]] <= 1'b1;
      end
      if (rrec_sched_done) read_q[read_carrier_q][read_attempt_q] <= 1'b1;
      if (release_fire) released_q[sched_out_release_carrier][sched_out_release_attempt] <= 1'b1;
      if (dispatch_top_done_valid) done_q[dispatch_top_done_carrier] <= 1'b1;
      if (out_sched_list_done_valid && !rejected_q[out_sched_list_done_carrier]) begin
        live_q[out_sched_list_done_carrier] <= 1'b0;
        member_q[out_sched_list_done_carrier] <= '0;
        valid_q[out_sched_list_done_carrier] <= '0;
      end
      if (list_plan_commit) begin
        live_q[list_plan_carrier] <= 1'b1;
        any_valid_q[list_plan_carrier] <= list_dispatch_admit;
        done_q[list_plan_carrier] <= 1'b0;
        bank_q[list_plan_carrier] <= list_dispatch_bank;
        member_q[list_plan_carrier] <= admit_members;
        valid_q[list_plan_carrier] <= expand_list_valid_map;
        core_q[list_plan_carrier] <= list_dispatch_core_map;
        started_q[list_plan_carrier] <= '0;
        ended_q[list_plan_carrier] <= '0;
        read_q[list_plan_carrier] <= '0;
        released_q[list_plan_carrier] <= '0;
      end
    end
  end

  // Admitted valid attempts not started yet
  logic pending;

  always_comb begin
    pending = 1'b0;
    for (int c = 0; c < CARRIERS; c++) begin
      pending = pending || (member_q[c] & valid_q[c] & ~started_q[c]) != '0;
    end
  end

  // Each admitted valid attempt starts once, on its planned core, and never on a busy core
  for (genvar k = 0; k < 2; k++) begin : g_start
    a_start_once :
    assert property (@(posedge clk) disable iff (reset_active)
      start_fire[k]
      |-> member_q[sched_core_job[k].carrier][sched_core_job[k].attempt]
          && valid_q[sched_core_job[k].carrier][sched_core_job[k].attempt]
          && !started_q[sched_core_job[k].carrier][sched_core_job[k].attempt]
          && core_q[sched_core_job[k].carrier][sched_core_job[k].attempt] == 1'(k));

    a_start_idle_core :
    assert property (@(posedge clk) disable iff (reset_active)
      sched_core_start_valid[k] |-> !core_sched_busy[k]);

    a_end_once :
    assert property (@(posedge clk) disable iff (reset_active)
      end_now[k]
      |-> started_q[run_carrier_q[k]][run_attempt_q[k]]
          && !ended_q[run_carrier_q[k]][run_attempt_q[k]]);
  end

  a_dispatch_holds :
  assert property (@(posedge clk) disable iff (reset_active)
    pending |-> !dispatch_empty);

  // Reads come before the start, and the list's done after its last read, which can end in the
  // same cycle
  logic [ATTEMPT_MAX-1:0] read_now;

  always_comb begin
    read_now = '0;
    if (rrec_sched_done && read_carrier_q == dispatch_top_done_carrier) begin
      read_now[read_attempt_q] = 1'b1;
    end
  end

  a_read_once :
  assert property (@(posedge clk) disable iff (reset_active)
    rrec_sched_done
    |-> member_q[read_carrier_q][read_attempt_q] && valid_q[read_carrier_q][read_attempt_q]
        && !read_q[read_carrier_q][read_attempt_q]
        && !started_q[read_carrier_q][read_attempt_q]);

  a_done_after_reads :
  assert property (@(posedge clk) disable iff (reset_active)
    dispatch_top_done_valid
    |-> live_q[dispatch_top_done_carrier] && any_valid_q[dispatch_top_done_carrier]
        && !done_q[dispatch_top_done_carrier]
        && bank_q[dispatch_top_done_carrier] == dispatch_top_done_bank
        && (member_q[dispatch_top_done_carrier] & valid_q[dispatch_top_done_carrier]
            & ~read_q[dispatch_top_done_carrier] & ~read_now) == '0);

  // Release only admitted attempts, once each, and end a list with all of it done
  a_release_once :
  assert property (@(posedge clk) disable iff (reset_active)
    release_fire
    |-> live_q[sched_out_release_carrier]
        && member_q[sched_out_release_carrier][sched_out_release_attempt]
        && !released_q[sched_out_release_carrier][sched_out_release_attempt]);

  a_list_end_known :
  assert property (@(posedge clk) disable iff (reset_active)
    out_sched_list_done_valid
    |-> live_q[out_sched_list_done_carrier] != rejected_q[out_sched_list_done_carrier]);

  a_list_end_complete :
  assert property (@(posedge clk) disable iff (reset_active)
    out_sched_list_done_valid && !rejected_q[out_sched_list_done_carrier]
    |-> live_q[out_sched_list_done_carrier]
        && (member_q[out_sched_list_done_carrier] & ~released_q[out_sched_list_done_carrier])
           == '0
        && (member_q[out_sched_list_done_carrier] & valid_q[out_sched_list_done_carrier]
            & ~ended_q[out_sched_list_done_carrier]) == '0
        && (!any_valid_q[out_sched_list_done_carrier] || done_q[out_sched_list_done_carrier]));

  a_admit_free :
  assert property (@(posedge clk) disable iff (reset_active)
    list_plan_commit |-> !live_q[list_plan_carrier] && !rejected_q[list_plan_carrier]);

  // Attempts with a load issued
  logic [CARRIERS-1:0][ATTEMPT_MAX-1:0] loaded_q;
  logic [CARRIERS-1:0][ATTEMPT_MAX-1:0] load_now;
  logic [CARRIERS-1:0][ATTEMPT_MAX-1:0] start_now;

  always_comb begin
    load_now = '0;
    start_now = '0;
    if (rrec_fire) load_now[rrec_carrier][rrec_attempt] = 1'b1;
    if (set_fire) load_now[set_carrier][set_attempt] = 1'b1;
    for (int k = 0; k < 2; k++) begin
      if (start_fire[k]) start_now[sched_core_job[k].carrier][sched_core_job[k].attempt] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= '0;
    end else if (flush) begin
      loaded_q <= '0;
    end else begin
      loaded_q <= loaded_q | load_now;
      if (list_plan_commit) loaded_q[list_plan_carrier] <= '0;
    end
  end

  // Expected pending flag, first loads and the lead of each core
  localparam int unsigned LeadW = 8;

  logic [1:0] pending_next;
  logic [1:0] first_load;
  logic [1:0] pending_model_q;
  logic [1:0][LeadW-1:0] load_age_q;
  logic [1:0][LeadW-1:0] high_run_q;

  always_comb begin
    pending_next = '0;
    first_load = '0;
    for (int c = 0; c < CARRIERS; c++) begin
      for (int a = 0; a < ATTEMPT_MAX; a++) begin
        if (member_q[c][a] && valid_q[c][a]) begin
          if ((loaded_q[c][a] || load_now[c][a]) && !started_q[c][a] && !start_now[c][a]) begin
            pending_next[core_q[c][a]] = 1'b1;
          end
          if (load_now[c][a] && !loaded_q[c][a]) begin
            first_load[core_q[c][a]] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_model_q <= '0;
      load_age_q <= '0;
      high_run_q <= '0;
    end else if (flush) begin
      pending_model_q <= '0;
      load_age_q <= '0;
      high_run_q <= '0;
    end else begin
      pending_model_q <= pending_next;
      for (int k = 0; k < 2; k++) begin
        if (first_load[k]) begin
          load_age_q[k] <= '0;
        end else if (load_age_q[k] != '1) begin
          load_age_q[k] <= load_age_q[k] + 1'b1;
        end
        if (!sched_core_pending[k]) begin
          high_run_q[k] <= '0;
        end else if (high_run_q[k] != '1) begin
          high_run_q[k] <= high_run_q[k] + 1'b1;
        end
      end
    end
  end

  // Length of each core's last set load
  // The set loader runs one load at a time and takes the next in the done cycle, so a done
  // belongs to the last load issued before its cycle.
  logic set_core;
  logic set_load_core_q;
  logic [LeadW-1:0] set_run_q;
  logic [1:0] set_open_q;
  logic [1:0][LeadW-1:0] set_took_q;
  logic [1:0] set_done_now;
  logic [1:0][LeadW-1:0] set_took;

  assign set_core = core_q[set_carrier][set_attempt];

  for (genvar k = 0; k < 2; k++) begin : g_set_took
    assign set_done_now[k] = fset_sched_load_done && set_load_core_q == 1'(k);
    assign set_took[k] = set_done_now[k] ? set_run_q + 1'b1 : set_took_q[k];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_load_core_q <= 1'b0;
      set_run_q <= '0;
      set_open_q <= '0;
      set_took_q <= '0;
    end else if (flush) begin
      set_run_q <= '0;
      set_open_q <= '0;
      set_took_q <= '0;
    end else begin
      if (set_run_q != '1) set_run_q <= set_run_q + 1'b1;
      for (int k = 0; k < 2; k++) begin
        if (set_done_now[k]) begin
          set_open_q[k] <= 1'b0;
          set_took_q[k] <= set_took[k];
        end
      end
      if (set_fire) begin
        set_load_core_q <= set_core;
        set_run_q <= '0;
        set_open_q[set_core] <= 1'b1;
      end
    end
  end

  // Pending from the cycle after an attempt's first load to its start, far enough ahead
  for (genvar k = 0; k < 2; k++) begin : g_pending
    a_pending_exact :
    assert property (@(posedge clk) disable iff (reset_active)
      sched_core_pending[k] == pending_model_q[k]);

    a_pending_at_start :
    assert property (@(posedge clk) disable iff (reset_active)
      start_fire[k] |-> sched_core_pending[k] && high_run_q[k] >= load_age_q[k]);

    a_start_after_set :
    assert property (@(posedge clk) disable iff (reset_active)
      start_fire[k] |-> !set_open_q[k] || set_done_now[k]);

    // Judge the lead of every start whose set load took at least the lead
    // The lead rests on the set loader, whose loads take SET_LOAD_CYCLES or more. The scheduler's
    // own testbench answers some loads sooner, and those starts are not judged here.
    a_pending_lead :
    assert property (@(posedge clk) disable iff (reset_active)
      start_fire[k] && set_took[k] >= LeadW'(GATE_WAKE_LEAD)
      |-> high_run_q[k] >= LeadW'(GATE_WAKE_LEAD) && load_age_q[k] >= LeadW'(GATE_WAKE_LEAD));

    a_pending_falls :
    assert property (@(posedge clk) disable iff (reset_active)
      start_fire[k] && !pending_next[k] |=> !sched_core_pending[k]);
  end

endmodule : tk_sched_dispatch_check

bind tk_sched tk_sched_dispatch_check u_sched_dispatch_check (
  .clk                        (clk),
  .rst_n                      (rst_n),
  .flush                      (flush),
  .list_plan_commit           (list_plan_commit),
  .list_plan_carrier          (list_plan_carrier),
  .expand_list_attempt_count  (expand_list_attempt_count),
  .expand_list_valid_map      (expand_list_valid_map),
  .list_dispatch_admit        (list_dispatch_admit),
  .list_dispatch_bank         (list_dispatch_bank),
  .list_dispatch_core_map     (list_dispatch_core_map),
  .rrec_fire                  (sched_rrec_valid && rrec_sched_ready),
  .rrec_sched_done            (rrec_sched_done),
  .rrec_carrier               (u_dispatch.rrec_entry.carrier),
  .rrec_attempt               (u_dispatch.rrec_entry.attempt),
  .set_fire                   (sched_fset_load_valid && fset_sched_load_ready),
  .fset_sched_load_done       (fset_sched_load_done),
  .set_carrier                (u_dispatch.set_entry.carrier),
  .set_attempt                (u_dispatch.set_entry.attempt),
  .sched_core_pending         (sched_core_pending),
  .sched_core_start_valid     (sched_core_start_valid),
  .core_sched_start_ready     (core_sched_start_ready),
  .sched_core_job             (sched_core_job),
  .core_sched_busy            (core_sched_busy),
  .dispatch_empty             (u_dispatch.list_wr_q == u_dispatch.list_rd_q
                               && !u_dispatch.fetch_busy_q
                               && u_dispatch.stage_wr_q == u_dispatch.stage_rd_q
                               && u_dispatch.fill_valid_q == '0),
  .dispatch_top_done_valid    (dispatch_top_done_valid),
  .dispatch_top_done_carrier  (dispatch_top_done_carrier),
  .dispatch_top_done_bank     (dispatch_top_done_bank),
  .sched_out_release_valid    (sched_out_release_valid),
  .out_sched_release_ready    (out_sched_release_ready),
  .sched_out_release_carrier  (sched_out_release_carrier),
  .sched_out_release_attempt  (sched_out_release_attempt),
  .sched_out_release_reject   (sched_out_release_reject),
  .sched_out_release_list_reject(sched_out_release_list_reject),
  .out_sched_list_done_valid  (out_sched_list_done_valid),
  .out_sched_list_done_carrier(out_sched_list_done_carrier)
);
