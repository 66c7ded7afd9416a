rtl/risk/gsk_risk_pkg.sv
rtl/host_if/gsk_host_if_pkg.sv
rtl/host_if/gsk_host_if_axil.sv
rtl/host_if/gsk_host_if_risk.sv
rtl/host_if/gsk_host_if_regs.sv
rtl/host_if/gsk_host_if_stats.sv
rtl/host_if/gsk_host_if_time.sv
rtl/host_if/gsk_host_if_rx_fixed.sv
rtl/host_if/gsk_host_if_rx_raw.sv
rtl/host_if/gsk_host_if_rx_pay.sv
rtl/host_if/gsk_host_if_rx.sv
rtl/host_if/gsk_host_if_queue.sv
rtl/host_if/gsk_host_if_tx_raw.sv
rtl/host_if/gsk_host_if_tx.sv
rtl/host_if/gsk_host_if.sv
