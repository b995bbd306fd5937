# Clock insertion delay

# Return the clock latency range at one corner as {low high}
proc vhc_clock_latency { scene } {
  close [file tempfile report_file .txt]
  report_clock_latency -scenes $scene -include_internal_latency -digits 1 > $report_file
  set channel [open $report_file]
  set report [read $channel]
  close $channel
  file delete $report_file

  foreach line [split $report "\n"] {
    if { [regexp {^\s*([-0-9.]+)\s+([-0-9.]+)\s+latency\s*$} $line -> low high] } {
      return [list $low $high]
    }
  }
  error "clock_delay: no clock latency in the report"
}

# Delay the whole clock tree at its root until the middle of its latency range at BC reaches
# the target. A small unit's tree is far shallower than the neighbour insertion delay of the
# constraints, so without this every output carries a chain of hold buffers, and those
# chains lie on the reset paths to the outputs.
proc vhc_add_clock_delay { target cell } {
  set block [ord::get_db_block]
  set bterm [$block findBTerm clk]
  set pin_box [[lindex [$bterm getBPins] 0] getBBox]
  set dbu [$block getDbUnitsPerMicron]
  set location [list [expr { ([$pin_box xMin] + [$pin_box xMax]) / 2.0 / $dbu }] \
    [expr { ([$pin_box yMin] + [$pin_box yMax]) / 2.0 / $dbu }]]

  lassign [vhc_clock_latency BC] low high
  puts "clock_delay: BC latency $low to $high ps, target $target ps"
  set count 0
  while { ($low + $high) / 2.0 < $target } {
    if { $count == 40 } {
      error "clock_delay: target not reached with $count buffers"
    }
    insert_buffer -buffer_cell $cell -net [[$bterm getNet] getName] -location $location \
      -buffer_name vhc_clock_delay_$count -net_name vhc_clock_delay_net_$count
    incr count
    estimate_parasitics -placement
    lassign [vhc_clock_latency BC] low high
  }
  puts "clock_delay: $count buffers at the clock pin, BC latency $low to $high ps"
}
