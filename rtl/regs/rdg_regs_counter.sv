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

  logic [WIDTH-1:0] count_r;
  logic [WIDTH-1:0] count_nxt;
  logic [  WIDTH:0] sum;

  // ---------------------------------------------------------------------------
  // Saturating add
  // ---------------------------------------------------------------------------
  assign sum = {1'b0, count_r} + (WIDTH + 1)'(i_inc);

  always_comb begin
    if (i_clear) begin
      count_nxt = '0;
    end else if (sum[WIDTH]) begin
      count_nxt = '1;
    end else begin
      count_nxt = sum[WIDTH-1:0];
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
    assert (INC_W <= WIDTH)
    else $fatal(1, "increment wider than the counter");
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
