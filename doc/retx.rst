Retransmit manager
==================

``gsk_retx`` keeps a copy of every new segment sent on the two order ports
until the peer acknowledges it, resends segments on a retransmission timeout
or a third duplicate ACK, runs the persist timer, and drains removed
sessions. Each port has its own buffer of 2,048 blocks of 64 bytes, held in a
single-port RAM of 4,096 rows of 32 bytes (two rows per block). Free blocks
are kept as block indices in a ring, a RAM FIFO that is filled with every
index after reset. Blocks are taken from the ring as payload arrives and are
returned in any order.

Segment storage
---------------

A grant of the new-segment class reserves ceil((len + 16) / 64) blocks for
the session. The payload beats that the MAC takes are registered once and
then written in rows, one row write every eight beats, with no backpressure.
The first block of a segment starts with a 16-byte descriptor, and the
payload follows it from byte 16. The descriptor row is held until the
payload sum of the segment has arrived from the order builder.

.. list-table:: Descriptor, bits of the first row of a segment
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - sequence number of the first payload byte
   * - 42:32
     - payload length in bytes
   * - 48:43
     - session
   * - 64:49
     - one's-complement payload sum
   * - 75:65
     - first block (the block that holds the descriptor)
   * - 81:76
     - blocks in the segment
   * - 127:82
     - zero

Blocks are chained in a block link RAM of 2,048 entries per port. The entry
of the last block of a segment holds the first block of the next segment of
the same session, so a session list is one chain of blocks from its head
segment to its tail segment. This keeps the next-segment link out of the
descriptor, which would otherwise need a read-modify-write of a data row on
every commit. A segment table (2,048 entries per port, indexed by first
block) holds the sequence number just past the end of each committed segment
and its block count for the walker.

A frame end of the new-segment class retires the oldest granted segment
once its last payload beat and its descriptor are written. A sent segment is
linked to the tail of its session list. An aborted or cancelled segment
returns its blocks to the ring and its unused reservation to the counts.

Freeing on acknowledgment
-------------------------

Every ``wnd_upd_t`` with ``una_moved`` sets a pending bit for the session,
and repeated updates of one session coalesce into that bit. Each port has one
walker that takes pending sessions round robin. It reads the head segment of
the list, and when the segment ends at or below ``snd_una`` (modulo 2^32) it
returns one block per cycle to the ring and moves to the next segment. A
segment of one block is freed every three cycles. Returns of aborted
segments are served ahead of walks.

Whether the walked segment is the tail of its list is decided while it is
checked, before any of its blocks is freed, and is held in a mark that any
later commit of the same session clears. The walk ends on that mark. Its
first block goes back to the ring in the first cycle of the walk and can be
taken again for a new segment of the same session before the last block is
freed, so the first block of the walked segment is never compared with the
tail once the walk has started.

A segment that the reader has pinned is not freed. The walker leaves the
session pending and tries again later. A remove frees nothing by itself. Only
after the handoff of a halted session does the walker free the session's
segments whatever their sequence numbers.

Resending
---------

Each port has one reader, which serves three kinds of request per session:
resend every unacknowledged segment (RTO expiry), resend the first one (third
duplicate ACK), and hand every one to the host (drain of a halted session).
Requests are pending bits, so a second request of a kind that is still
pending is merged with the first. A session that is halted or not installed
has its resend requests cleared.

The reader works in two stages.

#. Selection takes a request, waits until the session has no free walk
   pending or running, and selects the head segment of the list. It reads
   the descriptor, and when the segment is already acknowledged it starts
   again from the list head. Otherwise it places an offer and a segment
   record, and walks the block links of the segment on a second copy of the
   link RAM, passing each block index to the row stage. The link of the last
   block leads to the next segment, until the segment that ends at the tail
   seen when the request was taken.
#. The row stage reads the rows of the oldest segment record into a four-row
   FIFO, from row 0 (whose upper half holds payload bytes 0 to 15) to the
   last row that holds payload. The beats leave the FIFO one a cycle through
   an output register, with ``keep`` on the last beat of each segment. The
   register holds the next beat as soon as the FIFO has one, whether or not
   the frame has been granted.

Payload writes have priority on the data RAM port, and the reader takes the
cycles without one. Reading a row is eight times faster than sending it, and
up to two offers wait for their grant, so the next resend is offered while
the current one is on the wire and its first beat is ready when the MAC needs
it.

