// Header classifier

module thr_classifier
  import thr_pkg::*;
  import thr_classifier_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Header records
    input  logic        i_header_valid,
    output logic        o_header_ready,
    input  header_rec_t i_header,

    // Class vectors to the correlator
    output logic                   o_class_valid,
    input  logic                   i_class_ready,
    output logic [HDR_CLASSES-1:0] o_class_vec,

    // Table bus
    input  logic                          i_table_req_valid,
    input  table_req_t                    i_table_req,
    output logic                          o_table_ack,
    output logic       [TABLE_DATA_W-1:0] o_table_rdata
);

  // Cycles from an accepted header record to the push of its class vector
  localparam int LATENCY = 4;
  localparam int FIFO_DEPTH = 64;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int TABLE_ACK_LATENCY = 2;

  // Stage one, header fields
  logic accept;
  logic s1_valid_r;
  logic s1_bank_r;
  logic s1_ip_valid_r;
  logic s1_ipv6_r;
  logic s1_l4_valid_r;
  logic s1_tcp_r;
  logic [ADDR_W-1:0] s1_src_addr_r;
  logic [ADDR_W-1:0] s1_dst_addr_r;
  logic [PROTO_W-1:0] s1_protocol_r;
  logic [PORT_W-1:0] s1_src_port_r;
  logic [PORT_W-1:0] s1_dst_port_r;
  logic [FLAGS_W-1:0] s1_tcp_flags_r;

  // Stage two, entry and range hits
  logic s2_valid_r;
  logic s2_bank_r;
  logic s2_ip_valid_r;
  logic s2_ipv6_r;
  logic s2_l4_valid_r;
  logic s2_tcp_r;
  logic [PROTO_W-1:0] s2_protocol_r;
  logic [FLAGS_W-1:0] s2_tcp_flags_r;
  logic [ADDR_ENTRIES-1:0] s2_src_addr_hit;
  logic [ADDR_ENTRIES-1:0] s2_dst_addr_hit;
  logic [PORT_RANGES-1:0] s2_src_range_hit;
  logic [PORT_RANGES-1:0] s2_dst_range_hit;

  // Stages three and four, class vector
  logic s3_valid_r;
  logic [HDR_CLASSES-1:0] s3_class_vec;
  logic s4_valid_r;
  logic [HDR_CLASSES-1:0] s4_class_vec_r;

  // Output FIFO and credits
  logic fifo_ready;
  logic fifo_valid;
  logic fifo_pop;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic [FIFO_COUNT_W-1:0] credit_r;
  logic [FIFO_COUNT_W-1:0] credit_nxt;

  // Table request
  logic req_owned;
  logic req_valid_r;
  logic req_write_r;
  logic req_bank_r;
  logic req_addr_r;
  logic req_range_r;
  logic req_class_r;
  logic [CLASS_ID_W-1:0] req_index_r;
  logic [ENTRY_W-1:0] req_data_r;
  logic [ENTRY_W-1:0] addr_rdata;
  logic [ENTRY_W-1:0] range_rdata;
  logic [ENTRY_W-1:0] class_rdata;
  logic [ENTRY_W-1:0] rdata_nxt;
  logic ack_r;
  logic [ENTRY_W-1:0] rdata_r;

  // Fields no classifier condition uses
  logic unused_header;
  logic unused_req;
  assign unused_header = ^{
      i_header.pkt_num,
      i_header.gen[GEN_W-1:1],
      i_header.inspect,
      i_header.flags,
      i_header.seq,
      i_header.payload_len
  };
  assign unused_req = ^{
      i_table_req.index[TABLE_INDEX_W-1:CLASS_ID_W],
      i_table_req.data[TABLE_DATA_W-1:ENTRY_W]
  };

  // Admit a record only when the FIFO has room for it and every record ahead
  assign o_header_ready = i_rst_n && credit_r != '0;
  assign accept = i_header_valid && o_header_ready;

  // Capture the header record
  always_ff @(posedge i_clk) begin
    if (accept) begin
      s1_bank_r      <= i_header.gen[0];
      s1_ip_valid_r  <= i_header.ip_valid;
      s1_ipv6_r      <= i_header.ipv6;
      s1_l4_valid_r  <= i_header.l4_valid;
      s1_tcp_r       <= i_header.tcp;
      s1_src_addr_r  <= i_header.src_addr;
      s1_dst_addr_r  <= i_header.dst_addr;
      s1_protocol_r  <= i_header.protocol;
      s1_src_port_r  <= i_header.src_port;
      s1_dst_port_r  <= i_header.dst_port;
      s1_tcp_flags_r <= i_header.tcp_flags;
    end
  end

  // Match addresses and ports
  thr_classifier_addr u_addr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write      (req_valid_r && req_write_r && req_addr_r),
      .i_table_bank (req_bank_r),
      .i_table_index(req_index_r[ADDR_ID_W-1:0]),
      .i_table_data (req_data_r),
      .o_table_rdata(addr_rdata),
      .i_bank       (s1_bank_r),
      .i_ip_valid   (s1_ip_valid_r),
      .i_ipv6       (s1_ipv6_r),
      .i_src_addr   (s1_src_addr_r),
      .i_dst_addr   (s1_dst_addr_r),
      .o_src_hit    (s2_src_addr_hit),
      .o_dst_hit    (s2_dst_addr_hit)
  );

  thr_classifier_range u_range (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write      (req_valid_r && req_write_r && req_range_r),
      .i_table_bank (req_bank_r),
      .i_table_index(req_index_r[RANGE_ID_W-1:0]),
      .i_table_data (req_data_r),
      .o_table_rdata(range_rdata),
      .i_bank       (s1_bank_r),
      .i_l4_valid   (s1_l4_valid_r),
      .i_src_port   (s1_src_port_r),
      .i_dst_port   (s1_dst_port_r),
      .o_src_hit    (s2_src_range_hit),
      .o_dst_hit    (s2_dst_range_hit)
  );

  // Carry the fields the class conditions need
  always_ff @(posedge i_clk) begin
    s2_bank_r      <= s1_bank_r;
    s2_ip_valid_r  <= s1_ip_valid_r;
    s2_ipv6_r      <= s1_ipv6_r;
    s2_l4_valid_r  <= s1_l4_valid_r;
    s2_tcp_r       <= s1_tcp_r;
    s2_protocol_r  <= s1_protocol_r;
    s2_tcp_flags_r <= s1_tcp_flags_r;
  end

  // Form the classes
  thr_classifier_class u_class (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_write        (req_valid_r && req_write_r && req_class_r),
      .i_table_bank   (req_bank_r),
      .i_table_index  (req_index_r),
      .i_table_data   (req_data_r),
      .o_table_rdata  (class_rdata),
      .i_bank         (s2_bank_r),
      .i_ip_valid     (s2_ip_valid_r),
      .i_ipv6         (s2_ipv6_r),
      .i_l4_valid     (s2_l4_valid_r),
      .i_tcp          (s2_tcp_r),
      .i_protocol     (s2_protocol_r),
      .i_tcp_flags    (s2_tcp_flags_r),
      .i_src_addr_hit (s2_src_addr_hit),
      .i_dst_addr_hit (s2_dst_addr_hit),
      .i_src_range_hit(s2_src_range_hit),
      .i_dst_range_hit(s2_dst_range_hit),
      .o_class_vec    (s3_class_vec)
  );

  // Register the vector so the FIFO write data leaves flops
  always_ff @(posedge i_clk) begin
    s4_class_vec_r <= s3_class_vec;
  end

  // Advance the stage valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= accept;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
    end
  end

  // Queue the class vectors
  thr_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(HDR_CLASSES)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s4_valid_r),
      .o_ready(fifo_ready),
      .i_data (s4_class_vec_r),
      .o_valid(fifo_valid),
      .i_ready(i_class_ready),
      .o_data (o_class_vec),
      .o_count(fifo_count)
  );

  assign o_class_valid = i_rst_n && fifo_valid;
  assign fifo_pop = fifo_valid && i_class_ready;

  // Count free FIFO places not yet promised to a record
  always_comb begin
    credit_nxt = credit_r;
    if (accept && !fifo_pop) begin
      credit_nxt = credit_r - 1'b1;
    end else if (fifo_pop && !accept) begin
      credit_nxt = credit_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= FIFO_COUNT_W'(FIFO_DEPTH);
    end else begin
      credit_r <= credit_nxt;
    end
  end

  // Take requests for the three tables
  assign req_owned = i_table_req_valid && (i_table_req.table_id == TABLE_ADDRESS
      || i_table_req.table_id == TABLE_PORT_RANGE || i_table_req.table_id == TABLE_CLASS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= req_owned;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_owned) begin
      req_write_r <= i_table_req.write;
      req_bank_r  <= i_table_req.bank;
      req_addr_r  <= i_table_req.table_id == TABLE_ADDRESS;
      req_range_r <= i_table_req.table_id == TABLE_PORT_RANGE;
      req_class_r <= i_table_req.table_id == TABLE_CLASS;
      req_index_r <= i_table_req.index[CLASS_ID_W-1:0];
      req_data_r  <= i_table_req.data[ENTRY_W-1:0];
    end
  end

  // Select the read data
  always_comb begin
    rdata_nxt = '0;
    if (req_valid_r && !req_write_r) begin
      if (req_addr_r) begin
        rdata_nxt = addr_rdata;
      end else if (req_range_r) begin
        rdata_nxt = range_rdata;
      end else begin
        rdata_nxt = class_rdata;
      end
    end
  end

  // Acknowledge a cycle after the access
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r   <= 1'b0;
      rdata_r <= '0;
    end else begin
      ack_r   <= req_valid_r;
      rdata_r <= rdata_nxt;
    end
  end

  assign o_table_ack   = i_rst_n && ack_r;
  assign o_table_rdata = i_rst_n ? TABLE_DATA_W'(rdata_r) : '0;

