Architecture
============

``gsk_toe`` is built from eleven units on one clock. Two feed receivers parse the
trigger feeds and raise events for each trigger copy. The dedup front decides
which copy of an ID is live, with the exact ID table behind it, and hands
entries to the trigger scheduler. The scheduler keeps one queue per session
and offers the next segment of each order port to that port's MAC. The order
builder streams the patched template, TCP transmit prepends the headers, and
the retransmit manager keeps a copy of every segment until it is
acknowledged. TCP receive parses the order ports' receive side and feeds
acknowledgments back to TCP transmit. The risk check holds every picked
order to its session's limits beside the speculative send (:doc:`risk`). The
host interface holds the registers, the host streams and the statistics.

::

   feed A --> feed rx --+
                        +--> dedup front --> scheduler --> order builder --+--> MAC tx 0 --> port 0
   feed B --> feed rx --+         |             ^   ^      TCP transmit ---+
                             exact table        |   |      retransmit -----+--> MAC tx 1 --> port 1
                                                |   |          ^   ^
   port 0/1 --> TCP receive --------------------+   +----------+   |
                     |      (FIN, RST)           (window updates)  |
                     +---------------------------------------------+
                                (ACK events, rcv_nxt to TCP transmit)

   host interface: registers, settings, host streams and statistics for every unit

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 20 10 52

   * - Unit
     - Module
     - Instances
     - State it owns
   * - Feed receive
     - ``gsk_feed_rx``
     - 2
     - frame parse state, promised verdict cycle, raw-forward path
   * - Dedup front
     - ``gsk_dedup``
     - 1
     - in-flight entries and their ID compare, per-feed field stores, Bloom
       sets, generation roles and tag
   * - Exact ID table
     - ``gsk_exact_table``
     - 1
     - exact table banks, overflow marks, scrub
   * - Trigger scheduler
     - ``gsk_trigger_sched``
     - 1
     - session queues, ``issue_nxt``, usable windows, ready bits, token
       buckets, entry caps, issue slots
   * - Order builder
     - ``gsk_order_build``
     - 1
     - template RAM, descriptors, base sums and slot default sums
   * - TCP transmit
     - ``gsk_tcp_tx``
     - 1
     - ``snd_una``, ``snd_nxt``, ``snd_wnd``, ``snd_wl1``, ``snd_wl2``,
       ``ack_sent``, header base sums
   * - Retransmit manager
     - ``gsk_retx``
     - 1
     - retransmit buffers, free-block rings, block links, segment lists,
       timer wheel, RTO and persist state, duplicate ACK counts
   * - TCP receive
     - ``gsk_tcp_rx``
     - 1
     - 4-tuple table, ``rcv_nxt``, advertised window, receive buffers
   * - MAC transmit
     - ``gsk_mac_tx``
     - 2
     - class deficits, deficit idle count, CRC, abort sequencing
   * - Risk check
     - ``gsk_risk``
     - 1
     - risk descriptors, session limits, kill bits, exposure counters, one
       check pipeline per order port
   * - Host interface
     - ``gsk_host_if``
     - 1
     - registers, group table, host FIFOs, nanosecond counter, cycle
       counter, statistics counters

The units share the types package ``gsk_pkg`` and the blocks in
``rtl/common``: the XGMII receive and delineation block used by feed receive
and TCP receive, the CRC-32 and one's-complement functions, the hash
functions, FIFOs, a round-robin arbiter and the two RAM wrappers.

Clocking and reset
------------------

Everything runs on ``i_clk`` at 312.5 MHz, so there is no clock domain
crossing inside the block. At 4 bytes a cycle each XGMII interface carries
exactly 10 Gb/s, and a minimum frame with preamble and average gap takes 21
cycles.

``i_rst_n`` is synchronous and resets every control register in every unit.
RAM contents are not reset. The dedup front clears the Bloom sets, the exact
table clears its banks and overflow marks, and the retransmit manager clears
its timer wheel, all starting in the first cycle after reset and running in
parallel. The slowest is the exact table at one bucket row a cycle, 2,048
cycles. The top level ANDs the three done flags into ``init_done``, which
holds the receive front ends in their drop state and makes the host
interface refuse commands and hold the host streams. The host interface
itself needs no sweep, so plain register accesses work at once.

Trigger path
------------

