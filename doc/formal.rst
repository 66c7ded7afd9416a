Formal proofs
=============

Each proof lives in its own folder, ``formal/<proof>/``, with a SymbiYosys
file ``<proof>.sby`` that names its sources relative to that folder and a
harness module that drives the unit under proof from free inputs within
assumptions. The sizes are cut down through the harness's parameters, and
for ``retx_ring``, ``sched_drain``, ``sched_take`` and ``risk_exposure``
through the define ``GSK_FORMAL_SIZES`` of ``gsk_pkg`` (2 sessions, 4
entries and 4 blocks per port), which only the proofs set. The same define
cuts the quantity and price of ``gsk_risk_pkg`` to 4 bits, which only
``risk_exposure`` uses.

``make formal`` runs every task of every ``.sby`` file in ``build/formal/``,
each task limited to ``FORMAL_LIMIT`` seconds (1,800), and prints one PASS
or FAIL line per proof with the result and time of each of its tasks. A
proof passes only when every task ends PASS. A failed, undecided, timed-out
or errored task fails it, and so does a proof named in the Makefile
(``FORMAL_PROOFS``) whose ``.sby`` file is missing. The target passes only
when every proof passes.

``make formal FORMAL_ONLY=sched_drain`` runs the named proofs alone, and a
name of the form ``sched_drain:cover`` runs one task of a proof. The other
proofs and the list in ``FORMAL_PROOFS`` are then not checked, and a named
proof or task that does not exist fails the target. ``FORMAL_PROOFS`` given
on the command line, as in ``make formal FORMAL_PROOFS=sched_drain``, runs
its proofs alone in the same way.

The proofs read the RTL with ``read_slang``, the slang front end of Yosys,
which takes immediate assertions and clocked ``assert property`` statements
of a single expression only. Every property proved here is therefore written
twice: as an immediate assertion in the harness, and as a concurrent
assertion in the assertion section of the RTL module, where it runs in
every simulation.

The script of every task stops when fewer assertions are left after
elaboration than it names (``select -assert-min`` on the ``$check`` cells of
flavor assert), so a property that the front end drops cannot pass
unnoticed. The counts are 35 for ``retx_ring``, 7 for ``tcp_tx_state``, 1 for
``tcp_rx_table``, 185 for ``sched_queues``, 246 for ``sched_drain``, 206 for
``sched_take``, 178 for ``risk_exposure``, and 14 at two entries and 21 at
three for ``dedup_commit``. ``make formal`` fails a task whose script has no
such count. ``retx_ring``, ``tcp_tx_state``, ``dedup_commit``,
``sched_drain``, ``sched_take`` and ``risk_exposure`` have a cover task,
which checks that the states the properties speak about are reached.

.. list-table::
   :header-rows: 1
   :widths: 14 34 16 12 12 12

   * - Proof
     - Property
     - Sizes
     - Engine
     - Depth
     - Result (``make formal``)
   * - ``retx_ring``
     - Every block of a port's retransmit buffer is in the free ring or owned
       by exactly one session's segment. No block is taken twice or freed
       twice, a freed block is freed by its owner, and ring and owned blocks
       add up to the buffer. With no segment in flight, listed or being
       freed, no block is owned. See :doc:`retx`, section "Formal proof".
     - 4 blocks, 2 sessions, 4 records, segments of 1 to 112 bytes
     - smtbmc (Bitwuzla), k-induction, and smtbmc (Yices) for cover
     - unbounded, induction depth 2
     - PASS, and every cover point reached by cycle 15
   * - ``tcp_tx_state``
     - The send state of TCP transmit's event pipeline keeps
       ``snd_una <= snd_nxt <= snd_una + snd_wnd`` and its commit rules on
       every state written. See :doc:`tcp_tx`, section "Formal proof".
     - 2 sessions, 32-bit sequence numbers
     - abc bmc3, and smtbmc (Bitwuzla) for cover
     - 10 cycles from reset, bounded
     - PASS, cover reached
   * - ``tcp_rx_table``
     - TCP receive's ``snd_nxt`` table loses no update. See :doc:`tcp_rx`,
       section "Formal proof".
     - 2 sessions, 32-bit values
     - abc pdr
     - unbounded
     - PASS
   * - ``dedup_commit``
     - An ID commits at most one order, enters the Bloom sets and the exact
       table only on commit, an aborted copy leaves no entry and a takeover
       commits once. See :doc:`dedup`, section "Formal proof".
     - 2 entries unbounded, 3 entries bounded, 4 IDs
     - abc pdr, abc bmc3, and smtbmc (Yices) for cover
     - unbounded at 2 entries, 12 cycles at 3 entries
     - PASS, cover reached
   * - ``sched_queues``
     - No node is in two queues, a session's order of issue is the order of
       its appends, and every entry is freed exactly once. See :doc:`sched`,
       section "Formal proof".
     - 3 queues, 4 nodes, 2 ports
     - smtbmc (Bitwuzla), k-induction
     - unbounded, induction depth 2
     - PASS
   * - ``sched_drain``
     - The drain count of a removed session equals the nodes counted at the
       remove that are still queued or in flight for it, so the drain ends in
       the cycle in which the last of them leaves. See section "Drain proof".
     - 2 sessions, 2 ports, 2 frames per session, 4 entries and 2 host
       segments
     - smtbmc (Bitwuzla), k-induction, and smtbmc (Yices) for cover
     - unbounded, induction depth 2
     - PASS, and every cover point reached by cycle 4
   * - ``sched_take``
     - A takeover to another session joins its new queue within 5 cycles of
       the status change, so no entry wants a take for more than 6 cycles in
       a row (``takeover_joins_soon``). See section "Takeover proof".
     - 2 sessions, 4 entries, one host-segment slot per port
     - smtbmc (Bitwuzla), k-induction and cover
     - unbounded, induction depth 8
     - PASS, and every cover point reached by cycle 12
   * - ``risk_exposure``
     - Every exposure counter equals a reference kept from the risk unit's
       requests, verdicts, shrinks and config commands alone. A grow never
       takes a counter above the limit its check read, and a counter is
       above the limit in force only after a limit cut. See section
       "Exposure proof".
     - 2 sessions, 2 ports, 128 templates, 4-bit quantity and price
     - smtbmc (Bitwuzla), k-induction, and smtbmc (Yices) for cover
     - unbounded, induction depth 2
     - PASS, and every cover point reached by cycle 18

