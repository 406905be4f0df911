// =============================================================================
// rdg_recip.sv : pipelined reciprocal of a normalized mantissa
// =============================================================================

module rdg_recip #(
    parameter  int MANT_W         = 25,
    parameter  int ITER_PER_STAGE = 1,
    parameter  int TAP            = 0,
    localparam int OUT_W          = MANT_W + 1,
    localparam int STAGES         = (OUT_W + ITER_PER_STAGE - 1) / ITER_PER_STAGE
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic [MANT_W-1:0] i_mant,
    output logic [ OUT_W-1:0] o_recip,
    // Mantissa held by stage TAP, TAP + 1 enabled cycles after i_mant
    output logic [MANT_W-1:0] o_mant_tap
);

  localparam int REM_W = MANT_W + 1;
  localparam int WIDE_W = REM_W + 2;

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
    logic [   REM_W:0] difference;
    logic [ WIDE_W-1:0] twice;
    logic [ WIDE_W-1:0] four_times;
    logic [ WIDE_W-1:0] first;
    logic [ WIDE_W-1:0] second_low;
    logic [ WIDE_W-1:0] second_high;

    if (s == 0) begin : g_first
      assign mant_in = i_mant;
      assign rem_in  = REM_START;
      assign quot_in = '0;
    end else begin : g_next
      assign mant_in = mant_r[s-1];
      assign rem_in  = rem_r[s-1];
      assign quot_in = quot_r[s-1];
    end

    // Quotient digits of this stage, two at a time where two remain. The
    // second digit is tried for both values of the first, so the stage holds
    // one subtraction and two selections rather than two subtractions in a row.
    always_comb begin
      rem_nxt     = rem_in;
      quot_nxt    = quot_in;
      shifted     = '0;
      difference  = '0;
      twice       = '0;
      four_times  = '0;
      first       = '0;
      second_low  = '0;
      second_high = '0;
      for (int k = 0; k < ITER_PER_STAGE; k++) begin
        if ((k % 2 == 0) && (k + 1 < ITER_PER_STAGE) && (s * ITER_PER_STAGE + k + 1 < OUT_W)) begin
          twice       = WIDE_W'({rem_nxt, 1'b0});
          four_times  = WIDE_W'({rem_nxt, 2'b00});
          first       = twice - WIDE_W'(mant_in);
          second_low  = four_times - WIDE_W'(mant_in);
          second_high = four_times - WIDE_W'({mant_in, 1'b0}) - WIDE_W'(mant_in);
          if (!first[WIDE_W-1]) begin
            if (!second_high[WIDE_W-1]) begin
              rem_nxt  = second_high[REM_W-1:0];
              quot_nxt = {quot_nxt[OUT_W-3:0], 2'b11};
            end else begin
              rem_nxt  = REM_W'({first, 1'b0});
              quot_nxt = {quot_nxt[OUT_W-3:0], 2'b10};
            end
          end else if (!second_low[WIDE_W-1]) begin
            rem_nxt  = second_low[REM_W-1:0];
            quot_nxt = {quot_nxt[OUT_W-3:0], 2'b01};
          end else begin
            rem_nxt  = four_times[REM_W-1:0];
            quot_nxt = {quot_nxt[OUT_W-3:0], 2'b00};
          end
        end else if (((k % 2 == 1) && (ITER_PER_STAGE > 1)) || (s * ITER_PER_STAGE + k >= OUT_W)) begin
          // The second digit of a pair was taken with the first
        end else begin
          shifted = {rem_nxt[REM_W-2:0], 1'b0};

          // The borrow of the one subtraction decides the digit
          difference = {1'b0, shifted} - {2'b0, mant_in};
          if (!difference[REM_W]) begin
            rem_nxt  = difference[REM_W-1:0];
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

  assign o_recip    = quot_r[STAGES-1];
  assign o_mant_tap = mant_r[TAP];

  if (TAP >= STAGES) begin : g_bad_tap
    $error("rdg_recip: TAP must be below the stage count");
  end

endmodule
