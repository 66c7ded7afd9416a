[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 22

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DGSK_FORMAL_SIZES gsk_pkg.sv gsk_risk_pkg.sv gsk_ram_1r1w.sv gsk_risk_cfg.sv gsk_risk_check.sv gsk_risk_exposure.sv gsk_risk.sv gsk_risk_exposure_ref.sv gsk_risk_exposure_env.sv --top gsk_risk_exposure_env
prep -flatten -top gsk_risk_exposure_env
select -assert-min 178 t:$check r:FLAVOR=assert %i
setundef -anyseq

[files]
../../rtl/gsk_pkg.sv
../../rtl/risk/gsk_risk_pkg.sv
../../rtl/common/gsk_ram_1r1w.sv
../../rtl/risk/gsk_risk_cfg.sv
../../rtl/risk/gsk_risk_check.sv
../../rtl/risk/gsk_risk_exposure.sv
../../rtl/risk/gsk_risk.sv
gsk_risk_exposure_ref.sv
gsk_risk_exposure_env.sv
