Unit interfaces
===============

The units of ``gsk_toe`` talk through the signals listed here. Types and
widths are in ``rtl/gsk_pkg.sv``. Everything runs on ``i_clk`` and every unit
is reset by ``i_rst_n``. A signal named ``*_valid`` without a matching
``*_ready`` is a single-cycle pulse that the receiver must take. A
``valid``/``ready`` pair transfers in each cycle in which both are high, and
the sender holds its data stable from the first cycle of ``valid`` until the
transfer. Every output listed as exported state is registered.

Feed receive to dedup front
---------------------------

Each feed has three event pulses and no backpressure.

.. list-table::
   :header-rows: 1

   * - Event
     - When
     - Content
   * - ``o_hdr_id``
     - from one cycle after byte 11 is at the pins until the next frame's
       byte 11, from a register
     - the trigger ID of the current or last header event
   * - ``o_hdr_valid``
     - one cycle after byte 11 is at the pins, once the Ethernet, VLAN,
       IPv4 (header checksum included), UDP header and group checks passed
     - ``trig_hdr_t``: ID, session, template, patch count, ``malformed``
       (reserved bit set, count above 4, or UDP payload shorter than
       12 + 8 x count or longer than that by more than 32 bytes), arrival
       time and cycle of the frame's start character, promised verdict cycle
   * - ``o_fld_valid``
     - two cycles after the last patch byte is at the pins, or after byte
       11 when the count is 0 or the trigger is malformed
     - all four patch values, zero above the count
   * - ``o_vrd_valid``
     - exactly once after every header event, no later than the promised
       cycle
     - good, or bad with a ``vrd_reason_e``

The events of one feed are strictly ordered: header, then at most one fields
event, then the verdict, and only then the next frame's header. A good
verdict always follows a fields event. The promised cycle is the frame's end
computed from the larger of the IPv4 total length and 46, plus the Ethernet
and VLAN header, the FCS and the unit's fixed latency. A frame that has not
ended by then gets a bad verdict (``VRD_LONG``) at that cycle and the rest of
it is dropped.

Dedup front to scheduler
------------------------

``o_enq_valid`` with ``enq_t`` appends an entry to the tail of its session's
queue. It comes once the Bloom result is known, three cycles after the header
event, at most one a cycle, and is always accepted. A fields event sets
``fields_in`` one cycle later. A feed B header in the same cycle as a feed A
header is enqueued one cycle later, and so is ``fields_in`` of a fields event
that B raises in the next cycle. ``o_ent_status`` exports the live state of
all 64 entries. Per copy it gives presence, fields in, verdict known, good and
reason, so that the scheduler can follow the verdict of the copy whose order
it has issued even after the dedup front has switched the active copy. The
session, template, count and ``malformed`` bit are those of the active copy.

The arrival cycle of a copy is the cycle in which its start character was
at the feed pins, on the block's cycle counter (``i_cycle`` of the scheduler).
The arrival cycle of the active copy is not part of the status word. The
scheduler names an entry on ``o_arrival_entry`` and receives that entry's
arrival cycle on ``i_arrival`` in the next cycle, taken from the copy that
was active in the cycle the entry was named. A copy's arrival cycle can be
read from the cycle after its header's compare, the first cycle in which the
entry is busy in ``o_ent_status``.

The dedup front switches the active copy by itself whenever the active copy's
verdict turns bad and the other copy is present and not bad. When no copy is
left, or the exact table finds the ID, or the dedup front has reported the
trigger to the host (exact table full, possible duplicate), the entry becomes
``dead``. A dead entry leaves the ID compare in the same cycle, so a later
copy of that ID allocates a new entry. The scheduler unlinks a dead entry
when it reaches the head of its queue.

