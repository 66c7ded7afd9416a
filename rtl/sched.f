rtl/sched/gsk_sched_pkg.sv
rtl/sched/gsk_sched_queues.sv
rtl/sched/gsk_sched_head.sv
rtl/sched/gsk_sched_window.sv
rtl/sched/gsk_sched_port.sv
rtl/sched/gsk_sched_done_fifo.sv
rtl/sched/gsk_trigger_sched.sv
