rtl/risk/gsk_risk_pkg.sv
rtl/build/gsk_build_pkg.sv
rtl/build/gsk_build_sum.sv
rtl/build/gsk_build_stream.sv
rtl/build/gsk_build_cfg.sv
rtl/build/gsk_order_build.sv
