// =============================================================================
// rdg_job_mul.sv : digit-serial multiplier of the job constants
// =============================================================================

module rdg_job_mul #(
    parameter  int MUL_A_W = 48,
    parameter  int MUL_B_W = 28,
    localparam int PROD_W  = MUL_A_W + MUL_B_W,
    localparam int SHIFT_W = 7
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Step control
    input  logic                      i_issue,
    input  logic                      i_first,
    input  logic                      i_digit_valid,
    input  logic        [        1:0] i_digit_index,
    // Operands
    input  logic signed [MUL_A_W-1:0] i_mul_a,
    input  logic signed [MUL_B_W-1:0] i_mul_b,
    input  logic        [SHIFT_W-1:0] i_shift,
    // Result
    output logic signed [ PROD_W-1:0] o_result
);

  localparam int DIGIT_W = 7;
  localparam int QUARTER_A_W = MUL_A_W / 4;
  localparam int CHUNKS = 4;
  localparam int CHUNK_W = PROD_W / CHUNKS;

  typedef logic signed [MUL_A_W-1:0] wide_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  typedef struct packed {
    logic [PROD_W-1:0] sum;
    logic [PROD_W-1:0] carry;
  } save_t;

  function automatic save_t compress(input logic [PROD_W-1:0] a, input logic [PROD_W-1:0] b,
                                     input logic [PROD_W-1:0] c);
    save_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Operands and digits
  // ---------------------------------------------------------------------------
  // The multiplier takes b in four 7-bit digits, most significant first, one
  // partial product per cycle, and the sum shifts by one digit per step. Each
  // 48 x 8 product is split into four 12 x 8 quarters that are registered
  // before they are compressed, so the multiply spans two stages.
  // The quarters, the partial product and the sum stay in carry-save form.
  // The sum is resolved over two cycles in four chunks, because a 76-bit
  // carry chain does not fit one cycle. Each chunk is summed with and
  // without a carry in the first cycle, and in the second the carries select
  // between the two from the lowest chunk up.
  wide_t                                 mul_a_r;
  logic signed [            MUL_B_W-1:0] mul_b_r;
  logic        [            SHIFT_W-1:0] shift_r;
  logic signed [              DIGIT_W:0] digit;
  logic signed [              DIGIT_W:0] digit_r;
  logic                                  digit_valid_r;
  logic signed [QUARTER_A_W+DIGIT_W+1:0] prod_r        [     4];
  logic                                  prod_valid_r;
  save_t                                 part;
  save_t                                 part_r;
  save_t                                 acc;
  logic                                  part_valid_r;
  logic        [             PROD_W-1:0] acc_sum_r;
  logic        [             PROD_W-1:0] acc_carry_r;
  logic        [             PROD_W-1:0] quarter       [     4];
  logic        [              CHUNK_W:0] chunk_r       [CHUNKS];
  logic        [              CHUNK_W:0] chunk_inc_r   [CHUNKS];
  logic        [             CHUNKS-1:0] chunk_carry;
  logic        [             PROD_W-1:0] joined;
  prod_t                                 acc_r;
  prod_t                                 result_r;

  always_comb begin
    unique case (i_digit_index)
      2'd0: digit = (DIGIT_W + 1)'($signed(mul_b_r[MUL_B_W-1-:DIGIT_W]));
      2'd1: digit = $signed({1'b0, mul_b_r[2*DIGIT_W+:DIGIT_W]});
      2'd2: digit = $signed({1'b0, mul_b_r[DIGIT_W+:DIGIT_W]});
      default: digit = $signed({1'b0, mul_b_r[0+:DIGIT_W]});
    endcase
  end

  // The a operand is first multiplied two cycles after the issue, so it is
  // loaded one cycle late, which leaves the issue cycle to finish the Horner
  // difference of the step before
  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      mul_b_r <= i_mul_b;
      shift_r <= i_shift;
    end
    if (i_first) begin
      mul_a_r <= i_mul_a;
    end
  end

  // ---------------------------------------------------------------------------
  // Partial products and sum
  // ---------------------------------------------------------------------------
  always_comb begin
    save_t first;
    for (int q = 0; q < 4; q++) begin
      quarter[q] = PROD_W'(prod_r[q]) << (q * QUARTER_A_W);
    end
    first = compress(quarter[0], quarter[1], quarter[2]);
    part  = compress(first.sum, first.carry, quarter[3]);
    first = compress(acc_sum_r << DIGIT_W, acc_carry_r << DIGIT_W, part_r.sum);
    acc   = compress(first.sum, first.carry, part_r.carry);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      digit_valid_r <= 1'b0;
      prod_valid_r  <= 1'b0;
      part_valid_r  <= 1'b0;
    end else begin
      digit_valid_r <= i_digit_valid;
      prod_valid_r  <= digit_valid_r;
      part_valid_r  <= prod_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    digit_r <= digit;
    for (int q = 0; q < 3; q++) begin
      prod_r[q] <= $signed({1'b0, mul_a_r[q*QUARTER_A_W+:QUARTER_A_W]}) * digit_r;
    end
    prod_r[3] <= $signed(mul_a_r[MUL_A_W-1-:QUARTER_A_W]) * digit_r;
    part_r <= part;
    if (i_issue) begin
      acc_sum_r   <= '0;
      acc_carry_r <= '0;
    end else if (part_valid_r) begin
      acc_sum_r   <= acc.sum;
      acc_carry_r <= acc.carry;
    end
    for (int k = 0; k < CHUNKS; k++) begin
      chunk_r[k] <= (CHUNK_W + 1)'(acc_sum_r[k*CHUNK_W+:CHUNK_W]) +
                    (CHUNK_W + 1)'(acc_carry_r[k*CHUNK_W+:CHUNK_W]);
      chunk_inc_r[k] <= (CHUNK_W + 1)'(acc_sum_r[k*CHUNK_W+:CHUNK_W]) +
                        (CHUNK_W + 1)'(acc_carry_r[k*CHUNK_W+:CHUNK_W]) + (CHUNK_W + 1)'(1);
    end
    acc_r    <= prod_t'(joined);
    result_r <= acc_r >>> shift_r;
  end

  // Carry into each chunk and the chunk sum it selects
  always_comb begin
    logic carry;
    carry = 1'b0;
    for (int k = 0; k < CHUNKS; k++) begin
      chunk_carry[k] = carry;
      carry = carry ? chunk_inc_r[k][CHUNK_W] : chunk_r[k][CHUNK_W];
    end
  end

  always_comb begin
    for (int k = 0; k < CHUNKS; k++) begin
      joined[k*CHUNK_W+:CHUNK_W] = chunk_carry[k] ? chunk_inc_r[k][CHUNK_W-1:0] :
                                                    chunk_r[k][CHUNK_W-1:0];
    end
  end

  assign o_result = result_r;

  if (PROD_W % CHUNKS != 0) begin : g_bad_chunks
    $error("rdg_job_mul: the product width must split into whole chunks");
  end

`ifndef SYNTHESIS
  a_first_digit_loads_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_digit_valid && (i_digit_index == 2'd0)) |-> i_first);

  a_issue_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> !i_first && !i_digit_valid);
`endif

endmodule
