// Flow hash pipeline

module thr_flow_hash
  import thr_pkg::*;
  import thr_flow_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_valid,
    output logic        o_ready,
    input  header_rec_t i_header,
    input  logic        i_use_context,

    output logic                         o_valid,
    input  logic                         i_ready,
    output flow_pkt_t                    o_pkt,
    output logic      [FLOW_INDEX_W-1:0] o_index
);

  localparam int KEY_BYTES = 37;
  localparam int SPLIT_BYTE = 19;
  localparam logic [31:0] CRC_POLY = 32'hEDB88320;

  // Raw CRC-32 over the key bytes in [first, last), others taken as zero
  function automatic logic [31:0] crc_part(logic [31:0] init, logic [KEY_BYTES*8-1:0] msg,
                                           int first, int last);
    logic [31:0] crc;
    crc = init;
    for (int k = 0; k < KEY_BYTES; k++) begin
      if (k >= first && k < last) begin
        crc = crc ^ {24'h0, msg[8*k+:8]};
      end
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = (crc >> 1) ^ (crc[0] ? CRC_POLY : 32'h0);
      end
    end
    return crc;
  endfunction

  // Column of message bits that feed each CRC bit of one half. The CRC is linear,
  // so each bit is the parity of its masked message bits, a flat XOR tree rather
  // than the bit-serial chain of the loop above.
  typedef logic [31:0][KEY_BYTES*8-1:0] crc_matrix_t;

  function automatic crc_matrix_t crc_columns(int first, int last);
    crc_matrix_t columns;
    logic [31:0] crc;
    for (int b = 0; b < 32; b++) begin
      columns[b] = '0;
    end
    for (int i = 8 * first; i < 8 * last; i++) begin
      crc = crc_part(32'h0, (KEY_BYTES * 8)'(1) << i, first, last);
      for (int b = 0; b < 32; b++) begin
        columns[b][i] = crc[b];
      end
    end
    return columns;
  endfunction

  localparam crc_matrix_t COLUMNS_A = crc_columns(0, SPLIT_BYTE);
  localparam crc_matrix_t COLUMNS_B = crc_columns(SPLIT_BYTE, KEY_BYTES);

  // The CRC is linear, so the two halves are hashed apart and folded with the
  // constant that the initial value and final inversion contribute.
  localparam logic [31:0] CRC_CONST = ~crc_part(32'hFFFFFFFF, '0, 0, 0);

  logic [KEY_BYTES*8-1:0] msg;
  flow_pkt_t pkt;
  logic stage1_load;
  logic stage1_valid_r;
  flow_pkt_t stage1_pkt_r;
  logic [31:0] part_a_r;
  logic [31:0] part_b_r;
  logic stage2_load;
  logic stage2_valid_r;
  flow_pkt_t stage2_pkt_r;
  logic [FLOW_INDEX_W-1:0] index_r;

  // Lookup needs no IP or L4 validity beyond the context decision
  logic unused_header;
  assign unused_header = ^{i_header.ip_valid, i_header.l4_valid, i_header.tcp};

  // Order the key bytes as on the wire
  always_comb begin
    for (int j = 0; j < 16; j++) begin
      msg[8*j+:8]      = i_header.src_addr[127-8*j-:8];
      msg[8*(16+j)+:8] = i_header.dst_addr[127-8*j-:8];
    end
    msg[8*32+:8] = i_header.src_port[15:8];
    msg[8*33+:8] = i_header.src_port[7:0];
    msg[8*34+:8] = i_header.dst_port[15:8];
    msg[8*35+:8] = i_header.dst_port[7:0];
    msg[8*36+:8] = i_header.protocol;
  end

  // Form the packet record
  always_comb begin
    logic syn;
    logic fin;
    syn                   = i_header.tcp_flags[1];
    fin                   = i_header.tcp_flags[0];
    pkt                   = '0;
    pkt.pkt_num           = i_header.pkt_num;
    pkt.gen               = i_header.gen;
    pkt.inspect           = i_header.inspect;
    pkt.parse_flags       = i_header.flags;
    pkt.has_context       = i_use_context;
    pkt.key.addr.src_addr = i_header.src_addr;
    pkt.key.addr.dst_addr = i_header.dst_addr;
    pkt.key.rest.src_port = i_header.src_port;
    pkt.key.rest.dst_port = i_header.dst_port;
    pkt.key.rest.protocol = i_header.protocol;
    pkt.key.rest.ipv6     = i_header.ipv6;
    pkt.seq               = i_header.seq;
    pkt.seq_end           = i_header.seq + SEQ_W'(i_header.payload_len);
    pkt.next_after        = i_header.seq + SEQ_W'(i_header.payload_len) + SEQ_W'(syn) + SEQ_W'(fin);
    pkt.empty             = i_header.payload_len == '0;
    pkt.syn               = syn;
    pkt.rst               = i_header.tcp_flags[2];
  end

  assign stage2_load = !stage2_valid_r || i_ready;
  assign stage1_load = !stage1_valid_r || stage2_load;
  assign o_ready     = stage1_load;

  // Hash both halves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
    end else if (stage1_load) begin
      stage1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage1_load && i_valid) begin
      stage1_pkt_r <= pkt;
      for (int b = 0; b < 32; b++) begin
        part_a_r[b] <= ^(msg & COLUMNS_A[b]);
        part_b_r[b] <= ^(msg & COLUMNS_B[b]);
      end
    end
  end

  // Fold into the index
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage2_valid_r <= 1'b0;
    end else if (stage2_load) begin
      stage2_valid_r <= stage1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage2_load && stage1_valid_r) begin
      stage2_pkt_r <= stage1_pkt_r;
      index_r      <= FLOW_INDEX_W'(part_a_r ^ part_b_r ^ CRC_CONST);
    end
  end

  assign o_valid = stage2_valid_r;
  assign o_pkt   = stage2_pkt_r;
  assign o_index = index_r;

  // verilog_format: off
`ifndef SYNTHESIS
  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(o_pkt) && $stable(o_index));
`endif
  // verilog_format: on

endmodule
