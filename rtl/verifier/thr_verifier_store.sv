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
  logic                                                                  table_write;
  logic                                                                  table_read;
  logic                                                                  read;
  logic        [              1:0]                                       access_class;
  logic        [       ADDR_W-1:0]                                       access_addr;
  logic                                                                  issue_read_r;
  logic        [              1:0]                                       issue_class_r;
  logic        [              1:0]                                       read_class_r;
  entry_head_t [BLOOM_CLASSES-1:0][BUCKET_ENTRIES-1:0]                   heads;
  logic        [BLOOM_CLASSES-1:0][BUCKET_ENTRIES-1:0][MAX_STRING*8-1:0] bytes;

  // Choose between the lane and a table command
  assign table_hit = i_table_valid && i_table.kind == KIND_SIG && (i_table.write || i_table.read);
  assign table_write = table_hit && i_table.write;
  assign table_read = table_hit && i_table.read;
  assign read = i_read || table_read;
  assign access_class = table_hit ? i_table.bloom_class : i_class;
  assign access_addr = table_hit ? {i_table.bank, i_table.bucket} : {i_bank, i_bucket};

  // Follow the class of each read through the issue and read stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_read_r  <= 1'b0;
      issue_class_r <= '0;
      read_class_r  <= '0;
    end else begin
      issue_read_r <= read;
      if (read) begin
        issue_class_r <= access_class;
      end
      if (issue_read_r) begin
        read_class_r <= issue_class_r;
      end
    end
  end

  for (genvar c = 0; c < BLOOM_CLASSES; c++) begin : g_class
    localparam int KEPT = kept_bytes(c);
    localparam int WIDTH = entry_width(c);
    localparam int SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;

    for (genvar s = 0; s < BUCKET_ENTRIES; s++) begin : g_slot
      logic             enable;
      logic             write;
      logic [WIDTH-1:0] wdata;
      logic [WIDTH-1:0] rdata;

      assign write  = table_write && i_table.bloom_class == 2'(c) && i_table.slot == SLOT_W'(s);
      assign enable = write || (read && access_class == 2'(c));

      // Keep the rule list and bounds in the head, at the top of the entry. By
      // the wrapper's tiling that is never more macro area than a RAM of their
      // own for each slot and less for class 1, and one RAM for all five slots
      // of a class would need a read-modify-write for every table write.
      assign wdata  = {i_table.head, i_table.bytes[8*KEPT-1:0]};

      // Each slice has its own copy of the access, so that no register drives
      // the address pins of more than one slice's macros.
      for (genvar k = 0; k < SLICES; k++) begin : g_slice
        localparam int LOW = k * SLICE_W;
        localparam int BITS = (WIDTH - LOW < SLICE_W) ? WIDTH - LOW : SLICE_W;

        logic              enable_r;
        logic              write_r;
        logic [ADDR_W-1:0] addr_r;
        logic [  BITS-1:0] wdata_r;

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            enable_r <= 1'b0;
            write_r  <= 1'b0;
          end else begin
            enable_r <= enable;
            write_r  <= write;
          end
        end

        always_ff @(posedge i_clk) begin
          if (enable) begin
            addr_r <= access_addr;
          end
          if (write) begin
            wdata_r <= wdata[LOW+:BITS];
          end
        end

        thr_ram_1p #(
            .DEPTH(DEPTH),
            .WIDTH(BITS)
        ) u_ram (
            .i_clk  (i_clk),
            .i_en   (enable_r),
            .i_write(write_r),
            .i_addr (addr_r),
            .i_wdata(wdata_r),
            .o_rdata(rdata[LOW+:BITS])
        );
      end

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
      if (read_class_r == 2'(c)) begin
        o_heads = heads[c];
        o_bytes = bytes[c];
      end
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_read && table_hit));

  a_class_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read |-> access_class != 2'd3);

  a_slot_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    table_write |-> 32'(i_table.slot) < BUCKET_ENTRIES);
`endif
  // verilog_format: on

endmodule
