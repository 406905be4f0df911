// =============================================================================
// rdg_en_delay.sv : enabled delay line of pipeline registers
// =============================================================================

module rdg_en_delay #(
    parameter int   WIDTH = 1,
    parameter int   DEPTH = 1,
    parameter logic RESET = 1'b0
) (
    input  logic             i_clk,
    // Used only when RESET is set
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             i_en,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  logic [WIDTH-1:0] stage_r[DEPTH];

  if (RESET) begin : g_reset
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int s = 0; s < DEPTH; s++) begin
          stage_r[s] <= '0;
        end
      end else if (i_en) begin
        stage_r[0] <= i_data;
        for (int s = 1; s < DEPTH; s++) begin
          stage_r[s] <= stage_r[s-1];
        end
      end
    end
  end else begin : g_plain
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        stage_r[0] <= i_data;
        for (int s = 1; s < DEPTH; s++) begin
          stage_r[s] <= stage_r[s-1];
        end
      end
    end
  end

  assign o_data = stage_r[DEPTH-1];

endmodule