A takeover copy may carry a different session index than the copy that
allocated the entry (a corrupted session byte on one feed). The scheduler
compares ``session`` with the queue that holds the entry in every cycle. On a
mismatch it takes the entry out of that queue, from any place, or leaves its
failed frame at the port, and appends it to the queue of the new session
within five cycles, with the cap checks of that session. The entry's order
issues only after the failed frame has ended.

The scheduler reports the end of its use of an entry on ``o_done``
(``done_t``). The dedup front takes the offered done on
``o_frame_done_ready`` if it is ``DONE_SENT`` or ``DONE_ABORT`` and on
``o_action_done_ready`` otherwise. A sent or abort done is held until it is
taken. A waiting retire or unlink is held as well, except that a sent or
abort done made meanwhile takes its place and the retire or unlink is
offered again after it.

.. list-table::
   :header-rows: 1

   * - Kind
     - Meaning
     - What the dedup front does
   * - ``DONE_SENT``
     - the order's FCS has been sent and its copy's verdict was good
     - inserts the ID in the current Bloom set and the exact table, sends
       the sent report, frees the entry once both inserts have landed
   * - ``DONE_RETIRE``
     - retired with ``outcome``, only after a good verdict of the active
       copy
     - inserts the ID, sends the trigger report, frees the entry after the
       inserts
   * - ``DONE_UNLINK``
     - a dead entry has been unlinked
     - frees the entry
   * - ``DONE_ABORT``
     - the frame built from ``copy`` was aborted on the wire
     - sends the abort report. The entry stays linked and keeps whatever
       active copy its state gives.

A ``DONE_RETIRE`` can wait in the scheduler's action done FIFO while the
dedup front's unsent report FIFO is full, and a ``DONE_SENT`` can wait in the
frame done FIFO while an insert queue is full. The scheduler raises
the entry's bit of ``o_commit_wait`` one cycle after it makes such a done and
clears it one cycle after the dedup front takes the done. The dedup front
registers the vector on input and treats an entry whose bit is set as
committed in its compare, so a later copy of the ID is dropped as a
duplicate and never attaches as a standby copy. The entry's own committed
bit is set before the registered bit clears.

The reject reason of the risk check travels in ``risk_reason`` of the done.
The dedup front copies it into the trigger report of a ``DONE_RETIRE`` with
``OUT_RISK`` and into the abort report of a ``DONE_ABORT`` with
``ABORT_RISK``, and the field is zero in every other report.

After ``DONE_SENT``, ``DONE_RETIRE`` or ``DONE_UNLINK`` the scheduler never
names the entry again until it has been enqueued anew. The dedup front itself
sends the reports that need no scheduler decision: overload at the header
event, exact table full and possible duplicate once a copy's verdict is good.

The order builder reads the field store with ``i_fld_rd_valid``, entry and
copy. The patch values appear on ``o_fld_rd_data`` in the next cycle. The
read port is free of conflicts with the field writes. The risk check has read
ports of its own, described below.

Scheduler to risk check
-----------------------

Each order port has its own check pipeline in ``gsk_risk``. The scheduler
loads a request register at the pick of an order made while
``CTRL.RISK_EN`` is set, whatever the template's class, and the request
leaves in the next cycle (P). The verdict of every request comes seven
cycles later on the same port, in request order and without backpressure.

.. list-table::
   :header-rows: 1

   * - Scheduler
     - Risk check
     - Meaning and timing
   * - ``o_risk_chk_valid``, ``o_risk_chk``
     - ``i_chk_valid``, ``i_chk``
     - pulse in P with ``risk_req_t``: session, entry, copy (the feed of the
       active copy), template and patch count of the picked order
   * - ``i_risk_vrd_valid``, ``i_risk_vrd``
     - ``o_vrd_valid``, ``o_vrd``
     - pulse in P + 7 with ``risk_vrd_t``: session, entry, ``pass`` and
       ``reason``, ``added`` with the side, quantity and notional
   * - ``o_risk_shrink_valid``, ``i_risk_shrink_ready``, ``o_risk_shrink``
     - ``i_shrink_valid``, ``o_shrink_ready``, ``i_shrink``
     - ``risk_shrink_t`` of a rolled-back frame, ``valid``/``ready``

