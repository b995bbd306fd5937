# Hold repair budget

# Every input port has a zero minimum delay against a propagated clock, so each port-to-flop
# path needs about one clock insertion delay of hold buffering. The default limit of 20% new
# buffers stops short of that on the larger units, so raise it for this stage.
if { [info commands vhc_repair_timing_stock] eq "" } {
  rename repair_timing vhc_repair_timing_stock
  proc repair_timing { args } {
    vhc_repair_timing_stock {*}$args -max_buffer_percent $::env(VHC_MAX_BUFFER_PERCENT)
  }
}
