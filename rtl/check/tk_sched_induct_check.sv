// Scheduler induction invariants in simulation

/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */

module tk_sched_list_induct_check
  import tk_pkg::*;
#(
  parameter int STAGES = TRIGGER_CHECK - 2
) (
  input logic                             clk,
  input logic                             rst_n,
  input logic [CYCLE_W-1:0]               now,
  input logic [STAGES-1:0]                stage_valid,
  input logic [STAGES-1:0][CYCLE_W-1:0]   stage_check,
  input logic [STAGES-1:0][CYCLE_W-1:0]   stage_cycle,
  input logic [STAGES-1:0][CYCLE_W-1:0]   stage_offset,
  input logic [STAGES-1:0][CYCLE_W-1:0]   stage_deadline,
  input logic [STAGES-1:0][CYCLE_W-1:0]   stage_lead,
  input logic [STAGES-1:0][CYCLE_W-1:0]   stage_lead_last,
  input logic [STAGES-1:0][CYCLE_W-1:0]   stage_window_end,
  input logic [STAGES-1:0][7:0]           stage_count,
  input logic [CARRIERS-1:0]              slot_valid,
  input logic [CARRIERS-1:0]              slot_lead,
  input logic [CARRIERS-1:0][CYCLE_W-1:0] slot_deadline,
  input logic [CARRIERS-1:0][CYCLE_W-1:0] slot_lead_last,
  input logic [CARRIERS-1:0]              window_open,
  input logic [2:0]                       state,
  input logic [CARRIER_W-1:0]             cur
);

  // Bound the deadline by the offset limit of the interface. The proofs assume offsets below
  // 2^24, but a simulation may use any offset below 2^31.
  localparam logic [CYCLE_W-1:0] LEAD = ADMIT_LEAD;
  localparam logic [CYCLE_W-1:0] RANGE = 32'h8000_0000;

  function automatic logic [CYCLE_W-1:0] record_at(input logic [CYCLE_W-1:0] start,
                                                   input logic [7:0] count);
    return start + CYCLE_W'({count, 2'b00}) + CYCLE_W'(count);
  endfunction

  for (genvar i = 0; i < STAGES; i++) begin : g_stage
    localparam logic [CYCLE_W-1:0] AHEAD_I = STAGES - 1 - i;

    a_stage_check: assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid[i] |-> stage_check[i] == now + AHEAD_I);

    if (i >= 2) begin : g_deadline
      a_stage_deadline: assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid[i] |-> stage_deadline[i] == stage_cycle[i] + stage_offset[i]);
    end

    if (i >= 3) begin : g_lead
      a_stage_lead: assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid[i] |-> stage_lead[i] == stage_deadline[i] - LEAD
                           && stage_window_end[i] == record_at(stage_deadline[i], stage_count[i]));
    end

    if (i >= 4) begin : g_lead_last
      a_stage_lead_last: assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid[i] |-> stage_lead_last[i] == stage_lead[i] - 1'b1);
    end
  end

  for (genvar c = 0; c < CARRIERS; c++) begin : g_slot
    // Checked list's deadline between the admission lead and the offset limit ahead
    a_slot_ahead: assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid[c] |-> slot_deadline[c] - now >= LEAD && slot_deadline[c] - now < RANGE);

    a_slot_lead: assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid[c] |-> slot_lead_last[c] == slot_deadline[c] - LEAD - 1'b1
                        && slot_lead[c] == (slot_deadline[c] - now == LEAD));

    a_slot_window: assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid[c] |-> window_open[c]);
  end

  // LIST_LOAD to LIST_RESULT
  a_current_slot: assert property (@(posedge clk) disable iff (!rst_n)
    state >= 3'd1 && state <= 3'd5 |-> slot_valid[cur]);

endmodule : tk_sched_list_induct_check

module tk_sched_release_induct_check
  import tk_pkg::*;
