// Matcher feed stage

module thr_matcher_feed
  import thr_pkg::*;
  import thr_matcher_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_advance,

    input  logic      i_restored_valid,
    input  restored_t i_restored,
    output logic      o_take,

    input  logic          i_payload_valid,
    output logic          o_payload_ready,
    input  payload_beat_t i_payload,

    output logic              o_alloc,
    output slot_t             o_alloc_slot,
    input  logic              i_alloc_ready,
    input  logic  [SEQ_W-1:0] i_alloc_seq,

    output logic              o_tail_push,
    output logic [TAIL_W-1:0] o_tail_push_data,
    input  logic              i_tail_push_ready,

    output logic       o_beat_valid,
    output work_beat_t o_beat
);

  localparam int REBUILD_BYTES = REBUILD_BEATS * BEAT_BYTES + WINDOW_MAX - 1;
  localparam int REBUILD_FIRST = -REBUILD_BEATS * BEAT_BYTES;

  logic                              active_r;
  restored_t                         info_r;
  logic        [         TAIL_W-1:0] hist_r;
  logic        [     TAIL_LEN_W-1:0] len_r;
  logic signed [        START_W-1:0] base_r;
  logic signed [          START_W:0] reach_r;
  logic                              rebuilding_r;
  logic        [      REBUILD_W-1:0] step_r;
  logic                              first_r;
  logic                              payload_first_r;

  logic                              take;
  restored_t                         info;
  logic        [         TAIL_W-1:0] hist;
  logic        [     TAIL_LEN_W-1:0] len;
  logic signed [        START_W-1:0] base;
  logic signed [          START_W:0] reach_hold;
  logic signed [          START_W:0] reach_payload;
  logic signed [          START_W:0] reach_rebuild;
  logic                              rebuilding;
  logic        [      REBUILD_W-1:0] step;
  logic                              first;
  logic                              payload_first;
  logic                              present;

  logic        [REBUILD_BYTES*8-1:0] rebuild_bytes;
  logic                              alloc_needed;
  logic                              payload_fire;
  logic                              emit;
  logic        [  TAIL_W+DATA_W-1:0] joined;
  logic        [         TAIL_W-1:0] hist_nxt;
  logic                              unused_joined;
  logic        [     TAIL_LEN_W-1:0] len_nxt;
  work_beat_t                        beat;

  // Start a packet from the restore stage when its tail can be queued
  assign take             = i_advance && !active_r && i_restored_valid && i_tail_push_ready;
  assign o_take           = take;
  assign present          = active_r || take;

  assign info             = active_r ? info_r : i_restored;
  assign hist             = active_r ? hist_r : i_restored.tail;
  assign len              = active_r ? len_r : i_restored.tail_len;
  assign rebuilding       = active_r ? rebuilding_r : i_restored.rebuild;
  assign step             = active_r ? step_r : '0;
  assign first            = active_r ? first_r : 1'b1;
  assign payload_first    = active_r ? payload_first_r : !i_restored.rebuild;
  assign base             = active_r ? base_r : (i_restored.rebuild ? START_W'(REBUILD_FIRST) : '0);

  // Track base plus the restored tail length beside the base. A window or short
  // string ending at offset o is looked up when this reach is at least its length
  // minus 1 minus o. A new packet starts from a constant base, so its sums are taken
  // from the tail length alone and the rebuild flag picks among them last.
  always_comb begin
    logic signed [START_W:0] tail_len;
    tail_len = (START_W + 1)'(i_restored.tail_len);
    if (active_r) begin
      reach_hold    = reach_r;
      reach_payload = reach_r + (START_W + 1)'(i_payload.count);
      reach_rebuild = reach_r + (START_W + 1)'(BEAT_BYTES);
    end else begin
      reach_hold    = i_restored.rebuild ? tail_len + (START_W + 1)'(REBUILD_FIRST) : tail_len;
      reach_payload = tail_len + (START_W + 1)'(i_payload.count);
      reach_rebuild = tail_len + (START_W + 1)'(REBUILD_FIRST + BEAT_BYTES);
    end
  end

  assign o_tail_push      = take;
  assign o_tail_push_data = i_restored.tail;

  // Lay out the carried tail for the rebuild beats
  always_comb begin
    for (int k = 0; k < REBUILD_BYTES; k++) begin
      int position;
      position = REBUILD_FIRST - (WINDOW_MAX - 1) + k;
      rebuild_bytes[8*k+:8] = (position >= -TAIL_BYTES) ? hist[8*(position+TAIL_BYTES)+:8] : 8'h00;
    end
  end

  // Take payload unless the end of a context packet finds no free slot
  assign alloc_needed = i_payload.last && info.has_context;
  assign o_payload_ready = i_advance && present && !rebuilding && (!alloc_needed || i_alloc_ready);
  assign payload_fire = o_payload_ready && i_payload_valid;
  assign emit = (present && rebuilding && i_advance) || payload_fire;

  assign o_alloc = payload_fire && alloc_needed;
  assign o_alloc_slot.write = info.advance && !i_payload.mac_error && !i_payload.truncated;
  assign o_alloc_slot.entry = info.entry;
  assign o_alloc_slot.gen = info.gen;
  assign o_alloc_slot.tail_len = len_nxt;
  assign o_alloc_slot.tail = hist_nxt;

  // Slide the last 63 bytes over the payload
  assign joined = {i_payload.data, hist} >> (8 * i_payload.count);
  assign hist_nxt = joined[TAIL_W-1:0];

  always_comb begin
    logic [TAIL_LEN_W:0] sum;
    sum = (TAIL_LEN_W + 1)'(len) + (TAIL_LEN_W + 1)'(i_payload.count);
    len_nxt = (sum > (TAIL_LEN_W + 1)'(TAIL_BYTES)) ? TAIL_LEN_W'(TAIL_BYTES) : sum[TAIL_LEN_W-1:0];
  end

  assign unused_joined = ^joined[TAIL_W+DATA_W-1:TAIL_W];

  // Build the beat and its lookup masks. Every bound is compared with a register
  // or, for a new packet, with the restored tail length.
  always_comb begin
    int reach_bound;
    int start_bound;
    reach_bound             = 0;
    start_bound             = 0;
    beat                    = '0;
    beat.meta.pkt_num       = info.pkt_num;
    beat.meta.gen           = info.gen;
    beat.meta.parse_flags   = info.parse_flags;
    beat.meta.flow_flags    = info.flow_flags;
    beat.meta.first         = first;
    beat.meta.tail_len      = info.tail_len;
    beat.meta.carry         = info.carry;
    beat.meta.rebuild       = info.rebuild;
    beat.meta.vec_from_slot = info.vec_from_slot;
    beat.meta.vec_seq       = info.vec_seq;
    beat.meta.vec           = info.vec;
    beat.meta.base          = base;
    if (rebuilding) begin
      beat.meta.rebuild_beat = 1'b1;
      beat.span = rebuild_bytes[8*BEAT_BYTES*32'(step)+:SPAN_W];
      for (int c = 0; c < BLOOM_CLASSES; c++) begin
        for (int o = 0; o < BEAT_BYTES; o++) begin
          reach_bound = window_bytes(c) - 1 - o;
          start_bound = vec_first_start(c) + reach_bound;
          if (active_r) begin
            beat.end_valid[c][o] = int'(base_r) >= start_bound && int'(base_r) <= -1 - o
                && int'(reach_r) >= reach_bound;
          end else begin
            beat.end_valid[c][o] = REBUILD_FIRST >= start_bound && REBUILD_FIRST <= -1 - o
                && int'(i_restored.tail_len) >= reach_bound - REBUILD_FIRST;
          end
        end
      end
    end else begin
      beat.meta.payload_first = payload_first;
      beat.meta.last          = i_payload.last;
      beat.meta.mac_error     = i_payload.mac_error;
      beat.meta.truncated     = i_payload.truncated;
      beat.meta.count         = i_payload.count;
      beat.meta.alloc         = alloc_needed;
      beat.meta.alloc_seq     = i_alloc_seq;
      beat.span               = {i_payload.data, hist[TAIL_W-1-:8*(WINDOW_MAX-1)]};
      for (int o = 0; o < BEAT_BYTES; o++) begin
        for (int c = 0; c < BLOOM_CLASSES; c++) begin
          reach_bound = window_bytes(c) - 1 - o;
          beat.end_valid[c][o] = o < 32'(i_payload.count) && (active_r
              ? int'(reach_r) >= reach_bound : int'(i_restored.tail_len) >= reach_bound);
        end
        for (int l = 0; l < SHORT_MAX_LEN; l++) begin
          reach_bound = l - o;
          beat.short_valid[l][o] = o < 32'(i_payload.count) && (active_r
              ? int'(reach_r) >= reach_bound : int'(i_restored.tail_len) >= reach_bound);
        end
      end
    end
  end

  // Track the packet between beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (i_advance) begin
      active_r <= present && !(payload_fire && i_payload.last);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance && present) begin
      info_r          <= info;
      hist_r          <= hist;
      len_r           <= len;
      base_r          <= base;
      reach_r         <= reach_hold;
      rebuilding_r    <= rebuilding;
      step_r          <= step;
      first_r         <= first && !emit;
      payload_first_r <= payload_first;
      if (rebuilding && emit) begin
        base_r  <= base + START_W'(BEAT_BYTES);
        reach_r <= reach_rebuild;
        step_r  <= step + 1'b1;
        if (32'(step) == REBUILD_BEATS - 1) begin
          rebuilding_r    <= 1'b0;
          payload_first_r <= 1'b1;
        end
      end
      if (payload_fire) begin
        hist_r          <= hist_nxt;
        len_r           <= len_nxt;
        base_r          <= base + START_W'(i_payload.count);
        reach_r         <= reach_payload;
        payload_first_r <= 1'b0;
      end
    end
  end

  // Register the beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_beat_valid <= 1'b0;
    end else if (i_advance) begin
      o_beat_valid <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      o_beat <= beat;
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  a_payload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_payload_valid && !o_payload_ready |=> i_payload_valid && $stable(i_payload));

  a_full_inner_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    payload_fire && !i_payload.last |-> 32'(i_payload.count) == BEAT_BYTES);

  a_alloc_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc |-> i_alloc_ready);

  a_rebuild_before_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) payload_fire |-> !rebuilding);
`endif
  // verilog_format: on

endmodule
