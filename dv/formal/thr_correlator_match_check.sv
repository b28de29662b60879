// Match stream packet order check

module thr_correlator_match_check
  import thr_pkg::*;
  import thr_correlator_pkg::*;
#(
    parameter int FREE_BANKS = 5
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [FREE_BANKS-1:0] i_fire_push,
    input logic [FREE_BANKS-1:0] i_fire_rule,
    input logic [FREE_BANKS-1:0] i_fire_marker,
    input logic                  i_class_push,
    input logic                  i_class_bit,
    input logic                  i_verdict_ready,
    input logic                  i_match_ready,
    input logic [FREE_BANKS-1:0] i_watch
);

  localparam int TAG_W = 2;
  localparam int FIRST_BIT = RULE_ID_W - 1;
  localparam int SECOND_BIT = RULE_ID_W - 2;

  logic       [ SUB_BANKS-1:0]            fire_valid;
  logic       [ SUB_BANKS-1:0]            fire_ready;
  fire_t      [ SUB_BANKS-1:0]            fire;
  logic                                   class_ready;
  logic                                   info_pop;
  logic                                   verdict_valid;
  verdict_t                               verdict;
  logic                                   match_valid;
  logic       [   MATCH_W-1:0]            match_data;
  logic                                   match_last;
  match_rec_t                             record;

  logic       [FREE_BANKS-1:0]            pending_r;
  logic       [FREE_BANKS-1:0]            held_rule_r;
  logic       [FREE_BANKS-1:0]            held_marker_r;
  logic       [FREE_BANKS-1:0][TAG_W-1:0] tag_r;
  logic                                   seen_r;
  logic       [ PKT_NUM_W-1:0]            last_pkt_r;
  logic       [ PKT_NUM_W-1:0]            pkt_step;
  logic       [ PKT_NUM_W-1:0]            closed_r;
  logic                                   numbers_apart;
  logic                                   close_seen;
  logic       [FREE_BANKS-1:0]            offer_start;
  logic       [FREE_BANKS-1:0]            first_pick;
  logic       [FREE_BANKS-1:0]            second_pick;
  logic       [FREE_BANKS-1:0]            first_mark;
  logic       [FREE_BANKS-1:0]            second_mark;
  logic       [FREE_BANKS-1:0]            held_first_r;
  logic       [FREE_BANKS-1:0]            held_second_r;
  logic                                   first_chosen_r;
  logic       [     TAG_W-1:0]            first_tag_r;
  logic       [     TAG_W-1:0]            pick_tag;
  logic       [     TAG_W-1:0]            second_tag_r;
  logic       [     TAG_W-1:0]            second_pick_tag;
  logic                                   first_passed;
  logic                                   first_closed_r;
  logic                                   second_chosen_r;
  logic                                   first_out_r;
  logic                                   second_out_r;
  logic                                   record_first;
  logic                                   record_second;

  // Watch two rules, the second offered once every bank has passed the packet of
  // the first. Each is the lowest bank that starts a rule offer with i_watch set
  // while the watch is free, and it carries its mark in a high rule ID bit.
  always_comb begin
    logic first_taken;
    logic second_taken;
    first_taken     = first_chosen_r;
    pick_tag        = '0;
    second_pick_tag = '0;
    second_taken    = second_chosen_r || !first_closed_r;
    for (int sub = 0; sub < FREE_BANKS; sub++) begin
      offer_start[sub] = !pending_r[sub] && i_fire_push[sub] && (i_fire_rule[sub] || !i_fire_marker[sub]);
      first_pick[sub] = offer_start[sub] && i_watch[sub] && !first_taken;
      second_pick[sub] = offer_start[sub] && i_watch[sub] && !second_taken;
      first_taken = first_taken || first_pick[sub];
      second_taken = second_taken || second_pick[sub];
      first_mark[sub] = pending_r[sub] ? held_first_r[sub] : first_pick[sub];
      pick_tag = pick_tag | (first_pick[sub] ? tag_r[sub] : '0);
      second_pick_tag = second_pick_tag | (second_pick[sub] ? tag_r[sub] : '0);
      second_mark[sub] = pending_r[sub] ? held_second_r[sub] : second_pick[sub];
    end
  end

  // Offer each free bank's rules and markers, tagged with the bank's packet
  // count, and hold every offer until it is taken. The other banks have no
  // rules and show their marker at once.
  always_comb begin
    fire_valid = '1;
    fire = '0;
    for (int sub = 0; sub < SUB_BANKS; sub++) begin
      fire[sub].marker = 1'b1;
    end
    for (int sub = 0; sub < FREE_BANKS; sub++) begin
      fire_valid[sub] = pending_r[sub] || i_fire_push[sub];
      fire[sub].valid = pending_r[sub] ? held_rule_r[sub] : (i_fire_rule[sub] || !i_fire_marker[sub]);
      fire[sub].marker = pending_r[sub] ? held_marker_r[sub] : i_fire_marker[sub];
      fire[sub].rule = RULE_ID_W'(tag_r[sub]);
      fire[sub].rule[FIRST_BIT] = first_mark[sub];
      fire[sub].rule[SECOND_BIT] = second_mark[sub];
      fire[sub].header_class = '0;
    end
  end

  thr_correlator_verdict u_verdict (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_fire_valid       (fire_valid),
      .o_fire_ready       (fire_ready),
      .i_fire             (fire),
      .i_class_valid      (i_class_push),
      .o_class_ready      (class_ready),
      .i_class_vec        ({HDR_CLASSES{i_class_bit}}),
      .i_info_valid       (1'b1),
      .o_info_pop         (info_pop),
      .i_info             ('0),
      .o_verdict_valid    (verdict_valid),
      .i_verdict_ready    (i_verdict_ready),
      .o_verdict          (verdict),
      .o_match_axis_tvalid(match_valid),
      .i_match_axis_tready(i_match_ready),
      .o_match_axis_tdata (match_data),
      .o_match_axis_tlast (match_last)
  );

  assign record   = match_rec_t'(match_data);
  assign pkt_step = record.pkt_num - last_pkt_r;

  // Packet numbers are compared modulo 2^16 and alias once half of that range
  // has closed, so the order is judged while fewer packets than that have closed
  assign numbers_apart = !closed_r[PKT_NUM_W-1];

  assign close_seen    = fire_valid[0] && fire_ready[0] && fire[0].marker;

  // Every bank has taken the marker of the first watched rule's packet
  always_comb begin
    first_passed = first_chosen_r;
    for (int sub = 0; sub < FREE_BANKS; sub++) begin
      if (tag_r[sub] == first_tag_r) begin
        first_passed = 1'b0;
      end
    end
  end
  assign record_first  = match_valid && record.rule_id[FIRST_BIT];
  assign record_second = match_valid && record.rule_id[SECOND_BIT];

  // Hold offers and count packets
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r       <= '0;
      held_rule_r     <= '0;
      held_marker_r   <= '0;
      tag_r           <= '0;
      seen_r          <= 1'b0;
      last_pkt_r      <= '0;
      closed_r        <= '0;
      held_first_r    <= '0;
      held_second_r   <= '0;
      first_chosen_r  <= 1'b0;
      first_tag_r     <= '0;
      second_tag_r    <= '0;
      first_closed_r  <= 1'b0;
      second_chosen_r <= 1'b0;
      first_out_r     <= 1'b0;
      second_out_r    <= 1'b0;
    end else begin
      for (int sub = 0; sub < FREE_BANKS; sub++) begin
        pending_r[sub]     <= fire_valid[sub] && !fire_ready[sub];
        held_rule_r[sub]   <= fire[sub].valid;
        held_marker_r[sub] <= fire[sub].marker;
        held_first_r[sub]  <= first_mark[sub];
        held_second_r[sub] <= second_mark[sub];
        if (fire_valid[sub] && fire_ready[sub] && fire[sub].marker) begin
          tag_r[sub] <= tag_r[sub] + 1'b1;
        end
      end
      if (match_valid && i_match_ready) begin
        seen_r     <= 1'b1;
        last_pkt_r <= record.pkt_num;
      end
      if (close_seen && numbers_apart) begin
        closed_r <= closed_r + 1'b1;
      end

      // Follow the watched rules to the stream
      first_chosen_r <= first_chosen_r || first_pick != '0;
      if (first_pick != '0) begin
        first_tag_r <= pick_tag;
      end
      first_closed_r  <= first_closed_r || first_passed;
      second_chosen_r <= second_chosen_r || second_pick != '0;
      if (second_pick != '0) begin
        second_tag_r <= second_pick_tag;
      end
      if (i_match_ready) begin
        first_out_r  <= first_out_r || record_first;
        second_out_r <= second_out_r || record_second;
      end
    end
  end

  // verilog_format: off
`ifdef FORMAL
  logic checking;
  logic reset_seen_r = 1'b0;

  // Check only once a reset has been applied
  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
  end

  assign checking = i_rst_n && reset_seen_r;

  c_second_packet : cover property (@(posedge i_clk) checking && match_valid && record.pkt_num == PKT_NUM_W'(1));
  a_record_of_its_packet : assert property (@(posedge i_clk) !checking || !match_valid || record.rule_id[TAG_W-1:0] == record.pkt_num[TAG_W-1:0]);
  a_records_in_packet_order : assert property (@(posedge i_clk) !checking || !numbers_apart || !match_valid || !seen_r || !pkt_step[PKT_NUM_W-1]);
  a_record_last : assert property (@(posedge i_clk) !checking || !match_valid || match_last);
  a_watched_in_order : assert property (@(posedge i_clk) !checking || !record_first || !second_out_r);
  c_watched_in_order : cover property (@(posedge i_clk) checking && record_second && first_out_r);
`endif
  // verilog_format: on

endmodule
