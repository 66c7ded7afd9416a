[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS gsk_pkg.sv gsk_risk_pkg.sv gsk_sched_pkg.sv gsk_sched_queues.sv gsk_sched_queues_fv.sv --top gsk_sched_queues_fv
prep -top gsk_sched_queues_fv
select -assert-min 185 t:$check r:FLAVOR=assert %i

[files]
../../rtl/gsk_pkg.sv
../../rtl/risk/gsk_risk_pkg.sv
../../rtl/sched/gsk_sched_pkg.sv
../../rtl/sched/gsk_sched_queues.sv
gsk_sched_queues_fv.sv
