Retransmit manager
==================

``gsk_retx`` keeps a copy of every new segment sent on the two order ports
until the peer acknowledges it. Each port has its own buffer of 2,048 blocks
of 64 bytes, held in a single-port RAM of 4,096 rows of 32 bytes (two rows
per block). Free blocks are kept as block indices in a ring, a RAM FIFO
that is filled with every index after reset. Blocks are taken from the ring
as payload arrives and are returned in any order.

Segment storage
---------------

A grant of the new-segment class reserves ceil((len + 16) / 64) blocks for
the session. The payload beats that the MAC takes are then written in rows,
one row write every eight beats, with no backpressure. The first block of a
segment starts with a 16-byte descriptor, and the payload follows it from
byte 16. The descriptor row is held until the payload sum of the segment
has arrived from the order builder.

.. list-table:: Descriptor, bits of the first row of a segment
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - sequence number of the first payload byte
   * - 42:32
     - payload length in bytes
   * - 48:43
     - session
   * - 64:49
     - one's-complement payload sum
   * - 75:65
     - first block (the block that holds the descriptor)
   * - 81:76
     - blocks in the segment
   * - 127:82
     - zero

Blocks are chained in a block link RAM of 2,048 entries per port. The entry
of the last block of a segment holds the first block of the next segment of
the same session, so a session list is one chain of blocks from its head
segment to its tail segment. This keeps the next-segment link out of the
descriptor, which would otherwise need a read-modify-write of a data row on
every commit. A segment table (2,048 entries per port, indexed by first
block) holds the sequence number just past the end of each committed segment
and its block count for the walker.

A frame end of the new-segment class retires the oldest granted segment
once its last payload beat and its descriptor are written. A sent segment is
linked to the tail of its session list. An aborted or cancelled segment
returns its blocks to the ring and its unused reservation to the counts.

Freeing on acknowledgment
-------------------------

Every ``wnd_upd_t`` with ``una_moved`` sets a pending bit for the session,
and repeated updates of one session coalesce into that bit. Each port has one
walker that takes pending sessions round robin. It reads the head segment of
the list, and when the segment ends at or below ``snd_una`` (modulo 2^32) it
returns one block per cycle to the ring and moves to the next segment. A
segment of one block is freed every three cycles. Returns of aborted
segments are served ahead of walks. A session remove frees every segment of
the session whatever its sequence numbers.

A segment pinned for resending is not freed. The walker leaves the session
pending and tries again later. Nothing pins a segment until the retransmit
class is built.

Counts and timing
-----------------

.. list-table::
   :header-rows: 1

   * - Output
     - Behaviour
   * - ``o_free_blocks``
     - blocks neither owned nor reserved, changed in the cycle after a grant
   * - ``o_sess_blocks``
     - blocks owned or reserved by the session, changed in the cycle after
       a grant
   * - ``o_init_done``
     - rises 2,048 cycles after reset is released
   * - ``o_stat``
     - one pulse per segment committed, freed or rolled back, and per grant
       that brings a session to its block cap, one cycle after the event
   * - ``o_rtx_req_valid``, ``o_rtx_pay_valid``, ``o_sess_evt_valid``
     - held low, the retransmit class and the RTO timer are not built

With an idle walker, the first block of a covered segment is counted free
four cycles after the acknowledgment, and each further block one cycle
later. For every port, ``o_free_blocks`` plus the ``o_sess_blocks`` of the
sessions installed on that port equals 2,048 in every cycle after
``o_init_done``.

Requirements on the neighbours
------------------------------

- The scheduler grants a segment only when the port and the session have
  the blocks it needs, and only after ``o_init_done``.
- The payload sum of a segment arrives in grant order, after its grant.
- Every granted new segment delivers its payload stream ending with
  ``last``. A committed segment delivers all of it, while an aborted or
  cancelled one may end early, and its unused reservation then goes back to
  the ring. The first beat comes after the grant cycle.
- A session is installed on the port that carries its segments.

Verification
------------

The testbench ``dv/unit/retx/tb_gsk_retx.sv`` drives both ports with random
segments, aborts, cancellations, frames of other classes, payload stalls and
acknowledgments, with sequence numbers that wrap. Its reference model keeps
the expected segment lists and block counts. At each checkpoint it compares
every count and reads every live segment back from the buffer RAMs along the
session lists. The test ``unit`` also fills the buffer, removes sessions,
races acknowledgments against commits, and resets in mid-traffic. The test
``withheld`` holds back the acknowledgments of one session while the others
run.
