// Short-event queue

module thr_correlator_short
  import thr_pkg::*;
  import thr_correlator_pkg::*;
#(
    localparam int WINDOW = SHORT_EVENTS_PER_BEAT
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_short_valid,
    output logic        o_short_ready,
    input  short_beat_t i_short,

    output logic         [        WINDOW-1:0] o_window_valid,
    output short_event_t [        WINDOW-1:0] o_window,
    output logic                              o_window_last,
    output logic         [SHORT_WINDOW_W-1:0] o_window_count,
    input  logic         [SHORT_WINDOW_W-1:0] i_taken,
    input  logic                              i_close,

    output logic     o_info_valid,
    input  logic     i_info_pop,
    output pkt_end_t o_info
);

  localparam int LANE_DEPTH = PKTS_IN_FLIGHT * SHORT_PACKET_EVENTS / WINDOW;
  localparam int LANE_COUNT_W = $clog2(LANE_DEPTH + 1);
  localparam int ROTATE_W = $clog2(WINDOW);
  localparam int PREFIX_LEVELS = $clog2(WINDOW);

  logic                                                          stage_valid_r;
  short_beat_t                                                   stage_r;
  logic                                                          room;
  logic                                                          push;
  logic         [                  WINDOW-1:0]                   beat_valid;
  logic         [          SHORT_WINDOW_W-1:0]                   upto           [WINDOW];
  logic         [                  WINDOW-1:0]                   lane_push;
  logic         [                  WINDOW-1:0]                   lane_ready;
  short_event_t [                  WINDOW-1:0]                   lane_in;
  logic         [                  WINDOW-1:0]                   lane_valid;
  logic         [                  WINDOW-1:0]                   lane_pop;
  short_event_t [                  WINDOW-1:0]                   lane_head;
  logic         [                  WINDOW-1:0][LANE_COUNT_W-1:0] lane_count;
  logic         [                ROTATE_W-1:0]                   write_lane_r;
  logic         [                ROTATE_W-1:0]                   write_lane_nxt;
  logic         [                ROTATE_W-1:0]                   read_lane_r;
  logic         [                ROTATE_W-1:0]                   read_lane_nxt;
  logic         [           SHORT_COUNT_W-1:0]                   arrived_r;
  logic         [           SHORT_COUNT_W-1:0]                   arrived_nxt;
  logic         [          SHORT_WINDOW_W-1:0]                   beat_events;
  logic                                                          count_ready;
  logic                                                          count_valid;
  logic         [           SHORT_COUNT_W-1:0]                   count_head;
  logic         [$clog2(PKTS_IN_FLIGHT+1)-1:0]                   count_level;
  logic         [           SHORT_COUNT_W-1:0]                   drained_r;
  logic         [           SHORT_COUNT_W-1:0]                   drained_nxt;
  logic         [           SHORT_COUNT_W-1:0]                   remaining;
  logic         [                  WINDOW-1:0]                   shown;
  logic         [          SHORT_WINDOW_W-1:0]                   window_count;
  logic                                                          info_ready;
  logic         [                CREDIT_W-1:0]                   info_level;

  // Count the leading ones of a thermometer, two gate levels per bit
  function automatic logic [SHORT_WINDOW_W-1:0] run_length(logic [WINDOW-1:0] thermometer);
    logic [SHORT_WINDOW_W-1:0] length;
    length = '0;
    for (int b = 0; b < SHORT_WINDOW_W; b++) begin
      for (int low = (1 << b) - 1; low < WINDOW; low += 1 << (b + 1)) begin
        if (thermometer[low] && (low + (1 << b) >= WINDOW || !thermometer[low+(1<<b)])) begin
          length[b] = 1'b1;
        end
      end
    end
    return length;
  endfunction

  // Stage each transfer, so that no queue RAM takes its inputs from the ports. Every
  // queue has room by the sizing below, so the stage never holds a transfer for long.
  assign room          = &lane_ready && count_ready && info_ready;
  assign push          = stage_valid_r && room;
  assign o_short_ready = !stage_valid_r || room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else if (i_short_valid && o_short_ready) begin
      stage_valid_r <= 1'b1;
    end else if (push) begin
      stage_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_short_valid && o_short_ready) begin
      stage_r <= i_short;
    end
  end

  // Count the events up to each one of the transfer by parallel prefix
  assign beat_valid = push ? stage_r.valid : '0;

  always_comb begin
    logic [SHORT_WINDOW_W-1:0] level_sum[PREFIX_LEVELS+1][WINDOW];
    for (int k = 0; k < WINDOW; k++) begin
      level_sum[0][k] = SHORT_WINDOW_W'(beat_valid[k]);
    end
    for (int level = 0; level < PREFIX_LEVELS; level++) begin
      for (int k = 0; k < WINDOW; k++) begin
        level_sum[level+1][k] = level_sum[level][k];
        if (k >= 1 << level) begin
          level_sum[level+1][k] = level_sum[level][k] + level_sum[level][k-(1<<level)];
        end
      end
    end
    upto = level_sum[PREFIX_LEVELS];
  end

  assign beat_events = upto[WINDOW-1];

  // Compact the events of a transfer onto consecutive lanes. Each lane selects its own
  // event with an OR tree. The last events of a packet can come with its end record,
  // whose generation gives their bank.
  always_comb begin
    logic [ROTATE_W-1:0]             place;
    logic [  WINDOW-1:0][WINDOW-1:0] select;
    logic [  WINDOW-1:0]             column;
    for (int k = 0; k < WINDOW; k++) begin
      place = write_lane_r + ROTATE_W'(upto[k] - SHORT_WINDOW_W'(beat_valid[k]));
      for (int lane = 0; lane < WINDOW; lane++) begin
        select[lane][k] = beat_valid[k] && place == ROTATE_W'(lane);
      end
    end
    for (int lane = 0; lane < WINDOW; lane++) begin
      lane_push[lane]    = select[lane] != '0;
      lane_in[lane].bank = stage_r.is_end ? stage_r.pkt_end.gen[0] : stage_r.bank;
      for (int i = 0; i < $bits(string_event_t); i++) begin
        for (int k = 0; k < WINDOW; k++) begin
          column[k] = select[lane][k] && stage_r.events[k][i];
        end
        lane_in[lane].event_data[i] = column != '0;
      end
    end
    write_lane_nxt = write_lane_r + ROTATE_W'(beat_events);
  end

  // Count the events of the packet arriving
  always_comb begin
    arrived_nxt = arrived_r;
    if (push && stage_r.is_end) begin
      arrived_nxt = '0;
    end else if (push) begin
      arrived_nxt = arrived_r + SHORT_COUNT_W'(beat_events);
    end
  end

  // Size each lane for every packet in flight at its full event count. The short stream
  // then never waits for the verified stream, and the verified stream waits only for a
  // short end marker, which the matcher generates before any candidate of the next packet.
  for (genvar lane = 0; lane < WINDOW; lane++) begin : g_lane
    thr_fifo #(
        .DEPTH(LANE_DEPTH),
        .WIDTH($bits(short_event_t))
    ) u_lane (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(lane_push[lane]),
        .o_ready(lane_ready[lane]),
        .i_data (lane_in[lane]),
        .o_valid(lane_valid[lane]),
        .i_ready(lane_pop[lane]),
        .o_data (lane_head[lane]),
        .o_count(lane_count[lane])
    );
  end

  // Keep the event counts in flops. A count must be visible before the first event of
  // the next packet, which the RAM lanes show two cycles after it arrives.
  thr_fifo #(
      .DEPTH(PKTS_IN_FLIGHT),
      .WIDTH(SHORT_COUNT_W),
      .RAM_MIN_DEPTH(PKTS_IN_FLIGHT + 1)
  ) u_count_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push && stage_r.is_end),
      .o_ready(count_ready),
      .i_data (arrived_r + SHORT_COUNT_W'(beat_events)),
      .o_valid(count_valid),
      .i_ready(i_close),
      .o_data (count_head),
      .o_count(count_level)
  );

  thr_fifo #(
      .DEPTH(PKTS_IN_FLIGHT),
      .WIDTH($bits(pkt_end_t))
  ) u_info_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push && stage_r.is_end),
      .o_ready(info_ready),
      .i_data (stage_r.pkt_end),
      .o_valid(o_info_valid),
      .i_ready(i_info_pop),
      .o_data (o_info),
      .o_count(info_level)
  );

  // Show the next events of the packet being drained, all queued ones until its count
  // is known. Each place ANDs its own run of lanes, which keeps the thermometer flat.
  assign remaining = count_head - drained_r;

  always_comb begin
    logic [ROTATE_W-1:0] lane;
    logic [  WINDOW-1:0] ready;
    for (int k = 0; k < WINDOW; k++) begin
      lane = read_lane_r + ROTATE_W'(k);
      ready[k] = lane_valid[lane] && (!count_valid || SHORT_COUNT_W'(k) < remaining);
      o_window[k] = lane_head[lane];
    end
    for (int k = 0; k < WINDOW; k++) begin
      shown[k] = (ready | ~WINDOW'((64'(1) << (k + 1)) - 1)) == '1;
    end
    o_window_valid = shown;
    window_count   = run_length(shown);
  end

  assign o_window_last  = count_valid && remaining == SHORT_COUNT_W'(window_count);
  assign o_window_count = window_count;

  // Pop the events taken
  always_comb begin
    logic [ROTATE_W-1:0] lane;
    lane_pop = '0;
    for (int k = 0; k < WINDOW; k++) begin
      lane = read_lane_r + ROTATE_W'(k);
      if (SHORT_WINDOW_W'(k) < i_taken) begin
        lane_pop[lane] = 1'b1;
      end
    end
    read_lane_nxt = read_lane_r + ROTATE_W'(i_taken);
    drained_nxt   = i_close ? '0 : drained_r + SHORT_COUNT_W'(i_taken);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_lane_r <= '0;
      read_lane_r  <= '0;
      arrived_r    <= '0;
      drained_r    <= '0;
    end else begin
      write_lane_r <= write_lane_nxt;
      read_lane_r  <= read_lane_nxt;
      arrived_r    <= arrived_nxt;
      drained_r    <= drained_nxt;
    end
  end

  logic unused_levels;
  assign unused_levels = ^{lane_count, count_level, info_level};

  // Verible does not converge on properties that span lines, so they stay unformatted.
  // verilog_format: off
`ifndef SYNTHESIS
  int queued_r;
  int lanes_held;

  // Count the events held apart from the lanes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= 0;
    end else begin
      queued_r <= queued_r + 32'(beat_events) - 32'(i_taken);
    end
  end

  always_comb begin
    lanes_held = 0;
    for (int lane = 0; lane < WINDOW; lane++) begin
      lanes_held += 32'(lane_count[lane]);
    end
  end

  a_packet_events : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> 32'(arrived_r) + 32'(beat_events) <= SHORT_PACKET_EVENTS);
  a_beat_events : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> 32'(beat_events) == $countones(stage_r.valid));
  a_stage_never_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r |-> room);
  a_window_thermometer : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(window_count) == $countones(shown));
  a_lanes_hold_queued : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lanes_held == queued_r);
  a_taken_shown : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_taken <= window_count);
  a_close_at_last : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_close |-> o_window_last && i_taken == window_count);
`endif
  // verilog_format: on

endmodule
