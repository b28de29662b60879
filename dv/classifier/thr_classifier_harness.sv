// Classifier harness

module thr_classifier_harness
  import thr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Header record fields
    input  logic                 i_header_valid,
    output logic                 o_header_ready,
    input  logic [PKT_NUM_W-1:0] i_pkt_num,
    input  logic [    GEN_W-1:0] i_gen,
    input  logic                 i_inspect,
    input  logic [          3:0] i_flags,
    input  logic                 i_ip_valid,
    input  logic                 i_ipv6,
    input  logic                 i_l4_valid,
    input  logic                 i_tcp,
    input  logic [        127:0] i_src_addr,
    input  logic [        127:0] i_dst_addr,
    input  logic [          7:0] i_protocol,
    input  logic [         15:0] i_src_port,
    input  logic [         15:0] i_dst_port,
    input  logic [          7:0] i_tcp_flags,
    input  logic [         31:0] i_seq,
    input  logic [ IP_LEN_W-1:0] i_payload_len,

    // Class vectors
    output logic                   o_class_valid,
    input  logic                   i_class_ready,
    output logic [HDR_CLASSES-1:0] o_class_vec,

    // Table bus fields
    input  logic                     i_table_req_valid,
    input  logic                     i_table_write,
    input  logic                     i_table_bank,
    input  logic [   TABLE_ID_W-1:0] i_table_id,
    input  logic [TABLE_INDEX_W-1:0] i_table_index,
    input  logic [ TABLE_DATA_W-1:0] i_table_data,
    output logic                     o_table_ack,
    output logic [ TABLE_DATA_W-1:0] o_table_rdata
);

  header_rec_t header;
  table_req_t  table_req;

  // Assemble the records
  always_comb begin
    header             = '0;
    header.pkt_num     = i_pkt_num;
    header.gen         = i_gen;
    header.inspect     = i_inspect;
    header.flags       = i_flags;
    header.ip_valid    = i_ip_valid;
    header.ipv6        = i_ipv6;
    header.l4_valid    = i_l4_valid;
    header.tcp         = i_tcp;
    header.src_addr    = i_src_addr;
    header.dst_addr    = i_dst_addr;
    header.protocol    = i_protocol;
    header.src_port    = i_src_port;
    header.dst_port    = i_dst_port;
    header.tcp_flags   = i_tcp_flags;
    header.seq         = i_seq;
    header.payload_len = i_payload_len;
  end

  always_comb begin
    table_req          = '0;
    table_req.write    = i_table_write;
    table_req.bank     = i_table_bank;
    table_req.table_id = i_table_id;
    table_req.index    = i_table_index;
    table_req.data     = i_table_data;
  end

  thr_classifier u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_header_valid   (i_header_valid),
      .o_header_ready   (o_header_ready),
      .i_header         (header),
      .o_class_valid    (o_class_valid),
      .i_class_ready    (i_class_ready),
      .o_class_vec      (o_class_vec),
      .i_table_req_valid(i_table_req_valid),
      .i_table_req      (table_req),
      .o_table_ack      (o_table_ack),
      .o_table_rdata    (o_table_rdata)
  );

endmodule
