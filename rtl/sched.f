rtl/risk/gsk_risk_pkg.sv
rtl/sched/gsk_sched_pkg.sv
rtl/sched/gsk_sched_session.sv
rtl/sched/gsk_sched_entries.sv
rtl/sched/gsk_sched_queues.sv
rtl/sched/gsk_sched_head.sv
rtl/sched/gsk_sched_window.sv
rtl/sched/gsk_sched_port.sv
rtl/sched/gsk_sched_action.sv
rtl/sched/gsk_sched_hseg.sv
rtl/sched/gsk_sched_pick.sv
rtl/sched/gsk_sched_requeue.sv
rtl/sched/gsk_sched_append.sv
rtl/sched/gsk_sched_ready.sv
rtl/sched/gsk_sched_stats.sv
rtl/sched/gsk_sched_done_fifo.sv
rtl/sched/gsk_sched_done.sv
rtl/sched/gsk_sched_risk.sv
rtl/sched/gsk_trigger_sched.sv
