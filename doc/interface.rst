Interface specification
=======================

``gsk_toe`` turns multicast UDP triggers into orders on hardware TCP
sessions. Feed A and feed B carry the same triggers. For each trigger ID the
block keeps the first valid copy, fills the order template that the trigger
names with the trigger's patch values, and sends the order on the session
that the trigger names, on one of two order ports. With speculation enabled
the order leaves before the trigger's own checks are complete, and a copy
that then fails is aborted on the wire while the other feed's copy takes
over. The block acknowledges the exchange's data, retransmits lost segments,
passes in-order session payload to the host and sends the host's own frames
and session payload. Host software installs and removes sessions, programs
templates and settings over AXI4-Lite, and receives a report for every
trigger that was not sent.

This document specifies what is seen at the ports and registers. Multi-byte
fields on the wire are big-endian. On every 32-bit bus of the block the first
byte of a stream is in bits 7:0, and a register field holding a number is
an ordinary binary value.

Ports
-----

Every port is synchronous to the rising edge of ``i_clk``. The sizes come
from ``gsk_pkg`` (``NUM_FEEDS`` = 2, ``NUM_PORTS`` = 2, ``XGMII_DW`` = 32,
``XGMII_CW`` = 4, ``AXIL_AW`` = 18). Index 0 of a feed array is feed A and
index 1 is feed B.

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - clock, 312.5 MHz
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_feed_rxd``
     - in
     - [2][32]
     - XGMII receive data of feeds A and B
   * - ``i_feed_rxc``
     - in
     - [2][4]
     - XGMII receive control of feeds A and B
   * - ``i_port_rxd``
     - in
     - [2][32]
     - XGMII receive data of order ports 0 and 1
   * - ``i_port_rxc``
     - in
     - [2][4]
     - XGMII receive control of order ports 0 and 1
   * - ``o_port_txd``
     - out
     - [2][32]
     - XGMII transmit data of order ports 0 and 1
   * - ``o_port_txc``
     - out
     - [2][4]
     - XGMII transmit control of order ports 0 and 1
   * - ``i_axil_awvalid``
     - in
     - 1
     - AXI4-Lite write address valid
   * - ``o_axil_awready``
     - out
     - 1
     - write address ready
   * - ``i_axil_awaddr``
     - in
     - 18
     - write byte address
   * - ``i_axil_wvalid``
     - in
     - 1
     - write data valid
   * - ``o_axil_wready``
     - out
     - 1
     - write data ready
   * - ``i_axil_wdata``
     - in
     - 32
     - write data
   * - ``i_axil_wstrb``
     - in
     - 4
     - write byte strobes
   * - ``o_axil_bvalid``
     - out
     - 1
     - write response valid
   * - ``i_axil_bready``
     - in
     - 1
     - write response ready
   * - ``o_axil_bresp``
     - out
     - 2
     - write response (OKAY, SLVERR or DECERR)
   * - ``i_axil_arvalid``
     - in
     - 1
     - read address valid
   * - ``o_axil_arready``
     - out
     - 1
     - read address ready
   * - ``i_axil_araddr``
     - in
     - 18
     - read byte address
   * - ``o_axil_rvalid``
     - out
     - 1
     - read data valid
   * - ``i_axil_rready``
     - in
     - 1
     - read data ready
   * - ``o_axil_rdata``
     - out
     - 32
     - read data
   * - ``o_axil_rresp``
     - out
     - 2
     - read response (OKAY, SLVERR or DECERR)
   * - ``o_hrx_tvalid``
     - out
     - 1
     - host receive stream (block to host) valid
   * - ``i_hrx_tready``
     - in
     - 1
     - host receive stream ready
   * - ``o_hrx_tdata``
     - out
     - 32
     - host receive stream data
   * - ``o_hrx_tkeep``
     - out
     - 4
     - host receive stream byte enables
   * - ``o_hrx_tlast``
     - out
     - 1
     - last word of a record
   * - ``i_htx_tvalid``
     - in
     - 1
     - host transmit stream (host to block) valid
   * - ``o_htx_tready``
     - out
     - 1
     - host transmit stream ready
   * - ``i_htx_tdata``
     - in
     - 32
     - host transmit stream data
   * - ``i_htx_tkeep``
     - in
     - 4
     - host transmit stream byte enables
   * - ``i_htx_tlast``
     - in
     - 1
     - last word of a record
   * - ``o_irq``
     - out
     - 1
     - interrupt, level, active high

Clock and reset
---------------

The block has one clock, ``i_clk`` at 312.5 MHz (3.2 ns), and one reset,
``i_rst_n``. The reset is synchronous and active low, and it must be held low
for at least one rising edge. It returns every register to its reset value,
sets every statistics counter and the nanosecond counter to zero, uninstalls
every session, disables every template, empties every FIFO and queue, and
forgets every trigger in flight. It does not clear template bytes, template
descriptors or the session readback words other than ``INSTALLED``. A reset
leaves each of them as it was, so the session readback words show where
each session stood until it is installed again. A word never written since
power-up reads undefined.

In the text below, cycle 0 is the first rising edge of ``i_clk`` at which
``i_rst_n`` is high after a reset. From cycle 0 the block runs an
initialization sweep that clears the Bloom filter sets, the exact table with
its overflow marks, and the retransmit timer wheel. The sweep ends by cycle
2,048, and ``STATUS.INIT_DONE`` and ``IRQ_STATUS.INIT_DONE`` read one no more
than 4 cycles later.

.. list-table:: Port behaviour around reset
   :header-rows: 1
   :widths: 22 39 39

   * - Interface
     - While ``i_rst_n`` is low
     - From cycle 0 until ``INIT_DONE``
   * - Feed receive
     - inputs ignored
     - every frame whose start character arrives is dropped and counted
       (``FST_INIT_DROP``)
   * - Order-port receive
     - inputs ignored
     - every frame whose start character arrives is dropped and counted
       (``RST_INIT_DROP``)
   * - Order-port transmit
     - idle (``txd`` = 0x07070707, ``txc`` = 0xF)
     - idle
   * - AXI4-Lite
     - ``o_axil_awready``, ``o_axil_wready``, ``o_axil_arready``,
       ``o_axil_bvalid`` and ``o_axil_rvalid`` low
     - plain reads, writes and risk commands are served normally, and
       every session or template command answers SLVERR
   * - Host receive stream
     - ``o_hrx_tvalid`` low
     - ``o_hrx_tvalid`` low
   * - Host transmit stream
     - ``o_htx_tready`` low
     - ``o_htx_tready`` low
   * - ``o_irq``
     - low
     - follows ``IRQ_STATUS`` and ``IRQ_MASK``

The outputs take the values in the middle column at the first rising edge at
which ``i_rst_n`` is low. A frame that the block was sending at that edge is
cut off without a terminate character. A frame that is arriving when the
reset ends has no start character in the block's view, so it is ignored up to
its end and is not counted.

An access in cycle 0 is served like any other. The AXI4-Lite slave can accept
a read or write address in cycle 0. A read returns the reset value with
OKAY, so ``STATUS`` reads with ``INIT_DONE`` at zero. A write to a plain
register takes effect, and a session or template command answers SLVERR
because the sweep is running. A frame whose start character is on a receive
port in cycle 0 is dropped and counted as above, and the host transmit stream
is not ready.

XGMII interfaces
----------------

The four XGMII interfaces are 32-bit single data rate. Lane ``k`` is data
bits ``8k+7:8k`` with control bit ``k``, and lane 0 carries the earliest byte.
The control characters used are start (0xFB), terminate (0xFD), error (0xFE)
and idle (0x07). A sequence ordered set has 0x9C in lane 0 with only control
bit 0 set.

Receive
~~~~~~~

A frame begins with a start character in lane 0 followed by the preamble
(bytes 0x55 in lanes 1 to 3, then 0x55 0x55 0x55 0xD5). The next word carries
frame bytes 0 to 3, so frame byte ``n`` is in lane ``n`` mod 4. The frame
ends at the first terminate character, which may sit in any lane, and the
data lanes before it in the same word belong to the frame. The last four
bytes are the FCS (CRC-32 as IEEE 802.3 defines it).

Outside a frame, idle, error and sequence ordered sets are ignored, and a
start character in lanes 1 to 3 is ignored together with the frame that
follows it. Sequence ordered sets are counted on the feeds
(``FST_SEQ_OS``). Inside a frame, any control character other than terminate
makes the frame bad. A start character in lane 0 inside a frame ends that
frame as bad and begins a new one.

A received frame is bad when its preamble differs from the one above, when
it carries an error or other unexpected control character, when its FCS is
wrong, when it is shorter than 64 bytes, or when it runs past 2,000 bytes
without a terminate, in which case the receiver ends it there and ignores
the rest up to the terminate. Every length here counts the frame from the
first destination address byte to the last FCS byte.

Transmit
~~~~~~~~

Between frames the transmit interface sends idle in all lanes. A frame is the
start word (0xFB 0x55 0x55 0x55, control 0x1), the preamble word (0x55 0x55
0x55 0xD5, control 0x0), the frame bytes, the FCS and a terminate character
in the lane after the last FCS byte. The lanes after the terminate carry idle.
A frame shorter than 60 bytes is padded with zero bytes to 60 bytes before
the FCS, so no frame is shorter than 64 bytes.

Every start character is in lane 0. The gap between two frames is counted
from the terminate character (included) to the next start character
(excluded), and it is chosen by the deficit idle count of IEEE 802.3 clause
46. When the terminate sits in lane ``t``, the gap can be ``4 - t`` plus a
multiple of four. With a deficit ``D`` that is 0 after reset, the MAC takes
the largest such gap ``g`` not above 12 when ``D + 12 - g`` is at most 3, and
then adds ``12 - g`` to ``D``. Otherwise it takes the smallest gap ``g``
above 12 and subtracts ``g - 12`` from ``D``. Gaps therefore lie between 9
and 15 bytes and average 12 over back-to-back frames.

A gap is longer when the MAC has no frame ready, and when the frame next to
start is cancelled before its start character (an order whose verdict or
risk check fails, a pure ACK left with no session to acknowledge, or a pure
ACK or resend of a session that has stopped). The port stays idle while the
MAC drains the cancelled frame's header and payload. Each cancelled frame
delays the start character of the frame behind it, whatever its class, by
at most 17 cycles beyond the gap rule plus one cycle for each payload word
of the cancelled frame, and by one cycle more on a port with a VLAN tag.
Behind a cancelled pure ACK a waiting pure ACK or raw frame therefore starts
at most 17 cycles late (18 with a tag), and behind a cancelled resend of
1,460 bytes at most 382 cycles late (383). A longer gap does not change
``D``.

An aborted frame ends with one word of error characters in all lanes
(control 0xF), then the complement of the FCS of the frame bytes sent before
that word, then a word with the terminate in lane 0 and idle in lanes 1 to 3.
The error word takes the place of the next word the frame would have sent,
so every frame byte before it is a whole word of data. Frame bytes include
padding. The gap after an aborted frame follows the rule above with ``t`` = 0.

Trigger frames
--------------

A feed frame is a trigger when its headers pass every check in the
following table, in which ``H`` is the Ethernet header length (14, or 18 with
a tag).

.. list-table:: Trigger frame checks
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Rule
   * - VLAN tag
     - At most one 802.1Q tag (TPID 0x8100). A tagged frame passes when its
       VLAN ID equals the feed's ``VLAN_ID``. An untagged frame passes when
       ``UNTAGGED_OK`` is one and ``TAG_REQUIRED`` is zero. The priority and
       DEI bits are ignored.
   * - EtherType
     - 0x0800 (after the tag, if any)
   * - Destination MAC
     - 01:00:5E followed by the low 23 bits of the destination IP address
   * - IPv4 header
     - version 4, header length 5 words, no fragment (MF clear, offset 0),
       protocol 17, header checksum correct
   * - IPv4 destination and UDP destination port
     - equal to the address and port of a group table entry whose enable bit
       for this feed is set
   * - UDP length
     - at least 20 (a UDP payload of at least 12 bytes)
   * - ``CTRL.ENABLE``
     - set when the UDP header is checked

Other fields (source addresses, TTL, DSCP, DF, the IPv4 identification and
the UDP source port) are not checked. Two group entries with the same address
and port behave as one.

A frame that is good but not a trigger is counted and dropped, or forwarded
whole to the host as a raw frame when ``CTRL.RAW_FWD_A`` or
``CTRL.RAW_FWD_B`` is set for its feed. A frame that is bad, or that was
dropped during the initialization sweep, is never forwarded. The group table
as it stands in the cycle in which a frame's UDP header is checked decides
for that frame, so an entry changed later does not affect a frame already
past its UDP header.

For a trigger the block then checks the rest of the frame and gives a
verdict, good or bad, for this copy. The verdict is known no later than a
promised cycle that follows from the frame's start and from
``H + max(L, 46) + 4`` bytes, where ``L`` is the IPv4 total length. A frame
that has not ended by then is bad, even if it never terminates. A trigger is
bad for the reasons in the following table. When several apply, the reason
given is the first fault in the table among those seen when the verdict is
made.

