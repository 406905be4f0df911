// =============================================================================
// rdg_ram_1p.sv : one-port RAM wrapper, flip-flops or SRAM macros
// =============================================================================

module rdg_ram_1p #(
    parameter  int WIDTH         = 32,
    parameter  int DEPTH         = 256,
    parameter  int MAX_FLOP_BITS = rdg_common_pkg::FLOP_MAX_BITS,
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
    // Macro tiling
    // -------------------------------------------------------------------------
    localparam int MACRO = pick_macro_1p(WIDTH, DEPTH);
    localparam int MACRO_WIDTH = MACRO_1P_WIDTH[MACRO];
    localparam int MACRO_DEPTH = MACRO_1P_DEPTH[MACRO];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [   PAD_WIDTH-1:0] wdata_pad;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] read_row_r;
    logic [   PAD_WIDTH-1:0] row_rdata  [ROWS];

    // Padding bits above WIDTH are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [   PAD_WIDTH-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    if (ROWS > 1) begin : g_rows
      assign row        = ROW_W'(i_addr >> MACRO_ADDR_W);
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign row        = '0;
      assign macro_addr = MACRO_ADDR_W'(i_addr);
    end

    assign wdata_pad = PAD_WIDTH'(i_wdata);

    // Macro array
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        rdg_ram_1p_macro #(
            .MACRO_WIDTH(MACRO_WIDTH),
            .MACRO_DEPTH(MACRO_DEPTH)
        ) u_macro (
            .i_clk  (i_clk),
            .i_en   (i_en && (row == ROW_W'(r))),
            .i_we   (i_we),
            .i_addr (macro_addr),
            .i_wdata(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .o_rdata(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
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

    assign o_rdata = rdata_pad[WIDTH-1:0];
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
