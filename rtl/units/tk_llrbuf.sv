// Soft-bit buffer

module tk_llrbuf
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic llr_tvalid,
    output logic llr_tready,
    input logic [BEAT_W-1:0] llr_tdata,
    input logic [TUSER_W-1:0] llr_tuser,
    input logic llr_tlast,
    input tk_carrier_cfg_t [CARRIERS-1:0] regs_all_cfg,
    input logic regs_all_hold,
    output logic llrbuf_sched_trigger_valid,
    output logic [CARRIER_W-1:0] llrbuf_sched_trigger_carrier,
    output logic llrbuf_sched_trigger_bank,
    output logic [1:0] llrbuf_sched_trigger_window_base,
    output logic [2:0] llrbuf_sched_trigger_window_count,
    output logic llrbuf_sched_region_valid,
    output logic [CARRIER_W-1:0] llrbuf_sched_region_carrier,
    output logic [BANKS-1:0][QUARTERS*QUARTER_CCES-1:0] llrbuf_sched_complete,
    input logic sched_llrbuf_done_valid,
    input logic [CARRIER_W-1:0] sched_llrbuf_done_carrier,
    input logic sched_llrbuf_done_bank,
    output logic [CARRIERS-1:0] llrbuf_regs_overrun,
    output logic [CARRIERS-1:0][1:0] llrbuf_regs_input_error,
    output logic [CARRIERS-1:0] llrbuf_regs_write_bank,
    output logic [CARRIERS-1:0] llrbuf_regs_region_open,
    input logic rrec_llrbuf_rd_valid,
    input logic rrec_llrbuf_rd_bank,
    input logic [1:0] rrec_llrbuf_rd_quarter,
    input logic [QUARTER_ADDR_W-1:0] rrec_llrbuf_rd_addr,
    output logic [LANES-1:0][LLR_W-1:0] llrbuf_rrec_rd_data
);

  localparam int unsigned QuarterW = $clog2(QUARTERS);
  localparam int unsigned BeatPosW = $clog2(CCE_WORDS);
  localparam int unsigned SlotW = $clog2(QUARTER_CCES);
  localparam int unsigned Macros = BANKS * QUARTERS;
  localparam int unsigned MacroW = $clog2(Macros);
  localparam logic [BeatPosW-1:0] BeatLast = BeatPosW'(CCE_WORDS - 1);
  localparam logic signed [LLR_W-1:0] LaneMax = LLR_W'(CH_LLR_MAX);
  localparam logic signed [LLR_W-1:0] LaneMin = -LaneMax;

  // Accept beats
  logic beat_accept_s0;
  logic [CARRIER_W-1:0] beat_carrier_s0;
  logic [CCE_W-1:0] beat_cce_s0;

  assign llr_tready = rst_n & ~regs_all_hold;
  assign beat_accept_s0 = llr_tvalid & llr_tready;
  assign {beat_carrier_s0, beat_cce_s0} = llr_tuser;

  // Saturate lanes
  logic [LANES-1:0][LLR_W-1:0] beat_lanes_s0;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if ($signed(llr_tdata[lane*LLR_W+:LLR_W]) > LaneMax) begin
        beat_lanes_s0[lane] = LaneMax;
      end else if ($signed(llr_tdata[lane*LLR_W+:LLR_W]) < LaneMin) begin
        beat_lanes_s0[lane] = LaneMin;
      end else begin
        beat_lanes_s0[lane] = llr_tdata[lane*LLR_W+:LLR_W];
      end
    end
  end

  // Track beat position
  logic [TUSER_W-1:0] last_tag_q;
  logic [BeatPosW-1:0] beat_count_q;
  logic last_discarded_q;
  logic tag_change_s0;
  logic [BeatPosW-1:0] beat_pos_s0;
  logic cce_cut_s0;
  logic beat_discard_s0;

  assign tag_change_s0 = llr_tuser != last_tag_q;
  assign beat_pos_s0 = tag_change_s0 ? '0 : beat_count_q;

  // A CCE cut short while its carrier was discarding counts nothing, because
  // discarded beats never count errors.
  assign cce_cut_s0 = beat_accept_s0 & tag_change_s0 & (beat_count_q != '0) & ~last_discarded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_tag_q <= '0;
      beat_count_q <= '0;
      last_discarded_q <= 1'b0;
    end else if (flush) begin
      last_tag_q <= '0;
      beat_count_q <= '0;
      last_discarded_q <= 1'b0;
    end else if (beat_accept_s0) begin
      last_tag_q <= llr_tuser;
      beat_count_q <= (beat_pos_s0 == BeatLast) ? '0 : beat_pos_s0 + 1'b1;
      last_discarded_q <= beat_discard_s0;
    end
  end

  // Quarters of a window
  function automatic logic [QUARTERS-1:0] window_quarters(input logic [QuarterW-1:0] base,
                                                          input logic [QuarterW:0] count);
    logic [QUARTERS-1:0] quarters;
    for (int quarter = 0; quarter < QUARTERS; quarter++) begin
      quarters[quarter] = ({1'b0, QuarterW'(quarter)} >= {1'b0, base})
                        & ({1'b0, QuarterW'(quarter)} < {1'b0, base} + count);
    end
    return quarters;
  endfunction

  // Effective and latched windows
  logic [CARRIERS-1:0][QuarterW-1:0] window_base_q;
  logic [CARRIERS-1:0][QuarterW:0] window_count_q;
  logic [CARRIERS-1:0][BANKS-1:0][QuarterW-1:0] bank_base_q;
  logic [CARRIERS-1:0][BANKS-1:0][QuarterW:0] bank_count_q;

  // Check window
  logic beat_enable_s0;
  logic [QuarterW-1:0] beat_base_s0;
  logic [QuarterW:0] beat_count_limit_s0;
  logic [QuarterW-1:0] beat_offset_s0;
  logic [QuarterW:0] beat_quarter_sum_s0;
  logic [QuarterW-1:0] beat_quarter_s0;
  logic beat_in_window_s0;

  assign beat_enable_s0 = regs_all_cfg[beat_carrier_s0].enable;
  assign beat_base_s0 = window_base_q[beat_carrier_s0];
  assign beat_count_limit_s0 = window_count_q[beat_carrier_s0];
  assign beat_offset_s0 = beat_cce_s0[CCE_W-1-:QuarterW];
  assign beat_quarter_sum_s0 = {1'b0, beat_base_s0} + {1'b0, beat_offset_s0};
  assign beat_quarter_s0 = beat_quarter_sum_s0[QuarterW-1:0];

  // A window that runs past the last quarter ends there: the CCEs beyond it
  // are outside the window instead of wrapping into quarter 0.
  assign beat_in_window_s0 = beat_enable_s0
                           & ({1'b0, beat_offset_s0} < beat_count_limit_s0)
                           & ~beat_quarter_sum_s0[QuarterW];

  // Decide beat
  tk_own_e [CARRIERS-1:0][BANKS-1:0] own_q;
  logic [CARRIERS-1:0] write_bank_q;
  logic [CARRIERS-1:0] discarding_q;
  logic beat_bank_s0;
  logic done_hit_s0;
  logic bank_searched_s0;
  logic beat_error_s0;
  logic beat_overrun_s0;
  logic beat_write_s0;
  logic beat_trigger_s0;
  logic beat_first_s0;

  assign beat_bank_s0 = write_bank_q[beat_carrier_s0];
  assign beat_discard_s0 = discarding_q[beat_carrier_s0];

  // A list-done for the write bank in the same cycle frees it for this beat.
  assign done_hit_s0 = sched_llrbuf_done_valid
                     & (sched_llrbuf_done_carrier == beat_carrier_s0)
                     & (sched_llrbuf_done_bank == beat_bank_s0);
  assign bank_searched_s0 = (own_q[beat_carrier_s0][beat_bank_s0] == OWN_SEARCH) & ~done_hit_s0;

  assign beat_error_s0 = beat_accept_s0 & ~beat_discard_s0 & ~beat_in_window_s0;
  assign beat_overrun_s0 = beat_accept_s0 & ~beat_discard_s0 & beat_in_window_s0 & bank_searched_s0;
  assign beat_write_s0 = beat_accept_s0 & ~beat_discard_s0 & beat_in_window_s0 & ~bank_searched_s0;
  assign beat_trigger_s0 = beat_write_s0 & llr_tlast;

  // The first written beat of a region finds its bank FREE, or in SEARCH and freed this cycle.
  assign beat_first_s0 = beat_write_s0 & (own_q[beat_carrier_s0][beat_bank_s0] != OWN_WRITE);

  // Abandon the region of a disabled carrier
  // A carrier disabled while its write bank is in WRITE gets no more beats and no trigger, so
  // the bank is freed with its complete flags. Freeing waits a cycle so that the flag of the
  // last beat written before the swap is set before it is cleared.
  logic [CARRIERS-1:0] disabled_q;
  logic [CARRIERS-1:0][BANKS-1:0] bank_abandon;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disabled_q <= '0;
    end else begin
      for (int carrier = 0; carrier < CARRIERS; carrier++) begin
        disabled_q[carrier] <= ~regs_all_cfg[carrier].enable;
      end
    end
  end

  always_comb begin
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_abandon[carrier][bank] = disabled_q[carrier]
                                    & ~regs_all_cfg[carrier].enable
                                    & (own_q[carrier][bank] == OWN_WRITE);
      end
    end
  end

  // Update ownership
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q <= {(CARRIERS * BANKS) {OWN_FREE}};
    end else if (flush) begin
      own_q <= {(CARRIERS * BANKS) {OWN_FREE}};
    end else begin
      for (int carrier = 0; carrier < CARRIERS; carrier++) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          if (beat_write_s0
              && beat_carrier_s0 == CARRIER_W'(carrier)
              && beat_bank_s0 == bank[0]) begin
            own_q[carrier][bank] <= llr_tlast ? OWN_SEARCH : OWN_WRITE;
          end else if (sched_llrbuf_done_valid
                       && sched_llrbuf_done_carrier == CARRIER_W'(carrier)
                       && sched_llrbuf_done_bank == bank[0]) begin
            own_q[carrier][bank] <= OWN_FREE;
          end else if (bank_abandon[carrier][bank]) begin
            own_q[carrier][bank] <= OWN_FREE;
          end
        end
      end
    end
  end

  // Flip write bank and end discarding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_bank_q <= '0;
      discarding_q <= '0;
    end else if (flush) begin
      write_bank_q <= '0;
      discarding_q <= '1;
    end else begin
      if (beat_trigger_s0) begin
        write_bank_q[beat_carrier_s0] <= ~beat_bank_s0;
      end
      if (beat_accept_s0 && beat_discard_s0 && llr_tlast) begin
        discarding_q[beat_carrier_s0] <= 1'b0;
      end
    end
  end

  assign llrbuf_regs_write_bank = write_bank_q;

  // Latch the region's window at its first beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_base_q  <= '0;
      bank_count_q <= '0;
    end else if (beat_first_s0) begin
      bank_base_q[beat_carrier_s0][beat_bank_s0]  <= window_base_q[beat_carrier_s0];
      bank_count_q[beat_carrier_s0][beat_bank_s0] <= window_count_q[beat_carrier_s0];
    end
  end

  // Mark quarters held by a bank in WRITE or SEARCH
  logic [CARRIERS-1:0][BANKS-1:0][QUARTERS-1:0] bank_quarters;
  logic [CARRIERS-1:0][QUARTERS-1:0] window_quarters_q;
  logic [QUARTERS-1:0] busy_quarters;

  always_comb begin
    busy_quarters = '0;
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      window_quarters_q[carrier] = window_quarters(window_base_q[carrier], window_count_q[carrier]);
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_quarters[carrier][bank] =
            window_quarters(bank_base_q[carrier][bank], bank_count_q[carrier][bank]);
        if (own_q[carrier][bank] != OWN_FREE) begin
          busy_quarters = busy_quarters | bank_quarters[carrier][bank];
        end
      end
    end
  end

  // Follow the active window at a region boundary
  // A disabled carrier gives up its quarters, so that a carrier enabled later with another
  // window cannot write into quarters that a neighbour took over meanwhile. A carrier also
  // takes no quarter that is still in another carrier's effective window, because that
  // carrier may be waiting for its own move and would keep writing there.
  logic [CARRIERS-1:0][QuarterW-1:0] target_base;
  logic [CARRIERS-1:0][QuarterW:0] target_count;
  logic [CARRIERS-1:0][QUARTERS-1:0] target_quarters;
  logic [CARRIERS-1:0][QUARTERS-1:0] other_quarters;
  logic [CARRIERS-1:0][QUARTERS-1:0] moved_quarters;
  logic [CARRIERS-1:0] window_writing;
  logic [CARRIERS-1:0] window_take;

  always_comb begin
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      if (regs_all_cfg[carrier].enable) begin
        target_base[carrier]  = regs_all_cfg[carrier].window_base;
        target_count[carrier] = regs_all_cfg[carrier].window_count;
      end else begin
        target_base[carrier]  = '0;
        target_count[carrier] = '0;
      end
      target_quarters[carrier] = window_quarters(target_base[carrier], target_count[carrier]);
      moved_quarters[carrier]  = target_quarters[carrier] ^ window_quarters_q[carrier];
      other_quarters[carrier]  = '0;
      for (int other = 0; other < CARRIERS; other++) begin
        if (other != carrier) begin
          other_quarters[carrier] = other_quarters[carrier] | window_quarters_q[other];
        end
      end
      window_writing[carrier] = (own_q[carrier][write_bank_q[carrier]] == OWN_WRITE)
                              | (beat_write_s0 & (beat_carrier_s0 == CARRIER_W'(carrier)));
      window_take[carrier] = ({target_base[carrier], target_count[carrier]}
                              != {window_base_q[carrier], window_count_q[carrier]})
                           & ~window_writing[carrier]
                           & ((moved_quarters[carrier] & busy_quarters) == '0)
                           & ((target_quarters[carrier] & other_quarters[carrier]) == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_base_q  <= '0;
      window_count_q <= '0;
    end else begin
      for (int carrier = 0; carrier < CARRIERS; carrier++) begin
        if (window_take[carrier]) begin
          window_base_q[carrier]  <= target_base[carrier];
          window_count_q[carrier] <= target_count[carrier];
        end
      end
    end
  end

  // Form word address
  logic [SlotW-1:0] beat_slot_s0;
  logic [QUARTER_ADDR_W-1:0] beat_addr_s0;

  assign beat_slot_s0 = beat_cce_s0[SlotW-1:0];
  assign beat_addr_s0 = {beat_slot_s0, 3'b000}
                      - QUARTER_ADDR_W'(beat_slot_s0)
                      + QUARTER_ADDR_W'(beat_pos_s0);

  // Follow whether every beat of the current CCE was written
  // A beat with llr_tlast ends the region, so a CCE that runs on past it is never complete.
  logic cce_whole_q;
  logic beat_complete_s0;

  assign beat_complete_s0 = beat_write_s0 & (beat_pos_s0 == BeatLast) & cce_whole_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cce_whole_q <= 1'b0;
    end else if (flush) begin
      cce_whole_q <= 1'b0;
    end else if (beat_accept_s0) begin
      cce_whole_q <= beat_write_s0 & ~llr_tlast & ((beat_pos_s0 == '0) | cce_whole_q);
    end
  end

  // Register write and events
  logic write_valid_s1;
  logic write_bank_s1;
  logic [QuarterW-1:0] write_quarter_s1;
  logic [QUARTER_ADDR_W-1:0] write_addr_s1;
  logic [SlotW-1:0] write_slot_s1;
  logic write_opens_s1;
  logic write_completes_s1;
  logic trigger_valid_s1;
  logic [CARRIER_W-1:0] trigger_carrier_s1;
  logic trigger_bank_s1;
  logic [LANES-1:0][LLR_W-1:0] write_data_s1;
  logic [CARRIERS-1:0] beat_error_hot_s0;
  logic [CARRIERS-1:0] cce_cut_hot_s0;
  logic [CARRIERS-1:0] beat_overrun_hot_s0;
  logic [CARRIERS-1:0][1:0] input_error_count_s0;

  assign beat_error_hot_s0 = beat_error_s0 ? CARRIERS'(1) << beat_carrier_s0 : '0;
  assign cce_cut_hot_s0 = cce_cut_s0 ? CARRIERS'(1) << last_tag_q[TUSER_W-1-:CARRIER_W] : '0;
  assign beat_overrun_hot_s0 = beat_overrun_s0 ? CARRIERS'(1) << beat_carrier_s0 : '0;

  // Count both errors when a cut CCE and a bad new beat hit the same carrier
  always_comb begin
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      input_error_count_s0[carrier] = {1'b0, beat_error_hot_s0[carrier]}
                                    + {1'b0, cce_cut_hot_s0[carrier]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s1 <= 1'b0;
      write_bank_s1 <= 1'b0;
      write_quarter_s1 <= '0;
      write_addr_s1 <= '0;
      write_slot_s1 <= '0;
      write_opens_s1 <= 1'b0;
      write_completes_s1 <= 1'b0;
      trigger_valid_s1 <= 1'b0;
      trigger_carrier_s1 <= '0;
      trigger_bank_s1 <= 1'b0;
      llrbuf_sched_region_valid <= 1'b0;
      llrbuf_sched_region_carrier <= '0;
      llrbuf_regs_overrun <= '0;
      llrbuf_regs_input_error <= '0;
    end else if (flush) begin
      write_valid_s1 <= 1'b0;
      trigger_valid_s1 <= 1'b0;
      llrbuf_sched_region_valid <= 1'b0;
      llrbuf_regs_overrun <= '0;
      llrbuf_regs_input_error <= '0;
    end else begin
      write_valid_s1 <= beat_write_s0;
      if (beat_accept_s0) begin
        write_bank_s1 <= beat_bank_s0;
        write_quarter_s1 <= beat_quarter_s0;
        write_addr_s1 <= beat_addr_s0;
        write_slot_s1 <= beat_slot_s0;
        write_opens_s1 <= beat_pos_s0 == '0;
        write_completes_s1 <= beat_complete_s0;
      end
      trigger_valid_s1 <= beat_trigger_s0;
      if (beat_trigger_s0) begin
        trigger_carrier_s1 <= beat_carrier_s0;
        trigger_bank_s1 <= beat_bank_s0;
      end
      llrbuf_sched_region_valid <= beat_first_s0;
      if (beat_first_s0) begin
        llrbuf_sched_region_carrier <= beat_carrier_s0;
      end
      llrbuf_regs_overrun <= beat_overrun_hot_s0;
      llrbuf_regs_input_error <= input_error_count_s0;
    end
  end

  // Present the trigger with the region's window
  // The trigger leaves a cycle after the region pulse even for a one-beat region, so a swap
  // taken with the region pulse is never held by the scheduler's expansion.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llrbuf_sched_trigger_valid <= 1'b0;
      llrbuf_sched_trigger_carrier <= '0;
      llrbuf_sched_trigger_bank <= 1'b0;
      llrbuf_sched_trigger_window_base <= '0;
      llrbuf_sched_trigger_window_count <= '0;
    end else if (flush) begin
      llrbuf_sched_trigger_valid <= 1'b0;
    end else begin
      llrbuf_sched_trigger_valid <= trigger_valid_s1;
      if (trigger_valid_s1) begin
        llrbuf_sched_trigger_carrier <= trigger_carrier_s1;
        llrbuf_sched_trigger_bank <= trigger_bank_s1;
        llrbuf_sched_trigger_window_base <= bank_base_q[trigger_carrier_s1][trigger_bank_s1];
        llrbuf_sched_trigger_window_count <= bank_count_q[trigger_carrier_s1][trigger_bank_s1];
      end
    end
  end

  // Hold the region open up to its trigger
  // A disabled carrier drops every beat, so its region never ends and must not hold the swap.
  // The region pulse itself opens the region, so the hold starts in the cycle after the first
  // beat, and tk_regs lets only a swap due at a slot start in that same cycle pass.
  logic [CARRIERS-1:0] region_start;
  logic [CARRIERS-1:0] region_trigger;
  logic [CARRIERS-1:0] region_open_q;

  always_comb begin
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      region_start[carrier] = llrbuf_sched_region_valid
                            & (llrbuf_sched_region_carrier == CARRIER_W'(carrier));
      region_trigger[carrier] = llrbuf_sched_trigger_valid
                              & (llrbuf_sched_trigger_carrier == CARRIER_W'(carrier));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_open_q <= '0;
    end else if (flush) begin
      region_open_q <= '0;
    end else begin
      for (int carrier = 0; carrier < CARRIERS; carrier++) begin
        region_open_q[carrier] <= region_start[carrier]
                                | (region_open_q[carrier]
                                   & ~region_trigger[carrier]
                                   & regs_all_cfg[carrier].enable);
      end
    end
  end

  assign llrbuf_regs_region_open = region_open_q | region_start;

  // Complete flags
  // Flags follow the written beats a cycle late, which is still before the trigger.
  logic [BANKS-1:0][QUARTERS-1:0] done_quarters;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      done_quarters[bank] = '0;
      if (sched_llrbuf_done_valid && sched_llrbuf_done_bank == bank[0]) begin
        done_quarters[bank] = bank_quarters[sched_llrbuf_done_carrier][bank];
      end
      for (int carrier = 0; carrier < CARRIERS; carrier++) begin
        if (bank_abandon[carrier][bank]) begin
          done_quarters[bank] = done_quarters[bank] | bank_quarters[carrier][bank];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llrbuf_sched_complete <= '0;
    end else if (flush) begin
      llrbuf_sched_complete <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int quarter = 0; quarter < QUARTERS; quarter++) begin
          for (int slot = 0; slot < QUARTER_CCES; slot++) begin
            if (write_valid_s1
                && write_bank_s1 == bank[0]
                && write_quarter_s1 == QuarterW'(quarter)
                && write_slot_s1 == SlotW'(slot)
                && (write_opens_s1 || write_completes_s1)) begin
              llrbuf_sched_complete[bank][quarter*QUARTER_CCES+slot] <= write_completes_s1;
            end else if (done_quarters[bank][quarter]) begin
              llrbuf_sched_complete[bank][quarter*QUARTER_CCES+slot] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Capture every accepted beat, because only write_valid_s1 decides whether it is written
  always_ff @(posedge clk) begin
    if (beat_accept_s0) begin
      write_data_s1 <= beat_lanes_s0;
    end
  end

  // Register read select
  logic [MacroW-1:0] read_macro_s0;
  logic [MacroW-1:0] read_macro_s1;

  assign read_macro_s0 = {rrec_llrbuf_rd_bank, rrec_llrbuf_rd_quarter};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_macro_s1 <= '0;
    end else if (rrec_llrbuf_rd_valid) begin
      read_macro_s1 <= read_macro_s0;
    end
  end

  // Place soft-bit macros
  logic [MacroW-1:0] write_macro_s1;
  logic [BEAT_W-1:0] macro_rdata[Macros];

  assign write_macro_s1 = {write_bank_s1, write_quarter_s1};

  for (genvar macro = 0; macro < Macros; macro++) begin : g_macro
    logic write_hit;
    logic read_hit;

    // The write wins a clash with a read; the scheduler never lets one happen.
    assign write_hit = write_valid_s1 & (write_macro_s1 == MacroW'(macro));
    assign read_hit  = rrec_llrbuf_rd_valid & (read_macro_s0 == MacroW'(macro));

    tk_ram_sp #(
        .WIDTH(BEAT_W),
        .DEPTH(QUARTER_WORDS)
    ) u_ram (
        .clk(clk),
        .en(write_hit | read_hit),
        .we(write_hit),
        .addr(write_hit ? write_addr_s1 : rrec_llrbuf_rd_addr),
        .wdata(write_data_s1),
        .rdata(macro_rdata[macro])
    );
  end

  assign llrbuf_rrec_rd_data = macro_rdata[read_macro_s1];

  // Mark unused settings
  logic unused_cfg;

  assign unused_cfg = ^regs_all_cfg;

endmodule : tk_llrbuf
