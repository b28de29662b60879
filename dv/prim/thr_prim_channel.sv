// Stream primitive under random traffic

module thr_prim_channel #(
    parameter bit IS_SKID = 1'b0,
    parameter int DEPTH = 4,
    parameter int WIDTH = 40,
    parameter int RAM_MIN_DEPTH = 32
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  int   i_in_percent,
    input  int   i_out_percent,
    input  bit   i_count_checked,
    output int   o_errors,
    output int   o_transfers
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic [WIDTH-1:0] expected[$];
  logic in_ready_seen;

  if (IS_SKID) begin : g_skid
    thr_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(in_valid),
        .o_ready(in_ready),
        .i_data (in_data),
        .o_valid(out_valid),
        .i_ready(out_ready),
        .o_data (out_data)
    );
    assign count = '0;
  end else begin : g_fifo
    thr_fifo #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .RAM_MIN_DEPTH(RAM_MIN_DEPTH)
    ) u_dut (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(in_valid),
        .o_ready(in_ready),
        .i_data (in_data),
        .o_valid(out_valid),
        .i_ready(out_ready),
        .o_data (out_data),
        .o_count(count)
    );
  end

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom, $urandom});
  endfunction

  // Check every transfer against the queue
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected.delete();
    end else begin
      if (i_count_checked && int'(count) != expected.size()) begin
        $display("%m: count %0d, expected %0d", count, expected.size());
        o_errors++;
      end
      if (out_valid && out_ready) begin
        if (expected.size() == 0) begin
          $display("%m: word %h popped from an empty queue", out_data);
          o_errors++;
        end else begin
          if (out_data != expected[0]) begin
            $display("%m: popped %h, expected %h", out_data, expected[0]);
            o_errors++;
          end
          void'(expected.pop_front());
        end
        o_transfers++;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
      end
    end
  end

  // Drive source and sink between edges
  always @(negedge i_clk) begin
    if (!in_valid || in_ready_seen) begin
      in_valid <= ($urandom % 100) < i_in_percent;
      in_data  <= random_word();
    end
    out_ready <= ($urandom % 100) < i_out_percent;
  end

  // Remember whether the held word was taken at the last edge
  always @(posedge i_clk) begin
    in_ready_seen <= in_ready;
  end

  initial begin
    o_errors = 0;
    o_transfers = 0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_ready_seen = 1'b0;
  end

endmodule
