// Scheduler window table and release commands

module tk_sched_release
  import tk_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             flush,
  input  logic [CYCLE_W-1:0]               now,
  input  logic                             list_release_query_valid,
  input  logic [CYCLE_W-1:0]               list_release_query_deadline,
  input  logic [ATTEMPT_W:0]               list_release_query_count,
  input  logic                             list_release_insert_list,
  input  logic [CARRIER_W-1:0]             list_release_carrier,
  input  logic                             reject_release_gap_valid,
  input  logic [CARRIER_W-1:0]             reject_release_gap_carrier,
  input  logic [CYCLE_W-1:0]               reject_release_gap_base,
  output logic                             release_list_overlap,
  output logic                             release_list_table_busy,
  output logic [CARRIERS-1:0]              release_list_busy,
  output logic                             release_reject_gap_busy,
  output logic [CARRIERS-1:0]              release_reject_passed,
  output logic [CARRIERS-1:0]              release_reject_next,
  output logic                             release_mem_req,
  output logic [STORE_ADDR_W-1:0]          release_mem_addr,
  input  logic                             mem_release_grant,
  input  tk_attempt_t                      mem_release_attempt,
  output logic                             sched_out_release_valid,
  input  logic                             out_sched_release_ready,
  output logic [CARRIER_W-1:0]             sched_out_release_carrier,
  output logic [ATTEMPT_W-1:0]             sched_out_release_attempt,
  output tk_attempt_t                      sched_out_release_fields,
  output logic                             sched_out_release_last,
  output logic                             sched_out_release_reject,
  output logic [CYCLE_W-1:0]               sched_out_release_cycle,
  input  logic                             out_sched_list_done_valid,
  input  logic [CARRIER_W-1:0]             out_sched_list_done_carrier
);

  // Slot 0 to 3 hold list windows and 4 to 7 rejection windows, by carrier
  localparam int unsigned Slots = 2 * CARRIERS;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned LenW = ATTEMPT_W + 4;
  localparam int unsigned Depth = 4;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [CYCLE_W-1:0] RecordCycles = RECORD_BEATS;
  localparam logic [CYCLE_W-1:0] OutPrep = OUT_PREP;
  localparam int unsigned Cands = Slots + 1;
  localparam int unsigned RelW = 12;
  localparam int unsigned GapStages = 8;
  localparam logic [RelW-1:0] RelMax = '1;
  localparam logic [RelW:0] RecordRel = (RelW + 1)'(RECORD_BEATS);

  // Prepared release command
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [ATTEMPT_W-1:0] attempt;
    logic last;
    logic [CYCLE_W-1:0] cycle;
    tk_attempt_t fields;
  } command_t;

  function automatic logic is_before(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    return $signed(a - b) < 0;
  endfunction

  // Window table, each window held until its end and valid until its last command
  logic [Slots-1:0] held_q;
  logic [Slots-1:0] valid_q;
  logic [Slots-1:0][CYCLE_W-1:0] start_q;
  logic [Slots-1:0][CYCLE_W-1:0] end_q;
  logic [Slots-1:0][ATTEMPT_W:0] count_q;

  // Admission query
  logic [CYCLE_W-1:0] query_start_q;
  logic [LenW-1:0] query_length_q;
  logic [CYCLE_W-1:0] query_end_q;
  logic [ATTEMPT_W:0] query_count_q;
  logic [Slots-1:0] query_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_start_q <= '0;
      query_length_q <= '0;
      query_end_q <= '0;
      query_count_q <= '0;
      release_list_overlap <= 1'b0;
    end else begin
      if (list_release_query_valid) begin
        query_start_q <= list_release_query_deadline;
        query_length_q <= LenW'({list_release_query_count, 2'b00})
                          + LenW'(list_release_query_count);
        query_count_q <= list_release_query_count;
      end
      query_end_q <= query_start_q + CYCLE_W'(query_length_q);
      release_list_overlap <= query_hit != '0;
    end
  end

  for (genvar i = 0; i < Slots; i++) begin : g_query
    assign query_hit[i] = held_q[i] && is_before(query_start_q, end_q[i])
                          && is_before(start_q[i], query_end_q);
  end

  // Find the first free gap of one record at or after the base, in a fixed number of cycles.
  // Every time is taken relative to the base and clipped to RelW bits. The gap lies at most the
  // length of every window in the table past the base (8 x 240 cycles), well inside that range.
  // The candidates are the base itself and the end of every window after it.
  logic [GapStages-1:0] gap_valid_q;
  logic [CARRIER_W-1:0] gap_carrier_q;
  logic [CYCLE_W-1:0] gap_base_q;
  logic [Slots-1:0] gap_relevant_q;
  logic [Slots-1:0][RelW-1:0] gap_rel_start_q;
  logic [Slots-1:0][RelW-1:0] gap_rel_end_q;
  logic [Cands-1:0] gap_free_q;
  logic [Cands-1:0][RelW-1:0] gap_cand_q;
  logic [Cands-1:0][Cands-1:0] gap_below_q;
  logic [Cands-1:0] gap_free_keep_q;
  logic [Cands-1:0][RelW-1:0] gap_cand_keep_q;
  logic [RelW-1:0] gap_offset_q;
  logic [CYCLE_W-1:0] gap_start_q;
  logic [CYCLE_W-1:0] gap_end_q;

  assign release_reject_gap_busy = gap_valid_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_valid_q <= '0;
    end else if (flush) begin
      gap_valid_q <= '0;
    end else begin
      gap_valid_q <= {gap_valid_q[GapStages-2:0], reject_release_gap_valid};
    end
  end

  // Take the times relative to the base in two 16-bit halves over two cycles, because the
  // table stays still during the search, and clip them with the upper half
  localparam int unsigned HalfW = CYCLE_W / 2;

  logic [Slots-1:0] gap_held_q;
  logic [Slots-1:0][HalfW:0] rel_start_low_q;
  logic [Slots-1:0][HalfW:0] rel_end_low_q;
  logic [Slots-1:0][CYCLE_W-1:0] rel_start;
  logic [Slots-1:0][CYCLE_W-1:0] rel_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_held_q <= '0;
      rel_start_low_q <= '0;
      rel_end_low_q <= '0;
    end else if (gap_valid_q[0]) begin
      for (int i = 0; i < Slots; i++) begin
        gap_held_q[i] <= held_q[i];
        rel_start_low_q[i] <= {1'b0, start_q[i][HalfW-1:0]} - {1'b0, gap_base_q[HalfW-1:0]};
        rel_end_low_q[i] <= {1'b0, end_q[i][HalfW-1:0]} - {1'b0, gap_base_q[HalfW-1:0]};
      end
    end
  end

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      rel_start[i] = {start_q[i][CYCLE_W-1:HalfW] - gap_base_q[CYCLE_W-1:HalfW]
                      - HalfW'(rel_start_low_q[i][HalfW]), rel_start_low_q[i][HalfW-1:0]};
      rel_end[i] = {end_q[i][CYCLE_W-1:HalfW] - gap_base_q[CYCLE_W-1:HalfW]
                    - HalfW'(rel_end_low_q[i][HalfW]), rel_end_low_q[i][HalfW-1:0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_carrier_q <= '0;
      gap_base_q <= '0;
      gap_relevant_q <= '0;
      gap_rel_start_q <= '0;
      gap_rel_end_q <= '0;
    end else begin
      if (reject_release_gap_valid) begin
        gap_carrier_q <= reject_release_gap_carrier;
        gap_base_q <= reject_release_gap_base;
      end
      if (gap_valid_q[1]) begin
        for (int i = 0; i < Slots; i++) begin
          gap_relevant_q[i] <= gap_held_q[i] && !rel_end[i][CYCLE_W-1] && rel_end[i] != '0;
          if (rel_start[i][CYCLE_W-1]) begin
            gap_rel_start_q[i] <= '0;
          end else if (rel_start[i][CYCLE_W-2:RelW] != '0) begin
            gap_rel_start_q[i] <= RelMax;
          end else begin
            gap_rel_start_q[i] <= rel_start[i][RelW-1:0];
          end
          if (rel_end[i][CYCLE_W-2:RelW] != '0) begin
            gap_rel_end_q[i] <= RelMax;
          end else begin
            gap_rel_end_q[i] <= rel_end[i][RelW-1:0];
          end
        end
      end
    end
  end

  // Mark every candidate that no window overlaps
  logic [Cands-1:0] cand_exists;
  logic [Cands-1:0][RelW-1:0] cand_value;
  logic [Cands-1:0] cand_free;

  always_comb begin
    cand_exists[0] = 1'b1;
    cand_value[0] = '0;
    for (int i = 0; i < Slots; i++) begin
      cand_exists[i+1] = gap_relevant_q[i];
      cand_value[i+1] = gap_rel_end_q[i];
    end
    for (int k = 0; k < Cands; k++) begin
      cand_free[k] = cand_exists[k];
      for (int j = 0; j < Slots; j++) begin
        if (gap_relevant_q[j] && {1'b0, gap_rel_start_q[j]} < {1'b0, cand_value[k]} + RecordRel
            && gap_rel_end_q[j] > cand_value[k]) begin
          cand_free[k] = 1'b0;
        end
      end
    end
  end

  // Add the base to the gap's offset, the upper half only as an increment, and form the end a
  // cycle later
  logic [HalfW:0] start_low;

  assign start_low = {1'b0, gap_base_q[HalfW-1:0]} + (HalfW + 1)'(gap_offset_q);

  // Order the candidates, then pick the earliest free one
  logic [Cands-1:0] cand_pick;
  logic [RelW-1:0] cand_offset;

  always_comb begin
    cand_offset = '0;
    for (int a = 0; a < Cands; a++) begin
      cand_pick[a] = gap_free_keep_q[a];
      for (int b = 0; b < Cands; b++) begin
        if (b != a && gap_free_keep_q[b] && gap_below_q[b][a]) begin
          cand_pick[a] = 1'b0;
        end
      end
      if (cand_pick[a]) begin
        cand_offset = cand_offset | gap_cand_keep_q[a];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_free_q <= '0;
      gap_cand_q <= '0;
      gap_below_q <= '0;
      gap_free_keep_q <= '0;
      gap_cand_keep_q <= '0;
      gap_offset_q <= '0;
      gap_start_q <= '0;
      gap_end_q <= '0;
    end else begin
      if (gap_valid_q[2]) begin
        gap_free_q <= cand_free;
        gap_cand_q <= cand_value;
      end
      if (gap_valid_q[3]) begin
        gap_free_keep_q <= gap_free_q;
        gap_cand_keep_q <= gap_cand_q;
        for (int a = 0; a < Cands; a++) begin
          for (int b = 0; b < Cands; b++) begin
            gap_below_q[a][b] <= gap_cand_q[a] < gap_cand_q[b];
          end
        end
      end
      if (gap_valid_q[4]) begin
        gap_offset_q <= cand_offset;
      end
      if (gap_valid_q[5]) begin
        gap_start_q <= {gap_base_q[CYCLE_W-1:HalfW] + HalfW'(start_low[HalfW]),
                        start_low[HalfW-1:0]};
      end
      if (gap_valid_q[6]) begin
        gap_end_q <= gap_start_q + RecordCycles;
      end
    end
  end

  // Compare the next window to insert with the table a cycle ahead of its insertion. Its start
  // is settled by then and the table only changes at insertions.
  logic [CYCLE_W-1:0] insert_start;
  logic [Slots-1:0] before_q;

  assign insert_start = gap_valid_q[GapStages-1:GapStages-2] != '0 ? gap_start_q : query_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      before_q <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        before_q[i] <= is_before(insert_start, start_q[i]);
      end
    end
  end

  // Insertion
  logic insert;
  logic insert_reject;
  logic insert_q;
  logic [SlotW-1:0] insert_slot;
  logic [CYCLE_W-1:0] insert_end;
  logic [ATTEMPT_W:0] insert_count;
  logic [Slots-1:0] later_slots;

  assign insert_reject = gap_valid_q[GapStages-1];
  assign insert = list_release_insert_list || insert_reject;
  assign insert_slot = insert_reject ? {1'b1, gap_carrier_q} : {1'b0, list_release_carrier};
  assign insert_end = insert_reject ? gap_end_q : query_end_q;
  assign insert_count = insert_reject ? (ATTEMPT_W + 1)'(1) : query_count_q;

  // Keep admissions off the cycle after an insertion, whose overlap flag is not yet new
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insert_q <= 1'b0;
    end else if (flush) begin
      insert_q <= 1'b0;
    end else begin
      insert_q <= insert;
    end
  end

  assign release_list_table_busy = insert_q;

  for (genvar i = 0; i < Slots; i++) begin : g_later
    assign later_slots[i] = insert && before_q[i] && valid_q[i] && insert_slot != SlotW'(i);
  end

  // Window order, written pairwise at each insertion
  logic [Slots-1:0][Slots-1:0] earlier_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      earlier_q <= '0;
    end else if (insert) begin
      for (int i = 0; i < Slots; i++) begin
        if (insert_slot != SlotW'(i)) begin
          earlier_q[insert_slot][i] <= before_q[i];
          earlier_q[i][insert_slot] <= !before_q[i];
        end
      end
    end
  end

  // Prepared commands, head first
  command_t fifo_q[Depth];
  logic [CountW-1:0] fifo_count_q;
  command_t head;
  logic head_valid;
  logic [CYCLE_W-1:0] now_prep_q;
  logic present;
  logic fire;
  logic remove;

  assign head = fifo_q[0];
  assign head_valid = fifo_count_q != '0;
  assign present = head_valid && !is_before(now_prep_q, head.cycle);
  assign fire = present && out_sched_release_ready;
  assign remove = fire && head.last;

  assign sched_out_release_valid = present;
  assign sched_out_release_carrier = head.slot[CARRIER_W-1:0];
  assign sched_out_release_attempt = head.attempt;
  assign sched_out_release_fields = head.fields;
  assign sched_out_release_last = head.last;
  assign sched_out_release_reject = head.slot[SlotW-1];
  assign sched_out_release_cycle = head.cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_prep_q <= OutPrep;
    end else begin
      now_prep_q <= now + OutPrep + 1'b1;
    end
  end

  // Pick the earliest window with a command left to prepare
  logic [Slots-1:0] prep_open_q;
  logic [Slots-1:0][ATTEMPT_W-1:0] prep_attempt_q;
  logic [Slots-1:0] first;
  logic [CARRIERS-1:0][STORE_ADDR_W-1:0] prep_addr;
  logic pick_any;
  logic pick_reject;
  logic [SlotW-1:0] pick_slot;
  logic [ATTEMPT_W-1:0] pick_attempt;
  logic pick_last;
  logic room;
  logic prepare;
  logic p1_valid_q;
  command_t p1_q;
  logic [CYCLE_W-1:0] pick_start;
  logic [CYCLE_W-1:0] p1_start_q;
  logic [LenW-1:0] p1_offset_q;

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      first[i] = prep_open_q[i];
      for (int j = 0; j < Slots; j++) begin
        if (j != i && prep_open_q[j] && !earlier_q[i][j]) begin
          first[i] = 1'b0;
        end
      end
    end
  end

  for (genvar c = 0; c < CARRIERS; c++) begin : g_addr
    assign prep_addr[c] = STORE_ADDR_W'(c * ATTEMPT_MAX) + STORE_ADDR_W'(prep_attempt_q[c]);
  end

  always_comb begin
    pick_slot = '0;
    pick_attempt = '0;
    pick_start = '0;
    pick_last = 1'b0;
    release_mem_addr = '0;
    for (int i = 0; i < Slots; i++) begin
      if (first[i]) begin
        pick_slot |= SlotW'(i);
        pick_attempt |= prep_attempt_q[i];
        pick_start |= start_q[i];
        pick_last |= {1'b0, prep_attempt_q[i]} + 1'b1 == count_q[i];
      end
    end
    for (int c = 0; c < CARRIERS; c++) begin
      if (first[c]) begin
        release_mem_addr |= prep_addr[c];
      end
    end
  end

  // Skip the cycle of an insertion, whose order is not yet in the table
  assign pick_any = first != '0;
  assign pick_reject = first[Slots-1:CARRIERS] != '0;
  assign room = {1'b0, fifo_count_q} + (CountW + 1)'(p1_valid_q) < (CountW + 1)'(Depth);
  assign release_mem_req = pick_any && !pick_reject && room && !insert;
  assign prepare = pick_any && room && !insert && (pick_reject || mem_release_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else if (flush) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= prepare;
    end
  end

  // Place record j of a window at its start plus 5 j
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_q <= '0;
      p1_start_q <= '0;
      p1_offset_q <= '0;
    end else if (prepare) begin
      p1_start_q <= pick_start;
      p1_offset_q <= LenW'({pick_attempt, 2'b00}) + LenW'(pick_attempt);
      p1_q.slot <= pick_slot;
      p1_q.attempt <= pick_attempt;
      p1_q.last <= pick_last;
    end
  end

  // Drop the prepared commands of windows that come after an inserted one. They form the tail
  // of the queue, and a command already presented stays so that the handshake holds.
  logic [Depth-1:0] keep;
  logic [CountW-1:0] kept;
  logic [CountW-1:0] base_count;
  logic [CountW-1:0] pop_count;
  logic push;
  command_t push_entry;

  always_comb begin
    logic run;
    run = 1'b1;
    kept = '0;
    for (int i = 0; i < Depth; i++) begin
      keep[i] = !later_slots[fifo_q[i].slot] || (i == 0 && present);
      run = run && keep[i] && CountW'(i) < fifo_count_q;
      if (run) begin
        kept = CountW'(i + 1);
      end
    end
  end

  assign base_count = insert ? kept : fifo_count_q;
  assign pop_count = base_count - CountW'(fire);
  assign push = p1_valid_q && !later_slots[p1_q.slot];

  always_comb begin
    push_entry = p1_q;
    push_entry.cycle = p1_start_q + CYCLE_W'(p1_offset_q);
    push_entry.fields = p1_q.slot[SlotW-1] ? '0 : mem_release_attempt;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q <= '0;
    end else if (flush) begin
      fifo_count_q <= '0;
    end else begin
      fifo_count_q <= pop_count + CountW'(push);
    end
  end

  for (genvar i = 0; i < Depth; i++) begin : g_fifo
    command_t behind;

    if (i < Depth - 1) begin : g_shift
      assign behind = fifo_q[i+1];
    end else begin : g_end
      assign behind = fifo_q[i];
    end

    always_ff @(posedge clk) begin
      if (push && pop_count == CountW'(i)) begin
        fifo_q[i] <= push_entry;
      end else if (fire) begin
        fifo_q[i] <= behind;
      end
    end
  end

  // Table updates, with the window flags apart from the data they qualify
  logic [Slots-1:0][ATTEMPT_W-1:0] issue_attempt_q;
  logic [Slots-1:0] head_here;
  logic [Slots-1:0] fire_here;
  logic [Slots-1:0] insert_here;
  logic [Slots-1:0] prepare_here;

  for (genvar i = 0; i < Slots; i++) begin : g_slot
    assign head_here[i] = present && head.slot == SlotW'(i);
    assign fire_here[i] = fire && head.slot == SlotW'(i);
    assign insert_here[i] = insert && insert_slot == SlotW'(i);
    assign prepare_here[i] = prepare && first[i];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      valid_q <= '0;
      prep_open_q <= '0;
    end else if (flush) begin
      held_q <= '0;
      valid_q <= '0;
      prep_open_q <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        if (insert_here[i]) begin
          held_q[i] <= 1'b1;
          valid_q[i] <= 1'b1;
          prep_open_q[i] <= 1'b1;
        end else begin
          if (end_q[i] == now || (fire_here[i] && head.last && i >= CARRIERS)) begin
            held_q[i] <= 1'b0;
          end
          if (fire_here[i] && head.last) begin
            valid_q[i] <= 1'b0;
          end
          if (later_slots[i]) begin
            prep_open_q[i] <= !(head_here[i] && head.last);
          end else if (prepare_here[i]) begin
            prep_open_q[i] <= !pick_last;
          end
        end
      end
    end
  end

  // Step the issue cursor, and the preparation cursor or return it to the first command not
  // presented
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
      end_q <= '0;
      count_q <= '0;
      issue_attempt_q <= '0;
      prep_attempt_q <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        if (insert_here[i]) begin
          start_q[i] <= insert_start;
          end_q[i] <= insert_end;
          count_q[i] <= insert_count;
          issue_attempt_q[i] <= '0;
          prep_attempt_q[i] <= '0;
        end else begin
          if (fire_here[i]) begin
            issue_attempt_q[i] <= issue_attempt_q[i] + 1'b1;
          end
          if (later_slots[i]) begin
            prep_attempt_q[i] <= issue_attempt_q[i] + ATTEMPT_W'(head_here[i]);
          end else if (prepare_here[i]) begin
            prep_attempt_q[i] <= prep_attempt_q[i] + 1'b1;
          end
        end
      end
    end
  end

  // Admitted lists until tk_out reports their last beat
  logic [CARRIERS-1:0] list_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_open_q <= '0;
    end else if (flush) begin
      list_open_q <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (list_release_insert_list && list_release_carrier == CARRIER_W'(c)) begin
          list_open_q[c] <= 1'b1;
        end else if (out_sched_list_done_valid && out_sched_list_done_carrier == CARRIER_W'(c)) begin
          list_open_q[c] <= 1'b0;
        end
      end
    end
  end

  // A rejection window leaves the table when its record is taken. Every later window starts
  // at least REJECT_LATENCY less the allocation wait after its decision, past that record's end.
  for (genvar c = 0; c < CARRIERS; c++) begin : g_carrier
    assign release_list_busy[c] = list_open_q[c];
    assign release_reject_passed[c] = remove && head.slot == SlotW'(CARRIERS + c);
    assign release_reject_next[c] = head_valid && head.slot == SlotW'(CARRIERS + c);
  end

endmodule : tk_sched_release
