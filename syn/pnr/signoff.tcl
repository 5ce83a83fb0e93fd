# Sign-off figures of the routed design, read by the layout summary
# Runs after the final extraction, so every figure below is on extracted wires.

set path $::env(REPORTS_DIR)/6_signoff.rpt
set out [open $path w]

# Worst path end from one clock to another, or an empty string. The bounded crossings form a
# path group of their own, so the worst end over every group is taken.
proc worst_end {delay corner launch capture} {
  set worst ""
  foreach end [find_timing_paths -path_delay $delay -corner $corner -from $launch -to $capture \
    -group_path_count 1] {
    if {$worst eq "" || [$end slack] < [$worst slack]} {
      set worst $end
    }
  }
  return $worst
}

proc slack_fields {end} {
  if {$end eq ""} {
    return {none -}
  }
  return [list [sta::format_time [$end slack] 3] [get_full_name [$end pin]]]
}

# worst slack by corner and clock
# A clock's own line holds the paths that it launches and captures, ports included.
puts $out "section timing"
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    set line [list timing $corner [get_name $clock]]
    foreach delay {max min} {
      lappend line {*}[slack_fields [worst_end $delay $corner $clock $clock]]
    }
    puts $out [join $line " "]
  }
}

# clock crossings
# Setup of a crossing should be bounded by set_max_delay, and the line says whether its worst
# path is (bounded) or is timed at the clock edges (edges). Hold is timed at the nearest edges
# of the two clocks. A pair of clocks with no path between them gets none.
puts $out "section crossings"
foreach corner $::env(CORNERS) {
  foreach launch [all_clocks] {
    foreach capture [all_clocks] {
      if {[get_name $launch] eq [get_name $capture]} {
        continue
      }
      set setup [worst_end max $corner $launch $capture]
      set hold [worst_end min $corner $launch $capture]
      set line [list crossing $corner [get_name $launch] [get_name $capture]]
      lappend line {*}[slack_fields $setup]
      if {$setup eq ""} {
        lappend line -
      } elseif {[$setup is_path_delay]} {
        lappend line bounded
      } else {
        lappend line edges
      }
      lappend line {*}[slack_fields $hold]
      puts $out [join $line " "]
    }
  }
}

# SRAM read paths at the slow corner
# Each path runs from the macro clock through A_DOUT to the read register of the RAM wrapper,
# and the A_DOUT line of the path gives the clock-to-data time of the macro.
puts $out "section sram"
close $out
foreach macro [get_cells -filter "is_memory" *] {
  set name [get_full_name $macro]
  set out [open $path a]
  puts $out "sram $name [get_property [get_lib_cells -of_objects $macro] name]"
  close $out
  report_checks -path_delay max -corner slow -through [get_pins $name/A_DOUT*] \
    -group_path_count 1 -digits 3 >> $path
}
set out [open $path a]

# limits over both corners
puts $out "section limits"
puts $out "limits [sta::max_slew_violation_count] [sta::max_capacitance_violation_count]\
 [sta::max_fanout_violation_count]"

# routing
# A signal net with two or more pins and no wire is unrouted.
puts $out "section routing"
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "routing $nets $unrouted"

# macro supply pins
# Each Metal4 shape of VDD!, VDDARRAY! and VSS! must hold a via up to a Metal5 stripe.
puts $out "section supply"
set block [ord::get_db_block]
set vias {}
foreach name {VDD VSS} {
  set boxes {}
  foreach swire [[$block findNet $name] getSWires] {
    foreach sbox [$swire getWires] {
      if {![$sbox isVia]} {
        continue
      }
      set via [$sbox getTechVia]
      if {$via eq "NULL"} {
        set via [$sbox getBlockVia]
      }
      if {[[$via getBottomLayer] getName] eq "Metal4"} {
        lappend boxes [list [$sbox xMin] [$sbox yMin] [$sbox xMax] [$sbox yMax]]
      }
    }
  }
  dict set vias $name $boxes
}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {[$inst getOrient] ni {R0 MX}} {
    error "macro [$inst getName] is turned [$inst getOrient]"
  }
  set origin_x [[$inst getBBox] xMin]
  set origin_y [[$inst getBBox] yMin]
  set line "supply [string map {\\ {}} [$inst getName]]"
  foreach {pin net} {VDD! VDD VDDARRAY! VDD VSS! VSS} {
    set shapes 0
    set reached 0
    foreach mpin [[$master findMTerm $pin] getMPins] {
      foreach shape [$mpin getGeometry] {
        if {[[$shape getTechLayer] getName] ne "Metal4" || [$shape xMax] <= [$shape xMin]} {
          continue
        }
        set x0 [expr {$origin_x + [$shape xMin]}]
        set x1 [expr {$origin_x + [$shape xMax]}]
        if {[$inst getOrient] eq "MX"} {
          set y0 [expr {$origin_y + [$master getHeight] - [$shape yMax]}]
          set y1 [expr {$origin_y + [$master getHeight] - [$shape yMin]}]
        } else {
          set y0 [expr {$origin_y + [$shape yMin]}]
          set y1 [expr {$origin_y + [$shape yMax]}]
        }
        incr shapes
        foreach box [dict get $vias $net] {
          lassign $box vx0 vy0 vx1 vy1
          if {$vx0 >= $x0 && $vx1 <= $x1 && $vy0 >= $y0 && $vy1 <= $y1} {
            incr reached
            break
          }
        }
      }
    }
    append line " $pin $reached $shapes"
  }
  puts $out $line
}

# area and power
puts $out "section area"
set die [$block getDieArea]
set core [$block getCoreArea]
puts $out "area die [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]]"
puts $out "area core [ord::dbu_to_microns [$core dx]] [ord::dbu_to_microns [$core dy]]"

# Fill cells are left out of the cell area.
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set size [expr {[ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  if {[$master isBlock]} {
    set macros [expr {$macros + $size}]
  } elseif {[$master getType] ne "CORE_SPACER"} {
    set cells [expr {$cells + $size}]
  }
}
puts $out "area cells [format %.1f $cells]"
puts $out "area macros [format %.1f $macros]"
close $out
foreach corner $::env(CORNERS) {
  set out [open $path a]
  puts $out "section power $corner"
  close $out
  report_power -corner $corner >> $path
}
set out [open $path a]
puts $out "end"
close $out
puts "signoff figures in $path"
