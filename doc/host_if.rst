Host interface
==============

The host interface ``gsk_host_if`` owns the AXI4-Lite registers, the
statistics counters, the nanosecond counter and the two host streams. It is
built from the modules below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Function
   * - ``gsk_host_if_axil``
     - AXI4-Lite slave, one write and one read in service, requests passed on
       in the order they complete
   * - ``gsk_host_if_regs``
     - register file, session commands, template window, session readback,
       interrupts
   * - ``gsk_host_if_risk``
     - risk window: map, refusals and requests to the risk unit
   * - ``gsk_host_if_stats``
     - statistics counters of every unit
   * - ``gsk_host_if_time``
     - cycle counter and nanosecond counter
   * - ``gsk_host_if_rx``
     - host receive stream: record sources, priority FIFO and framer
   * - ``gsk_host_if_rx_fixed``
     - FIFO of fixed-length records (reports and session events)
   * - ``gsk_host_if_rx_raw``
     - raw frame store of one feed or port
   * - ``gsk_host_if_rx_pay``
     - store of records with a sequence word and payload bytes, used for
       session payload and for unacknowledged data
   * - ``gsk_host_if_tx``, ``gsk_host_if_tx_raw``
     - host transmit stream, staging of raw frames and session segments
   * - ``gsk_host_if_queue``
     - queue with its head in a register, for the raw prefetch and the
       staged session segments

Host receive stream
-------------------

Every record source has its own store, and a record is whole in its store
before the framer starts it. The framer sends the priority FIFO first
whenever it holds a record and serves the other sources round robin, one
record at a time.

The framer writes into a two-word output buffer. The first word drives
``o_hrx_tdata``, and the second takes the framer's word in a cycle where the
host holds ``i_hrx_tready`` low. The framer stops while the second word is
full, so its ready is a register and ``i_hrx_tready`` reaches only the buffer.
The buffer adds no cycle while the host is ready, and the stream keeps one
word a cycle after a stall.

A raw store writes the record's word count into the frame's descriptor
beside its byte count. The head descriptor is held in a register of its own
ahead of a descriptor FIFO of 31 entries, so a store holds 32 frames and
the pop of its data FIFO starts from registers only.

.. list-table::
   :header-rows: 1
   :widths: 26 22 22 30

   * - Source
     - Store
     - Depth
     - When the store is full
   * - unsent trigger reports, session events
     - priority FIFO
     - 8 records
     - held back at the source
   * - feed A and B raw, port 0 and 1 raw
     - raw store each
     - 512 words, 32 frames
     - frame dropped, ``HST_RX_DROP_RAW``
   * - session payload
     - payload store
     - 1,024 words, 8 records
     - never full, TCP receive checks ``o_pay_space`` first
   * - sent and abort reports
     - report FIFO
     - 8 records
     - report dropped, ``HST_RX_DROP_SENT`` or ``HST_RX_DROP_ABORT``
   * - unacknowledged data
     - unacked store
     - 512 words, 8 records
     - held back at the retransmit manager

Reports of unsent triggers enter through a two-entry FIFO, so
``o_trig_rpt_ready`` is a register and the report fields reach the record
FIFOs from flops. They take part in the priority arbitration together with
the ``NUM_SEV_SOURCES`` session event sources. Session events enter the
same way, through a two-entry FIFO per source. While the priority FIFO is
full, two events of each source therefore wait in the unit before the source
is held back, and TCP receive's session decisions stop only at its third
event. Reports of sent orders and
abort reports arrive on ports of their own without a ready (``i_sent_rpt``,
``i_abort_rpt``), at most one of the two per cycle. Each is registered on
input and in the next cycle goes to the report FIFO if there is room, or is
dropped and counted. A sent report is also discarded without a count when
``CTRL.SENT_RPT_EN`` is clear. A full priority FIFO therefore never holds back
a sent report, and the dedup front releases the entry of a sent order
whatever the host stream does.

The dedup front gives no port with ``OUT_OVERLOAD``, ``OUT_EXACT_FULL`` and
``OUT_POSSIBLE_DUP`` reports, because it keeps no session settings. For these
three outcomes bit 9 of ``INFO`` is taken from the host interface's own
session table when the record enters its FIFO. It is the session's port if the
session is installed, and zero otherwise. Every other report carries the port
of its done event.

No write pin of a RAM macro is driven from an input of the unit. A raw
store registers every beat of its feed or port on input, and its admission,
descriptor and data logic work on the registered beat, one cycle behind the
pins. The payload store and the unacked store take each word into a register
and write it to the RAM or to its prefetch slots in the next cycle. That
word counts in the store from the cycle it is taken, so the depths, the ready
and ``o_pay_space`` are those of the table above, and the word reaches the
head of its store one cycle later.

