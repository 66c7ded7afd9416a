rtl/gsk_pkg.sv
-f rtl/common.f
-f rtl/exact.f
dv/unit/exact/tb_gsk_exact_table.sv
