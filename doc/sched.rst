Trigger scheduler
=================

``gsk_trigger_sched`` keeps one FIFO queue per session, decides when the head
of each queue may leave, and offers one new segment per port to the MAC. It
owns ``issue_nxt`` of every session, the token buckets, the entry caps and the
per-port issue slots. Its ports and their protocol are given in
:doc:`unit_interfaces`.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``gsk_sched_session``
     - session table: installed, closing, drain count, port, caps, deadline
   * - ``gsk_sched_entries``
     - entry counts behind the caps, backlog choice, deadlines and stale
       bits, template hold
   * - ``gsk_sched_queues``
     - head, second node, tail and length of 65 queues (64 sessions and
       the backlog), next pointers and linked bits of 72 nodes, takes from
       any place
   * - ``gsk_sched_head``
     - template facts and speculation test per entry, two template lookup
       ports, node summaries, head kind per session
   * - ``gsk_sched_window``
     - right edge, ``issue_nxt``, usable window and token credit per session
   * - ``gsk_sched_port``
     - offer register, two issue slots, start stamps, risk records, frame
       ends held for their risk verdict, sessions with an open or failed
       frame, ``o_wire_vrd``
   * - ``gsk_sched_risk``
     - risk check requests, sessions with a check in flight, sessions
       between a pick and its offer (``o_unoffered``), reject marks of the
       entries, shrink queues
   * - ``gsk_sched_action``
     - head-action arbiter, action register and its done event
   * - ``gsk_sched_hseg``
     - host-segment slots and their release on ``o_hseg_free``
   * - ``gsk_sched_append``
     - append choice among the enqueue, a takeover and a host segment, its
       queue decode, takeover pick and register, late marks
   * - ``gsk_sched_requeue``
     - returned frames registered after their end, requeue or drop of each
       node
   * - ``gsk_sched_ready``
     - session change events, failing and uncertain sessions, frames in
       flight, ready and action bits
   * - ``gsk_sched_pick``
     - round-robin pick of one port over its ready bits, the picked head,
       and that port's ``gsk_sched_port`` and done event
   * - ``gsk_sched_done``
     - ``o_commit_wait``, the two done FIFOs and the registered ``o_done``
   * - ``gsk_sched_done_fifo``
     - done events written in source order, one instance of eight for the
       ports' frame dones and one of four for the head actions' dones
   * - ``gsk_sched_stats``
     - statistics pulses, spread over later cycles
   * - ``gsk_trigger_sched``
     - queue pops, entries with a frame at a port, connections

Queues
------

Nodes 0 to 63 are the in-flight entries. Nodes 64 to 71 are the host-segment
slots, port 0 first, in slot order. One node is appended per cycle, with the
dedup front first, then a takeover, then a host segment, so
``o_hseg_ready`` is low in any cycle with ``i_enq_valid`` or a pending
takeover.

A queue holds the nodes that have not been issued. A pick pops the head, and
the node then lives in the port's offer register and issue slots until its
frame ends. A frame that is aborted or cancelled puts its node back at the
front of its queue, together with the frame of the same session issued behind
it, if there is one. The nodes are put back one cycle after the frame end,
from registers, so the frame end does not reach the queue update or the take.
That cycle counts as a change of the session, and the frames stay counted in
flight until then, so a removal in between finds them. The returned node is
evaluated again at the head, which covers the switch of the active copy within
its session and a dead entry. Pops come from the two picks and one head
action, always on different queues.

Every queue also holds the node behind its head in a register, which is
updated on each append, pop and return. A pop loads that register into the
head through its one-hot grant bit, so no next pointer is read after the
pick. The next pointer of the second node is read from registered indices
in the same cycle to refill the register. The link from an old tail to an
appended node is written one cycle after the append, and a read in that
cycle takes the node from the pending link instead. The queue of an
appended node is recorded one cycle late as well and read through the
pending write meanwhile.

Takeovers
---------