.. list-table:: Verdict reasons (``vrd_reason_e``)
   :header-rows: 1
   :widths: 18 8 74

   * - Name
     - Code
     - Condition
   * - ``VRD_GOOD``
     - 0
     - no fault, the copy is good
   * - ``VRD_ERR_CHAR``
     - 2
     - error or unexpected control character in the frame
   * - ``VRD_PREAMBLE``
     - 3
     - preamble or start frame delimiter wrong
   * - ``VRD_LONG``
     - 5
     - frame longer than ``H + max(L, 46) + 4`` bytes, or still running at
       the promised cycle
   * - ``VRD_TRUNC``
     - 4
     - frame shorter than ``H + L + 4`` bytes, or shorter than 64 bytes
   * - ``VRD_FCS``
     - 1
     - FCS wrong
   * - ``VRD_LEN``
     - 6
     - UDP length differs from ``L - 20``
   * - ``VRD_UDP_CSUM``
     - 7
     - UDP checksum not zero and wrong
   * - ``VRD_RESET``
     - 8
     - reserved, never given

Trigger payload
~~~~~~~~~~~~~~~

The trigger is the UDP payload, ``P`` = UDP length - 8 bytes long.

.. list-table:: Trigger payload
   :header-rows: 1
   :widths: 22 78

   * - Bytes
     - Field
   * - 0 to 7
     - trigger ID, 64 bits
   * - 8
     - session index in bits 5:0, bits 7:6 zero
   * - 9
     - template index in bits 6:0, bit 7 zero
   * - 10
     - patch count ``c``, 0 to 4
   * - 11
     - reserved, zero
   * - 12 + 8k to 19 + 8k
     - patch value ``k`` for ``k`` below ``c``
   * - after the last patch
     - up to 32 bytes, ignored

A good trigger is malformed when a reserved bit is set, when ``c`` is above
4, when ``P`` is below ``12 + 8c`` or above ``12 + 8c + 32``, or when ``c``
is above the number of enabled slots of its template. A malformed trigger is
not sent and is reported to the host as ``OUT_MALFORMED``.

Deduplication
-------------

A trigger ID gets at most one order per dedup window. An ID with a good copy
gets exactly one outcome, an order or a report to the host, except for the
reports that record nothing (below). The first copy of an ID to arrive,
whatever its feed, becomes the active copy. A copy of the
same ID from the other feed that arrives while the first is in flight becomes
the standby copy. Copies are ordered by the cycle in which their byte 11 is
received, and when both feeds deliver it in the same cycle, feed A's copy is
first. If the active copy turns out bad, the standby copy takes over, even
when the active copy's order was already on the wire and had to be aborted.
A copy that takes over is handled with its own session, template and patch
values, which can differ from the first copy's when a byte was corrupted.
When no good copy remains, the ID leaves the block without a trace, and a
later copy of it is treated as new.

A copy that takes over for another session joins the tail of that session's
queue at the takeover decision, wherever the trigger is then: at any place
in the first copy's queue, or issued, with its order offered, on the wire or
being cancelled. The decision follows the end of the failed copy's frame on
the feed pins. Let ``E`` be the cycle of the word that ends that frame, which
is the word carrying its terminate character, or the word with the start
character in lane 0 that cuts it short. For a frame that has not ended by
its promised verdict cycle, ``E`` is the cycle of the word that would carry
the terminate of a frame of ``H + max(L, 46) + 4`` bytes. A standby copy
whose byte 11 is on the pins after ``E``, in cycle ``B``, takes over as soon
as it attaches, and ``B`` then stands in for ``E`` in the rules below, except
that a byte 11 in cycles ``B`` to ``B + 12`` can be handled either way. A
trigger of the new session whose
first copy has its byte 11 on the feed pins in cycle ``E + 13`` or later joins
behind the takeover copy, and one whose byte 11 is in cycle ``E + 6`` or
earlier joins ahead of it. A byte 11 in cycles ``E + 7`` to ``E + 12`` can be
handled either way. Two copies that take over for the same session join in
the order of their ``E``, or in either order when their ``E`` are fewer than
seven cycles apart. The entry caps of the new session are checked when the
copy joins, and a copy over a cap is retired as ``OUT_BACKLOG`` once its
verdict is good. A trigger that was over a cap when its first copy arrived
is never queued, whatever session its takeover copy names.

A copy that takes over for the same session, with its byte 11 on the pins
by ``E``, keeps its trigger's place in the queue. If the trigger's order was
offered or on the wire, the failed frame is cancelled or aborted, and the
trigger goes back to the head of the queue when that frame has ended, ahead
of every segment that joined after it. A standby copy for the same session
whose byte 11 is after ``E`` joins the tail of the queue when it takes
over, with ``B`` in place of ``E``.

When the failed copy's order was already offered to its port, a copy that
takes over for another session still joins the new queue at the decision,
but its order cannot issue before the failed frame has ended at the order
port of the first copy's session, and the segments behind it in the new
queue wait for it. A frame aborted on the wire ends with the terminate after
its complemented FCS, and the takeover copy's start character comes six or
more cycles after the word that carries that terminate. A frame cancelled
before its start character leaves nothing on the pins. It ends once the
port has drained its header and payload, so a longer template holds the
takeover copy back for longer.

An ID is recorded when its trigger commits. It commits when its order has
been sent whole with a good verdict, or when it is retired to the host for a
reason of its own: malformed, session not installed, template disabled,
stale, session backlog, session closing or removed. A bad copy never commits.
A recorded ID is recognized from then on until the second generation close
after its commit, so the dedup window lasts between one and two generation
periods. A generation closes at 4,096 commits or when ``GEN_PERIOD`` cycles
have passed since the last close, whichever is first. A close that falls
while the block is still clearing the arrays of the generation that left the
window at the previous close waits until that clear is done, and
``GEN_PERIOD`` then counts from the delayed close. After the window a copy of
the ID is treated as new, except that the exact table may report it as a
possible duplicate.

A copy of a committed ID is a duplicate whether it meets the ID's in-flight
entry or finds the ID in the Bloom filter and the exact table, and it never
becomes a standby copy. An order counts as sent whole at its terminate
character. A copy whose byte 11 is on the feed pins after the cycle that
carries the order's terminate character is dropped as a duplicate, and a
copy whose byte 11 arrives three or more cycles before that cycle attaches
as the standby copy. A copy whose byte 11 is in that cycle or one of the two
before it can be handled either way. In every case it gives no order and no
record.

A close takes effect at a cycle boundary, and the new generation is current
from the first cycle after it. Closes by ``GEN_PERIOD`` that do not wait are
exactly ``GEN_PERIOD`` cycles apart. A copy samples the generation once, and
its Bloom lookup and exact lookup use the generation that is current in its
sample cycle, whatever closes later. The sample cycle is two cycles after the
cycle in which the copy's byte 11 is on the feed pins. For a feed B copy whose
byte 11 is on the pins in the same cycle as the byte 11 of a feed A copy, it
is three cycles after. A copy whose byte 11 arrives in cycle ``T`` therefore
sees a close whose new generation is current from cycle ``T + 2`` (``T + 3``
for the feed B copy behind feed A), and does not see a close whose new
generation is current from cycle ``T + 3`` (``T + 4``).

.. list-table:: Outcome of a copy
   :header-rows: 1
   :widths: 40 25 35

   * - Case
     - Order
     - Host record
   * - first good copy of a new ID, sendable
     - sent once
     - sent report (if enabled)
   * - copy of an ID in flight and not committed, other feed
     - none (standby)
     - none
   * - copy of an ID in flight, same feed as the active copy
     - none, dropped
     - none
   * - copy of an ID recorded within the window
     - none, dropped
     - none
   * - copy whose verdict is bad
     - none, or an aborted frame
     - abort report if a frame was aborted
   * - good copy, outcome other than sent
     - none
     - unsent report with the outcome, ID recorded unless the outcome is
       ``OUT_OVERLOAD``, ``OUT_EXACT_FULL`` or ``OUT_POSSIBLE_DUP``

The block holds at most 64 IDs in flight. A copy that finds no free entry is
reported as ``OUT_OVERLOAD`` at once, with nothing recorded. Because the
three outcomes that record nothing leave the ID unknown to the block, the
other copy of that ID is handled as a first copy and can produce its own
report or even be sent.

A feed cannot be held back, so overload reports wait in a queue of four
behind the other trigger reports. An overload report that finds this queue
full is dropped and counted in ``DST_OVL_DROP``, and ``IRQ_STATUS.HRX_DROP``
is set. Its ID is not recorded, as for every overload. Every other trigger
report waits for room and is never lost. The trigger of a sent or retired
report, and of an ``OUT_EXACT_FULL`` or ``OUT_POSSIBLE_DUP`` report, keeps
its in-flight entry until the report finds room in the block's report
queue, which only the host receive stream empties. A report of a sent order
never waits behind reports of unsent triggers, and it is taken or dropped at
once (Host receive records), so the entry of a sent order is released as
soon as the ID's Bloom and exact-table inserts have landed, whether or not
the host reads. A later copy of that ID is then found by the exact table and
counted in ``DST_DUP_EXACT``, not in ``DST_DUP_COMPARE``. A host
that drains slowly therefore loses nothing unless four overloads are already
waiting when another one occurs.

Up to 18 reports of unsent triggers wait ahead of the host receive stream:
eight in the priority FIFO (Host receive records), two at its input and
eight in the report queue. Session events take places in the priority FIFO
and overload reports in the report queue, so fewer wait while these are
present. A host that stops reading for good therefore lets at most 18 unsent
triggers release their entries, and the entries of the unsent triggers
after them stay held until all 64 are held. Then every new copy is an
overload whose report is dropped and counted, and no order is sent for it.

Entries are shared under caps so that one slow session or port cannot take
them all. When a copy allocates an entry, the trigger is over its cap if its
session already holds ``ENTRY_CAP`` queued entries, if its port already holds
``PORT_ENTRY_CAP`` queued entries, or if no more than ``ENTRY_RESERVE``
entries were free. An over-cap trigger is never queued. Once its verdict is
good it is retired as ``OUT_BACKLOG``, with its ID recorded.

The exact table holds 16,384 IDs in two banks of 2,048 buckets with four
ways. A copy whose ID is not in flight but hits the Bloom filter waits for the
exact table. If the table finds the ID, the copy is a duplicate. Otherwise, if
either bucket carries an overflow mark of a live generation, the trigger is
reported as ``OUT_POSSIBLE_DUP`` once its verdict is good, whether or not the
buckets are full. If neither bucket carries a live mark and both buckets are
full, it is reported as ``OUT_EXACT_FULL`` once its verdict is good. A commit
that finds both buckets full still stands and marks both buckets, so no later
copy of that ID is sent within the window.

.. list-table:: Exact lookup of a copy
   :header-rows: 1
   :widths: 20 20 20 40

   * - ID in a live way
     - Live overflow mark
     - Both buckets full
     - Outcome
   * - yes
     - any
     - any
     - duplicate, dropped
   * - no
     - yes
     - any
     - ``OUT_POSSIBLE_DUP``
   * - no
     - no
     - yes
     - ``OUT_EXACT_FULL``
   * - no
     - no
     - no
     - new, the copy goes on

Liveness of ways and marks is judged with the tag of the copy's sample
cycle.

Hashes
~~~~~~

The Bloom filter and the exact table index the 64-bit trigger ID with H3
hashes. The ID is taken as one 64-bit number, byte 0 of the payload in bits
63:56 and byte 7 in bits 7:0. Each hash has a matrix of 64-bit rows, one row
per hash bit, and bit ``j`` of the hash is the parity (XOR of all bits) of
the ID ANDed with row ``j``. Every hash is linear over GF(2), so IDs with
chosen indices in several hashes at once can be found by solving the linear
system of their rows.

The Bloom filter has four hashes of 15 bits, one per partition ``k`` (0 to
3). Bits 14:7 of hash ``k`` select one of 256 rows of 128 bits in partition
``k`` of a set, and bits 6:0 select the bit in that row. An ID is present in
a set when its four bits are set in the set's four partitions, and a lookup
hits when the ID is present in the set of the current or of the previous
generation.

The exact table has two hashes of 11 bits, one per bank ``b`` (0 and 1).
Hash ``b`` is the index of the ID's bucket in bank ``b``. A way is live when
it is valid and its tag is that of the current or the previous generation. An
insert goes to the bank whose bucket has more free (not live) ways, bank 0
when both have the same number, and takes the lowest free way. The bucket
pair of an ID is therefore full after eight commits, within two
generations, of other IDs that share both of its bucket indices.

The matrices are drawn from Python's ``random.Random`` seeded with the
integer ``0x6B5E2026``, one ``getrandbits(64)`` per row, in this order:
rows 0 to 14 of Bloom hashes 0, 1, 2 and 3, then rows 0 to 10 of exact
hashes 0 and 1. ``rtl/common/gen_hash_pkg.py`` writes them into
``gsk_hash_pkg`` and the tables below list them in hexadecimal.

