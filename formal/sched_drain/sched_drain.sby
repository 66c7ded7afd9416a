[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 14

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DGSK_FORMAL_SIZES gsk_pkg.sv gsk_risk_pkg.sv gsk_sched_pkg.sv gsk_sched_session.sv gsk_sched_drain_inv.sv gsk_sched_drain_env.sv --top gsk_sched_drain_env
prep -flatten -top gsk_sched_drain_env
select -assert-min 246 t:$check r:FLAVOR=assert %i
setundef -anyseq

[files]
../../rtl/gsk_pkg.sv
../../rtl/risk/gsk_risk_pkg.sv
../../rtl/sched/gsk_sched_pkg.sv
../../rtl/sched/gsk_sched_session.sv
gsk_sched_drain_inv.sv
gsk_sched_drain_env.sv