``pass`` is set with ``reason`` equal to ``RISK_NONE``, and an exempt
template always passes with ``added`` clear. ``added`` means that the pass
grew the session's exposure by the quantity and notional of the verdict. The
scheduler keeps ``added``, the session, the side and the amounts in the
frame's issue slot record. For every frame whose record has ``added`` set and
that rolls back (aborted, cancelled, or marked failed behind an earlier
frame) it offers exactly one shrink with the record's values, no earlier
than the cycle after the verdict, and holds it until it is taken. The risk
check keeps ``o_shrink_ready`` low in every cycle with a verdict on the port.

A session has at most one check in flight, because the scheduler picks the
next order of a session no earlier than the cycle of the previous verdict
and never while a shrink of that session waits. A failed check aborts a
started frame through the ``risk`` bit of ``o_wire_vrd``, and its reason
reaches the dedup front in ``done_t.risk_reason``. The scheduler's other
rules (the offer with ``CTRL.SPEC_EN`` clear, void rejects, retire with
``OUT_RISK``) are given in :doc:`risk`.

Risk check to dedup front
-------------------------

The dedup front gives each order port a field store read port of its own,
beside the order builder's. Each port's pipeline reads the entry and copy of
its request in P + 1, and the copy's four patch values are valid in the next
cycle only, as for the RAM wrappers. Every read port has its own copy of each
feed's field array, written in the same cycle as the order builder's copy, so
a read never meets a field write or another read on one array. The active
copy's fields are always in at the pick, because a head is ready only then.

.. list-table::
   :header-rows: 1

   * - Risk check
     - Dedup front
     - Meaning and timing
   * - ``o_fld_rd_valid``, ``o_fld_rd_entry``, ``o_fld_rd_copy``
     - ``i_risk_fld_rd_valid``, ``i_risk_fld_rd_entry``,
       ``i_risk_fld_rd_copy``
     - read of the port's field store copy, in P + 1
   * - ``i_fld_rd_data``
     - ``o_risk_fld_rd_data``
     - ``patches_t`` of the copy, in the cycle after the read

Order builder to risk check
---------------------------

``o_tpl_width`` of the order builder (``i_tpl_width`` of the risk check)
exports the width field of the four slots of every template's descriptor as
``slot_widths_t``, from registers. The registers are zero after reset and
take the widths of every descriptor write, the enable included, so they equal
the descriptor of every enabled template. A descriptor cannot be written
while its template is enabled or in use, so the widths are stable for every
order in its check.

Host interface to risk check
----------------------------

The risk window of the register map (0x04000 to 0x047FF) reaches the risk
check on a ``cfg_req_t`` request with the byte offset in the window, held
until the risk check pulses ``o_cfg_done`` with its ``cfg_rsp_t``, as the
template window does for the order builder. A write or command takes effect
in the done cycle, and the host interface sends the write response no
earlier than the next cycle. It applies byte strobes and refuses exposure
writes for installed sessions itself (:doc:`risk`).

.. list-table::
   :header-rows: 1

   * - Host interface
     - Risk check
     - Meaning and timing
   * - ``o_risk_cfg_valid``, ``o_risk_cfg_req``
     - ``i_cfg_valid``, ``i_cfg_req``
     - request held until done
   * - ``i_risk_cfg_done``, ``i_risk_cfg_rsp``
     - ``o_cfg_done``, ``o_cfg_rsp``
     - pulse in the cycle after the first cycle of the request, with read
       data or ``err``
   * - ``o_cfg.risk_kill``
     - ``i_kill_all``
     - ``CTRL.RISK_KILL``, registered on input
   * - ``i_risk_stat``
     - ``o_stat``
     - ``risk_stat_e`` pulses of each port's verdicts, in P + 7
   * - ``i_risk_stat_reject``
     - ``o_stat_reject``
     - one pulse per rejected check of each session, in P + 7