An entry whose active copy names another session than the queue it was
appended to is a takeover for that session, when the entry is linked in a
session queue or has a frame at a port. Backlog entries stay on the backlog.
In the cycle in which the status shows the new copy, the lowest such entry is
registered, and in the next cycle it is appended to the tail of its new
session's queue, or to the backlog when the new session is over a cap. The
take waits while ``i_enq_valid`` is high and while returned nodes are put back
on the old queue, and a head action that meets a ready take is dropped. The
take compares registers only, so a take can be carried out in the cycle in
which a frame of its old session ends. The take is carried out within five
cycles of the status change, which gives the window of the interface
specification. The assertion ``takeover_joins_soon`` checks that bound in
simulation, and ``formal/sched_take`` proves it (see :doc:`formal`).

A linked entry leaves its old queue in the same cycle from wherever it is.
From the head the take acts as a pop. Behind the head, the node ahead of it
is found by matching the next pointers of the linked nodes of that queue
(``o_linked`` and the pending link), and its next pointer is written past the
taken node. The second node register and the tail are updated when the taken
node was one of them. No pick pops the old queue while a take for it is
registered, so the old queue takes no other change in that cycle.

An entry with a frame at a port is taken as well, while the frame is still
offered, granted or on the wire. ``on_port_r`` marks every entry from its pick
to the end of its frame, and a node so marked waits at any head, so the new
session issues nothing behind it until the old frame has ended. When that
frame fails, its session's ``issue_nxt`` rolls back as usual, but only nodes
whose recorded queue is still that session go back to its front, so the taken
node stays where it is. The recorded queue is read in the cycle in which the
nodes are put back, because a take in the cycle of the frame end can move the
very node that returns. An entry between its frame end and the requeue still
counts as a takeover candidate. The take counts as an entry leaving the old
session for the entry caps, and a take from the head counts as a pop there.

A remove counts the entries then queued or in flight for the session, and the
session stays draining until each of them has left. A take of a linked entry
counts as one leaving. An entry taken with its frame still at a port stays
in flight for the old session, so it leaves when that frame commits or when
it comes back and is not put on the queue, whether the take came before the
remove or after it. An entry that joins the queue while the removal is in
progress is marked in ``late_r`` and not counted, and a remove clears the
marks of the entries in its queue. The assertion ``drain_within_session``
checks that the count never exceeds the queue length plus the frames in
flight. ``formal/sched_drain`` proves that the count always equals the
entries counted at the remove that have not yet left, and the unit tests
check the same with ``drain_is_exact`` (see :doc:`formal`).

Head evaluation
---------------

The enable of every entry's template is read from ``i_tpl_info`` and
registered in every cycle. The template length and slot count are looked up
on two shared lookup ports and kept with the template index they were taken
for. A busy entry needs a lookup when it has none since reset, when its
template differs from that index, or when its template has been enabled
since the lookup, because a template can be rewritten only while it is
disabled. In each cycle the ports serve the lowest and the highest entry
that needs one. The active copy and the verdict cycle are registered in
every cycle. While an entry needs a lookup, or its active copy or verdict
cycle differs from the registered one, it waits. Up to two changed entries
are served in the cycle of their change, and each further pair changed in
the same cycle waits one cycle more. Each node is then
reduced to a code that does not depend on its session, using the live entry
status, and the head of every session is classified from its node code and
the session state in the same cycle. An entry enqueued into an empty queue
is classified as that queue's head in the cycle of ``i_enq_valid``. The
first match in this order decides.

.. list-table::
   :header-rows: 1

   * - Head
     - Kind
   * - entry with a frame at a port
     - wait
   * - entry ``dead``
     - unlink, ``DONE_UNLINK``
   * - active copy's session differs from the queue (a takeover, see
       Takeovers)
     - wait
   * - ``exact_pend``, active verdict known bad, or template facts not yet
       registered
     - wait
   * - active verdict good and the session is retired
     - retire with the session outcome (below)
   * - active verdict good and the trigger is retired
     - retire with the trigger outcome (below)
   * - fields in, verdict good or speculation allowed, nothing to retire
     - send
   * - anything else
     - wait

