// Match stream invariants

module thr_correlator_match_inv
  import thr_pkg::*;
  import thr_correlator_pkg::*;
#(
    parameter  int FREE_BANKS  = 5,
    parameter  int TAG_W       = 2,
    parameter  int SLOTS       = 4,
    parameter  int MATCH_DEPTH = 8,
    localparam int PTR_W       = $clog2(MATCH_DEPTH),
    localparam int COUNT_W     = $clog2(MATCH_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_checking,

    input logic [PKT_NUM_W-1:0]                i_pkt_num,
    input logic                                i_close,
    input logic [    SLOTS-1:0]                i_pending,
    input logic [    SLOTS-1:0][RULE_ID_W-1:0] i_rule,
    input logic [SUB_BANKS-1:0]                i_head_rule,
    input logic [SUB_BANKS-1:0]                i_head_marker,
    input logic [SUB_BANKS-1:0][RULE_ID_W-1:0] i_head_id,
    input logic [  MATCH_W-1:0]                i_match_mem   [MATCH_DEPTH],
    input logic [    PTR_W-1:0]                i_match_rd_ptr,
    input logic [    PTR_W-1:0]                i_match_wr_ptr,
    input logic [  COUNT_W-1:0]                i_match_count,

    input logic [FREE_BANKS-1:0][TAG_W-1:0] i_tag,
    input logic                             i_seen,
    input logic [ PKT_NUM_W-1:0]            i_last_pkt,
    input logic [ PKT_NUM_W-1:0]            i_closed,
    input logic                             i_numbers_apart,
    input logic [FREE_BANKS-1:0]            i_held,
    input logic [FREE_BANKS-1:0]            i_held_rule,
    input logic [FREE_BANKS-1:0]            i_held_marker,
    input logic [FREE_BANKS-1:0]            i_held_first,
    input logic [FREE_BANKS-1:0]            i_held_second,
    input logic                             i_first_chosen,
    input logic [     TAG_W-1:0]            i_first_tag,
    input logic [     TAG_W-1:0]            i_second_tag,
    input logic                             i_first_closed,
    input logic                             i_second_chosen,
    input logic                             i_first_out,
    input logic                             i_second_out
);

  localparam int FIRST_BIT = RULE_ID_W - 1;
  localparam int SECOND_BIT = RULE_ID_W - 2;

  logic [TAG_W-1:0] current;
  logic [TAG_W-1:0] front;
  logic             tags_ok;
  logic             items_ok;
  logic             records_ok;
  logic             records_sorted;
  logic             closed_ok;
  logic             heads_ok;
  logic             watch_ok;
  int               first_banks;
  int               second_banks;
  int               first_loose;
  int               second_loose;
  int               first_stage;
  int               second_stage;
  int               first_place;
  int               second_place;
  int               first_heads;
  int               second_heads;
  logic             both_marks;

  assign current = i_pkt_num[TAG_W-1:0];
  assign front   = current + TAG_W'(i_close);

  // Bank tags follow the closes, one ahead where the head holds the marker
  always_comb begin
    tags_ok = 1'b1;
    for (int sub = 0; sub < FREE_BANKS; sub++) begin
      if (i_tag[sub] != front + TAG_W'(i_head_marker[sub])) begin
        tags_ok = 1'b0;
      end
    end
  end

  // Bank heads hold rules of the packet at the heads, and the empty banks none
  always_comb begin
    heads_ok = 1'b1;
    for (int sub = 0; sub < SUB_BANKS; sub++) begin
      if (i_head_rule[sub] && (sub >= FREE_BANKS || i_head_id[sub][TAG_W-1:0] != front)) begin
        heads_ok = 1'b0;
      end
    end
  end

  // Stage 1 rules of this packet
  always_comb begin
    items_ok = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_pending[slot] && i_rule[slot][TAG_W-1:0] != current) begin
        items_ok = 1'b0;
      end
    end
  end

  // Walk the match queue from its head. While the numbers do not alias, they
  // rise from the last record out to the packet being numbered.
  always_comb begin
    logic [PKT_NUM_W-1:0] previous;
    records_ok     = i_match_count <= COUNT_W'(MATCH_DEPTH)
        && i_match_wr_ptr == PTR_W'(i_match_rd_ptr + PTR_W'(i_match_count));
    records_sorted = !i_seen || i_last_pkt <= i_pkt_num;
    previous = i_seen ? i_last_pkt : '0;
    for (int i = 0; i < MATCH_DEPTH; i++) begin
      match_rec_t record;
      record = match_rec_t'(i_match_mem[PTR_W'(i_match_rd_ptr+PTR_W'(i))]);
      if (COUNT_W'(i) < i_match_count) begin
        if (record.rule_id[TAG_W-1:0] != record.pkt_num[TAG_W-1:0]) begin
          records_ok = 1'b0;
        end
        if (record.pkt_num < previous || record.pkt_num > i_pkt_num) begin
          records_sorted = 1'b0;
        end
        previous = record.pkt_num;
      end
    end
  end

  // Find the watched rules in the banks, in stage 1 and in the match queue
  always_comb begin
    first_banks  = 0;
    second_banks = 0;
    first_heads  = 0;
    second_heads = 0;
    both_marks   = 1'b0;
    for (int sub = 0; sub < FREE_BANKS; sub++) begin
      if (i_held[sub] && i_held_first[sub]) begin
        first_banks++;
      end
      if (i_held[sub] && i_held_second[sub]) begin
        second_banks++;
      end
      if (i_held[sub] && i_held_first[sub] && i_held_second[sub]) begin
        both_marks = 1'b1;
      end
      if (i_head_rule[sub] && i_head_id[sub][FIRST_BIT]) begin
        first_heads++;
      end
      if (i_head_rule[sub] && i_head_id[sub][SECOND_BIT]) begin
        second_heads++;
      end
      if (i_head_rule[sub] && i_head_id[sub][FIRST_BIT] && i_head_id[sub][SECOND_BIT]) begin
        both_marks = 1'b1;
      end
    end
    first_stage  = 0;
    second_stage = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (i_pending[slot]) begin
        first_stage += int'(i_rule[slot][FIRST_BIT]);
        second_stage += int'(i_rule[slot][SECOND_BIT]);
        both_marks = both_marks || (i_rule[slot][FIRST_BIT] && i_rule[slot][SECOND_BIT]);
      end
    end
    first_loose  = first_heads + first_stage + int'(i_first_out);
    second_loose = second_heads + second_stage + int'(i_second_out);
    first_place  = -1;
    second_place = -1;
    for (int i = 0; i < MATCH_DEPTH; i++) begin
      match_rec_t record;
      record = match_rec_t'(i_match_mem[PTR_W'(i_match_rd_ptr+PTR_W'(i))]);
      if (COUNT_W'(i) < i_match_count) begin
        if (record.rule_id[FIRST_BIT]) begin
          first_loose++;
          first_place = i;
        end
        if (record.rule_id[SECOND_BIT]) begin
          second_loose++;
          second_place = i;
        end
        both_marks = both_marks || (record.rule_id[FIRST_BIT] && record.rule_id[SECOND_BIT]);
      end
    end
  end

  // Each watched rule carries the tag of its packet. While the first is ahead of the match
  // queue it is of a packet from the one being numbered to two after it, every bank has
  // passed it once it has closed, and the second is of one of the two packets after it.
  logic watch_places_ok;
  logic watch_apart_ok;
  logic watch_window_ok;
  logic watch_passed_ok;
  always_comb begin
    logic [TAG_W-1:0] apart;
    logic             first_in;
    watch_places_ok = 1'b1;
    watch_apart_ok  = 1'b1;
    watch_window_ok = 1'b1;
    watch_passed_ok = 1'b1;
    first_in        = 1'b0;
    for (int sub = 0; sub < FREE_BANKS; sub++) begin
      if ((i_held[sub] && i_held_first[sub] && i_tag[sub] != i_first_tag)
          || (i_held[sub] && i_held_second[sub] && i_tag[sub] != i_second_tag)
          || (i_head_rule[sub] && i_head_id[sub][FIRST_BIT] && i_head_id[sub][TAG_W-1:0] != i_first_tag)
          || (i_head_rule[sub] && i_head_id[sub][SECOND_BIT] && i_head_id[sub][TAG_W-1:0] != i_second_tag)) begin
        watch_places_ok = 1'b0;
      end
      first_in = first_in || (i_held[sub] && i_held_first[sub])
          || (i_head_rule[sub] && i_head_id[sub][FIRST_BIT]);
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if ((i_pending[slot] && i_rule[slot][FIRST_BIT] && i_rule[slot][TAG_W-1:0] != i_first_tag)
          || (i_pending[slot] && i_rule[slot][SECOND_BIT] && i_rule[slot][TAG_W-1:0] != i_second_tag)) begin
        watch_places_ok = 1'b0;
      end
      first_in = first_in || (i_pending[slot] && i_rule[slot][FIRST_BIT]);
    end
    for (int i = 0; i < MATCH_DEPTH; i++) begin
      match_rec_t record;
      record = match_rec_t'(i_match_mem[PTR_W'(i_match_rd_ptr+PTR_W'(i))]);
      if (COUNT_W'(i) < i_match_count) begin
        if ((record.rule_id[FIRST_BIT] && record.rule_id[TAG_W-1:0] != i_first_tag)
            || (record.rule_id[SECOND_BIT] && record.rule_id[TAG_W-1:0] != i_second_tag)) begin
          watch_places_ok = 1'b0;
        end
      end
    end
    apart = i_second_tag - i_first_tag;
    if (i_second_chosen && first_in && apart != TAG_W'(1) && apart != TAG_W'(2)) begin
      watch_apart_ok = 1'b0;
    end
    if (first_in && TAG_W'(i_first_tag - current) == TAG_W'(3)) begin
      watch_window_ok = 1'b0;
    end
    for (int sub = 0; sub < FREE_BANKS; sub++) begin
      apart = i_tag[sub] - i_first_tag;
      if (i_first_closed && first_in && apart != TAG_W'(1) && apart != TAG_W'(2)) begin
        watch_passed_ok = 1'b0;
      end
    end
  end

  // Keep the first watched rule ahead of the second
  always_comb begin
    watch_ok = !both_marks && first_banks <= 1 && second_banks <= 1 && first_loose <= 1
        && second_loose <= 1;
    if (!i_first_chosen && (first_banks != 0 || first_loose != 0 || i_first_closed)) begin
      watch_ok = 1'b0;
    end
    if (!i_second_chosen && (second_banks != 0 || second_loose != 0)) begin
      watch_ok = 1'b0;
    end
    if (i_second_chosen && !i_first_closed) begin
      watch_ok = 1'b0;
    end
    if ((first_banks != 0 && first_loose != 0) || (second_banks != 0 && second_loose != 0)) begin
      watch_ok = 1'b0;
    end
    if (i_first_closed && first_banks != 0) begin
      watch_ok = 1'b0;
    end
    if (second_stage != 0 && first_stage != 0) begin
      watch_ok = 1'b0;
    end
    if (second_heads != 0 && first_heads != 0) begin
      watch_ok = 1'b0;
    end
    if ((second_stage != 0 || second_place >= 0 || i_second_out) && first_heads != 0) begin
      watch_ok = 1'b0;
    end
    if (second_place >= 0 && (first_stage != 0 || first_place > second_place)) begin
      watch_ok = 1'b0;
    end
    if (i_second_out && (first_stage != 0 || first_place >= 0)) begin
      watch_ok = 1'b0;
    end
  end

  // Markers that bank 0 has given up, one ahead of the closes while its head holds one
  assign closed_ok = !i_numbers_apart
      || 32'(i_closed) == 32'(i_pkt_num) + 32'(i_close) + 32'(i_head_marker[0]);

  // verilog_format: off
  a_tags : assert property (@(posedge i_clk) !i_checking || tags_ok);
  a_items : assert property (@(posedge i_clk) !i_checking || items_ok);
  a_records : assert property (@(posedge i_clk) !i_checking || records_ok);
  a_records_sorted : assert property (@(posedge i_clk) !i_checking || !i_numbers_apart || records_sorted);
  a_closed : assert property (@(posedge i_clk) !i_checking || closed_ok);
  a_heads : assert property (@(posedge i_clk) !i_checking || heads_ok);
  a_watch : assert property (@(posedge i_clk) !i_checking || watch_ok);
  a_watch_places : assert property (@(posedge i_clk) !i_checking || watch_places_ok);
  a_watch_apart : assert property (@(posedge i_clk) !i_checking || watch_apart_ok);
  a_watch_window : assert property (@(posedge i_clk) !i_checking || watch_window_ok);
  a_watch_passed : assert property (@(posedge i_clk) !i_checking || watch_passed_ok);
  // verilog_format: on

endmodule

bind thr_correlator_match_check thr_correlator_match_inv #(
    .FREE_BANKS(FREE_BANKS),
    .TAG_W     (TAG_W)
) u_inv (
    .i_clk          (i_clk),
    .i_checking     (checking),
    .i_pkt_num      (u_verdict.pkt_num_r),
    .i_close        (u_verdict.c1_close_r),
    .i_pending      (u_verdict.c1_pending_r),
    .i_rule         (u_verdict.c1_rule_r),
    .i_head_rule    (u_verdict.head_rule_r),
    .i_head_marker  (u_verdict.head_marker_r),
    .i_head_id      (u_verdict.head_id_r),
    .i_match_mem    (u_verdict.u_match_fifo.g_flops.mem_r),
    .i_match_rd_ptr (u_verdict.u_match_fifo.g_flops.rd_ptr_r),
    .i_match_wr_ptr (u_verdict.u_match_fifo.wr_ptr_r),
    .i_match_count  (u_verdict.u_match_fifo.count_r),
    .i_tag          (tag_r),
    .i_seen         (seen_r),
    .i_last_pkt     (last_pkt_r),
    .i_closed       (closed_r),
    .i_numbers_apart(numbers_apart),
    .i_held         (pending_r),
    .i_held_rule    (held_rule_r),
    .i_held_marker  (held_marker_r),
    .i_held_first   (held_first_r),
    .i_held_second  (held_second_r),
    .i_first_chosen (first_chosen_r),
    .i_first_tag    (first_tag_r),
    .i_second_tag   (second_tag_r),
    .i_first_closed (first_closed_r),
    .i_second_chosen(second_chosen_r),
    .i_first_out    (first_out_r),
    .i_second_out   (second_out_r)
);
