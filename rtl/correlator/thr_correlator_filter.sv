// Bloom-class event filter

module thr_correlator_filter
  import thr_pkg::*;
  import thr_correlator_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic           i_beat_valid,
    output logic           o_beat_ready,
    input  verified_beat_t i_beat,

    output logic      o_vec_valid,
    input  logic      i_vec_ready,
    output pass_vec_t o_vec
);

  localparam int VEC_DEPTH = 32;
  localparam int VEC_COUNT_W = $clog2(VEC_DEPTH + 1);
  localparam int HEAD_DEPTH = 2;
  localparam int HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam int MARK_LEAVES = 1 << $clog2(FILTER_PORTS);

  logic                                                    accept;
  logic             [  VEC_COUNT_W-1:0]                    vec_count;
  logic                                                    vec_push;
  logic                                                    vec_ready;
  pass_vec_t                                               vec_in;
  logic                                                    stored_valid;
  pass_vec_t                                               stored_head;
  logic                                                    head_ready;
  logic             [ HEAD_COUNT_W-1:0]                    head_count;
  logic             [ FILTER_PORTS-1:0]                    port_valid;

  logic                                                    f1_valid_r;
  logic                                                    f1_end_r;
  logic                                                    f1_bank_r;
  logic             [ FILTER_PORTS-1:0]                    f1_event_valid_r;
  confirmed_event_t [ FILTER_PORTS-1:0]                    f1_events_r;
  logic             [ FILTER_PORTS-1:0]                    f1_qualified;
  logic             [ FILTER_PORTS-1:0][ FILTER_PORTS-1:0] f1_earlier;
  logic             [ FILTER_PORTS-1:0]                    f1_beaten;
  logic             [ FILTER_PORTS-1:0]                    f1_below_hi;

  logic                                                    f2_valid_r;
  logic                                                    f2_end_r;
  logic                                                    f2_bank_r;
  logic             [ FILTER_PORTS-1:0]                    f2_candidate_r;
  logic             [ FILTER_PORTS-1:0]                    f2_below_hi_r;
  string_event_t    [ FILTER_PORTS-1:0]                    f2_events_r;
  logic             [ FILTER_PORTS-1:0]                    f2_first;

  logic             [ FILTER_PORTS-1:0][BLOOM_STRINGS-1:0] port_mark;
  logic             [2*MARK_LEAVES-2:0][BLOOM_STRINGS-1:0] mark_tree;
  logic             [BLOOM_STRINGS-1:0]                    done_r;
  logic             [BLOOM_STRINGS-1:0]                    done_nxt;

  // Keep only events of Bloom-class strings
  always_comb begin
    for (int port = 0; port < FILTER_PORTS; port++) begin
      port_valid[port] = i_beat.valid[port] && !i_beat.is_end
                      && 32'(i_beat.events[port].event_data.string_id) < BLOOM_STRINGS;
    end
  end

  // Take a beat when the output has room for it and the two beats ahead
  assign accept       = i_beat_valid && vec_count <= VEC_COUNT_W'(VEC_DEPTH - 3);
  assign o_beat_ready = accept;

  // Stage 1 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r <= 1'b0;
    end else begin
      f1_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      f1_end_r         <= i_beat.is_end;
      f1_bank_r        <= i_beat.bank;
      f1_event_valid_r <= port_valid;
      f1_events_r      <= i_beat.events;
    end
  end

  // Compare each event with the bounds it carries
  always_comb begin
    for (int port = 0; port < FILTER_PORTS; port++) begin
      f1_qualified[port] = f1_event_valid_r[port]
          && f1_events_r[port].event_data.end_pos >= f1_events_r[port].bounds.lo;
      f1_below_hi[port] = f1_events_r[port].event_data.end_pos <= f1_events_r[port].bounds.hi;
    end
  end

  // Find the earlier occurrences of each event's string in the same beat
  always_comb begin
    for (int port = 0; port < FILTER_PORTS; port++) begin
      for (int other = 0; other < FILTER_PORTS; other++) begin
        f1_earlier[port][other] = other != port
            && f1_events_r[other].event_data.string_id == f1_events_r[port].event_data.string_id
            && (f1_events_r[other].event_data.end_pos < f1_events_r[port].event_data.end_pos
                || (f1_events_r[other].event_data.end_pos == f1_events_r[port].event_data.end_pos
                    && other < port));
      end
    end
  end

  // Drop an event when an earlier occurrence qualifies
  always_comb begin
    for (int port = 0; port < FILTER_PORTS; port++) begin
      f1_beaten[port] = |(f1_earlier[port] & f1_qualified);
    end
  end

  // Stage 2 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f2_valid_r <= 1'b0;
    end else begin
      f2_valid_r <= f1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (f1_valid_r) begin
      f2_end_r       <= f1_end_r;
      f2_bank_r      <= f1_bank_r;
      f2_candidate_r <= f1_qualified & ~f1_beaten;
      f2_below_hi_r  <= f1_below_hi;
      for (int port = 0; port < FILTER_PORTS; port++) begin
        f2_events_r[port] <= f1_events_r[port].event_data;
      end
    end
  end

  // Pass the first qualifying occurrence
  always_comb begin
    for (int port = 0; port < FILTER_PORTS; port++) begin
      f2_first[port] = f2_valid_r && f2_candidate_r[port]
                    && !done_r[BLOOM_ID_W'(f2_events_r[port].string_id)];
    end
  end

  // Decode the string of every qualifying event. A string already done is marked
  // again, which keeps the done read out of the update path.
  always_comb begin
    for (int port = 0; port < FILTER_PORTS; port++) begin
      port_mark[port] = '0;
      port_mark[port][BLOOM_ID_W'(f2_events_r[port].string_id)] = f2_valid_r && f2_candidate_r[port];
    end
  end

  // OR the marks of all ports in a balanced tree, leaves last
  for (genvar leaf = 0; leaf < MARK_LEAVES; leaf++) begin : g_leaf
    if (leaf < FILTER_PORTS) begin : g_port
      assign mark_tree[MARK_LEAVES-1+leaf] = port_mark[leaf];
    end else begin : g_pad
      assign mark_tree[MARK_LEAVES-1+leaf] = '0;
    end
  end

  for (genvar node = 0; node < MARK_LEAVES - 1; node++) begin : g_node
    assign mark_tree[node] = mark_tree[2*node+1] | mark_tree[2*node+2];
  end

  // Mark the strings done, clear them at the end of the packet
  assign done_nxt = (f2_valid_r && f2_end_r) ? '0 : done_r | mark_tree[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
    end else begin
      done_r <= done_nxt;
    end
  end

  // Queue beats that pass an event, and every end marker
  assign vec_in.is_end = f2_end_r;
  assign vec_in.bank   = f2_bank_r;
  assign vec_in.pass   = f2_first & f2_below_hi_r;
  assign vec_in.events = f2_events_r;
  assign vec_push      = f2_valid_r && (f2_end_r || vec_in.pass != '0);

  thr_fifo #(
      .DEPTH(VEC_DEPTH),
      .WIDTH($bits(pass_vec_t))
  ) u_vec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(vec_push),
      .o_ready(vec_ready),
      .i_data (vec_in),
      .o_valid(stored_valid),
      .i_ready(head_ready),
      .o_data (stored_head),
      .o_count(vec_count)
  );

  // Move the head into flops. The consumer decides its pop late in the cycle, and that
  // decision would otherwise drive the read enable of every RAM of the queue.
  thr_fifo #(
      .DEPTH(HEAD_DEPTH),
      .WIDTH($bits(pass_vec_t))
  ) u_head_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stored_valid),
      .o_ready(head_ready),
      .i_data (stored_head),
      .o_valid(o_vec_valid),
      .i_ready(i_vec_ready),
      .o_data (o_vec),
      .o_count(head_count)
  );

  logic unused_ready;
  assign unused_ready = ^{vec_ready, head_count};

  // Verible does not converge on properties that span lines, so they stay unformatted.
  // verilog_format: off
