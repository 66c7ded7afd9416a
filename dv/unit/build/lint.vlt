`verilator_config
// the shared package holds constants of every unit
lint_off -rule UNUSEDPARAM -file "*rtl/gsk_pkg.sv"
// the testbench models keep their own state in blocking order inside clocked blocks
lint_off -rule BLKSEQ -file "*dv/unit/build/tb_*"
// stimulus variables start from a declared value and are then driven by the test
lint_off -rule PROCASSINIT -file "*dv/unit/build/tb_*"
// reference helpers take int arguments wider than the fields they index
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/build/tb_*"
// reference arithmetic works in int and class numbers, narrowed where it meets the dut
lint_off -rule WIDTHEXPAND -file "*dv/unit/build/tb_*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/build/tb_*"
// the rtl takes its timescale from the command line of the test runner
lint_off -rule TIMESCALEMOD -file "*rtl/*"