#(
  parameter int DEPTH = 4
) (
  input logic                             clk,
  input logic                             rst_n,
  input logic [CYCLE_W-1:0]               now,
  input logic [CYCLE_W-1:0]               now_prep,
  input logic [CYCLE_W-1:0]               near_edge,
  input logic [CARRIERS-1:0]              held,
  input logic [CARRIERS-1:0]              open,
  input logic [CARRIERS-1:0][CYCLE_W-1:0] start,
  input logic [CARRIERS-1:0][CYCLE_W-1:0] window_end,
  input logic [CARRIERS-1:0][CYCLE_W-1:0] first_end,
  input logic [CARRIERS-1:0][ATTEMPT_W:0] count,
  input logic [CARRIERS-1:0]              cut,
  input logic                             handover_hit,
  input logic [2:0]                       queue_count,
  input logic [DEPTH-1:0][CARRIER_W-1:0]  queue_carrier,
  input logic [DEPTH-1:0][ATTEMPT_W-1:0]  queue_attempt,
  input logic [DEPTH-1:0]                 queue_last,
  input logic [DEPTH-1:0]                 queue_list_reject,
  input logic [DEPTH-1:0][CYCLE_W-1:0]    queue_cycle
);

  localparam logic [CYCLE_W-1:0] RECORD = RECORD_BEATS;
  localparam logic [CYCLE_W-1:0] PREP = OUT_PREP;
  localparam logic [CYCLE_W-1:0] PREP_LEAD = ADMIT_LEAD - RESULT_LATENCY;

  function automatic logic is_before(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    return $signed(a - b) < 0;
  endfunction

  function automatic logic [CYCLE_W-1:0] record_at(input logic [CYCLE_W-1:0] first,
                                                   input logic [ATTEMPT_W:0] attempt);
    return first + CYCLE_W'({attempt, 2'b00}) + CYCLE_W'(attempt);
  endfunction

  a_times: assert property (@(posedge clk) disable iff (!rst_n)
    now_prep == now + PREP && near_edge == now + PREP_LEAD);

  for (genvar c = 0; c < CARRIERS; c++) begin : g_window
    a_window_shape: assert property (@(posedge clk) disable iff (!rst_n)
      held[c] || open[c] |-> window_end[c] == record_at(start[c], count[c])
                             && first_end[c] == start[c] + RECORD
                             && count[c] != '0 && count[c] <= (ATTEMPT_W + 1)'(ATTEMPT_MAX));

    a_window_left: assert property (@(posedge clk) disable iff (!rst_n)
      held[c] && !open[c] |-> window_end[c] == now);

    a_handover_hit: assert property (@(posedge clk) disable iff (!rst_n)
      held[c] && is_before(now + PREP, window_end[c]) && is_before(start[c], now + PREP + RECORD)
      |-> handover_hit);
  end

  for (genvar k = 0; k < DEPTH; k++) begin : g_queue
    a_queue_entry: assert property (@(posedge clk) disable iff (!rst_n)
      3'(k) < queue_count |-> open[queue_carrier[k]]
        && queue_cycle[k] == record_at(start[queue_carrier[k]], (ATTEMPT_W + 1)'(queue_attempt[k]))
        && queue_last[k] == ((ATTEMPT_W + 1)'(queue_attempt[k]) + 1'b1 == count[queue_carrier[k]])
        && queue_list_reject[k] == cut[queue_carrier[k]]);

    if (k > 0) begin : g_order
      a_queue_order: assert property (@(posedge clk) disable iff (!rst_n)
        3'(k) < queue_count |-> is_before(queue_cycle[k-1], queue_cycle[k]));
    end
  end

endmodule : tk_sched_release_induct_check

bind tk_sched_list tk_sched_list_induct_check u_list_induct_check (
  .clk             (clk),
  .rst_n           (rst_n),
  .now             (now),
  .stage_valid     (stage_valid_q),
  .stage_check     ({stage_q[5].check, stage_q[4].check, stage_q[3].check, stage_q[2].check,
                     stage_q[1].check, stage_q[0].check}),
  .stage_cycle     ({stage_q[5].cycle, stage_q[4].cycle, stage_q[3].cycle, stage_q[2].cycle,
                     stage_q[1].cycle, stage_q[0].cycle}),
  .stage_offset    ({stage_q[5].offset, stage_q[4].offset, stage_q[3].offset, stage_q[2].offset,
                     stage_q[1].offset, stage_q[0].offset}),
  .stage_deadline  ({stage_q[5].deadline, stage_q[4].deadline, stage_q[3].deadline,
                     stage_q[2].deadline, stage_q[1].deadline, stage_q[0].deadline}),
  .stage_lead      ({stage_q[5].lead, stage_q[4].lead, stage_q[3].lead, stage_q[2].lead,
                     stage_q[1].lead, stage_q[0].lead}),
  .stage_lead_last ({stage_q[5].lead_last, stage_q[4].lead_last, stage_q[3].lead_last,
                     stage_q[2].lead_last, stage_q[1].lead_last, stage_q[0].lead_last}),
  .stage_window_end({stage_q[5].window_end, stage_q[4].window_end, stage_q[3].window_end,
                     stage_q[2].window_end, stage_q[1].window_end, stage_q[0].window_end}),
  .stage_count     ({stage_q[5].count, stage_q[4].count, stage_q[3].count, stage_q[2].count,
                     stage_q[1].count, stage_q[0].count}),
  .slot_valid      (slot_valid_q),
  .slot_lead       (slot_lead_q),
  .slot_deadline   ({slot_q[3].deadline, slot_q[2].deadline, slot_q[1].deadline,
                     slot_q[0].deadline}),
  .slot_lead_last  ({slot_q[3].lead_last, slot_q[2].lead_last, slot_q[1].lead_last,
                     slot_q[0].lead_last}),
  .window_open     (release_list_busy),
  .state           (state_q),
  .cur             (cur_q)
);

bind tk_sched_release tk_sched_release_induct_check u_release_induct_check (
  .clk              (clk),
  .rst_n            (rst_n),
  .now              (now),
  .now_prep         (now_prep_q),
  .near_edge        (near_edge_q),
  .held             (held_q),
  .open             (open_q),
  .start            (start_q),
  .window_end       (end_q),
  .first_end        (first_end_q),
  .count            (count_q),
  .cut              (cut_q),
  .handover_hit     (handover_hit_q),
  .queue_count      (fifo_count_q),
  .queue_carrier    ({fifo_q[3].carrier, fifo_q[2].carrier, fifo_q[1].carrier, fifo_q[0].carrier}),
  .queue_attempt    ({fifo_q[3].attempt, fifo_q[2].attempt, fifo_q[1].attempt, fifo_q[0].attempt}),
  .queue_last       ({fifo_q[3].last, fifo_q[2].last, fifo_q[1].last, fifo_q[0].last}),
  .queue_list_reject({fifo_q[3].list_reject, fifo_q[2].list_reject, fifo_q[1].list_reject,
                      fifo_q[0].list_reject}),
  .queue_cycle      ({fifo_q[3].cycle, fifo_q[2].cycle, fifo_q[1].cycle, fifo_q[0].cycle})
);
