rtl/retx/gsk_retx_pkg.sv
rtl/retx/gsk_retx_wr.sv
rtl/retx/gsk_retx_list.sv
rtl/retx/gsk_retx_rd.sv
rtl/retx/gsk_retx_port.sv
rtl/retx/gsk_retx_timer.sv
rtl/retx/gsk_retx_request.sv
rtl/retx/gsk_retx_handoff.sv
rtl/retx/gsk_retx_drain.sv
rtl/retx/gsk_retx.sv
