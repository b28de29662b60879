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

  // Shapes and outlines in nm of the fakeram7 macros, from the SIZE lines of
  // platforms/asap7/lef/fakeram7_*.lef
  localparam int KINDS = 6;
  localparam int KIND_DEPTH[KINDS] = '{256, 256, 64, 128, 2048, 64};
  localparam int KIND_WIDTH[KINDS] = '{32, 256, 256, 64, 39, 21};
  localparam longint KIND_X_NM[KINDS] = '{8360, 33250, 33250, 16720, 20330, 5510};
  localparam longint KIND_Y_NM[KINDS] = '{42000, 84000, 46800, 21600, 166600, 11200};

  // Cost every tile with the 2 um placement halo around it. Without the halo
  // a deep array comes out cheapest as a hundred of the smallest tiles.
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

        logic [FULL_ADDR_W-1:0] addr;
        logic [ROW_W-1:0] row;
        logic [ROW_W-1:0] row_r;
        logic [PADDED_W-1:0] wdata;
        logic [PADDED_W-1:0] rdata[ROWS];

        // Split the address into row and tile address
        assign addr  = FULL_ADDR_W'(i_addr);
        assign row   = addr[TILE_ADDR_W+:ROW_W];
        assign wdata = PADDED_W'(i_wdata[LSB+:SLICE_W]);

        // Remember the row of the last read
        always_ff @(posedge i_clk) begin
          if (i_en && !i_write) begin
            row_r <= row;
          end
        end

        assign o_rdata[LSB+:SLICE_W] = rdata[row_r][SLICE_W-1:0];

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
    end
  end

endmodule
