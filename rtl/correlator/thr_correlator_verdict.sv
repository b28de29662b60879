// Match records and verdict builder

module thr_correlator_verdict
  import thr_pkg::*;
  import thr_correlator_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic  [SUB_BANKS-1:0] i_fire_valid,
    output logic  [SUB_BANKS-1:0] o_fire_ready,
    input  fire_t [SUB_BANKS-1:0] i_fire,

    input  logic                   i_class_valid,
    output logic                   o_class_ready,
    input  logic [HDR_CLASSES-1:0] i_class_vec,

    input  logic     i_info_valid,
    output logic     o_info_pop,
    input  pkt_end_t i_info,

    output logic     o_verdict_valid,
    input  logic     i_verdict_ready,
    output verdict_t o_verdict,

    output logic               o_match_axis_tvalid,
    input  logic               i_match_axis_tready,
    output logic [MATCH_W-1:0] o_match_axis_tdata,
    output logic               o_match_axis_tlast
);

  localparam int CLASS_DEPTH = 4;
  localparam int CLASS_COUNT_W = $clog2(CLASS_DEPTH + 1);
  localparam int MATCH_DEPTH = 8;
  localparam int MATCH_COUNT_W = $clog2(MATCH_DEPTH + 1);
  localparam int VERDICT_DEPTH = 4;
  localparam int VERDICT_COUNT_W = $clog2(VERDICT_DEPTH + 1);

  logic                             class_valid;
  logic       [    HDR_CLASSES-1:0] class_head;
  logic       [  CLASS_COUNT_W-1:0] class_count;
  logic                             class_known;
  logic       [  MATCH_COUNT_W-1:0] match_count;
  logic                             match_ready;
  logic                             match_valid;
  logic                             match_push;
  match_rec_t                       match_in;
  logic       [VERDICT_COUNT_W-1:0] verdict_count;
  logic                             verdict_ready;
  logic                             verdict_push;
  verdict_t                         verdict_in;

  logic       [      SUB_BANKS-1:0] fire_heads;
  logic       [   RULE_COLUMNS-1:0] group_valid;
  fire_t      [   RULE_COLUMNS-1:0] group_item;
  logic       [      SUB_BANKS-1:0] group_pick;
  logic       [      SUB_BANKS-1:0] consumed_r;
  logic       [      SUB_BANKS-1:0] consumed_nxt;
  logic                             all_markers;
  logic                             load_group;
  logic                             close;

  logic                             c1_close_r;
  logic       [   RULE_COLUMNS-1:0] c1_pending_r;
  logic       [   RULE_COLUMNS-1:0] c1_pending_nxt;
  fire_t      [   RULE_COLUMNS-1:0] c1_item_r;
  logic       [   RULE_COLUMNS-1:0] c1_matched;
  logic       [   RULE_COLUMNS-1:0] c1_first;
  logic       [   RULE_COLUMNS-1:0] c1_below0;
  logic       [   RULE_COLUMNS-1:0] c1_below1;
  logic       [   RULE_COLUMNS-1:0] c1_below2;
  logic                             c1_match;
  logic       [      RULE_ID_W-1:0] c1_rule;
  logic                             c1_free;

  logic       [   RULE_COUNT_W-1:0] count_r;
  logic       [      RULE_ID_W-1:0] lowest0_r;
  logic       [      RULE_ID_W-1:0] lowest1_r;
  logic       [      RULE_ID_W-1:0] lowest2_r;
  logic       [   RULE_COUNT_W-1:0] count_nxt;
  logic       [      RULE_ID_W-1:0] lowest0_nxt;
  logic       [      RULE_ID_W-1:0] lowest1_nxt;
  logic       [      RULE_ID_W-1:0] lowest2_nxt;
  logic                             closing;
  logic       [      PKT_NUM_W-1:0] pkt_num_r;

  // Class vectors a little ahead of the packet being closed
  thr_fifo #(
      .DEPTH(CLASS_DEPTH),
      .WIDTH(HDR_CLASSES)
  ) u_class_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_class_valid),
      .o_ready(o_class_ready),
      .i_data (i_class_vec),
      .o_valid(class_valid),
      .i_ready(closing),
      .o_data (class_head),
      .o_count(class_count)
  );

  // The packet of a new item needs its own vector, the second one while a close is in flight
  assign class_known = closing ? class_count >= CLASS_COUNT_W'(2) : class_valid;

  // Pick the lowest bank with a completed rule in each column of banks c, c + 4, and so on
  always_comb begin
    logic [RULE_COLUMNS-1:0] seen;
    seen        = '0;
    all_markers = 1'b1;
    group_item  = '0;
    for (int sub = 0; sub < SUB_BANKS; sub++) begin
      fire_heads[sub] = i_fire_valid[sub] && i_fire[sub].valid && !consumed_r[sub];
      group_pick[sub] = fire_heads[sub] && !seen[sub % RULE_COLUMNS];
      seen[sub % RULE_COLUMNS] = seen[sub % RULE_COLUMNS] || fire_heads[sub];
      if (group_pick[sub]) begin
        group_item[sub % RULE_COLUMNS] = group_item[sub % RULE_COLUMNS] | i_fire[sub];
      end
    end
    group_valid = seen;

    for (int sub = 0; sub < SUB_BANKS; sub++) begin
      if (!(i_fire_valid[sub] && i_fire[sub].marker && (!fire_heads[sub] || group_pick[sub]))) begin
        all_markers = 1'b0;
      end
    end
  end

  // Check the class of each rule, then report the lowest matching slot each cycle. Every
  // slot is compared with the three lowest rules meanwhile, so the counter only selects.
  always_comb begin
    logic found;
    found    = 1'b0;
    c1_rule  = '0;
    c1_first = '0;
    for (int slot = 0; slot < RULE_COLUMNS; slot++) begin
      c1_below0[slot]  = c1_item_r[slot].rule < lowest0_r;
      c1_below1[slot]  = c1_item_r[slot].rule < lowest1_r;
      c1_below2[slot]  = c1_item_r[slot].rule < lowest2_r;
      c1_matched[slot] = c1_pending_r[slot] && class_head[c1_item_r[slot].header_class];
      c1_first[slot]   = c1_matched[slot] && !found;
      found            = found || c1_matched[slot];
      if (c1_first[slot]) begin
        c1_rule = c1_rule | c1_item_r[slot].rule;
      end
    end
    c1_match       = found && match_ready;
    c1_pending_nxt = c1_match ? c1_matched & ~c1_first : c1_matched;
  end

  // The close waits in stage 1 until the rules taken with it are reported
  assign c1_free    = c1_pending_nxt == '0;
  assign closing    = c1_close_r && c1_free;
  assign load_group = c1_free && fire_heads != '0 && class_known;
  assign close = c1_free && all_markers && class_known
              && verdict_count <= VERDICT_COUNT_W'(VERDICT_DEPTH - 2);

  // Pop a rule on its own, keep a rule followed by the marker until the close
  always_comb begin
    o_fire_ready = '0;
    consumed_nxt = consumed_r;
    if (close) begin
      o_fire_ready = '1;
      consumed_nxt = '0;
    end else if (load_group) begin
      for (int sub = 0; sub < SUB_BANKS; sub++) begin
        if (group_pick[sub] && i_fire[sub].marker) begin
          consumed_nxt[sub] = 1'b1;
        end else if (group_pick[sub]) begin
          o_fire_ready[sub] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      consumed_r <= '0;
    end else begin
      consumed_r <= consumed_nxt;
    end
  end

  // Stage 1 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_pending_r <= '0;
      c1_close_r   <= 1'b0;
    end else begin
      c1_pending_r <= load_group ? group_valid : c1_pending_nxt;
      c1_close_r   <= close || (c1_close_r && !closing);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_group) begin
      c1_item_r <= group_item;
    end
  end

  assign match_push = c1_match;
  assign match_in.reserved = '0;
  assign match_in.rule_id = VERDICT_RULE_ID_W'(c1_rule);
  assign match_in.pkt_num = pkt_num_r;

  // Number packets from zero after reset. Rules of a packet can fire before its short end
  // marker brings the end record, so the records cannot take the number from that record.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_num_r <= '0;
    end else if (closing) begin
      pkt_num_r <= pkt_num_r + 1'b1;
    end
  end

  // Count the rules and keep the three lowest
  always_comb begin
    count_nxt   = count_r;
    lowest0_nxt = lowest0_r;
    lowest1_nxt = lowest1_r;
    lowest2_nxt = lowest2_r;
    if (c1_match) begin
      count_nxt = count_r + 1'b1;
      if (count_r == '0 || (c1_first & c1_below0) != '0) begin
        lowest0_nxt = c1_rule;
        lowest1_nxt = lowest0_r;
        lowest2_nxt = lowest1_r;
      end else if (count_r == RULE_COUNT_W'(1) || (c1_first & c1_below1) != '0) begin
        lowest1_nxt = c1_rule;
        lowest2_nxt = lowest1_r;
      end else if (count_r == RULE_COUNT_W'(2) || (c1_first & c1_below2) != '0) begin
        lowest2_nxt = c1_rule;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || closing) begin
      count_r   <= '0;
      lowest0_r <= '0;
      lowest1_r <= '0;
      lowest2_r <= '0;
    end else begin
      count_r   <= count_nxt;
      lowest0_r <= lowest0_nxt;
      lowest1_r <= lowest1_nxt;
      lowest2_r <= lowest2_nxt;
    end
  end

  // Build the verdict from the counts and the end record
  always_comb begin
    verdict_in                = '0;
    verdict_in.rule_count     = count_nxt;
    verdict_in.rule_id0       = VERDICT_RULE_ID_W'(lowest0_nxt);
    verdict_in.rule_id1       = VERDICT_RULE_ID_W'(lowest1_nxt);
    verdict_in.rule_id2       = VERDICT_RULE_ID_W'(lowest2_nxt);
    verdict_in.overflow       = count_nxt > RULE_COUNT_W'(3);
    verdict_in.not_inspected  = i_info.parse_flags.not_inspected;
    verdict_in.unsupported    = i_info.parse_flags.unsupported;
    verdict_in.fragment       = i_info.parse_flags.fragment;
    verdict_in.length_error   = i_info.parse_flags.length_error;
    verdict_in.truncated      = i_info.truncated;
    verdict_in.mac_error      = i_info.mac_error;
    verdict_in.new_flow       = i_info.flow_flags.new_flow;
    verdict_in.gap            = i_info.flow_flags.gap;
    verdict_in.retransmission = i_info.flow_flags.retransmission;
    verdict_in.context_error  = i_info.flow_flags.context_error;
    verdict_in.gen_bit        = i_info.gen[0];
  end

  assign verdict_push = closing;
  assign o_info_pop   = closing;

  thr_fifo #(
      .DEPTH(VERDICT_DEPTH),
      .WIDTH($bits(verdict_t))
  ) u_verdict_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(verdict_push),
      .o_ready(verdict_ready),
      .i_data (verdict_in),
      .o_valid(o_verdict_valid),
      .i_ready(i_verdict_ready),
      .o_data (o_verdict),
      .o_count(verdict_count)
  );

  thr_fifo #(
      .DEPTH(MATCH_DEPTH),
      .WIDTH(MATCH_W)
  ) u_match_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(match_push),
      .o_ready(match_ready),
      .i_data (match_in),
      .o_valid(match_valid),
      .i_ready(i_match_axis_tready),
      .o_data (o_match_axis_tdata),
      .o_count(match_count)
  );

  // Hold the match stream quiet from the first cycle of reset
  assign o_match_axis_tvalid = match_valid && i_rst_n;

  assign o_match_axis_tlast = 1'b1;

  logic unused_ready;
  assign unused_ready = verdict_ready;

  // Verible does not converge on properties that span lines, so they stay unformatted.
  // verilog_format: off
