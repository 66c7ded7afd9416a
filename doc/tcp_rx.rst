TCP receive
===========

``gsk_tcp_rx`` handles every frame that arrives on the two order ports. Each
port has a front end that delineates the frame, checks it and stores it in a
receive buffer. One session stage, shared by both ports, matches each stored
segment against the session table, decides what happens to it and keeps
``rcv_nxt``. A reader per port then copies the frame out of its buffer as
session payload, as a raw frame, or not at all.

Front end and receive buffer
----------------------------

The front end checks the FCS, the frame length (64 to 1,522 bytes), the
destination MAC address (``LOCAL_MAC`` or broadcast), the VLAN tag against
the port setting, the IPv4 header checksum and the TCP checksum. Every frame
that passes is written whole into the port buffer, a 1R1W RAM of 1,024 words
of 32 bits, and a descriptor with the frame's position, 4-tuple, sequence,
acknowledgment, flags, window and payload offset is pushed into a 16-entry
FIFO. A frame that fails a check is dropped by winding the write pointer back
to its start, so it costs no buffer space after its end.

Space is checked once, at the start character. The frame is refused and
counted (``RST_BUF_FULL``) when the buffer holds more than 642 words, which
would leave less than one maximum frame of room, or when all 16 descriptors
are in use. A refused frame is dropped up to its end. Words are returned to
the buffer only when the reader has finished the frame that holds them, and
frames leave each buffer in arrival order.

Session stage
-------------

The session stage takes one descriptor at a time, alternating between the
ports when both wait, and only from a port whose reader can accept another
action. It takes at least six cycles per frame:

.. list-table::
   :header-rows: 1

   * - Step
     - Work
   * - pick
     - takes the descriptor
   * - match
     - compares the 4-tuple and port with all 64 sessions in parallel
   * - select
     - takes the lowest matching session and reads its ``rcv_nxt``, window
       and state
   * - compare
     - sequence differences against ``rcv_nxt``, the RST window, and the
       acknowledgment against ``snd_nxt``
   * - decide
     - applies the drop rules below and chooses the reader action
   * - act
     - presents the ACK event, the session event and the reader action, each
       accepted once, and writes ``rcv_nxt``

At line rate two minimum frames arrive every 21 cycles, so the stage has
room to spare. A session command, halt or release that arrives during the
match, select, compare or decide steps restarts the frame at the match step,
so a decision is never made on a stale table entry.

Session table
-------------

Fields that are compared or exported for all 64 sessions at once are kept in
flip-flops. The others are read for the selected session only, in the select
step with the address of the matching session.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Field
     - Bits
     - Storage and reason
   * - installed, port, local port, remote address, remote port
     - 4,224
     - flip-flops, compared with every segment for all sessions in the
       match step
   * - ``rcv_nxt``
     - 2,048
     - flip-flops without a reset, exported as ``o_rcv_nxt``, which TCP
       transmit compares with its last ACK for every session in each cycle
   * - receive window
     - 1,024
     - flip-flops, exported as ``o_rcv_wnd`` and read by both header
       pipelines of TCP transmit in the same cycle
   * - halted
     - 64
     - flip-flops, set by a decision and by ``i_halt_valid`` and cleared by
       an install, which can fall in the same cycle for different sessions
   * - shadow of ``snd_nxt``
     - 2,048
     - flip-flops in ``gsk_tcp_rx_snd_table``, with one write port for
       installs and one for updates
   * - receive window scale
     - 256
     - 64 x 4 RAM behind ``gsk_ram_1r1w``, written at install

The host reads ``rcv_nxt`` as ``R_RCV_NXT``, and a reset must leave that word
as it was until the session is installed again. The array therefore has no
reset, and it is written only while ``i_rst_n`` is high. The reset clears the
installed bits, so a stale ``rcv_nxt`` is never matched by a segment and never
reaches a decision. TCP transmit takes an ACK as due only for an installed
session. A session never installed since power-up reads undefined.

An install and an update of another session in the same cycle are both
written in that cycle, each through its own port, so installs, removes and
updates can meet in any mix without an update waiting or being lost. The
read of the select step returns the value after the writes of its own
cycle.

