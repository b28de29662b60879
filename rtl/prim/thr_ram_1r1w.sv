// One-read one-write RAM

module thr_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_read,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // A read of the address written in the same cycle returns the old word.
  // Callers that need the new word must bypass it themselves.

  localparam int ARRAY_MAX_BITS = 4096;

`ifdef THR_ASAP7
  localparam bit TARGET_ASAP7 = 1'b1;
`else
  localparam bit TARGET_ASAP7 = 1'b0;
`endif

  // Map arrays the flow refuses onto platform macros
  localparam bit USE_MACRO = TARGET_ASAP7 && DEPTH * WIDTH > ARRAY_MAX_BITS;

  // Tile shapes of the platform's fakeregfile macros. Arrays of any size are
  // tiled from these because a one-port fakeram cannot take a read and a
  // write in the same cycle.
  localparam int KINDS = 3;
  localparam int KIND_DEPTH[KINDS] = '{128, 64, 32};
  localparam int KIND_WIDTH[KINDS] = '{64, 64, 46};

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

    // Write port
    always_ff @(posedge i_clk) begin
      if (i_write) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    // Read port
    always_ff @(posedge i_clk) begin
      if (i_read) begin
        rdata_r <= mem_r[i_raddr];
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

    logic [FULL_ADDR_W-1:0] waddr;
    logic [FULL_ADDR_W-1:0] raddr;
    logic [ROW_W-1:0] wrow;
    logic [ROW_W-1:0] rrow;
    logic [ROW_W-1:0] rrow_r;
    logic [PADDED_W-1:0] wdata;
    logic [PADDED_W-1:0] rdata[ROWS];

    // Split the addresses into row and tile address
    assign waddr = FULL_ADDR_W'(i_waddr);
    assign raddr = FULL_ADDR_W'(i_raddr);
    assign wrow  = waddr[TILE_ADDR_W+:ROW_W];
    assign rrow  = raddr[TILE_ADDR_W+:ROW_W];
    assign wdata = PADDED_W'(i_wdata);

    // Remember the row of the last read
    always_ff @(posedge i_clk) begin
      if (i_read) begin
        rrow_r <= rrow;
      end
    end

    assign o_rdata = rdata[rrow_r][WIDTH-1:0];

    // Place the tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic write;
      logic read;
      assign write = i_write && (ROWS == 1 || wrow == ROW_W'(r));
      assign read  = i_read && (ROWS == 1 || rrow == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_rdata;
        assign rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        if (KIND == 0) begin : g_128x64
          fakeregfile_128x64 u_ram (
              .wclk     (i_clk),
              .wen_in   (write),
              .waddr_in (waddr[TILE_ADDR_W-1:0]),
              .wdata_in (wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1),
              .rclk     (i_clk),
              .ren_in   (read),
              .raddr_in (raddr[TILE_ADDR_W-1:0]),
              .rdata_out(tile_rdata)
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_ram (
              .wclk     (i_clk),
              .wen_in   (write),
              .waddr_in (waddr[TILE_ADDR_W-1:0]),
              .wdata_in (wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1),
              .rclk     (i_clk),
              .ren_in   (read),
              .raddr_in (raddr[TILE_ADDR_W-1:0]),
              .rdata_out(tile_rdata)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_ram (
              .wclk     (i_clk),
              .wen_in   (write),
              .waddr_in (waddr[TILE_ADDR_W-1:0]),
              .wdata_in (wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1),
              .rclk     (i_clk),
              .ren_in   (read),
              .raddr_in (raddr[TILE_ADDR_W-1:0]),
              .rdata_out(tile_rdata)
          );
        end
      end
    end
  end

endmodule
