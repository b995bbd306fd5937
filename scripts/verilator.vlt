`verilator_config

// The bound checkers sample rst_n through disable iff, which is not a hardware path.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"

// The package holds the constants of every unit, and each build or unit test uses only some.
lint_off -rule UNUSEDPARAM -file "*/vhc_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/vhc_pc_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/vhc_pcd_pkg.sv"

// The synchronizer flops drive the asynchronous reset of the block, which is their purpose.
lint_off -rule SYNCASYNCNET -file "*/vhc_rst_sync.sv"
