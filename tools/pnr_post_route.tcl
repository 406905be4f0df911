# =============================================================================
# pnr_post_route.tcl : laypnr timing repair on the routed design
# =============================================================================

# The stock flow repairs hold last on global routes, and one macro data pin
# came out 0.01 ns short of hold at the slow corner on extracted wires. The
# routed design is repaired once more on extraction before the fill cells go
# in, with a hold margin that covers the step from this extraction to the
# final one.
set_propagated_clock [all_clocks]
repair_routed_timing -hold_margin 0.05 \
  -extract_args [list -ext_model_file $::env(PLATFORM_DIR)/rcx_patterns.rules]
