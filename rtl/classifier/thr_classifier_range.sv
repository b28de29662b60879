// Port-entry table and compare

module thr_classifier_range
  import thr_pkg::*;
  import thr_classifier_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Table access
    input  logic                  i_write,
    input  logic                  i_table_bank,
    input  logic [RANGE_ID_W-1:0] i_table_index,
    input  logic [   ENTRY_W-1:0] i_table_data,
    output logic [   ENTRY_W-1:0] o_table_rdata,

    // Header fields, stage one
    input logic              i_bank,
    input logic              i_l4_valid,
    input logic [PORT_W-1:0] i_src_port,
    input logic [PORT_W-1:0] i_dst_port,

    // Range hits, stage two
    output logic [PORT_RANGES-1:0] o_src_hit,
    output logic [PORT_RANGES-1:0] o_dst_hit
);

  localparam int BANKS = 2;

  range_entry_t entry_r[BANKS][PORT_RANGES];
  logic [PORT_RANGES-1:0] src_hit_nxt;
  logic [PORT_RANGES-1:0] dst_hit_nxt;
  logic [PORT_RANGES-1:0] src_hit_r;
  logic [PORT_RANGES-1:0] dst_hit_r;

  // Write one entry
  always_ff @(posedge i_clk) begin
    if (i_write) begin
      entry_r[i_table_bank][i_table_index] <= range_unpack(i_table_data);
    end
  end

  assign o_table_rdata = range_pack(entry_r[i_table_bank][i_table_index]);

  // Check both ports against every entry
  always_comb begin
    for (int entry = 0; entry < PORT_RANGES; entry++) begin
      range_entry_t current;
      current = entry_r[i_bank][entry];
      src_hit_nxt[entry] = i_l4_valid && i_src_port >= current.low && i_src_port <= current.high;
      dst_hit_nxt[entry] = i_l4_valid && i_dst_port >= current.low && i_dst_port <= current.high;
    end
  end

  always_ff @(posedge i_clk) begin
    src_hit_r <= src_hit_nxt;
    dst_hit_r <= dst_hit_nxt;
  end

  assign o_src_hit = src_hit_r;
  assign o_dst_hit = dst_hit_r;

`ifndef SYNTHESIS
  a_hit_needs_l4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (src_hit_r | dst_hit_r) != '0 |-> $past(
      i_l4_valid
  ));
`endif

endmodule
