// Read slot invariants

module thr_flow_fill_inv
  import thr_pkg::*;
  import thr_flow_pkg::*;
#(
    parameter  int R_DEPTH   = 4,
    parameter  int Q_DEPTH   = 4,
    localparam int R_WIDTH   = $bits(r_beat_t),
    localparam int Q_WIDTH   = $bits(read_req_t),
    localparam int R_PTR_W   = $clog2(R_DEPTH),
    localparam int Q_PTR_W   = $clog2(Q_DEPTH),
    localparam int R_COUNT_W = $clog2(R_DEPTH + 1),
    localparam int Q_COUNT_W = $clog2(Q_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_checking,

    input logic [READ_SLOTS-1:0]                 i_slot_busy,
    input logic [READ_SLOTS-1:0][CACHE_ID_W-1:0] i_slot_entry,
    input logic [READ_SLOTS-1:0][    BEAT_W-1:0] i_slot_beat,
    input logic                                  i_ar_valid,
    input logic [  CTX_ID_W-1:0]                 i_ar_id,
    input logic [CTX_ADDR_W-1:0]                 i_ar_addr,

    input logic [  R_WIDTH-1:0] i_r_mem   [R_DEPTH],
    input logic [  R_PTR_W-1:0] i_r_rd_ptr,
    input logic [  R_PTR_W-1:0] i_r_wr_ptr,
    input logic [R_COUNT_W-1:0] i_r_count,
    input logic [  Q_WIDTH-1:0] i_q_mem   [Q_DEPTH],
    input logic [  Q_PTR_W-1:0] i_q_rd_ptr,
    input logic [  Q_PTR_W-1:0] i_q_wr_ptr,
    input logic [Q_COUNT_W-1:0] i_q_count,

    input logic [  READ_SLOTS-1:0]                 i_open,
    input logic [  READ_SLOTS-1:0][CACHE_ID_W-1:0] i_owner,
    input logic [  READ_SLOTS-1:0][    BEAT_W-1:0] i_sent,
    input logic [  READ_SLOTS-1:0][    BEAT_W-1:0] i_written,
    input logic                                    i_r_pending,
    input logic [    CTX_ID_W-1:0]                 i_r_id,
    input logic                                    i_request_pending,
    input logic [  CACHE_ID_W-1:0]                 i_request_entry,
    input logic [FLOW_INDEX_W-1:0]                 i_request_index
);

  logic [READ_SLOTS-1:0][R_COUNT_W-1:0] queued;
  logic                                 beats_ok;
  logic                                 requests_ok;
  logic [READ_SLOTS-1:0]                slot_ok;

  // Number each slot's buffered beats
  always_comb begin
    queued   = '0;
    beats_ok = 1'b1;
    for (int i = 0; i < R_DEPTH; i++) begin
      r_beat_t beat;
      int      number;
      beat = r_beat_t'(i_r_mem[R_PTR_W'(i_r_rd_ptr+R_PTR_W'(i))]);
      if (R_COUNT_W'(i) < i_r_count) begin
        number = int'(i_slot_beat[beat.id]) + int'(queued[beat.id]);
        if (beat.data != CTX_DATA_W'(beat.id) || beat.last != (number == CTX_BEATS - 1)) begin
          beats_ok = 1'b0;
        end
        queued[beat.id] = queued[beat.id] + 1'b1;
      end
    end
  end

  // Check queued request indices
  always_comb begin
    requests_ok = 1'b1;
    for (int i = 0; i < Q_DEPTH; i++) begin
      read_req_t request;
      request = read_req_t'(i_q_mem[Q_PTR_W'(i_q_rd_ptr+Q_PTR_W'(i))]);
      if (Q_COUNT_W'(i) < i_q_count && request.index[CACHE_ID_W-1:0] != request.entry) begin
        requests_ok = 1'b0;
      end
    end
  end

  // Match slots to the memory model
  always_comb begin
    for (int s = 0; s < READ_SLOTS; s++) begin
      logic issuing;
      int   taken;
      issuing = i_ar_valid && i_ar_id == CTX_ID_W'(s);
      taken   = int'(i_slot_beat[s]) + int'(queued[s]);
      if (!i_slot_busy[s] || issuing) begin
        slot_ok[s] = !i_open[s] && queued[s] == '0 && i_slot_beat[s] == '0 && i_sent[s] == '0
            && (i_slot_busy[s] || !issuing);
      end else if (i_open[s]) begin
        slot_ok[s] = taken < CTX_BEATS && i_sent[s] == BEAT_W'(taken)
            && i_owner[s] == i_slot_entry[s];
      end else begin
        slot_ok[s] = taken == CTX_BEATS && i_sent[s] == '0 && i_owner[s] == i_slot_entry[s];
      end
    end
  end

  // verilog_format: off
  for (genvar s = 0; s < READ_SLOTS; s++) begin : g_slot
    a_slot_state : assert property (@(posedge i_clk) !i_checking || slot_ok[s]);
    a_slot_written : assert property (@(posedge i_clk) !i_checking || i_written[s] == i_slot_beat[s]);
  end

  a_beats_numbered : assert property (@(posedge i_clk) !i_checking || beats_ok);
  a_beat_count : assert property (@(posedge i_clk) !i_checking || (i_r_count <= R_COUNT_W'(R_DEPTH) && i_r_wr_ptr == R_PTR_W'(i_r_rd_ptr + i_r_count)));
  a_held_beat_open : assert property (@(posedge i_clk) !i_checking || !i_r_pending || i_open[i_r_id]);
  a_requests_named : assert property (@(posedge i_clk) !i_checking || requests_ok);
  a_request_count : assert property (@(posedge i_clk) !i_checking || (i_q_count <= Q_COUNT_W'(Q_DEPTH) && i_q_wr_ptr == Q_PTR_W'(i_q_rd_ptr + i_q_count)));
  a_held_request_named : assert property (@(posedge i_clk) !i_checking || !i_request_pending || i_request_index[CACHE_ID_W-1:0] == i_request_entry);
  a_address_named : assert property (@(posedge i_clk) !i_checking || !i_ar_valid || i_ar_addr[$clog2(CTX_BYTES)+:CACHE_ID_W] == i_slot_entry[i_ar_id]);
  // verilog_format: on

endmodule

bind thr_flow_fill_check thr_flow_fill_inv u_inv (
    .i_clk            (i_clk),
    .i_checking       (checking),
    .i_slot_busy      (u_fill.slot_busy_r),
    .i_slot_entry     (u_fill.slot_entry_r),
    .i_slot_beat      (u_fill.slot_beat_r),
    .i_ar_valid       (u_fill.ar_valid_r),
    .i_ar_id          (u_fill.ar_id_r),
    .i_ar_addr        (u_fill.ar_addr_r),
    .i_r_mem          (u_fill.u_r_fifo.g_flops.mem_r),
    .i_r_rd_ptr       (u_fill.u_r_fifo.g_flops.rd_ptr_r),
    .i_r_wr_ptr       (u_fill.u_r_fifo.wr_ptr_r),
    .i_r_count        (u_fill.u_r_fifo.count_r),
    .i_q_mem          (u_fill.u_request_fifo.g_flops.mem_r),
    .i_q_rd_ptr       (u_fill.u_request_fifo.g_flops.rd_ptr_r),
    .i_q_wr_ptr       (u_fill.u_request_fifo.wr_ptr_r),
    .i_q_count        (u_fill.u_request_fifo.count_r),
    .i_open           (open_r),
    .i_owner          (owner_r),
    .i_sent           (sent_r),
    .i_written        (written_r),
    .i_r_pending      (r_pending_r),
    .i_r_id           (r_id_r),
    .i_request_pending(request_pending_r),
    .i_request_entry  (request_entry_r),
    .i_request_index  (request_index_r)
);
