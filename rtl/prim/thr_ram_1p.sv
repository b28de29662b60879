// One-port RAM

module thr_ram_1p #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    parameter  bit MACRO  = DEPTH * WIDTH > 4096,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef THR_ASAP7
  localparam bit TARGET_ASAP7 = 1'b1;
`else
  localparam bit TARGET_ASAP7 = 1'b0;
`endif

  // Map arrays the flow refuses onto platform macros. MACRO defaults to the
  // flow's 4,096-bit limit and is set by callers with many small copies.
  localparam bit USE_MACRO = TARGET_ASAP7 && MACRO;

  // Tile shapes of the platform's fakeram7 macros. The narrow shape is kept to
  // arrays of at most 64 words, because it would cut a deep array into
  // hundreds of macros.
  localparam int KINDS = 6;
  localparam int KIND_DEPTH[KINDS] = '{256, 256, 64, 128, 2048, 64};
  localparam int KIND_WIDTH[KINDS] = '{32, 256, 256, 64, 39, 21};
  localparam int NARROW_KIND = 5;

  // Pick the shape with the fewest unused bits, then the fewest tiles
  function automatic int pick_kind();
    int best;
    longint best_bits;
    int best_tiles;
    best = 0;
    best_bits = 0;
    best_tiles = 0;
    for (int kind = 0; kind < KINDS; kind++) begin
      int rows;
      int columns;
      longint bits;
      if (kind == NARROW_KIND && DEPTH > KIND_DEPTH[kind]) begin
        continue;
      end
      rows = (DEPTH + KIND_DEPTH[kind] - 1) / KIND_DEPTH[kind];
      columns = (WIDTH + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind];
      bits = longint'(rows * columns) * KIND_DEPTH[kind] * KIND_WIDTH[kind];
      if (kind == 0 || bits < best_bits || (bits == best_bits && rows * columns < best_tiles)) begin
        best = kind;
        best_bits = bits;
        best_tiles = rows * columns;
      end
    end
    return best;
  endfunction

  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Write or read one word
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_write) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macro
    localparam int KIND = pick_kind();
    localparam int TILE_DEPTH = KIND_DEPTH[KIND];
    localparam int TILE_WIDTH = KIND_WIDTH[KIND];
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int FULL_ADDR_W = ROW_W + TILE_ADDR_W;
    localparam int PADDED_W = COLUMNS * TILE_WIDTH;

    logic [FULL_ADDR_W-1:0] addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_r;
    logic [PADDED_W-1:0] wdata;
    logic [PADDED_W-1:0] rdata[ROWS];

    // Split the address into row and tile address
    assign addr  = FULL_ADDR_W'(i_addr);
    assign row   = addr[TILE_ADDR_W+:ROW_W];
    assign wdata = PADDED_W'(i_wdata);

    // Remember the row of the last read
    always_ff @(posedge i_clk) begin
      if (i_en && !i_write) begin
        row_r <= row;
      end
    end

    assign o_rdata = rdata[row_r][WIDTH-1:0];

    // Place the tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;
      assign select = i_en && (ROWS == 1 || row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_rdata;
        assign rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        if (KIND == 0) begin : g_256x32
          fakeram7_256x32 u_ram (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_write),
              .addr_in(addr[TILE_ADDR_W-1:0]),
              .wd_in  (wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == 1) begin : g_256x256
          fakeram7_256x256 u_ram (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_write),
              .addr_in(addr[TILE_ADDR_W-1:0]),
              .wd_in  (wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == 2) begin : g_64x256
          fakeram7_64x256 u_ram (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_write),
              .addr_in(addr[TILE_ADDR_W-1:0]),
              .wd_in  (wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == 3) begin : g_128x64
          fakeram7_128x64 u_ram (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_write),
              .addr_in(addr[TILE_ADDR_W-1:0]),
              .wd_in  (wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else if (KIND == 4) begin : g_2048x39
          fakeram7_2048x39 u_ram (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_write),
              .addr_in(addr[TILE_ADDR_W-1:0]),
              .wd_in  (wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata)
          );
        end else begin : g_64x21
          fakeram7_64x21 u_ram (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_write),
              .addr_in(addr[TILE_ADDR_W-1:0]),
              .wd_in  (wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (tile_rdata)
          );
        end
      end
    end
  end

endmodule
