// Class table and class formation

module thr_classifier_class
  import thr_pkg::*;
  import thr_classifier_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Table access
    input  logic                  i_write,
    input  logic                  i_read,
    input  logic                  i_table_bank,
    input  logic [CLASS_ID_W-1:0] i_table_index,
    input  logic [   ENTRY_W-1:0] i_table_data,
    output logic [   ENTRY_W-1:0] o_table_rdata,

    // Header fields and the hits of its source, then of its destination
    input logic                    i_bank,
    input logic                    i_dst_step,
    input logic                    i_ip_valid,
    input logic                    i_ipv6,
    input logic                    i_l4_valid,
    input logic                    i_tcp,
    input logic [     PROTO_W-1:0] i_protocol,
    input logic [     FLAGS_W-1:0] i_tcp_flags,
    input logic [ADDR_ENTRIES-1:0] i_addr_hit,
    input logic [ PORT_RANGES-1:0] i_range_hit,

    // Class vector, a cycle after the destination step
    output logic [HDR_CLASSES-1:0] o_class_vec
);

  localparam int BANKS = 2;
  localparam int COPY_DEPTH = BANKS * HDR_CLASSES;

  class_entry_t entry_r[BANKS][HDR_CLASSES];
  class_entry_t write_entry;
  class_entry_t copy_rdata;
  logic [HDR_CLASSES-1:0] header_ok;
  logic [HDR_CLASSES-1:0] reference_ok;
  logic [HDR_CLASSES-1:0] source_ok_r;
  logic [HDR_CLASSES-1:0] class_vec_r;

  // Write one entry
  always_ff @(posedge i_clk) begin
    if (i_write) begin
      entry_r[i_table_bank][i_table_index] <= class_unpack(i_table_data);
    end
  end

  // Keep a copy in RAM for reads
  assign write_entry = class_unpack(i_table_data);

  thr_ram_1p #(
      .DEPTH(COPY_DEPTH),
      .WIDTH($bits(class_entry_t)),
      .MACRO(1'b1)
  ) u_copy (
      .i_clk  (i_clk),
      .i_en   (i_write || i_read),
      .i_write(i_write),
      .i_addr ({i_table_bank, i_table_index}),
      .i_wdata(write_entry),
      .o_rdata(copy_rdata)
  );

  assign o_table_rdata = class_pack(copy_rdata);

  // Check every class. The four references share one selection per class,
  // source entry and range in the first step and destination in the second.
  always_comb begin
    for (int class_index = 0; class_index < HDR_CLASSES; class_index++) begin
      class_entry_t current;
      addr_ref_t addr_ref;
      range_ref_t range_ref;
      logic family_ok;
      logic proto_ok;
      logic flags_ok;
      logic addr_ok;
      logic range_ok;
      current = entry_r[i_bank][class_index];

      unique case (current.family)
        FAMILY_IPV4: family_ok = i_ip_valid && !i_ipv6;
        FAMILY_IPV6: family_ok = i_ip_valid && i_ipv6;
        FAMILY_IP:   family_ok = i_ip_valid;
        default:     family_ok = 1'b1;
      endcase

      proto_ok = current.proto_any || (i_ip_valid && i_protocol == current.proto);

      flags_ok = current.flags_mask == '0
          || (i_l4_valid && i_tcp && (i_tcp_flags & current.flags_mask) == current.flags_value);

      header_ok[class_index] = current.valid && family_ok && proto_ok && flags_ok;

      addr_ref = i_dst_step ? current.dst_addr : current.src_addr;
      range_ref = i_dst_step ? current.dst_range : current.src_range;
      addr_ok = addr_ref.any || (i_addr_hit[addr_ref.index] ^ addr_ref.invert);
      range_ok = range_ref.any || (i_range_hit[range_ref.index] ^ range_ref.invert);
      reference_ok[class_index] = addr_ok && range_ok;
    end
  end

  // Combine the two steps
  always_ff @(posedge i_clk) begin
    source_ok_r <= header_ok & reference_ok;
    class_vec_r <= source_ok_r & reference_ok;
  end

  assign o_class_vec = class_vec_r;

  // Verible splits system calls inside properties, so the assertions are
  // kept out of the formatter.
  // verilog_format: off
`ifndef SYNTHESIS
  logic [HDR_CLASSES-1:0] entry_valid;
  logic past_valid;

  // Hold the two-cycle look-backs off after reset
  thr_past_valid #(
      .CYCLES(2)
  ) u_past_valid (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_past_valid(past_valid)
  );

  // Collect the valid bits of the bank in use
  always_comb begin
    for (int class_index = 0; class_index < HDR_CLASSES; class_index++) begin
      entry_valid[class_index] = entry_r[i_bank][class_index].valid;
    end
  end

  a_class_needs_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !past_valid)
    (class_vec_r & ~$past(entry_valid, 2)) == '0);

  a_access_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && i_read));
`endif
  // verilog_format: on

endmodule
