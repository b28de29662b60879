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
  } short_entry_t;

  typedef struct packed {
    logic                                last;
    pkt_end_t                            pkt_end;
    logic [SHORT_ENTRIES-1:0]            valid;
    logic [SHORT_ENTRIES-1:0][POS_W-1:0] pos;
  } event_set_t;

  localparam int EVENT_QUEUE = 8;
  localparam int SHORT_COPIES = SHORT_ENTRIES / SHORT_COPY_ENTRIES;
  localparam int COPY_ENTRY_W = $clog2(SHORT_COPY_ENTRIES);

  short_entry_t [                      1:0][SHORT_ENTRIES-1:0] entries_r;
  logic         [        SHORT_ENTRIES-1:0][   BEAT_BYTES-1:0] found;
  logic         [        SHORT_ENTRIES-1:0][   BEAT_BYTES-1:0] found_r;
  logic                                                        stage_valid_r;
  beat_meta_t                                                  meta_r;

  logic         [        SHORT_ENTRIES-1:0]                    done_r;
  logic         [        SHORT_ENTRIES-1:0]                    done_nxt;
  logic         [        SHORT_ENTRIES-1:0]                    event_valid;
  logic         [        SHORT_ENTRIES-1:0][        POS_W-1:0] event_pos;
  event_set_t                                                  event_set;
  logic                                                        queue_push;
  logic                                                        queue_ready;
  logic                                                        queue_valid;
  event_set_t                                                  queue_head;
  logic         [$clog2(EVENT_QUEUE+1)-1:0]                    queue_count;
  logic                                                        load;
  logic         [        SHORT_ENTRIES-1:0]                    unused_hi;
  logic         [        SHORT_ENTRIES-1:0][        POS_W-1:0] stage_hi;

  logic                                                        hold_r;
  logic         [        SHORT_ENTRIES-1:0]                    pending_r;
  logic         [        SHORT_ENTRIES-1:0][        POS_W-1:0] pos_r;
  logic                                                        end_pending_r;
  pkt_end_t                                                    pkt_end_r;
  logic         [        SHORT_ENTRIES-1:0]                    picked;
  short_beat_t                                                 out_beat;
  logic                                                        out_valid;
  logic                                                        out_ready;
  logic                                                        finishing;

  logic                                                        req_owned;
  short_entry_t [                      1:0][ SHORT_COPIES-1:0] copy_entry;
  short_entry_t                                                read_entry;
  logic                                                        owned_r;
  logic                                                        ack_r;
  logic         [                     63:0]                    rdata_r;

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

  // Queue the events of a beat, then send one per entry group and cycle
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

  thr_fifo #(
      .DEPTH(EVENT_QUEUE),
      .WIDTH($bits(event_set_t))
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(queue_push),
      .o_ready(queue_ready),
      .i_data (event_set),
      .o_valid(queue_valid),
      .i_ready(load),
      .o_data (queue_head),
      .o_count(queue_count)
  );

  always_comb begin
    picked        = '0;
    out_beat      = '0;
    out_beat.bank = pkt_end_r.gen[0];
    for (int k = 0; k < SHORT_EVENTS_PER_BEAT; k++) begin
      int chosen;
      chosen = -1;
      for (int i = SHORT_GROUP - 1; i >= 0; i--) begin
        if (pending_r[i*SHORT_EVENTS_PER_BEAT+k]) begin
          chosen = i * SHORT_EVENTS_PER_BEAT + k;
        end
      end
      if (chosen >= 0) begin
        picked[chosen] = 1'b1;
        out_beat.valid[k] = 1'b1;
        out_beat.events[k].string_id = STRING_ID_W'(SHORT_ID_BASE + chosen);
        out_beat.events[k].end_pos = pos_r[chosen];
      end
    end
    if (pending_r == '0) begin
      out_beat.is_end  = 1'b1;
      out_beat.pkt_end = pkt_end_r;
    end
  end

  assign out_valid = hold_r && (pending_r != '0 || end_pending_r);
  assign finishing = out_valid && out_ready && (pending_r == '0 || ((pending_r & ~picked) == '0
      && !end_pending_r));
  assign o_accept = queue_ready;
  assign load = queue_valid && (!hold_r || finishing);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r        <= 1'b0;
      pending_r     <= '0;
      end_pending_r <= 1'b0;
    end else if (load) begin
      hold_r        <= 1'b1;
      pending_r     <= queue_head.valid;
      end_pending_r <= queue_head.last;
    end else if (out_valid && out_ready) begin
      pending_r <= pending_r & ~picked;
      if (pending_r == '0) begin
        end_pending_r <= 1'b0;
      end
      if (finishing) begin
        hold_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      pos_r     <= queue_head.pos;
      pkt_end_r <= queue_head.pkt_end;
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
  assign unused_fields = ^{i_beat.end_valid, meta_r, unused_hi, queue_count};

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
              hi: i_table_req.data[48+:POS_W]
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
        2'b00, read_entry.hi, 2'b00, read_entry.lo, 6'b0, read_entry.len, read_entry.bytes
      };
    end
  end

  assign o_table_ack   = ack_r;
  assign o_table_rdata = TABLE_DATA_W'(rdata_r);

  // verilog_format: off
`ifndef SYNTHESIS
  a_push_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> queue_ready);

  a_end_after_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid && out_beat.is_end |-> pending_r == '0 && end_pending_r);

  a_short_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_owned |-> 32'(i_table_req.index) < SHORT_ENTRIES);

  a_ack_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_owned |-> ##2 o_table_ack);
`endif
  // verilog_format: on

endmodule
