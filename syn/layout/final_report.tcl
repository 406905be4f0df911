# =============================================================================
# final_report.tcl : size, wiring and per-corner timing of the final layout
# =============================================================================
# Sourced after the flow's own final report, with the extracted parasitics
# loaded, and writes 6_layout.rpt and 6_grid_check.rpt for
# scripts/pnr_report.py.

set report_file $::env(REPORTS_DIR)/6_layout.rpt
set block       [ord::get_db_block]
set units       [expr {double([$block getDbUnitsPerMicron])}]

# -----------------------------------------------------------------------------
# Cells and core
# -----------------------------------------------------------------------------
# Fill and decap cells (CORE SPACER) count as physical, as does any cell that
# is not of class CORE
set std_cells 0
set std_area  0.0
set macros    0
set macro_area 0.0
set physical  0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getArea] / $units / $units}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] eq "CORE"} {
    incr std_cells
    set std_area [expr {$std_area + $area}]
  } else {
    incr physical
  }
}

set core [$block getCoreArea]
set core_width  [expr {[$core dx] / $units}]
set core_height [expr {[$core dy] / $units}]

# -----------------------------------------------------------------------------
# Wiring
# -----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is left open
set signal_nets 0
set open_nets   0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] ni {SIGNAL CLOCK RESET SCAN}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}

set handle [open $report_file w]
puts $handle "cells $std_cells"
puts $handle [format "cell_area_um2 %.1f" $std_area]
puts $handle "macros $macros"
puts $handle [format "macro_area_um2 %.1f" $macro_area]
puts $handle "physical_cells $physical"
puts $handle [format "core_um %.2f %.2f" $core_width $core_height]
puts $handle "signal_nets $signal_nets"
puts $handle "open_nets $open_nets"
close $handle

# -----------------------------------------------------------------------------
# Timing per corner
# -----------------------------------------------------------------------------
# Every violating endpoint is listed once, so its slacks sum to the TNS
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set handle [open $report_file a]
    puts $handle "== worst $check $corner"
    close $handle
    report_checks -path_delay $delay -corner $corner -format end \
      -group_path_count 1 >> $report_file
    set handle [open $report_file a]
    puts $handle "== violating $check $corner"
    close $handle
    report_checks -path_delay $delay -corner $corner -format end -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1 >> $report_file
  }
}

set handle [open $report_file a]
puts $handle "== end"
close $handle

# -----------------------------------------------------------------------------
# Power grid
# -----------------------------------------------------------------------------
source [file join [file dirname [info script]] grid_check.tcl]
write_grid_check $::env(REPORTS_DIR)/6_grid_check.rpt final 0
