// Fast-node operand gate checks

module tk_llrpe_node_check
  import tk_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                flush,
  input logic                core_gate_en,
  input logic [LIST_MAX-1:0] core_path_gate_en,
  input logic [LIST_MAX-1:0] core_path_used,
  input logic                decode_load,
  input logic                crc_llrpe_halt,
  input logic                select_apply,
  input logic                read_en,
  input logic                sum_en,
  input logic                order_en,
  input logic                extract_en,
  input logic                take_en,
  input logic [LIST_MAX-1:0] copy_order,
  input logic [LIST_MAX-1:0] copy_extract,
  input logic [LIST_MAX-1:0] copy_take,
  input logic [LIST_MAX-1:0] slot_read,
  input logic [LIST_MAX-1:0] slot_sum,
  input logic [LIST_MAX-1:0] slot_first,
  input logic [LIST_MAX-1:0] slot_select
);

  logic armed_q = 1'b0;
  logic [LIST_MAX-1:0] slot_write;

  // Arm the checks after reset.
  // The flag starts at 0, because a run from a random state whose reset input is already
  // low gives no falling edge, and its flip-flops take their reset values only at the
  // first clock edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed_q <= 1'b0;
    else armed_q <= 1'b1;
  end

  assign slot_write = copy_order | copy_extract | copy_take | slot_read | slot_sum | slot_first
                      | slot_select;

  // Check the decode against the core gate
  a_gate_core: assert property (@(posedge clk) disable iff (!armed_q)
    (flush || decode_load) |-> core_gate_en);

  for (genvar l = 0; l < LIST_MAX; l++) begin : g_slot
    // Check every write of slot or copy l against its path gate
    a_gate_path: assert property (@(posedge clk) disable iff (!armed_q)
      (flush || slot_write[l]
       || (core_path_used[l] && (select_apply || read_en || sum_en || order_en || extract_en
                                 || take_en)))
      |-> core_path_gate_en[l]);

    a_path_unused: assert property (@(posedge clk) disable iff (!armed_q)
      !core_path_used[l] |-> !slot_write[l]);

    a_path_halted: assert property (@(posedge clk) disable iff (!armed_q)
      crc_llrpe_halt |-> !slot_write[l]);
  end

endmodule : tk_llrpe_node_check

bind tk_llrpe_node tk_llrpe_node_check u_node_check (
  .clk(clk),
  .rst_n(rst_n),
  .flush(flush),
  .core_gate_en(core_gate_en),
  .core_path_gate_en(core_path_gate_en),
  .core_path_used(core_path_used),
  .decode_load(decode_load),
  .crc_llrpe_halt(crc_llrpe_halt),
  .select_apply(select_apply),
  .read_en(read_en),
  .sum_en(sum_en),
  .order_en(order_en),
  .extract_en(extract_en),
  .take_en(take_en),
  .copy_order(copy_order),
  .copy_extract(copy_extract),
  .copy_take(copy_take),
  .slot_read(slot_read),
  .slot_sum(slot_sum),
  .slot_first(slot_first),
  .slot_select(slot_select)
);
