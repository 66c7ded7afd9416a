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
   * - ``xfail: retx_unit_macros``
     - The retransmit manager's testbench reads the data RAM and the link
       RAM through the hierarchical path of the flop array
       (``g_flops.mem``), which does not exist when the wrappers map to
       macros, so the testbench does not elaborate with ``GSK_MACROS``.
   * - ``xfail: retx_withheld_macros``
     - Same cause as ``retx_unit_macros``.
   * - ``xfail: tc_withheld_ack``
     - The retransmit counter ``BST_CAP_HIT`` stays at zero while a session
       waits at its block cap. The scheduler enforces the cap from the
       exported block counts, so the retransmit manager never sees a segment
       wait. The session itself stops at its cap and the other sessions keep
       sending, as the test checks.
   * - ``xfail: tc_spec_late_faults``
     - An order whose verdict turns bad after issue but before its start
       character is reported with ``REC_ABORT`` (``ORDER`` time zero) and
       counted in ``TST_ABORTS``, although no frame started (9 of 48 abort
       reports with seed 1). Every abort report must name a frame that was
       aborted on the wire. The aborts on the wire, the takeover, the
       sequence state and the peer's stream are correct.
   * - ``xfail: tc_model_takeover_session``
     - Abort reports and ``TST_ABORTS`` for orders that never started, as
       for ``tc_spec_late_faults``. The takeover order leaves on the good
       copy's session.
   * - ``xfail: tc_model_abort_ack``
     - Abort reports and ``TST_ABORTS`` for orders that never started, as
       for ``tc_spec_late_faults``. No aborted frame carries the TCP
       acknowledgment field either. The order starts 19 cycles after the
       last patch byte (``tm_latency``), and the bad verdict then arrives
       within a few cycles of the start character, before the TCP header
       has left.
       The case of an acknowledgment that left only in an aborted header is
       therefore not reached.
   * - ``xfail: tc_spec_random``
     - Abort reports and ``TST_ABORTS`` for orders that never started, as
       for ``tc_spec_late_faults`` (185 of 426 reports with seed 1). The
       three dedup invariants hold over the run.
   * - ``xfail: tc_remove_during_speculation``
     - A remove that arrives while an order of the session is issued
       speculatively fires the retransmit manager's assertion
       ``no_new_segment_while_removed`` and stops the simulation. The
       specification lets the frame on the wire commit before the removal
       proceeds.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Retransmission at the top level
     - The retransmit manager resends on RTO and on the third duplicate ACK
       and runs the persist timer, but at the top level ``wnd_blocked`` is
       tied to zero until the scheduler drives it, so no persist probe is
       sent, and ``probe_valid``, ``halt_valid`` and ``release_valid`` have
       no reader yet. No top-level test forces a retransmission.
   * - Session handoff at the top level
     - ``hoff_ready`` is tied to zero until the host interface takes
       ``REC_UNACKED`` records, so a removed session that was halted with
       data outstanding never completes its removal at the top level, and
       its port's reader stops resending meanwhile. The unit testbench
       covers the handoff.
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
     - A resend that is already offered to the MAC or queued in the reader
       when its session halts still leaves, up to two frames per port.
   * - One resend request at a time
     - Each port's reader serves one request at a time, so a long RTO
       round of one session delays the fast retransmit of another session
       on that port by up to the length of the round.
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
