// Frozen-set unit checker

module tk_fset_check
  import tk_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              flush,
    input logic                              sched_fset_pred_valid,
    input logic                              fset_sched_pred_ready,
    input tk_set_key_t                       sched_fset_pred_key,
    input logic                              fset_sched_pred_valid,
    input logic                              fset_sched_pred_pinned,
    input logic        [           1:0]      fset_sched_pred_entry,
    input logic                              sched_fset_unpin_valid,
    input logic        [           1:0]      sched_fset_unpin_entry,
    input logic                              sched_fset_load_valid,
    input logic                              fset_sched_load_ready,
    input logic                              sched_fset_load_core,
    input tk_set_key_t                       sched_fset_load_key,
    input logic        [           1:0]      sched_fset_load_entry,
    input logic                              sched_fset_load_pinned,
    input logic        [           1:0]      fset_core_wr_valid,
    input logic        [SET_ADDR_W-1:0]      fset_core_wr_addr,
    input logic                              fset_sched_load_done,
    input logic                              set_generated,
    input logic        [           3:0]      set_code_log,
    input logic        [           3:0]      entry_valid,
    input logic        [           3:0][7:0] pin_count,
    input logic        [           3:0]      unpin_pending,
    input logic                              engine_busy,
    input logic                              engine_busy_state
);

  localparam int unsigned ENTRIES = 4;
  localparam int unsigned PIN_LIMIT = CARRIERS * ATTEMPT_MAX;
  localparam int unsigned AGE_W = 10;
  localparam logic [AGE_W-1:0] PINNED_BOUND = AGE_W'(SET_LOAD_CYCLES);
  localparam logic [AGE_W-1:0] BUILD_BOUND = AGE_W'(SET_GEN_CYCLES + SET_LOAD_CYCLES);
  localparam logic [AGE_W-1:0] GEN_BOUND = AGE_W'(SET_GEN_CYCLES);

  logic                       active_q;
  logic                       pred_accept;
  logic                       load_accept;
  logic                       pred_waiting_q;
  logic                       load_running_q;
  logic [     AGE_W-1:0]      load_age_q;
  logic [     AGE_W-1:0]      load_bound_q;
  logic [SET_ADDR_W-1:0]      word_count_q;
  logic                       gen_running_q;
  logic [     AGE_W-1:0]      gen_age_q;
  logic [   ENTRIES-1:0][7:0] pin_held;

  assign pred_accept = sched_fset_pred_valid && fset_sched_pred_ready;
  assign load_accept = sched_fset_load_valid && fset_sched_load_ready;

  // Count the pins held, less an unpin that the unit has registered but not applied
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      pin_held[entry] = pin_count[entry] - 8'(unpin_pending[entry]);
    end
  end

  // Check from the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Track requests in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_waiting_q <= 1'b0;
      load_running_q <= 1'b0;
      load_age_q <= '0;
      load_bound_q <= '0;
      word_count_q <= '0;
    end else if (flush) begin
      pred_waiting_q <= 1'b0;
      load_running_q <= 1'b0;
      load_age_q <= '0;
      word_count_q <= '0;
    end else begin
      if (pred_accept) begin
        pred_waiting_q <= 1'b1;
      end else if (fset_sched_pred_valid) begin
        pred_waiting_q <= 1'b0;
      end
      if (load_accept) begin
        load_running_q <= 1'b1;
        load_age_q <= AGE_W'(1);
        load_bound_q <= sched_fset_load_pinned ? PINNED_BOUND : BUILD_BOUND;
        word_count_q <= '0;
      end else begin
        if (fset_sched_load_done) begin
          load_running_q <= 1'b0;
        end
        if (load_running_q && load_age_q != '1) begin
          load_age_q <= load_age_q + 1'b1;
        end
        if (|fset_core_wr_valid) begin
          word_count_q <= word_count_q + 1'b1;
        end
      end
    end
  end

  // Time each set that a load generates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_running_q <= 1'b0;
      gen_age_q <= '0;
    end else if (flush) begin
      gen_running_q <= 1'b0;
      gen_age_q <= '0;
    end else if (load_accept && !sched_fset_load_pinned) begin
      gen_running_q <= 1'b1;
      gen_age_q <= AGE_W'(1);
    end else if (set_generated) begin
      gen_running_q <= 1'b0;
    end else if (gen_running_q && gen_age_q != '1) begin
      gen_age_q <= gen_age_q + 1'b1;
    end
  end

  // Request handshakes
  a_pred_hold :
  assert property (@(posedge clk) disable iff (!active_q || flush)
    sched_fset_pred_valid && !fset_sched_pred_ready
    |=> sched_fset_pred_valid && $stable(
      sched_fset_pred_key
  ));

  a_load_hold :
  assert property (@(posedge clk) disable iff (!active_q || flush)
    sched_fset_load_valid && !fset_sched_load_ready
    |=> sched_fset_load_valid && $stable(
      sched_fset_load_key
  ) && $stable(
      sched_fset_load_core
  ) && $stable(
      sched_fset_load_entry
  ) && $stable(
      sched_fset_load_pinned
  ));

  // One answer per prediction, in order
  a_pred_answer :
  assert property (@(posedge clk) disable iff (!active_q || flush)
    fset_sched_pred_valid |-> pred_waiting_q);

  a_pred_one_open :
  assert property (@(posedge clk) disable iff (!active_q || flush)
    pred_waiting_q && !fset_sched_pred_valid |-> !fset_sched_pred_ready);

  a_pred_pinned_entry :
  assert property (@(posedge clk) disable iff (!active_q || flush)
    fset_sched_pred_valid && fset_sched_pred_pinned
    |-> entry_valid[fset_sched_pred_entry] && pin_held[fset_sched_pred_entry] != '0);

  // Pin counts never drop below zero
  a_unpin_pinned :
  assert property (@(posedge clk) disable iff (!active_q || flush)
    sched_fset_unpin_valid |-> pin_held[sched_fset_unpin_entry] != '0);

  a_load_pinned :
  assert property (@(posedge clk) disable iff (!active_q || flush)
    load_accept && sched_fset_load_pinned
    |-> entry_valid[sched_fset_load_entry] && pin_held[sched_fset_load_entry] != '0);

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_pins
    a_pin_limit :
    assert property (@(posedge clk) disable iff (!active_q || flush)
      32'(pin_held[entry]) <= PIN_LIMIT);

    // A registered unpin always finds its pin still counted
    a_unpin_pending :
    assert property (@(posedge clk) disable iff (!active_q || flush)
      unpin_pending[entry] |-> pin_count[entry] != '0);
  end

  // The registered engine claim follows the load state
  a_engine_busy :
  assert property (@(posedge clk) disable iff (!active_q) engine_busy == engine_busy_state);

  // Loads are never held back by a prediction
  a_load_ready :
  assert property (@(posedge clk) disable iff (!active_q || flush)
    !load_running_q |-> fset_sched_load_ready);

  // Take the next load in the done cycle, one load at a time
  a_load_ready_done :
  assert property (@(posedge clk) disable iff (!active_q || flush)
    fset_sched_load_done |-> fset_sched_load_ready);

  a_load_one_open :
  assert property (@(posedge clk) disable iff (!active_q || flush)
    load_accept |-> !load_running_q || fset_sched_load_done);

  // Load done within its bound
  a_load_bound :
  assert property (@(posedge clk) disable iff (!active_q || flush)
    load_running_q |-> load_age_q <= load_bound_q);

  // A generated set is complete within SET_GEN_CYCLES of its load, N = 512 included
  a_gen_bound :
  assert property (@(posedge clk) disable iff (!active_q || flush)
    gen_running_q |-> gen_age_q <= GEN_BOUND);

  a_gen_running :
  assert property (@(posedge clk) disable iff (!active_q || flush) set_generated |-> gen_running_q);

  c_gen_largest :
  cover property (@(posedge clk) disable iff (!active_q || flush)
    set_generated && set_code_log == 4'(CODE_LOG_MAX));

  a_done_running :
  assert property (@(posedge clk) disable iff (!active_q || flush)
    fset_sched_load_done |-> load_running_q);

  // Image words in order, to one core
  a_write_onehot :
  assert property (@(posedge clk) disable iff (!active_q || flush) $onehot0(fset_core_wr_valid));

  a_write_running :
  assert property (@(posedge clk) disable iff (!active_q || flush)
    |fset_core_wr_valid |-> load_running_q && fset_core_wr_addr == word_count_q);

  a_done_last_word :
  assert property (@(posedge clk) disable iff (!active_q || flush)
    fset_sched_load_done
    |-> |fset_core_wr_valid && fset_core_wr_addr == SET_ADDR_W'(SET_WORDS - 1));

endmodule : tk_fset_check

bind tk_fset tk_fset_check u_fset_check (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .sched_fset_pred_valid(sched_fset_pred_valid),
    .fset_sched_pred_ready(fset_sched_pred_ready),
    .sched_fset_pred_key(sched_fset_pred_key),
    .fset_sched_pred_valid(fset_sched_pred_valid),
    .fset_sched_pred_pinned(fset_sched_pred_pinned),
    .fset_sched_pred_entry(fset_sched_pred_entry),
    .sched_fset_unpin_valid(sched_fset_unpin_valid),
    .sched_fset_unpin_entry(sched_fset_unpin_entry),
    .sched_fset_load_valid(sched_fset_load_valid),
    .fset_sched_load_ready(fset_sched_load_ready),
    .sched_fset_load_core(sched_fset_load_core),
    .sched_fset_load_key(sched_fset_load_key),
    .sched_fset_load_entry(sched_fset_load_entry),
    .sched_fset_load_pinned(sched_fset_load_pinned),
    .fset_core_wr_valid(fset_core_wr_valid),
    .fset_core_wr_addr(fset_core_wr_addr),
    .fset_sched_load_done(fset_sched_load_done),
    .set_generated(load_state_q == LOAD_BUILD && engine_image_valid),
    .set_code_log(engine_code_log),
    .entry_valid(entry_valid_q),
    .pin_count(pin_count_q),
    .unpin_pending(unpin_hot_q),
    .engine_busy(load_busy_q),
    .engine_busy_state(load_state_q != LOAD_IDLE && !load_pinned_q)
);
