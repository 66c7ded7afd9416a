rtl/gsk_pkg.sv
-f rtl/common.f
-f rtl/host_if.f
dv/unit/host_if/tb_gsk_host_if.sv