In the clean-clone run of ``.ci/run`` that the README reports, on 8 cores,
``make formal`` passed all eight proofs. Its longest tasks were the bounded
check of ``tcp_tx_state`` (182 s), the cover task of ``risk_exposure``
(113 s), the induction of ``sched_take`` (53 s) and the cover task of
``retx_ring`` (34 s).

Ring proof
----------

The properties of ``retx_ring`` are not inductive on their own, so the proof
also asserts invariants that tie every block to exactly one place. They are
computed in ``formal/retx_ring/gsk_retx_ring_inv.sv`` from the state of the
port, and they are asserted in the same module in both forms. The proof
reads them as immediate assertions, and the retransmit unit tests bind the
module to both ports of ``gsk_retx`` and check them as concurrent
assertions in every ``retx_*`` test. In simulation the module keeps its own
copies of the four RAMs from their write ports, so the macro builds run it
too.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Invariant
   * - ``block_in_one_place``
     - After the fill, every block is either in the free ring exactly once or
       held exactly once: by a write record, a session list, an aborted
       segment waiting for the walker, or the segment the walker is freeing.
       A held block is owned in the environment's record, with the session
       that holds it. During the fill, the ring holds the blocks filled so
       far and nothing is held.
   * - ``ring_parts_add_up``, ``job_parts_add_up``
     - The count of the free ring is its RAM entries, the read in flight and
       the prefetch slots, with the pointers, the full flag and the slot
       rules that go with it. The same holds for the fifo of aborted
       segments.
   * - ``records_in_order``
     - The write records between the retire and grant pointers are paid and
       ended in order, and the pay and end pointers follow from that. A paid
       record holds 1 to its reserved blocks, all of them when it ended
       unaborted. The record being written holds the blocks its payload
       position implies, its last block is the writer's current block, and
       its descriptor row is written only after its first payload row.
   * - ``free_count_is_ring_less_reserved``
     - The free count, plus a return not yet counted, plus the blocks
       reserved and not yet taken, plus an unused reservation on its way
       back, equals the ring count.
   * - ``fill_before_use``
     - Until the fill ends there is no record, list, job, walk or pending
       link.
   * - ``walker_consistent``
     - A segment under check is the head of its live list and its block
       count was read from the segment table. The walker frees 1 to the
       segment's block count, starting at the segment's first block. While
       the walk frees a segment marked as the tail, the tail of the session
       starts at that segment's first block.
   * - ``lists_end_at_tail``
     - Every live list, from its head or from the segment after the one
       being freed, is a chain of segments whose block counts come from the
       segment table and which ends at the tail's first and last block. A
       segment being freed is followed by such a chain unless it is marked
       as the tail, and then its last block is the tail's last block.
   * - ``jobs_hold_blocks``
     - Every aborted segment waiting for the walker holds 1 or more blocks.
   * - ``held_link_written_first``
     - A block link that waits behind commits is a link inside one segment
       of a record or list, no further block is needed meanwhile, and the
       walker never reads it before it is written.

