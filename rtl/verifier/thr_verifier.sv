// Candidate queue and verifier lanes

module thr_verifier
  import thr_pkg::*;
  import thr_verifier_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                                  i_cand_valid,
    output logic                                  o_cand_ready,
    input  candidate_beat_t                       i_cand,
    output logic                                  o_verified_valid,
    input  logic                                  i_verified_ready,
    output verified_beat_t                        o_verified,
    output logic            [CONFIRM_COUNT_W-1:0] o_confirmed_count,

    input  logic                          i_table_req_valid,
    input  table_req_t                    i_table_req,
    output logic                          o_table_ack,
    output logic       [TABLE_DATA_W-1:0] o_table_rdata,
    output logic                          o_table_chain_error
);

  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int SEED_INDEX_W = $clog2(VERIFY_HASHES * H3_ROWS_PER_HASH);
  localparam int SIG_INDEX_W = $clog2(BUCKETS * BUCKET_ENTRIES);
  localparam int RECIPROCAL_SHIFT = SIG_INDEX_W + 3;
  localparam int RECIPROCAL = ((1 << RECIPROCAL_SHIFT) + BUCKET_ENTRIES - 1) / BUCKET_ENTRIES;
  localparam int PRODUCT_W = SIG_INDEX_W + RECIPROCAL_SHIFT;

  // Table commands
  logic                                                  is_disp;
  logic                                                  is_sig;
  logic                                                  is_link;
  logic                                                  owned;
  logic            [              1:0]                   class_offset;
  logic            [  SIG_INDEX_W-1:0]                   sig_index;
  logic            [    PRODUCT_W-1:0]                   sig_product;
  logic            [     BUCKET_W-1:0]                   sig_bucket;
  logic            [  SIG_INDEX_W-1:0]                   sig_first;
  logic            [       SLOT_W-1:0]                   sig_slot;
  lane_table_t                                           command;
  logic                                                  command_valid_r;
  lane_table_t                                           command_r;
  logic                                                  command_done_r;
  logic                                                  command_read_r;
  logic                                                  ack_r;
  logic            [ TABLE_DATA_W-1:0]                   rdata_r;
  logic            [        LANES-1:0][TABLE_DATA_W-1:0] lane_rdata;
  seed_set_t                                             seeds_r;
  logic                                                  seed_write;
  logic                                                  seed_hash;
  logic            [ SEED_INDEX_W-1:0]                   seed_row;

  // Queue and dispatch
  logic                                                  head_valid;
  candidate_beat_t                                       head;
  logic                                                  head_pop;
  logic            [QUEUE_COUNT_W-1:0]                   queue_count;
  logic            [        LANES-1:0]                   taken_r;
  logic            [        LANES-1:0]                   lane_valid;
  logic            [        LANES-1:0]                   lane_ready;
  lane_cand_t      [        LANES-1:0]                   lane_cand;
  logic            [        LANES-1:0]                   took;
  logic                                                  order_ready;
  order_t                                                order;
  logic                                                  beat_done;

  // Lane results
  logic            [        LANES-1:0]                   result_valid;
  logic            [        LANES-1:0]                   result_ready;
  lane_result_t    [        LANES-1:0]                   result;
  logic            [        LANES-1:0]                   chain_error;
  logic                                                  chain_error_r;

  // Decode commands for the verifier tables
  assign is_disp = i_table_req.table_id >= TABLE_DISP_BASE
                && i_table_req.table_id < TABLE_DISP_BASE + TABLE_ID_W'(BLOOM_CLASSES);
  assign is_sig = i_table_req.table_id >= TABLE_SIG_BASE
               && i_table_req.table_id < TABLE_SIG_BASE + TABLE_ID_W'(BLOOM_CLASSES);
  assign is_link = i_table_req.table_id >= TABLE_LINK_BASE
                && i_table_req.table_id < TABLE_LINK_BASE + TABLE_ID_W'(BLOOM_CLASSES);
  assign owned = i_table_req_valid && (is_disp || is_sig || is_link);

  always_comb begin
    class_offset = 2'(i_table_req.table_id - TABLE_DISP_BASE);
    if (is_sig) begin
      class_offset = 2'(i_table_req.table_id - TABLE_SIG_BASE);
    end else if (is_link) begin
      class_offset = 2'(i_table_req.table_id - TABLE_LINK_BASE);
    end
  end

  // Split a signature entry index into bucket and slot. The multiply by the
  // rounded-up reciprocal of BUCKET_ENTRIES gives the exact quotient for every
  // index below 2^SIG_INDEX_W while BUCKET_ENTRIES is at most 8.
  assign sig_index = i_table_req.index[SIG_INDEX_W-1:0];
  assign sig_product = PRODUCT_W'(sig_index) * PRODUCT_W'(RECIPROCAL);
  assign sig_bucket = sig_product[RECIPROCAL_SHIFT+:BUCKET_W];
  assign sig_first = SIG_INDEX_W'(sig_bucket) * SIG_INDEX_W'(BUCKET_ENTRIES);
  assign sig_slot = SLOT_W'(sig_index - sig_first);

  always_comb begin
    command = '0;
    command.write = i_table_req.write;
    command.read = !i_table_req.write;
    command.kind = is_sig ? KIND_SIG : (is_link ? KIND_LINK : KIND_DISP);
    command.bloom_class = class_offset;
    command.bank = i_table_req.bank;
    command.bucket = is_sig ? sig_bucket : i_table_req.index[BUCKET_W-1:0];
    command.slot = sig_slot;
    command.head.valid = i_table_req.data[0];
    command.head.length = i_table_req.data[7:1];
    command.head.string_id = i_table_req.data[16+:ID_FIELD_W];
    command.head.list.pointer = i_table_req.data[32*SIG_LIST_WORD+:RULE_LIST_W];
    command.head.list.count = i_table_req.data[32*SIG_LIST_WORD+16+:LIST_COUNT_W];
    command.head.bounds.lo = i_table_req.data[32*SIG_BOUNDS_WORD+:POS_W];
    command.head.bounds.hi = i_table_req.data[32*SIG_BOUNDS_WORD+16+:POS_W];
    command.bytes = i_table_req.data[32+:MAX_STRING*8];
    command.link.valid = i_table_req.data[31];
    command.link.next = i_table_req.data[BUCKET_W-1:0];
    command.disp = i_table_req.data[BUCKET_W-1:0];
  end

  // Run the command a cycle later while the lanes hold their RAM ports
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      command_valid_r <= 1'b0;
      command_done_r  <= 1'b0;
      command_read_r  <= 1'b0;
      ack_r           <= 1'b0;
      rdata_r         <= '0;
    end else begin
      command_valid_r <= owned;
      command_done_r  <= command_valid_r;
      command_read_r  <= command_done_r;
      ack_r           <= command_read_r;
      rdata_r         <= command_read_r ? lane_rdata[0] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (owned) begin
      command_r <= command;
    end
  end

  assign o_table_ack = ack_r;
  assign o_table_rdata = rdata_r;

  // Copy the seeds of hashes 0 and 1, which the matcher acknowledges
  assign seed_write = i_table_req_valid && i_table_req.write && i_table_req.table_id == TABLE_H3_SEED
                   && 32'(i_table_req.index) < VERIFY_HASHES * H3_ROWS_PER_HASH;
  assign seed_hash = 32'(i_table_req.index) >= H3_ROWS_PER_HASH;
  assign seed_row = seed_hash ? SEED_INDEX_W'(i_table_req.index) - SEED_INDEX_W'(H3_ROWS_PER_HASH)
                              : SEED_INDEX_W'(i_table_req.index);

  always_ff @(posedge i_clk) begin
    if (seed_write) begin
      seeds_r[i_table_req.bank][seed_hash][seed_row] <= i_table_req.data[BUCKET_W-1:0];
    end
  end

  // Candidate queue
  thr_verifier_queue #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(candidate_beat_t))
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cand_valid),
      .o_ready(o_cand_ready),
      .i_data (i_cand),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(queue_count)
  );

  // Hand each candidate of the head beat to its lane
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_valid[lane] = head_valid && !head.is_end && head.valid[lane] && !taken_r[lane];
      lane_cand[lane].bank = head.candidates[lane].gen[0];
      lane_cand[lane].bloom_class = head.candidates[lane].bloom_class;
      lane_cand[lane].start_pos = head.candidates[lane].start_pos;
      lane_cand[lane].valid_bytes = head.candidates[lane].valid_bytes;
      lane_cand[lane].bytes = head.candidates[lane].bytes;
    end
  end

  assign took = lane_valid & lane_ready;

  // Retire the beat once every lane took its candidate and its order entry fits
  assign beat_done = head.is_end || ((head.valid & ~(taken_r | took)) == '0);
  assign head_pop = head_valid && beat_done && (order_ready || (!head.is_end && head.valid == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
    end else if (head_pop) begin
      taken_r <= '0;
    end else begin
      taken_r <= taken_r | took;
    end
  end

  // Record the bank of the packet, taken from its lowest valid candidate
  always_comb begin
    order.is_end  = head.is_end;
    order.bank    = 1'b0;
    order.pkt_num = head.pkt_num;
    order.lanes   = head.is_end ? '0 : head.valid;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (head.valid[lane]) begin
        order.bank = head.candidates[lane].gen[0];
      end
    end
  end

  // Lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    thr_verifier_lane u_lane (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_cand_valid  (lane_valid[lane]),
        .o_cand_ready  (lane_ready[lane]),
        .i_cand        (lane_cand[lane]),
        .i_seeds       (seeds_r),
        .o_result_valid(result_valid[lane]),
        .i_result_ready(result_ready[lane]),
        .o_result      (result[lane]),
        .o_chain_error (chain_error[lane]),
        .i_table_valid (command_valid_r),
        .i_table       (command_r),
        .o_table_rdata (lane_rdata[lane])
    );
  end

  // Merge
  thr_verifier_merge u_merge (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_order_valid   (head_pop && (head.is_end || head.valid != '0)),
      .o_order_ready   (order_ready),
      .i_order         (order),
      .i_result_valid  (result_valid),
      .o_result_ready  (result_ready),
      .i_result        (result),
      .o_verified_valid(o_verified_valid),
      .i_verified_ready(i_verified_ready),
      .o_verified      (o_verified)
  );

  // Chain error pulse
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_error_r <= 1'b0;
    end else begin
      chain_error_r <= |chain_error;
    end
  end

  assign o_table_chain_error = chain_error_r;

  logic unused_inputs;
  assign unused_inputs = ^{
    queue_count,
    lane_rdata[LANES-1:1],
    head.candidates,
    sig_product[PRODUCT_W-1:RECIPROCAL_SHIFT+BUCKET_W],
    sig_product[RECIPROCAL_SHIFT-1:0]
  };

  // Count confirmed strings as they leave
  logic [CONFIRM_COUNT_W-1:0] confirmed_count_nxt;
  logic [CONFIRM_COUNT_W-1:0] confirmed_count_r;

  always_comb begin
    confirmed_count_nxt = '0;
    if (o_verified_valid && i_verified_ready && !o_verified.is_end) begin
      confirmed_count_nxt = CONFIRM_COUNT_W'($countones(o_verified.valid));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      confirmed_count_r <= '0;
    end else begin
      confirmed_count_r <= confirmed_count_nxt;
    end
  end

  assign o_confirmed_count = confirmed_count_r;

  // verilog_format: off
`ifndef SYNTHESIS
  logic [LANES-1:0] lane_bank;

  // Collect the bank of every candidate of the head beat
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_bank[lane] = lane_cand[lane].bank;
    end
  end

  a_ack_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    owned |-> ##4 o_table_ack);

  a_ack_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_table_ack |-> o_table_rdata == '0);

  a_command_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    owned |=> !i_table_req_valid [*4]);

  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    owned |-> 32'(i_table_req.index) < table_depth(i_table_req.table_id));

  a_sig_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    owned && is_sig |-> 32'(sig_bucket) * BUCKET_ENTRIES + 32'(sig_slot) == 32'(i_table_req.index));

  a_taken_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (taken_r & ~head.valid) == '0 && (taken_r == '0 || head_valid));

  a_end_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid && head.is_end |-> head.valid == '0);

  a_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_pop && !head.is_end |-> (lane_bank & head.valid) == '0
    || (lane_bank & head.valid) == head.valid);
`endif
  // verilog_format: on

endmodule
