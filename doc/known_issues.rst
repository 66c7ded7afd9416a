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
   * - ``xfail: tc_risk_random``
     - Every verdict seen at the pins, every exposure read and every risk
       counter matches the reference model, but the test's own stimulus
       guard fails: the limits bind for 29.2 % of the checks where the test
       asks for about 10 %. The stimulus needs new limits, and the guard is
       kept.
   * - ``xfail: tc_risk_random_macros``
     - As ``tc_risk_random``, with the RAM macro models.
   * - ``xfail: tc_risk_void_reject``
     - The stimulus does not reach a void reject. In every round order 1
       is cancelled as stale at its grant, but order 2 is never rejected on
       open quantity before that, because the port holds one offer and
       order 2 is not picked until order 1 has left it. The test needs
       another way to hold a passed order at a busy port. No output of the
       block disagreed with the model.
   * - ``xfail: tc_risk_void_reject_macros``
     - As ``tc_risk_void_reject``, with the RAM macro models.

Coverage
--------

``cp_abort_late`` is excluded, with its reason, in
``dv/coverage/exclusions.txt``. Two cover points of the risk check are not
hit by any test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Reason
   * - ``xfail: cp_risk_reject_takeover``
     - No test rejects a copy whose trigger verdict then turns bad while
       the other feed's copy is present, so the takeover after a reject is
       checked only by the scheduler's unit test (``sched_risk``).
   * - ``xfail: cp_risk_void_reject``
     - ``tc_risk_void_reject`` does not reach a void reject (failing tests
       above). Void rejects are reached and checked only in the scheduler's
       unit test (``sched_risk``).