Halt and release
----------------

``i_halt_valid`` marks a session halted. From the next cycle its segments
are dropped without an ACK event, as after a SYN or RST. A remove command does
not uninstall the session. The session keeps receiving, so ACK processing
goes on while its data drains, and it is uninstalled by
``i_release_valid`` once the retransmit manager has finished the removal.
Frames for it then go to the host as raw frames. An install clears the
halted mark.

Drop rules
----------

The decision follows the order in which RFC 9293 processes a segment. The
first matching row applies.

.. list-table::
   :header-rows: 1
   :widths: 36 40 24

   * - Segment
     - Outcome
     - Counter
   * - no installed session matches, or not addressed to ``LOCAL_IP``
     - forwarded raw to the host
     - ``RST_UNKNOWN``
   * - not TCP
     - forwarded raw to the host
     - ``RST_NOT_TCP``
   * - session halted by an earlier SYN or RST, or by ``i_halt_valid``
     - dropped
     - none
   * - RST with its sequence in [``rcv_nxt``, ``rcv_nxt`` + window)
     - session halted, ``SEV_RST`` event and close
     - ``RST_RST``
   * - any other RST
     - dropped
     - none
   * - SYN
     - session halted, ``SEV_SYN`` event and close
     - ``RST_SYN``
   * - no ACK flag
     - dropped
     - none
   * - acknowledgment above ``snd_nxt``
     - ACK event sent, payload and FIN dropped, ``rcv_nxt`` stays
     - ``RST_ACK_AHEAD``
   * - payload at ``rcv_nxt`` (after trimming) with room in the payload FIFO
     - ACK event, payload to the host, ``rcv_nxt`` advances
     - ``RST_IN_ORDER``, ``RST_TRIMMED`` when trimmed
   * - payload at ``rcv_nxt`` without room
     - ACK event, payload refused, forced ACK
     - ``RST_NO_ROOM``
   * - FIN at ``rcv_nxt`` (after any payload)
     - ``rcv_nxt`` advances by one, ``SEV_FIN`` event and close
     - ``RST_FIN``
   * - payload or FIN not at ``rcv_nxt``
     - ACK event, dropped, forced ACK
     - ``RST_OUT_OF_ORDER``

Every good segment with ACK and without SYN or RST on a session that is not
halted produces one ACK event, whatever happens to its payload. A segment whose
acknowledgment is above ``snd_nxt`` gets no forced ACK, because TCP transmit
answers its ACK event with an ACK of its own. Note that RST and SYN are
handled before the acknowledgment is looked at, so a RST in the window halts
the session even when it acknowledges data not yet sent.

Payload room is checked against ``i_pay_space`` less the words already
promised to records that are still being written. A record needs its
payload words plus two header words.

Shadow of ``snd_nxt``
---------------------

The unit keeps its own copy of ``snd_nxt`` for each session. An install sets
it from the session's ``snd_nxt`` field, and every ``i_wnd_upd_valid`` pulse
overwrites it with the announced value. When an install and an update of the
same session arrive in the same cycle the install wins, because that update
was produced before TCP transmit applied the install. The compare uses the
value of the compare step, with an update in that cycle forwarded, so an
update counts for a segment when it is presented at least two cycles before
the segment's ACK event is first presented. The comparison is modulo 2^32
(``seq_lt``), and an acknowledgment equal to ``snd_nxt`` is accepted.

Outputs and timing
------------------

Cycles are counted from the cycle in which the terminate character of the
frame is on ``i_rxd`` (or the start character where noted), with the session
stage idle and no backpressure.

.. list-table::
   :header-rows: 1
   :widths: 50 15 35

   * - Output
     - Cycles
     - Notes
   * - ``RST_FRAMES``, ``RST_INIT_DROP``, ``RST_BUF_FULL``
     - 4
     - from the start character
   * - ``RST_FCS_ERR``, ``RST_IP_CSUM_ERR``, ``RST_TCP_CSUM_ERR``,
       ``RST_NOT_OURS``
     - 3
     -
   * - ``o_ack_evt_valid``, ``o_sess_evt_valid``, ``o_ack_force_valid``,
       ``o_sess_close_valid`` and the session-stage counters
     - 9
     - forced ACK and close pulse for one cycle
   * - ``o_rcv_nxt``
     - 10
     -
   * - first payload beat (``o_pay_first``)
     - 14 or 15
     - depends on the payload alignment in the buffer
   * - first raw beat
     - 13 or 14
     - raw frames have no backpressure

