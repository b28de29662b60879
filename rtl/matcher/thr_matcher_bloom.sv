// Matcher Bloom lookups

module thr_matcher_bloom
  import thr_pkg::*;
  import thr_matcher_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_advance,

    input logic       i_beat_valid,
    input hash_beat_t i_beat,

    output logic      o_beat_valid,
    output hit_beat_t o_beat,

    input  logic                          i_table_req_valid,
    input  table_cmd_t                    i_table_req,
    output logic                          o_table_ack,
    output logic       [TABLE_DATA_W-1:0] o_table_rdata
);

  localparam int WORD_INDEX_W = $clog2(BLOOM_WORDS);
  localparam int BIT_INDEX_W = $clog2(BLOOM_WORD_BITS);
  localparam int TABLES = BLOOM_CLASSES * BLOOM_HASHES;

  typedef logic [BLOOM_CLASSES-1:0][BLOOM_HASHES-1:0][BEAT_BYTES-1:0][BIT_INDEX_W-1:0] bit_index_t;

  logic [BLOOM_WORD_BITS-1:0] rdata[2][BLOOM_CLASSES][BLOOM_HASHES][BEAT_BYTES];
  logic stage_valid_r;
  beat_meta_t meta_r;
  logic [DATA_W-1:0] data_r;
  logic [BLOOM_CLASSES-1:0][BEAT_BYTES-1:0] end_valid_r;
  bit_index_t bit_index_r;
  logic [BLOOM_CLASSES-1:0][BLOOM_HASHES-1:0][BEAT_BYTES-1:0] table_bit;
  logic [BLOOM_CLASSES-1:0][BEAT_BYTES-1:0] hits;
  logic lookup;

  logic req_owned;
  logic [3:0] req_table;
  logic owned_r;
  logic read_r;
  logic read_bank_r;
  logic [3:0] read_table_r;
  logic ack_r;
  logic [BLOOM_WORD_BITS-1:0] rdata_r;

  assign lookup = i_advance && i_beat_valid;

  // Decode table commands
  assign req_table = 4'(i_table_req.table_id - TABLE_BLOOM_BASE);
  assign req_owned = i_table_req_valid && i_table_req.table_id >= TABLE_BLOOM_BASE
      && i_table_req.table_id < TABLE_BLOOM_BASE + TABLE_ID_W'(TABLES);

  // One table copy per bank, class, hash and end offset. The copies of one
  // table share a registered copy of the command, loaded only when the table is
  // named so that synthesis keeps the copies of different tables apart.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar c = 0; c < BLOOM_CLASSES; c++) begin : g_class
      for (genvar h = 0; h < BLOOM_HASHES; h++) begin : g_hash
        logic                       table_hit;
        logic                       write_r;
        logic                       fetch_r;
        logic [   WORD_INDEX_W-1:0] addr_r;
        logic [BLOOM_WORD_BITS-1:0] wdata_r;

        assign table_hit = req_owned && i_table_req.bank == 1'(bank)
            && req_table == 4'(c * BLOOM_HASHES + h);

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            write_r <= 1'b0;
            fetch_r <= 1'b0;
          end else begin
            write_r <= table_hit && i_table_req.write;
            fetch_r <= table_hit && !i_table_req.write;
          end
        end

        always_ff @(posedge i_clk) begin
          if (table_hit) begin
            addr_r  <= i_table_req.index[WORD_INDEX_W-1:0];
            wdata_r <= i_table_req.data[BLOOM_WORD_BITS-1:0];
          end
        end

        for (genvar o = 0; o < BEAT_BYTES; o++) begin : g_offset
          logic                    lookup_en;
          logic                    table_en;
          logic [WORD_INDEX_W-1:0] addr;

          assign lookup_en = lookup && i_beat.meta.gen[0] == 1'(bank) && i_beat.end_valid[c][o];
          assign table_en = write_r || (fetch_r && o == 0);
          assign addr = table_en ? addr_r : i_beat.hash[c][h][o][BLOOM_HASH_W-1-:WORD_INDEX_W];

          thr_ram_1p #(
              .DEPTH(BLOOM_WORDS),
              .WIDTH(BLOOM_WORD_BITS),
              .MACRO(1'b1)
          ) u_table (
              .i_clk  (i_clk),
              .i_en   (lookup_en || table_en),
              .i_write(write_r),
              .i_addr (addr),
              .i_wdata(wdata_r),
              .o_rdata(rdata[bank][c][h][o])
          );

          // verilog_format: off
