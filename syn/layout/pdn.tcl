# =============================================================================
# pdn.tcl : core and SRAM power grid of the layout build
# =============================================================================

# -----------------------------------------------------------------------------
# Supply nets
# -----------------------------------------------------------------------------
add_global_connection -net VDD -pin_pattern {^VDD$} -power
add_global_connection -net VSS -pin_pattern {^VSS$} -ground

# The SRAM periphery (VDD!) and bit-cell array (VDDARRAY!) share the core supply
add_global_connection -net VDD -pin_pattern {^VDD!$} -power
add_global_connection -net VDD -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net VSS -pin_pattern {^VSS!$} -ground
global_connect

set_voltage_domain -name CORE -power VDD -ground VSS

# -----------------------------------------------------------------------------
# Core grid
# -----------------------------------------------------------------------------
set core_pitch       75.6
set core_width       2.2

define_pdn_grid -name core -voltage_domains CORE -pins {TopMetal1 TopMetal2}
add_pdn_ring -grid core -layers {TopMetal1 TopMetal2} -widths 5.0 -spacings 2.0 \
  -core_offsets 4.5
add_pdn_stripe -grid core -layer Metal1 -width 0.44 -followpins -extend_to_core_ring
add_pdn_stripe -grid core -layer TopMetal1 -width $core_width -pitch $core_pitch \
  -offset 13.6 -extend_to_core_ring
add_pdn_stripe -grid core -layer TopMetal2 -width $core_width -pitch $core_pitch \
  -offset 13.6 -extend_to_core_ring
add_pdn_connect -grid core -layers {Metal1 TopMetal1}
add_pdn_connect -grid core -layers {TopMetal1 TopMetal2}

# -----------------------------------------------------------------------------
# SRAM grids
# -----------------------------------------------------------------------------
# The macros bring VDD!, VDDARRAY! and VSS! up as Metal4 columns. The VDD!
# columns of the array stop short of the top of the periphery and the
# VDDARRAY! columns start above it, so each column has one end inside the
# macro, and the shortest are 19 um tall. A Metal5 strap that covers such an
# end only in part leaves a via that cannot be made. Each macro and its
# mirror image in y therefore get a grid of their own, a VSS and VDD pair
# every 15 um whose offset keeps every strap clear of the ends of the columns
# of its net and of the macro edges.
set sram_pitch       15.0
set sram_width       2.0
set sram_pin_layer   Metal4
set sram_power_pins  {VDD! VDDARRAY!}
set sram_ground_pins {VSS!}

# Column spans {low high} of the given pins in DBU, in the frame of an
# instance that is mirrored in y when flipped is 1
proc sram_column_spans {master pins layer flipped} {
  set height [$master getHeight]
  set spans {}
  foreach mterm [$master getMTerms] {
    if {[$mterm getName] ni $pins} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set box_layer [$box getTechLayer]
        if {$box_layer eq "NULL" || [$box_layer getName] ne $layer} {
          continue
        }
        if {$flipped} {
          lappend spans [list [expr {$height - [$box yMax]}] [expr {$height - [$box yMin]}]]
        } else {
          lappend spans [list [$box yMin] [$box yMax]]
        }
      }
    }
  }
  if {[llength $spans] == 0} {
    error "pdn: [$master getName] has no $layer shapes of [join $pins {, }]"
  }
  return [lsort -unique $spans]
}