A segment is pinned from its selection until its last row has been read and
the link of its last block has been read. The pins are the selected segment
and the four segment records. An ACK that covers a pinned segment still
advances ``snd_una``, and its blocks are freed once the pin drops. A walk
whose next segment was acknowledged meanwhile starts again from the list
head once the walker has freed what is covered.

The reader serves one request at a time. A handoff and a resend are not
mixed in the FIFO. Resend requests wait while handoff rows are in flight, so
a stalled host stream never holds back a granted resend.

Timers
------

The timer wheel (``gsk_retx_timer``) keeps one timer per session in a RAM
with an entry per session. A sweep visits one session a cycle, so every timer
is visited once every ``NUM_SESSIONS`` cycles and counts 1,024 /
``NUM_SESSIONS`` visits to a tick of 1,024 cycles (16 at 64 sessions, 64 at
the 16 sessions of the layout sizes). A timeout in ticks is turned into visits
by a shift, so ``NUM_SESSIONS`` must be a power of two no larger than 1,024,
which elaboration checks. A visit reads
the timer, the session's ``RTO_INIT``, ``RTO_MAX`` and ``RETRY_LIMIT``, and
registered copies of ``snd_una``, the end of the session's last committed
segment and the scheduler's ``i_wnd_blocked`` bit. The timer is written back
in the next cycle. The wheel clears itself in the first sweep after reset.

A session has data outstanding while its last committed segment ends above
``snd_una``. Bytes that were outstanding at install never count, because the
tail starts at the installed ``snd_una``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Condition at a visit
     - Action
   * - data outstanding, no RTO running or ``snd_una`` advanced
     - RTO armed for ``RTO_INIT`` ticks, and the timeout is ``RTO_INIT``
   * - RTO expired, retries below ``RETRY_LIMIT``
     - resend of every unacknowledged segment requested, retries plus
       one, timeout doubled up to ``RTO_MAX`` and armed again
   * - RTO expired, retries at ``RETRY_LIMIT``
     - session halted, ``o_halt_valid`` and ``SEV_RTO_HALT``
   * - nothing outstanding and ``i_wnd_blocked`` set
     - persist timer armed with the current timeout, and at each expiry
       ``o_probe_valid``, timeout doubled up to ``RTO_MAX``
   * - anything else, or halted, or not installed
     - timer stopped

An advance of ``snd_una`` sets the timeout back to ``RTO_INIT`` and the
retries to zero. A timer armed for ``n`` ticks expires exactly ``n`` x 1,024
cycles after the visit that armed it, which is between 1 and
``NUM_SESSIONS`` + 1 cycles after the commit or acknowledgment that caused it. The first resend offer follows
the expiry within about 10 cycles.

Duplicate ACKs are counted per session from ``i_dupack_valid``. The third
requests a resend of the first unacknowledged segment, and the count then
stays at three until ``snd_una`` advances, which clears it.

Halts, drain and handoff
------------------------

A session is halted by its retry limit or by an RST or SYN. The manager
learns of an RST or SYN from TCP receive's session events (``i_rx_evt``),
taken in the cycle the host interface accepts them. A halted session has no
timer and no resend.

A halt reaches each port's reader in the cycle it is decided. Selection stops
at the session's next segment and places no further offer. Of the two offers a
reader can hold, only the first is presented to the MAC. It must stay until
granted, and TCP transmit marks the granted frame void, so the MAC cancels it
before its start character and drains its payload, which the reader delivers
as usual. The second is dropped when its session halts. Its segment record
stays, so the rows already read or still to be read are discarded at the head
of the row FIFO instead of being sent. Each record carries a 3-bit frame
number for this, and a dropped frame is marked until its last row has been
discarded.