Retire outcomes have this priority: ``OUT_MALFORMED`` (malformed, or a patch
count above the template's slots), ``OUT_REMOVED`` (entries queued or on the
wire at the remove, and heads reached while the removal is in progress),
``OUT_NO_SESSION``, ``OUT_CLOSING`` (after ``i_sess_close`` or ``i_halt``),
``OUT_TPL_DISABLED``, ``OUT_RISK`` (the active copy was rejected by its risk
check), ``OUT_STALE``. An entry of the backlog queue is always retired as
``OUT_BACKLOG``, because it was never queued for its session. A host segment whose
session is removed, closing or on another port is dropped and its slot is
released on ``o_hseg_free``.

The scheduler keeps the arrival cycle of every entry's active copy in a
register array (64 x 24 bits of flip-flops), loaded through the dedup front's
read port. An entry is named on ``o_arrival_entry`` in its first busy cycle,
and again whenever its active copy changes, and ``i_arrival`` is written one
cycle later. A new entry takes the port ahead of a changed copy. After a copy
change or a read the head treats the entry as waiting for two cycles, and
its stale bit is masked, until the bit has been computed from the new
arrival. A fresh entry is therefore never retired on the old copy's age, and
a stale one never offered.

The age of every entry, ``i_cycle`` less its arrival, is taken for the cycle
of the offer that a ready bit taken in the next cycle would make, and it is
compared with the entry's deadline in the same stage as it is formed. The
session's deadline is copied to the entry in the cycle after it is appended
to a session queue, including a takeover, and a deadline of zero turns the check
off. The entry's stale bit is cleared at the append and computed from the
copied deadline in the cycle in which it is copied, while the append still
holds the session's ready and action bits. An entry is
stale once that age passes its deadline, and the stale bit is read
by the head three cycles before the offer it can stop. An enqueue that goes
straight to its ready bit compares its age one cycle sooner, in its own
cycle. Its arrival is then on ``i_arrival``, because the entry was named one
cycle before ``i_enq_valid``, and a stale one is stopped at the pick. An
enqueue whose arrival is not yet known is stopped at the pick as well and is
offered from its head. An entry is never offered past its deadline, and one
offered exactly at it is sent. An order that is aborted returns to the head
and meets the stale bit again, so a trigger that turned stale on the wire or
during a takeover is retired.

An order can wait at its port after the offer, first for the grant and then
for the start, while the port sends other frames. The offer and every
granted frame count the cycles of that wait in which the entry's stale bit
is set, and at ``LATE_COUNT`` (18, the 16 cycles of ``LATE_WAIT_CYCLES``
plus the two by which the bit leads) the frame is late. A late frame keeps
its grant and its spent token, but ``o_wire_vrd`` reports it as known bad,
so the MAC cancels it before the start character. It is rolled back like
any cancelled frame, and its entry is retired as ``OUT_STALE`` from the
head. The mark reaches the MAC one cycle after it is made, so no frame is
marked in the cycle of ``i_tx_commit``, in which the MAC holds the start
word of the oldest frame that has not started. That frame is sent whole.
With the stale bit set from cycle ``S + DEADLINE - 1``, an order whose start
the MAC begins by cycle ``S + DEADLINE + 16`` has its start character on the
pins by ``S + DEADLINE + 18`` and is sent, and one that would begin later is
cancelled. The assertion ``started_frame_unmarked`` checks that no started
frame carries a late or poison mark.

With ``i_spec_en`` a head with an unknown verdict may be sent when
``verdict_cyc + 4`` is before ``i_cycle + 6`` plus the cycles from the start
character to the first FCS byte. The 4 is the abort latency. The 6 covers the
three register stages between the sampled ``i_cycle`` and the earliest pick,
and the minimum of three cycles from the pick to the start character.

Readiness and pick
------------------

A send head is ready when the usable window ``snd_una + snd_wnd - issue_nxt``
is at least the segment length, the retransmit blocks fit
(ceil((len + 16) / 64) at most ``i_free_blocks`` of the port, and
``i_sess_blocks`` plus these at most the block cap), for an order a token is
left, and every frame of the session that is offered or granted has a certain
outcome. A frame is certain when it is a host segment, or the verdict of its
copy is known good and its risk check, if it has one, has passed. A session therefore issues its next head while the
previous frame is on the wire, but never behind a frame that can still roll
back, so only the last issued frame of a session can be uncertain. The segment
length is the template length for an order and the staged length for a host
segment. The right edge is set at install from
``snd_una + (snd_wnd_raw << snd_wscale)`` and from every ``i_wnd_upd``. Both
are registered once before they reach the session.

