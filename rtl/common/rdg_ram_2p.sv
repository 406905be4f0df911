// =============================================================================
// rdg_ram_2p.sv : two-port RAM wrapper, flip-flops or SRAM macros
// =============================================================================

module rdg_ram_2p #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rdata
);

  import rdg_common_pkg::*;

  localparam int BITS = WIDTH * DEPTH;

  if (DEPTH < 2) begin : g_bad_depth
    $error("rdg_ram_2p: DEPTH must be at least 2");
  end

  if (BITS <= FLOP_MAX_BITS) begin : g_flop
    // -------------------------------------------------------------------------
    // Flip-flop array
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rdata_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macro
    // -------------------------------------------------------------------------
    // Macro tiling
    // -------------------------------------------------------------------------
    localparam int MACRO = pick_macro_2p(WIDTH, DEPTH);
    localparam int MACRO_WIDTH = MACRO_2P_WIDTH[MACRO];
    localparam int MACRO_DEPTH = MACRO_2P_DEPTH[MACRO];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_WIDTH = COLUMNS * MACRO_WIDTH;

    logic                    wr_valid_r;
    logic [      ADDR_W-1:0] wr_addr_r;
    logic [       WIDTH-1:0] wr_data_r;
    logic                    bypass;
    logic                    bypass_r;
    logic                    macro_rd_en;
    logic [   PAD_WIDTH-1:0] wdata_pad;
    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [       ROW_W-1:0] wr_row;
    logic [       ROW_W-1:0] rd_row;
    logic [       ROW_W-1:0] read_row_r;
    logic [       WIDTH-1:0] bypass_data_r;
    logic [   PAD_WIDTH-1:0] row_rdata     [ROWS];

    // Padding bits above WIDTH are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [   PAD_WIDTH-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // Write stage
    // The macro has no collision handling, so a write is held one cycle and a
    // read of the held address is served from the holding register instead of
    // the macro. This also gives old data on a read of the address written in
    // the same cycle. wr_valid_r copies i_wr_en every cycle, so it is defined
    // after the first clock of reset without a reset of its own.
    always_ff @(posedge i_clk) begin
      wr_valid_r <= i_wr_en;
    end

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        wr_addr_r <= i_wr_addr;
        wr_data_r <= i_wdata;
      end
    end

    assign bypass      = i_rd_en && wr_valid_r && (i_rd_addr == wr_addr_r);
    assign macro_rd_en = i_rd_en && !bypass;

    // Address split
    if (ROWS > 1) begin : g_rows
      assign wr_row        = ROW_W'(wr_addr_r >> MACRO_ADDR_W);
      assign rd_row        = ROW_W'(i_rd_addr >> MACRO_ADDR_W);
      assign macro_wr_addr = wr_addr_r[MACRO_ADDR_W-1:0];
      assign macro_rd_addr = i_rd_addr[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign wr_row        = '0;
      assign rd_row        = '0;
      assign macro_wr_addr = MACRO_ADDR_W'(wr_addr_r);
      assign macro_rd_addr = MACRO_ADDR_W'(i_rd_addr);
    end

    assign wdata_pad = PAD_WIDTH'(wr_data_r);

    // Macro array
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        rdg_ram_2p_macro #(
            .MACRO_WIDTH(MACRO_WIDTH),
            .MACRO_DEPTH(MACRO_DEPTH)
        ) u_macro (
            .i_clk    (i_clk),
            .i_wr_en  (wr_valid_r && (wr_row == ROW_W'(r))),
            .i_wr_addr(macro_wr_addr),
            .i_wdata  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .i_rd_en  (macro_rd_en && (rd_row == ROW_W'(r))),
            .i_rd_addr(macro_rd_addr),
            .o_rdata  (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Read data select
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        read_row_r <= rd_row;
        bypass_r   <= bypass;
      end
    end

    // The held word is taken at every read, not only at a bypass, so the
    // address compare stays off its enable. It is read only behind bypass_r,
    // which the same read sets.
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        bypass_data_r <= wr_data_r;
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

    assign o_rdata = bypass_r ? bypass_data_r : rdata_pad[WIDTH-1:0];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // A read of the address written in the same cycle returns the old word in
  // both mappings, so no assertion forbids it
  // The first edge is not checked, because the enables come from registers
  // that take their reset at that edge
  a_en_known :
  assert property (@(posedge i_clk) ##1 !$isunknown({i_wr_en, i_rd_en}))
  else $error("%m: enable is unknown");

  a_wr_addr_known :
  assert property (@(posedge i_clk) i_wr_en |-> !$isunknown(i_wr_addr))
  else $error("%m: write address unknown");

  a_rd_addr_known :
  assert property (@(posedge i_clk) i_rd_en |-> !$isunknown(i_rd_addr))
  else $error("%m: read address unknown");

  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> (int'(i_wr_addr) < DEPTH))
  else $error("%m: write address %0d past depth %0d", i_wr_addr, DEPTH);

  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> (int'(i_rd_addr) < DEPTH))
  else $error("%m: read address %0d past depth %0d", i_rd_addr, DEPTH);

endmodule
