rtl/gsk_pkg.sv
rtl/common/gsk_hash_pkg.sv
rtl/common/gsk_crc_pkg.sv
rtl/risk/gsk_risk_pkg.sv
rtl/common/gsk_ram_sp.sv
rtl/common/gsk_ram_1r1w.sv
rtl/common/gsk_fifo.sv
rtl/common/gsk_fifo_ram.sv
rtl/common/gsk_rr_arb.sv
rtl/common/gsk_xgmii_rx.sv
rtl/feed_rx/gsk_feed_rx_pkg.sv
rtl/feed_rx/gsk_feed_rx_hdr.sv
rtl/feed_rx/gsk_feed_rx_trig.sv
rtl/feed_rx/gsk_feed_rx_raw.sv
rtl/feed_rx/gsk_feed_rx.sv
rtl/dedup/gsk_dedup_pkg.sv
rtl/dedup/gsk_dedup_bloom.sv
rtl/dedup/gsk_dedup_gen.sv
rtl/dedup/gsk_dedup_store.sv
rtl/dedup/gsk_dedup_table.sv
rtl/dedup/gsk_dedup_report.sv
rtl/dedup/gsk_dedup.sv
rtl/exact/gsk_exact_pkg.sv
rtl/exact/gsk_exact_table.sv
rtl/sched/gsk_sched_pkg.sv
rtl/sched/gsk_sched_queues.sv
rtl/sched/gsk_sched_head.sv
rtl/sched/gsk_sched_window.sv
rtl/sched/gsk_sched_port.sv
rtl/sched/gsk_sched_done_fifo.sv
rtl/sched/gsk_sched_done.sv
rtl/sched/gsk_sched_session.sv
rtl/sched/gsk_sched_entries.sv
rtl/sched/gsk_sched_action.sv
rtl/sched/gsk_sched_hseg.sv
rtl/sched/gsk_sched_pick.sv
rtl/sched/gsk_sched_requeue.sv
rtl/sched/gsk_sched_append.sv
rtl/sched/gsk_sched_ready.sv
rtl/sched/gsk_sched_stats.sv
rtl/sched/gsk_sched_risk.sv
rtl/sched/gsk_trigger_sched.sv
rtl/build/gsk_build_pkg.sv
rtl/build/gsk_build_sum.sv
rtl/build/gsk_build_stream.sv
rtl/build/gsk_build_cfg.sv
rtl/build/gsk_order_build.sv
rtl/tcp_tx/gsk_tcp_tx_pkg.sv
rtl/tcp_tx/gsk_tcp_tx_select.sv
rtl/tcp_tx/gsk_tcp_tx_announce.sv
rtl/tcp_tx/gsk_tcp_tx_event.sv
rtl/tcp_tx/gsk_tcp_tx_hdr.sv
rtl/tcp_tx/gsk_tcp_tx_ack.sv
rtl/tcp_tx/gsk_tcp_tx.sv
rtl/retx/gsk_retx_pkg.sv
rtl/retx/gsk_retx_wr.sv
rtl/retx/gsk_retx_list.sv
rtl/retx/gsk_retx_rd.sv
rtl/retx/gsk_retx_port.sv
rtl/retx/gsk_retx_timer.sv
rtl/retx/gsk_retx_request.sv
rtl/retx/gsk_retx_handoff.sv
rtl/retx/gsk_retx_drain.sv
rtl/retx/gsk_retx.sv
rtl/tcp_rx/gsk_tcp_rx_pkg.sv
rtl/tcp_rx/gsk_tcp_rx_parse.sv
rtl/tcp_rx/gsk_tcp_rx_read.sv
rtl/tcp_rx/gsk_tcp_rx_snd_table.sv
rtl/tcp_rx/gsk_tcp_rx_sess.sv
rtl/tcp_rx/gsk_tcp_rx.sv
rtl/mac_tx/gsk_mac_tx_pkg.sv
rtl/mac_tx/gsk_mac_tx_arb.sv
rtl/mac_tx/gsk_mac_tx_enc.sv
rtl/mac_tx/gsk_mac_tx.sv
rtl/host_if/gsk_host_if_pkg.sv
rtl/host_if/gsk_host_if_axil.sv
rtl/host_if/gsk_host_if_risk.sv
rtl/host_if/gsk_host_if_regs.sv
rtl/host_if/gsk_host_if_stats.sv
rtl/host_if/gsk_host_if_time.sv
rtl/host_if/gsk_host_if_rx_fixed.sv
rtl/host_if/gsk_host_if_rx_raw.sv
rtl/host_if/gsk_host_if_rx_pay.sv
rtl/host_if/gsk_host_if_rx.sv
rtl/host_if/gsk_host_if_queue.sv
rtl/host_if/gsk_host_if_tx_raw.sv
rtl/host_if/gsk_host_if_tx.sv
rtl/host_if/gsk_host_if.sv
rtl/risk/gsk_risk_cfg.sv
rtl/risk/gsk_risk_check.sv
rtl/risk/gsk_risk_exposure.sv
rtl/risk/gsk_risk.sv
rtl/top/gsk_toe.sv
