// Counter cover points

module thr_control_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_snapshot,
    input logic i_low_read,
    input logic i_carry
);

  c_counter_snapshot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_snapshot);

  // The low half is read while its carry into the high half is still pending
  c_counter_snapshot_carry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_low_read && i_carry);

endmodule

bind thr_control_counters thr_control_cover u_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_snapshot(snapshot_r),
    .i_low_read(i_read && !i_read_high),
    .i_carry   (carry_r[i_read_index])
);