``CTRL.RISK_EN`` goes to the scheduler as ``o_cfg.risk_en`` and not to the
risk check. The host interface adds the pulses of both ports to one counter
in the same cycle.

Dedup front to exact table
--------------------------

Lookups and inserts use ``valid``/``ready``, each carrying the ID, the entry
and the current generation tag sampled when the operation entered the dedup
pipeline. An insert whose commit is accepted in the cycle of a swap carries
the new tag. A response pulse returns the entry index. An insert response means
the write has landed, so a lookup issued after it sees the ID. Lookups are
answered in order, and so are inserts. ``i_scrub_valid`` with a tag starts
the scrub of every entry and overflow mark carrying that tag. ``o_scrub_busy``
is high from the accepted request until the scrub is done. Live tags are the
current one and the one before it, modulo 4.

Scheduler to the transmit path
------------------------------

Each port's MAC arbitrates four classes. A class head is offered by its owner
and, once valid, stays valid and unchanged until granted:

.. list-table::
   :header-rows: 1

   * - Class
     - Owner
     - Offer
   * - new segment
     - scheduler
     - ``o_tx_req_valid``, ``tx_req_t`` (order or host segment)
   * - retransmit
     - retransmit manager
     - ``o_rtx_req_valid``, ``rtx_req_t``
   * - pure ACK
     - TCP transmit
     - ``o_ack_req_valid``
   * - raw host frame
     - host interface
     - ``o_raw_tx_valid`` and length

``o_grant_valid`` with the class is a pulse in a cycle in which that class is
offered. Every unit that serves the frame samples the offer in that cycle:
the order builder (new segments), TCP transmit (header for the new,
retransmit and ACK classes), the retransmit manager (new segments, to copy
their payload) and the host interface (raw frames). The MAC grants the next
frame while the current one is on the wire, so at most two granted frames per
port are outstanding. ``o_tx_start`` pulses in the cycle a frame's start
character is driven. Every granted frame ends with exactly one
``o_tx_done_valid`` pulse, in grant order, carrying the class, ``aborted``
and, for a frame that never started, ``cancelled``.

The header stream (TCP transmit) and the payload streams (order builder,
retransmit manager, host interface) are ``valid``/``ready`` beats of 4 bytes,
the first byte in lane 0 and ``keep`` on the last beat. The header is 54
bytes, or 58 with a VLAN tag, so its last beat carries two bytes, and the MAC
shifts the payload to follow it. A raw host frame is one stream from the
destination address to the end of the payload, without FCS. The MAC starts a
frame with a header on its grant alone and takes header beat 0 two cycles
after the grant. The first payload beat is due 13 beats later (14 with a tag).
A raw frame starts once its first beat is valid. From then on both sources
deliver one beat a cycle. A source that runs dry makes the MAC abort the frame
with ``ABORT_UNDERRUN`` and count ``TST_UNDERRUN``, and an assertion flags it.

``o_wire_vrd`` gives the verdict of the oldest granted new segment that has
not ended. A host segment is always known and good. The MAC never sends the
FCS of a new segment whose verdict is not known and good. If the verdict is
known bad before the start character, the frame is cancelled and its streams
are drained. If it turns bad during the frame, or is still unknown when the
FCS is due, the frame is aborted with ``ABORT_VERDICT`` or ``ABORT_LATE``.
The ``risk`` bit marks a frame whose risk check failed. The MAC treats a set
``risk`` bit as a bad verdict whatever ``known`` and ``good`` say, and the
frame is cancelled or aborted in the same way with ``ABORT_RISK`` in place of
``ABORT_VERDICT``.