.. list-table:: Bloom hash rows
   :header-rows: 1

   * - Row
     - Hash 0
     - Hash 1
     - Hash 2
     - Hash 3
   * - 0
     - ``b84bf8a9df3300b8``
     - ``e7b14cb3b0f26d6e``
     - ``d5e3d64ab12a5786``
     - ``ddbc744182a30b5b``
   * - 1
     - ``98aed7176197fade``
     - ``9924ad71622d70f8``
     - ``5a4cf932ea44e114``
     - ``515f98511bc603dc``
   * - 2
     - ``873260b9c8f0b40a``
     - ``88c5736fd5cbc8a2``
     - ``a8a58222eef06adf``
     - ``b6aa2c4acec58415``
   * - 3
     - ``21f59bd159d8ec20``
     - ``cbdc2919ff3c8cee``
     - ``7da881926451888a``
     - ``e864855ed6c6f567``
   * - 4
     - ``97b7a305a150d124``
     - ``d387f34c57ea7b53``
     - ``ff379a2b75332d5d``
     - ``1e1c31800e59da76``
   * - 5
     - ``57db3efe963397cc``
     - ``c7e9535b9a7bbc5b``
     - ``39c89bb02a368544``
     - ``c119536359e200df``
   * - 6
     - ``6a83f937c6d5bfb7``
     - ``adb103ce47464531``
     - ``8cad834641d1a057``
     - ``982475395494bde0``
   * - 7
     - ``f781dbf872b1410a``
     - ``168a96b53486d2e4``
     - ``98bf14c0b890e856``
     - ``78b576086cc1b06d``
   * - 8
     - ``4fd98ab5822d7de7``
     - ``c0c7336c8939f83e``
     - ``bbb3dfe9a3a51267``
     - ``c4e0e12e635feffe``
   * - 9
     - ``f7cef3b958980f0e``
     - ``4502e5020947e409``
     - ``e80fc3c20ee39550``
     - ``f1fd88b053bf2d79``
   * - 10
     - ``b1dcfcf3a0c2d72b``
     - ``92ce5b22e61c5188``
     - ``41cf9048c403a805``
     - ``1949aae81154e094``
   * - 11
     - ``6d0ca95ce49717f0``
     - ``13cf98e88a9d4323``
     - ``b5e27f9da258b547``
     - ``b1484714c497b01c``
   * - 12
     - ``621473183c3efd07``
     - ``09da14a28364ef14``
     - ``74164230086c22c9``
     - ``1be680f027706c17``
   * - 13
     - ``2c1729c8bdbc3f04``
     - ``d97424f54606cdaa``
     - ``156ad7f76db2ba06``
     - ``9b0625df6bf35b48``
   * - 14
     - ``01f9f0f59bcc92c9``
     - ``b52c23f9b22cfb16``
     - ``2133e83be84f233f``
     - ``e6599a9863af129d``

.. list-table:: Exact-table hash rows
   :header-rows: 1

   * - Row
     - Bank 0
     - Bank 1
   * - 0
     - ``110b653641be612d``
     - ``2b816a9eb2917004``
   * - 1
     - ``aca12d2a1a3fbe8f``
     - ``b210f82ad8f7d26e``
   * - 2
     - ``d84399ff332f16aa``
     - ``5f6d9f8bd55cae5d``
   * - 3
     - ``09414262e4260862``
     - ``0b768b35381a8f8c``
   * - 4
     - ``a8abea76094e6081``
     - ``a3180a2beee9848e``
   * - 5
     - ``4307761b7828e191``
     - ``ebafd62ade84ecec``
   * - 6
     - ``a148825fb5ab54fa``
     - ``520dbbbfdf32c78e``
   * - 7
     - ``e49906d70e565678``
     - ``3a71505ace1c52b4``
   * - 8
     - ``8dceaa444f9c57b2``
     - ``a2153607ad7b8d9e``
   * - 9
     - ``5cbe5bec165ea0fc``
     - ``4d4e4ae40ca0370d``
   * - 10
     - ``8ccd660ac1069245``
     - ``79065abaa2042fef``

Outcomes
~~~~~~~~

The outcome codes are ``outcome_e`` of ``gsk_pkg``. Every outcome except
``OUT_OVERLOAD`` is given only after the verdict of the copy that decides it
is good.

.. list-table:: Trigger outcomes (``outcome_e``)
   :header-rows: 1
   :widths: 22 7 71

   * - Name
     - Code
     - Meaning
   * - ``OUT_SENT``
     - 0
     - the order was sent whole and its copy's verdict is good
   * - ``OUT_MALFORMED``
     - 1
     - the trigger breaks a rule of the trigger payload
   * - ``OUT_NO_SESSION``
     - 2
     - the session was not installed when the trigger reached the head of
       its queue
   * - ``OUT_TPL_DISABLED``
     - 3
     - the template was disabled before the trigger's order was issued
   * - ``OUT_STALE``
     - 4
     - the trigger's deadline passed before its order could issue
   * - ``OUT_BACKLOG``
     - 5
     - the trigger was over an entry cap
   * - ``OUT_CLOSING``
     - 6
     - the session stopped issuing (FIN, RST, SYN or retry limit)
   * - ``OUT_REMOVED``
     - 7
     - the session's removal was in progress when the trigger reached the
       head of its queue, or the removal retired the queue that held it
   * - ``OUT_OVERLOAD``
     - 8
     - no free in-flight entry, nothing recorded
   * - ``OUT_EXACT_FULL``
     - 9
     - both exact-table buckets full at lookup, nothing recorded
   * - ``OUT_POSSIBLE_DUP``
     - 10
     - a bucket carries a live overflow mark, nothing recorded
   * - ``OUT_RISK``
     - 11
     - the order failed the risk check (Risk check)

The session state is sampled when the trigger reaches the head of its
session's queue, because that is where it is issued. A trigger reaches the
head when it joins an empty queue, when the entry ahead of it leaves, or when
its other copy takes over after an abort. A trigger that has not been issued
when its template is disabled, at the head of its queue or behind it, gets
``OUT_TPL_DISABLED``.

A copy that finds no free in-flight entry gets ``OUT_OVERLOAD``, and a
trigger whose exact lookup gives ``OUT_EXACT_FULL`` or ``OUT_POSSIBLE_DUP``
gets that outcome whatever else applies. A trigger over an entry cap is
never queued and gets ``OUT_BACKLOG``. Any other trigger that qualifies for
several outcomes gets the first that applies of ``OUT_MALFORMED``,
``OUT_REMOVED``, ``OUT_NO_SESSION``, ``OUT_CLOSING``, ``OUT_TPL_DISABLED``,
``OUT_RISK`` and ``OUT_STALE``.

Order frames
------------

An order is one TCP segment whose payload is the template with the patch
values written in. Every frame the block builds on a session (orders, host
session payload, retransmissions and pure ACKs) has the headers below.

.. list-table:: Order frame headers
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - Destination MAC
     - ``NEXT_HOP_MAC`` of the session's port
   * - Source MAC
     - ``LOCAL_MAC`` of the port
   * - VLAN tag
     - present when the port's ``TAG_EN`` is set: TPID 0x8100, PCP, DEI 0,
       ``VLAN_ID``
   * - EtherType
     - 0x0800
   * - IPv4
     - version 4, header length 5, DSCP and ECN 0, total length 40 plus the
       payload length, identification 0, flags DF, fragment offset 0, TTL
       from ``IP_TTL``, protocol 6, header checksum, source ``LOCAL_IP`` of
       the port, destination the session's remote address
   * - TCP
     - source port and destination port of the session, sequence number,
       acknowledgment number ``rcv_nxt``, data offset 5, flags ACK and PSH
       (ACK alone for a segment without payload), the window field of
       ``S_RCV_WND``,
       checksum, urgent pointer 0, no options

A template holds 1 to 256 bytes and four patch slots. A slot has an offset, a
width of 1 to 8 bytes and an enable, and the enabled slots are slots 0 to
``n - 1``. Patch value ``k`` is written into slot ``k``, and its last
``width`` bytes replace template bytes ``offset`` to ``offset + width - 1``,
in order.
A slot at or above the trigger's patch count keeps the template's bytes. The
TCP and IPv4 checksums are always correct for the bytes sent.

Speculation
~~~~~~~~~~~

With ``CTRL.SPEC_EN`` clear, an order starts only after its copy's verdict is
good. With it set, an order can start while the verdict is still pending, and
the block never sends the FCS of an order whose verdict is not yet good. If
the verdict turns bad while the frame is on the wire, or is still unknown
when the FCS is due, the frame is aborted as described for the transmit
interface, and the abort is reported to the host. If the verdict turns bad
before the frame starts, nothing is sent. In both cases the session's
sequence state is as if the order had never been issued, so the next segment
of the session, which is usually the takeover copy's order, carries the same
sequence number.

.. list-table:: Abort reasons (``abort_reason_e``)
   :header-rows: 1
   :widths: 24 8 68

   * - Name
     - Code
     - Meaning
   * - ``ABORT_VERDICT``
     - 0
     - the copy's verdict turned bad during the frame
   * - ``ABORT_LATE``
     - 1
     - the verdict was still unknown when the FCS was due
   * - ``ABORT_UNDERRUN``
     - 2
     - the frame's data was not delivered in time inside the block
   * - ``ABORT_REMOVE``
     - 3
     - reserved, never given (a removal waits for the frame on the wire)
   * - ``ABORT_RISK``
     - 4
     - the order failed the risk check (Risk check)

An underrun can abort a frame of any class, and it is counted in
``TST_UNDERRUN`` of the port. An order aborted by an underrun is reported
with ``REC_ABORT`` and rolled back like an order aborted by its verdict. A
correct block never underruns, so the count is a fault indication.

TCP sessions
------------

The block keeps 64 sessions. Each belongs to one order port and is known by
its 4-tuple (the port's ``LOCAL_IP``, the local TCP port, the remote address
and the remote TCP port). Sequence arithmetic is modulo 2^32 throughout.

Sending
~~~~~~~

A session's orders and host payload segments leave in the order in which they
joined its queue. A trigger joins when its copy is accepted, or at a takeover
for another session as given under Deduplication, and a host payload record
joins as given under Host transmit records. A segment of
``len`` bytes issues only when every one of these holds:

* ``issue_nxt + len`` is at or below ``snd_una + snd_wnd``, where
  ``issue_nxt`` is ``snd_nxt`` plus the bytes issued and not yet committed,
* for an order, the session's token bucket holds at least one whole token,
* the port has ``ceil((len + 16) / 64)`` free retransmit blocks, and the
  session holds no more than ``BLOCK_CAP`` blocks with them.

There is no congestion window, so the peer's window alone limits the sender.
A session whose head segment meets every other condition but would hold
more than ``BLOCK_CAP`` blocks waits at its cap. The install rules
(Sessions) keep ``BLOCK_CAP`` at or above the blocks of a segment of ``MSS``
bytes, because a segment larger than its cap would never issue. The
scheduler sees the wait, and every cycle in which a session waits at its cap
is counted in ``SST_CAP_WAIT``.
A segment commits once its last FCS byte has left with a good verdict. Then
``snd_nxt`` advances to its end and the segment is kept for retransmission.

Each session's token bucket is refilled once every 64 cycles by
``TOKEN_RATE`` sixty-fourths of a token, up to ``TOKEN_BURST`` tokens, and it
is full when the session is installed. An order takes one token at issue,
and an aborted order does not get it back. Host payload segments take no
token.

A trigger's deadline is counted from the cycle ``S`` in which the start
character of its copy is on the feed pins, and it is tested in the cycle
``O`` in which the order is offered to the port's transmitter. The order is
offered only if ``O - S`` is at most ``DEADLINE``, so ``S + DEADLINE`` is the
last cycle in which it can be offered. A trigger whose order has not been
offered by then is retired to the host as ``OUT_STALE`` once its verdict is
good. An order offered to an idle port has its start character on the order
port pins in cycle ``O + 3``, so on an idle port an order starts no later
than cycle ``S + DEADLINE + 3``, and a trigger whose order would start later
is retired. The same rule holds on both feeds and for a feed B copy that
arrives in the same cycle as a feed A copy. An order that was offered in
time and is then aborted is checked again before it is offered anew, so a trigger
that turned stale while its order was on the wire, or while the other copy
took over, is retired as ``OUT_STALE`` once the verdict of its active copy is
good. The start character is that of the copy whose order is offered, so
after a takeover the time counts from the takeover copy's own start
character. An order offered in time that then waits for its port behind
other frames is sent whole if the transmitter begins it by cycle
``S + DEADLINE + 16``, which puts its start character on the order port pins
by cycle ``S + DEADLINE + 18``. Otherwise nothing of it is sent and it is
retired as ``OUT_STALE`` in the same way. An order whose start character has
left is never aborted for its deadline. ``DEADLINE`` = 0 turns the check off.

Acknowledgments
~~~~~~~~~~~~~~~

Every segment with ACK that passes the receive checks on a session that is
not halted is an ACK event for its session, processed as RFC 9293 says:

* an acknowledgment below ``snd_una`` is ignored,
* an acknowledgment in (``snd_una``, ``snd_nxt``] advances ``snd_una`` and
  releases the acknowledged segments,
* an acknowledgment above ``snd_nxt`` is answered with a pure ACK and the
  whole segment is dropped (``CST_ACK_AHEAD``),
* the send window is taken from the segment only when its acknowledgment is
  in [``snd_una``, ``snd_nxt``] and ``snd_wl1`` is below the segment's
  sequence number, or equal to it with ``snd_wl2`` at or below its
  acknowledgment. Then ``snd_wnd`` becomes the window field shifted left
  by the session's ``SND_WSCALE``, ``snd_wl1`` the sequence number and
  ``snd_wl2`` the acknowledgment.

Two exceptions keep the right edge ``snd_una + snd_wnd`` from moving back
when ACKs arrive out of order:

* a segment whose sequence number and acknowledgment equal ``snd_wl1`` and
  ``snd_wl2`` and whose window would move the right edge back is an older
  update that a newer one overtook, and its window is not taken,
* an acknowledgment that advances ``snd_una`` without its window being taken
  keeps the right edge, so ``snd_wnd`` shrinks by the advance, down to zero.

A peer that moves the right edge back in a newer update (a higher sequence
number or acknowledgment than ``snd_wl1`` and ``snd_wl2``) is tolerated as
RFC 9293 section 3.8.6 says. Its window is taken, no new data is issued while
the usable window is below zero, and the case is counted (``CST_WND_BACK``)
and reported as a ``SEV_WND_BACK`` session event. A peer that shrinks its
window with the same sequence number and acknowledgment is not seen, so it
may receive bytes beyond its new edge, which it drops and the session
resends. While the peer never moves its right edge back,
``snd_una <= snd_nxt <= snd_una + snd_wnd`` holds at all times.

