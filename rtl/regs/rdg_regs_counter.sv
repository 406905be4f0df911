// =============================================================================
// rdg_regs_counter.sv : saturating event counter with clear
// =============================================================================

module rdg_regs_counter #(
    parameter int WIDTH = 32,
    parameter int INC_W = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic [INC_W-1:0] i_inc,
    output logic [WIDTH-1:0] o_count
);

  localparam int UPPER_W = WIDTH - INC_W;

  logic [  WIDTH-1:0] count_r;
  logic [  WIDTH-1:0] count_nxt;
  logic [    INC_W:0] low_sum;
  logic               low_carry;
  logic [UPPER_W-1:0] upper;
  logic [UPPER_W-1:0] upper_plus_one;
  logic               upper_full;

  // ---------------------------------------------------------------------------
  // Saturating add
  // ---------------------------------------------------------------------------
  // The upper part's increment and all-ones test depend on the register alone,
  // so only the narrow low add lies on the path from the increment input.
  assign upper          = count_r[WIDTH-1:INC_W];
  assign upper_plus_one = upper + UPPER_W'(1);
  assign upper_full     = &upper;
  assign low_sum        = {1'b0, count_r[INC_W-1:0]} + (INC_W + 1)'(i_inc);
  assign low_carry      = low_sum[INC_W];

  always_comb begin
    if (i_clear) begin
      count_nxt = '0;
    end else if (low_carry && upper_full) begin
      count_nxt = '1;
    end else if (low_carry) begin
      count_nxt = {upper_plus_one, low_sum[INC_W-1:0]};
    end else begin
      count_nxt = {upper, low_sum[INC_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  assign o_count = count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (INC_W < WIDTH)
    else $fatal(1, "increment as wide as the counter");
  end

  a_never_wraps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> count_r >= $past(count_r));

  a_holds_at_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == '1) && !i_clear |=> count_r == '1);

  a_clear_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> count_r == '0);
`endif

endmodule
