// Turku-SCL register block

module tk_regs
  import tk_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic                                 s_axil_awvalid,
  output logic                                 s_axil_awready,
  input  logic            [              15:0] s_axil_awaddr,
  input  logic            [               2:0] s_axil_awprot,
  input  logic                                 s_axil_wvalid,
  output logic                                 s_axil_wready,
  input  logic            [              31:0] s_axil_wdata,
  input  logic            [               3:0] s_axil_wstrb,
  output logic                                 s_axil_bvalid,
  input  logic                                 s_axil_bready,
  output logic            [               1:0] s_axil_bresp,
  input  logic                                 s_axil_arvalid,
  output logic                                 s_axil_arready,
  input  logic            [              15:0] s_axil_araddr,
  input  logic            [               2:0] s_axil_arprot,
  output logic                                 s_axil_rvalid,
  input  logic                                 s_axil_rready,
  output logic            [              31:0] s_axil_rdata,
  output logic            [               1:0] s_axil_rresp,
  output logic                                 irq,
  output tk_carrier_cfg_t [      CARRIERS-1:0] regs_all_cfg,
  input  logic            [     CARRIER_W-1:0] sched_regs_cand_carrier,
  input  logic            [        CAND_W-1:0] sched_regs_cand_index,
  output tk_cand_t                             regs_sched_cand,
  output logic            [      CARRIERS-1:0][7:0] regs_sched_attempt_count,
  input  logic            [      CARRIERS-1:0] sched_regs_expanding,
  input  logic            [      CARRIERS-1:0] llrbuf_regs_region_open,
  input  logic                                 sched_regs_slot_start,
  input  logic            [              31:0] sched_regs_slot_count,
  input  logic            [       CYCLE_W-1:0] sched_regs_slot_cycle,
  input  logic                                 sched_regs_slot_seen,
  input  logic            [       CYCLE_W-1:0] sched_all_now,
  input  logic            [      CARRIERS-1:0] sched_regs_in_flight,
  output logic                                 regs_all_hold,
  input  logic                                 out_regs_idle,
  output logic                                 regs_all_flush,
  output logic                                 regs_core_gate_test,
  input  logic            [      CARRIERS-1:0] llrbuf_regs_overrun,
  input  logic            [      CARRIERS-1:0][1:0] llrbuf_regs_input_error,
  input  logic            [      CARRIERS-1:0] llrbuf_regs_write_bank,
  input  logic            [      CARRIERS-1:0] sched_regs_reject,
  input  logic            [               1:0] sched_regs_decode,
  input  logic                                 out_regs_record,
  input  logic                                 out_regs_detect,
  input  logic                                 out_regs_late,
  input  logic                                 out_regs_list_done
);

  // Map constants
  localparam logic [31:0] ID_VALUE = 32'h544B_0100;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int IRQS = 6;
  localparam int COUNTERS = 4;
  localparam int CARRIER_WORD_W = 7;
  localparam int CAND_WORD_BASE = 64;
  localparam int RNTI_WORD_BASE = 8;
  localparam int WINDOW_QUARTERS = 4;
  localparam int INPUT_ERROR_W = 2;
  localparam int CTRL_GATES_OPEN = 8;

  // Global word indices (offset / 4)
  localparam logic [4:0] WORD_ID = 5'd0;
  localparam logic [4:0] WORD_CTRL = 5'd1;
  localparam logic [4:0] WORD_STATUS = 5'd2;
  localparam logic [4:0] WORD_IRQ_STATUS = 5'd3;
  localparam logic [4:0] WORD_IRQ_ENABLE = 5'd4;
  localparam logic [4:0] WORD_CYCLE = 5'd5;
  localparam logic [4:0] WORD_SLOT_START = 5'd6;
  localparam logic [4:0] WORD_SLOT_COUNT = 5'd7;
  localparam logic [4:0] WORD_RECORD_COUNT = 5'd8;
  localparam logic [4:0] WORD_DETECT_COUNT = 5'd9;
  localparam logic [4:0] WORD_LATE_COUNT = 5'd10;
  localparam logic [4:0] WORD_DECODE_COUNT = 5'd11;
  localparam logic [2:0] GROUP_OVERRUN = 3'd4;
  localparam logic [2:0] GROUP_INPUT_ERROR = 3'd5;
  localparam logic [2:0] GROUP_REJECT = 3'd6;

  // Carrier word indices (offset from the carrier base / 4)
  localparam logic [CARRIER_WORD_W-1:0] WORD_MODE = 7'd0;
  localparam logic [CARRIER_WORD_W-1:0] WORD_WINDOW = 7'd1;
  localparam logic [CARRIER_WORD_W-1:0] WORD_SIZES = 7'd4;

  // Register regions, address bits [15:12]
  localparam logic [3:0] REGION_GLOBAL = 4'h0;
  localparam logic [3:0] REGION_CARRIER = 4'h1;

  // Decoded register address
  typedef struct packed {
    logic mapped;
    logic writable;
    logic is_global;
    logic [4:0] global_word;
    logic [CARRIER_W-1:0] carrier;
    logic active;
    logic [CARRIER_WORD_W-1:0] carrier_word;
  } reg_addr_t;

  // Decode an address into its register
  function automatic reg_addr_t decode_addr(input logic [15:2] addr);
    reg_addr_t decoded;
    logic [6:0] carrier_word;
    decoded = '0;
    carrier_word = addr[8:2];
    decoded.global_word = addr[6:2];
    decoded.carrier = addr[11:10];
    decoded.active = addr[9];
    decoded.carrier_word = carrier_word;
    if (addr[15:12] == REGION_GLOBAL && addr[11:7] == '0) begin
      decoded.is_global = 1'b1;
      case (addr[6:2])
        WORD_ID, WORD_STATUS, WORD_CYCLE, WORD_SLOT_START, WORD_SLOT_COUNT: begin
          decoded.mapped = 1'b1;
        end
        WORD_CTRL, WORD_IRQ_STATUS, WORD_IRQ_ENABLE, WORD_RECORD_COUNT, WORD_DETECT_COUNT,
            WORD_LATE_COUNT, WORD_DECODE_COUNT: begin
          decoded.mapped   = 1'b1;
          decoded.writable = 1'b1;
        end
        default: begin
          if (addr[6:4] == GROUP_OVERRUN || addr[6:4] == GROUP_INPUT_ERROR ||
              addr[6:4] == GROUP_REJECT) begin
            decoded.mapped   = 1'b1;
            decoded.writable = 1'b1;
          end
        end
      endcase
    end else if (addr[15:12] == REGION_CARRIER) begin
      if (carrier_word <= WORD_SIZES ||
          (carrier_word >= 7'(RNTI_WORD_BASE) && carrier_word < 7'(RNTI_WORD_BASE + RNTIS)) ||
          (carrier_word >= 7'(CAND_WORD_BASE) && carrier_word < 7'(CAND_WORD_BASE + CAND_MAX))) begin
        decoded.mapped   = 1'b1;
        decoded.writable = !addr[9];
      end
    end
    return decoded;
  endfunction

  // Commit pending per carrier, read back as CTRL.COMMIT
  logic [CARRIERS-1:0] commit_pending;

  // Write channel
  logic aw_full;
  logic w_full;
  logic [15:0] write_addr;
  logic [31:0] write_data;
  logic aw_accept;
  logic w_accept;
  logic write_do;
  logic write_error;
  reg_addr_t write_reg;
  logic aw_full_next;
  logic w_full_next;
  logic bvalid_next;

  assign aw_accept = s_axil_awvalid && s_axil_awready;
  assign w_accept = s_axil_wvalid && s_axil_wready;
  assign write_do = aw_full && w_full;
  assign aw_full_next = (aw_full || aw_accept) && !write_do;
  assign w_full_next = (w_full || w_accept) && !write_do;
  assign bvalid_next = (s_axil_bvalid && !s_axil_bready) || write_do;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full <= 1'b0;
      w_full <= 1'b0;
      s_axil_awready <= 1'b0;
      s_axil_wready <= 1'b0;
      s_axil_bvalid <= 1'b0;
    end else begin
      aw_full <= aw_full_next;
      w_full <= w_full_next;
      s_axil_awready <= !aw_full_next && !bvalid_next;
      s_axil_wready <= !w_full_next && !bvalid_next;
      s_axil_bvalid <= bvalid_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr <= '0;
    end else if (aw_accept) begin
      write_addr <= s_axil_awaddr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_data <= '0;
    end else if (w_accept) begin
      write_data <= s_axil_wdata;
    end
  end

  // Quarters of a window
  function automatic logic [WINDOW_QUARTERS-1:0] window_quarters(input logic [1:0] base,
                                                                input logic [2:0] count);
    logic [WINDOW_QUARTERS-1:0] quarters;
    for (int q = 0; q < WINDOW_QUARTERS; q++) begin
      quarters[q] = 3'(q) >= {1'b0, base} && 3'(q) < {1'b0, base} + count;
    end
    return quarters;
  endfunction

  // Quarters that each carrier's enabled shadow and active copies hold
  logic [CARRIERS-1:0] shadow_enable;
  logic [CARRIERS-1:0][1:0] shadow_window_base;
  logic [CARRIERS-1:0][2:0] shadow_window_count;
  logic [CARRIERS-1:0][WINDOW_QUARTERS-1:0] held_quarters;
  logic [CARRIERS-1:0][WINDOW_QUARTERS-1:0] others_quarters;

  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      held_quarters[c] = '0;
      if (shadow_enable[c]) begin
        held_quarters[c] = held_quarters[c] |
            window_quarters(shadow_window_base[c], shadow_window_count[c]);
      end
      if (regs_all_cfg[c].enable) begin
        held_quarters[c] = held_quarters[c] |
            window_quarters(regs_all_cfg[c].window_base, regs_all_cfg[c].window_count);
      end
    end
    for (int c = 0; c < CARRIERS; c++) begin
      others_quarters[c] = '0;
      for (int other = 0; other < CARRIERS; other++) begin
        if (other != c) begin
          others_quarters[c] = others_quarters[c] | held_quarters[other];
        end
      end
    end
  end

  // Decode the write
  logic window_bad;
  logic [2:0] window_end;
  logic write_ok;
  logic write_global;
  logic [CARRIERS-1:0] write_carrier;
  logic write_settings;
  logic write_committed;
  logic write_new_enable;
  logic [1:0] write_new_base;
  logic [2:0] write_new_count;
  logic write_overlap;

  assign write_reg = decode_addr(write_addr[15:2]);
  assign window_end = {1'b0, write_data[1:0]} + write_data[4:2];
  assign window_bad = write_data[4:2] > 3'(WINDOW_QUARTERS) || window_end > 3'(WINDOW_QUARTERS);

  // Refuse a shadow write while the carrier's commit waits, so the swap takes what was committed
  assign write_settings = !write_reg.is_global && !write_reg.active;
  assign write_committed = write_settings && commit_pending[write_reg.carrier];

  // Refuse a MODE or WINDOW write that leaves the shadow enabled on another carrier's quarter
  assign write_new_enable = write_reg.carrier_word == WORD_MODE ? write_data[0] :
      shadow_enable[write_reg.carrier];
  assign write_new_base = write_reg.carrier_word == WORD_WINDOW ? write_data[1:0] :
      shadow_window_base[write_reg.carrier];
  assign write_new_count = write_reg.carrier_word == WORD_WINDOW ? write_data[4:2] :
      shadow_window_count[write_reg.carrier];
  assign write_overlap = write_settings && write_new_enable &&
      (write_reg.carrier_word == WORD_MODE || write_reg.carrier_word == WORD_WINDOW) &&
      (window_quarters(write_new_base, write_new_count) &
       others_quarters[write_reg.carrier]) != '0;

  assign write_error = !write_reg.mapped || !write_reg.writable || write_reg.active ||
      (!write_reg.is_global && write_reg.carrier_word == WORD_WINDOW && window_bad) ||
      write_committed || write_overlap;
  assign write_ok = write_do && !write_error;
  assign write_global = write_ok && write_reg.is_global;

  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      write_carrier[c] = write_ok && !write_reg.is_global && write_reg.carrier == CARRIER_W'(c);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bresp <= RESP_OKAY;
    end else if (write_do) begin
      s_axil_bresp <= write_error ? RESP_SLVERR : RESP_OKAY;
    end
  end

  // Global write strobes
  logic write_ctrl;
  logic write_irq_status;
  logic write_irq_enable;
  logic [COUNTERS-1:0] write_counter;
  logic [CARRIERS-1:0] write_overrun;
  logic [CARRIERS-1:0] write_input_error;
  logic [CARRIERS-1:0] write_reject;

  assign write_ctrl = write_global && write_reg.global_word == WORD_CTRL;
  assign write_irq_status = write_global && write_reg.global_word == WORD_IRQ_STATUS;
  assign write_irq_enable = write_global && write_reg.global_word == WORD_IRQ_ENABLE;

  always_comb begin
    for (int i = 0; i < COUNTERS; i++) begin
      write_counter[i] = write_global && write_reg.global_word == WORD_RECORD_COUNT + 5'(i);
    end
    for (int c = 0; c < CARRIERS; c++) begin
      write_overrun[c] = write_global && write_reg.global_word == {GROUP_OVERRUN, 2'(c)};
      write_input_error[c] = write_global && write_reg.global_word == {GROUP_INPUT_ERROR, 2'(c)};
      write_reject[c] = write_global && write_reg.global_word == {GROUP_REJECT, 2'(c)};
    end
  end

  // Commit and swap
  logic [CARRIERS-1:0] commit_waiting;
  logic [CARRIERS-1:0] commit_write;
  logic [CARRIERS-1:0] commit_due;
  logic [CARRIERS-1:0] swap_hold;
  logic [CARRIERS-1:0] swap;

  assign commit_write = write_ctrl ? write_data[7:4] : '0;
  // Swap at once until the first slot start, so carriers can be set up early
  assign commit_due = commit_waiting |
      (sched_regs_slot_start ? (commit_pending | commit_write) : '0) |
      (sched_regs_slot_seen ? '0 : commit_pending);
  // Hold the swap from a region's first beat to the end of its expansion
  // A region whose first beat meets a slot start belongs to the new slot, so the swap due at
  // that slot start passes in the cycle in which the region opens.
  logic [CARRIERS-1:0] region_open_q;
  logic [CARRIERS-1:0] region_opening;
  logic [CARRIERS-1:0] region_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_open_q <= '0;
    end else begin
      region_open_q <= llrbuf_regs_region_open;
    end
  end

  assign region_opening = llrbuf_regs_region_open & ~region_open_q;
  assign region_hold = llrbuf_regs_region_open
      & ~(region_opening & {CARRIERS{sched_regs_slot_start}});

  // Find a region whose llr_tlast beat was written in the previous cycle
  // The write bank flips a cycle after that beat and the expansion hold starts a cycle later.
  // The flip after a flush ends no region.
  logic [CARRIERS-1:0] write_bank_q;
  logic flush_q;
  logic [CARRIERS-1:0] region_ended;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_bank_q <= '0;
      flush_q <= 1'b0;
    end else begin
      write_bank_q <= llrbuf_regs_write_bank;
      flush_q <= regs_all_flush;
    end
  end

  assign region_ended = (llrbuf_regs_write_bank ^ write_bank_q) & ~{CARRIERS{flush_q}};

  // Let a swap that disables the carrier pass an open region without its llr_tlast beat
  // The disabled carrier drops every later beat, so the region would never end and would hold
  // the swap for ever. Its bank in WRITE is freed instead.
  assign swap_hold = sched_regs_expanding | (region_hold & (shadow_enable | region_ended));
  assign swap = commit_due & ~swap_hold;

  // A COMMIT written during a delayed swap stays pending for the next slot start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending <= '0;
      commit_waiting <= '0;
    end else begin
      commit_pending <= (commit_pending & ~swap) |
          (commit_write & ~(swap & {CARRIERS{sched_regs_slot_start}}));
      commit_waiting <= commit_due & ~swap;
    end
  end

  // Soft reset sequence
  logic soft_reset_busy;
  logic hold_armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_reset_busy <= 1'b0;
    end else if (regs_all_flush) begin
      soft_reset_busy <= 1'b0;
    end else if (write_ctrl && write_data[0]) begin
      soft_reset_busy <= 1'b1;
    end
  end

  // Raise hold one cycle after the write, so it is high from the cycle after the response.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_all_hold <= 1'b0;
      hold_armed <= 1'b0;
    end else begin
      regs_all_hold <= soft_reset_busy && !regs_all_flush;
      hold_armed <= regs_all_hold && !regs_all_flush;
    end
  end

  assign regs_all_flush = hold_armed && out_regs_idle;

  // Gate test enable of both cores, kept over a soft reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_core_gate_test <= 1'b0;
    end else if (write_ctrl) begin
      regs_core_gate_test <= write_data[CTRL_GATES_OPEN];
    end
  end

  // Interrupts
  logic [IRQS-1:0] irq_status;
  logic [IRQS-1:0] irq_enable;
  logic [IRQS-1:0] irq_events;
  logic [IRQS-1:0] irq_clear;
  logic late_sticky;

  assign irq_events = {
    out_regs_detect,
    out_regs_late,
    llrbuf_regs_input_error != '0,
    |llrbuf_regs_overrun,
    |sched_regs_reject,
    out_regs_list_done
  };
  assign irq_clear = write_irq_status ? write_data[IRQS-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      late_sticky <= 1'b0;
      irq <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_events;
      late_sticky <= (late_sticky && !irq_clear[4]) || out_regs_late;
      irq <= |(irq_status & irq_enable);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable <= '0;
    end else if (write_irq_enable) begin
      irq_enable <= write_data[IRQS-1:0];
    end
  end

  // Register the counter events
  // A clearing write drops only the increment that the counter would add in the write's own
  // cycle, which is the one staged here. The event of that cycle is added in the next.
  logic [COUNTERS-1:0][1:0] counter_inc;
  logic [COUNTERS-1:0][1:0] counter_inc_q;
  logic [CARRIERS-1:0] overrun_inc_q;
  logic [CARRIERS-1:0][INPUT_ERROR_W-1:0] input_error_inc_q;
  logic [CARRIERS-1:0] reject_inc_q;

  assign counter_inc[0] = {1'b0, out_regs_record};
  assign counter_inc[1] = {1'b0, out_regs_detect};
  assign counter_inc[2] = {1'b0, out_regs_late};
  assign counter_inc[3] = {1'b0, sched_regs_decode[0]} + {1'b0, sched_regs_decode[1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_inc_q <= '0;
      overrun_inc_q <= '0;
      input_error_inc_q <= '0;
      reject_inc_q <= '0;
    end else begin
      for (int i = 0; i < COUNTERS; i++) begin
        counter_inc_q[i] <= counter_inc[i];
      end
      for (int c = 0; c < CARRIERS; c++) begin
        overrun_inc_q[c] <= llrbuf_regs_overrun[c];
        input_error_inc_q[c] <= llrbuf_regs_input_error[c];
        reject_inc_q[c] <= sched_regs_reject[c];
      end
    end
  end

  // Event counters
  logic [COUNTERS-1:0][31:0] counters;
  logic [CARRIERS-1:0][31:0] overrun_count;
  logic [CARRIERS-1:0][31:0] input_error_count;
  logic [CARRIERS-1:0][31:0] reject_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters <= '0;
    end else begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (write_counter[i]) begin
          counters[i] <= '0;
        end else if (counter_inc_q[i] != '0) begin
          counters[i] <= counters[i] + 32'(counter_inc_q[i]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_count <= '0;
      input_error_count <= '0;
      reject_count <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (write_overrun[c]) begin
          overrun_count[c] <= '0;
        end else if (overrun_inc_q[c]) begin
          overrun_count[c] <= overrun_count[c] + 32'd1;
        end
        if (write_input_error[c]) begin
          input_error_count[c] <= '0;
        end else if (input_error_inc_q[c] != '0) begin
          input_error_count[c] <= input_error_count[c] + 32'(input_error_inc_q[c]);
        end
        if (write_reject[c]) begin
          reject_count[c] <= '0;
        end else if (reject_inc_q[c]) begin
          reject_count[c] <= reject_count[c] + 32'd1;
        end
      end
    end
  end

  // Read channel
  logic ar_accept;
  logic read_s1;
  logic read_s2;
  logic [15:0] read_addr_s1;
  reg_addr_t read_reg_s1;
  logic read_mapped_s2;
  logic read_global_s2;
  logic [31:0] global_value_s1;
  logic [31:0] global_value_s2;
  logic read_s1_next;
  logic read_s2_next;
  logic rvalid_next;

  assign ar_accept = s_axil_arvalid && s_axil_arready;
  assign read_s1_next = ar_accept;
  assign read_s2_next = read_s1;
  assign rvalid_next = read_s2 || (s_axil_rvalid && !s_axil_rready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
      read_s2 <= 1'b0;
      s_axil_arready <= 1'b0;
      s_axil_rvalid <= 1'b0;
    end else begin
      read_s1 <= read_s1_next;
      read_s2 <= read_s2_next;
      s_axil_arready <= !read_s1_next && !read_s2_next && !rvalid_next;
      s_axil_rvalid <= rvalid_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_addr_s1 <= '0;
    end else if (ar_accept) begin
      read_addr_s1 <= s_axil_araddr;
    end
  end

  // Sample every register at the same edge as a write accepted with the read.
  assign read_reg_s1 = decode_addr(read_addr_s1[15:2]);

  always_comb begin
    global_value_s1 = '0;
    case (read_reg_s1.global_word)
      WORD_ID: global_value_s1 = ID_VALUE;
      WORD_CTRL: begin
        global_value_s1 = {23'd0, regs_core_gate_test, commit_pending, 3'd0, soft_reset_busy};
      end
      WORD_STATUS: begin
        global_value_s1 = {
          20'd0,
          llrbuf_regs_write_bank,
          sched_regs_in_flight,
          1'b0,
          sched_regs_slot_seen,
          late_sticky,
          soft_reset_busy
        };
      end
      WORD_IRQ_STATUS: global_value_s1 = 32'(irq_status);
      WORD_IRQ_ENABLE: global_value_s1 = 32'(irq_enable);
      WORD_CYCLE: global_value_s1 = sched_all_now;
      WORD_SLOT_START: global_value_s1 = sched_regs_slot_cycle;
      WORD_SLOT_COUNT: global_value_s1 = sched_regs_slot_count;
      WORD_RECORD_COUNT, WORD_DETECT_COUNT, WORD_LATE_COUNT, WORD_DECODE_COUNT: begin
        global_value_s1 = counters[read_reg_s1.global_word[1:0]];
      end
      default: begin
        if (read_reg_s1.global_word[4:2] == GROUP_OVERRUN) begin
          global_value_s1 = overrun_count[read_reg_s1.global_word[1:0]];
        end else if (read_reg_s1.global_word[4:2] == GROUP_INPUT_ERROR) begin
          global_value_s1 = input_error_count[read_reg_s1.global_word[1:0]];
        end else if (read_reg_s1.global_word[4:2] == GROUP_REJECT) begin
          global_value_s1 = reject_count[read_reg_s1.global_word[1:0]];
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_mapped_s2 <= 1'b0;
      read_global_s2 <= 1'b0;
      global_value_s2 <= '0;
    end else if (read_s1) begin
      read_mapped_s2 <= read_reg_s1.mapped;
      read_global_s2 <= read_reg_s1.is_global;
      global_value_s2 <= global_value_s1;
    end
  end

  // Shadow and active settings
  logic [31:0] settings_value_s2;

  tk_regs_settings u_settings (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .regs_settings_write          (write_carrier),
    .regs_settings_write_word     (write_reg.carrier_word),
    .regs_settings_write_data     (write_data),
    .regs_settings_swap           (swap),
    .regs_settings_read_s1        (read_s1),
    .regs_settings_read_carrier_s1(read_reg_s1.carrier),
    .regs_settings_read_active_s1 (read_reg_s1.active),
    .regs_settings_read_word_s1   (read_reg_s1.carrier_word),
    .settings_regs_read_data_s2   (settings_value_s2),
    .regs_all_cfg                 (regs_all_cfg),
    .settings_regs_shadow_enable  (shadow_enable),
    .settings_regs_shadow_window_base(shadow_window_base),
    .settings_regs_shadow_window_count(shadow_window_count),
    .sched_regs_cand_carrier      (sched_regs_cand_carrier),
    .sched_regs_cand_index        (sched_regs_cand_index),
    .regs_sched_cand              (regs_sched_cand),
    .regs_sched_attempt_count     (regs_sched_attempt_count)
  );

  // Select the read word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rdata <= '0;
      s_axil_rresp <= RESP_OKAY;
    end else if (read_s2) begin
      if (!read_mapped_s2) begin
        s_axil_rdata <= '0;
        s_axil_rresp <= RESP_SLVERR;
      end else if (read_global_s2) begin
        s_axil_rdata <= global_value_s2;
        s_axil_rresp <= RESP_OKAY;
      end else begin
        s_axil_rdata <= settings_value_s2;
        s_axil_rresp <= RESP_OKAY;
      end
    end
  end

  // Unused inputs and fields
  logic unused_axil;
  assign unused_axil = ^{s_axil_awprot, s_axil_arprot, s_axil_wstrb, read_addr_s1[1:0],
                         write_addr[1:0], read_reg_s1.writable};

endmodule
