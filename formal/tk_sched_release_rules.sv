// Release rules shared by the scheduler proofs

module tk_sched_release_rules
  import tk_pkg::*;
(
  input logic                                  clk,
  input logic                                  rst_n,
  input logic                                  flush,
  input logic                                  init,
  input logic [CYCLE_W-1:0]                    now,
  input logic                                  list_release_query_valid,
  input logic [CYCLE_W-1:0]                    list_release_query_deadline,
  input logic [ATTEMPT_W:0]                    list_release_query_count,
  input logic                                  list_release_insert_list,
  input logic [CARRIER_W-1:0]                  list_release_carrier,
  input logic                                  window_insert_reject,
  input logic [CARRIER_W-1:0]                  window_insert_carrier,
  input logic                                  sched_out_release_valid,
  input logic                                  out_sched_release_ready,
  input logic [CARRIER_W-1:0]                  sched_out_release_carrier,
  input logic [ATTEMPT_W-1:0]                  sched_out_release_attempt,
  input logic                                  sched_out_release_last,
  input logic                                  sched_out_release_reject,
  input logic [CYCLE_W-1:0]                    sched_out_release_cycle,
  input logic                                  out_sched_list_done_valid,
  input logic [CARRIER_W-1:0]                  out_sched_list_done_carrier,
  input logic [2*CARRIERS-1:0]                 window_held,
  input logic [2*CARRIERS-1:0][CYCLE_W-1:0]    window_start,
  input logic [2*CARRIERS-1:0][CYCLE_W-1:0]    window_end
);

  localparam int SLOTS = 2 * CARRIERS;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam logic [CYCLE_W-1:0] RECORD = RECORD_BEATS;

  function automatic logic is_before(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    return $signed(a - b) < 0;
  endfunction

  // Track every window's commands as the list controller admits it
  logic [CYCLE_W-1:0] query_deadline_q;
  logic [ATTEMPT_W:0] query_count_q;
  logic [SLOTS-1:0] window_open_q;
  logic [SLOTS-1:0][ATTEMPT_W:0] next_q;
  logic [SLOTS-1:0][ATTEMPT_W:0] count_q;
  logic [SLOTS-1:0][CYCLE_W-1:0] start_q;
  logic [CARRIERS-1:0] released_q;
  logic [CARRIERS-1:0][CYCLE_W-1:0] released_end_q;
  logic fire;
  logic insert;
  logic [SLOT_W-1:0] fire_slot;
  logic [SLOT_W-1:0] insert_slot;
  logic fire_seen_q;
  logic [CYCLE_W-1:0] fire_cycle_q;

  assign fire = sched_out_release_valid && out_sched_release_ready;
  assign fire_slot = {sched_out_release_reject, sched_out_release_carrier};
  assign insert = list_release_insert_list || window_insert_reject;
  assign insert_slot = window_insert_reject ? {1'b1, window_insert_carrier}
                       : {1'b0, list_release_carrier};

  always_ff @(posedge clk) begin
    if (list_release_query_valid) begin
      query_deadline_q <= list_release_query_deadline;
      query_count_q <= list_release_query_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open_q <= '0;
      released_q <= '0;
      released_end_q <= '0;
      fire_seen_q <= 1'b0;
      fire_cycle_q <= '0;
      next_q <= '0;
      count_q <= '0;
      start_q <= '0;
    end else if (flush) begin
      window_open_q <= '0;
      released_q <= '0;
      fire_seen_q <= 1'b0;
    end else begin
      if (fire) begin
        fire_seen_q <= 1'b1;
        fire_cycle_q <= sched_out_release_cycle;
        next_q[fire_slot] <= next_q[fire_slot] + 1'b1;
        if (sched_out_release_last) begin
          window_open_q[fire_slot] <= 1'b0;
          if (!sched_out_release_reject) begin
            released_q[sched_out_release_carrier] <= 1'b1;
            released_end_q[sched_out_release_carrier] <= sched_out_release_cycle + RECORD;
          end
        end
      end
      if (out_sched_list_done_valid) released_q[out_sched_list_done_carrier] <= 1'b0;
      if (insert) begin
        window_open_q[insert_slot] <= 1'b1;
        next_q[insert_slot] <= '0;
        count_q[insert_slot] <= list_release_insert_list ? query_count_q : (ATTEMPT_W + 1)'(1);
        start_q[insert_slot] <= query_deadline_q;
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

  // Check that a window is inserted only where no command of an earlier one is left, never as
  // a list and a rejection at once, and never over a window that is still held
  always_comb begin
    if (rst_n && !init && !flush) begin
      if (insert) begin
        assert (!window_open_q[insert_slot]);
        assert (!window_held[insert_slot] || window_end[insert_slot] == now);
      end
      assert (!(list_release_insert_list && window_insert_reject));
    end
  end

  // Check one command per attempt, in attempt and time order, none early
  always_comb begin
    if (rst_n && !init && !flush && fire) begin
      assert (window_open_q[fire_slot]);
      assert (sched_out_release_attempt == next_q[fire_slot][ATTEMPT_W-1:0]);
      assert (sched_out_release_last == (next_q[fire_slot] + 1'b1 == count_q[fire_slot]));
      if (!sched_out_release_reject) begin
        assert (sched_out_release_cycle
                == start_q[fire_slot] + CYCLE_W'({sched_out_release_attempt, 2'b00})
                   + CYCLE_W'(sched_out_release_attempt));
      end
      assert (!is_before(now + CYCLE_W'(OUT_PREP), sched_out_release_cycle));
      if (fire_seen_q) assert (is_before(fire_cycle_q, sched_out_release_cycle));
    end
  end

  // Check that no two windows held in the table overlap
  always_comb begin
    if (rst_n && !init && !flush) begin
      for (int i = 0; i < SLOTS; i++) begin
        for (int j = i + 1; j < SLOTS; j++) begin
          if (window_held[i] && window_held[j]) begin
            assert (!(is_before(window_start[i], window_end[j])
                      && is_before(window_start[j], window_end[i])));
          end
        end
      end
    end
  end

`endif

endmodule : tk_sched_release_rules
