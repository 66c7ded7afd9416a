TCP transmit
============

``gsk_tcp_tx`` owns the send state of the 64 sessions and writes the
Ethernet, IPv4 and TCP header of every frame that the two order ports send
for a session. One event pipeline applies every change to the send state.
Each port has its own header pipeline, and one ACK unit decides which
sessions need a pure ACK.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``gsk_tcp_tx``
     - one header pipeline per port, the ACK unit, the pure-ACK count
   * - ``gsk_tcp_tx_event``
     - event pipeline s0 to s2: state RAM and forwarding, ACK and commit
       rules, installs and removes, per-session flip-flops, base sums
   * - ``gsk_tcp_tx_select``
     - install and release queues, the held ACK event and commits, the
       choice of one event a cycle, ``o_ack_evt_ready``
   * - ``gsk_tcp_tx_announce``
     - s3, window announcement and duplicate-ACK pulse, window event queue,
       ``snd_una`` copy, readback copy and host readback
   * - ``gsk_tcp_tx_hdr``
     - header pipeline of one port
   * - ``gsk_tcp_tx_ack``
     - ACK-due state, ``ack_sent``, wire sequence, probe and stop flags,
       pure-ACK pick per port
   * - ``gsk_tcp_tx_pkg``
     - unit-local types, comparator trees and prefix adders

``gsk_tcp_tx_select`` and ``gsk_tcp_tx_announce`` are instantiated in
``gsk_tcp_tx_event``.

Session state
-------------

.. list-table::
   :header-rows: 1

   * - State
     - Storage
     - Written by
   * - ``snd_una``, right edge (``snd_una + snd_wnd``), ``snd_wl1``,
       ``snd_wl2``
     - 64 x 128 1R1W RAM
     - event pipeline
   * - ``snd_una``, ``snd_wnd``, ``snd_wl1``, ``snd_wl2``, ``snd_nxt`` for
       readback
     - 64 x 160 1R1W RAM
     - event pipeline, for an installed session
   * - ``snd_nxt``, ``snd_una`` copy, installed, port, window scale, 4-tuple,
       right edge moved back
     - flip-flops
     - event pipeline
   * - IP and TCP base sums
     - flip-flops
     - event pipeline, at install
   * - ``ack_sent``
     - flip-flops
     - header pipelines, at the grant and at a failed frame end
   * - wire acknowledgment (of the last frame that ended whole)
     - flip-flops
     - header pipelines, at a good frame end
   * - wire sequence (``snd_nxt`` past the new segments granted on the port)
     - flip-flops
     - header pipelines, at the grant and on a rollback
   * - forced-ACK flag, pure-ACK flag, stopped, probe pending
     - flip-flops
     - ACK unit

A reset keeps the readback copy and ``ack_sent``, which the host reads as
``R_SND_UNA`` to ``R_ACK_SENT``, as they were until the session is installed
again. Neither has a reset or a flag of its own, and a session never installed
since power-up reads undefined. Only ``INSTALLED`` is cleared. The copy is
written only for an installed session, and an ACK is due only for an
installed one, so a stale ``ack_sent`` or ``rcv_nxt`` never leads to a frame.

The IP base sum contains the version, DF, TTL, protocol and both addresses,
and the TCP base sum contains the pseudo-header addresses, the protocol and
both ports. Both fold in the port's local IP address and the TTL at install,
so ``LOCAL_IP`` of a port and ``IP_TTL`` must not change while a session of
that port is installed.

Event pipeline
--------------

The pipeline takes one event a cycle and has four stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - s0
     - selects the event, reads the state RAM, scales the window of an ACK
       event by the session's window scale
   * - s1
     - compares the acknowledgment, sequence and right edge with the state
       as the older events leave it, and decides whether the window is taken
       and whether the right edge moves back
   * - s2
     - writes the state RAM and the flip-flops, and decides the outputs
   * - s3
     - forms ``snd_wnd`` from the registered new state, writes the readback
       copy and the ``snd_una`` copy, and registers the window announcement
       and the duplicate-ACK pulse

Events that meet in one cycle are applied in this order: commits first
(port 0, then port 1), then the ACK event, then an install, then a release.
A commit that arrives while an ACK event is already waiting is applied after
that ACK, because the ACK is older. While an install or a release waits, no
new ACK event is accepted, so commits alone can delay them. A remove command
changes nothing here. The session stays installed, and its ACK events and
acknowledgments go on until the retransmit manager pulses
``i_release_valid``, which uninstalls it.

