// Candidate queue order check in simulation

module thr_verifier_queue_check_tb;

  localparam int CYCLES = 20000;
  localparam int CHECKS = 3;

  logic              clk;
  logic              rst_n;
  logic [CHECKS-1:0] push;
  logic [CHECKS-1:0] pop_ready;
  int                passed;
  int                failed;
  int                taken     [CHECKS];

  // Small queue in flops, small queue in RAM, and the design's depth
  thr_verifier_queue_check #(
      .DEPTH        (4),
      .WIDTH        (4),
      .RAM_MIN_DEPTH(32)
  ) u_flops (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_push     (push[0]),
      .i_pop_ready(pop_ready[0])
  );

  thr_verifier_queue_check #(
      .DEPTH        (4),
      .WIDTH        (4),
      .RAM_MIN_DEPTH(4)
  ) u_ram (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_push     (push[1]),
      .i_pop_ready(pop_ready[1])
  );

  thr_verifier_queue_check #(
      .DEPTH        (64),
      .WIDTH        (8),
      .RAM_MIN_DEPTH(32)
  ) u_full (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_push     (push[2]),
      .i_pop_ready(pop_ready[2])
  );

  // Count words taken by each queue
  always_ff @(posedge clk) begin
    if (rst_n) begin
      taken[0] <= taken[0] + int'(u_flops.pop_valid && pop_ready[0]);
      taken[1] <= taken[1] + int'(u_ram.pop_valid && pop_ready[1]);
      taken[2] <= taken[2] + int'(u_full.pop_valid && pop_ready[2]);
    end
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Vary the input and output rates in phases
  initial begin
    passed = 0;
    failed = 0;
    for (int check = 0; check < CHECKS; check++) taken[check] = 0;
    rst_n = 1'b0;
    push = '0;
    pop_ready = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int phase;
      phase = (cycle / 500) % 4;
      for (int check = 0; check < CHECKS; check++) begin
        push[check] = ($urandom % 100) < (phase == 1 ? 20 : 70);
        pop_ready[check] = ($urandom % 100) < (phase == 2 ? 20 : 70);
      end
      if (cycle % 5000 == 0) $display("queue check: cycle %0d", cycle);
      @(negedge clk);
    end
    for (int check = 0; check < CHECKS; check++) begin
      if (taken[check] > CYCLES / 4) begin
        passed++;
      end else begin
        $display("queue check %0d: only %0d words taken", check, taken[check]);
        failed++;
      end
    end
    $display("queue check: words taken %0d, %0d, %0d", taken[0], taken[1], taken[2]);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
