// =============================================================================
// rdg_apb_checker.sv : APB4 completer protocol assertions
// =============================================================================

module rdg_apb_checker
  import rdg_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_psel,
    input logic                    i_penable,
    input logic                    i_pwrite,
    input logic [  APB_ADDR_W-1:0] i_paddr,
    input logic [  APB_DATA_W-1:0] i_pwdata,
    input logic [APB_DATA_W/8-1:0] i_pstrb,
    input logic                    i_pready,
    input logic                    i_pslverr
);

  // Requester side
  a_setup_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $rose(i_psel) |-> !i_penable)
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("APB: PENABLE in the first cycle of PSEL");
  end
  a_access_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_psel && !i_penable |=> i_psel && i_penable)
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("APB: setup phase not followed by access phase");
  end
  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_psel && i_penable && !i_pready
                   |=> $stable({i_pwrite, i_paddr, i_pwdata, i_pstrb}))
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("APB: request changed during wait");
  end

  // Completer side
  a_no_wait_states :
  assert property (@(posedge i_clk) i_rst_n && $past(i_rst_n) && i_psel && i_penable |-> i_pready)
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("APB: PREADY low in an access phase outside reset");
  end
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_pready)
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("APB: PREADY high while in reset");
  end

  // Cover points
  c_access_at_release : cover property (@(posedge i_clk) $rose(i_rst_n) && i_psel && i_penable);
  c_slave_error : cover property (@(posedge i_clk) i_psel && i_penable && i_pready && i_pslverr);
  c_setup_at_release : cover property (@(posedge i_clk) $rose(i_rst_n) && i_psel && !i_penable);

endmodule