An acknowledgment is a duplicate, as RFC 5681 defines it, when the segment
has no payload and neither SYN nor FIN, its acknowledgment equals
``snd_una``, its window equals the current send window, and data is
outstanding. Data segments that repeat the acknowledgment are not
duplicates, and neither they nor new commits reset the count. The third
duplicate since ``snd_una`` last advanced resends the first unacknowledged
segment once.

An ACK event and a commit on one session in the same cycle are applied commit
first. The block's own send state changes in this fixed order when several
meet in one cycle: commit, rollback of an aborted order, ACK event, timer
expiry, session command.

Retransmission
~~~~~~~~~~~~~~

The retransmission timer of a session runs while data it sent is outstanding.
It starts at ``RTO_INIT`` when a segment commits with no timer running, is
restarted when ``snd_una`` advances and data remains outstanding, and stops
when nothing is outstanding. Times are in ticks of 1,024 cycles, and a timer
armed for ``n`` ticks expires after at least ``n`` and at most ``n + 1``
ticks. On expiry every unacknowledged segment is sent again once, in
sequence order, the timeout doubles up to ``RTO_MAX``, and the timer is armed
again. The expiry that would be retry ``RETRY_LIMIT + 1`` instead halts the
session and reports ``SEV_RTO_HALT``. When ``snd_una`` advances the timeout
returns to ``RTO_INIT`` and the retry count to zero.

A retransmitted segment repeats the original's sequence number and payload,
and its header carries the acknowledgment and window of the moment it is
sent. A resend selected before its segment is acknowledged is still sent
whole. It is one of at most two resends of its port that wait for the
grant, so the port grants it within ``ceil(3044 / Q)`` visits of the
retransmit class after the acknowledgment, where ``Q`` is the port's
retransmit quantum (Feed and port settings). It starts after the frame then
on the wire and its gap.

Retransmissions keep a port at line rate. A frame of the retransmit class has
no idle cycle inside it, and several segments resent in a row follow one
another as closely as new segments do.

When nothing is outstanding and the segment at the head of the session's
queue does not fit the window, whether the window is zero or merely too
small, the persist timer runs with the same timeout rules (without the retry
limit). At each expiry it sends a probe with sequence number
``snd_una - 1``, no payload and flag ACK. The timeout returns to
``RTO_INIT`` when ``snd_una`` advances or a segment commits.

Bytes between ``SND_UNA`` and ``SND_NXT`` at install belong to the host. Their
acknowledgment advances ``snd_una`` as usual, but the block never
retransmits them, runs no timer for them and does not wait for them when the
session is removed.

A session halted by RST, SYN or the retry limit starts no retransmission and
runs no timer. Its unacknowledged segments stay in the retransmit buffer until the
session is removed, and then go to the host as ``REC_UNACKED`` records.

Receiving
~~~~~~~~~

A frame on an order port goes to a session when it is good, untagged or
tagged as the port's VLAN setting requires (untagged when ``TAG_EN`` is
clear, tagged with the port's ``VLAN_ID`` when it is set), addressed to the
port's ``LOCAL_MAC`` and ``LOCAL_IP``, an unfragmented IPv4 packet with a
5-word header and a correct header checksum, and a TCP segment with a correct
checksum whose 4-tuple matches an installed session of that port. TCP options
are skipped. When two installed sessions share a 4-tuple, the lower session
index receives. A good frame whose destination MAC is neither ``LOCAL_MAC``
nor broadcast, or whose tagging does not match the port's VLAN setting, is
not for the block and is dropped and counted (``RST_NOT_OURS``). Any other
good frame that goes to no session is forwarded raw to the host. A bad frame,
or one whose IPv4 or TCP checksum is wrong, is dropped and counted. On an
order port a frame longer than 1,522 bytes (a tagged frame of a 1,500-byte
IPv4 packet) is also bad, because the receive buffer keeps room for one frame
of that length only.

Each order port keeps its frames in a receive buffer of 1,024 words of 4
bytes, from their start until their session decision has been made and their
record, if any, has been written. A frame takes its length with the FCS,
rounded up to whole words. The decisions of both ports are made one frame at
a time, and a decision that makes a session event waits until the host
receive stream takes the event. Up to 16 frames of a port wait for their
decision besides the one being decided. A frame is dropped at its start and
counted in ``RST_BUF_FULL`` when 16 frames of its port wait, or when the
buffer holds more than 642 words, which keeps room for the longest frame.

A segment for a session is handled in this order:

#. RST with a sequence number in [``rcv_nxt``, ``rcv_nxt`` + ``W``) halts
   the session with a ``SEV_RST`` event, where ``W`` is the advertised
   window field shifted left by ``RCV_WSCALE``. Any other RST is dropped.
#. SYN halts the session with a ``SEV_SYN`` event, and the segment is dropped.
#. A segment without ACK is dropped.
#. The ACK event is processed as above.
#. Payload whose first byte is at ``rcv_nxt``, after trimming any bytes below
   ``rcv_nxt``, is passed to the host and ``rcv_nxt`` advances past it. It is
   passed whole or not at all, and when the payload FIFO lacks room it is
   refused and counted (``RST_NO_ROOM``), ``rcv_nxt`` stays and a pure ACK
   with the unchanged ``rcv_nxt`` answers it, so the peer retransmits. The
   window advertised to the peer is not enforced.
#. A FIN at ``rcv_nxt`` advances ``rcv_nxt`` by one more and raises a
   ``SEV_FIN`` event. The session stops issuing new segments.
#. A segment with payload or FIN that is not at ``rcv_nxt`` (out of order or
   a full duplicate) is dropped and answered at once with a pure ACK.

An ACK is due on a session while ``rcv_nxt`` differs from the acknowledgment
last sent in a frame that completed with a good FCS. A due ACK leaves in the
next data segment of the session, or in a pure ACK when no data segment is
about to leave. A pure ACK has flag ACK alone, no payload, and a sequence
number between ``snd_nxt`` and ``snd_nxt`` plus the length of the session's
segment on the wire, if any. A persist probe is a pure ACK with the sequence
number ``snd_una - 1``. A halted session sends neither.

A pure ACK that is about to leave when a data segment of the same session
goes first is given to another session of the port that has an ACK due. If
none has, no frame is sent for it. An aborted or cancelled frame moves no
sequence state, and the acknowledgment it carried does not count as sent, so
after it a pure ACK follows only when ``rcv_nxt`` is ahead of the
acknowledgment of the session's last frame that completed with a good FCS.
A pure ACK therefore repeats the acknowledgment of the frame before it only
when it is a persist probe or answers an acknowledgment above ``snd_nxt``,
an out-of-order segment or refused payload, which RFC 9293 asks for.

Session states
~~~~~~~~~~~~~~

An installed session is active until one of these events, after which it
issues no new segment and its queued triggers are retired to the host:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Event
     - Effect
   * - FIN
     - outcome ``OUT_CLOSING``. ACK processing, acknowledgments and
       retransmission continue.
   * - SYN, RST, retry limit
     - outcome ``OUT_CLOSING``. The session starts nothing new beyond the
       frames already granted (see below), and its received segments are
       dropped.
   * - remove
     - outcome ``OUT_REMOVED``. The session is uninstalled when the removal
       completes.

A frame of the session that is on the wire when one of these happens
finishes first, with a commit or an abort, and only then is the queue
retired. A copy that takes over after that abort is retired as well once its
verdict is good. Host payload records waiting in the queue are discarded, and
the final ``snd_nxt`` shows what was sent.

A session is halted in the cycle in which its SYN or RST event enters the
host receive FIFO, or in which it reaches the retry limit, and a removed
session stops in the cycle in which its removal completes. No pure ACK,
persist probe or retransmission of the session starts later than the cycle
after that one, which is never later than the cycle that carries the header
word of its ``SEV_SYN``, ``SEV_RST``, ``SEV_RTO_HALT`` or ``SEV_REMOVED``
record on the host receive stream. Such a frame that the port had already
granted but not started is dropped before its start character, and every
retransmission queued for the session is dropped. An order or host segment
that the port granted before the halt is still sent or aborted as usual,
and it can start after the halt record has reached the host when it waits
behind a long frame. Its bytes then count in ``snd_nxt``, and once the
session is removed they reach the host as a ``REC_UNACKED`` record like
every other unacknowledged segment.

Risk check
----------

The risk check holds every order to per-session limits before it can commit.
A template is the order message of one instrument and side, and its risk
descriptor says whether its orders are checked and where their quantity and
price are. Each session has limits on the size of one order and on its open
exposure, which the block keeps from the orders it has sent and the host
reduces as fills and cancels come back from the exchange. A rejected order
never commits. The check runs at the pick, beside the speculative send, so
with ``CTRL.SPEC_EN`` set it adds no latency and an order that fails it is
aborted on the wire like an order whose trigger copy turns out bad.

The check is off after reset (``CTRL.RISK_EN`` clear), and the block then
behaves as without it. Its registers are in the risk window (Risk check
registers), and the unit that makes the check is described in :doc:`risk`.

Checked values
~~~~~~~~~~~~~~

Each template has a risk descriptor.

.. list-table:: Risk descriptor
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Meaning
   * - class
     - 2
     - 0 exempt, 1 buy, 2 sell. Code 3 is refused.
   * - quantity slot
     - 2
     - patch slot whose value is the order quantity
   * - price slot
     - 2
     - patch slot whose value is the order price
   * - price minimum
     - 32
     - lowest price that passes
   * - price maximum
     - 32
     - highest price that passes

An order of an exempt template (a cancel, for example) is never checked and
moves no exposure, whatever the limits and kill bits say. Every descriptor is
exempt after reset.

For a buy or sell template the checked values are the values written into the
order. The quantity is the low ``width`` bytes of the patch value of the
quantity slot, taken as an unsigned big-endian integer, where ``width`` is
the slot's width in the template's descriptor (``TPL_SLOT01`` or
``TPL_SLOT23``). The price is taken the same way from the price slot. A value
that does not fit 32 bits (a width above 4 with a nonzero byte above the low
four) is out of range. The notional is the 64-bit product of quantity and
price. The two slots may be the same slot. When the trigger's patch count
does not reach a named slot (slot index at or above the count), the fields are
missing, because the order then carries the template's own bytes there.

Limits and reasons
~~~~~~~~~~~~~~~~~~

Each session has these limits. All of them are zero after reset, so a checked
order with a nonzero quantity is rejected until the session's limits have
been committed.

.. list-table:: Session limits
   :header-rows: 1
   :widths: 28 10 62

   * - Limit
     - Bits
     - Compared with
   * - order quantity
     - 32
     - the order's quantity
   * - order notional
     - 64
     - the order's notional
   * - open buy quantity
     - 32
     - open buy quantity plus the quantity of a buy order
   * - open sell quantity
     - 32
     - open sell quantity plus the quantity of a sell order
   * - open notional
     - 64
     - open notional plus the order's notional, both sides together
   * - kill
     - 1
     - every checked order of the session is rejected while it is set

``CTRL.RISK_KILL`` rejects every checked order of every session while it is
set. A value equal to its limit passes, and the sums are formed at full
width, so they never wrap. An order is rejected when any of the conditions
below holds, and the reason is the first that applies, in this order.

.. list-table:: Reject reasons (``risk_reason_e``)
   :header-rows: 1
   :widths: 26 8 66

   * - Name
     - Code
     - Condition
   * - ``RISK_NONE``
     - 0
     - none, the order passes
   * - ``RISK_KILL``
     - 1
     - the session's kill bit or ``CTRL.RISK_KILL`` is set
   * - ``RISK_FIELDS``
     - 2
     - a named slot is missing or its value is out of range
   * - ``RISK_BAND``
     - 3
     - the price is below the price minimum or above the price maximum
   * - ``RISK_ORDER_QTY``
     - 4
     - the quantity is above the order quantity limit
   * - ``RISK_ORDER_NOTIONAL``
     - 5
     - the notional is above the order notional limit
   * - ``RISK_OPEN_QTY``
     - 6
     - the open quantity of the order's side plus its quantity is above that
       side's limit
   * - ``RISK_OPEN_NOTIONAL``
     - 7
     - the open notional plus the order's notional is above the open
       notional limit

A price minimum above the price maximum rejects every order of the template
with ``RISK_BAND``.

Exposure
~~~~~~~~

Each session has three exposure counters: open buy quantity (32 bits), open
sell quantity (32 bits) and open notional (64 bits). At any cycle a counter
holds the amounts of the session's committed orders plus those of its orders
that passed the check and have not yet committed or rolled back, less what the
host has taken off. An order that passes adds its quantity to the counter of
its side and its notional to the open notional in the cycle of its verdict
(the grow). When the frame of an order that was added rolls back (aborted,
cancelled, or marked failed behind an earlier frame of its session), exactly
the amounts that were added are taken off again (the shrink). A committed
order stays in the counters until the host adjusts them.

The host reduces a counter with an adjust command, which names the session,
the counter and an amount, and subtracts the amount, saturating at zero. An
amount above 32 bits clears a quantity counter. The host can also write all
three counters of a session while the session is not installed. Install and
removal leave the counters as they are. Every counter is zero after reset.

All updates of one counter in one cycle are applied together as::

    next = min(max, max(0, counter - shrink - adjust) + grow)

where each term is zero when it does not apply and ``max`` is the largest
value of the counter. The grow therefore applies after an adjust of the same
cycle. A grow never reaches the saturation, because the check keeps the grown
counter within its limit.

