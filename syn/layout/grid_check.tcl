# =============================================================================
# grid_check.tcl : supply connectivity of the power grid
# =============================================================================
# Defines write_grid_check, which the grid hook and the final report call.
# It runs check_power_grid on VDD and VSS, and counts the macro supply ports
# that no Via4 cut joins or a Metal5 strap grazes, and the rows without rails.

# -----------------------------------------------------------------------------
# Geometry helpers
# -----------------------------------------------------------------------------
# Box of a master shape placed by an instance, as {xl yl xh yh} in DBU
proc grid_check_place {inst box} {
  set master [$inst getMaster]
  set width  [$master getWidth]
  set height [$master getHeight]
  set origin [$inst getBBox]
  set x0 [$origin xMin]
  set y0 [$origin yMin]
  set xl [$box xMin]
  set yl [$box yMin]
  set xh [$box xMax]
  set yh [$box yMax]
  switch [$inst getOrient] {
    R0    { return [list [expr {$x0 + $xl}] [expr {$y0 + $yl}] [expr {$x0 + $xh}] [expr {$y0 + $yh}]] }
    MX    { return [list [expr {$x0 + $xl}] [expr {$y0 + $height - $yh}] [expr {$x0 + $xh}] [expr {$y0 + $height - $yl}]] }
    MY    { return [list [expr {$x0 + $width - $xh}] [expr {$y0 + $yl}] [expr {$x0 + $width - $xl}] [expr {$y0 + $yh}]] }
    R180  { return [list [expr {$x0 + $width - $xh}] [expr {$y0 + $height - $yh}] [expr {$x0 + $width - $xl}] [expr {$y0 + $height - $yl}]] }
    default {
      error "grid_check: instance [$inst getName] has orientation [$inst getOrient]"
    }
  }
}

# Boxes of one layer in the special wiring of a net, binned by x: the cuts of
# the vias when the layer is a cut layer, else the wires
proc grid_check_boxes {net layer_name bin} {
  set boxes [dict create]
  foreach swire [$net getSWires] {
    foreach sbox [$swire getWires] {
      set found {}
      if {[$sbox isVia]} {
        set via [$sbox getBlockVia]
        if {$via eq "NULL"} {
          set via [$sbox getTechVia]
        }
        lassign [$sbox getViaXY] x y
        foreach box [$via getBoxes] {
          set layer [$box getTechLayer]
          if {$layer ne "NULL" && [$layer getName] eq $layer_name} {
            lappend found [list [expr {$x + [$box xMin]}] [expr {$y + [$box yMin]}] \
                                [expr {$x + [$box xMax]}] [expr {$y + [$box yMax]}]]
          }
        }
      } else {
        set layer [$sbox getTechLayer]
        if {$layer ne "NULL" && [$layer getName] eq $layer_name} {
          lappend found [list [$sbox xMin] [$sbox yMin] [$sbox xMax] [$sbox yMax]]
        }
      }
      foreach box $found {
        for {set key [expr {[lindex $box 0] / $bin}]} {$key <= [lindex $box 2] / $bin} {incr key} {
          dict lappend boxes $key $box
        }
      }
    }
  }
  return $boxes
}

# Boxes of a binned set that overlap {xl yl xh yh}, each once
proc grid_check_overlaps {boxes bin xl yl xh yh} {
  set seen [dict create]
  set result {}
  for {set key [expr {$xl / $bin}]} {$key <= $xh / $bin} {incr key} {
    if {![dict exists $boxes $key]} {
      continue
    }
    foreach box [dict get $boxes $key] {
      if {[dict exists $seen $box]} {
        continue
      }
      dict set seen $box 1
      lassign $box bxl byl bxh byh
      if {$bxh > $xl && $bxl < $xh && $byh > $yl && $byl < $yh} {
        lappend result $box
      }
    }
  }
  return $result
}

proc grid_check_count {name pin counter} {
  upvar 1 $name result
  dict set result $pin $counter [expr {[dict get $result $pin $counter] + 1}]
}