``o_stat`` pulses one bit per counted event, from a register in the cycle
after the event. A frame that is refused at its start is counted as
``RST_FRAMES`` and ``RST_BUF_FULL`` in the same cycle.
The payload records of the two ports are interleaved whole, never beat by
beat, and each record carries its descriptor on the first beat.

Requirements on the neighbours
------------------------------

- Only this unit writes the payload FIFO, so ``i_pay_space`` can only grow
  between the room check and the write.
- TCP transmit announces every change of ``snd_nxt`` on ``i_wnd_upd``.
- ``i_init_done`` stays low until the reset sweep has finished. Frames that
  start before it are dropped and counted (``RST_INIT_DROP``).

Verification
------------

The testbench ``dv/unit/tcp_rx/tb_gsk_tcp_rx.sv`` drives both ports at the
XGMII level and checks every output against a transaction-level model of the
drop rules. It runs in-order, trimmed, out-of-order and duplicate segments,
TCP options, raw and foreign frames, bad FCS and checksums, FIN, SYN and RST
inside and outside the window, a full payload FIFO, remove, release and
reinstall, a halted session, an update of one session in the install cycle of
another, VLAN tags, and a stalled host that fills the receive buffer.
Acknowledgments are checked equal to ``snd_nxt``, above it and around the
sequence wrap, with an update in the install cycle, and with an update swept
across the compare step. Random traffic runs with backpressure on every
handshake and with ``snd_nxt`` updates inside a band that leaves the model's
decisions unchanged, and a reset falls in mid-traffic. A reset after a
drain, with session 0 opened at ``rcv_nxt`` 0x12345678 just before it, must
leave ``o_rcv_nxt`` of every session that was installed as the model holds it,
in the first cycle after the reset, before ``i_init_done`` and after a segment
on the old 4-tuple of session 1, which goes raw. At the end every counter must
have counted at least once.

The ``snd_nxt`` table test (``+storm``) presents an update on a random
session in every cycle while installs of random sessions follow one another
one to three cycles apart, 200 installs in each of four rounds. After each
round every session's ``snd_nxt`` is read back through two acknowledgments,
one equal to the value the testbench last wrote and one above it, and the
ACK-ahead count is checked after each session. The reset check above then
runs with all 64 sessions installed.

.. list-table::
   :header-rows: 1

   * - Test
     - Run
   * - ``tcp_rx_unit``
     - directed cases, line rate and 600 random frames, simulator, seed 1
   * - ``tcp_rx_unit_vl``
     - the same under Verilator, seed 2
   * - ``tcp_rx_unit_macros``
     - the same with the macro models, seed 5
   * - ``tcp_rx_random``
     - 3,000 random frames, simulator, seed 3
   * - ``tcp_rx_random_vl``
     - the same under Verilator, seed 4
   * - ``tcp_rx_snd_table``
     - ``snd_nxt`` table test, simulator, seed 6
   * - ``tcp_rx_snd_table_vl``
     - the same under Verilator, seed 7

Formal proof
------------

``formal/tcp_rx_table/tcp_rx_table.sby`` proves that the ``snd_nxt`` table
loses no update. Its harness, ``gsk_tcp_rx_table_check``, drives
``gsk_tcp_rx_snd_table`` with 2 sessions and 32-bit values from free inputs,
so installs, updates and reads of either session arrive in any mix and in any
cycle after reset. It keeps its own copy of the last value written to each
session, an install taking precedence over an update of the same session in
the same cycle, and asserts that every read of a written session returns that
value. This is the property of the assertion ``update_never_lost`` in the
table module, which runs in every simulation of TCP receive.

The proof is unbounded, with the ``abc pdr`` engine, and its result is given
in :doc:`formal`.
