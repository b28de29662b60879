// Flow context manager

module thr_flow
  import thr_pkg::*;
  import thr_flow_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_flow_en,
    input logic [CTX_ADDR_W-1:0] i_ctx_base,

    input  logic        i_header_valid,
    output logic        o_header_ready,
    input  header_rec_t i_header,
    input  logic        i_end_valid,
    output logic        o_end_ready,
    input  end_rec_t    i_end,

    output logic       o_desc_valid,
    input  logic       i_desc_ready,
    output flow_desc_t o_desc,

    input  logic                         i_tail_read_valid,
    output logic                         o_tail_read_ready,
    input  logic        [CACHE_ID_W-1:0] i_tail_read_entry,
    output logic                         o_tail_rsp_valid,
    output tail_rec_t                    o_tail_rsp,
    input  logic                         i_tail_write_valid,
    output logic                         o_tail_write_ready,
    input  tail_write_t                  i_tail_write,

    output logic o_axi_read_error,
    output logic o_axi_write_error,
    output logic o_cache_hit,
    output logic o_cache_miss,

    output logic                    o_m_axi_awvalid,
    input  logic                    i_m_axi_awready,
    output logic [    CTX_ID_W-1:0] o_m_axi_awid,
    output logic [  CTX_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [             7:0] o_m_axi_awlen,
    output logic [             2:0] o_m_axi_awsize,
    output logic [             1:0] o_m_axi_awburst,
    output logic                    o_m_axi_wvalid,
    input  logic                    i_m_axi_wready,
    output logic [  CTX_DATA_W-1:0] o_m_axi_wdata,
    output logic [CTX_DATA_W/8-1:0] o_m_axi_wstrb,
    output logic                    o_m_axi_wlast,
    input  logic                    i_m_axi_bvalid,
    output logic                    o_m_axi_bready,
    input  logic [    CTX_ID_W-1:0] i_m_axi_bid,
    input  logic [             1:0] i_m_axi_bresp,
    output logic                    o_m_axi_arvalid,
    input  logic                    i_m_axi_arready,
    output logic [    CTX_ID_W-1:0] o_m_axi_arid,
    output logic [  CTX_ADDR_W-1:0] o_m_axi_araddr,
    output logic [             7:0] o_m_axi_arlen,
    output logic [             2:0] o_m_axi_arsize,
    output logic [             1:0] o_m_axi_arburst,
    input  logic                    i_m_axi_rvalid,
    output logic                    o_m_axi_rready,
    input  logic [    CTX_ID_W-1:0] i_m_axi_rid,
    input  logic [  CTX_DATA_W-1:0] i_m_axi_rdata,
    input  logic [             1:0] i_m_axi_rresp,
    input  logic                    i_m_axi_rlast
);

  logic header_use_context;
  logic skid_valid;
  logic skid_ready;
  header_rec_t skid_header;
  logic skid_use_context;

  logic hash_valid;
  logic hash_ready;
  logic hash_ready_lookup;
  flow_pkt_t hash_pkt;
  logic [FLOW_INDEX_W-1:0] hash_index;

  logic push_valid;
  logic push_ready;
  resolve_pkt_t push_pkt;
  logic request_valid;
  logic request_ready;
  logic [CACHE_ID_W-1:0] request_entry;
  logic [FLOW_INDEX_W-1:0] request_index;
  logic evict_valid;
  logic evict_room;
  logic [CACHE_ID_W-1:0] evict_entry;
  logic [FLOW_INDEX_W-1:0] evict_index;
  logic [WB_TAGS-1:0] tag_valid;
  logic [WB_TAGS-1:0][FLOW_INDEX_W-1:0] tag_index;
  logic [WB_TAG_W-1:0] tag_push_slot;
  logic tag_pop;
  logic [WB_TAG_W-1:0] tag_pop_slot;
  logic wait_valid;
  logic [WB_TAG_W-1:0] wait_slot;
  logic [CACHE_ID_W-1:0] wait_entry;
  logic wake_valid;
  logic wake_ready;
  logic [CACHE_ID_W-1:0] wake_entry;
  logic [FLOW_INDEX_W-1:0] wake_index;
  logic [CACHE_ENTRIES-1:0] entry_valid;

  logic fill_valid;
  logic fill_allowed;
  logic [CACHE_ID_W-1:0] fill_entry;
  logic [BEAT_W-1:0] fill_beat;
  logic [CTX_DATA_W-1:0] fill_data;
  logic fill_last;
  logic fill_error;

  logic copy_valid;
  logic [CACHE_ID_W-1:0] copy_entry;
  logic resolve_read;
  logic [CACHE_ID_W-1:0] resolve_entry;
  logic commit_write;
  ctx_write_t commit;
  logic context_end;

  logic desc_valid;
  logic release_valid;
  logic [CREDIT_W:0] ended_r;
  logic tail_read;
  logic tail_rsp_valid_r;

  key_addr_t key_addr_rdata;
  key_rest_t key_rest_rdata;
  seq_state_t seq_rdata;
  tail_meta_t tail_meta_rdata;
  logic [TAIL_LO_BYTES*8-1:0] tail_lo_rdata;
  logic [TAIL_HI_BYTES*8-1:0] tail_hi_rdata;

  logic key_addr_write;
  key_addr_t key_addr_wdata;
  logic key_rest_write;
  key_rest_t key_rest_wdata;
  logic seq_write;
  seq_state_t seq_wdata;
  logic tail_meta_write;
  tail_meta_t tail_meta_wdata;
  logic tail_lo_write;
  logic [TAIL_LO_BYTES*8-1:0] tail_lo_wdata;
  logic tail_hi_write;
  logic [TAIL_HI_BYTES*8-1:0] tail_hi_wdata;
  logic [CACHE_ID_W-1:0] context_waddr;
  logic [CACHE_ID_W-1:0] tail_waddr;
  logic [CACHE_ID_W-1:0] context_raddr;
  logic [CACHE_ID_W-1:0] tail_raddr;

  // Decide context use as the header record is taken
  assign header_use_context = i_flow_en && i_header.inspect && i_header.l4_valid && i_header.tcp
      && !i_header.flags.fragment;

  thr_skid #(
      .WIDTH($bits(header_rec_t) + 1)
  ) u_header_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_header_valid && i_rst_n),
      .o_ready(skid_ready),
      .i_data ({i_header, header_use_context}),
      .o_valid(skid_valid),
      .i_ready(hash_ready),
      .o_data ({skid_header, skid_use_context})
  );

  assign o_header_ready = skid_ready && i_rst_n;

  // Hash the flow key
  thr_flow_hash u_hash (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (skid_valid),
      .o_ready      (hash_ready),
      .i_header     (skid_header),
      .i_use_context(skid_use_context),
      .o_valid      (hash_valid),
      .i_ready      (hash_ready_lookup),
      .o_pkt        (hash_pkt),
      .o_index      (hash_index)
  );

  // Look the index up in the cache
  thr_flow_lookup u_lookup (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (hash_valid),
      .o_ready        (hash_ready_lookup),
      .i_pkt          (hash_pkt),
      .i_index        (hash_index),
      .o_push_valid   (push_valid),
      .i_push_ready   (push_ready),
      .o_push         (push_pkt),
      .o_read_valid   (request_valid),
      .i_read_ready   (request_ready),
      .o_read_entry   (request_entry),
      .o_read_index   (request_index),
      .o_evict_valid  (evict_valid),
      .i_evict_room   (evict_room),
      .o_evict_entry  (evict_entry),
      .o_evict_index  (evict_index),
      .i_tag_valid    (tag_valid),
      .i_tag_index    (tag_index),
      .i_tag_push_slot(tag_push_slot),
      .i_tag_pop      (tag_pop),
      .i_tag_pop_slot (tag_pop_slot),
      .o_wait_valid   (wait_valid),
      .o_wait_slot    (wait_slot),
      .o_wait_entry   (wait_entry),
      .i_wake_valid   (wake_valid && wake_ready),
      .i_wake_entry   (wake_entry),
      .i_fill_done    (fill_valid && fill_last),
      .i_fill_entry   (fill_entry),
      .i_release_valid(release_valid),
      .i_release_entry(i_tail_write.entry),
      .i_release_write(i_tail_write.write),
      .i_commit_valid (commit_write),
      .i_commit_entry (commit.entry),
      .o_entry_valid  (entry_valid)
  );

  // Resolve in order and commit at the end record
  thr_flow_resolve u_resolve (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push_valid  (push_valid),
      .o_push_ready  (push_ready),
      .i_push        (push_pkt),
      .i_entry_valid (entry_valid),
      .i_read_blocked(copy_valid),
      .o_read_valid  (resolve_read),
      .o_read_entry  (resolve_entry),
      .i_key_addr    (key_addr_rdata),
      .i_key_rest    (key_rest_rdata),
      .i_seq         (seq_rdata),
      .o_write_valid (commit_write),
      .o_write       (commit),
      .i_end_valid   (i_end_valid && i_rst_n),
      .o_end_ready   (o_end_ready),
      .i_end         (i_end),
      .o_context_end (context_end),
      .o_desc_valid  (desc_valid),
      .i_desc_ready  (i_desc_ready),
      .o_desc        (o_desc)
  );

  // Read contexts from memory
  thr_flow_fill u_fill (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctx_base     (i_ctx_base),
      .i_request_valid(request_valid),
      .o_request_ready(request_ready),
      .i_request_entry(request_entry),
      .i_request_index(request_index),
      .i_wake_valid   (wake_valid),
      .o_wake_ready   (wake_ready),
      .i_wake_entry   (wake_entry),
      .i_wake_index   (wake_index),
      .i_write_allowed(fill_allowed),
      .o_write_valid  (fill_valid),
      .o_write_entry  (fill_entry),
      .o_write_beat   (fill_beat),
      .o_write_data   (fill_data),
      .o_write_last   (fill_last),
      .o_write_error  (fill_error),
      .o_read_error   (o_axi_read_error),
      .o_m_axi_arvalid(o_m_axi_arvalid),
      .i_m_axi_arready(i_m_axi_arready),
      .o_m_axi_arid   (o_m_axi_arid),
      .o_m_axi_araddr (o_m_axi_araddr),
      .i_m_axi_rvalid (i_m_axi_rvalid),
      .o_m_axi_rready (o_m_axi_rready),
      .i_m_axi_rid    (i_m_axi_rid),
      .i_m_axi_rdata  (i_m_axi_rdata),
      .i_m_axi_rresp  (i_m_axi_rresp),
      .i_m_axi_rlast  (i_m_axi_rlast)
  );

  // Write dirty victims back
  thr_flow_writeback u_writeback (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctx_base      (i_ctx_base),
      .i_evict_valid   (evict_valid),
      .o_evict_room    (evict_room),
      .i_evict_entry   (evict_entry),
      .i_evict_index   (evict_index),
      .o_copy_valid    (copy_valid),
      .o_copy_entry    (copy_entry),
      .i_copy_key_addr (key_addr_rdata),
      .i_copy_key_rest (key_rest_rdata),
      .i_copy_seq      (seq_rdata),
      .i_copy_tail_meta(tail_meta_rdata),
      .i_copy_tail     ({tail_hi_rdata, tail_lo_rdata}),
      .o_tag_valid     (tag_valid),
      .o_tag_index     (tag_index),
      .o_tag_push_slot (tag_push_slot),
      .o_tag_pop       (tag_pop),
      .o_tag_pop_slot  (tag_pop_slot),
      .i_wait_valid    (wait_valid),
      .i_wait_slot     (wait_slot),
      .i_wait_entry    (wait_entry),
      .o_wake_valid    (wake_valid),
      .i_wake_ready    (wake_ready),
      .o_wake_entry    (wake_entry),
      .o_wake_index    (wake_index),
      .o_write_error   (o_axi_write_error),
      .o_m_axi_awvalid (o_m_axi_awvalid),
      .i_m_axi_awready (i_m_axi_awready),
      .o_m_axi_awaddr  (o_m_axi_awaddr),
      .o_m_axi_wvalid  (o_m_axi_wvalid),
      .i_m_axi_wready  (i_m_axi_wready),
      .o_m_axi_wdata   (o_m_axi_wdata),
      .o_m_axi_wlast   (o_m_axi_wlast),
      .i_m_axi_bvalid  (i_m_axi_bvalid),
      .o_m_axi_bready  (o_m_axi_bready),
      .i_m_axi_bid     (i_m_axi_bid),
      .i_m_axi_bresp   (i_m_axi_bresp)
  );

  assign o_desc_valid = desc_valid && i_rst_n;

  // Count lookups of context packets. A miss either reads at once or waits
  // for a write-back of its index, and every other context packet hits.
  logic cache_hit_r;
  logic cache_miss_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cache_hit_r  <= 1'b0;
      cache_miss_r <= 1'b0;
    end else begin
      cache_miss_r <= request_valid || wait_valid;
      cache_hit_r  <= push_valid && push_ready && push_pkt.pkt.has_context
          && !request_valid && !wait_valid;
    end
  end

  assign o_cache_hit        = cache_hit_r;
  assign o_cache_miss       = cache_miss_r;

  // Fixed burst shape
  assign o_m_axi_awid       = '0;
  assign o_m_axi_awlen      = 8'(CTX_BEATS - 1);
  assign o_m_axi_awsize     = 3'd5;
  assign o_m_axi_awburst    = 2'b01;
  assign o_m_axi_wstrb      = '1;
  assign o_m_axi_arlen      = 8'(CTX_BEATS - 1);
  assign o_m_axi_arsize     = 3'd5;
  assign o_m_axi_arburst    = 2'b01;

  // Give commit writes the context arrays ahead of fills. The matcher's tail
  // write then yields to the fill, and it also waits until its packet has
  // passed the end record, so a pin is never dropped ahead of its commit.
  assign fill_allowed       = !commit_write;
  assign release_valid      = i_tail_write_valid && o_tail_write_ready;
  assign o_tail_write_ready = i_rst_n && !fill_valid && ended_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_r <= '0;
    end else if (context_end && !release_valid) begin
      ended_r <= ended_r + 1'b1;
    end else if (release_valid && !context_end) begin
      ended_r <= ended_r - 1'b1;
    end
  end

  // Select array writes
  assign context_waddr = fill_valid ? fill_entry : commit.entry;
  assign tail_waddr = fill_valid ? fill_entry : i_tail_write.entry;
  assign key_addr_write = fill_valid ? fill_beat == BEAT_W'(0) : commit_write && commit.write_key;
  assign key_rest_write = fill_valid ? fill_beat == BEAT_W'(1) : commit_write && commit.write_key;
  assign seq_write       = fill_valid ? fill_beat == BEAT_W'(1) || (fill_last && fill_error)
      : commit_write;
  assign tail_meta_write = fill_valid ? fill_beat == BEAT_W'(1) : release_valid && i_tail_write.write;
  assign tail_lo_write = fill_valid ? fill_beat == BEAT_W'(2) : release_valid && i_tail_write.write;
  assign tail_hi_write = fill_valid ? fill_beat == BEAT_W'(3) : release_valid && i_tail_write.write;

  // Unpack fill beats in the context layout
  always_comb begin
    key_addr_wdata = commit.key.addr;
    key_rest_wdata = commit.key.rest;
    seq_wdata = commit.seq;
    tail_meta_wdata = '{
        vec_gen: i_tail_write.tail.vec_gen,
        hit_vec: i_tail_write.tail.hit_vec,
        tail_len: i_tail_write.tail.tail_len
    };
    tail_lo_wdata = i_tail_write.tail.tail[0+:TAIL_LO_BYTES*8];
    tail_hi_wdata = i_tail_write.tail.tail[TAIL_LO_BYTES*8+:TAIL_HI_BYTES*8];
    if (fill_valid) begin
      for (int j = 0; j < 16; j++) begin
        key_addr_wdata.src_addr[127-8*j-:8] = fill_data[8*j+:8];
        key_addr_wdata.dst_addr[127-8*j-:8] = fill_data[8*(16+j)+:8];
      end
      key_rest_wdata.src_port  = {fill_data[7:0], fill_data[15:8]};
      key_rest_wdata.dst_port  = {fill_data[23:16], fill_data[31:24]};
      key_rest_wdata.protocol  = fill_data[39:32];
      key_rest_wdata.ipv6      = fill_data[41];
      seq_wdata.mark           = fill_last && fill_error;
      seq_wdata.valid          = fill_data[40] && !(fill_last && fill_error);
      seq_wdata.next           = fill_data[64+:SEQ_W];
      tail_meta_wdata.vec_gen  = fill_data[96+:GEN_W];
      tail_meta_wdata.hit_vec  = fill_data[128+:HIT_VEC_W];
      tail_meta_wdata.tail_len = fill_data[192+:TAIL_LEN_W];
      tail_lo_wdata            = fill_data[0+:TAIL_LO_BYTES*8];
      tail_hi_wdata            = fill_data[0+:TAIL_HI_BYTES*8];
    end
  end

  // Select array reads, the victim copy first
  assign context_raddr     = copy_valid ? copy_entry : resolve_entry;
  assign tail_read         = i_tail_read_valid && o_tail_read_ready;
  assign tail_raddr        = copy_valid ? copy_entry : i_tail_read_entry;
  assign o_tail_read_ready = i_rst_n && !copy_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_rsp_valid_r <= 1'b0;
    end else begin
      tail_rsp_valid_r <= tail_read;
    end
  end

  assign o_tail_rsp_valid = tail_rsp_valid_r && i_rst_n;
  always_comb begin
    o_tail_rsp          = '0;
    o_tail_rsp.vec_gen  = tail_meta_rdata.vec_gen;
    o_tail_rsp.hit_vec  = tail_meta_rdata.hit_vec;
    o_tail_rsp.tail_len = tail_meta_rdata.tail_len;
    o_tail_rsp.tail     = {tail_hi_rdata, tail_lo_rdata};
  end

  // Context arrays
  thr_ram_1r1w #(
      .DEPTH(CACHE_ENTRIES),
      .WIDTH($bits(key_addr_t))
  ) u_key_addr (
      .i_clk  (i_clk),
      .i_write(key_addr_write),
      .i_waddr(context_waddr),
      .i_wdata(key_addr_wdata),
      .i_read (copy_valid || resolve_read),
      .i_raddr(context_raddr),
      .o_rdata(key_addr_rdata)
  );

  thr_ram_1r1w #(
      .DEPTH(CACHE_ENTRIES),
      .WIDTH($bits(key_rest_t))
  ) u_key_rest (
      .i_clk  (i_clk),
      .i_write(key_rest_write),
      .i_waddr(context_waddr),
      .i_wdata(key_rest_wdata),
      .i_read (copy_valid || resolve_read),
      .i_raddr(context_raddr),
      .o_rdata(key_rest_rdata)
  );

  thr_ram_1r1w #(
      .DEPTH(CACHE_ENTRIES),
      .WIDTH($bits(seq_state_t))
  ) u_seq (
      .i_clk  (i_clk),
      .i_write(seq_write),
      .i_waddr(context_waddr),
      .i_wdata(seq_wdata),
      .i_read (copy_valid || resolve_read),
      .i_raddr(context_raddr),
      .o_rdata(seq_rdata)
  );

  // Tail arrays
  thr_ram_1r1w #(
      .DEPTH(CACHE_ENTRIES),
      .WIDTH($bits(tail_meta_t))
  ) u_tail_meta (
      .i_clk  (i_clk),
      .i_write(tail_meta_write),
      .i_waddr(tail_waddr),
      .i_wdata(tail_meta_wdata),
      .i_read (copy_valid || tail_read),
      .i_raddr(tail_raddr),
      .o_rdata(tail_meta_rdata)
  );

  thr_ram_1r1w #(
      .DEPTH(CACHE_ENTRIES),
      .WIDTH(TAIL_LO_BYTES * 8)
  ) u_tail_lo (
      .i_clk  (i_clk),
      .i_write(tail_lo_write),
      .i_waddr(tail_waddr),
      .i_wdata(tail_lo_wdata),
      .i_read (copy_valid || tail_read),
      .i_raddr(tail_raddr),
      .o_rdata(tail_lo_rdata)
  );

  thr_ram_1r1w #(
      .DEPTH(CACHE_ENTRIES),
      .WIDTH(TAIL_HI_BYTES * 8)
  ) u_tail_hi (
      .i_clk  (i_clk),
      .i_write(tail_hi_write),
      .i_waddr(tail_waddr),
      .i_wdata(tail_hi_wdata),
      .i_read (copy_valid || tail_read),
      .i_raddr(tail_raddr),
      .o_rdata(tail_hi_rdata)
  );

  // verilog_format: off
`ifndef SYNTHESIS
  a_release_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    release_valid |-> ended_r != '0);

  a_tail_write_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tail_write_valid && !o_tail_write_ready |=> i_tail_write_valid && $stable(i_tail_write));

  a_header_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_header_valid && !o_header_ready |=> i_header_valid && $stable(i_header));

  a_fill_not_with_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(fill_valid && commit_write));
`endif
  // verilog_format: on

endmodule
