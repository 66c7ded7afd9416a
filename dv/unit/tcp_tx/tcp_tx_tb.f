rtl/gsk_pkg.sv
-f rtl/common.f
-f rtl/tcp_tx.f
