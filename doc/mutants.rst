Planted faults
==============

The planted faults are deliberate test bugs. Each one changes a single line of
unit RTL in a copy of the tree under ``build/mutants/<id>/`` and runs one unit
test against that copy. The product itself holds no switch for them. A fault
counts as killed when its test fails, which includes the cycle watchdog of the
testbench.

Drawing lines
-------------

``dv/mutants/mutate.py draw`` collects the candidate lines of every unit folder
under ``rtl/`` (``common`` and ``top`` are left out). A candidate is a line of
logic that one of the operators below fits. Comments, declarations, directives,
assertions and everything inside the ```ifndef SYNTHESIS`` check block are
skipped. On an assignment only the right-hand side is searched, so a
nonblocking ``<=`` is never taken for a compare.

A line is control when it holds a condition (``if``, ``case``, ``for``), when
its target names control state (valid, ready, state, count, pointer, grant and
similar words), or when its first fitting operator is logical, relational or a
single-bit constant. Every other line is data, which leaves vector arithmetic
and bitwise logic on data values.

Each class is shuffled with ``shuf`` fed by a fixed random source
(``gsk-mutants-<seed>``). The shuffled lines are then taken unit by unit, so
every unit gets a line before any unit gets a second one. Half the count is
drawn from each class. New draws skip lines already in the table and only add
rows. With ``--since REV`` only the lines that ``git diff -U0 REV`` gives as
added or changed in the file are candidates.

The script draws from whole unit folders. A draw over some files of a unit
is made with ``--root`` on a scratch copy under ``build/`` whose ``rtl/``
holds only the units and files of the draw, with the table copied in before
the draw and back after it. File names and line numbers are the same as in
the tree, so the rows apply unchanged.

The table, ``dv/mutants/mutants.tsv``, holds one row per fault with the file,
line, class, operator, old text, new text, the nearest lines of code above and
below the line (``before`` and ``after``), the test that must catch it and the
status. Rows are committed before they are run. A row leaves the table only
when its mutant does not build or its line is gone, and its number is not
used again.

Operators
---------

The first operator of this list that fits the line is applied once, at its
first match.

.. list-table::
   :header-rows: 1

   * - Operator
     - Change
   * - eq-to-ne
     - ``==`` becomes ``!=``
   * - ne-to-eq
     - ``!=`` becomes ``==``
   * - and-to-or
     - ``&&`` becomes ``||``
   * - or-to-and
     - ``||`` becomes ``&&``
   * - lt-to-ge
     - ``<`` becomes ``>=``
   * - gt-to-le
     - ``>`` becomes ``<=``
   * - le-to-gt
     - ``<=`` (compare) becomes ``>``
   * - ge-to-lt
     - ``>=`` becomes ``<``
   * - one-to-zero
     - ``1'b1`` becomes ``1'b0``
   * - zero-to-one
     - ``1'b0`` becomes ``1'b1``
   * - plus-to-minus
     - binary ``+`` becomes ``-``
   * - minus-to-plus
     - binary ``-`` becomes ``+``
   * - drop-not
     - a logical ``!`` is removed
   * - drop-invert
     - a bitwise ``~`` is removed
   * - bitand-to-bitor
     - binary ``&`` becomes ``|``
   * - bitor-to-bitand
     - binary ``|`` becomes ``&``

Running
-------

``make mutants`` runs every row, as many at a time as there are cores, and
gives each row its own share of the cores. ``mutate.py run M03 M17`` runs the
named rows, and ``--record`` writes each verdict into the status column and
the line number and neighbouring lines where each row was found.
``mutate.py run --proof-only`` runs only the proofs of the rows marked
equivalent.

A row is found in the current file by its old text, so it survives edits
elsewhere in the file. When the text occurs more than once, only the copies
whose nearest code lines above and below equal the row's ``before`` and
``after`` are taken, and of these the one nearest the recorded line number.
A row whose text is gone, or whose copies cannot be told apart, is
``line-gone``. The text of M03, M05, M09, M10, M11, M15, M31, M32, M35 and
M55 occurs more than once in its file.

Before any row runs, the whole table is checked, and the run stops with an
``error:`` line for each of these breaches:

- more than two rows waived,
- a status ``equivalent`` or ``waived`` without a reason,
- a row marked equivalent without a proof in ``dv/mutants/proofs.tsv``, or a
  proof there for a row that is not marked equivalent,
- a row whose line is not found, waived rows included.

For each row the copy is parsed with slang on the unit file list and
elaborated with Verilator on the test sources. A failure of either is
``no-build``. The row's test then runs in the simulator through the project
test runner. A wall-clock time-out is ``timeout`` and never counts as a kill.

The run ends with ``N passed, N failed``. A row passes when it is killed. A
row marked equivalent passes only when its test does not kill it and its
proof ends PASS. A failed, undecided, timed-out or broken proof fails the row.
A waived row is not run again unless it is named, and it counts as passed.

Equivalence proofs
------------------

A row marked equivalent is proved equal to the original at the ports of a
module of its unit, from reset. ``dv/mutants/proofs.tsv`` names the module,
the registers that are allowed to differ, and the SymbiYosys engine and depth.
``dv/mutants/miter.py`` builds the proof in ``build/mutants/<id>/proof/`` from
the original tree and the row's copy, so no second copy of the RTL is kept.

Both designs are read with the slang front end of Yosys with ``SYNTHESIS``
defined, flattened, and their memories mapped to flops. ``miter -equiv``
then compares every output of the two. Before the proof, pairs of flops that
hold the same value in both copies are merged. Every pair is first taken as
one flop, the logic of the two copies that then reads the same signals is
merged, and a pair whose two next states still differ is split again, until
no pair changes. The merged pairs form an invariant by induction from a common
power-up state, so the mutant reads the original's flop for each of them.
Word widths are cut to the bits in use, adders are mapped to gates and
constants are folded for this step only, with don't-care bits kept.

The pairs left over start from the same power-up value, reset is held in
the first cycle, and every such pair is asserted equal besides the outputs,
except the free registers that ``proofs.tsv`` lets differ. The proof is a k-induction
in SymbiYosys (``mode prove``), and its script checks the number of assertions
with ``select -assert-count``. The table below gives the figures of
``make mutants``.

.. list-table::
   :header-rows: 1

   * - Row
     - Module
     - Flop pairs merged
     - Pairs left
     - Free register
     - Engine, depth
     - Result (``make mutants``)
   * - M09
     - ``gsk_feed_rx``
     - 191
     - 9
     - ``u_trig.fwd_r``
     - smtbmc Yices, 20
     - PASS
   * - M16
     - ``gsk_tcp_rx_sess``
     - 512
     - 0
     - none
     - smtbmc Yices, 2
     - PASS

M16 is proved at the ports of ``gsk_tcp_rx_sess``. The rest of the unit is
the same in both copies, so the unit's ports are equal as well. A proof on
the whole unit would map its receive buffers to flops.

The same proof was run on two faults that do reach the ports, each on a
scratch copy. With ``fwd_r`` set from ``i_raw_fwd || !hdr_fire`` in feed
receive it ends UNKNOWN, because the difference appears after the 20 cycles
of the base case. With the port candidate reduced by one in
``gsk_tcp_rx_sess`` it ends FAIL with a counterexample at the outputs.

Results
-------

The table holds 56 rows, 28 of each class, from five draws:

.. list-table::
   :header-rows: 1

   * - Seed
     - Rows
     - Lines drawn from
   * - 1
     - M01 to M30
     - every unit folder
   * - 2
     - M31 to M34
     - every unit folder
   * - 3
     - M35 to M44
     - ``rtl/dedup``, ``rtl/feed_rx``, ``rtl/mac_tx``,
       ``gsk_tcp_tx_ack.sv`` and ``gsk_tcp_tx_hdr.sv`` of ``rtl/tcp_tx``,
       and ``gsk_retx_rd.sv`` of ``rtl/retx``
   * - 4
     - M45 to M50
     - ``rtl/sched``, ``rtl/tcp_rx`` and ``gsk_tcp_tx_event.sv`` of
       ``rtl/tcp_tx``
   * - 29
     - M51 to M62
     - lines of every unit folder added or changed since commit ``f3e0bcc``,
       the tree before the risk check

M04, M14, M21, M22, M24 and M36 are not in the table, because their lines
are not in the RTL. The draws of seeds 3 and 4 were made on scratch
copies, and the draw of seed 29 on the tree itself, with these commands::

   mutate.py --root build/draw3 draw --count 10 --seed 3 \
       --unit dedup --unit feed_rx --unit mac_tx --unit tcp_tx --unit retx \
       --test dedup=dedup_unit --test feed_rx=feed_rx --test mac_tx=mac_tx_unit \
       --test tcp_tx=tcp_tx_seed1 --test retx=retx_unit

   mutate.py --root build/draw4 draw --count 6 --seed 4 \
       --unit sched --unit tcp_rx --unit tcp_tx \
       --test sched=sched_unit --test tcp_rx=tcp_rx_unit --test tcp_tx=tcp_tx_seed1

   mutate.py draw --since f3e0bcc --count 12 --seed 29 \
       --test risk=risk_directed --test sched=sched_risk --test host_if=host_if_unit \
       --test dedup=dedup_unit --test build=build_unit --test mac_tx=mac_tx_unit

Before the draw of seed 29, ``make mutants JOBS=3`` took 653 s and ended
with 44 passed and 0 failed. Of those 44 rows, 40 are killed, M09 and M16
survive their tests and their proofs pass (SymbiYosys took 14 s and 44 s),
and M06 and M35 are waived and not run. The twelve rows of seed 29 were run
by name with ``mutate.py run -j 2 --record``. Nine were killed, and M56,
M60 and M62 survived their tests. The cases described below were then added
to ``mac_tx_unit`` and ``sched_risk``, and a second run killed all three, so
all twelve rows are killed. The verdicts in the status column were written
by ``mutate.py run --record``.

.. list-table::
   :header-rows: 1
   :widths: 12 16 36 36

   * - Unit
     - Test
     - Control rows
     - Data rows
   * - feed_rx
     - ``feed_rx``
     - M09 (equivalent), M38
     - M23, M28, M43
   * - dedup
     - ``dedup_unit``
     - M05, M12, M32, M37, M51
     - M20, M41
   * - exact
     - ``exact``
     - M03
     - M25
   * - sched
     - ``sched_unit``
     - M01, M11, M46
     - M33, M49
   * - sched
     - ``sched_risk``
     - M52, M60
     - M58, M62
   * - build
     - ``build_unit``
     - M06 (waived), M55
     - M19
   * - tcp_tx
     - ``tcp_tx_seed1``
     - M13, M39, M45
     - M17, M27, M40, M50
   * - retx
     - ``retx_unit``
     - M10, M35 (waived)
     - M29, M44
   * - tcp_rx
     - ``tcp_rx_unit``
     - M02, M31, M47
     - M16 (equivalent), M26, M48
   * - mac_tx
     - ``mac_tx_unit``
     - M07, M56
     - M42
   * - host_if
     - ``host_if_unit``
     - M08, M15, M54
     - M18, M30, M34
   * - risk
     - ``risk_directed``
     - M53
     - M57, M59, M61

Every row not marked equivalent or waived is killed by its test.

Notes on single rows
--------------------

M06 turns the inner loop of the slot layout check into one that runs about
2\ :sup:`31` times in each evaluation. The simulation then stalls at time zero
and only the wall-clock limit ends it, so no test can kill it. Synthesis would
refuse to unroll the loop. The row is waived.

M09 sets ``fwd_r`` to one in reset. The register is cleared at every frame
start and is read by the raw path only when a frame start leaves the end of
the delay line, ``RAW_DELAY`` cycles after it came in, so its reset value never
reaches a port. The proof lets ``u_trig.fwd_r`` differ and needs an induction
of about 16 cycles, the length of the delay line.

M16 adds ``NUM_PORTS`` to the port candidate instead of taking it away. Only
``candidate[PORT_W-1:0]`` is used, and both results have the same low bits,
so after the word widths are cut every flop pair merges and the outputs are
compared as logic alone.

M27 drops the inversion of ``force_clear`` in the forced ACK-due bits of the
transmit unit, so a forced bit lasts one cycle. A forced ACK also sets the
pure-ACK flag, which lasts until its grant, so the forced bit matters once
the pure ACK's own frame fails. It is killed by the directed case
``directed_forced_abort``, which answers an ACK above ``snd_nxt`` with a pure
ACK that is aborted, then holds the port's ACK grants back for 60 cycles
behind another session's offer. The forced ACK must still leave a second
time.

M29 subtracts the unused blocks of an aborted segment from the free count of
the retransmit buffer instead of adding them. It is killed by the directed
case ``test_short_abort``, which aborts and cancels segments whose payload
streams stop early, so they take fewer blocks than they reserved, and checks
that the block counts return to the model's.

M33 makes the queue length drop by three instead of rising by three in the
cycle in which an append meets a returned pair of frames on the same queue.
Random traffic in ``sched_unit`` and ``tm_throughput`` does not reach that
cycle. The directed case ``return_append`` of ``sched_unit`` fails an order
of a session while the next order is offered or granted behind it, and
enqueues a trigger of the same session in the cycle of the return. The
assertion ``count_matches_members`` of the queues then fails.

M35 empties the loop that marks a session busy while a segment record of it
waits in the reader, so ``o_busy`` covers only the selection, the offers and
the frames on the wire. The busy bits hold back only the completion of a
removal, which also needs the session to hold no block. A record pins the
first block of its segment, and the walker frees no pinned segment, so a
session with a record always holds blocks until at least two cycles after
the record leaves. The mutant survives every retransmit test (``retx_unit``,
``retx_rto``, ``retx_mixed``, ``retx_halt``, ``retx_drain``, ``retx_pin`` and
``retx_offer``). No equivalence proof was run, because the argument needs
the block counts and the list walker of the whole unit, whose RAMs are far
beyond what the equivalence checker can take at full size. The row is
waived.

M44 takes the segment length away from the segment start in the test for the
end of a timeout walk, so the walk runs past the segment that ends at the
tail. It is killed by ``test_rto_round`` at the end of ``retx_unit``, in
which three segments across 2\ :sup:`32` time out once, must be resent once
each in sequence order within the timeout's bounds, and no fourth resend may
follow in the next 300 cycles.

M56 turns the MAC's test for a good verdict into ``known || good && !risk``,
so a verdict that is known bad, or known with the risk bit, counts as good.
In the frame body a bad verdict is tested first, so the change shows only in
the cycle in which the word with the first FCS byte is formed. No verdict of
the top level turns bad that late, because the scheduler starts a head early
only when its verdicts are due well before the FCS. It is killed by a case of
``mac_tx_unit`` in which the verdict stays unknown until that cycle and then
turns bad, alone or with the risk bit in each of its three forms, for frames
of 60, 61, 64 and 100 bytes. Every such frame must abort.

M60 takes the abort latency away from the promised verdict cycle in the
speculation test instead of adding it, so a head can start up to eight
cycles before the rule allows, with its verdict due less than four cycles
ahead of its FCS. The random and directed parts of ``sched_risk`` never
offered such a head. The case at the end of ``risk`` moves the promised
verdict of a checked 256-byte order over 50 cycles, so that some grants are
held back by the promise, and the testbench's start check then finds an order
started with its verdict after the FCS. ``sched_unit`` kills the row as well.

M62 counts ``SST_ROLLBACK`` for the orders dropped at a reject before their
grant instead of for the frames that roll back. No scheduler test read the
counter. ``sched_risk`` now compares its pulses at the end of each case with
the new frames that the wire aborted or cancelled, which kills the row.

M49 adds the session's deadline to the enqueue limit instead of taking it
away, so every enqueue of a session with a deadline looks stale on the fast
path. Such a trigger is then stopped at the pick and offered from its head
three cycles later, where the stale check is right again, so no order is
lost or sent late. The directed case ``latency_deadline`` of ``sched_unit``
enqueues a trigger in the cycle after its entry is named, on a session with
a deadline of 2,000 cycles, and requires the offer two cycles after the
enqueue, as for a session without a deadline.