The event in s1 sees the state written by the event in s2 in the same cycle
and by the event that left s2 in the cycle before, through two forwarding
paths. Their selects are registered as the events move up a stage, and the
state of the event ahead is forwarded whether or not it changed. Sequence
compares in s1 are built as comparator trees and sums as prefix adders,
because synthesis builds a ripple chain from a plain subtraction. The state
RAM holds the right edge instead of ``snd_wnd``, so no sum is needed
between the forwarding mux and the compares. The new state of s2 is formed
without looking at the s2 valid bit, which only enables the writes, and
``snd_wnd`` is formed in s3 from registers, so neither the valid bit nor
the forwarding logic reaches the window announcement. The port addresses
and the TTL are registered on entry, because they come from host registers
and the base sums of an install take most of a cycle.

An ACK event is processed as RFC 9293 describes. The rules that decide the
outputs are these.

.. list-table::
   :header-rows: 1

   * - Condition
     - Result
   * - acknowledgment below ``snd_una``
     - ignored, ``CST_ACK_OLD``
   * - acknowledgment above ``snd_nxt``
     - no state change, the session's forced-ACK flag is set,
       ``CST_ACK_AHEAD``
   * - acknowledgment in [``snd_una``, ``snd_nxt``]
     - ``snd_una`` moves, and the window is taken under the
       ``snd_wl1``/``snd_wl2`` rule
   * - window passes the ``snd_wl1``/``snd_wl2`` rule with the sequence
       number and acknowledgment equal to ``snd_wl1`` and ``snd_wl2`` and a
       right edge below the current one
     - window not taken, nothing counted (an older update that a newer one
       overtook)
   * - ``snd_una`` moves and the window is not taken
     - the right edge stays, so ``snd_wnd`` shrinks by the advance (to zero
       if the edge is behind the new ``snd_una``)
   * - no data, no SYN or FIN, acknowledgment equal to ``snd_una``, window
       unchanged, data outstanding
     - ``o_dupack_valid``, and ``snd_una`` and ``snd_wnd`` stay
   * - window taken with its right edge below the current one
     - the window is taken, ``CST_WND_BACK`` and a ``SEV_WND_BACK`` event

The right edge therefore moves back only when the peer sends a newer update
with a smaller window, which is a real shrink. Every change of ``snd_una``,
``snd_wnd`` or ``snd_nxt`` gives one ``o_wnd_upd_valid`` pulse with the new
values.

Every state that s2 writes (install, ACK event or commit) keeps
``snd_una <= snd_nxt`` and ``snd_una <= snd_una + snd_wnd``, modulo 2^32.
It also keeps ``snd_nxt <= snd_una + snd_wnd`` until the peer moves the right
edge back. From then until the session is installed again, ``snd_nxt`` may
lie beyond the right edge, because segments issued under the older edge
still commit, but it never passes the highest right edge that the session
has held since its install. A commit moves only ``snd_nxt``, to the end of
its segment, and only commits and installs move ``snd_nxt``. A rollback
never reaches the pipeline, so an aborted segment leaves the send state as
it was. The assertions ``send_una_not_above_nxt``,
``send_window_not_negative``, ``send_nxt_within_window``,
``edge_held_until_shrink``, ``commit_moves_only_snd_nxt`` and
``snd_nxt_moves_only_by_commit`` check these rules in every simulation.

A ``SEV_WND_BACK`` event carries the session, the segment's sequence number
and its acknowledgment. It waits in an 8-entry queue and an output register
behind it for ``i_sess_evt_ready``. An ACK event is accepted only while the
queue holds 4 entries or fewer, which leaves room for every ACK event already
in the pipeline, so no event is lost and TCP receive is held back instead.
The terms of ``o_ack_evt_ready`` are registered, a waiting ACK event held
behind an older commit and the room of the queue, both formed from the next
state, so the ready leaves the unit through one gate.

Header pipeline
---------------

At the grant of a new segment, a retransmit or a pure ACK, the header
pipeline of the port stores the class, the session and, for the first two,
the sequence number and length from the offer. In the next cycle it reads the
session's ``rcv_nxt``, receive window and ``ack_sent``, and for a pure ACK
the wire sequence, or ``snd_una`` for a probe. The acknowledgment and window
in the header are therefore the values of the cycle after the grant.
``ack_sent`` takes the new acknowledgment at the end of that cycle. A
retransmit takes its sequence number, length and payload sum from
``rtx_req_t`` and gets the same fresh header as a new segment, so a resend
carries the acknowledgment and window of the moment it is sent.

