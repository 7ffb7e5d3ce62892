// Turku-SCL carrier settings

module tk_regs_settings
  import tk_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic            [      CARRIERS-1:0] regs_settings_write,
  input  logic            [               6:0] regs_settings_write_word,
  input  logic            [              31:0] regs_settings_write_data,
  input  logic            [      CARRIERS-1:0] regs_settings_swap,
  input  logic                                 regs_settings_read_s1,
  input  logic            [     CARRIER_W-1:0] regs_settings_read_carrier_s1,
  input  logic                                 regs_settings_read_active_s1,
  input  logic            [               6:0] regs_settings_read_word_s1,
  output logic            [              31:0] settings_regs_read_data_s2,
  output tk_carrier_cfg_t [      CARRIERS-1:0] regs_all_cfg,
  output logic            [      CARRIERS-1:0] settings_regs_shadow_enable,
  output logic            [      CARRIERS-1:0][1:0] settings_regs_shadow_window_base,
  output logic            [      CARRIERS-1:0][2:0] settings_regs_shadow_window_count,
  input  logic            [     CARRIER_W-1:0] sched_regs_cand_carrier,
  input  logic            [        CAND_W-1:0] sched_regs_cand_index,
  output tk_cand_t                             regs_sched_cand,
  output logic            [      CARRIERS-1:0][7:0] regs_sched_attempt_count
);

  // Carrier word indices (offset from the carrier base / 4)
  localparam int CARRIER_WORD_W = 7;
  localparam int CAND_WORD_BASE = 64;
  localparam int RNTI_WORD_BASE = 8;
  localparam logic [CARRIER_WORD_W-1:0] WORD_MODE = 7'd0;
  localparam logic [CARRIER_WORD_W-1:0] WORD_WINDOW = 7'd1;
  localparam logic [CARRIER_WORD_W-1:0] WORD_DEADLINE = 7'd2;
  localparam logic [CARRIER_WORD_W-1:0] WORD_THRESHOLD = 7'd3;
  localparam logic [CARRIER_WORD_W-1:0] WORD_SIZES = 7'd4;
  localparam int COPIES = 2;

  // Stored candidate, reserved bits dropped
  typedef struct packed {
    logic valid;
    logic [RNTIS-1:0] rnti_mask;
    logic [SIZES-1:0] size_mask;
    logic [2:0] al_code;
    logic [CCE_W-1:0] first_cce;
  } cand_store_t;

  localparam int CAND_STORE_W = $bits(cand_store_t);

  // Stored settings, MODE kept as written
  typedef struct packed {
    logic enable;
    logic [1:0] mode;
    logic [1:0] list_log;
    logic early_term;
    logic [1:0] window_base;
    logic [2:0] window_count;
    logic [CYCLE_W-1:0] deadline_offset;
    logic [REL_W-1:0] threshold;
    logic [SIZES-1:0][7:0] sizes;
    logic [RNTIS-1:0] rnti_enable;
    logic [RNTIS-1:0][RNTI_W-1:0] rnti;
  } settings_t;

  // Read one word of a carrier's settings
  function automatic logic [31:0] carrier_word_value(
      input settings_t settings, input cand_store_t [CAND_MAX-1:0] cands,
      input logic [CARRIER_WORD_W-1:0] word);
    logic [31:0] value;
    logic [CARRIER_WORD_W-1:0] index;
    logic [CAND_STORE_W-1:0] cand_bits;
    cand_store_t cand;
    value = '0;
    cand_bits = '0;
    index = word - 7'(CAND_WORD_BASE);
    for (int i = 0; i < CAND_MAX; i++) begin
      cand_bits = cand_bits | (cands[i] & {CAND_STORE_W{index == 7'(i)}});
    end
    cand = cand_store_t'(cand_bits);
    if (word == WORD_MODE) begin
      value[0]   = settings.enable;
      value[2:1] = settings.mode;
      value[5:4] = settings.list_log;
      value[6]   = settings.early_term;
    end else if (word == WORD_WINDOW) begin
      value[1:0] = settings.window_base;
      value[4:2] = settings.window_count;
    end else if (word == WORD_DEADLINE) begin
      value = settings.deadline_offset;
    end else if (word == WORD_THRESHOLD) begin
      value[REL_W-1:0] = settings.threshold;
    end else if (word == WORD_SIZES) begin
      value = settings.sizes;
    end else if (word >= 7'(RNTI_WORD_BASE) && word < 7'(RNTI_WORD_BASE + RNTIS)) begin
      value[RNTI_W-1:0] = settings.rnti[word[2:0]];
      value[RNTI_W] = settings.rnti_enable[word[2:0]];
    end else if (word >= 7'(CAND_WORD_BASE)) begin
      value[6:0] = cand.first_cce;
      value[9:7] = cand.al_code;
      value[15:12] = cand.size_mask;
      value[23:16] = cand.rnti_mask;
      value[31] = cand.valid;
    end
    return value;
  endfunction

  // Shadow settings
  settings_t [CARRIERS-1:0] shadow_settings;
  settings_t [CARRIERS-1:0] active_settings;
  cand_store_t [CARRIERS-1:0][CAND_MAX-1:0] shadow_cands;
  cand_store_t [CARRIERS-1:0][CAND_MAX-1:0] active_cands;
  logic [CARRIER_WORD_W-1:0] write_cand_index;
  logic write_cand;

  assign write_cand_index = regs_settings_write_word - 7'(CAND_WORD_BASE);
  assign write_cand = regs_settings_write_word >= 7'(CAND_WORD_BASE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_settings <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (regs_settings_write[c] && regs_settings_write_word == WORD_MODE) begin
          shadow_settings[c].enable <= regs_settings_write_data[0];
          shadow_settings[c].mode <= regs_settings_write_data[2:1];
          shadow_settings[c].list_log <= regs_settings_write_data[5:4];
          shadow_settings[c].early_term <= regs_settings_write_data[6];
        end
        if (regs_settings_write[c] && regs_settings_write_word == WORD_WINDOW) begin
          shadow_settings[c].window_base  <= regs_settings_write_data[1:0];
          shadow_settings[c].window_count <= regs_settings_write_data[4:2];
        end
        if (regs_settings_write[c] && regs_settings_write_word == WORD_DEADLINE) begin
          shadow_settings[c].deadline_offset <= regs_settings_write_data;
        end
        if (regs_settings_write[c] && regs_settings_write_word == WORD_THRESHOLD) begin
          shadow_settings[c].threshold <= regs_settings_write_data[REL_W-1:0];
        end
        if (regs_settings_write[c] && regs_settings_write_word == WORD_SIZES) begin
          shadow_settings[c].sizes <= regs_settings_write_data;
        end
        for (int r = 0; r < RNTIS; r++) begin
          if (regs_settings_write[c] && regs_settings_write_word == 7'(RNTI_WORD_BASE + r)) begin
            shadow_settings[c].rnti[r] <= regs_settings_write_data[RNTI_W-1:0];
            shadow_settings[c].rnti_enable[r] <= regs_settings_write_data[RNTI_W];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_cands <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        for (int i = 0; i < CAND_MAX; i++) begin
          if (regs_settings_write[c] && write_cand && write_cand_index == 7'(i)) begin
            shadow_cands[c][i].first_cce <= regs_settings_write_data[6:0];
            shadow_cands[c][i].al_code <= regs_settings_write_data[9:7];
            shadow_cands[c][i].size_mask <= regs_settings_write_data[15:12];
            shadow_cands[c][i].rnti_mask <= regs_settings_write_data[23:16];
            shadow_cands[c][i].valid <= regs_settings_write_data[31];
          end
        end
      end
    end
  end

  // Keep the blind attempt count of each shadow table up to date, one candidate write at a time
  function automatic logic [2:0] cand_sizes(input logic valid, input logic [SIZES-1:0] mask);
    return valid ? 3'(mask[0]) + 3'(mask[1]) + 3'(mask[2]) + 3'(mask[3]) : 3'd0;
  endfunction

  logic [CARRIERS-1:0][7:0] shadow_blind_count;
  logic [CARRIERS-1:0][7:0] active_blind_count;
  logic [2:0] write_cand_sizes;

  assign write_cand_sizes = cand_sizes(regs_settings_write_data[31],
                                       regs_settings_write_data[15:12]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_blind_count <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (regs_settings_write[c] && write_cand && write_cand_index < 7'(CAND_MAX)) begin
          shadow_blind_count[c] <= shadow_blind_count[c] + 8'(write_cand_sizes)
              - 8'(cand_sizes(shadow_cands[c][write_cand_index[CAND_W-1:0]].valid,
                              shadow_cands[c][write_cand_index[CAND_W-1:0]].size_mask));
        end
      end
    end
  end

  // Copy shadow to active
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_settings <= '0;
      active_cands <= '0;
      active_blind_count <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (regs_settings_swap[c]) begin
          active_settings[c] <= shadow_settings[c];
          active_cands[c] <= shadow_cands[c];
          active_blind_count[c] <= shadow_blind_count[c];
        end
      end
    end
  end

  // Count the attempts of each active table, candidate 0 alone outside blind mode
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      if (regs_all_cfg[c].mode == MODE_BLIND) begin
        regs_sched_attempt_count[c] = active_blind_count[c];
      end else begin
        regs_sched_attempt_count[c] = 8'(active_cands[c][0].valid
                                         && active_cands[c][0].size_mask != '0);
      end
    end
  end

  // Active settings to the units
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      regs_all_cfg[c].enable = active_settings[c].enable;
      regs_all_cfg[c].mode = (active_settings[c].mode == 2'd3) ? MODE_BLIND :
          tk_mode_e'(active_settings[c].mode);
      regs_all_cfg[c].list_log = active_settings[c].list_log;
      regs_all_cfg[c].early_term = active_settings[c].early_term;
      regs_all_cfg[c].window_base = active_settings[c].window_base;
      regs_all_cfg[c].window_count = active_settings[c].window_count;
      regs_all_cfg[c].deadline_offset = active_settings[c].deadline_offset;
      regs_all_cfg[c].threshold = active_settings[c].threshold;
      regs_all_cfg[c].sizes = active_settings[c].sizes;
      regs_all_cfg[c].rnti_enable = active_settings[c].rnti_enable;
      regs_all_cfg[c].rnti = active_settings[c].rnti;
    end
  end

  // Shadow windows for the overlap check
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      settings_regs_shadow_enable[c] = shadow_settings[c].enable;
      settings_regs_shadow_window_base[c] = shadow_settings[c].window_base;
      settings_regs_shadow_window_count[c] = shadow_settings[c].window_count;
    end
  end

  // Decode the candidate read
  logic [CAND_MAX-1:0] cand_index_hot;
  logic [CARRIERS-1:0] cand_carrier_hot;

  always_comb begin
    for (int i = 0; i < CAND_MAX; i++) begin
      cand_index_hot[i] = sched_regs_cand_index == CAND_W'(i);
    end
    for (int c = 0; c < CARRIERS; c++) begin
      cand_carrier_hot[c] = sched_regs_cand_carrier == CARRIER_W'(c);
    end
  end

  // Select the candidate of every carrier, then the carrier
  // Both steps are AND-OR trees, so an index past the table reads 0.
  logic [CARRIERS-1:0][CAND_STORE_W-1:0] cand_by_carrier;
  logic [CAND_STORE_W-1:0] cand_picked;
  cand_store_t cand_read;

  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      cand_by_carrier[c] = '0;
      for (int i = 0; i < CAND_MAX; i++) begin
        cand_by_carrier[c] = cand_by_carrier[c] |
            (active_cands[c][i] & {CAND_STORE_W{cand_index_hot[i]}});
      end
    end
    cand_picked = '0;
    for (int c = 0; c < CARRIERS; c++) begin
      cand_picked = cand_picked | (cand_by_carrier[c] & {CAND_STORE_W{cand_carrier_hot[c]}});
    end
    cand_read = cand_store_t'(cand_picked);
  end

  always_comb begin
    regs_sched_cand = '0;
    regs_sched_cand.valid = cand_read.valid;
    regs_sched_cand.rnti_mask = cand_read.rnti_mask;
    regs_sched_cand.size_mask = cand_read.size_mask;
    regs_sched_cand.al_code = cand_read.al_code;
    regs_sched_cand.first_cce = cand_read.first_cce;
  end

  // Sample every copy's word at the read edge
  logic [CARRIERS-1:0][COPIES-1:0][31:0] word_value_s2;
  logic [CARRIER_W-1:0] read_carrier_s2;
  logic read_active_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_carrier_s2 <= '0;
      read_active_s2 <= 1'b0;
      word_value_s2 <= '0;
    end else if (regs_settings_read_s1) begin
      read_carrier_s2 <= regs_settings_read_carrier_s1;
      read_active_s2 <= regs_settings_read_active_s1;
      for (int c = 0; c < CARRIERS; c++) begin
        word_value_s2[c][0] <= carrier_word_value(
            shadow_settings[c], shadow_cands[c], regs_settings_read_word_s1);
        word_value_s2[c][1] <= carrier_word_value(
            active_settings[c], active_cands[c], regs_settings_read_word_s1);
      end
    end
  end

  assign settings_regs_read_data_s2 = word_value_s2[read_carrier_s2][read_active_s2];

endmodule
