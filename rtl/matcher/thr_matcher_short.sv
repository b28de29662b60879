// Matcher short-string comparator

module thr_matcher_short
  import thr_pkg::*;
  import thr_matcher_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_advance,
    output logic o_accept,

    input logic       i_beat_valid,
    input work_beat_t i_beat,

    output logic        o_short_valid,
    input  logic        i_short_ready,
    output short_beat_t o_short,

    input  logic                          i_table_req_valid,
    input  table_cmd_t                    i_table_req,
    output logic                          o_table_ack,
    output logic       [TABLE_DATA_W-1:0] o_table_rdata
);

  localparam int OFFSET_W = LANE_W;
  localparam int DIFF_W = START_W + 1;

  typedef struct packed {
    logic [SHORT_MAX_LEN-1:0][7:0] bytes;
    logic [1:0]                    len;
    logic [POS_W-1:0]              lo;
    logic [POS_W-1:0]              hi;
    list_ref_t                     list;
  } short_entry_t;

  typedef struct packed {
    logic                                last;
    pkt_end_t                            pkt_end;
    logic [SHORT_ENTRIES-1:0]            valid;
    logic [SHORT_ENTRIES-1:0][POS_W-1:0] pos;
  } event_set_t;

  // A power of two, so the queue pointers wrap by themselves
  localparam int EVENT_QUEUE = 8;
  localparam int QUEUE_PTR_W = $clog2(EVENT_QUEUE);
  localparam int QUEUE_COUNT_W = $clog2(EVENT_QUEUE + 1);
  localparam int SHORT_COPIES = SHORT_ENTRIES / SHORT_COPY_ENTRIES;
  localparam int COPY_ENTRY_W = $clog2(SHORT_COPY_ENTRIES);

  localparam int TRANSFER_EVENTS = SHORT_EVENTS_PER_BEAT;
  localparam int BLOCK = 4;
  localparam int BLOCKS = SHORT_ENTRIES / BLOCK;
  localparam int LEVELS = $clog2(BLOCKS);
  localparam int TALLY_W = TRANSFER_EVENTS + 1;

  short_entry_t [                 1:0][SHORT_ENTRIES-1:0] entries_r;
  logic         [   SHORT_ENTRIES-1:0][   BEAT_BYTES-1:0] found;
  logic         [   SHORT_ENTRIES-1:0][   BEAT_BYTES-1:0] found_r;
  logic                                                   stage_valid_r;
  beat_meta_t                                             meta_r;

  logic         [   SHORT_ENTRIES-1:0]                    done_r;
  logic         [   SHORT_ENTRIES-1:0]                    done_nxt;
  logic         [   SHORT_ENTRIES-1:0]                    event_valid;
  logic         [   SHORT_ENTRIES-1:0][        POS_W-1:0] event_pos;
  event_set_t                                             event_set;
  logic                                                   queue_push;
  logic                                                   queue_ready;
  logic                                                   queue_valid;
  event_set_t                                             queue_head;
  event_set_t   [     EVENT_QUEUE-1:0]                    queue_r;
  logic         [     QUEUE_PTR_W-1:0]                    head_ptr_r;
  logic         [     QUEUE_PTR_W-1:0]                    write_ptr_r;
  logic         [     QUEUE_PTR_W-1:0]                    newest_ptr;
  logic         [     QUEUE_PTR_W-1:0]                    target_ptr;
  logic         [   QUEUE_COUNT_W-1:0]                    queue_count_r;
  logic         [   QUEUE_COUNT_W-1:0]                    queue_count_nxt;
  logic                                                   newest_open_r;
  logic                                                   fold;
  logic                                                   load;
  logic         [   SHORT_ENTRIES-1:0]                    unused_hi;
  logic         [   SHORT_ENTRIES-1:0]                    unused_list;
  logic         [   SHORT_ENTRIES-1:0][        POS_W-1:0] stage_hi;

  logic         [   SHORT_ENTRIES-1:0]                    pending_r;
  logic         [   SHORT_ENTRIES-1:0]                    pending_nxt;
  logic         [   SHORT_ENTRIES-1:0][        POS_W-1:0] pos_r;
  list_ref_t    [   SHORT_ENTRIES-1:0]                    pool_list;
  logic                                                   end_pending_r;
  logic                                                   end_pending_nxt;
  pkt_end_t                                               pkt_end_r;
  logic         [   SHORT_ENTRIES-1:0][              1:0] block_rank;
  logic         [          BLOCKS-1:0][      TALLY_W-1:0] block_offset;
  logic         [         TALLY_W-1:0]                    pending_total;
  logic         [ TRANSFER_EVENTS-1:0][SHORT_ENTRIES-1:0] slot_select;
  logic         [   SHORT_ENTRIES-1:0]                    sent;
  logic                                                   fits;
  short_beat_t                                            out_beat;
  logic                                                   out_valid;
  logic                                                   out_ready;
  logic                                                   transfer;

  logic                                                   req_owned;
  short_entry_t [                 1:0][ SHORT_COPIES-1:0] copy_entry;
  short_entry_t                                           read_entry;
  logic                                                   owned_r;
  logic                                                   ack_r;
  logic         [TABLE_CMD_DATA_W-1:0]                    rdata_r;

  // Compare every entry at every end position from its lower bound on. Each
  // length is compared at fixed byte positions and then picked by the entry's
  // length, because a byte select that moves with the length costs a shifter
  // per byte.
  for (genvar n = 0; n < SHORT_ENTRIES; n++) begin : g_compare
    short_entry_t              entry;
    logic signed  [DIFF_W-1:0] lo_offset;

    assign entry = i_beat.meta.gen[0] ? entries_r[1][n] : entries_r[0][n];
    assign lo_offset = DIFF_W'(signed'({1'b0, entry.lo})) - DIFF_W'(i_beat.meta.base);
    assign unused_hi[n] = ^entry.hi;
    assign unused_list[n] = ^entry.list;
    assign stage_hi[n] = meta_r.gen[0] ? entries_r[1][n].hi : entries_r[0][n].hi;

    for (genvar o = 0; o < BEAT_BYTES; o++) begin : g_offset
      logic [SHORT_MAX_LEN-1:0] by_len;
      logic                     match;

      // Match every length that ends here
      always_comb begin
        for (int l = 0; l < SHORT_MAX_LEN; l++) begin
          by_len[l] = i_beat.short_valid[l][o];
          for (int j = 0; j <= l; j++) begin
            by_len[l] &= i_beat.span[8*(o+WINDOW_MAX-1-l+j)+:8] == entry.bytes[j];
          end
        end
      end

      always_comb begin
        case (entry.len)
          2'd1: match = by_len[0];
          2'd2: match = by_len[1];
          2'd3: match = by_len[2];
          default: match = 1'b0;
        endcase
      end

      assign found[n][o] = match && DIFF_W'(o) >= lo_offset;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else if (i_advance) begin
      stage_valid_r <= i_beat_valid && !i_beat.meta.rebuild_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      found_r <= found;
      meta_r  <= i_beat.meta;
    end
  end

  // Keep the first hit of each entry and check its upper bound
  always_comb begin
    for (int n = 0; n < SHORT_ENTRIES; n++) begin
      logic done;
      logic [OFFSET_W-1:0] first_offset;
      done = done_r[n] && !meta_r.payload_first;
      first_offset = '0;
      for (int o = BEAT_BYTES - 1; o >= 0; o--) begin
        if (found_r[n][o]) begin
          first_offset = OFFSET_W'(o);
        end
      end
      event_pos[n] = POS_W'(meta_r.base) + POS_W'(first_offset);
      event_valid[n] = !done && |found_r[n] && event_pos[n] <= stage_hi[n];
      done_nxt[n] = done || |found_r[n];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
    end else if (i_advance && stage_valid_r) begin
      done_r <= done_nxt;
    end
  end

  // Queue the events of a beat
  assign queue_push = i_advance && stage_valid_r && (|event_valid || meta_r.last);

  always_comb begin
    event_set                     = '0;
    event_set.last                = meta_r.last;
    event_set.pkt_end.pkt_num     = meta_r.pkt_num;
    event_set.pkt_end.gen         = meta_r.gen;
    event_set.pkt_end.parse_flags = meta_r.parse_flags;
    event_set.pkt_end.flow_flags  = meta_r.flow_flags;
    event_set.pkt_end.mac_error   = meta_r.mac_error;
    event_set.pkt_end.truncated   = meta_r.truncated;
    event_set.valid               = event_valid;
    event_set.pos                 = event_pos;
  end

  // Fold a beat into the newest entry when that entry holds earlier beats of the
  // same packet and is not the head. An entry fires at most once a packet, so the
  // sets are disjoint, and the pool can then load several beats in one cycle and
  // catch up after an end marker has waited.
  assign fold = queue_count_r >= QUEUE_COUNT_W'(2) && newest_open_r;
  assign queue_ready = queue_count_r != QUEUE_COUNT_W'(EVENT_QUEUE) || fold;
  assign queue_valid = queue_count_r != '0;
  assign queue_head = queue_r[head_ptr_r];
  assign newest_ptr = write_ptr_r - 1'b1;
  assign target_ptr = fold ? newest_ptr : write_ptr_r;

  always_comb begin
    queue_count_nxt = queue_count_r;
    if (queue_push && !fold && !load) begin
      queue_count_nxt = queue_count_r + 1'b1;
    end else if (load && !(queue_push && !fold)) begin
      queue_count_nxt = queue_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_ptr_r    <= '0;
      write_ptr_r   <= '0;
      queue_count_r <= '0;
      newest_open_r <= 1'b0;
    end else begin
      queue_count_r <= queue_count_nxt;
      if (load) begin
        head_ptr_r <= head_ptr_r + 1'b1;
      end
      if (queue_push) begin
        newest_open_r <= !meta_r.last;
        if (!fold) begin
          write_ptr_r <= write_ptr_r + 1'b1;
        end
      end
    end
  end

  // Write or fold the event set
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < EVENT_QUEUE; e++) begin
      if (queue_push && target_ptr == QUEUE_PTR_W'(e)) begin
        queue_r[e].last    <= event_set.last;
        queue_r[e].pkt_end <= event_set.pkt_end;
        queue_r[e].valid   <= fold ? queue_r[e].valid | event_set.valid : event_set.valid;
        for (int n = 0; n < SHORT_ENTRIES; n++) begin
          if (event_set.valid[n]) begin
            queue_r[e].pos[n] <= event_set.pos[n];
          end
        end
      end
    end
  end

  // Count events as thermometer codes, in which bit i is set when more than i
  // events are pending. Adding two codes is then a small AND-OR, and the code
  // saturates one above a full transfer.
  function automatic logic [TALLY_W-1:0] add_tally(input logic [TALLY_W-1:0] left,
                                                   input logic [TALLY_W-1:0] right);
    logic [TALLY_W-1:0] sum;
    sum = left | right;
    for (int i = 1; i < TALLY_W; i++) begin
      for (int j = 0; j < i; j++) begin
        sum[i] = sum[i] | (left[j] & right[i-1-j]);
      end
    end
    return sum;
  endfunction

  // Rank the pending events, lowest entry first. A rank adds the entry's place in
  // its block of four to the block's offset, a prefix sum over the blocks, to keep
  // the pick a log-depth tree rather than a select chain across every entry.
  always_comb begin
    logic [BLOCKS-1:0][TALLY_W-1:0] sum;
    logic [BLOCKS-1:0][TALLY_W-1:0] prior;
    logic [2:0] count;

    sum = '0;
    for (int b = 0; b < BLOCKS; b++) begin
      count = '0;
      for (int j = 0; j < BLOCK; j++) begin
        block_rank[b*BLOCK+j] = count[1:0];
        count = count + 3'(pending_r[b*BLOCK+j]);
      end
      for (int i = 0; i < TALLY_W; i++) begin
        sum[b][i] = int'(count) > i;
      end
    end

    for (int level = 0; level < LEVELS; level++) begin
      prior = sum;
      for (int b = 1 << level; b < BLOCKS; b++) begin
        sum[b] = add_tally(prior[b], prior[b-(1<<level)]);
      end
    end

    block_offset[0] = '0;
    for (int b = 1; b < BLOCKS; b++) begin
      block_offset[b] = sum[b-1];
    end
    pending_total = sum[BLOCKS-1];
  end

  // Give each event ranked inside the transfer its slot
  always_comb begin
    logic [TALLY_W:0] at_least;
    for (int n = 0; n < SHORT_ENTRIES; n++) begin
      at_least = {block_offset[n/BLOCK], 1'b1};
      sent[n]  = 1'b0;
      for (int k = 0; k < TRANSFER_EVENTS; k++) begin
        slot_select[k][n] = 1'b0;
      end
      for (int rank = 0; rank < BLOCK; rank++) begin
        if (block_rank[n] == 2'(rank)) begin
          sent[n] = pending_r[n] && !at_least[TRANSFER_EVENTS-rank];
          for (int k = rank; k < TRANSFER_EVENTS; k++) begin
            slot_select[k][n] = pending_r[n] && at_least[k-rank] && !at_least[k-rank+1];
          end
        end
      end
    end
  end

  // Take each rule list from the pool's bank. Table commands are refused while
  // packets of that bank are in flight, so the entries cannot change under the pool.
  for (genvar n = 0; n < SHORT_ENTRIES; n++) begin : g_pool_list
    assign pool_list[n] = pkt_end_r.gen[0] ? entries_r[1][n].list : entries_r[0][n].list;
  end

  // Gather the chosen events as wide OR reductions
  always_comb begin
    logic [SHORT_ENTRIES-1:0] column;
    logic [SHORT_W-1:0] entry;

    out_beat      = '0;
    out_beat.bank = pkt_end_r.gen[0];
    for (int k = 0; k < TRANSFER_EVENTS; k++) begin
      for (int i = 0; i < POS_W; i++) begin
        for (int n = 0; n < SHORT_ENTRIES; n++) begin
          column[n] = pos_r[n][i];
        end
        out_beat.events[k].end_pos[i] = |(slot_select[k] & column);
      end
      for (int i = 0; i < $bits(list_ref_t); i++) begin
        for (int n = 0; n < SHORT_ENTRIES; n++) begin
          column[n] = pool_list[n][i];
        end
        out_beat.events[k].list[i] = |(slot_select[k] & column);
      end
      for (int i = 0; i < SHORT_W; i++) begin
        for (int n = 0; n < SHORT_ENTRIES; n++) begin
          column[n] = 1'((n >> i) & 1);
        end
        entry[i] = |(slot_select[k] & column);
      end
      if (pending_total[k]) begin
        out_beat.valid[k] = 1'b1;
        out_beat.events[k].string_id = STRING_ID_W'(SHORT_ID_BASE) + STRING_ID_W'(entry);
      end
    end
    if (end_pending_r && fits) begin
      out_beat.is_end  = 1'b1;
      out_beat.pkt_end = pkt_end_r;
    end
  end

  // Send while events or the end marker wait. Events of the packet in the pool
  // merge in with any transfer, because an entry has at most one event per
  // packet, and the next packet loads as the end marker leaves. Nothing loads
  // while the skid buffer refuses a transfer, which must then stay stable.
  assign fits      = !pending_total[TRANSFER_EVENTS];
  assign out_valid = pending_total[0] || end_pending_r;
  assign transfer  = out_valid && out_ready;
  assign o_accept  = queue_ready;
  assign load      = queue_valid && (!out_valid || out_ready) && (!end_pending_r || fits);

  always_comb begin
    pending_nxt     = pending_r;
    end_pending_nxt = end_pending_r;
    if (transfer) begin
      pending_nxt = pending_r & ~sent;
      if (fits) begin
        end_pending_nxt = 1'b0;
      end
    end
    if (load) begin
      pending_nxt     = pending_nxt | queue_head.valid;
      end_pending_nxt = queue_head.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r     <= '0;
      end_pending_r <= 1'b0;
    end else begin
      pending_r     <= pending_nxt;
      end_pending_r <= end_pending_nxt;
    end
  end

  // Hold the positions and end record of the pool
  always_ff @(posedge i_clk) begin
    if (load) begin
      pkt_end_r <= queue_head.pkt_end;
    end
    for (int n = 0; n < SHORT_ENTRIES; n++) begin
      if (load && queue_head.valid[n]) begin
        pos_r[n] <= queue_head.pos[n];
      end
    end
  end

  thr_skid #(
      .WIDTH($bits(short_beat_t))
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_valid),
      .o_ready(out_ready),
      .i_data (out_beat),
      .o_valid(o_short_valid),
      .i_ready(i_short_ready),
      .o_data (o_short)
  );

  // Beat fields the comparator does not use
  logic unused_fields;
  assign unused_fields = ^{i_beat.end_valid, meta_r, unused_hi, unused_list};

  // Serve the short-string table
  assign req_owned = i_table_req_valid && i_table_req.table_id == TABLE_SHORT;

  // Give every group of entries its own copy of the command, loaded only when
  // the group is named so that synthesis keeps the copies apart
  for (genvar bank = 0; bank < 2; bank++) begin : g_entry_bank
    for (genvar g = 0; g < SHORT_COPIES; g++) begin : g_entry_copy
      logic                            copy_load;
      logic                            write_r;
      logic                            read_r;
      logic         [COPY_ENTRY_W-1:0] slot_r;
      short_entry_t                    entry_r;

      assign copy_load = req_owned && i_table_req.bank == 1'(bank)
          && (TABLE_INDEX_W'(i_table_req.index[SHORT_W-1:0]) >> COPY_ENTRY_W) == TABLE_INDEX_W'(g);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          write_r <= 1'b0;
          read_r  <= 1'b0;
        end else begin
          write_r <= copy_load && i_table_req.write;
          read_r  <= copy_load && !i_table_req.write;
        end
      end

      always_ff @(posedge i_clk) begin
        if (copy_load) begin
          slot_r <= i_table_req.index[COPY_ENTRY_W-1:0];
          entry_r <= '{
              bytes: i_table_req.data[23:0],
              len: i_table_req.data[25:24],
              lo: i_table_req.data[32+:POS_W],
              hi: i_table_req.data[48+:POS_W],
              list: '{
                  count: i_table_req.data[80+:LIST_COUNT_W],
                  pointer: i_table_req.data[64+:RULE_LIST_W]
              }
          };
        end
      end

      // Write one entry, decoded per entry to keep the reads at fixed positions
      for (genvar n = 0; n < SHORT_COPY_ENTRIES; n++) begin : g_entry
        always_ff @(posedge i_clk) begin
          if (write_r && slot_r == COPY_ENTRY_W'(n)) begin
            entries_r[bank][g*SHORT_COPY_ENTRIES+n] <= entry_r;
          end
        end
      end

      // Read one entry of the group
      always_comb begin
        copy_entry[bank][g] = '0;
        if (read_r) begin
          copy_entry[bank][g] = entries_r[bank][g*SHORT_COPY_ENTRIES+int'(slot_r)];
        end
      end
    end
  end

  // Merge the group reads
  always_comb begin
    read_entry = '0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int g = 0; g < SHORT_COPIES; g++) begin
        read_entry |= copy_entry[bank][g];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= 1'b0;
      ack_r   <= 1'b0;
      rdata_r <= '0;
    end else begin
      owned_r <= req_owned;
      ack_r <= owned_r;
      rdata_r <= {
        3'b000,
        read_entry.list.count,
        (16 - RULE_LIST_W)'(0),
        read_entry.list.pointer,
        2'b00,
        read_entry.hi,
        2'b00,
        read_entry.lo,
        6'b0,
        read_entry.len,
        read_entry.bytes
      };
    end
  end

  assign o_table_ack   = ack_r;
  assign o_table_rdata = TABLE_DATA_W'(rdata_r);

  // verilog_format: off
`ifndef SYNTHESIS
  logic open_r;
  logic [SHORT_ENTRIES-1:0][PKT_NUM_W-1:0] event_pkt_r;
  logic [SHORT_ENTRIES-1:0] other_packet;

  // Track a packet whose last beat has not reached the pool
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (load) begin
      open_r <= !queue_head.last;
    end
  end

  // Note the packet of every event as it enters the pool
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < SHORT_ENTRIES; n++) begin
      if (load && queue_head.valid[n]) begin
        event_pkt_r[n] <= queue_head.pkt_end.pkt_num;
      end
    end
  end

  always_comb begin
    for (int n = 0; n < SHORT_ENTRIES; n++) begin
      other_packet[n] = sent[n] && event_pkt_r[n] != pkt_end_r.pkt_num;
    end
  end

  a_push_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> queue_ready);

  a_fold_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    queue_push && fold |-> (queue_r[newest_ptr].valid & event_set.valid) == '0
    && queue_r[newest_ptr].pkt_end.pkt_num == event_set.pkt_end.pkt_num);

  a_merge_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load && !end_pending_r |-> (queue_head.valid & pending_r) == '0);

  a_merge_same_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load && open_r |-> queue_head.pkt_end.pkt_num == pkt_end_r.pkt_num);

  a_transfer_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid |-> $countones(sent) == $countones(out_beat.valid)
    && $countones(sent) == ($countones(pending_r) < TRANSFER_EVENTS ? $countones(pending_r) : TRANSFER_EVENTS));

  a_transfer_one_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid |-> other_packet == '0 && $countones(out_beat.valid) <= TRANSFER_EVENTS);

  a_end_after_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid && out_beat.is_end |-> end_pending_r && (pending_r & ~sent) == '0);

  a_pool_bank_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_owned && i_table_req.write && out_valid |-> i_table_req.bank != pkt_end_r.gen[0]);

  a_short_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_owned |-> 32'(i_table_req.index) < SHORT_ENTRIES);

  a_ack_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_owned |-> ##2 o_table_ack);
`endif
  // verilog_format: on

endmodule
