// Rule table and scoreboard, one column group

module thr_correlator_rules
  import thr_pkg::*;
  import thr_correlator_pkg::*;
#(
    localparam int RULE_ADDR_W = LOCAL_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic   [LIST_BANKS-1:0] i_push,
    input  entry_t [LIST_BANKS-1:0] i_entry,
    input  logic                    i_marker,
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

  localparam int IN_DEPTH = SMALL_BUILD ? 8 : 16;
  localparam int IN_COUNT_W = $clog2(IN_DEPTH + 1);
  localparam int OUT_DEPTH = 8;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int ARRIVAL_W = $clog2(LIST_BANKS + 1);

  // Totals and entries taken are counted modulo 2^LOAD_W. Once a packet's total is known,
  // the bank's entries of it still queued are fewer than that, so equal residues mean
  // that none is left.
  localparam int LOAD_W = $clog2(LIST_BANKS * IN_DEPTH + 2);
  localparam int PACKETS_W = $clog2(PACKET_COUNTS);
  localparam int PACKET_LEVEL_W = $clog2(PACKET_COUNTS + 1);

  // Entries the registered room flag does not see yet: the cycle of the flag, the one
  // before it, and the issue and lane registers of the walker
  localparam int IN_SLACK = 4;

  // Packet totals the room flag does not see yet: the markers of IN_SLACK, the one of
  // the arrival register, and one more because the total store must never fill
  localparam int PACKET_SLACK = IN_SLACK + 2;

  logic        [    LIST_BANKS-1:0]                   in_valid;
  lane_entry_t [    LIST_BANKS-1:0]                   in_head;
  logic        [    LIST_BANKS-1:0]                   in_pop;
  logic        [    LIST_BANKS-1:0][  IN_COUNT_W-1:0] in_count;
  logic        [    LIST_BANKS-1:0]                   in_room;
  logic        [    LIST_BANKS-1:0]                   in_ready;
  lane_entry_t [    LIST_BANKS-1:0]                   in_item;
  logic                                               room_r;
  logic        [    LIST_BANKS-1:0]                   pending;
  logic        [   GROUP_BANKS-1:0]                   out_room;
  logic        [   GROUP_BANKS-1:0]                   take;
  logic        [   GROUP_BANKS-1:0]                   go;
  logic        [   GROUP_BANKS-1:0]                   finish;
  entry_t      [   GROUP_BANKS-1:0]                   selected;
  logic        [   GROUP_BANKS-1:0][  LIST_BANKS-1:0] pick;

  logic        [  PACKET_TAG_W-1:0]                   push_tag_r;
  logic        [   GROUP_BANKS-1:0][   ARRIVAL_W-1:0] arrivals;
  logic        [   GROUP_BANKS-1:0][   ARRIVAL_W-1:0] arrivals_r;
  logic                                               marker_r;
  logic        [   GROUP_BANKS-1:0][      LOAD_W-1:0] load_r;
  logic        [   GROUP_BANKS-1:0][      LOAD_W-1:0] load_sum;
  logic        [   GROUP_BANKS-1:0][      LOAD_W-1:0] loads_r        [PACKET_COUNTS];
  logic        [ PACKET_COUNTS-1:0]                   known_r;
  logic        [ PACKET_COUNTS-1:0][ GROUP_BANKS-1:0] finished_r;
  logic        [     PACKETS_W-1:0]                   write_packet_r;
  logic        [     PACKETS_W-1:0]                   oldest_r;
  logic        [PACKET_LEVEL_W-1:0]                   packets_r;
  logic                                               retire;
  logic        [   GROUP_BANKS-1:0][   PACKETS_W-1:0] bank_packet_r;
  logic        [   GROUP_BANKS-1:0][PACKET_TAG_W-1:0] bank_tag_r;
  logic        [   GROUP_BANKS-1:0][      LOAD_W-1:0] taken_r;
  logic        [   GROUP_BANKS-1:0]                   bank_known;
  logic        [   GROUP_BANKS-1:0]                   all_taken;
  logic        [   GROUP_BANKS-1:0]                   one_left;

  logic                                               write_r;
  logic        [       GROUP_W-1:0]                   write_sub_r;
  logic        [   RULE_ADDR_W-1:0]                   write_addr_r;
  rule_t                                              write_data_r;

  // Count the set bits of a lane vector in a balanced tree
  function automatic logic [ARRIVAL_W-1:0] count_lanes(logic [LIST_BANKS-1:0] bits);
    logic [ARRIVAL_W-1:0] node[2*LIST_BANKS-1];
    for (int leaf = 0; leaf < LIST_BANKS; leaf++) begin
      node[LIST_BANKS-1+leaf] = ARRIVAL_W'(bits[leaf]);
    end
    for (int n = LIST_BANKS - 2; n >= 0; n--) begin
      node[n] = node[2*n+1] + node[2*n+2];
    end
    return node[0];
  endfunction

  // Tag each entry with the packet being pushed. The walker marks the end of a packet
  // after every entry of it, in the cycle of its last entries at the latest.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_tag_r <= '0;
    end else if (i_marker) begin
      push_tag_r <= push_tag_r + 1'b1;
    end
  end

  // One queue per rule-list lane, holding this column of each word. The bank pick relies
  // on each lane keeping its entries in packet order: the oldest packet at any head is
  // one that its bank reaches by finishing the packets before it, so no head waits for
  // an entry behind another.
  for (genvar lane = 0; lane < LIST_BANKS; lane++) begin : g_lane
    assign in_item[lane].tag    = push_tag_r;
    assign in_item[lane].update = i_entry[lane];

    thr_fifo #(
        .DEPTH(IN_DEPTH),
        .WIDTH($bits(lane_entry_t))
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_push[lane]),
        .o_ready(in_ready[lane]),
        .i_data (in_item[lane]),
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
      room_r <= &in_room && packets_r <= PACKET_LEVEL_W'(PACKET_COUNTS - PACKET_SLACK);
    end
  end

  assign o_room = room_r;

  // Count the entries each bank receives, registered before the sum because the
  // entries come straight from the rule-list RAMs
  always_comb begin
    logic [LIST_BANKS-1:0] bank_push;
    for (int sub = 0; sub < GROUP_BANKS; sub++) begin
      for (int lane = 0; lane < LIST_BANKS; lane++) begin
        bank_push[lane] = i_push[lane] && i_entry[lane].sub == GROUP_W'(sub);
      end
      arrivals[sub] = count_lanes(bank_push);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marker_r <= 1'b0;
    end else begin
      marker_r <= i_marker;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrivals_r <= '0;
    end else begin
      arrivals_r <= arrivals;
    end
  end

  // Total each bank's entries of the packet, and store the totals at its end
  always_comb begin
    for (int sub = 0; sub < GROUP_BANKS; sub++) begin
      load_sum[sub] = load_r[sub] + LOAD_W'(arrivals_r[sub]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= '0;
    end else begin
      load_r <= marker_r ? '0 : load_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (marker_r) begin
      loads_r[write_packet_r] <= load_sum;
    end
  end

  // Retire the oldest packet once every bank has finished it
  assign retire = known_r[oldest_r] && finished_r[oldest_r] == '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r        <= '0;
      finished_r     <= '0;
      write_packet_r <= '0;
      oldest_r       <= '0;
      packets_r      <= '0;
    end else begin
      for (int sub = 0; sub < GROUP_BANKS; sub++) begin
        if (finish[sub]) begin
          finished_r[bank_packet_r[sub]][sub] <= 1'b1;
        end
      end
      if (marker_r) begin
        known_r[write_packet_r] <= 1'b1;
        write_packet_r          <= write_packet_r + 1'b1;
      end
      if (retire) begin
        known_r[oldest_r]    <= 1'b0;
        finished_r[oldest_r] <= '0;
        oldest_r             <= oldest_r + 1'b1;
      end
      packets_r <= packets_r + PACKET_LEVEL_W'(marker_r) - PACKET_LEVEL_W'(retire);
    end
  end

  // Compare each bank's entries taken with the total of its packet, once known. A bank
  // on the packet being closed takes the total from the adder, a cycle before the store.
  always_comb begin
    logic [LOAD_W-1:0] load;
    logic              closing;
    for (int sub = 0; sub < GROUP_BANKS; sub++) begin
      closing         = marker_r && bank_packet_r[sub] == write_packet_r;
      load            = closing ? load_sum[sub] : loads_r[bank_packet_r[sub]][sub];
      bank_known[sub] = known_r[bank_packet_r[sub]] || closing;
      all_taken[sub]  = load == taken_r[sub];
      one_left[sub]   = load == taken_r[sub] + 1'b1;
    end
  end

  // Give each bank the lowest lane whose head is an entry of the bank's packet. The pick
  // and the select are balanced trees, because a priority chain through every lane is
  // too deep.
  always_comb begin
    logic   [ LIST_BANKS-1:0] match;
    logic   [ LIST_BANKS-1:0] column;
    logic   [GROUP_BANKS-1:0] picker;
    entry_t                   chosen;
    for (int lane = 0; lane < LIST_BANKS; lane++) begin
      pending[lane] = in_valid[lane];
    end
    for (int sub = 0; sub < GROUP_BANKS; sub++) begin
      for (int lane = 0; lane < LIST_BANKS; lane++) begin
        match[lane] = pending[lane] && in_head[lane].update.sub == GROUP_W'(sub)
                   && in_head[lane].tag == bank_tag_r[sub];
      end
      for (int lane = 0; lane < LIST_BANKS; lane++) begin
        pick[sub][lane] = match[lane] && (match & LIST_BANKS'((64'(1) << lane) - 1)) == '0;
      end
      for (int i = 0; i < $bits(entry_t); i++) begin
        for (int lane = 0; lane < LIST_BANKS; lane++) begin
          column[lane] = pick[sub][lane] && in_head[lane].update[i];
        end
        chosen[i] = column != '0;
      end
      take[sub] = match != '0;
      selected[sub] = chosen;
      go[sub] = take[sub] && out_room[sub] && !i_rule_read;

      // Finish the packet with its last entry or after it
      finish[sub]   = bank_known[sub] && (all_taken[sub] || (one_left[sub] && go[sub]))
                   && out_room[sub] && !i_rule_read;
    end

    // Pop the entries taken
    for (int lane = 0; lane < LIST_BANKS; lane++) begin
      for (int sub = 0; sub < GROUP_BANKS; sub++) begin
        picker[sub] = go[sub] && pick[sub][lane];
      end
      in_pop[lane] = picker != '0;
    end
  end

  // Move each bank to its next packet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_packet_r <= '0;
      bank_tag_r    <= '0;
      taken_r       <= '0;
    end else begin
      for (int sub = 0; sub < GROUP_BANKS; sub++) begin
        if (finish[sub]) begin
          bank_packet_r[sub] <= bank_packet_r[sub] + 1'b1;
          bank_tag_r[sub]    <= bank_tag_r[sub] + 1'b1;
          taken_r[sub]       <= '0;
        end else if (go[sub]) begin
          taken_r[sub] <= taken_r[sub] + 1'b1;
        end
      end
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
    logic    [  RULE_ID_W-1:0] s2_rule_id_r;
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
    assign rule_raddr = i_rule_read ? i_rule_addr : {selected[sub].bank, selected[sub].row};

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
        s1_valid_r <= go[sub] || finish[sub];
      end
    end

    always_ff @(posedge i_clk) begin
      if (go[sub] || finish[sub]) begin
        s1_entry_r  <= go[sub];
        s1_marker_r <= finish[sub];
        s1_local_r  <= selected[sub].row;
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
        s2_rule_id_r    <= rule_rdata.rule_id;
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
    assign out_data.rule         = s2_rule_id_r;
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
    logic [LOCAL_RULES-1:0]   reported_r;
    int                       out_inside_r;
    logic [2*LOCAL_RULES-1:0] written_r;
    logic [RULE_ID_W-1:0]     written_id_r[2*LOCAL_RULES];
    logic                     s1_written_r;
    logic [RULE_ID_W-1:0]     s1_written_id_r;
    logic                     s2_written_r;
    logic [RULE_ID_W-1:0]     s2_written_id_r;

    // Track the table entries reported in this packet apart from the scoreboard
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
        out_inside_r <= out_inside_r + int'(go[sub] || finish[sub])
            - int'(o_fire_valid[sub] && i_fire_ready[sub]) - int'(s2_valid_r && !out_push);
      end
    end

    // Copy the rule IDs written to this bank since reset
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        written_r <= '0;
      end else if (write_r && write_sub_r == GROUP_W'(sub)) begin
        written_r[write_addr_r] <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (write_r && write_sub_r == GROUP_W'(sub)) begin
        written_id_r[write_addr_r] <= write_data_r.rule_id;
      end
    end

    // Carry the copy of each entry read along with its update. It is taken in the cycle of
    // the read, so a write to that entry in the same cycle leaves the old ID, as the RAM does.
    always_ff @(posedge i_clk) begin
      if (go[sub]) begin
        s1_written_r    <= written_r[rule_raddr];
        s1_written_id_r <= written_id_r[rule_raddr];
      end
      if (s1_valid_r) begin
        s2_written_r    <= s1_written_r;
        s2_written_id_r <= s1_written_id_r;
      end
    end

    a_fire_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        emit |-> !reported_r[s2_local_r]);
    a_out_no_loss : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_inside_r == int'(s1_valid_r) + int'(s2_valid_r) + int'(out_count));
    a_out_never_full : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_push |-> out_ready);
    a_fire_stored_id : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        emit && s2_written_r |-> out_data.rule == s2_written_id_r);
