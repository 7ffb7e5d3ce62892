// Scheduler timebase, region slots and list-done merge

module tk_sched_base
  import tk_pkg::*;
(
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  logic                                  flush,
  input  logic                                  tb_strobe,
  input  logic [31:0]                           tb_count,
  output logic [CYCLE_W-1:0]                    now,
  output logic                                  sched_regs_slot_start,
  output logic [31:0]                           sched_regs_slot_count,
  output logic [CYCLE_W-1:0]                    sched_regs_slot_cycle,
  output logic                                  sched_regs_slot_seen,
  input  logic                                  llrbuf_sched_region_valid,
  input  logic [CARRIER_W-1:0]                  llrbuf_sched_region_carrier,
  output logic [CARRIERS-1:0]                   region_seen,
  output logic [CARRIERS-1:0][CYCLE_W-1:0]      region_cycle,
  output logic [CARRIERS-1:0][31:0]             region_count,
  input  logic [CARRIERS*BANKS-1:0]             list_top_done_mask,
  input  logic                                  dispatch_top_done_valid,
  input  logic [CARRIER_W-1:0]                  dispatch_top_done_carrier,
  input  logic                                  dispatch_top_done_bank,
  output logic                                  sched_llrbuf_done_valid,
  output logic [CARRIER_W-1:0]                  sched_llrbuf_done_carrier,
  output logic                                  sched_llrbuf_done_bank
);

  localparam int unsigned Banks = CARRIERS * BANKS;
  localparam int unsigned BankW = $clog2(Banks);

  // Cycle counter, never flushed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // Slot start, kept over a flush
  logic slot_hit;

  assign slot_hit = tb_strobe && tb_count[3:0] == 4'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_regs_slot_start <= 1'b0;
      sched_regs_slot_count <= '0;
      sched_regs_slot_cycle <= '0;
      sched_regs_slot_seen <= 1'b0;
    end else begin
      sched_regs_slot_start <= slot_hit;
      if (slot_hit) begin
        sched_regs_slot_count <= tb_count;
        sched_regs_slot_cycle <= now;
        sched_regs_slot_seen <= 1'b1;
      end
    end
  end

  // Latch the slot of each carrier's region at its first beat
  // The region pulse comes a cycle after the beat, so the latched slot already holds a slot
  // start in the beat's own cycle, and a strobe in the pulse's cycle belongs to the next region.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_seen <= '0;
      region_cycle <= '0;
      region_count <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (llrbuf_sched_region_valid && llrbuf_sched_region_carrier == CARRIER_W'(c)) begin
          region_seen[c] <= sched_regs_slot_seen;
          region_cycle[c] <= sched_regs_slot_cycle;
          region_count[c] <= sched_regs_slot_count;
        end
      end
    end
  end

  // Keep one list-done request per bank until the merge takes it. Dispatch goes first because
  // its done is a pulse, and a bank has at most one request because it has one trigger open.
  // Several lists can be rejected in one cycle, so requests arrive as a mask.
  logic [Banks-1:0] pending_q;
  logic [Banks-1:0] pending_pick;
  logic [BankW-1:0] pending_index;
  logic list_take;

  always_comb begin
    logic below;
    below = 1'b0;
    pending_index = '0;
    for (int b = 0; b < Banks; b++) begin
      pending_pick[b] = pending_q[b] && !below;
      below = below || pending_q[b];
      if (pending_pick[b]) begin
        pending_index = BankW'(b);
      end
    end
  end

  assign list_take = pending_q != '0 && !dispatch_top_done_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (flush) begin
      pending_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (list_top_done_mask[b]) begin
          pending_q[b] <= 1'b1;
        end else if (list_take && pending_pick[b]) begin
          pending_q[b] <= 1'b0;
        end
      end
    end
  end

  // Register the merged event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_llrbuf_done_valid <= 1'b0;
      sched_llrbuf_done_carrier <= '0;
      sched_llrbuf_done_bank <= 1'b0;
    end else if (flush) begin
      sched_llrbuf_done_valid <= 1'b0;
      sched_llrbuf_done_carrier <= '0;
      sched_llrbuf_done_bank <= 1'b0;
    end else begin
      sched_llrbuf_done_valid <= dispatch_top_done_valid || list_take;
      if (dispatch_top_done_valid) begin
        sched_llrbuf_done_carrier <= dispatch_top_done_carrier;
        sched_llrbuf_done_bank <= dispatch_top_done_bank;
      end else if (list_take) begin
        sched_llrbuf_done_carrier <= pending_index[BankW-1:1];
        sched_llrbuf_done_bank <= pending_index[0];
      end
    end
  end

endmodule : tk_sched_base
