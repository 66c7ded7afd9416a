Trigger scheduler
=================

``gsk_trigger_sched`` keeps one FIFO queue per session, decides when the head
of each queue may leave, and offers one new segment per port to the MAC. It
owns ``issue_nxt`` of every session, the token buckets, the entry caps and the
per-port issue slots. Its ports and their protocol are given in the unit
interfaces document.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``gsk_sched_queues``
     - head, tail and length of 65 queues (64 sessions and the backlog),
       next pointers of 72 nodes
   * - ``gsk_sched_head``
     - node summaries, head kind per session, speculation test per entry
   * - ``gsk_sched_window``
     - right edge, ``issue_nxt``, usable window and tokens per session
   * - ``gsk_sched_port``
     - offer register, two issue slots, start stamps, ``o_wire_vrd``
   * - ``gsk_sched_done_fifo``
     - eight done events, up to three written a cycle in source order
   * - ``gsk_trigger_sched``
     - session table, caps, host-segment slots, ready and action bits,
       arbiters, statistics

Queues
------

Nodes 0 to 63 are the in-flight entries. Nodes 64 to 71 are the host-segment
slots, port 0 first, in slot order. One node is appended per cycle, with the
dedup front first, then a session move, then a host segment, so
``o_hseg_ready`` is low in any cycle with ``i_enq_valid`` or a move. Pops are
made only at the head: a committed frame on each port and one head action
per cycle, all on different queues.

An issued entry stays at the head of its queue until its frame ends. A
session therefore has at most one frame granted or offered at a time, and
only that frame can roll back. After a rollback the entry is evaluated again
at the head, which covers the switch of the active copy and a dead entry.

Head evaluation
---------------

The head of every session is classified each cycle and registered. Entries
are checked in this order, and the first match decides.

.. list-table::
   :header-rows: 1

   * - Head
     - Kind
   * - entry ``dead``
     - unlink, ``DONE_UNLINK``
   * - active copy's session differs from the queue
     - move to the tail of that session's queue, caps checked there
   * - ``exact_pend``, or active verdict known bad
     - wait
   * - active verdict good and the session is retired
     - retire with the session outcome (below)
   * - active verdict good and the trigger is retired
     - retire with the trigger outcome (below)
   * - fields in, verdict good or speculation allowed, nothing to retire
     - send
   * - anything else
     - wait

Retire outcomes have this priority: ``OUT_REMOVED`` (entries queued when the
session was removed), ``OUT_NO_SESSION``, ``OUT_CLOSING`` (after
``i_sess_close``), ``OUT_MALFORMED`` (malformed, or a patch count above the
template's slots), ``OUT_TPL_DISABLED``, ``OUT_STALE``. A host segment whose
session is removed, closing or on another port is dropped and its slot is
released on ``o_hseg_free``.

A trigger is stale once ``arrival_cyc`` plus the session's deadline is before
``i_cycle``. The sum is taken when the entry is appended to a queue, and a
deadline of zero turns the check off.

Readiness and pick
------------------

A send head is ready when its session is not busy, the usable window
``snd_una + snd_wnd - issue_nxt`` is at least the segment length, the
retransmit blocks fit (ceil((len + 16) / 64) at most ``i_free_blocks`` of the
port, and ``i_sess_blocks`` plus these at most the block cap) and, for an
order, a token is left. The segment length is the template length for an
order and the staged length for a host segment. The right edge is set at
install from ``snd_una + (snd_wnd_raw << snd_wscale)`` and from every
``i_wnd_upd``.

Ready bits are registered per port, and each port picks among them with a
round-robin arbiter. Every change to a session (append, pop, pick, frame end,
window update, command) holds its ready and action bits low for two cycles,
because the head kind and the usable window are one register stage behind.
After a grant the port does not pick for one cycle, so that
``i_free_blocks`` already counts the granted segment. At the pick the entry is
checked once more (not dead, same active copy, fields in, verdict not bad),
and a pick that fails is dropped for that cycle.

The token bucket of every session is refilled by a sweep, one session a
cycle, with ``token_rate`` tokens up to ``token_burst``. A committed order
takes one token. A ``token_rate`` of zero turns the throttle off.

With ``i_spec_en`` a head with an unknown verdict may be sent when
``verdict_cyc + 4`` is before ``i_cycle + 6`` plus the cycles from the start
character to the first FCS byte. The 4 is the abort latency. The 6 covers the
three register stages ahead of the pick and the minimum of three cycles from
the pick to the start character.

Caps and backlog
----------------

An entry appended to an installed, open session is linked only while the
session holds fewer than ``entry_cap`` entries, the port fewer than
``i_port_entry_cap``, and all session queues together fewer than
64 - ``i_entry_reserve``. Otherwise it is appended to the backlog queue. The
backlog head is retired with ``OUT_BACKLOG`` once it is not exact-pending and
its active verdict is good, or unlinked when dead. The backlog takes part only
in the head-action arbiter, never in a pick, so it cannot delay the sends of
other sessions. Entries of sessions that are not installed or are closing are
linked regardless of the caps and retired at the head.

Issue and done events
---------------------

Each port tracks every granted frame of any class in grant order, at most
two. ``i_tx_start`` stamps ``i_ns_time`` on the oldest frame not yet started,
and a cancelled frame passes a start stamp taken for it to the next frame.
``i_tx_done`` ends the oldest frame. For a new segment:

.. list-table::
   :header-rows: 1

   * - End
     - Action
   * - not aborted, order
     - pop, ``DONE_SENT`` with seq, port and start time, one token taken
   * - not aborted, host segment
     - pop, slot released on ``o_hseg_free``
   * - aborted or cancelled
     - ``issue_nxt`` back to the frame's sequence, entry stays at the head,
       ``DONE_ABORT`` with the copy for an order

Done events are written into one FIFO in the order port 0, port 1, head
action, so the events of one entry always leave in order. New picks and head
actions stop while more than three events are queued, which leaves room for
every frame already granted or offered.

``o_wire_vrd`` is registered from the verdict of the issued copy of the oldest
granted new segment that will be outstanding in the next cycle.

Latencies
---------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - head entry's status turns ready (``i_ent_status``)
     - ``o_tx_req_valid``
     - 3
   * - ``i_enq_valid`` into an empty queue, entry already good
     - ``o_tx_req_valid``
     - 4
   * - ``i_tx_done_valid``
     - ``o_done_valid`` (FIFO empty)
     - 1
   * - status turns retirable
     - ``o_done_valid`` (FIFO empty)
     - 3
   * - ``i_ent_status`` or ``i_grant_valid``
     - ``o_wire_vrd``
     - 1
   * - frame end of a host segment
     - ``o_hseg_free_valid``
     - 2
   * - event
     - ``o_stat`` pulse, later when several land together
     - 1

Known limits
------------

A session issues its next segment only after the previous frame has ended,
so one session alone cannot fill a port. An offer is never withdrawn: it is
still sent if the window moves back or the session is removed after the pick.