A remove stops nothing in this unit. Acknowledgments free the segments and the
timers run on. When the session is both removed and halted, the reader hands
each of its unacknowledged segments to the host on ``o_hoff`` in list order.
The handoff waits until the remove has settled for two cycles and, for two
cycles more, no new frame of the session is marked on ``i_unoffered``,
offered on ``i_tx_req_valid`` or held by the write side between its grant and
its retirement. A segment granted before the halt can wait behind a long
frame on the MAC and commit after it, and an order whose risk check was in
flight at the halt is still offered after a passing verdict. Both must be in
the list before the walk. Once the last beat has
been taken, the walker frees every segment of the session. A removal completes when the session holds no block, no new frame of
it is marked on ``i_unoffered`` or offered on ``i_tx_req_valid``, and no
resend of it is queued or on the wire. An offer cannot be withdrawn, so a
frame picked or offered before the remove is granted after it and its blocks
must be acknowledged too. With ``SPEC_EN`` clear a checked order is offered
only in the cycle after its verdict, nine cycles after its pick, and
``i_unoffered`` holds the session over that gap. The scheduler can still pick
the session in the cycle after the command, which shows on ``i_unoffered``
and ``i_tx_req_valid`` two cycles after it, so both are checked only from
the third cycle after the command. After a handoff the removal also waits for
``i_hoff_idle``, because ``SEV_REMOVED`` takes the host interface's priority
path and would otherwise overtake the last ``REC_UNACKED`` records. The unit
then pulses ``o_release_valid`` and reports ``SEV_REMOVED`` with the final
``snd_una`` and ``snd_nxt``. The two ports share ``o_hoff`` a segment at a
time.

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Content
   * - ``gsk_retx``
     - session settings, send state copies, block counts and caps, counter
       pulses, and the modules below
   * - ``gsk_retx_port``
     - one per port: the free-block ring, the data RAM, the write side
       (``gsk_retx_wr``), the list walker (``gsk_retx_list``) and the reader
       (``gsk_retx_rd``)
   * - ``gsk_retx_timer``
     - the timer wheel
   * - ``gsk_retx_request``
     - duplicate ACK counts and the pending RTO and fast retransmit requests
   * - ``gsk_retx_drain``
     - removals, the start of each handoff, ``SEV_RTO_HALT`` and
       ``SEV_REMOVED`` events and the release
   * - ``gsk_retx_handoff``
     - the choice between the two ports' handoff streams and the output and
       skid registers of ``o_hoff``

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Direction
     - Meaning
   * - ``i_sess_cmd_valid``, ``i_sess_cmd``
     - in
     - session command pulse (install, remove)
   * - ``i_tx_req_valid``, ``i_tx_req``
     - in
     - the scheduler's new frame offer per port, held until granted
   * - ``i_grant_valid``, ``i_grant``
     - in
     - the MAC's grant per port
   * - ``i_psum_valid``, ``i_psum``
     - in
     - payload sum of each granted new segment per port, in grant order
   * - ``i_pay_valid``, ``i_pay_ready``, ``i_pay``
     - in
     - new-segment payload beats per port, taken when the MAC takes them
   * - ``i_tx_done_valid``, ``i_tx_done``
     - in
     - frame end per port, with class, ``aborted`` and ``cancelled``
   * - ``i_wnd_upd_valid``, ``i_wnd_upd``
     - in
     - TCP transmit's send state announcement
   * - ``i_dupack_valid``, ``i_dupack``
     - in
     - duplicate ACK of a session
   * - ``i_wnd_blocked``
     - in
     - per session, the head of the scheduler's queue does not fit the
       window
   * - ``i_unoffered``
     - in
     - per session, registered, a new frame is between its pick and the
       first cycle of its offer
   * - ``i_rx_evt_valid``, ``i_rx_evt``
     - in
     - TCP receive's session event as the host interface takes it
   * - ``o_rtx_req_valid``, ``o_rtx_req``
     - out
     - retransmit class offer per port, held until granted
   * - ``o_rtx_pay_valid``, ``i_rtx_pay_ready``, ``o_rtx_pay``
     - out
     - resent payload per port, in grant order
   * - ``o_free_blocks``, ``o_sess_blocks``
     - out
     - free blocks per port and held blocks per session
   * - ``o_sess_evt_valid``, ``i_sess_evt_ready``, ``o_sess_evt``
     - out
     - ``SEV_RTO_HALT`` and ``SEV_REMOVED`` events
   * - ``o_probe_valid``, ``o_probe``
     - out
     - persist expiry of a session
   * - ``o_halt_valid``, ``o_halt``
     - out
     - retry limit reached
   * - ``o_release_valid``, ``o_release``
     - out
     - removal complete
   * - ``o_hoff_valid``, ``i_hoff_ready``, ``o_hoff``
     - out
     - unacknowledged payload of a removed, halted session
   * - ``i_hoff_idle``
     - in
     - the host interface has framed every record taken from ``o_hoff``
   * - ``o_init_done``
     - out
     - the ring fill and the timer wheel clear are done
   * - ``o_stat``
     - out
     - one pulse per ``retx_stat_e`` counter

