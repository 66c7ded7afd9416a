Formal proofs
=============

Each proof lives in its own folder, ``formal/<proof>/``, with a SymbiYosys
file ``<proof>.sby`` that names its sources relative to that folder and a
harness module that drives the unit under proof from free inputs within
assumptions. The sizes are cut down through the harness's parameters, and
for ``retx_ring`` through the define ``GSK_FORMAL_SIZES`` of ``gsk_pkg``,
which only that proof sets.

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
proof or task that does not exist fails the target.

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
``tcp_rx_table``, 185 for ``sched_queues``, and 14 at two entries and 21 at
three for ``dedup_commit``. ``make formal`` fails a task whose script has no
such count. ``retx_ring``, ``tcp_tx_state`` and ``dedup_commit`` have a cover
task, which checks that the states the properties speak about are reached.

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

In a clean-clone run of ``.ci/run`` on 8 cores shared with layout runs,
``make formal`` passed all five proofs. Its longest tasks were the
bounded check of ``tcp_tx_state`` (530 s), the cover task of ``retx_ring``
(136 s), the queue proof (131 s) and the induction of ``retx_ring``
(116 s).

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
