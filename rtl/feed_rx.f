rtl/feed_rx/gsk_feed_rx_pkg.sv
rtl/feed_rx/gsk_feed_rx_hdr.sv
rtl/feed_rx/gsk_feed_rx_trig.sv
rtl/feed_rx/gsk_feed_rx_raw.sv
rtl/feed_rx/gsk_feed_rx.sv
