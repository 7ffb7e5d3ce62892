// Conservation proofs of the scheduler's release alone

module tk_sched_release_props
  import tk_pkg::*;
(
  input logic                            clk,
  input logic                            rst_n,
  input logic                            flush,
  input logic                            list_release_query_valid,
  input logic [CYCLE_W-1:0]              list_release_query_deadline,
  input logic [ATTEMPT_W:0]              list_release_query_count,
  input logic                            list_release_insert_list,
  input logic [CARRIER_W-1:0]            list_release_carrier,
  input logic                            reject_release_gap_valid,
  input logic [CARRIER_W-1:0]            reject_release_gap_carrier,
  input logic [CYCLE_W-1:0]              reject_release_gap_base,
  input logic                            mem_release_grant,
  input tk_attempt_t                     mem_release_attempt,
  input logic                            out_sched_release_ready,
  input logic                            out_sched_list_done_valid,
  input logic [CARRIER_W-1:0]            out_sched_list_done_carrier
);

  localparam int SLOTS = 2 * CARRIERS;
  localparam logic [CYCLE_W-1:0] RANGE = CYCLE_W'(1) << 24;

  logic [CYCLE_W-1:0] now;
  logic release_list_overlap;
  logic release_list_table_busy;
  logic [CARRIERS-1:0] release_list_busy;
  logic release_reject_gap_busy;
  logic [CARRIERS-1:0] release_reject_passed;
  logic [CARRIERS-1:0] release_reject_next;
  logic release_mem_req;
  logic [STORE_ADDR_W-1:0] release_mem_addr;
  logic sched_out_release_valid;
  logic [CARRIER_W-1:0] sched_out_release_carrier;
  logic [ATTEMPT_W-1:0] sched_out_release_attempt;
  tk_attempt_t sched_out_release_fields;
  logic sched_out_release_last;
  logic sched_out_release_reject;
  logic [CYCLE_W-1:0] sched_out_release_cycle;

  // Count cycles as the scheduler top does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  tk_sched_release u_release (.*);

  // Start from reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

`ifdef FORMAL

  function automatic logic is_before(input logic [CYCLE_W-1:0] a, input logic [CYCLE_W-1:0] b);
    return $signed(a - b) < 0;
  endfunction

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // Follow the list controller and the rejection unit: an admission at least four cycles after
  // its query, only without overlap and never next to a rejection window's insertion, and one
  // rejection window at a time per carrier, none before its last record was taken. Every window
  // starts well after its request, as the admission lead and REJECT_LATENCY make sure.
  typedef enum logic [0:0] {
    ENV_IDLE,
    ENV_QUERY
  } env_state_e;

  env_state_e env_q;
  logic [1:0] age_q;
  logic [CARRIER_W-1:0] env_carrier_q;
  logic [CARRIERS-1:0] reject_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_q <= ENV_IDLE;
      age_q <= '0;
      env_carrier_q <= '0;
      reject_open_q <= '0;
    end else if (flush) begin
      env_q <= ENV_IDLE;
      reject_open_q <= '0;
    end else begin
      if (age_q != 2'd3) age_q <= age_q + 2'd1;
      if (list_release_query_valid) begin
        env_q <= ENV_QUERY;
        age_q <= '0;
        env_carrier_q <= list_release_carrier;
      end else if (list_release_insert_list) begin
        env_q <= ENV_IDLE;
      end
      for (int c = 0; c < CARRIERS; c++) begin
        if (reject_release_gap_valid && reject_release_gap_carrier == CARRIER_W'(c)) begin
          reject_open_q[c] <= 1'b1;
        end else if (release_reject_passed[c]) begin
          reject_open_q[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n && !flush) begin
      if (list_release_query_valid) begin
        assume (list_release_query_count != '0);
        assume (list_release_query_count <= (ATTEMPT_W + 1)'(ATTEMPT_MAX));
        assume (!is_before(list_release_query_deadline, now + CYCLE_W'(ADMIT_LEAD)));
        assume (list_release_query_deadline - now < RANGE);
      end
      if (reject_release_gap_valid) begin
        assume (!release_reject_gap_busy);
        assume (!reject_open_q[reject_release_gap_carrier]);
        assume (!is_before(reject_release_gap_base, now + CYCLE_W'(REJECT_LATENCY / 2)));
        assume (reject_release_gap_base - now < RANGE);
      end
      if (env_q != ENV_IDLE && !list_release_query_valid) assume (list_release_carrier == env_carrier_q);
      if (list_release_insert_list) begin
        assume (!list_release_query_valid);
        assume (env_q == ENV_QUERY && age_q == 2'd3 && !release_list_overlap);
        assume (!release_list_table_busy && !release_reject_gap_busy && !reject_release_gap_valid);
        assume (!release_list_busy[list_release_carrier]);
      end
    end
  end

`endif

  // Check the release rules
  tk_sched_release_rules u_rules (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .init(init_q),
    .now(now),
    .list_release_query_valid(list_release_query_valid),
    .list_release_query_deadline(list_release_query_deadline),
    .list_release_query_count(list_release_query_count),
    .list_release_insert_list(list_release_insert_list),
    .list_release_carrier(list_release_carrier),
    .window_insert_reject(u_release.insert_reject),
    .window_insert_carrier(u_release.gap_carrier_q),
    .sched_out_release_valid(sched_out_release_valid),
    .out_sched_release_ready(out_sched_release_ready),
    .sched_out_release_carrier(sched_out_release_carrier),
    .sched_out_release_attempt(sched_out_release_attempt),
    .sched_out_release_last(sched_out_release_last),
    .sched_out_release_reject(sched_out_release_reject),
    .sched_out_release_cycle(sched_out_release_cycle),
    .out_sched_list_done_valid(out_sched_list_done_valid),
    .out_sched_list_done_carrier(out_sched_list_done_carrier),
    .window_held(u_release.held_q),
    .window_start(u_release.start_q),
    .window_end(u_release.end_q)
  );

endmodule : tk_sched_release_props
