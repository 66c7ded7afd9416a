MAC transmit
============

``gsk_mac_tx`` drives one order port. It grants the next frame among four
classes, assembles the frame from the header stream of TCP transmit and the
payload stream of the frame's class, and encodes it on XGMII with the
preamble, padding, FCS and the inter-frame gap. There is one instance per
port (parameter ``PORT``).

.. list-table::
   :header-rows: 1
   :widths: 36 10 54

   * - Port
     - Direction
     - Meaning
   * - ``i_quantum``, ``i_vlan_en``
     - in
     - quantum of each class and the port's VLAN setting
   * - ``i_new_valid``, ``i_new_len``
     - in
     - new-segment offer of the scheduler
   * - ``i_rtx_valid``, ``i_rtx_len``
     - in
     - retransmit offer of the retransmit manager
   * - ``i_ack_valid``
     - in
     - pure-ACK offer of TCP transmit
   * - ``i_raw_valid``, ``i_raw_len``
     - in
     - raw frame offer of the host interface
   * - ``o_grant_valid``, ``o_grant``
     - out
     - grant pulse with the class
   * - ``i_hdr_valid``, ``o_hdr_ready``, ``i_hdr``
     - in
     - header beats of TCP transmit
   * - ``i_new_pay_valid``, ``o_new_pay_ready``, ``i_new_pay``
     - in
     - payload beats of the order builder
   * - ``i_rtx_pay_valid``, ``o_rtx_pay_ready``, ``i_rtx_pay``
     - in
     - payload beats of the retransmit manager
   * - ``i_raw_pay_valid``, ``o_raw_pay_ready``, ``i_raw_pay``
     - in
     - raw frame beats of the host interface
   * - ``i_wire_vrd``
     - in
     - verdict of the oldest granted new segment
   * - ``i_void``
     - in
     - the oldest granted pure ACK or retransmit must not leave
   * - ``o_tx_start``
     - out
     - pulse in the cycle of the start character
   * - ``o_tx_commit``
     - out
     - high in the preamble cycle, the cycle before the start character
   * - ``o_tx_done_valid``, ``o_tx_done``
     - out
     - one frame end per granted frame, in grant order
   * - ``o_txd``, ``o_txc``
     - out
     - XGMII transmit data and control
   * - ``o_stat``, ``o_stat_bytes``
     - out
     - counter pulses and frame bytes per cycle

Arbitration
-----------

The classes are served by deficit round robin in ``tx_class_e`` order. All
four classes are tried in the same cycle, starting at the class that the
round-robin pointer rests on, and the first one whose credit covers its
frame is picked. A class that is passed over with a frame waiting keeps the
quantum of that visit, and a class with nothing waiting loses its deficit.
The pick is combinational in the offer cycle and ``o_grant_valid`` is its
register, so a grant follows an offer on an idle port by one cycle whatever
class the pointer rests on.

The frame length that a class pays is ``max(60, header + len)`` plus the FCS,
where the header is 54 bytes (58 with a tag) for the new, retransmit and ACK
classes and 0 for raw frames. For each class the arbiter holds in registers
the credit that the class will have at its next visit, that credit less the
header and that credit less 60. The fit test therefore compares the length
input with a register. These three values are formed a cycle ahead for every
outcome of the pick (granted, passed over with a frame, passed over empty and
not reached), and the pick only selects one of them, so no adder lies between
the round-robin pointer and the deficit registers. ``i_quantum`` and
``i_vlan_en`` are registered in the arbiter and apply to frames granted from
the next cycle on. The assertions ``credit_follows_deficit`` and
``differences_follow_credit`` check the precomputed values against the
deficit, the pointer and the registered settings in every cycle.

At most two granted frames are held: the one on the wire and the next. The
next frame is granted while the current one is on the wire, and its record
is written in the grant cycle from the offer, which its owner holds unchanged
in that cycle.

Frame start
-----------

A frame with a header starts on its grant alone. The start word is decided in
the grant cycle, held in the encoder's word register in the next cycle, and
driven on TXD in the cycle after that. On an idle port the start character is
therefore on TXD three cycles after the offer. A raw frame has no header to
cover the latency of the host interface, so it starts once its first beat is
valid. Back-to-back frames start at the end of the gap.

.. list-table:: Deadlines of the sources, counted from the grant cycle
   :header-rows: 1
   :widths: 50 25 25

   * - Beat
     - Untagged
     - Tagged
   * - header beat 0 (taken while the start character is on TXD)
     - 2
     - 2
   * - payload beat 0
     - 15
     - 16
   * - every later beat of either stream
     - one cycle after the previous one
     - one cycle after the previous one

Verdict, cancel and abort
-------------------------

``i_wire_vrd`` follows grants and done pulses by one cycle, so for a frame
granted on an idle port it becomes the frame's own verdict in the cycle after
the start decision. In that cycle the start word is still in the encoder. A
verdict that is known bad then, or earlier, cancels the frame. The start word
is replaced by idle, ``o_tx_start`` does not pulse, and both streams are
drained. Nothing of the frame reaches TXD. A verdict that turns bad later, or
that is not known good when the FCS is due, aborts the frame with the error
word, the complemented FCS and a terminate, as the interface specification
describes. The deficit idle count moves only when a frame actually follows
at the shortest gap, so a cancelled start leaves it unchanged.

