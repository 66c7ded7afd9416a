rtl/gsk_pkg.sv
-f rtl/common.f
-f rtl/retx.f
formal/retx_ring/gsk_retx_ring_inv.sv
