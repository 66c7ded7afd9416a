Dedup front
===========

The dedup front (``gsk_dedup``) keeps the first copy of every trigger ID that
arrives on feed A or feed B and hands it to the scheduler as an in-flight
entry. It holds the 64 in-flight entries with their ID compare, a partitioned
Bloom filter of three sets, the generation control that ages the Bloom sets
and the exact table, the per-feed field stores and the report path to the
host. Its ports and their protocol are given in :doc:`unit_interfaces`.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``gsk_dedup``
     - compare register and feed arbitration, Bloom result stage, exact-table
       queues, operation counts, statistics
   * - ``gsk_dedup_table``
     - entry state, ID compare and allocation, copy events, takeover,
       entry release
   * - ``gsk_dedup_bloom``
     - 12 Bloom arrays, lookup and insert ports, background clear
   * - ``gsk_dedup_gen``
     - roles of the three sets, generation tag, swap, clear and scrub start
   * - ``gsk_dedup_store``
     - field store with a copy for the order builder and one per order
       port for the risk check, takeover header store, report store and
       arrival store, per feed
   * - ``gsk_dedup_report``
     - done handshakes, unsent report FIFO, sent and abort report registers
   * - ``gsk_dedup_pkg``
     - unit-local types and the Bloom hash helpers

Header path
-----------

At most one header event enters the compare stage per cycle. The header to
compare is chosen on input and written to the compare register, so the
compare starts from a register. Feed A goes first when both feeds raise a
header in the same cycle, and the B event then waits one cycle in a skid
register. Because header events of one feed are at least 16 cycles apart,
one skid register is enough. Verdict events are registered on input. Fields
events are not, so ``fields_in`` and the field store follow one cycle after
the event.

In the compare stage the ID is compared with every entry that is busy and not
dead. The 64 ID comparisons and the four Bloom hashes are made a cycle early,
in the cycle of the header event, for each feed on its own. They start from
the feed's ID port (``i_hdr_id``), which feed receive drives from a register
that it loads a word before the header event and holds until the next
frame's ID, so no feed selection or header logic lies ahead of the hash and
the compare. Each feed's equality bits and hashes are registered, and the
compare stage takes those of its header's feed. A feed B header that waits in
the skid register finds its ID still on the port and its bits computed again
a cycle later. An entry allocated in the cycle of the comparison takes the
comparison with the ID it is given instead. The outcome is decided in the
compare cycle:

.. list-table::
   :header-rows: 1

   * - Compare
     - Entry state
     - Outcome
     - Statistic
   * - hit
     - not committed, no copy from this feed
     - attached as this feed's copy
     - ``DST_ATTACH``
   * - hit
     - not committed, copy from this feed present
     - dropped
     - ``DST_SAME_FEED``
   * - hit
     - committed, or its commit waiting at the scheduler (``i_commit_wait``)
     - dropped as a duplicate
     - ``DST_DUP_COMPARE``
   * - miss
     - a free entry exists
     - lowest free entry allocated, exact pending
     - ``DST_NEW``
   * - miss
     - no free entry
     - overload report, ID not recorded
     - ``DST_OVERLOAD``

The allocation is written at the end of the compare cycle, so a header event
in the next cycle (the other copy one cycle later, or B out of the skid
register) already meets the new entry. No forwarding is needed.

The Bloom arrays are read in the compare cycle itself, with row and bit
indices hashed in the cycle before. Every header event reads them, and the
result is used only for a new entry. In the next cycle a Bloom miss clears
``exact_pend`` and a Bloom hit (``DST_BLOOM_HIT``) queues an exact lookup for
the entry. Both enqueue the entry with ``o_enq`` one cycle later. The exact
lookup queue holds 64 requests, one per entry, so it never refuses one. The
exact-table answers are applied as follows.

.. list-table::
   :header-rows: 1

   * - Exact answer
     - Entry
   * - ``EXACT_NEW``
     - ``exact_pend`` cleared
   * - ``EXACT_FOUND``
     - dead at once (``DST_DUP_EXACT``)
   * - ``EXACT_FULL``
     - stays exact pending until a copy is good, then an
       ``OUT_EXACT_FULL`` report is sent and the entry is dead
   * - ``EXACT_OVERFLOW``
     - the same with ``OUT_POSSIBLE_DUP``

