Coverage
========

Line and branch coverage of the RTL is measured by Verilator on the unit and
top-level tests. ``make test`` builds every Verilator test (``sv-vl`` and
``cpp`` kinds) with ``--coverage-line --coverage-user``, so one build of each
testbench serves both its tests and the coverage. Each test writes
``build/coverage/NAME.dat`` and a record of its result and of a digest of
every file and setting that its build and run depend on. The digest is taken
before the build reads the files. The SystemVerilog tests in the simulator
count no coverage.

``make coverage`` merges these files with ``verilator_coverage``, applies the
exclusions, and prints the table below and every cover point with its hit
count. It refuses to report a figure when a Verilator test of
``dv/tests.list`` has no coverage file, when the digest of a file no longer
matches the sources and settings, or when the test's last run did not pass.
The target is 90 % of lines and 90 % of branches, for the whole design and for
every unit, and every cover point that is not excluded must be hit at least
once. A unit below target or a missed cover point fails ``make coverage``
unless the known issues list it as ``xfail: coverage-UNIT`` or ``xfail: NAME``
with its reason. It is then reported as XFAIL, and as XPASS once it is met.

Measurement
-----------

A unit is a folder under ``rtl/``. The unit ``common`` also holds
``rtl/gsk_pkg.sv``, and ``top`` is ``rtl/top/``. Files under ``dv/`` are not
counted.

A line counts when Verilator places a line or branch point on it, and it is
hit when any of those points is hit in any test and any instance. Branches
are Verilator's branch points (both arms of every ``if`` and of every
conditional operator) and the items of every ``case``, which Verilator counts
as line points. A branch is hit when any instance hits it in any test.

Exclusions are listed, each with its reason, in
``dv/coverage/exclusions.txt``. An entry names a line with its source text,
a whole function, or a cover point, and ``make coverage`` fails when the text
no longer matches or the entry matches no coverage point. The line entries
are constant functions that are called for a ``localparam`` alone
(``pick_shape`` of the RAM wrappers, ``index_masks`` of the round-robin
arbiter, ``rw_def`` and ``rw_table`` of the register file, ``block_bases`` of
the counter bank). Their bodies run at elaboration and never in simulation.

An excluded cover point stays in the build and its hits are still reported.
It leaves the count of cover points, and a hit fails ``make coverage``,
because the hit would show that its reason is wrong. The only such entry is
``cp_abort_late``. ``ABORT_LATE`` is a defensive path that no legal input
reaches, because an order is sent ahead of its verdict only when the verdict
is certain to come first. Feed receive gives every verdict by its promised
cycle, and the scheduler sends a head with an unknown verdict only when that
cycle plus the 4-cycle abort latency lies before the first FCS byte of the
order at its earliest start. A copy that can be sent has at most 32 bytes
after its last patch byte (byte 11 without patches) and an IPv4 length that
matches its UDP length. Its terminate therefore follows that byte by at most
37 bytes, and its verdict by at most 13 cycles. The order starts at least 8
cycles after the same byte (the latency budget of :doc:`architecture`), and
the first FCS byte of the shortest order (54-byte header and one payload
byte padded to 60) comes 17 cycles after the start, so it is due no earlier
than 25 cycles after the last patch byte. An
order behind another frame starts later, which widens the margin. A copy
whose IPv4 length promises a later verdict fails the speculation test and
waits for its verdict. A frame that never ends gets ``VRD_LONG`` at its
promised cycle and is aborted with ``ABORT_VERDICT`` (``cp_abort_long``).

Results
-------

Figures of ``make coverage`` over the Verilator tests of ``dv/tests.list``
(309 coverage files), with the exclusions above, in the run of ``.ci/run``
that the README reports.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line %
     - Branches
     - Branch %
   * - feed_rx
     - 443 of 445
     - 99.6
     - 161 of 162
     - 99.4
   * - dedup
     - 741 of 744
     - 99.6
     - 253 of 255
     - 99.2
   * - exact
     - 188 of 188
     - 100.0
     - 45 of 45
     - 100.0
   * - sched
     - 1,505 of 1,509
     - 99.7
     - 467 of 472
     - 98.9
   * - build
     - 429 of 429
     - 100.0
     - 155 of 159
     - 97.5
   * - tcp_tx
     - 608 of 608
     - 100.0
     - 254 of 254
     - 100.0
   * - retx
     - 873 of 873
     - 100.0
     - 384 of 384
     - 100.0
   * - tcp_rx
     - 425 of 426
     - 99.8
     - 197 of 203
     - 97.0
   * - mac_tx
     - 402 of 403
     - 99.8
     - 168 of 169
     - 99.4
   * - host_if
     - 864 of 864
     - 100.0
     - 351 of 354
     - 99.2
   * - risk
     - 478 of 488
     - 98.0
     - 183 of 187
     - 97.9
   * - common
     - 233 of 233
     - 100.0
     - 83 of 83
     - 100.0
   * - top
     - 5 of 5
     - 100.0
     - 2 of 2
     - 100.0
   * - design
     - 7,194 of 7,215
     - 99.7
     - 2,703 of 2,729
     - 99.0