Feed receive registers the XGMII inputs, delineates frames and checks the FCS
four bytes a cycle. It checks the VLAN tag, the IPv4 header and the UDP header
and matches the group table as the bytes stream past. A frame that passes
raises three events, each a single-cycle pulse with no backpressure. The
header event is raised in the cycle after payload byte 11 is on the pins and
carries the ID, session, template, patch count, the malformed flag for the
rules it can see, the arrival timestamp and the promised verdict cycle. The
fields event is raised two cycles after the last patch byte is on the pins. The
verdict comes no later than the promised cycle, including for a frame that
never ends, because the scheduler's speculation test relies on that bound. The
promised cycle is that of the word which would carry the terminate of a frame
of ``H + max(L, 46) + 4`` bytes, where ``H`` is the Ethernet header length and
``L`` the IPv4 total length, plus the three cycles of the feed receive
pipeline. It counts to the terminate rather than to the last FCS byte, because
only the terminate rules out a frame that runs long.

The dedup front accepts one header event a cycle, feed A before feed B when
both fire together. The header is registered on arrival and its ID is compared
with all 64 entries in the next cycle. On a miss an entry is allocated in that
same cycle in state lookup-pending, so the other feed's copy arriving one
cycle later already hits it. The Bloom sets are read in the compare cycle with
four H3 hashes, one per 32 Kbit partition, in both the current and the
previous set. The Bloom result only decides whether the new entry is queued at
once or first goes to the exact table. Each lookup and insert samples the
generation roles and tag on entry and carries them, so a generation close in
mid-lookup does not change its result.

Three Bloom sets rotate through the roles current, previous and standby. A
close makes the standby set current, the current set previous and the
previous set standby. The standby set is cleared in the background, and the
exact table scrubs the tag that has just died. Both start only after every
operation that sampled the old roles has left the arrays, and the next close
waits for both to finish.

The exact table is a d-left hash of two banks, each 2,048 buckets of four
ways, with its own hash per bank. A lookup reads one bucket per bank and
compares all eight ways. An insert writes into the emptier bank, and a full
pair of buckets gets overflow marks tagged with the current generation. Every
write is a read-modify-write because the macros have no write mask.

The scheduler appends each queued entry to its session's queue. Host payload
segments join the same queues through a few staging slots. A session head is
ready when its entry has left exact-pending, its fields are in, its verdict is
good or passes the speculation test, a token is available, the segment fits
the usable window and the port's retransmit buffer has room. The entry terms
are taken from the live entry status in the cycle in which they change, and an
enqueue into an empty queue is evaluated as the head in its own cycle. The
window, token and room terms are registered per session, and the result is
registered as one ready bit per session, so the pick in each cycle is a
round-robin arbiter over 64 ready bits and nothing wider. The usable window is
``snd_una + snd_wnd - issue_nxt``, kept per session and updated from TCP
transmit's window announcements and from the scheduler's own issues and
rollbacks.

Each port has two issue slots, one for the frame on the wire and one for the
frame that follows, so back-to-back frames need no idle cycle between them.
A session does not issue while its previous segment could still be rolled
back, so a rollback only ever undoes the last issue and moves ``issue_nxt``
back by exactly its length.

Transmit path
-------------

Each MAC arbitrates four classes by deficit round robin at frame boundaries:
new segments (scheduler), retransmissions (retransmit manager), pure ACKs
(TCP transmit) and raw host frames (host interface). A grant pulse tells
every unit that serves the frame to sample the offer. TCP transmit builds the
54-byte header (58 with a tag) while the preamble leaves. The TCP checksum is
needed in header beat 12, and it is formed from the per-session pseudo-header
base, the sequence, acknowledgment and window fields and the payload sum that
the order builder returns within 8 cycles of the grant.

The order builder reads the 128-bit template RAM once a cycle, alternating
between the two ports, which gives each port 8 bytes a cycle against the 4 it
sends. It adds the patch values to the base sum and to the default sums of
the slots that the trigger does not patch, and it realigns the template to
the payload's position in the frame.

Each template's length is kept beside its slot words in the descriptor RAM,
because a reset must keep the descriptors. The length, enabled-slot count and
slot widths that the scheduler and the risk check read every cycle are flop
copies. They are taken at every descriptor write, and after a reset the
order builder reads the 128 descriptors back, one a cycle, which ends long
before the 2,048-cycle initialization sweep. Template and descriptor accesses
that arrive meanwhile wait for it.

