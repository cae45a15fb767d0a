// ============================================================================
// nk_ram_pkg.sv : ASAP7 memory macro table for RAM tiling
// ============================================================================

package nk_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int FLOP_RAM_MAX_BITS = 4096;

  // FIFOs from this size keep their words in register-file macros
  localparam int FIFO_RAM_MIN_BITS = 1024;
  localparam int FIFO_RAM_MIN_DEPTH = 4;

  // Tile pins driven by one replicated control flop, and read data bits
  // selected by one copy of the row select
  localparam int TILE_FANOUT = 32;
  localparam int SELECT_FANOUT = 32;

  // ==========================================================================
  // Single-port fakeram7 macros
  // ==========================================================================

  // Area in units of 0.01 um2, from the macro LEF outlines
  localparam int NUM_SP_MACROS = 9;
  localparam int SP_DEPTH[NUM_SP_MACROS] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int SP_WIDTH[NUM_SP_MACROS] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam int SP_AREA[NUM_SP_MACROS] = '{
      6171,
      7866,
      8778,
      155610,
      36115,
      35112,
      37506,
      279300,
      338698
  };

  // ==========================================================================
  // 1R1W fakeregfile macros
  // ==========================================================================

  localparam int NUM_RF_MACROS = 3;
  localparam int RF_DEPTH[NUM_RF_MACROS] = '{32, 64, 128};
  localparam int RF_WIDTH[NUM_RF_MACROS] = '{46, 64, 64};
  localparam int RF_AREA[NUM_RF_MACROS] = '{10214, 23408, 28090};

  // ==========================================================================
  // Macro choice
  // ==========================================================================

  function automatic int tiles(input int depth, input int width, input int macro_depth,
                               input int macro_width);
    return ((depth + macro_depth - 1) / macro_depth) * ((width + macro_width - 1) / macro_width);
  endfunction

  // Smallest total macro area, then fewest tiles
  function automatic int best_sp_macro(input int depth, input int width);
    int best;
    longint best_area;
    longint area;
    best      = 0;
    best_area = longint'(tiles(depth, width, SP_DEPTH[0], SP_WIDTH[0])) * SP_AREA[0];
    for (int m = 1; m < NUM_SP_MACROS; m++) begin
      area = longint'(tiles(depth, width, SP_DEPTH[m], SP_WIDTH[m])) * SP_AREA[m];
      if (area < best_area) begin
        best      = m;
        best_area = area;
      end
    end
    return best;
  endfunction

  function automatic int best_rf_macro(input int depth, input int width);
    int best;
    longint best_area;
    longint area;
    best      = 0;
    best_area = longint'(tiles(depth, width, RF_DEPTH[0], RF_WIDTH[0])) * RF_AREA[0];
    for (int m = 1; m < NUM_RF_MACROS; m++) begin
      area = longint'(tiles(depth, width, RF_DEPTH[m], RF_WIDTH[m])) * RF_AREA[m];
      if (area < best_area) begin
        best      = m;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