The unacked store holds the largest segment (1,460 bytes, 365 words), so a
segment can always complete once the store has drained, and a stalled
handoff cannot dead-lock the framer.

Host transmit stream
--------------------

The body words of a record are written into the session segment slots or the
raw frame store of their port one cycle after their beat on the stream, from
registers. A record commits three cycles after its last beat, so its last
word is in the RAM before the scheduler or the MAC can ask for it.

The staged session segments and the raw prefetch queue of each port keep
their head in a register of its own in front of a FIFO of the other entries
(``gsk_host_if_queue``), so ``o_hseg`` and ``o_raw_pay`` leave the unit from
flops and a pop loads only the head. A word that arrives while the FIFO is
empty goes straight to the head, so it is valid in the next cycle, as with
an ordinary FIFO. A raw frame starts prefetching into its queue of three
words when it is staged.

Statistics counters
-------------------

The 218 counters of the register map (6,976 bits) are kept in a RAM bank of
256 words of 32 bits behind ``gsk_ram_1r1w``. Pulses from every unit can
arrive in the same cycle, so each counter has an 11-bit pending count in flops
that every pulse increments in parallel. The two ``TST_BYTES`` counters add
the byte count of their port (``i_mac_bytes``, 0 to 4 a cycle) instead of a
pulse, and each risk counter adds the pulses of both ports' verdicts
(``i_risk_stat``, 0 to 2 a cycle). The 64 session reject counters take one
pulse each from ``i_risk_stat_reject``, all in the same cycle if need be. They
fill the block at 0xB00 with sessions 0 to 31 and the block at 0xB80 with
sessions 32 to 63. These pending counts and one bit per counter that records
whether its RAM word has been written since reset are the only flops of the
bank, because they are the only state updated in parallel.

A read-modify-write pipeline flushes one counter a cycle. In stage 0 it reads
the RAM word and takes the pending count, which restarts from the pulse of
that cycle. In stage 1 it adds the two and writes the sum back. A sweep visits
every counter once in 218 cycles, and a host read takes the place of the
sweep for one cycle and flushes the counter it reads, so the value returned
includes every pulse up to the cycle of the read. Host reads come at most
every other cycle, so no counter waits more than 436 cycles between
flushes. That is at most 1,744 bytes, which eleven bits cover. A flush of
the counter flushed in the cycle before takes the previous sum, because the RAM returns the old word for a
read of the word being written. A word that has not been written since reset
reads as zero, which clears the bank without a sweep, so counters read zero
from the first cycle after reset.

A counter read takes two cycles more than a read of a plain register.

Session commands
----------------

An install is checked against the staging registers in the cycle after the
``SESS_CMD`` write is taken. ``ENTRY_CAP`` and ``BLOCK_CAP`` are compared on
their whole register fields, and only an accepted value is cut to the width
of ``sess_cfg_t``. ``BLOCK_CAP`` must also cover the largest segment of the
session, ceil((``MSS`` + 16) / 64) blocks, because a head segment that needs
more blocks than the cap would never issue. A host payload segment holds at
most ``MSS`` bytes and an order at most 256, and 256 is the smallest
``MSS``. The block count is an add and a shift of ``S_MSS`` into a register.
That register is one cycle behind ``S_MSS``, which is enough because a
command reaches the check at least two cycles after the last staging write.

A removal in progress refuses ``TPL_CTRL`` and ``SESS_CMD`` writes. Its
``SEV_REMOVED`` event can be taken in the very cycle in which such a write
is refused, and then the event alone clears ``CMD_BUSY`` and the session's
install bit.

Sizes of the build
------------------

At the layout sizes (``GSK_LAYOUT_SIZES`` in ``gsk_pkg``) the register map
keeps the product's addresses and field widths, and only the number of
sessions, in-flight entries and blocks per port changes. Fields that reach
the scheduler narrower than in the register map are limited, never cut.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Item
     - Product sizes
     - Layout sizes
   * - ``CAPS``
     - 0x00804040
     - 0x00804010
   * - session reject counters
     - 0xB00 to 0xBFC
     - 0xB00 to 0xB3C, DECERR above
   * - ``SESS_CMD`` for a session past the last
     - none
     - SLVERR
   * - highest ``ENTRY_CAP`` of an install
     - 64
     - 16
   * - highest ``BLOCK_CAP`` of an install
     - 2,048
     - 512
   * - ``PORT_ENTRY_CAP`` seen by the scheduler
     - the field, above 64 as 64
     - the field, above 16 as 16
   * - ``ENTRY_RESERVE`` seen by the scheduler
     - the field
     - the field, 16 and above as 15
   * - session readback of sessions 16 to 63
     - not applicable
     - OKAY, the words of session ``s`` mod 16