The MAC sends an order's FCS only when the scheduler's wire verdict for that
frame is known and good and its risk bit is clear. A verdict that turns bad
before the start cancels the frame, and one that turns bad later, or is still
open when the FCS is due, aborts it. A failed risk check does the same with
the abort reason ``ABORT_RISK``. Every granted frame ends with one done pulse in grant order. The
scheduler turns a good done pulse into a commit and a bad one into a rollback.
Only an aborted frame is reported to the dedup front as ``DONE_ABORT``, and a
cancelled one is rolled back without a report.

Dones of sent and aborted frames and dones of head actions (retire and
unlink) wait in separate FIFOs in the scheduler. A retire can wait for the
host stream, because its report is lossless, while a sent or abort done
waits only for the dedup front's insert queues and its report is taken or
dropped by the host interface at once. The pick checks the room of the frame
FIFO only, so a stalled host stream never stops new orders and never keeps
the entry of a sent order in flight.

Latency budget
--------------

The latency of an order is counted at the pins, from the cycle in which the
last trigger field byte is on the feed's RXD (the last patch byte, or byte 11
when the trigger has no patch) to the cycle in which the order's start
character is on TXD. The target is 12 cycles on an idle port, on which no
frame is offered, granted or on the wire from the last field byte to the
order's grant. A pure ACK or a retransmission granted first holds the port
for its whole frame.

Every field ahead of the last field byte has a fixed length, so for a trigger
with ``c`` patches that byte is frame byte 53 + 8c, or 57 + 8c with a VLAN
tag, and it is always in lane 1 of its word. The tag and the feed move it by
whole words, and trailing bytes follow it, so the latency depends on the
patch count alone. Byte 11 is on the pins 2c cycles before the last field
byte.

An order is offered once its session head is sendable, which needs both the
entry that the header event creates and the fields. On the header path the
dedup front allocates and enqueues the entry, and the scheduler then holds
the head until it has registered the entry's template facts, its speculation
test and its stale bit. The stale bit comes last, in the third cycle after
the entry's first busy cycle. On the fields path the fields event sets
``fields_in``. Without a patch both paths start at byte 11 and the header
path decides. With one patch the header path starts two cycles earlier and
still decides, and with two or more patches the fields path decides. The
scheduler can also take an enqueue straight to its ready bit, but only for
an entry that is sendable in the enqueue cycle. A first copy has no verdict
by then and its speculation test is not yet registered, so an order always
starts from its queue head.

The table gives the cycles of each stage on the path that decides. Rows
that lie on the other path, or ahead of the last field byte, count 0. With
one patch the header event is raised in cycle -1 and the entry is enqueued
in cycle 2, so the head is sendable in cycle 4, one cycle after
``fields_in``.

.. list-table::
   :header-rows: 1
   :widths: 16 48 12 12 12

   * - Unit
     - Stage
     - 0 patches
     - 1 patch
     - 2 to 4 patches
   * - feed receive
     - XGMII input register, with the register that holds the next word's
       first two bytes
     - 1
     - 1
     - 1
   * - feed receive
     - header event (``o_hdr_valid``), decoded from the input registers in
       the same cycle
     - 0
     - 0
     - 0
   * - feed receive
     - fields event register (``o_fld_valid``)
     - 0
     - 1
     - 1
   * - dedup front
     - header input register, ID compare and entry allocation
     - 1
     - 0
     - 0
   * - dedup front
     - Bloom result, ``exact_pend`` cleared
     - 1
     - 0
     - 0
   * - dedup front
     - enqueue register (``o_enq_valid``)
     - 1
     - 0
     - 0
   * - dedup front
     - ``fields_in`` set in the entry status
     - 0
     - 1
     - 1
   * - scheduler
     - head held for the new entry's speculation test and stale bit
     - 2
     - 1
     - 0
   * - scheduler
     - ready bit register, pick from the ready bits
     - 1
     - 1
     - 1
   * - scheduler
     - offer register (``o_tx_req_valid``)
     - 1
     - 1
     - 1
   * - MAC transmit
     - grant register, start word chosen
     - 1
     - 1
     - 1
   * - MAC transmit
     - encoder word register
     - 1
     - 1
     - 1
   * - MAC transmit
     - TXD output register, start character on the pins
     - 1
     - 1
     - 1
   * - total
     -
     - 11
     - 9
     - 8

