[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL -DGSK_FORMAL_SIZES --top gsk_retx_ring_env gsk_pkg.sv gsk_fifo.sv gsk_fifo_ram.sv gsk_ram_sp.sv gsk_ram_1r1w.sv gsk_rr_arb.sv gsk_retx_pkg.sv gsk_retx_wr.sv gsk_retx_list.sv gsk_retx_rd.sv gsk_retx_port.sv gsk_retx_ring_inv.sv gsk_retx_ring_env.sv
prep -flatten -top gsk_retx_ring_env
prove: cutpoint w:u_port.pin_valid w:u_port.pin_block w:u_port.query_session w:u_port.chain_rd w:u_port.chain_rd_addr w:u_port.row_rd w:u_port.row_rd_addr w:u_port.u_list.covered
select -assert-min 35 t:$check r:FLAVOR=assert %i
setundef -anyseq

[files]
../../rtl/gsk_pkg.sv
../../rtl/common/gsk_fifo.sv
../../rtl/common/gsk_fifo_ram.sv
../../rtl/common/gsk_ram_sp.sv
../../rtl/common/gsk_ram_1r1w.sv
../../rtl/common/gsk_rr_arb.sv
../../rtl/retx/gsk_retx_pkg.sv
../../rtl/retx/gsk_retx_wr.sv
../../rtl/retx/gsk_retx_list.sv
../../rtl/retx/gsk_retx_rd.sv
../../rtl/retx/gsk_retx_port.sv
gsk_retx_ring_inv.sv
gsk_retx_ring_env.sv
