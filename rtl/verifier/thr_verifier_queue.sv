// Candidate queue

module thr_verifier_queue #(
    parameter  int DEPTH         = 64,
    parameter  int WIDTH         = 32,
    parameter  int RAM_MIN_DEPTH = 32,
    localparam int COUNT_W       = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  thr_fifo #(
      .DEPTH        (DEPTH),
      .WIDTH        (WIDTH),
      .RAM_MIN_DEPTH(RAM_MIN_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(o_count)
  );

  // verilog_format: off
`ifndef SYNTHESIS
  logic [COUNT_W-1:0] held_r;
  logic [        1:0] wait_r;

  // Count words accepted and not yet taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + COUNT_W'(i_valid && o_ready) - COUNT_W'(o_valid && i_ready);
    end
  end

  // Count cycles in which a held word is not offered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else if (held_r != '0 && !o_valid) begin
      wait_r <= (wait_r == 2'd3) ? wait_r : wait_r + 1'b1;
    end else begin
      wait_r <= '0;
    end
  end

  a_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !o_ready |=> i_valid && $stable(i_data));

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(o_data));

  a_ready_until_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ready == (held_r != COUNT_W'(DEPTH)));

  a_valid_only_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> held_r != '0);

  a_offered_soon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_r <= 2'd2);

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_count == held_r);
`endif
  // verilog_format: on

endmodule
