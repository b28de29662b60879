// Parser payload realigner

module thr_parser_realign
  import thr_pkg::*;
#(
    localparam int OFFSET_W = 8,
    localparam int END_W = IP_LEN_W + 1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_beat_valid,
    output logic                          o_beat_ready,
    input  frame_beat_t                   i_beat,
    input  logic                          i_result_valid,
    output logic                          o_result_ready,
    input  logic          [PKT_NUM_W-1:0] i_pkt_num,
    input  logic                          i_inspect,
    input  logic          [ OFFSET_W-1:0] i_payload_start,
    input  logic          [    END_W-1:0] i_ip_end,
    input  logic                          i_headers_cut,
    output logic                          o_payload_valid,
    input  logic                          i_payload_ready,
    output payload_beat_t                 o_payload,
    output logic                          o_end_valid,
    output end_rec_t                      o_end
);

  localparam int DIFF_W = END_W + 1;

  typedef enum logic [2:0] {
    KIND_NONE,
    KIND_DATA,
    KIND_HOLD,
    KIND_RELEASE,
    KIND_EMPTY
  } kind_e;

  // Count the bytes of a beat
  function automatic logic [COUNT_W-1:0] keep_count(logic [BEAT_BYTES-1:0] keep);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      count = count + COUNT_W'(keep[i]);
    end
    return count;
  endfunction

  // Current beat and the one after it
  logic cur_valid_r;
  logic [DATA_W-1:0] cur_data_r;
  logic [COUNT_W-1:0] cur_count_r;
  logic cur_last_r;
  logic cur_mac_error_r;
  logic next_valid_r;
  logic [DATA_W-1:0] next_data_r;
  logic [COUNT_W-1:0] next_count_r;
  logic next_last_r;
  logic next_mac_error_r;

  // Packet progress
  logic [END_W-1:0] position_r;
  logic mac_error_r;
  logic done_r;

  // Decision stage
  logic r1_valid_r;
  kind_e r1_kind_r;
  logic [2*DATA_W-1:0] r1_pair_r;
  logic [LANE_W-1:0] r1_shift_r;
  logic [COUNT_W-1:0] r1_count_r;
  logic r1_last_r;
  logic r1_mac_error_r;
  logic r1_truncated_r;

  // Output and held final beat
  logic out_valid_r;
  payload_beat_t out_r;
  logic [DATA_W-1:0] hold_data_r;
  logic [COUNT_W-1:0] hold_count_r;

  logic end_valid_r;
  end_rec_t end_r;

  logic advance;
  logic fire;
  logic cur_valid_after;
  logic next_valid_after;
  logic beat_pop;
  logic [COUNT_W-1:0] beat_count;

  assign advance = !out_valid_r || i_payload_ready;
  assign fire = advance && cur_valid_r && (cur_last_r || next_valid_r) && i_result_valid;
  assign o_result_ready = fire && cur_last_r;

  // Refill the two beat registers
  assign cur_valid_after = fire ? next_valid_r : cur_valid_r;
  assign next_valid_after = fire ? 1'b0 : next_valid_r;
  assign beat_pop = i_beat_valid && !next_valid_after;
  assign o_beat_ready = !next_valid_after;
  assign beat_count = keep_count(i_beat.keep);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r  <= 1'b0;
      next_valid_r <= 1'b0;
    end else begin
      cur_valid_r  <= cur_valid_after || beat_pop;
      next_valid_r <= next_valid_after || (beat_pop && cur_valid_after);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire && next_valid_r) begin
      cur_data_r <= next_data_r;
      cur_count_r <= next_count_r;
      cur_last_r <= next_last_r;
      cur_mac_error_r <= next_mac_error_r;
    end
    if (beat_pop && !cur_valid_after) begin
      cur_data_r <= i_beat.data;
      cur_count_r <= beat_count;
      cur_last_r <= i_beat.last;
      cur_mac_error_r <= i_beat.mac_error;
    end
    if (beat_pop && cur_valid_after) begin
      next_data_r <= i_beat.data;
      next_count_r <= beat_count;
      next_last_r <= i_beat.last;
      next_mac_error_r <= i_beat.mac_error;
    end
  end

  // Place the current beat against the payload
  logic [LANE_W-1:0] shift;
  logic [END_W-1:0] aligned_start;
  logic [END_W-1:0] frame_end;
  logic [END_W-1:0] available_end;
  logic [END_W-1:0] limit;
  logic [END_W-1:0] out_start;
  logic signed [DIFF_W-1:0] remaining;
  logic [COUNT_W-1:0] count;
  logic in_payload;
  logic final_beat;
  logic truncated;
  logic mac_error;
  kind_e kind;

  assign shift = i_payload_start[LANE_W-1:0];
  assign aligned_start = END_W'({i_payload_start[OFFSET_W-1:LANE_W], LANE_W'(0)});
  assign frame_end = position_r + END_W'(cur_count_r);
  assign available_end = cur_last_r ? frame_end : position_r + END_W'(BEAT_BYTES) + END_W'(next_count_r);
  assign limit = (i_ip_end < available_end) ? i_ip_end : available_end;
  assign out_start = position_r + END_W'(shift);
  assign remaining = $signed({1'b0, limit}) - $signed({1'b0, out_start});
  assign in_payload = i_inspect && !done_r && position_r >= aligned_start;
  assign final_beat = remaining <= DIFF_W'(BEAT_BYTES);
  assign truncated = i_headers_cut || frame_end < i_ip_end;
  assign mac_error = mac_error_r || cur_mac_error_r;

  // Clamp the byte count of the output beat
  always_comb begin
    if (remaining <= 0) begin
      count = '0;
    end else if (remaining >= DIFF_W'(BEAT_BYTES)) begin
      count = COUNT_W'(BEAT_BYTES);
    end else begin
      count = COUNT_W'(remaining);
    end
  end

  // Decide what the beat produces
  always_comb begin
    kind = KIND_NONE;
    if (in_payload) begin
      if (final_beat && !cur_last_r) begin
        kind = KIND_HOLD;
      end else begin
        kind = KIND_DATA;
      end
    end else if (cur_last_r) begin
      kind = done_r ? KIND_RELEASE : KIND_EMPTY;
    end
  end

  // Track the packet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r  <= '0;
      mac_error_r <= 1'b0;
      done_r      <= 1'b0;
    end else if (fire) begin
      if (cur_last_r) begin
        position_r  <= '0;
        mac_error_r <= 1'b0;
        done_r      <= 1'b0;
      end else begin
        position_r  <= position_r + END_W'(BEAT_BYTES);
        mac_error_r <= mac_error;
        done_r      <= done_r || kind == KIND_HOLD;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
    end else if (advance) begin
      r1_valid_r <= fire && kind != KIND_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire) begin
      r1_kind_r <= kind;
      r1_pair_r <= {next_data_r, cur_data_r};
      r1_shift_r <= shift;
      r1_count_r <= count;
      r1_last_r <= cur_last_r;
      r1_mac_error_r <= mac_error;
      r1_truncated_r <= truncated;
    end
  end

  // Issue the end record at the last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_valid_r <= 1'b0;
    end else begin
      end_valid_r <= fire && cur_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire && cur_last_r) begin
      end_r.pkt_num   <= i_pkt_num;
      end_r.mac_error <= mac_error;
      end_r.truncated <= truncated;
    end
  end

  // Shift the pair and clear lanes past the count
  logic [2*DATA_W-1:0] shifted_pair;
  logic [  DATA_W-1:0] aligned;

  assign shifted_pair = r1_pair_r >> {r1_shift_r, 3'b000};

  always_comb begin
    for (int i = 0; i < BEAT_BYTES; i++) begin
      aligned[8*i+:8] = (COUNT_W'(i) < r1_count_r) ? shifted_pair[8*i+:8] : 8'h00;
    end
  end

  // Load the output or the held beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (advance) begin
      out_valid_r <= r1_valid_r && r1_kind_r != KIND_HOLD;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && r1_valid_r) begin
      case (r1_kind_r)
        KIND_HOLD: begin
          hold_data_r  <= aligned;
          hold_count_r <= r1_count_r;
        end
        KIND_RELEASE: begin
          out_r.data  <= hold_data_r;
          out_r.count <= hold_count_r;
        end
        KIND_EMPTY: begin
          out_r.data  <= '0;
          out_r.count <= '0;
        end
        default: begin
          out_r.data  <= aligned;
          out_r.count <= r1_count_r;
        end
      endcase
      out_r.last <= r1_last_r;
      out_r.mac_error <= r1_last_r && r1_mac_error_r;
      out_r.truncated <= r1_last_r && r1_truncated_r;
    end
  end

  assign o_payload_valid = out_valid_r;
  assign o_payload = out_r;
  assign o_end_valid = end_valid_r;
  assign o_end = end_r;

`ifndef SYNTHESIS
  a_payload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_payload_valid && !i_payload_ready |=> o_payload_valid && $stable(
      o_payload
  ));

  a_full_unless_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_payload_valid && !o_payload.last |-> o_payload.count == COUNT_W'(BEAT_BYTES));

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_valid_r |-> cur_valid_r);

  a_result_with_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_ready |-> i_result_valid);

  a_one_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire && kind == KIND_HOLD |-> !done_r);

  a_frame_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cur_valid_r && !cur_last_r |-> cur_count_r == COUNT_W'(BEAT_BYTES));
`endif

endmodule
