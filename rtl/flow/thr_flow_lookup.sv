// Flow cache lookup

module thr_flow_lookup
  import thr_pkg::*;
  import thr_flow_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                         i_valid,
    output logic                         o_ready,
    input  flow_pkt_t                    i_pkt,
    input  logic      [FLOW_INDEX_W-1:0] i_index,

    output logic         o_push_valid,
    input  logic         i_push_ready,
    output resolve_pkt_t o_push,

    output logic                    o_read_valid,
    input  logic                    i_read_ready,
    output logic [  CACHE_ID_W-1:0] o_read_entry,
    output logic [FLOW_INDEX_W-1:0] o_read_index,

    output logic                    o_evict_valid,
    input  logic                    i_evict_room,
    output logic [  CACHE_ID_W-1:0] o_evict_entry,
    output logic [FLOW_INDEX_W-1:0] o_evict_index,

    input logic [ WB_TAGS-1:0]                   i_tag_valid,
    input logic [ WB_TAGS-1:0][FLOW_INDEX_W-1:0] i_tag_index,
    input logic [WB_TAG_W-1:0]                   i_tag_push_slot,
    input logic                                  i_tag_pop,
    input logic [WB_TAG_W-1:0]                   i_tag_pop_slot,

    output logic                  o_wait_valid,
    output logic [  WB_TAG_W-1:0] o_wait_slot,
    output logic [CACHE_ID_W-1:0] o_wait_entry,

    input logic                  i_wake_valid,
    input logic [CACHE_ID_W-1:0] i_wake_entry,
    input logic                  i_fill_done,
    input logic [CACHE_ID_W-1:0] i_fill_entry,
    input logic                  i_release_valid,
    input logic [CACHE_ID_W-1:0] i_release_entry,
    input logic                  i_release_write,
    input logic                  i_commit_valid,
    input logic [CACHE_ID_W-1:0] i_commit_entry,

    output logic [CACHE_ENTRIES-1:0] o_entry_valid
);

  entry_state_e [CACHE_ENTRIES-1:0] state_r;
  logic [CACHE_ENTRIES-1:0][FLOW_INDEX_W-1:0] index_r;
  logic [CACHE_ENTRIES-1:0][PIN_W-1:0] pins_r;
  logic [CACHE_ENTRIES-1:0] dirty_r;
  logic [CACHE_ENTRIES-1:0] pin_zero;

  logic second_valid_r;
  flow_pkt_t second_pkt_r;
  logic [FLOW_INDEX_W-1:0] second_index_r;
  logic [CACHE_ENTRIES-1:0] match_r;
  logic [WB_TAGS-1:0] tag_match_r;
  logic [CACHE_ENTRIES-1:0] match_nxt;
  logic [WB_TAGS-1:0] tag_match_nxt;
  logic second_load;

  logic [CACHE_ID_W-1:0] hand_r;
  victim_t victim_r;
  victim_t victim_nxt;
  logic alloc_last_r;
  logic pin_last_r;
  logic [CACHE_ID_W-1:0] pin_last_entry_r;

  logic hit;
  logic [CACHE_ID_W-1:0] hit_entry;
  logic [WB_TAG_W-1:0] tag_slot;
  logic wait_wb;
  logic victim_ok;
  logic victim_dirty;
  logic can_alloc;
  logic go;
  logic alloc;
  logic pin_hit;
  logic [CACHE_ENTRIES-1:0] alloc_onehot;

  // Mark entries no packet holds
  always_comb begin
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      pin_zero[e]      = pins_r[e] == '0;
      o_entry_valid[e] = state_r[e] == ENTRY_VALID;
    end
  end

  // Find the lowest set bit in a tree of two-way choices, carrying the
  // entry's write-back need and index along so that the second lookup
  // cycle reads them from registers
  function automatic victim_t first_set(logic [CACHE_ENTRIES-1:0] bits,
                                        logic [CACHE_ENTRIES-1:0] dirty,
                                        logic [CACHE_ENTRIES-1:0][FLOW_INDEX_W-1:0] index);
    victim_t node[CACHE_ENTRIES];
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      node[e].found = bits[e];
      node[e].entry = '0;
      node[e].dirty = dirty[e];
      node[e].index = index[e];
    end
    for (int level = 0; level < CACHE_ID_W; level++) begin
      for (int parent = 0; parent < (CACHE_ENTRIES >> (level + 1)); parent++) begin
        if (node[2*parent].found) begin
          node[parent] = node[2*parent];
        end else begin
          node[parent]       = node[2*parent+1];
          node[parent].entry = node[2*parent+1].entry | CACHE_ID_W'(1 << level);
        end
        node[parent].found = node[2*parent].found || node[2*parent+1].found;
      end
    end
    return node[0];
  endfunction

  // Find the next unpinned entry from the hand
  always_comb begin
    logic [CACHE_ENTRIES-1:0] from_hand;
    logic [CACHE_ENTRIES-1:0] dirty_valid;
    victim_t first_high;
    victim_t first_any;
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      from_hand[e]   = pin_zero[e] && CACHE_ID_W'(e) >= hand_r;
      dirty_valid[e] = state_r[e] == ENTRY_VALID && dirty_r[e];
    end
    first_high = first_set(from_hand, dirty_valid, index_r);
    first_any  = first_set(pin_zero, dirty_valid, index_r);
    victim_nxt = first_high.found ? first_high : first_any;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      victim_r <= '0;
    end else begin
      victim_r <= victim_nxt;
    end
  end

  // Decide hit, wait or allocation in the second cycle
  always_comb begin
    hit       = |match_r;
    hit_entry = '0;
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      if (match_r[e]) begin
        hit_entry = hit_entry | CACHE_ID_W'(e);
      end
    end
    tag_slot = '0;
    for (int k = 0; k < WB_TAGS; k++) begin
      if (tag_match_r[k]) begin
        tag_slot = tag_slot | WB_TAG_W'(k);
      end
    end
  end

  // A write-back acknowledged in this cycle no longer holds the miss back
  assign wait_wb = |tag_match_r && i_tag_valid[tag_slot] && !(i_tag_pop && i_tag_pop_slot == tag_slot);

  // The victim register lags the pins by a cycle, so it is not trusted in
  // the cycle after an allocation or once a hit has pinned it.
  assign victim_ok = victim_r.found && !alloc_last_r && !(pin_last_r && pin_last_entry_r == victim_r.entry);

  // Allocate when the victim, its write-back and its read can all go
  assign victim_dirty = victim_r.dirty;
  assign can_alloc = victim_ok && (!victim_dirty || i_evict_room) && (wait_wb || i_read_ready);
  assign go = second_valid_r && i_push_ready && (!second_pkt_r.has_context || hit || can_alloc);
  assign pin_hit = go && second_pkt_r.has_context && hit;
  assign alloc = go && second_pkt_r.has_context && !hit;

  always_comb begin
    alloc_onehot = '0;
    alloc_onehot[victim_r.entry] = alloc;
  end

  assign o_push_valid = second_valid_r && go;
  always_comb begin
    o_push       = '0;
    o_push.pkt   = second_pkt_r;
    o_push.entry = hit ? hit_entry : victim_r.entry;
  end

  assign o_read_valid  = alloc && !wait_wb;
  assign o_read_entry  = victim_r.entry;
  assign o_read_index  = second_index_r;
  assign o_evict_valid = alloc && victim_dirty;
  assign o_evict_entry = victim_r.entry;
  assign o_evict_index = victim_r.index;
  assign o_wait_valid  = alloc && wait_wb;
  assign o_wait_slot   = tag_slot;
  assign o_wait_entry  = victim_r.entry;

  // Compare the index with every entry and every write-back in flight. The
  // allocation of this cycle is not in the registers yet, so it is forwarded.
  always_comb begin
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      match_nxt[e] = state_r[e] != ENTRY_FREE && index_r[e] == i_index;
    end
    match_nxt = (match_nxt & ~alloc_onehot) | (alloc_onehot & {CACHE_ENTRIES{second_index_r == i_index}});
    for (int k = 0; k < WB_TAGS; k++) begin
      tag_match_nxt[k] = i_tag_valid[k] && i_tag_index[k] == i_index;
    end
    if (o_evict_valid && o_evict_index == i_index) begin
      tag_match_nxt[i_tag_push_slot] = 1'b1;
    end
  end

  assign second_load = !second_valid_r || go;
  assign o_ready     = second_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_valid_r <= 1'b0;
    end else if (second_load) begin
      second_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (second_load && i_valid) begin
      second_pkt_r   <= i_pkt;
      second_index_r <= i_index;
      match_r        <= i_pkt.has_context ? match_nxt : '0;
      tag_match_r    <= i_pkt.has_context ? tag_match_nxt : '0;
    end
  end

  // Update entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hand_r       <= '0;
      alloc_last_r <= 1'b0;
      pin_last_r   <= 1'b0;
      dirty_r      <= '0;
      for (int e = 0; e < CACHE_ENTRIES; e++) begin
        state_r[e] <= ENTRY_FREE;
        pins_r[e]  <= '0;
      end
    end else begin
      alloc_last_r <= alloc;
      pin_last_r   <= pin_hit;
      if (alloc) begin
        hand_r <= victim_r.entry + 1'b1;
      end
      for (int e = 0; e < CACHE_ENTRIES; e++) begin
        logic up;
        logic down;
        up   = (pin_hit && match_r[e]) || alloc_onehot[e];
        down = i_release_valid && i_release_entry == CACHE_ID_W'(e);
        if (up && !down) begin
          pins_r[e] <= pins_r[e] + 1'b1;
        end else if (down && !up) begin
          pins_r[e] <= pins_r[e] - 1'b1;
        end
        if (alloc_onehot[e]) begin
          state_r[e] <= wait_wb ? ENTRY_WAIT_WB : ENTRY_FILL;
          dirty_r[e] <= 1'b0;
        end else begin
          if (i_wake_valid && i_wake_entry == CACHE_ID_W'(e)) begin
            state_r[e] <= ENTRY_FILL;
          end
          if (i_fill_done && i_fill_entry == CACHE_ID_W'(e)) begin
            state_r[e] <= ENTRY_VALID;
          end
          if ((i_release_valid && i_release_write && i_release_entry == CACHE_ID_W'(e))
              || (i_commit_valid && i_commit_entry == CACHE_ID_W'(e))) begin
            dirty_r[e] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pin_hit) begin
      pin_last_entry_r <= hit_entry;
    end
    if (alloc) begin
      index_r[victim_r.entry] <= second_index_r;
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  for (genvar e = 0; e < CACHE_ENTRIES; e++) begin : g_entry_checks
    a_pins_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid && i_release_entry == CACHE_ID_W'(e) |-> pins_r[e] != '0);

    a_pins_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pins_r[e] != '1);

    a_busy_entry_pinned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r[e] == ENTRY_WAIT_WB || state_r[e] == ENTRY_FILL |-> pins_r[e] != '0);

    a_index_unique :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc && victim_r.entry != CACHE_ID_W'(e) |-> state_r[e] == ENTRY_FREE
        || index_r[e] != second_index_r);
  end

  a_victim_unpinned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc |-> pins_r[victim_r.entry] == '0 && state_r[victim_r.entry] != ENTRY_FILL
      && state_r[victim_r.entry] != ENTRY_WAIT_WB);

  a_victim_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc |-> victim_r.index == index_r[victim_r.entry] && victim_r.dirty
      == (state_r[victim_r.entry] == ENTRY_VALID && dirty_r[victim_r.entry]));

  a_hit_one_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    second_valid_r |-> $onehot0(match_r) && $onehot0(tag_match_r));

  a_hit_same_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pin_hit |-> state_r[hit_entry] != ENTRY_FREE && index_r[hit_entry] == second_index_r);

  a_fill_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_done |-> state_r[i_fill_entry] == ENTRY_FILL);

  a_wake_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wake_valid |-> state_r[i_wake_entry] == ENTRY_WAIT_WB);

  a_release_valid_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid |-> state_r[i_release_entry] == ENTRY_VALID);

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !o_ready |=> i_valid);
`endif
  // verilog_format: on

  // Cache ownership and write-back order
  // verilog_format: off
`ifndef SYNTHESIS
  logic read_behind_write;

  always_comb begin
    read_behind_write = 1'b0;
    for (int k = 0; k < WB_TAGS; k++) begin
      if (i_tag_valid[k] && i_tag_index[k] == o_read_index && !(i_tag_pop && i_tag_pop_slot == WB_TAG_W'(k))) begin
        read_behind_write = 1'b1;
      end
    end
  end

  a_read_after_write_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_read_valid |-> !read_behind_write);
`endif
  // verilog_format: on

endmodule
