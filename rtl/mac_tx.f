rtl/mac_tx/gsk_mac_tx_pkg.sv
rtl/mac_tx/gsk_mac_tx_arb.sv
rtl/mac_tx/gsk_mac_tx_enc.sv
rtl/mac_tx/gsk_mac_tx.sv
