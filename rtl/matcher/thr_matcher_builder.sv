// Matcher candidate builder

module thr_matcher_builder
  import thr_pkg::*;
  import thr_matcher_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_beat_valid,
    output logic        o_accept,
    input  build_beat_t i_beat,

    input  logic [TAIL_W-1:0] i_tail,
    output logic              o_tail_pop,

    output logic            o_cand_valid,
    input  logic            i_cand_ready,
    output candidate_beat_t o_cand
);

  localparam int QUEUE_COUNT_W = $clog2(WINDOW_BEATS + 1);
  localparam int INDEX_W = $clog2(WINDOW_BYTES);

  build_beat_t                          queue_r     [WINDOW_BEATS];
  logic            [ QUEUE_COUNT_W-1:0] count_r;
  logic            [        TAIL_W-1:0] hist_r;
  logic            [     CAND_BITS-1:0] done_r;

  build_beat_t                          head;
  logic            [        TAIL_W-1:0] hist;
  logic                                 ends_inside;
  logic signed     [       START_W-1:0] stream_end;
  logic                                 ready;
  logic            [     CAND_BITS-1:0] pending;
  logic            [     CAND_BITS-1:0] picked;
  logic            [     CAND_BITS-1:0] left;
  candidate_beat_t                      out_beat;
  logic                                 out_valid;
  logic                                 out_ready;
  logic                                 pop;
  logic                                 push;
  logic            [WINDOW_BYTES*8-1:0] window;
  logic            [        TAIL_W-1:0] next_hist;

  assign head = queue_r[0];

  // Keep the last 63 bytes once the head beat leaves
  assign next_hist = {head.data, hist[TAIL_W-1:DATA_W]};
  assign hist = head.payload_first ? i_tail : hist_r;

  // Find the packet end among the queued beats
  always_comb begin
    ends_inside = 1'b0;
    stream_end  = '0;
    for (int j = WINDOW_BEATS - 1; j >= 0; j--) begin
      if (QUEUE_COUNT_W'(j) < count_r && queue_r[j].last) begin
        ends_inside = 1'b1;
        stream_end  = queue_r[j].base + START_W'(queue_r[j].count);
      end
    end
  end

  // A beat is worked once every byte its candidates can need is queued
  assign ready   = count_r != '0 && (ends_inside || count_r == QUEUE_COUNT_W'(WINDOW_BEATS));
  assign pending = head.cands & ~done_r;

  always_comb begin
    window = '0;
    window[TAIL_W-1:0] = hist;
    for (int j = 0; j < WINDOW_BEATS; j++) begin
      window[TAIL_W+j*DATA_W+:DATA_W] = queue_r[j].data;
    end
  end

  // Give each lane the lowest pending candidate of its share
  always_comb begin
    picked = '0;
    out_beat = '0;
    out_beat.pkt_num = head.pkt_num;
    for (int lane = 0; lane < LANES; lane++) begin
      int chosen;
      logic [1:0] bloom_class;
      int start_offset;
      logic signed [START_W-1:0] start;
      logic [INDEX_W-1:0] index;
      logic signed [START_W:0] remaining;
      logic [CAND_W-1:0] bytes;
      chosen = -1;
      for (int m = LANE_BITS - 1; m >= 0; m--) begin
        if (m * LANES + lane < CAND_BITS && pending[m*LANES+lane]) begin
          chosen = m * LANES + lane;
        end
      end
      bloom_class  = '0;
      start_offset = 0;
      for (int j = 0; j < CAND_BITS; j++) begin
        if (j % LANES == lane && j == chosen) begin
          if (j < HITS_W) begin
            bloom_class  = 2'(j / BEAT_BYTES);
            start_offset = j % BEAT_BYTES - window_bytes(j / BEAT_BYTES) + 1;
          end else begin
            bloom_class  = 2'(vec_class(j - HITS_W));
            start_offset = vec_start(j - HITS_W);
          end
        end
      end
      start                                 = head.base + START_W'(start_offset);
      index                                 = INDEX_W'(TAIL_BYTES + start_offset);
      bytes                                 = CAND_W'(window >> (8 * index));
      remaining                             = (START_W + 1)'(stream_end) - (START_W + 1)'(start);
      out_beat.candidates[lane].pkt_num     = head.pkt_num;
      out_beat.candidates[lane].gen         = head.gen;
      out_beat.candidates[lane].bloom_class = bloom_class;
      out_beat.candidates[lane].start_pos   = start;
      out_beat.candidates[lane].valid_bytes = STRING_LEN_W'(MAX_STRING);
      if (ends_inside && remaining < (START_W + 1)'(MAX_STRING)) begin
        out_beat.candidates[lane].valid_bytes = STRING_LEN_W'(remaining);
        for (int b = 0; b < MAX_STRING; b++) begin
          if (b >= 32'(remaining)) begin
            bytes[8*b+:8] = 8'h00;
          end
        end
      end
      out_beat.candidates[lane].bytes = bytes;
      if (chosen >= 0) begin
        out_beat.valid[lane] = 1'b1;
        picked[chosen] = 1'b1;
      end
    end
    if (pending == '0) begin
      out_beat.is_end = 1'b1;
    end
  end

  // Emit candidates, then the end marker after the packet's last beat
  assign left = pending & ~picked;
  assign out_valid = ready && (pending != '0 || head.last);
  assign pop = ready && (pending == '0 ? (!head.last || out_ready) : (left == '0 && !head.last
      && out_ready));
  assign o_accept = count_r != QUEUE_COUNT_W'(WINDOW_BEATS) || pop;
  assign push = i_beat_valid && o_accept;
  assign o_tail_pop = pop && head.payload_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      done_r  <= '0;
    end else begin
      count_r <= count_r + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(pop);
      if (pop) begin
        done_r <= '0;
      end else if (out_valid && out_ready) begin
        done_r <= done_r | picked;
      end
    end
  end

  // Shift the queue and the byte history
  always_ff @(posedge i_clk) begin
    if (pop) begin
      hist_r <= next_hist;
      for (int j = 0; j < WINDOW_BEATS - 1; j++) begin
        queue_r[j] <= queue_r[j+1];
      end
    end
    if (push) begin
      queue_r[pop?count_r-1'b1 : count_r] <= i_beat;
    end
  end

  // Fields of the head beat read from the queue instead
  logic unused_head;
  assign unused_head = ^{head.count, hist[DATA_W-1:0]};

  thr_skid #(
      .WIDTH($bits(candidate_beat_t))
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_valid),
      .o_ready(out_ready),
      .i_data (out_beat),
      .o_valid(o_cand_valid),
      .i_ready(i_cand_ready),
      .o_data (o_cand)
  );

  // verilog_format: off
`ifndef SYNTHESIS
  logic                 end_seen_r;
  logic [PKT_NUM_W-1:0] end_pkt_r;

  // Remember the last end marker
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_seen_r <= 1'b0;
    end else if (out_valid && out_ready && out_beat.is_end) begin
      end_seen_r <= 1'b1;
      end_pkt_r  <= head.pkt_num;
    end
  end

  a_every_candidate_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop |-> (head.cands & ~(done_r | (out_valid && out_ready ? picked : '0))) == '0);

  a_end_markers_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid && out_ready && out_beat.is_end && end_seen_r |-> head.pkt_num == end_pkt_r + 1'b1);

  a_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> count_r != QUEUE_COUNT_W'(WINDOW_BEATS) || pop);

  a_wait_for_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid && !out_beat.is_end |-> ends_inside
        || 32'(queue_r[WINDOW_BEATS-1].base) + BEAT_BYTES - 1 >= 32'(head.base) + BEAT_BYTES - 4 + 63);
`endif
  // verilog_format: on

endmodule
