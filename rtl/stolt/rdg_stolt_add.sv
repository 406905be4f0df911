// =============================================================================
// rdg_stolt_add.sv : two-stage adder with a registered carry
// =============================================================================

module rdg_stolt_add #(
    parameter int WIDTH = 32
) (
    input  logic                    i_clk,
    input  logic                    i_en,
    input  logic signed [WIDTH-1:0] i_a,
    input  logic signed [WIDTH-1:0] i_b,
    output logic signed [WIDTH-1:0] o_sum
);

  localparam int LOW_W = WIDTH / 2;
  localparam int HIGH_W = WIDTH - LOW_W;

  logic [LOW_W:0] low_r;
  logic [HIGH_W-1:0] a_high_r;
  logic [HIGH_W-1:0] b_high_r;
  logic [WIDTH-1:0] sum_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      low_r    <= {1'b0, i_a[LOW_W-1:0]} + {1'b0, i_b[LOW_W-1:0]};
      a_high_r <= i_a[WIDTH-1:LOW_W];
      b_high_r <= i_b[WIDTH-1:LOW_W];

      sum_r    <= {a_high_r + b_high_r + HIGH_W'(low_r[LOW_W]), low_r[LOW_W-1:0]};
    end
  end

  assign o_sum = sum_r;

endmodule
