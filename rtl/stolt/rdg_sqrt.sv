// =============================================================================
// rdg_sqrt.sv : pipelined integer square root, digit by digit
// =============================================================================

module rdg_sqrt #(
    parameter  int IN_W           = 50,
    parameter  int ITER_PER_STAGE = 1,
    localparam int OUT_W          = IN_W / 2,
    localparam int STAGES         = (OUT_W + ITER_PER_STAGE - 1) / ITER_PER_STAGE
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic [ IN_W-1:0] i_radicand,
    output logic [OUT_W-1:0] o_root
);

  localparam int REM_W = OUT_W + 3;
  localparam int WIDE_W = REM_W + 3;

  logic [ IN_W-1:0] rad_r [STAGES];
  logic [REM_W-1:0] rem_r [STAGES];
  logic [OUT_W-1:0] root_r[STAGES];

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    logic [ IN_W-1:0] rad_in;
    logic [REM_W-1:0] rem_in;
    logic [OUT_W-1:0] root_in;
    logic [ IN_W-1:0] rad_nxt;
    logic [REM_W-1:0] rem_nxt;
    logic [OUT_W-1:0] root_nxt;
    logic [REM_W-1:0] shifted;
    logic [REM_W-1:0] trial;
    logic [  REM_W:0] difference;
    logic [REM_W-1:0] trial_low;
    logic [REM_W-1:0] trial_high;
    logic [WIDE_W-1:0] shifted_twice;
    logic [WIDE_W-1:0] first;
    logic [WIDE_W-1:0] second_low;
    logic [WIDE_W-1:0] second_high;

    // The remainder is at most twice the root found so far, so it has one bit
    // more than the root. The mask lets synthesis drop the register bits
    // above, which are always 0.
    localparam int DIGITS = ((s + 1) * ITER_PER_STAGE < OUT_W) ? (s + 1) * ITER_PER_STAGE : OUT_W;
    localparam logic [REM_W-1:0] REM_MASK = REM_W'((64'(1) << (DIGITS + 1)) - 1);

    if (s == 0) begin : g_first
      assign rad_in  = i_radicand;
      assign rem_in  = '0;
      assign root_in = '0;
    end else begin : g_next
      assign rad_in  = rad_r[s-1];
      assign rem_in  = rem_r[s-1];
      assign root_in = root_r[s-1];
    end

    // Digit steps of this stage, two at a time where two remain. The second
    // digit is tried for both values of the first. After a first digit of 1
    // its remainder is the shifted pair less four times the first trial, so
    // all three differences start from the same operands.
    always_comb begin
      rad_nxt       = rad_in;
      rem_nxt       = rem_in;
      root_nxt      = root_in;
      shifted       = '0;
      trial         = '0;
      difference    = '0;
      trial_low     = '0;
      trial_high    = '0;
      shifted_twice = '0;
      first         = '0;
      second_low    = '0;
      second_high   = '0;
      for (int k = 0; k < ITER_PER_STAGE; k++) begin
        if ((k % 2 == 0) && (k + 1 < ITER_PER_STAGE) && (s * ITER_PER_STAGE + k + 1 < OUT_W)) begin
          shifted       = {rem_nxt[REM_W-3:0], rad_nxt[IN_W-1-:2]};
          trial         = {1'b0, root_nxt, 2'b01};
          trial_low     = {1'b0, root_nxt[OUT_W-2:0], 1'b0, 2'b01};
          trial_high    = {1'b0, root_nxt[OUT_W-2:0], 1'b1, 2'b01};
          shifted_twice = {1'b0, shifted, rad_nxt[IN_W-3-:2]};
          first         = WIDE_W'(shifted) - WIDE_W'(trial);
          second_low    = shifted_twice - WIDE_W'(trial_low);
          second_high   = shifted_twice - WIDE_W'({trial, 2'b00}) - WIDE_W'(trial_high);
          rad_nxt       = rad_nxt << 4;
          if (!first[WIDE_W-1]) begin
            if (!second_high[WIDE_W-1]) begin
              rem_nxt  = second_high[REM_W-1:0];
              root_nxt = {root_nxt[OUT_W-3:0], 2'b11};
            end else begin
              rem_nxt  = {first[REM_W-3:0], shifted_twice[1:0]};
              root_nxt = {root_nxt[OUT_W-3:0], 2'b10};
            end
          end else if (!second_low[WIDE_W-1]) begin
            rem_nxt  = second_low[REM_W-1:0];
            root_nxt = {root_nxt[OUT_W-3:0], 2'b01};
          end else begin
            rem_nxt  = shifted_twice[REM_W-1:0];
            root_nxt = {root_nxt[OUT_W-3:0], 2'b00};
          end
        end else if (((k % 2 == 1) && (ITER_PER_STAGE > 1)) || (s * ITER_PER_STAGE + k >= OUT_W)) begin
          // The second digit of a pair was taken with the first
        end else begin
          shifted = {rem_nxt[REM_W-3:0], rad_nxt[IN_W-1-:2]};
          trial = {1'b0, root_nxt, 2'b01};
          rad_nxt = rad_nxt << 2;

          // The borrow of the one subtraction decides the digit
          difference = {1'b0, shifted} - {1'b0, trial};
          if (!difference[REM_W]) begin
            rem_nxt  = difference[REM_W-1:0];
            root_nxt = {root_nxt[OUT_W-2:0], 1'b1};
          end else begin
            rem_nxt  = shifted;
            root_nxt = {root_nxt[OUT_W-2:0], 1'b0};
          end
        end
      end
      rem_nxt = rem_nxt & REM_MASK;
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        rad_r[s]  <= rad_nxt;
        rem_r[s]  <= rem_nxt;
        root_r[s] <= root_nxt;
      end
    end
  end

  assign o_root = root_r[STAGES-1];

endmodule