A counter can be above its limit only after a limit cut. That is a limit
commit that sets a limit below the counter, an exposure write above the
limit, or a commit that lowers a limit while a check of the session is in
flight, whose grow then keeps to the limit that the check read. While a
counter is above its limit, every checked order that would add to it is
rejected, even one with a quantity or notional of zero.

Staged writes
~~~~~~~~~~~~~

Limits, descriptors and exposure writes are staged. The host writes the new
values into staging registers and then writes one command that copies them
for a session (limits, exposure) or a template (descriptor) in one cycle. A
check therefore never sees half of a 64-bit limit or a band with only one
edge changed, and a raise and a cut take effect the same way. The staging
registers keep their values after a command and read back what was last
written to them. The committed limits and descriptors are not readable. The
session kill bits are plain registers and take effect without a command.

The check of an order is made as of its pick, the cycle in which the order's
port selects it for sending. A command, a kill write or an adjust is in force
for every order whose pick comes after the write response, and so is a
change of ``CTRL.RISK_KILL``. The exact cycles at the unit are given in
:ref:`risk-visibility`. ``CTRL.RISK_EN`` is sampled at the pick, and an order
picked while it is clear is not checked, moves no exposure and is sent as
without the check, so a switch of the enable changes nothing for an order
already picked.

Verdict and the wire
~~~~~~~~~~~~~~~~~~~~

Retransmissions, pure ACKs, host payload segments and raw frames are never
checked. The verdict of an order is known eight cycles after its pick
(:ref:`risk-pipeline`), which is always before the MAC needs it for the FCS
of the shortest order on an idle port.

With ``CTRL.SPEC_EN`` set, the order is offered to its port in the cycle
after its pick, as without the check, and can start before its verdict. If
the check fails, the frame is aborted with ``ABORT_RISK`` (error characters,
the complemented FCS and a terminate, as for a bad trigger copy), or
cancelled with nothing sent if it has not started. With ``CTRL.SPEC_EN``
clear, the order is offered only in the cycle after its verdict, and only if
it passed, so a rejected order never reaches the wire. In both cases nothing
of a rejected order's segment is kept and the session's sequence state is as
if it had never been issued.

A rejected copy stays at the head of its session's queue and is not offered
again. When its trigger verdict turns good, the trigger is retired with
``OUT_RISK``, its ID is recorded like that of any trigger retired for a
reason of its own, and a later copy of the ID is a duplicate. When its
verdict turns bad, it is handled as any bad copy: the other copy, if present,
takes over and is checked at its own pick, on its own values and session,
and otherwise the entry is freed. A closing or removed session retires a
rejected trigger with its own outcome (Outcomes).

The reason is reported in bits 14:12 of the ``INFO`` word of the full trigger
report for ``OUT_RISK`` and of the abort report for ``ABORT_RISK`` (Host
receive records). These bits are zero in every other report.

A reject is void when the order's frame, or with ``CTRL.SPEC_EN`` clear its
check, is marked failed behind an earlier frame of its session that rolls
back (an earlier order that passed and is then cancelled as late for its
deadline, for example), at any time from its pick until it returns to its
queue. The check of such an order saw the amounts of the frame that rolled
back. The order returns to its queue behind that frame with no outcome, and
it is checked again at its next pick.

A session never offers an order behind one whose outcome can still roll back.
An order is certain only when its copy's verdict is good and its check has
passed, and an order whose check is in flight counts as uncertain. At most
one order of a session is therefore in its check, and the check sees the
amounts of every earlier order of the session.

A remove, FIN, RST, SYN or retry-limit halt does not stop a check in flight.
The order is treated as an order already offered. If it passes it is offered
and sent or aborted as usual, and its amounts stay in the counters when it
commits. If it fails it returns to its queue head, and the queue is retired
with the session's outcome once the frame on the wire has ended.

Every checked order of a buy or sell template is counted in ``PST_CHECKS``,
and every reject in the counter of its reason and in the reject counter of
its session (Statistics counters). A void reject is counted like any other.
The checks that passed are ``PST_CHECKS`` less the sum of the seven reason
counters.

Host streams
------------

Both host streams are AXI4-Stream with 32-bit data. A record is a header word
followed by its body, and ``tlast`` marks its last word. Every word but the
last has ``tkeep`` = 0xF, and the last word's bytes are contiguous from lane
0. A 32-bit field of a record is a word of its own, sent as a binary value in
``tdata``. Frame and payload bytes are packed four to a word with the first
byte in bits 7:0.

.. list-table:: Header word
   :header-rows: 1
   :widths: 16 16 68

   * - Bits
     - Field
     - Meaning
   * - 31:28
     - ``TYPE``
     - record type
   * - 27:24
     - ``FLAGS``
     - zero unless the record type gives a use, ignored on the transmit
       stream
   * - 23:16
     - ``SOURCE``
     - feed, port or session index, as the type gives
   * - 15:0
     - ``LENGTH``
     - number of bytes after the header word

.. list-table:: Record types
   :header-rows: 1
   :widths: 22 8 18 52

   * - Name
     - Code
     - Direction
     - ``SOURCE``
   * - ``REC_RAW_FEED``
     - 1
     - to host
     - feed (0 = A, 1 = B)
   * - ``REC_RAW_PORT``
     - 2
     - both
     - order port
   * - ``REC_PAYLOAD``
     - 3
     - both
     - session
   * - ``REC_TRIG_FULL``
     - 4
     - to host
     - session
   * - ``REC_TRIG_COMPACT``
     - 5
     - to host
     - session
   * - ``REC_ABORT``
     - 6
     - to host
     - session
   * - ``REC_SESSION_EVENT``
     - 7
     - to host
     - session
   * - ``REC_UNACKED``
     - 8
     - to host
     - session

Host receive records
~~~~~~~~~~~~~~~~~~~~

A raw frame record (``REC_RAW_FEED`` or ``REC_RAW_PORT``) carries a good
frame from the destination MAC up to the FCS, padding included and the FCS
left out. ``LENGTH`` is the frame length less 4.

A session payload record (``REC_PAYLOAD``) carries one segment's in-order
payload. Its body is the sequence number of the first byte, then the bytes.
``LENGTH`` is 4 plus the number of bytes.

A full trigger report (``REC_TRIG_FULL``) reports every outcome other than
``OUT_SENT``, and ``OUT_SENT`` when ``CTRL.SENT_RPT_EN`` is set and
``CTRL.COMPACT_RPT`` is clear. ``LENGTH`` is 32.

.. list-table:: Full trigger report body
   :header-rows: 1
   :widths: 10 20 70

   * - Word
     - Field
     - Content
   * - 1
     - ``ID_HI``
     - trigger ID bits 63:32
   * - 2
     - ``ID_LO``
     - trigger ID bits 31:0
   * - 3
     - ``INFO``
     - outcome in bits 3:0, feed of the deciding copy in bit 8, port of the
       session in bit 9 (zero when the session is not installed), reject
       reason (``risk_reason_e``) in bits 14:12 for ``OUT_RISK``, other bits
       zero
   * - 4
     - ``SEQ``
     - sequence number of the order, zero when not sent
   * - 5
     - ``ARRIVAL_HI``
     - nanosecond time of the deciding copy's start character, bits 63:32
   * - 6
     - ``ARRIVAL_LO``
     - same, bits 31:0
   * - 7
     - ``ORDER_HI``
     - nanosecond time of the order's start character, or of the decision
       when not sent, bits 63:32
   * - 8
     - ``ORDER_LO``
     - same, bits 31:0

The session in ``SOURCE`` is the one the deciding copy names, whether or not
it is installed.

A compact trigger report (``REC_TRIG_COMPACT``) reports ``OUT_SENT`` when
both ``CTRL.SENT_RPT_EN`` and ``CTRL.COMPACT_RPT`` are set. ``LENGTH`` is
16, and ``FLAGS`` bit 0 (bit 24 of the header) is the feed of the copy that
was sent.

.. list-table:: Compact trigger report body
   :header-rows: 1
   :widths: 10 20 70

   * - Word
     - Field
     - Content
   * - 1
     - ``ID_HI``
     - trigger ID bits 63:32
   * - 2
     - ``ID_LO``
     - trigger ID bits 31:0
   * - 3
     - ``SEQ``
     - sequence number of the order
   * - 4
     - ``LATENCY``
     - order start time minus arrival time, in nanoseconds, bits 31:0

An abort report (``REC_ABORT``) is made for every aborted order frame, and
it can be dropped as described below.
``LENGTH`` is 24.

.. list-table:: Abort report body
   :header-rows: 1
   :widths: 10 20 70

   * - Word
     - Field
     - Content
   * - 1
     - ``ID_HI``
     - trigger ID bits 63:32
   * - 2
     - ``ID_LO``
     - trigger ID bits 31:0
   * - 3
     - ``INFO``
     - abort reason in bits 2:0, verdict reason of the copy in bits 7:4
       (``VRD_GOOD`` when it was still unknown), feed of the copy in bit 8,
       port in bit 9, reject reason (``risk_reason_e``) in bits 14:12 for
       ``ABORT_RISK``, other bits zero
   * - 4
     - ``SEQ``
     - sequence number of the aborted frame
   * - 5
     - ``ORDER_HI``
     - nanosecond time of the frame's start character, bits 63:32
   * - 6
     - ``ORDER_LO``
     - same, bits 31:0

An unacknowledged data record (``REC_UNACKED``) returns one committed segment
of a removed session that can no longer be delivered, because the session was
halted by RST, SYN or the retry limit. Its body is the sequence number of the
first byte, then the bytes, and ``LENGTH`` is 4 plus the number of bytes. A
session's segments arrive one record each, in sequence order, and only the
bytes of segments the peer has not fully acknowledged are returned. These
records are never dropped. The retransmit buffer waits for the host stream
instead. The removal completes with ``SEV_REMOVED``, which follows the
session's last ``REC_UNACKED`` record on the host receive stream.

A session event (``REC_SESSION_EVENT``) has ``LENGTH`` 12.

.. list-table:: Session event body
   :header-rows: 1
   :widths: 10 20 70

   * - Word
     - Field
     - Content
   * - 1
     - ``EVENT``
     - event code in bits 2:0, other bits zero
   * - 2
     - ``SEQ``
     - the segment's sequence number, or ``snd_una`` for ``SEV_RTO_HALT``
       and ``SEV_REMOVED``
   * - 3
     - ``ACK``
     - the segment's acknowledgment number, or ``snd_nxt`` for
       ``SEV_RTO_HALT`` and ``SEV_REMOVED``

.. list-table:: Session events (``sess_evt_kind_e``)
   :header-rows: 1
   :widths: 22 8 70

   * - Name
     - Code
     - Cause
   * - ``SEV_SYN``
     - 0
     - a SYN arrived
   * - ``SEV_FIN``
     - 1
     - a FIN arrived at ``rcv_nxt``
   * - ``SEV_RST``
     - 2
     - an RST arrived within the window
   * - ``SEV_RTO_HALT``
     - 3
     - the retry limit was reached
   * - ``SEV_REMOVED``
     - 4
     - a removal has completed, and the final state is readable
   * - ``SEV_WND_BACK``
     - 5
     - the peer moved the right edge of its window back

The words of one record leave together, with no word of another record
between them. Full trigger reports of unsent triggers and session events
share one FIFO with strict priority over every other source, because they are
the only outcome of an unsent trigger or a session change. The other sources
are feed A raw, feed B raw, port 0 raw, port 1 raw, session payload, sent and
abort reports, and unacknowledged data, and they are served round robin, one
record at a time. Records of one source leave in the order they were made,
so a session's payload records are in sequence order. A session event can
overtake payload records of its own session, and its ``SEQ`` and ``ACK``
words let the host place it.

Reports of unsent triggers, session events and unacknowledged data are never
dropped. When their FIFO is full the block holds them back at their source,
and a host that stops reading for long enough will therefore stall the
decisions behind them. Session payload is never dropped after ``rcv_nxt`` has
moved either, because TCP receive checks the FIFO's room first.

Raw frames, reports of sent orders and abort reports are dropped when their
FIFO is full. A dropped record is dropped whole, it is counted in
``HST_RX_DROP_RAW``, ``HST_RX_DROP_SENT`` or ``HST_RX_DROP_ABORT``, and
``IRQ_STATUS.HRX_DROP`` is set. A report of a sent order never waits for room
in the priority FIFO, so a full priority FIFO does not hold back sent orders.
A raw frame whose verdict turns bad while it is being written is discarded
without a count as a drop.

The priority FIFO holds 8 records. Ahead of it the block takes up to two
session events from each source (TCP receive, TCP transmit and the
retransmit manager), and holds back the next event of that source. Each raw
source has a store of 32 frames and 512 words of 4 bytes, in which a frame
takes ``LENGTH`` rounded up to whole words. A raw frame is dropped when it
arrives while 32 frames are in its store, or when the store fills before its
last word. Such a frame keeps the words it filled and its place among the 32
frames until it reaches the head of the store. While the host does not read,
a store therefore keeps its frames in arrival order up to the first one that
does not fit, and drops every later one.

Host transmit records
~~~~~~~~~~~~~~~~~~~~~

The host sends two kinds of record. ``REC_RAW_PORT`` with ``SOURCE`` = port
carries a frame from the destination MAC to the end of its payload, 14 to
1,518 bytes, and the MAC adds the preamble, padding and FCS. ``REC_PAYLOAD``
with ``SOURCE`` = session carries 1 to ``MSS`` bytes of payload to send on an
active session, and the block builds its headers. A payload record has no
sequence number word. A record is staged whole before it is checked and
released. ``o_htx_tready`` can be low at any time.