All 13 units and the whole design meet the target. Every cover point was
hit, apart from ``cp_abort_late``, which is excluded above,
``cp_risk_reject_takeover`` and ``cp_risk_void_reject``, which are listed in
:doc:`known_issues`, and ``cp_risk_cancel``, which ``tc_risk_cancel_sweep``
hits 67 times in its own run and which was added after that run.

Cover points
------------

The cover points are concurrent ``cover property`` statements.
Those of the top level sit in ``dv/coverage/gsk_toe_cover.sv``, a module
bound into ``gsk_toe`` in the coverage builds of the top-level tests, which
reads the ports and, by hierarchical reference, a few signals inside the
units. Those of the retransmit buffer sit in the assertion sections of
``gsk_retx_port``, ``gsk_retx_list`` and ``gsk_retx_wr`` and are hit by the
unit and top-level tests alike.

``cp_ctr_tst_underrun`` sits in ``dv/coverage/gsk_mac_tx_cover.sv``, which is
bound into ``gsk_mac_tx`` only in the coverage builds of the MAC transmit
testbench (``tb_gsk_mac_tx``). A correct block never underruns, so
``TST_UNDERRUN`` stays zero in every top-level test and the point is stated
where an underrun can legally be produced. With ``+underrun`` the testbench
starves a payload source inside a frame, and ``mac_tx_underrun_vl`` hits the
point exactly once. The test checks that ``TST_UNDERRUN`` is zero before the
starved frame and exactly one after it, and the other MAC transmit tests
check that it stays zero. The makefile's ``COVER_BIND`` names each top with
its file list of bound cover points.

