`verilator_config

// a unit linted alone reads only some of the shared package constants
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
