# =============================================================================
# constraints.sdc : clock and port timing of rdg_top
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period   12.5
set clock_port     i_clk

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# The SoC registers at the ports run on a copy of the clock that reaches them
# as late as ours reaches our registers. A virtual clock stands for it, so that
# the layout can give it the latency of the built clock tree.
create_clock -name port_clk -period $clock_period

# Jitter does not reach a hold check, which is made on one edge, and the skew
# of the tree is timed once the clock is propagated
set_clock_uncertainty -setup 0.25 [get_clocks {core_clk port_clk}]
set_clock_uncertainty -hold  0.05 [get_clocks {core_clk port_clk}]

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

set_input_delay  -clock port_clk -max $input_max  $data_inputs
set_input_delay  -clock port_clk -min $input_min  $data_inputs
set_output_delay -clock port_clk -max $output_max [all_outputs]
set_output_delay -clock port_clk -min $output_min [all_outputs]

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load         0.010 [all_outputs]
