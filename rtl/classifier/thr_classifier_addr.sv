// Address table and prefix compare

module thr_classifier_addr
  import thr_pkg::*;
  import thr_classifier_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Table access
    input  logic                 i_write,
    input  logic                 i_read,
    input  logic                 i_table_bank,
    input  logic [ADDR_ID_W-1:0] i_table_index,
    input  logic [  ENTRY_W-1:0] i_table_data,
    output logic [  ENTRY_W-1:0] o_table_rdata,

    // One header address per cycle
    input logic              i_bank,
    input logic              i_ip_valid,
    input logic              i_ipv6,
    input logic [ADDR_W-1:0] i_addr,

    // Entry hits of that address, a cycle later
    output logic [ADDR_ENTRIES-1:0] o_hit
);

  localparam int BANKS = 2;
  localparam int COPY_DEPTH = BANKS * ADDR_ENTRIES;

  addr_entry_t entry_r[BANKS][ADDR_ENTRIES];
  addr_entry_t write_entry;
  addr_entry_t copy_rdata;
  logic [ADDR_ENTRIES-1:0] hit_nxt;
  logic [ADDR_ENTRIES-1:0] hit_r;

  // Write one entry
  always_ff @(posedge i_clk) begin
    if (i_write) begin
      entry_r[i_table_bank][i_table_index] <= addr_unpack(i_table_data);
    end
  end

  // Keep a copy in RAM for reads, so that no read path selects among the flops
  assign write_entry = addr_unpack(i_table_data);

  thr_ram_1p #(
      .DEPTH(COPY_DEPTH),
      .WIDTH($bits(addr_entry_t)),
      .MACRO(1'b1)
  ) u_copy (
      .i_clk  (i_clk),
      .i_en   (i_write || i_read),
      .i_write(i_write),
      .i_addr ({i_table_bank, i_table_index}),
      .i_wdata(write_entry),
      .o_rdata(copy_rdata)
  );

  assign o_table_rdata = addr_pack(copy_rdata);

  // Compare the address against every entry
  always_comb begin
    for (int entry = 0; entry < ADDR_ENTRIES; entry++) begin
      addr_entry_t current;
      logic [ADDR_W-1:0] mask;
      current = entry_r[i_bank][entry];
      mask = prefix_mask(current.ipv6, current.prefix_len);
      hit_nxt[entry] = current.valid && i_ip_valid && current.ipv6 == i_ipv6
          && ((i_addr ^ current.value) & mask) == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    hit_r <= hit_nxt;
  end

  assign o_hit = hit_r;

`ifndef SYNTHESIS
  a_hit_needs_ip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit_r != '0 |-> $past(i_ip_valid));

  a_access_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && i_read));
`endif

endmodule
