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

    // Digit steps of this stage
    always_comb begin
      rad_nxt  = rad_in;
      rem_nxt  = rem_in;
      root_nxt = root_in;
      shifted  = '0;
      trial    = '0;
      difference = '0;
      for (int k = 0; k < ITER_PER_STAGE; k++) begin
        if (s * ITER_PER_STAGE + k < OUT_W) begin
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
