// Theremin-DPI top level

module thr_top
  import thr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Ingress stream
    input  logic                  i_s_axis_tvalid,
    output logic                  o_s_axis_tready,
    input  logic [    DATA_W-1:0] i_s_axis_tdata,
    input  logic [BEAT_BYTES-1:0] i_s_axis_tkeep,
    input  logic                  i_s_axis_tlast,
    input  logic                  i_s_axis_tuser,

    // Egress stream
    output logic                     o_m_axis_tvalid,
    input  logic                     i_m_axis_tready,
    output logic [       DATA_W-1:0] o_m_axis_tdata,
    output logic [   BEAT_BYTES-1:0] o_m_axis_tkeep,
    output logic                     o_m_axis_tlast,
    output logic [EGRESS_USER_W-1:0] o_m_axis_tuser,

    // Match stream
    output logic               o_match_axis_tvalid,
    input  logic               i_match_axis_tready,
    output logic [MATCH_W-1:0] o_match_axis_tdata,
    output logic               o_match_axis_tlast,

    // Context memory master, write address
    output logic                  o_m_axi_awvalid,
    input  logic                  i_m_axi_awready,
    output logic [  CTX_ID_W-1:0] o_m_axi_awid,
    output logic [CTX_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [           7:0] o_m_axi_awlen,
    output logic [           2:0] o_m_axi_awsize,
    output logic [           1:0] o_m_axi_awburst,

    // Context memory master, write data and response
    output logic                    o_m_axi_wvalid,
    input  logic                    i_m_axi_wready,
    output logic [  CTX_DATA_W-1:0] o_m_axi_wdata,
    output logic [CTX_DATA_W/8-1:0] o_m_axi_wstrb,
    output logic                    o_m_axi_wlast,
    input  logic                    i_m_axi_bvalid,
    output logic                    o_m_axi_bready,
    input  logic [    CTX_ID_W-1:0] i_m_axi_bid,
    input  logic [             1:0] i_m_axi_bresp,

    // Context memory master, read
    output logic                  o_m_axi_arvalid,
    input  logic                  i_m_axi_arready,
    output logic [  CTX_ID_W-1:0] o_m_axi_arid,
    output logic [CTX_ADDR_W-1:0] o_m_axi_araddr,
    output logic [           7:0] o_m_axi_arlen,
    output logic [           2:0] o_m_axi_arsize,
    output logic [           1:0] o_m_axi_arburst,
    input  logic                  i_m_axi_rvalid,
    output logic                  o_m_axi_rready,
    input  logic [  CTX_ID_W-1:0] i_m_axi_rid,
    input  logic [CTX_DATA_W-1:0] i_m_axi_rdata,
    input  logic [           1:0] i_m_axi_rresp,
    input  logic                  i_m_axi_rlast,

    // Register slave
    input  logic                    i_s_axil_awvalid,
    output logic                    o_s_axil_awready,
    input  logic [  REG_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic                    i_s_axil_wvalid,
    output logic                    o_s_axil_wready,
    input  logic [  REG_DATA_W-1:0] i_s_axil_wdata,
    input  logic [REG_DATA_W/8-1:0] i_s_axil_wstrb,
    output logic                    o_s_axil_bvalid,
    input  logic                    i_s_axil_bready,
    output logic [             1:0] o_s_axil_bresp,
    input  logic                    i_s_axil_arvalid,
    output logic                    o_s_axil_arready,
    input  logic [  REG_ADDR_W-1:0] i_s_axil_araddr,
    output logic                    o_s_axil_rvalid,
    input  logic                    i_s_axil_rready,
    output logic [  REG_DATA_W-1:0] o_s_axil_rdata,
    output logic [             1:0] o_s_axil_rresp
);

  // Control outputs
  logic                                            inspect_en;
  logic                                            flow_en;
  logic            [               CTX_ADDR_W-1:0] ctx_base;
  gen_state_t                                      gen_state;
  logic                                            table_req_valid;
  table_req_t                                      table_req;
  logic                                            table_ack;
  logic            [             TABLE_DATA_W-1:0] table_rdata;

  // Table bus answers
  logic                                            classifier_table_ack;
  logic            [             TABLE_DATA_W-1:0] classifier_table_rdata;
  logic                                            matcher_table_ack;
  logic            [             TABLE_DATA_W-1:0] matcher_table_rdata;
  logic                                            verifier_table_ack;
  logic            [             TABLE_DATA_W-1:0] verifier_table_rdata;
  logic                                            correlator_table_ack;
  logic            [             TABLE_DATA_W-1:0] correlator_table_rdata;

  // Packet accounting
  logic                                            credit_return;
  logic                                            pkt_start_valid;
  logic                                            pkt_start_bank;
  logic                                            pkt_leave_valid;
  logic                                            pkt_leave_bank;
  verdict_t                                        leave_verdict;
  logic            [                  COUNT_W-1:0] leave_bytes;

  // Event counts
  cand_count_t                                     cand_count;
  logic            [      SHORT_EVENT_COUNT_W-1:0] short_count;
  logic            [          CONFIRM_COUNT_W-1:0] confirmed_count;
  logic                                            cache_hit;
  logic                                            cache_miss;

  // Parser outputs
  logic                                            frame_valid;
  logic                                            frame_ready;
  frame_beat_t                                     frame;
  logic                                            parser_payload_valid;
  logic                                            parser_payload_ready;
  payload_beat_t                                   parser_payload;
  logic                                            class_header_valid;
  logic                                            class_header_ready;
  logic                                            flow_header_valid;
  logic                                            flow_header_ready;
  header_rec_t                                     header;
  logic                                            end_valid;
  logic                                            end_ready;
  end_rec_t                                        end_rec;

  // Payload queue output
  logic                                            payload_valid;
  logic                                            payload_ready;
  payload_beat_t                                   payload;
  logic            [$clog2(PAYLOAD_Q_BEATS+1)-1:0] payload_count;

  // Classifier output
  logic                                            class_valid;
  logic                                            class_ready;
  logic            [              HDR_CLASSES-1:0] class_vec;

  // Flow manager outputs
  logic                                            desc_valid;
  logic                                            desc_ready;
  flow_desc_t                                      desc;
  logic                                            tail_read_valid;
  logic                                            tail_read_ready;
  logic            [               CACHE_ID_W-1:0] tail_read_entry;
  logic                                            tail_rsp_valid;
  tail_rec_t                                       tail_rsp;
  logic                                            tail_write_valid;
  logic                                            tail_write_ready;
  tail_write_t                                     tail_write;
  logic                                            axi_read_error;
  logic                                            axi_write_error;
  logic                                            table_chain_error;

  // Matcher outputs
  logic                                            short_valid;
  logic                                            short_ready;
  short_beat_t                                     short_beat;
  logic                                            cand_valid;
  logic                                            cand_ready;
  candidate_beat_t                                 cand_beat;

  // Verifier output
  logic                                            verified_valid;
  logic                                            verified_ready;
  verified_beat_t                                  verified_beat;

  // Correlator output
  logic                                            verdict_valid;
  logic                                            verdict_ready;
  verdict_t                                        verdict;

  // Registers, table access and generations
  thr_control u_control (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_s_axil_awvalid   (i_s_axil_awvalid),
      .o_s_axil_awready   (o_s_axil_awready),
      .i_s_axil_awaddr    (i_s_axil_awaddr),
      .i_s_axil_wvalid    (i_s_axil_wvalid),
      .o_s_axil_wready    (o_s_axil_wready),
      .i_s_axil_wdata     (i_s_axil_wdata),
      .i_s_axil_wstrb     (i_s_axil_wstrb),
      .o_s_axil_bvalid    (o_s_axil_bvalid),
      .i_s_axil_bready    (i_s_axil_bready),
      .o_s_axil_bresp     (o_s_axil_bresp),
      .i_s_axil_arvalid   (i_s_axil_arvalid),
      .o_s_axil_arready   (o_s_axil_arready),
      .i_s_axil_araddr    (i_s_axil_araddr),
      .o_s_axil_rvalid    (o_s_axil_rvalid),
      .i_s_axil_rready    (i_s_axil_rready),
      .o_s_axil_rdata     (o_s_axil_rdata),
      .o_s_axil_rresp     (o_s_axil_rresp),
      .o_inspect_en       (inspect_en),
      .o_flow_en          (flow_en),
      .o_ctx_base         (ctx_base),
      .o_gen              (gen_state),
      .o_table_req_valid  (table_req_valid),
      .o_table_req        (table_req),
      .i_table_ack        (table_ack),
      .i_table_rdata      (table_rdata),
      .i_pkt_start_valid  (pkt_start_valid),
      .i_pkt_start_bank   (pkt_start_bank),
      .i_pkt_leave_valid  (pkt_leave_valid),
      .i_pkt_leave_bank   (pkt_leave_bank),
      .i_leave_verdict    (leave_verdict),
      .i_leave_bytes      (leave_bytes),
      .i_cand_count       (cand_count),
      .i_short_count      (short_count),
      .i_confirmed_count  (confirmed_count),
      .i_cache_hit        (cache_hit),
      .i_cache_miss       (cache_miss),
      .i_axi_read_error   (axi_read_error),
      .i_axi_write_error  (axi_write_error),
      .i_table_chain_error(table_chain_error)
  );

  // Combine table answers, only the owner of a table answers
  assign table_ack = classifier_table_ack | matcher_table_ack | verifier_table_ack
                   | correlator_table_ack;
  assign table_rdata = classifier_table_rdata | matcher_table_rdata | verifier_table_rdata
                     | correlator_table_rdata;

  // Parser
  thr_parser u_parser (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_s_axis_tvalid     (i_s_axis_tvalid),
      .o_s_axis_tready     (o_s_axis_tready),
      .i_s_axis_tdata      (i_s_axis_tdata),
      .i_s_axis_tkeep      (i_s_axis_tkeep),
      .i_s_axis_tlast      (i_s_axis_tlast),
      .i_s_axis_tuser      (i_s_axis_tuser),
      .i_inspect_en        (inspect_en),
      .i_gen               (gen_state),
      .i_credit_return     (credit_return),
      .o_pkt_start_valid   (pkt_start_valid),
      .o_pkt_start_bank    (pkt_start_bank),
      .o_frame_valid       (frame_valid),
      .i_frame_ready       (frame_ready),
      .o_frame             (frame),
      .o_payload_valid     (parser_payload_valid),
      .i_payload_ready     (parser_payload_ready),
      .o_payload           (parser_payload),
      .o_class_header_valid(class_header_valid),
      .i_class_header_ready(class_header_ready),
      .o_flow_header_valid (flow_header_valid),
      .i_flow_header_ready (flow_header_ready),
      .o_header            (header),
      .o_end_valid         (end_valid),
      .i_end_ready         (end_ready),
      .o_end               (end_rec)
  );

  // Payload queue
  thr_fifo #(
      .DEPTH(PAYLOAD_Q_BEATS),
      .WIDTH($bits(payload_beat_t))
  ) u_payload_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(parser_payload_valid),
      .o_ready(parser_payload_ready),
      .i_data (parser_payload),
      .o_valid(payload_valid),
      .i_ready(payload_ready),
      .o_data (payload),
      .o_count(payload_count)
  );

  // Header classifier
  thr_classifier u_classifier (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_header_valid   (class_header_valid),
      .o_header_ready   (class_header_ready),
      .i_header         (header),
      .o_class_valid    (class_valid),
      .i_class_ready    (class_ready),
      .o_class_vec      (class_vec),
      .i_table_req_valid(table_req_valid),
      .i_table_req      (table_req),
      .o_table_ack      (classifier_table_ack),
      .o_table_rdata    (classifier_table_rdata)
  );

  // Flow context manager
  thr_flow u_flow (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flow_en         (flow_en),
      .i_ctx_base        (ctx_base),
      .i_header_valid    (flow_header_valid),
      .o_header_ready    (flow_header_ready),
      .i_header          (header),
      .i_end_valid       (end_valid),
      .o_end_ready       (end_ready),
      .i_end             (end_rec),
      .o_desc_valid      (desc_valid),
      .i_desc_ready      (desc_ready),
      .o_desc            (desc),
      .i_tail_read_valid (tail_read_valid),
      .o_tail_read_ready (tail_read_ready),
      .i_tail_read_entry (tail_read_entry),
      .o_tail_rsp_valid  (tail_rsp_valid),
      .o_tail_rsp        (tail_rsp),
      .i_tail_write_valid(tail_write_valid),
      .o_tail_write_ready(tail_write_ready),
      .i_tail_write      (tail_write),
      .o_axi_read_error  (axi_read_error),
      .o_axi_write_error (axi_write_error),
      .o_cache_hit       (cache_hit),
      .o_cache_miss      (cache_miss),
      .o_m_axi_awvalid   (o_m_axi_awvalid),
      .i_m_axi_awready   (i_m_axi_awready),
      .o_m_axi_awid      (o_m_axi_awid),
      .o_m_axi_awaddr    (o_m_axi_awaddr),
      .o_m_axi_awlen     (o_m_axi_awlen),
      .o_m_axi_awsize    (o_m_axi_awsize),
      .o_m_axi_awburst   (o_m_axi_awburst),
      .o_m_axi_wvalid    (o_m_axi_wvalid),
      .i_m_axi_wready    (i_m_axi_wready),
      .o_m_axi_wdata     (o_m_axi_wdata),
      .o_m_axi_wstrb     (o_m_axi_wstrb),
      .o_m_axi_wlast     (o_m_axi_wlast),
      .i_m_axi_bvalid    (i_m_axi_bvalid),
      .o_m_axi_bready    (o_m_axi_bready),
      .i_m_axi_bid       (i_m_axi_bid),
      .i_m_axi_bresp     (i_m_axi_bresp),
      .o_m_axi_arvalid   (o_m_axi_arvalid),
      .i_m_axi_arready   (i_m_axi_arready),
      .o_m_axi_arid      (o_m_axi_arid),
      .o_m_axi_araddr    (o_m_axi_araddr),
      .o_m_axi_arlen     (o_m_axi_arlen),
      .o_m_axi_arsize    (o_m_axi_arsize),
      .o_m_axi_arburst   (o_m_axi_arburst),
      .i_m_axi_rvalid    (i_m_axi_rvalid),
      .o_m_axi_rready    (o_m_axi_rready),
      .i_m_axi_rid       (i_m_axi_rid),
      .i_m_axi_rdata     (i_m_axi_rdata),
      .i_m_axi_rresp     (i_m_axi_rresp),
      .i_m_axi_rlast     (i_m_axi_rlast)
  );

  // Window matcher
  thr_matcher u_matcher (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_desc_valid      (desc_valid),
      .o_desc_ready      (desc_ready),
      .i_desc            (desc),
      .i_payload_valid   (payload_valid),
      .o_payload_ready   (payload_ready),
      .i_payload         (payload),
      .o_tail_read_valid (tail_read_valid),
      .i_tail_read_ready (tail_read_ready),
      .o_tail_read_entry (tail_read_entry),
      .i_tail_rsp_valid  (tail_rsp_valid),
      .i_tail_rsp        (tail_rsp),
      .o_tail_write_valid(tail_write_valid),
      .i_tail_write_ready(tail_write_ready),
      .o_tail_write      (tail_write),
      .o_short_valid     (short_valid),
      .i_short_ready     (short_ready),
      .o_short           (short_beat),
      .o_cand_valid      (cand_valid),
      .i_cand_ready      (cand_ready),
      .o_cand            (cand_beat),
      .o_cand_count      (cand_count),
      .o_short_count     (short_count),
      .i_table_req_valid (table_req_valid),
      .i_table_req       (table_req),
      .o_table_ack       (matcher_table_ack),
      .o_table_rdata     (matcher_table_rdata)
  );

  // Candidate queue and verifier lanes
  thr_verifier u_verifier (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cand_valid       (cand_valid),
      .o_cand_ready       (cand_ready),
      .i_cand             (cand_beat),
      .o_verified_valid   (verified_valid),
      .i_verified_ready   (verified_ready),
      .o_verified         (verified_beat),
      .o_confirmed_count  (confirmed_count),
      .i_table_req_valid  (table_req_valid),
      .i_table_req        (table_req),
      .o_table_ack        (verifier_table_ack),
      .o_table_rdata      (verifier_table_rdata),
      .o_table_chain_error(table_chain_error)
  );

  // Rule correlator and verdict builder
  thr_correlator u_correlator (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_class_valid      (class_valid),
      .o_class_ready      (class_ready),
      .i_class_vec        (class_vec),
      .i_short_valid      (short_valid),
      .o_short_ready      (short_ready),
      .i_short            (short_beat),
      .i_verified_valid   (verified_valid),
      .o_verified_ready   (verified_ready),
      .i_verified         (verified_beat),
      .o_verdict_valid    (verdict_valid),
      .i_verdict_ready    (verdict_ready),
      .o_verdict          (verdict),
      .o_match_axis_tvalid(o_match_axis_tvalid),
      .i_match_axis_tready(i_match_axis_tready),
      .o_match_axis_tdata (o_match_axis_tdata),
      .o_match_axis_tlast (o_match_axis_tlast),
      .i_table_req_valid  (table_req_valid),
      .i_table_req        (table_req),
      .o_table_ack        (correlator_table_ack),
      .o_table_rdata      (correlator_table_rdata)
  );

  // Packet buffer, verdict queue and egress
  thr_egress u_egress (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_frame_valid    (frame_valid),
      .o_frame_ready    (frame_ready),
      .i_frame          (frame),
      .i_verdict_valid  (verdict_valid),
      .o_verdict_ready  (verdict_ready),
      .i_verdict        (verdict),
      .o_credit_return  (credit_return),
      .o_pkt_leave_valid(pkt_leave_valid),
      .o_pkt_leave_bank (pkt_leave_bank),
      .o_leave_verdict  (leave_verdict),
      .o_leave_bytes    (leave_bytes),
      .o_m_axis_tvalid  (o_m_axis_tvalid),
      .i_m_axis_tready  (i_m_axis_tready),
      .o_m_axis_tdata   (o_m_axis_tdata),
      .o_m_axis_tkeep   (o_m_axis_tkeep),
      .o_m_axis_tlast   (o_m_axis_tlast),
      .o_m_axis_tuser   (o_m_axis_tuser)
  );

`ifndef SYNTHESIS
  a_payload_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) payload_count <= ($bits(
      payload_count
  ))'(PAYLOAD_Q_BEATS));
`endif

endmodule