``tm_latency`` measures every patch count on both feeds, each with and
without a VLAN tag, and every case gives the total of its column. The MAC
starts a frame on the grant alone. The start and preamble words give TCP
transmit two cycles to present the first header beat, and the order builder
has until 15 cycles after the grant to present the first payload beat (16
with a VLAN tag), because the 54-byte header ends in lanes 0 and 1 of its
fourteenth beat. Neither is on the latency path.

The unit shares are these, each counted from the cycle in which the unit's
input event is valid:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Share
   * - feed receive
     - ``o_hdr_valid`` one cycle after byte 11 is on the pins,
       ``o_fld_valid`` two cycles after the last patch byte
   * - dedup front
     - ``o_enq_valid`` three cycles after ``o_hdr_valid`` (compare, Bloom
       result, enqueue register), ``fields_in`` one cycle after
       ``o_fld_valid``
   * - scheduler
     - ``o_tx_req_valid`` two cycles after the head becomes sendable on an
       idle port with a free issue slot. The head of a new entry becomes
       sendable no earlier than three cycles after the entry's first busy
       cycle, so the offer follows ``o_enq_valid`` by at least four cycles.
   * - MAC transmit
     - start character on TXD three cycles after a new-segment offer on an
       idle port

Speculation needs the abort to reach the MAC before the FCS of the shortest
order would start. The verdict cycle that feed receive promises is compared
with the cycle in which the order's FCS would be due, computed at issue from
the header and payload lengths, and a head whose verdict could come later
waits for the verdict.

Commit and rollback
-------------------

A commit moves ``snd_nxt`` in TCP transmit, links the segment into its
session's list in the retransmit manager, pops the entry in the scheduler and
makes the dedup front write the ID to the exact table and to the Bloom set
that is current. A rollback leaves ``snd_nxt`` alone, returns the segment's
blocks, moves ``issue_nxt`` back, and either lets the standby copy take over
or releases the entry. A standby copy of the same session takes over at the
head of the queue, and one of another session joins the tail of its own
session's queue at the takeover, whether or not the failed frame has ended. An ID stays in the compare
until a later lookup would find it in both arrays, and a lookup reads the
arrays no earlier than it compares, so every copy meets its ID in one place or
the other.

Receive path
------------

TCP receive has one front end per order port. It holds each frame in a receive
buffer until its three checks (FCS, IPv4 header and TCP checksums) are done,
then looks the 4-tuple up among the installed sessions of that port. A
matching segment becomes one ACK event for TCP transmit, carrying the
sequence, length, flags, acknowledgment and window. In-order payload goes to
the host interface, and ``rcv_nxt`` moves only once the payload FIFO has been
seen to have room for all of it. Out-of-order or duplicate segments raise a
forced ACK. Frames for no session go to the host raw.

TCP transmit applies ACK events in its event pipeline and announces every
change of ``snd_una``, ``snd_wnd`` or ``snd_nxt`` to the scheduler and the
retransmit manager. An ACK is due while ``ack_sent`` differs from
``rcv_nxt``, and the pure-ACK class is offered for a due session with no data
segment about to leave.

Retransmission
--------------

The retransmit buffer of a port is 128 KB, managed as 2,048 blocks of 64 bytes
and stored as 32-byte RAM rows. A segment takes ``ceil((len + 16) / 64)``
blocks from the port's free-block ring as its bytes are written, with a
16-byte descriptor at the start of its first block, and a link RAM chains its
blocks. Committed segments are linked per session in sequence order. When
``snd_una`` moves, the manager walks the session's list from its oldest
segment and gives back to the ring the blocks of every segment wholly below
``snd_una``, in any order. The blocks are reserved at the grant, so the room
the scheduler sees already accounts for segments in flight.

The timer wheel holds one RTO or persist timer per session in a 64-entry
state RAM that is stepped one session a cycle, so each timer is visited every
64 cycles and counts 16 visits to a tick of 1,024 cycles. A visit reads the
timer, the session's settings and the registered outstanding and
blocked-window bits, and writes the timer back in the next cycle. Events
between visits (an install, an advance of ``snd_una``) are kept as one flag
bit per session. An RTO expiry queues every unacknowledged segment of the
session for the retransmit class, and a third duplicate ACK queues the first
one. Resend requests are one pending bit per session and kind, so repeated
requests coalesce.

