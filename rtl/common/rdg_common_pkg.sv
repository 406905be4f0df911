// =============================================================================
// rdg_common_pkg.sv : SRAM macro table and RAM mapping rules
// =============================================================================

package rdg_common_pkg;

  // ---------------------------------------------------------------------------
  // Mapping threshold
  // ---------------------------------------------------------------------------
  // Arrays of up to this many bits are built from flip-flops
  localparam int FLOP_MAX_BITS = 4096;

  // ---------------------------------------------------------------------------
  // One-port macros (words, bits, area in um2)
  // ---------------------------------------------------------------------------
  localparam int NUM_MACROS_1P = 18;

  localparam int MACRO_1P_DEPTH[NUM_MACROS_1P] = '{
      64,
      256,
      256,
      256,
      256,
      256,
      512,
      512,
      512,
      512,
      1024,
      1024,
      1024,
      1024,
      2048,
      4096,
      4096,
      8192
  };

  localparam int MACRO_1P_WIDTH[NUM_MACROS_1P] = '{
      64,
      8,
      16,
      32,
      48,
      64,
      8,
      16,
      32,
      64,
      8,
      16,
      32,
      64,
      64,
      8,
      16,
      32
  };

  localparam int MACRO_1P_AREA[NUM_MACROS_1P] = '{
      50489,
      17547,
      28127,
      49489,
      70850,
      93181,
      26138,
      45309,
      79720,
      150102,
      49419,
      79674,
      140183,
      263946,
      491634,
      146413,
      257609,
      939915
  };

  // ---------------------------------------------------------------------------
  // Two-port macros (words, bits, area in um2)
  // ---------------------------------------------------------------------------
  localparam int NUM_MACROS_2P = 7;

  localparam int MACRO_2P_DEPTH[NUM_MACROS_2P] = '{64, 256, 256, 512, 512, 1024, 1024};

  localparam int MACRO_2P_WIDTH[NUM_MACROS_2P] = '{32, 16, 32, 16, 32, 16, 32};

  localparam int MACRO_2P_AREA[NUM_MACROS_2P] = '{
      52621,
      57521,
      96267,
      88482,
      150650,
      155154,
      264167
  };

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  // Area of a WIDTH x DEPTH array tiled from one macro shape
  function automatic int tiled_area(input int width, input int depth, input int macro_width,
                                    input int macro_depth, input int macro_area);
    int columns;
    int rows;
    columns = (width + macro_width - 1) / macro_width;
    rows    = (depth + macro_depth - 1) / macro_depth;
    return columns * rows * macro_area;
  endfunction

  // Smallest total area wins; ties go to the earlier table entry
  function automatic int pick_macro_1p(input int width, input int depth);
    int best;
    int best_area;
    int area;
    best      = 0;
    best_area = 0;
    for (int m = 0; m < NUM_MACROS_1P; m++) begin
      area = tiled_area(width, depth, MACRO_1P_WIDTH[m], MACRO_1P_DEPTH[m], MACRO_1P_AREA[m]);
      if (m == 0 || area < best_area) begin
        best      = m;
        best_area = area;
      end
    end
    return best;
  endfunction

  function automatic int pick_macro_2p(input int width, input int depth);
    int best;
    int best_area;
    int area;
    best      = 0;
    best_area = 0;
    for (int m = 0; m < NUM_MACROS_2P; m++) begin
      area = tiled_area(width, depth, MACRO_2P_WIDTH[m], MACRO_2P_DEPTH[m], MACRO_2P_AREA[m]);
      if (m == 0 || area < best_area) begin
        best      = m;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
