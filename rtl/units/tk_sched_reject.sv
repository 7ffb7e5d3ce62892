// Scheduler rejection entries and notices

module tk_sched_reject
  import tk_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             flush,
  input  logic [CYCLE_W-1:0]               now,
  input  logic                             list_check_reject_valid,
  input  logic [CARRIER_W-1:0]             list_check_reject_carrier,
  input  tk_reason_e                       list_check_reject_reason,
  input  logic [CYCLE_W-1:0]               list_check_reject_base,
  input  logic [31:0]                      list_check_reject_timestamp,
  input  logic [1:0]                       list_check_reject_list_log,
  input  logic [CARRIERS-1:0]              list_reject_valid,
  input  tk_reason_e [CARRIERS-1:0]        list_reject_reason,
  input  logic [CARRIERS-1:0][31:0]        list_reject_timestamp,
  input  logic [CARRIERS-1:0][1:0]         list_reject_list_log,
  input  logic [CARRIERS-1:0]              release_reject_handover,
  output logic [CARRIERS-1:0]              reject_release_due,
  output logic                             sched_out_reject_valid,
  output logic [CARRIER_W-1:0]             sched_out_reject_carrier,
  output tk_reason_e                       sched_out_reject_reason,
  output logic [31:0]                      sched_out_reject_timestamp,
  output logic [1:0]                       sched_out_reject_list_log,
  output logic                             sched_out_list_reject_valid,
  input  logic                             out_sched_list_reject_ready,
  output logic [CARRIER_W-1:0]             sched_out_list_reject_carrier,
  output tk_reason_e                       sched_out_list_reject_reason,
  output logic [31:0]                      sched_out_list_reject_timestamp,
  output logic [1:0]                       sched_out_list_reject_list_log,
  output logic [CARRIERS-1:0]              sched_regs_reject
);

  localparam logic [CYCLE_W-1:0] Ahead = OUT_PREP + 2;

  function automatic logic is_before(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    return $signed(a - b) < 0;
  endfunction

  // Record fields of a list rejection
  typedef struct packed {
    tk_reason_e reason;
    logic [31:0] timestamp;
    logic [1:0] list_log;
  } note_t;

  // A check rejection opens the carrier's entry when none waits or the waiting one is handed
  // over in this cycle, and otherwise counts into it in tk_out
  logic [CARRIERS-1:0] check_here;
  logic [CARRIERS-1:0] open_now;
  logic [CARRIERS-1:0] waiting_q;
  logic [CARRIERS-1:0][CYCLE_W-1:0] earliest_q;

  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      check_here[c] = list_check_reject_valid && list_check_reject_carrier == CARRIER_W'(c);
      open_now[c] = check_here[c] && (!waiting_q[c] || release_reject_handover[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else if (flush) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= open_now | (waiting_q & ~release_reject_handover);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      earliest_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (open_now[c]) begin
          earliest_q[c] <= list_check_reject_base;
        end
      end
    end
  end

  // Flag each waiting entry a cycle before the first cycle whose hand-over window starts at
  // or after its earliest release. A new entry is never due within REJECT_LATENCY.
  logic [CYCLE_W-1:0] ahead_q;
  logic [CARRIERS-1:0] due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= Ahead - 1'b1;
    end else begin
      ahead_q <= now + Ahead;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= '0;
    end else if (flush) begin
      due_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        due_q[c] <= waiting_q[c] && !release_reject_handover[c]
                    && !is_before(ahead_q, earliest_q[c]);
      end
    end
  end

  assign reject_release_due = due_q;

  // Check rejection notices, in the cycle after the check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_out_reject_valid <= 1'b0;
    end else if (flush) begin
      sched_out_reject_valid <= 1'b0;
    end else begin
      sched_out_reject_valid <= list_check_reject_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_out_reject_carrier <= '0;
      sched_out_reject_reason <= REASON_NONE;
      sched_out_reject_timestamp <= '0;
      sched_out_reject_list_log <= '0;
    end else if (list_check_reject_valid) begin
      sched_out_reject_carrier <= list_check_reject_carrier;
      sched_out_reject_reason <= list_check_reject_reason;
      sched_out_reject_timestamp <= list_check_reject_timestamp;
      sched_out_reject_list_log <= list_check_reject_list_log;
    end
  end

  // List rejections wait here until tk_out takes them, lowest carrier first. A carrier's note
  // skips the cycle of its own check rejection, so that each carrier has one event per cycle.
  logic [CARRIERS-1:0] pending_q;
  note_t [CARRIERS-1:0] note_q;
  logic [CARRIERS-1:0] send_pick;
  logic [CARRIERS-1:0] sent;
  note_t send_note;

  always_comb begin
    logic found;
    found = 1'b0;
    send_pick = '0;
    send_note = '0;
    sched_out_list_reject_carrier = '0;
    for (int c = 0; c < CARRIERS; c++) begin
      if (!found && pending_q[c] && !check_here[c]) begin
        found = 1'b1;
        send_pick[c] = 1'b1;
        send_note = note_q[c];
        sched_out_list_reject_carrier = CARRIER_W'(c);
      end
    end
  end

  assign sched_out_list_reject_valid = send_pick != '0;
  assign sched_out_list_reject_reason = send_note.reason;
  assign sched_out_list_reject_timestamp = send_note.timestamp;
  assign sched_out_list_reject_list_log = send_note.list_log;
  assign sent = out_sched_list_reject_ready ? send_pick : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (flush) begin
      pending_q <= '0;
    end else begin
      pending_q <= list_reject_valid | (pending_q & ~sent);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (list_reject_valid[c]) begin
          note_q[c] <= '{
            reason: list_reject_reason[c],
            timestamp: list_reject_timestamp[c],
            list_log: list_reject_list_log[c]
          };
        end
      end
    end
  end

  // Rejection events
  // A flush drops the waiting notes, but their lists were rejected before it, so they are
  // counted in the flush cycle. A check in that cycle is discarded by the flush.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_regs_reject <= '0;
    end else if (flush) begin
      sched_regs_reject <= pending_q;
    end else begin
      sched_regs_reject <= check_here | sent;
    end
  end

endmodule : tk_sched_reject
