// Signature store of one lane

module thr_verifier_store
  import thr_pkg::*;
  import thr_verifier_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_read,
    input logic [         1:0] i_class,
    input logic                i_bank,
    input logic [BUCKET_W-1:0] i_bucket,

    input logic        i_table_valid,
    input lane_table_t i_table,

    output entry_head_t [BUCKET_ENTRIES-1:0]                   o_heads,
    output logic        [BUCKET_ENTRIES-1:0][MAX_STRING*8-1:0] o_bytes
);

  localparam int DEPTH = BANKS * BUCKETS;
  localparam int ADDR_W = $clog2(DEPTH);

  logic                                                                  table_hit;
  logic        [              1:0]                                       access_class;
  logic        [       ADDR_W-1:0]                                       access_addr;
  logic        [              1:0]                                       class_r;
  entry_head_t [BLOOM_CLASSES-1:0][BUCKET_ENTRIES-1:0]                   heads;
  logic        [BLOOM_CLASSES-1:0][BUCKET_ENTRIES-1:0][MAX_STRING*8-1:0] bytes;

  // Choose between the lane and a table command
  assign table_hit = i_table_valid && i_table.kind == KIND_SIG && (i_table.write || i_table.read);
  assign access_class = table_hit ? i_table.bloom_class : i_class;
  assign access_addr = table_hit ? {i_table.bank, i_table.bucket} : {i_bank, i_bucket};

  // Remember which class answers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_r <= '0;
    end else if (table_hit || i_read) begin
      class_r <= access_class;
    end
  end

  for (genvar c = 0; c < BLOOM_CLASSES; c++) begin : g_class
    localparam int KEPT = kept_bytes(c);
    localparam int WIDTH = entry_width(c);

    for (genvar s = 0; s < BUCKET_ENTRIES; s++) begin : g_slot
      logic             enable;
      logic             write;
      logic [WIDTH-1:0] wdata;
      logic [WIDTH-1:0] rdata;

      assign write = table_hit && i_table.write && i_table.bloom_class == 2'(c)
                  && i_table.slot == SLOT_W'(s);
      assign enable = write || (access_class == 2'(c) && (i_read || (table_hit && i_table.read)));
      assign wdata = {i_table.head, i_table.bytes[8*KEPT-1:0]};

      thr_ram_1p #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (enable),
          .i_write(write),
          .i_addr (access_addr),
          .i_wdata(wdata),
          .o_rdata(rdata)
      );

      assign heads[c][s] = rdata[WIDTH-1-:ENTRY_HEAD_W];
      assign bytes[c][s] = (MAX_STRING * 8)'(rdata[8*KEPT-1:0]);
    end
  end

  logic unused_fields;
  assign unused_fields = ^{i_table.link, i_table.disp};

  // Answer with the class read last
  always_comb begin
    o_heads = '0;
    o_bytes = '0;
    for (int c = 0; c < BLOOM_CLASSES; c++) begin
      if (class_r == 2'(c)) begin
        o_heads = heads[c];
        o_bytes = bytes[c];
      end
    end
  end

endmodule