Note that a full or overflow report records nothing. A copy that arrives
after the entry is dead allocates a new entry and can report again.

Copies and takeover
-------------------

A fields or verdict event updates the copy of its feed in the entry that the
feed's last header attached to or allocated. When the event is processed in
the same cycle as its own header's compare, it takes the compare's target
directly. This is the normal case for a trigger without patches, whose
fields event follows its header by one cycle. A feed B fields event that
arrives while its header waits in the skid register is held for one cycle
and meets that header in the compare. A copy that was dropped, and every event
after the entry is freed, is ignored. A fields event also writes the four
patch values into the feed's field store at the entry's row.

An entry becomes dead in the cycle in which no copy is left that is present
and not bad, unless it has committed. A dead entry leaves the compare at
once. When the active copy turns bad and the other copy is present and not
bad, the dedup front picks the entry, reads the other copy's header word
(session, template, count, ``malformed``, promised verdict cycle) in the
next cycle and switches ``active_copy`` one cycle after the read
(``DST_TAKEOVER``). The pick is registered to keep the arbiter off the read
port of the store. One takeover is started per cycle.

The arrival cycle of a copy is the cycle of its start character at the feed
pins. Feed receive takes it from the block's cycle counter when it sees the
start character and carries it in the header event (``start_cyc``), so the
scheduler's deadline runs from the start character on both feeds, for a feed
B copy that waited in the skid register and for a copy that takes over.

Commit and release
------------------

``DONE_SENT`` and ``DONE_RETIRE`` mark the entry committed. The ID stays in
the compare, where any later copy is dropped as a duplicate, until both the
Bloom insert and the exact insert have landed. The entry is then freed in the
same cycle. Both inserts sample the current set and generation tag when the
done is accepted. ``DONE_UNLINK`` frees a dead entry, or marks it to be freed
when its exact lookup answers if that lookup is still outstanding.
``DONE_ABORT`` only sends an abort report.

``DST_COMMIT`` counts every ``DONE_SENT`` and ``DONE_RETIRE``, because a
retired ID is recorded as well. ``DST_DROP`` counts a ``DONE_UNLINK`` only
for an entry that died with no good copy left. An entry killed by
``EXACT_FOUND`` (counted in ``DST_DUP_EXACT``) or by its own full or overflow
report (``DST_EXACT_FULL``, ``DST_POSSIBLE_DUP``) carries a flag that keeps
its unlink out of ``DST_DROP``. Every allocated entry is therefore counted
exactly once in one of these five counters.

The scheduler offers one done at a time, and the dedup front takes it on one
of two readies, both decided from registers. ``o_frame_done_ready`` applies
to ``DONE_SENT`` and ``DONE_ABORT`` and is low only while either insert queue
(4 deep) is full. ``o_action_done_ready`` applies to ``DONE_RETIRE`` and
``DONE_UNLINK`` and is low while an exact-table report waits, while the
unsent report FIFO could not take one more record, or while either insert
queue is full. The first two terms are registers of their own. The table
registers the OR of the exact-table report requests of all entries from its
next state, and the report stage registers the room from the next counts of
the FIFO, the report stage and the overload queue. The ready is therefore
one gate behind registers, and in every cycle it has the value that a ready
decided from the entry states would have. A frame done goes ahead of a
waiting exact-table report on the report store's read port. The release of
a sent order's entry therefore depends on the inserts only, never on the
host stream.

Entry state
-----------

The status word of every entry (61 bits, 3,904 bits for the 64 entries) is
kept in flip-flops. The scheduler reads the words of all entries in every
cycle, and the table can update many entries in one cycle (the copy events
of both feeds, a Bloom result, exact-table responses, a takeover, a done and
two inserts landing). The 64 IDs (4,096 bits) are flip-flops as well, because
every header is compared with all of them at once.

Everything read one entry at a time is kept in ``gsk_ram_1r1w`` arrays, one
per feed: the patch values, the header word read on takeover, the report
word and the arrival cycle. The arrival cycle is read only when the
scheduler appends an entry to a queue, at most once a cycle, so it is kept
out of the status word and is read with one cycle of latency on
``i_arrival_entry`` and ``o_arrival``. The copy is chosen by the active copy of the cycle in which
the entry was named.

