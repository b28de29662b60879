// Bucket compare of one lane

module thr_verifier_compare
  import thr_pkg::*;
  import thr_verifier_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_issue,
    input lane_cand_t              i_cand,
    input logic       [STEP_W-1:0] i_step,
    input logic                    i_last,
    input logic                    i_link_valid,

    input entry_head_t [BUCKET_ENTRIES-1:0]                   i_heads,
    input logic        [BUCKET_ENTRIES-1:0][MAX_STRING*8-1:0] i_bytes,

    output logic         o_result_valid,
    output lane_result_t o_result,
    output logic         o_chain_error
);

  typedef logic signed [START_W:0] position_t;

  // Store issue stage
  logic                                                 issue_valid_r;
  lane_cand_t                                           issue_cand_r;
  logic        [        STEP_W-1:0]                     issue_step_r;
  logic                                                 issue_last_r;
  logic                                                 issue_link_r;

  // Read stage
  logic                                                 read_valid_r;
  lane_cand_t                                           read_cand_r;
  logic        [        STEP_W-1:0]                     read_step_r;
  logic                                                 read_last_r;
  logic                                                 read_link_r;

  // Compare stage
  logic        [BUCKET_ENTRIES-1:0][    MAX_STRING-1:0] byte_equal;
  logic        [BUCKET_ENTRIES-1:0][    MAX_STRING-1:0] byte_used;
  logic        [    WINDOW_MAX-1:0]                     window_used;
  logic        [BUCKET_ENTRIES-1:0][COMPARE_GROUPS-1:0] group_equal;
  logic        [BUCKET_ENTRIES-1:0]                     window_equal;
  logic        [BUCKET_ENTRIES-1:0]                     bounds_ok;
  logic        [BUCKET_ENTRIES-1:0]                     loads;
  position_t   [BUCKET_ENTRIES-1:0]                     end_pos;
  logic                                                 cmp_valid_r;
  logic        [        STEP_W-1:0]                     cmp_step_r;
  logic                                                 cmp_last_r;
  logic                                                 cmp_link_r;
  entry_head_t [BUCKET_ENTRIES-1:0]                     cmp_heads_r;
  logic        [BUCKET_ENTRIES-1:0][COMPARE_GROUPS-1:0] cmp_group_r;
  logic        [BUCKET_ENTRIES-1:0]                     cmp_window_r;
  logic        [BUCKET_ENTRIES-1:0]                     cmp_bounds_r;
  logic        [BUCKET_ENTRIES-1:0]                     cmp_loads_r;
  position_t   [BUCKET_ENTRIES-1:0]                     cmp_end_r;

  // Match stage
  logic        [BUCKET_ENTRIES-1:0]                     match;
  logic                                                 window_hit;
  logic                                                 follow;
  logic                                                 alive;
  logic                                                 alive_prev_r;
  logic                                                 follow_prev_r;

  // Follow the bucket read through the store's issue stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
      read_valid_r  <= 1'b0;
    end else begin
      issue_valid_r <= i_issue;
      read_valid_r  <= issue_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      issue_cand_r <= i_cand;
      issue_step_r <= i_step;
      issue_last_r <= i_last;
      issue_link_r <= i_link_valid;
    end
    if (issue_valid_r) begin
      read_cand_r <= issue_cand_r;
      read_step_r <= issue_step_r;
      read_last_r <= issue_last_r;
      read_link_r <= issue_link_r;
    end
  end

  // Compare every entry byte by byte
  always_comb begin
    for (int e = 0; e < BUCKET_ENTRIES; e++) begin
      for (int j = 0; j < MAX_STRING; j++) begin
        byte_equal[e][j] = i_bytes[e][8*j+:8] == read_cand_r.bytes[8*j+:8];
        byte_used[e][j]  = STRING_LEN_W'(j) < i_heads[e].length;
      end
    end
  end

  // Reduce the bytes inside the length, eight at a time
  always_comb begin
    for (int e = 0; e < BUCKET_ENTRIES; e++) begin
      for (int g = 0; g < COMPARE_GROUPS; g++) begin
        group_equal[e][g] = &(byte_equal[e][8*g+:8] | ~byte_used[e][8*g+:8]);
      end
    end
  end

  // Mark the window bytes of the candidate's class
  always_comb begin
    for (int j = 0; j < WINDOW_MAX; j++) begin
      window_used[j] = j < (4 << read_cand_r.bloom_class);
    end
  end

  // Compare the window of the candidate's class
  always_comb begin
    for (int e = 0; e < BUCKET_ENTRIES; e++) begin
      window_equal[e] = &(byte_equal[e][WINDOW_MAX-1:0] | ~window_used);
    end
  end

  // Check that the string ends at or after 0 and inside the valid bytes
  always_comb begin
    for (int e = 0; e < BUCKET_ENTRIES; e++) begin
      end_pos[e] = position_t'(read_cand_r.start_pos)
                 + position_t'({1'b0, i_heads[e].length}) - position_t'(1);
      bounds_ok[e] = end_pos[e] >= 0 && i_heads[e].length != '0
                  && i_heads[e].length <= read_cand_r.valid_bytes;
    end
  end

  // Check each entry against the ranges of the class read
  always_comb begin
    for (int e = 0; e < BUCKET_ENTRIES; e++) begin
      loads[e] = entry_loads(read_cand_r.bloom_class, i_heads[e].string_id, i_heads[e].length);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= 1'b0;
    end else begin
      cmp_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      cmp_step_r   <= read_step_r;
      cmp_last_r   <= read_last_r;
      cmp_link_r   <= read_link_r;
      cmp_heads_r  <= i_heads;
      cmp_group_r  <= group_equal;
      cmp_window_r <= window_equal;
      cmp_bounds_r <= bounds_ok;
      cmp_loads_r  <= loads;
      cmp_end_r    <= end_pos;
    end
  end

  // Confirm entries and drop reads past a bucket without the window. An entry
  // outside its class's ranges never confirms but still counts for the link.
  always_comb begin
    window_hit = 1'b0;
    for (int e = 0; e < BUCKET_ENTRIES; e++) begin
      match[e] = cmp_heads_r[e].valid && cmp_loads_r[e] && (&cmp_group_r[e]) && cmp_bounds_r[e];
      window_hit |= cmp_heads_r[e].valid && cmp_window_r[e];
    end
  end

  assign follow = cmp_link_r && window_hit;
  assign alive  = cmp_step_r == '0 || (alive_prev_r && follow_prev_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_prev_r  <= 1'b0;
      follow_prev_r <= 1'b0;
    end else if (cmp_valid_r) begin
      alive_prev_r  <= alive;
      follow_prev_r <= follow;
    end
  end

  // Build the lane result
  always_comb begin
    o_result      = '0;
    o_result.last = cmp_last_r;
    for (int e = 0; e < BUCKET_ENTRIES; e++) begin
      o_result.valid[e]                       = alive && match[e];
      o_result.events[e].event_data.string_id = STRING_ID_W'(cmp_heads_r[e].string_id);
      o_result.events[e].event_data.end_pos   = POS_W'(cmp_end_r[e]);
      o_result.events[e].event_data.list      = cmp_heads_r[e].list;
      o_result.events[e].bounds               = cmp_heads_r[e].bounds;
    end
  end

  assign o_result_valid = cmp_valid_r;

  logic unused_bank;
  assign unused_bank = read_cand_r.bank;

  // A link out of the last bucket of a chain is not followed
  assign o_chain_error = cmp_valid_r && alive && follow && cmp_step_r == STEP_W'(CHAIN_BUCKETS - 1);

  // verilog_format: off
