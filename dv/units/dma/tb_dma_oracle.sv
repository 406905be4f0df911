// =============================================================================
// tb_dma_oracle.sv : random runs of the corner-turn and reorder proofs
// =============================================================================

`timescale 1ns / 1ps

module tb_dma_oracle
  import rdg_pkg::*;
  import rdg_dma_pkg::*;
;

  localparam int RUNS = 30;
  localparam int RUN_CYCLES = 1500;
  localparam int NUM_CT = 4;

  logic clk;
  logic rst_n;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Random controls, drawn at the falling edge
  // ---------------------------------------------------------------------------
  logic    [NUM_CT-1:0] in_valid;
  logic    [NUM_CT-1:0] out_ready;
  logic                 transpose;
  logic                 pick;
  int                   pick_at;
  int                   run_cycle;
  logic    [       3:0] oracle_row;
  logic    [       3:0] oracle_col;
  cplx16_t              oracle_elem;
  logic    [      31:0] noise            [8];
  logic                 alloc_req;
  logic                 r_go;
  logic    [       2:0] r_pick;
  logic                 drain_req;
  logic                 rob_pick;
  int                   rob_pick_at;
  logic    [       3:0] oracle_beat;
  logic    [     255:0] oracle_beat_data;
  logic    [     255:0] beat_noise;

  always @(negedge clk) begin
    for (int i = 0; i < NUM_CT; i++) begin
      in_valid[i]  <= ($urandom_range(99, 0) < 70);
      out_ready[i] <= ($urandom_range(99, 0) < 70);
    end
    for (int i = 0; i < 8; i++) begin
      noise[i] <= $urandom() | 32'h1;
    end
    alloc_req <= ($urandom_range(99, 0) < 60);
    r_go <= ($urandom_range(99, 0) < 80);
    r_pick <= 3'($urandom_range(RD_DMA_IDS - 1, 0));
    drain_req <= ($urandom_range(99, 0) < 70);
    beat_noise <= {
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom() | 32'h1
    };
    for (int w = 1; w < 8; w++) begin
      beat_noise[w*32] <= 1'b1;
    end
    pick     <= rst_n && (run_cycle >= pick_at);
    rob_pick <= rst_n && (run_cycle >= rob_pick_at);
    if (!rst_n) begin
      transpose <= 1'($urandom());
      pick_at <= $urandom_range(200, 0);
      rob_pick_at <= $urandom_range(200, 0);
      oracle_row <= 4'($urandom());
      oracle_col <= 4'($urandom());
      oracle_elem <= $urandom();
      oracle_beat <= 4'($urandom());
      oracle_beat_data <= {
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Corner turns: read and write use, four and two lanes
  // ---------------------------------------------------------------------------
  logic    [NUM_CT-1:0] oracle_out;
  int                   oracle_count [NUM_CT];

  cplx16_t [       7:0] rows_data_4;
  cplx16_t [       3:0] lanes_data_4;
  cplx16_t [       7:0] rows_data_2;
  cplx16_t [       1:0] lanes_data_2;
  logic    [       7:0] rows_hit_4;
  logic    [       3:0] lanes_hit_4;
  logic    [       7:0] rows_hit_2;
  logic    [       1:0] lanes_hit_2;

  always_comb begin
    for (int e = 0; e < 8; e++) begin
      rows_data_4[e] = rows_hit_4[e] ? oracle_elem : oracle_elem ^ noise[e];
      rows_data_2[e] = rows_hit_2[e] ? oracle_elem : oracle_elem ^ noise[e];
    end
    for (int e = 0; e < 4; e++) begin
      lanes_data_4[e] = lanes_hit_4[e] ? oracle_elem : oracle_elem ^ noise[e];
    end
    for (int e = 0; e < 2; e++) begin
      lanes_data_2[e] = lanes_hit_2[e] ? oracle_elem : oracle_elem ^ noise[e];
    end
  end

  rdg_corner_turn_fv #(
      .NUM_LANES(4),
      .LANES_IN (1'b0)
  ) u_ct_rd_4 (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_in_valid   (in_valid[0]),
      .i_in_data    (rows_data_4),
      .i_out_ready  (out_ready[0]),
      .i_transpose  (transpose),
      .i_flush      (1'b0),
      .i_pick       (pick),
      .i_oracle_row (oracle_row),
      .i_oracle_col (oracle_col),
      .i_oracle_data(oracle_elem),
      .o_in_hit     (rows_hit_4),
      .o_oracle_out (oracle_out[0])
  );

  rdg_corner_turn_fv #(
      .NUM_LANES(4),
      .LANES_IN (1'b1)
  ) u_ct_wr_4 (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_in_valid   (in_valid[1]),
      .i_in_data    (lanes_data_4),
      .i_out_ready  (out_ready[1]),
      .i_transpose  (transpose),
      .i_flush      (1'b0),
      .i_pick       (pick),
      .i_oracle_row (oracle_row),
      .i_oracle_col (oracle_col),
      .i_oracle_data(oracle_elem),
      .o_in_hit     (lanes_hit_4),
      .o_oracle_out (oracle_out[1])
  );

  rdg_corner_turn_fv #(
      .NUM_LANES(2),
      .LANES_IN (1'b0)
  ) u_ct_rd_2 (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_in_valid   (in_valid[2]),
      .i_in_data    (rows_data_2),
      .i_out_ready  (out_ready[2]),
      .i_transpose  (transpose),
      .i_flush      (1'b0),
      .i_pick       (pick),
      .i_oracle_row (oracle_row),
      .i_oracle_col (oracle_col),
      .i_oracle_data(oracle_elem),
      .o_in_hit     (rows_hit_2),
      .o_oracle_out (oracle_out[2])
  );

  rdg_corner_turn_fv #(
      .NUM_LANES(2),
      .LANES_IN (1'b1)
  ) u_ct_wr_2 (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_in_valid   (in_valid[3]),
      .i_in_data    (lanes_data_2),
      .i_out_ready  (out_ready[3]),
      .i_transpose  (transpose),
      .i_flush      (1'b0),
      .i_pick       (pick),
      .i_oracle_row (oracle_row),
      .i_oracle_col (oracle_col),
      .i_oracle_data(oracle_elem),
      .o_in_hit     (lanes_hit_2),
      .o_oracle_out (oracle_out[3])
  );

  // ---------------------------------------------------------------------------
  // Reorder buffer
  // ---------------------------------------------------------------------------
  logic         r_hit;
  logic         rob_oracle_out;
  int           rob_oracle_count;
  logic [255:0] r_data;

  assign r_data = r_hit ? oracle_beat_data : oracle_beat_data ^ beat_noise;

  rdg_dma_rob_fv u_rob (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_alloc_req   (alloc_req),
      .i_pick        (rob_pick),
      .i_discard     (1'b0),
      .i_r_go        (r_go),
      .i_r_pick      (r_pick),
      .i_r_data      (r_data),
      .i_r_resp      (AXI_RESP_OKAY),
      .i_drain_req   (drain_req),
      .i_oracle_beat (oracle_beat),
      .i_oracle_data (oracle_beat_data),
      .o_r_hit       (r_hit),
      .o_oracle_out  (rob_oracle_out)
  );

  // Second reorder buffer with discards and error responses
  // The discard rises at random and falls only after a cycle with the buffer
  // empty, as the read side drives it. A dropped or failed oracle burst is
  // never delivered, so this copy may deliver the oracle once or not at all.
  logic         drop_discard;
  logic [  1:0] drop_resp;
  logic         drop_r_hit;
  logic         drop_oracle_out;
  int           drop_oracle_count;
  int           drop_delivered;
  int           drop_discards;
  int           drop_reports;
  logic [255:0] drop_r_data;

  assign drop_r_data = drop_r_hit ? oracle_beat_data : oracle_beat_data ^ beat_noise;

  always @(negedge clk) begin
    if (!rst_n) begin
      drop_discard <= 1'b0;
    end else if (!drop_discard) begin
      drop_discard <= ($urandom_range(999, 0) < 4);
    end else if (u_rob_drop.empty_r) begin
      drop_discard <= ($urandom_range(99, 0) < 80);
    end
    case ($urandom_range(399, 0))
      0:       drop_resp <= AXI_RESP_SLVERR;
      1:       drop_resp <= AXI_RESP_DECERR;
      default: drop_resp <= AXI_RESP_OKAY;
    endcase
  end

  rdg_dma_rob_fv u_rob_drop (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_alloc_req   (alloc_req),
      .i_pick        (rob_pick),
      .i_discard     (drop_discard),
      .i_r_go        (r_go),
      .i_r_pick      (r_pick),
      .i_r_data      (drop_r_data),
      .i_r_resp      (drop_resp),
      .i_drain_req   (drain_req),
      .i_oracle_beat (oracle_beat),
      .i_oracle_data (oracle_beat_data),
      .o_r_hit       (drop_r_hit),
      .o_oracle_out  (drop_oracle_out)
  );

  // ---------------------------------------------------------------------------
  // Runs, each with a new oracle
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    run_cycle <= rst_n ? run_cycle + 1 : 0;
    if (rst_n) begin
      for (int i = 0; i < NUM_CT; i++) begin
        if (oracle_out[i]) oracle_count[i]++;
      end
      if (rob_oracle_out) rob_oracle_count++;
      if (drop_oracle_out) drop_oracle_count++;
      if (drop_discard && !u_rob_drop.discard_r) drop_discards++;
      if (u_rob_drop.err) drop_reports++;
    end
  end

  initial begin
    errors         = 0;
    drop_delivered = 0;
    drop_discards  = 0;
    drop_reports   = 0;
    rst_n          = 1'b0;
    for (int run = 0; run < RUNS; run++) begin
      rst_n = 1'b0;
      foreach (oracle_count[i]) oracle_count[i] = 0;
      rob_oracle_count = 0;
      drop_oracle_count = 0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      repeat (RUN_CYCLES) @(negedge clk);
      for (int i = 0; i < NUM_CT; i++) begin
        if (oracle_count[i] != 1) begin
          errors++;
          $error("run %0d: corner turn %0d delivered the oracle %0d times", run, i,
                 oracle_count[i]);
        end
      end
      if (rob_oracle_count != 1) begin
        errors++;
        $error("run %0d: reorder buffer delivered the oracle %0d times", run, rob_oracle_count);
      end
      if (drop_oracle_count > 1) begin
        errors++;
        $error("run %0d: reorder buffer with discards delivered the oracle %0d times", run,
               drop_oracle_count);
      end
      drop_delivered += drop_oracle_count;
    end
    $display("reorder buffer with discards: oracle in %0d of %0d runs, %0d discards, %0d errors",
             drop_delivered, RUNS, drop_discards, drop_reports);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (RUNS * (RUN_CYCLES + 10)) @(posedge clk);
    $display("TEST FAILED: cycle watchdog");
    $fatal(1, "cycle watchdog");
  end

endmodule
