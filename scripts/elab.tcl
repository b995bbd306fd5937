# Yosys elaboration checks for one build

set filelist $::env(VHC_ELAB_FILELIST)
set top $::env(VHC_ELAB_TOP)
set netlist $::env(VHC_ELAB_NETLIST)
set read_args [list -f $filelist --top $top]
foreach param $::env(VHC_ELAB_PARAMS) {
  lappend read_args -G $param
}

# Read and elaborate
yosys log "elab: read_slang $read_args"
yosys read_slang {*}$read_args
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# Fail on any latch
# An incomplete always_comb comes out of read_slang as a mux feeding itself, so check below
# reports it as a combinational loop rather than a latch cell.
yosys log "elab: latch check"
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Fail on loops and multiply driven nets
yosys log "elab: loop and driver check"
yosys check -assert

# Fail on undriven nets
# read_slang ties an undriven net to x. Only net-level connections are scanned, because proc
# leaves x on unreachable mux inputs and on the clock of asynchronous memory read ports.
yosys log "elab: undriven net check"
yosys write_rtlil $netlist
set findings 0
set handle [open $netlist r]
while {[gets $handle line] >= 0} {
  if {[regexp {^  connect\s.*\d+'[01xz]*x} $line]} {
    yosys log "elab: undriven or 'x: [string trim $line]"
    incr findings
  }
}
close $handle
if {$findings > 0} {
  error "elab: $findings connections driven by x"
}
yosys stat
