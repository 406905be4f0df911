// =============================================================================
// tb_health_pairing.sv : pairing of a job with a marked record
// =============================================================================

module tb_health_pairing #(
    parameter bit STANDALONE = 1'b1
);

  import rdg_pkg::*;

  bit   done = 1'b0;
  bit   passed = 1'b0;
  int   errors;

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design with a one-slot table
  // ---------------------------------------------------------------------------
  logic                         start;
  logic         [ACQ_NUM_W-1:0] acq_num;
  logic         [   NUM_CH-1:0] ch_mask;
  logic                         busy;
  logic                         pair_done;
  status_code_e                 code;
  logic         [   SLOT_W-1:0] slot;
  logic         [   NUM_CH-1:0] flagged;
  slot_entry_t                  slots        [MAX_SLOTS];
  logic         [     SLOT_W:0] used;
  logic                         release_slot;
  logic                         stale;

  rdg_pairing dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (start),
      .i_cancel    (1'b0),
      .i_acq_num   (acq_num),
      .i_rec_len   (LEN_W'(256)),
      .i_ch_mask   (ch_mask),
      .o_busy      (busy),
      .o_done      (pair_done),
      .o_code      (code),
      .o_slot      (slot),
      .o_flagged   (flagged),
      .i_slots     (slots),
      .i_oldest    ('0),
      .i_used_count(used),
      .i_next_num  (acq_num + ACQ_NUM_W'(1)),
      .o_release   (release_slot),
      .o_stale     (stale)
  );

  // ---------------------------------------------------------------------------
  // One pairing
  // ---------------------------------------------------------------------------
  task automatic pair(string what, bit unusable, logic [NUM_CH-1:0] marks, logic [NUM_CH-1:0] mask,
                      status_code_e expected);
    bit released;
    @(negedge clk);
    for (int s = 0; s < MAX_SLOTS; s++) slots[s] = '0;
    slots[0].state    = SLOT_FILLED;
    slots[0].acq_num  = 16'd77;
    slots[0].rec_len  = LEN_W'(256);
    slots[0].unusable = unusable;
    slots[0].flagged  = marks;
    used              = 1;
    acq_num           = 16'd77;
    ch_mask           = mask;
    start             = 1'b1;
    @(negedge clk);
    start    = 1'b0;
    released = 1'b0;
    while (!pair_done) begin
      @(posedge clk);
      released |= release_slot;
      #1;
    end
    if (code != expected || released != (expected != ST_DONE) ||
        (expected == ST_DONE && flagged != marks)) begin
      $error("%s: code %s released %0b flagged %h, expected %s released %0b flagged %h", what,
             code.name(), released, flagged, expected.name(), expected != ST_DONE, marks);
      errors++;
    end
    repeat (3) @(negedge clk);
  endtask

  initial begin
    logic [NUM_CH-1:0] marks;
    errors = 0;
    start  = 1'b0;
    used   = '0;
    for (int s = 0; s < MAX_SLOTS; s++) slots[s] = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    pair("clean record", 1'b0, '0, '1, ST_DONE);
    marks = 64'h0000_0000_0000_0c05;
    pair("marked channels", 1'b0, marks, '1, ST_DONE);
    pair("unusable record", 1'b1, {33{1'b1}}, '1, ST_ERR_UNUSABLE);
    pair("two good channels left", 1'b0, 64'hFFFF_FFFF_FFFF_FFF0, 64'hFFFF_FFFF_FFFF_FF03, ST_DONE);
    pair("one good channel left", 1'b0, 64'hFFFF_FFFF_FFFF_FFF0, 64'hFFFF_FFFF_FFFF_FF01,
         ST_ERR_UNUSABLE);
    pair("no good channel left", 1'b0, 64'h0000_0000_0000_0300, 64'h0000_0000_0000_0300,
         ST_ERR_UNUSABLE);

    passed = (errors == 0);
    done   = 1'b1;
    if (STANDALONE) begin
      if (passed) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", errors);
      $finish;
    end
  end

  initial begin
    #1_000_000;
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule
