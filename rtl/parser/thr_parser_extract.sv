// Parser header extraction

module thr_parser_extract
  import thr_pkg::*;
#(
    localparam int WINDOW_W = HEADER_WINDOW * 8,
    localparam int LENGTH_W = $clog2(HEADER_WINDOW + 1),
    localparam int OFFSET_W = 8,
    localparam int END_W = IP_LEN_W + 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic        [ WINDOW_W-1:0] i_window,
    input  logic        [ LENGTH_W-1:0] i_length,
    input  logic        [PKT_NUM_W-1:0] i_pkt_num,
    input  logic        [    GEN_W-1:0] i_gen,
    input  logic                        i_inspect_allowed,
    output logic                        o_valid,
    output header_rec_t                 o_header,
    output logic        [ OFFSET_W-1:0] o_payload_start,
    output logic        [    END_W-1:0] o_ip_end,
    output logic                        o_headers_cut
);

  localparam int IPV4_MAX_BYTES = 60;
  localparam int L4_SPAN = 14;
  localparam int L3_BYTES = IPV4_MAX_BYTES + L4_SPAN;
  localparam int L4_BYTES = 10;
  localparam int L4_PICK[L4_BYTES] = '{0, 1, 2, 3, 4, 5, 6, 7, 12, 13};
  localparam int TAG_BYTES = 4;
  localparam int ETH_BYTES = 14;
  localparam int IPV4_BYTES = 20;
  localparam int IPV4_LENGTH_END = 4;
  localparam int TCP_OFFSET_END = 13;
  localparam int IPV6_BYTES = 40;
  localparam int TCP_BYTES = 20;
  localparam int UDP_BYTES = 8;
  localparam int IHL_MIN = 5;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [15:0] ETHERTYPE_QINQ = 16'h88A8;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_IPV6 = 16'h86DD;
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_UDP = 8'd17;

  logic [HEADER_WINDOW-1:0][7:0] window;
  assign window = i_window;

  // Stage 1, Ethernet and tags
  logic [15:0] ethertype0;
  logic [15:0] ethertype1;
  logic [15:0] ethertype2;
  logic tag0;
  logic tag1;
  logic tag2;
  logic [15:0] ethertype;
  logic [OFFSET_W-1:0] l3_offset;
  logic eth_cut;
  logic [L3_BYTES-1:0][7:0] l3_bytes;

  logic s1_valid_r;
  logic [L3_BYTES-1:0][7:0] s1_l3_r;
  logic [OFFSET_W-1:0] s1_l3_offset_r;
  logic [OFFSET_W-1:0] s1_l3_avail_r;
  logic s1_cut_r;
  logic s1_unsupported_r;
  logic s1_ipv4_r;
  logic s1_ipv6_r;
  logic [PKT_NUM_W-1:0] s1_pkt_num_r;
  logic [GEN_W-1:0] s1_gen_r;
  logic s1_inspect_allowed_r;

  assign ethertype0 = {window[12], window[13]};
  assign ethertype1 = {window[16], window[17]};
  assign ethertype2 = {window[20], window[21]};
  assign tag0 = ethertype0 == ETHERTYPE_VLAN || ethertype0 == ETHERTYPE_QINQ;
  assign tag1 = tag0 && (ethertype1 == ETHERTYPE_VLAN || ethertype1 == ETHERTYPE_QINQ);
  assign tag2 = tag1 && (ethertype2 == ETHERTYPE_VLAN || ethertype2 == ETHERTYPE_QINQ);

  // Skip up to two tags
  always_comb begin
    if (tag1) begin
      ethertype = ethertype2;
      l3_offset = OFFSET_W'(ETH_BYTES + 2 * TAG_BYTES);
    end else if (tag0) begin
      ethertype = ethertype1;
      l3_offset = OFFSET_W'(ETH_BYTES + TAG_BYTES);
    end else begin
      ethertype = ethertype0;
      l3_offset = OFFSET_W'(ETH_BYTES);
    end
  end

  assign eth_cut = OFFSET_W'(i_length) < l3_offset;

  // Select the bytes from the IP header on
  always_comb begin
    for (int i = 0; i < L3_BYTES; i++) begin
      if (tag1) begin
        l3_bytes[i] = window[ETH_BYTES+2*TAG_BYTES+i];
      end else if (tag0) begin
        l3_bytes[i] = window[ETH_BYTES+TAG_BYTES+i];
      end else begin
        l3_bytes[i] = window[ETH_BYTES+i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_l3_r <= l3_bytes;
      s1_l3_offset_r <= l3_offset;
      s1_l3_avail_r <= eth_cut ? '0 : OFFSET_W'(i_length) - l3_offset;
      s1_cut_r <= eth_cut;
      s1_unsupported_r <= !eth_cut && (tag2 || (ethertype != ETHERTYPE_IPV4 && ethertype != ETHERTYPE_IPV6));
      s1_ipv4_r <= !eth_cut && !tag2 && ethertype == ETHERTYPE_IPV4;
      s1_ipv6_r <= !eth_cut && !tag2 && ethertype == ETHERTYPE_IPV6;
      s1_pkt_num_r <= i_pkt_num;
      s1_gen_r <= i_gen;
      s1_inspect_allowed_r <= i_inspect_allowed;
    end
  end

  // Stage 2, IP header
  logic [3:0] version;
  logic [3:0] ihl;
  logic [5:0] ipv4_header_bytes;
  logic [15:0] total_length;
  logic [12:0] fragment_offset;
  logic more_fragments;
  logic [15:0] ipv6_payload_length;
  logic [7:0] protocol;
  logic [127:0] src_addr;
  logic [127:0] dst_addr;
  logic [5:0] ip_header_bytes;
  logic [OFFSET_W-1:0] l4_avail;
  logic [15:0] ip_payload;
  logic [END_W-1:0] ip_end;
  logic ip_end_valid;
  logic ip_valid;
  logic ip_cut;
  logic ip_unsupported;
  logic ip_fragment;
  logic ip_length_error;
  logic l4_go;
  logic [L4_BYTES-1:0][7:0] l4_bytes;

  logic s2_valid_r;
  logic [15:0] s2_src_port_r;
  logic [15:0] s2_dst_port_r;
  logic [31:0] s2_seq_r;
  logic [3:0] s2_data_offset_r;
  logic [7:0] s2_tcp_flags_r;
  logic [OFFSET_W-1:0] s2_l4_offset_r;
  logic [OFFSET_W-1:0] s2_l4_avail_r;
  logic [15:0] s2_ip_payload_r;
  logic [END_W-1:0] s2_ip_end_r;
  logic s2_ip_end_valid_r;
  logic s2_ip_valid_r;
  logic s2_ipv6_r;
  logic [127:0] s2_src_addr_r;
  logic [127:0] s2_dst_addr_r;
  logic [7:0] s2_protocol_r;
  logic s2_cut_r;
  logic s2_unsupported_r;
  logic s2_fragment_r;
  logic s2_length_error_r;
  logic s2_l4_go_r;
  logic [PKT_NUM_W-1:0] s2_pkt_num_r;
  logic [GEN_W-1:0] s2_gen_r;
  logic s2_inspect_allowed_r;

  assign version = s1_l3_r[0][7:4];
  assign ihl = s1_l3_r[0][3:0];
  assign ipv4_header_bytes = {ihl, 2'b00};
  assign total_length = {s1_l3_r[2], s1_l3_r[3]};
  assign more_fragments = s1_l3_r[6][5];
  assign fragment_offset = {s1_l3_r[6][4:0], s1_l3_r[7]};
  assign ipv6_payload_length = {s1_l3_r[4], s1_l3_r[5]};
  assign protocol = s1_ipv6_r ? s1_l3_r[6] : s1_l3_r[9];
  assign ip_header_bytes = s1_ipv6_r ? 6'(IPV6_BYTES) : ipv4_header_bytes;

  // Form the addresses, IPv4 mapped into IPv6
  always_comb begin
    if (s1_ipv6_r) begin
      for (int i = 0; i < 16; i++) begin
        src_addr[127-8*i-:8] = s1_l3_r[8+i];
        dst_addr[127-8*i-:8] = s1_l3_r[24+i];
      end
    end else begin
      src_addr = {80'h0, 16'hFFFF, s1_l3_r[12], s1_l3_r[13], s1_l3_r[14], s1_l3_r[15]};
      dst_addr = {80'h0, 16'hFFFF, s1_l3_r[16], s1_l3_r[17], s1_l3_r[18], s1_l3_r[19]};
    end
  end

  // Check the IP header in wire order
  always_comb begin
    ip_end_valid = 1'b0;
    ip_valid = 1'b0;
    ip_cut = 1'b0;
    ip_unsupported = 1'b0;
    ip_fragment = 1'b0;
    ip_length_error = 1'b0;
    l4_go = 1'b0;
    if (s1_ipv4_r) begin
      if (s1_l3_avail_r == '0) begin
        ip_cut = 1'b1;
      end else if (version != 4'd4) begin
        ip_unsupported = 1'b1;
      end else if (s1_l3_avail_r < OFFSET_W'(IPV4_LENGTH_END)) begin
        ip_cut = 1'b1;
      end else begin
        ip_end_valid = 1'b1;
        ip_valid = ihl >= 4'(IHL_MIN) && s1_l3_avail_r >= OFFSET_W'(ipv4_header_bytes);
        if (ihl < 4'(IHL_MIN) || total_length < 16'(ipv4_header_bytes)) begin
          ip_length_error = 1'b1;
        end else if (s1_l3_avail_r < OFFSET_W'(ipv4_header_bytes)) begin
          ip_cut = 1'b1;
        end else begin
          ip_fragment = fragment_offset != '0 || more_fragments;
          l4_go = fragment_offset == '0;
        end
      end
    end else if (s1_ipv6_r) begin
      if (s1_l3_avail_r == '0) begin
        ip_cut = 1'b1;
      end else if (version != 4'd6) begin
        ip_unsupported = 1'b1;
      end else if (s1_l3_avail_r < OFFSET_W'(IPV6_BYTES)) begin
        ip_cut = 1'b1;
      end else begin
        ip_end_valid = 1'b1;
        ip_valid = 1'b1;
        l4_go = 1'b1;
      end
    end
  end

  assign ip_payload = s1_ipv6_r ? ipv6_payload_length : total_length - 16'(ip_header_bytes);
  assign ip_end = s1_ipv6_r ? END_W'(s1_l3_offset_r) + END_W'(IPV6_BYTES) + END_W'(ipv6_payload_length)
                            : END_W'(s1_l3_offset_r) + END_W'(total_length);
  assign l4_avail = s1_l3_avail_r - OFFSET_W'(ip_header_bytes);

  // Select the L4 fields by IP header length, skipping the acknowledgment number
  always_comb begin
    for (int i = 0; i < L4_BYTES; i++) begin
      l4_bytes[i] = s1_l3_r[IPV4_BYTES+L4_PICK[i]];
      for (int words = IHL_MIN + 1; words < 16; words++) begin
        if (ip_header_bytes == 6'(4 * words)) begin
          l4_bytes[i] = s1_l3_r[4*words+L4_PICK[i]];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_src_port_r <= {l4_bytes[0], l4_bytes[1]};
      s2_dst_port_r <= {l4_bytes[2], l4_bytes[3]};
      s2_seq_r <= {l4_bytes[4], l4_bytes[5], l4_bytes[6], l4_bytes[7]};
      s2_data_offset_r <= l4_bytes[8][7:4];
      s2_tcp_flags_r <= l4_bytes[9];
      s2_l4_offset_r <= s1_l3_offset_r + OFFSET_W'(ip_header_bytes);
      s2_l4_avail_r <= l4_avail;
      s2_ip_payload_r <= ip_payload;
      s2_ip_end_r <= ip_end;
      s2_ip_end_valid_r <= ip_end_valid;
      s2_ip_valid_r <= ip_valid;
      s2_ipv6_r <= s1_ipv6_r;
      s2_src_addr_r <= src_addr;
      s2_dst_addr_r <= dst_addr;
      s2_protocol_r <= protocol;
      s2_cut_r <= s1_cut_r || ip_cut;
      s2_unsupported_r <= s1_unsupported_r || ip_unsupported;
      s2_fragment_r <= ip_fragment;
      s2_length_error_r <= ip_length_error;
      s2_l4_go_r <= l4_go;
      s2_pkt_num_r <= s1_pkt_num_r;
      s2_gen_r <= s1_gen_r;
      s2_inspect_allowed_r <= s1_inspect_allowed_r;
    end
  end

  // Stage 3, TCP or UDP header
  logic tcp;
  logic udp;
  logic l4_unsupported;
  logic [5:0] tcp_header_bytes;
  logic [5:0] l4_header_bytes;
  logic l4_valid;
  logic l4_cut;
  logic l4_length_error;
  logic not_inspected;
  header_rec_t header;

  logic s3_valid_r;
  header_rec_t s3_header_r;
  logic [OFFSET_W-1:0] s3_payload_start_r;
  logic [END_W-1:0] s3_ip_end_r;
  logic s3_cut_r;

  assign tcp = s2_protocol_r == PROTO_TCP;
  assign udp = s2_protocol_r == PROTO_UDP;
  assign tcp_header_bytes = {s2_data_offset_r, 2'b00};
  assign l4_header_bytes = tcp ? tcp_header_bytes : 6'(UDP_BYTES);

  // Check the L4 header in wire order
  always_comb begin
    l4_valid = 1'b0;
    l4_cut = 1'b0;
    l4_length_error = 1'b0;
    l4_unsupported = 1'b0;
    if (s2_l4_go_r) begin
      if (tcp) begin
        if (s2_ip_payload_r < 16'(TCP_BYTES)) begin
          l4_length_error = 1'b1;
        end else if (s2_l4_avail_r < OFFSET_W'(TCP_OFFSET_END)) begin
          l4_cut = 1'b1;
        end else if (s2_data_offset_r < 4'(IHL_MIN) || 16'(tcp_header_bytes) > s2_ip_payload_r) begin
          l4_length_error = 1'b1;
        end else if (s2_l4_avail_r < OFFSET_W'(tcp_header_bytes)) begin
          l4_cut = 1'b1;
        end else begin
          l4_valid = 1'b1;
        end
      end else if (udp) begin
        if (s2_ip_payload_r < 16'(UDP_BYTES)) begin
          l4_length_error = 1'b1;
        end else if (s2_l4_avail_r < OFFSET_W'(UDP_BYTES)) begin
          l4_cut = 1'b1;
        end else begin
          l4_valid = 1'b1;
        end
      end else begin
        l4_unsupported = 1'b1;
      end
    end
  end

  assign not_inspected = !s2_inspect_allowed_r || !l4_valid;

  // Assemble the header record
  always_comb begin
    header = '0;
    header.pkt_num = s2_pkt_num_r;
    header.gen = s2_gen_r;
    header.inspect = !not_inspected;
    header.flags.not_inspected = not_inspected;
    header.flags.unsupported = s2_unsupported_r || l4_unsupported;
    header.flags.fragment = s2_fragment_r;
    header.flags.length_error = s2_length_error_r || l4_length_error;
    header.ip_valid = s2_ip_valid_r;
    header.ipv6 = s2_ipv6_r;
    header.l4_valid = l4_valid;
    header.tcp = l4_valid && tcp;
    header.src_addr = s2_src_addr_r;
    header.dst_addr = s2_dst_addr_r;
    header.protocol = s2_protocol_r;
    header.src_port = s2_src_port_r;
    header.dst_port = s2_dst_port_r;
    header.tcp_flags = s2_tcp_flags_r;
    header.seq = s2_seq_r;
    header.payload_len = s2_ip_payload_r - 16'(l4_header_bytes);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_header_r <= header;
      s3_payload_start_r <= s2_l4_offset_r + OFFSET_W'(l4_header_bytes);
      s3_ip_end_r <= s2_ip_end_valid_r ? s2_ip_end_r : '0;
      s3_cut_r <= s2_cut_r || l4_cut;
    end
  end

  assign o_valid = s3_valid_r;
  assign o_header = s3_header_r;
  assign o_payload_start = s3_payload_start_r;
  assign o_ip_end = s3_ip_end_r;
  assign o_headers_cut = s3_cut_r;

`ifndef SYNTHESIS
  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##3 o_valid == $past(i_valid, 3));

  a_payload_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_header.l4_valid |-> 32'(o_payload_start) <= HEADER_WINDOW);

  a_l4_needs_ip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_header.l4_valid |-> o_header.ip_valid && !o_header.flags.length_error);

  a_inspected_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_header.inspect |-> !o_header.flags.unsupported && !o_header.flags.length_error && !o_headers_cut);
`endif

endmodule