Counts and timing
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Behaviour
   * - ``o_free_blocks``
     - blocks neither owned nor reserved, lowered in the cycle after a
       grant and raised two cycles after a block returns
   * - ``o_sess_blocks``
     - blocks owned or reserved by the session, with the same timing
   * - ``o_init_done``
     - rises 2,049 cycles after reset is released
   * - ``o_stat``
     - one pulse per segment committed, freed or rolled back, one cycle
       after the event, and per grant that brings a session to its block
       cap, two cycles after the grant
   * - ``o_sess_evt``
     - ``SEV_RTO_HALT`` ahead of ``SEV_REMOVED``, two cycles after the
       decision

With an idle walker, the first block of a covered segment is counted free
five cycles after the acknowledgment, and each further block one cycle later.
For every port, ``o_free_blocks`` plus the ``o_sess_blocks`` of the sessions
installed on that port equals 2,048 in every cycle after ``o_init_done``.

Requirements on the neighbours
------------------------------

- The scheduler grants a segment only when the port and the session have
  the blocks it needs, and only after ``o_init_done``.
- The payload sum of a segment arrives in grant order, after its grant.
- Every granted new segment delivers its payload stream ending with
  ``last``. A committed segment delivers all of it, while an aborted or
  cancelled one may end early, and its unused reservation then goes back to
  the ring. The first beat comes after the grant cycle.
- A session is installed on the port that carries its segments.
- The scheduler picks no frame of a removed session later than the cycle
  after the cycle that carries the remove command. It marks the session on
  ``i_unoffered`` from the cycle after each pick to the first cycle of that
  pick's offer, so a new offer of a removed session never rises while the
  session is unmarked later than two cycles after the command.
- The MAC takes the beats of a granted resend one a cycle, and ends every
  resend with a ``CLS_RETX`` frame end.

Verification
------------

The testbench ``dv/unit/retx/tb_gsk_retx.sv`` drives both ports with random
segments, aborts, cancellations, frames of other classes, payload stalls,
acknowledgments and window updates, with sequence numbers that wrap. It acts
as the MAC for the retransmit class, granting offers while a resend is on
the wire and taking payload one beat a cycle after a header time. Its model
keeps the segment lists, every segment ever committed and the block counts.
Every resend offer is checked for a committed segment with its length and
sum, and every resent or handed-off byte against the model. At each
checkpoint the counts are compared and every live segment is read back along
the session lists.

The tests are named ``retx_<case>`` in ``dv/tests.list`` and select their
case with ``+test=<case>``.
The lines ending in ``_layout`` build the unit and the testbench at the
layout sizes (``GSK_LAYOUT_SIZES``: 16 sessions, 512 blocks per port), where
the timer intervals are checked against the same ticks of 1,024 cycles. The
``drain`` case names sessions 20 and 21 and does not run at these sizes.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Case
     - What it checks
   * - ``unit``
     - random traffic, a full buffer, removal that waits for the
       acknowledgments or completes at once when nothing is unacknowledged,
       commits racing walks, reset in mid-traffic
   * - ``withheld``
     - one session never acknowledged while the others run
   * - ``rto``
     - expiry between ``n`` and ``n + 1`` ticks of the commit, rounds in
       sequence order across 2^32 with no payload gap and no grant after
       the previous frame ended, backoff 2, 4, 8 capped at 8, halt at the
       retry limit, restart and reset of the backoff on an advance, no
       resend of acknowledged data, handoff of the halted session
   * - ``fast``
     - no resend on two duplicates, one on the third, none on the fourth,
       count cleared by an advance, across 2^32
   * - ``persist``
     - probes at 1, 2, 4 and 4 ticks with a retry limit of 1 and no halt,
       none with the window open or data outstanding, restart after the
       acknowledgment
   * - ``drain``
     - remove waits for the acknowledgments, handoff after RST and after the
       retry limit with host stalls, handoffs of both ports at once, release
       of a halted session with nothing outstanding, no ``SEV_REMOVED``
       while the host still frames records of the session
   * - ``pin``
     - segments acknowledged after their selection are resent intact while
       new segments take every free block, and are freed once read
   * - ``mixed``
     - resends among random traffic at a 1-tick timeout, random frees in any
       order
   * - ``halt``
     - RST with an offer up and a second resend queued, then with the
       session queued behind another session's offer. Exactly the offer up
       is resent, the queued resend and the rest of the round are not, and
       a later resend on the port is intact.
   * - ``halt_granted``
     - a new segment granted before its session halts, by RST or by the
       retry limit, ends committed or aborted one to eight cycles after the
       remove command (one to four after a retry limit halt), with zero to
       two older segments in the list. No handoff beat comes while the
       granted frame is open, a late commit reaches the host behind the
       older segments and an aborted one does not, ``SEV_REMOVED`` follows
       the last of them, and every block returns.
   * - ``check``
     - an order picked from one cycle after to ten cycles before the remove
       command and offered one or nine cycles after its pick, with the
       scheduler's ``i_unoffered`` bit up from the cycle after the pick to
       the offer. The removal waits for the order's commit and its
       acknowledgment, and ``SEV_REMOVED`` reports the ``snd_nxt`` after
       it. With an RST between the pick and the remove, the order commits
       and is handed off behind the older segments.
   * - ``offer``
     - a frame offered before a remove, or one, two or three cycles after
       the command cycle, is granted after the remove. No release while it
       is offered or unacknowledged, and ``SEV_REMOVED`` after its
       acknowledgment.
   * - ``held_link``
     - a 4-byte segment followed at once by a segment whose last beat takes
       its second or third block (49 to 52 and 113 to 116 bytes), with the
       first segment's frame end swept from 2 to 40 cycles after its grant,
       so a block link of the write side meets a commit with a second
       commit in the next cycle. Every list is read back, and at least one
       pair of commits in consecutive cycles is required.
   * - ``records_full``
     - four one-beat segments that end two cycles after their grants, with
       payload sums eight cycles after the grant, so four granted segments
       wait to retire at once (counted from the grants and the retire
       pulses of ``o_stat``), one in five rounds with an abort
   * - ``walk_reuse``
     - the port's ring empty when a segment of 24 down to 2 blocks is
       acknowledged, alone in its list or ahead of another segment, and a
       one-beat segment of the same session granted as soon as the free
       count rises, so it takes the freed first block again. Every list is
       read back after each round, and at least one such commit must come
       before the end of its walk (counted from the pulses of ``o_stat``).