Each port has one reader. Its selection stage takes a request, waits until no
free walk of the session is pending, selects the head segment, reads its
descriptor and walks its block links on a second copy of the link RAM. It
offers the segment (``rtx_req_t``) to the MAC and passes the block indices to
the row stage. The row stage reads the payload rows of the oldest selected
segment into a four-row FIFO, from which the payload leaves one beat a cycle.
Payload writes have priority on the data RAM port, and reads use the cycles
without one. Up to two offers wait for their grant, so the next resend is on
offer before the current one ends. A retransmission takes payload and payload
sum from the buffer, and TCP transmit gives it a fresh header.

A segment selected for resending is pinned from its selection until its last
payload read and its link read are done. An ACK that covers a pinned segment
still advances ``snd_una``, but the walk frees the segment's blocks only once
the pin drops, and a resend walk whose segment was acknowledged meanwhile
starts again from the head of the session's list. Without the pin, freed
blocks could be taken by a new segment and resent under the old sequence
number. A removed or closed session keeps its segments until the peer has
acknowledged them. A removed session that is halted (RST, SYN or the retry
limit) has its segments read out in list order by the same reader and handed
to the host, and only after the last beat has been taken does the walk free
them whatever their sequence numbers.

Host interface
--------------

The host interface decodes the AXI4-Lite address map, keeps the plain settings
as ``cfg_t`` and the group table in flops, and forwards template and
descriptor accesses to the order builder on a request that is held until the
builder answers. The builder's own addresses are the AXI4-Lite addresses
0x10000 to 0x187FF with bit 16 cleared. Session commands leave as a single
``sess_cmd_t`` pulse that every unit with session fields applies in the same
cycle. Session readback asks TCP transmit for the session's send state and
adds ``rcv_nxt``.

The host receive stream is fed by one priority FIFO for reports of unsent
triggers and session events and by FIFOs for raw feed frames, raw port frames,
session payload, the other reports and the unacknowledged data that the
retransmit manager hands back. The priority FIFO wins whenever it holds a
complete record, and the rest are served round robin a record at a time. The
statistics counters are kept in a RAM bank with their pending pulses in flops
(:doc:`host_if`). The host transmit stream is parsed into records that are
staged whole, raw frames per port for the MAC's raw class and payload segments
in slots that the scheduler queues on their session.

Memories
--------

Every array over 4,096 bits that is read a row at a time sits behind
``gsk_ram_sp`` or ``gsk_ram_1r1w`` and maps to an ASAP7 macro in synthesis.
The match fields of the TCP receive session table (4,224 bits) are flops,
because every bit is compared in every match (:doc:`tcp_rx`). Both wrappers
have a registered read with one cycle of latency, and the single-port one has
no write mask.

The platform's macros drive their read data only in the cycle after a read
and give X after any cycle without one, and the simulation models in
``syn/macros`` do the same. A unit must therefore take read data in the cycle
after the read. A wrapper instance with ``HOLD`` set keeps the data in a
register until the next read, at the cost of one flop per bit, and no
instance sets it. Flop arrays always hold their read data.

.. list-table::
   :header-rows: 1
   :widths: 28 14 26 16 16

   * - Array
     - Owner
     - Shape
     - Wrapper
     - Macros
   * - Bloom partitions, 3 sets of 4
     - dedup front
     - 12 of 256 x 128
     - ``gsk_ram_sp``
     - 12 x fakeram_256x128
   * - Exact table, 2 banks
     - exact table
     - 2 of 2,048 x 273
     - ``gsk_ram_sp``
     - 14 x fakeram7_2048x39
   * - Templates
     - order builder
     - 2,048 x 128
     - ``gsk_ram_sp``
     - 8 x fakeram_256x128
   * - Retransmit buffers
     - retransmit manager
     - 2 of 4,096 x 256
     - ``gsk_ram_sp``
     - 32 x fakeram7_256x256
   * - Block links (two copies), segment tables and free-block rings
     - retransmit manager
     - 2,048 x 11 and 2,048 x 38 per port
     - ``gsk_ram_1r1w``
     - 128 x fakeregfile_128x64
   * - Field stores, 3 copies per feed (order builder, risk check of each
       port)
     - dedup front
     - 6 of 64 x 256
     - ``gsk_ram_1r1w``
     - 24 x fakeregfile_64x64
   * - Risk limits, one copy per port
     - risk check
     - 2 of 64 x 224
     - ``gsk_ram_1r1w``
     - 8 x fakeregfile_64x64
   * - Risk price bands, one copy per port
     - risk check
     - 2 of 128 x 64
     - ``gsk_ram_1r1w``
     - 2 x fakeregfile_128x64
   * - Descriptors, session tables, timer wheel
     - several
     - 64 to 256 rows
     - either
     - fakeram7_64x256, fakeregfile or flops
   * - Host FIFOs and receive buffers
     - host interface, TCP receive
     - a few KB each
     - ``gsk_ram_1r1w``
     - fakeregfile

