// Flow cache ownership check

module thr_flow_lookup_check
  import thr_pkg::*;
  import thr_flow_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_push,
    input logic                    i_has_context,
    input logic [FLOW_INDEX_W-1:0] i_index,
    input logic                    i_push_ready,
    input logic                    i_read_ready,
    input logic                    i_ack,
    input logic                    i_wake,
    input logic [  CACHE_ID_W-1:0] i_wake_entry,
    input logic                    i_fill,
    input logic [  CACHE_ID_W-1:0] i_fill_entry,
    input logic                    i_release,
    input logic [  CACHE_ID_W-1:0] i_release_entry,
    input logic                    i_release_write,
    input logic                    i_commit,
    input logic [  CACHE_ID_W-1:0] i_commit_entry
);

  // Two write-back tags are enough to hold one back while another is sent
  localparam int TAGS_USED = 2;
  localparam int FLIGHT_W = CREDIT_W + 1;

  logic                                   valid;
  logic                                   ready;
  flow_pkt_t                              pkt;
  logic                                   push_valid;
  resolve_pkt_t                           push;
  logic                                   read_valid;
  logic         [  CACHE_ID_W-1:0]        read_entry;
  logic         [FLOW_INDEX_W-1:0]        read_index;
  logic                                   evict_valid;
  logic                                   evict_room;
  logic         [  CACHE_ID_W-1:0]        evict_entry;
  logic         [FLOW_INDEX_W-1:0]        evict_index;
  logic         [     WB_TAGS-1:0]        tag_valid;
  logic         [     WB_TAGS-1:0][FLOW_INDEX_W-1:0] tag_index;
  logic         [    WB_TAG_W-1:0]        tag_push_slot;
  logic                                   tag_pop;
  logic         [    WB_TAG_W-1:0]        tag_pop_slot;
  logic                                   wait_valid;
  logic         [    WB_TAG_W-1:0]        wait_slot;
  logic         [  CACHE_ID_W-1:0]        wait_entry;
  logic                                   wake_valid;
  logic                                   fill_done;
  logic                                   release_valid;
  logic                                   commit_valid;
  logic         [CACHE_ENTRIES-1:0]       entry_valid;

  entry_state_e [CACHE_ENTRIES-1:0]                   state_r;
  logic         [CACHE_ENTRIES-1:0][FLOW_INDEX_W-1:0] index_r;
  logic         [CACHE_ENTRIES-1:0][FLIGHT_W-1:0]     pins_r;
  logic         [CACHE_ENTRIES-1:0]                   woken_r;
  logic         [CACHE_ENTRIES-1:0]                   waiting_r;
  logic         [    TAGS_USED-1:0]                   wb_valid_r;
  logic         [    TAGS_USED-1:0][FLOW_INDEX_W-1:0] wb_index_r;
  logic         [    TAGS_USED-1:0]                   wb_waiter_r;
  logic         [    TAGS_USED-1:0][CACHE_ID_W-1:0]   wb_entry_r;
  logic                                               wb_head_r;
  logic                                               wb_tail_r;
  logic         [     FLIGHT_W-1:0]                   flight_r;
  logic                                               pending_r;
  flow_pkt_t                                          pending_pkt_r;
  logic         [FLOW_INDEX_W-1:0]                    pending_index_r;
  logic         [FLOW_INDEX_W-1:0]                    index;
  logic         [FLOW_INDEX_W-1:0]                    second_index_r;
  logic                                               alloc;
  logic         [  CACHE_ID_W-1:0]                    alloc_entry;
  logic                                               pinned;

  // Offer packets while fewer than the credit limit are in flight, holding
  // each offer until it is taken
  always_comb begin
    pkt = '0;
    pkt.has_context = i_has_context;
    if (pending_r) begin
      pkt = pending_pkt_r;
    end
  end

  assign valid = pending_r || (i_push && 32'(flight_r) < PKTS_IN_FLIGHT);
  assign index = pending_r ? pending_index_r : i_index;

  // Answer as the rest of the manager does: wake a waiter once its write-back
  // is acknowledged, fill an entry being read, release and commit only
  // entries that a packet holds
  assign wake_valid = i_wake && state_r[i_wake_entry] == ENTRY_WAIT_WB && woken_r[i_wake_entry];
  assign fill_done = i_fill && state_r[i_fill_entry] == ENTRY_FILL;
  assign release_valid = i_release && state_r[i_release_entry] == ENTRY_VALID
      && pins_r[i_release_entry] != '0;
  assign commit_valid = i_commit && state_r[i_commit_entry] == ENTRY_VALID
      && pins_r[i_commit_entry] != '0;

  // Keep the write-back tags in a ring of two
  always_comb begin
    tag_valid = '0;
    tag_index = '0;
    for (int k = 0; k < TAGS_USED; k++) begin
      tag_valid[k] = wb_valid_r[k];
      tag_index[k] = wb_index_r[k];
    end
  end

  assign evict_room    = !wb_valid_r[wb_tail_r];
  assign tag_push_slot = WB_TAG_W'(wb_tail_r);
  assign tag_pop       = i_ack && wb_valid_r[wb_head_r];
  assign tag_pop_slot  = WB_TAG_W'(wb_head_r);

  thr_flow_lookup u_lookup (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (valid),
      .o_ready        (ready),
      .i_pkt          (pkt),
      .i_index        (index),
      .o_push_valid   (push_valid),
      .i_push_ready   (i_push_ready),
      .o_push         (push),
      .o_read_valid   (read_valid),
      .i_read_ready   (i_read_ready),
      .o_read_entry   (read_entry),
      .o_read_index   (read_index),
      .o_evict_valid  (evict_valid),
      .i_evict_room   (evict_room),
      .o_evict_entry  (evict_entry),
      .o_evict_index  (evict_index),
      .i_tag_valid    (tag_valid),
      .i_tag_index    (tag_index),
      .i_tag_push_slot(tag_push_slot),
      .i_tag_pop      (tag_pop),
      .i_tag_pop_slot (tag_pop_slot),
      .o_wait_valid   (wait_valid),
      .o_wait_slot    (wait_slot),
      .o_wait_entry   (wait_entry),
      .i_wake_valid   (wake_valid),
      .i_wake_entry   (i_wake_entry),
      .i_fill_done    (fill_done),
      .i_fill_entry   (i_fill_entry),
      .i_release_valid(release_valid),
      .i_release_entry(i_release_entry),
      .i_release_write(i_release_write),
      .i_commit_valid (commit_valid),
      .i_commit_entry (i_commit_entry),
      .o_entry_valid  (entry_valid)
  );

  assign alloc = read_valid || wait_valid;
  assign alloc_entry = read_valid ? read_entry : wait_entry;
  assign pinned = pins_r[alloc_entry] != '0;

  // Follow every entry from its allocation, as the ports show it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r   <= 1'b0;
      flight_r    <= '0;
      woken_r     <= '0;
      waiting_r   <= '0;
      wb_valid_r  <= '0;
      wb_waiter_r <= '0;
      wb_head_r   <= 1'b0;
      wb_tail_r   <= 1'b0;
      for (int e = 0; e < CACHE_ENTRIES; e++) begin
        state_r[e] <= ENTRY_FREE;
        pins_r[e]  <= '0;
      end
    end else begin
      pending_r <= valid && !ready;
      flight_r  <= flight_r + FLIGHT_W'(valid && ready) - FLIGHT_W'(push_valid && !push.pkt.has_context)
          - FLIGHT_W'(release_valid);

      for (int e = 0; e < CACHE_ENTRIES; e++) begin
        logic up;
        logic down;
        up   = push_valid && push.pkt.has_context && push.entry == CACHE_ID_W'(e);
        down = release_valid && i_release_entry == CACHE_ID_W'(e);
        pins_r[e] <= pins_r[e] + FLIGHT_W'(up) - FLIGHT_W'(down);
        if (wake_valid && i_wake_entry == CACHE_ID_W'(e)) begin
          state_r[e] <= ENTRY_FILL;
        end
        if (fill_done && i_fill_entry == CACHE_ID_W'(e)) begin
          state_r[e] <= ENTRY_VALID;
        end
        if (alloc && alloc_entry == CACHE_ID_W'(e)) begin
          state_r[e]   <= read_valid ? ENTRY_FILL : ENTRY_WAIT_WB;
          woken_r[e]   <= 1'b0;
          waiting_r[e] <= wait_valid;
        end
      end

      if (tag_pop) begin
        wb_valid_r[wb_head_r] <= 1'b0;
        wb_head_r <= !wb_head_r;
        if (wb_waiter_r[wb_head_r]) begin
          woken_r[wb_entry_r[wb_head_r]] <= 1'b1;
        end
      end
      if (wait_valid) begin
        wb_waiter_r[wait_slot[0]] <= 1'b1;
        wb_entry_r[wait_slot[0]]  <= wait_entry;
      end
      if (evict_valid) begin
        wb_valid_r[wb_tail_r]  <= 1'b1;
        wb_index_r[wb_tail_r]  <= evict_index;
        wb_waiter_r[wb_tail_r] <= 1'b0;
        wb_tail_r <= !wb_tail_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pending_pkt_r   <= pkt;
    pending_index_r <= index;
    if (valid && ready) begin
      second_index_r <= index;
    end
    if (alloc) begin
      index_r[alloc_entry] <= read_index;
    end
  end

  // verilog_format: off
`ifdef FORMAL
  logic checking;
  logic reset_seen_r = 1'b0;
  logic index_shared;
  logic read_behind_write;

  // Check only once a reset has been applied
  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
  end

  assign checking = i_rst_n && reset_seen_r;

  always_comb begin
    index_shared = 1'b0;
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      for (int f = e + 1; f < CACHE_ENTRIES; f++) begin
        if (state_r[e] != ENTRY_FREE && state_r[f] != ENTRY_FREE && index_r[e] == index_r[f]) begin
          index_shared = 1'b1;
        end
      end
    end
    read_behind_write = 1'b0;
    for (int k = 0; k < TAGS_USED; k++) begin
      if (wb_valid_r[k] && wb_index_r[k] == read_index && !(tag_pop && wb_head_r == 1'(k))) begin
        read_behind_write = 1'b1;
      end
    end
  end

  a_one_entry_per_index : assert property (@(posedge i_clk) !checking || !index_shared);
  a_pinned_kept : assert property (@(posedge i_clk) !checking || !alloc || (!pinned && state_r[alloc_entry] != ENTRY_WAIT_WB && state_r[alloc_entry] != ENTRY_FILL));
  a_read_after_write_back : assert property (@(posedge i_clk) !checking || !read_valid || !read_behind_write);
  a_wait_on_write_back : assert property (@(posedge i_clk) !checking || !wait_valid || (32'(wait_slot) < TAGS_USED && wb_valid_r[wait_slot[0]]));
  c_wait_then_read : cover property (@(posedge i_clk) checking && wake_valid);
  c_evict : cover property (@(posedge i_clk) checking && evict_valid);
  c_hit : cover property (@(posedge i_clk) checking && push_valid && push.pkt.has_context && !alloc);
  a_hit_same_index : assert property (@(posedge i_clk) !checking || !push_valid || !push.pkt.has_context || alloc || (state_r[push.entry] != ENTRY_FREE && index_r[push.entry] == second_index_r));
`endif
  // verilog_format: on

endmodule
