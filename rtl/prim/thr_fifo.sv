// Synchronous FIFO

module thr_fifo #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 32,
    parameter int RAM_MIN_DEPTH = 32,
    localparam int COUNT_W = $clog2(DEPTH + 1)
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

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit USE_RAM = DEPTH >= RAM_MIN_DEPTH;

  logic push;
  logic pop;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;

  assign o_ready = count_r != COUNT_W'(DEPTH);
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign o_count = count_r;

  // Track occupancy
  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  // Advance the write pointer
  assign wr_ptr_nxt = (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r  <= '0;
      wr_ptr_r <= '0;
    end else begin
      count_r <= count_nxt;
      if (push) begin
        wr_ptr_r <= wr_ptr_nxt;
      end
    end
  end

  if (!USE_RAM) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [PTR_W-1:0] rd_ptr_r;

    // Store on push
    always_ff @(posedge i_clk) begin
      if (push) begin
        mem_r[wr_ptr_r] <= i_data;
      end
    end

    // Advance the read pointer
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_ptr_r <= '0;
      end else if (pop) begin
        rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
    end

    assign o_valid = count_r != '0;
    assign o_data  = mem_r[rd_ptr_r];
  end else begin : g_ram
    logic [PTR_W-1:0] rd_ptr_r;
    logic [COUNT_W-1:0] stored_r;
    logic [COUNT_W-1:0] stored_nxt;
    logic pending_r;
    logic head_valid_r;
    logic [WIDTH-1:0] head_data_r;
    logic [WIDTH-1:0] ram_rdata;
    logic read;

    // The head word sits either in head_data_r or on the RAM output, never
    // both. A read is issued only when the word it returns can be taken next
    // cycle, so i_ready reaches the RAM read enable combinationally.
    assign read = stored_r != '0 && (!(head_valid_r || pending_r) || pop);

    thr_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_write(push),
        .i_waddr(wr_ptr_r),
        .i_wdata(i_data),
        .i_read (read),
        .i_raddr(rd_ptr_r),
        .o_rdata(ram_rdata)
    );

    // Count words still in the RAM
    always_comb begin
      stored_nxt = stored_r;
      if (push && !read) begin
        stored_nxt = stored_r + 1'b1;
      end else if (read && !push) begin
        stored_nxt = stored_r - 1'b1;
      end
    end

    // Prefetch into the head stage
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_ptr_r     <= '0;
        stored_r     <= '0;
        pending_r    <= 1'b0;
        head_valid_r <= 1'b0;
      end else begin
        stored_r  <= stored_nxt;
        pending_r <= read;
        if (read) begin
          rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
        end
        head_valid_r <= (head_valid_r || pending_r) && !pop;
      end
    end

    // Hold an unread RAM word
    always_ff @(posedge i_clk) begin
      if (pending_r && !pop) begin
        head_data_r <= ram_rdata;
      end
    end

    assign o_valid = head_valid_r || pending_r;
    assign o_data  = head_valid_r ? head_data_r : ram_rdata;
  end

  // Verible splits system calls inside properties, so the assertions are
  // kept out of the formatter.
  // verilog_format: off
`ifndef SYNTHESIS
  logic [WIDTH-1:0] last_push_r;

  // Record the newest word for the ordering check
  always_ff @(posedge i_clk) begin
    if (push) begin
      last_push_r <= i_data;
    end
  end

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r <= COUNT_W'(DEPTH));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r == COUNT_W'(DEPTH) |-> !o_ready);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> count_r != '0);

  a_count_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && !pop |=> count_r == $past(count_r) + 1'b1);

  a_count_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop && !push |=> count_r == $past(count_r) - 1'b1);

  a_single_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && count_r == COUNT_W'(1) |-> o_data == last_push_r);

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(o_data));

  if (USE_RAM) begin : g_ram_checks
    a_head_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(g_ram.head_valid_r && g_ram.pending_r));

    a_ram_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r == g_ram.stored_r + COUNT_W'(o_valid));
  end
`endif
  // verilog_format: on

endmodule