Each port stages up to four host payload records and one raw frame. A
payload record keeps its place from its header word until its segment
commits or is discarded, and a raw frame until its last word has gone to the
MAC. A record whose port has no free place of its kind holds
``o_htx_tready`` low after its header word, and every record behind it on
the stream waits, until a staged record of that port leaves. Payload for a
session that cannot issue (a closed window or a token rate of 0, for
example) can therefore stop the stream.

A record is refused and dropped whole, counted by reason, with
``IRQ_STATUS.HTX_BAD`` set, when its type is neither of the two, when
``LENGTH`` differs from the number of bytes up to ``tlast`` or is out of
range, when a word before the last has ``tkeep`` other than 0xF or the last
word's ``tkeep`` is zero or not contiguous, when the port is above 1 or the
session above 63, or when the session is not installed and active when the
record is checked. The length check counts every word before the last as
four bytes, and a last word whose ``tkeep`` is zero or not contiguous as four
bytes. A refused record counts once, under the first that applies of
type (with the port of a raw frame), length, byte enables and session (an
index above 63 or a session that is not active).

A host payload record is checked against its session in the third cycle
after its last word is accepted. It is refused when, in that cycle, the
session is not installed, its remove has been accepted, which is before the
write response, or its ``SEV_FIN``, ``SEV_SYN``, ``SEV_RST`` or
``SEV_RTO_HALT`` record has entered the priority FIFO (Host receive
records) in an earlier cycle. Otherwise it joins the session's queue in the
next cycle, or later while triggers join queues or records ahead of it wait
to join. A record that has joined is discarded with the queue when the
session stops before it is sent (Session states).

Two records for one session are sent in stream order.

Nanosecond counter
------------------

The nanosecond counter is 64 bits of whole nanoseconds and 28 fraction bits.
It is zero in cycle 0 and adds ``NS_INC`` (4 integer and 28 fraction bits)
every cycle, so without writes the counter in cycle ``n`` reads
``floor(n * NS_INC / 2^28)``. The default increment 0x33333333 is 3.2 ns
less 0.23 parts per billion. A timestamp is the counter value in the cycle
in which the start character it refers to is on the pins. The counter is
loaded by writing ``NS_LO`` and then ``NS_HI``. The write to ``NS_HI`` loads
both halves and clears the fraction, and the counter reads the loaded value
in the cycle after the write response.

Registers
---------

The AXI4-Lite slave has 32-bit registers at byte addresses, word aligned.
Address bits 1:0 are ignored. Byte strobes are applied to every writable
register and to the template bytes. A write to a command register
(``TPL_CTRL``, ``SESS_CMD`` or ``RISK_CMD``) must have all four strobes set,
or it answers SLVERR. Bits that no table lists read as zero and ignore writes.

The slave serves one write and one read at a time. A write is complete when
both its address and its data have been accepted, in either order. Requests
are served in the order in which they become complete, and a write and a read
completing in the same cycle are served write first. Every access is
answered within 256 cycles while the master is ready for the response.

