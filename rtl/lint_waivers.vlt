// Lint waivers for Verilator, each with its reason

`verilator_config

// The package holds constants for every build and for the testbench, so a single build leaves
// some of them unused.
lint_off -rule UNUSEDPARAM -file "*/gfr_pkg.sv"

// The size helpers of the package take the whole configuration and read one or two fields.
lint_off -rule UNUSEDSIGNAL -file "*/gfr_pkg.sv" -match "*function variable*'cfg'*"

// Concurrent assertions name the reset in disable iff, which Verilator counts as a synchronous
// use of an asynchronous reset. The waiver covers the two reset nets by name only.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n'"
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_sync_n'"