# -----------------------------------------------------------------------------
# Macro supply ports
# -----------------------------------------------------------------------------
# A port is joined when a cut lies wholly inside one of its pin shapes. It is
# grazed when a strap of its net overlaps a pin shape without its whole width
# lying inside it across the strap direction of the layer, which leaves a via
# that cannot be made or a short one.
proc grid_check_macros {block net_name pin_layer strap_layer cut_layer} {
  set net [$block findNet $net_name]
  set bin [expr {20 * [$block getDbUnitsPerMicron]}]
  set cuts [grid_check_boxes $net $cut_layer $bin]
  set straps [grid_check_boxes $net $strap_layer $bin]
  set tech [[$block getDataBase] getTech]
  set horizontal [expr {[[$tech findLayer $strap_layer] getDirection] eq "HORIZONTAL"}]
  set result [dict create]
  foreach iterm [$net getITerms] {
    set inst [$iterm getInst]
    if {![[$inst getMaster] isBlock]} {
      continue
    }
    set mterm [$iterm getMTerm]
    set pin [$mterm getName]
    foreach counter {ports unjoined grazed} {
      if {![dict exists $result $pin $counter]} {
        dict set result $pin $counter 0
      }
    }
    foreach mpin [$mterm getMPins] {
      set joined 0
      set grazed 0
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer eq "NULL" || [$layer getName] ne $pin_layer} {
          continue
        }
        lassign [grid_check_place $inst $box] xl yl xh yh
        foreach cut [grid_check_overlaps $cuts $bin $xl $yl $xh $yh] {
          lassign $cut cxl cyl cxh cyh
          if {$cxl >= $xl && $cxh <= $xh && $cyl >= $yl && $cyh <= $yh} {
            incr joined
          }
        }
        foreach strap [grid_check_overlaps $straps $bin $xl $yl $xh $yh] {
          lassign $strap sxl syl sxh syh
          if {$horizontal} {
            set inside [expr {$syl >= $yl && $syh <= $yh}]
          } else {
            set inside [expr {$sxl >= $xl && $sxh <= $xh}]
          }
          if {!$inside} {
            incr grazed
          }
        }
      }
      grid_check_count result $pin ports
      if {$joined == 0} {
        grid_check_count result $pin unjoined
        puts "grid_check: $net_name port of [$inst getName]/$pin has no $cut_layer cut"
      }
      if {$grazed > 0} {
        grid_check_count result $pin grazed
        puts "grid_check: $net_name port of [$inst getName]/$pin is grazed by $grazed $strap_layer straps"
      }
    }
  }
  return $result
}

# -----------------------------------------------------------------------------
# Row rails
# -----------------------------------------------------------------------------
# Every row needs a rail of each net along one of its edges, over its whole
# length
proc grid_check_rails {block net_name rail_layer} {
  set net [$block findNet $net_name]
  set rails [dict create]
  foreach swire [$net getSWires] {
    foreach sbox [$swire getWires] {
      if {[$sbox isVia]} {
        continue
      }
      set layer [$sbox getTechLayer]
      if {$layer eq "NULL" || [$layer getName] ne $rail_layer} {
        continue
      }
      set middle [expr {([$sbox yMin] + [$sbox yMax]) / 2}]
      dict lappend rails $middle [list [$sbox xMin] [$sbox xMax]]
    }
  }
  set rows 0
  set bare 0
  foreach row [$block getRows] {
    incr rows
    set box [$row getBBox]
    set covered 0
    foreach edge [list [$box yMin] [$box yMax]] {
      if {![dict exists $rails $edge]} {
        continue
      }
      foreach span [dict get $rails $edge] {
        if {[lindex $span 0] <= [$box xMin] && [lindex $span 1] >= [$box xMax]} {
          incr covered
          break
        }
      }
    }
    if {$covered == 0} {
      incr bare
      puts "grid_check: row [$row getName] has no $net_name rail on $rail_layer"
    }
  }
  return [list $rows $bare]
}

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
# stage is the name that the report lines carry, and floorplanning is 1 while
# the cells are not placed yet
proc write_grid_check {report_file stage floorplanning} {
  set block [ord::get_db_block]
  set handle [open $report_file w]
  foreach net_name {VDD VSS} {
    set error_file "[file rootname $report_file]_$net_name.rpt"
    file delete -force $error_file
    set options [list -net $net_name -error_file $error_file]
    if {$floorplanning} {
      lappend options -floorplanning
    }
    set status pass
    if {[catch {check_power_grid {*}$options} message]} {
      set status fail
      puts "grid_check: check_power_grid on $net_name: $message"
    }
    set faults 0
    if {[file exists $error_file]} {
      set error_handle [open $error_file r]
      foreach line [split [read $error_handle] "\n"] {
        if {[string match "violation type:*" [string trim $line]]} {
          incr faults
        }
      }
      close $error_handle
    }
    if {$status eq "pass" && $faults > 0} {
      set status fail
    }
    puts $handle "check_power_grid $stage $net_name $status $faults"

    lassign [grid_check_rails $block $net_name Metal1] rows bare
    puts $handle "rails $stage $net_name $rows $bare"

    dict for {pin counts} [grid_check_macros $block $net_name Metal4 Metal5 Via4] {
      puts $handle [format "macro_pin %s %s %s %d %d %d" $stage $net_name $pin \
        [dict get $counts ports] [dict get $counts unjoined] [dict get $counts grazed]]
    }
  }
  puts $handle "== end"
  close $handle
}
