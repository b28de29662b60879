// Verifier H3 hashes

module thr_verifier_hash
  import thr_pkg::*;
  import thr_verifier_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_advance,

    input logic       i_valid,
    input lane_cand_t i_cand,
    input seed_set_t  i_seeds,

    output logic                      o_valid,
    output lane_cand_t                o_cand,
    output logic       [BUCKET_W-1:0] o_hash0,
    output logic       [BUCKET_W-1:0] o_hash1
);

  typedef logic [VERIFY_HASHES-1:0][HASH_GROUPS-1:0][BUCKET_W-1:0] partial_t;

  logic       [VERIFY_HASHES-1:0][H3_ROWS_PER_HASH-1:0][BUCKET_W-1:0] seeds;
  partial_t                                                           partial;
  partial_t                                                           partial_r;
  logic                                                               valid_r;
  lane_cand_t                                                         cand_r;

  // Pick the seeds of the candidate's bank
  assign seeds = i_seeds[i_cand.bank];

  // XOR the seed rows of each four-byte group of every class. Each hash bit is
  // the parity of the group's bits ANDed with one column of seed bits, which
  // maps to a balanced XOR tree rather than a chain of one stage per bit.
  for (genvar c = 0; c < BLOOM_CLASSES; c++) begin : g_class
    for (genvar h = 0; h < VERIFY_HASHES; h++) begin : g_hash
      for (genvar g = 0; g < window_bytes(c) / GROUP_BYTES; g++) begin : g_group
        localparam int GROUP_LSB = 8 * GROUP_BYTES * g;

        for (genvar k = 0; k < BUCKET_W; k++) begin : g_bit
          logic [8*GROUP_BYTES-1:0] column;

          for (genvar r = 0; r < 8 * GROUP_BYTES; r++) begin : g_row
            assign column[r] = seeds[h][seed_base(c)+GROUP_LSB+r][k];
          end

          assign partial[h][group_base(c)+g][k] = ^(i_cand.bytes[GROUP_LSB+:8*GROUP_BYTES] & column);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (i_advance) begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      cand_r    <= i_cand;
      partial_r <= partial;
    end
  end

  // Fold the groups of the candidate's class
  always_comb begin
    o_hash0 = '0;
    o_hash1 = '0;
    for (int c = 0; c < BLOOM_CLASSES; c++) begin
      if (cand_r.bloom_class == 2'(c)) begin
        for (int g = 0; g < window_bytes(c) / GROUP_BYTES; g++) begin
          o_hash0 ^= partial_r[0][group_base(c)+g];
          o_hash1 ^= partial_r[1][group_base(c)+g];
        end
      end
    end
  end

  assign o_valid = valid_r;
  assign o_cand  = cand_r;

endmodule
