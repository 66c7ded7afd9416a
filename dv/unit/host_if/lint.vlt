`verilator_config
// the shared package carries the sizes of every unit
lint_off -rule UNUSEDPARAM -file "*/gsk_pkg.sv"
// testbench monitors and models update their own queues with blocking assignments
lint_off -rule BLKSEQ -file "*/tb_gsk_host_if.sv"
// the reference models read only the fields that each check needs
lint_off -rule UNUSEDSIGNAL -file "*/tb_gsk_host_if.sv"