The patch values are kept three times per feed, one copy for the order
builder's read port and one for the risk check's read port of each order
port. A fields event writes all three in the same cycle, so each reader has
arrays of its own and no read waits for another. A copy is 64 x 256 bits,
which maps to four fakeregfile_64x64 macros, so the field store takes 24
macros, 16 of them for the risk check. At the layout sizes (16 entries) the
copies are flops.

The copy words (takeover header, report word, arrival cycle) are written one
cycle after the compare, which keeps the compare off the write ports of the
stores. A read of a copy word in the cycle of its write is served from the
write data, so every reader sees the word from the cycle after the compare
on.

Bloom filter
------------

The filter has three sets (current, previous, standby) of four partitions.
Partition ``k`` is indexed by ``bloom_hash(id, k)``. Bits 14:7 select one of
256 rows and bits 6:0 one of the 128 bits in the row. Each partition is one
``gsk_ram_sp`` of 256 x 128. An ID is present in a set when all four of its
bits are set, and a lookup hits when the ID is present in the current or the
previous set.

Each array has one port per cycle. The users are ranked as follows:

#. the lookup of the header in the compare stage (current and previous sets),
#. the insert, which reads its row in one cycle and writes it in a later one,
#. the clear of the standby set, one row of all four partitions per cycle.

An insert therefore waits while a lookup uses its set, and a lookup can fall
between the insert's read and its write. Such a lookup reads the row without
the insert's bit. To avoid a false miss, the insert's row and bit are compared
with the lookup's and the match is ORed into the lookup result (bypass). The
bypass covers the whole window from the cycle after the insert's read to the
cycle of its write. A lookup never shares a cycle with the write, so a lookup
after the write reads the new row. The entry of the inserted ID stays in the
compare until the write has landed, so the bypass is needed for the false
positive rate rather than for correctness of the same ID.

Generations
-----------

A generation closes after 4,096 inserts or after ``i_gen_period`` cycles
since it opened, whichever comes first (0 disables the period). The swap
then waits until the standby set is clear and no exact-table scrub is
requested or running. This is slightly stronger than waiting for the scrub of
the tag about to be reused only. On the swap the standby set becomes current,
the current set becomes previous, the previous set becomes standby, and the
generation tag (``o_gen_tag``) increments modulo 4.

The close is registered from the commit that brings the count to 4,096, so
the swap can come in the next cycle. A commit accepted in the swap cycle
samples the new roles (the standby set and the next tag) and is the first
insert of the new generation. A generation that closes on its count without
waiting therefore holds exactly 4,096 inserts, and swaps by period that do
not wait are exactly ``i_gen_period`` cycles apart. Commits accepted while a close
waits for the clear or the scrub still go into the closing generation and are
not counted for the next one.

Every Bloom lookup (with its exact lookup, if any), Bloom insert and exact
insert is counted when it starts, by the parity of the tag it sampled, and
uncounted when it has finished with the arrays. After a swap the clear of the
new standby set and the scrub of the tag that died (the new tag minus 2) start
only when the count of the old parity is zero. The dedup window is therefore
between one and two generations.

After reset all three sets are cleared in 256 cycles. ``o_init_done`` rises
when that sweep and the exact table's initialization are both done. Header
events are refused until then.

Reports
-------

Reports of unsent triggers leave through an 8-deep FIFO with
``valid``/``ready``. Its head is a register, with a queue of seven behind
it, so ``o_trig_rpt`` leaves from a register. A report that finds the queue
empty is written straight into the head when the head is free or taken in
the same cycle, so a report still leaves in the cycle after its push.

Reports of sent orders and abort reports have no ready. They leave from
output registers (``o_sent_rpt``, ``o_abort_rpt``), at most one of the two
per cycle and in the order of their dones, and the host interface takes or
drops each one at once. Reports that need a copy's
arrival time and session read the feed's report store in the cycle the done
(or the exact-table report) is taken, and are written to the FIFO or the
output register in the next cycle.