# Worst clearance in DBU between the straps of one net, the first centred at
# first, and the ends of that net's columns (negative where an end lies under
# a strap), or "none" when a column gets no strap wholly over it
proc sram_clearance {first pitch width height spans} {
  set ends {}
  foreach span $spans {
    lappend ends {*}$span
  }
  set ends [lsort -integer -unique $ends]
  set straps {}
  for {set centre $first} {$centre - $width / 2 < $height} {incr centre $pitch} {
    if {$centre + $width / 2 > 0} {
      lappend straps [list [expr {$centre - $width / 2}] [expr {$centre + $width / 2}]]
    }
  }
  set worst {}
  foreach strap $straps {
    lassign $strap low high
    foreach end $ends {
      if {$end >= $low && $end <= $high} {
        set margin [expr {-min($end - $low, $high - $end)}]
      } else {
        set margin [expr {min(abs($end - $low), abs($end - $high))}]
      }
      if {$worst eq "" || $margin < $worst} {
        set worst $margin
      }
    }
  }
  foreach span $spans {
    lassign $span bottom top
    set covered 0
    foreach strap $straps {
      if {[lindex $strap 0] >= $bottom && [lindex $strap 1] <= $top} {
        set covered 1
        break
      }
    }
    if {!$covered} {
      return none
    }
  }
  return $worst
}

# Offset in microns of the first (VSS) strap centre above the macro's lower
# edge, at which the worst clearance over both nets is largest
proc sram_strap_offset {master flipped pitch width layer power_pins ground_pins} {
  set units [[ord::get_db_block] getDbUnitsPerMicron]
  set pitch_dbu [expr {round($pitch * $units)}]
  set width_dbu [expr {round($width * $units)}]
  set height [$master getHeight]
  set power_spans  [sram_column_spans $master $power_pins $layer $flipped]
  set ground_spans [sram_column_spans $master $ground_pins $layer $flipped]
  set step [expr {$units / 20}]
  set best {}
  set best_offset {}
  for {set offset 0} {$offset < $pitch_dbu} {incr offset $step} {
    set ground [sram_clearance $offset $pitch_dbu $width_dbu $height $ground_spans]
    set power  [sram_clearance [expr {$offset + $pitch_dbu / 2}] $pitch_dbu $width_dbu \
                  $height $power_spans]
    if {$ground eq "none" || $power eq "none"} {
      continue
    }
    set clearance [expr {min($ground, $power)}]
    if {$best eq "" || $clearance > $best} {
      set best $clearance
      set best_offset $offset
    }
  }
  if {$best eq "" || $best <= 0} {
    error "pdn: no strap offset of [$master getName] clears its column ends"
  }
  puts [format "pdn: %s %s straps from %.2f um, %.2f um clear of the column ends" \
    [$master getName] [expr {$flipped ? "flipped" : "upright"}] \
    [expr {double($best_offset) / $units}] [expr {double($best) / $units}]]
  return [expr {double($best_offset) / $units}]
}

# The orientations that each macro master is placed in, upright (R0, MY) or
# flipped in y (MX, R180)
set sram_placements [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || ![regexp {^RM_IHPSG13_} [$master getName]]} {
    continue
  }
  switch [$inst getOrient] {
    R0 - MY   { set flipped 0 }
    MX - R180 { set flipped 1 }
    default {
      error "pdn: [$inst getName] is placed in orientation [$inst getOrient]"
    }
  }
  dict set sram_placements [$master getName] $flipped $master
}

foreach name [lsort [dict keys $sram_placements]] {
  dict for {flipped master} [dict get $sram_placements $name] {
    set orients [expr {$flipped ? {MX R180} : {R0 MY}}]
    set grid sram_${name}_[expr {$flipped ? "flipped" : "upright"}]
    set offset [sram_strap_offset $master $flipped $sram_pitch $sram_width \
      $sram_pin_layer $sram_power_pins $sram_ground_pins]
    define_pdn_grid -name $grid -macro -cells [list "^${name}\$"] -orient $orients \
      -voltage_domains CORE -halo 2.0 -grid_over_boundary
    add_pdn_stripe -grid $grid -layer Metal5 -width $sram_width -pitch $sram_pitch \
      -spacing [expr {$sram_pitch / 2 - $sram_width}] -offset $offset -starts_with GROUND
    add_pdn_connect -grid $grid -layers {Metal4 Metal5}
    add_pdn_connect -grid $grid -layers {Metal5 TopMetal1}
  }
}
