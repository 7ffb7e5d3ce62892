// Conservation proofs of the scheduler's release alone

module tk_sched_release_props
  import tk_pkg::*;
(
  input logic                            clk,
  input logic                            rst_n,
  input logic                            flush,
  input logic                            list_release_probe_valid,
  input logic [CYCLE_W-1:0]              list_release_probe_start,
  input logic [ATTEMPT_W:0]              list_release_probe_count,
  input logic                            list_release_take_valid,
  input logic [CARRIER_W-1:0]            list_release_take_carrier,
  input logic [CARRIERS-1:0]             list_release_cut,
  input logic                            admit_valid,
  input logic [CARRIER_W-1:0]            admit_carrier,
  input logic [CARRIERS-1:0]             reject_release_due,
  input logic                            mem_release_grant,
  input tk_attempt_t                     mem_release_attempt,
  input logic                            out_sched_release_ready,
  input logic                            out_sched_list_done_valid,
  input logic [CARRIER_W-1:0]            out_sched_list_done_carrier
);

  localparam logic [CYCLE_W-1:0] RANGE = CYCLE_W'(1) << 24;
  localparam logic [CYCLE_W-1:0] RECORD = RECORD_BEATS;

  logic [CYCLE_W-1:0] now;
  logic [CYCLE_W-1:0] list_release_probe_end;
  logic [CYCLE_W-1:0] list_release_take_start;
  logic [CYCLE_W-1:0] list_release_take_end;
  logic [CYCLE_W-1:0] list_release_take_first_end;
  logic [ATTEMPT_W:0] list_release_take_count;
  logic release_list_window_hit;
  logic [CARRIERS-1:0] release_list_busy;
  logic [CARRIERS-1:0] release_reject_handover;
  logic release_mem_req;
  logic [STORE_ADDR_W-1:0] release_mem_addr;
  logic sched_out_release_valid;
  logic [CARRIER_W-1:0] sched_out_release_carrier;
  logic [ATTEMPT_W-1:0] sched_out_release_attempt;
  tk_attempt_t sched_out_release_fields;
  logic sched_out_release_last;
  logic sched_out_release_reject;
  logic sched_out_release_list_reject;
  logic [CYCLE_W-1:0] sched_out_release_cycle;

  // Count cycles as the scheduler top does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // Probe the window of the next check, then take it at the check, as the list controller does
  logic [CYCLE_W-1:0] probe_start_q;
  logic [ATTEMPT_W:0] probe_count_q;

  always_ff @(posedge clk) begin
    probe_start_q <= list_release_probe_start;
    probe_count_q <= list_release_probe_count;
  end

  assign list_release_probe_end = list_release_probe_start
                                  + CYCLE_W'({list_release_probe_count, 2'b00})
                                  + CYCLE_W'(list_release_probe_count);
  assign list_release_take_start = probe_start_q;
  assign list_release_take_count = probe_count_q;
  assign list_release_take_end = probe_start_q + CYCLE_W'({probe_count_q, 2'b00})
                                 + CYCLE_W'(probe_count_q);
  assign list_release_take_first_end = probe_start_q + RECORD;

  tk_sched_release u_release (.*);

  // Start from reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  // Check the release rules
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
    .admit_valid(admit_valid),
    .admit_carrier(admit_carrier),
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
    .window_held(u_release.held_q),
    .window_start(u_release.start_q),
    .window_end(u_release.end_q)
  );

`ifdef FORMAL

  function automatic logic is_before(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    return $signed(a - b) < 0;
  endfunction

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Follow the list controller: a check in the cycle after its probe, of a list of 1 to 48
  // records due at least ADMIT_LEAD ahead, for a carrier with no list in flight and only when
  // the table answers no overlap. A list is decided once, by its plan at least ADMIT_LEAD
  // before its window or by the lead, and a rejection entry is due only when the carrier's
  // last hand-over has passed.
  logic probe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) probe_q <= 1'b0;
    else if (flush) probe_q <= 1'b0;
    else probe_q <= list_release_probe_valid;
  end

  always_comb begin
    if (rst_n && !flush) begin
      if (list_release_probe_valid) begin
        assume (list_release_probe_count != '0);
        assume (list_release_probe_count <= (ATTEMPT_W + 1)'(ATTEMPT_MAX));
        assume (!is_before(list_release_probe_start, now + CYCLE_W'(ADMIT_LEAD) + 2'd2));
        assume (list_release_probe_start - now < RANGE);
      end
      if (list_release_take_valid) begin
        assume (probe_q && !release_list_window_hit);
        assume (!release_list_busy[list_release_take_carrier]);
      end
      for (int c = 0; c < CARRIERS; c++) begin
        if (list_release_cut[c] || (admit_valid && admit_carrier == CARRIER_W'(c))) begin
          assume (u_rules.open_q[c] && !u_rules.admitted_q[c] && !u_rules.cut_q[c]);
          assume (!is_before(u_rules.start_q[c], now + CYCLE_W'(ADMIT_LEAD)));
          assume (!(list_release_take_valid && list_release_take_carrier == CARRIER_W'(c)));
        end
        if (reject_release_due[c]) assume (!u_rules.handover_held_q[c]);
      end
      if (admit_valid) assume (!list_release_cut[admit_carrier]);
    end
  end

  // Decide every list by its lead, which the state must show in every cycle
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (u_rules.open_q[c] && !u_rules.admitted_q[c] && !u_rules.cut_q[c]) begin
          assume (!is_before(u_rules.start_q[c], now + CYCLE_W'(ADMIT_LEAD)));
        end
      end
    end
  end

`endif

`ifdef TK_INDUCT

  // Let the output unit take every record less than 2^28 cycles after its release cycle, so
  // that the cycles of the records still to be released stay comparable with the counter
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (u_rules.open_q[c]) assume (now - u_release.start_q[c] < CYCLE_W'(1) << 28
                                       || u_release.start_q[c] - now < CYCLE_W'(1) << 28);
      end
    end
  end

  // Helper invariants of the induction
`include "tk_sched_release_inv.svh"

`endif

endmodule : tk_sched_release_props