`endif
    // verilog_format: on
  end

  // Verible does not converge on properties that span lines, so they stay unformatted.
  // verilog_format: off
`ifndef SYNTHESIS
  logic pick_ok;
  int   outstanding_r[GROUP_BANKS][1<<PACKET_TAG_W];
  logic last_taken;
  logic load_ok;

  // Count each bank's queued entries by packet tag, apart from the totals
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int sub = 0; sub < GROUP_BANKS; sub++) begin
        for (int tag = 0; tag < 1 << PACKET_TAG_W; tag++) begin
          outstanding_r[sub][tag] <= 0;
        end
      end
    end else begin
      for (int sub = 0; sub < GROUP_BANKS; sub++) begin
        outstanding_r[sub][push_tag_r] <= outstanding_r[sub][push_tag_r]
            + (push_tag_r == bank_tag_r[sub] ? -int'(go[sub]) : 0) + int'(arrivals[sub]);
        if (push_tag_r != bank_tag_r[sub]) begin
          outstanding_r[sub][bank_tag_r[sub]] <= outstanding_r[sub][bank_tag_r[sub]]
              - int'(go[sub]);
        end
      end
    end
  end

  // Check that every finishing bank leaves no entry of its packet behind, and that a
  // known total less the entries taken is what the bank still has queued
  always_comb begin
    last_taken = 1'b1;
    load_ok    = 1'b1;
    for (int sub = 0; sub < GROUP_BANKS; sub++) begin
      if (finish[sub] && outstanding_r[sub][bank_tag_r[sub]] != int'(go[sub])) begin
        last_taken = 1'b0;
      end
      if (known_r[bank_packet_r[sub]] && outstanding_r[sub][bank_tag_r[sub]]
          != int'(LOAD_W'(loads_r[bank_packet_r[sub]][sub] - taken_r[sub]))) begin
        load_ok = 1'b0;
      end
      if (finish[sub] && all_taken[sub] && go[sub]) begin
        load_ok = 1'b0;
      end
    end
  end

  // Each bank picks at most one pending lane, and no lane goes to two banks
  always_comb begin
    logic [LIST_BANKS-1:0] any;
    any     = '0;
    pick_ok = 1'b1;
    for (int sub = 0; sub < GROUP_BANKS; sub++) begin
      pick_ok = pick_ok && $onehot0(pick[sub]) && (pick[sub] & ~pending) == '0
          && (pick[sub] & any) == '0;
      any = any | pick[sub];
    end
  end

  a_in_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_push & ~in_ready) == '0);
  a_marker_last : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      last_taken);
  a_pop_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $countones(in_pop) == $countones(go));
  a_load_total : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_ok);
  a_packets_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(packets_r) < PACKET_COUNTS && !(marker_r && known_r[write_packet_r]));
  a_bank_in_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      finish[0] |-> !finished_r[bank_packet_r[0]][0]);
  a_pick_one_hot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_ok);
`endif
  // verilog_format: on

endmodule
