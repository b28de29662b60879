// Candidate queue cover points

module thr_verifier_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cand_valid,
    input logic i_cand_ready
);

  c_candidate_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cand_valid && !i_cand_ready);

endmodule

bind thr_verifier thr_verifier_cover u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_cand_valid(i_cand_valid),
    .i_cand_ready(o_cand_ready)
);
