// Window matcher

// Only the packet framing is built so far: each packet's payload is consumed and closed
// with an end marker on both event streams, and no string is searched.
module thr_matcher
  import thr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic          i_desc_valid,
    output logic          o_desc_ready,
    input  flow_desc_t    i_desc,
    input  logic          i_payload_valid,
    output logic          o_payload_ready,
    input  payload_beat_t i_payload,

    output logic                         o_tail_read_valid,
    input  logic                         i_tail_read_ready,
    output logic        [CACHE_ID_W-1:0] o_tail_read_entry,
    input  logic                         i_tail_rsp_valid,
    input  tail_rec_t                    i_tail_rsp,
    output logic                         o_tail_write_valid,
    input  logic                         i_tail_write_ready,
    output tail_write_t                  o_tail_write,

    output logic            o_short_valid,
    input  logic            i_short_ready,
    output short_beat_t     o_short,
    output logic            o_cand_valid,
    input  logic            i_cand_ready,
    output candidate_beat_t o_cand,

    input  logic                          i_table_req_valid,
    input  table_req_t                    i_table_req,
    output logic                          o_table_ack,
    output logic       [TABLE_DATA_W-1:0] o_table_rdata
);

  logic            short_in_ready;
  logic            cand_in_ready;
  logic            end_beat;
  logic            end_fire;
  short_beat_t     short_in;
  candidate_beat_t cand_in;
  logic            table_ack_r;

  // Close a packet on its last payload beat
  assign end_beat        = i_desc_valid && i_payload_valid && i_payload.last;
  assign end_fire        = end_beat && short_in_ready && cand_in_ready;
  assign o_payload_ready = i_desc_valid && (!i_payload.last || (short_in_ready && cand_in_ready));
  assign o_desc_ready    = end_fire;

  // Build both end markers
  always_comb begin
    short_in                     = '0;
    short_in.is_end              = 1'b1;
    short_in.pkt_end.pkt_num     = i_desc.pkt_num;
    short_in.pkt_end.gen         = i_desc.gen;
    short_in.pkt_end.parse_flags = i_desc.parse_flags;
    short_in.pkt_end.flow_flags  = i_desc.flow_flags;
    short_in.pkt_end.mac_error   = i_payload.mac_error;
    short_in.pkt_end.truncated   = i_payload.truncated;
    cand_in                      = '0;
    cand_in.is_end               = 1'b1;
    cand_in.pkt_num              = i_desc.pkt_num;
  end

  thr_skid #(
      .WIDTH($bits(short_beat_t))
  ) u_short_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(end_beat && cand_in_ready),
      .o_ready(short_in_ready),
      .i_data (short_in),
      .o_valid(o_short_valid),
      .i_ready(i_short_ready),
      .o_data (o_short)
  );

  thr_skid #(
      .WIDTH($bits(candidate_beat_t))
  ) u_cand_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(end_beat && short_in_ready),
      .o_ready(cand_in_ready),
      .i_data (cand_in),
      .o_valid(o_cand_valid),
      .i_ready(i_cand_ready),
      .o_data (o_cand)
  );

  // Leave the tail arrays alone
  assign o_tail_read_valid  = 1'b0;
  assign o_tail_read_entry  = '0;
  assign o_tail_write_valid = 1'b0;
  assign o_tail_write       = '0;

  // Acknowledge commands for the matcher tables, which are not stored yet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_ack_r <= 1'b0;
    end else begin
      table_ack_r <= i_table_req_valid
          && (i_table_req.table_id == TABLE_H3_SEED || i_table_req.table_id == TABLE_SHORT
              || (i_table_req.table_id >= TABLE_BLOOM_BASE
                  && i_table_req.table_id < TABLE_BLOOM_BASE + 8'(BLOOM_CLASSES * BLOOM_HASHES)));
    end
  end

  assign o_table_ack   = table_ack_r;
  assign o_table_rdata = '0;

  // Inputs that the framing leaves unused
  logic unused_inputs;
  assign unused_inputs = ^{i_tail_read_ready, i_tail_rsp_valid, i_tail_rsp, i_tail_write_ready,
                           i_desc.has_context, i_desc.entry, i_desc.carry, i_desc.advance,
                           i_desc.inspect, i_payload.data, i_payload.count, i_table_req};

`ifndef SYNTHESIS
  // Payload beats only move under a descriptor
  a_payload_under_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_payload_valid && o_payload_ready) |-> i_desc_valid);
  a_end_markers_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_fire |-> (short_in_ready && cand_in_ready));
`endif

endmodule
