// =============================================================================
// rdg_divide.sv : pipelined saturating quotient, digit by digit
// =============================================================================

module rdg_divide #(
    parameter  int NUM_W          = 47,
    parameter  int DEN_W          = 46,
    parameter  int Q_W            = 25,
    parameter  int PRE            = 20,
    parameter  int ITER_PER_STAGE = 1,
    localparam int STAGES         = (Q_W + ITER_PER_STAGE - 1) / ITER_PER_STAGE
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic [NUM_W-1:0] i_num,
    input  logic [DEN_W-1:0] i_den,
    // Forces the saturated quotient, for a divisor that is not positive
    input  logic             i_force,
    // floor(i_num 2^PRE / i_den), or all ones where that reaches 2^Q_W
    output logic [  Q_W-1:0] o_quot
);

  // The dividend bits below the first remainder enter one per digit, and the
  // PRE zeros of the scale follow them
  localparam int LOW_W = Q_W - PRE;
  localparam int REM_W = DEN_W + 1;
  localparam int SEG_W = 12;
  localparam int SEGS  = (REM_W + SEG_W) / SEG_W;
  localparam int PAD_W = SEGS * SEG_W;

  // Trial subtraction in carry-select segments. A plain 47-bit subtract
  // followed by the restore multiplexer was built as one ripple chain and
  // missed the clock by 4.5 ns, so each segment forms both borrow-in results
  // and the segment borrows only select them. At least one zero bit pads the
  // operands, so the top bit of the padded difference is the borrow.
  function automatic logic [REM_W:0] trial_sub(input logic [REM_W-1:0] minuend,
                                               input logic [REM_W-1:0] subtrahend);
    logic [PAD_W-1:0] left;
    logic [PAD_W-1:0] right;
    logic [PAD_W-1:0] diff;
    logic [  SEG_W:0] diff_0;
    logic [  SEG_W:0] diff_1;
    logic             borrow;
    left   = PAD_W'(minuend);
    right  = PAD_W'(subtrahend);
    diff   = '0;
    borrow = 1'b0;
    for (int g = 0; g < SEGS; g++) begin
      diff_0 = {1'b0, left[g*SEG_W+:SEG_W]} - {1'b0, right[g*SEG_W+:SEG_W]};
      diff_1 = {1'b0, left[g*SEG_W+:SEG_W]} - {1'b0, right[g*SEG_W+:SEG_W]} - (SEG_W + 1)'(1);
      diff[g*SEG_W+:SEG_W] = borrow ? diff_1[SEG_W-1:0] : diff_0[SEG_W-1:0];
      borrow = borrow ? diff_1[SEG_W] : diff_0[SEG_W];
    end
    return diff[REM_W:0];
  endfunction

  logic [DEN_W-1:0] den_r [STAGES];
  logic [DEN_W-1:0] rem_r [STAGES];
  logic [  Q_W-1:0] quot_r[STAGES];
  logic [LOW_W-1:0] low_r [STAGES];
  logic             sat_r [STAGES];

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    logic [DEN_W-1:0] den_in;
    logic [DEN_W-1:0] rem_in;
    logic [  Q_W-1:0] quot_in;
    logic [LOW_W-1:0] low_in;
    logic             sat_in;
    logic [DEN_W-1:0] rem_nxt;
    logic [  Q_W-1:0] quot_nxt;
    logic [LOW_W-1:0] low_nxt;
    logic [REM_W-1:0] shifted;
    logic [  REM_W:0] trial;

    // The quotient reaches 2^Q_W exactly when the first remainder is not
    // below the divisor, which is checked beside the first digit
    if (s == 0) begin : g_first
      logic [REM_W:0] first_trial;

      assign first_trial = trial_sub(REM_W'(i_num >> LOW_W), {1'b0, i_den});
      assign den_in  = i_den;
      assign rem_in  = DEN_W'(i_num >> LOW_W);
      assign quot_in = '0;
      assign low_in  = i_num[LOW_W-1:0];
      assign sat_in  = i_force || !first_trial[REM_W];
    end else begin : g_next
      assign den_in  = den_r[s-1];
      assign rem_in  = rem_r[s-1];
      assign quot_in = quot_r[s-1];
      assign low_in  = low_r[s-1];
      assign sat_in  = sat_r[s-1];
    end

    // Quotient digits of this stage
    always_comb begin
      rem_nxt  = rem_in;
      quot_nxt = quot_in;
      low_nxt  = low_in;
      shifted  = '0;
      trial    = '0;
      for (int k = 0; k < ITER_PER_STAGE; k++) begin
        if (s * ITER_PER_STAGE + k < Q_W) begin
          shifted = {rem_nxt, low_nxt[LOW_W-1]};
          low_nxt = low_nxt << 1;
          trial   = trial_sub(shifted, {1'b0, den_in});
          if (!trial[REM_W]) begin
            rem_nxt  = DEN_W'(trial);
            quot_nxt = {quot_nxt[Q_W-2:0], 1'b1};
          end else begin
            rem_nxt  = DEN_W'(shifted);
            quot_nxt = {quot_nxt[Q_W-2:0], 1'b0};
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        den_r[s]  <= den_in;
        rem_r[s]  <= rem_nxt;
        quot_r[s] <= quot_nxt;
        low_r[s]  <= low_nxt;
        sat_r[s]  <= sat_in;
      end
    end
  end

  assign o_quot = sat_r[STAGES-1] ? '1 : quot_r[STAGES-1];

  if (PRE > Q_W || NUM_W - LOW_W > DEN_W) begin : g_bad_widths
    $error("rdg_divide: the first remainder must fit the divisor width");
  end

endmodule
