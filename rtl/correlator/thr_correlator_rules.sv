// Rule table and scoreboard, one column group

module thr_correlator_rules
  import thr_pkg::*;
  import thr_correlator_pkg::*;
#(
    parameter int COLUMN = 0,
    localparam int RULE_ADDR_W = LOCAL_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic   [LIST_BANKS-1:0] i_push,
    input  entry_t [LIST_BANKS-1:0] i_entry,
    output logic                    o_room,

    output logic  [GROUP_BANKS-1:0] o_fire_valid,
    input  logic  [GROUP_BANKS-1:0] i_fire_ready,
    output fire_t [GROUP_BANKS-1:0] o_fire,

    input  logic                    i_rule_write,
    input  logic                    i_rule_read,
    input  logic  [    GROUP_W-1:0] i_rule_sub,
    input  logic  [RULE_ADDR_W-1:0] i_rule_addr,
    input  rule_t                   i_rule_data,
    output rule_t [GROUP_BANKS-1:0] o_rule_data
);

  localparam int IN_DEPTH = 8;
  localparam int IN_COUNT_W = $clog2(IN_DEPTH + 1);
  localparam int OUT_DEPTH = 8;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Entries the registered room flag does not see yet: the cycle of the flag, the one
  // before it, and the issue and lane registers of the walker
  localparam int IN_SLACK = 4;

  logic   [ LIST_BANKS-1:0]                  in_valid;
  entry_t [ LIST_BANKS-1:0]                  in_head;
  logic   [ LIST_BANKS-1:0]                  in_pop;
  logic   [ LIST_BANKS-1:0][ IN_COUNT_W-1:0] in_count;
  logic   [ LIST_BANKS-1:0]                  in_room;
  logic   [ LIST_BANKS-1:0]                  in_ready;
  logic                                      room_r;
  logic   [ LIST_BANKS-1:0]                  pending;
  logic   [ LIST_BANKS-1:0]                  at_marker;
  logic   [ LIST_BANKS-1:0]                  consumed_r;
  logic   [ LIST_BANKS-1:0]                  consumed_nxt;
  logic                                      all_markers;
  logic                                      marker_go;
  logic   [GROUP_BANKS-1:0]                  out_room;
  logic   [GROUP_BANKS-1:0]                  take;
  logic   [GROUP_BANKS-1:0]                  go;
  entry_t [GROUP_BANKS-1:0]                  selected;
  logic   [GROUP_BANKS-1:0][LIST_BANK_W-1:0] pick;

  logic   [ LIST_BANKS-1:0]                  head_marker;
  logic                                      write_r;
  logic   [    GROUP_W-1:0]                  write_sub_r;
  logic   [RULE_ADDR_W-1:0]                  write_addr_r;
  rule_t                                     write_data_r;

  // One queue per rule-list lane, holding this column of each word
  for (genvar lane = 0; lane < LIST_BANKS; lane++) begin : g_lane
    thr_fifo #(
        .DEPTH(IN_DEPTH),
        .WIDTH($bits(entry_t))
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_push[lane]),
        .o_ready(in_ready[lane]),
        .i_data (i_entry[lane]),
        .o_valid(in_valid[lane]),
        .i_ready(in_pop[lane]),
        .o_data (in_head[lane]),
        .o_count(in_count[lane])
    );
    assign in_room[lane] = in_count[lane] <= IN_COUNT_W'(IN_DEPTH - IN_SLACK);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= 1'b0;
    end else begin
      room_r <= &in_room;
    end
  end

  assign o_room = room_r;

  // Give each bank the lowest lane whose head names one of its rules
  always_comb begin
    logic [LIST_BANKS-1:0] taken;
    taken = '0;
    for (int lane = 0; lane < LIST_BANKS; lane++) begin
      head_marker[lane] = in_head[lane].marker;
      pending[lane] = in_valid[lane] && in_head[lane].valid && !consumed_r[lane];
      at_marker[lane] = in_valid[lane] && in_head[lane].marker && !pending[lane];
    end
    for (int sub = 0; sub < GROUP_BANKS; sub++) begin
      take[sub]     = 1'b0;
      selected[sub] = '0;
      pick[sub]     = '0;
      for (int lane = LIST_BANKS - 1; lane >= 0; lane--) begin
        if (pending[lane] && in_head[lane].sub == GROUP_W'(sub)) begin
          take[sub]     = 1'b1;
          selected[sub] = in_head[lane];
          pick[sub]     = LIST_BANK_W'(lane);
        end
      end
      go[sub] = take[sub] && out_room[sub] && !i_rule_read;
      if (go[sub]) begin
        taken[pick[sub]] = 1'b1;
      end
    end

    // Every bank takes the marker in the same cycle, once every lane is at it or its last
    // entry is taken in this cycle
    all_markers = 1'b1;
    for (int lane = 0; lane < LIST_BANKS; lane++) begin
      if (!(at_marker[lane] || (taken[lane] && in_head[lane].marker))) begin
        all_markers = 1'b0;
      end
    end
    marker_go    = all_markers && &out_room && !i_rule_read;

    in_pop       = '0;
    consumed_nxt = consumed_r;
    if (marker_go) begin
      in_pop       = '1;
      consumed_nxt = '0;
    end else begin
      for (int sub = 0; sub < GROUP_BANKS; sub++) begin
        if (go[sub] && selected[sub].marker) begin
          consumed_nxt[pick[sub]] = 1'b1;
        end else if (go[sub]) begin
          in_pop[pick[sub]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      consumed_r <= '0;
    end else begin
      consumed_r <= consumed_nxt;
    end
  end

  // Register table writes next to this group's macros
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
    end else begin
      write_r <= i_rule_write;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (i_rule_write) begin
      write_sub_r  <= i_rule_sub;
      write_addr_r <= i_rule_addr;
      write_data_r <= i_rule_data;
    end
  end

  for (genvar sub = 0; sub < GROUP_BANKS; sub++) begin : g_bank
    logic                      read;
    logic    [RULE_ADDR_W-1:0] rule_raddr;
    rule_t                     rule_rdata;
    logic    [OUT_COUNT_W-1:0] out_count;
    logic                      out_ready;
    logic                      out_push;
    fire_t                     out_data;

    logic                      s1_valid_r;
    logic                      s1_entry_r;
    logic                      s1_marker_r;
    logic    [    LOCAL_W-1:0] s1_local_r;
    logic    [            1:0] s1_slot_r;
    logic    [      POS_W-1:0] s1_end_r;
    window_t                   s1_window;
    logic                      s1_hit;

    logic                      s2_valid_r;
    logic                      s2_entry_r;
    logic                      s2_marker_r;
    logic    [    LOCAL_W-1:0] s2_local_r;
    logic    [ RULE_SLOTS-1:0] s2_hits_r;
    logic                      s2_rule_valid_r;
    logic    [ RULE_SLOTS-1:0] s2_mask_r;
    logic    [ CLASS_ID_W-1:0] s2_class_r;
    score_t                    score_rdata;
    score_t                    score_old;
    score_t                    score_new;
    logic                      complete;
    logic                      emit;
    logic                      score_write;

    logic    [LOCAL_RULES-1:0] live_r;
    logic                      forward_valid_r;
    logic    [    LOCAL_W-1:0] forward_local_r;
    score_t                    forward_score_r;

    assign out_room[sub] = out_count <= OUT_COUNT_W'(OUT_DEPTH - 3);

    // Rule table of this bank, both generations
    assign read = i_rule_read ? i_rule_sub == GROUP_W'(sub) : go[sub];
    assign rule_raddr = i_rule_read ? i_rule_addr : {selected[sub].bank, selected[sub].local_rule};

    thr_ram_1r1w #(
        .DEPTH(2 * LOCAL_RULES),
        .WIDTH($bits(rule_t))
    ) u_rules (
        .i_clk  (i_clk),
        .i_write(write_r && write_sub_r == GROUP_W'(sub)),
        .i_waddr(write_addr_r),
        .i_wdata(write_data_r),
        .i_read (read),
        .i_raddr(rule_raddr),
        .o_rdata(rule_rdata)
    );

    assign o_rule_data[sub] = rule_rdata;

    // Stage 1 registers
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s1_valid_r <= 1'b0;
      end else begin
        s1_valid_r <= go[sub] || marker_go;
      end
    end

    always_ff @(posedge i_clk) begin
      if (go[sub] || marker_go) begin
        s1_entry_r  <= go[sub];
        s1_marker_r <= marker_go;
        s1_local_r  <= selected[sub].local_rule;
        s1_slot_r   <= selected[sub].slot;
        s1_end_r    <= selected[sub].end_pos;
      end
    end

    // Check the end position against the slot window
    assign s1_window = rule_rdata.windows[s1_slot_r];
    assign s1_hit    = s1_end_r >= s1_window.lo && s1_end_r <= s1_window.hi;

    // Stage 2 registers
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s2_valid_r <= 1'b0;
      end else begin
        s2_valid_r <= s1_valid_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (s1_valid_r) begin
        s2_entry_r      <= s1_entry_r;
        s2_marker_r     <= s1_marker_r;
        s2_local_r      <= s1_local_r;
        s2_hits_r       <= RULE_SLOTS'(s1_hit) << s1_slot_r;
        s2_rule_valid_r <= rule_rdata.valid;
        s2_mask_r       <= rule_rdata.mask;
        s2_class_r      <= rule_rdata.header_class;
      end
    end

    // Scoreboard of this bank, read in stage 1 and written in stage 2
    assign score_write = s2_valid_r && s2_entry_r;

    thr_ram_1r1w #(
        .DEPTH(LOCAL_RULES),
        .WIDTH($bits(score_t))
    ) u_score (
        .i_clk  (i_clk),
        .i_write(score_write),
        .i_waddr(s2_local_r),
        .i_wdata(score_new),
        .i_read (s1_valid_r),
        .i_raddr(s1_local_r),
        .o_rdata(score_rdata)
    );

    // Merge the slot into the rule's mask, forwarding the previous update of the same rule
    always_comb begin
      score_old = live_r[s2_local_r] ? score_rdata : '0;
      if (forward_valid_r && forward_local_r == s2_local_r) begin
        score_old = forward_score_r;
      end
      score_new.slots = score_old.slots | s2_hits_r;
      complete = s2_rule_valid_r && s2_mask_r != '0 && (score_new.slots & s2_mask_r) == s2_mask_r;
      score_new.fired = score_old.fired || complete;
      emit = score_write && complete && !score_old.fired;
    end

    // Mark rules live, clear them all at the packet marker
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        live_r          <= '0;
        forward_valid_r <= 1'b0;
      end else if (s2_valid_r && s2_marker_r) begin
        live_r          <= '0;
        forward_valid_r <= 1'b0;
      end else if (score_write) begin
        live_r[s2_local_r] <= 1'b1;
        forward_valid_r    <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (score_write) begin
        forward_local_r <= s2_local_r;
        forward_score_r <= score_new;
      end
    end

    // Completed rules and markers to the verdict builder
    assign out_push              = emit || (s2_valid_r && s2_marker_r);
    assign out_data.marker       = s2_valid_r && s2_marker_r;
    assign out_data.valid        = emit;
    assign out_data.rule         = {s2_local_r, GROUP_W'(sub), 2'(COLUMN)};
    assign out_data.header_class = s2_class_r;

    thr_fifo #(
        .DEPTH(OUT_DEPTH),
        .WIDTH($bits(fire_t))
    ) u_out (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(out_push),
        .o_ready(out_ready),
        .i_data (out_data),
        .o_valid(o_fire_valid[sub]),
        .i_ready(i_fire_ready[sub]),
        .o_data (o_fire[sub]),
        .o_count(out_count)
    );

    logic unused_ready;
    assign unused_ready = out_ready;

    // Verible does not converge on properties that span lines, so they stay unformatted.
    // verilog_format: off
