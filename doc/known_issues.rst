Known issues
============

This is the one list of what is missing, failing or weak in the block. Every
failing test stays in the suite and is marked here with xfail and its name, so the
test runner reports it as XFAIL and does not fail ``make test`` on it. A test
that starts to pass is reported as XPASS, and its line then leaves this list.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``xfail: tc_model_abort_ack``
     - No aborted frame carries the TCP acknowledgment field. The order
       starts 19 cycles after the last patch byte (``tm_latency``), and the
       bad verdict then arrives within a few cycles of the start character,
       before the TCP header has left. The case of an acknowledgment that
       left only in an aborted header is therefore not reached.
   * - ``xfail: tc_spec_random``
     - With seed 1 the random stimulus places a duplicate copy (cycle 79,571)
       within the close margin of its dedup window, and the model rejects
       the run as ambiguous stimulus. No check of the block fails. The abort
       reports match the model's aborts.
   * - ``xfail: tc_remove_during_speculation``
     - A remove that arrives while an order of the session is issued
       speculatively fires the retransmit manager's assertion
       ``no_new_segment_while_removed`` and stops the simulation. The
       specification lets the frame on the wire commit before the removal
       proceeds.
   * - ``xfail: tc_spec_swap_two_counts``
     - With seed 2 the second generation close does not come at the
       8,192nd commit (``DST_COMMIT`` 8,192, ``DST_SWAP`` 1), so a copy after
       the window of an ID from before the first close is dropped. Seeds 1
       and 3 close at the 8,192nd commit.
   * - ``xfail: tc_retx_rto_halt``
     - No segment is resent on RTO, so the session never halts and no
       ``SEV_RTO_HALT`` is reported. The remove that follows completes
       without ``REC_UNACKED`` records, and its ``SEV_REMOVED`` carries zero
       in the ``ACK`` word instead of ``snd_nxt``.
   * - ``xfail: tc_persist_zero_window``
     - No persist probe leaves while the peer's window is zero. The head
       segment leaves only when the window update arrives.
   * - ``xfail: tc_model_short_window_persist``
     - No persist probe leaves while the window is smaller than the head
       segment, so after the lost update the session never sends again
       (DR-4).
   * - ``xfail: tc_model_close_drain``
     - A remove with unacknowledged data completes at once, without a resend
       or a handoff to the host, and its ``SEV_REMOVED`` carries the old
       ``snd_una`` and zero as ``ACK``. After a FIN the lost orders are never
       resent.
   * - ``xfail: tc_retx_seq_wrap``
     - The segments lost around the 2^32 wrap, and the lost last segment of
       a later burst, are never resent.
   * - ``xfail: tc_model_retx_pin``
     - No segment is resent, so an ACK never meets a resend that waits for
       the port. Every speculative order that is cancelled before its start
       character still gives a ``REC_ABORT`` report (8 reports for no aborted
       frame).
   * - ``xfail: tm_throughput_loss``
     - Segments lost on the port are never resent, so the sessions' streams
       stop at their first loss and the figures are not meaningful.
   * - ``xfail: tm_throughput_retx``
     - Segments lost on the port are never resent. Both ports stay at line
       rate (``make test``), but without a resend in the window.
   * - ``xfail: tc_retx_random``
     - Segments lost on the port are never resent, so every session's stream
       stops at its first loss. An ACK ahead of ``snd_nxt`` that arrives while
       the session has data segments to send is answered in those segments,
       not with the pure ACK that the specification asks for.
   * - ``xfail: tc_host_report_line_rate``
     - While the host drains one beat in ten, no unsent report is lost and
       sent reports are dropped and counted as specified. Once the host
       stops, unsent reports keep their in-flight entries, copies then find
       no free entry, and the dedup front's four-deep overload report queue
       overflows, which stops the simulation on the assertion
       ``overload_has_room`` (cycle 45,000 with seed 1).
   * - ``xfail: tc_counters``
     - Of 141 counters checked against the model, four differ. ``TST_BYTES``
       counts 32-bit words (the sum of each frame's bytes rounded up to a
       multiple of four) instead of bytes. ``DST_COMMIT`` counts sent orders
       only (54 of 67 recorded IDs), leaving out IDs recorded by a retirement.
       ``DST_DROP`` reads 10 for 5 entries left without a good copy, and the
       5 extra match the late copies that the exact table dropped as
       duplicates.
   * - ``xfail: tc_quantum_zero``
     - A write that leaves a DWRR quantum of ``QUANTUM_0`` or ``QUANTUM_1`` at
       0 answers OKAY and takes effect on both ports, where it must answer
       SLVERR and change nothing. The class is then never served.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Retransmission at the top level
     - The retransmit manager resends on RTO and on the third duplicate ACK
       and runs the persist timer from the scheduler's ``wnd_blocked``, but
       ``probe_valid``, ``halt_valid`` and ``release_valid`` have no reader
       yet. No top-level test forces a retransmission.
   * - Session handoff at the top level
     - ``hoff_ready`` is tied to zero until the host interface takes
       ``REC_UNACKED`` records, so a removed session that was halted with
       data outstanding never completes its removal at the top level, and
       its port's reader stops resending meanwhile. The unit testbench
       covers the handoff.
   * - Retransmission
     - RTO timer wheel, fast retransmit on the third duplicate ACK and
       persist probes are not built. The retransmit buffer is written and
       freed on acknowledgment but never read, so synthesis removes its data
       macros until the read path exists.
   * - Session handoff
     - The scheduler's ``i_halt_valid`` and ``i_release_valid`` are tied to
       zero at the top level, and its ``o_wnd_blocked`` is not read, until the
       retransmit manager drives and takes them.
       Remove and FIN stop issuing and free the session's buffered segments.
       Committed data that the peer has not acknowledged is not kept for the
       host, and the retry-limit handoff does not exist.
   * - Reordered window updates
     - Two ACKs with the same acknowledgment and different windows that
       arrive in reverse order make the RFC 9293 window rule take the older,
       smaller window (the session model's DR-19). The block then sends less
       than the peer allows and counts a shrink. The fix the model passes
       with, a right edge that never moves back, is not in the RTL.
   * - ``SEV_WND_BACK``
     - A right edge moved back is counted (``CST_WND_BACK``) but not reported
       as a session event, because TCP transmit has no event output.
   * - Coverage, formal, layout
     - Line and branch coverage, the formal proofs, ``make pnr`` and the
       equivalence check of routed netlists have not been run.
   * - Dedup unit testbench
     - The dedup front's unit testbench checks against a transaction-level
       model written in SystemVerilog inside the testbench, not against the
       C++ reference model of the top-level harness.
   * - Model counterexample tests
     - The top-level tests that the protocol models' counterexamples call for
       (the ``tc_model_*`` tests of the models document) are not written.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - State
   * - Feed receive to dedup front
     - The header event leaves feed receive from logic on its delineation
       register rather than from a register, and the dedup front hashes the
       ID before its compare register. The path crosses the unit boundary,
       so the unit runs time it only against the 960 ps port budgets. The
       full design has not been synthesized since the dedup front moved its
       compare register.
   * - Full design
     - Synthesis of the full design meets 312.5 MHz at the slow corner with
       only +28 ps before placement, so layout may open the scheduler's and
       the dedup front's worst paths. Layout has not been run.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - Flop arrays over 4,096 bits
     - The match fields of the TCP receive session table (4,224 bits) are
       flops, because every bit is compared in parallel.
   * - Out-of-range reads
     - Elaboration of ``gsk_toe`` warns that indexed reads in the scheduler
       can pass the end of arrays that are not a power of two deep. The
       indices stay in range in every test.
     - Elaboration warns that indexed reads in feed receive, MAC transmit
       and the host interface can pass the end of arrays that are not a power
       of two deep. The indices stay in range in every test.
   * - Macro models
     - The wrappers' simulation models hold read data between reads. The
       platform's models give X while disabled, so the wrappers rely on a
       property the real macros may not have.
   * - Macro timing
     - The platform gives macro timing at the typical corner only, so macro
       paths in the slow-corner synthesis are timed typical.
   * - Redundant pure ACK
     - A pure ACK already offered to the MAC cannot be withdrawn. If a data
       segment of the same session is granted ahead of it and no other
       session of the port has an ACK due, the pure ACK still leaves and
       repeats the acknowledgment the segment carried.
   * - Pure ACK after a halt or release
     - For the same reason, a pure ACK offered before its session is halted
       or released still leaves for that session when no other session of
       the port has an ACK due at the grant.
   * - Window shrink with an equal update
     - A peer that shrinks its window in a segment with the same sequence
       number and acknowledgment as the last window update is taken for an
       overtaken update. Its smaller window is ignored, so the block may send
       beyond the new edge until a newer update arrives.
   * - Deadline origin
     - The dedup front's arrival cycle is that of the header compare, not
       of the copy's start character, so the scheduler counts ``DEADLINE``
       from a point later by the cycles from the start character to the
       compare. An order can therefore be offered that many cycles past its
       deadline. No test measures the offset.
   * - Template in use
     - A template counts as in use from the grant of an order to its last
       payload read, and while the scheduler holds it (``i_tpl_held``).
   * - Halt and release in TCP receive
     - The nets ``halt_valid`` and ``release_valid`` of ``gsk_toe`` are tied
       to zero until the retransmit manager drives them. A removed session
       therefore stays installed in TCP receive, and keeps receiving, until
       it is installed again.
   * - Parked ``snd_nxt`` update
     - The ``snd_nxt`` RAM of TCP receive parks an update that meets an
       install of another session. If a second install meets both a parked
       update and a new one, the parked update is lost, which the assertion
       ``park_never_overrun`` flags. That needs updates in every cycle
       between two installs.
   * - Resend after a halt
     - A resend that is already offered to the MAC when its session halts
       cannot be withdrawn and still leaves, one frame of the session.
       Resends queued behind it are dropped (``retx_halt``).
   * - One resend request at a time
     - Each port's reader serves one request at a time, so a long RTO
       round of one session delays the fast retransmit of another session
       on that port by up to the length of the round.
       payload read. An order that is offered but not yet granted does not
       hold it.
   * - Counters without a test
     - No top-level test checks an exact non-zero value of these counters:
       ``FST_PREAMBLE_ERR``, ``FST_LONG``, ``FST_SHORT``, ``FST_IP_HDR_ERR``,
       ``FST_UDP_LEN_ERR``, ``FST_MAC_MISMATCH``, ``FST_SEQ_OS``,
       ``DST_DUP_COMPARE``, ``DST_OVERLOAD``, ``DST_SWAP``,
       ``DST_EXACT_FULL``, ``DST_POSSIBLE_DUP``, ``XST_INSERT_FULL``,
       ``XST_SCRUB``, ``SST_ROLLBACK``, ``SST_WND_BLOCK``, ``CST_WND_UPD``,
       ``CST_WND_BACK``, ``BST_ROLLBACK``, ``RST_TRIMMED``, ``RST_NO_ROOM``,
       ``RST_BUF_FULL``, ``RST_ACK_AHEAD``, ``TST_RETX``, ``TST_ABORTS`` and
       ``HST_RX_DROP_RAW``. ``tc_counters`` checks most of them at zero.
       ``tc_basic_sf``, ``tc_peer_data`` and ``tm_bloom_fp`` check
       ``DST_DUP_COMPARE``, ``RST_TRIMMED``, ``RST_NO_ROOM`` and ``DST_SWAP``
       only within a sum or a bound, and no test reads ``CST_WND_UPD``.
       segment of the same session is granted ahead of it, the pure ACK
       still leaves and repeats the acknowledgment the segment carried.
   * - DWRR quantum
     - A quantum of 0 is not refused, and a backlogged class with quantum 0 is
       never granted.
   * - Template in use
     - The scheduler exports ``o_tpl_held`` on the net ``tpl_held``, but the
       order builder does not read it yet, so a template named only by a
       queued trigger can still be rewritten and enabled again.
   * - Arrival cycle
     - The dedup front stamps ``arrival_cyc`` from its own cycle counter,
       started by the same reset as the host interface's counter.
   * - Pure ACK after an abort
     - Every abort, including an order that never started, is followed by a
       pure ACK of the session although no acknowledgment is due. The
       speculation tests allow the duplicate ACKs this shows in the packet
       check.
   * - Exact-table buckets
     - The specification does not define the exact table's bank hashes, so
       no top-level test fills a bucket pair. ``OUT_EXACT_FULL`` and
       ``OUT_POSSIBLE_DUP`` are not tested at the top level, and
       ``tc_model_same_cycle_copies`` cannot force a Bloom false positive on
       the first copy.
   * - Byte 11 to the dedup front
     - The number of cycles from byte 11 on the feed pins to the dedup
       front's generation sample is not specified. Late copies in
       ``tc_model_swap_exact_lookup`` therefore arrive at least 6 cycles
       before a close.
   * - Unacknowledged data record
     - The specification passes a removed session's unacknowledged bytes to
       the host but its record-type table has no type for them. The tests
       take ``REC_UNACKED`` as type 8, one record per segment, with the
       segment's sequence number as the first body word and its bytes after
       it.
   * - Top-level window check
     - The peer bounds every data segment by the largest ``snd_una +
       snd_wnd`` that the acknowledgments reaching the block have offered,
       not by the window the block holds. A block that keeps an older,
       smaller window is seen only in the register readback at the end of a
       test.