Ownership and ordering
----------------------

Each piece of state has exactly one writer, and other units see it through a
registered export or ask the owner with an event.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - State
     - Writer
     - Readers
   * - in-flight entries, copy verdicts
     - dedup front
     - scheduler (``o_ent_status``), order builder and risk check (field
       store)
   * - session queues, ``issue_nxt``
     - scheduler
     - none
   * - ``snd_una``, ``snd_wnd``, ``snd_nxt``
     - TCP transmit
     - scheduler and retransmit manager (window announcements), host
       interface (readback)
   * - ``ack_sent``
     - TCP transmit
     - host interface (readback)
   * - ``rcv_nxt``, advertised window
     - TCP receive
     - TCP transmit, host interface
   * - retransmit blocks and segment lists
     - retransmit manager
     - scheduler (free and held block counts)
   * - template descriptors
     - order builder
     - scheduler (``tpl_info_t``), risk check (slot widths)
   * - risk limits, descriptors, exposure
     - risk check
     - host interface (exposure readback)
   * - settings, group table, counters
     - host interface
     - every unit (``cfg_t``, ``group_t``)

The ordering rules that hold across units are these:

* Feed A's header event is taken before feed B's in the same cycle.
* An ID is compared before its copy's Bloom and exact-table reads, and it
  leaves the compare only after its inserts are visible.
* The clear of a retired Bloom set and the scrub of a dead tag start only
  after the last operation that sampled the old roles.
* TCP transmit applies the events of one cycle in the order commit (port 0,
  then port 1), ACK event, install, release, so a commit and an ACK in the
  same cycle are applied commit first. A rollback never reaches its event
  pipeline.
* Done pulses of a port come in grant order, at most two granted frames per
  port are outstanding, and only the last issue of a session can roll back.
* A removal, FIN or RST waits for the session's frame on the wire to commit
  or abort before its queue is retired.
* Orders and host segments of one session go out in queue order.

Interfaces between units
------------------------

The signals and their timing are given in :doc:`unit_interfaces`. A
``valid`` without a ``ready`` is a pulse the receiver must take, and a
``valid``/``ready`` pair transfers when both are high.

