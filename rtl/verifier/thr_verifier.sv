// Candidate queue and verifier lanes

// Only end markers are carried so far: no candidate can arrive while the matcher builds
// none, and an assertion checks that.
module thr_verifier
  import thr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic            i_cand_valid,
    output logic            o_cand_ready,
    input  candidate_beat_t i_cand,
    output logic            o_verified_valid,
    input  logic            i_verified_ready,
    output verified_beat_t  o_verified,

    input  logic                          i_table_req_valid,
    input  table_req_t                    i_table_req,
    output logic                          o_table_ack,
    output logic       [TABLE_DATA_W-1:0] o_table_rdata,
    output logic                          o_table_chain_error
);

  verified_beat_t marker;
  logic           table_ack_r;
  logic           table_owned;

  // Pass the end marker
  always_comb begin
    marker         = '0;
    marker.is_end  = i_cand.is_end;
    marker.pkt_num = i_cand.pkt_num;
  end

  thr_skid #(
      .WIDTH($bits(verified_beat_t))
  ) u_marker_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cand_valid),
      .o_ready(o_cand_ready),
      .i_data (marker),
      .o_valid(o_verified_valid),
      .i_ready(i_verified_ready),
      .o_data (o_verified)
  );

  // Acknowledge commands for the verifier tables, which are not stored yet
  assign table_owned = (i_table_req.table_id >= TABLE_DISP_BASE
                        && i_table_req.table_id < TABLE_DISP_BASE + 8'(BLOOM_CLASSES))
                    || (i_table_req.table_id >= TABLE_SIG_BASE
                        && i_table_req.table_id < TABLE_SIG_BASE + 8'(BLOOM_CLASSES))
                    || (i_table_req.table_id >= TABLE_LINK_BASE
                        && i_table_req.table_id < TABLE_LINK_BASE + 8'(BLOOM_CLASSES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_ack_r <= 1'b0;
    end else begin
      table_ack_r <= i_table_req_valid && table_owned;
    end
  end

  assign o_table_ack = table_ack_r;
  assign o_table_rdata = '0;

  // No bucket chain is walked yet
  assign o_table_chain_error = 1'b0;

  // Inputs not used yet
  logic unused_inputs;
  assign unused_inputs = ^{i_cand.valid, i_cand.candidates, i_table_req};

`ifndef SYNTHESIS
  // Only end markers arrive
  a_end_markers_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cand_valid |-> (i_cand.is_end && i_cand.valid == '0));
`endif

endmodule
