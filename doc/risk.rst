Risk check unit
===============

``gsk_risk`` makes the check of both order ports and owns the descriptors,
the limits, the kill bits and the exposure counters. It has one check
pipeline per port, so orders picked on both ports in the same cycle each get
their verdict on time, and one path per port and one for the host that update
the exposure. It takes no notice of session state. Types and widths are in
``rtl/risk/gsk_risk_pkg.sv``.

The check seen by software and on the wire, with its registers and counters,
is specified in :doc:`interface`, section "Risk check".

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - State
     - Shape
     - Storage
   * - limits, one copy per port
     - 64 x 224 each (``risk_limits_t``)
     - ``gsk_ram_1r1w``, 4 x fakeregfile_64x64 each
   * - limits committed, per session
     - 64 x 1
     - flops, reset to zero
   * - price band, one copy per port
     - 128 x 64 each (``risk_band_t``)
     - ``gsk_ram_1r1w``, 1 x fakeregfile_128x64 each
   * - class and slots, per template
     - 128 x 6 (``risk_sel_t``)
     - flops, reset to exempt
   * - kill bits
     - 64 x 1
     - flops, reset to zero
   * - exposure
     - 64 x 32, 64 x 32 and 64 x 64 (``risk_exposure_t``)
     - flops, reset to zero
   * - staging registers
     - ``risk_stage_t``
     - flops, reset to zero

Each port's pipeline reads its own copy of the limits and the band, and a
commit writes both copies in the same cycle, so the read ports never meet.
A limit row that has not been committed since reset is read as zero through
its committed bit, because the RAM holds no reset value. The band is read only
for a buy or sell template, and such a class is only set by a commit that
also writes the band.

.. _risk-pipeline:

Pipeline
--------

The scheduler requests a check in cycle P, the cycle after its pick, from a
register loaded at the pick, because a unit output must leave a register
early in the cycle. With ``CTRL.SPEC_EN`` set the order is offered to its
port in the same cycle. Each port's pipeline
takes one request a cycle and gives the verdict in cycle P + 7
(``RISK_VRD_CYCLES``).

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Cycle
     - Stage
     - Work
   * - P
     - request
     - ``i_chk_valid`` and ``i_chk`` are registered on input
   * - P + 1
     - read
     - reads the field store at the entry and copy, the port's limit copy at
       the session and band copy at the template. Registers the session's
       kill bit, committed bit and three counters, the registered
       ``i_kill_all``, and the template's class, slots and the two slot
       widths from ``i_tpl_width``.
   * - P + 2
     - extract
     - takes the patch values, the limit row and the band as they arrive,
       selects the quantity and price slot values, keeps their low ``width``
       bytes, flags a slot at or above the patch count and a value above 32
       bits, and registers quantity, price, flags, limits and band
   * - P + 3
     - multiply 1
     - forms the four 16 x 16 partial products of quantity and price. In
       parallel it compares the price with the band and the quantity with
       the order quantity limit, and subtracts the side's counter and the
       open notional from their limits, keeping the borrow as an
       over-limit flag.
   * - P + 4
     - multiply 2
     - adds the two middle partial products (33 bits). Compares the
       quantity with the side's remaining room.
   * - P + 5
     - multiply 3
     - adds the middle sum, shifted by 16, to the outer products and
       registers the 64-bit notional
   * - P + 6
     - compare
     - compares the notional with the order notional limit and with the
       remaining open notional, picks the first reason and loads the
       verdict register
   * - P + 7
     - verdict
     - ``o_vrd_valid``, ``o_vrd`` and the statistic pulses. A pass grows
       the counters in this cycle.

A 16 x 16 multiply takes about 1.5 ns and a 32-bit add about 1.1 ns at the
slow corner against the 3.2 ns cycle, so the multiply is spread over three
stages and no stage chains two adds or an add and a wide compare. The open
checks compare the order's amount with the room left (limit less counter),
which is formed while the multiply runs. A counter above its limit
(the borrow) fails its open check whatever the amount.

On an idle port with ``CTRL.SPEC_EN`` set the order is offered in P, and its
start character is on the pins three cycles later, at P + 3, so the first
FCS byte of a 64-byte order leaves at P + 20. With the abort latency of 4
the verdict must be known by P + 16, which is the pick + 17. The design rule
is a verdict at the pick + 15 (P + 14) at the latest, which keeps
two cycles in hand. At P + 7 the verdict leaves nine, so the head's
speculation test, which covers the copy's promised verdict cycle, needs no
term for the check, and templates of 1 to 9 payload bytes, which are padded
to 64 bytes, are covered with and without a VLAN tag.

The field store read has a latency of one cycle and its data is valid only
in the cycle after the read, as for the RAM wrappers. The active copy's
fields are always in at the pick, because a head is ready only then.

.. _risk-visibility:

Visibility
----------