TCP transmit drives ``o_void`` per port with the same timing. It is set when
the oldest granted frame with a header that has not ended is a pure ACK or
a retransmit that is no longer due. That is a pure ACK that found no session
due at its grant, or a frame of a session halted by the retry limit, RST or
SYN or released by a removal. The MAC cancels such a frame before its start
character, as it cancels a new segment with a bad verdict, and ignores the
bit once the frame has started.

The scheduler exports ``o_tpl_held``, a registered bit per template that is
set while the active copy of a trigger on a session queue or on the wire
names the template. The order builder treats a held template as in use.

The order builder answers every granted new segment with ``o_psum_valid``
and the 16-bit one's-complement sum of the payload, in grant order, no more
than 8 cycles after the grant. For a host segment it is the sum that the host
interface staged. TCP transmit needs the sum for the checksum in header beat
12.

Retransmit buffer
-----------------

The retransmit manager copies the payload beats of each new segment as the
MAC takes them, allocating 64-byte blocks. The first block holds a
``SEG_DESC_BYTES`` descriptor. A segment of ``len`` payload bytes needs
ceil((len + 16) / 64) blocks. The blocks are reserved at the grant, so
``o_free_blocks`` and ``o_sess_blocks`` (registered, one cycle after the
grant) already count them. A committed segment is linked to its session,
an aborted or cancelled one gives its blocks back, and ``wnd_upd_t`` with
``una_moved`` frees every segment that ends at or below ``snd_una``.

Timers, halts and the drain of closing sessions
-----------------------------------------------

The retransmit manager owns the timer wheel, the retry counts and the
duplicate-ACK counts. The other units learn of its decisions through these
signals.

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``o_wnd_blocked``
     - scheduler to retransmit manager
     - registered bit per session, set when the session is active and the
       segment at the head of its queue meets every issue condition but the
       window
   * - ``o_unoffered``
     - scheduler to retransmit manager
     - registered bit per session, set from the cycle after a pick to the
       first cycle of that frame's offer, which with ``SPEC_EN`` clear
       covers the risk check in flight. The retransmit manager completes
       no removal and starts no handoff of a marked session.
   * - ``o_probe_valid``, ``o_probe``
     - retransmit manager to TCP transmit
     - persist expiry pulse with the session. TCP transmit offers a probe in
       the pure-ACK class, sequence ``snd_una - 1``, no payload, flag ACK.
   * - ``o_halt_valid``, ``o_halt``
     - retransmit manager to scheduler, TCP transmit and TCP receive
     - the retry limit was reached. The scheduler handles it as a close
       (outcome ``OUT_CLOSING``), TCP receive drops the session's segments
       and TCP transmit starts nothing new for it beyond a frame already
       granted. The retransmit manager
       reports ``SEV_RTO_HALT`` itself.
   * - ``o_release_valid``, ``o_release``
     - retransmit manager to TCP transmit, TCP receive and scheduler
     - a removal has completed and every block of the session is back in
       the ring. The units uninstall the session in this cycle, and the
       retransmit manager reports ``SEV_REMOVED``.
   * - ``o_hoff_valid``, ``i_hoff_ready``, ``o_hoff``
     - retransmit manager to host interface
     - unacknowledged payload of a removed session that can no longer be
       delivered (halted, or at its retry limit), one segment after the
       other in sequence order as ``hoff_beat_t`` beats, ``beat.last`` on a
       segment's last beat. The host interface frames each segment as one
       ``REC_UNACKED`` record and never drops it. A segment's blocks return
       to the ring after its last beat is taken.
   * - ``o_hoff_idle`` of the host interface
     - host interface to retransmit manager
     - every ``REC_UNACKED`` record taken from ``o_hoff`` has been framed on
       the host receive stream. The retransmit manager completes the removal
       of a handed-off session only while it is high.
   * - ``o_sess_evt_valid`` and ``i_sess_evt_ready`` of TCP receive
     - TCP receive to retransmit manager
     - the retransmit manager takes an ``SEV_RST`` or ``SEV_SYN`` event in
       the cycle the host interface accepts it (``i_rx_evt``) and treats the
       session as halted from then on.
   * - ``o_sess_evt_valid``, ``i_sess_evt_ready``, ``o_sess_evt``
     - TCP transmit to host interface
     - ``SEV_WND_BACK`` events, session event source ``SEV_SRC_TCP_TX``.
       The host interface takes ``NUM_SEV_SOURCES`` event sources.

