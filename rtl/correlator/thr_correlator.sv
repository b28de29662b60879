// Rule correlator and verdict builder

// Only the verdict builder is built so far: a packet closes when its class vector and
// both end markers are in, and its verdict carries the parse and flow flags with no rule.
module thr_correlator
  import thr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                             i_class_valid,
    output logic                             o_class_ready,
    input  logic           [HDR_CLASSES-1:0] i_class_vec,
    input  logic                             i_short_valid,
    output logic                             o_short_ready,
    input  short_beat_t                      i_short,
    input  logic                             i_verified_valid,
    output logic                             o_verified_ready,
    input  verified_beat_t                   i_verified,

    output logic     o_verdict_valid,
    input  logic     i_verdict_ready,
    output verdict_t o_verdict,

    output logic               o_match_axis_tvalid,
    input  logic               i_match_axis_tready,
    output logic [MATCH_W-1:0] o_match_axis_tdata,
    output logic               o_match_axis_tlast,

    input  logic                          i_table_req_valid,
    input  table_req_t                    i_table_req,
    output logic                          o_table_ack,
    output logic       [TABLE_DATA_W-1:0] o_table_rdata
);

  logic     verdict_in_ready;
  logic     close;
  verdict_t verdict_in;
  logic     table_ack_r;

  // Close a packet when all three inputs are in
  assign close = i_class_valid && i_short_valid && i_short.is_end && i_verified_valid
              && i_verified.is_end && verdict_in_ready;
  assign o_class_ready = close;
  assign o_short_ready = close;
  assign o_verified_ready = close;

  // Build the verdict from the packet flags
  always_comb begin
    verdict_in                = '0;
    verdict_in.not_inspected  = i_short.pkt_end.parse_flags.not_inspected;
    verdict_in.unsupported    = i_short.pkt_end.parse_flags.unsupported;
    verdict_in.fragment       = i_short.pkt_end.parse_flags.fragment;
    verdict_in.length_error   = i_short.pkt_end.parse_flags.length_error;
    verdict_in.truncated      = i_short.pkt_end.truncated;
    verdict_in.mac_error      = i_short.pkt_end.mac_error;
    verdict_in.new_flow       = i_short.pkt_end.flow_flags.new_flow;
    verdict_in.gap            = i_short.pkt_end.flow_flags.gap;
    verdict_in.retransmission = i_short.pkt_end.flow_flags.retransmission;
    verdict_in.context_error  = i_short.pkt_end.flow_flags.context_error;
    verdict_in.gen_bit        = i_short.pkt_end.gen[0];
  end

  thr_skid #(
      .WIDTH($bits(verdict_t))
  ) u_verdict_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(close),
      .o_ready(verdict_in_ready),
      .i_data (verdict_in),
      .o_valid(o_verdict_valid),
      .i_ready(i_verdict_ready),
      .o_data (o_verdict)
  );

  // Match stream stays idle
  assign o_match_axis_tvalid = 1'b0;
  assign o_match_axis_tdata  = '0;
  assign o_match_axis_tlast  = 1'b1;

  // Acknowledge commands for the correlator tables, which are not stored yet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_ack_r <= 1'b0;
    end else begin
      table_ack_r <= i_table_req_valid
          && (i_table_req.table_id == TABLE_STRING || i_table_req.table_id == TABLE_RULE_LIST
              || i_table_req.table_id == TABLE_RULE);
    end
  end

  assign o_table_ack   = table_ack_r;
  assign o_table_rdata = '0;

  // Inputs not used yet
  logic unused_inputs;
  assign unused_inputs = ^{i_class_vec, i_short.valid, i_short.events, i_short.pkt_end.pkt_num,
                           i_verified.valid, i_verified.events, i_verified.pkt_num,
                           i_match_axis_tready, i_table_req};

`ifndef SYNTHESIS
  // The three inputs describe one packet
  a_markers_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close |-> (i_short.pkt_end.pkt_num == i_verified.pkt_num));
  a_short_ends_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_short_valid |-> i_short.is_end);
  a_verified_ends_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_verified_valid |-> i_verified.is_end);
`endif

endmodule
