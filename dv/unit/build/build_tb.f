rtl/gsk_pkg.sv
-f rtl/common.f
-f rtl/build.f
dv/unit/build/tb_gsk_order_build.sv
