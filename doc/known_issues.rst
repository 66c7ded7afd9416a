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
   * - ``xfail: tm_latency``
     - The idle-port latency from the last trigger field byte to the order's
       start character is 19 cycles against the target of 12 (``make test``,
       measured with speculation enabled). The units add registers beyond the
       seven-stage budget: feed receive to the fields event, the dedup status
       update, and a MAC that starts a frame only once its first payload beat
       is valid. The scheduler's offer two cycles after the head's last
       condition left the figure at 19 cycles, so the speculation test's wait
       for the promised verdict may also bound it.
   * - ``xfail: host_if_unit``
     - A trigger report of the sent kind arrives that the testbench no longer
       expects, when a random stream puts an unsent and a sent report on the
       same session in one round. The host interface gives unsent reports
       strict priority, and the testbench then takes the earlier sent report
       of that session as dropped. The same failure is seen on the unchanged
       host interface with other random streams. The scheduler counter
       ``SST_CAP_WAIT`` lengthened the counter block and moved the stream.
   * - ``xfail: host_if_unit_seed2``
     - The same failure as ``host_if_unit``.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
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
   * - Speculative abort at the top level
     - No top-level test aborts a speculative order on the wire and takes
       over with the other feed's copy. The scheduler's unit testbench covers
       the abort, the rollback and the resend.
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
   * - Overload reports
     - Overload reports cannot be held back at the feeds. A host that stops
       draining reports for good overflows the dedup front's four-deep
       overload queue, which an assertion flags.
   * - Flop arrays over 4,096 bits
     - The dedup entry status (5,440 bits), the TCP receive session table
       (about 4,200 bits) and the host counters (4,640 bits) are flops,
       because every bit is read or stepped in parallel.
   * - Out-of-range reads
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