A reserve of 15 still admits a trigger when all 16 entries are free, where
the register map's rule for a reserve of 16 or more would admit none. The
scheduler's reserve input has the width of an entry index, so the
difference stays.

Risk window
-----------

The register engine passes an access in 0x4000 to 0x47FF to
``gsk_host_if_risk``, which forwards it to the risk unit on
``o_risk_cfg_valid`` and ``o_risk_cfg_req`` with the byte offset in the window,
and takes the answer from ``i_risk_cfg_done`` and ``i_risk_cfg_rsp``, as the
template window does with the order builder. The request leaves a register
and is held until the done. A write with a strobe clear is a read of the word
followed by a write of the merged word, presented in the cycle after the
read's done.

Some accesses are answered in the unit without a request. An unused word of
the window answers DECERR. A write to the exposure readback, a ``RISK_CMD``
write with a strobe clear, and an exposure write (``RCMD_WRITE_EXP``) for a
session that the register file holds installed, which includes a session
under removal, answer SLVERR. Every other refusal comes from the risk unit
in ``err``, which includes a command whose index is past the last session.

The answer of the risk unit is registered in ``gsk_host_if_risk`` and then in
the engine's response register, so the AXI4-Lite response comes three cycles
after the done. ``CTRL.RISK_EN`` and ``CTRL.RISK_KILL`` go out in ``o_cfg``
straight from the ``CTRL`` register, which takes a write at the same edge as
the engine's response register, one cycle before the AXI4-Lite response. The
risk unit's input register therefore holds a new ``RISK_KILL`` in the cycle
of the write response.

The reject reason of a full trigger report or an abort report is taken from
``risk_reason`` of the report when its outcome is ``OUT_RISK`` or its reason
``ABORT_RISK``, and is zero otherwise.

Reset and initialization
------------------------

Every ready output of the host interface is low while ``i_rst_n`` is low. The
AXI4-Lite ready outputs and the ready of every FIFO are gated by
``i_rst_n`` itself, so an address or a record can be taken in the first
cycle after reset and none is taken during it. Plain registers and counters
can be read and written from that cycle. Session and template commands
answer SLVERR until ``INIT_DONE``, ``o_htx_tready`` stays low and the framer
starts no record, so records offered during the sweep wait in their stores.

Nanosecond counter
------------------

The counter is kept as a 32-bit low part (4 integer and 28 fraction bits)
and a 60-bit high part. The high part only selects between itself and its
increment on the carry of the low part, so no carry crosses the whole width
in one cycle. A load from ``NS_HI`` takes effect in the cycle after the write
response, with the fraction cleared.

Verification
------------

The unit testbench ``dv/unit/host_if/tb_gsk_host_if.sv`` drives every input of
the unit and checks it against its own models of the register map, the
counters and the records. Its cases include the reset values and access types
of every register, refused writes, session commands, templates, readback, the
nanosecond counter across a load and the rollover of its low word, counters
under random pulses, interrupts, every record type of the host receive stream
under random backpressure, a stopped host, the host transmit stream and a
reset in traffic. The install cases try every ``ENTRY_CAP`` above the entry
count, ``BLOCK_CAP`` at and above the blocks per port, and for ten values of
``MSS`` a ``BLOCK_CAP`` of ceil((``MSS`` + 16) / 64) and one less. A removal
event is moved one cycle at a time across a ``TPL_CTRL`` write sent 0, 1 or 2
cycles after the remove's response. The case passes only when the earliest
event lets the write through and a later one has it refused, so one delay puts
the event in the cycle of the refusal. The exported ``PORT_ENTRY_CAP`` and
``ENTRY_RESERVE`` are checked after reset and for values around the entry
count. The testbench takes its session numbers, counter block sizes and limits
from ``gsk_pkg``, so it also runs at the layout sizes. A behavioural responder
of the risk unit answers the risk window, and the risk cases cover the
``CTRL`` risk bits with ``RISK_KILL`` out by the write response, every
register of the window with partial writes, the refusals made here and by the
unit, an exposure write before and after a removal, the exposure readback, the
risk and session reject counters with every pulse high for several hundred
cycles, and the reason bits of every report kind.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Setting
   * - ``host_if_unit``
     - seed 1
   * - ``host_if_unit_seed2``
     - seed 2
   * - ``host_if_unit_vl``
     - seed 3, Verilator
   * - ``host_if_unit_macros``
     - seed 4, macro models (``GSK_MACROS``)
   * - ``host_if_unit_layout``
     - seed 5, layout sizes (``GSK_LAYOUT_SIZES``)
   * - ``host_if_unit_layout_vl``
     - seed 6, layout sizes, Verilator
