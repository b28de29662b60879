// Bloom-class event filter

module thr_correlator_filter
  import thr_pkg::*;
  import thr_correlator_pkg::*;
#(
    localparam int BOUNDS_DEPTH  = 2 * STRINGS,
    localparam int BOUNDS_ADDR_W = $clog2(BOUNDS_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic           i_beat_valid,
    output logic           o_beat_ready,
    input  verified_beat_t i_beat,

    output logic      o_vec_valid,
    input  logic      i_vec_ready,
    output pass_vec_t o_vec,

    input  logic                        i_table_write,
    input  logic                        i_table_read,
    input  logic    [BOUNDS_ADDR_W-1:0] i_table_addr,
    input  window_t                     i_table_bounds,
    output window_t                     o_table_bounds
);

  localparam int VEC_DEPTH = 32;
  localparam int VEC_COUNT_W = $clog2(VEC_DEPTH + 1);
  localparam int MARK_LEAVES = 1 << $clog2(FILTER_PORTS);

  logic                                                 accept;
  logic                                                 skip;
  logic                                                 load;
  logic          [  VEC_COUNT_W-1:0]                    vec_count;
  logic                                                 vec_push;
  logic                                                 vec_ready;
  pass_vec_t                                            vec_in;
  logic          [ FILTER_PORTS-1:0]                    port_valid;
  logic          [ FILTER_PORTS-1:0][BOUNDS_ADDR_W-1:0] read_addr;
  window_t       [ FILTER_PORTS-1:0]                    bounds;

  logic                                                 f0_valid_r;
  logic                                                 f0_advance;
  logic                                                 f0_end_r;
  logic                                                 f0_bank_r;
  logic          [ FILTER_PORTS-1:0]                    f0_event_valid_r;
  string_event_t [ FILTER_PORTS-1:0]                    f0_events_r;

  logic                                                 f1_valid_r;
  logic                                                 f1_end_r;
  logic                                                 f1_bank_r;
  logic          [ FILTER_PORTS-1:0]                    f1_event_valid_r;
  string_event_t [ FILTER_PORTS-1:0]                    f1_events_r;
  logic          [ FILTER_PORTS-1:0]                    f1_qualified;
  logic          [ FILTER_PORTS-1:0][ FILTER_PORTS-1:0] f1_earlier;
  logic          [ FILTER_PORTS-1:0]                    f1_beaten;
  logic          [ FILTER_PORTS-1:0]                    f1_below_hi;

  logic                                                 f2_valid_r;
  logic                                                 f2_end_r;
  logic                                                 f2_bank_r;
  logic          [ FILTER_PORTS-1:0]                    f2_candidate_r;
  logic          [ FILTER_PORTS-1:0]                    f2_below_hi_r;
  string_event_t [ FILTER_PORTS-1:0]                    f2_events_r;
  logic          [ FILTER_PORTS-1:0]                    f2_first;

  logic          [ FILTER_PORTS-1:0][BLOOM_STRINGS-1:0] port_mark;
  logic          [2*MARK_LEAVES-2:0][BLOOM_STRINGS-1:0] mark_tree;
  logic          [BLOOM_STRINGS-1:0]                    done_r;
  logic          [BLOOM_STRINGS-1:0]                    done_nxt;

  // Keep only events of Bloom-class strings
  always_comb begin
    for (int port = 0; port < FILTER_PORTS; port++) begin
      port_valid[port] = i_beat.valid[port] && !i_beat.is_end
                      && 32'(i_beat.events[port].string_id) < BLOOM_STRINGS;
    end
  end

  // Take a beat when the output has room for it and the three beats ahead. A beat
  // without events skips stage 0 while it is empty, because it reads no bounds.
  assign f0_advance = f0_valid_r && !i_table_read;
  assign accept       = i_beat_valid && vec_count <= VEC_COUNT_W'(VEC_DEPTH - 4)
                     && (!f0_valid_r || f0_advance);
  assign skip = accept && !f0_valid_r && port_valid == '0;
  assign load = accept && !skip;
  assign o_beat_ready = accept;

  // Address the bounds of each event in the packet's bank
  always_comb begin
    for (int port = 0; port < FILTER_PORTS; port++) begin
      read_addr[port] = i_beat.bank
          ? BOUNDS_ADDR_W'(i_beat.events[port].string_id) + BOUNDS_ADDR_W'(STRINGS)
          : BOUNDS_ADDR_W'(i_beat.events[port].string_id);
    end
  end

  // Stage 0 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f0_valid_r <= 1'b0;
    end else if (load) begin
      f0_valid_r <= 1'b1;
    end else if (f0_advance) begin
      f0_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      f0_end_r         <= i_beat.is_end;
      f0_bank_r        <= i_beat.bank;
      f0_event_valid_r <= port_valid;
      f0_events_r      <= i_beat.events;
    end
  end

  // Give every bounds copy its own address and enable registers. Each copy spans many
  // macros, and one shared register cannot drive all their pins within a cycle.
  for (genvar port = 0; port < FILTER_PORTS; port++) begin : g_bounds
    logic                        read_r;
    logic    [BOUNDS_ADDR_W-1:0] addr_r;
    logic                        write_r;
    logic    [BOUNDS_ADDR_W-1:0] write_addr_r;
    window_t                     write_data_r;
    logic                        read;
    logic    [BOUNDS_ADDR_W-1:0] raddr;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_r <= 1'b0;
      end else if (load) begin
        read_r <= port_valid[port];
      end else if (f0_advance) begin
        read_r <= 1'b0;
      end
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (load) begin
        addr_r <= read_addr[port];
      end
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_r <= 1'b0;
      end else begin
        write_r <= i_table_write;
      end
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (i_table_write) begin
        write_addr_r <= i_table_addr;
        write_data_r <= i_table_bounds;
      end
    end

    // Port 0 also serves table reads, which hold stage 0 for the cycle
    if (port == 0) begin : g_table
      assign read  = read_r || i_table_read;
      assign raddr = i_table_read ? i_table_addr : addr_r;
    end else begin : g_traffic
      assign read  = read_r;
      assign raddr = addr_r;
    end

    thr_ram_1r1w #(
        .DEPTH(BOUNDS_DEPTH),
        .WIDTH($bits(window_t))
    ) u_bounds (
        .i_clk  (i_clk),
        .i_write(write_r),
        .i_waddr(write_addr_r),
        .i_wdata(write_data_r),
        .i_read (read),
        .i_raddr(raddr),
        .o_rdata(bounds[port])
    );
  end

  assign o_table_bounds = bounds[0];

  // Stage 1 registers, from stage 0 or straight from the input
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r <= 1'b0;
    end else begin
      f1_valid_r <= f0_advance || skip;
    end
  end

  always_ff @(posedge i_clk) begin
    if (f0_advance) begin
      f1_end_r         <= f0_end_r;
      f1_bank_r        <= f0_bank_r;
      f1_event_valid_r <= f0_event_valid_r;
      f1_events_r      <= f0_events_r;
    end else if (skip) begin
      f1_end_r         <= i_beat.is_end;
      f1_bank_r        <= i_beat.bank;
      f1_event_valid_r <= '0;
      f1_events_r      <= i_beat.events;
    end
  end

  // Compare each event with its bounds
  always_comb begin
    for (int port = 0; port < FILTER_PORTS; port++) begin
      f1_qualified[port] = f1_event_valid_r[port] && f1_events_r[port].end_pos >= bounds[port].lo;
      f1_below_hi[port]  = f1_events_r[port].end_pos <= bounds[port].hi;
    end
  end

  // Find the earlier occurrences of each event's string in the same beat
  always_comb begin
    for (int port = 0; port < FILTER_PORTS; port++) begin
      for (int other = 0; other < FILTER_PORTS; other++) begin
        f1_earlier[port][other] = other != port
            && f1_events_r[other].string_id == f1_events_r[port].string_id
            && (f1_events_r[other].end_pos < f1_events_r[port].end_pos
                || (f1_events_r[other].end_pos == f1_events_r[port].end_pos && other < port));
      end
    end
  end

  // Drop an event when an earlier occurrence qualifies
  always_comb begin
    for (int port = 0; port < FILTER_PORTS; port++) begin
      f1_beaten[port] = |(f1_earlier[port] & f1_qualified);
    end
  end

  // Stage 2 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f2_valid_r <= 1'b0;
    end else begin
      f2_valid_r <= f1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (f1_valid_r) begin
      f2_end_r       <= f1_end_r;
      f2_bank_r      <= f1_bank_r;
      f2_candidate_r <= f1_qualified & ~f1_beaten;
      f2_below_hi_r  <= f1_below_hi;
      f2_events_r    <= f1_events_r;
    end
  end

  // Pass the first qualifying occurrence
  always_comb begin
    for (int port = 0; port < FILTER_PORTS; port++) begin
      f2_first[port] = f2_valid_r && f2_candidate_r[port]
                    && !done_r[BLOOM_ID_W'(f2_events_r[port].string_id)];
    end
  end

  // Decode the string of every qualifying event. A string already done is marked
  // again, which keeps the done read out of the update path.
  always_comb begin
    for (int port = 0; port < FILTER_PORTS; port++) begin
      port_mark[port] = '0;
      port_mark[port][BLOOM_ID_W'(f2_events_r[port].string_id)] = f2_valid_r && f2_candidate_r[port];
    end
  end

  // OR the marks of all ports in a balanced tree, leaves last
  for (genvar leaf = 0; leaf < MARK_LEAVES; leaf++) begin : g_leaf
    if (leaf < FILTER_PORTS) begin : g_port
      assign mark_tree[MARK_LEAVES-1+leaf] = port_mark[leaf];
    end else begin : g_pad
      assign mark_tree[MARK_LEAVES-1+leaf] = '0;
    end
  end

  for (genvar node = 0; node < MARK_LEAVES - 1; node++) begin : g_node
    assign mark_tree[node] = mark_tree[2*node+1] | mark_tree[2*node+2];
  end

  // Mark the strings done, clear them at the end of the packet
  assign done_nxt = (f2_valid_r && f2_end_r) ? '0 : done_r | mark_tree[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
    end else begin
      done_r <= done_nxt;
    end
  end

  // Queue beats that pass an event, and every end marker
  assign vec_in.is_end = f2_end_r;
  assign vec_in.bank   = f2_bank_r;
  assign vec_in.pass   = f2_first & f2_below_hi_r;
  assign vec_in.events = f2_events_r;
  assign vec_push      = f2_valid_r && (f2_end_r || vec_in.pass != '0);

  thr_fifo #(
      .DEPTH(VEC_DEPTH),
      .WIDTH($bits(pass_vec_t))
  ) u_vec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(vec_push),
      .o_ready(vec_ready),
      .i_data (vec_in),
      .o_valid(o_vec_valid),
      .i_ready(i_vec_ready),
      .o_data (o_vec),
      .o_count(vec_count)
  );

  logic unused_ready;
  assign unused_ready = vec_ready;

  // Verible does not converge on properties that span lines, so they stay unformatted.
  // verilog_format: off
`ifndef SYNTHESIS
  logic                     last_valid_r;
  logic [    PKT_NUM_W-1:0] last_pkt_r;
  int                       inside_r;
  logic [BLOOM_STRINGS-1:0] passed_r;
  logic                     vec_pop;
  logic                     pass_repeat;

  assign vec_pop = o_vec_valid && i_vec_ready;

  // Look for a string handed out twice in one packet
  always_comb begin
    logic [BLOOM_STRINGS-1:0] seen;
    seen        = passed_r;
    pass_repeat = 1'b0;
    for (int port = 0; port < FILTER_PORTS; port++) begin
      if (o_vec.pass[port]) begin
        pass_repeat = pass_repeat || seen[BLOOM_ID_W'(o_vec.events[port].string_id)];
        seen[BLOOM_ID_W'(o_vec.events[port].string_id)] = 1'b1;
      end
    end
  end

  // Remember the packet of the previous beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else if (accept) begin
      last_valid_r <= !i_beat.is_end;
      last_pkt_r   <= i_beat.pkt_num;
    end
  end

  // Count beats between the input and the consumer, less those dropped for passing nothing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inside_r <= 0;
    end else begin
      inside_r <= inside_r + int'(accept) - int'(vec_pop) - int'(f2_valid_r && !vec_push);
    end
  end

  // Collect the strings handed out in the packet at the output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (vec_pop && o_vec.is_end)) begin
      passed_r <= '0;
    end else if (vec_pop) begin
      for (int port = 0; port < FILTER_PORTS; port++) begin
        if (o_vec.pass[port]) begin
          passed_r[BLOOM_ID_W'(o_vec.events[port].string_id)] <= 1'b1;
        end
      end
    end
  end

  a_vec_no_loss : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inside_r == int'(f0_valid_r) + int'(f1_valid_r) + int'(f2_valid_r) + int'(vec_count));
  a_pass_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vec_pop |-> !pass_repeat);
  a_bloom_ids : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (port_valid == (i_beat.valid & {FILTER_PORTS{!i_beat.is_end}})));
  a_end_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && i_beat.is_end |-> i_beat.valid == '0);
  a_in_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && last_valid_r |-> i_beat.pkt_num == last_pkt_r
      || i_beat.pkt_num == last_pkt_r + 1'b1);
`endif
  // verilog_format: on

endmodule
