// Window matcher

module thr_matcher
  import thr_pkg::*;
  import thr_matcher_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic          i_desc_valid,
    output logic          o_desc_ready,
    input  flow_desc_t    i_desc,
    input  logic          i_payload_valid,
    output logic          o_payload_ready,
    input  payload_beat_t i_payload,

    output logic                         o_tail_read_valid,
    input  logic                         i_tail_read_ready,
    output logic        [CACHE_ID_W-1:0] o_tail_read_entry,
    input  logic                         i_tail_rsp_valid,
    input  tail_rec_t                    i_tail_rsp,
    output logic                         o_tail_write_valid,
    input  logic                         i_tail_write_ready,
    output tail_write_t                  o_tail_write,

    output logic                                      o_short_valid,
    input  logic                                      i_short_ready,
    output short_beat_t                               o_short,
    output logic                                      o_cand_valid,
    input  logic                                      i_cand_ready,
    output candidate_beat_t                           o_cand,
    output cand_count_t                               o_cand_count,
    output logic            [SHORT_EVENT_COUNT_W-1:0] o_short_count,

    input  logic                          i_table_req_valid,
    input  table_req_t                    i_table_req,
    output logic                          o_table_ack,
    output logic       [TABLE_DATA_W-1:0] o_table_rdata
);

  localparam int TAIL_QUEUE = 16;

  logic                           advance;
  logic                           short_accept;
  logic                           build_accept;

  logic                           restored_valid;
  restored_t                      restored;
  logic                           take;
  logic                           alloc;
  slot_t                          alloc_slot;
  logic                           alloc_ready;
  logic        [       SEQ_W-1:0] alloc_seq;
  logic                           ring_read_valid;
  logic        [       SEQ_W-1:0] ring_read_seq;
  logic        [   HIT_VEC_W-1:0] ring_read_vec;
  logic                           ring_write;
  logic        [       SEQ_W-1:0] ring_write_seq;
  logic        [   HIT_VEC_W-1:0] ring_write_vec;

  logic                           tail_push;
  logic        [      TAIL_W-1:0] tail_push_data;
  logic                           tail_push_ready;
  logic                           tail_head_valid;
  logic        [      TAIL_W-1:0] tail_head;
  logic                           tail_pop;
  logic        [             4:0] tail_count;

  logic                           work_valid;
  work_beat_t                     work;
  logic                           hashed_valid;
  hash_beat_t                     hashed;
  logic                           hit_valid;
  hit_beat_t                      hit;
  logic                           build_valid;
  build_beat_t                    build;

  logic                           table_valid_r;
  table_cmd_t                     table_cmd_r;

  logic                           hash_ack;
  logic        [TABLE_DATA_W-1:0] hash_rdata;
  logic                           bloom_ack;
  logic        [TABLE_DATA_W-1:0] bloom_rdata;
  logic                           short_ack;
  logic        [TABLE_DATA_W-1:0] short_rdata;

  // Move the whole pipeline together
  assign advance = short_accept && (!build_valid || build_accept);

  // Register the table command at the input. The table units take their own
  // copies from here, so no flop drives a whole table's write logic.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_valid_r <= 1'b0;
    end else begin
      table_valid_r <= i_table_req_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_table_req_valid) begin
      table_cmd_r.write    <= i_table_req.write;
      table_cmd_r.bank     <= i_table_req.bank;
      table_cmd_r.table_id <= i_table_req.table_id;
      table_cmd_r.index    <= i_table_req.index;
      table_cmd_r.data     <= i_table_req.data[TABLE_CMD_DATA_W-1:0];
    end
  end

  // Restore tails and write them back
  thr_matcher_tail u_tail (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_desc_valid      (i_desc_valid),
      .o_desc_ready      (o_desc_ready),
      .i_desc            (i_desc),
      .o_tail_read_valid (o_tail_read_valid),
      .i_tail_read_ready (i_tail_read_ready),
      .o_tail_read_entry (o_tail_read_entry),
      .i_tail_rsp_valid  (i_tail_rsp_valid),
      .i_tail_rsp        (i_tail_rsp),
      .o_tail_write_valid(o_tail_write_valid),
      .i_tail_write_ready(i_tail_write_ready),
      .o_tail_write      (o_tail_write),
      .o_restored_valid  (restored_valid),
      .o_restored        (restored),
      .i_take            (take),
      .i_alloc           (alloc),
      .i_alloc_slot      (alloc_slot),
      .o_alloc_ready     (alloc_ready),
      .o_alloc_seq       (alloc_seq),
      .i_vec_write       (ring_write),
      .i_vec_write_seq   (ring_write_seq),
      .i_vec_write_vec   (ring_write_vec),
      .i_vec_read_seq    (ring_read_seq),
      .o_vec_read_vec    (ring_read_vec)
  );

  // Lay out tail and payload beats
  thr_matcher_feed u_feed (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_advance        (advance),
      .i_restored_valid (restored_valid),
      .i_restored       (restored),
      .o_take           (take),
      .i_payload_valid  (i_payload_valid),
      .o_payload_ready  (o_payload_ready),
      .i_payload        (i_payload),
      .o_alloc          (alloc),
      .o_alloc_slot     (alloc_slot),
      .i_alloc_ready    (alloc_ready),
      .i_alloc_seq      (alloc_seq),
      .o_tail_push      (tail_push),
      .o_tail_push_data (tail_push_data),
      .i_tail_push_ready(tail_push_ready),
      .o_beat_valid     (work_valid),
      .o_beat           (work)
  );

  // Carry each packet's tail bytes to the builder
  thr_fifo #(
      .DEPTH(TAIL_QUEUE),
      .WIDTH(TAIL_W)
  ) u_tail_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(tail_push),
      .o_ready(tail_push_ready),
      .i_data (tail_push_data),
      .o_valid(tail_head_valid),
      .i_ready(tail_pop),
      .o_data (tail_head),
      .o_count(tail_count)
  );

  // Compare short strings
  thr_matcher_short u_short (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_advance        (advance),
      .o_accept         (short_accept),
      .i_beat_valid     (work_valid),
      .i_beat           (work),
      .o_short_valid    (o_short_valid),
      .i_short_ready    (i_short_ready),
      .o_short          (o_short),
      .i_table_req_valid(table_valid_r),
      .i_table_req      (table_cmd_r),
      .o_table_ack      (short_ack),
      .o_table_rdata    (short_rdata)
  );

  // Hash every window
  thr_matcher_hash u_hash (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_advance        (advance),
      .i_beat_valid     (work_valid),
      .i_beat           (work),
      .o_beat_valid     (hashed_valid),
      .o_beat           (hashed),
      .i_table_req_valid(table_valid_r),
      .i_table_req      (table_cmd_r),
      .o_table_ack      (hash_ack),
      .o_table_rdata    (hash_rdata)
  );

  // Look the hashes up
  thr_matcher_bloom u_bloom (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_advance        (advance),
      .i_beat_valid     (hashed_valid),
      .i_beat           (hashed),
      .o_beat_valid     (hit_valid),
      .o_beat           (hit),
      .i_table_req_valid(table_valid_r),
      .i_table_req      (table_cmd_r),
      .o_table_ack      (bloom_ack),
      .o_table_rdata    (bloom_rdata)
  );

  // Track the tail hit vector
  thr_matcher_vector u_vector (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_advance            (advance),
      .i_beat_valid         (hit_valid),
      .i_beat               (hit),
      .o_ring_read_seq_valid(ring_read_valid),
      .o_ring_read_seq      (ring_read_seq),
      .i_ring_read_vec      (ring_read_vec),
      .o_ring_write         (ring_write),
      .o_ring_write_seq     (ring_write_seq),
      .o_ring_write_vec     (ring_write_vec),
      .o_beat_valid         (build_valid),
      .o_beat               (build)
  );

  // Turn hits into candidates
  thr_matcher_builder u_builder (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(build_valid && advance),
      .o_accept    (build_accept),
      .i_beat      (build),
      .i_tail      (tail_head),
      .o_tail_pop  (tail_pop),
      .o_cand_valid(o_cand_valid),
      .i_cand_ready(i_cand_ready),
      .o_cand      (o_cand)
  );

  // Merge table answers
  assign o_table_ack   = hash_ack || bloom_ack || short_ack;
  assign o_table_rdata = hash_rdata | bloom_rdata | short_rdata;

  // Add the valid bits in pairs, a level at a time, so the count is a balanced tree
  function automatic logic [SHORT_EVENT_COUNT_W-1:0] count_events(
      input logic [SHORT_EVENTS_PER_BEAT-1:0] valid);
    logic [SHORT_EVENTS_PER_BEAT-1:0][SHORT_EVENT_COUNT_W-1:0] partial;
    for (int i = 0; i < SHORT_EVENTS_PER_BEAT; i++) begin
      partial[i] = SHORT_EVENT_COUNT_W'(valid[i]);
    end
    for (int span = 1; span < SHORT_EVENTS_PER_BEAT; span = 2 * span) begin
      for (int i = 0; i + span < SHORT_EVENTS_PER_BEAT; i += 2 * span) begin
        partial[i] = partial[i] + partial[i+span];
      end
    end
    return partial[0];
  endfunction

  // Count candidates and short events as they leave
  cand_count_t                           cand_count_nxt;
  cand_count_t                           cand_count_r;
  logic        [SHORT_EVENT_COUNT_W-1:0] short_count_nxt;
  logic        [SHORT_EVENT_COUNT_W-1:0] short_count_r;

  always_comb begin
    cand_count_nxt = '0;
    if (o_cand_valid && i_cand_ready && !o_cand.is_end) begin
      for (int bloom_class = 0; bloom_class < BLOOM_CLASSES; bloom_class++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (o_cand.valid[lane] && o_cand.candidates[lane].bloom_class == 2'(bloom_class)) begin
            cand_count_nxt[bloom_class] = cand_count_nxt[bloom_class] + 1'b1;
          end
        end
      end
    end
    short_count_nxt = '0;
    if (o_short_valid && i_short_ready) begin
      short_count_nxt = count_events(o_short.valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_count_r  <= '0;
      short_count_r <= '0;
    end else begin
      cand_count_r  <= cand_count_nxt;
      short_count_r <= short_count_nxt;
    end
  end

  assign o_cand_count  = cand_count_r;
  assign o_short_count = short_count_r;

  // Signals read only by the assertions
  logic unused_inputs;
  assign unused_inputs = ^{ring_read_valid, tail_count};

  // Table data beyond the widest matcher entry
  logic unused_table_data;
  assign unused_table_data = ^i_table_req.data[TABLE_DATA_W-1:TABLE_CMD_DATA_W];

  // verilog_format: off
`ifndef SYNTHESIS
  logic [15:0] packets_in_r;
  logic [15:0] short_ends_r;
  logic [15:0] cand_ends_r;

  // Count packets in and end markers out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      packets_in_r <= '0;
      short_ends_r <= '0;
      cand_ends_r  <= '0;
    end else begin
      packets_in_r <= packets_in_r + 16'(o_payload_ready && i_payload_valid && i_payload.last);
      short_ends_r <= short_ends_r + 16'(o_short_valid && i_short_ready && o_short.is_end);
      cand_ends_r  <= cand_ends_r + 16'(o_cand_valid && i_cand_ready && o_cand.is_end);
    end
  end

  a_tail_head_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_pop |-> tail_head_valid);

  a_short_ends_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    16'(packets_in_r - short_ends_r) <= 16'd64);

  a_cand_ends_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) packets_in_r - cand_ends_r < 16'd64);

  a_ring_read_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ring_read_valid |-> SEQ_W'(alloc_seq - ring_read_seq) != '0);
`endif
  // verilog_format: on

endmodule
