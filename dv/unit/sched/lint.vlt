`verilator_config
// the shared package holds constants of every unit
lint_off -rule UNUSEDPARAM -file "*rtl/gsk_pkg.sv"
// the testbench models update their own state in sample order inside clocked blocks
lint_off -rule BLKSEQ -file "*dv/unit/sched/tb_*"
// reset and the traffic models both drive the dut inputs
lint_off -rule MULTIDRIVEN -file "*dv/unit/sched/tb_*"
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/sched/tb_*"
// test tasks take int arguments and keep returned entry numbers they do not read
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/sched/tb_*"