A change made in cycle X is seen by every check picked in X or later, and by
no check picked before X. The change cycle X of each source is this.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Change
     - Cycle X
   * - limit or descriptor commit, exposure write, adjust, kill write
     - the cycle in which ``o_cfg_done`` answers the request
   * - ``i_kill_all``
     - the cycle in which the input has its new value
   * - grow of a passing check picked in P0
     - P0 + 7
   * - shrink
     - the cycle after the one in which ``i_shrink_valid`` and
       ``o_shrink_ready`` are both high

An adjust and a check that meet on one session are ordered by this rule, so
an adjust in the pick cycle itself is seen by the check. For an adjust in
cycle A and a check picked in cycle P the outcome is as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Adjust cycle
     - Check
     - Counter after P + 7
   * - A <= P
     - compares with the adjusted counter
     - adjusted, then grown if the check passes
   * - P + 1 <= A <= P + 6
     - compares with the counter before the adjust
     - adjusted, then grown if the check passes
   * - A = P + 7
     - compares with the counter before the adjust
     - adjusted and grown in P + 7, the adjust first
   * - A >= P + 8
     - compares with the counter before the adjust
     - grown, then adjusted

A check that does not see an adjust may reject an order that would pass
after it, and never passes one that would be rejected. Only reductions can
reach a counter between the read at P + 1 and the grow, because the
session has no other check in flight and exposure writes name sessions that
are not installed.

Ports
-----

Every port is synchronous to ``i_clk``, and the unit is reset by
``i_rst_n``. Arrays indexed by port have index 0 for order port 0. Every
output is registered. While ``i_rst_n`` is low the unit takes no request, and
``o_shrink_ready``, ``o_cfg_done`` and every valid output are low. A check
or config request in the first cycle after reset is taken, and
``o_shrink_ready`` rises in the second cycle after reset.

.. list-table:: Clock and reset
   :header-rows: 1
   :widths: 20 8 20 52

   * - Name
     - Dir
     - Type
     - Meaning
   * - ``i_clk``
     - in
     - logic
     - clock, 312.5 MHz
   * - ``i_rst_n``
     - in
     - logic
     - synchronous reset, active low

.. list-table:: Scheduler
   :header-rows: 1
   :widths: 20 8 24 48

   * - Name
     - Dir
     - Type
     - Meaning and timing
   * - ``i_chk_valid``
     - in
     - ``[NUM_PORTS]`` logic
     - pulse in cycle P, the cycle after the pick, of an order picked while ``CTRL.RISK_EN``
       is set, for every template class
   * - ``i_chk``
     - in
     - ``[NUM_PORTS]`` ``risk_req_t``
     - session, entry, copy (the feed of the active copy), template and
       patch count of the picked order, valid with ``i_chk_valid``
   * - ``o_vrd_valid``
     - out
     - ``[NUM_PORTS]`` logic
     - pulse in P + 7 for every request, in request order
   * - ``o_vrd``
     - out
     - ``[NUM_PORTS]`` ``risk_vrd_t``
     - session and entry of the request, ``pass``, ``reason``, ``added``,
       side (``sell``), quantity and notional, valid with ``o_vrd_valid``
   * - ``i_shrink_valid``
     - in
     - ``[NUM_PORTS]`` logic
     - a frame of the port with ``added`` set has rolled back
   * - ``o_shrink_ready``
     - out
     - ``[NUM_PORTS]`` logic
     - low in every cycle in which the port's ``o_vrd_valid`` is high or
       will be high in the next cycle, and during reset
   * - ``i_shrink``
     - in
     - ``[NUM_PORTS]`` ``risk_shrink_t``
     - session, side, quantity and notional from the frame's issue slot
       record

``o_vrd.pass`` is set for a pass and for an exempt template, and
``reason`` is ``RISK_NONE`` then. ``added`` is set for a pass of a buy or
sell template, and the quantity and notional are zero when it is clear.
``sell`` is set for every verdict of a sell template. The
scheduler latches ``added``, the side, the session and the amounts in the
frame's issue slot record. For every frame whose record has ``added`` set and
that rolls back (aborted, cancelled, or marked failed), it offers exactly one
shrink with the record's values, no earlier than the cycle after the
verdict, and holds it until it is taken. The end of a frame (its rollback
and the return of its node to the queue) waits until the frame's verdict
has been given, so a copy that turns bad early never ends a frame whose
check is still in flight. The shrink of a takeover's failed frame carries
the session and amounts of the copy that was checked. The scheduler does not
pick a session while a shrink of that session is waiting, and it picks the
next order of a session no earlier than the cycle of the previous order's
verdict, so a session has at most one check in flight.

With ``CTRL.SPEC_EN`` clear the scheduler offers a checked order in the cycle
after a passing verdict, and a port does not pick while its own check is in
flight. A rejected verdict of an order that has been marked failed since its
pick is void, and the scheduler returns the order to its queue as a failed
frame without an outcome. Any other reject keeps the copy at its queue head
until its trigger verdict decides between ``OUT_RISK`` and a takeover, and
the scheduler keeps the reason for the retire.