Links are followed through the link RAM, or through the waiting link where
one waits. The environment also asserts that its own counts follow the write
side: grants, payloads and frame ends per record, the record lengths and
sessions, and the beat count of the record being written.

Segments have 2 blocks at most in the proof (``SEG_BLOCKS_MAX`` of the
invariant module, 33 in simulation), so no run from reset of the proof
commits a freed first block again before its walk ends. The invariants do
not depend on this, because the walker ends a walk on its tail mark and
never compares the walked segment's first block with the tail after the
check. The case itself is reached at the product's sizes by the unit case
``walk_reuse`` of :doc:`retx`.

The prove task replaces the reader's outputs into the list and the data RAM
(pins, list queries and chain and row reads) and the walker's coverage
decision by free values. The reader affects the ring only through its pins,
which can only delay a free, and the coverage decision already depends on
free inputs, so every behaviour of the port is included. The cover task runs
the port as it is.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Task of ``retx_ring``
     - Result and time in ``make formal`` with 2 jobs
   * - ``prove``
     - PASS, induction succeeds at depth 2, 212 s
   * - ``cover``
     - PASS, every cover point reached by cycle 15 of 16, 213 s

The two tasks ran side by side in 3 minutes 35 seconds of wall time, on a
machine whose load average was above 30 at the time.

A planted fault shows that the proof can fail. With the count of an aborted
segment's free job taken from its reservation instead of its blocks taken
(``gsk_retx_list``, ``job_in.count``), the prove task ends UNKNOWN and
``make formal`` fails, and a bounded run of 12 cycles on the same copy finds
a trace from reset in which ``block_in_one_place`` fails at cycle 10.

Drain proof
-----------

``formal/sched_drain`` proves the session table ``gsk_sched_session`` of the
scheduler against a reference count. The environment,
``gsk_sched_drain_env.sv``, keeps the session queues in issue order, the
backlog, the frames of each session at its port oldest first, and failed
frames for the cycle before they are put back. From free inputs it drives
what the scheduler does in a cycle, within the rules of
``gsk_trigger_sched``:

- one append a cycle, of a node in no queue or of an entry that a takeover
  moves from any place of a session queue or from a frame at a port
- at most one pick per session and cycle, from the head, never while the
  session is draining, while its frame fails, or on a queue that a takeover,
  a requeue or a head action touches in that cycle
- frames that end oldest first, where a failed frame comes back with the
  frame of its session behind it, and in the next cycle only the nodes still
  recorded on that session go back to its front, the others are dropped
- head actions of any kind, only on a session with no frame in flight or
  coming back, and never together with a takeover
- session commands, closes, halts and releases at any time

A node whose frame is at a port waits at any head. The environment keeps the
late marks (``late_r``) and forms ``i_take_late`` as the scheduler does. An
entry changes its active copy once, so a takeover never leads back to the
session of the entry's own frame at a port.

The reference count is kept in ``gsk_sched_drain_inv.sv``. A remove marks
every node that its session then holds in its queue or as a frame at a port.
The mark follows the node from the queue to the port and back to the front,
and it is cleared when the node leaves the session: by a head action, a
takeover of a queued node, the commit of its frame, or a return on which the
node is not put back. A node that joins the queue later is never marked. The
module asserts ``drain_is_exact``: the drain count of every session equals
its marked nodes. The drain therefore never ends while a marked node is left,
and ends in the cycle in which the last one leaves.

The unit testbench of the scheduler binds the same module to
``gsk_trigger_sched`` for all 72 nodes and 64 sessions, driven by the
scheduler's own appends, picks, head actions, commits and returns, so
``drain_is_exact`` runs as a concurrent assertion in every ``sched_*`` test.
There the late marks and the takeover signals are the scheduler's own, which
the proof takes from the environment.

The environment has 4 entries and 2 host-segment nodes, with the sizes of
``GSK_FORMAL_SIZES`` (2 sessions) and the scheduler's 2 ports and 2 issue
slots. The proof is unbounded, by k-induction of depth 2. It is made
inductive by assertions in the environment: every node is held once, the
reference follows the model, and while a session's drain count is not zero
every frame of the session is marked, the marked nodes of its queue lead the
unmarked ones, and the late mark of each entry in its queue is set exactly
when the entry is not marked. On a first version of the harness with 3
entries, 1 host segment and no such assertions, ``abc pdr`` did not end
within 10 minutes and ``abc bmc3`` took more than 4 minutes for cycle 6,
because the count is a sum over nodes.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Task of ``sched_drain``
     - Result and time in ``make formal`` with 2 jobs
   * - ``prove``
     - PASS, induction succeeds at depth 2, 104 s
   * - ``cover``
     - PASS, every cover point reached by cycle 4 of 14, 9 s