A remove stops the session's issues at once. Its units keep it installed,
and ACK processing and retransmission go on, until the retransmit manager
pulses ``o_release_valid``. That happens once ``snd_una`` equals ``snd_nxt``
and no frame of the session is on the wire, or, for a halted session, once
its last unacknowledged segment has been handed to the host. A FIN keeps the
session's segments until they are acknowledged, and a remove after it drains
as above.

TCP transmit and receive
------------------------

TCP transmit applies commits, ACK events, installs and releases in one event
pipeline. A commit of a new segment and an ACK event for the same session in
the same cycle are applied commit first. A rollback, whatever the abort
reason of its frame, changes nothing in TCP transmit's send state. Every change of
``snd_una``, ``snd_wnd`` or ``snd_nxt`` is announced with one
``o_wnd_upd_valid`` pulse carrying the new values (``snd_wnd`` already
scaled). The scheduler keeps its usable window from these pulses and its own
issues.

TCP receive sends one ACK event per good segment of an installed session
(``valid``/``ready``), exports ``rcv_nxt`` and the advertised window per
session, and pulses ``o_ack_force_valid`` when a segment must be answered at
once (out of order, duplicate, or a sequence outside the window). In-order
payload goes to the host interface behind a descriptor on the first beat.
TCP receive checks ``i_pay_space`` (free words of the payload FIFO) before it
moves ``rcv_nxt``. Only TCP receive writes that FIFO, so the space cannot
shrink between the check and the write.

Host interface
--------------

The host interface owns every register and exports plain settings as
``cfg_t`` and the group table as ``group_t`` entries. ``o_sess_cmd_valid``
pulses with a ``sess_cmd_t``, and every unit that keeps session fields
applies it in the same cycle. ``o_cycle`` counts clock cycles from reset and
``o_ns_time`` is the nanosecond counter. Template bytes, descriptors and
template commands reach the order builder on a ``cfg_req_t`` request that is
held until ``o_cfg_done`` pulses with the response. The builder's address
map is given below.

.. list-table::
   :header-rows: 1

   * - Address (bytes)
     - Content
   * - ``0x0000`` to ``0x7ffc``
     - template bytes, template ``t`` byte ``b`` at ``t * 256 + b``, four
       bytes a word, byte ``b`` in bits 7:0 when ``b`` mod 4 is 0
   * - ``0x8000 + t * 16``
     - length in bits 8:0 (1 to 256)
   * - ``0x8004 + t * 16``
     - slots 0 and 1: offset in bits 7:0 and 23:16, width in bits 11:8 and
       27:24 (1 to 8), enable in bits 15 and 31
   * - ``0x8008 + t * 16``
     - slots 2 and 3, same layout
   * - ``0x800c + t * 16``
     - write bit 0 = 1 to enable, 0 to disable. Read bit 0 enabled, bit 1
       in use, bits 31:16 base sum.

A write of template bytes or of a descriptor of an enabled or in-use template
is refused with ``err``. An enable is refused with ``err`` when the template
is already enabled or in use, when its length is 0 or above 256, or when its
slot layout is out of range (an enabled slot with a width of 0 or above 8,
offset plus width above the length, two enabled slots overlapping, or enabled
slots that are not slots 0 to n - 1). The base sum and the default-byte sum
of every slot are computed at enable.

Statistics are pulse vectors, one bit per counter, indexed by the enums in
the package. The host interface owns the counters.
