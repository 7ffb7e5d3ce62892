// Turku-SCL duplicate detection CAM

module tk_out_dup
  import tk_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   flush,
  input  logic                   out_dup_valid_s3,
  input  logic [  ATTEMPT_W-1:0] out_dup_attempt_s3,
  input  logic                   out_dup_detected_s3,
  input  logic [ RNTI_IDX_W-1:0] out_dup_rnti_index_s3,
  input  logic [            7:0] out_dup_size_s3,
  input  logic [      A_MAX-1:0] out_dup_payload_s3,
  input  logic [      CCE_W-1:0] out_dup_first_cce_s3,
  input  logic [            2:0] out_dup_al_code_s3,
  output logic                   dup_out_duplicate_s4,
  output logic [  ATTEMPT_W-1:0] dup_out_duplicate_of_s4
);

  localparam int CCE_END_W = CCE_W + 1;

  typedef struct packed {
    logic [RNTI_IDX_W-1:0] rnti_index;
    logic [7:0] size;
    logic [A_MAX-1:0] payload;
  } dup_key_t;

  typedef struct packed {
    logic [CCE_W-1:0] first;
    logic [CCE_END_W-1:0] last_plus_one;
  } cce_range_t;

  // Lookup key
  dup_key_t key_s3;
  cce_range_t range_s3;
  logic new_list_s3;

  assign key_s3.rnti_index = out_dup_rnti_index_s3;
  assign key_s3.size = out_dup_size_s3;
  assign key_s3.payload = out_dup_payload_s3;
  assign range_s3.first = out_dup_first_cce_s3;
  assign range_s3.last_plus_one = CCE_END_W'(out_dup_first_cce_s3) +
      CCE_END_W'(al_cces(out_dup_al_code_s3));
  assign new_list_s3 = out_dup_valid_s3 && out_dup_attempt_s3 == '0;

  // Kept detections
  logic [ATTEMPT_MAX-1:0] cam_valid;
  dup_key_t [ATTEMPT_MAX-1:0] cam_key;
  cce_range_t [ATTEMPT_MAX-1:0] cam_range;

  function automatic logic ranges_overlap(input cce_range_t a, input cce_range_t b);
    return CCE_END_W'(a.first) < b.last_plus_one && CCE_END_W'(b.first) < a.last_plus_one;
  endfunction

  // Compare against every entry
  logic [ATTEMPT_MAX-1:0] match_s3;

  always_comb begin
    for (int i = 0; i < ATTEMPT_MAX; i++) begin
      match_s3[i] = out_dup_valid_s3 && !new_list_s3 && cam_valid[i] && cam_key[i] == key_s3 &&
          ranges_overlap(cam_range[i], range_s3);
    end
  end

  // Stage s4 registers
  logic valid_s4;
  logic detected_s4;
  logic [ATTEMPT_W-1:0] attempt_s4;
  dup_key_t key_s4;
  cce_range_t range_s4;
  logic [ATTEMPT_MAX-1:0] match_s4;
  logic previous_match_s3;
  logic previous_match_s4;
  logic previous_kept;
  logic [ATTEMPT_W-1:0] previous_attempt;
  logic kept_s4;

  // Compare with the record one stage ahead, whose insert lands only at the end of this cycle.
  assign previous_match_s3 = out_dup_valid_s3 && !new_list_s3 && valid_s4 && key_s4 == key_s3 &&
      ranges_overlap(range_s4, range_s3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      previous_kept <= 1'b0;
    end else if (flush) begin
      valid_s4 <= 1'b0;
      previous_kept <= 1'b0;
    end else begin
      valid_s4 <= out_dup_valid_s3;
      previous_kept <= kept_s4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detected_s4 <= 1'b0;
      attempt_s4 <= '0;
      key_s4 <= '0;
      range_s4 <= '0;
      match_s4 <= '0;
      previous_match_s4 <= 1'b0;
    end else if (out_dup_valid_s3) begin
      detected_s4 <= out_dup_detected_s3;
      attempt_s4 <= out_dup_attempt_s3;
      key_s4 <= key_s3;
      range_s4 <= range_s3;
      match_s4 <= match_s3;
      previous_match_s4 <= previous_match_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_attempt <= '0;
    end else if (valid_s4) begin
      previous_attempt <= attempt_s4;
    end
  end

  // Pick the lowest matching attempt
  logic [ATTEMPT_MAX-1:0] duplicate_vector;
  logic [ATTEMPT_MAX-1:0] attempt_hot_s4;
  logic previous_duplicate_s4;
  logic any_duplicate_s4;

  assign previous_duplicate_s4 = previous_match_s4 && previous_kept;

  always_comb begin
    for (int i = 0; i < ATTEMPT_MAX; i++) begin
      duplicate_vector[i] = match_s4[i] ||
          (previous_duplicate_s4 && previous_attempt == ATTEMPT_W'(i));
      attempt_hot_s4[i] = attempt_s4 == ATTEMPT_W'(i);
    end
    dup_out_duplicate_of_s4 = '0;
    for (int i = ATTEMPT_MAX - 1; i >= 0; i--) begin
      if (duplicate_vector[i]) dup_out_duplicate_of_s4 = ATTEMPT_W'(i);
    end
  end

  assign any_duplicate_s4 = match_s4 != '0 || previous_duplicate_s4;
  assign dup_out_duplicate_s4 = valid_s4 && detected_s4 && any_duplicate_s4;
  assign kept_s4 = valid_s4 && detected_s4 && !any_duplicate_s4;

  // Clear at a list's first record and drop the previous list's last insert.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cam_valid <= '0;
    end else if (flush || new_list_s3) begin
      cam_valid <= '0;
    end else begin
      for (int i = 0; i < ATTEMPT_MAX; i++) begin
        if (kept_s4 && attempt_hot_s4[i]) cam_valid[i] <= 1'b1;
      end
    end
  end

  // Store every record's key and let the valid bit decide
  // Each attempt of a list arrives once, so the entry written here is never a kept one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cam_key <= '0;
      cam_range <= '0;
    end else begin
      for (int i = 0; i < ATTEMPT_MAX; i++) begin
        if (valid_s4 && attempt_hot_s4[i]) begin
          cam_key[i] <= key_s4;
          cam_range[i] <= range_s4;
        end
      end
    end
  end

endmodule
