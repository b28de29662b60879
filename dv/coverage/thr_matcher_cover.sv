// Matcher cover points

module thr_matcher_cover
  import thr_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_rebuild,
    input logic        i_short_transfer,
    input short_beat_t i_short,
    input logic        i_short_fold
);

  // A carried hit vector of an older generation is rebuilt after a swap
  c_swap_rebuild :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rebuild);

  // A short transfer carries a full set of events, with and without the end marker
  c_short_transfer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_short_transfer && &i_short.valid && !i_short.is_end);

  c_short_transfer_full_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_short_transfer && &i_short.valid && i_short.is_end);

  // A beat's short events fold into the queued events of its packet
  c_short_fold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_short_fold);

endmodule

bind thr_matcher thr_matcher_cover u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_rebuild       (u_vector.fire && u_vector.i_beat.meta.rebuild_beat),
    .i_short_transfer(o_short_valid && i_short_ready),
    .i_short         (o_short),
    .i_short_fold    (u_short.queue_push && u_short.fold)
);
