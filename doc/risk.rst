Pre-trade risk check
====================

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
behaves as without it.

Checked values
--------------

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
------------------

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
--------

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
-------------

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
--------------------

Retransmissions, pure ACKs, host payload segments and raw frames are never
checked. The verdict of an order is known seven cycles after its pick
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

.. list-table:: Added codes
   :header-rows: 1
   :widths: 26 16 8 50

   * - Name
     - Enum
     - Code
     - Meaning
   * - ``OUT_RISK``
     - ``outcome_e``
     - 11
     - the order failed the risk check
   * - ``ABORT_RISK``
     - ``abort_reason_e``
     - 4
     - the order's frame was aborted because it failed the risk check

A rejected copy stays at the head of its session's queue and is not offered
again. When its trigger verdict turns good, the trigger is retired with
``OUT_RISK``, its ID is recorded like that of any trigger retired for a
reason of its own, and a later copy of the ID is a duplicate. When its
verdict turns bad, it is handled as any bad copy: the other copy, if present,
takes over and is checked at its own pick, on its own values and session,
and otherwise the entry is freed. ``OUT_RISK`` comes after
``OUT_TPL_DISABLED`` and before ``OUT_STALE`` in the order of retire
outcomes, so a closing or removed session still retires a rejected trigger
with its own outcome.

The reason is reported in bits 14:12 of the ``INFO`` word of the full trigger
report for ``OUT_RISK`` and of the abort report for ``ABORT_RISK``. These
bits are zero in every other report.

A reject is void when the order's frame, or with ``CTRL.SPEC_EN`` clear its
check, is marked failed behind an earlier frame of its session that rolls
back (an earlier order that passed and is then cancelled as late for its
deadline, for example), at any time from its pick until it returns to its
queue. The check of such an order
saw the amounts of the frame that rolled back. The order returns to its queue
behind that frame with no outcome, and it is checked again at its next pick.
A void reject is counted in the statistics like any other.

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

Statistics
----------

Every counter is 32 bits, read only, zero after reset, and wraps, like the
other statistics counters.

.. list-table:: Risk counters (``risk_stat_e``)
   :header-rows: 1
   :widths: 8 26 66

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

The index of each reason's counter is the reason code, and the checks that
passed are ``PST_CHECKS`` less the sum of the seven reason counters. Each
session also has a reject counter that counts every reject of its orders.

Registers
---------

The registers below use free space of the existing address map. Their
addresses are proposed and are fixed when the unit joins the design. A
register of the risk window is read and written as a whole word by the unit,
and byte strobes are applied by the host interface as for the template
window. A write to ``RISK_CMD`` with a strobe clear answers SLVERR.

.. list-table:: Proposed addresses
   :header-rows: 1
   :widths: 30 70

   * - Addresses
     - Content
   * - 0x00010, bits 6 and 7
     - ``CTRL.RISK_EN`` and ``CTRL.RISK_KILL``, reset value 0
   * - 0x00A80 to 0x00A9F
     - risk counters, ``risk_stat_e``
   * - 0x00B00 to 0x00BFF
     - session reject counters, session ``s`` at 0xB00 + 4 × ``s``
   * - 0x04000 to 0x04057
     - risk command, kill bits and staging registers
   * - 0x04400 to 0x047FF
     - exposure readback, session ``s`` at 0x4400 + 16 × ``s``

.. list-table:: Risk window (proposed)
   :header-rows: 1
   :widths: 10 24 8 58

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

Every register of the window resets to zero. An offset of the window that
the table does not list reads as zero and ignores writes without an error,
and so do offsets above 0x7FF on the config bus. The bits of ``RISK_CMD``
outside its fields are ignored, and a read returns the accepted word as
written. The operations of ``RISK_CMD`` are these.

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
when a session operation has an index at or above the session count (bit 6
set at 64 sessions), when an adjust names counter 3,
when a descriptor commit finds class 3 staged, or when an exposure write
names a session that is installed or being removed. Risk commands do not set
``STATUS.CMD_BUSY`` and are accepted from the first cycle after reset.

The gsk_risk unit
-----------------

``gsk_risk`` makes the check of both order ports and owns the descriptors,
the limits, the kill bits and the exposure counters. It has one check
pipeline per port, so orders picked on both ports in the same cycle each get
their verdict on time, and one path per port and one for the host that update
the exposure. It takes no notice of session state. Types and widths are in
``rtl/risk/gsk_risk_pkg.sv``.

Storage
~~~~~~~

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
~~~~~~~~

The scheduler requests a check in the pick cycle P. Each port's pipeline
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

On an idle port the order is offered at P + 1 and its start character is on
the pins three cycles later, at P + 4, so the first FCS byte of a 64-byte
order leaves at P + 21. With the abort latency of 4 the verdict must be known
by P + 17. The design rule is a verdict at P + 15 at the latest, which keeps
two cycles in hand. At P + 7 the verdict leaves ten, so the head's
speculation test, which covers the copy's promised verdict cycle, needs no
term for the check, and templates of 1 to 9 payload bytes, which are padded
to 64 bytes, are covered with and without a VLAN tag.

The field store read has a latency of one cycle and its data is valid only
in the cycle after the read, as for the RAM wrappers. The active copy's
fields are always in at the pick, because a head is ready only then.

.. _risk-visibility:

Visibility
~~~~~~~~~~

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
~~~~~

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
     - pulse in the pick cycle P of an order picked while ``CTRL.RISK_EN``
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
~~~~~~~~~~~~~~

Each port's update path applies that port's grow in the verdict cycle and its
shrink in the cycle after the transfer, which never fall in the same cycle
because of ``o_shrink_ready``. The shrink is registered on input, because
the counter read, the subtraction and the write back do not fit in the part
of the cycle left after the input delay. The host path applies an adjust or
an exposure write in the done cycle. A session's frames all leave on one
port, so the two port paths never meet on one session. When the host path and
a port path meet on one counter, the update is the one given under Exposure,
and when an exposure write meets a port path on one session, the written
values take the place of the counters in that update.

Assertions
~~~~~~~~~~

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
