# Clock tree stage hooks

source [file join [file dirname [info script]] clock_delay.tcl]
set ::vhc_clock_delay_pending 1
source [file join [file dirname [info script]] hold_repair.tcl]
