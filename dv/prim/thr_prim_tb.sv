// Primitive testbench

module thr_prim_tb;

  localparam int CYCLES = 40000;
  localparam int PHASE_CYCLES = 400;
  localparam int STREAM_CYCLES = 200;
  localparam int CHANNELS = 4;
  localparam int RAM_1P_DEPTH = 512;
  localparam int RAM_1P_WIDTH = 72;
  localparam int RAM_1R1W_DEPTH = 200;
  localparam int RAM_1R1W_WIDTH = 50;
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

  // One-port RAM against an array model
  localparam int RAM_1P_ADDR_W = $clog2(RAM_1P_DEPTH);
  logic ram_1p_en;
  logic ram_1p_write;
  logic [RAM_1P_ADDR_W-1:0] ram_1p_addr;
  logic [RAM_1P_WIDTH-1:0] ram_1p_wdata;
  logic [RAM_1P_WIDTH-1:0] ram_1p_rdata;
  logic [RAM_1P_WIDTH-1:0] ram_1p_model[RAM_1P_DEPTH];
  bit ram_1p_known[RAM_1P_DEPTH];
  bit ram_1p_check;
  logic [RAM_1P_WIDTH-1:0] ram_1p_expected;
  int ram_1p_errors = 0;
  int ram_1p_reads = 0;

  thr_ram_1p #(
      .DEPTH(RAM_1P_DEPTH),
      .WIDTH(RAM_1P_WIDTH)
  ) u_ram_1p (
      .i_clk  (clk),
      .i_en   (ram_1p_en),
      .i_write(ram_1p_write),
      .i_addr (ram_1p_addr),
      .i_wdata(ram_1p_wdata),
      .o_rdata(ram_1p_rdata)
  );

  always @(posedge clk) begin
    if (ram_1p_check) begin
      ram_1p_reads++;
      if (ram_1p_rdata != ram_1p_expected) begin
        $display("ram_1p: read %h, expected %h", ram_1p_rdata, ram_1p_expected);
        ram_1p_errors++;
      end
    end
    ram_1p_check <= 1'b0;
    if (ram_1p_en && ram_1p_write) begin
      ram_1p_model[ram_1p_addr] <= ram_1p_wdata;
      ram_1p_known[ram_1p_addr] <= 1'b1;
    end else if (ram_1p_en) begin
      ram_1p_check <= ram_1p_known[ram_1p_addr];
      ram_1p_expected <= ram_1p_model[ram_1p_addr];
    end
  end

  always @(negedge clk) begin
    ram_1p_en <= $urandom % 4 != 0;
    ram_1p_write <= $urandom % 2 == 0;
    ram_1p_addr <= RAM_1P_ADDR_W'($urandom % RAM_1P_DEPTH);
    ram_1p_wdata <= RAM_1P_WIDTH'({$urandom, $urandom, $urandom});
  end

  // Two-port RAM, same-address collisions included
  localparam int RAM_1R1W_ADDR_W = $clog2(RAM_1R1W_DEPTH);
  logic ram_1r1w_write;
  logic [RAM_1R1W_ADDR_W-1:0] ram_1r1w_waddr;
  logic [RAM_1R1W_WIDTH-1:0] ram_1r1w_wdata;
  logic ram_1r1w_read;
  logic [RAM_1R1W_ADDR_W-1:0] ram_1r1w_raddr;
  logic [RAM_1R1W_WIDTH-1:0] ram_1r1w_rdata;
  logic [RAM_1R1W_WIDTH-1:0] ram_1r1w_model[RAM_1R1W_DEPTH];
  bit ram_1r1w_known[RAM_1R1W_DEPTH];
  bit ram_1r1w_check;
  logic [RAM_1R1W_WIDTH-1:0] ram_1r1w_expected;
  int ram_1r1w_errors = 0;
  int ram_1r1w_reads = 0;
  int ram_1r1w_collisions = 0;

  thr_ram_1r1w #(
      .DEPTH(RAM_1R1W_DEPTH),
      .WIDTH(RAM_1R1W_WIDTH)
  ) u_ram_1r1w (
      .i_clk  (clk),
      .i_write(ram_1r1w_write),
      .i_waddr(ram_1r1w_waddr),
      .i_wdata(ram_1r1w_wdata),
      .i_read (ram_1r1w_read),
      .i_raddr(ram_1r1w_raddr),
      .o_rdata(ram_1r1w_rdata)
  );

  always @(posedge clk) begin
    if (ram_1r1w_check) begin
      ram_1r1w_reads++;
      if (ram_1r1w_rdata != ram_1r1w_expected) begin
        $display("ram_1r1w: read %h, expected %h", ram_1r1w_rdata, ram_1r1w_expected);
        ram_1r1w_errors++;
      end
    end
    ram_1r1w_check <= ram_1r1w_read && ram_1r1w_known[ram_1r1w_raddr];
    ram_1r1w_expected <= ram_1r1w_model[ram_1r1w_raddr];
    if (ram_1r1w_read && ram_1r1w_write && ram_1r1w_raddr == ram_1r1w_waddr
        && ram_1r1w_known[ram_1r1w_raddr]) begin
      ram_1r1w_collisions++;
    end
    if (ram_1r1w_write) begin
      ram_1r1w_model[ram_1r1w_waddr] <= ram_1r1w_wdata;
      ram_1r1w_known[ram_1r1w_waddr] <= 1'b1;
    end
  end

  always @(negedge clk) begin
    logic [RAM_1R1W_ADDR_W-1:0] addr;
    addr = RAM_1R1W_ADDR_W'($urandom % RAM_1R1W_DEPTH);
    ram_1r1w_write <= $urandom % 2 == 0;
    ram_1r1w_waddr <= addr;
    ram_1r1w_wdata <= RAM_1R1W_WIDTH'({$urandom, $urandom});
    ram_1r1w_read  <= $urandom % 4 != 0;
    ram_1r1w_raddr <= ($urandom % 4 == 0) ? addr : RAM_1R1W_ADDR_W'($urandom % RAM_1R1W_DEPTH);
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
    $display("ram_1p: %0d reads checked", ram_1p_reads);
    report("ram_1p", ram_1p_errors == 0 && ram_1p_reads > CYCLES / 10);
    $display("ram_1r1w: %0d reads checked, %0d same-address", ram_1r1w_reads, ram_1r1w_collisions);
    report("ram_1r1w",
           ram_1r1w_errors == 0 && ram_1r1w_reads > CYCLES / 10 && ram_1r1w_collisions > 100);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
