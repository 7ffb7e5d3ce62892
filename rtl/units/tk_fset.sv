// Frozen-set generator and cache

module tk_fset
  import tk_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     flush,
    input  logic                                     sched_fset_pred_valid,
    output logic                                     fset_sched_pred_ready,
    input  tk_set_key_t                              sched_fset_pred_key,
    output logic                                     fset_sched_pred_valid,
    output logic        [           3:0]             fset_sched_pred_code_log,
    output tk_rm_e                                   fset_sched_pred_rm,
    output logic        [ LIST_LOGS-1:0][COST_W-1:0] fset_sched_pred_cycles,
    output logic        [           1:0]             fset_sched_pred_entry,
    output logic                                     fset_sched_pred_pinned,
    input  logic                                     sched_fset_unpin_valid,
    input  logic        [           1:0]             sched_fset_unpin_entry,
    input  logic                                     sched_fset_load_valid,
    output logic                                     fset_sched_load_ready,
    input  logic                                     sched_fset_load_core,
    input  tk_set_key_t                              sched_fset_load_key,
    input  logic        [           1:0]             sched_fset_load_entry,
    input  logic                                     sched_fset_load_pinned,
    output logic        [           1:0]             fset_core_wr_valid,
    output logic        [SET_ADDR_W-1:0]             fset_core_wr_addr,
    output logic        [          63:0]             fset_core_wr_data,
    output logic                                     fset_sched_load_done
);

  localparam int unsigned ENTRIES = 4;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned PIN_W = 8;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORD_INDEX_W = SET_ADDR_W;
  localparam int unsigned RAM_DEPTH = ENTRIES << WORD_INDEX_W;
  localparam int unsigned CORES = 2;
  localparam logic [WORD_INDEX_W-1:0] LAST_WORD = WORD_INDEX_W'(SET_WORDS - 1);

  typedef enum logic [2:0] {
    PRED_IDLE,
    PRED_LOOKUP,
    PRED_QUEUE,
    PRED_BUILD,
    PRED_STORE
  } pred_state_e;

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_START,
    LOAD_BUILD,
    LOAD_COPY,
    LOAD_FINISH
  } load_state_e;

  // Cache entries
  logic        [             ENTRIES-1:0]                            entry_valid_q;
  tk_set_key_t [             ENTRIES-1:0]                            entry_key_q;
  logic        [             ENTRIES-1:0][          3:0]             entry_code_log_q;
  tk_rm_e      [             ENTRIES-1:0]                            entry_rm_q;
  logic        [             ENTRIES-1:0][LIST_LOGS-1:0][COST_W-1:0] entry_cycles_q;
  logic        [             ENTRIES-1:0][    PIN_W-1:0]             pin_count_q;
  logic        [             ENTRIES-1:0][  ENTRY_W-1:0]             age_q;
  logic        [             ENTRIES-1:0]                            unpin_hot_q;

  // Prediction requests
  pred_state_e                                                       pred_state_q;
  tk_set_key_t                                                       pred_key_q;
  logic        [             ENTRY_W-1:0]                            victim_q;
  logic                                                              store_q;
  logic        [        WORD_INDEX_W-1:0]                            store_word_q;
  logic        [        WORD_INDEX_W-1:0]                            store_next_q;

  // Prediction answer
  logic                                                              answer_valid_q;
  logic        [                     3:0]                            answer_code_log_q;
  tk_rm_e                                                            answer_rm_q;
  logic        [           LIST_LOGS-1:0][   COST_W-1:0]             answer_cycles_q;
  logic        [             ENTRY_W-1:0]                            answer_entry_q;
  logic                                                              answer_pinned_q;

  // Loads
  load_state_e                                                       load_state_q;
  logic                                                              load_core_q;
  tk_set_key_t                                                       load_key_q;
  logic        [             ENTRY_W-1:0]                            load_entry_q;
  logic                                                              load_pinned_q;
  logic                                                              load_busy_q;
  logic        [        WORD_INDEX_W-1:0]                            load_word_q;

  // Copy pipeline
  logic                                                              copy_valid_c1;
  logic                                                              copy_last_c1;
  logic                                                              copy_ram_c1;
  logic        [        WORD_INDEX_W-1:0]                            copy_index_c1;
  logic        [               CORES-1:0]                            write_valid_c2;
  logic        [        WORD_INDEX_W-1:0]                            write_index_c2;
  logic        [              WORD_W-1:0]                            write_word_c2;
  logic                                                              load_done_c2;

  logic                                                              pred_accept;
  logic                                                              load_accept;
  logic                                                              load_start;
  logic                                                              load_engine_busy;
  logic                                                              pred_start;
  logic                                                              pred_abort;
  logic        [             ENTRIES-1:0]                            hit_vector;
  logic        [             ENTRIES-1:0]                            hit_hot;
  logic                                                              hit;
  logic        [             ENTRY_W-1:0]                            hit_entry;
  logic        [             ENTRIES-1:0]                            free_vector;
  logic                                                              victim_found;
  logic        [             ENTRY_W-1:0]                            victim_entry;
  logic                                                              answer_hit;
  logic                                                              answer_uncached;
  logic                                                              store_write;
  logic        [        WORD_INDEX_W-1:0]                            store_select;
  logic                                                              store_step;
  logic                                                              store_finish;
  logic                                                              touch_valid;
  logic        [             ENTRY_W-1:0]                            touch_age;
  logic        [             ENTRIES-1:0]                            pin_add;
  logic        [             ENTRIES-1:0]                            pin_drop_load;
  logic                                                              copy_valid_c0;
  logic                                                              copy_ram_c0;
  logic        [        WORD_INDEX_W-1:0]                            copy_index_c0;

  logic                                                              engine_start;
  logic                                                              engine_stop;
  tk_set_key_t                                                       engine_key;
  logic                                                              engine_header_valid;
  logic        [                     3:0]                            engine_code_log;
  tk_rm_e                                                            engine_rm;
  logic        [           LIST_LOGS-1:0][   COST_W-1:0]             engine_cycles;
  logic                                                              engine_image_valid;
  logic        [        WORD_INDEX_W-1:0]                            engine_word_index;
  logic        [              WORD_W-1:0]                            engine_word;

  logic                                                              ram_read;
  logic                                                              ram_enable;
  logic        [ENTRY_W+WORD_INDEX_W-1:0]                            ram_address;
  logic        [              WORD_W-1:0]                            ram_read_data;

  assign fset_sched_pred_ready = pred_state_q == PRED_IDLE;

  // Take the next load in the done cycle of the last one
  assign fset_sched_load_ready = load_state_q == LOAD_IDLE || load_done_c2;
  assign pred_accept = sched_fset_pred_valid && fset_sched_pred_ready;
  assign load_accept = sched_fset_load_valid && fset_sched_load_ready;
  assign load_start = load_state_q == LOAD_START;
  assign load_engine_busy = load_busy_q;

  // Look up the key
  always_comb begin
    logic above;
    hit_entry = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      hit_vector[entry] = entry_valid_q[entry] && entry_key_q[entry] == pred_key_q;
      if (hit_vector[entry]) begin
        hit_entry = ENTRY_W'(entry);
      end
    end
    hit   = |hit_vector;

    above = 1'b0;
    for (int unsigned rank = 0; rank < ENTRIES; rank++) begin
      hit_hot[ENTRIES-1-rank] = hit_vector[ENTRIES-1-rank] && !above;
      above = above || hit_vector[ENTRIES-1-rank];
    end
  end

  // Choose the least recently used unpinned entry
  always_comb begin
    victim_entry = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      free_vector[entry] = pin_count_q[entry] == '0
                           || (unpin_hot_q[entry] && pin_count_q[entry] == PIN_W'(1));
    end
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      logic older;
      older = 1'b0;
      for (int unsigned other = 0; other < ENTRIES; other++) begin
        if (free_vector[other] && age_q[other] > age_q[entry]) begin
          older = 1'b1;
        end
      end
      if (free_vector[entry] && !older) begin
        victim_entry = ENTRY_W'(entry);
      end
    end
    victim_found = |free_vector;
  end

  // Give the walk engine to loads first
  // A generating load takes the engine from a prediction, which starts again
  // from its key once the load is done. The set is answered as pinned only after
  // it is written, so that a pinned load always completes in SET_LOAD_CYCLES.
  assign pred_start = pred_state_q == PRED_QUEUE && !load_engine_busy;
  assign pred_abort = load_start && (pred_state_q == PRED_BUILD || pred_state_q == PRED_STORE);
  assign engine_start = load_start || pred_start;
  assign engine_key = load_start ? load_key_q : pred_key_q;
  assign answer_hit = pred_state_q == PRED_LOOKUP && hit;
  assign answer_uncached = pred_state_q == PRED_BUILD && !pred_abort && !store_q
                           && engine_header_valid;
  assign engine_stop = answer_uncached;

  // Write the finished set into its entry when no load reads
  // The engine word arrives a cycle after its index, so the store selects the
  // word that it will write next. An abort comes only from a generating load,
  // which owns the index, so store_step leaves it out.
  assign store_write = pred_state_q == PRED_STORE && !pred_abort && !ram_read;
  assign store_step = pred_state_q == PRED_STORE && !ram_read;
  assign store_finish = store_write && store_word_q == LAST_WORD;
  assign store_select = store_step ? store_next_q : store_word_q;
  assign engine_word_index = load_engine_busy ? load_word_q : store_select;
  assign touch_valid = answer_hit || store_finish;

  // Decode the pin changes of each entry
  // pin_add is also the one-hot form of the touched entry.
  always_comb begin
    touch_age = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      pin_add[entry] = (answer_hit && hit_hot[entry])
                       || (store_finish && victim_q == ENTRY_W'(entry));
      pin_drop_load[entry] = load_done_c2 && load_pinned_q && load_entry_q == ENTRY_W'(entry);
      touch_age = touch_age | (pin_add[entry] ? age_q[entry] : '0);
    end
  end

  // Register unpin requests
  // An unpin reaches pin_count_q a cycle late, so that the request from the
  // scheduler ends at a flop. The victim choice counts the pending unpin, which
  // keeps every answer as it was.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpin_hot_q <= '0;
    end else if (flush) begin
      unpin_hot_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        unpin_hot_q[entry] <= sched_fset_unpin_valid && sched_fset_unpin_entry == ENTRY_W'(entry);
      end
    end
  end

  // Prediction control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_state_q <= PRED_IDLE;
      pred_key_q <= '0;
      victim_q <= '0;
      store_q <= 1'b0;
      store_word_q <= '0;
      store_next_q <= WORD_INDEX_W'(1);
    end else if (flush) begin
      pred_state_q <= PRED_IDLE;
      store_q <= 1'b0;
      store_word_q <= '0;
      store_next_q <= WORD_INDEX_W'(1);
    end else begin
      case (pred_state_q)
        PRED_IDLE: begin
          if (pred_accept) begin
            pred_key_q   <= sched_fset_pred_key;
            pred_state_q <= PRED_LOOKUP;
          end
        end
        PRED_LOOKUP: begin
          if (hit) begin
            pred_state_q <= PRED_IDLE;
          end else begin
            victim_q <= victim_entry;
            store_q <= victim_found;
            pred_state_q <= PRED_QUEUE;
          end
        end
        PRED_QUEUE: begin
          if (pred_start) begin
            store_word_q <= '0;
            store_next_q <= WORD_INDEX_W'(1);
            pred_state_q <= PRED_BUILD;
          end
        end
        PRED_BUILD: begin
          if (pred_abort) begin
            pred_state_q <= PRED_QUEUE;
          end else if (answer_uncached) begin
            pred_state_q <= PRED_IDLE;
          end else if (store_q && engine_image_valid) begin
            store_word_q <= '0;
            store_next_q <= WORD_INDEX_W'(1);
            pred_state_q <= PRED_STORE;
          end
        end
        PRED_STORE: begin
          if (pred_abort) begin
            pred_state_q <= PRED_QUEUE;
          end else if (store_write) begin
            store_word_q <= store_next_q;
            store_next_q <= store_next_q + 1'b1;
            if (store_finish) begin
              pred_state_q <= PRED_IDLE;
            end
          end
        end
        default: begin
          pred_state_q <= PRED_IDLE;
        end
      endcase
    end
  end

  // Register the prediction answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
      answer_code_log_q <= '0;
      answer_rm_q <= RM_REPEAT;
      answer_cycles_q <= '0;
      answer_entry_q <= '0;
      answer_pinned_q <= 1'b0;
    end else if (flush) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= answer_hit || answer_uncached || store_finish;
      if (answer_hit) begin
        answer_code_log_q <= entry_code_log_q[hit_entry];
        answer_rm_q <= entry_rm_q[hit_entry];
        answer_cycles_q <= entry_cycles_q[hit_entry];
        answer_entry_q <= hit_entry;
        answer_pinned_q <= 1'b1;
      end else if (answer_uncached || store_finish) begin
        answer_code_log_q <= engine_code_log;
        answer_rm_q <= engine_rm;
        answer_cycles_q <= engine_cycles;
        answer_entry_q <= store_finish ? victim_q : '0;
        answer_pinned_q <= store_finish;
      end
    end
  end

  // Entry contents, pins and age
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_key_q <= '0;
      entry_code_log_q <= '0;
      entry_rm_q <= {ENTRIES{RM_REPEAT}};
      entry_cycles_q <= '0;
      pin_count_q <= '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        age_q[entry] <= ENTRY_W'(ENTRIES - 1 - entry);
      end
    end else if (flush) begin
      entry_valid_q <= '0;
      pin_count_q   <= '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        age_q[entry] <= ENTRY_W'(ENTRIES - 1 - entry);
      end
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        // Select a precomputed count, so that the late changes only steer a mux
        case ({
          pin_add[entry], unpin_hot_q[entry], pin_drop_load[entry]
        })
          3'b100: pin_count_q[entry] <= pin_count_q[entry] + PIN_W'(1);
          3'b001, 3'b010, 3'b111: pin_count_q[entry] <= pin_count_q[entry] - PIN_W'(1);
          3'b011: pin_count_q[entry] <= pin_count_q[entry] - PIN_W'(2);
          default: begin
          end
        endcase
        if (pred_state_q == PRED_LOOKUP && !hit && victim_found
            && victim_entry == ENTRY_W'(entry)) begin
          entry_valid_q[entry] <= 1'b0;
        end
        if (store_finish && victim_q == ENTRY_W'(entry)) begin
          entry_valid_q[entry] <= 1'b1;
          entry_key_q[entry] <= pred_key_q;
          entry_code_log_q[entry] <= engine_code_log;
          entry_rm_q[entry] <= engine_rm;
          entry_cycles_q[entry] <= engine_cycles;
        end
        if (pin_add[entry]) begin
          age_q[entry] <= '0;
        end else if (touch_valid && age_q[entry] < touch_age) begin
          age_q[entry] <= age_q[entry] + 1'b1;
        end
      end
    end
  end

  // Load control
  // load_busy_q keeps the engine claim of a generating load in a register,
  // because the image word index depends on it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state_q  <= LOAD_IDLE;
      load_core_q   <= 1'b0;
      load_key_q    <= '0;
      load_entry_q  <= '0;
      load_pinned_q <= 1'b0;
      load_busy_q   <= 1'b0;
      load_word_q   <= '0;
    end else if (flush) begin
      load_state_q  <= LOAD_IDLE;
      load_pinned_q <= 1'b0;
      load_busy_q   <= 1'b0;
      load_word_q   <= '0;
    end else if (load_accept) begin
      load_core_q   <= sched_fset_load_core;
      load_key_q    <= sched_fset_load_key;
      load_entry_q  <= sched_fset_load_entry;
      load_pinned_q <= sched_fset_load_pinned;
      load_busy_q   <= !sched_fset_load_pinned;
      load_word_q   <= '0;
      load_state_q  <= sched_fset_load_pinned ? LOAD_COPY : LOAD_START;
    end else begin
      case (load_state_q)
        LOAD_START: begin
          load_state_q <= LOAD_BUILD;
        end
        LOAD_BUILD: begin
          if (engine_image_valid) begin
            load_state_q <= LOAD_COPY;
          end
        end
        LOAD_COPY: begin
          load_word_q <= load_word_q + 1'b1;
          if (load_word_q == LAST_WORD) begin
            load_state_q <= LOAD_FINISH;
          end
        end
        LOAD_FINISH: begin
          if (load_done_c2) begin
            load_state_q <= LOAD_IDLE;
            load_busy_q  <= 1'b0;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Issue one image word per cycle
  assign copy_valid_c0 = load_state_q == LOAD_COPY;
  assign copy_ram_c0 = load_pinned_q;
  assign copy_index_c0 = load_word_q;

  assign ram_read = copy_valid_c0 && copy_ram_c0;
  assign ram_enable = ram_read || store_write;
  assign ram_address = ram_read ? {load_entry_q, copy_index_c0} : {victim_q, store_word_q};

  tk_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(RAM_DEPTH)
  ) u_sets (
      .clk(clk),
      .en(ram_enable),
      .we(!ram_read),
      .addr(ram_address),
      .wdata(engine_word),
      .rdata(ram_read_data)
  );

  tk_fset_walk #(
      .WORD_W(WORD_W),
      .WORD_INDEX_W(WORD_INDEX_W)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(engine_start),
      .stop(engine_stop),
      .key(engine_key),
      .header_valid(engine_header_valid),
      .header_code_log(engine_code_log),
      .header_rm(engine_rm),
      .header_cycles(engine_cycles),
      .image_valid(engine_image_valid),
      .word_index(engine_word_index),
      .word(engine_word)
  );

  // Copy pipeline registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid_c1 <= 1'b0;
      copy_last_c1 <= 1'b0;
      copy_ram_c1 <= 1'b0;
      copy_index_c1 <= '0;
      write_valid_c2 <= '0;
      write_index_c2 <= '0;
      write_word_c2 <= '0;
      load_done_c2 <= 1'b0;
    end else if (flush) begin
      copy_valid_c1  <= 1'b0;
      copy_last_c1   <= 1'b0;
      write_valid_c2 <= '0;
      load_done_c2   <= 1'b0;
    end else begin
      copy_valid_c1 <= copy_valid_c0;
      copy_last_c1  <= copy_valid_c0 && copy_index_c0 == LAST_WORD;
      if (copy_valid_c0) begin
        copy_ram_c1   <= copy_ram_c0;
        copy_index_c1 <= copy_index_c0;
      end
      write_valid_c2 <= '0;
      if (copy_valid_c1) begin
        write_valid_c2[load_core_q] <= 1'b1;
        write_index_c2 <= copy_index_c1;
        write_word_c2 <= copy_ram_c1 ? ram_read_data : engine_word;
      end
      load_done_c2 <= copy_last_c1;
    end
  end

  assign fset_sched_pred_valid = answer_valid_q;
  assign fset_sched_pred_code_log = answer_code_log_q;
  assign fset_sched_pred_rm = answer_rm_q;
  assign fset_sched_pred_cycles = answer_cycles_q;
  assign fset_sched_pred_entry = answer_entry_q;
  assign fset_sched_pred_pinned = answer_pinned_q;
  assign fset_core_wr_valid = write_valid_c2;
  assign fset_core_wr_addr = write_index_c2;
  assign fset_core_wr_data = write_word_c2;
  assign fset_sched_load_done = load_done_c2;

endmodule : tk_fset
