// Address table and prefix compare

module thr_classifier_addr
  import thr_pkg::*;
  import thr_classifier_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Table access
    input  logic                 i_write,
    input  logic                 i_table_bank,
    input  logic [ADDR_ID_W-1:0] i_table_index,
    input  logic [  ENTRY_W-1:0] i_table_data,
    output logic [  ENTRY_W-1:0] o_table_rdata,

    // Header fields, stage one
    input logic              i_bank,
    input logic              i_ip_valid,
    input logic              i_ipv6,
    input logic [ADDR_W-1:0] i_src_addr,
    input logic [ADDR_W-1:0] i_dst_addr,

    // Entry hits, stage two
    output logic [ADDR_ENTRIES-1:0] o_src_hit,
    output logic [ADDR_ENTRIES-1:0] o_dst_hit
);

  localparam int BANKS = 2;

  addr_entry_t entry_r[BANKS][ADDR_ENTRIES];
  logic [ADDR_ENTRIES-1:0] src_hit_nxt;
  logic [ADDR_ENTRIES-1:0] dst_hit_nxt;
  logic [ADDR_ENTRIES-1:0] src_hit_r;
  logic [ADDR_ENTRIES-1:0] dst_hit_r;

  // Write one entry
  always_ff @(posedge i_clk) begin
    if (i_write) begin
      entry_r[i_table_bank][i_table_index] <= addr_unpack(i_table_data);
    end
  end

  assign o_table_rdata = addr_pack(entry_r[i_table_bank][i_table_index]);

  // Compare both addresses against every entry
  always_comb begin
    for (int entry = 0; entry < ADDR_ENTRIES; entry++) begin
      addr_entry_t current;
      logic [ADDR_W-1:0] mask;
      logic family_hit;
      current = entry_r[i_bank][entry];
      mask = prefix_mask(current.ipv6, current.prefix_len);
      family_hit = current.valid && i_ip_valid && current.ipv6 == i_ipv6;
      src_hit_nxt[entry] = family_hit && ((i_src_addr ^ current.value) & mask) == '0;
      dst_hit_nxt[entry] = family_hit && ((i_dst_addr ^ current.value) & mask) == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    src_hit_r <= src_hit_nxt;
    dst_hit_r <= dst_hit_nxt;
  end

  assign o_src_hit = src_hit_r;
  assign o_dst_hit = dst_hit_r;

`ifndef SYNTHESIS
  a_hit_needs_ip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (src_hit_r | dst_hit_r) != '0 |-> $past(
      i_ip_valid
  ));
`endif

endmodule
