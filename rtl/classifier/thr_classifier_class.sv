// Class table and class formation

module thr_classifier_class
  import thr_pkg::*;
  import thr_classifier_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Table access
    input  logic                  i_write,
    input  logic                  i_table_bank,
    input  logic [CLASS_ID_W-1:0] i_table_index,
    input  logic [   ENTRY_W-1:0] i_table_data,
    output logic [   ENTRY_W-1:0] o_table_rdata,

    // Header fields and hits, stage two
    input logic                    i_bank,
    input logic                    i_ip_valid,
    input logic                    i_ipv6,
    input logic                    i_l4_valid,
    input logic                    i_tcp,
    input logic [     PROTO_W-1:0] i_protocol,
    input logic [     FLAGS_W-1:0] i_tcp_flags,
    input logic [ADDR_ENTRIES-1:0] i_src_addr_hit,
    input logic [ADDR_ENTRIES-1:0] i_dst_addr_hit,
    input logic [ PORT_RANGES-1:0] i_src_range_hit,
    input logic [ PORT_RANGES-1:0] i_dst_range_hit,

    // Class vector, stage three
    output logic [HDR_CLASSES-1:0] o_class_vec
);

  localparam int BANKS = 2;

  class_entry_t entry_r[BANKS][HDR_CLASSES];
  logic [HDR_CLASSES-1:0] class_vec_nxt;
  logic [HDR_CLASSES-1:0] class_vec_r;

  // Write one entry
  always_ff @(posedge i_clk) begin
    if (i_write) begin
      entry_r[i_table_bank][i_table_index] <= class_unpack(i_table_data);
    end
  end

  assign o_table_rdata = class_pack(entry_r[i_table_bank][i_table_index]);

  // Form every class from its entry
  always_comb begin
    for (int class_index = 0; class_index < HDR_CLASSES; class_index++) begin
      class_entry_t current;
      logic family_ok;
      logic proto_ok;
      logic src_addr_ok;
      logic dst_addr_ok;
      logic src_range_ok;
      logic dst_range_ok;
      logic flags_ok;
      current = entry_r[i_bank][class_index];

      unique case (current.family)
        FAMILY_IPV4: family_ok = i_ip_valid && !i_ipv6;
        FAMILY_IPV6: family_ok = i_ip_valid && i_ipv6;
        FAMILY_IP:   family_ok = i_ip_valid;
        default:     family_ok = 1'b1;
      endcase

      proto_ok = current.proto_any || (i_ip_valid && i_protocol == current.proto);

      src_addr_ok = current.src_addr.any
          || (i_src_addr_hit[current.src_addr.index] ^ current.src_addr.invert);
      dst_addr_ok = current.dst_addr.any
          || (i_dst_addr_hit[current.dst_addr.index] ^ current.dst_addr.invert);
      src_range_ok = current.src_range.any
          || (i_src_range_hit[current.src_range.index] ^ current.src_range.invert);
      dst_range_ok = current.dst_range.any
          || (i_dst_range_hit[current.dst_range.index] ^ current.dst_range.invert);

      flags_ok = current.flags_mask == '0
          || (i_l4_valid && i_tcp && (i_tcp_flags & current.flags_mask) == current.flags_value);

      class_vec_nxt[class_index] = current.valid && family_ok && proto_ok && src_addr_ok
          && dst_addr_ok && src_range_ok && dst_range_ok && flags_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    class_vec_r <= class_vec_nxt;
  end

  assign o_class_vec = class_vec_r;

`ifndef SYNTHESIS
  logic [HDR_CLASSES-1:0] entry_valid;

  // Collect the valid bits of the bank in use
  always_comb begin
    for (int class_index = 0; class_index < HDR_CLASSES; class_index++) begin
      entry_valid[class_index] = entry_r[i_bank][class_index].valid;
    end
  end

  a_class_needs_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (class_vec_r & ~$past(
      entry_valid
  )) == '0);
`endif

endmodule
