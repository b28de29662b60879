// Verifier lane

module thr_verifier_lane
  import thr_pkg::*;
  import thr_verifier_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_cand_valid,
    output logic       o_cand_ready,
    input  lane_cand_t i_cand,
    input  seed_set_t  i_seeds,

    output logic         o_result_valid,
    input  logic         i_result_ready,
    output lane_result_t o_result,
    output logic         o_chain_error,

    input  logic                           i_table_valid,
    input  lane_table_t                    i_table,
    output logic        [TABLE_DATA_W-1:0] o_table_rdata
);

  localparam int TABLE_DEPTH = BLOOM_CLASSES * BANKS * BUCKETS;
  localparam int TABLE_ADDR_W = $clog2(TABLE_DEPTH);

  typedef struct packed {
    lane_cand_t          cand;
    logic [BUCKET_W-1:0] bucket;
  } walk_t;

  // Front stages
  logic                                                advance;
  logic                                                hash_valid;
  lane_cand_t                                          hash_cand;
  logic         [      BUCKET_W-1:0]                   hash0;
  logic         [      BUCKET_W-1:0]                   hash1;
  logic                                                disp_table;
  logic                                                disp_enable;
  logic         [  TABLE_ADDR_W-1:0]                   disp_addr;
  logic         [      BUCKET_W-1:0]                   disp_q;
  logic                                                first_valid_r;
  lane_cand_t                                          first_cand_r;
  logic         [      BUCKET_W-1:0]                   first_hash0_r;
  logic                                                first_fresh_r;
  logic         [      BUCKET_W-1:0]                   first_bucket_r;
  logic         [      BUCKET_W-1:0]                   first_bucket;

  // Buffer in front of the walk
  logic                                                skid_ready;
  logic                                                skid_valid;
  walk_t                                               skid_data;
  walk_t                                               skid_in;
  logic                                                skid_take;

  // Walk stage
  logic                                                walk_valid_r;
  lane_cand_t                                          walk_cand_r;
  logic         [      BUCKET_W-1:0]                   walk_bucket_r;
  logic         [        STEP_W-1:0]                   walk_step_r;
  link_t                                               link_q;
  logic                                                link_fresh_r;
  link_t                                               link_saved_r;
  link_t                                               link_now;
  logic                                                credit_ok;
  logic                                                issue;
  logic                                                chain_more;
  logic                                                walk_on;
  logic                                                walk_free;
  logic                                                link_read;
  logic         [  TABLE_ADDR_W-1:0]                   link_addr;
  logic                                                link_table;
  logic                                                link_enable;
  logic         [  TABLE_ADDR_W-1:0]                   link_ram_addr;

  // Results
  logic                                                cmp_valid;
  lane_result_t                                        cmp_result;
  logic                                                result_ready;
  logic         [RESULT_COUNT_W-1:0]                   result_count;
  logic         [RESULT_COUNT_W-1:0]                   reserved_r;
  logic                                                result_pop;
  entry_head_t  [BUCKET_ENTRIES-1:0]                   heads;
  logic         [BUCKET_ENTRIES-1:0][MAX_STRING*8-1:0] bytes;

  // Table reads
  logic                                                table_read_r;
  logic                                                table_done_r;
  table_kind_e                                         table_kind_r;
  logic         [        SLOT_W-1:0]                   table_slot_r;
  logic         [              31:0]                   table_word;
  logic         [              31:0]                   table_word_r;

  // Hold the front while the buffer is full or a table command runs
  assign advance      = skid_ready && !i_table_valid;
  assign o_cand_ready = advance;

  thr_verifier_hash u_hash (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_advance(advance),
      .i_valid  (i_cand_valid),
      .i_cand   (i_cand),
      .i_seeds  (i_seeds),
      .o_valid  (hash_valid),
      .o_cand   (hash_cand),
      .o_hash0  (hash0),
      .o_hash1  (hash1)
  );

  // Displacement tables of every class and bank in one RAM, because a lane
  // reads one class per cycle
  assign disp_table = i_table_valid && i_table.kind == KIND_DISP;
  assign disp_enable = (disp_table && (i_table.write || i_table.read)) || (advance && hash_valid);
  assign disp_addr = disp_table ? {i_table.bloom_class, i_table.bank, i_table.bucket}
                                : {hash_cand.bloom_class, hash_cand.bank, hash1};

  thr_ram_1p #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(BUCKET_W)
  ) u_disp (
      .i_clk  (i_clk),
      .i_en   (disp_enable),
      .i_write(disp_table && i_table.write),
      .i_addr (disp_addr),
      .i_wdata(i_table.disp),
      .o_rdata(disp_q)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_valid_r <= 1'b0;
      first_fresh_r <= 1'b0;
    end else begin
      first_fresh_r <= advance && hash_valid;
      if (advance) begin
        first_valid_r <= hash_valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      first_cand_r  <= hash_cand;
      first_hash0_r <= hash0;
    end
  end

  // Take the bucket the cycle the displacement arrives, because a table read can reuse the port
  assign first_bucket = first_fresh_r ? first_hash0_r ^ disp_q : first_bucket_r;

  always_ff @(posedge i_clk) begin
    first_bucket_r <= first_bucket;
  end

  assign skid_in.cand   = first_cand_r;
  assign skid_in.bucket = first_bucket;

  thr_skid #(
      .WIDTH($bits(walk_t))
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(advance && first_valid_r),
      .o_ready(skid_ready),
      .i_data (skid_in),
      .o_valid(skid_valid),
      .i_ready(skid_take),
      .o_data (skid_data)
  );

  // The linked bucket is read the cycle after its parent, before the compare
  // knows whether the parent held the window. The compare drops the results of
  // reads that went past a bucket without it.
  assign link_now = link_fresh_r ? link_q : link_saved_r;
  assign credit_ok = reserved_r != RESULT_COUNT_W'(RESULT_DEPTH);
  assign issue = walk_valid_r && credit_ok && !i_table_valid;
  assign chain_more = link_now.valid && walk_step_r != STEP_W'(CHAIN_BUCKETS - 1);
  assign walk_on = issue && chain_more;
  assign walk_free = !walk_valid_r || (issue && !chain_more);
  assign skid_take = skid_valid && walk_free && !i_table_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_valid_r <= 1'b0;
      link_fresh_r <= 1'b0;
    end else begin
      link_fresh_r <= link_read;
      if (walk_free) begin
        walk_valid_r <= skid_take;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    link_saved_r <= link_now;
    if (walk_on) begin
      walk_bucket_r <= link_now.next;
      walk_step_r   <= walk_step_r + 1'b1;
    end else if (skid_take) begin
      walk_cand_r   <= skid_data.cand;
      walk_bucket_r <= skid_data.bucket;
      walk_step_r   <= '0;
    end
  end

  // Read the link of the bucket the walk holds next
  assign link_read = walk_on || skid_take;
  assign link_addr = walk_on ? {walk_cand_r.bloom_class, walk_cand_r.bank, link_now.next}
                             : {skid_data.cand.bloom_class, skid_data.cand.bank, skid_data.bucket};

  // Bucket links of every class and bank in one RAM
  assign link_table = i_table_valid && i_table.kind == KIND_LINK;
  assign link_enable = (link_table && (i_table.write || i_table.read)) || link_read;
  assign link_ram_addr = link_table ? {i_table.bloom_class, i_table.bank, i_table.bucket} : link_addr;

  thr_ram_1p #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH($bits(link_t))
  ) u_link (
      .i_clk  (i_clk),
      .i_en   (link_enable),
      .i_write(link_table && i_table.write),
      .i_addr (link_ram_addr),
      .i_wdata(i_table.link),
      .o_rdata(link_q)
  );

  // Signature store and compare
  thr_verifier_store u_store (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_read       (issue),
      .i_class      (walk_cand_r.bloom_class),
      .i_bank       (walk_cand_r.bank),
      .i_bucket     (walk_bucket_r),
      .i_table_valid(i_table_valid),
      .i_table      (i_table),
      .o_heads      (heads),
      .o_bytes      (bytes)
  );

  thr_verifier_compare u_compare (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_issue       (issue),
      .i_cand        (walk_cand_r),
      .i_step        (walk_step_r),
      .i_last        (!chain_more),
      .i_link_valid  (link_now.valid),
      .i_heads       (heads),
      .i_bytes       (bytes),
      .o_result_valid(cmp_valid),
      .o_result      (cmp_result),
      .o_chain_error (o_chain_error)
  );

  thr_fifo #(
      .DEPTH(RESULT_DEPTH),
      .WIDTH($bits(lane_result_t))
  ) u_results (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cmp_valid),
      .o_ready(result_ready),
      .i_data (cmp_result),
      .o_valid(o_result_valid),
      .i_ready(i_result_ready),
      .o_data (o_result),
      .o_count(result_count)
  );

  // Reserve a result slot for every bucket read
  assign result_pop = o_result_valid && i_result_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
    end else if (issue && !result_pop) begin
      reserved_r <= reserved_r + 1'b1;
    end else if (result_pop && !issue) begin
      reserved_r <= reserved_r - 1'b1;
    end
  end

  // Format table reads. Displacement and link words are ready a cycle after
  // the command and are held, because the lane can read both RAMs again in
  // the next cycle. Signature entries arrive a cycle later, after the store's
  // issue stage.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_read_r <= 1'b0;
      table_done_r <= 1'b0;
    end else begin
      table_read_r <= i_table_valid && i_table.read;
      table_done_r <= table_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_table_valid) begin
      table_kind_r <= i_table.kind;
      table_slot_r <= i_table.slot;
    end
  end

  always_comb begin
    table_word = '0;
    if (table_kind_r == KIND_LINK) begin
      table_word[31]           = link_q.valid;
      table_word[BUCKET_W-1:0] = link_q.next;
    end else begin
      table_word[BUCKET_W-1:0] = disp_q;
    end
  end

  always_ff @(posedge i_clk) begin
    if (table_read_r) begin
      table_word_r <= table_word;
    end
  end

  always_comb begin
    o_table_rdata = '0;
    if (table_done_r) begin
      if (table_kind_r == KIND_SIG) begin
        for (int slot = 0; slot < BUCKET_ENTRIES; slot++) begin
          if (table_slot_r == SLOT_W'(slot)) begin
            o_table_rdata[0]                                 = heads[slot].valid;
            o_table_rdata[7:1]                               = heads[slot].length;
            o_table_rdata[16+:ID_FIELD_W]                    = heads[slot].string_id;
            o_table_rdata[32+:MAX_STRING*8]                  = bytes[slot];
            o_table_rdata[32*SIG_LIST_WORD+:RULE_LIST_W]     = heads[slot].list.pointer;
            o_table_rdata[32*SIG_LIST_WORD+16+:LIST_COUNT_W] = heads[slot].list.count;
            o_table_rdata[32*SIG_BOUNDS_WORD+:POS_W]         = heads[slot].bounds.lo;
            o_table_rdata[32*SIG_BOUNDS_WORD+16+:POS_W]      = heads[slot].bounds.hi;
          end
        end
      end else begin
        o_table_rdata[31:0] = table_word_r;
      end
    end
  end

  logic unused_count;
  assign unused_count = ^result_count;

  // verilog_format: off
`ifndef SYNTHESIS
  a_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmp_valid |-> result_ready);

  a_reserved_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reserved_r <= RESULT_COUNT_W'(RESULT_DEPTH) && result_count <= reserved_r);

  a_cand_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cand_valid && !o_cand_ready |=> i_cand_valid && $stable(i_cand));

  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_result_valid && !i_result_ready |=> o_result_valid && $stable(o_result));

  a_no_issue_in_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_table_valid |-> !issue && !link_read && !(advance && hash_valid));

  a_class_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cand_valid |-> i_cand.bloom_class != 2'd3);
`endif
  // verilog_format: on

endmodule
