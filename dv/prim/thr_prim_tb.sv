// Primitive testbench

module thr_prim_tb;

  localparam int CYCLES = 40000;
  localparam int PHASE_CYCLES = 400;
  localparam int STREAM_CYCLES = 200;
  localparam int CHANNELS = 4;
  localparam int PERCENTS[5] = '{10, 50, 75, 90, 100};

  logic clk = 1'b0;
  logic rst_n;
  int in_percent;
  int out_percent;
  int errors[CHANNELS];
  int transfers[CHANNELS];
  string names[CHANNELS] = '{"fifo_4", "fifo_5", "fifo_ram_256", "skid"};
  int passed = 0;
  int failed = 0;

  always #5 clk = ~clk;

  // Stream primitives
  thr_prim_channel #(
      .DEPTH(4)
  ) u_fifo_4 (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_in_percent   (in_percent),
      .i_out_percent  (out_percent),
      .i_count_checked(1'b1),
      .o_errors       (errors[0]),
      .o_transfers    (transfers[0])
  );

  thr_prim_channel #(
      .DEPTH(5)
  ) u_fifo_5 (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_in_percent   (in_percent),
      .i_out_percent  (out_percent),
      .i_count_checked(1'b1),
      .o_errors       (errors[1]),
      .o_transfers    (transfers[1])
  );

  thr_prim_channel #(
      .DEPTH(256)
  ) u_fifo_ram_256 (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_in_percent   (in_percent),
      .i_out_percent  (out_percent),
      .i_count_checked(1'b1),
      .o_errors       (errors[2]),
      .o_transfers    (transfers[2])
  );

  thr_prim_channel #(
      .IS_SKID(1'b1)
  ) u_skid (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_in_percent   (in_percent),
      .i_out_percent  (out_percent),
      .i_count_checked(1'b0),
      .o_errors       (errors[3]),
      .o_transfers    (transfers[3])
  );

  // RAMs against array models, in shapes that tile in one or two macro kinds
  localparam int RAMS_1P = 4;
  localparam int RAM_1P_DEPTH[RAMS_1P] = '{512, 1024, 1024, 64};
  localparam int RAM_1P_WIDTH[RAMS_1P] = '{72, 532, 140, 32};
  localparam bit RAM_1P_MACRO[RAMS_1P] = '{1'b1, 1'b1, 1'b1, 1'b1};
  localparam int RAMS_1R1W = 4;
  localparam int RAM_1R1W_DEPTH[RAMS_1R1W] = '{200, 1568, 32, 64};
  localparam int RAM_1R1W_WIDTH[RAMS_1R1W] = '{50, 28, 146, 1187};
  int ram_1p_errors[RAMS_1P];
  int ram_1p_reads[RAMS_1P];
  int ram_1r1w_errors[RAMS_1R1W];
  int ram_1r1w_reads[RAMS_1R1W];
  int ram_1r1w_collisions[RAMS_1R1W];

  for (genvar ram = 0; ram < RAMS_1P; ram++) begin : g_ram_1p
    thr_prim_ram_1p_check #(
        .DEPTH(RAM_1P_DEPTH[ram]),
        .WIDTH(RAM_1P_WIDTH[ram]),
        .MACRO(RAM_1P_MACRO[ram])
    ) u_check (
        .i_clk   (clk),
        .o_errors(ram_1p_errors[ram]),
        .o_reads (ram_1p_reads[ram])
    );
  end

  for (genvar ram = 0; ram < RAMS_1R1W; ram++) begin : g_ram_1r1w
    thr_prim_ram_1r1w_check #(
        .DEPTH(RAM_1R1W_DEPTH[ram]),
        .WIDTH(RAM_1R1W_WIDTH[ram])
    ) u_check (
        .i_clk       (clk),
        .o_errors    (ram_1r1w_errors[ram]),
        .o_reads     (ram_1r1w_reads[ram]),
        .o_collisions(ram_1r1w_collisions[ram])
    );
  end

  task automatic report(string name, bit ok);
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // Run random phases, streaming phases and a reset under traffic
  initial begin
    int start[CHANNELS];
    bit streamed[CHANNELS];

    rst_n = 1'b0;
    in_percent = 0;
    out_percent = 0;
    streamed = '{default: 1'b1};
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle += PHASE_CYCLES) begin
      in_percent  = PERCENTS[$urandom%5];
      out_percent = PERCENTS[$urandom%5];
      if (cycle % (8 * PHASE_CYCLES) == 0) begin
        $display("cycle %0d: in %0d%%, out %0d%%", cycle, in_percent, out_percent);
      end
      repeat (PHASE_CYCLES) @(posedge clk);

      if (cycle == CYCLES / 2) begin
        $display("cycle %0d: reset under traffic", cycle);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end
    end

    // Measure streaming rate after a fill
    in_percent  = 100;
    out_percent = 0;
    repeat (300) @(posedge clk);
    out_percent = 100;
    repeat (10) @(posedge clk);
    foreach (start[channel]) start[channel] = transfers[channel];
    repeat (STREAM_CYCLES) @(posedge clk);
    foreach (start[channel]) begin
      int rate;
      rate = transfers[channel] - start[channel];
      $display("%s: %0d transfers in %0d streaming cycles", names[channel], rate, STREAM_CYCLES);
      streamed[channel] = rate == STREAM_CYCLES;
    end

    foreach (names[channel]) begin
      report(names[channel], errors[channel] == 0 && transfers[channel] > CYCLES / 10);
      report({names[channel], " streaming"}, streamed[channel]);
    end
    foreach (RAM_1P_DEPTH[ram]) begin
      string name;
      name = $sformatf("ram_1p %0dx%0d", RAM_1P_DEPTH[ram], RAM_1P_WIDTH[ram]);
      $display("%s: %0d reads checked", name, ram_1p_reads[ram]);
      report(name, ram_1p_errors[ram] == 0 && ram_1p_reads[ram] > CYCLES / 10);
    end
    foreach (RAM_1R1W_DEPTH[ram]) begin
      string name;
      name = $sformatf("ram_1r1w %0dx%0d", RAM_1R1W_DEPTH[ram], RAM_1R1W_WIDTH[ram]);
      $display("%s: %0d reads checked, %0d same-address", name, ram_1r1w_reads[ram],
               ram_1r1w_collisions[ram]);
      report(name,
             ram_1r1w_errors[ram] == 0 && ram_1r1w_reads[ram] > CYCLES / 10
             && ram_1r1w_collisions[ram] > 100);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