Overload reports are built from the header itself and wait in a 4-deep queue
in front of the unsent report FIFO, which they enter in cycles without
another report. While an overload waits, a retire or exact-table report is
taken only if the FIFO keeps room for it, so overloads are not starved. An
overload that finds the queue full (a full queue refuses a push even in a
cycle that pops) is dropped and pulses ``DST_OVL_DROP``. The other unsent
reports never need a drop, because the retire and the exact-table report
wait for room.

.. list-table::
   :header-rows: 1

   * - Report
     - ``outcome``
     - ``feed``
     - ``port``, ``seq``, ``ts_order``
   * - overload
     - ``OUT_OVERLOAD``
     - header's feed
     - zero, the host interface fills in the port
   * - exact table full or overflow
     - ``OUT_EXACT_FULL``, ``OUT_POSSIBLE_DUP``
     - a good copy, the active one if it is good
     - zero, the host interface fills in the port
   * - sent
     - ``OUT_SENT``
     - done ``copy``
     - from the done
   * - retired
     - done ``outcome``
     - done ``copy``
     - from the done
   * - abort (``abort_rpt_t``)
     - done ``abort_reason`` and the copy's verdict reason
     - done ``copy``
     - from the done

The reject reason (``risk_reason``) is that of the done in the report of a
retire with ``OUT_RISK`` and of an abort with ``ABORT_RISK``. It is zero in
every other report.

Latencies
---------

Cycle 0 is the cycle in which the event is at the unit's inputs.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - header (A, or B alone)
     - entry in ``o_ent_status``
     - 2
   * - header (A, or B alone)
     - ``o_enq_valid``
     - 3
   * - header after a Bloom hit
     - ``o_xlkp_valid``
     - 3
   * - header overloaded
     - ``o_trig_rpt_valid``, host ready
     - 3
   * - fields event
     - ``fields_in`` in ``o_ent_status``, field store readable
     - 1
   * - verdict event
     - verdict in ``o_ent_status``
     - 2
   * - verdict that leaves no copy
     - ``dead``
     - 2
   * - verdict that starts a takeover
     - new ``active_copy`` and its fields
     - 5
   * - exact lookup response
     - ``o_ent_status``
     - 1
   * - ``i_fld_rd_valid``
     - ``o_fld_rd_data``
     - 1
   * - ``i_risk_fld_rd_valid``
     - ``o_risk_fld_rd_data`` of the same port
     - 1
   * - ``i_arrival_entry``
     - ``o_arrival``
     - 1
   * - done accepted
     - ``o_sent_rpt_valid``, ``o_abort_rpt_valid``, or ``o_trig_rpt_valid``
       with the FIFO empty
     - 2

A header of feed B that arrives in the same cycle as one of feed A is one
cycle later on every line.

Assertions
----------

Each module ends with concurrent assertions. Among them:

* no two live entries hold the same ID, and a dead entry never matches or
  attaches,
* the early ID compare agrees with a compare of the entry registers in every
  compare cycle,
* the insert count of a generation never passes 4,096 and the generation is
  closed when it reaches it,
* an entry is committed at most once between its allocation and its release,
* a commit held by the scheduler names a live entry that has not committed,
  and no copy attaches to it,
* the flag that keeps an unlink out of ``DST_DROP`` is set only on a dead
  entry,
* a committed ID that has left the compare is found by the Bloom lookup of a
  copy that allocates a new entry within 256 cycles (two swaps are at least
  that far apart),
* the Bloom rows of a header are read in its compare cycle, and an exact
  lookup is issued only for an entry already allocated,
* every header event has exactly one outcome,
* an entry is freed only after the scheduler's done and, for a commit, after
  both inserts have landed,
* the done kinds arrive only for entries in a matching state,
* an insert never reads or writes in a cycle in which a lookup uses its set,
  the clear never touches a set in use, and a lookup that meets an insert of
  its own ID in the read-modify-write window hits,
* a swap happens only with the standby set clear and no scrub pending, and
  the old parity's count is zero at every swap,
* the operation counts never underflow or overflow,
* the registered request OR and report room equal the values they stand
  for, and the queue behind the unsent report head holds reports only while
  the head holds one,
* report FIFOs are never pushed while full and every handshake holds its data,
  except that a waiting retire or unlink may give way to a frame done,
