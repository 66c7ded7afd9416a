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

The proofs read the RTL with ``read_slang``, the slang front end of Yosys,
which takes immediate assertions and clocked ``assert property`` statements
of a single expression only. Every property proved here is therefore written
twice: as an immediate assertion in the harness, and as a concurrent
assertion in the assertion section of the RTL module, where it runs in
every simulation.

The script of every task stops when fewer assertions are left after
elaboration than it names (``select -assert-min`` on the ``$check`` cells of
flavor assert), so a property that the front end drops cannot pass
unnoticed. The counts are 7 for ``retx_ring`` and ``tcp_tx_state``, 1 for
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
     - smtbmc (Bitwuzla)
     - 20 cycles from reset, bounded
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

The last ``make formal JOBS=3`` passed all five proofs in about 20 minutes of
wall time on a machine shared with other jobs. Its longest tasks were the
bounded check of ``tcp_tx_state`` (731 s) and the cover task of
``retx_ring`` (651 s).

The ring proof has no unbounded task. A run with ``abc pdr`` on the same
harness was stopped undecided after 26 minutes at frame 16, and a task that
cannot end within the limit of ``make formal`` would fail it every time.
