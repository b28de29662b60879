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

  // Shapes and outlines in nm of the fakeregfile macros, from the SIZE lines
  // of platforms/asap7/lef/fakeregfile_*.lef. Arrays of any size are tiled
  // from these because a one-port fakeram cannot take a read and a write in
  // the same cycle.
  localparam int KINDS = 3;
  localparam int KIND_DEPTH[KINDS] = '{128, 64, 32};
  localparam int KIND_WIDTH[KINDS] = '{64, 64, 46};
  localparam longint KIND_X_NM[KINDS] = '{8360, 8360, 6080};
  localparam longint KIND_Y_NM[KINDS] = '{33600, 28000, 16800};

  // Cost every tile with the 2 um placement halo around it
  localparam longint HALO_NM = 2000;

  typedef struct packed {
    int main_kind;
    int main_columns;
    int rest_kind;
    int rest_columns;
  } plan_t;

  // Fill the whole columns with one shape and the remaining bits with another,
  // keeping the smallest area, then the fewest tiles
  function automatic plan_t pick_plan();
    plan_t best;
    longint best_area;
    int best_tiles;
    best = '0;
    best_area = -1;
    best_tiles = 0;
    for (int main = 0; main < KINDS; main++) begin
      for (int rest = 0; rest < KINDS; rest++) begin
        plan_t plan;
        int rest_bits;
        int main_tiles;
        int rest_tiles;
        longint area;
        plan.main_kind = main;
        plan.main_columns = WIDTH / KIND_WIDTH[main];
        plan.rest_kind = rest;
        rest_bits = WIDTH - plan.main_columns * KIND_WIDTH[main];
        plan.rest_columns = (rest_bits + KIND_WIDTH[rest] - 1) / KIND_WIDTH[rest];
        if (rest == main) begin
          plan.main_columns += plan.rest_columns;
          plan.rest_columns = 0;
        end
        main_tiles = (DEPTH + KIND_DEPTH[main] - 1) / KIND_DEPTH[main] * plan.main_columns;
        rest_tiles = (DEPTH + KIND_DEPTH[rest] - 1) / KIND_DEPTH[rest] * plan.rest_columns;
        area = longint'(main_tiles) * (KIND_X_NM[main] + 2 * HALO_NM) * (KIND_Y_NM[main] + 2 * HALO_NM)
            + longint'(rest_tiles) * (KIND_X_NM[rest] + 2 * HALO_NM) * (KIND_Y_NM[rest] + 2 * HALO_NM);
        if (best_area < 0 || area < best_area
            || (area == best_area && main_tiles + rest_tiles < best_tiles)) begin
          best = plan;
          best_area = area;
          best_tiles = main_tiles + rest_tiles;
        end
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
    localparam plan_t PLAN = pick_plan();
    localparam int SLICES = 2;
    localparam int SLICE_KIND[SLICES] = '{PLAN.main_kind, PLAN.rest_kind};
    localparam int SLICE_COLUMNS[SLICES] = '{PLAN.main_columns, PLAN.rest_columns};
    localparam int SLICE_LSB[SLICES] = '{0, PLAN.main_columns * KIND_WIDTH[PLAN.main_kind]};

    // Tile each slice of the word with its own shape
    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      if (SLICE_COLUMNS[s] > 0) begin : g_tiles
        localparam int KIND = SLICE_KIND[s];
        localparam int COLUMNS = SLICE_COLUMNS[s];
        localparam int LSB = SLICE_LSB[s];
        localparam int TILE_DEPTH = KIND_DEPTH[KIND];
        localparam int TILE_WIDTH = KIND_WIDTH[KIND];
        localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
        localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
        localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
        localparam int FULL_ADDR_W = ROW_W + TILE_ADDR_W;
        localparam int PADDED_W = COLUMNS * TILE_WIDTH;
        localparam int SLICE_W = (WIDTH - LSB < PADDED_W) ? WIDTH - LSB : PADDED_W;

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
        assign wdata = PADDED_W'(i_wdata[LSB+:SLICE_W]);

        // Remember the row of the last read
        always_ff @(posedge i_clk) begin
          if (i_read) begin
            rrow_r <= rrow;
          end
        end

        assign o_rdata[LSB+:SLICE_W] = rdata[rrow_r][SLICE_W-1:0];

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
    end
  end

endmodule