* a sent or abort done is taken whenever both insert queues have room, and
  the entry of a sent order is free in the cycle after its last insert lands,
* the unsent report FIFO never holds ``OUT_SENT``, and sent and abort reports
  never leave in the same cycle,
* a report carries a reject reason only with ``OUT_RISK`` or ``ABORT_RISK``,
  and every done with either names a reason.

Verification
------------

The unit testbench (``dv/unit/dedup/tb_gsk_dedup.sv``) drives both feeds and
contains a behavioural exact table, a behavioural scheduler and a
transaction-level reference model. It checks that every ID with a good copy
gets exactly one commit or one report (overloads and full-bucket reports
aside), that no ID commits twice inside its window, every report field, every
abort report, the field store contents and the arrival cycles read back at
random. The field store is read on the builder's port and on both risk
ports, each risk port in most cycles and often on the entry and copy that
the builder reads in the same cycle, and every read is compared in the cycle
after it. The behavioural scheduler puts a random reject reason in every
done and retires or aborts some entries with ``OUT_RISK`` and ``ABORT_RISK``,
so the reports check that the reason passes for those and is zero otherwise. After every phase it checks ``DST_COMMIT`` and ``DST_RETIRE`` against
the dones it sent, and ``DST_NEW`` against the sum of ``DST_COMMIT``,
``DST_DUP_EXACT``, ``DST_EXACT_FULL``, ``DST_POSSIBLE_DUP`` and ``DST_DROP``.
Every enqueue must come exactly three cycles after its header and every
``fields_in`` exactly one cycle after its fields event (one more for a feed B
copy behind feed A). Its phases are listed below.

.. list-table::
   :header-rows: 1

   * - Phase
     - Traffic
   * - skews
     - both copies in the same cycle, and each feed ahead by 1 to 8 cycles
   * - bad copies
     - speculative sends, aborts, takeovers, both copies bad
   * - resend
     - copies of committed IDs, found in the compare or through the exact table
   * - release race
     - a copy sent as soon as the entry of its committed ID is freed, and two
       copies on one feed
   * - exact answers
     - committed IDs missing from the exact table, answered full or overflow,
       host taking reports in 15 % of the cycles
   * - overload
     - scheduler stopped until the table is full
   * - host stall
     - table full, host taking reports in a quarter of the cycles while
       overloads and then sent and retired reports arrive (no drop allowed),
       then host stopped with every done a retire until the table fills
       (drops required and matched against the overloads with no report)
   * - held commit
     - host stopped until a retire waits for report room, then a feed B copy
       of its ID, which must count in ``DST_DUP_COMPARE`` and not in
       ``DST_ATTACH``
   * - sent past stall
     - host stopped until a retire waits for report room, then four orders
       whose sent dones take the place of the waiting retire, whose reports
       must leave and whose entries must be free with the host still stopped
   * - swaps
     - 400-cycle generations, slow exact lookups and backpressure, so that
       swaps land during exact lookups and inserts race the clear and scrub
   * - after reset
     - reset with traffic in flight, then a header in the first cycles after
       initialization
   * - random
     - 1,500 triggers, random skews and verdicts, backpressure on every
       handshake
   * - false positives (``+test=fp``)
     - random unique IDs on both feeds, 4,096 per generation, five generations
   * - count closes (``+test=count``)
     - closes by count only, dones in bursts of 40 to 60 so that commits
       fall in the cycles around every close, three generations, each of
       which must carry exactly 4,096 exact inserts by tag, then closes by a
       period of 1,000 cycles, which must change the tag exactly every
       1,000 cycles

The false-positive phase prints ``FIGURE bloom_exact_path_fraction`` and fails
above 0.1 %. It counts first copies from the first swap on, when the previous
set is full.

.. list-table::
   :header-rows: 1

   * - Test
     - Run
     - Figure (``make test``)
   * - ``dedup_unit``
     - simulator, seed 1
     -
   * - ``dedup_unit_vl``
     - Verilator, seed 2
     -
   * - ``dedup_unit_macros``
     - simulator with the macro models, seed 5
     -
   * - ``dedup_bloom_fp``
     - simulator, seed 1, ``+test=fp``
     - 2 Bloom hits in 16,384 first copies (0.0122 %)
   * - ``dedup_bloom_fp_vl``
     - Verilator, seed 2, ``+test=fp``
     - 2 Bloom hits in 16,384 first copies (0.0122 %)
   * - ``dedup_count_close``
     - simulator, seed 1, ``+test=count``
     - 12,398 commits, three closes of 4,096 inserts each
   * - ``dedup_count_close_vl``
     - Verilator, seed 2, ``+test=count``
     -

