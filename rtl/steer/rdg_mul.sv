// =============================================================================
// rdg_mul.sv : signed multiplier split over two register stages
// =============================================================================

module rdg_mul #(
    parameter  int A_W    = 16,
    parameter  int B_W    = 16,
    localparam int PROD_W = A_W + B_W
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic signed [   A_W-1:0] i_a,
    input  logic signed [   B_W-1:0] i_b,
    output logic signed [PROD_W-1:0] o_prod
);

  localparam int LOW_W = B_W / 2;
  localparam int HIGH_W = B_W - LOW_W;

  // ---------------------------------------------------------------------------
  // Partial products of the two halves of b
  // ---------------------------------------------------------------------------
  logic signed [    HIGH_W-1:0] b_high;
  logic signed [       LOW_W:0] b_low;
  logic signed [A_W+HIGH_W-1:0] high_r;
  logic signed [   A_W+LOW_W:0] low_r;
  logic signed [    PROD_W-1:0] prod_r;

  assign b_high = i_b[B_W-1:LOW_W];
  assign b_low  = $signed({1'b0, i_b[LOW_W-1:0]});

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      high_r <= i_a * b_high;
      low_r  <= i_a * b_low;
    end
  end

  // ---------------------------------------------------------------------------
  // Sum
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      prod_r <= (PROD_W'(high_r) <<< LOW_W) + PROD_W'(low_r);
    end
  end

  assign o_prod = prod_r;

endmodule