.. list-table:: Order builder
   :header-rows: 1
   :widths: 20 8 24 48

   * - Name
     - Dir
     - Type
     - Meaning and timing
   * - ``i_tpl_width``
     - in
     - ``[NUM_TEMPLATES]`` ``slot_widths_t``
     - exported state, the width field of each slot as it stands in the
       template's descriptor. It cannot change while the template is
       enabled or in use, so it is stable for every order in its check.

.. list-table:: Dedup front field store
   :header-rows: 1
   :widths: 20 8 24 48

   * - Name
     - Dir
     - Type
     - Meaning and timing
   * - ``o_fld_rd_valid``
     - out
     - ``[NUM_PORTS]`` logic
     - read of the port's field-store read port, in P + 1
   * - ``o_fld_rd_entry``
     - out
     - ``[NUM_PORTS]`` ``entry_t``
     - entry of the request
   * - ``o_fld_rd_copy``
     - out
     - ``[NUM_PORTS]`` logic
     - feed of the copy whose fields are read
   * - ``i_fld_rd_data``
     - in
     - ``[NUM_PORTS]`` ``patches_t``
     - the copy's four patch values, in the cycle after the read only

The dedup front gives each order port a read port of its own, beside the
order builder's, each free of conflicts with the field writes and with the
other reads.

.. list-table:: Host interface
   :header-rows: 1
   :widths: 20 8 24 48

   * - Name
     - Dir
     - Type
     - Meaning and timing
   * - ``i_cfg_valid``
     - in
     - logic
     - request on the config bus, held until ``o_cfg_done``
   * - ``i_cfg_req``
     - in
     - ``cfg_req_t``
     - write, byte offset in the risk window (0x000 to 0x7FF) and data
   * - ``o_cfg_done``
     - out
     - logic
     - pulse in the cycle after the first cycle of a request. A write or
       command takes effect in this cycle.
   * - ``o_cfg_rsp``
     - out
     - ``cfg_rsp_t``
     - ``err`` for a refused command or a write to a read-only word, read
       data as the state stands at the start of the done cycle
   * - ``i_kill_all``
     - in
     - logic
     - ``CTRL.RISK_KILL``, registered on input
   * - ``o_stat``
     - out
     - ``[NUM_PORTS][PST_COUNT]`` logic
     - statistic pulses of each port's verdict, in P + 7
   * - ``o_stat_reject``
     - out
     - ``[NUM_SESSIONS]`` logic
     - pulse for each rejected check of the session, in P + 7

A new request can be presented from the cycle after ``o_cfg_done``. The host
interface answers DECERR for addresses outside the map itself, refuses an
exposure write for a session that it holds installed or under removal, and
sends the write response no earlier than the cycle after ``o_cfg_done``. It
drives ``i_kill_all`` with the new value of ``CTRL.RISK_KILL`` no later than
the cycle of the write response, and adds the two ports' pulses of one
counter in the same cycle.

``CTRL.RISK_EN`` goes to the scheduler, which samples it at the pick and
requests checks only while it is set, so the unit has no enable of its own.

Exposure paths
--------------

Each port's update path applies that port's grow in the verdict cycle and its
shrink in the cycle after the transfer, which never fall in the same cycle
because of ``o_shrink_ready``. The shrink is registered on input, because
the counter read, the subtraction and the write back do not fit in the part
of the cycle left after the input delay. The host path applies an adjust or
an exposure write in the done cycle. A session's frames all leave on one
port, so the two port paths never meet on one session. When the host path and
a port path meet on one counter, the update is the one given in
:doc:`interface`, section "Risk check", under "Exposure",
and when an exposure write meets a port path on one session, the written
values take the place of the counters in that update.

Assertions
----------

The assertions at the end of the unit check these invariants.

* No request names a session with a check in flight (from its pick to six
  cycles later), and the two ports never request one session in one cycle.
* Every request gets exactly one verdict, seven cycles later, on its port.
* ``pass`` holds exactly when ``reason`` is ``RISK_NONE``. ``added`` implies
  ``pass`` and a buy or sell template, and the amounts are zero without it.
* A grow never takes a counter above the limit its check read.
* A counter is above its current limit only after a limit cut. A flag per
  counter is set by a commit or an exposure write that leaves the counter
  above its limit, and by a grow whose check read a higher limit than the
  current one, and it is cleared whenever the counter is within its limit.
  A counter above its limit must have its flag set.
* A shrink equals the session and amounts of one of the last four verdicts
  with ``added`` of its port that has not been shrunk yet, so no shrink is
  larger than what was added for its frame. A port holds at most three
  frames with a record (the offer and two granted frames).
* No shrink is taken in a cycle with a verdict on its port or in the cycle
  before one, and the two port paths never update one session in one cycle.
* No exposure write names a session with a check in flight.
* ``o_cfg_done`` pulses once per request, and no request starts before the
  previous one is done.
* Every shrink handshake holds its data from its first valid cycle until it
  is taken.

The unit testbench also binds the reference of the exposure proof to the
unit. It checks every counter against the update rule of :doc:`interface`,
and every grow against the limits in force at its check's read
(:doc:`formal`, section "Exposure proof").