`ifndef SYNTHESIS
  logic                     last_valid_r;
  logic [    PKT_NUM_W-1:0] last_pkt_r;
  int                       inside_r;
  logic [BLOOM_STRINGS-1:0] passed_r;
  logic                     vec_pop;
  logic                     pass_repeat;

  assign vec_pop = o_vec_valid && i_vec_ready;

  // Look for a string handed out twice in one packet
  always_comb begin
    logic [BLOOM_STRINGS-1:0] seen;
    seen        = passed_r;
    pass_repeat = 1'b0;
    for (int port = 0; port < FILTER_PORTS; port++) begin
      if (o_vec.pass[port]) begin
        pass_repeat = pass_repeat || seen[BLOOM_ID_W'(o_vec.events[port].string_id)];
        seen[BLOOM_ID_W'(o_vec.events[port].string_id)] = 1'b1;
      end
    end
  end

  // Remember the packet of the previous beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else if (accept) begin
      last_valid_r <= !i_beat.is_end;
      last_pkt_r   <= i_beat.pkt_num;
    end
  end

  // Count beats between the input and the consumer, less those dropped for passing nothing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inside_r <= 0;
    end else begin
      inside_r <= inside_r + int'(accept) - int'(vec_pop) - int'(f2_valid_r && !vec_push);
    end
  end

  // Collect the strings handed out in the packet at the output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (vec_pop && o_vec.is_end)) begin
      passed_r <= '0;
    end else if (vec_pop) begin
      for (int port = 0; port < FILTER_PORTS; port++) begin
        if (o_vec.pass[port]) begin
          passed_r[BLOOM_ID_W'(o_vec.events[port].string_id)] <= 1'b1;
        end
      end
    end
  end

  a_vec_no_loss : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inside_r == int'(f1_valid_r) + int'(f2_valid_r) + int'(vec_count) + int'(head_count));
  a_pass_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vec_pop |-> !pass_repeat);
  a_bloom_ids : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (port_valid == (i_beat.valid & {FILTER_PORTS{!i_beat.is_end}})));
  a_end_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && i_beat.is_end |-> i_beat.valid == '0);
  a_in_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && last_valid_r |-> i_beat.pkt_num == last_pkt_r
      || i_beat.pkt_num == last_pkt_r + 1'b1);
`endif
  // verilog_format: on

endmodule
