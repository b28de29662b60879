// Matcher H3 hash stage

module thr_matcher_hash
  import thr_pkg::*;
  import thr_matcher_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_advance,

    input logic       i_beat_valid,
    input work_beat_t i_beat,

    output logic       o_beat_valid,
    output hash_beat_t o_beat,

    input  logic                          i_table_req_valid,
    input  table_cmd_t                    i_table_req,
    output logic                          o_table_ack,
    output logic       [TABLE_DATA_W-1:0] o_table_rdata
);

  localparam int SEEDS = BLOOM_HASHES * H3_ROWS_PER_HASH;
  localparam int SEED_INDEX_W = $clog2(SEEDS);
  localparam int SEED_COPIES = SEEDS / SEED_COPY_ROWS;
  localparam int COPY_ROW_W = $clog2(SEED_COPY_ROWS);

  typedef logic [BLOOM_CLASSES-1:0][BLOOM_HASHES-1:0][BEAT_BYTES-1:0][HASH_GROUPS-1:0][BLOOM_HASH_W-1:0] partial_t;
  typedef logic [BLOOM_CLASSES-1:0][BLOOM_HASHES-1:0][BEAT_BYTES-1:0][BLOOM_HASH_W-1:0] hash_set_t;

  logic       [             1:0][       SEEDS-1:0][BLOOM_HASH_W-1:0] seeds_r;
  logic       [       SEEDS-1:0][BLOOM_HASH_W-1:0]                   seeds;
  partial_t                                                          partial;
  hash_set_t                                                         folded;
  hash_beat_t                                                        beat;

  logic                                                              req_owned;
  logic       [             1:0][ SEED_COPIES-1:0][BLOOM_HASH_W-1:0] copy_rdata;
  logic       [BLOOM_HASH_W-1:0]                                     rdata;
  logic                                                              owned_r;
  logic                                                              ack_r;
  logic       [BLOOM_HASH_W-1:0]                                     rdata_r;

  // Pick the seeds of the beat's bank
  assign seeds = i_beat.meta.gen[0] ? seeds_r[1] : seeds_r[0];

  // XOR the seed rows of each four-byte group. Each hash bit is the parity of the
  // window bits ANDed with one column of seed bits.
  for (genvar c = 0; c < BLOOM_CLASSES; c++) begin : g_class
    for (genvar h = 0; h < BLOOM_HASHES; h++) begin : g_hash
      for (genvar k = 0; k < BLOOM_HASH_W; k++) begin : g_bit
        logic [8*window_bytes(c)-1:0] column;

        for (genvar r = 0; r < 8 * window_bytes(c); r++) begin : g_row
          assign column[r] = seeds[h*H3_ROWS_PER_HASH+seed_base(c)+r][k];
        end

        for (genvar o = 0; o < BEAT_BYTES; o++) begin : g_offset
          localparam int WINDOW_LSB = 8 * (o + WINDOW_MAX - window_bytes(c));

          for (genvar g = 0; g < HASH_GROUPS; g++) begin : g_group
            localparam int GROUP_LSB = 8 * GROUP_BYTES * g;

            if (GROUP_BYTES * g < window_bytes(c)) begin : g_used
              assign partial[c][h][o][g][k] = ^(i_beat.span[WINDOW_LSB+GROUP_LSB+:8*GROUP_BYTES]
                                                & column[GROUP_LSB+:8*GROUP_BYTES]);
            end else begin : g_unused
              assign partial[c][h][o][g][k] = 1'b0;
            end
          end
        end
      end
    end
  end

  // Fold the groups into the hash values in the same cycle, at most seven
  // XOR levels for the 16-byte class. Each value is folded in its own block,
  // because a loop over the whole beat costs the front end a copy of the beat
  // per step.
  for (genvar c = 0; c < BLOOM_CLASSES; c++) begin : g_fold_class
    for (genvar h = 0; h < BLOOM_HASHES; h++) begin : g_fold_hash
      for (genvar o = 0; o < BEAT_BYTES; o++) begin : g_fold_offset
        always_comb begin
          folded[c][h][o] = '0;
          for (int g = 0; g < HASH_GROUPS; g++) begin
            folded[c][h][o] ^= partial[c][h][o][g];
          end
        end
      end
    end
  end

  always_comb begin
    beat           = '0;
    beat.meta      = i_beat.meta;
    beat.data      = i_beat.span[SPAN_W-1-:DATA_W];
    beat.end_valid = i_beat.end_valid;
    beat.hash      = folded;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_beat_valid <= 1'b0;
    end else if (i_advance) begin
      o_beat_valid <= i_beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      o_beat <= beat;
    end
  end

  // Beat field the hash stage does not pass on
  logic unused_beat;
  assign unused_beat = ^i_beat.short_valid;

  // Serve the seed table
  assign req_owned   = i_table_req_valid && i_table_req.table_id == TABLE_H3_SEED;

  // Give every group of seed rows its own copy of the command. The copy loads
  // only when its group is named, so synthesis cannot merge the copies back into
  // one register with the fan-out of the whole table.
  for (genvar bank = 0; bank < 2; bank++) begin : g_seed_bank
    for (genvar g = 0; g < SEED_COPIES; g++) begin : g_seed_copy
      logic                    copy_load;
      logic                    write_r;
      logic                    read_r;
      logic [  COPY_ROW_W-1:0] row_r;
      logic [BLOOM_HASH_W-1:0] data_r;

      assign copy_load = req_owned && i_table_req.bank == 1'(bank)
          && i_table_req.index[SEED_INDEX_W-1:COPY_ROW_W] == (SEED_INDEX_W - COPY_ROW_W)'(g);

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
          row_r  <= i_table_req.index[COPY_ROW_W-1:0];
          data_r <= i_table_req.data[BLOOM_HASH_W-1:0];
        end
      end

      // Write one row of the group
      for (genvar r = 0; r < SEED_COPY_ROWS; r++) begin : g_row
        always_ff @(posedge i_clk) begin
          if (write_r && row_r == COPY_ROW_W'(r)) begin
            seeds_r[bank][g*SEED_COPY_ROWS+r] <= data_r;
          end
        end
      end

      // Read one row of the group
      always_comb begin
        copy_rdata[bank][g] = '0;
        if (read_r) begin
          copy_rdata[bank][g] = seeds_r[bank][g*SEED_COPY_ROWS+int'(row_r)];
        end
      end
    end
  end

  // Merge the group reads
  always_comb begin
    rdata = '0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int g = 0; g < SEED_COPIES; g++) begin
        rdata |= copy_rdata[bank][g];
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
      ack_r   <= owned_r;
      rdata_r <= rdata;
    end
  end

  assign o_table_ack   = ack_r;
  assign o_table_rdata = TABLE_DATA_W'(rdata_r);

  // verilog_format: off
`ifndef SYNTHESIS
  a_seed_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_owned |-> 32'(i_table_req.index) < SEEDS);

  a_ack_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_owned |-> ##2 o_table_ack);
`endif
  // verilog_format: on

endmodule
