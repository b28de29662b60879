// Context write-back

module thr_flow_writeback
  import thr_pkg::*;
  import thr_flow_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [CTX_ADDR_W-1:0] i_ctx_base,

    input  logic                    i_evict_valid,
    output logic                    o_evict_room,
    input  logic [  CACHE_ID_W-1:0] i_evict_entry,
    input  logic [FLOW_INDEX_W-1:0] i_evict_index,

    output logic                          o_copy_valid,
    output logic       [  CACHE_ID_W-1:0] o_copy_entry,
    input  key_addr_t                     i_copy_key_addr,
    input  key_rest_t                     i_copy_key_rest,
    input  seq_state_t                    i_copy_seq,
    input  tail_meta_t                    i_copy_tail_meta,
    input  logic       [TAIL_BYTES*8-1:0] i_copy_tail,

    output logic [ WB_TAGS-1:0]                   o_tag_valid,
    output logic [ WB_TAGS-1:0][FLOW_INDEX_W-1:0] o_tag_index,
    output logic [WB_TAG_W-1:0]                   o_tag_push_slot,
    output logic                                  o_tag_pop,
    output logic [WB_TAG_W-1:0]                   o_tag_pop_slot,

    input logic                  i_wait_valid,
    input logic [  WB_TAG_W-1:0] i_wait_slot,
    input logic [CACHE_ID_W-1:0] i_wait_entry,

    output logic                    o_wake_valid,
    input  logic                    i_wake_ready,
    output logic [  CACHE_ID_W-1:0] o_wake_entry,
    output logic [FLOW_INDEX_W-1:0] o_wake_index,

    output logic o_write_error,

    output logic                  o_m_axi_awvalid,
    input  logic                  i_m_axi_awready,
    output logic [CTX_ADDR_W-1:0] o_m_axi_awaddr,
    output logic                  o_m_axi_wvalid,
    input  logic                  i_m_axi_wready,
    output logic [CTX_DATA_W-1:0] o_m_axi_wdata,
    output logic                  o_m_axi_wlast,
    input  logic                  i_m_axi_bvalid,
    output logic                  o_m_axi_bready,
    input  logic [  CTX_ID_W-1:0] i_m_axi_bid,
    input  logic [           1:0] i_m_axi_bresp
);

  localparam int CREDIT_BITS = $clog2(WB_DATA_DEPTH + 1);
  localparam int TAG_COUNT_W = $clog2(WB_TAGS + 1);

  logic copy_valid_r;
  logic [CACHE_ID_W-1:0] copy_entry_r;
  logic [FLOW_INDEX_W-1:0] copy_index_r;
  logic image_valid_r;
  logic [FLOW_INDEX_W-1:0] image_index_r;
  wb_image_t image;
  logic [CREDIT_BITS-1:0] credits_r;

  logic [WB_TAGS-1:0] tag_valid_r;
  logic [WB_TAGS-1:0][FLOW_INDEX_W-1:0] tag_index_r;
  logic [WB_TAGS-1:0] tag_waiter_r;
  logic [WB_TAGS-1:0][CACHE_ID_W-1:0] tag_entry_r;
  logic [WB_TAG_W-1:0] tag_head_r;
  logic [WB_TAG_W-1:0] tag_tail_r;
  logic [TAG_COUNT_W-1:0] tag_count_r;

  logic data_valid;
  logic data_ready;
  logic [$clog2(WB_DATA_DEPTH+1)-1:0] data_count;
  logic unused_data;
  wb_image_t data_head;
  logic data_pop;
  logic aw_valid_r;
  logic aw_sent_r;
  logic w_valid_r;
  logic [BEAT_W-1:0] w_beat_r;
  logic [CTX_DATA_W-1:0] w_data_r;
  logic w_last_r;
  logic w_load;
  logic b_fire;
  logic wake_valid_r;
  logic [CACHE_ID_W-1:0] wake_entry_r;
  logic [FLOW_INDEX_W-1:0] wake_index_r;

  assign o_evict_room = credits_r != '0 && tag_count_r != TAG_COUNT_W'(WB_TAGS);

  // Read the victim out of the arrays
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_valid_r  <= 1'b0;
      image_valid_r <= 1'b0;
    end else begin
      copy_valid_r  <= i_evict_valid;
      image_valid_r <= copy_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_evict_valid) begin
      copy_entry_r <= i_evict_entry;
      copy_index_r <= i_evict_index;
    end
    if (copy_valid_r) begin
      image_index_r <= copy_index_r;
    end
  end

  assign o_copy_valid = copy_valid_r;
  assign o_copy_entry = copy_entry_r;

  // Lay out the context image
  always_comb begin
    image       = '0;
    image.index = image_index_r;
    for (int j = 0; j < 16; j++) begin
      image.image[8*j+:8]      = i_copy_key_addr.src_addr[127-8*j-:8];
      image.image[8*(16+j)+:8] = i_copy_key_addr.dst_addr[127-8*j-:8];
    end
    image.image[8*32+:8] = i_copy_key_rest.src_port[15:8];
    image.image[8*33+:8] = i_copy_key_rest.src_port[7:0];
    image.image[8*34+:8] = i_copy_key_rest.dst_port[15:8];
    image.image[8*35+:8] = i_copy_key_rest.dst_port[7:0];
    image.image[8*36+:8] = i_copy_key_rest.protocol;
    image.image[8*37+:8] = {6'b0, i_copy_key_rest.ipv6, i_copy_seq.valid};
    image.image[8*40+:32] = i_copy_seq.next;
    image.image[8*44+:32] = i_copy_tail_meta.vec_gen;
    image.image[8*48+:HIT_VEC_W] = i_copy_tail_meta.hit_vec;
    image.image[8*56+:8] = 8'(i_copy_tail_meta.tail_len);
    image.image[8*64+:TAIL_BYTES*8] = i_copy_tail;
  end

  // The mark is never set in a dirty entry
  assign unused_data = ^{data_count, data_ready, i_copy_seq.mark};

  // Hold images until their bursts are sent
  thr_fifo #(
      .DEPTH(WB_DATA_DEPTH),
      .WIDTH($bits(wb_image_t))
  ) u_data_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(image_valid_r),
      .o_ready(data_ready),
      .i_data (image),
      .o_valid(data_valid),
      .i_ready(data_pop),
      .o_data (data_head),
      .o_count(data_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r <= CREDIT_BITS'(WB_DATA_DEPTH);
    end else if (i_evict_valid && !data_pop) begin
      credits_r <= credits_r - 1'b1;
    end else if (data_pop && !i_evict_valid) begin
      credits_r <= credits_r + 1'b1;
    end
  end

  // Send AW, then the four W beats
  assign w_load = data_valid && (aw_sent_r || (aw_valid_r && i_m_axi_awready)) && (!w_valid_r
      || i_m_axi_wready) && !(w_valid_r && o_m_axi_wlast);
  assign data_pop = w_valid_r && i_m_axi_wready && o_m_axi_wlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      aw_sent_r  <= 1'b0;
      w_valid_r  <= 1'b0;
      w_beat_r   <= '0;
      w_last_r   <= 1'b0;
    end else begin
      if (aw_valid_r) begin
        if (i_m_axi_awready) begin
          aw_valid_r <= 1'b0;
          aw_sent_r  <= 1'b1;
        end
      end else if (data_valid && !aw_sent_r) begin
        aw_valid_r <= 1'b1;
      end
      if (w_load) begin
        w_valid_r <= 1'b1;
        w_beat_r  <= w_beat_r + 1'b1;
        w_last_r  <= w_beat_r == BEAT_W'(CTX_BEATS - 1);
      end else if (i_m_axi_wready) begin
        w_valid_r <= 1'b0;
      end
      if (data_pop) begin
        aw_sent_r <= 1'b0;
        w_beat_r  <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!aw_valid_r && data_valid && !aw_sent_r) begin
      o_m_axi_awaddr <= i_ctx_base + CTX_ADDR_W'({data_head.index, 7'b0});
    end
    if (w_load) begin
      w_data_r <= data_head.image[CTX_DATA_W*w_beat_r+:CTX_DATA_W];
    end
  end

  assign o_m_axi_awvalid = aw_valid_r && i_rst_n;
  assign o_m_axi_wvalid = w_valid_r && i_rst_n;
  assign o_m_axi_wdata = w_data_r;
  assign o_m_axi_wlast = w_last_r;

  // Track writes until BRESP
  assign o_m_axi_bready = !wake_valid_r && i_rst_n;
  assign b_fire = i_m_axi_bvalid && o_m_axi_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r  <= '0;
      tag_waiter_r <= '0;
      tag_head_r   <= '0;
      tag_tail_r   <= '0;
      tag_count_r  <= '0;
      wake_valid_r <= 1'b0;
    end else begin
      if (i_evict_valid) begin
        tag_valid_r[tag_tail_r]  <= 1'b1;
        tag_waiter_r[tag_tail_r] <= 1'b0;
        tag_tail_r               <= tag_tail_r + 1'b1;
      end
      if (i_wait_valid) begin
        tag_waiter_r[i_wait_slot] <= 1'b1;
      end
      if (b_fire) begin
        tag_valid_r[tag_head_r] <= 1'b0;
        tag_head_r <= tag_head_r + 1'b1;
      end
      if (i_evict_valid && !b_fire) begin
        tag_count_r <= tag_count_r + 1'b1;
      end else if (b_fire && !i_evict_valid) begin
        tag_count_r <= tag_count_r - 1'b1;
      end
      if (b_fire && tag_waiter_r[tag_head_r]) begin
        wake_valid_r <= 1'b1;
      end else if (i_wake_ready) begin
        wake_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_evict_valid) begin
      tag_index_r[tag_tail_r] <= i_evict_index;
    end
    if (i_wait_valid) begin
      tag_entry_r[i_wait_slot] <= i_wait_entry;
    end
    if (b_fire) begin
      wake_entry_r <= tag_entry_r[tag_head_r];
      wake_index_r <= tag_index_r[tag_head_r];
    end
  end

  always_comb begin
    for (int k = 0; k < WB_TAGS; k++) begin
      o_tag_valid[k] = tag_valid_r[k];
      o_tag_index[k] = tag_index_r[k];
    end
  end

  assign o_tag_push_slot = tag_tail_r;
  assign o_tag_pop       = b_fire;
  assign o_tag_pop_slot  = tag_head_r;
  assign o_wake_valid    = wake_valid_r;
  assign o_wake_entry    = wake_entry_r;
  assign o_wake_index    = wake_index_r;
  assign o_write_error   = b_fire && i_m_axi_bresp != 2'b00;

  // verilog_format: off
`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_awvalid && !i_m_axi_awready |=> o_m_axi_awvalid && $stable(o_m_axi_awaddr));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_wvalid && !i_m_axi_wready |=> o_m_axi_wvalid && $stable(o_m_axi_wdata)
      && $stable(o_m_axi_wlast));

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_fire |-> tag_count_r != '0 && tag_valid_r[tag_head_r] && i_m_axi_bid == '0);

  a_tag_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evict_valid |-> !tag_valid_r[tag_tail_r] && credits_r != '0);

  a_wait_on_live_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wait_valid |-> tag_valid_r[i_wait_slot] && !tag_waiter_r[i_wait_slot]);

  a_data_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    image_valid_r |-> data_ready);
`endif
  // verilog_format: on

endmodule