`ifndef SYNTHESIS
    logic [LOCAL_RULES-1:0] reported_r;
    int                     out_inside_r;

    // Track the rules reported in this packet apart from the scoreboard
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || (s2_valid_r && s2_marker_r)) begin
        reported_r <= '0;
      end else if (emit) begin
        reported_r[s2_local_r] <= 1'b1;
      end
    end

    // Count entries started and not yet handed on, less those that complete nothing
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_inside_r <= 0;
      end else begin
        out_inside_r <= out_inside_r + int'(go[sub] || marker_go)
            - int'(o_fire_valid[sub] && i_fire_ready[sub]) - int'(s2_valid_r && !out_push);
      end
    end

    a_fire_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        emit |-> !reported_r[s2_local_r]);
    a_out_no_loss : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_inside_r == int'(s1_valid_r) + int'(s2_valid_r) + int'(out_count));
    a_out_never_full : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_push |-> out_ready);
`endif
    // verilog_format: on
  end

  // Verible does not converge on properties that span lines, so they stay unformatted.
  // verilog_format: off
`ifndef SYNTHESIS
  a_in_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_push & ~in_ready) == '0);
  a_marker_last : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      marker_go |-> in_valid == '1 && head_marker == '1);
  a_pop_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !marker_go |-> $countones(in_pop) <= $countones(go));
`endif
  // verilog_format: on

endmodule
