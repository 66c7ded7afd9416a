[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 10

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang gsk_pkg.sv gsk_ram_1r1w.sv gsk_fifo.sv gsk_tcp_tx_pkg.sv gsk_tcp_tx_select.sv gsk_tcp_tx_announce.sv gsk_tcp_tx_event.sv gsk_tcp_tx_state_check.sv --top gsk_tcp_tx_state_check
prep -top gsk_tcp_tx_state_check
select -assert-min 7 t:$check r:FLAVOR=assert %i

[files]
../../rtl/gsk_pkg.sv
../../rtl/common/gsk_ram_1r1w.sv
../../rtl/common/gsk_fifo.sv
../../rtl/tcp_tx/gsk_tcp_tx_pkg.sv
../../rtl/tcp_tx/gsk_tcp_tx_select.sv
../../rtl/tcp_tx/gsk_tcp_tx_announce.sv
../../rtl/tcp_tx/gsk_tcp_tx_event.sv
gsk_tcp_tx_state_check.sv
