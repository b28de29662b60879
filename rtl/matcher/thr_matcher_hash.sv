// Matcher H3 hash stages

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
    input  table_req_t                    i_table_req,
    output logic                          o_table_ack,
    output logic       [TABLE_DATA_W-1:0] o_table_rdata
);

  localparam int SEEDS = BLOOM_HASHES * H3_ROWS_PER_HASH;
  localparam int SEED_INDEX_W = $clog2(SEEDS);

  typedef logic [BLOOM_CLASSES-1:0][BLOOM_HASHES-1:0][BEAT_BYTES-1:0][HASH_GROUPS-1:0][BLOOM_HASH_W-1:0] partial_t;

  logic       [BLOOM_HASH_W-1:0] seeds_r       [    2] [SEEDS];
  logic       [BLOOM_HASH_W-1:0] seeds         [SEEDS];
  partial_t                      partial;
  partial_t                      partial_r;
  logic                          stage_valid_r;
  work_beat_t                    stage_r;
  hash_beat_t                    beat;

  logic                          req_owned;
  logic                          ack_r;
  logic       [BLOOM_HASH_W-1:0] rdata_r;

  // Pick the seeds of the beat's bank
  for (genvar i = 0; i < SEEDS; i++) begin : g_seed
    assign seeds[i] = seeds_r[i_beat.meta.gen[0]][i];
  end

  // XOR the seed rows of each four-byte group. Each hash bit is the parity of the
  // window bits ANDed with one column of seed bits, which keeps every group a
  // balanced tree of 32 inputs.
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else if (i_advance) begin
      stage_valid_r <= i_beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      stage_r   <= i_beat;
      partial_r <= partial;
    end
  end

  // Fold the groups into the hash values
  always_comb begin
    beat           = '0;
    beat.meta      = stage_r.meta;
    beat.data      = stage_r.span[SPAN_W-1-:DATA_W];
    beat.end_valid = stage_r.end_valid;
    for (int c = 0; c < BLOOM_CLASSES; c++) begin
      for (int h = 0; h < BLOOM_HASHES; h++) begin
        for (int o = 0; o < BEAT_BYTES; o++) begin
          for (int g = 0; g < HASH_GROUPS; g++) begin
            beat.hash[c][h][o] ^= partial_r[c][h][o][g];
          end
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
      o_beat <= beat;
    end
  end

  // Stage fields the hash stages do not pass on
  logic unused_stage;
  assign unused_stage = ^{stage_r.span[SPAN_W-DATA_W-1:0], stage_r.short_valid};

  // Serve the seed table
  assign req_owned = i_table_req_valid && i_table_req.table_id == TABLE_H3_SEED;

  always_ff @(posedge i_clk) begin
    if (req_owned && i_table_req.write) begin
      seeds_r[i_table_req.bank][i_table_req.index[SEED_INDEX_W-1:0]] <=
          i_table_req.data[BLOOM_HASH_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r   <= 1'b0;
      rdata_r <= '0;
    end else begin
      ack_r   <= req_owned;
      rdata_r <= '0;
      if (req_owned && !i_table_req.write) begin
        rdata_r <= seeds_r[i_table_req.bank][i_table_req.index[SEED_INDEX_W-1:0]];
      end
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_owned |=> o_table_ack);
`endif
  // verilog_format: on

endmodule
