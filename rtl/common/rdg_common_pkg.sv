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
  // The macros of 2048 words and more are left out. They take 8.8 to 9.4 ns
  // from clock to read data at 1.08 V and 125 C, which leaves too little of
  // the 12.5 ns cycle for the read select and the logic behind it. The
  // macros kept here take at most 7.4 ns. The 256 x 8 macro is left out too,
  // because the area rule never picks it for an array over 4096 bits.
  localparam int NUM_MACROS_1P = 13;

  localparam int MACRO_1P_DEPTH[NUM_MACROS_1P] = '{
      64,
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
      1024
  };

  localparam int MACRO_1P_WIDTH[NUM_MACROS_1P] = '{
      64,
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
      64
  };

  localparam int MACRO_1P_AREA[NUM_MACROS_1P] = '{
      50489,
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
      263946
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
