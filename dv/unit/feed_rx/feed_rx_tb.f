rtl/gsk_pkg.sv
-f rtl/common.f
-f rtl/feed_rx.f
dv/unit/feed_rx/tb_gsk_feed_rx.sv
