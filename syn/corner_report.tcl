# Per-corner timing and routing report of the final layout

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Time with the propagated clock tree and the extracted parasitics, as the final report does
set_propagated_clock [all_clocks]
set spef_file $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef_file] } {
  error "no extracted parasitics in $spef_file"
}
read_spef $spef_file

set report_file $::env(VHC_CORNER_REPORT)
set out [open $report_file w]

# Report setup and hold at each corner
foreach scene_name $::env(CORNERS) {
  set scene [sta::find_scene $scene_name]
  foreach {check kind} {setup max hold min} {
    set worst [sta::time_sta_ui [sta::worst_slack_scene $scene $kind]]
    set total [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $kind]]
    puts $out [format "corner %s %s worst_slack_ps %.1f total_negative_slack_ps %.1f" \
      $scene_name $check $worst $total]
  }
}

# Count signal nets that have pins to connect but no routed wire
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $out "signal_nets $signal_nets"
puts $out "unrouted_nets $unrouted"

# Count the buffers that hold repair inserted, which it names hold<n>
set hold_buffers 0
foreach inst [$block getInsts] {
  if { [regexp {(^|/)hold[0-9]+$} [$inst getName]] } {
    incr hold_buffers
  }
}
puts $out "hold_buffers $hold_buffers"

# Time the reset assertion paths last, because they need the clear arcs on. A top level
# built from hardened units times them in reset_report.tcl, from the units' reset models.
if { ![env_var_exists_and_non_empty BLOCKS] } {
  source [file join [file dirname [info script]] reset_paths.tcl]
  report_reset_paths $out
  if { $::env(DESIGN_NICKNAME) ne $::env(DESIGN_NAME) } {
    write_reset_models
  }
}
close $out
puts "Corner report written to $report_file"
