// =============================================================================
// rdg_acq_collect.sv : banked double buffer for record tiles
// =============================================================================

module rdg_acq_collect
  import rdg_pkg::*;
  import rdg_acq_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_wr_valid,
    input  logic                     i_wr_half,
    input  logic    [           1:0] i_wr_phase,
    input  logic    [     COL_W-1:0] i_wr_col,
    input  cplx16_t                  i_wr_data    [AFE_LANES],
    input  logic                     i_rd_valid,
    input  logic                     i_rd_half,
    input  logic    [  CGROUP_W-1:0] i_rd_cgroup,
    input  logic    [     ROW_W-1:0] i_rd_row,
    input  logic                     i_rd_col_half,
    output logic    [AXI_DATA_W-1:0] o_rd_data
);

  localparam int HALF_LANES = AFE_LANES / 2;

  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [BANK_SEL_W-1:0] bank_sel_t;

  // ---------------------------------------------------------------------------
  // Second write cycle
  // ---------------------------------------------------------------------------
  // Lanes 0-7 are written in the beat's own cycle and lanes 8-15 one cycle
  // later, so each bank takes one word per cycle.
  logic                upper_valid_r;
  logic                upper_half_r;
  logic    [      1:0] upper_phase_r;
  logic    [COL_W-1:0] upper_col_r;
  cplx16_t             upper_data_r  [HALF_LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upper_valid_r <= 1'b0;
    end else begin
      upper_valid_r <= i_wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      upper_half_r  <= i_wr_half;
      upper_phase_r <= i_wr_phase;
      upper_col_r   <= i_wr_col;
      for (int l = 0; l < HALF_LANES; l++) begin
        upper_data_r[l] <= i_wr_data[HALF_LANES+l];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank write ports
  // ---------------------------------------------------------------------------
  logic       wr_en  [NUM_BANKS];
  bank_addr_t wr_addr[NUM_BANKS];
  cplx16_t    wr_data[NUM_BANKS];

  always_comb begin
    logic                     upper;
    logic                     half;
    logic      [         1:0] phase;
    logic      [   COL_W-1:0] col;
    bank_sel_t                lane;
    logic      [CGROUP_W-1:0] cgroup;
    logic      [   ROW_W-1:0] row;

    upper = upper_valid_r;
    half  = upper ? upper_half_r : i_wr_half;
    phase = upper ? upper_phase_r : i_wr_phase;
    col   = upper ? upper_col_r : i_wr_col;

    for (int b = 0; b < NUM_BANKS; b++) begin
      // Lane whose element lands in bank b: (col + lane) mod 8 = b
      lane       = bank_sel_t'(b) - bank_sel_t'(col);
      cgroup     = {upper, lane[BANK_SEL_W-1]};
      row        = {lane[1:0], phase};
      wr_en[b]   = upper || i_wr_valid;
      wr_addr[b] = {half, cgroup, row, col[COL_W-1]};
      wr_data[b] = upper ? upper_data_r[lane] : i_wr_data[{1'b0, lane}];
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  bank_addr_t rd_addr;
  cplx16_t    rd_word [NUM_BANKS];

  assign rd_addr = {i_rd_half, i_rd_cgroup, i_rd_row, i_rd_col_half};

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    rdg_ram_2p #(
        .WIDTH($bits(cplx16_t)),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en[b]),
        .i_wr_addr(wr_addr[b]),
        .i_wdata  (wr_data[b]),
        .i_rd_en  (i_rd_valid),
        .i_rd_addr(rd_addr),
        .o_rdata  (rd_word[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Read rotation
  // ---------------------------------------------------------------------------
  // Column j of the row sits in bank (j + 4c + row div 4) mod 8
  bank_sel_t rd_rotate_r;

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_rotate_r <= {i_rd_cgroup[0], i_rd_row[ROW_W-1:ROW_W-2]};
    end
  end

  always_comb begin
    for (int j = 0; j < NUM_BANKS; j++) begin
      o_rd_data[j*$bits(cplx16_t)+:$bits(cplx16_t)] = rd_word[bank_sel_t'(j)+rd_rotate_r];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_beat_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upper_valid_r |-> !i_wr_valid)
  else $error("%m: sample beats in consecutive cycles");

endmodule
