// Turku-SCL results stream checks

module tk_out_check
  import tk_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                flush,
  input logic                res_tvalid,
  input logic                res_tready,
  input logic [RECORD_W-1:0] res_tdata,
  input logic                res_tlast,
  input logic                beat_first,
  input logic [ CYCLE_W-1:0] sched_all_now,
  input logic [ CYCLE_W-1:0] head_release_cycle,
  input logic [ CYCLE_W-1:0] now_q,
  input logic [ CYCLE_W-1:0] now_ahead_q,
  input logic [ CYCLE_W-1:0] now_lead_q,
  input logic                store_read,
  input logic                store_write,
  input logic [STORE_ADDR_W-1:0] store_read_addr,
  input logic [STORE_ADDR_W-1:0] store_write_addr,
  input logic                    sched_out_ctx_valid,
  input logic [   CARRIER_W-1:0] sched_out_ctx_carrier,
  input logic [         2:0] fifo_count,
  input logic [         1:0] core_out_done_valid,
  input logic                reject_release,
  input logic                reject_waiting,
  input logic                note_valid,
  input logic                note_write,
  input logic [ CARRIER_W-1:0] note_carrier,
  input logic                list_reject_release,
  input logic [ CARRIER_W-1:0] list_reject_carrier
);

  // Gate the checks with a flopped reset to keep rst_n out of synchronous logic
  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  localparam int FIFO_DEPTH = 4;

  // Beats accepted in the current record
  logic [2:0] beats_seen;
  logic beat_accept;

  assign beat_accept = res_tvalid && res_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_seen <= '0;
    end else if (beat_accept) begin
      beats_seen <= res_tlast ? '0 : beats_seen + 3'd1;
    end
  end

  // Beat held until accepted
  beat_held_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      res_tvalid && !res_tready |=>
      res_tvalid && $stable(res_tdata) && $stable(res_tlast));

  // Last on every fifth beat
  last_fifth_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      res_tvalid |-> res_tlast == (beats_seen == 3'(RECORD_BEATS - 1)));

  // No gap inside a record
  record_whole_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      beat_accept && !res_tlast |=> res_tvalid);
  flush_idle_a :
  assert property (@(posedge clk) disable iff (!checks_on) flush |-> !res_tvalid && beats_seen == '0);

  // First beat not before its release cycle
  first_beat_time_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      res_tvalid && beat_first |-> $signed(sched_all_now - head_release_cycle) >= 0);

  // Stream copies of the cycle counter
  // Check the copies only after the counter has stepped by one on the last two edges. A
  // testbench that deposits the counter makes it jump once, and the copies reload from it
  // within two cycles.
  logic [CYCLE_W-1:0] now_last;
  logic now_stepped;
  logic now_stepped_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_last <= '0;
      now_stepped_last <= 1'b0;
    end else begin
      now_last <= sched_all_now;
      now_stepped_last <= now_stepped;
    end
  end

  assign now_stepped = sched_all_now == now_last + 32'd1;

  now_copy_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      now_stepped |-> now_q == sched_all_now - 32'd1);

  leads_count_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      now_stepped && now_stepped_last |->
      now_ahead_q == sched_all_now + 32'd2 && now_lead_q == sched_all_now + 32'd3);

  // Store port and result FIFO
  store_port_a :
  assert property (@(posedge clk) disable iff (!checks_on) !(store_read && store_write));
  fifo_room_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      32'(fifo_count) + 32'(core_out_done_valid[0]) + 32'(core_out_done_valid[1]) <= FIFO_DEPTH);

  // Follow which result-store entries hold this list's outcome
  // Admission clears the carrier's entries, and each store write marks its entry.
  logic [STORE_ENTRIES-1:0] entry_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_written <= '0;
    end else if (flush) begin
      entry_written <= '0;
    end else begin
      for (int entry = 0; entry < STORE_ENTRIES; entry++) begin
        if (store_write && store_write_addr == STORE_ADDR_W'(entry)) begin
          entry_written[entry] <= 1'b1;
        end else if (sched_out_ctx_valid &&
                     entry / ATTEMPT_MAX == int'(sched_out_ctx_carrier)) begin
          entry_written[entry] <= 1'b0;
        end
      end
    end
  end

  // Release reads only outcomes of this list
  store_read_written_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      store_read |-> entry_written[store_read_addr]);

  // A rejection record has its entry
  reject_entry_a :
  assert property (@(posedge clk) disable iff (!checks_on) reject_release |-> reject_waiting);

  // A list rejection is written into the list's first store entry once, well ahead of its
  // record, which reads it from there
  logic [CARRIERS-1:0] note_stored;
  logic [4:0] note_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_stored <= '0;
      note_wait <= '0;
    end else if (flush) begin
      note_stored <= '0;
      note_wait <= '0;
    end else begin
      note_wait <= note_valid && !note_write ? note_wait + 5'd1 : '0;
      for (int c = 0; c < CARRIERS; c++) begin
        if (note_write && note_carrier == CARRIER_W'(c)) begin
          note_stored[c] <= 1'b1;
        end else if (list_reject_release && list_reject_carrier == CARRIER_W'(c)) begin
          note_stored[c] <= 1'b0;
        end
      end
    end
  end

  note_once_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      note_write |-> !note_stored[note_carrier]);

  note_wait_a :
  assert property (@(posedge clk) disable iff (!checks_on) note_wait != '1);

  list_reject_entry_a :
  assert property (@(posedge clk) disable iff (!checks_on)
      list_reject_release |-> note_stored[list_reject_carrier] && store_read
      && store_read_addr == STORE_ADDR_W'(int'(list_reject_carrier) * ATTEMPT_MAX));

endmodule

bind tk_out tk_out_check u_out_check (
  .clk                (clk),
  .rst_n              (rst_n),
  .flush              (flush),
  .res_tvalid         (res_tvalid),
  .res_tready         (res_tready),
  .res_tdata          (res_tdata),
  .res_tlast          (res_tlast),
  .beat_first         (u_stream.beat_hot[0]),
  .sched_all_now      (sched_all_now),
  .head_release_cycle (u_stream.head_record.release_cycle),
  .now_q              (u_stream.now_q),
  .now_ahead_q        (u_stream.now_ahead_q),
  .now_lead_q         (u_stream.now_lead_q),
  .store_read         (store_read_s1),
  .store_write        (store_write || note_write),
  .store_read_addr    (read_addr_s1),
  .store_write_addr   (store_addr_mux),
  .sched_out_ctx_valid  (sched_out_ctx_valid),
  .sched_out_ctx_carrier(sched_out_ctx_carrier),
  .fifo_count         (fifo_count),
  .core_out_done_valid(core_out_done_valid),
  .reject_release     (valid_s1 && cmd_s1.reject),
  .reject_waiting     (reject_entries[cmd_s1.carrier].valid),
  .note_valid         (note_valid_q),
  .note_write         (note_write),
  .note_carrier       (note_carrier_q),
  .list_reject_release(valid_s1 && cmd_s1.list_reject),
  .list_reject_carrier(cmd_s1.carrier)
);
