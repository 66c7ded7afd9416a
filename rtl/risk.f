rtl/risk/gsk_risk_pkg.sv
rtl/risk/gsk_risk_cfg.sv
rtl/risk/gsk_risk_check.sv
rtl/risk/gsk_risk_exposure.sv
rtl/risk/gsk_risk.sv
