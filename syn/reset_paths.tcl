# Reset assertion timing

# Name the outputs that the interface specification holds low in reset. A unit checks
# every output, which is more than its top level promises.
proc reset_outputs {} {
  switch -- $::env(DESIGN_NAME) {
    vhc_se -
    vhc_de {
      set names {s_axis_tready s_axi_awready s_axi_wready s_axi_arready pready m_axis_tvalid
        s_axi_bvalid s_axi_rvalid irq}
    }
    vhc_pc_top -
    vhc_pcd_top {
      set names {s_axis_tready pready m_axis_tvalid irq m_axis_tuser m_axis_tlast pslverr prdata*}
    }
    default {
      return [all_outputs]
    }
  }
  set ports {}
  foreach name $names {
    set found [get_ports -quiet $name]
    if { [llength $found] == 0 } {
      error "no output $name in $::env(DESIGN_NAME)"
    }
    lappend ports {*}$found
  }
  return $ports
}

proc reset_paths { ends args } {
  return [find_timing_paths -from [get_ports rst_n] -to $ends -path_delay max \
    -group_path_count 1000000 -endpoint_path_count 1 {*}$args]
}

# Report the worst slack of the paths from rst_n through the asynchronous clears to the
# outputs. OpenSTA leaves preset and clear arcs out of timing by default, so the ordinary
# figures never see these paths, and this must run after them.
#
# rst_n can fall at any moment up to the first rising edge of clk at which it is low, so
# at least one full period passes before the second such edge. A path that meets one
# cycle with the constraints' port delays (input delay, clear arcs and logic, output
# delay and uncertainty) therefore brings every output low before a neighbour samples it
# at that second edge, which is the edge from which the specification holds the outputs
# low. The input delay only adds margin, because the guarantee counts from the port.
proc report_reset_paths { out } {
  set ends [reset_outputs]

  # Count the paths that the ordinary analysis sees, which should be none
  set ordinary [llength [reset_paths $ends]]
  puts $out "reset_paths_without_clear_arcs $ordinary"

  # Time the clear arcs at each corner
  sta::set_preset_clr_arcs_enabled 1
  foreach scene_name $::env(CORNERS) {
    set paths [reset_paths $ends -scenes $scene_name]
    if { [llength $paths] == 0 } {
      puts $out "corner $scene_name reset endpoints 0 of [llength $ends]"
      puts "Reset paths at $scene_name: none found"
      continue
    }
    set worst ""
    set reached {}
    foreach path $paths {
      set slack [sta::time_sta_ui [$path slack]]
      if { $worst eq "" || $slack < $worst } {
        set worst $slack
      }
      lappend reached [format "%s %.1f" [get_full_name [get_property $path endpoint]] $slack]
    }
    puts $out [format "corner %s reset worst_slack_ps %.1f endpoints %d of %d" \
      $scene_name $worst [llength $paths] [llength $ends]]
    puts [format "Reset paths at %s: worst slack %.1f ps at %d of %d outputs" \
      $scene_name $worst [llength $paths] [llength $ends]]
    puts "Reset path slack in ps per output at $scene_name:"
    foreach line [lsort -dictionary $reached] {
      puts "  $line"
    }
    report_checks -from [get_ports rst_n] -to $ends -path_delay max -scenes $scene_name \
      -format full_clock_expanded -fields {input_pin} -digits 1
  }
}

# Write a timing model of a unit with its clear arcs, from which the top level times its
# own reset paths. The abstract has no arc from rst_n to an output, because it is written
# with the clear arcs off. Call this after report_reset_paths.
proc write_reset_models {} {
  # Leave the source latency out of the model, as the abstract does
  set_clock_latency -source 0 [all_clocks]
  foreach scene_name $::env(CORNERS) {
    set model $::env(RESULTS_DIR)/$::env(DESIGN_NAME)_reset_$scene_name.lib
    write_timing_model -scene $scene_name -library_name $::env(DESIGN_NAME)_reset_$scene_name \
      $model
    puts "Reset timing model written to $model"
  }
}