Ready bits are registered per port, and each port picks among them with a
round-robin arbiter. The pick selects the head's node, sequence number and
length by its one-hot grant from registers written in the same cycle as the
ready bit, so it needs no adder. The copy, template and patch count of an
order are read by the picked node's entry index from registers that take
them from the entry status in that same cycle. Each session head therefore
reads only the code and length of its head node, and registers the head's
kind, a host-segment flag, the length and the block count, which follows
from the length. Every change to a session (append, pop, pick, grant, frame
end, window update, command, halt, release) holds its ready and action bits
low for two cycles, because the usable window is one register stage behind
``issue_nxt``. An enqueue into an empty queue
is the exception when nothing else changes the session in that cycle. After a
grant the port does not pick for one cycle, so that ``i_free_blocks`` already
counts the granted segment. A pick whose session has a frame failing in the
same cycle is dropped for that cycle.

``o_wnd_blocked`` is set for a session that is installed and open and whose
head is an order or host segment that meets every condition above but the
window. A session whose head fits the window and the port's free blocks but
not its block cap waits at its cap, and each cycle with such a wait pulses
``SST_CAP_WAIT``. ``SST_WND_BLOCK`` pulses in each cycle in which some
session sets ``o_wnd_blocked``. Both are taken from the registered bits.

The token bucket of every session holds its credit in sixty-fourths of a
token. A 6-bit refill count steps every cycle, and session ``s`` adds
``token_rate`` to its credit when the count equals ``s`` modulo 64, up to
``token_burst`` whole tokens. Every bucket is therefore refilled once every
64 cycles at any number of sessions, and the bucket is full at install. An order is ready only while one whole token is left, and it spends
that token in the cycle after its grant. An aborted or cancelled order does
not get it back. A ``token_rate`` of zero never refills the bucket, so such
a session sends at most ``token_burst`` orders after its install.

Head actions
------------

Retire, unlink and drop are chosen by a round-robin arbiter over the
registered action bits of the 64 sessions and the backlog. The kind and
outcome of the chosen head are taken in the next cycle, and the action is
carried out in the cycle after that. A choice is made at most every other
cycle. The action is dropped and chosen again later if its session changed
in the cycle of the choice or the next, if the head is no longer a retire,
unlink or drop, if it meets a takeover that is ready to be carried out, or
if a retire or unlink finds no room in the action done FIFO. The room is
checked when the kind is known, so drops go on while the host stream holds
back retires. Only a pick, a returned frame or
the action itself can change the head of a queue that holds an action, and
the first two count as changes of the session.
A session is eligible only while none of its frames is offered or granted, so
a remove, close or halt retires the queue only after the frame on the wire
has committed or come back to the queue. ``i_halt_valid`` closes the session
as ``i_sess_close_valid`` does.

A remove keeps the session installed but stops its issues until
``i_release_valid``. Every head reached meanwhile keeps ``OUT_REMOVED``
after the release, even when its verdict turns good later, and the entries
queued or on the wire at the remove are counted and retired as removed in
any case. ``i_release_valid`` clears the installed bit, so heads reached
after it are retired with ``OUT_NO_SESSION``. ``DONE_RETIRE`` carries
``i_ns_time`` of the cycle in which the action is carried out as
``ts_order``.

Caps and backlog
----------------

The cap check of every session is prepared from the registered counts, and
an append selects the check of its session. An entry appended to an
installed, open session is linked only while the
session holds fewer than ``entry_cap`` entries, the port fewer than
``i_port_entry_cap``, and all session queues together fewer than
64 - ``i_entry_reserve``. An entry counts from its append until its order is
sent or a head action takes it off the session queue, so an issued entry
still counts. Both leave the counts one cycle late, which only delays room.
An entry that fails a cap is appended to the backlog queue. The backlog head
is retired with ``OUT_BACKLOG`` once it is not exact-pending and its active
verdict is good, or unlinked when dead. The backlog takes part only in the
head-action arbiter, never in a pick, so it cannot delay the sends of other
sessions. Entries of sessions that are not installed or are closing are
linked regardless of the caps and retired at the head.

