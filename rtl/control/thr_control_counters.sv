// Event counters

module thr_control_counters
  import thr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Packets leaving egress
    input logic                   i_leave_valid,
    input verdict_t               i_leave_verdict,
    input logic     [COUNT_W-1:0] i_leave_bytes,

    // Internal events
    input cand_count_t                           i_cand_count,
    input logic        [SHORT_EVENT_COUNT_W-1:0] i_short_count,
    input logic        [    CONFIRM_COUNT_W-1:0] i_confirmed_count,
    input logic                                  i_cache_hit,
    input logic                                  i_cache_miss,
    input logic                                  i_axi_read_error,
    input logic                                  i_axi_write_error,

    // Register reads
    input  logic                       i_read,
    input  logic                       i_read_high,
    input  logic [COUNTER_INDEX_W-1:0] i_read_index,
    output logic [     REG_DATA_W-1:0] o_read_data
);

  localparam int HALF_W = COUNTER_W / 2;
  localparam int INC_W = RULE_COUNT_W;

  // Counter indexes
  localparam int CNT_PACKETS = 0;
  localparam int CNT_BYTES = 1;
  localparam int CNT_RULE_PACKETS = 2;
  localparam int CNT_RULES = 3;
  localparam int CNT_CANDIDATES = 4;
  localparam int CNT_CONFIRMED = 7;
  localparam int CNT_SHORT = 8;
  localparam int CNT_CACHE_HIT = 9;
  localparam int CNT_CACHE_MISS = 10;
  localparam int CNT_NEW_FLOW = 11;
  localparam int CNT_GAP = 12;
  localparam int CNT_RETRANSMISSION = 13;
  localparam int CNT_CONTEXT_ERROR = 14;
  localparam int CNT_UNSUPPORTED = 15;
  localparam int CNT_FRAGMENT = 16;
  localparam int CNT_LENGTH_ERROR = 17;
  localparam int CNT_TRUNCATED = 18;
  localparam int CNT_MAC_ERROR = 19;
  localparam int CNT_AXI_READ = 20;
  localparam int CNT_AXI_WRITE = 21;
  localparam int CNT_NOT_INSPECTED = 22;

  logic [       COUNTERS-1:0][ INC_W-1:0] inc_nxt;
  logic [       COUNTERS-1:0][ INC_W-1:0] inc_r;
  logic [       COUNTERS-1:0][HALF_W-1:0] low_r;
  logic [       COUNTERS-1:0]             carry_r;
  logic [       COUNTERS-1:0][HALF_W-1:0] high_r;

  logic                                   snapshot_r;
  logic [COUNTER_INDEX_W-1:0]             snapshot_index_r;
  logic [         HALF_W-1:0]             hold_r;

  // Turn events into increments
  always_comb begin
    inc_nxt                   = '0;
    inc_nxt[CNT_PACKETS]      = INC_W'(i_leave_valid);
    inc_nxt[CNT_BYTES]        = INC_W'(i_leave_bytes);
    inc_nxt[CNT_RULE_PACKETS] = INC_W'(i_leave_valid && i_leave_verdict.rule_count != '0);
    inc_nxt[CNT_RULES]        = i_leave_valid ? INC_W'(i_leave_verdict.rule_count) : '0;
    for (int bloom_class = 0; bloom_class < BLOOM_CLASSES; bloom_class++) begin
      inc_nxt[CNT_CANDIDATES+bloom_class] = INC_W'(i_cand_count[bloom_class]);
    end
    inc_nxt[CNT_CONFIRMED]      = INC_W'(i_confirmed_count);
    inc_nxt[CNT_SHORT]          = INC_W'(i_short_count);
    inc_nxt[CNT_CACHE_HIT]      = INC_W'(i_cache_hit);
    inc_nxt[CNT_CACHE_MISS]     = INC_W'(i_cache_miss);
    inc_nxt[CNT_NEW_FLOW]       = INC_W'(i_leave_valid && i_leave_verdict.new_flow);
    inc_nxt[CNT_GAP]            = INC_W'(i_leave_valid && i_leave_verdict.gap);
    inc_nxt[CNT_RETRANSMISSION] = INC_W'(i_leave_valid && i_leave_verdict.retransmission);
    inc_nxt[CNT_CONTEXT_ERROR]  = INC_W'(i_leave_valid && i_leave_verdict.context_error);
    inc_nxt[CNT_UNSUPPORTED]    = INC_W'(i_leave_valid && i_leave_verdict.unsupported);
    inc_nxt[CNT_FRAGMENT]       = INC_W'(i_leave_valid && i_leave_verdict.fragment);
    inc_nxt[CNT_LENGTH_ERROR]   = INC_W'(i_leave_valid && i_leave_verdict.length_error);
    inc_nxt[CNT_TRUNCATED]      = INC_W'(i_leave_valid && i_leave_verdict.truncated);
    inc_nxt[CNT_MAC_ERROR]      = INC_W'(i_leave_valid && i_leave_verdict.mac_error);
    inc_nxt[CNT_AXI_READ]       = INC_W'(i_axi_read_error);
    inc_nxt[CNT_AXI_WRITE]      = INC_W'(i_axi_write_error);
    inc_nxt[CNT_NOT_INSPECTED]  = INC_W'(i_leave_valid && i_leave_verdict.not_inspected);
  end

  // Add to the low half, and carry into the high half a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_r   <= '0;
      low_r   <= '0;
      carry_r <= '0;
      high_r  <= '0;
    end else begin
      inc_r <= inc_nxt;
      for (int counter = 0; counter < COUNTERS; counter++) begin
        {carry_r[counter], low_r[counter]} <= {1'b0, low_r[counter]} + (HALF_W + 1)'(inc_r[counter]);
        high_r[counter] <= high_r[counter] + HALF_W'(carry_r[counter]);
      end
    end
  end

  // A low read returns the low half at once. The high half of the cycle
  // after it already holds any carry still pending at the read, so that is
  // the one copied into the holding register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snapshot_r       <= 1'b0;
      snapshot_index_r <= '0;
      hold_r           <= '0;
    end else begin
      snapshot_r <= i_read && !i_read_high;
      if (i_read && !i_read_high) begin
        snapshot_index_r <= i_read_index;
      end
      if (snapshot_r) begin
        hold_r <= high_r[snapshot_index_r];
      end
    end
  end

  assign o_read_data = i_read_high ? hold_r : low_r[i_read_index];

  // Verdict fields no counter takes
  logic unused_verdict;
  assign unused_verdict = ^{
    i_leave_verdict.reserved,
    i_leave_verdict.gen_bit,
    i_leave_verdict.overflow,
    i_leave_verdict.rule_id2,
    i_leave_verdict.rule_id1,
    i_leave_verdict.rule_id0
  };

`ifndef SYNTHESIS
  a_read_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> 32'(i_read_index) < COUNTERS);

  a_hold_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snapshot_r |-> !i_read);

  a_increment_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(i_leave_bytes) <= BEAT_BYTES && 32'(i_confirmed_count) <= VERIFIED_EVENTS_PER_BEAT);
`endif

endmodule
