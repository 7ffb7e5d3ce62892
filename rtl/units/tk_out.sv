// Turku-SCL result store and results stream

module tk_out
  import tk_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  logic                                   flush,
  input  logic                                   regs_all_hold,
  output logic                                   out_regs_idle,
  input  logic            [         CYCLE_W-1:0] sched_all_now,
  input  logic            [                 1:0] core_out_done_valid,
  input  tk_core_result_t [                 1:0] core_out_result,
  input  logic                                   sched_out_ctx_valid,
  input  logic            [       CARRIER_W-1:0] sched_out_ctx_carrier,
  input  tk_list_ctx_t                           sched_out_ctx,
  input  logic                                   sched_out_reject_valid,
  input  logic            [       CARRIER_W-1:0] sched_out_reject_carrier,
  input  tk_reason_e                             sched_out_reject_reason,
  input  logic            [                31:0] sched_out_reject_timestamp,
  input  logic            [                 1:0] sched_out_reject_list_log,
  input  logic                                   sched_out_list_reject_valid,
  output logic                                   out_sched_list_reject_ready,
  input  logic            [       CARRIER_W-1:0] sched_out_list_reject_carrier,
  input  tk_reason_e                             sched_out_list_reject_reason,
  input  logic            [                31:0] sched_out_list_reject_timestamp,
  input  logic            [                 1:0] sched_out_list_reject_list_log,
  input  logic                                   sched_out_release_valid,
  output logic                                   out_sched_release_ready,
  input  logic            [       CARRIER_W-1:0] sched_out_release_carrier,
  input  logic            [       ATTEMPT_W-1:0] sched_out_release_attempt,
  input  tk_attempt_t                            sched_out_release_fields,
  input  logic                                   sched_out_release_last,
  input  logic                                   sched_out_release_reject,
  input  logic                                   sched_out_release_list_reject,
  input  logic            [         CYCLE_W-1:0] sched_out_release_cycle,
  output logic                                   out_sched_list_done_valid,
  output logic            [       CARRIER_W-1:0] out_sched_list_done_carrier,
  output logic                                   res_tvalid,
  input  logic                                   res_tready,
  output logic            [        RECORD_W-1:0] res_tdata,
  output logic                                   res_tlast,
  output logic                                   out_regs_record,
  output logic                                   out_regs_detect,
  output logic                                   out_regs_late,
  output logic                                   out_regs_list_done
);

  // Sizes
  localparam int STORE_W = 256;
  localparam int STORE_DEPTH = STORE_ENTRIES;
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_PTR_W = 2;
  localparam int RECORD_SLOTS = 3;
  localparam int SLOT_PTR_W = 2;

  // Result-store word
  typedef struct packed {
    logic found;
    logic [RNTI_IDX_W-1:0] rnti_index;
    logic [REL_W-1:0] metric;
    logic [COST_W-1:0] measured;
    logic [A_MAX-1:0] payload;
  } outcome_t;

  localparam int OUTCOME_W = $bits(outcome_t);

  // Record fields of a list rejected after its check, kept above the outcome in the list's first
  // store entry
  typedef struct packed {
    tk_reason_e reason;
    logic [31:0] timestamp;
    logic [1:0] list_log;
  } note_t;

  localparam int NOTE_W = $bits(note_t);

  typedef struct packed {
    logic [STORE_ADDR_W-1:0] addr;
    outcome_t outcome;
  } fifo_entry_t;

  // Release command
  typedef struct packed {
    logic reject;
    logic list_reject;
    logic last;
    logic [CARRIER_W-1:0] carrier;
    logic [ATTEMPT_W-1:0] attempt;
    tk_attempt_t fields;
    logic [CYCLE_W-1:0] release_cycle;
  } release_cmd_t;

  // Rejection entry
  typedef struct packed {
    logic valid;
    tk_reason_e reason;
    logic [31:0] timestamp;
    logic [1:0] list_log;
    logic [7:0] count;
  } reject_entry_t;

  // List context fields used here
  typedef struct packed {
    logic [REL_W-1:0] threshold;
    logic [1:0] list_log;
    logic [CYCLE_W-1:0] timestamp;
  } context_t;

  // Store address of an attempt, 48 carrier + attempt
  function automatic logic [STORE_ADDR_W-1:0] store_addr(input logic [CARRIER_W-1:0] carrier,
                                                         input logic [ATTEMPT_W-1:0] attempt);
    return {carrier, 5'd0} + {1'b0, carrier, 4'd0} + STORE_ADDR_W'(attempt);
  endfunction

  // Result FIFO
  fifo_entry_t [FIFO_DEPTH-1:0] fifo_entries;
  fifo_entry_t [1:0] fifo_incoming;
  logic [FIFO_PTR_W-1:0] fifo_write_ptr;
  logic [FIFO_PTR_W-1:0] fifo_read_ptr;
  logic [FIFO_PTR_W:0] fifo_count;
  logic [FIFO_PTR_W-1:0] fifo_second_ptr;
  logic fifo_pop;
  logic store_read_s1;
  logic store_write;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      fifo_incoming[k].addr = store_addr(core_out_result[k].carrier, core_out_result[k].attempt);
      fifo_incoming[k].outcome.found = core_out_result[k].found;
      fifo_incoming[k].outcome.rnti_index = core_out_result[k].rnti_index;
      fifo_incoming[k].outcome.metric = core_out_result[k].metric;
      fifo_incoming[k].outcome.measured = core_out_result[k].measured;
      fifo_incoming[k].outcome.payload = core_out_result[k].bits[A_MAX-1:0];
    end
  end

  assign fifo_second_ptr = fifo_write_ptr + FIFO_PTR_W'(core_out_done_valid[0]);
  assign fifo_pop = fifo_count != '0 && !store_read_s1;
  assign store_write = fifo_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_write_ptr <= '0;
      fifo_read_ptr <= '0;
      fifo_count <= '0;
    end else if (flush) begin
      fifo_write_ptr <= '0;
      fifo_read_ptr <= '0;
      fifo_count <= '0;
    end else begin
      fifo_write_ptr <= fifo_write_ptr + FIFO_PTR_W'(core_out_done_valid[0]) +
          FIFO_PTR_W'(core_out_done_valid[1]);
      fifo_read_ptr <= fifo_read_ptr + FIFO_PTR_W'(fifo_pop);
      fifo_count <= fifo_count + (FIFO_PTR_W + 1)'(core_out_done_valid[0]) +
          (FIFO_PTR_W + 1)'(core_out_done_valid[1]) - (FIFO_PTR_W + 1)'(fifo_pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_entries <= '0;
    end else begin
      if (core_out_done_valid[0]) fifo_entries[fifo_write_ptr] <= fifo_incoming[0];
      if (core_out_done_valid[1]) fifo_entries[fifo_second_ptr] <= fifo_incoming[1];
    end
  end

  // List rejection waiting for a free store cycle, after the release reads and the core results
  logic note_valid_q;
  logic [CARRIER_W-1:0] note_carrier_q;
  note_t note_q;
  logic note_write;

  assign out_sched_list_reject_ready = !note_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_valid_q <= 1'b0;
    end else if (flush) begin
      note_valid_q <= 1'b0;
    end else if (sched_out_list_reject_valid && out_sched_list_reject_ready) begin
      note_valid_q <= 1'b1;
    end else if (note_write) begin
      note_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_carrier_q <= '0;
      note_q <= '0;
    end else if (sched_out_list_reject_valid && out_sched_list_reject_ready) begin
      note_carrier_q <= sched_out_list_reject_carrier;
      note_q <= '{
        reason: sched_out_list_reject_reason,
        timestamp: sched_out_list_reject_timestamp,
        list_log: sched_out_list_reject_list_log
      };
    end
  end

  // Result store
  release_cmd_t cmd_s1;
  logic valid_s1;
  logic [STORE_ADDR_W-1:0] read_addr_s1;
  logic [STORE_W-1:0] store_rdata;
  logic [STORE_W-1:0] store_wdata;
  logic [STORE_ADDR_W-1:0] store_addr_mux;

  // Read the store only for attempts that were decoded and for list rejections
  // An invalid attempt's record shows no outcome, and its entry is never written.
  assign store_read_s1 = valid_s1 && !cmd_s1.reject
                         && (cmd_s1.list_reject || cmd_s1.fields.invalid_reason == REASON_NONE);
  assign note_write = note_valid_q && !store_read_s1 && fifo_count == '0;

  always_comb begin
    if (store_read_s1) begin
      store_addr_mux = read_addr_s1;
    end else if (note_write) begin
      store_addr_mux = store_addr(note_carrier_q, '0);
    end else begin
      store_addr_mux = fifo_entries[fifo_read_ptr].addr;
    end
    if (note_write) begin
      store_wdata = STORE_W'({note_q, OUTCOME_W'(0)});
    end else begin
      store_wdata = STORE_W'(fifo_entries[fifo_read_ptr].outcome);
    end
  end

  tk_ram_sp #(
    .WIDTH(STORE_W),
    .DEPTH(STORE_DEPTH)
  ) u_store (
    .clk  (clk),
    .en   (store_read_s1 || store_write || note_write),
    .we   (store_write || note_write),
    .addr (store_addr_mux),
    .wdata(store_wdata),
    .rdata(store_rdata)
  );

  // List contexts
  context_t [CARRIERS-1:0] contexts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      contexts <= '0;
    end else if (flush) begin
      contexts <= '0;
    end else if (sched_out_ctx_valid) begin
      contexts[sched_out_ctx_carrier].threshold <= sched_out_ctx.threshold;
      contexts[sched_out_ctx_carrier].list_log <= sched_out_ctx.list_log;
      contexts[sched_out_ctx_carrier].timestamp <= sched_out_ctx.timestamp;
    end
  end

  // Release commands and record credits
  logic release_accept;
  logic [SLOT_PTR_W-1:0] credits_used;
  logic record_done;

  assign out_sched_release_ready = credits_used < SLOT_PTR_W'(RECORD_SLOTS) && !regs_all_hold;
  assign release_accept = sched_out_release_valid && out_sched_release_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_used <= '0;
    end else if (flush) begin
      credits_used <= '0;
    end else begin
      credits_used <= credits_used + SLOT_PTR_W'(release_accept) - SLOT_PTR_W'(record_done);
    end
  end

  // Stage s1: store read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (flush) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= release_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_s1 <= '0;
      read_addr_s1 <= '0;
    end else if (release_accept) begin
      cmd_s1.reject <= sched_out_release_reject;
      cmd_s1.list_reject <= sched_out_release_list_reject;
      cmd_s1.last <= sched_out_release_last;
      cmd_s1.carrier <= sched_out_release_carrier;
      cmd_s1.attempt <= sched_out_release_attempt;
      cmd_s1.fields <= sched_out_release_fields;
      cmd_s1.release_cycle <= sched_out_release_cycle;
      read_addr_s1 <= store_addr(sched_out_release_carrier, sched_out_release_attempt);
    end
  end

  // Rejection entries
  reject_entry_t [CARRIERS-1:0] reject_entries;
  logic [CARRIERS-1:0] reject_taken_s1;

  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      reject_taken_s1[c] = valid_s1 && cmd_s1.reject && cmd_s1.carrier == CARRIER_W'(c);
    end
  end

  // A check rejection decided in the cycle of its entry's hand-over arrives while the command is
  // in s1 and the record reads the entry, so it opens a new entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reject_entries <= '0;
    end else if (flush) begin
      reject_entries <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (sched_out_reject_valid && sched_out_reject_carrier == CARRIER_W'(c) &&
            (reject_taken_s1[c] || !reject_entries[c].valid)) begin
          reject_entries[c].valid <= 1'b1;
          reject_entries[c].reason <= sched_out_reject_reason;
          reject_entries[c].timestamp <= sched_out_reject_timestamp;
          reject_entries[c].list_log <= sched_out_reject_list_log;
          reject_entries[c].count <= '0;
        end else if (sched_out_reject_valid && sched_out_reject_carrier == CARRIER_W'(c)) begin
          if (reject_entries[c].count != 8'hFF) begin
            reject_entries[c].count <= reject_entries[c].count + 8'd1;
          end
        end else if (reject_taken_s1[c]) begin
          reject_entries[c].valid <= 1'b0;
        end
      end
    end
  end

  // Payload mask below A
  logic [A_MAX-1:0] payload_mask_s1;

  always_comb begin
    for (int i = 0; i < A_MAX; i++) begin
      payload_mask_s1[i] = cmd_s1.fields.payload_size > 8'(i);
    end
  end

  // Stage s2: store data
  logic valid_s2;
  release_cmd_t cmd_s2;
  reject_entry_t reject_s2;
  logic [A_MAX-1:0] payload_mask_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (flush) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_s2 <= '0;
      reject_s2 <= '0;
      payload_mask_s2 <= '0;
    end else if (valid_s1) begin
      cmd_s2 <= cmd_s1;
      reject_s2 <= reject_entries[cmd_s1.carrier];
      payload_mask_s2 <= payload_mask_s1;
    end
  end

  outcome_t outcome_s2;
  outcome_t outcome_masked_s2;
  note_t note_s2;
  reject_entry_t reject_read_s2;

  assign outcome_s2 = outcome_t'(store_rdata[OUTCOME_W-1:0]);
  assign note_s2 = note_t'(store_rdata[OUTCOME_W+:NOTE_W]);

  always_comb begin
    outcome_masked_s2 = outcome_s2;
    outcome_masked_s2.payload = outcome_s2.payload & payload_mask_s2;
    if (cmd_s2.reject || cmd_s2.list_reject || cmd_s2.fields.invalid_reason != REASON_NONE) begin
      outcome_masked_s2 = '0;
    end
  end

  // A list rejection's record comes from its store entry and never carries a count
  always_comb begin
    reject_read_s2 = reject_s2;
    if (cmd_s2.list_reject) begin
      reject_read_s2 = '{
        valid: 1'b1,
        reason: note_s2.reason,
        timestamp: note_s2.timestamp,
        list_log: note_s2.list_log,
        count: '0
      };
    end
  end

  // Stage s3: status and duplicate lookup
  logic valid_s3;
  release_cmd_t cmd_s3;
  reject_entry_t reject_s3;
  outcome_t outcome_s3;
  context_t context_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else if (flush) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_s3 <= '0;
      reject_s3 <= '0;
      outcome_s3 <= '0;
      context_s3 <= '0;
    end else if (valid_s2) begin
      cmd_s3 <= cmd_s2;
      reject_s3 <= reject_read_s2;
      outcome_s3 <= outcome_masked_s2;
      context_s3 <= contexts[cmd_s2.carrier];
    end
  end

  tk_status_e base_status_s3;
  logic rejected_s3;
  logic decoded_s3;

  assign rejected_s3 = cmd_s3.reject || cmd_s3.list_reject;
  assign decoded_s3 = !rejected_s3 && cmd_s3.fields.invalid_reason == REASON_NONE;

  always_comb begin
    if (rejected_s3) begin
      base_status_s3 = STATUS_REJECTED;
    end else if (cmd_s3.fields.invalid_reason != REASON_NONE) begin
      base_status_s3 = STATUS_INVALID;
    end else if (!outcome_s3.found) begin
      base_status_s3 = STATUS_NOT_FOUND;
    end else if (outcome_s3.metric > context_s3.threshold) begin
      base_status_s3 = STATUS_SCREENED;
    end else begin
      base_status_s3 = STATUS_DETECTED;
    end
  end

  logic dup_out_duplicate_s4;
  logic [ATTEMPT_W-1:0] dup_out_duplicate_of_s4;

  tk_out_dup u_dup (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .flush                  (flush),
    .out_dup_valid_s3       (valid_s3 && !rejected_s3),
    .out_dup_attempt_s3     (cmd_s3.attempt),
    .out_dup_detected_s3    (base_status_s3 == STATUS_DETECTED),
    .out_dup_rnti_index_s3  (outcome_s3.rnti_index),
    .out_dup_size_s3        (cmd_s3.fields.payload_size),
    .out_dup_payload_s3     (outcome_s3.payload),
    .out_dup_first_cce_s3   (cmd_s3.fields.first_cce),
    .out_dup_al_code_s3     (cmd_s3.fields.al_code),
    .dup_out_duplicate_s4   (dup_out_duplicate_s4),
    .dup_out_duplicate_of_s4(dup_out_duplicate_of_s4)
  );

  // Stage s4: record beats
  logic valid_s4;
  release_cmd_t cmd_s4;
  reject_entry_t reject_s4;
  outcome_t outcome_s4;
  context_t context_s4;
  tk_status_e base_status_s4;
  logic decoded_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else if (flush) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_s4 <= '0;
      reject_s4 <= '0;
      outcome_s4 <= '0;
      context_s4 <= '0;
      base_status_s4 <= STATUS_DETECTED;
      decoded_s4 <= 1'b0;
    end else if (valid_s3) begin
      cmd_s4 <= cmd_s3;
      reject_s4 <= reject_s3;
      outcome_s4 <= outcome_s3;
      context_s4 <= context_s3;
      base_status_s4 <= base_status_s3;
      decoded_s4 <= decoded_s3;
    end
  end

  tk_status_e status_s4;
  tk_record_head_t head_s4;
  tk_record_info_t info_s4;
  logic payload_shown_s4;
  logic [3*RECORD_W-1:0] tail_s4;
  logic [RECORD_BEATS-1:0][RECORD_W-1:0] beats_s4;

  assign status_s4 = dup_out_duplicate_s4 ? STATUS_DUPLICATE : base_status_s4;
  assign payload_shown_s4 = decoded_s4 && outcome_s4.found;

  always_comb begin
    head_s4 = '0;
    info_s4 = '0;
    head_s4.status = status_s4;
    head_s4.carrier = cmd_s4.carrier;
    if (cmd_s4.reject || cmd_s4.list_reject) begin
      head_s4.reason = reject_s4.reason;
      head_s4.last = 1'b1;
      head_s4.list_log = {1'b0, reject_s4.list_log};
      head_s4.reject_count = reject_s4.count;
      info_s4.timestamp = reject_s4.timestamp;
    end else begin
      head_s4.reason = cmd_s4.fields.invalid_reason;
      head_s4.attempt = cmd_s4.attempt;
      head_s4.cand_index = cmd_s4.fields.cand_index;
      head_s4.size_index = cmd_s4.fields.size_index;
      head_s4.first_cce = cmd_s4.fields.first_cce;
      head_s4.last = cmd_s4.last;
      head_s4.al_code = cmd_s4.fields.al_code;
      head_s4.payload_size = cmd_s4.fields.payload_size;
      head_s4.list_log = {1'b0, context_s4.list_log};
      info_s4.timestamp = context_s4.timestamp;
    end
    if (payload_shown_s4) begin
      head_s4.rnti_index = outcome_s4.rnti_index;
    end
    if (status_s4 == STATUS_DUPLICATE) begin
      head_s4.duplicate_of = dup_out_duplicate_of_s4;
    end
    if (decoded_s4) begin
      info_s4.metric = outcome_s4.metric;
      info_s4.predicted = 16'(cmd_s4.fields.predicted);
    end
  end

  always_comb begin
    tail_s4 = '0;
    if (decoded_s4) begin
      tail_s4[15:0] = 16'(outcome_s4.measured);
    end
    if (payload_shown_s4) begin
      tail_s4[16+:A_MAX] = outcome_s4.payload;
    end
  end

  always_comb begin
    beats_s4[0] = head_s4;
    beats_s4[1] = info_s4;
    beats_s4[2] = tail_s4[0+:RECORD_W];
    beats_s4[3] = tail_s4[RECORD_W+:RECORD_W];
    beats_s4[4] = tail_s4[2*RECORD_W+:RECORD_W];
  end

  // Record queue and results stream
  tk_out_stream u_stream (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .flush                      (flush),
    .regs_all_hold              (regs_all_hold),
    .sched_all_now              (sched_all_now),
    .out_stream_valid_s3        (valid_s3),
    .out_stream_release_cycle_s3(cmd_s3.release_cycle),
    .out_stream_valid_s4        (valid_s4),
    .out_stream_beats_s4        (beats_s4),
    .out_stream_release_cycle_s4(cmd_s4.release_cycle),
    .out_stream_list_last_s4    (!cmd_s4.reject && cmd_s4.last),
    .out_stream_detected_s4     (status_s4 == STATUS_DETECTED),
    .out_stream_carrier_s4      (cmd_s4.carrier),
    .stream_out_record_done     (record_done),
    .res_tvalid                 (res_tvalid),
    .res_tready                 (res_tready),
    .res_tdata                  (res_tdata),
    .res_tlast                  (res_tlast),
    .out_regs_idle              (out_regs_idle),
    .out_regs_record            (out_regs_record),
    .out_regs_detect            (out_regs_detect),
    .out_regs_late              (out_regs_late),
    .out_regs_list_done         (out_regs_list_done),
    .out_sched_list_done_valid  (out_sched_list_done_valid),
    .out_sched_list_done_carrier(out_sched_list_done_carrier)
  );

  // Unused inputs and fields
  logic unused_inputs;
  assign unused_inputs = ^{
    sched_out_ctx.mode,
    sched_out_ctx.early_term,
    sched_out_ctx.deadline,
    sched_out_ctx.rnti_enable,
    sched_out_ctx.rnti,
    sched_out_ctx.attempt_count,
    sched_out_ctx.window_base,
    sched_out_ctx.window_count,
    core_out_result[0].bits[K_MAX-1:A_MAX],
    core_out_result[1].bits[K_MAX-1:A_MAX],
    store_rdata[STORE_W-1:OUTCOME_W+NOTE_W],
    cmd_s4.fields.rnti_mask,
    reject_s4.valid,
    context_s4.threshold
  };

endmodule
