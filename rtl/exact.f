rtl/exact/gsk_exact_pkg.sv
rtl/exact/gsk_exact_table.sv