`ifndef SYNTHESIS
  logic [FIFO_COUNT_W:0] in_flight;

  assign in_flight = (FIFO_COUNT_W + 1)'(s1_valid_r) + (FIFO_COUNT_W + 1)'(s2_valid_r)
      + (FIFO_COUNT_W + 1)'(s3_valid_r) + (FIFO_COUNT_W + 1)'(s4_valid_r);

  a_header_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_header_valid && !o_header_ready |=> i_header_valid && $stable(
      i_header
  ));

  a_class_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_class_valid && !i_class_ready |=> o_class_valid && $stable(
      o_class_vec
  ));

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s4_valid_r |-> fifo_ready);

  a_credit_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (FIFO_COUNT_W + 1)'(credit_r) + in_flight + (FIFO_COUNT_W + 1)'(fifo_count)
        == (FIFO_COUNT_W + 1)'(FIFO_DEPTH));

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> ##LATENCY s4_valid_r);

  a_ack_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_table_ack |-> $past(
      req_owned, TABLE_ACK_LATENCY
  ));

  a_ack_per_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_owned |-> ##TABLE_ACK_LATENCY o_table_ack);

  a_rdata_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_table_ack || $past(
      req_valid_r && req_write_r
  ) |-> o_table_rdata == '0);

  a_reset_quiet :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_header_ready && !o_class_valid && !o_table_ack && o_table_rdata == '0);
`endif

endmodule
