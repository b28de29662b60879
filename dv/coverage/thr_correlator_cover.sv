// Correlator cover points

module thr_correlator_cover
  import thr_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_verdict,
    input verdict_t       i_flags,
    input logic           i_events,
    input verified_beat_t i_beat,
    input logic           i_short_push,
    input short_beat_t    i_short
);

  logic overlapping;
  logic repeated;
  logic short_one_group;
  logic list_wraps;
  logic list_empty;
  logic bounds_exceeded;
  logic id_repeated;

  // Find two confirmed strings of one cycle that end one to three bytes apart. Every
  // confirmed string is at least four bytes long, so the two share bytes.
  always_comb begin
    overlapping = 1'b0;
    for (int a = 0; a < VERIFIED_EVENTS_PER_BEAT; a++) begin
      for (int b = 0; b < VERIFIED_EVENTS_PER_BEAT; b++) begin
        if (i_beat.valid[a] && i_beat.valid[b]
            && i_beat.events[b].event_data.end_pos > i_beat.events[a].event_data.end_pos
            && i_beat.events[b].event_data.end_pos - i_beat.events[a].event_data.end_pos
               < POS_W'(4)) begin
          overlapping = 1'b1;
        end
      end
    end
  end

  c_strings_overlapping :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_events && overlapping);

  // Find one string confirmed by two lanes in the same beat
  always_comb begin
    repeated = 1'b0;
    for (int a = 0; a < VERIFIED_EVENTS_PER_BEAT; a++) begin
      for (int b = a + 1; b < VERIFIED_EVENTS_PER_BEAT; b++) begin
        if (i_beat.valid[a] && i_beat.valid[b]
            && i_beat.events[a].event_data.string_id == i_beat.events[b].event_data.string_id) begin
          repeated = 1'b1;
        end
      end
    end
  end

  c_string_repeated_in_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_events && repeated);

  // Find a full short transfer whose entries lie in one group of four. Compare the
  // string IDs above bit 1, because short entries start at a multiple of four.
  always_comb begin
    short_one_group = !i_short.is_end && &i_short.valid;
    for (int k = 1; k < SHORT_EVENTS_PER_BEAT; k++) begin
      if (i_short.events[k].string_id[STRING_ID_W-1:2]
          != i_short.events[0].string_id[STRING_ID_W-1:2]) begin
        short_one_group = 1'b0;
      end
    end
  end

  c_short_transfer_one_group :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_short_push && short_one_group);

  // Find lists that run past the last rule-list word, empty lists and events beyond the
  // bounds they carry
  always_comb begin
    list_wraps      = 1'b0;
    list_empty      = 1'b0;
    bounds_exceeded = 1'b0;
    for (int a = 0; a < VERIFIED_EVENTS_PER_BEAT; a++) begin
      if (i_beat.valid[a]) begin
        list_wraps = list_wraps || 32'(i_beat.events[a].event_data.list.pointer)
            + 32'(i_beat.events[a].event_data.list.count) > RULE_LIST_WORDS;
        list_empty = list_empty || i_beat.events[a].event_data.list.count == '0;
        bounds_exceeded = bounds_exceeded
            || i_beat.events[a].event_data.end_pos < i_beat.events[a].bounds.lo
            || i_beat.events[a].event_data.end_pos > i_beat.events[a].bounds.hi;
      end
    end
    for (int k = 0; k < SHORT_EVENTS_PER_BEAT; k++) begin
      if (i_short.valid[k]) begin
        list_wraps = list_wraps || 32'(i_short.events[k].list.pointer)
            + 32'(i_short.events[k].list.count) > RULE_LIST_WORDS;
      end
    end
  end

  c_list_wraps :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_events || i_short_push) && list_wraps);

  c_list_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_events && list_empty);

  c_event_outside_bounds :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_events && bounds_exceeded);

  c_short_transfer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_short_push && !i_short.is_end && &i_short.valid);

  c_verdict_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict && i_flags.overflow);

  c_verdict_not_inspected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict && i_flags.not_inspected);

  c_verdict_unsupported :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict && i_flags.unsupported);

  c_verdict_fragment :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict && i_flags.fragment);

  c_verdict_length_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict && i_flags.length_error);

  c_verdict_truncated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict && i_flags.truncated);

  c_verdict_mac_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict && i_flags.mac_error);

  c_verdict_new_flow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict && i_flags.new_flow);

  c_verdict_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict && i_flags.gap);

  c_verdict_retransmission :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict && i_flags.retransmission);

  c_verdict_context_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict && i_flags.context_error);

  c_verdict_gen_bit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict && i_flags.gen_bit);

  // Find one rule ID in two places of the three lowest, fired by two entries that hold it
  always_comb begin
    id_repeated = i_flags.rule_count > RULE_COUNT_W'(1) && i_flags.rule_id0 == i_flags.rule_id1;
    if (i_flags.rule_count > RULE_COUNT_W'(2) && i_flags.rule_id1 == i_flags.rule_id2) begin
      id_repeated = 1'b1;
    end
  end

  c_verdict_rule_repeated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_verdict && id_repeated);

endmodule

bind thr_correlator thr_correlator_cover u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_verdict   (o_verdict_valid && i_verdict_ready),
    .i_flags     (o_verdict),
    .i_events    (i_verified_valid && o_verified_ready && !i_verified.is_end),
    .i_beat      (i_verified),
    .i_short_push(i_short_valid && o_short_ready),
    .i_short     (i_short)
);
