// Matcher tail restore and write-back

module thr_matcher_tail
  import thr_pkg::*;
  import thr_matcher_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_desc_valid,
    output logic       o_desc_ready,
    input  flow_desc_t i_desc,

    output logic                         o_tail_read_valid,
    input  logic                         i_tail_read_ready,
    output logic        [CACHE_ID_W-1:0] o_tail_read_entry,
    input  logic                         i_tail_rsp_valid,
    input  tail_rec_t                    i_tail_rsp,
    output logic                         o_tail_write_valid,
    input  logic                         i_tail_write_ready,
    output tail_write_t                  o_tail_write,

    output logic      o_restored_valid,
    output restored_t o_restored,
    input  logic      i_take,

    input  logic              i_alloc,
    input  slot_t             i_alloc_slot,
    output logic              o_alloc_ready,
    output logic  [SEQ_W-1:0] o_alloc_seq,

    input  logic                 i_vec_write,
    input  logic [    SEQ_W-1:0] i_vec_write_seq,
    input  logic [HIT_VEC_W-1:0] i_vec_write_vec,
    input  logic [    SEQ_W-1:0] i_vec_read_seq,
    output logic [HIT_VEC_W-1:0] o_vec_read_vec
);

  localparam int QUEUE_PTR_W = DESC_QUEUE_W + 1;

  flow_desc_t                    queue_r      [DESC_QUEUE];
  logic       [  DESC_QUEUE-1:0] sent_r;
  logic       [  DESC_QUEUE-1:0] answered_r;
  logic       [  DESC_QUEUE-1:0] snooped_r;
  tail_rec_t                     rsp_r        [DESC_QUEUE];
  logic       [ QUEUE_PTR_W-1:0] push_ptr_r;
  logic       [ QUEUE_PTR_W-1:0] head_ptr_r;
  logic       [ QUEUE_PTR_W-1:0] scan_ptr_r;
  logic       [DESC_QUEUE_W-1:0] order_r      [DESC_QUEUE];
  logic       [ QUEUE_PTR_W-1:0] order_push_r;
  logic       [ QUEUE_PTR_W-1:0] order_pop_r;

  logic       [DESC_QUEUE_W-1:0] push_index;
  logic       [DESC_QUEUE_W-1:0] head_index;
  logic       [DESC_QUEUE_W-1:0] scan_index;
  logic       [DESC_QUEUE_W-1:0] rsp_index;
  logic                          desc_push;
  logic                          head_valid;
  flow_desc_t                    head;
  logic                          scan_valid;
  logic                          scan_step;
  logic                          read_fire;

  slot_t                         slots_r      [     SLOTS];
  logic       [       SLOTS-1:0] vec_ready_r;
  logic       [   HIT_VEC_W-1:0] ring_r       [      RING];
  logic       [       SEQ_W-1:0] alloc_seq_r;
  logic       [       SEQ_W-1:0] head_seq_r;
  logic       [       SEQ_W-1:0] occupied;
  logic       [      SLOT_W-1:0] head_slot;

  logic                          slot_hit;
  logic       [       SEQ_W-1:0] hit_seq;
  slot_t                         hit_slot;
  logic                          write_fire;
  logic                          tail_written;

  // Queue descriptors until the feed stage takes them
  assign push_index = push_ptr_r[DESC_QUEUE_W-1:0];
  assign head_index = head_ptr_r[DESC_QUEUE_W-1:0];
  assign scan_index = scan_ptr_r[DESC_QUEUE_W-1:0];
  assign rsp_index = order_r[order_pop_r[DESC_QUEUE_W-1:0]];
  assign o_desc_ready = QUEUE_PTR_W'(push_ptr_r - head_ptr_r) != QUEUE_PTR_W'(DESC_QUEUE);
  assign desc_push = i_desc_valid && o_desc_ready;
  assign head_valid = head_ptr_r != push_ptr_r;
  assign head = queue_r[head_index];

  always_ff @(posedge i_clk) begin
    if (desc_push) begin
      queue_r[push_index] <= i_desc;
    end
  end

  // Read ahead for every carrying descriptor in queue order
  assign scan_valid = scan_ptr_r != push_ptr_r;
  assign o_tail_read_valid = scan_valid && queue_r[scan_index].carry;
  assign o_tail_read_entry = queue_r[scan_index].entry;
  assign read_fire = o_tail_read_valid && i_tail_read_ready;
  assign scan_step = scan_valid && (!queue_r[scan_index].carry || i_tail_read_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_ptr_r   <= '0;
      head_ptr_r   <= '0;
      scan_ptr_r   <= '0;
      order_push_r <= '0;
      order_pop_r  <= '0;
    end else begin
      push_ptr_r   <= push_ptr_r + QUEUE_PTR_W'(desc_push);
      head_ptr_r   <= head_ptr_r + QUEUE_PTR_W'(i_take);
      scan_ptr_r   <= scan_ptr_r + QUEUE_PTR_W'(scan_step);
      order_push_r <= order_push_r + QUEUE_PTR_W'(read_fire);
      order_pop_r  <= order_pop_r + QUEUE_PTR_W'(i_tail_rsp_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_fire) begin
      order_r[order_push_r[DESC_QUEUE_W-1:0]] <= scan_index;
    end
  end

  // Hold each response until the descriptor is restored. A tail write that
  // is sent in or after the cycle of the read is missing from the response,
  // so the write replaces it and the response is dropped when it arrives.
  assign write_fire   = o_tail_write_valid && i_tail_write_ready;
  assign tail_written = write_fire && o_tail_write.write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r     <= '0;
      answered_r <= '0;
      snooped_r  <= '0;
    end else begin
      for (int i = 0; i < DESC_QUEUE; i++) begin
        logic reading;
        reading = read_fire && scan_index == DESC_QUEUE_W'(i);
        if (reading) begin
          sent_r[i] <= 1'b1;
        end
        if (tail_written && (sent_r[i] || reading) && o_tail_write.entry == queue_r[i].entry) begin
          snooped_r[i] <= 1'b1;
        end
        if (i_tail_rsp_valid && rsp_index == DESC_QUEUE_W'(i)) begin
          answered_r[i] <= 1'b1;
        end
        if (desc_push && push_index == DESC_QUEUE_W'(i)) begin
          sent_r[i]     <= 1'b0;
          answered_r[i] <= 1'b0;
          snooped_r[i]  <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DESC_QUEUE; i++) begin
      logic reading;
      reading = read_fire && scan_index == DESC_QUEUE_W'(i);
      if (tail_written && (sent_r[i] || reading) && o_tail_write.entry == queue_r[i].entry) begin
        rsp_r[i] <= o_tail_write.tail;
      end else if (i_tail_rsp_valid && rsp_index == DESC_QUEUE_W'(i) && !snooped_r[i]) begin
        rsp_r[i] <= i_tail_rsp;
      end
    end
  end

  // Find the youngest pending tail write of the entry
  assign occupied = alloc_seq_r - head_seq_r;

  always_comb begin
    logic [SEQ_W-1:0] seq;
    slot_hit = 1'b0;
    hit_seq  = '0;
    for (int age = 0; age < SLOTS; age++) begin
      seq = head_seq_r + SEQ_W'(age);
      if (SEQ_W'(age) < occupied && slots_r[seq[SLOT_W-1:0]].write
          && slots_r[seq[SLOT_W-1:0]].entry == head.entry) begin
        slot_hit = 1'b1;
        hit_seq  = seq;
      end
    end
    hit_slot = slots_r[hit_seq[SLOT_W-1:0]];
  end

  // Present the restored tail, bytes outside the valid length cleared
  always_comb begin
    logic [TAIL_W-1:0] tail;
    logic [ GEN_W-1:0] vec_gen;
    o_restored_valid       = head_valid && (!head.carry || answered_r[head_index]);
    o_restored             = '0;
    o_restored.pkt_num     = head.pkt_num;
    o_restored.gen         = head.gen;
    o_restored.parse_flags = head.parse_flags;
    o_restored.flow_flags  = head.flow_flags;
    o_restored.has_context = head.has_context;
    o_restored.entry       = head.entry;
    o_restored.carry       = head.carry;
    o_restored.advance     = head.advance;
    tail                   = rsp_r[head_index].tail;
    vec_gen                = rsp_r[head_index].vec_gen;
    o_restored.tail_len    = rsp_r[head_index].tail_len;
    o_restored.vec         = rsp_r[head_index].hit_vec;
    if (slot_hit) begin
      tail                     = hit_slot.tail;
      vec_gen                  = hit_slot.gen;
      o_restored.tail_len      = hit_slot.tail_len;
      o_restored.vec           = '0;
      o_restored.vec_from_slot = 1'b1;
      o_restored.vec_seq       = hit_seq;
    end
    for (int i = 0; i < TAIL_BYTES; i++) begin
      if (32'(i) < 32'(TAIL_BYTES) - 32'(o_restored.tail_len)) begin
        tail[8*i+:8] = 8'h00;
      end
    end
    o_restored.tail    = tail;
    o_restored.rebuild = vec_gen != head.gen;
    if (!head.carry) begin
      o_restored.tail          = '0;
      o_restored.tail_len      = '0;
      o_restored.vec           = '0;
      o_restored.vec_from_slot = 1'b0;
      o_restored.rebuild       = 1'b0;
    end
  end

  // Claim slots in order and free them as the writes are taken
  assign o_alloc_ready = occupied != SEQ_W'(SLOTS);
  assign o_alloc_seq   = alloc_seq_r;
  assign head_slot     = head_seq_r[SLOT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_seq_r <= '0;
      head_seq_r  <= '0;
      vec_ready_r <= '0;
    end else begin
      if (i_alloc) begin
        alloc_seq_r                          <= alloc_seq_r + 1'b1;
        vec_ready_r[alloc_seq_r[SLOT_W-1:0]] <= 1'b0;
      end
      if (i_vec_write) begin
        vec_ready_r[i_vec_write_seq[SLOT_W-1:0]] <= 1'b1;
      end
      if (write_fire) begin
        head_seq_r <= head_seq_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      slots_r[alloc_seq_r[SLOT_W-1:0]] <= i_alloc_slot;
    end
    if (i_vec_write) begin
      ring_r[i_vec_write_seq] <= i_vec_write_vec;
    end
  end

  assign o_vec_read_vec = ring_r[i_vec_read_seq];

  // Release the oldest slot once its vector is known
  always_comb begin
    o_tail_write_valid         = occupied != '0 && vec_ready_r[head_slot];
    o_tail_write.write         = slots_r[head_slot].write;
    o_tail_write.entry         = slots_r[head_slot].entry;
    o_tail_write.tail.vec_gen  = slots_r[head_slot].gen;
    o_tail_write.tail.hit_vec  = ring_r[head_seq_r];
    o_tail_write.tail.tail_len = slots_r[head_slot].tail_len;
    o_tail_write.tail.tail     = slots_r[head_slot].tail;
  end

  // Fields the restore stage does not need
  logic unused_fields;
  assign unused_fields = ^{head.inspect, hit_slot.entry, hit_slot.write};

  // verilog_format: off
`ifndef SYNTHESIS
  localparam int SHADOW = 32;
  localparam int SHADOW_W = $clog2(SHADOW);

  logic [PKT_NUM_W-1:0] shadow_r[SHADOW];
  logic [SHADOW_W:0] shadow_push_r;
  logic [SHADOW_W:0] shadow_pop_r;
  logic [PKT_NUM_W-1:0] slot_pkt_r[SLOTS];
  logic [PKT_NUM_W-1:0] taken_pkt_r;
  logic taken_open_r;
  logic [PKT_NUM_W-1:0] alloc_pkt;
  logic context_push;

  // Follow every context packet from its descriptor to its release
  assign context_push = desc_push && i_desc.has_context;
  assign alloc_pkt = i_take ? head.pkt_num : taken_pkt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_push_r <= '0;
      shadow_pop_r  <= '0;
      taken_open_r  <= 1'b0;
    end else begin
      shadow_push_r <= shadow_push_r + (SHADOW_W + 1)'(context_push);
      shadow_pop_r  <= shadow_pop_r + (SHADOW_W + 1)'(write_fire);
      if (i_take) begin
        taken_open_r <= head.has_context && !i_alloc;
      end else if (i_alloc) begin
        taken_open_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (context_push) begin
      shadow_r[shadow_push_r[SHADOW_W-1:0]] <= i_desc.pkt_num;
    end
    if (i_take) begin
      taken_pkt_r <= head.pkt_num;
    end
    if (i_alloc) begin
      slot_pkt_r[alloc_seq_r[SLOT_W-1:0]] <= alloc_pkt;
    end
  end

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_desc_valid && !o_desc_ready |=> i_desc_valid && $stable(i_desc));

  a_desc_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_desc_valid && (i_desc.carry || i_desc.advance) |-> i_desc.has_context);

  a_read_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tail_read_valid && !i_tail_read_ready |=> o_tail_read_valid
        && $stable(o_tail_read_entry));

  a_write_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tail_write_valid && !i_tail_write_ready |=> o_tail_write_valid && $stable(o_tail_write));

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tail_rsp_valid |-> order_pop_r != order_push_r);

  a_scan_in_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    QUEUE_PTR_W'(scan_ptr_r - head_ptr_r) <= QUEUE_PTR_W'(push_ptr_r - head_ptr_r));

  a_take_restored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_restored_valid);

  a_take_read_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take && head.carry |-> sent_r[head_index] && answered_r[head_index]);

  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_alloc_ready);

  a_alloc_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> taken_open_r || (i_take && head.has_context));

  a_alloc_before_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> !taken_open_r);

  a_release_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_fire |-> shadow_pop_r != shadow_push_r);

  a_release_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_fire |-> slot_pkt_r[head_slot] == shadow_r[shadow_pop_r[SHADOW_W-1:0]]);

  a_release_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (SHADOW_W + 1)'(shadow_push_r - shadow_pop_r) <= (SHADOW_W + 1)'(DESC_QUEUE + SLOTS + 1));

  a_vector_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_vec_write |-> !vec_ready_r[i_vec_write_seq[SLOT_W-1:0]]
        && SEQ_W'(i_vec_write_seq - head_seq_r) < occupied);
`endif
  // verilog_format: on

endmodule
