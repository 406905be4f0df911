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
    // Marks an interpolation, for the check of the weight only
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
  localparam int WEIGHT_SPLIT = (WEIGHT_W + 2) / 2;

  typedef cplx16_t [NUM_LANES-1:0] lanes_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [RECIP_TABLE_W+OFFSET_SPLIT-1:0] weight_part_t;
  typedef logic signed [DIFF_W+WEIGHT_SPLIT:0] prod_part_t;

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
  // The inputs are registered first, because they come from the window
  // multiplexers behind the buffer.
  logic   [CH_W-1:0] gap_r;
  logic   [CH_W-1:0] offset_r;
  lanes_t            right_r;
  lanes_t            left_r;

  always_ff @(posedge i_clk) begin
    gap_r    <= i_gap;
    offset_r <= i_offset;
    right_r  <= i_right;
    left_r   <= i_left;
  end

  // k R[d] from two partial products
  weight_part_t              weight_low_r;
  weight_part_t              weight_high_r;
  logic         [WEIGHT_W:0] weight_r;

  always_ff @(posedge i_clk) begin
    weight_low_r  <= weight_part_t'(offset_r[OFFSET_SPLIT-1:0]) * weight_part_t'(RECIP[gap_r]);
    weight_high_r <= weight_part_t'(offset_r[CH_W-1:OFFSET_SPLIT]) * weight_part_t'(RECIP[gap_r]);
    weight_r      <= (WEIGHT_W + 1)'(weight_low_r + (weight_high_r << OFFSET_SPLIT));
  end

  // ---------------------------------------------------------------------------
  // Step
  // ---------------------------------------------------------------------------
  // Difference times weight from two partial products
  diff_t                    diff_r     [        2][NUM_LANES] [2];
  prod_part_t               prod_low_r [NUM_LANES][        2];
  prod_part_t               prod_high_r[NUM_LANES][        2];
  logic signed [PROD_W-1:0] prod_r     [NUM_LANES][        2];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      diff_r[0][lane][0] <= DIFF_W'(right_r[lane].re) - DIFF_W'(left_r[lane].re);
      diff_r[0][lane][1] <= DIFF_W'(right_r[lane].im) - DIFF_W'(left_r[lane].im);
      for (int part = 0; part < 2; part++) begin
        diff_r[1][lane][part] <= diff_r[0][lane][part];
        prod_low_r[lane][part] <= prod_part_t'(diff_r[1][lane][part]) *
                                  prod_part_t'({1'b0, weight_r[WEIGHT_SPLIT-1:0]});
        prod_high_r[lane][part] <= prod_part_t'(diff_r[1][lane][part]) *
                                   prod_part_t'({1'b0, weight_r[WEIGHT_W:WEIGHT_SPLIT]});
        prod_r[lane][part] <= (PROD_W'(prod_high_r[lane][part]) <<< WEIGHT_SPLIT) +
                              PROD_W'(prod_low_r[lane][part]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rounded step
  // ---------------------------------------------------------------------------
  // The step lies within the difference, so its upper bits are not needed
  localparam logic signed [PROD_W-1:0] ROUND_HALF = PROD_W'(2 ** (WEIGHT_W - 1));

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [PROD_W-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      rounded = prod_r[lane][0] + ROUND_HALF;
      o_step[lane].re = rounded[WEIGHT_W+:SAMPLE_W];
      rounded = prod_r[lane][1] + ROUND_HALF;
      o_step[lane].im = rounded[WEIGHT_W+:SAMPLE_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // k < d, so the weight stays below 2^16
  a_weight_below_one :
  assert property (@(posedge i_clk) $past(i_valid, 3) |-> !weight_r[WEIGHT_W])
  else $error("%m: interpolation weight of one or more");

endmodule
