// Release rules shared by the scheduler proofs

module tk_sched_release_rules
  import tk_pkg::*;
(
  input logic                                clk,
  input logic                                rst_n,
  input logic                                flush,
  input logic                                init,
  input logic [CYCLE_W-1:0]                  now,
  input logic                                take_valid,
  input logic [CARRIER_W-1:0]                take_carrier,
  input logic [CYCLE_W-1:0]                  take_start,
  input logic [CYCLE_W-1:0]                  take_end,
  input logic [ATTEMPT_W:0]                  take_count,
  input logic [CARRIERS-1:0]                 cut,
  input logic                                admit_valid,
  input logic [CARRIER_W-1:0]                admit_carrier,
  input logic [CARRIERS-1:0]                 handover,
  input logic                                sched_out_release_valid,
  input logic                                out_sched_release_ready,
  input logic [CARRIER_W-1:0]                sched_out_release_carrier,
  input logic [ATTEMPT_W-1:0]                sched_out_release_attempt,
  input logic                                sched_out_release_last,
  input logic                                sched_out_release_reject,
  input logic                                sched_out_release_list_reject,
  input logic [CYCLE_W-1:0]                  sched_out_release_cycle,
  input logic                                out_sched_list_done_valid,
  input logic [CARRIER_W-1:0]                out_sched_list_done_carrier,
  input logic [CARRIERS-1:0]                 window_held,
  input logic [CARRIERS-1:0][CYCLE_W-1:0]    window_start,
  input logic [CARRIERS-1:0][CYCLE_W-1:0]    window_end
);

  localparam logic [CYCLE_W-1:0] RECORD = RECORD_BEATS;
  localparam logic [CYCLE_W-1:0] PREP = OUT_PREP;
  localparam logic [CYCLE_W-1:0] LEAD = ADMIT_LEAD;
  localparam logic [CYCLE_W-1:0] AGE_MAX = CYCLE_W'(1) << 30;

  function automatic logic is_before(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    return $signed(a - b) < 0;
  endfunction

  function automatic logic overlap(input logic [CYCLE_W-1:0] a_start, input logic [CYCLE_W-1:0] a_end,
                                   input logic [CYCLE_W-1:0] b_start, input logic [CYCLE_W-1:0] b_end);
    return is_before(a_start, b_end) && is_before(b_start, a_end);
  endfunction

  // Follow each carrier's list window from its check and its rejection entry's window from its
  // hand-over
  logic fire;
  logic fire_list;
  logic fire_reject;
  logic [CARRIERS-1:0] open_q;
  logic [CARRIERS-1:0] admitted_q;
  logic [CARRIERS-1:0] cut_q;
  logic [CARRIERS-1:0][ATTEMPT_W:0] next_q;
  logic [CARRIERS-1:0][ATTEMPT_W:0] count_q;
  logic [CARRIERS-1:0][CYCLE_W-1:0] start_q;
  logic [CARRIERS-1:0] released_q;
  logic [CARRIERS-1:0][CYCLE_W-1:0] released_end_q;
  logic [CARRIERS-1:0] handover_held_q;
  logic [CARRIERS-1:0][CYCLE_W-1:0] handover_start_q;
  logic fire_seen_q;
  logic [CYCLE_W-1:0] fire_cycle_q;

  assign fire = sched_out_release_valid && out_sched_release_ready;
  assign fire_list = fire && !sched_out_release_reject;
  assign fire_reject = fire && sched_out_release_reject;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      admitted_q <= '0;
      cut_q <= '0;
      next_q <= '0;
      count_q <= '0;
      start_q <= '0;
      released_q <= '0;
      released_end_q <= '0;
      handover_held_q <= '0;
      handover_start_q <= '0;
      fire_seen_q <= 1'b0;
      fire_cycle_q <= '0;
    end else if (flush) begin
      open_q <= '0;
      released_q <= '0;
      handover_held_q <= '0;
      fire_seen_q <= 1'b0;
    end else begin
`ifdef TK_INDUCT
      // Forget a command 2^30 cycles after its cycle, because cycle numbers wrap at 2^32 and
      // the order of two commands further apart is not defined
      if (now - fire_cycle_q + PREP == AGE_MAX) fire_seen_q <= 1'b0;
      if (fire) begin
        fire_seen_q <= now - sched_out_release_cycle + PREP < AGE_MAX;
        fire_cycle_q <= sched_out_release_cycle;
      end
`else
      if (fire) begin
        fire_seen_q <= 1'b1;
        fire_cycle_q <= sched_out_release_cycle;
      end
`endif
      for (int c = 0; c < CARRIERS; c++) begin
        if (handover_held_q[c] && handover_start_q[c] + RECORD == now) handover_held_q[c] <= 1'b0;
        if (handover[c]) begin
          handover_held_q[c] <= 1'b1;
          handover_start_q[c] <= now + PREP;
        end
        if (out_sched_list_done_valid && out_sched_list_done_carrier == CARRIER_W'(c)) begin
          released_q[c] <= 1'b0;
        end
        if (fire_list && sched_out_release_carrier == CARRIER_W'(c)) begin
          next_q[c] <= next_q[c] + 1'b1;
          if (sched_out_release_last) begin
            open_q[c] <= 1'b0;
            released_q[c] <= 1'b1;
            released_end_q[c] <= sched_out_release_cycle + RECORD;
          end
        end
        if (admit_valid && admit_carrier == CARRIER_W'(c)) admitted_q[c] <= 1'b1;
        if (cut[c]) begin
          cut_q[c] <= 1'b1;
          count_q[c] <= (ATTEMPT_W + 1)'(1);
        end
        if (take_valid && take_carrier == CARRIER_W'(c)) begin
          open_q[c] <= 1'b1;
          admitted_q[c] <= 1'b0;
          cut_q[c] <= 1'b0;
          next_q[c] <= '0;
          count_q[c] <= take_count;
          start_q[c] <= take_start;
        end
      end
    end
  end

`ifdef FORMAL

  // Let the output unit end a list only with the last beat of its last record, which is
  // accepted no earlier than the cycle before the list's window ends
  always_comb begin
    if (rst_n && !flush && out_sched_list_done_valid) begin
      assume (released_q[out_sched_list_done_carrier]);
      assume (!is_before(now + 1'b1, released_end_q[out_sched_list_done_carrier]));
    end
  end

  // Check that a list takes its window only when its carrier has no list in flight and the
  // window lies at least ADMIT_LEAD ahead, and that only a window of a list not yet decided is
  // cut or admitted, once, before its first command
  always_comb begin
    if (rst_n && !init && !flush) begin
      if (take_valid) begin
        assert (!open_q[take_carrier] && !released_q[take_carrier]);
        assert (take_count != '0 && take_count <= (ATTEMPT_W + 1)'(ATTEMPT_MAX));
        assert (take_end == take_start + CYCLE_W'({take_count, 2'b00}) + CYCLE_W'(take_count));
        assert (!is_before(take_start, now + LEAD));
        assert (!window_held[take_carrier] || window_end[take_carrier] == now);
      end
      for (int c = 0; c < CARRIERS; c++) begin
        if (cut[c] || (admit_valid && admit_carrier == CARRIER_W'(c))) begin
          assert (open_q[c] && !admitted_q[c] && !cut_q[c] && next_q[c] == '0);
          assert (!is_before(start_q[c], now + LEAD));
        end
      end
      assert (!(admit_valid && cut[admit_carrier]));
    end
  end

  // Check one command per attempt of an admitted list, in attempt order, one rejection record
  // for a cut window, and one command per hand-over, given in its own cycle
  always_comb begin
    if (rst_n && !init && !flush) begin
      if (fire_list) begin
        assert (open_q[sched_out_release_carrier]);
        assert (admitted_q[sched_out_release_carrier] || cut_q[sched_out_release_carrier]);
        assert (sched_out_release_list_reject == cut_q[sched_out_release_carrier]);
        assert ((ATTEMPT_W + 1)'(sched_out_release_attempt) == next_q[sched_out_release_carrier]);
        assert (sched_out_release_last
                == (next_q[sched_out_release_carrier] + 1'b1 == count_q[sched_out_release_carrier]));
        assert (sched_out_release_cycle
                == start_q[sched_out_release_carrier]
                   + CYCLE_W'({sched_out_release_attempt, 2'b00})
                   + CYCLE_W'(sched_out_release_attempt));
      end
      if (fire_reject) begin
        assert (handover[sched_out_release_carrier]);
        assert (sched_out_release_attempt == '0 && sched_out_release_last);
        assert (!sched_out_release_list_reject);
        assert (sched_out_release_cycle == now + PREP);
      end
      for (int c = 0; c < CARRIERS; c++) begin
        if (handover[c]) begin
          assert (fire_reject && sched_out_release_carrier == CARRIER_W'(c));
          assert (!handover_held_q[c]);
        end
      end
    end
  end

  // Check that no command is presented more than OUT_PREP cycles before its cycle and that
  // commands leave in increasing cycle order
  always_comb begin
    if (rst_n && !init && !flush && fire) begin
      assert (!is_before(now + PREP, sched_out_release_cycle));
      if (fire_seen_q) begin
        release_order: assert (is_before(fire_cycle_q, sched_out_release_cycle));
      end
    end
  end

  // Check that no two windows overlap: the list windows held in the table, and the window of
  // every hand-over until it has passed
  always_comb begin
    if (rst_n && !init && !flush) begin
      for (int i = 0; i < CARRIERS; i++) begin
        for (int j = i + 1; j < CARRIERS; j++) begin
          if (window_held[i] && window_held[j]) begin
            assert (!overlap(window_start[i], window_end[i], window_start[j], window_end[j]));
          end
          if (handover_held_q[i] && handover_held_q[j]) begin
            assert (!overlap(handover_start_q[i], handover_start_q[i] + RECORD,
                             handover_start_q[j], handover_start_q[j] + RECORD));
          end
        end
        for (int j = 0; j < CARRIERS; j++) begin
          if (handover_held_q[i] && window_held[j]) begin
            assert (!overlap(handover_start_q[i], handover_start_q[i] + RECORD,
                             window_start[j], window_end[j]));
          end
        end
      end
    end
  end

`endif

endmodule : tk_sched_release_rules
