# =============================================================================
# synth.tcl : gatesyn synthesis of one build at the slow corner
# =============================================================================
# Arguments: top, file list, output folder, SDC file, reset port (or -), then
# NAME=VALUE parameters

lassign $argv top file_list out_dir sdc_file reset_port
set parameters [lrange $argv 5 end]

set pdk       $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set std_lib   $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set tech_lef  $pdk/sg13g2_stdcell/lef/sg13g2_tech.lef
set cell_lef  $pdk/sg13g2_stdcell/lef/sg13g2_stdcell.lef
set sram      $pdk/sg13g2_sram

# -----------------------------------------------------------------------------
# File list
# -----------------------------------------------------------------------------
proc read_file_list {path} {
  set files {}
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$|#.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-[fF]\s+(\S+)$} $line -> nested]} {
      lappend files {*}[read_file_list $nested]
    } elseif {[string index $line 0] eq "-" || [string index $line 0] eq "+"} {
      error "synth.tcl: option '$line' in $path is not supported"
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
# The standard cells come first because the first library sets the units
read_liberty $std_lib
foreach lib [lsort [glob $sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib]] {
  read_liberty $lib
}
read_lef -tech $tech_lef
read_lef -library $cell_lef
foreach lef [lsort [glob $sram/lef/RM_IHPSG13_*.lef]] {
  read_lef -library $lef
}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set rtl_options [list -top $top]
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}
read_rtl {*}$rtl_options {*}[read_file_list $file_list]

set_design_rules -same_polarity
if {$reset_port ne "-"} {
  set_reset_inputs $reset_port
}

# Kept borders: the units named by SYNTH_KEPT_UNITS keep the ports of the text
# and nothing passes them, so each unit can be proved alone. Without the list,
# logic is optimized over the module borders.
set build_options {}
if {[info exists ::env(SYNTH_KEPT_UNITS)] && [string trim $::env(SYNTH_KEPT_UNITS)] ne ""} {
  set_keep_hierarchy -in_place {*}$::env(SYNTH_KEPT_UNITS)
  # A unit proof runs without hints, since the stages describe the whole
  # design. The DDC gave no answer in 514 s without this option and was
  # proved in 114 s with it.
  lappend build_options -provable
} else {
  set_keep_hierarchy -all -across -min_size 200
}

if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
} else {
  set_thread_count 8
}
read_sdc $sdc_file

# The reset is not buffered before placement, so its fan-out to every register
# would set the worst path. Synthesis times data pins only; the layout flow
# times the reset once its tree is built.
if {$reset_port ne "-"} {
  set_false_path -from [get_ports $reset_port] -comment "reset tree is built in layout"
}

# -----------------------------------------------------------------------------
# Build and reports
# -----------------------------------------------------------------------------
# The inner stages guide the equivalence checker and leave the netlist as it is
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  lappend build_options -stages $::env(SYNTH_STAGES)
}
# Another draw of the gate order, for the builds that tools.mk names
if {[info exists ::env(SYNTH_SEED)] && $::env(SYNTH_SEED) ni {"" 0}} {
  lappend build_options -seed $::env(SYNTH_SEED)
}
synthesize {*}$build_options
write_netlist $out_dir/$top.v
report_cell_usage > $out_dir/cells.rpt
report_results > $out_dir/results.rpt
report_estimate -path_count 4 > $out_dir/synth_estimate.txt
report_checks -path_count 40 -format end > $out_dir/timing_ends.rpt
report_checks -path_count 4 > $out_dir/timing_paths.rpt
report_results