`ifndef SYNTHESIS
          a_port_free :
          assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lookup_en && table_en));
`endif
          // verilog_format: on
        end
      end
    end
  end

  // Hold the beat beside the table reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else if (i_advance) begin
      stage_valid_r <= i_beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      meta_r      <= i_beat.meta;
      data_r      <= i_beat.data;
      end_valid_r <= i_beat.end_valid;
      for (int c = 0; c < BLOOM_CLASSES; c++) begin
        for (int h = 0; h < BLOOM_HASHES; h++) begin
          for (int o = 0; o < BEAT_BYTES; o++) begin
            bit_index_r[c][h][o] <= i_beat.hash[c][h][o][BIT_INDEX_W-1:0];
          end
        end
      end
    end
  end

  // A window hits when all four bits are set
  always_comb begin
    for (int c = 0; c < BLOOM_CLASSES; c++) begin
      for (int o = 0; o < BEAT_BYTES; o++) begin
        hits[c][o] = end_valid_r[c][o];
        for (int h = 0; h < BLOOM_HASHES; h++) begin
          hits[c][o] &= table_bit[c][h][o];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_beat_valid <= 1'b0;
    end else if (i_advance) begin
      o_beat_valid <= stage_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      o_beat.meta <= meta_r;
      o_beat.data <= data_r;
      o_beat.hits <= hits;
    end
  end

  // Answer table commands three cycles on, after the registered copy and the
  // table access
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= 1'b0;
      read_r  <= 1'b0;
      ack_r   <= 1'b0;
    end else begin
      owned_r <= req_owned;
      read_r  <= owned_r;
      ack_r   <= read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_owned) begin
      read_bank_r  <= i_table_req.bank;
      read_table_r <= i_table_req.write ? 4'hf : req_table;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else begin
      rdata_r <= '0;
      if (read_r && read_table_r != 4'hf) begin
        for (int c = 0; c < BLOOM_CLASSES; c++) begin
          for (int h = 0; h < BLOOM_HASHES; h++) begin
            if (read_table_r == 4'(c * BLOOM_HASHES + h)) begin
              rdata_r <= read_bank_r ? rdata[1][c][h][0] : rdata[0][c][h][0];
            end
          end
        end
      end
    end
  end

  assign o_table_ack   = ack_r;
  assign o_table_rdata = TABLE_DATA_W'(rdata_r);

  // Select each table's bit from the beat's bank. Each word is picked on
  // its own, because an index into the whole array costs the front end a
  // copy of every table output per lookup.
  for (genvar c = 0; c < BLOOM_CLASSES; c++) begin : g_pick_class
    for (genvar h = 0; h < BLOOM_HASHES; h++) begin : g_pick_hash
      for (genvar o = 0; o < BEAT_BYTES; o++) begin : g_pick_offset
        logic [BLOOM_WORD_BITS-1:0] word;
        assign word = meta_r.gen[0] ? rdata[1][c][h][o] : rdata[0][c][h][o];
        assign table_bit[c][h][o] = word[bit_index_r[c][h][o]];
      end
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  a_word_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_owned |-> 32'(i_table_req.index) < BLOOM_WORDS);

  a_ack_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_owned |-> ##3 o_table_ack);
`endif
  // verilog_format: on

endmodule
