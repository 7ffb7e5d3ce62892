// Scheduler rejection records and window requests

module tk_sched_reject
  import tk_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             flush,
  input  logic                             list_check_reject_valid,
  input  logic [CARRIER_W-1:0]             list_check_reject_carrier,
  input  tk_reason_e                       list_check_reject_reason,
  input  logic [CYCLE_W-1:0]               list_check_reject_base,
  input  logic [31:0]                      list_check_reject_timestamp,
  input  logic [1:0]                       list_check_reject_list_log,
  input  logic [CARRIERS-1:0]              list_reject_valid,
  input  tk_reason_e [CARRIERS-1:0]        list_reject_reason,
  input  logic [CARRIERS-1:0][CYCLE_W-1:0] list_reject_base,
  input  logic [CARRIERS-1:0][31:0]        list_reject_timestamp,
  input  logic [CARRIERS-1:0][1:0]         list_reject_list_log,
  input  logic [CARRIERS-1:0]              release_reject_passed,
  input  logic [CARRIERS-1:0]              release_reject_next,
  input  logic                             release_reject_gap_busy,
  output logic                             reject_release_gap_valid,
  output logic [CARRIER_W-1:0]             reject_release_gap_carrier,
  output logic [CYCLE_W-1:0]               reject_release_gap_base,
  output logic                             reject_list_alloc_busy,
  output logic                             sched_out_reject_valid,
  output logic [CARRIER_W-1:0]             sched_out_reject_carrier,
  output tk_reason_e                       sched_out_reject_reason,
  output logic [31:0]                      sched_out_reject_timestamp,
  output logic [1:0]                       sched_out_reject_list_log,
  output logic [CARRIERS-1:0]              sched_regs_reject
);

  localparam int unsigned CountW = 3;

  // Record fields of a rejection
  typedef struct packed {
    tk_reason_e reason;
    logic [31:0] timestamp;
    logic [1:0] list_log;
  } note_t;

  // Split this cycle's rejections of each carrier into one that opens a record and those that
  // count into the record waiting. The list's own rejection goes before its trigger check's.
  logic [CARRIERS-1:0] open_q;
  logic [CARRIERS-1:0] open_now;
  logic [CARRIERS-1:0] check_here;
  logic [CARRIERS-1:0] first_valid;
  logic [CARRIERS-1:0] new_now;
  logic [CARRIERS-1:0][1:0] count_now;
  note_t [CARRIERS-1:0] first_note;
  logic [CARRIERS-1:0][CYCLE_W-1:0] first_base;

  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      check_here[c] = list_check_reject_valid && list_check_reject_carrier == CARRIER_W'(c);
      first_valid[c] = list_reject_valid[c] || check_here[c];
      open_now[c] = open_q[c] && !release_reject_passed[c];
      new_now[c] = first_valid[c] && !open_now[c];
      count_now[c] = 2'(first_valid[c] && open_now[c])
                     + 2'(list_reject_valid[c] && check_here[c]);
      if (list_reject_valid[c]) begin
        first_note[c] = '{
          reason: list_reject_reason[c],
          timestamp: list_reject_timestamp[c],
          list_log: list_reject_list_log[c]
        };
        first_base[c] = list_reject_base[c];
      end else begin
        first_note[c] = '{
          reason: list_check_reject_reason,
          timestamp: list_check_reject_timestamp,
          list_log: list_check_reject_list_log
        };
        first_base[c] = list_check_reject_base;
      end
    end
  end

  // A carrier's record waits from its decision until its release command is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (flush) begin
      open_q <= '0;
    end else begin
      open_q <= new_now | open_now;
    end
  end

  // Window requests, taken by the allocation port oldest first and by carrier within a cycle
  logic [CARRIERS-1:0] request_q;
  logic [CARRIERS-1:0][CYCLE_W-1:0] request_base_q;
  logic [CARRIERS-1:0][CARRIERS-1:0] request_older_q;
  logic [CARRIERS-1:0] request_pick;
  logic [CARRIERS-1:0] request_start;

  always_comb begin
    reject_release_gap_carrier = '0;
    reject_release_gap_base = '0;
    for (int c = 0; c < CARRIERS; c++) begin
      request_pick[c] = request_q[c];
      for (int d = 0; d < CARRIERS; d++) begin
        if (d != c && request_q[d] && request_older_q[d][c]) begin
          request_pick[c] = 1'b0;
        end
      end
      if (request_pick[c]) begin
        reject_release_gap_carrier = CARRIER_W'(c);
        reject_release_gap_base = request_base_q[c];
      end
    end
  end

  assign reject_release_gap_valid = request_pick != '0 && !release_reject_gap_busy;
  assign request_start = reject_release_gap_valid ? request_pick : '0;
  assign reject_list_alloc_busy = request_q != '0 || release_reject_gap_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
      request_older_q <= '0;
    end else if (flush) begin
      request_q <= '0;
      request_older_q <= '0;
    end else begin
      for (int b = 0; b < CARRIERS; b++) begin
        if (new_now[b]) begin
          request_q[b] <= 1'b1;
          for (int a = 0; a < CARRIERS; a++) begin
            if (a != b) begin
              request_older_q[a][b] <= request_q[a] || (new_now[a] && a < b);
              request_older_q[b][a] <= new_now[a] && b < a;
            end
          end
        end else if (request_start[b]) begin
          request_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_base_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (new_now[c]) begin
          request_base_q[c] <= first_base[c];
        end
      end
    end
  end

  // Notices to tk_out, one per cycle. A count goes first because it must reach the record
  // before the record's release command is taken, and the carrier whose command is next goes
  // first of all. A record's own notice always precedes its counts.
  logic [CARRIERS-1:0] note_new_q;
  note_t [CARRIERS-1:0] note_q;
  logic [CARRIERS-1:0][CountW-1:0] note_count_q;
  logic [CARRIERS-1:0] has_new;
  note_t [CARRIERS-1:0] new_note;
  logic [CARRIERS-1:0][CountW-1:0] has_count;
  logic [CARRIERS-1:0] count_ready;
  logic [CARRIERS-1:0] send_count;
  logic [CARRIERS-1:0] send_new;
  logic send;
  logic [CARRIER_W-1:0] send_carrier;

  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      has_new[c] = note_new_q[c] || new_now[c];
      new_note[c] = note_new_q[c] ? note_q[c] : first_note[c];
      has_count[c] = note_count_q[c] + CountW'(count_now[c]);
      count_ready[c] = has_count[c] != '0 && !has_new[c];
    end
  end

  always_comb begin
    logic found;
    found = 1'b0;
    send_count = '0;
    send_new = '0;
    send_carrier = '0;
    for (int c = 0; c < CARRIERS; c++) begin
      if (!found && count_ready[c] && release_reject_next[c]) begin
        found = 1'b1;
        send_count[c] = 1'b1;
        send_carrier = CARRIER_W'(c);
      end
    end
    for (int c = 0; c < CARRIERS; c++) begin
      if (!found && count_ready[c]) begin
        found = 1'b1;
        send_count[c] = 1'b1;
        send_carrier = CARRIER_W'(c);
      end
    end
    for (int c = 0; c < CARRIERS; c++) begin
      if (!found && has_new[c]) begin
        found = 1'b1;
        send_new[c] = 1'b1;
        send_carrier = CARRIER_W'(c);
      end
    end
    send = found;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_new_q <= '0;
      note_count_q <= '0;
      note_q <= '0;
    end else if (flush) begin
      note_new_q <= '0;
      note_count_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        note_new_q[c] <= has_new[c] && !send_new[c];
        note_count_q[c] <= has_count[c] - CountW'(send_count[c]);
        if (new_now[c]) begin
          note_q[c] <= first_note[c];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_out_reject_valid <= 1'b0;
      sched_regs_reject <= '0;
    end else if (flush) begin
      sched_out_reject_valid <= 1'b0;
      sched_regs_reject <= '0;
    end else begin
      sched_out_reject_valid <= send;
      sched_regs_reject <= send_count | send_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_out_reject_carrier <= '0;
      sched_out_reject_reason <= REASON_NONE;
      sched_out_reject_timestamp <= '0;
      sched_out_reject_list_log <= '0;
    end else if (send) begin
      sched_out_reject_carrier <= send_carrier;
      sched_out_reject_reason <= new_note[send_carrier].reason;
      sched_out_reject_timestamp <= new_note[send_carrier].timestamp;
      sched_out_reject_list_log <= new_note[send_carrier].list_log;
    end
  end

endmodule : tk_sched_reject