``cp_records_full`` is hit in the retransmit unit test ``retx_records_full``
and in no top-level test. A write record is taken at the grant of a new
segment and retired after its frame end, once the last payload beat and the
descriptor are written, and the descriptor waits for the payload sum. In the
unit test four one-beat segments end two cycles after their grants while
their sums come eight cycles after the grant, the latest that the order
builder may return them, so two ended segments wait while the next two are
granted. At the top level the MAC holds at most two granted frames and starts
the next one only after the previous one has ended. Four records are then in
use only while two ended frames both still wait for their sums. A frame that
is sent or cancelled ends after its sum has arrived, so only two frames
aborted right after their starts, one behind the other, could do so, and no
top-level test hit the point in ``make coverage``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Hit when
   * - ``cp_fcs_fail_b_mid_frame``
     - feed A's copy is aborted for a bad FCS that arrived while feed B was
       inside a frame
   * - ``cp_copies_same_cycle``
     - header events of both feeds with the same trigger ID in one cycle
   * - ``cp_swap_during_lookup``
     - a generation swap while an exact-table lookup is outstanding
   * - ``cp_exact_full_to_host``
     - a trigger is reported to the host with ``OUT_EXACT_FULL``
   * - ``cp_ack_not_yet_sent``
     - TCP receive counts an acknowledgment for data not yet sent
       (``RST_ACK_AHEAD``)
   * - ``cp_abort_fcs``, ``cp_abort_udp_csum``, ``cp_abort_err_char``,
       ``cp_abort_long``
     - an order is aborted for a late bad verdict of that kind (a frame that
       never ends gives ``VRD_LONG``)
   * - ``cp_abort_late``
     - an order is aborted because its verdict was still unknown when the FCS
       was due (excluded, see Measurement)
   * - ``cp_takeover_after_fcs``, ``cp_takeover_after_udp_csum``,
       ``cp_takeover_after_err_char``, ``cp_takeover_after_long``
     - the other copy takes over an entry whose order was aborted, in either
       order of the takeover and the abort report, with the failed copy's
       reason being FCS, UDP checksum, error character or ``VRD_LONG``
   * - ``cp_risk_kill``, ``cp_risk_fields``, ``cp_risk_band``,
       ``cp_risk_order_qty``, ``cp_risk_order_notional``,
       ``cp_risk_open_qty``, ``cp_risk_open_notional``
     - a risk verdict on either port rejects an order for that reason
       (``tc_risk_kill_traffic`` for the kill, ``tc_risk_fields`` for the
       fields, ``tc_risk_limits`` for the band and the four limits)
   * - ``cp_risk_grow``, ``cp_risk_shrink``
     - a passing verdict adds a nonzero quantity or notional to the exposure
       (``tc_risk_limits``), and the risk unit takes the shrink of a rolled-back
       frame (``tc_risk_bad_copy_offsets``)
   * - ``cp_risk_adjust_in_check``
     - a host adjust of a session is applied in one of the six cycles after
       the check request of that session and before its verdict, so the check
       compares with the counter before the adjust
       (``tc_risk_adjust_offsets``)
   * - ``cp_risk_reject_takeover``, ``cp_risk_reject_freed``
     - the copy whose check was rejected turns bad before its trigger is
       retired with ``OUT_RISK``, and the other copy takes over the entry, or
       the entry is unlinked with no copy left (``tc_risk_random``)
   * - ``cp_risk_void_reject``
     - a frame with a rejected check ends marked failed behind an earlier
       frame of its session, so the reject is void (``tc_risk_void_reject``)
   * - ``cp_risk_wire_abort``, ``cp_risk_cancel``
     - an order port ends an order with ``ABORT_RISK`` after its start
       character (``tc_risk_short_templates``), or cancels a granted order
       with ``ABORT_RISK`` before it (``tc_risk_cancel_sweep``)
   * - ``cp_persist_zero_window``, ``cp_persist_short_window``
     - a persist probe with the last announced window zero, or open but too
       small for the head segment
   * - ``cp_rto_backoff``
     - a retransmission timeout of a session that has already timed out
       once, so its timeout has backed off
   * - ``cp_rto_retry_limit``
     - a session reaches the retry limit and halts
   * - ``cp_fast_retransmit``
     - a fast retransmit request is taken by a port's reader
   * - ``cp_seq_wrap_new``, ``cp_seq_wrap_resend``
     - a new or resent segment whose sequence range crosses 2^32
   * - ``cp_drain_remove``, ``cp_drain_fin``
     - a session is released after a remove command, or after the peer's FIN
       (a remove that follows the FIN still counts as a close by FIN)
   * - ``cp_handoff_remove``, ``cp_handoff_fin``
     - unacknowledged payload is handed to the host after a remove or a FIN
   * - ``cp_reset_feed_mid_frame``, ``cp_reset_port_rx_mid_frame``,
       ``cp_reset_port_tx_mid_frame``, ``cp_reset_host_rx_busy``
     - the reset is asserted while a feed frame or an order-port frame is
       arriving, while an order port is sending, or while a host record is
       offered
   * - ``cp_reset_first_cycle_axil``, ``cp_reset_first_cycle_feed``,
       ``cp_reset_first_cycle_port_rx``, ``cp_reset_first_cycle_host_tx``
     - an AXI4-Lite address, a feed start character, an order-port start
       character or a host transmit word in cycle 0 after a reset
   * - ``cp_ctr_*`` (101 points)
     - the increment of each statistics counter kind on any feed or port, so
       the counter reaches a non-zero value (``TST_BYTES`` is taken from the
       MAC's byte count, and ``TST_UNDERRUN`` from the MAC transmit
       testbench)
   * - ``cp_ring_empty``, ``cp_free_and_alloc_same_cycle``
     - every block of a port is in use, and a block is freed in the cycle in
       which another is taken
   * - ``cp_pinned_segment_requeued``, ``cp_commit_while_list_empties``,
       ``cp_first_block_committed_again``, ``cp_abort_job_waits``
     - an acknowledged segment that a reader holds is walked again later, a
       commit meets the walk that empties its session's list, a segment of
       the walked session commits on the first block of the segment being
       freed, and an aborted segment's blocks wait for a walk in progress
   * - ``cp_aborted_before_last_block``, ``cp_records_full``
     - an aborted segment returns fewer blocks than it reserved, and all four
       write records are in use
   * - ``cp_handoff_waits_for_new``
     - the handoff of a halted, removed session waits for a new segment of
       the session that was offered or granted and has not yet retired
   * - ``unaligned_read_seen``, ``unaligned_write_seen``
     - AXI4-Lite accesses with an unaligned address
