[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -DGSK_FORMAL_SIZES gsk_pkg.sv gsk_risk_pkg.sv gsk_sched_pkg.sv gsk_sched_append.sv gsk_sched_take_env.sv --top gsk_sched_take_env
prep -flatten -top gsk_sched_take_env
select -assert-min 206 t:$check r:FLAVOR=assert %i
setundef -anyseq

[files]
../../rtl/gsk_pkg.sv
../../rtl/risk/gsk_risk_pkg.sv
../../rtl/sched/gsk_sched_pkg.sv
../../rtl/sched/gsk_sched_append.sv
gsk_sched_take_env.sv
