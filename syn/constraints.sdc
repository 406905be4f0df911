# =============================================================================
# constraints.sdc : clock and port timing of rdg_top
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period   12.5
set clock_port     i_clk

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# Jitter does not reach a hold check, which is made on one edge. The hold
# uncertainty stands for on-chip variation of the launch and capture branches
# of the tree and for the error of the router's extraction, which no derate
# covers here.
set_clock_uncertainty -setup 0.25 [get_clocks core_clk]
set_clock_uncertainty -hold  0.15 [get_clocks core_clk]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# Every port is registered on the SoC side in the same clock domain. The
# maximum delays leave the block 60% of the period at its inputs and 60% at
# its outputs; the minimum delays stand for a short hold path in the SoC.
set input_max      [expr {0.40 * $clock_period}]
set input_min      0.20
set output_max     [expr {0.40 * $clock_period}]
set output_min     -0.20

# The reset is timed as a data input, because it is synchronous
set data_inputs    [all_inputs -no_clocks]

# The SoC registers get the clock as late as ours do, at each corner, so once
# the tree is built the port delays count from the clock at one register of
# the APB block. Before that, and where the netlist has no registers yet, they
# count from the clock edge.
set reference      {}
catch {
  foreach pin [all_registers -clock core_clk -clock_pins] {
    if {[string match u_regs/* [get_full_name $pin]]} {
      set reference [list -reference_pin $pin]
      break
    }
  }
}

set_input_delay  -clock core_clk -max $input_max  {*}$reference $data_inputs
set_input_delay  -clock core_clk -min $input_min  {*}$reference $data_inputs
set_output_delay -clock core_clk -max $output_max {*}$reference [all_outputs]
set_output_delay -clock core_clk -min $output_min {*}$reference [all_outputs]

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load         0.010 [all_outputs]
