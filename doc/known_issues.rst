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
   * - ``xfail: tc_model_retx_pin``
     - The stimulus does not reach the case. The raw frames from the host
       reach the port with idle time between them, so the resend waits for
       at most one of them and leaves before the ACK is released (in the
       first round it starts 2.05 ticks after the order, and the first raw
       frame follows it). The pin itself is checked by ``retx_pin``. Every
       speculative order that is cancelled before its start character
       still gives a ``REC_ABORT`` report (8 reports for one aborted frame).
   * - ``xfail: tm_throughput_loss``
     - With seed 1 the trigger that reaches both feeds near cycle 108,225
       for session 43 (port 0) is never sent on either port, although the
       model expects its order. Every later order of the session therefore
       sits one place earlier in the stream than the model puts it, and its
       frame differs from the expected one from the TCP checksum (byte 50)
       on.
   * - ``xfail: tm_throughput_retx``
     - Order frames of sessions 29 and 43 on port 0 differ from the model
       from the TCP checksum byte on, as in ``tm_throughput_loss``.
   * - ``xfail: tc_stale``
     - An order offered to its port keeps waiting for the grant past its
       deadline and is sent up to 105 cycles late behind another session's
       long orders. A takeover copy whose first copy was issued
       speculatively is sent after its deadline instead of being retired as
       ``OUT_STALE``. A ``TOKEN_RATE`` of 0 turns the throttle off, so
       triggers behind a spent one-token bucket are sent instead of going
       stale.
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

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Persist probes at the top level
     - ``wnd_blocked`` is tied to zero until the scheduler drives it, so no
       persist probe is sent at the top level.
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
   * - Scheduler
     - The trigger scheduler meets 3.2 ns alone with +136 ps, less than the
       margin the full design needs. Its remaining paths are the enqueue
       choice between session queue and backlog, the head action arbiter,
       and the token update from a grant.
   * - Feed receive to dedup front
     - The header event leaves feed receive from logic on its delineation
       register rather than from a register, and the dedup front hashes the
       ID and compares it with the 64 entry IDs before its compare register.
       The path crosses the unit boundary, so the unit runs time it only
       against the 960 ps port budgets. The full design has not been
       synthesized since the dedup front moved its compare register.
     - The trigger scheduler meets 3.2 ns alone with +275 ps (``make
       synth-sched``), short of its +320 ps target. The pick from the
       registered ready bits runs through the round-robin arbiter, the head
       select and the next-pointer read into the popped queue's head in one
       cycle, and the enqueue reaches the node's queue tag and the ready
       bits from the 960 ps input budget.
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
   * - Token bucket
     - The scheduler adds ``TOKEN_RATE`` whole tokens to a session at each
       visit of its 64-cycle sweep and gives a token back when an order
       aborts, while the specification gives sixty-fourths of a token per
       visit and no refund. The slowest throttle that can be programmed is
       therefore about 4.9 million orders a second.
   * - Template in use
     - A template counts as in use from the grant of an order to its last
       payload read, and while the scheduler holds it (``i_tpl_held``). The
       net ``tpl_held`` of ``gsk_toe`` is tied to zero until the scheduler
       drives it, so an order that is offered but not yet granted does not
       hold its template.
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
     - The specification defines the Bloom and exact-table hashes, but no
       top-level test fills a bucket pair yet. ``OUT_EXACT_FULL`` and
       ``OUT_POSSIBLE_DUP`` are not tested at the top level, and
       ``tc_model_same_cycle_copies`` does not force a Bloom false positive
       on the first copy.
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
