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

  logic                                            class_valid;
  logic       [    HDR_CLASSES-1:0]                class_head;
  logic       [  CLASS_COUNT_W-1:0]                class_count;
  logic                                            class_take;
  logic                                            front_valid_r;
  logic       [    HDR_CLASSES-1:0]                front_class_r;
  logic       [  MATCH_COUNT_W-1:0]                match_count;
  logic                                            match_ready;
  logic                                            match_valid;
  logic                                            match_push;
  match_rec_t                                      match_in;
  logic       [VERDICT_COUNT_W-1:0]                verdict_count;
  logic                                            verdict_ready;
  logic                                            verdict_push;
  verdict_t                                        verdict_in;

  logic       [      SUB_BANKS-1:0]                head_rule_r;
  logic       [      SUB_BANKS-1:0]                head_rule_nxt;
  logic       [      SUB_BANKS-1:0]                head_marker_r;
  logic       [      SUB_BANKS-1:0]                head_marker_nxt;
  logic       [      SUB_BANKS-1:0][RULE_ID_W-1:0] head_id_r;
  logic       [      SUB_BANKS-1:0]                head_load;
  logic       [      SUB_BANKS-1:0]                class_match;
  logic       [    HDR_CLASSES-1:0]                load_class;
  logic       [      SUB_BANKS-1:0]                at_marker;
  logic       [   RULE_COLUMNS-1:0]                group_valid;
  logic       [   RULE_COLUMNS-1:0][RULE_ID_W-1:0] group_rule;
  logic       [      SUB_BANKS-1:0]                group_pick;
  logic       [      SUB_BANKS-1:0]                taken;
  logic                                            load_group;
  logic                                            close;

  logic                                            c1_close_r;
  logic       [   RULE_COLUMNS-1:0]                c1_pending_r;
  logic       [   RULE_COLUMNS-1:0]                c1_pending_nxt;
  logic       [   RULE_COLUMNS-1:0][RULE_ID_W-1:0] c1_rule_r;
  logic       [   RULE_COLUMNS-1:0]                c1_first;
  logic       [   RULE_COLUMNS-1:0]                c1_below0;
  logic       [   RULE_COLUMNS-1:0]                c1_below1;
  logic       [   RULE_COLUMNS-1:0]                c1_below2;
  logic                                            c1_match;
  logic       [      RULE_ID_W-1:0]                c1_rule;
  logic                                            c1_free;

  logic       [   RULE_COUNT_W-1:0]                count_r;
  logic       [      RULE_ID_W-1:0]                lowest0_r;
  logic       [      RULE_ID_W-1:0]                lowest1_r;
  logic       [      RULE_ID_W-1:0]                lowest2_r;
  logic       [   RULE_COUNT_W-1:0]                count_nxt;
  logic       [      RULE_ID_W-1:0]                lowest0_nxt;
  logic       [      RULE_ID_W-1:0]                lowest1_nxt;
  logic       [      RULE_ID_W-1:0]                lowest2_nxt;
  logic                                            closing;
  logic       [      PKT_NUM_W-1:0]                pkt_num_r;

  // Class vectors of the packets after the one at the bank heads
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
      .i_ready(class_take),
      .o_data (class_head),
      .o_count(class_count)
  );

  // Hold the vector of the packet at the bank heads, and move to the next one at the close
  assign class_take = class_valid && (close || !front_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_valid_r <= 1'b0;
    end else if (close || !front_valid_r) begin
      front_valid_r <= class_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (class_take) begin
      front_class_r <= class_head;
    end
  end

  // Pick the lowest bank holding a rule in each column of banks c, c + 4, and so on
  always_comb begin
    logic [RULE_COLUMNS-1:0] seen;
    seen       = '0;
    group_rule = '0;
    for (int sub = 0; sub < SUB_BANKS; sub++) begin
      group_pick[sub] = head_rule_r[sub] && !seen[sub%RULE_COLUMNS];
      seen[sub%RULE_COLUMNS] = seen[sub%RULE_COLUMNS] || head_rule_r[sub];
      if (group_pick[sub]) begin
        group_rule[sub%RULE_COLUMNS] = group_rule[sub%RULE_COLUMNS] | head_id_r[sub];
      end
    end
    group_valid = seen;
  end

  // Report the lowest pending slot each cycle. Every slot is compared with the three
  // lowest rules meanwhile, so the counter only selects.
  always_comb begin
    logic found;
    found    = 1'b0;
    c1_rule  = '0;
    c1_first = '0;
    for (int slot = 0; slot < RULE_COLUMNS; slot++) begin
      c1_below0[slot] = c1_rule_r[slot] < lowest0_r;
      c1_below1[slot] = c1_rule_r[slot] < lowest1_r;
      c1_below2[slot] = c1_rule_r[slot] < lowest2_r;
      c1_first[slot]  = c1_pending_r[slot] && !found;
      found           = found || c1_pending_r[slot];
      if (c1_first[slot]) begin
        c1_rule = c1_rule | c1_rule_r[slot];
      end
    end
    c1_match       = found && match_ready;
    c1_pending_nxt = c1_match ? c1_pending_r & ~c1_first : c1_pending_r;
  end

  // A group loads as stage 1 empties. The close only needs every bank at its marker, so
  // it can come with the last group, and the verdict waits in stage 1 for its records.
  assign c1_free    = c1_pending_nxt == '0;
  assign closing    = c1_close_r && c1_free;
  assign load_group = c1_free && head_rule_r != '0;
  assign taken      = load_group ? group_pick : '0;

  // Find the banks at their packet's marker
  always_comb begin
    for (int sub = 0; sub < SUB_BANKS; sub++) begin
      at_marker[sub] = (!head_rule_r[sub] || taken[sub]) && (head_marker_r[sub]
          || (i_fire_valid[sub] && i_fire[sub].marker && !i_fire[sub].valid));
    end
  end

  assign close = front_valid_r && at_marker == '1 && (!c1_close_r || c1_free)
              && verdict_count <= VERDICT_COUNT_W'(VERDICT_DEPTH - 2);

  // Look up each rule's class as it reaches its bank head, in the next packet's vector in
  // the cycle of the close. A rule outside its packet's classes is dropped there, because
  // such rules can outnumber the records and would each hold stage 1 for a cycle.
  assign load_class = close ? class_head : front_class_r;

  always_comb begin
    for (int sub = 0; sub < SUB_BANKS; sub++) begin
      class_match[sub] = load_class[i_fire[sub].header_class];
    end
  end

  // Fill each free bank head. A head holding the marker waits for the close and then
  // takes the next packet's first item, if that packet's vector is known. A marker still
  // in the FIFO at the close is popped there.
  always_comb begin
    for (int sub = 0; sub < SUB_BANKS; sub++) begin
      if (head_marker_r[sub]) begin
        o_fire_ready[sub] = close && class_valid;
      end else begin
        o_fire_ready[sub] = front_valid_r && (!head_rule_r[sub] || taken[sub]);
      end
      head_load[sub] = o_fire_ready[sub] && i_fire_valid[sub] && (head_marker_r[sub] || !close);
      if (head_load[sub]) begin
        head_rule_nxt[sub]   = i_fire[sub].valid && class_match[sub];
        head_marker_nxt[sub] = i_fire[sub].marker;
      end else begin
        head_rule_nxt[sub]   = head_rule_r[sub] && !taken[sub];
        head_marker_nxt[sub] = head_marker_r[sub] && !close;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_rule_r   <= '0;
      head_marker_r <= '0;
    end else begin
      head_rule_r   <= head_rule_nxt;
      head_marker_r <= head_marker_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int sub = 0; sub < SUB_BANKS; sub++) begin
      if (head_load[sub]) begin
        head_id_r[sub] <= i_fire[sub].rule;
      end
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
      c1_rule_r <= group_rule;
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

  assign o_match_axis_tlast  = 1'b1;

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

  logic [HDR_CLASSES-1:0] class_shadow_r[16];
  int                     vectors_r;
  int                     closes_r;
  logic                   class_ok;

  // Keep each packet's class vector from its arrival to its close, apart from the FIFO
  // and the front register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vectors_r <= 0;
      closes_r  <= 0;
    end else begin
      if (i_class_valid && o_class_ready) begin
        class_shadow_r[vectors_r%16] <= i_class_vec;
        vectors_r <= vectors_r + 1;
      end
      if (close) begin
        closes_r <= closes_r + 1;
      end
    end
  end

  // A rule taken into a bank head belongs to the packet at the heads, or to the next one
  // when it comes in the cycle of the close, and is kept exactly when that packet's
  // vector has its class
  always_comb begin
    logic [HDR_CLASSES-1:0] vector;
    int                     packet;
    packet   = closes_r + int'(close);
    vector   = class_shadow_r[packet%16];
    class_ok = 1'b1;
    for (int sub = 0; sub < SUB_BANKS; sub++) begin
      if (head_load[sub] && i_fire[sub].valid
          && (packet >= vectors_r || head_rule_nxt[sub] != vector[i_fire[sub].header_class])) begin
        class_ok = 1'b0;
      end
    end
  end

  a_class_of_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) class_ok);
  a_class_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vectors_r - closes_r == int'(class_count) + int'(front_valid_r));
  a_head_until_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !close |-> (head_marker_r & o_fire_ready) == '0);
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
