Design review
=============

Each row below is a concrete case that fails in a design without the rule
given as its fix. The DR rows concern the architecture and the session model,
and the LB rows the latency budget. Every row gives the severity of the
failure, the rule that the design carries against it and the evidence for it:
a test of ``dv/tests.list`` (``make test``), a proof under ``formal/``
(``make formal``) or a run of ``dv/model/run_models.sh`` (``make model``,
described in :doc:`models`).

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Evidence
   * - DR-1
     - Copies A and B of one ID reach the dedup front in the same cycle or one
       cycle apart. If the entry is written only with the Bloom result, the
       second copy misses both the compare and the Bloom sets and is sent too.
     - duplicate order
     - A compare miss allocates the entry in the compare cycle, in state
       lookup-pending, where the next header event meets it.
     - trigger_pipe, trigger_pipe_late_allocate. dedup_unit (copies at skews
       0 to 8 cycles either way) and tc_skew (same cycle and skews 1 to 8 at
       the pins). tc_model_same_cycle_copies and tc_spec_skew with
       speculation. The formal proof ``dedup_commit`` (``make formal``), in
       which copies arrive at any skew, unbounded with 2 entries and
       bounded at 12 cycles with 3.
   * - DR-2
     - A late copy hits the previous Bloom set and starts an exact lookup. The
       generation closes, and the scrub of the dying tag removes the ID before
       the lookup reads it. The copy is judged new.
     - duplicate order
     - The standby clear and the exact-table scrub start only after every
       lookup and insert that sampled the old roles is done with the arrays.
     - trigger_pipe, trigger_pipe_early_scrub. dedup_unit (swaps during slow
       exact lookups, with a testbench exact table that fails on an early
       scrub). tc_model_swap_exact_lookup, tc_spec_swap_insert_count and
       tc_spec_swap_two_counts at the top level.
   * - DR-3
     - FIN or remove arrives while a speculative order is on the wire. If the
       queue is retired at once, the order aborts and the takeover copy
       returns to a queue that never issues again.
     - lost outcome, leaked entry
     - Remove, FIN and RST wait for the frame on the wire to commit or abort
       before the queue is retired, and a takeover copy on a closing session is
       retired to the host.
     - tc_close_during_speculation (FIN and RST) and
       tc_remove_during_speculation.
       Outside the pipeline model.
   * - DR-4
     - The peer reopens its window to less than the head segment and the
       update is lost. If persist runs only at zero window, nothing is
       outstanding and the session hangs.
     - hang
     - Persist runs whenever nothing is outstanding and the head does not fit
       the usable window.
     - tx_session, tx_session_zero_window_persist. retx_persist (probes
       while the window is blocked). tc_model_short_window_persist and
       tc_persist_zero_window at the top level.
   * - DR-5
     - Exchange messages with data and an unchanged acknowledgment count as
       duplicate ACKs and cause fast retransmits, and an ACK event without a
       sequence number cannot apply the window rule.
     - spurious retransmit, stale window
     - The ACK event carries sequence, length, flags, acknowledgment and
       window, and a duplicate ACK is as RFC 5681 defines it.
     - tx_session (duplicate ACK rule). tcp_tx_seed1 and tcp_tx_seed2
       (data-bearing ACK with an unchanged acknowledgment, reordered old
       segment with a larger window), tc_data_ack_not_duplicate,
       tc_window_reorder and tc_retx_fast at the top level.
   * - DR-6
     - Data arrives while an order is on the wire. If the order's commit
       clears a shared ACK-pending flag, the data is never acknowledged.
     - missed ACK
     - An ACK is due while ``ack_sent`` differs from ``rcv_nxt``, each with one
       writer.
     - tx_session. tc_peer_data (peer data arriving while an order is on the
       wire is acknowledged) and tcp_tx_seed1.
   * - DR-7
     - Throttled, zero-window or overloaded sessions fill the in-flight
       table, and triggers of healthy sessions are reported as overload.
     - lost orders
     - Per-session and per-port entry caps with a reserve. A trigger over a cap
       is retired as session backlog with its ID recorded.
     - sched_unit (session and port caps with backlog retirement while a
       healthy session keeps sending). tc_cap_throttled_session at the top
       level (closed and throttled sessions with healthy sessions on both
       ports).
   * - DR-8
     - A retransmit ring that frees only at its tail stops the whole port
       on one unacknowledged segment once other sessions wrap the ring.
     - throughput target missed
     - 64-byte blocks from a per-port free-block ring, chained per segment and
       returned in any order, with a per-session block cap.
     - tx_session (block ownership). retx_withheld (one session never
       acknowledged while the others keep sending) and tc_withheld_ack at
       the top level. The ring formal proof ``retx_ring``, unbounded by
       k-induction (``make formal``).
   * - DR-9
     - A verdict cycle computed from the unpadded length is early for a
       padded minimum trigger, and unlimited trailing bytes push the verdict
       past the FCS of short orders, which forces store-and-forward.
     - latency target missed
     - The verdict cycle uses the padded length, and a trigger carries at most
       32 trailing bytes.
     - feed_rx (verdict by the promised cycle for padded minimum frames and
       0 to 32 trailing bytes). tc_latency_patch_tail.
   * - DR-10
     - Reports for every trigger plus session payload exceed the host
       stream, and a full shared FIFO drops the only record of unsent
       triggers.
     - lost outcome
     - Sent-order reports are compact and can be switched off. Unsent-trigger
       reports and session events have their own FIFO with strict priority.
     - tc_host_report_line_rate (both feeds at line rate with a slow host,
       then a host that stops).
   * - DR-11
     - A pick that chains two 32-bit adds, a compare and a 64-way arbiter
       takes about 3.3 ns against the 3.2 ns cycle.
     - timing miss
     - Registered usable window and speculation test per session head. The
       pick is an arbiter over registered ready bits.
     - ``make synth`` at the slow corner before placement meets the clock
       (+201.0 ps, on the scheduler's drain count, not its pick).
       ``make pnr`` lays the scheduler out with +352.8 ps of setup at the
       slow corner at the product's sizes (see :doc:`layout`).
   * - DR-12
     - A retransmission is selected, an ACK frees its segment's blocks before
       the ring read, and a new speculative segment reuses them. The
       retransmission then sends that segment's bytes, or a descriptor made
       of payload, and the segment may still abort.
     - data corruption
     - A segment is pinned from selection until its last read. An ACK that
       covers it advances ``snd_una`` but its blocks are freed after the read.
     - tx_session, tx_session_no_pin. retx_pin (segments acknowledged
       after their selection are resent intact). tc_model_retx_pin at the
       top level.
   * - DR-13
     - The host removes a session, or the peer sends FIN, while committed data
       is unacknowledged. If the segments are freed at once, the data is
       neither resent nor handed to the host.
     - lost data
     - New issues stop, but ACK processing and retransmission go on until
       ``snd_una = snd_nxt``. At the retry limit the unacknowledged segments
       go to the host.
     - tx_session_close, tx_session_no_drain. retx_drain (remove waits for
       the acknowledgments, handoff after RST and the retry limit).
       tc_model_close_drain and tc_retx_rto_halt at the top level.
   * - DR-14
     - An aborted order's header carries a new acknowledgment. ``ack_sent``
       takes ``rcv_nxt`` and no ACK is due, although none has left.
     - missed ACK, peer resends
     - An abort makes an ACK due again until a frame with the current
       acknowledgment has left with a good FCS.
     - tx_session, tx_session_no_abort_ack. tcp_tx_seed1 (an aborted frame
       makes an ACK due again). tc_model_abort_ack at the top level.
   * - DR-15
     - The peer reopens its window to less than the head segment and the
       update is lost, in the session model with every other rule in place.
     - hang
     - None beyond the DR-4 rule, which the session model confirms.
     - tx_session, tx_session_zero_window_persist. retx_persist (probes
       while the window is blocked). tc_model_short_window_persist and
       tc_persist_zero_window at the top level.
   * - DR-16
     - The first copy's session byte is corrupted, and the entry is queued on
       the wrong session. If the entry stays there, the good copy takes over
       and the order leaves on that session.
     - order on the wrong session
     - Each copy slot holds its own session, and a takeover by a copy of
       another session moves the entry to the tail of that session's queue.
     - trigger_pipe, trigger_pipe_entry_session. sched_unit (a takeover copy
       of another session moves the entry to that session's queue).
       tc_model_takeover_session at the top level.
   * - DR-17
     - A copy arrives while a dropped entry is being unlinked. If the entry is
       still in the compare, the copy matches it and is freed with it, and the
       valid trigger has no outcome.
     - lost order
     - A drop removes the entry from the compare in the drop cycle, and the
       late copy allocates a new entry.
     - trigger_pipe, trigger_pipe_slow_drop. tc_model_drop_late_copy.
   * - DR-18
     - A trigger with fewer patches than the template's enabled slots leaves
       the slots' default bytes in the payload. A base sum that counts them
       as zero gives a wrong TCP checksum, and the peer drops the order.
     - corrupt order
     - Each slot's default-byte sum is stored when the template is enabled and
       added for every enabled slot at or above the patch count.
     - build_unit (fewer patches than enabled slots with non-zero default
       bytes, payload sum checked byte by byte). Outside the models.
   * - DR-19
     - The peer sends two ACKs with the same acknowledgment and growing
       windows, and they arrive in reverse order. The window rule of RFC 9293
       takes the older, smaller window, and ``snd_nxt`` exceeds
       ``snd_una + snd_wnd`` although the peer never moved its edge back.
     - broken send-window invariant, false shrink count
     - The model passes when the right edge ``snd_una + snd_wnd`` never moves
       back. TCP transmit ignores the window of an update with the same
       sequence number and acknowledgment as the last one taken when it
       would move the edge back, and keeps the edge when ``snd_una``
       advances without a window update.
     - tx_session, tx_session_rfc_window. tcp_tx_seed1 and tcp_tx_seed2
       (overtaken update, kept edge). tc_window_reorder at the top level
       (reordered old segment with a larger window) and
       tc_window_update_overtaken (overtaken pure window update, and a real
       shrink with an equal update).
   * - DR-20
     - An order granted behind a long frame commits after its session was
       reset and removed. The handoff of the unacknowledged data has already
       walked the session's list, so the late segment is freed without a
       ``REC_UNACKED`` record while ``snd_nxt`` counts its bytes.
     - lost data towards the host
     - The handoff waits until the removal has settled and no new frame of
       the session is offered, or granted and not yet in its list. The
       retransmit manager asserts that no segment is granted or committed
       for a session once its handoff has begun.
     - retx_halt_granted and tc_halt_granted_order (both failed before the
       fix), and tc_halt_granted_variants (SYN, retry limit, host segment,
       reinstall).
   * - DR-21
     - With ``CTRL.SPEC_EN`` clear, an order in its risk check is offered
       only after its verdict. A remove whose removal waits for blocks,
       offers and granted frames alone completes under it, and the order
       then commits on the removed session, its blocks never freed.
     - lost data and leaked blocks
     - The scheduler marks every session with a frame between its pick and
       its offer, and the retransmit manager holds the removal and the
       handoff of a halted session on that mark.
     - retx_check (failed before the fix) and tc_risk_remove_in_check
       (removes and halts across the check window, both speculation
       settings, reinstall).
   * - DR-22
     - A reset clears flops that hold configuration which the specification
       keeps: the template length and slot count next to slot words kept in
       RAM, and the readback copies of ``rcv_nxt`` and the send state.
     - lost configuration and session state
     - The template length lives in the descriptor RAM, the copies are
       reloaded from it after a reset, and the session words are data
       without a reset that nothing reads before an install.
     - build_unit, tcp_rx_unit and tcp_tx_seed1 (each failed before the
       fix), tc_reset_keeps_templates.
   * - DR-23
     - A session installed with ``BLOCK_CAP`` below the blocks of its
       largest segment never issues that segment, so its queue and the
       host transmit staging stop.
     - hang
     - An install is refused when ``BLOCK_CAP`` is below
       ceil((``MSS`` + 16) / 64).
     - host_if_unit and tc_install_block_cap (both failed before the fix).
   * - DR-24
     - The port marks a waiting order late in the cycle in which the MAC
       has already committed to its start word, so a good order leaves as
       an errored frame reported with ``ABORT_VERDICT``.
     - errored frame on the exchange's link
     - MAC transmit signals the commit one cycle before the start, and
       the port marks no frame late from then on.
     - sched_late_commit and tc_port_wait_end (both failed before the fix).
   * - LB-1
     - A trigger without a patch is granted in cycle 9. A MAC that starts a
       frame only once its header beat and its first payload beat are valid
       waits for the first header beat, two cycles after the grant, so the
       start character is on the pins in cycle 13 or later.
     - latency target missed
     - The MAC starts a frame on the grant alone and aborts with
       ``ABORT_UNDERRUN`` if a beat is late.
     - mac_tx_unit (start three cycles after the offer), tm_latency.
   * - LB-2
     - Without a VLAN tag the 54-byte header ends in lanes 0 and 1 of header
       beat 13, so the first payload beat is due 15 cycles after the grant,
       not 16. A builder sized to 16 underruns every untagged order.
     - documentation
     - The latency budget gives 15 cycles after the grant untagged and 16
       tagged.
     - build_unit, tc_basic_sf (every order compared byte by byte).
   * - LB-3
     - A budget that places the fields event in cycle 3 after the last
       patch byte, while feed receive raises it two cycles after the byte
       is at the pins, counts a cycle that the path does not have.
     - documentation
     - Cycle 2 everywhere, as feed receive raises it.
     - feed_rx (cycle checks of the events).
   * - LB-4
     - Without a formula, the promised verdict cycle reads as the cycle of the
       last FCS byte, which for a padded minimum trigger comes a cycle before
       the terminate that rules out ``VRD_LONG``.
     - documentation
     - The promised cycle counts to the word that carries the terminate, plus
       the feed receive share.
     - feed_rx, tc_latency_patch_tail.
   * - LB-5
     - A pure ACK or a retransmission granted a cycle before the order's
       offer holds the port for its whole frame, so the order starts up to a
       frame later.
     - latency target missed on a busy port
     - The target holds on an idle port, meaning that no frame is offered,
       granted or on the wire from the last field byte to the order's grant.
       ``tm_latency`` keeps the port idle in that sense.
     - tm_latency.
   * - LB-6
     - A specification and a scheduler that place a takeover copy of
       another session differently, one at the head of that session's queue
       and the other at the tail, disagree on the order of its segments.
     - documentation
     - The copy joins the tail of its own session's queue when it takes
       over, in the specification and in the scheduler.
     - tc_model_takeover_session.
   * - LB-7
     - A verdict that turns bad at the grant cancels the frame before its
       start. If the scheduler reports ``DONE_ABORT`` for cancelled frames
       too, an abort report goes to the host for a frame that never started.
     - spurious host record
     - ``DONE_ABORT`` and its abort report only for a frame that started.
     - tc_spec_random and tc_spec_late_faults (every abort report matched to
       a frame aborted on the wire).
