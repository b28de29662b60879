// Matcher cover points

module thr_matcher_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rebuild
);

  // A carried hit vector of an older generation is rebuilt after a swap
  c_swap_rebuild :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rebuild);

endmodule

bind thr_matcher_vector thr_matcher_cover u_cover (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_rebuild(fire && i_beat.meta.rebuild_beat)
);
