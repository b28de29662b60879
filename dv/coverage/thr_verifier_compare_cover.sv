// Verifier compare cover points

module thr_verifier_compare_cover
  import thr_pkg::*;
  import thr_verifier_pkg::*;
(
    input logic                                                 i_clk,
    input logic                                                 i_rst_n,
    input logic                                                 i_valid,
    input logic                                                 i_last,
    input logic        [        STEP_W-1:0]                     i_step,
    input logic        [BUCKET_ENTRIES-1:0]                     i_match,
    input entry_head_t [BUCKET_ENTRIES-1:0]                     i_heads,
    input logic signed [BUCKET_ENTRIES-1:0][         START_W:0] i_end,
    input logic        [BUCKET_ENTRIES-1:0]                     i_loads,
    input logic        [BUCKET_ENTRIES-1:0][COMPARE_GROUPS-1:0] i_group,
    input logic        [BUCKET_ENTRIES-1:0]                     i_bounds,
    input logic        [BUCKET_ENTRIES-1:0]                     i_window,
    input logic                                                 i_link
);

  logic [$clog2(BUCKET_ENTRIES+1)-1:0] confirmed;
  logic crosses_segment;
  logic crosses_segment_and_beat;
  logic [BUCKET_ENTRIES-1:0] unloaded_equal;
  logic loaded_window;
  logic unloaded_window;

  // Find confirmed strings that start in the carried tail
  always_comb begin
    confirmed = '0;
    crosses_segment = 1'b0;
    crosses_segment_and_beat = 1'b0;
    for (int e = 0; e < BUCKET_ENTRIES; e++) begin
      logic signed [START_W:0] start;
      start = i_end[e] - (START_W + 1)'(i_heads[e].length) + 1'sb1;
      confirmed += i_match[e];
      if (i_match[e] && start < 0) begin
        crosses_segment = 1'b1;
        crosses_segment_and_beat |= i_end[e] >= (START_W + 1)'(BEAT_BYTES);
      end
    end
  end

  // Find entries outside their class's ranges that would otherwise confirm or lead the walk
  always_comb begin
    loaded_window   = 1'b0;
    unloaded_window = 1'b0;
    for (int e = 0; e < BUCKET_ENTRIES; e++) begin
      unloaded_equal[e] = i_heads[e].valid && !i_loads[e] && (&i_group[e]) && i_bounds[e];
      loaded_window |= i_heads[e].valid && i_loads[e] && i_window[e];
      unloaded_window |= i_heads[e].valid && !i_loads[e] && i_window[e];
    end
  end

  c_chain_length_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_last && i_step == 0);

  c_chain_length_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_last && i_step == 1);

  c_chain_length_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_last && i_step == 2);

  c_chain_length_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_last && i_step == 3);

  c_chain_length_5 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_last && i_step == 4);

  c_chain_length_6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_last && i_step == 5);

  c_chain_length_7 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_last && i_step == 6);

  c_chain_length_8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_last && i_step == 7);

  // One candidate confirms two strings of one start, so the shorter is nested in the longer
  c_strings_nested :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && confirmed >= 2);

  // Every entry of one bucket read confirms, which fills all five event slots of the lane
  c_bucket_all_confirmed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && 32'(confirmed) == BUCKET_ENTRIES);

  c_string_crosses_segment :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && crosses_segment);

  // The string also reaches past the first beat of the new segment
  c_string_crosses_segment_and_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && crosses_segment_and_beat);

  c_entry_outside_class_equal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && unloaded_equal != '0);

  // Only entries that load nothing hold the window, and the walk still takes the link
  c_link_past_entries_outside_class :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_link && unloaded_window && !loaded_window && !i_last);

endmodule

bind thr_verifier_compare thr_verifier_compare_cover u_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (cmp_valid_r),
    .i_last  (cmp_last_r),
    .i_step  (cmp_step_r),
    .i_match (o_result.valid),
    .i_heads (cmp_heads_r),
    .i_end   (cmp_end_r),
    .i_loads (cmp_loads_r),
    .i_group (cmp_group_r),
    .i_bounds(cmp_bounds_r),
    .i_window(cmp_window_r),
    .i_link  (cmp_link_r)
);