Two stages then add the checksum terms: the TCP base sum plus length,
sequence, acknowledgment, flags and window, and the IP base sum plus the
total length. The header leaves as 14 beats of 4 bytes (15 with a VLAN tag).
The TCP checksum is finished in the beat that carries it, with the payload
sum from the order builder for a new segment or from the request for a
retransmit.

The MAC starts a frame on its grant. Beat 0 is valid on ``o_hdr_valid`` two
cycles after the grant, or one cycle after the last beat of the header ahead
of it is taken if that is later. Every later beat is valid in the cycle
after the one before is taken, as long as the payload sum arrives within 8
cycles of the grant. Resends that are granted back to back therefore follow
each other with no gap.

A pure ACK carries flags ACK only, no payload, and the sequence number
``snd_nxt`` advanced past any new segment of the session already granted on
the port. A persist probe is a pure ACK with the sequence number
``snd_una - 1``. A new segment or a retransmit carries ACK and PSH.

At the end of a frame, a new segment that was sent whole is passed to the
event pipeline as a commit, and any frame sent whole sets the session's wire
acknowledgment to the one it carried. A frame that ended aborted or
cancelled sets ``ack_sent`` back to the wire acknowledgment, unless a younger
frame of the session has been granted. A pure ACK is then due only if
``rcv_nxt`` has moved past what the peer last received whole. An aborted or
cancelled new segment also moves the wire sequence back to its start, unless
a younger new segment of the session has been granted.

Void frames
-----------

A pure ACK, a persist probe or a retransmit that is no longer due when the
MAC grants it must not leave. The offer cannot be taken back, because the
MAC picks one cycle ahead of the grant, so the header pipeline marks the
granted frame void and the MAC cancels it before its start character, as it
cancels an order whose verdict is bad. A frame is void when it is a pure ACK
that found no session due at its grant (see below), or a pure ACK or
retransmit of a session that is stopped. A session is stopped from the cycle
of ``i_halt_valid``, ``i_rx_halt_valid`` (RST or SYN) or ``i_release_valid``
until it is installed again. New segments are never void.

``o_void`` is registered. It describes the oldest frame of the port that has
been granted and has not ended, as the frame ends and grants of the cycle
before leave it, so it follows grants and frame ends by one cycle as
``o_wire_vrd`` of the scheduler does. The MAC reads it in the cycle after a
start decision, so a frame whose session stops in cycle ``n`` has its start
character on the pins no later than cycle ``n + 1``. A void frame still
takes its header beats, and the MAC drains them with the payload of a void
retransmit. It ends cancelled, which sets ``ack_sent`` back like any other
failed frame.

ACK-due rules
-------------

A session is due for a pure ACK when it is installed and not stopped, and
either its pure-ACK flag is set or all of these hold:

- ``ack_sent`` differs from ``rcv_nxt``, its forced-ACK flag is set, or a
  probe is pending,
- no new segment of the session is offered on its port,
- no frame of the session is being granted or has been granted and not yet
  ended.

A data segment that is offered or on its way carries the acknowledgment, so
the pure ACK waits for it. If ``rcv_nxt`` moves after such a frame was
granted, the session is due again once the frame ends. The forced-ACK flag
is set by an ACK event above ``snd_nxt`` and by ``i_ack_force_valid``. It is
cleared by a frame that ends good and carries the current ``rcv_nxt``, or by
an install, so a forced pure ACK whose own frame fails is sent again.

An ACK event above ``snd_nxt`` and ``i_ack_force_valid`` also set the
pure-ACK flag, because both must be answered by a pure ACK even when a data
segment of the session carries the same acknowledgment. The flag is cleared
only by the grant of a pure ACK to the session that is not void, by a stop
and by an install. A session with the flag set is due while a frame of it is on the wire, and
the pick still passes it over while a new segment of it is offered, so the
pure ACK follows that segment.

``i_probe_valid`` sets the probe flag of a session that is not stopped. The
flag is cleared when a pure ACK that is not void or a new segment of the
session is granted, by a stop and by an install.

