// =============================================================================
// rdg_recip.sv : pipelined reciprocal of a normalized mantissa
// =============================================================================

module rdg_recip #(
    parameter  int MANT_W         = 25,
    parameter  int ITER_PER_STAGE = 1,
    localparam int OUT_W          = MANT_W + 1,
    localparam int STAGES         = (OUT_W + ITER_PER_STAGE - 1) / ITER_PER_STAGE
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic [MANT_W-1:0] i_mant,
    output logic [ OUT_W-1:0] o_recip
);

  localparam int REM_W = MANT_W + 1;

  // Long division of 2^(2 MANT_W - 1): the bits above the quotient leave 2^(MANT_W - 2)
  localparam logic [REM_W-1:0] REM_START = REM_W'(1) << (MANT_W - 2);

  logic [MANT_W-1:0] mant_r[STAGES];
  logic [ REM_W-1:0] rem_r [STAGES];
  logic [ OUT_W-1:0] quot_r[STAGES];

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    logic [MANT_W-1:0] mant_in;
    logic [ REM_W-1:0] rem_in;
    logic [ OUT_W-1:0] quot_in;
    logic [ REM_W-1:0] rem_nxt;
    logic [ OUT_W-1:0] quot_nxt;
    logic [ REM_W-1:0] shifted;

    if (s == 0) begin : g_first
      assign mant_in = i_mant;
      assign rem_in  = REM_START;
      assign quot_in = '0;
    end else begin : g_next
      assign mant_in = mant_r[s-1];
      assign rem_in  = rem_r[s-1];
      assign quot_in = quot_r[s-1];
    end

    // Quotient digits of this stage
    always_comb begin
      rem_nxt  = rem_in;
      quot_nxt = quot_in;
      shifted  = '0;
      for (int k = 0; k < ITER_PER_STAGE; k++) begin
        if (s * ITER_PER_STAGE + k < OUT_W) begin
          shifted = {rem_nxt[REM_W-2:0], 1'b0};
          if (shifted >= {1'b0, mant_in}) begin
            rem_nxt  = shifted - {1'b0, mant_in};
            quot_nxt = {quot_nxt[OUT_W-2:0], 1'b1};
          end else begin
            rem_nxt  = shifted;
            quot_nxt = {quot_nxt[OUT_W-2:0], 1'b0};
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        mant_r[s] <= mant_in;
        rem_r[s]  <= rem_nxt;
        quot_r[s] <= quot_nxt;
      end
    end
  end

  assign o_recip = quot_r[STAGES-1];

endmodule
