// Parser cover points

module thr_parser_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_first_fragment,
    input logic i_later_fragment
);

  c_ipv4_first_fragment :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first_fragment);

  c_ipv4_later_fragment :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_later_fragment);

endmodule

bind thr_parser_extract thr_parser_cover u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_first_fragment(s1_valid_r && ip_fragment && l4_go),
    .i_later_fragment(s1_valid_r && ip_fragment && !l4_go)
);