Template hold
-------------

An entry holds the template of its active copy from its append to a session
queue until its order commits or a head action takes it off the queue. A
returned order keeps holding it, and a takeover copy with another template
moves the hold with the live status. ``o_tpl_held`` is the OR of the held
templates, registered, so it follows an append by two cycles. Entries on the
backlog hold nothing. A disable still takes effect at once, and the head is
then retired with ``OUT_TPL_DISABLED``.

Risk check
----------

With ``i_risk_en`` (``CTRL.RISK_EN``) set at the pick, every order asks
``gsk_risk`` for a check (:doc:`risk`). The request leaves a register loaded
at the pick on ``o_risk_chk_valid`` in the next cycle, and the verdict
arrives on ``i_risk_vrd_valid`` seven cycles later. Host segments are never
checked. Each port applies a verdict to its oldest frame that waits for one,
and the offer, the issue slots and the held ends carry the frame's risk
record: whether it was checked, the verdict, the reason, the added bit, the
side and the amounts. A session with a check in flight is neither picked nor
chosen for a head action until the cycle after its verdict, and it is not
picked while a shrink of its own waits, so it has at most one check in
flight. The next order of a session is picked at the earliest two cycles
after the verdict of the one before.

With ``i_spec_en`` set the order is offered in the cycle after its pick and
``o_wire_vrd`` stays unknown until the verdict. A reject makes it known bad
with its ``risk`` bit set, so the MAC cancels the frame or aborts it with
``ABORT_RISK``. With ``i_spec_en`` clear the picked order waits in the offer
register unseen, the port picks nothing else, and the order is offered in
the cycle after a passing verdict. After any other verdict it is dropped as
a cancelled frame that was never issued, so ``issue_nxt`` does not move and
``SST_ROLLBACK`` does not count it.

``o_unoffered`` tells the retransmit manager which sessions have a frame
between its pick and its offer. A session is marked from the cycle after a
pick to the cycle after the verdict when the pick asked for a check, and
for the cycle after the pick otherwise. An offer rises in the cycle after
the pick or, hidden until its verdict, in the cycle after the verdict, so
its session is marked in the first cycle of every offer. The retransmit
manager holds a removal or a handoff of a marked session, because an order
still in its check is offered and sent after a remove or a halt.

The end of a checked frame waits for its verdict. A frame that the MAC ends
before its verdict, and an order dropped at its verdict, is held at the port
until the verdict is in and is then ended in a cycle in which the MAC ends
no frame of that port. The port picks nothing while it holds such an end, so
it never holds more than the three frames it had. A held frame counts as
uncertain for its session. An order dropped at its verdict is marked failed
like an offer when an earlier frame of its session fails before its end.

At the end of a frame that failed, the record decides the rest. With
``added`` set, one shrink with the record's session, side and amounts is
queued on ``o_risk_shrink`` (four places a port, held until
``i_risk_shrink_ready``), whether the frame was aborted, cancelled, marked
failed or dropped. A reject of a frame that was not marked failed marks the
entry with the rejected copy and the reason. The entry then waits at its
head until the copy's verdict: good retires it with ``OUT_RISK`` and the
reason in ``done_t.risk_reason``, bad switches the active copy, and the
mark no longer applies to the copy that takes over, which is checked at its
own pick. A reject of a frame that was marked failed is void, and the order
returns behind the failed frame and is checked again. A new enqueue of the
entry clears its mark. A remove, close or halt does not stop a check in
flight, because the frame is still at its port.

Issue and done events
---------------------

Each port tracks every granted frame of any class in grant order, at most
two, and at most two new segments are offered or granted at a time.
``i_tx_start`` stamps ``i_ns_time`` on the oldest frame not yet started, and a
cancelled frame passes a start stamp taken for it to the next frame.
``i_tx_done`` ends the oldest frame. For a new segment:

.. list-table::
   :header-rows: 1

   * - End
     - Action
   * - not aborted, order
     - ``DONE_SENT`` with seq, port and start time
   * - not aborted, host segment
     - slot released on ``o_hseg_free``
   * - aborted
     - ``issue_nxt`` back to the frame's sequence, node returned to the
       front of its queue, ``DONE_ABORT`` with the copy for an order
   * - cancelled
     - as for an aborted frame, but without a done event, because the frame
       never started and the host is not told of it

A frame of the same session that is granted or offered behind a failed frame
is marked failed as well, and its node goes back to the queue behind the
failed one. ``o_wire_vrd`` reports it as known bad, so the MAC cancels or
aborts it. Its own end moves neither ``issue_nxt`` nor the queue, and the
session issues nothing until that end. With the MAC of this design only an
underrun can abort a frame whose verdict is good.

Done events are staged for one cycle and then written into two FIFOs. Frame
dones (``DONE_SENT`` and ``DONE_ABORT``) of port 0 and port 1 go into the
frame done FIFO of eight in that order, and the head actions' dones
(``DONE_RETIRE`` and ``DONE_UNLINK``) into the action done FIFO of four. Each
count includes the staged events. New picks stop while more than two frame
dones are queued, which leaves room for every frame offered or granted on
both ports. A retire or unlink is carried out only while no more than two
action dones are queued, which leaves room for the one action on its way.

``o_done`` offers the head of the frame done FIFO whenever it holds one, and
the head of the action done FIFO otherwise. ``o_done`` and ``o_done_valid``
leave from registers, which are loaded with the choice between the heads
that the two FIFOs will have in the next cycle. The dedup front takes a frame
done on ``i_frame_done_ready`` and an action done on ``i_action_done_ready``.
A retire waits while the dedup front's unsent report queue is full, which
the host stream alone empties. A frame done that arrives meanwhile takes its
place and is taken on its own ready, so neither the pick nor a sent order's
done waits for the host. An action done is offered only while the frame done
FIFO is empty, and a head action is chosen only for a session with no frame
in flight, so the abort of an entry is always taken before its retire or
unlink.

``o_commit_wait`` has one bit per entry, set from the cycle after a
``DONE_SENT`` or ``DONE_RETIRE`` is made until the cycle after the dedup
front takes it. The dedup front's compare reads it, because these events can
wait in the FIFOs.

``o_wire_vrd`` is registered from the verdict of the issued copy of the oldest
granted new segment that will be outstanding in the next cycle.

Latencies
---------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - last of the head's conditions turns true (``i_enq_valid``,
       ``fields_in``, exact result, verdict), idle port with a free slot
     - ``o_tx_req_valid``
     - 2
   * - ``i_tx_done_valid``
     - ``o_done_valid`` (frame FIFO empty)
     - 2
   * - status turns retirable
     - ``o_done_valid`` (both FIFOs empty)
     - 5
   * - ``i_ent_status`` or ``i_grant_valid``
     - ``o_wire_vrd``
     - 1
   * - ``i_ent_status`` names another session for a queued or issued entry
     - append to that session's queue
     - 1, at most 5
   * - frame end of a host segment
     - ``o_hseg_free_valid``
     - 2
   * - event
     - ``o_stat`` pulse, later when several land together
     - 1

A change of the active copy, template or verdict cycle of an entry adds one
cycle to the first row, and so does an enqueue into a queue that is not
empty or that changes in the same cycle. A template change adds more when
over two entries need a lookup in that cycle (head evaluation).

Verification
------------