``o_tx_commit`` is high in the cycle in which the start word waits in the
encoder. The verdict of that cycle is the last that can cancel the frame, so
a verdict that turns bad from then on finds the start character on TXD. The
scheduler therefore marks no frame late in that cycle. The assertion
``start_after_commit`` ties every start pulse to a commit in the cycle
before, and ``committed_order_stopped_by_its_verdict`` requires that an
order aborted for its verdict carries a bad verdict reason or the risk bit,
never the good reason of a late or poisoned frame.

The ``risk`` bit of ``i_wire_vrd`` marks an order whose risk check failed.
It counts as a bad verdict whatever ``known`` and ``good`` say, so the frame
is cancelled or aborted exactly as above, and its done carries
``ABORT_RISK`` in place of ``ABORT_VERDICT``. The assertions
``risk_aborts_in_body`` and ``risk_cancels_before_start`` check the reason,
and ``fcs_only_when_good`` covers the risk bit as well.

``i_void`` from TCP transmit follows grants and done pulses the same way and
marks the oldest granted frame with a header as one that must not leave. It
applies to pure ACKs and retransmits only, and only at the start. A void frame
is cancelled like a new segment whose verdict is bad at that point. Nothing
reaches TXD, its header and payload streams are drained, and it ends with
``cancelled``. A void that rises once the start character has left is ignored
and the frame is sent whole. The assertion ``void_never_on_pins`` checks that
a void frame in the preamble cycle gives no start pulse.

Underrun
--------

Once a frame has started, its header and payload sources must each deliver
one beat a cycle. A missing beat aborts the frame with ``ABORT_UNDERRUN`` and
counts ``TST_UNDERRUN``. An order that underruns is rolled back like any
other aborted order and reported with ``REC_ABORT``. The assertion
``no_underrun`` flags every underrun, because a correct neighbour never
causes one. The underrun test turns that assertion off with ``$assertoff``.
Verilator applies assertion control to every scope, so its build turns off
the assert directives alone with ``$assertcontrol`` and keeps counting cover
points. Every assertion of that build is then off for the rest of the test,
which is the starved frame and the one behind it.

Statistics
----------

``o_stat`` carries one pulse per transmit counter, aligned with the pins, so
a done pulse and its counters fall in the cycle of the terminate. Frame bytes
are counted separately, because up to four leave in one cycle.
``o_stat_bytes`` gives the number of frame bytes (0 to 4) driven on TXD in
each cycle, from the destination address to the FCS. The complemented FCS of
an aborted frame is counted, and the error word and control characters are
not. ``TST_BYTES`` adds this count, and the ``TST_BYTES`` bit of ``o_stat``
stays zero.

Verification
------------

The testbench ``dv/unit/mac_tx/tb_gsk_mac_tx.sv`` drives the four class
offers and the three streams and decodes TXD with a reference CRC. Every
frame's bytes, FCS, abort word and done pulse are checked. The header source
presents beat 0 at the latest two cycles after the grant. The checks include
the following:

- grant one cycle and start character three cycles after an offer on an idle
  port for the new, retransmit and ACK classes, with header beat 0 taken in
  the start cycle,
- a verdict that is bad at the grant of a frame on an idle port cancels it
  with nothing on TXD,
- an order with the risk bit set from its grant cancelled and one whose risk
  bit rises during the frame aborted, both with ``ABORT_RISK``, with the
  copy's verdict bad, unknown and good beside the bit, and random traffic in
  which half of the bad verdicts of new segments are risk rejects,
- an order whose verdict stays unknown until the cycle in which the word with
  its first FCS byte is formed and then turns bad, or gets the risk bit in
  each of the three forms, aborted with ``ABORT_VERDICT`` or ``ABORT_RISK``,
  for frames of 60, 61, 64 and 100 bytes,
- a void pure ACK on an idle port, and a void retransmit granted behind a
  1,400-byte frame, cancelled with nothing on TXD, and a pure ACK and a
  retransmit whose void rises after their start sent whole,
- 60 back-to-back minimum frames 21 cycles apart, and 24 maximum frames at
  line rate with a mean gap of 12 bytes,
- 40 back-to-back retransmissions, then 60 retransmissions beside 60 new
  segments with quanta of 3,000 and 1,500, each run with every gap between
  9 and 15 bytes, a mean gap within 3 bytes of 12, exactly the cycles that the
  bytes need, and shares within 0.05 of the quanta while both classes wait,
- class shares with all four classes waiting, random classes, verdicts and
  void frames, and a reset in mid-traffic,
- ``TST_FRAMES`` equal to the started frames, ``TST_ABORTS`` to the aborted
  ones, the sum of ``o_stat_bytes`` to the data bytes decoded from TXD and
  ``TST_UNDERRUN`` zero,
- with ``+underrun``, a payload source that stalls for 6 cycles inside a
  frame, which must abort with ``ABORT_UNDERRUN`` and count once.

.. list-table::
   :header-rows: 1

   * - Test
     - Run
   * - ``mac_tx_unit``, ``mac_tx_unit_seed2``
     - simulator, default seed and seed 2
   * - ``mac_tx_unit_vl``
     - the same under Verilator
   * - ``mac_tx_underrun``, ``mac_tx_underrun_vl``
     - with ``+underrun``, simulator and Verilator
