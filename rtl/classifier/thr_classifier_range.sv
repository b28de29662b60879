// Port-range table and compare

module thr_classifier_range
  import thr_pkg::*;
  import thr_classifier_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Table access
    input  logic                  i_write,
    input  logic                  i_read,
    input  logic                  i_table_bank,
    input  logic [RANGE_ID_W-1:0] i_table_index,
    input  logic [   ENTRY_W-1:0] i_table_data,
    output logic [   ENTRY_W-1:0] o_table_rdata,

    // One header port per cycle
    input logic              i_bank,
    input logic              i_l4_valid,
    input logic [PORT_W-1:0] i_port,

    // Range hits of that port, a cycle later
    output logic [PORT_RANGES-1:0] o_hit
);

  localparam int BANKS = 2;
  localparam int COPY_DEPTH = BANKS * PORT_RANGES;

  range_entry_t entry_r[BANKS][PORT_RANGES];
  range_entry_t write_entry;
  range_entry_t copy_rdata;
  logic [PORT_RANGES-1:0] hit_nxt;
  logic [PORT_RANGES-1:0] hit_r;

  // Write one entry
  always_ff @(posedge i_clk) begin
    if (i_write) begin
      entry_r[i_table_bank][i_table_index] <= range_unpack(i_table_data);
    end
  end

  // Keep a copy in RAM for reads
  assign write_entry = range_unpack(i_table_data);

  thr_ram_1p #(
      .DEPTH(COPY_DEPTH),
      .WIDTH($bits(range_entry_t)),
      .MACRO(1'b1)
  ) u_copy (
      .i_clk  (i_clk),
      .i_en   (i_write || i_read),
      .i_write(i_write),
      .i_addr ({i_table_bank, i_table_index}),
      .i_wdata(write_entry),
      .o_rdata(copy_rdata)
  );

  assign o_table_rdata = range_pack(copy_rdata);

  // Check the port against every range
  always_comb begin
    for (int entry = 0; entry < PORT_RANGES; entry++) begin
      range_entry_t current;
      current = entry_r[i_bank][entry];
      hit_nxt[entry] = i_l4_valid && i_port >= current.low && i_port <= current.high;
    end
  end

  always_ff @(posedge i_clk) begin
    hit_r <= hit_nxt;
  end

  assign o_hit = hit_r;

`ifndef SYNTHESIS
  a_hit_needs_l4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit_r != '0 |-> $past(i_l4_valid));

  a_access_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && i_read));
`endif

endmodule
