// Simulation mirrors of the formal properties

// The mirrors of four units share this file, so its name matches none of them.
/* verilator lint_off DECLFILENAME */

// Every path reads through its LLR pointers what it wrote itself
module tk_llrpe_mirror_check
  import tk_pkg::*;
(
  input logic                                clk,
  input logic                                rst_n,
  input logic                                flush,
  input logic                                core_llrpe_start,
  input tk_op_t                              walk_llrpe_op_s0,
  input logic                                crc_llrpe_halt,
  input tk_select_t                          sort_core_select,
  input logic [CODE_MAX-1:1][LLR_W-1:0]      mem_q [LIST_MAX],
  input logic [LIST_W-1:0]                   ptr_q [LIST_MAX][CODE_LOG_MAX],
  input logic [LLR_W-1:0]                    pe_out [LIST_MAX][PE_PER_PATH],
  input logic [LIST_MAX-1:0]                 core_path_used
);

  localparam int STAGES = CODE_LOG_MAX;
  localparam int PE_LOG = $clog2(PE_PER_PATH);

  tk_op_t op;
  logic armed_q = 1'b0;
  logic reset_active;
  logic fg;
  logic select_now;
  logic [CODE_MAX-1:1][LLR_W-1:0] copy_q [LIST_MAX];
  logic [STAGES-1:0] known_q [LIST_MAX];
  logic unused;

  // Follow the operation of the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      op <= '0;
    end else begin
      armed_q <= 1'b1;
      op <= flush ? '0 : walk_llrpe_op_s0;
    end
  end

  assign fg = op.valid && (op.op inside {OP_F, OP_G}) && !crc_llrpe_halt;
  assign unused = ^{op, sort_core_select};
  assign reset_active = !armed_q || !rst_n;
  assign select_now = op.valid && op.phase == PH_SEL && !crc_llrpe_halt;

  // Keep a private copy of every path's stages. A stage written in several chunks is checked
  // again only after its last chunk, because the pointer names the own copy from the first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LIST_MAX; l++) known_q[l] <= '0;
    end else if (flush || core_llrpe_start) begin
      for (int l = 0; l < LIST_MAX; l++) known_q[l] <= '0;
    end else if (select_now) begin
      for (int l = 0; l < LIST_MAX; l++) known_q[l] <= known_q[sort_core_select.parent[l]];
    end else if (fg) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        for (int s = 0; s < STAGES; s++) begin
          if (op.stage == 4'(s + 1)) known_q[l][s] <= op.last;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (select_now) begin
      for (int l = 0; l < LIST_MAX; l++) copy_q[l] <= copy_q[sort_core_select.parent[l]];
    end else if (fg) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        for (int s = 0; s < STAGES; s++) begin
          for (int i = 0; i < (1 << s); i++) begin
            if (op.stage == 4'(s + 1) && op.chunk == CHUNK_W'(i >> PE_LOG)) begin
              copy_q[l][(1 << s) + i] <= pe_out[l][i % PE_PER_PATH];
            end
          end
        end
      end
    end
  end

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_slot
    for (genvar s = 0; s < STAGES; s++) begin : g_stage
      logic [(1 << s)-1:0][LLR_W-1:0] seen;
      logic [(1 << s)-1:0][LLR_W-1:0] expected;

      always_comb begin
        for (int i = 0; i < (1 << s); i++) begin
          seen[i] = mem_q[ptr_q[l][s]][(1 << s) + i];
          expected[i] = copy_q[l][(1 << s) + i];
        end
      end

      a_llr_view: assert property (@(posedge clk) disable iff (reset_active)
        core_path_used[l] && known_q[l][s] |-> seen == expected);
    end
  end

endmodule : tk_llrpe_mirror_check

// Every path reads through its partial-sum pointers what it wrote itself
module tk_psum_mirror_check
  import tk_pkg::*;
(
  input logic                                clk,
  input logic                                rst_n,
  input logic                                flush,
  input logic                                core_psum_start,
  input tk_op_t                              walk_psum_op_s0,
  input logic                                crc_psum_halt,
  input tk_select_t                          sort_core_select,
  input logic [CODE_MAX+CODE_MAX/2-1:2]      psum_q [LIST_MAX],
  input logic [LIST_W-1:0]                   qptr_q [LIST_MAX][1:CODE_LOG_MAX],
  input logic [LIST_MAX-1:0][FAST_SIZE_MAX-1:0] sort_core_node_x,
  input logic [LIST_MAX-1:0][PE_PER_PATH-1:0] psum_llrpe_beta,
  input logic [LIST_MAX-1:0]                 core_path_used
);

  localparam int STAGES = CODE_LOG_MAX;
  localparam int HALF = CODE_MAX / 2;
  localparam int TOP = CODE_MAX + HALF;

  typedef logic [LIST_W-1:0] slot_t;

  tk_op_t op;
  logic armed_q = 1'b0;
  logic reset_active;
  logic leaf;
  logic select_now;
  logic fill;
  logic node;
  logic zero;
  logic write;
  logic [TOP-1:2] copy_q [LIST_MAX];
  logic [STAGES:1] low_known_q [LIST_MAX];
  logic [STAGES:1] high_known_q [LIST_MAX];
  logic [TOP-1:2] copy_next [LIST_MAX];
  logic [STAGES:1] low_next [LIST_MAX];
  logic [STAGES:1] high_next [LIST_MAX];
  logic unused;

  // Follow the operation of the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      op <= '0;
    end else begin
      armed_q <= 1'b1;
      op <= flush ? '0 : walk_psum_op_s0;
    end
  end

  // Name the writes: a leaf, the REP decision, a node codeword and Rate-0 zeros
  assign leaf = op.valid && op.last && (op.op inside {OP_LEAF_FROZEN, OP_LEAF_INFO});
  assign select_now = op.valid && op.phase == PH_SEL && !crc_psum_halt;
  assign fill = op.valid && op.phase == PH_SEL && op.op == OP_REP;
  assign node = op.valid && op.phase == PH_COMMIT && (op.op inside {OP_RATE1, OP_SPC});
  assign zero = op.valid && op.phase == PH_COMMIT && op.op == OP_RATE0;
  assign unused = ^{op, sort_core_select};
  assign reset_active = !armed_q || !rst_n;
  assign write = (leaf || fill || node || zero || (op.valid && op.op == OP_COMBINE))
                 && !crc_psum_halt;

  // Form the next private copy of every path
  always_comb begin
    for (int l = 0; l < LIST_MAX; l++) begin
      slot_t source;
      logic [HALF-1:0] row;
      logic row_known;
      int target;

      source = select_now ? sort_core_select.parent[l] : slot_t'(l);
      copy_next[l] = copy_q[source];
      low_next[l] = low_known_q[source];
      high_next[l] = high_known_q[source];

      row = '0;
      row_known = 1'b1;
      target = int'(op.stage) + 1;
      if (leaf) begin
        row[0] = select_now && sort_core_select.bit_value[l];
        target = 1;
      end else if (fill) begin
        for (int k = 0; k < HALF; k++) begin
          if (k < FAST_SIZE_MAX) row[k] = sort_core_select.bit_value[l];
        end
      end else if (node) begin
        for (int k = 0; k < HALF; k++) begin
          if (k < FAST_SIZE_MAX) row[k] = sort_core_node_x[l][k];
        end
      end else if (!zero) begin
        for (int s = 1; s < STAGES; s++) begin
          if (op.stage == 4'(s)) begin
            for (int k = 0; k < (1 << (s - 1)); k++) begin
              row[k] = copy_q[l][(1 << s) + k] ^ copy_q[l][(1 << s) + (1 << (s - 1)) + k];
              row[(1 << (s - 1)) + k] = copy_q[l][(1 << s) + (1 << (s - 1)) + k];
            end
            row_known = low_known_q[l][s] && high_known_q[l][s];
          end
        end
      end

      // Write the half of the target stage, keeping the other half of the source
      if (write) begin
        for (int t = 1; t <= STAGES; t++) begin
          if (t == target) begin
            for (int k = 0; k < (1 << (t - 1)); k++) begin
              if (!op.right) copy_next[l][(1 << t) + k] = row[k];
              else if (t < STAGES) copy_next[l][(1 << t) + (1 << (t - 1)) + k] = row[k];
            end
            if (!op.right) low_next[l][t] = row_known;
            else if (t < STAGES) high_next[l][t] = row_known;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        low_known_q[l] <= '0;
        high_known_q[l] <= '0;
      end
    end else if (flush || core_psum_start) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        low_known_q[l] <= '0;
        high_known_q[l] <= '0;
      end
    end else if (write || select_now) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        low_known_q[l] <= low_next[l];
        high_known_q[l] <= high_next[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write || select_now) begin
      for (int l = 0; l < LIST_MAX; l++) copy_q[l] <= copy_next[l];
    end
  end

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_slot
    for (genvar t = 1; t <= STAGES; t++) begin : g_stage
      localparam int HALF_T = 1 << (t - 1);

      logic [HALF_T-1:0] seen_low;
      logic [HALF_T-1:0] seen_high;
      logic [HALF_T-1:0] expected_low;
      logic [HALF_T-1:0] expected_high;

      always_comb begin
        for (int k = 0; k < HALF_T; k++) begin
          seen_low[k] = psum_q[qptr_q[l][t]][(1 << t) + k];
          expected_low[k] = copy_q[l][(1 << t) + k];
          seen_high[k] = (t < STAGES) ? psum_q[qptr_q[l][t]][(1 << t) + HALF_T + k] : 1'b0;
          expected_high[k] = (t < STAGES) ? copy_q[l][(1 << t) + HALF_T + k] : 1'b0;
        end
      end

      a_sum_view_low: assert property (@(posedge clk) disable iff (reset_active)
        core_path_used[l] && low_known_q[l][t] |-> seen_low == expected_low);

      a_sum_view_high: assert property (@(posedge clk) disable iff (reset_active)
        core_path_used[l] && high_known_q[l][t] |-> seen_high == expected_high);

      // The G operands are the lower half of the node's stage
      if (HALF_T <= PE_PER_PATH) begin : g_beta
        a_sum_beta: assert property (@(posedge clk) disable iff (reset_active)
          (op.valid && op.op == OP_G && op.stage == 4'(t) && low_known_q[l][t] && core_path_used[l])
          |-> psum_llrpe_beta[l][HALF_T-1:0] == expected_low);
      end
    end
  end

endmodule : tk_psum_mirror_check

// A list-done request never lands on a request of the same bank still waiting for the merge
module tk_sched_base_mirror_check
  import tk_pkg::*;
(
  input logic                        clk,
  input logic                        rst_n,
  input logic                        flush,
  input logic [CARRIERS*BANKS-1:0]   list_top_done_mask,
  input logic [CARRIERS*BANKS-1:0]   pending_q
);

  a_done_request_kept: assert property (@(posedge clk) disable iff (!rst_n || flush)
    (list_top_done_mask & pending_q) == '0);

endmodule : tk_sched_base_mirror_check

// Record j of a list window is released for its start plus 5 j
module tk_sched_release_mirror_check
  import tk_pkg::*;
(
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                                 flush,
  input logic                                 list_release_insert_list,
  input logic [CARRIER_W-1:0]                 list_release_carrier,
  input logic [CYCLE_W-1:0]                   insert_start,
  input logic                                 fire,
  input logic                                 sched_out_release_reject,
  input logic [CARRIER_W-1:0]                 sched_out_release_carrier,
  input logic [ATTEMPT_W-1:0]                 sched_out_release_attempt,
  input logic [CYCLE_W-1:0]                   sched_out_release_cycle
);

  logic [CARRIERS-1:0][CYCLE_W-1:0] start_q;

  always_ff @(posedge clk) begin
    if (list_release_insert_list) start_q[list_release_carrier] <= insert_start;
  end

  a_release_cycle: assert property (@(posedge clk) disable iff (!rst_n || flush)
    fire && !sched_out_release_reject
    |-> sched_out_release_cycle
        == start_q[sched_out_release_carrier] + CYCLE_W'({sched_out_release_attempt, 2'b00})
           + CYCLE_W'(sched_out_release_attempt));

endmodule : tk_sched_release_mirror_check

bind tk_llrpe tk_llrpe_mirror_check u_llrpe_mirror_check (
  .clk(clk),
  .rst_n(rst_n),
  .flush(flush),
  .core_llrpe_start(core_llrpe_start),
  .walk_llrpe_op_s0(walk_llrpe_op_s0),
  .crc_llrpe_halt(crc_llrpe_halt),
  .sort_core_select(sort_core_select),
  .mem_q(mem_q),
  .ptr_q(ptr_q),
  .pe_out(pe_out),
  .core_path_used(core_path_used)
);

bind tk_psum tk_psum_mirror_check u_psum_mirror_check (
  .clk(clk),
  .rst_n(rst_n),
  .flush(flush),
  .core_psum_start(core_psum_start),
  .walk_psum_op_s0(walk_psum_op_s0),
  .crc_psum_halt(crc_psum_halt),
  .sort_core_select(sort_core_select),
  .psum_q(psum_q),
  .qptr_q(qptr_q),
  .sort_core_node_x(sort_core_node_x),
  .psum_llrpe_beta(psum_llrpe_beta),
  .core_path_used(core_path_used)
);

bind tk_sched_base tk_sched_base_mirror_check u_base_mirror_check (
  .clk(clk),
  .rst_n(rst_n),
  .flush(flush),
  .list_top_done_mask(list_top_done_mask),
  .pending_q(pending_q)
);

bind tk_sched_release tk_sched_release_mirror_check u_release_mirror_check (
  .clk(clk),
  .rst_n(rst_n),
  .flush(flush),
  .list_release_insert_list(list_release_take_valid),
  .list_release_carrier(list_release_take_carrier),
  .insert_start(list_release_take_start),
  .fire(sched_out_release_valid && out_sched_release_ready),
  .sched_out_release_reject(sched_out_release_reject),
  .sched_out_release_carrier(sched_out_release_carrier),
  .sched_out_release_attempt(sched_out_release_attempt),
  .sched_out_release_cycle(sched_out_release_cycle)
);