The unit testbench (``dv/unit/sched``) models the dedup front, TCP transmit,
the peer and the MAC from the unit interfaces document. Besides the directed
and random tests it checks that no offer follows an uncertain frame of its
session, that ``ts_order`` of every ``DONE_RETIRE`` lies between the active
copy's good verdict and the done event, and that no order is offered more
than its session's deadline after its arrival. Directed tests check the
offer two cycles after each of the head's conditions, the token credit in
sixty-fourths and its loss on an abort, the template hold and its move on a
takeover, the halt and the release, the wait at the block cap, the deadline
edge (an order offered exactly at its deadline is sent, one cycle later it
is retired), a trigger already stale at its enqueue, a trigger that turns
stale while its speculative order is on the wire, and, in ``action_stall``,
twelve orders sent and their dones taken, and a takeover copy moved to its
new session and sent, while eight retires wait on a stopped action ready. The testbench checks on every cycle that a waiting done
is withdrawn only when it is a retire or unlink replaced by a frame done.

In ``risk`` (test ``sched_risk``) a responder in the testbench answers each
check seven cycles after its request, rejecting by template, by entry or at
random, and gives random amounts to every pass of a template that is not
exempt. It checks that a session has at most one check in flight and is picked
no earlier than the verdict of its last check and never while its shrink
waits, that no frame ends before its verdict, that every added check is either
committed or shrunk exactly once and never shrunk before its frame rolled
back, that no rejected copy is checked again, that a rejected good trigger
retires as ``OUT_RISK`` with its reason, and that with ``i_spec_en`` clear an
order is offered exactly one cycle after a passing verdict. In every test and
every cycle, ``o_unoffered`` must mark exactly the sessions with a check in
flight or whose verdict came in the cycle before, and those whose offer rises
in that cycle. At the end of each case the ``SST_ROLLBACK`` pulses must
equal the new frames that the wire
aborted or cancelled, because an order dropped at a reject before its grant is
no rollback. A reject counts as void when a frame of the same session failed
between the pick and the frame's end, and such an order must be checked again.
The directed part runs with ``i_spec_en`` set and clear and moves a bad
verdict over the cycles around a speculative pick, so that frame ends wait for
their verdict. With ``i_spec_en`` set it also moves the promised verdict of a
checked 256-byte order over 50 cycles, from an early start to a wait for the
verdict, under the start check of the wire. Further cases close or halt both
sessions while a passing and a rejected check are in flight, and abort a
certain order at 40 offsets from the enqueue of a second order of its session
that is rejected once, so that some rejects are void, with ``i_spec_en`` clear
also for orders not yet offered. The random part runs four rounds of 3,000
cycles with rejects, aborts and slow shrinks, then 60 dense orders on two
sessions, in which every tenth order is aborted on the wire and the next
order of its session is rejected once.

In ``takeover_join`` a speculative order of 256 bytes fails on port 0 and
its standby copy takes over for a session on port 1, and a trigger of that
session is enqueued eight cycles later, while the failed frame is still on
the wire. The takeover copy must be granted first, and only after the failed
frame has ended. In a second part the copy that takes over is third in a
queue whose head waits for a late verdict, and it must be sent on its new
session ahead of a later trigger there, before the old head is granted.
Both parts check the order of issue by sequence number.

Three directed cases reach queue states that random traffic does not. In
``remove_release`` triggers join the queue of a session under removal, one of
them with its verdict after the release, and one reaches the head only after
the release. In ``return_append`` an order fails while the next order of its
session is offered or granted, and a trigger of the same session is enqueued
in the cycle in which the pair is put back. In ``pending_link`` a closing
session holds two entries, and a third is enqueued at each of twelve offsets
from their verdict, so that a head action pops the queue in the cycle after
the append and the new second node is read from the pending link. The last two
count the cycles in which the case occurs and fail when it never does. A
single case runs with ``+test=NAME``.

The MAC model commits each start one cycle before its start pulse and
takes the verdict in that cycle, as the MAC does in its preamble cycle. It
fails when a started order meets a bad verdict with the good reason, which
only a late or poison mark gives. In ``late_commit`` (test
``sched_late_commit``) an order of a session with a deadline of 20 cycles
waits behind a 256-byte order of another session on the same port, and its
trigger arrives 30 to 75 cycles after the long one, so that its wait runs
out in every cycle around the commit of its start. No order may be aborted,
some must be sent and some retired as ``OUT_STALE``, and the last one sent
must have its start character on the pins 38 cycles after its arrival.

