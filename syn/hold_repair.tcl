# Hold repair

# Return the commands that set the output delays, as the timer would write them
proc vhc_output_delays { } {
  close [file tempfile sdc_file .sdc]
  write_sdc -no_timestamp -digits 9 $sdc_file
  set channel [open $sdc_file]
  set text [read $channel]
  close $channel
  file delete $sdc_file

  set commands {}
  foreach line [split $text "\n"] {
    if { [string match "set_output_delay *" $line] } {
      lappend commands $line
    }
  }
  return $commands
}

# Let the flow's hold repair use the hold buffer cells (HB*), which the platform's
# dont-use list excludes with every sub-x1 cell. One of them replaces two to four BUFx2
# in a delay chain, and without them the repair of vhc_table_mgr reached the resizer's
# buffer limit. They are excluded again after the repair, so no other step picks them.
#
# Tighten the minimum output delays for the flow's hold repair alone, and restore them as
# soon as the repair returns, so that every report and SDC of the stage keeps the sign-off
# values. The flow's metrics, its reference SDC and the stage's own SDC are written after
# the repair, which is why this wraps the repair rather than the whole stage.
if { [info commands vhc_flow_repair_timing_helper] eq "" } {
  rename repair_timing_helper vhc_flow_repair_timing_helper
}

proc repair_timing_helper { args } {
  # Delay the clock tree first where the unit asks for it, once, after the tree is built
  if { [info exists ::vhc_clock_delay_pending] } {
    unset ::vhc_clock_delay_pending
    if { $::env(VHC_CLOCK_DELAY_TARGET) > 0 } {
      vhc_add_clock_delay $::env(VHC_CLOCK_DELAY_TARGET) $::env(VHC_CLOCK_DELAY_CELL)
    }
  }

  set margin $::env(VHC_OUTPUT_HOLD_REPAIR_MARGIN)
  set sign_off [vhc_output_delays]

  # Tighten every minimum output delay by the margin. With -add_delay the timer keeps the
  # smaller of two minimum delays of one clock edge, so the restore below unsets it first.
  set minimum_delays {}
  foreach command $sign_off {
    if { ![regexp {^set_output_delay (\S+) (.*)$} $command -> delay options] } {
      error "output hold repair: cannot read '$command'"
    }
    if { [string match "* -max *" " $options "] } {
      continue
    }
    if { [string match "*-reference_pin*" $options] } {
      error "output hold repair: cannot restore '$command'"
    }
    regsub -all { -(add_delay|min)} " $options" {} options
    lappend minimum_delays $command $options
    uplevel #0 "set_output_delay [expr { $delay - $margin }] -min -add_delay$options"
  }
  puts "Repairing hold with [expr { [llength $minimum_delays] / 2 }] minimum output delays\
    $margin ps stricter"

  # Repair with the stricter delays, the platform's hold buffers and the clear arcs. With
  # the preset and clear arcs on, setup repair also sizes the reset tree for the reset
  # paths to the outputs, and hold repair keeps its chains off those paths where they would
  # break the one-cycle reset check of the layout report.
  set hold_cells [get_lib_cells $::env(VHC_HOLD_BUFFER_CELLS)]
  unset_dont_use $hold_cells
  sta::set_preset_clr_arcs_enabled 1
  catch { uplevel 1 [list vhc_flow_repair_timing_helper {*}$args] } result return_options
  sta::set_preset_clr_arcs_enabled 0
  set_dont_use $hold_cells

  # Restore the sign-off delays and check them
  foreach {command options} $minimum_delays {
    regsub -all { -(network|source)_latency_included} $options {} options
    uplevel #0 "unset_output_delay -min$options"
    uplevel #0 $command
  }
  if { [vhc_output_delays] ne $sign_off } {
    error "output hold repair: the output delays differ from the sign-off values"
  }
  puts "Restored [llength $sign_off] output delays to the sign-off values"
  return -options $return_options $result
}
