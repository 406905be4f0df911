// =============================================================================
// rdg_apb_drv.svh : APB4 requester driver
// =============================================================================

class rdg_apb_drv;

  localparam int READY_TIMEOUT = 64;

  virtual rdg_apb_if vif;
  int unsigned       idle_max = 2;
  int                errors;
  int                accesses;

  function new(virtual rdg_apb_if bus);
    vif = bus;
  endfunction

  function void drive_idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endfunction

  // ---------------------------------------------------------------------------
  // One transfer
  // ---------------------------------------------------------------------------
  // Called right after a clock edge. The setup phase is driven in the cycle
  // that follows the call, so a caller that waits for the edge that releases
  // reset gets its setup phase in the first cycle out of reset.
  task transfer(bit write, bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] wdata,
                bit [APB_DATA_W/8-1:0] strb, output bit [APB_DATA_W-1:0] rdata,
                output bit slverr);
    int waited = 0;
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= write ? wdata : APB_DATA_W'($urandom);
    vif.pstrb   <= write ? strb : '0;
    vif.pprot   <= 3'($urandom);
    @(posedge vif.i_clk);
    vif.penable <= 1'b1;
    do begin
      @(posedge vif.i_clk);
      waited++;
      if (waited > READY_TIMEOUT) begin
        errors++;
        $error("APB: no PREADY for %0d cycles at %h", READY_TIMEOUT, addr);
        break;
      end
    end while (!(vif.pready && vif.i_rst_n));
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    accesses++;
    drive_idle();
    repeat ($urandom_range(idle_max, 0)) @(posedge vif.i_clk);
  endtask

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task write(bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] data,
             bit [APB_DATA_W/8-1:0] strb = '1, bit exp_err = 1'b0);
    // PRDATA of a write is not defined
    /* verilator lint_off UNUSEDSIGNAL */
    bit [APB_DATA_W-1:0] rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    bit                  slverr;
    transfer(1'b1, addr, data, strb, rdata, slverr);
    if (slverr != exp_err) begin
      errors++;
      $error("APB write %h: PSLVERR %0b, expected %0b", addr, slverr, exp_err);
    end
  endtask

  task read(bit [APB_ADDR_W-1:0] addr, output bit [APB_DATA_W-1:0] data, input bit exp_err = 1'b0);
    bit slverr;
    transfer(1'b0, addr, '0, '0, data, slverr);
    if (slverr != exp_err) begin
      errors++;
      $error("APB read %h: PSLVERR %0b, expected %0b", addr, slverr, exp_err);
    end
  endtask

  task read_check(bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] expected,
                  bit [APB_DATA_W-1:0] mask = '1, bit exp_err = 1'b0, string name = "");
    bit [APB_DATA_W-1:0] data;
    read(addr, data, exp_err);
    if ((data & mask) != (expected & mask)) begin
      errors++;
      $error("APB read %s (%h): %h, expected %h under mask %h", name, addr, data, expected, mask);
    end
  endtask

endclass