In ``outcome_order`` held triggers (malformed, with more patches than slots,
with a disabled template, and good) join the queue of a session that is not
installed, closing, being removed or open, in the last three cases after
their deadline has passed. Each must be retired with the first outcome that
applies. ``token_period`` sends four orders at a ``token_rate`` of 4 and
requires 1,024 cycles, give or take 64, between grants. It is the only case
that also runs at the layout sizes (``sched_token_period_layout``), because
the others name sessions above 15.

In ``take_at_end`` (test ``sched_take_at_end``) a speculative order waits on
port 0 behind a long frame of its session, and its standby copy takes over for
a session on port 1, so the failed order is cancelled once the wire is free.
Over 192 rounds the bad verdict is moved by the distance between the take and
the end of the failed frame in the round before, and enqueues of another
session hold the take back by the last cycle or two, so that some takes are
carried out in the cycle in which their own frame ends. Every round must
finish with the takeover copy sent on port 1, and the case fails when no take
meets the end of its own frame.

In ``remove_after_take`` a standby copy takes over for a session on port 1
while the failed order is on the wire of port 0, and the old session is
removed at ten offsets from 8 cycles before the bad verdict to 28 after it,
so that most takes come before the remove. Each round must retire the
trigger queued behind the failed order as removed, end the drain within 20
cycles of the release and send a trigger on the session installed again. In
``remove_late_take`` two triggers wait for late verdicts in a removed queue,
a trigger that joins behind them takes over for another session, and the
session is released and installed again before the two verdicts. Both must
be retired as removed, and a later trigger must be sent.

The throughput test runs one session alone on each port with more orders
than the port can carry. The MAC model starts a frame as soon as the
previous one has ended, and each port must keep its wire busy for at least
98 % of 200,000 cycles. The figures below are from ``make test``.
``sched_unit_vl`` (seed 3) runs the same test under Verilator and applies
the same bound, and its figures are not given here.

.. list-table::
   :header-rows: 1

   * - Test
     - Port 0
     - Port 1
   * - ``sched_unit`` (seed 1)
     - 99.9 %
     - 100.0 %
   * - ``sched_unit_seed2`` (seed 2)
     - 99.9 %
     - 100.0 %

Formal proof
------------

``formal/sched_queues`` proves the queue module ``gsk_sched_queues`` with
SymbiYosys at 3 queues (two sessions and the backlog), 4 nodes, two ports and
three pops a cycle, sizes set through the module's parameters. The harness
drives every input freely within the rules the scheduler keeps: one append a
cycle of a node that is in no queue, or of a node that a takeover moves from
any place in another queue or from a frame on the wire, pops of nonempty
heads on distinct queues, at most two frames on the wire per session, frames
that end oldest first, and a failed frame that returns with every later
frame of its session that was not taken, never on a queue popped or taken
from in the same cycle. A node whose frame is on the wire after a takeover is
never popped. A reference model holds each queue as a list in issue order
and the frames on the wire. The properties are these.

.. list-table::
   :header-rows: 1

   * - Property
     - Proved in the harness
     - Assertion in ``gsk_sched_queues``
   * - no node in two queues
     - every node held is recorded on its one queue
     - ``head_of_one_queue``, ``head_on_queue``
   * - a session's order of issue is the order of its appends
     - the head is the front of the reference list
     - ``head_is_oldest``
   * - every entry is freed exactly once
     - the length equals the reference count
     - ``count_matches_members``

The proof is unbounded, by k-induction of depth 2 with the
``smtbmc bitwuzla`` engine. It is made inductive by invariants that tie the
head, second node, tail, next pointers, pending link and linked bits to the
reference list, keep every node in the reference at most once, and keep a
node whose frame is on the wire after a takeover on a list. With Yices the
induction step of this harness does not end within 29 minutes. The same
harness fails within five cycles when the three-step length sum is inverted,
or when the second node is refilled without the pending link, and its
induction step fails when a take from the middle of a queue leaves the next
pointer of the node ahead of it unchanged. The result is given in
:doc:`formal`.

Known limits
------------

An offer is never withdrawn. It is still sent when the window moves back or
the session is removed after the pick.
