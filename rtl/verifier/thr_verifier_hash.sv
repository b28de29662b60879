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

  // XOR the seed rows of each four-byte group of every class
  always_comb begin
    partial = '0;
    for (int c = 0; c < BLOOM_CLASSES; c++) begin
      for (int h = 0; h < VERIFY_HASHES; h++) begin
        for (int j = 0; j < window_bytes(c); j++) begin
          for (int b = 0; b < 8; b++) begin
            if (i_cand.bytes[8*j+b]) begin
              partial[h][group_base(c)+j/GROUP_BYTES] ^= seeds[h][seed_base(c)+8*j+b];
            end
          end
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
