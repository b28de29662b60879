// Packet buffer cover points

module thr_egress_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_buffer_full,
    input logic i_verdicts_full
);

  c_packet_buffer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_buffer_full);

  c_verdict_fifo_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_verdicts_full);

endmodule

bind thr_egress thr_egress_cover u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_buffer_full  (i_frame_valid && 32'(beats_held_r) == PKT_BUF_BEATS),
    .i_verdicts_full(i_verdict_valid && !verdict_room)
);
