// Flow lookup cover points

module thr_flow_lookup_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hit_filling,
    input logic i_miss_waits
);

  // A packet hits an entry whose context read is still outstanding
  c_flow_hit_while_filling :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hit_filling);

  // A miss finds its index in the write-back buffer and waits for the acknowledgement
  c_flow_miss_waits_writeback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_miss_waits);

endmodule

bind thr_flow_lookup thr_flow_lookup_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_hit_filling(pin_hit && state_r[hit_entry] != ENTRY_VALID),
    .i_miss_waits (alloc && wait_wb)
);
