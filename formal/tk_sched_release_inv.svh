// Window table induction invariants

  // Included in a wrapper that names the table u_release, the rules u_rules and the counter now

  localparam logic [CYCLE_W-1:0] REL_PREP = OUT_PREP;
  localparam logic [CYCLE_W-1:0] REL_LEAD = ADMIT_LEAD;
  localparam logic [CYCLE_W-1:0] REL_PREP_LEAD = ADMIT_LEAD - RESULT_LATENCY;
  localparam logic [CYCLE_W-1:0] REL_SPAN = (CYCLE_W'(1) << 24) + CYCLE_W'(5 * ATTEMPT_MAX);
  localparam logic [CYCLE_W-1:0] REL_RECORD = RECORD_BEATS;
  localparam logic [CYCLE_W-1:0] REL_LATE = CYCLE_W'(1) << 28;

  function automatic logic [CYCLE_W-1:0] record_at(input logic [CYCLE_W-1:0] start,
                                                   input logic [ATTEMPT_W:0] attempt);
    return start + CYCLE_W'({attempt, 2'b00}) + CYCLE_W'(attempt);
  endfunction

  // Count the prepared commands of each carrier, in the queue and in the preparation stage
  logic [CARRIERS-1:0][ATTEMPT_W:0] queued;
  logic [3:0][ATTEMPT_W:0] ahead;

  always_comb begin
    queued = '0;
    ahead = '0;
    for (int k = 0; k < 4; k++) begin
      ahead[k] = queued[u_release.fifo_q[k].carrier];
      if (3'(k) < 3'(u_release.fifo_count_q)) begin
        queued[u_release.fifo_q[k].carrier] += 1'b1;
      end
    end
    if (u_release.p1_valid_q) queued[u_release.p1_q.carrier] += 1'b1;
  end

  // Every queued command comes after the last one given
  logic queue_after;

  always_comb begin
    queue_after = 1'b1;
    for (int k = 0; k < 4; k++) begin
      if (3'(k) < 3'(u_release.fifo_count_q) && u_rules.fire_seen_q
          && !is_before(u_rules.fire_cycle_q, u_release.fifo_q[k].cycle)) begin
        queue_after = 1'b0;
      end
    end
    if (rst_n) queue_after_fire: assert (queue_after);
  end

  always_comb begin
    if (rst_n) begin
      // Registered times
      assert (u_release.now_prep_q == now + REL_PREP);
      assert (u_release.handover_low_q == now + REL_PREP + 1'b1);
      assert (u_release.handover_high_q == now + REL_PREP + 1'b1 + REL_RECORD);
      assert (u_release.near_edge_q == now + REL_PREP_LEAD);
      assert (u_release.fifo_count_q <= 3'd4);
      assert (!(u_release.p1_valid_q && u_release.fifo_count_q == 3'd4));
      if (u_rules.fire_seen_q) begin
        assert (!is_before(now + REL_PREP - 1'b1, u_rules.fire_cycle_q));
        assert (now - u_rules.fire_cycle_q + REL_PREP <= u_rules.AGE_MAX);
      end

      for (int c = 0; c < CARRIERS; c++) begin
        // Table against the followed windows
        assert (u_release.open_q[c] == (u_rules.open_q[c] || u_rules.released_q[c]));
        assert (!(u_rules.open_q[c] && u_rules.released_q[c]));
        // A hand-over's window starts OUT_PREP after it, and the gap counter runs for its record
        if (u_rules.handover_held_q[c]) begin
          assert (u_rules.handover_start_q[c] + REL_RECORD - now <= REL_PREP + REL_RECORD - 1'b1);
          if (u_rules.handover_start_q[c] - now > REL_PREP - REL_RECORD
              && u_rules.handover_start_q[c] - now < REL_PREP) begin
            assert (CYCLE_W'(u_release.gap_q) == u_rules.handover_start_q[c] - now - (REL_PREP - REL_RECORD));
          end
        end
        if (u_release.held_q[c] || u_release.open_q[c]) begin
          assert (u_release.end_q[c] == record_at(u_release.start_q[c], u_release.count_q[c]));
          assert (u_release.first_end_q[c] == u_release.start_q[c] + REL_RECORD);
          assert (u_release.count_q[c] != '0);
          assert (u_release.count_q[c] <= (ATTEMPT_W + 1)'(ATTEMPT_MAX));
        end
        if (u_release.held_q[c]) assert (u_release.end_q[c] - now < REL_SPAN);
        if (u_release.held_q[c] && !u_release.open_q[c]) assert (u_release.end_q[c] == now);
        if (u_rules.released_q[c]) assert (u_rules.released_end_q[c] == u_release.end_q[c]);
        if (u_release.held_q[c] && is_before(now + REL_PREP, u_release.end_q[c])
            && is_before(u_release.start_q[c], now + REL_PREP + REL_RECORD)) begin
          assert (u_release.handover_hit_q);
        end
        if (u_rules.open_q[c] && !u_rules.admitted_q[c] && !u_rules.cut_q[c]) begin
          assert (!is_before(u_rules.start_q[c], now + REL_LEAD));
          assert (u_rules.start_q[c] - now < REL_SPAN);
          assert (u_release.held_q[c] && u_rules.next_q[c] == '0);
        end
        assert (u_release.issue_open_q[c] == u_rules.open_q[c]);
        if (u_rules.open_q[c] && !u_release.held_q[c]) begin
          assert (now - u_release.end_q[c] < REL_LATE + REL_SPAN);
        end
        if (u_rules.open_q[c]) begin
          if (u_rules.fire_seen_q) begin
            assert (is_before(u_rules.fire_cycle_q, record_at(u_release.start_q[c], u_rules.next_q[c])));
          end
          for (int d = 0; d < CARRIERS; d++) begin
            if (d != c && u_rules.open_q[d]) begin
              assert (!(is_before(u_release.start_q[c], u_release.end_q[d])
                        && is_before(u_release.start_q[d], u_release.end_q[c])));
              if (u_release.prep_open_q[c] && queued[d] != '0) begin
                assert (is_before(u_release.start_q[d], u_release.start_q[c]));
              end
            end
          end
          assert (u_rules.start_q[c] == u_release.start_q[c]);
          assert (u_rules.count_q[c] == u_release.count_q[c]);
          assert (u_rules.cut_q[c] == u_release.cut_q[c]);
          assert (u_rules.next_q[c] < u_rules.count_q[c]);
          assert ((ATTEMPT_W + 1)'(u_release.prep_attempt_q[c]) == u_rules.next_q[c] + queued[c]);
          assert ((ATTEMPT_W + 1)'(u_release.prep_attempt_q[c]) <= u_release.count_q[c]);
          assert (u_release.prep_open_q[c]
                  == ((ATTEMPT_W + 1)'(u_release.prep_attempt_q[c]) < u_release.count_q[c]));
          // Nothing is prepared before the window is within the preparation lead, and a
          // window within it has been marked
          assert (u_release.start_q[c] - now < REL_SPAN
                  || now - u_release.start_q[c] < REL_LATE + REL_SPAN);
          if (u_release.start_q[c] - now >= REL_PREP_LEAD
              && u_release.start_q[c] - now < REL_LATE) begin
            assert (u_release.prep_attempt_q[c] == '0 && !u_release.near_q[c]);
          end else if (now + REL_PREP_LEAD - 1'b1 - u_release.start_q[c] < REL_LATE + REL_PREP_LEAD) begin
            assert (u_release.near_q[c]);
          end
          if (u_release.held_q[c]) assert (u_release.start_q[c] - now < REL_SPAN
                                           || now - u_release.start_q[c] < REL_SPAN);
        end else begin
          assert (!u_release.prep_open_q[c]);
          assert (queued[c] == '0);
        end
        if (u_release.near_q[c] && u_rules.open_q[c]) begin
          for (int d = 0; d < CARRIERS; d++) begin
            if (d != c && u_release.near_q[d] && u_rules.open_q[d]) begin
              assert (u_release.older_q[d][c] == is_before(u_release.start_q[d], u_release.start_q[c]));
            end
          end
        end
      end

      // Queue entries in cycle order, each the next command of its window
      for (int k = 0; k < 4; k++) begin
        if (3'(k) < 3'(u_release.fifo_count_q)) begin
          assert (u_rules.open_q[u_release.fifo_q[k].carrier]);
          assert ((ATTEMPT_W + 1)'(u_release.fifo_q[k].attempt)
                  == u_rules.next_q[u_release.fifo_q[k].carrier] + ahead[k]);
          assert (u_release.fifo_q[k].cycle
                  == record_at(u_release.start_q[u_release.fifo_q[k].carrier],
                               (ATTEMPT_W + 1)'(u_release.fifo_q[k].attempt)));
          assert (u_release.fifo_q[k].last
                  == ((ATTEMPT_W + 1)'(u_release.fifo_q[k].attempt) + 1'b1
                      == u_release.count_q[u_release.fifo_q[k].carrier]));
          assert (u_release.fifo_q[k].list_reject == u_release.cut_q[u_release.fifo_q[k].carrier]);
          if (k > 0) assert (is_before(u_release.fifo_q[k-1].cycle, u_release.fifo_q[k].cycle));
        end
      end
      if (u_release.p1_valid_q) begin
        assert (u_rules.open_q[u_release.p1_q.carrier]);
        assert (u_release.p1_start_q == u_release.start_q[u_release.p1_q.carrier]);
        assert (u_release.p1_offset_q == 10'({u_release.p1_q.attempt, 2'b00}) + 10'(u_release.p1_q.attempt));
        assert ((ATTEMPT_W + 1)'(u_release.p1_q.attempt) + 1'b1
                == (ATTEMPT_W + 1)'(u_release.prep_attempt_q[u_release.p1_q.carrier]));
        assert (u_release.p1_q.last
                == ((ATTEMPT_W + 1)'(u_release.p1_q.attempt) + 1'b1
                    == u_release.count_q[u_release.p1_q.carrier]));
        assert (u_release.p1_q.list_reject == u_release.cut_q[u_release.p1_q.carrier]);
        for (int k = 0; k < 4; k++) begin
          if (3'(k) < 3'(u_release.fifo_count_q)) begin
            assert (is_before(u_release.fifo_q[k].cycle,
                              record_at(u_release.p1_start_q, (ATTEMPT_W + 1)'(u_release.p1_q.attempt))));
          end
        end
      end
    end
  end

