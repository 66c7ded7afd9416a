+incdir+dv/unit/sched
rtl/gsk_pkg.sv
-f rtl/common.f
-f rtl/sched.f
dv/unit/sched/tb_gsk_trigger_sched.sv
formal/sched_drain/gsk_sched_drain_inv.sv
