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

  // Cycles from an accepted header record to the push of its class vector.
  // Each record takes two cycles of the compare and class steps.
  localparam int LATENCY = 4;
  localparam int FIFO_DEPTH = 64;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int TABLE_ACK_LATENCY = 2;

  // Header record, held for both compare steps
  logic accept;
  logic header_bank_r;
  logic header_ip_valid_r;
  logic header_ipv6_r;
  logic header_l4_valid_r;
  logic header_tcp_r;
  logic [ADDR_W-1:0] header_src_addr_r;
  logic [ADDR_W-1:0] header_dst_addr_r;
  logic [PROTO_W-1:0] header_protocol_r;
  logic [PORT_W-1:0] header_src_port_r;
  logic [PORT_W-1:0] header_dst_port_r;
  logic [FLAGS_W-1:0] header_tcp_flags_r;

  // Stage one compares the source fields, stage two the destination fields
  // and checks the source references, stage three checks the destination
  // references, stage four pushes the class vector
  logic s1_valid_r;
  logic s2_valid_r;
  logic s3_valid_r;
  logic s3_bank_r;
  logic s4_valid_r;
  logic [ADDR_W-1:0] compare_addr;
  logic [PORT_W-1:0] compare_port;
  logic [ADDR_ENTRIES-1:0] addr_hit;
  logic [PORT_RANGES-1:0] range_hit;
  logic class_bank;
  logic [HDR_CLASSES-1:0] class_vec;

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
  logic [ENTRY_W-1:0] rdata;
  logic ack_r;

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

  // Admit a record only when the FIFO has room for it and every record ahead,
  // and not in the cycle after another
  assign o_header_ready = i_rst_n && credit_r != '0 && !s1_valid_r;
  assign accept = i_header_valid && o_header_ready;

  // Capture the header record
  always_ff @(posedge i_clk) begin
    if (accept) begin
      header_bank_r      <= i_header.gen[0];
      header_ip_valid_r  <= i_header.ip_valid;
      header_ipv6_r      <= i_header.ipv6;
      header_l4_valid_r  <= i_header.l4_valid;
      header_tcp_r       <= i_header.tcp;
      header_src_addr_r  <= i_header.src_addr;
      header_dst_addr_r  <= i_header.dst_addr;
      header_protocol_r  <= i_header.protocol;
      header_src_port_r  <= i_header.src_port;
      header_dst_port_r  <= i_header.dst_port;
      header_tcp_flags_r <= i_header.tcp_flags;
    end
  end

  // Pick the source fields in stage one and the destination fields in stage two
  assign compare_addr = s2_valid_r ? header_dst_addr_r : header_src_addr_r;
  assign compare_port = s2_valid_r ? header_dst_port_r : header_src_port_r;

  // Match addresses and ports
  thr_classifier_addr u_addr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write      (req_valid_r && req_write_r && req_addr_r),
      .i_read       (req_valid_r && !req_write_r && req_addr_r),
      .i_table_bank (req_bank_r),
      .i_table_index(req_index_r[ADDR_ID_W-1:0]),
      .i_table_data (req_data_r),
      .o_table_rdata(addr_rdata),
      .i_bank       (header_bank_r),
      .i_ip_valid   (header_ip_valid_r),
      .i_ipv6       (header_ipv6_r),
      .i_addr       (compare_addr),
      .o_hit        (addr_hit)
  );

  thr_classifier_range u_range (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write      (req_valid_r && req_write_r && req_range_r),
      .i_read       (req_valid_r && !req_write_r && req_range_r),
      .i_table_bank (req_bank_r),
      .i_table_index(req_index_r[RANGE_ID_W-1:0]),
      .i_table_data (req_data_r),
      .o_table_rdata(range_rdata),
      .i_bank       (header_bank_r),
      .i_l4_valid   (header_l4_valid_r),
      .i_port       (compare_port),
      .o_hit        (range_hit)
  );

  // Keep the bank for the destination step, when the record may be replaced
  always_ff @(posedge i_clk) begin
    s3_bank_r <= header_bank_r;
  end

  assign class_bank = s3_valid_r ? s3_bank_r : header_bank_r;

  // Form the classes
  thr_classifier_class u_class (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write      (req_valid_r && req_write_r && req_class_r),
      .i_read       (req_valid_r && !req_write_r && req_class_r),
      .i_table_bank (req_bank_r),
      .i_table_index(req_index_r),
      .i_table_data (req_data_r),
      .o_table_rdata(class_rdata),
      .i_bank       (class_bank),
      .i_dst_step   (s3_valid_r),
      .i_ip_valid   (header_ip_valid_r),
      .i_ipv6       (header_ipv6_r),
      .i_l4_valid   (header_l4_valid_r),
      .i_tcp        (header_tcp_r),
      .i_protocol   (header_protocol_r),
      .i_tcp_flags  (header_tcp_flags_r),
      .i_addr_hit   (addr_hit),
      .i_range_hit  (range_hit),
      .o_class_vec  (class_vec)
  );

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
      .i_data (class_vec),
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

  // Acknowledge a cycle after the access
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r <= 1'b0;
    end else begin
      ack_r <= req_valid_r;
    end
  end

  // Select the read data from the table copies. The request fields hold until
  // the ack because the next request comes after it.
  always_comb begin
    rdata = '0;
    if (ack_r && !req_write_r) begin
      if (req_addr_r) begin
        rdata = addr_rdata;
      end else if (req_range_r) begin
        rdata = range_rdata;
      end else begin
        rdata = class_rdata;
      end
    end
  end

  assign o_table_ack   = i_rst_n && ack_r;
  assign o_table_rdata = i_rst_n ? TABLE_DATA_W'(rdata) : '0;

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

  a_accept_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |=> !accept);

  a_steps_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s2_valid_r && s3_valid_r));

  a_request_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_owned |=> !req_owned);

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
