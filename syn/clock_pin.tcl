# Clock pin placement

# The pin placer puts the clock pin wherever its wire is shortest before the clock tree
# exists, often a die corner. The wire from there to the tree root then adds up to 200 ps
# of insertion delay in a macro-sized die, which the port hold budget of the constraints
# cannot absorb. Before clock tree synthesis the pin is therefore moved to the free track
# on the die edge nearest the centre of the clock sinks.

proc vhc_place_clock_pin { pin_name } {
  set block [ord::get_db_block]
  set tech [ord::get_db_tech]
  set dbu [$block getDbUnitsPerMicron]
  set bterm [$block findBTerm $pin_name]
  if { $bterm == "NULL" } {
    error "clock_pin: no port $pin_name"
  }

  # Find the centre of the flops and macros
  set sum_x 0.0
  set sum_y 0.0
  set count 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { [$master isSequential] || [$master isBlock] } {
      set box [$inst getBBox]
      set sum_x [expr { $sum_x + ([$box xMin] + [$box xMax]) / 2.0 }]
      set sum_y [expr { $sum_y + ([$box yMin] + [$box yMax]) / 2.0 }]
      incr count
    }
  }
  if { $count == 0 } {
    error "clock_pin: no clock sinks"
  }
  set centre_x [expr { round($sum_x / $count) }]
  set centre_y [expr { round($sum_y / $count) }]

  # Pick the nearest edge; top and bottom pins use the vertical layer
  set die [$block getDieArea]
  set edges [list \
    [list [expr { $centre_y - [$die yMin] }] bottom] \
    [list [expr { [$die yMax] - $centre_y }] top] \
    [list [expr { $centre_x - [$die xMin] }] left] \
    [list [expr { [$die xMax] - $centre_x }] right]]
  set edge [lindex [lsort -real -index 0 $edges] 0 1]
  if { $edge == "bottom" || $edge == "top" } {
    set layer [$tech findLayer $::env(IO_PLACER_V)]
    set grid [[$block findTrackGrid $layer] getGridX]
    set target $centre_x
  } else {
    set layer [$tech findLayer $::env(IO_PLACER_H)]
    set grid [[$block findTrackGrid $layer] getGridY]
    set target $centre_y
  }
  set pitch [$layer getPitch]
  set width [$layer getWidth]
  set depth [expr { 3 * $width + $width / 2 }]

  # Collect the pin positions already taken on that edge and layer
  set taken {}
  foreach other [$block getBTerms] {
    if { [$other getName] == $pin_name } {
      continue
    }
    foreach bpin [$other getBPins] {
      foreach box [$bpin getBoxes] {
        if { [$box getTechLayer] != $layer } {
          continue
        }
        set on_edge [switch $edge {
          bottom { expr { [$box yMin] == [$die yMin] } }
          top { expr { [$box yMax] == [$die yMax] } }
          left { expr { [$box xMin] == [$die xMin] } }
          right { expr { [$box xMax] == [$die xMax] } }
        }]
        if { $on_edge } {
          if { $edge == "bottom" || $edge == "top" } {
            lappend taken [expr { ([$box xMin] + [$box xMax]) / 2 }]
          } else {
            lappend taken [expr { ([$box yMin] + [$box yMax]) / 2 }]
          }
        }
      }
    }
  }

  # Take the free track nearest the target, two pitches clear of every other pin
  set best ""
  foreach track $grid {
    if { $track < [lindex $grid 2] || $track > [lindex $grid end-2] } {
      continue
    }
    if { $best != "" && abs($track - $target) >= abs($best - $target) } {
      continue
    }
    set free 1
    foreach position $taken {
      if { abs($position - $track) < 2 * $pitch } {
        set free 0
        break
      }
    }
    if { $free } {
      set best $track
    }
  }
  if { $best == "" } {
    error "clock_pin: no free track on the $edge edge"
  }

  # Place the pin
  switch $edge {
    bottom { set location [list $best [expr { [$die yMin] + $depth / 2 }]] }
    top { set location [list $best [expr { [$die yMax] - $depth / 2 }]] }
    left { set location [list [expr { [$die xMin] + $depth / 2 }] $best] }
    right { set location [list [expr { [$die xMax] - $depth / 2 }] $best] }
  }
  if { $edge == "bottom" || $edge == "top" } {
    set size [list [expr { double($width) / $dbu }] [expr { double($depth) / $dbu }]]
  } else {
    set size [list [expr { double($depth) / $dbu }] [expr { double($width) / $dbu }]]
  }
  set location_um [list [expr { double([lindex $location 0]) / $dbu }] \
    [expr { double([lindex $location 1]) / $dbu }]]
  puts "clock_pin: $pin_name to the $edge edge at $location_um um,\
    sink centre [expr { double($centre_x) / $dbu }] [expr { double($centre_y) / $dbu }] um"
  place_pin -pin_name $pin_name -layer [$layer getName] -location $location_um \
    -pin_size $size -force_to_die_boundary
}

vhc_place_clock_pin clk
