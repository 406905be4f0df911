// =============================================================================
// rdg_comp_pack.sv : complex and B-mode rows into burst words
// =============================================================================

module rdg_comp_pack
  import rdg_pkg::*;
  import rdg_comp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pass control
    input logic i_start,
    input logic i_flush,
    input logic i_cplx_en,
    input logic i_bmode_en,

    // Pixels of one column, rows 4g to 4g+3
    input logic        i_cplx_valid,
    input quad_t       i_cplx,
    input logic        i_bmode_valid,
    input pixel_quad_t i_bmode,

    // Image buffer fill
    output logic                    o_wr_en,
    output logic [ IBUF_ADDR_W-1:0] o_wr_addr,
    output logic [  AXI_DATA_W-1:0] o_wr_data,
    output logic                    o_complete,
    output logic [UNIT_SLOTS_W-1:0] o_complete_slots
);

  typedef logic [IBUF_SLOT_W-1:0] slot_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [UNIT_SLOTS_W-1:0] unit_t;
  typedef logic [$clog2(QUAD_ROWS+1)-1:0] rows_t;
  typedef logic [AXI_DATA_W-1:0] word_data_t;

  unit_t unit_slots_r;
  logic  bmode_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_slots_r <= '0;
      bmode_en_r   <= 1'b0;
    end else if (i_start) begin
      unit_slots_r <= (i_cplx_en ? unit_t'(CPLX_SLOTS) : '0) + unit_t'(i_bmode_en);
      bmode_en_r   <= i_bmode_en;
    end
  end

  // ===========================================================================
  // Complex rows
  // ===========================================================================
  // Eight columns fill one word of each of the four rows. The four words
  // move to a pending set, which is written over the next four cycles while
  // the following eight columns assemble.
  logic       [            COL_W-1:0]                    cplx_col_r;
  slot_t                                                 cplx_base_r;
  cplx16_t    [        QUAD_ROWS-1:0][CPLX_PER_WORD-2:0] cplx_asm_r;
  word_data_t [        QUAD_ROWS-1:0]                    cplx_pend_r;
  rows_t                                                 cplx_left_r;
  slot_t                                                 cplx_pend_slot_r;
  word_t                                                 cplx_pend_word_r;
  logic                                                  cplx_pend_end_r;
  logic                                                  cplx_word_end;
  logic                                                  cplx_write;
  logic       [$clog2(QUAD_ROWS)-1:0]                    cplx_row;

  assign cplx_word_end = i_cplx_valid && (cplx_col_r[CPLX_PER_W-1:0] == '1);
  assign cplx_write    = (cplx_left_r != '0);
  assign cplx_row      = $clog2(QUAD_ROWS)'(QUAD_ROWS - cplx_left_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      cplx_col_r  <= '0;
      cplx_base_r <= '0;
      cplx_left_r <= '0;
    end else begin
      if (i_cplx_valid) begin
        cplx_col_r <= cplx_col_r + 1'b1;
        if (cplx_col_r == '1) begin
          cplx_base_r <= cplx_base_r + slot_t'(unit_slots_r);
        end
      end
      if (cplx_word_end) begin
        cplx_left_r <= rows_t'(QUAD_ROWS);
      end else if (cplx_write) begin
        cplx_left_r <= cplx_left_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cplx_valid && !cplx_word_end) begin
      for (int row = 0; row < QUAD_ROWS; row++) begin
        cplx_asm_r[row][cplx_col_r[CPLX_PER_W-1:0]] <= i_cplx[row];
      end
    end
    if (cplx_word_end) begin
      for (int row = 0; row < QUAD_ROWS; row++) begin
        cplx_pend_r[row] <= {i_cplx[row], cplx_asm_r[row]};
      end
      cplx_pend_slot_r <= cplx_base_r;
      cplx_pend_word_r <= word_t'(cplx_col_r >> CPLX_PER_W);
      cplx_pend_end_r  <= (cplx_col_r == '1);
    end
  end

  // ===========================================================================
  // B-mode rows
  // ===========================================================================
  // The burst of a group holds its four rows one after the other, so row r
  // fills words 4r to 4r+3 of the slot.
  logic       [            COL_W-1:0]                     bmode_col_r;
  slot_t                                                  bmode_base_r;
  pixel_t     [        QUAD_ROWS-1:0][BMODE_PER_WORD-2:0] bmode_asm_r;
  word_data_t [        QUAD_ROWS-1:0]                     bmode_pend_r;
  rows_t                                                  bmode_left_r;
  slot_t                                                  bmode_pend_slot_r;
  logic       [BMODE_ROW_WORDS_W-1:0]                     bmode_pend_word_r;
  logic                                                   bmode_pend_end_r;
  logic                                                   bmode_word_end;
  logic                                                   bmode_write;
  logic       [$clog2(QUAD_ROWS)-1:0]                     bmode_row;
  slot_t                                                  bmode_slot;

  assign bmode_word_end = i_bmode_valid && (bmode_col_r[BMODE_PER_W-1:0] == '1);
  assign bmode_write    = (bmode_left_r != '0) && !cplx_write;
  assign bmode_row      = $clog2(QUAD_ROWS)'(QUAD_ROWS - bmode_left_r);
  assign bmode_slot     = bmode_base_r + slot_t'(unit_slots_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      bmode_col_r  <= '0;
      bmode_base_r <= '0;
      bmode_left_r <= '0;
    end else begin
      if (i_bmode_valid) begin
        bmode_col_r <= bmode_col_r + 1'b1;
        if (bmode_col_r == '1) begin
          bmode_base_r <= bmode_base_r + slot_t'(unit_slots_r);
        end
      end
      if (bmode_word_end) begin
        bmode_left_r <= rows_t'(QUAD_ROWS);
      end else if (bmode_write) begin
        bmode_left_r <= bmode_left_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bmode_valid && !bmode_word_end) begin
      for (int row = 0; row < QUAD_ROWS; row++) begin
        bmode_asm_r[row][bmode_col_r[BMODE_PER_W-1:0]] <= i_bmode[row];
      end
    end
    if (bmode_word_end) begin
      for (int row = 0; row < QUAD_ROWS; row++) begin
        bmode_pend_r[row] <= {i_bmode[row], bmode_asm_r[row]};
      end
      bmode_pend_slot_r <= bmode_slot;
      bmode_pend_word_r <= BMODE_ROW_WORDS_W'(bmode_col_r >> BMODE_PER_W);
      bmode_pend_end_r  <= (bmode_col_r == '1);
    end
  end

  // ===========================================================================
  // Buffer port
  // ===========================================================================
  // Complex words take the port first. They need four of every eight cycles
  // at most, which leaves the B-mode words four of every thirty-two.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      o_wr_en          <= 1'b0;
      o_complete       <= 1'b0;
      o_complete_slots <= '0;
    end else begin
      o_wr_en <= cplx_write || bmode_write;
      o_complete       <= (cplx_write && cplx_pend_end_r && (cplx_left_r == rows_t'(1)) &&
                           !bmode_en_r) ||
                          (bmode_write && bmode_pend_end_r && (bmode_left_r == rows_t'(1)));
      o_complete_slots <= unit_slots_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cplx_write) begin
      o_wr_addr <= {cplx_pend_slot_r + slot_t'(cplx_row), cplx_pend_word_r};
      o_wr_data <= cplx_pend_r[cplx_row];
    end else begin
      o_wr_addr <= {bmode_pend_slot_r, word_t'({bmode_row, bmode_pend_word_r})};
      o_wr_data <= bmode_pend_r[bmode_row];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [GROUP_W:0] cplx_groups_r;
  logic [GROUP_W:0] bmode_groups_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      cplx_groups_r  <= '0;
      bmode_groups_r <= '0;
    end else begin
      if (cplx_write && cplx_pend_end_r && (cplx_left_r == rows_t'(1))) begin
        cplx_groups_r <= cplx_groups_r + 1'b1;
      end
      if (bmode_write && bmode_pend_end_r && (bmode_left_r == rows_t'(1))) begin
        bmode_groups_r <= bmode_groups_r + 1'b1;
      end
    end
  end

  a_cplx_pending_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cplx_word_end |-> (cplx_left_r <= rows_t'(1)))
  else $error("%m: complex words overrun their pending set");

  a_bmode_pending_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bmode_word_end |-> (bmode_left_r == '0) || ((bmode_left_r == rows_t'(1)) && bmode_write))
  else $error("%m: B-mode words overrun their pending set");

  // The complex words of a group are in the buffer before its B-mode burst
  a_group_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_complete && bmode_en_r && (unit_slots_r != unit_t'(1))) |->
      (cplx_groups_r >= bmode_groups_r))
  else $error("%m: B-mode burst completed ahead of its complex rows");
`endif

endmodule
