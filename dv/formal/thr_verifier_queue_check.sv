// Candidate queue order check

module thr_verifier_queue_check #(
    parameter int DEPTH         = 4,
    parameter int WIDTH         = 4,
    parameter int RAM_MIN_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_push,
    input logic i_pop_ready
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               push_valid;
  logic               push_ready;
  logic               pending_r;
  logic               pop_valid;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;
  logic [  WIDTH-1:0] push_seq_r;
  logic [  WIDTH-1:0] pop_seq_r;
  logic [  WIDTH-1:0] held;
  logic [        1:0] wait_r;
  logic               refill_r;

  // Offer sequence numbers and keep an offer up until it is taken
  assign push_valid = i_push || pending_r;

  thr_verifier_queue #(
      .DEPTH        (DEPTH),
      .WIDTH        (WIDTH),
      .RAM_MIN_DEPTH(RAM_MIN_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push_valid),
      .o_ready(push_ready),
      .i_data (push_seq_r),
      .o_valid(pop_valid),
      .i_ready(i_pop_ready),
      .o_data (pop_data),
      .o_count(count)
  );

  // Count words in and out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r  <= 1'b0;
      push_seq_r <= '0;
      pop_seq_r  <= '0;
    end else begin
      pending_r <= push_valid && !push_ready;
      if (push_valid && push_ready) begin
        push_seq_r <= push_seq_r + 1'b1;
      end
      if (pop_valid && i_pop_ready) begin
        pop_seq_r <= pop_seq_r + 1'b1;
      end
    end
  end

  assign held = push_seq_r - pop_seq_r;

  // Count cycles in which a held word is not offered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else if (held != '0 && !pop_valid) begin
      wait_r <= (wait_r == 2'd3) ? wait_r : wait_r + 1'b1;
    end else begin
      wait_r <= '0;
    end
  end

  // Remember a pop that leaves a word pushed before it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refill_r <= 1'b0;
    end else begin
      refill_r <= pop_valid && i_pop_ready && 32'(held) >= 2;
    end
  end

  // The head is always the oldest word not yet taken, so no word is lost,
  // duplicated or reordered. The queue holds exactly the words not taken. It
  // offers a word pushed into an empty queue two cycles later, the read
  // latency of its RAM, so no held word goes unoffered two cycles in a row,
  // and it offers the next word in the cycle after a pop when that word was
  // pushed before the pop.
  // verilog_format: off
`ifdef FORMAL
  logic checking;
  logic reset_seen_r = 1'b0;

  // Check only once a reset has been applied
  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
  end

  assign checking = i_rst_n && reset_seen_r;

  a_head_in_order : assert property (@(posedge i_clk) !checking || !pop_valid || pop_data == pop_seq_r);
  a_held_counted : assert property (@(posedge i_clk) !checking || (32'(held) == 32'(count) && 32'(count) <= DEPTH));
  a_offered_while_held : assert property (@(posedge i_clk) !checking || ((!pop_valid || held != '0) && wait_r <= 2'd1));
  a_refilled : assert property (@(posedge i_clk) !checking || !refill_r || pop_valid);
  a_room_while_short : assert property (@(posedge i_clk) !checking || push_ready == (32'(held) != DEPTH));
`else
  a_head_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop_valid |-> pop_data == pop_seq_r);

  a_held_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(held) == 32'(count) && 32'(count) <= DEPTH);

  a_offered_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!pop_valid || held != '0) && wait_r <= 2'd1);

  a_refilled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    refill_r |-> pop_valid);

  a_room_while_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_ready == (32'(held) != DEPTH));
`endif
  // verilog_format: on

endmodule
