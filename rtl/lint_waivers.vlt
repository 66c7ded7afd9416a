`verilator_config

// a unit linted alone reads only some of the shared package constants
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// the exact table counts its own overflowing inserts
lint_off -rule UNUSEDSIGNAL -file "*/gsk_dedup.sv" -match "*i_xins_rsp*"

// the report settings in cfg are read inside the host interface, which owns them
lint_off -rule UNUSEDSIGNAL -file "*/top/gsk_toe.sv" -match "*'cfg'*"
