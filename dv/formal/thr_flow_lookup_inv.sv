// Flow cache invariants

module thr_flow_lookup_inv
  import thr_pkg::*;
  import thr_flow_pkg::*;
#(
    parameter  int TAGS_USED = 2,
    localparam int FLIGHT_W  = CREDIT_W + 1
) (
    input logic i_clk,
    input logic i_checking,

    input entry_state_e [CACHE_ENTRIES-1:0]                   i_state,
    input logic         [CACHE_ENTRIES-1:0][FLOW_INDEX_W-1:0] i_index,
    input logic         [CACHE_ENTRIES-1:0][       PIN_W-1:0] i_pins,
    input logic         [CACHE_ENTRIES-1:0]                   i_dirty,
    input logic                                               i_second_valid,
    input logic                                               i_second_context,
    input logic         [ FLOW_INDEX_W-1:0]                   i_second_index,
    input logic         [CACHE_ENTRIES-1:0]                   i_match,
    input logic         [      WB_TAGS-1:0]                   i_tag_match,
    input victim_t                                            i_victim,
    input logic                                               i_alloc_last,
    input logic                                               i_pin_last,
    input logic         [   CACHE_ID_W-1:0]                   i_pin_last_entry,

    input entry_state_e [CACHE_ENTRIES-1:0]                   i_check_state,
    input logic         [CACHE_ENTRIES-1:0][FLOW_INDEX_W-1:0] i_check_index,
    input logic         [CACHE_ENTRIES-1:0][    FLIGHT_W-1:0] i_check_pins,
    input logic         [CACHE_ENTRIES-1:0]                   i_woken,
    input logic         [    TAGS_USED-1:0]                   i_wb_valid,
    input logic         [    TAGS_USED-1:0][FLOW_INDEX_W-1:0] i_wb_index,
    input logic         [    TAGS_USED-1:0]                   i_wb_waiter,
    input logic         [    TAGS_USED-1:0][  CACHE_ID_W-1:0] i_wb_entry,
    input logic                                               i_wb_head,
    input logic                                               i_wb_tail,
    input logic         [     FLIGHT_W-1:0]                   i_flight,
    input logic                                               i_pending,
    input logic         [ FLOW_INDEX_W-1:0]                   i_check_second_index
);

  logic                     victim_trusted;
  logic                     victim_ok;
  logic [CACHE_ENTRIES-1:0] mirror_ok;
  logic [CACHE_ENTRIES-1:0] busy_ok;
  logic [CACHE_ENTRIES-1:0] waiter_ok;
  logic                     unique_ok;
  logic                     match_ok;
  logic                     tag_match_ok;
  logic [    TAGS_USED-1:0] write_back_ok;
  logic                     ring_ok;
  logic                     flight_ok;
  int                       pinned;

  // Compare entries with their copies
  always_comb begin
    pinned = 0;
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      pinned += int'(i_pins[e]);
      mirror_ok[e] = i_state[e] == i_check_state[e] && i_pins[e] == i_check_pins[e]
          && (i_state[e] == ENTRY_FREE || i_index[e] == i_check_index[e]);
      busy_ok[e] = (i_state[e] != ENTRY_WAIT_WB && i_state[e] != ENTRY_FILL) || i_pins[e] != '0;
    end
  end

  // Count packets in flight
  assign flight_ok = int'(i_flight) == pinned + int'(i_second_valid)
      && 32'(i_flight) <= PKTS_IN_FLIGHT && (!i_pending || 32'(i_flight) < PKTS_IN_FLIGHT);

  // One live entry per index
  always_comb begin
    unique_ok = 1'b1;
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      for (int f = e + 1; f < CACHE_ENTRIES; f++) begin
        if (i_state[e] != ENTRY_FREE && i_state[f] != ENTRY_FREE && i_index[e] == i_index[f]) begin
          unique_ok = 1'b0;
        end
      end
    end
  end

  // Check held compare results
  always_comb begin
    match_ok     = 1'b1;
    tag_match_ok = !i_second_valid || (i_tag_match & (i_tag_match - 1'b1)) == '0;
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      if (i_second_valid && i_match[e] != (i_second_context && i_state[e] != ENTRY_FREE
          && i_index[e] == i_second_index)) begin
        match_ok = 1'b0;
      end
    end
    for (int k = 0; k < WB_TAGS; k++) begin
      if (i_second_valid && i_tag_match[k]) begin
        if (k >= TAGS_USED || !i_second_context || i_wb_index[k%TAGS_USED] != i_second_index) begin
          tag_match_ok = 1'b0;
        end
      end
    end
    for (int k = 0; k < TAGS_USED; k++) begin
      if (i_second_valid && i_second_context && i_wb_valid[k] && i_wb_index[k] == i_second_index
          && !i_tag_match[k]) begin
        tag_match_ok = 1'b0;
      end
    end
    if (i_second_valid && i_second_index != i_check_second_index) begin
      match_ok = 1'b0;
    end
  end

  // Check the trusted victim
  assign victim_trusted = i_victim.found && !i_alloc_last
      && !(i_pin_last && i_pin_last_entry == i_victim.entry);
  assign victim_ok = !victim_trusted || (i_pins[i_victim.entry] == '0
      && (i_state[i_victim.entry] == ENTRY_FREE || i_state[i_victim.entry] == ENTRY_VALID)
      && i_victim.index == i_index[i_victim.entry]
      && i_victim.dirty == (i_state[i_victim.entry] == ENTRY_VALID && i_dirty[i_victim.entry]));

  // A write-back in flight holds back every live entry of its index, and an
  // entry waits on exactly one write-back until it is woken
  always_comb begin
    for (int k = 0; k < TAGS_USED; k++) begin
      write_back_ok[k] = 1'b1;
      if (i_wb_valid[k]) begin
        for (int e = 0; e < CACHE_ENTRIES; e++) begin
          if (i_state[e] != ENTRY_FREE && i_index[e] == i_wb_index[k]
              && !(i_state[e] == ENTRY_WAIT_WB && !i_woken[e] && i_wb_waiter[k]
              && i_wb_entry[k] == CACHE_ID_W'(e))) begin
            write_back_ok[k] = 1'b0;
          end
        end
        for (int j = k + 1; j < TAGS_USED; j++) begin
          if (i_wb_valid[j] && i_wb_index[j] == i_wb_index[k]) begin
            write_back_ok[k] = 1'b0;
          end
        end
        if (i_wb_waiter[k] && (i_state[i_wb_entry[k]] != ENTRY_WAIT_WB || i_woken[i_wb_entry[k]]
            || i_index[i_wb_entry[k]] != i_wb_index[k])) begin
          write_back_ok[k] = 1'b0;
        end
      end
    end
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      logic held;
      held = 1'b0;
      for (int k = 0; k < TAGS_USED; k++) begin
        if (i_wb_valid[k] && i_wb_waiter[k] && i_wb_entry[k] == CACHE_ID_W'(e)) begin
          held = 1'b1;
        end
      end
      waiter_ok[e] = i_state[e] != ENTRY_WAIT_WB || (i_woken[e] != held);
    end
  end

  // Write-back ring occupancy
  assign ring_ok = i_wb_head == i_wb_tail ? i_wb_valid[0] == i_wb_valid[1]
      : i_wb_valid[i_wb_head] && !i_wb_valid[i_wb_tail];

  // verilog_format: off
  for (genvar e = 0; e < CACHE_ENTRIES; e++) begin : g_entry
    a_entry_mirrored : assert property (@(posedge i_clk) !i_checking || mirror_ok[e]);
    a_busy_pinned : assert property (@(posedge i_clk) !i_checking || busy_ok[e]);
    a_waiter : assert property (@(posedge i_clk) !i_checking || waiter_ok[e]);
  end

  for (genvar k = 0; k < TAGS_USED; k++) begin : g_tag
    a_write_back_holds : assert property (@(posedge i_clk) !i_checking || write_back_ok[k]);
  end

  a_flight : assert property (@(posedge i_clk) !i_checking || flight_ok);
  a_unique : assert property (@(posedge i_clk) !i_checking || unique_ok);
  a_match : assert property (@(posedge i_clk) !i_checking || match_ok);
  a_tag_match : assert property (@(posedge i_clk) !i_checking || tag_match_ok);
  a_victim : assert property (@(posedge i_clk) !i_checking || victim_ok);
  a_ring : assert property (@(posedge i_clk) !i_checking || ring_ok);
  // verilog_format: on

endmodule

bind thr_flow_lookup_check thr_flow_lookup_inv #(
    .TAGS_USED(TAGS_USED)
) u_inv (
    .i_clk               (i_clk),
    .i_checking          (checking),
    .i_state             (u_lookup.state_r),
    .i_index             (u_lookup.index_r),
    .i_pins              (u_lookup.pins_r),
    .i_dirty             (u_lookup.dirty_r),
    .i_second_valid      (u_lookup.second_valid_r),
    .i_second_context    (u_lookup.second_pkt_r.has_context),
    .i_second_index      (u_lookup.second_index_r),
    .i_match             (u_lookup.match_r),
    .i_tag_match         (u_lookup.tag_match_r),
    .i_victim            (u_lookup.victim_r),
    .i_alloc_last        (u_lookup.alloc_last_r),
    .i_pin_last          (u_lookup.pin_last_r),
    .i_pin_last_entry    (u_lookup.pin_last_entry_r),
    .i_check_state       (state_r),
    .i_check_index       (index_r),
    .i_check_pins        (pins_r),
    .i_woken             (woken_r),
    .i_wb_valid          (wb_valid_r),
    .i_wb_index          (wb_index_r),
    .i_wb_waiter         (wb_waiter_r),
    .i_wb_entry          (wb_entry_r),
    .i_wb_head           (wb_head_r),
    .i_wb_tail           (wb_tail_r),
    .i_flight            (flight_r),
    .i_pending           (pending_r),
    .i_check_second_index(second_index_r)
);
