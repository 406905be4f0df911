// =============================================================================
// rdg_mac.sv : carry-save multiply-add with a pipelined carry chain
// =============================================================================

module rdg_mac #(
    parameter int A_W = 16,
    parameter int B_W = 16,
    parameter int OUT_W = 32,
    parameter int SLICE = 12,
    parameter int CHUNK = 20,
    parameter int PRODUCTS = 1
) (
    input  logic                    i_clk,
    input  logic                    i_en,
    input  logic signed [  A_W-1:0] i_a,
    input  logic signed [  B_W-1:0] i_b,
    // Second product, used when PRODUCTS is 2
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic signed [  A_W-1:0] i_a1,
    input  logic signed [  B_W-1:0] i_b1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed [OUT_W-1:0] i_c,
    output logic signed [OUT_W-1:0] o_sum
);

  localparam int CHUNKS = (OUT_W + CHUNK - 1) / CHUNK;
  localparam int A_SLICES = (A_W + SLICE - 1) / SLICE;
  localparam int B_SLICES = (B_W + SLICE - 1) / SLICE;
  localparam int PER_PRODUCT = A_SLICES * B_SLICES;
  localparam int PARTS = PRODUCTS * PER_PRODUCT;
  localparam int TERMS = PARTS + 1;
  localparam int PART_W = 2 * SLICE + 2;

  // ---------------------------------------------------------------------------
  // Slices and partial products
  // ---------------------------------------------------------------------------
  // Every slice but the top one is unsigned, so each partial product is a
  // small signed product whose carry chain fits the clock.
  logic signed [SLICE:0] a_slice[PRODUCTS][A_SLICES];
  logic signed [SLICE:0] b_slice[PRODUCTS][B_SLICES];
  logic signed [A_W-1:0] a_in[PRODUCTS];
  logic signed [B_W-1:0] b_in[PRODUCTS];
  logic signed [PART_W-1:0] part_r[PARTS];
  logic signed [OUT_W-1:0] addend_r;

  always_comb begin
    a_in[0] = i_a;
    b_in[0] = i_b;
    if (PRODUCTS > 1) begin
      a_in[PRODUCTS-1] = i_a1;
      b_in[PRODUCTS-1] = i_b1;
    end
    for (int p = 0; p < PRODUCTS; p++) begin
      for (int i = 0; i < A_SLICES; i++) begin
        if (i == A_SLICES - 1) begin
          a_slice[p][i] = (SLICE + 1)'(a_in[p] >>> (i * SLICE));
        end else begin
          a_slice[p][i] = $signed({1'b0, a_in[p][i*SLICE+:SLICE]});
        end
      end
      for (int j = 0; j < B_SLICES; j++) begin
        if (j == B_SLICES - 1) begin
          b_slice[p][j] = (SLICE + 1)'(b_in[p] >>> (j * SLICE));
        end else begin
          b_slice[p][j] = $signed({1'b0, b_in[p][j*SLICE+:SLICE]});
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int p = 0; p < PRODUCTS; p++) begin
        for (int i = 0; i < A_SLICES; i++) begin
          for (int j = 0; j < B_SLICES; j++) begin
            part_r[p*PER_PRODUCT+i*B_SLICES+j] <= a_slice[p][i] * b_slice[p][j];
          end
        end
      end
      addend_r <= i_c;
    end
  end

  // ---------------------------------------------------------------------------
  // Carry-save reduction to two vectors
  // ---------------------------------------------------------------------------
  logic [OUT_W-1:0] term   [TERMS];
  logic [OUT_W-1:0] save   [TERMS];
  logic [OUT_W-1:0] sum_r;
  logic [OUT_W-1:0] carry_r;

  always_comb begin
    for (int p = 0; p < PRODUCTS; p++) begin
      for (int i = 0; i < A_SLICES; i++) begin
        for (int j = 0; j < B_SLICES; j++) begin
          term[p*PER_PRODUCT+i*B_SLICES+j] =
              OUT_W'(OUT_W'(part_r[p*PER_PRODUCT+i*B_SLICES+j]) << ((i + j) * SLICE));
        end
      end
    end
    term[PARTS] = addend_r;

    save = term;
    for (int step = 0; step < TERMS - 2; step++) begin
      logic [OUT_W-1:0] s;
      logic [OUT_W-1:0] c;
      s = save[0] ^ save[1] ^ save[2];
      c = ((save[0] & save[1]) | (save[0] & save[2]) | (save[1] & save[2])) << 1;
      for (int t = 0; t < TERMS - 3; t++) begin
        save[t] = save[t+3];
      end
      save[TERMS-3-step] = s;
      save[TERMS-2-step] = c;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      sum_r   <= save[0];
      carry_r <= (TERMS > 1) ? save[1] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Carry chain, one chunk per stage
  // ---------------------------------------------------------------------------
  // The last stage's copies of the operands are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OUT_W-1:0] chain_sum_r  [CHUNKS];
  logic [OUT_W-1:0] chain_carry_r[CHUNKS];
  logic [OUT_W-1:0] chain_out_r  [CHUNKS];
  logic             chain_cin_r  [CHUNKS];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar k = 0; k < CHUNKS; k++) begin : g_chunk
    localparam int LOW = k * CHUNK;
    localparam int WIDTH = (OUT_W - LOW < CHUNK) ? OUT_W - LOW : CHUNK;
    logic [OUT_W-1:0] sum_in;
    logic [OUT_W-1:0] carry_in;
    logic [OUT_W-1:0] out_in;
    logic             cin;
    logic [  WIDTH:0] piece;

    if (k == 0) begin : g_first
      assign sum_in   = sum_r;
      assign carry_in = carry_r;
      assign out_in   = '0;
      assign cin      = 1'b0;
    end else begin : g_next
      assign sum_in   = chain_sum_r[k-1];
      assign carry_in = chain_carry_r[k-1];
      assign out_in   = chain_out_r[k-1];
      assign cin      = chain_cin_r[k-1];
    end

    assign piece = {1'b0, sum_in[LOW+:WIDTH]} + {1'b0, carry_in[LOW+:WIDTH]} + (WIDTH + 1)'(cin);

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        chain_sum_r[k] <= sum_in;
        chain_carry_r[k] <= carry_in;
        chain_out_r[k] <= out_in;
        chain_out_r[k][LOW+:WIDTH] <= piece[WIDTH-1:0];
        chain_cin_r[k] <= piece[WIDTH];
      end
    end
  end

  assign o_sum = chain_out_r[CHUNKS-1];

endmodule