The times were taken beside a unit test and layout runs, with a load average
above 10. With 1 job, also beside the unit tests,
``make formal FORMAL_ONLY=sched_drain`` took 85 s for the prove task.
The cover points are a remove with nodes both queued and in flight, a requeue
while the drain counts, a drain that ends on a dropped return, one that ends
on the commit of a frame whose entry was taken over, a head action after the
drain ended while the removal is still in progress, and a takeover of a late
entry while the drain counts.

Four planted faults, each one line in a copy of ``gsk_sched_session``, show
that the proof can fail. A take counted even when the entry is late, a drop
not counted, the frames in flight left out of the count at the remove, and a
take counted while the entry's frame is still at a port each make the prove
task end UNKNOWN, so ``make formal`` fails. A bounded run of 10 cycles on
each copy finds a trace from reset in which ``drain_is_exact`` fails, at
cycle 4 or 5. With the first fault ``sched_remove_late_take`` also fails on
``drain_is_exact``, and it does so as well on a copy of
``gsk_trigger_sched`` that never sets a late mark, which the proof itself
cannot see because its late marks are the environment's.

Takeover proof
--------------

``formal/sched_take`` proves the bound of ``takeover_joins_soon`` on
``gsk_sched_append``, which holds the take logic of the scheduler: the
registered take, its waits for an enqueue and for a requeue to its old
queue, and the order of the appends. The harness,
``gsk_sched_take_env.sv``, drives the inputs of the module (the linked nodes,
the queue of each node, the port marks, the returned frames and the cap
check) from a model of the nodes that follows the rules of
``gsk_trigger_sched``:

- session queues in issue order, the backlog as a set, and at most two
  frames of a session at the ports, oldest first
- a pick pops a head that has no frame at a port, of a session with fewer
  than two frames out, never in the cycle of a requeue to that queue or of a
  failing frame of that session, and never while a take touches the session
- an order is picked only when the status of the cycle before puts its entry
  on that queue, and its frame carries the copy of that cycle
- frames end oldest first, a failed frame comes back one cycle later with
  the frame of its session behind it, and the node of that later frame stays
  marked at the port for at least one more cycle, until its own frame ends
- a frame commits only with the active copy it was built from, because a
  takeover leaves a bad copy and the MAC sends no FCS behind a bad verdict
- in the cycle of a requeue, only the returned nodes still recorded on the
  session go back to its front
- a head action pops a head with no frame at a port, on a session with no
  frame out, never beside a ready take, a requeue or a pick of that queue
- takes and appends are the module's own, with any result of the cap check

The dedup front of the harness allocates an entry when it is free, frees it
once the scheduler is done with it, enqueues it once with the session of its
active copy, and switches its active copy at most once, for one entry a
cycle at most. Each enqueue follows a header event and each takeover a
verdict event of a feed, and the harness keeps two enqueues or two takeovers
of one feed at least 8 cycles apart (``FEED_GAP``). A header event comes one
cycle after payload byte 11, which is frame byte 53 or later, and a verdict a
few cycles after its frame's end, so on a feed two header events are at
least 16 cycles apart and two takeovers more than 10. A takeover shows in
the status only after the enqueue of its entry, so an entry is always
enqueued with the session of the copy that allocated it.

The proof is made inductive by assertions in the harness. Every node is
held in one place, a frame whose node is queued again belongs to an entry
that took over, and the registered take is that of a wanting entry as it
now stands. An entry wants a take from the cycle after its takeover until
the take, so the gap counter of the feed behind that takeover gives the
length of its wait, and no two entries that want a take share a feed. At
most two entries want a take at a time, whatever the number of entries. The
worst case the cover task reaches is a take carried out at the last allowed
cycle, after two returns and two enqueues, one behind another take.

The scheduler's own assertions check the rules of the model in every
simulation, among them ``never_picked_twice``, ``requeue_not_picked``,
``requeue_alone_on_queue``, ``take_alone``, ``action_without_frames`` and
``frames_in_flight_bounded``. The queues follow the same list model by the
queue proof. Host segments use slot 0 of each port, so at most one host
segment per port is queued or in flight.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Task of ``sched_take``
     - Result and time in ``make formal``
   * - ``prove``
     - PASS, induction succeeds at depth 8, 59 s (95 s of processor time)
   * - ``cover``
     - PASS, every cover point reached by cycle 12 of 14, 38 s