.. list-table::
   :header-rows: 1
   :widths: 18 18 30 34

   * - From
     - To
     - Signals
     - Content and protocol
   * - feed receive
     - dedup front
     - ``hdr``, ``fld``, ``vrd``
     - header, fields and verdict pulses per copy, in that order
   * - feed receive
     - host interface
     - ``feed_raw``
     - raw frame beats, ``bad`` with the last beat
   * - dedup front
     - scheduler
     - ``enq``, ``ent_status``
     - queue append pulse, live state of all entries
   * - scheduler
     - dedup front
     - ``done``
     - sent, retired, unlinked or aborted, ``valid`` with one ready for sent
       and abort dones and one for the others
   * - dedup front
     - exact table
     - ``xlkp``, ``xins``, ``xscrub``
     - lookup, insert and scrub requests, ``valid``/``ready``
   * - exact table
     - dedup front
     - ``xlkp_rsp``, ``xins_rsp``, ``xscrub_busy``
     - in-order response pulses, scrub in progress
   * - dedup front
     - host interface
     - ``trig_rpt``, ``sent_rpt``, ``abort_rpt``
     - unsent trigger reports with ``valid``/``ready``, sent and abort
       reports as pulses that are taken or dropped at once
   * - order builder
     - dedup front
     - ``fld_rd``
     - field store read, data in the next cycle
   * - order builder
     - scheduler
     - ``tpl_info``
     - enable, length and slot count per template
   * - scheduler
     - risk check
     - ``risk_chk``, ``risk_shrink``
     - check request pulse the cycle after the pick, shrink of a rolled-back
       frame with ``valid``/``ready``
   * - risk check
     - scheduler
     - ``risk_vrd``
     - verdict pulse seven cycles after the request
   * - risk check
     - dedup front
     - ``risk_fld_rd``
     - field store read per port, data in the next cycle
   * - order builder
     - risk check
     - ``tpl_width``
     - slot widths of every descriptor
   * - scheduler
     - MAC, order builder, TCP transmit, retransmit manager
     - ``tx_req``
     - head of the new-segment class per port
   * - MAC
     - scheduler, order builder, TCP transmit, retransmit manager, host
       interface
     - ``grant``, ``tx_start``, ``tx_done``
     - grant pulse, start pulse, one done pulse per granted frame
   * - scheduler
     - MAC
     - ``wire_vrd``
     - verdict of the oldest granted new segment
   * - order builder
     - MAC, TCP transmit, retransmit manager
     - ``new_pay``, ``psum``
     - payload beats, payload sum within 8 cycles of the grant
   * - TCP transmit
     - MAC
     - ``hdr_tx``, ``ack_req``
     - header beats, pure-ACK class offer
   * - retransmit manager
     - MAC, TCP transmit
     - ``rtx_req``, ``rtx_pay``
     - retransmit class offer and payload beats
   * - retransmit manager
     - scheduler
     - ``free_blocks``, ``sess_blocks``
     - free blocks per port, held blocks per session
   * - retransmit manager
     - scheduler
     - ``halt``, ``release``
     - retry limit reached, removal completed
   * - scheduler
     - retransmit manager
     - ``wnd_blocked``
     - head waits for the send window alone, per session
   * - scheduler
     - order builder
     - ``tpl_held``
     - templates named by queued triggers
   * - TCP receive
     - TCP transmit
     - ``ack_evt``, ``ack_force``, ``rcv_nxt``, ``rcv_wnd``
     - ACK events (``valid``/``ready``), forced ACK pulse, receive state
   * - TCP receive
     - scheduler
     - ``sess_close``
     - FIN or RST pulse
   * - TCP transmit
     - scheduler, retransmit manager
     - ``wnd_upd``, ``dupack``
     - send state announcements, duplicate ACK pulse
   * - TCP receive
     - host interface
     - ``pay``, ``pay_space``, ``port_raw``
     - in-order payload with descriptor, FIFO room, raw frames
   * - TCP receive, retransmit manager
     - host interface
     - ``sess_evt``
     - session events, ``valid``/``ready``
   * - host interface
     - every unit
     - ``cfg``, ``groups``, ``sess_cmd``, ``cycle``, ``ns_time``
     - settings, group table, session command pulse, time
   * - host interface
     - order builder
     - ``tpl_cfg``
     - template window request held until done
   * - host interface
     - risk check
     - ``risk_cfg``, ``cfg.risk_kill``
     - risk window request held until done, kill of every session
   * - risk check
     - host interface
     - ``risk_stat``, ``risk_stat_reject``
     - statistic pulses per port and reject pulses per session
   * - host interface
     - scheduler, order builder
     - ``hseg``, ``hseg_rd``
     - staged host segments and their payload reads
   * - host interface
     - MAC
     - ``raw_tx``, ``raw_pay``
     - raw frame class offer and beats

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Item
     - Need
     - Provision
   * - Header events into the dedup front
     - 2 per 21 cycles
     - 1 a cycle
   * - Bloom ports
     - 1 read cycle on 8 arrays per lookup
     - inserts take 2 cycles on 4 arrays, a clear 256 cycles per close
   * - Exact-table ports
     - late second copies, 2 per 21 cycles
     - 1 lookup a cycle per bank, inserts and scrub 2 cycles a row
   * - Template RAM
     - 4 bytes a cycle per port
     - 16 bytes a cycle
   * - Retransmit buffer
     - 4 bytes a cycle written and 4 read per port
     - 32 bytes a row
   * - Retransmit blocks
     - about 1,500 minimum segments per port in two 50 us round trips
     - 2,048 per port
   * - Latency from the last trigger field byte to the order's start
       character
     - 12 cycles on an idle port
     - 11 cycles for a trigger without a patch, 9 with one patch and 8 with
       two to four (see the latency budget above)
   * - Scheduler pick
     - one pick a cycle at 312.5 MHz
     - registered ready bits and usable windows, arbiter only
