# Post-synthesis timing and size report

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set scene_name WC
set path_count 10
if { [info exists ::env(VHC_SYNTH_REPORT)] } {
  set report_file $::env(VHC_SYNTH_REPORT)
} else {
  set report_file $::env(REPORTS_DIR)/vhc_synth.txt
}

# The reset tree is one unbuffered net until placement, so its recovery and removal
# arcs carry fanout delays that repair_design removes later. Time data pins only here.
set sta_recovery_removal_checks_enabled 0

# Count cells and area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set std_cells 0
set std_area 0.0
set sequential_cells 0
set macro_area 0.0
set macro_counts [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  if { [$master isBlock] } {
    dict incr macro_counts [$master getName]
    set macro_area [expr { $macro_area + $area }]
  } else {
    incr std_cells
    set std_area [expr { $std_area + $area }]
    if { [$master isSequential] } {
      incr sequential_cells
    }
  }
}
set macro_total 0
dict for {name count} $macro_counts {
  incr macro_total $count
}

# Collect hold figures at the fast corner
# Do this before listing setup paths, because a new min search frees the path ends found earlier.
set hold_scene_name BC
set hold_scene [sta::find_scene $hold_scene_name]
set hold_wns [sta::time_sta_ui [sta::worst_slack_scene $hold_scene min]]
set hold_tns [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $hold_scene min]]
set hold_violations [sta::endpoint_violation_count min]

# Collect setup figures at the slow corner
set scene [sta::find_scene $scene_name]
set wns [sta::time_sta_ui [sta::worst_slack_scene $scene max]]
set tns [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene max]]
set violations [sta::endpoint_violation_count max]
set path_ends [find_timing_paths -path_delay max -scenes $scene_name -sort_by_slack \
  -group_path_count $path_count -endpoint_path_count 1]
if { [llength $path_ends] == 0 } {
  error "no constrained setup path found"
}

# Count cells between launch and capture
proc logic_depth { path_end } {
  set depth 0
  foreach point [lrange [get_property $path_end points] 1 end] {
    set pin [get_property $point pin]
    if { ![get_property $pin is_port] && [get_property $pin direction] == "output" } {
      incr depth
    }
  }
  return $depth
}

# Write report
set clock [get_clocks clk]
set period [get_property $clock period]
set out [open $report_file w]
set parameters {}
set top_params {}
if { [info exists ::env(VERILOG_TOP_PARAMS)] } {
  set top_params $::env(VERILOG_TOP_PARAMS)
}
dict for {name value} $top_params {
  lappend parameters "$name = $value"
}
puts $out "Synthesis report: $::env(DESIGN_NAME) [join $parameters {, }]"
puts $out [format "Clock clk %.0f ps (%.0f MHz), corner %s, data pins only" \
  $period [expr { 1.0e6 / $period }] $scene_name]
puts $out ""
puts $out "Cells"
puts $out [format "  %-24s %10d" "standard cells" $std_cells]
puts $out [format "  %-24s %10d" "sequential" $sequential_cells]
puts $out [format "  %-24s %10d" "macros" $macro_total]
puts $out ""
puts $out "Macros"
if { $macro_total == 0 } {
  puts $out "  none"
}
foreach name [lsort [dict keys $macro_counts]] {
  puts $out [format "  %-24s %10d" $name [dict get $macro_counts $name]]
}
puts $out ""
puts $out "Area (um^2)"
puts $out [format "  %-24s %12.1f" "standard cells" $std_area]
puts $out [format "  %-24s %12.1f" "macros" $macro_area]
puts $out [format "  %-24s %12.1f" "total" [expr { $std_area + $macro_area }]]
puts $out ""
puts $out "Setup at $scene_name"
puts $out [format "  %-24s %10.1f ps" "worst slack" $wns]
puts $out [format "  %-24s %10.1f ps" "total negative slack" $tns]
puts $out [format "  %-24s %10d" "failing endpoints" $violations]
puts $out [format "  %-24s %10s" "result" [expr { $wns < 0.0 ? "FAIL" : "PASS" }]]
puts $out ""
puts $out "Hold at $hold_scene_name"
puts $out [format "  %-24s %10.1f ps" "worst slack" $hold_wns]
puts $out [format "  %-24s %10.1f ps" "total negative slack" $hold_tns]
puts $out [format "  %-24s %10d" "failing endpoints" $hold_violations]
puts $out ""
puts $out "Worst paths at $scene_name"
puts $out [format "  %10s %6s  %-s" "slack (ps)" "depth" "start -> end"]
foreach path_end [lrange $path_ends 0 [expr { $path_count - 1 }]] {
  puts $out [format "  %10.1f %6d  %s -> %s" \
    [get_property $path_end slack] [logic_depth $path_end] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}
close $out

# Log the worst path in full
report_checks -path_delay max -scenes $scene_name -format full -fields {fanout}
puts "Report written to $report_file"
