# Clock tree insertion delay report

source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_cts.odb 4_cts.sdc

# Time the built tree with placement parasitics, as the flow does after clock tree synthesis
set_propagated_clock [all_clocks]
estimate_parasitics -placement

set report_file $::env(VHC_CLOCK_REPORT)
set out [open $report_file w]
puts $out "Clock tree of $::env(DESIGN_NAME) after clock tree synthesis, times in ps"
close $out

# Report the latency range at each corner
foreach scene_name $::env(CORNERS) {
  set out [open $report_file a]
  puts $out ""
  puts $out "Clock latency at $scene_name"
  close $out
  report_clock_latency -scenes $scene_name -digits 1 >> $report_file
}

# Count the sinks and buffers of the tree
set sinks 0
set buffers 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isSequential] || [$master isBlock] } {
    incr sinks
  } elseif { [string match "clkbuf*" [$inst getName]] } {
    incr buffers
  }
}
set out [open $report_file a]
puts $out ""
puts $out "clock_sinks $sinks"
puts $out "clock_buffers $buffers"
close $out
puts "Clock report written to $report_file"