Access types are RO (read only), RW (read and write), W1C (write one to
clear) and CMD (a write starts a command, and a read returns what the
register's table gives).

.. list-table:: Address map
   :header-rows: 1
   :widths: 28 72

   * - Addresses
     - Content
   * - 0x00000 to 0x0003F
     - global registers
   * - 0x00100 to 0x0011F
     - feed settings
   * - 0x00180 to 0x001FF
     - port settings
   * - 0x00400 to 0x00BFF
     - statistics counters
   * - 0x01000 to 0x011FF
     - group table
   * - 0x02000 to 0x0203F
     - session command and install staging
   * - 0x03000 to 0x037FF
     - session readback
   * - 0x04000 to 0x047FF
     - risk window
   * - 0x10000 to 0x17FFF
     - template bytes
   * - 0x18000 to 0x187FF
     - template descriptors

Every address that the tables below do not list answers DECERR.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 16 8 14 50

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x47534B54
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - major version in bits 31:16, minor in bits 15:0
   * - 0x008
     - ``CAPS``
     - RO
     - 0x00804040
     - sessions in bits 7:0, groups in bits 15:8, templates in bits 23:16
   * - 0x010
     - ``CTRL``
     - RW
     - 0x00000030
     - ``ENABLE`` (0), ``SPEC_EN`` (1), ``RAW_FWD_A`` (2), ``RAW_FWD_B``
       (3), ``SENT_RPT_EN`` (4), ``COMPACT_RPT`` (5), ``RISK_EN`` (6),
       ``RISK_KILL`` (7)
   * - 0x014
     - ``STATUS``
     - RO
     - 0x00000000
     - ``INIT_DONE`` (0), ``CMD_BUSY`` (1), ``GEN_TAG`` (3:2), ``ERROR``
       (8)
   * - 0x018
     - ``IRQ_STATUS``
     - W1C
     - 0x00000000
     - see the interrupt table
   * - 0x01C
     - ``IRQ_MASK``
     - RW
     - 0x000000FF
     - one bit per ``IRQ_STATUS`` bit, one masks it
   * - 0x020
     - ``IP_TTL``
     - RW
     - 0x00000040
     - TTL of every IPv4 header sent, bits 7:0
   * - 0x024
     - ``GEN_PERIOD``
     - RW
     - 0x12A05F20
     - generation period in cycles (312,500,000, one second), zero for
       none
   * - 0x028
     - ``ENTRY_RESERVE``
     - RW
     - 0x00000004
     - in-flight entries kept for over-cap triggers, bits 5:0
   * - 0x030
     - ``NS_LO``
     - RW
     - 0x00000000
     - read: counter bits 31:0, and bits 63:32 are held for ``NS_HI``.
       Write: staged low half
   * - 0x034
     - ``NS_HI``
     - RW
     - 0x00000000
     - read: bits 63:32 held by the last ``NS_LO`` read. Write: loads the
       counter
   * - 0x038
     - ``NS_INC``
     - RW
     - 0x33333333
     - increment per cycle, 4.28 fixed point

``CTRL.ENABLE`` gates triggers only. While it is clear, every feed frame is
handled as not a trigger, and sessions, acknowledgments, retransmission and
the host streams work as usual. Triggers accepted before it is cleared run to
their outcome. ``SPEC_EN`` allows speculative orders. ``RAW_FWD_A`` and
``RAW_FWD_B`` forward good feed frames that are not triggers. ``SENT_RPT_EN``
turns on reports of sent orders and ``COMPACT_RPT`` makes them compact.
``RISK_EN`` turns on the risk check, and ``RISK_KILL`` rejects every checked
order of every session (Risk check).

``STATUS.CMD_BUSY`` is set from an accepted session command until it
completes. ``GEN_TAG`` is the tag of the current generation.
``STATUS.ERROR`` is the OR of ``IRQ_STATUS`` bits 3 to 7, whatever the mask.

.. list-table:: Interrupt bits
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Name
     - Set when
   * - 0
     - ``INIT_DONE``
     - the initialization sweep has ended
   * - 1
     - ``CMD_DONE``
     - a session command has completed
   * - 2
     - ``SESSION_EVENT``
     - a session event record has been made
   * - 3
     - ``HRX_DROP``
     - a host receive record was dropped, or session payload refused
   * - 4
     - ``HTX_BAD``
     - a host transmit record was refused
   * - 5
     - ``OVERLOAD``
     - a copy found no free in-flight entry
   * - 6
     - ``EXACT_OVERFLOW``
     - a commit found both exact-table buckets full
   * - 7
     - ``ABORT``
     - an order frame was aborted

``o_irq`` is high in every cycle after one in which ``IRQ_STATUS & ~IRQ_MASK``
is not zero. When a write clears a bit in the cycle in which its event sets
it again, the bit stays set.

Feed and port settings
~~~~~~~~~~~~~~~~~~~~~~

Feed ``f`` (0 = A, 1 = B) has one register at 0x100 + 0x10 × ``f``.

.. list-table::
   :header-rows: 1
   :widths: 12 16 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0
     - ``FEED_VLAN``
     - RW
     - 0x00001000
     - ``VLAN_ID`` (11:0), ``UNTAGGED_OK`` (12), ``TAG_REQUIRED`` (13)

Order port ``p`` has nine registers at 0x180 + 0x40 × ``p``. A MAC address
is a 48-bit value whose bits 47:40 are its first byte on the wire, and an IP
address is a 32-bit value whose bits 31:24 are its first byte.

.. list-table::
   :header-rows: 1
   :widths: 12 20 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``LOCAL_MAC_LO``
     - RW
     - 0x00000000
     - local MAC bits 31:0
   * - 0x04
     - ``LOCAL_MAC_HI``
     - RW
     - 0x00000000
     - local MAC bits 47:32 in bits 15:0
   * - 0x08
     - ``LOCAL_IP``
     - RW
     - 0x00000000
     - local IPv4 address
   * - 0x0C
     - ``NEXT_HOP_MAC_LO``
     - RW
     - 0x00000000
     - next-hop MAC bits 31:0
   * - 0x10
     - ``NEXT_HOP_MAC_HI``
     - RW
     - 0x00000000
     - next-hop MAC bits 47:32 in bits 15:0
   * - 0x14
     - ``PORT_VLAN``
     - RW
     - 0x00000000
     - ``VLAN_ID`` (11:0), ``PCP`` (14:12), ``TAG_EN`` (15)
   * - 0x18
     - ``PORT_ENTRY_CAP``
     - RW
     - 0x00000040
     - queued in-flight entries allowed to the port's sessions, bits 6:0
   * - 0x1C
     - ``QUANTUM_0``
     - RW
     - 0x06000600
     - new-segment quantum (11:0), retransmit quantum (27:16)
   * - 0x20
     - ``QUANTUM_1``
     - RW
     - 0x06000600
     - pure-ACK quantum (11:0), raw-frame quantum (27:16)

Each order port's MAC picks the next frame at a frame boundary among four
classes, in ``tx_class_e`` order: new segments (orders and host payload),
retransmissions, pure ACKs (duplicate ACKs and persist probes included) and
raw host frames. It uses deficit round robin. A class's deficit grows by its
quantum in bytes at each visit and pays for each frame the frame's length
with padding and FCS. A class with nothing to send loses its deficit. Every
quantum must be at least 1, and a write that would leave a quantum at zero
answers SLVERR and changes nothing.

Statistics counters
~~~~~~~~~~~~~~~~~~~

Every counter is 32 bits, read only, zero after reset, and wraps. The counter
for enum value ``i`` of a block is at the block's base plus 4 × ``i``, with
the enums of ``gsk_pkg`` and ``gsk_risk_pkg``. Addresses in a block past its
last counter answer DECERR.

.. list-table:: Counter blocks
   :header-rows: 1
   :widths: 14 26 60

   * - Base
     - Enum
     - Block
   * - 0x400
     - ``feed_stat_e``
     - feed A
   * - 0x480
     - ``feed_stat_e``
     - feed B
   * - 0x500
     - ``dedup_stat_e``
     - dedup front
   * - 0x580
     - ``exact_stat_e``
     - exact table
   * - 0x600
     - ``sched_stat_e``
     - trigger scheduler
   * - 0x680
     - ``build_stat_e``
     - order builder
   * - 0x700
     - ``tcp_tx_stat_e``
     - TCP transmit
   * - 0x780
     - ``retx_stat_e``
     - retransmit manager
   * - 0x800
     - ``tcp_rx_stat_e``
     - port 0 receive
   * - 0x880
     - ``tcp_rx_stat_e``
     - port 1 receive
   * - 0x900
     - ``mac_stat_e``
     - port 0 transmit
   * - 0x980
     - ``mac_stat_e``
     - port 1 transmit
   * - 0xA00
     - host streams
     - host streams, listed below
   * - 0xA80
     - ``risk_stat_e``
     - risk check, listed below
   * - 0xB00
     - sessions
     - rejects of session ``s`` at 0xB00 + 4 × ``s``

.. list-table:: Feed counters
   :header-rows: 1
   :widths: 8 24 68

   * - Index
     - Name
     - Counts
   * - 0
     - ``FST_FRAMES``
     - frames whose start character arrived after the sweep
   * - 1
     - ``FST_TRIGGERS``
     - triggers (frames that passed every trigger frame check)
   * - 2
     - ``FST_NOT_TRIGGER``
     - good frames that are not triggers
   * - 3
     - ``FST_FCS_ERR``
     - frames with a wrong FCS
   * - 4
     - ``FST_ERR_CHAR``
     - frames with an error or unexpected control character
   * - 5
     - ``FST_PREAMBLE_ERR``
     - frames with a wrong preamble
   * - 6
     - ``FST_LONG``
     - frames too long
   * - 7
     - ``FST_SHORT``
     - frames shorter than 64 bytes or than their IPv4 total length needs
   * - 8
     - ``FST_VLAN_DROP``
     - frames refused by the VLAN filter
   * - 9
     - ``FST_IP_HDR_ERR``
     - IPv4 frames with a wrong version, header length, fragment or protocol
   * - 10
     - ``FST_IP_CSUM_ERR``
     - IPv4 frames with a wrong header checksum
   * - 11
     - ``FST_UDP_LEN_ERR``
     - UDP length below 20 or different from the IPv4 total length less 20
   * - 12
     - ``FST_UDP_CSUM_ERR``
     - triggers with a wrong UDP checksum
   * - 13
     - ``FST_MAC_MISMATCH``
     - destination MAC not matching the destination IP
   * - 14
     - ``FST_NO_GROUP``
     - no enabled group entry for this feed
   * - 15
     - ``FST_MALFORMED``
     - triggers flagged malformed by the payload rules
   * - 16
     - ``FST_RAW_FWD``
     - frames forwarded raw to the host
   * - 17
     - ``FST_SEQ_OS``
     - sequence ordered sets
   * - 18
     - ``FST_INIT_DROP``
     - frames dropped during the sweep
   * - 19
     - ``FST_BAD_VERDICT``
     - triggers with a bad verdict

A frame that fails trigger frame checks counts in one header counter
(``FST_VLAN_DROP``, ``FST_IP_HDR_ERR``, ``FST_IP_CSUM_ERR``,
``FST_MAC_MISMATCH``, ``FST_UDP_LEN_ERR`` or ``FST_NO_GROUP``), that of the
first check it fails in the order VLAN, EtherType, IPv4 header, IPv4 header
checksum, destination MAC, UDP length and group. This order differs from
that of the table under Trigger frames. A frame that fails the EtherType
check first counts in no header counter. A frame refused only because
``CTRL.ENABLE`` is clear counts in ``FST_NO_GROUP``, and in
``FST_NOT_TRIGGER`` when it ends good. The header counters, ``FST_TRIGGERS``
and ``FST_MALFORMED`` count a frame when its headers are checked, so they
count frames that later turn out bad as well. ``FST_MALFORMED`` counts the
payload rules checked at the feed (reserved bits, a patch count above 4 and
the payload length). A patch count above the template's enabled slots is
counted only in ``SST_MALFORMED``.

.. list-table:: Dedup front counters
   :header-rows: 1
   :widths: 8 24 68

   * - Index
     - Name
     - Counts
   * - 0
     - ``DST_HEADERS``
     - copies received from both feeds
   * - 1
     - ``DST_NEW``
     - entries allocated
   * - 2
     - ``DST_BLOOM_HIT``
     - entries that waited for the exact table
   * - 3
     - ``DST_ATTACH``
     - copies attached as standby, never to an ID that has committed
   * - 4
     - ``DST_SAME_FEED``
     - copies dropped as a second copy from the active copy's feed
   * - 5
     - ``DST_DUP_COMPARE``
     - copies dropped on an in-flight ID that has committed
   * - 6
     - ``DST_DUP_EXACT``
     - copies dropped because the exact table found the ID
   * - 7
     - ``DST_OVERLOAD``
     - ``OUT_OVERLOAD`` reports
   * - 8
     - ``DST_TAKEOVER``
     - standby copies that became active
   * - 9
     - ``DST_COMMIT``
     - IDs recorded
   * - 10
     - ``DST_RETIRE``
     - unsent reports with the ID recorded
   * - 11
     - ``DST_DROP``
     - entries freed without an outcome (no good copy left)
   * - 12
     - ``DST_SWAP``
     - generation closes
   * - 13
     - ``DST_EXACT_FULL``
     - ``OUT_EXACT_FULL`` reports
   * - 14
     - ``DST_POSSIBLE_DUP``
     - ``OUT_POSSIBLE_DUP`` reports
   * - 15
     - ``DST_OVL_DROP``
     - ``OUT_OVERLOAD`` reports dropped because the overload queue was full

.. list-table:: Exact table counters
   :header-rows: 1
   :widths: 8 24 68

   * - Index
     - Name
     - Counts
   * - 0
     - ``XST_LOOKUP``
     - lookups
   * - 1
     - ``XST_FOUND``
     - lookups that found a live ID
   * - 2
     - ``XST_INSERT``
     - inserts
   * - 3
     - ``XST_INSERT_FULL``
     - inserts that found both buckets full
   * - 4
     - ``XST_SCRUB``
     - scrubs of a dead generation completed

With unique IDs, ``XST_LOOKUP`` less ``XST_FOUND`` over ``DST_NEW`` is the
share of first copies that took the exact-table path.

.. list-table:: Trigger scheduler counters
   :header-rows: 1
   :widths: 8 24 68

   * - Index
     - Name
     - Counts
   * - 0
     - ``SST_ENQ``
     - entries queued on a session
   * - 1
     - ``SST_ISSUE``
     - orders issued, speculative or not
   * - 2
     - ``SST_HSEG_ISSUE``
     - host payload segments issued
   * - 3
     - ``SST_COMMIT``
     - segments committed
   * - 4
     - ``SST_ROLLBACK``
     - issues undone by a cancel or an abort
   * - 5
     - ``SST_BACKLOG``
     - ``OUT_BACKLOG`` outcomes
   * - 6
     - ``SST_STALE``
     - ``OUT_STALE`` outcomes
   * - 7
     - ``SST_MALFORMED``
     - ``OUT_MALFORMED`` outcomes
   * - 8
     - ``SST_NO_SESSION``
     - ``OUT_NO_SESSION`` outcomes
   * - 9
     - ``SST_TPL_DISABLED``
     - ``OUT_TPL_DISABLED`` outcomes
   * - 10
     - ``SST_WND_BLOCK``
     - cycles in which a ready session head waited for its send window
   * - 11
     - ``SST_CAP_WAIT``
     - cycles in which a session head waited at its block cap

.. list-table:: Order builder counters
   :header-rows: 1
   :widths: 8 24 68

   * - Index
     - Name
     - Counts
   * - 0
     - ``OST_ORDERS``
     - order payloads built
   * - 1
     - ``OST_HSEGS``
     - host payload segments streamed
   * - 2
     - ``OST_TPL_REFUSED``
     - template writes and enables refused for the template's state or
       layout (a command refused for its strobes is not counted)

.. list-table:: TCP transmit counters
   :header-rows: 1
   :widths: 8 24 68

   * - Index
     - Name
     - Counts
   * - 0
     - ``CST_ACK_EVT``
     - ACK events processed
   * - 1
     - ``CST_ACK_OLD``
     - acknowledgments below ``snd_una``
   * - 2
     - ``CST_ACK_AHEAD``
     - acknowledgments above ``snd_nxt``
   * - 3
     - ``CST_DUP_ACK``
     - duplicate acknowledgments
   * - 4
     - ``CST_WND_UPD``
     - send window updates
   * - 5
     - ``CST_WND_BACK``
     - right edge of the peer's window moved back
   * - 6
     - ``CST_PURE_ACK``
     - pure ACKs built

.. list-table:: Retransmit manager counters
   :header-rows: 1
   :widths: 8 24 68

   * - Index
     - Name
     - Counts
   * - 0
     - ``BST_SEGMENTS``
     - segments committed (a segment given back counts in
       ``BST_ROLLBACK`` only)
   * - 1
     - ``BST_FREED``
     - segments released by acknowledgment or removal
   * - 2
     - ``BST_ROLLBACK``
     - segments given back after a cancel or an abort
   * - 3
     - ``BST_CAP_HIT``
     - grants of segments that bring their session to its block cap

.. list-table:: Port receive counters
   :header-rows: 1
   :widths: 8 24 68

   * - Index
     - Name
     - Counts
   * - 0
     - ``RST_FRAMES``
     - frames whose start character arrived after the sweep
   * - 1
     - ``RST_FCS_ERR``
     - bad frames (FCS, control character, preamble or length)
   * - 2
     - ``RST_IP_CSUM_ERR``
     - IPv4 header checksum errors
   * - 3
     - ``RST_TCP_CSUM_ERR``
     - TCP checksum errors
   * - 4
     - ``RST_UNKNOWN``
     - TCP segments for no installed session, forwarded raw
   * - 5
     - ``RST_NOT_TCP``
     - other good frames, forwarded raw
   * - 6
     - ``RST_IN_ORDER``
     - segments whose payload was passed to the host
   * - 7
     - ``RST_OUT_OF_ORDER``
     - segments dropped out of order or as duplicates
   * - 8
     - ``RST_TRIMMED``
     - segments trimmed at ``rcv_nxt``
   * - 9
     - ``RST_NO_ROOM``
     - payloads refused for lack of FIFO room
   * - 10
     - ``RST_SYN``
     - SYN segments
   * - 11
     - ``RST_FIN``
     - FIN segments at ``rcv_nxt``
   * - 12
     - ``RST_RST``
     - RST segments within the window
   * - 13
     - ``RST_INIT_DROP``
     - frames dropped during the sweep
   * - 14
     - ``RST_NOT_OURS``
     - frames for another MAC address or VLAN, dropped
   * - 15
     - ``RST_BUF_FULL``
     - frames dropped because the receive buffer was full
   * - 16
     - ``RST_ACK_AHEAD``
     - segments acknowledging data not yet sent, dropped and answered

.. list-table:: Port transmit counters
   :header-rows: 1
   :widths: 8 24 68

   * - Index
     - Name
     - Counts
   * - 0
     - ``TST_FRAMES``
     - frames started
   * - 1
     - ``TST_BYTES``
     - frame bytes sent, padding and FCS included (an aborted frame counts
       the bytes before its error word and the four bytes of its
       complemented FCS)
   * - 2
     - ``TST_ORDERS``
     - new segments completed without abort
   * - 3
     - ``TST_RETX``
     - retransmissions sent
   * - 4
     - ``TST_ACKS``
     - pure ACKs sent
   * - 5
     - ``TST_RAW``
     - raw host frames sent
   * - 6
     - ``TST_ABORTS``
     - frames aborted on the wire (a cancelled frame never started)
   * - 7
     - ``TST_UNDERRUN``
     - frames aborted with ``ABORT_UNDERRUN``, also counted in
       ``TST_ABORTS``

.. list-table:: Host stream counters
   :header-rows: 1
   :widths: 8 24 68

   * - Index
     - Name
     - Counts
   * - 0
     - ``HST_RX_RECORDS``
     - records sent to the host
   * - 1
     - ``HST_RX_DROP_SENT``
     - reports of sent orders dropped (full and compact)
   * - 2
     - ``HST_RX_DROP_ABORT``
     - abort reports dropped
   * - 3
     - ``HST_RX_DROP_RAW``
     - raw frames dropped
   * - 4
     - ``HST_TX_RECORDS``
     - host transmit records accepted
   * - 5
     - ``HST_TX_BAD_TYPE``
     - records refused for their type or port
   * - 6
     - ``HST_TX_BAD_LENGTH``
     - records refused for their length
   * - 7
     - ``HST_TX_BAD_KEEP``
     - records refused for their byte enables
   * - 8
     - ``HST_TX_BAD_SESSION``
     - payload records refused for a session index above 63 or a session
       that is not active

The index of each reject reason's risk counter is the reason's code. The
counter of session ``s`` counts every reject of the session's orders.

.. list-table:: Risk counters
   :header-rows: 1
   :widths: 8 24 68

   * - Index
     - Name
     - Counts
   * - 0
     - ``PST_CHECKS``
     - orders of buy and sell templates checked
   * - 1
     - ``PST_KILL``
     - rejects with ``RISK_KILL``
   * - 2
     - ``PST_FIELDS``
     - rejects with ``RISK_FIELDS``
   * - 3
     - ``PST_BAND``
     - rejects with ``RISK_BAND``
   * - 4
     - ``PST_ORDER_QTY``
     - rejects with ``RISK_ORDER_QTY``
   * - 5
     - ``PST_ORDER_NOTIONAL``
     - rejects with ``RISK_ORDER_NOTIONAL``
   * - 6
     - ``PST_OPEN_QTY``
     - rejects with ``RISK_OPEN_QTY``
   * - 7
     - ``PST_OPEN_NOTIONAL``
     - rejects with ``RISK_OPEN_NOTIONAL``

Group table
~~~~~~~~~~~

Group ``g`` (0 to 63) has two words at 0x1000 + 8 × ``g``. Both are RW and
reset to zero. Each word is written on its own, so to change an entry without
a moment in which a mixed entry matches, clear its enables first.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Offset
     - Name
     - Fields
   * - 0x0
     - ``GROUP_IP``
     - multicast IPv4 address
   * - 0x4
     - ``GROUP_PORT``
     - UDP destination port (15:0), ``EN_A`` (16), ``EN_B`` (17)

Templates
~~~~~~~~~

Template ``t`` (0 to 127) has 256 bytes at 0x10000 + 256 × ``t``. Byte ``b``
is in bits ``8(b mod 4) + 7`` to ``8(b mod 4)`` of the word at
0x10000 + 256 × ``t`` + ``b`` - (``b`` mod 4). Bytes at or above the
template's length are not sent. Template bytes can be read at any time.

Template ``t`` has a descriptor of four words at 0x18000 + 16 × ``t``.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 66

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0
     - ``TPL_LEN``
     - RW
     - payload length in bits 8:0, 1 to 256
   * - 0x4
     - ``TPL_SLOT01``
     - RW
     - slot 0 offset (7:0), width (11:8), enable (15); slot 1 offset
       (23:16), width (27:24), enable (31)
   * - 0x8
     - ``TPL_SLOT23``
     - RW
     - slots 2 and 3 in the same layout
   * - 0xC
     - ``TPL_CTRL``
     - CMD
     - write: bit 0 one to enable, zero to disable. Read: ``ENABLED`` (0),
       ``IN_USE`` (1), base sum (31:16)

A template is in use while a queued trigger's active copy names it, and from
the grant of an order built from it until the order's last payload byte has
been read from the template store. A trigger counts from the second cycle
after it joins its session's queue until its order has been sent or it has
been retired, and a takeover copy that names another template moves the
trigger to that template. A write to a template's bytes or to ``TPL_LEN``,
``TPL_SLOT01`` or ``TPL_SLOT23`` while the template is enabled or in use
answers SLVERR and changes nothing.

Enabling computes the template's base sum, the one's-complement sum of its
payload with the enabled slots' bytes taken as zero, and the write answers
when the template is ready. The enable is refused with SLVERR when the
template is already enabled or in use, when the length is 0 or above 256, when an
enabled slot has a width of 0 or above 8, ends past the length, or overlaps
another enabled slot, or when the enabled slots are not slots 0 to ``n - 1``.
Disabling takes effect at once, also while the template is in use. Every
trigger naming it that has not been issued is then retired with
``OUT_TPL_DISABLED`` (Outcomes), and an order already granted keeps the
template. Because the template stays in use until every such trigger has
left, it cannot be rewritten or enabled again under a queued order.
Disabling a disabled template changes nothing and answers OKAY.

Sessions
~~~~~~~~

A session is installed from the staging registers with ``SESS_CMD``. The
staging registers are RW, reset to zero, and are copied when the install
command is accepted.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 62

   * - Address
     - Name
     - Access
     - Fields
   * - 0x2000
     - ``SESS_CMD``
     - CMD
     - session (5:0), operation (9:8): 0 install, 1 remove. A read returns
       the last accepted command.
   * - 0x2010
     - ``S_PORTS``
     - RW
     - local TCP port (15:0), remote TCP port (31:16)
   * - 0x2014
     - ``S_REMOTE_IP``
     - RW
     - remote IPv4 address
   * - 0x2018
     - ``S_SND_UNA``
     - RW
     - ``snd_una``
   * - 0x201C
     - ``S_SND_NXT``
     - RW
     - ``snd_nxt``
   * - 0x2020
     - ``S_SND_WND``
     - RW
     - peer's window field (15:0), ``SND_WSCALE`` (19:16)
   * - 0x2024
     - ``S_RCV_NXT``
     - RW
     - ``rcv_nxt``
   * - 0x2028
     - ``S_RCV_WND``
     - RW
     - window field to advertise (15:0), ``RCV_WSCALE`` (19:16)
   * - 0x202C
     - ``S_MSS``
     - RW
     - ``MSS`` (15:0), order port (16)
   * - 0x2030
     - ``S_TOKEN``
     - RW
     - ``TOKEN_RATE`` (7:0), ``TOKEN_BURST`` (15:8)
   * - 0x2034
     - ``S_DEADLINE``
     - RW
     - ``DEADLINE`` in cycles (23:0)
   * - 0x2038
     - ``S_RTO``
     - RW
     - ``RTO_INIT`` (15:0), ``RTO_MAX`` (31:16), in ticks
   * - 0x203C
     - ``S_LIMITS``
     - RW
     - ``RETRY_LIMIT`` (3:0), ``ENTRY_CAP`` (14:8), ``BLOCK_CAP`` (27:16)

An install sets ``snd_una``, ``snd_nxt`` and ``rcv_nxt`` from the staging
registers, ``snd_wnd`` to the window field shifted left by ``SND_WSCALE``,
``snd_wl1`` to ``rcv_nxt - 1``, ``snd_wl2`` to ``snd_una``, and the
acknowledgment last sent to ``rcv_nxt``, so no ACK is due. The session
becomes active within 4 cycles of the write response.

An install is refused with SLVERR when the session is installed or being
removed, when ``SND_WSCALE`` or ``RCV_WSCALE`` is above 14, when ``MSS`` is
below 256 or above 1,460, when ``TOKEN_BURST`` is zero, when ``RTO_INIT`` is
zero or above ``RTO_MAX``, when ``RETRY_LIMIT`` is zero, when ``ENTRY_CAP``
is zero or above 64, or when ``BLOCK_CAP`` is zero, above 2,048 or below
``ceil((MSS + 16) / 64)``. A remove is refused with SLVERR when the session
is not installed or is already being removed. An operation code of 2 or 3 is refused with SLVERR.

A remove stops the session's issues, waits for its frame on the wire to
commit or abort and retires its queue as ``OUT_REMOVED``. An order whose risk
check is in flight at the remove counts as a frame on the wire, so the
removal waits for its verdict and, if it passes, for its commit or abort. Committed data is
never discarded. ACK processing and retransmission go on until ``snd_una``
equals ``snd_nxt``, and if the session is halted first (RST, SYN or the retry
limit), the unacknowledged bytes are passed to the host as ``REC_UNACKED``
records before their retransmit blocks are released. Then the session's timers are released and it is uninstalled,
and the final ``snd_una`` and ``snd_nxt`` stay readable. The removal completes
with a ``SEV_REMOVED`` event and ``IRQ_STATUS.CMD_DONE``.
``STATUS.CMD_BUSY`` is high meanwhile. A FIN follows the same rule for its
committed data.

A removal takes hold no later than 4 cycles after its command's write
response. From then until it completes the removal is in progress, and the
session issues nothing new. Every trigger in the queue when the queue is
retired gets ``OUT_REMOVED``, and so does every trigger that reaches the head
of the queue later while the removal is in progress, such as a copy accepted
while the removal waits for acknowledgments. The outcome is fixed in that cycle
and reported once the copy's verdict is good, even when the removal has
completed by then. A trigger that reaches the head after the removal has
completed finds the session not installed and gets ``OUT_NO_SESSION``.
A malformed trigger gets ``OUT_MALFORMED`` in each of these cases.

At the pins, a copy reaches the head of an empty queue within 12 cycles
after its byte 11 is on the feed. A removal completes no later than the
first cycle in which the header word of its ``SEV_REMOVED`` record is valid
on the host receive stream. A copy for an empty queue whose byte 11 arrives
from 4 cycles after the write response until 12 cycles before the removal
completes therefore gets ``OUT_REMOVED``, and one whose byte 11 arrives after
that header word was first valid gets ``OUT_NO_SESSION``.

Session ``s`` has eight read-only words at 0x3000 + 32 × ``s``. Each word is
read from the session's current state, but two words are not read in the same
cycle. After a removal the words keep the final state until the next install.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Offset
     - Name
     - Content
   * - 0x00
     - ``R_STATE``
     - ``INSTALLED`` (0), reset to zero
   * - 0x04
     - ``R_SND_UNA``
     - ``snd_una``
   * - 0x08
     - ``R_SND_NXT``
     - ``snd_nxt``
   * - 0x0C
     - ``R_SND_WND``
     - ``snd_wnd``, scaled
   * - 0x10
     - ``R_SND_WL1``
     - ``snd_wl1``
   * - 0x14
     - ``R_SND_WL2``
     - ``snd_wl2``
   * - 0x18
     - ``R_ACK_SENT``
     - acknowledgment last sent
   * - 0x1C
     - ``R_RCV_NXT``
     - ``rcv_nxt``

Risk check registers
~~~~~~~~~~~~~~~~~~~~

The risk window holds the risk command, the session kill bits, the staging
registers of limits, descriptors, exposure writes and adjusts, and the
exposure readback. Every register of the window resets to zero. A partial
write to a staging register or a kill word is applied by a read of the word
and a write of the merged value.

.. list-table::
   :header-rows: 1
   :widths: 14 24 8 54

   * - Address
     - Name
     - Access
     - Fields
   * - 0x4000
     - ``RISK_CMD``
     - CMD
     - index (6:0), a session in bits 5:0 or a template, operation (10:8),
       counter (13:12) for an adjust: 0 open buy quantity, 1 open sell
       quantity, 2 open notional. A read returns the last accepted command.
   * - 0x4004
     - ``RISK_KILL_LO``
     - RW
     - kill bit of session ``s`` in bit ``s``, sessions 0 to 31
   * - 0x4008
     - ``RISK_KILL_HI``
     - RW
     - kill bit of session ``s`` in bit ``s - 32``, sessions 32 to 63
   * - 0x4010
     - ``L_ORDER_QTY``
     - RW
     - order quantity limit
   * - 0x4014
     - ``L_ORDER_NOTIONAL_LO``
     - RW
     - order notional limit, bits 31:0
   * - 0x4018
     - ``L_ORDER_NOTIONAL_HI``
     - RW
     - order notional limit, bits 63:32
   * - 0x401C
     - ``L_OPEN_BUY``
     - RW
     - open buy quantity limit
   * - 0x4020
     - ``L_OPEN_SELL``
     - RW
     - open sell quantity limit
   * - 0x4024
     - ``L_OPEN_NOTIONAL_LO``
     - RW
     - open notional limit, bits 31:0
   * - 0x4028
     - ``L_OPEN_NOTIONAL_HI``
     - RW
     - open notional limit, bits 63:32
   * - 0x4030
     - ``D_CLASS``
     - RW
     - class (1:0), quantity slot (5:4), price slot (9:8)
   * - 0x4034
     - ``D_PRICE_MIN``
     - RW
     - price minimum
   * - 0x4038
     - ``D_PRICE_MAX``
     - RW
     - price maximum
   * - 0x4040
     - ``X_BUY``
     - RW
     - open buy quantity to write
   * - 0x4044
     - ``X_SELL``
     - RW
     - open sell quantity to write
   * - 0x4048
     - ``X_NOTIONAL_LO``
     - RW
     - open notional to write, bits 31:0
   * - 0x404C
     - ``X_NOTIONAL_HI``
     - RW
     - open notional to write, bits 63:32
   * - 0x4050
     - ``A_AMOUNT_LO``
     - RW
     - adjust amount, bits 31:0
   * - 0x4054
     - ``A_AMOUNT_HI``
     - RW
     - adjust amount, bits 63:32
   * - 0x4400 + 16 × ``s``
     - ``E_BUY``
     - RO
     - open buy quantity of session ``s``
   * - 0x4404 + 16 × ``s``
     - ``E_SELL``
     - RO
     - open sell quantity of session ``s``
   * - 0x4408 + 16 × ``s``
     - ``E_NOTIONAL_LO``
     - RO
     - open notional of session ``s``, bits 31:0. The read holds bits 63:32
       for ``E_NOTIONAL_HI``.
   * - 0x440C + 16 × ``s``
     - ``E_NOTIONAL_HI``
     - RO
     - bits 63:32 held by the last ``E_NOTIONAL_LO`` read, of any session

.. list-table:: Risk commands (``risk_op_e``)
   :header-rows: 1
   :widths: 8 24 68

   * - Code
     - Name
     - Effect
   * - 0
     - ``RCMD_COMMIT_LIMITS``
     - the five limits of the session become the staged ``L_*`` values
   * - 1
     - ``RCMD_COMMIT_DESC``
     - the template's descriptor becomes the staged ``D_*`` values
   * - 2
     - ``RCMD_WRITE_EXP``
     - the three counters of the session become the staged ``X_*`` values
   * - 3
     - ``RCMD_ADJUST``
     - the named counter of the session is reduced by the staged
       ``A_AMOUNT``, saturating at zero

A command answers SLVERR and changes nothing when its operation is 4 to 7,
when a session operation has index bit 6 set, when an adjust names counter 3,
when a descriptor commit finds class 3 staged, or when an exposure write
names a session that is installed or being removed. Risk commands do not set
``STATUS.CMD_BUSY`` and are accepted from the first cycle after reset and
while a session command is busy.

Error responses
~~~~~~~~~~~~~~~

An access answered with an error has no side effect, and a read answered with
an error returns zero data.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Response
     - Cases
   * - DECERR
     - address not listed in this map, including unused words inside a block
   * - SLVERR
     - write to an RO register or counter, a refused command, a command or
       write to a busy resource (a session or template command while
       ``CMD_BUSY`` is set or before ``INIT_DONE``, a template write while the
       template is enabled or in use), a command word written with a strobe
       clear, a write that would leave a DWRR quantum at zero
   * - OKAY
     - every other access

Requests that meet
------------------

Where two requests meet on one address or resource, the outcome is as
follows.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Requests
     - Outcome
   * - copies of one ID from feeds A and B with byte 11 in the same cycle
     - feed A's copy is first
   * - a group table write and a frame being matched
     - the frame uses the table as it stands when its UDP header is checked
   * - a template write while the template is enabled or in use, or an
       enable while it is in use
     - SLVERR, nothing written
   * - a template disable while triggers naming it are in flight
     - a trigger that has not been issued when its template is disabled, at
       the head of its queue or behind it, gets ``OUT_TPL_DISABLED``, and
       one already issued keeps the template
   * - install of an installed session
     - SLVERR
   * - remove of a session that is not installed
     - SLVERR
   * - a session or template command while ``CMD_BUSY`` is set or before
       ``INIT_DONE``
     - SLVERR
   * - a trigger and an install or remove of its session
     - the session state when the trigger reaches the head of its queue
       decides between an order, ``OUT_REMOVED`` (removal in progress) and
       ``OUT_NO_SESSION`` (not installed)
   * - an ACK and a commit on one session in the same cycle
     - commit first
   * - two host records for one session
     - stream order
   * - a host payload record and a trigger joining one queue in the same
       cycle
     - the trigger first
   * - a read and a write that complete in the same cycle
     - the write first
   * - an ``IRQ_STATUS`` clear and the event that sets the same bit
     - the bit stays set
   * - a generation close during a lookup
     - the lookup uses the generation roles it sampled on entry
   * - a copy and a generation close
     - the copy sees the close when the new generation is current in its
       sample cycle, two cycles after its byte 11 (three for a feed B copy
       behind a feed A copy of the same cycle)
   * - a bucket pair that is full and carries a live overflow mark
     - ``OUT_POSSIBLE_DUP``
   * - a session event and payload records of the same session
     - the event may leave first
   * - a risk command, a kill write, an adjust or a change of
       ``CTRL.RISK_KILL`` and a check of an order
     - the check sees the change when the order's pick comes after the write
       response
   * - an exposure write for a session that is installed or being removed
     - SLVERR, nothing written
