rtl/gsk_pkg.sv
-f rtl/common.f
-f rtl/risk.f
dv/unit/risk/tb_gsk_risk.sv
formal/risk_exposure/gsk_risk_exposure_ref.sv