Each port registers its due vector with the stops and the pure-ACK grant of
the current cycle taken out, and picks among it round robin. A pick whose
session has a data segment offered in the current cycle is passed over. The
port raises ``o_ack_req_valid`` and keeps it up until it is granted. The
picked session is kept while it is still due, and it is replaced by another
due session when it no longer is.

Because the offer cannot be withdrawn, the session is chosen again at the
grant. The picked session gets the pure ACK if it is still due. Otherwise
the arbiter's current choice among the port's due sessions gets it, so a
pure ACK whose session was served by a data segment granted ahead of it goes
to another session. When no session of the port is due, the frame is void.
``CST_PURE_ACK`` counts the grants that are not void.

Latencies
---------

Cycles are counted from the cycle of the input event. An event that waits
behind others in the event pipeline is delayed by one cycle for each.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - ACK event accepted
     - ``o_stat``
     - 4
   * - ACK event accepted
     - ``o_wnd_upd_valid``, ``o_dupack_valid``
     - 5
   * - new segment ended good (``i_tx_done_valid``)
     - ``o_wnd_upd_valid`` of the commit
     - 5
   * - ``i_sess_cmd_valid`` of an install
     - state installed
     - 4
   * - ``i_sess_cmd_valid`` of an install
     - ``o_wnd_upd_valid`` of the install, readback copy written
     - 5
   * - ``i_release_valid``
     - session uninstalled
     - 4
   * - ACK event with a shrink accepted
     - ``o_sess_evt_valid``, with an empty queue
     - 5
   * - ``i_probe_valid``
     - ``o_ack_req_valid``, on a port with no offer up
     - 3
   * - ``i_halt_valid``, ``i_rx_halt_valid``, ``i_release_valid``
     - the session is no longer chosen at a grant
     - 1
   * - the same
     - ``o_void`` for a granted pure ACK or retransmit of the session
     - 1
   * - ``i_rd_valid``
     - ``o_rd_state``
     - 1
   * - grant
     - first header beat on ``o_hdr_valid``
     - 2
   * - session becomes due
     - ``o_ack_req_valid``, on a port with no offer up
     - 2
   * - ACK event above ``snd_nxt`` accepted
     - forced-ACK flag set
     - 5

Requirements on the neighbours
------------------------------

- The MAC grants a class only in a cycle in which it is offered, and a new
  segment's offer (``i_tx_req_valid`` and ``i_tx_req``) is stable until
  granted.
- The payload sum of every granted new segment arrives in grant order,
  within 8 cycles of the grant.
- A frame never ends in the cycle after its grant.
- The retransmit manager pulses ``i_release_valid`` once per remove, after
  the last new segment and retransmit of the session have ended.
- ``i_rx_halt_valid`` pulses in the cycle in which the host interface takes
  the session's RST or SYN event.
- The MAC reads ``o_void`` when it decides to start a pure ACK or a
  retransmit and in the cycle after, and cancels the frame when it is set.
- Two frames of one port that end good are at least 4 cycles apart, which
  every frame of minimum size ensures.
- A session is installed on the port that carries its segments.

Verification
------------

The testbench ``dv/unit/tcp_tx/gsk_tcp_tx_tb.sv`` keeps a reference model of
each session's send state, ``ack_sent``, wire acknowledgment, forced-ACK, stop
and probe flags and window events, and builds every expected header byte
independently. It acts as the MAC for the void bit. In the first cycle in
which a frame is the oldest one of its port that has not ended, ``o_void``
must equal the model's verdict, and a void frame is ended cancelled. A pure
ACK that is not void must carry an acknowledgment other than the session's
``ack_sent``, unless it answers a forced ACK, an ACK above ``snd_nxt`` or a
probe. It drives both ports with new segments that are offered for a random
number of cycles before the grant, retransmits, pure ACKs, probes, raw frames,
aborts, cancellations, header stalls, session event stalls, ACK events of
every kind, peer data and forced ACKs. It resets in mid-traffic and reads back
every session, and there only ``INSTALLED`` is checked in the first cycle
after the reset. A reset after a drain, with session 0 opened at
``snd_una = snd_nxt`` = 0x1000 just before it, must leave every word of every
session as the model holds it. While no session is installed, ``rcv_nxt`` of
every session then moves and no ACK may be offered. It checks the cycle of
every header beat, with beat 0 two cycles after the grant or one after the
header ahead, and each later beat one cycle after the one before is taken.