Each case also runs under Verilator (``_vl``) and with the RAM wrappers mapped
to macros (``_macros``), and ``retx_unit_seed16_vl`` runs the unit case under
Verilator with seed 16. The testbench keeps its own copies of the data and
link RAMs, written from the wrapper ports, so it reads the buffer the same way
in both builds. The ring invariant (no block lost, none handed out twice) and
the count invariant are concurrent assertions in the RTL and are checked in
every test, and so are the invariants of the ring proof, which the testbench
binds to both ports.

Formal proof
------------

The proof ``formal/retx_ring`` (``make formal``) takes one port,
``gsk_retx_port`` with its write side, list walker, reader, ring and RAMs, at
4 blocks and 2 sessions. These sizes come from the define
``GSK_FORMAL_SIZES`` in ``gsk_pkg``, and the product's sizes are the defaults.
An environment module drives the port as the scheduler and the MAC do: a grant
only after the fill, within the free count and with a write record free,
segments of 1 to 112 bytes, one payload sum per grant, payload in grant order
and whole unless the frame ends aborted, and one frame end per grant. Every
other input (acknowledgments, flushes, walk requests, resend and handoff
requests, halts and the reader's handshakes) is left free.

The environment keeps its own record of the owner of every block, taken from
the ring's pops and the walker's frees, and asserts the following.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Assertion in ``gsk_retx_port``
     - Property
   * - ``ring_never_full``
     - a block is never returned to a full ring
   * - ``allocated_block_was_free``
     - a block taken from the ring is owned by no segment
   * - ``freed_block_was_owned``
     - a block returned to the ring is owned, so it returns once
   * - ``freed_by_owner``
     - a block is returned by the session whose segment took it
   * - ``free_and_owned_are_all``, ``owned_count_matches``
     - ring and owned blocks add up to the buffer, so none is lost
   * - ``nothing_owned_when_quiet``
     - with no segment being written, listed or freed, every block is back
       in the ring

Each property is an immediate assertion in the environment and a concurrent
assertion of the same name in the assertion section of ``gsk_retx_port``,
where it runs in every unit and top-level test. The prove task shows them for
every reachable state by k-induction, with the invariants listed in
:doc:`formal`, section "Ring proof", which the unit tests also check on both
ports. The cover task shows that within 16 cycles a segment is freed, an
aborted segment is rolled back, a block is freed and another taken in one
cycle, every block is in use, blocks are owned by both sessions at once, and
the port is empty again after a free.
