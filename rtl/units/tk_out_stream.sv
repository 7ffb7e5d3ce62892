// Turku-SCL record queue and results stream

module tk_out_stream
  import tk_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  logic                                   flush,
  input  logic                                   regs_all_hold,
  input  logic [     CYCLE_W-1:0]                sched_all_now,
  input  logic                                   out_stream_valid_s3,
  input  logic [     CYCLE_W-1:0]                out_stream_release_cycle_s3,
  input  logic                                   out_stream_valid_s4,
  input  logic [RECORD_BEATS-1:0][RECORD_W-1:0]  out_stream_beats_s4,
  input  logic [     CYCLE_W-1:0]                out_stream_release_cycle_s4,
  input  logic                                   out_stream_list_last_s4,
  input  logic                                   out_stream_detected_s4,
  input  logic [   CARRIER_W-1:0]                out_stream_carrier_s4,
  output logic                                   stream_out_record_done,
  output logic                                   res_tvalid,
  input  logic                                   res_tready,
  output logic [    RECORD_W-1:0]                res_tdata,
  output logic                                   res_tlast,
  output logic                                   out_regs_idle,
  output logic                                   out_regs_record,
  output logic                                   out_regs_detect,
  output logic                                   out_regs_late,
  output logic                                   out_regs_list_done,
  output logic                                   out_sched_list_done_valid,
  output logic [   CARRIER_W-1:0]                out_sched_list_done_carrier
);

  localparam int RECORD_SLOTS = 3;
  localparam int SLOT_PTR_W = 2;

  // Queued record
  typedef struct packed {
    logic [RECORD_BEATS-1:0][RECORD_W-1:0] beats;
    logic [CYCLE_W-1:0] release_cycle;
    logic list_last;
    logic detected;
    logic [CARRIER_W-1:0] carrier;
  } queued_record_t;

  localparam int QUEUED_W = $bits(queued_record_t);
  localparam logic [CYCLE_W-1:0] COMPARE_LEAD = 3;

  // Check whether a cycle has been reached
  // The sign of the difference comes from two half-width subtractions and a select, because
  // a full-width borrow chain does not fit in a cycle.
  localparam int HALF_W = CYCLE_W / 2;

  function automatic logic cycle_reached(input logic [CYCLE_W-1:0] now,
                                         input logic [CYCLE_W-1:0] cycle);
    logic [HALF_W:0] low;
    logic [HALF_W-1:0] high;
    logic [HALF_W-1:0] high_borrow;
    low = {1'b0, now[HALF_W-1:0]} - {1'b0, cycle[HALF_W-1:0]};
    high = now[CYCLE_W-1:HALF_W] - cycle[CYCLE_W-1:HALF_W];
    high_borrow = now[CYCLE_W-1:HALF_W] + ~cycle[CYCLE_W-1:HALF_W];
    return !(low[HALF_W] ? high_borrow[HALF_W-1] : high[HALF_W-1]);
  endfunction

  // Count ahead of the cycle counter
  // A due flag is read a cycle after it is set from a counter value that is already a cycle
  // old, and a record must start one cycle before its release cycle. Records are therefore
  // compared with now_ahead_q, which runs COMPARE_LEAD ahead of now_q. The arriving record is
  // compared in s3 with now_lead_q, which holds the value of now_ahead_q in s4.
  logic [CYCLE_W-1:0] now_q;
  logic [CYCLE_W-1:0] now_ahead_q;
  logic [CYCLE_W-1:0] now_lead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      now_ahead_q <= '0;
      now_lead_q <= '0;
    end else begin
      now_q <= sched_all_now;
      now_ahead_q <= now_q + COMPARE_LEAD + 32'd1;
      now_lead_q <= now_q + COMPARE_LEAD + 32'd2;
    end
  end

  // Compare the arriving record a stage early
  logic arrival_due_s4;
  logic arrival_on_time_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_due_s4 <= 1'b0;
      arrival_on_time_s4 <= 1'b0;
    end else if (out_stream_valid_s3) begin
      arrival_due_s4 <= cycle_reached(now_lead_q, out_stream_release_cycle_s3);
      arrival_on_time_s4 <= now_lead_q == out_stream_release_cycle_s3;
    end
  end

  queued_record_t record_in;

  assign record_in.beats = out_stream_beats_s4;
  assign record_in.release_cycle = out_stream_release_cycle_s4;
  assign record_in.list_last = out_stream_list_last_s4;
  assign record_in.detected = out_stream_detected_s4;
  assign record_in.carrier = out_stream_carrier_s4;

  // Record queue
  queued_record_t [RECORD_SLOTS-1:0] queue;
  logic [RECORD_SLOTS-1:0] queue_write_hot;
  logic [RECORD_SLOTS-1:0] queue_read_hot;
  logic [RECORD_SLOTS-1:0] queue_next_hot;
  logic [SLOT_PTR_W-1:0] queue_count;
  logic record_done;

  function automatic logic [RECORD_SLOTS-1:0] slot_after(input logic [RECORD_SLOTS-1:0] slot);
    return {slot[RECORD_SLOTS-2:0], slot[RECORD_SLOTS-1]};
  endfunction

  function automatic queued_record_t slot_record(input queued_record_t [RECORD_SLOTS-1:0] slots,
                                                 input logic [RECORD_SLOTS-1:0] slot);
    logic [QUEUED_W-1:0] picked;
    picked = '0;
    for (int i = 0; i < RECORD_SLOTS; i++) begin
      picked = picked | (slots[i] & {QUEUED_W{slot[i]}});
    end
    return queued_record_t'(picked);
  endfunction

  assign queue_next_hot = slot_after(queue_read_hot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_hot <= RECORD_SLOTS'(1);
      queue_read_hot <= RECORD_SLOTS'(1);
      queue_count <= '0;
    end else if (flush) begin
      queue_write_hot <= RECORD_SLOTS'(1);
      queue_read_hot <= RECORD_SLOTS'(1);
      queue_count <= '0;
    end else begin
      if (out_stream_valid_s4) queue_write_hot <= slot_after(queue_write_hot);
      if (record_done) queue_read_hot <= queue_next_hot;
      queue_count <= queue_count + SLOT_PTR_W'(out_stream_valid_s4) - SLOT_PTR_W'(record_done);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue <= '0;
    end else begin
      for (int i = 0; i < RECORD_SLOTS; i++) begin
        if (out_stream_valid_s4 && queue_write_hot[i]) queue[i] <= record_in;
      end
    end
  end

  // Time every queued record a cycle ahead
  logic [RECORD_SLOTS-1:0] slot_due_next;
  logic [RECORD_SLOTS-1:0] slot_on_time_next;
  logic [RECORD_SLOTS-1:0] slot_due;
  logic [RECORD_SLOTS-1:0] slot_on_time;

  always_comb begin
    for (int i = 0; i < RECORD_SLOTS; i++) begin
      if (out_stream_valid_s4 && queue_write_hot[i]) begin
        slot_due_next[i] = arrival_due_s4;
        slot_on_time_next[i] = arrival_on_time_s4;
      end else begin
        slot_due_next[i] = cycle_reached(now_ahead_q, queue[i].release_cycle);
        slot_on_time_next[i] = now_ahead_q == queue[i].release_cycle;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_due <= '0;
      slot_on_time <= '0;
    end else begin
      slot_due <= slot_due_next;
      slot_on_time <= slot_on_time_next;
    end
  end

  // Prepare the next output beat
  // Every choice below comes from registers, so res_tready only enables the output flops.
  // The data and beat flops also ignore whether a record is due, which keeps the cycle
  // compare on the valid and event flops alone.
  queued_record_t head_record;
  queued_record_t next_record;
  logic [RECORD_BEATS-1:0] beat_hot;
  logic beat_last;
  logic head_start;
  logic next_start;
  logic [RECORD_W-1:0] beat_data;
  logic stream_load;
  logic start_record;
  queued_record_t start_source;
  logic start_on_time;
  logic valid_next;
  logic [RECORD_W-1:0] data_next;

  assign head_record = slot_record(queue, queue_read_hot);
  assign next_record = slot_record(queue, queue_next_hot);
  assign beat_last = beat_hot[RECORD_BEATS-1];
  assign head_start = queue_count != '0 && (slot_due & queue_read_hot) != '0 && !regs_all_hold;
  assign next_start = queue_count >= SLOT_PTR_W'(2) && (slot_due & queue_next_hot) != '0 &&
      !regs_all_hold;

  always_comb begin
    beat_data = '0;
    for (int k = 0; k < RECORD_BEATS - 1; k++) begin
      beat_data = beat_data | (head_record.beats[k+1] & {RECORD_W{beat_hot[k]}});
    end
  end

  always_comb begin
    if (!res_tvalid) begin
      start_record = head_start;
      start_source = head_record;
      start_on_time = (slot_on_time & queue_read_hot) != '0;
    end else begin
      start_record = beat_last && next_start;
      start_source = next_record;
      start_on_time = (slot_on_time & queue_next_hot) != '0;
    end
    valid_next = start_record || (res_tvalid && !beat_last);
  end

  always_comb begin
    if (!res_tvalid) begin
      data_next = head_record.beats[0];
    end else if (beat_last) begin
      data_next = next_record.beats[0];
    end else begin
      data_next = beat_data;
    end
  end

  // Results stream
  logic beat_accept;
  logic stream_detected;
  logic stream_list_last;
  logic [CARRIER_W-1:0] stream_carrier;
  logic stream_late;

  assign stream_load = !res_tvalid || res_tready;
  assign beat_accept = res_tvalid && res_tready;
  assign record_done = beat_accept && beat_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_tvalid <= 1'b0;
      beat_hot <= RECORD_BEATS'(1);
    end else if (flush) begin
      res_tvalid <= 1'b0;
      beat_hot <= RECORD_BEATS'(1);
    end else if (stream_load) begin
      res_tvalid <= valid_next;
      beat_hot <= (res_tvalid && !beat_last) ? beat_hot << 1 : RECORD_BEATS'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_tdata <= '0;
      res_tlast <= 1'b0;
    end else if (stream_load) begin
      res_tdata <= data_next;
      res_tlast <= res_tvalid && beat_hot[RECORD_BEATS-2];
    end
  end

  // Keep the sent record's events
  // A record presented on time turns late when its first beat waits a cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_detected <= 1'b0;
      stream_list_last <= 1'b0;
      stream_carrier <= '0;
      stream_late <= 1'b0;
    end else if (stream_load && start_record) begin
      stream_detected <= start_source.detected;
      stream_list_last <= start_source.list_last;
      stream_carrier <= start_source.carrier;
      stream_late <= !start_on_time;
    end else if (res_tvalid && !res_tready) begin
      stream_late <= 1'b1;
    end
  end

  // Output events
  assign out_regs_idle = !res_tvalid;
  assign out_regs_record = record_done;
  assign out_regs_detect = record_done && stream_detected;
  assign out_regs_list_done = record_done && stream_list_last;
  assign out_regs_late = beat_accept && beat_hot[0] && stream_late;
  assign out_sched_list_done_valid = out_regs_list_done;
  assign out_sched_list_done_carrier = stream_carrier;

  assign stream_out_record_done = record_done;

  // Unused fields
  logic unused_fields;
  assign unused_fields = ^{start_source.release_cycle, start_source.beats};

endmodule
