rtl/common/gsk_hash_pkg.sv
rtl/common/gsk_crc_pkg.sv
rtl/common/gsk_ram_sp.sv
rtl/common/gsk_ram_1r1w.sv
rtl/common/gsk_fifo.sv
rtl/common/gsk_fifo_ram.sv
rtl/common/gsk_rr_arb.sv
rtl/common/gsk_xgmii_rx.sv
