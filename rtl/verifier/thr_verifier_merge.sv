// Verifier merge in dispatch order

module thr_verifier_merge
  import thr_pkg::*;
  import thr_verifier_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic   i_order_valid,
    output logic   o_order_ready,
    input  order_t i_order,

    input  logic         [LANES-1:0] i_result_valid,
    output logic         [LANES-1:0] o_result_ready,
    input  lane_result_t [LANES-1:0] i_result,

    output logic           o_verified_valid,
    input  logic           i_verified_ready,
    output verified_beat_t o_verified
);

  localparam int ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);

  logic                               head_valid;
  order_t                             head;
  logic                               head_pop;
  logic           [        LANES-1:0] remaining_r;
  logic                               started_r;
  logic           [        LANES-1:0] waiting;
  logic           [        LANES-1:0] finished;
  logic                               results_ready;
  logic                               out_ready;
  logic                               fire;
  verified_beat_t                     beat;
  logic           [ORDER_COUNT_W-1:0] order_count;

  thr_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH($bits(order_t))
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_order_valid),
      .o_ready(o_order_ready),
      .i_data (i_order),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(order_count)
  );

  // Wait until every lane still working on the head beat has a result
  assign waiting = started_r ? remaining_r : head.lanes;
  assign results_ready = (waiting & ~i_result_valid) == '0;
  assign fire = head_valid && out_ready && (head.is_end || results_ready);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      finished[lane] = i_result[lane].last;
    end
  end

  // Pop the lanes with the beat, and the head once every lane has its last result
  assign o_result_ready = (fire && !head.is_end) ? waiting : '0;
  assign head_pop = fire && (head.is_end || (waiting & ~finished) == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r   <= 1'b0;
      remaining_r <= '0;
    end else if (fire && !head.is_end) begin
      started_r   <= !head_pop;
      remaining_r <= waiting & ~finished;
    end
  end

  // Gather the events of every lane, lane 0 first
  always_comb begin
    beat         = '0;
    beat.is_end  = head.is_end;
    beat.pkt_num = head.pkt_num;
    if (!head.is_end) begin
      beat.bank = head.bank;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int e = 0; e < LANE_EVENTS; e++) begin
          beat.valid[lane*LANE_EVENTS+e]  = waiting[lane] && i_result[lane].valid[e];
          beat.events[lane*LANE_EVENTS+e] = i_result[lane].events[e];
        end
      end
    end
  end

  // Skip beats that confirmed nothing
  thr_skid #(
      .WIDTH($bits(verified_beat_t))
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fire && (beat.is_end || beat.valid != '0)),
      .o_ready(out_ready),
      .i_data (beat),
      .o_valid(o_verified_valid),
      .i_ready(i_verified_ready),
      .o_data (o_verified)
  );

  logic unused_count;
  assign unused_count = ^order_count;

  // verilog_format: off
`ifndef SYNTHESIS
  logic [VERIFIED_EVENTS_PER_BEAT-1:0] bloom_id;

  // Mark events that name a Bloom-class string
  always_comb begin
    for (int slot = 0; slot < VERIFIED_EVENTS_PER_BEAT; slot++) begin
      bloom_id[slot] = 32'(beat.events[slot].event_data.string_id) < SHORT_ID_BASE;
    end
  end

  a_event_bloom_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fire |-> (beat.valid & ~bloom_id) == '0);

  a_order_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_order_valid |-> i_order.is_end == (i_order.lanes == '0));

  a_remaining_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    started_r |-> remaining_r != '0 && (remaining_r & ~head.lanes) == '0 && head_valid);

  a_pop_only_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_result_ready & ~i_result_valid) == '0);

  a_entries_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    LANE_EVENTS == BUCKET_ENTRIES);

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_verified_valid && !i_verified_ready |=> o_verified_valid && $stable(o_verified));
`endif
  // verilog_format: on

endmodule
