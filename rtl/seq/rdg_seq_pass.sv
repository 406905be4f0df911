// =============================================================================
// rdg_seq_pass.sv : pass configuration and write-guard windows
// =============================================================================

module rdg_seq_pass
  import rdg_pkg::*;
  import rdg_reg_pkg::*;
  import rdg_seq_pkg::*;
  import rdg_engine_pkg::*;
#(
    parameter  bit SINC_EN    = 1'b1,
    localparam int GUARD_WINS = rdg_axi_pkg::GUARD_WINS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Running job, stable while it runs; the passes and windows use only
    // some of its fields
    /* verilator lint_off UNUSEDSIGNAL */
    input desc_t                       i_desc,
    input check_t                      i_check,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [     END_W-1:0] i_buf_end    [NUM_BUFS],
    input logic       [AXI_ADDR_W-1:0] i_entry,
    input logic       [     END_W-1:0] i_entry_end,
    input logic       [    SLOT_W-1:0] i_slot,
    input logic       [    NUM_CH-1:0] i_flagged,
    input fft_sched_t                  i_fft_sched,
    input logic       [AXI_ADDR_W-1:0] i_ring_base,
    input logic       [  STRIDE_W-1:0] i_ring_stride,
    input logic       [     END_W-1:0] i_ring_end,

    // Job state
    input logic                  i_setup,
    input logic [PASS_NUM_W-1:0] i_pass,
    input logic                  i_traffic,
    input logic                  i_status_win,

    output engine_cfg_t o_eng_cfg,
    output comp_cfg_t   o_comp_cfg,
    output guard_win_t  o_guard_acq   [GUARD_WINS],
    output guard_win_t  o_guard_status[GUARD_WINS],
    output guard_win_t  o_guard_comp  [GUARD_WINS],
    output guard_win_t  o_guard_dma   [GUARD_WINS]
);

  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [PASS_NUM_W-1:0] pass_num_t;

  // ===========================================================================
  // Record base of the taken slot
  // ===========================================================================
  localparam int STRIDE_LOW_W = STRIDE_W / 2;
  localparam int SLOT_OFS_W = STRIDE_W + SLOT_W;
  localparam int BASE_LOW_W = AXI_ADDR_W / 2;
  localparam int BASE_HIGH_W = AXI_ADDR_W - BASE_LOW_W;

  logic  [         STRIDE_LOW_W+SLOT_W-1:0] slot_part_low_r;
  logic  [STRIDE_W-STRIDE_LOW_W+SLOT_W-1:0] slot_part_high_r;
  logic  [                  SLOT_OFS_W-1:0] slot_ofs_q_r;
  logic  [                    BASE_LOW_W:0] base_low_r;
  logic  [                 BASE_HIGH_W-1:0] ring_high_r;
  logic  [                 BASE_HIGH_W-1:0] ofs_high_r;
  addr_t                                    record_base_r;

  // The product is formed from two half-stride products, registered before
  // they are added, so the multiply spans two stages. The base is then added
  // in two halves, the carry of the lower one registered.
  always_ff @(posedge i_clk) begin
    slot_part_low_r <= i_ring_stride[STRIDE_LOW_W-1:0] * i_slot;
    slot_part_high_r <= i_ring_stride[STRIDE_W-1:STRIDE_LOW_W] * i_slot;
    slot_ofs_q_r <= (SLOT_OFS_W'(slot_part_high_r) << STRIDE_LOW_W) + SLOT_OFS_W'(slot_part_low_r);
    base_low_r       <= (BASE_LOW_W + 1)'(i_ring_base[BASE_LOW_W-1:0]) +
                        (BASE_LOW_W + 1)'(slot_ofs_q_r[BASE_LOW_W-1:0]) +
                        (BASE_LOW_W + 1)'(SLOT_HDR_BYTES);
    ring_high_r <= i_ring_base[AXI_ADDR_W-1:BASE_LOW_W];
    ofs_high_r <= BASE_HIGH_W'(slot_ofs_q_r >> BASE_LOW_W);
    record_base_r <= {
      ring_high_r + ofs_high_r + BASE_HIGH_W'(base_low_r[BASE_LOW_W]), base_low_r[BASE_LOW_W-1:0]
    };
  end

  // ===========================================================================
  // Pass configuration
  // ===========================================================================
  // Half of M2 is B / 2 rows of 128 elements, 256 B bytes
  localparam int PAIR_OFS_SHIFT = LOG2_LAT + 1;

  logic [DIM_W-1:0] axial_n;
  logic [DIM_W-1:0] band;

  assign axial_n = DIM_W'(1) << i_check.log2_n;

  assign band = DIM_W'(i_check.band);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_eng_cfg <= '0;
    end else if (i_setup) begin
      o_eng_cfg.ch_mask     <= i_desc.ch_mask & ~i_flagged;
      o_eng_cfg.sched       <= i_fft_sched[2'(i_pass-pass_num_t'(1))];
      o_eng_cfg.band_lo     <= i_desc.band_lo;
      o_eng_cfg.band        <= band;
      o_eng_cfg.rec_len     <= i_desc.rec_len;
      o_eng_cfg.sinc        <= SINC_EN && i_desc.sinc_sel;
      o_eng_cfg.time_offset <= i_desc.time_offset;
      o_eng_cfg.rd_pair     <= 1'b0;
      o_eng_cfg.rd_pair_ofs <= '0;
      o_eng_cfg.wr_split    <= 1'b0;
      unique case (i_pass)
        // Each channel twice, once per half-grid, into the two halves of M1
        pass_num_t'(1): begin
          o_eng_cfg.pass        <= PASS_AXIAL;
          o_eng_cfg.log2_n      <= i_check.log2_n;
          o_eng_cfg.inverse     <= 1'b0;
          o_eng_cfg.lines       <= DIM_W'(2 * NUM_CH);
          o_eng_cfg.rd_base     <= record_base_r;
          o_eng_cfg.rd_rows     <= DIM_W'(NUM_CH);
          o_eng_cfg.rd_cols     <= DIM_W'(i_desc.rec_len);
          o_eng_cfg.rd_by_col   <= 1'b0;
          o_eng_cfg.rd_lines    <= DIM_W'(2 * NUM_CH);
          o_eng_cfg.rd_line_len <= axial_n;
          o_eng_cfg.wr_base     <= i_desc.scratch_a;
          o_eng_cfg.wr_rows     <= DIM_W'(2 * NUM_CH);
          o_eng_cfg.wr_cols     <= band >> 1;
          o_eng_cfg.wr_split    <= 1'b1;
        end
        pass_num_t'(2): begin
          o_eng_cfg.pass        <= PASS_LATERAL;
          o_eng_cfg.log2_n      <= LOG2_N_W'(LOG2_LAT);
          o_eng_cfg.inverse     <= 1'b0;
          o_eng_cfg.lines       <= band;
          o_eng_cfg.rd_base     <= i_desc.scratch_a;
          o_eng_cfg.rd_rows     <= DIM_W'(NUM_CH);
          o_eng_cfg.rd_cols     <= band;
          o_eng_cfg.rd_by_col   <= 1'b1;
          o_eng_cfg.rd_lines    <= band;
          o_eng_cfg.rd_line_len <= DIM_W'(LAT_SIZE);
          o_eng_cfg.wr_base     <= i_desc.scratch_b;
          o_eng_cfg.wr_rows     <= band;
          o_eng_cfg.wr_cols     <= DIM_W'(LAT_SIZE);
        end
        // Columns of M2 as pairs of tiles, the odd half-grid half of M2 away
        pass_num_t'(3): begin
          o_eng_cfg.pass        <= PASS_STOLT;
          o_eng_cfg.log2_n      <= i_check.log2_n;
          o_eng_cfg.inverse     <= 1'b1;
          o_eng_cfg.lines       <= DIM_W'(LAT_SIZE);
          o_eng_cfg.rd_base     <= i_desc.scratch_b;
          o_eng_cfg.rd_rows     <= band;
          o_eng_cfg.rd_cols     <= DIM_W'(LAT_SIZE);
          o_eng_cfg.rd_by_col   <= 1'b1;
          o_eng_cfg.rd_lines    <= DIM_W'(LAT_SIZE);
          o_eng_cfg.rd_line_len <= band >> 1;
          o_eng_cfg.rd_pair     <= 1'b1;
          o_eng_cfg.rd_pair_ofs <= addr_t'(band) << PAIR_OFS_SHIFT;
          o_eng_cfg.wr_base     <= i_desc.scratch_a;
          o_eng_cfg.wr_rows     <= DIM_W'(LAT_SIZE);
          o_eng_cfg.wr_cols     <= axial_n;
        end
        default: begin
          o_eng_cfg.pass        <= PASS_INV_LAT;
          o_eng_cfg.log2_n      <= LOG2_N_W'(LOG2_LAT);
          o_eng_cfg.inverse     <= 1'b1;
          o_eng_cfg.lines       <= axial_n;
          o_eng_cfg.rd_base     <= i_desc.scratch_a;
          o_eng_cfg.rd_rows     <= DIM_W'(LAT_SIZE);
          o_eng_cfg.rd_cols     <= axial_n;
          o_eng_cfg.rd_by_col   <= 1'b1;
          o_eng_cfg.rd_lines    <= axial_n;
          o_eng_cfg.rd_line_len <= DIM_W'(LAT_SIZE);
          o_eng_cfg.wr_base     <= '0;
          o_eng_cfg.wr_rows     <= '0;
          o_eng_cfg.wr_cols     <= '0;
        end
      endcase
    end
  end

  // Compounder or image output, for the whole job
  always_comb begin
    o_comp_cfg.first_angle = i_desc.first_angle;
    o_comp_cfg.last_angle  = i_desc.last_angle;
    o_comp_cfg.bmode_en    = i_desc.bmode_en;
    o_comp_cfg.cplx_en     = i_desc.cplx_en;
    o_comp_cfg.accum       = i_desc.accum;
    o_comp_cfg.bmode       = i_desc.bmode;
    o_comp_cfg.cplx        = i_desc.cplx;
    o_comp_cfg.rows        = LEN_W'(axial_n);
  end

  // ===========================================================================
  // Write guard windows
  // ===========================================================================
  // Entries are 128-byte aligned, so the status beat's address needs no adder
  addr_t status_addr;

  assign status_addr = {i_entry[AXI_ADDR_W-1:DESC_SHIFT], DESC_SHIFT'(STATUS_BEAT_OFS)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int w = 0; w < GUARD_WINS; w++) begin
        o_guard_acq[w]    <= '0;
        o_guard_status[w] <= '0;
        o_guard_comp[w]   <= '0;
        o_guard_dma[w]    <= '0;
      end
    end else begin
      o_guard_acq[0] <= '{en: 1'b1, base: i_ring_base, limit: i_ring_end};

      o_guard_status[0] <= '{en: i_status_win, base: status_addr, limit: i_entry_end};

      o_guard_dma[0] <= '{
          en: i_traffic,
          base: i_desc.scratch_a,
          limit: i_buf_end[BUF_SCRATCH_A]
      };
      o_guard_dma[1] <= '{
          en: i_traffic,
          base: i_desc.scratch_b,
          limit: i_buf_end[BUF_SCRATCH_B]
      };

      o_guard_comp[0] <= '{
          en: i_traffic && i_check.used[BUF_ACCUM],
          base: i_desc.accum,
          limit: i_buf_end[BUF_ACCUM]
      };
      o_guard_comp[1] <= '{
          en: i_traffic && i_check.used[BUF_BMODE],
          base: i_desc.bmode,
          limit: i_buf_end[BUF_BMODE]
      };
      o_guard_comp[2] <= '{
          en: i_traffic && i_check.used[BUF_CPLX],
          base: i_desc.cplx,
          limit: i_buf_end[BUF_CPLX]
      };
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The record base follows the slot four cycles later
  a_record_base_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_setup |-> $stable(
      i_slot
  ) && $past(
      $stable(i_slot)
  ) && $past(
      $stable(i_slot), 2
  ) && $past(
      $stable(i_slot), 3
  ))
  else $error("%m: pass set up before the record base of the slot is ready");

  a_windows_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_traffic |-> (END_W'(i_desc.scratch_a) <= i_buf_end[BUF_SCRATCH_A]) &&
                    (END_W'(i_desc.scratch_b) <= i_buf_end[BUF_SCRATCH_B]))
  else $error("%m: a DMA window ends below its base");

  a_entry_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_status_win |-> (i_entry[DESC_SHIFT-1:0] == '0))
  else $error("%m: descriptor entry not aligned to its size");

endmodule
