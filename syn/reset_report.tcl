# Reset assertion timing of a top level built from hardened units

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] reset_paths.tcl]

# Load each unit's reset model in place of its abstract. The abstract has no arc from
# rst_n to an output, so it would hide every reset path. The reset model also changes the
# unit's other arcs, which is why the ordinary figures come from a separate run.
foreach scene_name $::env(CORNERS) {
  set key ${scene_name}_LIB_FILES
  set files {}
  set swapped 0
  foreach file $::env($key) {
    foreach block $::env(BLOCKS) {
      if { [file tail $file] eq "${block}_${scene_name}.lib" } {
        set file [file join [file dirname $file] ${block}_reset_${scene_name}.lib]
        if { ![file exists $file] } {
          error "no reset timing model $file"
        }
        incr swapped
      }
    }
    lappend files $file
  }
  if { $swapped != [llength $::env(BLOCKS)] } {
    error "$swapped of [llength $::env(BLOCKS)] unit models found in $key"
  }
  set ::env($key) $files
}

load_design 6_final.odb 6_final.sdc

# Time with the propagated clock tree and the extracted parasitics, as the corner report does
set_propagated_clock [all_clocks]
set spef_file $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef_file] } {
  error "no extracted parasitics in $spef_file"
}
read_spef $spef_file

# Add the reset figures to the corner report
set report_file $::env(VHC_CORNER_REPORT)
set out [open $report_file a]
report_reset_paths $out
close $out
puts "Reset paths added to $report_file"
