// ASAP7 RAM macro table

package cor_asap7_pkg;

  // Arrays up to this size stay as flops
  localparam int FLOP_MAX_BITS = 4096;

  // Single-port fakeram macros
  typedef enum int {
    SP_2048X39,
    SP_256X256,
    SP_256X32,
    SP_128X64,
    NUM_SP_MACROS
  } cor_sp_macro_e;

  localparam int SP_DEPTH[NUM_SP_MACROS] = '{2048, 256, 256, 128};
  localparam int SP_WIDTH[NUM_SP_MACROS] = '{39, 256, 32, 64};
  localparam int SP_AREA[NUM_SP_MACROS] = '{3387, 2793, 351, 361};

  // Two-port fakeregfile macros, one read and one write port
  typedef enum int {
    RF_128X64,
    RF_64X64,
    RF_32X46,
    NUM_RF_MACROS
  } cor_rf_macro_e;

  localparam int RF_DEPTH[NUM_RF_MACROS] = '{128, 64, 32};
  localparam int RF_WIDTH[NUM_RF_MACROS] = '{64, 64, 46};
  localparam int RF_AREA[NUM_RF_MACROS] = '{281, 234, 102};

  function automatic int tiles(int depth, int width, int macro_depth, int macro_width);
    return ((depth + macro_depth - 1) / macro_depth) * ((width + macro_width - 1) / macro_width);
  endfunction

  // Pick the macro of least tiled area, then of fewest tiles
  function automatic cor_sp_macro_e sp_macro(int depth, int width);
    cor_sp_macro_e best;
    int best_area;
    int best_tiles;
    best = SP_2048X39;
    best_area = 0;
    best_tiles = 0;
    for (int index = 0; index < int'(NUM_SP_MACROS); index++) begin
      int count;
      count = tiles(depth, width, SP_DEPTH[index], SP_WIDTH[index]);
      if (index == 0 || count * SP_AREA[index] < best_area ||
          (count * SP_AREA[index] == best_area && count < best_tiles)) begin
        best = cor_sp_macro_e'(index);
        best_area = count * SP_AREA[index];
        best_tiles = count;
      end
    end
    return best;
  endfunction

  function automatic cor_rf_macro_e rf_macro(int depth, int width);
    cor_rf_macro_e best;
    int best_area;
    int best_tiles;
    best = RF_128X64;
    best_area = 0;
    best_tiles = 0;
    for (int index = 0; index < int'(NUM_RF_MACROS); index++) begin
      int count;
      count = tiles(depth, width, RF_DEPTH[index], RF_WIDTH[index]);
      if (index == 0 || count * RF_AREA[index] < best_area ||
          (count * RF_AREA[index] == best_area && count < best_tiles)) begin
        best = cor_rf_macro_e'(index);
        best_area = count * RF_AREA[index];
        best_tiles = count;
      end
    end
    return best;
  endfunction

endpackage
