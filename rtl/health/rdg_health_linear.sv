// =============================================================================
// rdg_health_linear.sv : linear interpolation between two good channels
// =============================================================================

module rdg_health_linear
  import rdg_pkg::*;
  import rdg_health_pkg::*;
#(
    parameter int NUM_LANES = 4
) (
    input  logic                    i_clk,
    // Reset and the mark of an interpolation, for the check of the weight only
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic    [     CH_W-1:0] i_gap,
    input  logic    [     CH_W-1:0] i_offset,
    input  cplx16_t [NUM_LANES-1:0] i_left,
    input  cplx16_t [NUM_LANES-1:0] i_right,
    // Step from the left value, which the caller adds
    output cplx16_t [NUM_LANES-1:0] o_step
);

  localparam int DIFF_W = SAMPLE_W + 1;
  localparam int PROD_W = DIFF_W + RECIP_TABLE_W;
  localparam int OFFSET_SPLIT = CH_W / 2;
  localparam int PARTS = 6;
  localparam int HALF_PARTS = PARTS / 2;
  localparam int PART_W = (WEIGHT_W + PARTS) / PARTS;
  localparam int PAIR_SHIFT = HALF_PARTS * PART_W;

  typedef cplx16_t [NUM_LANES-1:0] lanes_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [RECIP_TABLE_W+OFFSET_SPLIT-1:0] weight_part_t;
  typedef logic signed [DIFF_W+PART_W:0] prod_part_t;
  typedef logic signed [DIFF_W+PAIR_SHIFT:0] pair_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;

  // ---------------------------------------------------------------------------
  // Interpolation weights
  // ---------------------------------------------------------------------------
  // R[d] = 2^16 / d rounded, for the gap d between two good channels
  typedef logic [RECIP_TABLE_W-1:0] recip_table_t[NUM_CH];

  function automatic recip_table_t recip_table();
    recip_table_t table_value;
    for (int d = 0; d < NUM_CH; d++) begin
      table_value[d] = (d < 2) ? '0 : RECIP_TABLE_W'((2 ** 17 + d) / (2 * d));
    end
    return table_value;
  endfunction

  localparam recip_table_t RECIP = recip_table();

  // ---------------------------------------------------------------------------
  // Weight
  // ---------------------------------------------------------------------------
  // The table is read from the registered gap, so the weight products start
  // from registers. The elements are registered too, because they come from
  // the window multiplexers behind the buffer.
  logic   [RECIP_TABLE_W-1:0] recip_r;
  logic   [         CH_W-1:0] offset_r;
  lanes_t                     right_r;
  lanes_t                     left_r;

  always_ff @(posedge i_clk) begin
    recip_r  <= RECIP[i_gap];
    offset_r <= i_offset;
    right_r  <= i_right;
    left_r   <= i_left;
  end

  // k R[d] from two partial products
  weight_part_t              weight_low_r;
  weight_part_t              weight_high_r;
  logic         [WEIGHT_W:0] weight_r;

  always_ff @(posedge i_clk) begin
    weight_low_r  <= weight_part_t'(offset_r[OFFSET_SPLIT-1:0]) * weight_part_t'(recip_r);
    weight_high_r <= weight_part_t'(offset_r[CH_W-1:OFFSET_SPLIT]) * weight_part_t'(recip_r);
    weight_r      <= (WEIGHT_W + 1)'(weight_low_r + (weight_high_r << OFFSET_SPLIT));
  end

  // ---------------------------------------------------------------------------
  // Step
  // ---------------------------------------------------------------------------
  // Difference times weight from one partial product per PART_W bits of the
  // weight, narrow because the weight drives the products of every lane. The
  // lower and the upper half of the partial products are added in the next
  // stage, the rounding constant with the lower half, and the halves in the
  // stage after.
  localparam prod_t ROUND_HALF = prod_t'(2 ** (WEIGHT_W - 1));

  function automatic pair_t half_sum(input prod_part_t parts[PARTS], input int first);
    pair_t sum;
    sum = '0;
    for (int k = 0; k < HALF_PARTS; k++) begin
      sum += pair_t'(parts[first+k]) <<< (k * PART_W);
    end
    return sum;
  endfunction

  diff_t      diff_r[        2][NUM_LANES] [    2];
  prod_part_t part_r[NUM_LANES][        2] [PARTS];
  pair_t      low_r [NUM_LANES][        2];
  pair_t      high_r[NUM_LANES][        2];
  sample_t    step_r[NUM_LANES][        2];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      diff_r[0][lane][0] <= DIFF_W'(right_r[lane].re) - DIFF_W'(left_r[lane].re);
      diff_r[0][lane][1] <= DIFF_W'(right_r[lane].im) - DIFF_W'(left_r[lane].im);
      for (int side = 0; side < 2; side++) begin
        diff_r[1][lane][side] <= diff_r[0][lane][side];
        for (int k = 0; k < PARTS; k++) begin
          part_r[lane][side][k] <= prod_part_t'(diff_r[1][lane][side]) *
                                   prod_part_t'({1'b0, PART_W'(weight_r >> (k * PART_W))});
        end
        low_r[lane][side] <= half_sum(part_r[lane][side], 0) + pair_t'(ROUND_HALF);
        high_r[lane][side] <= half_sum(part_r[lane][side], HALF_PARTS);
        step_r[lane][side] <= sample_t'((prod_t'(low_r[lane][side]) +
                                         (prod_t'(high_r[lane][side]) <<< PAIR_SHIFT)) >>> WEIGHT_W);
      end
    end
  end

  // The step lies within the difference, so its upper bits are not needed
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      o_step[lane].re = step_r[lane][0];
      o_step[lane].im = step_r[lane][1];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (PARTS * PART_W <= WEIGHT_W) begin : g_bad_parts
    $error("rdg_health_linear: the weight parts do not cover the weight");
  end

`ifndef SYNTHESIS
  // The mark follows the weight through its three stages, from reset on,
  // because the stages themselves hold no reset
  logic [2:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1:0], i_valid};
    end
  end

  // k < d, so the weight stays below 2^16
  a_weight_below_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[2] |-> !weight_r[WEIGHT_W])
  else $error("%m: interpolation weight of one or more");
`endif

endmodule
