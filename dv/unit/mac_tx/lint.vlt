`verilator_config
// the shared package holds constants of every unit
lint_off -rule UNUSEDPARAM -file "*rtl/gsk_pkg.sv"
// the testbench models keep their own state in blocking order inside clocked blocks
lint_off -rule BLKSEQ -file "*dv/unit/mac_tx/tb_*"
// stimulus variables start from a declared value and are then driven by the test
lint_off -rule PROCASSINIT -file "*dv/unit/mac_tx/tb_*"
// reference helpers take int arguments wider than the fields they index
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/mac_tx/tb_*"
// reference arithmetic works in int and class numbers, narrowed where it meets the dut
lint_off -rule WIDTHEXPAND -file "*dv/unit/mac_tx/tb_*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/mac_tx/tb_*"
// the rtl takes its timescale from the command line of the test runner
lint_off -rule TIMESCALEMOD -file "*rtl/*"
// the frame class lives inside the testbench that uses it
lint_off -rule DECLFILENAME -file "*dv/unit/mac_tx/tb_*"
