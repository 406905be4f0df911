// =============================================================================
// rdg_fft_obuf_ram.sv : output buffer banks with paired one-port access
// =============================================================================

module rdg_fft_obuf_ram
  import rdg_pkg::*;
#(
    parameter  int NUM_LANES = 4,
    parameter  int DEPTH     = 4096,
    localparam int INDEX_W   = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_flush,
    input  logic                  i_pass4,
    input  logic                  i_wr_en,
    input  logic    [INDEX_W-1:0] i_wr_addr,
    input  cplx18_t               i_wr_data[NUM_LANES],
    input  logic                  i_rd_en,
    input  logic    [INDEX_W-1:0] i_rd_addr,
    output cplx18_t               o_rd_data[NUM_LANES],
    output logic                  o_busy
);

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  // Each lane has two one-port banks, split by the top address bit, with two
  // words per row. A write of an even word is held and written with the odd
  // word after it. A read of an even word fetches the row, and the odd word
  // that follows it in passes 1 to 3 is taken from the bank output, which
  // keeps the row until the next read of that bank. In pass 4 every read
  // fetches a row, and the two frames sit in the two banks, so a read and a
  // write never meet in one bank. In passes 1 to 3 a read goes first and a row
  // write that meets it waits one cycle in a register. The read that follows
  // is always of an odd word, so the waiting write goes in the next cycle.
  typedef logic [2*2*DATA_W-1:0] row_t;
  typedef logic [INDEX_W-3:0] row_addr_t;

  logic                  rd_access;
  logic                  rd_fetch;
  logic                  rd_bank_r;
  logic                  rd_word_r;
  logic                  write_row;
  logic                  write_wait;
  logic                  waiting_r;
  logic                  waiting;
  logic    [INDEX_W-1:0] waiting_addr_r;
  logic    [INDEX_W-1:0] row_wr_addr;
  cplx18_t               wr_hold_r      [NUM_LANES];
  row_t                  waiting_row_r  [NUM_LANES];
  row_t                  row_wdata      [NUM_LANES];
  row_t                  bank_rdata     [NUM_LANES] [2];

  assign write_row  = i_wr_en && i_wr_addr[0];
  assign rd_access  = i_pass4 || !i_rd_addr[0];
  assign rd_fetch   = i_rd_en && rd_access;
  assign write_wait = write_row && rd_fetch && !i_pass4;

  always_ff @(posedge i_clk) begin
    if (i_wr_en && !i_wr_addr[0]) begin
      wr_hold_r <= i_wr_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= 1'b0;
    end else if (i_flush) begin
      waiting_r <= 1'b0;
    end else begin
      waiting_r <= write_wait;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_wait) begin
      waiting_addr_r <= i_wr_addr;
      for (int l = 0; l < NUM_LANES; l++) begin
        waiting_row_r[l] <= {i_wr_data[l], wr_hold_r[l]};
      end
    end
  end

  // The wait flag is unknown until the first edge in reset, so the reset also
  // keeps it off the bank enables
  assign waiting     = waiting_r && i_rst_n;
  assign row_wr_addr = waiting ? waiting_addr_r : i_wr_addr;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      row_wdata[l] = waiting ? waiting_row_r[l] : {i_wr_data[l], wr_hold_r[l]};
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic      write_here;
    logic      read_here;
    row_addr_t row_addr;

    assign write_here = (waiting || (write_row && !write_wait)) &&
        (row_wr_addr[INDEX_W-1] == 1'(b));
    assign read_here = rd_fetch && (i_rd_addr[INDEX_W-1] == 1'(b));
    assign row_addr = read_here ? i_rd_addr[INDEX_W-2:1] : row_wr_addr[INDEX_W-2:1];

    // The lanes share the bank address, so their rows sit side by side in one
    // RAM, which the wrapper tiles with fewer macros than four separate ones
    logic [NUM_LANES*$bits(row_t)-1:0] lanes_wdata;
    logic [NUM_LANES*$bits(row_t)-1:0] lanes_rdata;

    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
      assign lanes_wdata[l*$bits(row_t)+:$bits(row_t)] = row_wdata[l];
      assign bank_rdata[l][b] = lanes_rdata[l*$bits(row_t)+:$bits(row_t)];
    end

    rdg_ram_1p #(
        .WIDTH(NUM_LANES * $bits(row_t)),
        .DEPTH(DEPTH / 4),
        .SPLIT(1'b1)
    ) u_buffer (
        .i_clk  (i_clk),
        .i_en   (write_here || read_here),
        .i_we   (write_here),
        .i_addr (row_addr),
        .i_wdata(lanes_wdata),
        .o_rdata(lanes_rdata)
    );

    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        !(write_here && read_here))
    else $error("%m: bank read and written in one cycle");
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_word_r <= i_rd_addr[0];
      if (rd_access) begin
        rd_bank_r <= i_rd_addr[INDEX_W-1];
      end
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_read_word
    row_t row;

    assign row          = bank_rdata[l][rd_bank_r];
    assign o_rd_data[l] = rd_word_r ? row[2*DATA_W+:2*DATA_W] : row[0+:2*DATA_W];
  end

  assign o_busy = waiting_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The reset can come from a register, which rises at the edge where it
  // first resets this unit, so every check also waits for the sampled reset
  if ((DEPTH % 4) != 0) begin : g_bad_depth
    $error("rdg_fft_obuf_ram: DEPTH must be a multiple of 4");
  end

  a_waiting_write_goes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      waiting_r |-> !rd_fetch && !write_row)
  else $error("%m: held row write meets another access");

  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rd_en |-> (int'(i_rd_addr) < DEPTH))
  else $error("%m: read address %0d past depth %0d", i_rd_addr, DEPTH);

endmodule