Not built or not run
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Risk check closure
     - The pre-trade risk check is built, connected and tested at the top
       level, and it is off after reset (``CTRL.RISK_EN``). Its closure is
       not complete: two of its top-level tests fail on their own
       stimulus and two of its cover points are not hit (above). Every unit
       is laid out on the RTL of this tree, and ``make synth``,
       ``make synth-check``, ``make gate-test`` and ``make gate-xstart``
       ran on it.
   * - Risk proof widths
     - ``formal/risk_exposure`` proves the exposure invariants of the whole
       unit with a quantity and a price of 4 bits. At the product's widths
       the solvers did not finish, so carries above 4 and 8 bits are
       covered by the unit's simulation only.
   * - Layout sizes
     - ``make pnr`` lays out every unit at the product's sizes. The layout
       sizes of ``gsk_pkg`` (``GSK_LAYOUT_SIZES``: 16 sessions, 16 in-flight
       entries, 512 blocks per port) are used by ``make pnr-quick`` and
       ``make pnr-quick-UNIT``, whose runs stay in ``build/pnr-quick`` and
       fail ``make pnr-table``. The top-level harness runs at these sizes
       in the five ``tl_sizes_`` tests and in ``tc_basic_sf``,
       ``tc_bad_copy`` and ``tc_host_segments`` (the ``_sizes`` lines), and
       the unit tests of the scheduler, the retransmit manager and the host
       interface have layout-size lines. The other unit tests and the proofs
       run at the product's sizes only, the coverage of the layout-size
       lines is merged with the rest, and the floorplan settings of the
       dedup front have not been run at these sizes.
   * - Gate-level netlist
     - ``make gate-test`` and ``make gate-xstart`` pass on the netlist of
       ``make synth`` of the RTL that ships (978,315 cells, 300 orders
       compared in ``tc_basic_sf_sim``). No routed netlist runs in the
       simulator, because the full design is laid out unit by unit only.
   * - Dedup unit testbench
     - The dedup front's unit testbench checks against a transaction-level
       model written in SystemVerilog inside the testbench, not against the
       C++ reference model of the top-level harness.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - State
   * - Full-design hold before layout
     - ``make synth-check`` gives a worst hold slack of +5.2 ps at the fast
       corner with hold into the write data pins of the RAM macros and into
       the block outputs taken out by false paths in ``syn/hold.tcl``. Into
       the macro pins the worst hold slack is -1.5 ps, from the send-state
       registers of TCP transmit with no gate between them and the readback
       macros, and the macro hold time is a flat 50 ps of the typical
       Liberty. Into the block outputs it is -59.6 ps, from registers that
       drive the pins directly. Synthesis places no hold buffer, so these
       paths are left to the layout flow, which repairs hold at the fast
       corner. The exceptions are not in ``syn/gsk_toe.sdc``.
   * - Full-design setup
     - ``make synth`` meets the clock before placement with +175.2 ps
       (978,315 cells), short of the +320 ps target of the synthesis page,
       from the first multiply stage of the risk check into its
       cross-product register. It builds with a setup
       margin of 320 ps that it removes before the reports, because without
       one synthesis sized against its own layout estimate and left nets of
       fan-out 24 to 103 in the scheduler's template lookup unbuffered, and
       one RTL missed by -179.9 ps. The margin does not make synthesis buffer
       those nets, so layout times them differently, and the units and the
       synthesis inside ``make pnr-UNIT`` are built without it.
   * - Unit ports
     - Under the unit budgets with the skew allowance of the synthesis page,
       the synthesis step of each layout run of the results gives these
       worst setup slacks at the slow corner: exact table +496, TCP
       transmit +489, MAC transmit +463, retransmit manager +461, host
       interface +313, TCP receive +305, risk check +277, order builder
       +247, dedup front +241, feed receive +212 and trigger scheduler
       +157.
   * - TCP transmit ACK-due pick
     - The worst path of ``make synth-tcp_tx`` runs from the registered due
       flags of the ACK unit through the round-robin pick at a grant into the
       void flag of the port's header pipeline (+229 ps, depth 54). In the
       timing report most of the path is a chain of AND gates, which
       synthesis builds to save area while the clock is met, and it had
       +393 ps in a run in which only the readback mask differed. In
       ``make synth`` on the full design the same path has +445.1 ps
       (depth 42).
       The event pipeline's worst path, into the window announcement
       register, has +870 ps, and its outputs leave from registers or through one gate
       (``o_ack_evt_ready`` +582, ``o_rd_state`` +458).
   * - Order builder field store read
     - ``o_fld_rd_valid`` leaves through the pick between the two ports'
       lookup queue heads (+310 ps in ``make synth-build``), and
       ``o_fld_rd_entry`` and ``o_fld_rd_copy`` have +359 ps.
   * - Feed receive header
     - ``o_hdr_valid`` is the AND of registered terms, among them the
       delineation valid bit, whose fan-out of 44 takes most of the budget
       (+308 ps in ``make synth-feed_rx``). The other header fields have
       +543 ps. A further register on the header event would add a cycle
       to the latency of every trigger (architecture page).
   * - Dedup front reports
     - ``o_trig_rpt``, ``o_sent_rpt`` and ``o_abort_rpt`` leave from
       registers, and ``o_action_done_ready`` is one AND gate behind
       registers. The worst path of ``make synth-dedup`` (+200 ps, depth 23)
       runs from ``i_done`` through the 64-entry ID read mux into the
       report stage's ID register.
   * - Host interface read data
     - ``o_hseg_rd_data`` leaves through the bank mux behind the host
       segment macros and is met by the split at 1,200 ps in
       ``syn/gsk_toe.sdc`` instead of a register (+601 ps in
       ``make synth-host_if``). The read requests ``i_hseg_rd_valid``,
       ``i_hseg_rd_slot`` and ``i_hseg_rd_addr`` drive the read pins of the
       macros directly, and a layout run with less hold repair to spare left
       them at -172.7 ps of hold. A register on either side would add a
       cycle to the order builder's read. ``o_hseg`` leaves from a
       register and does not need the 1,200 ps split that the constraints
       also give it. Logic added behind ``i_hseg_rd_data`` in the order builder must
       fit in the 2,000 ps that the split leaves it.
   * - Dedup front layout
     - The unit's floorplan settings (macro fence, clock pin, density 0.50)
       have not been run at the layout sizes.
   * - Hold margins after layout
     - Every unit meets hold at both corners, but the exact table keeps
       only +11.8 ps at the fast corner, the order builder +18.5 ps and the
       retransmit manager +19.5 ps. A unit output must hold against the clock at the
       unit's reference pin, and that clock's arrival moved by up to 32 ps
       between the repair and the extracted wires in earlier runs (layout
       page). The repair margin of 40 ps covers that move in every run of
       the results, with the least to spare in the retransmit manager.
   * - Unit clock reference
     - The reference of the unit port delays is the flip-flop of median
       insertion delay in the unit's own tree, which stands in for the
       balanced tree of the whole block. No tree of the whole block is
       built, so the 40 ps skew allowance between units is an assumption,
       not a measured figure. Where a unit's flip-flops spread widely (the
       dedup front from 233 ps to 565 ps, the host interface from 215 ps to
       557 ps), outputs of the early flip-flops take hold buffers and inputs
       to the late ones lose setup against the median.
   * - Macro timing
     - The platform gives macro timing at the typical corner only, so macro
       paths in the slow-corner synthesis are timed typical.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - Module length
     - ``gsk_trigger_sched`` has 669 lines of logic before its assertions
       and ``gsk_host_if_regs`` 651, above the house limit of about 600.
       The scheduler's takeover pick, requeue, ready bits, port picks, done
       FIFOs, statistics and risk record are submodules of their own, and
       most of what is left is declarations and port maps, which the risk
       check's ports made longer. No further boundary has been split out.
   * - Removal hold after an offer
     - The retransmit manager holds a removal or a handoff while an order
       of the session is between its pick and its offer. With
       ``CTRL.SPEC_EN`` set, a checked order keeps that hold until the cycle
       after its verdict although it was offered earlier, which delays the
       removal by up to 8 cycles and changes no outcome.
   * - Flop arrays over 4,096 bits
     - The match fields of the TCP receive session table (4,224 bits) are
       flops, because every bit is compared in parallel.
   * - Order after a halt
     - An order or host segment that the port granted before its session
       halts is still sent or aborted. Behind a long frame it can start after
       the session's halt record has reached the host, because the scheduler
       does not cancel a granted new segment when its session halts. Its
       bytes reach the host as ``REC_UNACKED`` when the session is removed
       (``tc_halt_granted_order``, and ``tc_halt_granted_variants`` for a
       SYN, the retry limit, a granted host segment and a reinstall of the
       session index after the removal). A reinstall after a SYN or
       retry-limit halt and a granted order aborted on the wire are not
       played. The grant cannot be seen at the pins, so these tests infer it
       from the trigger's outcome, and for the host segment from timing
       alone.
   * - Cost of a void frame
     - A pure ACK or retransmit that is void at its start is cancelled, not
       taken back at its grant, so the port stays idle while the MAC drains
       its 14 header beats, and the payload of a retransmit as well.
   * - Resend of acknowledged data
     - A retransmit is void only when its session has stopped. A segment that
       the peer acknowledges between its selection and its grant is still
       resent whole, which ``tc_model_retx_pin`` expects to see.
   * - One resend request at a time
     - Each port's reader serves one request at a time, so a long RTO round
       of one session delays the fast retransmit of another session on that
       port by up to the length of the round.
   * - Window shrink with an equal update
     - A peer that shrinks its window in a segment with the same sequence
       number and acknowledgment as the last window update is taken for an
       overtaken update. Its smaller window is ignored, so the block may send
       beyond the new edge until a newer update arrives. The two cases look
       the same in the header, and the rule keeps an overtaken update from
       moving the edge back (TCP transmit page). The peer drops the bytes
       beyond its edge and they are resent. A peer that closes its window
       to zero this way and repeats the same acknowledgment lets the
       retransmissions run to ``RETRY_LIMIT``, which halts a live session.
       No test plays that case.
   * - Counters checked by difference or in one test
     - ``tc_counters_overload`` checks ``SST_WND_BLOCK`` only as the
       difference of two waits on closed windows, which must equal the
       difference of the two waits at the pins, and bounds each wait. The
       specification does not give the cycle from which a head waits or the
       cycle in which a window update reaches it. ``DST_DUP_COMPARE`` is
       checked at a non-zero value only in ``tc_dup_compare_unsent``. The
       specification gives no depth for the unsent reports taken ahead of
       the priority FIFO, so that test sends late copies only of IDs that
       ``DST_COMMIT`` has not counted, and takes the expected value from the
       decision time in each report, which must fall before or after all of
       the late copies.
   * - Commit count during a host stall
     - A retire that waits for report room already counts as a commit in
       the dedup compare, but ``DST_COMMIT`` counts it only once the dedup
       front takes it, which waits for that room. In
       ``tc_dup_compare_unsent`` (40 unsent triggers, host stalled)
       ``DST_COMMIT`` rose by 18 and stayed there, while 3 more IDs were
       decided before their late copies and counted in ``DST_DUP_COMPARE``.
       The count is complete once the host reads again.
   * - Raw store after a drop
     - A raw frame that runs out of words keeps the words it filled, and its
       place among the 32 frames, until it reaches the head of its store.
       While the host does not read, a long frame that does not fit
       therefore also costs the shorter frames behind it, which the words
       that were free could have held.
   * - Generation sample cycle
     - ``tc_gen_sample_window`` finds the phase of the generation closes
       from the block's own dedup outcomes on feed A, because a poll of
       ``STATUS.GEN_TAG`` places a close only within a few cycles. It checks
       that closes by period are exactly one period apart, that a copy on
       feed A alone and on feed B alone switch at the same offset, and that
       a feed B copy behind a feed A copy switches one cycle later, but not
       the absolute two cycles from byte 11.
   * - Send window after a shrink
     - Once the peer has moved its right edge back, the event pipeline's
       assertion ``send_nxt_within_window`` bounds ``snd_nxt`` only by the
       highest right edge that the session has held since its install. It
       does not check that no segment was issued while the usable window was
       negative.
   * - Bounded send-state proof
     - The formal check of TCP transmit's send state
       (``formal/tcp_tx_state``) is bounded at 10 cycles from reset, which
       holds an install and one commit or a few ACK events per session. The
       solver time grows about threefold per cycle, and ``abc pdr`` did not
       converge. An induction step fails on ``send_window_not_negative``
       with the stored send state unconstrained, and invariants on the state
       RAM and the pipeline's forwarding have not been written.
   * - Takeover beside a host segment
     - The specification gives the place of a takeover copy among the
       triggers of its new session, but not among host payload records of
       that session that join near the takeover decision. The reference
       model takes the cycle of the record's last accepted word as it takes
       byte 11 of a trigger, so the record goes first up to 6 cycles after
       the failed frame's end and after the takeover from 13 cycles on, and
       either order is accepted in between. ``tc_takeover_hseg_sweep``
       moves a 20-byte record from 6 cycles before to 20 cycles after that
       end on idle ports, and the block switches at 7 cycles. Busy ports,
       longer records and records with idle cycles inside are not tried.
   * - Backlog retirements under load
     - The reference model does not predict ``OUT_BACKLOG``. The loaded
       throughput tests take the block's backlog report as the outcome of a
       trigger only when the entry caps can hold at its allocation, with
       entries counted from the pins (byte 11 of the first copy to the
       report's arrival at the host, 16 cycles of slack). The check bounds
       each retirement but does not decide it exactly.
       ``tc_host_report_line_rate`` takes a backlog report for any trigger
       that arrived after the host stopped, without the cap rule, because
       the unsent reports held back by the stopped host keep their entries
       and the entry reserve is then reached.
   * - Decided after an overloaded copy
     - The reference model keeps no overloads and names the first copy of
       an ID. The top-level report check takes a report from a later copy
       of the same trigger, with that copy's feed and arrival, when the first
       copy has an overload report or when ``DST_OVL_DROP`` covers the
       missing one. The counter bounds the number of such triggers but does
       not say which trigger lost its overload report, so a block that hands
       an ID to the second copy without an overload passes while overload
       reports are being dropped. Each overload report must name a copy of
       its own ID, but an overload report of the later copy beside the first
       copy's own outcome is taken without checking that the first copy's
       entry was free by then. The order is still compared byte for byte.
   * - Formal proof of the dedup front
     - ``formal/dedup_commit`` proves the entry table with the Bloom filter
       and the exact table taken as sets, so their arrays, generation closes
       and scrub are outside the proof. The unbounded proof has two entries,
       and three entries are checked to 12 cycles only.
   * - Scheduler outputs from inputs
     - ``o_hseg_ready`` follows ``i_enq_valid`` and ``o_arrival_entry``
       follows ``i_ent_status`` in the same cycle, so these two outputs are
       not registered and their paths cross the scheduler within one cycle.
       Under the unit budgets they had -83.2 ps and -469.6 ps (depth 10) in
       ``make synth-sched``. They are met by a per-port split in
       ``syn/gsk_toe.sdc`` instead of a register. ``o_arrival_entry`` may
       leave at 1,800 ps and ``o_hseg_ready`` at 1,400 ps, and the dedup
       front's ``i_arrival_entry`` and the host interface's ``i_hseg_ready``
       arrive at the same times. The scheduler then has +316 ps (depth 14)
       and +286 ps on them. The worst path of ``make synth-dedup`` from
       ``i_arrival_entry`` has +638 ps, and that of ``make synth-host_if``
       from ``i_hseg_ready`` +635 ps. The split takes the time from
       the receivers, so logic added behind these inputs must fit in 1,400 ps
       in the dedup front and 1,800 ps in the host interface.
   * - Macro pin alignment
     - ``pnr/macro_pins.tcl`` moves a macro only for signal pins on M4 at its
       left or right edge, where every RAM macro of the platform has them.
       Its log gives a margin of 8 nm or more at every macro in the runs of
       the order builder, TCP receive, the exact table, TCP transmit and the
       retransmit manager (160 macros). In the retransmit manager the router
       still had 3,934 of 4,140 violations within 1 um of 42 macros after its
       fifth pass, and cleared them only after its eleventh.
   * - Scheduler template lookups
     - Two shared ports look up the template length and slot count of the
       in-flight entries. When more than two busy entries change template in
       one cycle, or a template used by many entries is enabled, each
       further pair waits one cycle more before it can be offered. No test
       measures this delay.
   * - Latency end point
     - ``tm_latency`` counts to the cycle in which the order's start
       character is on TXD, as the latency budget of the architecture page
       defines it. On the 32-bit interface the preamble and the start frame
       delimiter fill the first two words, so the first destination address
       byte of the same orders is on TXD two cycles later, 13 cycles after
       the last field byte of a trigger without a patch.
   * - Latency byte lanes
     - Every field ahead of the last trigger field byte has a fixed length,
       so that byte is always in lane 1 of its word, and ``tm_latency``
       cannot place it in the other three lanes with a legal trigger. Its
       20 cases are the patch counts 0 to 4 on feed A and feed B, each with
       and without a VLAN tag.
   * - Random tests with a slow host
     - ``tc_spec_random`` and ``tc_retx_random`` expect a report for every
       sent order and an abort report for every aborted frame. The block
       may drop both kinds when their FIFO is full (Host receive records),
       so these tests run only with a host that reads often enough to take
       them all (ready in 80 % of cycles).
   * - Offer after an abort
     - The nodes of an aborted frame go back to the front of their queue one
       cycle after the frame end, so that the frame end does not reach a
       takeover's removal of a node in the same cycle. The requeue holds the
       session's ready bit for its own cycle as well, so the order is offered
       again four cycles after the frame end instead of three. The
       specification gives no figure for this.
   * - Takeover wait bound
     - ``formal/sched_take`` proves by induction, at 2 sessions and 4
       entries, the bound of ``takeover_joins_soon`` (6 cycles,
       ``TAKE_WAIT_MAX``) on the take logic, ``gsk_sched_append``. The
       queues, the port marks and the returned frames follow a model of the
       scheduler's rules, which its assertions check in simulation, host
       segments use one slot per port, and two enqueues or two takeovers of
       one feed are assumed at least 8 cycles apart, where the frame format
       keeps them more than 10 apart.
   * - Drain count of a removed session
     - ``formal/sched_drain`` proves by induction, at 2 sessions, 2 ports
       and 4 entries, that the drain count of ``gsk_sched_session`` equals
       the nodes of the removed session still queued or in flight, and its
       reference module checks the same in every scheduler unit test at
       the product's sizes. In the proof the take and late signals come
       from an environment that copies the rules of
       ``gsk_trigger_sched``, each session has a port of its own, and a
       takeover is assumed never to move an entry back to the session of
       its own frame at a port.
   * - Takeover beside a return
     - ``tc_takeover_return_sweep`` moves a takeover's frame end over a
       window around the return of another frame to the same queue, but the
       cycle of a return cannot be seen at the pins, so the test does not
       show which offsets it reached. ``sched_take_at_end`` reaches a take in
       the cycle of its own frame's end by a timing search, 3 to 8 times per
       seed.
   * - Overtakes in the random test
     - ``tc_spec_random`` reaches no later trigger inside a takeover's
       window. ``tc_spec_random_overtake`` (seeds 1 to 3) adds takeovers
       followed by a later trigger of the new session on feed B, reaches
       136 to 155 such triggers per seed and fails on none. Its count comes
       from the reference model's windows, and a later trigger that arrives
       first on feed A inside a window is not generated.
   * - Reinstall in the test harness
     - ``tc_halt_granted_variants`` installs a session index again right
       after its removal, with the same addresses and windows, because the
       scoreboard builds the headers of the new track from the last
       settings. tshark takes the new sequence numbers on the same 4-tuple
       for a jump, so that test accepts lost-segment flags on port 0 and
       leaves gaps to the scoreboard and the peer model.
   * - Reuse of a freed first block
     - A segment's first block can be committed again for the same session
       while the walk of that segment goes on. The unit case
       ``retx_walk_reuse`` reaches it (cover point
       ``cp_first_block_committed_again``), and the walk ends on a tail
       mark taken at its check. ``tc_retx_reuse_full`` fills the buffer at
       an MSS of 1,460 but does not show that the reuse happened, and the
       ``retx_ring`` proof cannot reach it at its sizes.