The directed cases include commit and rollback, aborts and cancellations with
nothing new to acknowledge (no pure ACK), with peer data during the frame or
ahead of its grant (one pure ACK), two failed frames in a row, old, duplicate,
data-bearing, in-range and too-high ACK events, a reordered old segment, a
right edge moved back, window scale 14, sequence wrap, and these:

- three resends granted back to back with the acknowledgment moving between
  them,
- probes at ``snd_una`` 0 and after ``snd_una`` has wrapped, a resend across
  the wrap, and a probe replaced by a segment granted while it waits,
- a pure ACK offered before its session is halted, which goes to another due
  session, and no pure ACK or probe for the halted session afterwards,
- a pure ACK offered before an RST halt or a release with no other session
  due, a retransmit granted behind a long frame before its session reaches
  the retry limit, and a retransmit granted in the cycle of the RST halt of
  its session, each void,
- a removed session that still takes an ACK event and sends a pure ACK, and
  none after its release,
- two updates with the same sequence and acknowledgment in reverse order
  (no shrink counted), an advance without a window update (edge kept), and a
  shrink followed by an advance past the edge,
- ten shrinks with the session event queue held, which holds back the ACK
  events and loses no event,
- peer data in the cycle a segment of the session is offered, peer data while
  a segment is on the wire, a pure ACK offered before a segment of its
  session that is granted ahead of it (given to another due session, and
  void when no other session is due), a forced ACK held through a long wait
  for its grant, a forced pure ACK that is aborted and must be sent again
  after a long wait, and an ACK above ``snd_nxt`` that arrives while a
  segment of its session is offered (one pure ACK after the segment).

.. list-table::
   :header-rows: 1

   * - Test
     - Run
   * - ``tcp_tx_seed1``, ``tcp_tx_seed2``
     - simulator, seeds 1 and 2
   * - ``tcp_tx_macros``
     - simulator with the macro models, seed 3
   * - ``tcp_tx_vl_seed1``, ``tcp_tx_vl_seed4``
     - Verilator, seeds 1 and 4

``dv/unit/tcp_tx/tests.txt`` holds the same five lines, so the unit can be
run alone with this command::

   python3 dv/scripts/run_tests.py --list dv/unit/tcp_tx/tests.txt

Formal proof
------------

``formal/tcp_tx_state/tcp_tx_state.sby`` checks the send state of the event
pipeline with 2 sessions and full 32-bit sequence numbers. Its harness,
``gsk_tcp_tx_state_check``, plays the host, the header pipelines and TCP
receive from free inputs:

- an install comes only for a session that is not installed, with
  ``snd_una <= snd_nxt <= snd_una + snd_wnd`` and a window scale of at most 14,
- a commit comes for an installed session, starts at the end of the
  session's previous commit, carries 1 to 2,047 bytes and ends at or below
  the highest right edge that the session has held since its install, which
  bounds every edge the scheduler can have seen, and commits of one port are
  at least 4 cycles apart,
- ACK events carry any sequence number, acknowledgment, window, length and
  flags, and are held until taken,
- a release comes for an installed session at least 4 cycles after the
  last commit on either port.

It asserts the rules given under the event pipeline on every state that s2
writes, as the assertions of the same names in ``gsk_tcp_tx_event`` do in
simulation: ``send_una_not_above_nxt``, ``send_window_not_negative``,
``send_nxt_within_window``, ``edge_held_until_shrink``,
``commit_moves_only_snd_nxt``, ``snd_nxt_moves_only_by_commit`` and
``commit_starts_at_snd_nxt``. A cover task shows that the bounded run
reaches a commit, an advance of ``snd_una``, a right edge moved back and a
``snd_nxt`` beyond the right edge.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Depth
   * - ``bmc``
     - ``abc bmc3``
     - 10 cycles from reset
   * - ``cover``
     - ``smtbmc bitwuzla``
     - 10 cycles from reset, the commit reached in cycle 8 and the other
       covers in cycle 6

The result of ``make formal`` is given in :doc:`formal`. The depth is
bounded because the solver time grows about threefold with each cycle. Ten
cycles take an install through the pipeline and then one commit, or several
ACK events, per session. Longer histories (several commits interleaved with
shrinks) are left to simulation. The proof has no unbounded task. A run
with ``abc pdr`` was stopped undecided after 5 minutes.
