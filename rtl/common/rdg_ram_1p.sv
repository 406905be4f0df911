// =============================================================================
// rdg_ram_1p.sv : one-port RAM wrapper, flip-flops or SRAM macros
// =============================================================================

module rdg_ram_1p #(
    parameter  int WIDTH         = 32,
    parameter  int DEPTH         = 256,
    parameter  int MAX_FLOP_BITS = rdg_common_pkg::FLOP_MAX_BITS,
    parameter  bit SPLIT         = 1'b0,
    localparam int ADDR_W        = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  import rdg_common_pkg::*;

  localparam int BITS = WIDTH * DEPTH;

  // ---------------------------------------------------------------------------
  // Split choice
  // ---------------------------------------------------------------------------
  // FLOP_BIT_AREA is the area in um2 of one bit of a flip-flop array with its
  // write enable and read select, taken from synthesis of a 64 x 36 array
  localparam int FLOP_BIT_AREA = 70;
  localparam int SPLIT_STEP = 8;

  function automatic int macro_area(input int width, input int depth);
    int best_area;
    int area;
    best_area = 0;
    for (int m = 0; m < NUM_MACROS_1P; m++) begin
      area = tiled_area(width, depth, MACRO_1P_WIDTH[m], MACRO_1P_DEPTH[m], MACRO_1P_AREA[m]);
      if (m == 0 || area < best_area) begin
        best_area = area;
      end
    end
    return best_area;
  endfunction

  function automatic bit low_in_flops(input int width, input int depth);
    return width * depth * FLOP_BIT_AREA < macro_area(width, depth);
  endfunction

  function automatic int low_area(input int width, input int depth);
    return low_in_flops(width, depth) ? width * depth * FLOP_BIT_AREA : macro_area(width, depth);
  endfunction

  // Width of the low part, 0 when one shape for the whole width is smallest
  function automatic int split_low_width(input int width, input int depth);
    int best;
    int best_area;
    int area;
    best      = 0;
    best_area = macro_area(width, depth);
    for (int low = SPLIT_STEP; low < width; low += SPLIT_STEP) begin
      area = macro_area(width - low, depth) + low_area(low, depth);
      if (area < best_area) begin
        best      = low;
        best_area = area;
      end
    end
    return best;
  endfunction

  if (DEPTH < 2) begin : g_bad_depth
    $error("rdg_ram_1p: DEPTH must be at least 2");
  end

  // A user may lower the threshold for an array that is smaller in a macro
  if (BITS <= MAX_FLOP_BITS) begin : g_flop
    // -------------------------------------------------------------------------
    // Flip-flop array
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macro
    // -------------------------------------------------------------------------
    // Macro tiling in two parts
    // -------------------------------------------------------------------------
    // With SPLIT set, a width that fits no macro column well is split into a
    // high part and a low part, each tiled from its own macro shape (a 72-bit
    // row takes one 1024 x 64 and one 1024 x 8 macro rather than five
    // 1024 x 16). A low part that is smaller in flip-flops is built from them.
    // MACRO_WIDTH and MACRO_DEPTH give the shape of the high part.
    localparam int LOW_W = SPLIT ? split_low_width(WIDTH, DEPTH) : 0;
    localparam int PARTS = (LOW_W > 0) ? 2 : 1;
    localparam int MACRO = pick_macro_1p(WIDTH - LOW_W, DEPTH);
    localparam int MACRO_WIDTH = MACRO_1P_WIDTH[MACRO];
    localparam int MACRO_DEPTH = MACRO_1P_DEPTH[MACRO];
    localparam int LOW_MACRO = pick_macro_1p(LOW_W, DEPTH);

    for (genvar part = 0; part < PARTS; part++) begin : g_part
      localparam int PART_W = (part == 0) ? WIDTH - LOW_W : LOW_W;
      localparam int PART_LSB = (part == 0) ? LOW_W : 0;

      logic [PART_W-1:0] part_rdata;

      if ((part == 1) && low_in_flops(LOW_W, DEPTH)) begin : g_flop
        logic [PART_W-1:0] mem_r[DEPTH];
        logic [PART_W-1:0] rdata_r;

        always_ff @(posedge i_clk) begin
          if (i_en && i_we) begin
            mem_r[i_addr] <= i_wdata[PART_LSB+:PART_W];
          end
        end

        always_ff @(posedge i_clk) begin
          if (i_en && !i_we) begin
            rdata_r <= mem_r[i_addr];
          end
        end

        assign part_rdata = rdata_r;

      end else begin : g_tiles
        localparam int TILE_WIDTH = (part == 0) ? MACRO_WIDTH : MACRO_1P_WIDTH[LOW_MACRO];
        localparam int TILE_DEPTH = (part == 0) ? MACRO_DEPTH : MACRO_1P_DEPTH[LOW_MACRO];
        localparam int MACRO_ADDR_W = $clog2(TILE_DEPTH);
        localparam int COLUMNS = (PART_W + TILE_WIDTH - 1) / TILE_WIDTH;
        localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
        localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
        localparam int PAD_WIDTH = COLUMNS * TILE_WIDTH;

        logic [   PAD_WIDTH-1:0] wdata_pad;
        logic [MACRO_ADDR_W-1:0] macro_addr;
        logic [       ROW_W-1:0] row;
        logic [       ROW_W-1:0] read_row_r;
        logic [   PAD_WIDTH-1:0] row_rdata  [ROWS];
        logic [   PAD_WIDTH-1:0] rdata_pad;

        // Address split
        if (ROWS > 1) begin : g_rows
          assign row        = ROW_W'(i_addr >> MACRO_ADDR_W);
          assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
        end else begin : g_one_row
          assign row        = '0;
          assign macro_addr = MACRO_ADDR_W'(i_addr);
        end

        assign wdata_pad = PAD_WIDTH'(i_wdata[PART_LSB+:PART_W]);

        // Macro array
        for (genvar r = 0; r < ROWS; r++) begin : g_row
          for (genvar c = 0; c < COLUMNS; c++) begin : g_column
            rdg_ram_1p_macro #(
                .MACRO_WIDTH(TILE_WIDTH),
                .MACRO_DEPTH(TILE_DEPTH)
            ) u_macro (
                .i_clk  (i_clk),
                .i_en   (i_en && (row == ROW_W'(r))),
                .i_we   (i_we),
                .i_addr (macro_addr),
                .i_wdata(wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
                .o_rdata(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end

        // Read data select
        always_ff @(posedge i_clk) begin
          if (i_en && !i_we) begin
            read_row_r <= row;
          end
        end

        always_comb begin
          rdata_pad = '0;
          for (int r = 0; r < ROWS; r++) begin
            if (read_row_r == ROW_W'(r)) begin
              rdata_pad = row_rdata[r];
            end
          end
        end

        assign part_rdata = rdata_pad[PART_W-1:0];
      end

      assign o_rdata[PART_LSB+:PART_W] = part_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The first edge is not checked, because the enables come from registers
  // that take their reset at that edge
  a_en_known :
  assert property (@(posedge i_clk) ##1 !$isunknown(i_en))
  else $error("%m: enable is unknown");

  a_access_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}))
  else $error("%m: write enable or address unknown during an access");

  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH))
  else $error("%m: address %0d past depth %0d", i_addr, DEPTH);

  // Users may take a word from o_rdata cycles after its read, so the read
  // data must hold through writes and idle cycles
  a_rdata_held :
  assert property (@(posedge i_clk) !(i_en && !i_we) && !$isunknown(o_rdata) |=> $stable(o_rdata))
  else $error("%m: read data changed without a read");

endmodule
