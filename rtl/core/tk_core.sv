// Polar list decoder core

module tk_core
  import tk_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        flush,
    input  logic                                        sched_core_start_valid,
    output logic                                        core_sched_start_ready,
    input  tk_core_job_t                                sched_core_job,
    input  logic                                        rrec_core_wr_valid,
    input  logic            [           4:0]            rrec_core_wr_row,
    input  logic            [     LANES-1:0][LLR_W-1:0] rrec_core_wr_data,
    input  logic                                        fset_core_wr_valid,
    input  logic            [SET_ADDR_W-1:0]            fset_core_wr_addr,
    input  logic            [          63:0]            fset_core_wr_data,
    output logic                                        core_out_done_valid,
    output tk_core_result_t                             core_out_result,
    output logic                                        core_sched_busy,
    input  logic                                        sched_core_pending,
    input  logic                                        regs_core_gate_test
);

  logic core_start;
  logic busy_q;

  logic clk_core;
  logic [LIST_MAX-1:0] clk_path;
  logic core_gate_en;
  logic [LIST_MAX-1:0] core_path_gate_en;
  logic [LIST_MAX-1:0] core_path_used;
  logic core_gate_test;
  logic path_job_en;

  tk_op_t walk_core_op_s0;
  tk_op_t walk_core_step_op_s0;
  tk_op_t walk_core_start_op_s0;
  logic [CODE_LOG_MAX:0] walk_core_step_hot_s0;
  tk_op_t walk_core_op_s1;
  logic [3:0] walk_core_code_log;
  logic walk_core_end;
  logic walk_core_busy;

  logic [LIST_MAX-1:0][LLR_W-1:0] llrpe_sort_alpha;
  logic [LIST_MAX-1:0][PE_PER_PATH-1:0] psum_llrpe_beta;
  logic [LIST_MAX-1:0][FAST_SIZE_MAX-1:0] llrpe_core_node_hard;
  logic [LIST_MAX-1:0][PM_W-1:0] llrpe_sort_node_pen0;
  logic [LIST_MAX-1:0][PM_W-1:0] llrpe_sort_node_pen1;
  logic [LIST_MAX-1:0][FAST_REL_W-1:0] llrpe_sort_rel_mag;
  logic [LIST_MAX-1:0][FAST_REL_W-1:0] llrpe_sort_rel0_mag;
  logic [LIST_MAX-1:0][FAST_POS_W-1:0] llrpe_sort_rel_pos;
  logic [LIST_MAX-1:0][FAST_POS_W-1:0] llrpe_sort_rel0_pos;

  tk_select_t sort_core_select;
  logic [LIST_MAX-1:0][LIST_MAX-1:0] sort_core_parent_hot;
  logic [LIST_MAX-1:0][FAST_SIZE_MAX-1:0] sort_core_node_x;
  logic [LIST_MAX-1:0] sort_crc_live;
  logic [LIST_MAX-1:0][PM_W-1:0] sort_crc_metric;
  logic [NORM_W-1:0] sort_crc_norm;

  logic [LIST_MAX-1:0] crc_sort_fail;
  logic crc_core_halt;
  logic crc_core_done;
  tk_core_result_t crc_core_result;

  logic unused_walk;
  logic rst_core_n;

  assign unused_walk = walk_core_busy;

  // Retime the reset for the core's own reset tree
  // The subsystem's reset is already synchronous to clk, so one stage lets the
  // tree start at a flip-flop, with a whole cycle to reach every clear pin. The
  // core leaves reset a cycle after the subsystem, which offers no start and no
  // write in that cycle.
  tk_rst_sync #(
      .STAGES(1)
  ) u_rst_retime (
      .clk   (clk),
      .rst_ni(rst_n),
      .rst_no(rst_core_n)
  );

  // Track the start handshake and busy window
  assign core_sched_start_ready = !busy_q;
  assign core_start = sched_core_start_valid && core_sched_start_ready;

  always_ff @(posedge clk or negedge rst_core_n) begin
    if (!rst_core_n) begin
      busy_q <= 1'b0;
    end else if (flush) begin
      busy_q <= 1'b0;
    end else if (core_start) begin
      busy_q <= 1'b1;
    end else if (crc_core_done) begin
      busy_q <= 1'b0;
    end
  end

  assign core_sched_busy = busy_q;
  assign core_out_done_valid = crc_core_done;
  assign core_out_result = crc_core_result;

  // Open the core clock from the pending flag to done
  assign core_gate_test = regs_core_gate_test;
  assign core_gate_en = sched_core_pending || busy_q || crc_core_done || flush;

  tk_clock_gate u_gate_core (
      .clk        (clk),
      .enable     (core_gate_en),
      .test_enable(core_gate_test),
      .clk_gated  (clk_core)
  );

  // Open a path clock for the start of a pending attempt or a live path of the running job
  // A slot at or above the job's list size is never written, and a halted core writes no path.
  assign path_job_en = busy_q && !crc_core_halt;

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_path
    assign core_path_gate_en[l] = core_gate_en &&
        (flush || (sched_core_pending && !busy_q) || (path_job_en && core_path_used[l]));

    tk_clock_gate u_gate_path (
        .clk        (clk_core),
        .enable     (core_path_gate_en[l]),
        .test_enable(core_gate_test),
        .clk_gated  (clk_path[l])
    );
  end

  // Note the paths of the job at the start handshake
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      core_path_used <= '0;
    end else if (flush) begin
      core_path_used <= '0;
    end else if (core_start) begin
      for (int l = 0; l < LIST_MAX; l++) begin
        core_path_used[l] <= (l < (1 << sched_core_job.list_log));
      end
    end
  end

  tk_walk u_walk (
      .clk                  (clk),
      .clk_core             (clk_core),
      .core_gate_en         (core_gate_en),
      .core_gate_test       (core_gate_test),
      .rst_n                (rst_core_n),
      .flush                (flush),
      .core_walk_start      (core_start),
      .core_walk_list_log   (sched_core_job.list_log),
      .fset_core_wr_valid   (fset_core_wr_valid),
      .fset_core_wr_addr    (fset_core_wr_addr),
      .fset_core_wr_data    (fset_core_wr_data),
      .walk_core_op_s0      (walk_core_op_s0),
      .walk_core_step_op_s0 (walk_core_step_op_s0),
      .walk_core_start_op_s0(walk_core_start_op_s0),
      .walk_core_step_hot_s0(walk_core_step_hot_s0),
      .walk_core_op_s1      (walk_core_op_s1),
      .walk_core_code_log   (walk_core_code_log),
      .walk_core_end        (walk_core_end),
      .walk_core_busy       (walk_core_busy)
  );

  tk_llrpe u_llrpe (
      .clk                   (clk),
      .clk_core              (clk_core),
      .clk_path              (clk_path),
      .core_gate_en          (core_gate_en),
      .core_path_gate_en     (core_path_gate_en),
      .core_path_used        (core_path_used),
      .core_gate_test        (core_gate_test),
      .rst_n                 (rst_core_n),
      .flush                 (flush),
      .core_llrpe_start      (core_start),
      .walk_llrpe_op_s0      (walk_core_op_s0),
      .walk_llrpe_step_op_s0 (walk_core_step_op_s0),
      .walk_llrpe_start_op_s0(walk_core_start_op_s0),
      .walk_llrpe_step_hot_s0(walk_core_step_hot_s0),
      .walk_llrpe_code_log   (walk_core_code_log),
      .crc_llrpe_halt        (crc_core_halt),
      .rrec_core_wr_valid    (rrec_core_wr_valid),
      .rrec_core_wr_row      (rrec_core_wr_row),
      .rrec_core_wr_data     (rrec_core_wr_data),
      .sort_core_select      (sort_core_select),
      .sort_core_parent_hot  (sort_core_parent_hot),
      .psum_llrpe_beta       (psum_llrpe_beta),
      .llrpe_sort_alpha      (llrpe_sort_alpha),
      .llrpe_core_node_hard  (llrpe_core_node_hard),
      .llrpe_sort_node_pen0  (llrpe_sort_node_pen0),
      .llrpe_sort_node_pen1  (llrpe_sort_node_pen1),
      .llrpe_sort_rel_mag    (llrpe_sort_rel_mag),
      .llrpe_sort_rel0_mag   (llrpe_sort_rel0_mag),
      .llrpe_sort_rel_pos    (llrpe_sort_rel_pos),
      .llrpe_sort_rel0_pos   (llrpe_sort_rel0_pos)
  );

  tk_psum u_psum (
      .clk                  (clk),
      .clk_core             (clk_core),
      .clk_path             (clk_path),
      .core_gate_en         (core_gate_en),
      .core_path_gate_en    (core_path_gate_en),
      .core_path_used       (core_path_used),
      .core_gate_test       (core_gate_test),
      .rst_n                (rst_core_n),
      .flush                (flush),
      .core_psum_start      (core_start),
      .walk_psum_op_s0      (walk_core_op_s0),
      .walk_psum_step_hot_s0(walk_core_step_hot_s0),
      .crc_psum_halt        (crc_core_halt),
      .sort_core_select     (sort_core_select),
      .sort_core_parent_hot (sort_core_parent_hot),
      .sort_core_node_x     (sort_core_node_x),
      .psum_llrpe_beta      (psum_llrpe_beta)
  );

  tk_sort u_sort (
      .clk                 (clk),
      .clk_core            (clk_core),
      .clk_path            (clk_path),
      .core_gate_en        (core_gate_en),
      .core_path_gate_en   (core_path_gate_en),
      .core_path_used      (core_path_used),
      .core_gate_test      (core_gate_test),
      .rst_n               (rst_core_n),
      .flush               (flush),
      .core_sort_start     (core_start),
      .core_sort_list_log  (sched_core_job.list_log),
      .walk_sort_op_s0     (walk_core_op_s0),
      .walk_sort_op_s1     (walk_core_op_s1),
      .crc_sort_halt       (crc_core_halt),
      .llrpe_sort_alpha    (llrpe_sort_alpha),
      .llrpe_core_node_hard(llrpe_core_node_hard),
      .llrpe_sort_node_pen0(llrpe_sort_node_pen0),
      .llrpe_sort_node_pen1(llrpe_sort_node_pen1),
      .llrpe_sort_rel_mag  (llrpe_sort_rel_mag),
      .llrpe_sort_rel0_mag (llrpe_sort_rel0_mag),
      .llrpe_sort_rel_pos  (llrpe_sort_rel_pos),
      .llrpe_sort_rel0_pos (llrpe_sort_rel0_pos),
      .crc_sort_fail       (crc_sort_fail),
      .sort_core_select    (sort_core_select),
      .sort_core_parent_hot(sort_core_parent_hot),
      .sort_core_node_x    (sort_core_node_x),
      .sort_crc_live       (sort_crc_live),
      .sort_crc_metric     (sort_crc_metric),
      .sort_crc_norm       (sort_crc_norm)
  );

  tk_crc u_crc (
      .clk               (clk),
      .clk_core          (clk_core),
      .clk_path          (clk_path),
      .core_gate_en      (core_gate_en),
      .core_path_gate_en (core_path_gate_en),
      .core_path_used    (core_path_used),
      .core_gate_test    (core_gate_test),
      .rst_n             (rst_core_n),
      .flush             (flush),
      .core_crc_start    (core_start),
      .core_crc_job      (sched_core_job),
      .fset_core_wr_valid(fset_core_wr_valid),
      .fset_core_wr_addr (fset_core_wr_addr),
      .fset_core_wr_data (fset_core_wr_data),
      .walk_crc_op_s1    (walk_core_op_s1),
      .walk_crc_end      (walk_core_end),
      .sort_core_select  (sort_core_select),
      .sort_core_node_x  (sort_core_node_x),
      .sort_crc_live     (sort_crc_live),
      .sort_crc_metric   (sort_crc_metric),
      .sort_crc_norm     (sort_crc_norm),
      .crc_sort_fail     (crc_sort_fail),
      .crc_core_halt     (crc_core_halt),
      .crc_core_done     (crc_core_done),
      .crc_core_result   (crc_core_result)
  );

endmodule : tk_core