The times were taken with 2 jobs beside other tests and layout runs, with a
load average between 11 and 15 on 8 cores.

A planted fault shows that the proof can fail. With the take held also in
the cycle after an enqueue (``take_go`` gated by a register of
``i_enq_valid`` in a copy of ``gsk_sched_append``), the prove task ends
UNKNOWN and ``make formal`` fails, and a bounded run of 12 cycles on the
same copy finds a trace from reset in which the bound fails at cycle 12.

Exposure proof
--------------

``formal/risk_exposure`` proves the whole risk unit ``gsk_risk`` against a
reference of its exposure counters. The reference,
``gsk_risk_exposure_ref.sv``, sees only the unit's ports and its counters.
It keeps the request on the config bus from its first cycle, applies writes
and commands in the done cycle unless ``o_cfg_rsp.err`` is set, and so keeps
its own staging words, the open limits in force and the adjust amount. For
every check in flight it keeps the session and the open limits in force in
the cycle after the request, which is the cycle of the limit read. A shrink
is applied in the cycle after its transfer, as the unit does. Every cycle
each counter of each session becomes

``min(max, max(0, counter - shrink - adjust) + grow)``

with the written values in place of the counter for an exposure write, as
:doc:`interface` gives it under "Exposure". The module asserts three
properties.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``exposure_is_reference``
     - Every counter of every session equals the reference.
   * - ``grow_within_limit_read``
     - In the cycle after a grow, the counter of the order's side and the
       open notional are within the limits in force at the check's read.
   * - ``above_limit_only_after_cut``
     - A counter is above its limit in force only if a limit cut happened
       since it was last within: a limit commit or an exposure write of its
       session, or a grow whose check read a higher limit than the one in
       force.

The unit testbench binds the module to ``gsk_risk`` at the product's sizes,
so the three properties run as concurrent assertions in every ``risk_*``
test.

The environment, ``gsk_risk_exposure_env.sv``, drives every input of the
unit freely within these rules:

- a request names a session with no request in the six cycles before, and
  the two ports never request one session in one cycle
- an exposure write names a session with no check between its read and its
  verdict, because the session is not installed then
- a shrink never meets a shrink of the same session on the other port, or a
  grow of it there, because a session's frames all leave on one port
- a config request is held until its done cycle

Nothing else is assumed. Shrinks of any session and amount, held or not,
adjusts, kill bits, descriptors, template widths and field values are free,
so the properties hold for shrinks that do not match an added verdict too.

The proof is unbounded, by k-induction of depth 2. It is made inductive by
assertions in the environment: the reference's staging words, config
request, limits and shrink match the unit's registers and both limit RAMs,
every stage of each check pipeline holds the session and limits that the
reference keeps for it, no two checks in flight share a session, and the
counters of a session in flight never rise above the copy its check read.
Each stage after the subtract keeps room for the counter as it is now, so
the verdict stage has room for the grow.

``GSK_FORMAL_SIZES`` cuts the quantity and price to 4 bits and the notional
to 8 in ``gsk_risk_pkg``. The counter updates, the prefix adders, the
multiply and the compares are the same logic at every width, but carries
above those widths are not covered. With 32-bit quantities the induction did
not end within 14 minutes, and the counter update alone, checked against the
formula, took 9 minutes at 18 bits and 3 s at 4. The config block reads and
writes 64-bit values through word helpers, so a notional narrower than a
word leaves the high word empty.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Task of ``risk_exposure``
     - Result and time in ``make formal`` with 2 jobs
   * - ``prove``
     - PASS, induction succeeds at depth 2, 27 s
   * - ``cover``
     - PASS, every cover point reached by cycle 18 of 22, 159 s

The cover points are a grow with a nonzero quantity, a grow that takes a buy
counter exactly to its limit, a shrink of a nonzero counter, an adjust and a
grow of one session in one cycle, an exposure write and a shrink of one
session in one cycle, a grow after a limit cut during its check, and a
counter above its limit.

Two planted faults, each one line in a copy of the unit, show that the proof
can fail. With the shrink of a quantity counter not saturating at zero
(``gsk_risk_exposure``), the prove task ends UNKNOWN and a bounded run finds
a trace from reset in which ``exposure_is_reference`` fails at cycle 4. With
the open quantity check ignoring a counter above its limit (the borrow of
``room_qty`` in ``gsk_risk_check``), the prove task ends UNKNOWN, a bounded
run fails the room assertion of the pipeline at cycle 9, and without the
environment's assertions it fails ``grow_within_limit_read`` at cycle 16.