The hash definitions of the specification are checked by two tests of the
exact-table folder. ``exact_hash`` (and ``exact_hash_vl`` under Verilator)
draws the rows with its own Mersenne Twister as the specification describes
them, computes every hash from the ID's bits column by column, and compares
the results and the Bloom row and bit split with ``gsk_hash_pkg`` and
``gsk_dedup_pkg`` for the zero and all-ones IDs, every single-bit ID and its
complement, and 20,000 random IDs. ``exact_hash_doc`` compares the row tables
of the specification with the package.

Formal proof
------------

``formal/dedup_commit/dedup_commit.sby`` proves the commit and abort rules of
the entry table (``gsk_dedup_table``) with SymbiYosys. The harness
``gsk_dedup_commit_check`` instantiates the table with two or three entries
(``ENTRIES``, 64 in the product) and draws trigger IDs from four values. It
plays the rest of the dedup front and its neighbours as free inputs under
assumptions: each feed's ID is at the table a cycle before its compare, a
feed's events come as header, at most one fields event and a verdict, the
scheduler commits only the active copy of a live, uncommitted entry whose
verdict is good and unlinks only dead entries, and the Bloom filter and the
exact table are two sets of IDs that an insert joins when it lands. A Bloom
lookup of an ID in its set must hit, and an exact lookup of an ID in its set
answers found or overflow. The sets are never cleared, so the dedup window
is taken as longer than any trace. The table is read with ``SYNTHESIS``
defined, so its own concurrent assertions stay out of the proof and run in
the simulator with the tests.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion in the harness
     - Assertion in ``gsk_dedup_table``
   * - an ID commits at most one order per window
     - no commit of an ID that has committed before
     - ``commit_unique_in_compare``, ``no_live_twins``,
       ``one_commit_per_entry``
   * - an ID enters the Bloom sets and the exact table only on commit
     - each insert lands on a busy, committed entry that still holds the ID
       taken at its commit
     - ``inserts_land_on_committed``, ``free_after_inserts``
   * - an aborted copy leaves no entry behind
     - an uncommitted entry with no live copy is dead, a dead entry is
       never committed, and an unlinked entry is free once no exact lookup
       is out
     - ``dead_without_live_copy``, ``dead_never_committed``,
       ``unlinked_entry_freed``
   * - a takeover commits exactly once
     - a takeover happens only on an uncommitted entry and leaves it on a
       live copy or dead, and the entry then commits at most once
     - ``takeover_uncommitted``, ``takeover_to_alive_copy``

.. list-table::
   :header-rows: 1

   * - Task
     - Entries
     - Engine
     - Depth
   * - ``prove``
     - 2
     - ``abc pdr``
     - unbounded
   * - ``bmc``
     - 3
     - ``abc bmc3``
     - 12 cycles from reset
   * - ``cover``
     - 3
     - ``smtbmc`` with yices
     - 30 cycles from reset

The result of ``make formal`` is given in :doc:`formal`. Three entries are
checked to 12 cycles only, because ``abc pdr`` did not finish within 15
minutes at that size and each cycle past the twelfth adds over a minute to the
bounded check. The ``cover`` task reaches a commit after a takeover, an
attach, a duplicate in the compare, an exact lookup that finds a committed ID,
an unlink and the two inserts landing together, so the assumptions leave those
cases open. With the entry's release moved ahead of its exact insert,
``prove`` fails on the insert property in five cycles.

The harness ties ``i_commit_wait`` to zero, so a copy dropped on a commit that
still waits at the scheduler is not part of the proof. The Bloom filter and
the exact table are sets in the harness, so their arrays, hashes, partitions,
generation closes and scrub are not part of the proof. That the committed copy
goes out at all depends on the scheduler, so "exactly once" for a takeover is
proved as at most once together with the takeover never leaving the entry
without a live copy.
