rtl/gsk_pkg.sv
-f rtl/common.f
-f rtl/mac_tx.f
dv/unit/mac_tx/tb_gsk_mac_tx.sv
