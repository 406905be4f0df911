// =============================================================================
// rdg_desc_check.sv : descriptor field, buffer and overlap checks
// =============================================================================

module rdg_desc_check
  import rdg_pkg::*;
  import rdg_reg_pkg::DESC_IDX_W;
  import rdg_reg_pkg::geom_cfg_t;
  import rdg_seq_pkg::*;
#(
    parameter int FFT_MAX_LOG2 = 10,
    parameter bit COMPOUND_EN  = 1'b1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Descriptor, stable from i_valid until the next i_valid
    input  logic                       i_valid,
    input  desc_t                      i_desc,
    input  logic      [  NUM_BUFS-1:0] i_addr_high,
    input  geom_cfg_t                  i_geom,
    // Rings
    input  logic      [AXI_ADDR_W-1:0] i_desc_base,
    input  logic      [DESC_IDX_W-1:0] i_desc_count,
    input  logic      [AXI_ADDR_W-1:0] i_ring_base,
    input  logic      [     END_W-1:0] i_ring_end,
    // Result, stable until the next i_valid
    output logic                       o_busy,
    output logic                       o_valid,
    output check_t                     o_result,
    output geom_cfg_t                  o_geom,
    output logic      [     END_W-1:0] o_buf_end   [NUM_BUFS]
);

  localparam int STAGES = 5;
  localparam int NUM_RINGS = 2;
  localparam int NUM_PAIRS = NUM_BUFS * (NUM_BUFS - 1) / 2;
  localparam int LOG2_W = 4;
  localparam int LOW_W = END_W / 2;
  localparam int HIGH_W = END_W - LOW_W;
  localparam int PROD_W = $bits(i_geom.pitch) + $bits(i_geom.adc_rate);
  localparam int PITCH_W = $bits(i_geom.pitch);
  localparam int GEOM_DIGIT_W = 4;
  localparam int GEOM_DIGITS = PITCH_W / GEOM_DIGIT_W;
  localparam int GEOM_PART_W = PROD_W - PITCH_W + GEOM_DIGIT_W;
  localparam int SPEED_SHIFT_LO = 14;
  localparam int SPEED_SHIFT_HI = 18;
  localparam int LIMIT_W = 16 + SPEED_SHIFT_HI;
  localparam int BAND_ALIGN_W = 5;
  localparam int BAND_W = LEN_W + 1;

  typedef logic [END_W-1:0] end_t;
  typedef logic [LOG2_W-1:0] log2_t;
  typedef logic [LOW_W:0] low_sum_t;
  typedef logic [HIGH_W-1:0] high_t;

  logic [STAGES-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0], i_valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer views
  // ---------------------------------------------------------------------------
  logic [AXI_ADDR_W-1:0] buf_addr[NUM_BUFS];
  logic [    SIZE_W-1:0] buf_size[NUM_BUFS];
  logic [  NUM_BUFS-1:0] used;

  always_comb begin
    buf_addr[BUF_SCRATCH_A] = i_desc.scratch_a;
    buf_addr[BUF_SCRATCH_B] = i_desc.scratch_b;
    buf_addr[BUF_ACCUM]     = i_desc.accum;
    buf_addr[BUF_BMODE]     = i_desc.bmode;
    buf_addr[BUF_CPLX]      = i_desc.cplx;
    buf_size[BUF_SCRATCH_A] = i_desc.scratch_a_size;
    buf_size[BUF_SCRATCH_B] = i_desc.scratch_b_size;
    buf_size[BUF_ACCUM]     = i_desc.accum_size;
    buf_size[BUF_BMODE]     = i_desc.bmode_size;
    buf_size[BUF_CPLX]      = i_desc.cplx_size;

    used                    = '0;
    used[BUF_SCRATCH_A]     = 1'b1;
    used[BUF_SCRATCH_B]     = 1'b1;
    used[BUF_ACCUM]         = COMPOUND_EN && !(i_desc.first_angle && i_desc.last_angle);
    used[BUF_BMODE]         = COMPOUND_EN && i_desc.bmode_en && i_desc.last_angle;
    used[BUF_CPLX]          = i_desc.cplx_en && (i_desc.last_angle || !COMPOUND_EN);
  end

  // ---------------------------------------------------------------------------
  // Stage 1: scalar fields, axial size and buffer fields
  // ---------------------------------------------------------------------------
  // The buffer fields are copied before the end adders because the decode
  // drives them straight from the fetch buffer, whose wide fanout leaves no
  // room for a 41-bit add in the same cycle.
  logic                    bad_len_r;
  logic                    bad_angle_r;
  logic                    bad_speed_r;
  logic                    bad_demod_r;
  logic                    bad_mask_r;
  log2_t                   log2_n;
  log2_t                   log2_n_r;
  logic  [ AXI_ADDR_W-1:0] buf_addr_r    [   NUM_BUFS];
  logic  [     SIZE_W-1:0] buf_size_r    [   NUM_BUFS];
  logic  [   NUM_BUFS-1:0] used_r;
  logic  [   NUM_BUFS-1:0] addr_high_r;
  logic  [GEOM_PART_W-1:0] geom_part_r   [GEOM_DIGITS];
  logic  [     PROD_W-1:0] geom_prod_q_r;

  always_comb begin
    log2_n = log2_t'(FFT_MAX_LOG2);
    for (int i = FFT_MAX_LOG2; i >= LOG2_N_MIN; i--) begin
      if ({1'b0, i_desc.rec_len} <= (LEN_W + 1)'(1 << i)) begin
        log2_n = log2_t'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      bad_len_r <= (i_desc.rec_len < LEN_W'(REC_LEN_MIN)) ||
                   (i_desc.rec_len > LEN_W'(1 << FFT_MAX_LOG2)) ||
                   (i_desc.rec_len[$clog2(
          LEN_ALIGN
      )-1:0] != '0);
      bad_angle_r <= (i_desc.angle > 16'(ANGLE_MAX)) || (i_desc.angle < -16'(ANGLE_MAX));
      bad_speed_r <= (i_desc.sound_speed < 16'(SPEED_MIN)) || (i_desc.sound_speed > 16'(SPEED_MAX));
      bad_demod_r <= (i_desc.demod == '0) || i_desc.demod[15];
      bad_mask_r <= !two_or_more(i_desc.ch_mask);
      log2_n_r <= log2_n;
      buf_addr_r <= buf_addr;
      buf_size_r <= buf_size;
      used_r <= used;
      addr_high_r <= i_addr_high;
      o_geom <= i_geom;
    end
  end

  // Geometry product, the pitch taken four bits at a time in the first stage
  // and the four partial products summed in the second
  logic [PROD_W-1:0] geom_sum;

  always_comb begin
    geom_sum = '0;
    for (int d = 0; d < GEOM_DIGITS; d++) begin
      geom_sum += PROD_W'(geom_part_r[d]) << (d * GEOM_DIGIT_W);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[0]) begin
      for (int d = 0; d < GEOM_DIGITS; d++) begin
        geom_part_r[d] <= GEOM_PART_W'(o_geom.pitch[d*GEOM_DIGIT_W+:GEOM_DIGIT_W]) *
                          GEOM_PART_W'(o_geom.adc_rate);
      end
    end
    if (stage_r[1]) begin
      geom_prod_q_r <= geom_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: low halves of the ends, band window and alignment
  // ---------------------------------------------------------------------------
  // Each end is summed over two cycles, the low half with its carry first,
  // because a 41-bit carry chain does not fit one cycle here.
  logic                       bad_band_r;
  logic                       bad_align_r;
  logic        [  BAND_W-1:0] band_width_r;
  logic signed [  BAND_W-1:0] axial_n;
  logic signed [  BAND_W-1:0] band_lo;
  logic signed [  BAND_W-1:0] band_hi;
  logic        [NUM_BUFS-1:0] misaligned;
  end_t                       buf_base     [NUM_BUFS];
  end_t                       buf_span     [NUM_BUFS];
  end_t                       desc_start;
  end_t                       desc_span;
  high_t                      desc_high_r;
  low_sum_t                   buf_low_r    [NUM_BUFS];
  low_sum_t                   desc_low_r;

  assign axial_n = BAND_W'(1) << log2_n_r;
  assign band_lo = BAND_W'(i_desc.band_lo);
  assign band_hi = BAND_W'(i_desc.band_hi);
  assign desc_start = end_t'(i_desc_base);
  assign desc_span = end_t'(i_desc_count) << DESC_SHIFT;

  always_comb begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      buf_base[b]   = end_t'(buf_addr_r[b]);
      buf_span[b]   = end_t'(buf_size_r[b]);
      misaligned[b] = used_r[b] && (addr_high_r[b] || (buf_addr_r[b][BUF_ALIGN-1:0] != '0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[0]) begin
      bad_band_r <= (band_lo < -axial_n) || (band_hi >= axial_n) || (band_lo > band_hi) ||
                    (i_desc.band_lo[BAND_ALIGN_W-1:0] != '0) ||
                    (i_desc.band_hi[BAND_ALIGN_W-1:0] != '1);
      band_width_r <= BAND_W'(band_hi - band_lo + BAND_W'(1));
      bad_align_r <= (misaligned != '0);
      for (int b = 0; b < NUM_BUFS; b++) begin
        buf_low_r[b] <= low_sum_t'(buf_base[b][LOW_W-1:0]) + low_sum_t'(buf_span[b][LOW_W-1:0]);
      end
      desc_low_r  <= low_sum_t'(desc_start[LOW_W-1:0]) + low_sum_t'(desc_span[LOW_W-1:0]);
      desc_high_r <= desc_start[END_W-1:LOW_W] + desc_span[END_W-1:LOW_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: high halves of the ends
  // ---------------------------------------------------------------------------
  end_t buf_end_r  [NUM_BUFS];
  end_t desc_end_r;

  always_ff @(posedge i_clk) begin
    if (stage_r[1]) begin
      for (int b = 0; b < NUM_BUFS; b++) begin
        buf_end_r[b] <= {
          buf_base[b][END_W-1:LOW_W] + buf_span[b][END_W-1:LOW_W] + high_t'(buf_low_r[b][LOW_W]),
          buf_low_r[b][LOW_W-1:0]
        };
      end
      desc_end_r <= {desc_high_r + high_t'(desc_low_r[LOW_W]), desc_low_r[LOW_W-1:0]};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: sizes and overlaps
  // ---------------------------------------------------------------------------
  logic                 bad_small_r;
  logic                 bad_geom_r;
  logic [  LIMIT_W-1:0] speed_lo;
  logic [  LIMIT_W-1:0] speed_hi;
  logic [NUM_PAIRS-1:0] pair_hit_r;
  logic [ NUM_BUFS-1:0] ring_hit_r  [NUM_RINGS];
  logic [     SIZE_W:0] need        [ NUM_BUFS];
  logic [ NUM_BUFS-1:0] too_small;

  always_comb begin
    need[BUF_SCRATCH_A] = (SIZE_W + 1)'(1) << (int'(log2_n_r) + NEED_SHIFT_SCRATCH);
    need[BUF_SCRATCH_B] = (SIZE_W + 1)'(band_width_r) << NEED_SHIFT_SCRATCH;
    need[BUF_ACCUM]     = (SIZE_W + 1)'(1) << (int'(log2_n_r) + NEED_SHIFT_ACCUM);
    need[BUF_BMODE]     = (SIZE_W + 1)'(1) << (int'(log2_n_r) + NEED_SHIFT_BMODE);
    need[BUF_CPLX]      = (SIZE_W + 1)'(1) << (int'(log2_n_r) + NEED_SHIFT_CPLX);
    for (int b = 0; b < NUM_BUFS; b++) begin
      too_small[b] = used_r[b] && (({1'b0, buf_size_r[b]} < need[b]) ||
                               (buf_end_r[b][AXI_ADDR_W] && (buf_end_r[b][AXI_ADDR_W-1:0] != '0)));
    end
  end

  function automatic logic overlap(input end_t base_a, input end_t end_a, input end_t base_b,
                                   input end_t end_b);
    return (base_a < end_b) && (base_b < end_a);
  endfunction

  assign speed_lo = LIMIT_W'(i_desc.sound_speed) << SPEED_SHIFT_LO;
  assign speed_hi = LIMIT_W'(i_desc.sound_speed) << SPEED_SHIFT_HI;

  always_ff @(posedge i_clk) begin
    if (stage_r[2]) begin
      bad_geom_r  <= (LIMIT_W'(geom_prod_q_r) < speed_lo) || (LIMIT_W'(geom_prod_q_r) >= speed_hi);
      bad_small_r <= (too_small != '0);
      for (int b = 0; b < NUM_BUFS; b++) begin
        ring_hit_r[0][b] <= used_r[b] && overlap(
            end_t'(buf_addr_r[b]), buf_end_r[b], end_t'(i_desc_base), desc_end_r
        );
        ring_hit_r[1][b] <= used_r[b] && overlap(
            end_t'(buf_addr_r[b]), buf_end_r[b], end_t'(i_ring_base), i_ring_end
        );
      end
    end
  end

  // Pair p of buffers a < b, counted row by row
  for (genvar a = 0; a < NUM_BUFS; a++) begin : g_pair_a
    for (genvar b = a + 1; b < NUM_BUFS; b++) begin : g_pair_b
      localparam int P = a * (2 * NUM_BUFS - a - 1) / 2 + (b - a - 1);

      always_ff @(posedge i_clk) begin
        if (stage_r[2]) begin
          pair_hit_r[P] <= used_r[a] && used_r[b] &&
              overlap(end_t'(buf_addr_r[a]), buf_end_r[a], end_t'(buf_addr_r[b]), buf_end_r[b]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: first failing check
  // ---------------------------------------------------------------------------
  status_code_e code;
  logic         bad_overlap;

  assign bad_overlap = (pair_hit_r != '0) || (ring_hit_r[0] != '0) || (ring_hit_r[1] != '0);

  always_comb begin
    if (bad_len_r) begin
      code = ST_ERR_LEN;
    end else if (bad_angle_r) begin
      code = ST_ERR_ANGLE;
    end else if (bad_speed_r) begin
      code = ST_ERR_SPEED;
    end else if (bad_geom_r) begin
      code = ST_ERR_GEOMETRY;
    end else if (bad_demod_r) begin
      code = ST_ERR_DEMOD;
    end else if (bad_band_r) begin
      code = ST_ERR_BAND;
    end else if (bad_mask_r) begin
      code = ST_ERR_MASK;
    end else if (bad_align_r) begin
      code = ST_ERR_ALIGN;
    end else if (bad_small_r) begin
      code = ST_ERR_SMALL;
    end else if (bad_overlap) begin
      code = ST_ERR_OVERLAP;
    end else begin
      code = ST_DONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_result <= '{code: ST_DONE, log2_n: log2_t'(LOG2_N_MIN), band: '0, used: '0};
    end else if (stage_r[STAGES-2]) begin
      o_result <= '{code: code, log2_n: log2_n_r, band: band_width_r, used: used_r};
    end
  end

  assign o_buf_end = buf_end_r;

  assign o_valid = stage_r[STAGES-1];
  assign o_busy = (stage_r != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !o_busy)
  else $error("%m: descriptor check started while one is in flight");

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_busy && !i_valid) |-> $stable(
      {i_desc, i_addr_high}
  ))
  else $error("%m: descriptor changed during its check");

  a_size_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && (o_result.code != ST_ERR_LEN)) |->
      ((int'(o_result.log2_n) >= LOG2_N_MIN) && (int'(o_result.log2_n) <= FFT_MAX_LOG2)))
  else $error("%m: axial size out of range on a descriptor that passed the length check");

endmodule