`ifndef SYNTHESIS
  logic [STEP_W-1:0] step_seen_r;
  logic              last_seen_r;
  logic [       1:0] cmp_class_r;
  logic [BUCKET_ENTRIES-1:0] in_class;

  // Follow the class of the read to the match stage
  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      cmp_class_r <= read_cand_r.bloom_class;
    end
  end

  // Recheck every event against its class's ranges
  always_comb begin
    for (int e = 0; e < BUCKET_ENTRIES; e++) begin
      in_class[e] = 32'(o_result.events[e].event_data.string_id) / CLASS_STRINGS
                    == 32'(cmp_class_r)
                 && 32'(cmp_heads_r[e].length) >= (4 << cmp_class_r)
                 && 32'(cmp_heads_r[e].length)
                    <= (cmp_class_r == 2'd2 ? 64 : (8 << cmp_class_r) - 1);
    end
  end

  // Track the previous record for the chain checks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_seen_r <= '0;
      last_seen_r <= 1'b1;
    end else if (cmp_valid_r) begin
      step_seen_r <= cmp_step_r;
      last_seen_r <= cmp_last_r;
    end
  end

  a_chain_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmp_valid_r && last_seen_r |-> cmp_step_r == '0);

  a_chain_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmp_valid_r && !last_seen_r |-> cmp_step_r == step_seen_r + 1'b1);

  a_event_in_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_result_valid |-> (o_result.valid & ~in_class) == '0);

  a_chain_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmp_valid_r && cmp_step_r == STEP_W'(CHAIN_BUCKETS - 1) |-> cmp_last_r);
`endif
  // verilog_format: on

endmodule
