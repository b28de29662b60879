// Flow fill cover points

module thr_flow_fill_cover
  import thr_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [READ_SLOTS-1:0] i_slot_busy,
    input logic                  i_request_valid
);

  c_flow_read_slots_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &i_slot_busy);

  c_flow_read_waits_slot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &i_slot_busy && i_request_valid);

endmodule

bind thr_flow_fill thr_flow_fill_cover u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_slot_busy    (slot_busy_r),
    .i_request_valid(request_valid)
);