`ifndef SYNTHESIS
  int matches_r;
  int verdicts_r;

  // Count records and verdicts queued, apart from their queues
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      matches_r  <= 0;
      verdicts_r <= 0;
    end else begin
      matches_r  <= matches_r + int'(match_push) - int'(o_match_axis_tvalid && i_match_axis_tready);
      verdicts_r <= verdicts_r + int'(verdict_push) - int'(o_verdict_valid && i_verdict_ready);
    end
  end

  a_match_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) matches_r == int'(match_count));
  a_verdict_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) verdicts_r == int'(verdict_count));
  a_info_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      closing |-> i_info_valid && i_info.pkt_num == pkt_num_r);
  a_match_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_match_axis_tvalid && !i_match_axis_tready |=> o_match_axis_tvalid && $stable(
      o_match_axis_tdata
  ));
  a_verdict_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_verdict_valid && !i_verdict_ready |=> o_verdict_valid && $stable(
      o_verdict
  ));
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= RULE_COUNT_W'(RULES));

  // A slot holds rules of its own column only, so no rule can wait in two slots
  for (genvar slot = 0; slot < RULE_COLUMNS; slot++) begin : g_slot_checks
    a_slot_column :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        c1_pending_r[slot] |-> c1_item_r[slot].rule[1:0] == 2'(slot));
  end
`endif
  // verilog_format: on

  // Packet order on the match stream
  // verilog_format: off
`ifndef SYNTHESIS
  logic [PKT_NUM_W-1:0] match_out_pkt;
  logic [31:0] pkt_count_r;
  logic [31:0] match_wide_q[$];

  assign match_out_pkt = o_match_axis_tdata[PKT_NUM_W-1:0];

  // Shadow each queued record with a packet count that does not wrap, because
  // 16-bit numbers alias once two records are 32,768 packets apart
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_count_r <= '0;
      match_wide_q.delete();
    end else begin
      if (closing) begin
        pkt_count_r <= pkt_count_r + 1'b1;
      end
      if (o_match_axis_tvalid && i_match_axis_tready && match_wide_q.size() != 0) begin
        void'(match_wide_q.pop_front());
      end
      if (match_push && match_ready) begin
        match_wide_q.push_back(pkt_count_r);
      end
    end
  end

  a_match_packet_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_match_axis_tvalid |-> match_wide_q.size() != 0
        && match_out_pkt == PKT_NUM_W'(match_wide_q[0]));
`endif
  // verilog_format: on

endmodule
