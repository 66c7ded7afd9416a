rtl/tcp_tx/gsk_tcp_tx_pkg.sv
rtl/tcp_tx/gsk_tcp_tx_select.sv
rtl/tcp_tx/gsk_tcp_tx_announce.sv
rtl/tcp_tx/gsk_tcp_tx_event.sv
rtl/tcp_tx/gsk_tcp_tx_hdr.sv
rtl/tcp_tx/gsk_tcp_tx_ack.sv
rtl/tcp_tx/gsk_tcp_tx.sv
