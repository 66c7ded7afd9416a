Synthesis
=========

The block is synthesized for the ASAP7 PDK at the slow corner, against one
312.5 MHz clock. The RAM wrappers are read with ``GSK_MACROS`` defined, so
every array over 4,096 bits becomes one or more fakeram or fakeregfile
macros, which synthesis keeps as black boxes timed by their Liberty models.
Smaller arrays are built from flip-flops. A memory over 4,096 bits that
does not go through a wrapper stops the run with an error.

Libraries
---------

=====================  ==================================================
Item                   Setting
=====================  ==================================================
Standard cells         7.5-track RVT, SS NLDM (AO, INVBUF, OA, SEQ, SIMPLE),
                       0.63 V and 100 C
Macros                 Liberty of the shapes in ``syn/macros/macros.f``
Units                  ps and fF, from the cell libraries, which are read
                       before the macros
Cells not used         ``*x1p*``, ``*xp*`` (smallest drives), ``SDF*``
                       (scan flip-flops), ``ICG*`` (clock gates)
Defines                ``GSK_MACROS``, ``SYNTHESIS``
=====================  ==================================================

The platform has macro Liberty at the typical corner only (0.7 V, 25 C), so
macro access and setup times in the results are typical figures.

Constraints
-----------

The constraints are in ``syn/gsk_toe.sdc``. The same file serves the full
design and each unit, because every top has the clock ``i_clk`` and the
reset ``i_rst_n``.

=====================  ==================================================
Constraint             Value
=====================  ==================================================
Clock ``core_clock``   3,200 ps on ``i_clk``
Input delay            960 ps maximum, 100 ps minimum, on every input
                       other than ``i_clk``
Output delay           960 ps maximum, 100 ps minimum, on every output
Input drive            ``BUFx2_ASAP7_75t_R``
Output load            2 fF
=====================  ==================================================

Every register resets synchronously, so ``i_rst_n`` is timed as a data input
with the same budgets as the other ports. It reaches data pins only, and its
fan-out tree is built in placement. The constraints contain no false path,
multicycle path or other exception.

In a unit run the port budgets stand in for the neighbouring units. A path
that starts at a unit input often starts at a register or a macro output in
the neighbour, which arrives well before 960 ps, so such paths are checked
again in the full design.

Running
-------

``make synth`` synthesizes the full design from ``rtl/gsk_toe.f``. Until that
file list exists, it synthesizes every unit whose ``rtl/UNIT.f`` exists.
``make synth-UNIT`` synthesizes one unit of the Makefile's ``UNITS`` list
(``make synth-dedup``, for example). ``SYNTH_THREADS`` sets the thread count
(4) and ``SYNTH_PATHS`` the number of endpoints in the timing report (2,000).
The synthesis tool and its script are described in ``tools/README.rst``.

A run writes into ``build/synth/UNIT`` (``build/synth/gsk_toe`` for the full
design) and fails if synthesis fails or a report is missing.

=====================  ==================================================
File                   Contents
=====================  ==================================================
``TOP.v``              Netlist
``synth.log``          Log of the run
``results.rpt``        Cells, registers, area, worst and total negative
                       slack
``area.rpt``           Total cell area
``cells.rpt``          Count and area by cell, macros included
``memories.rpt``       Memories built from flip-flops
``linked.rpt``         Macros as instantiated, before synthesis
``timing.rpt``         Worst endpoints, one full path each
``paths.txt``          Every reported path as slack, arrival, logic depth,
                       start and end
``summary.txt``        Figures and the three worst paths, one for each pair
                       of start and end registers
=====================  ==================================================

Slack is computed on estimated wires and ideal clocks, with buffer trees
counted on nets that reach eight or more data pins, as placement builds
them. Synthesis gives spare time back for area, so a small positive slack
on a unit that meets the clock does not by itself mark a critical path.
When ``linked.rpt`` lists more macros than ``cells.rpt``, the summary names
the macros that were removed, which happens when nothing reads a memory.

Results
-------

The full design was synthesized by ``make synth`` at the slow corner from
the current RTL. Slack is in ps, area in um2, and the figures are taken
before placement.

==========  ===================  =======  ========  ======  ============
Top         Cells                Area     Macros    TNS     Worst slack
==========  ===================  =======  ========  ======  ============
gsk_toe     705,928              225,854  233       0       +28
==========  ===================  =======  ========  ======  ============

The three worst paths of that run are the scheduler's registered head action
into its queue lengths (+28, 54 cells), the dedup front's entry status into
its report path (+76, 36 cells) and the scheduler's ready bits into its
in-flight count (+128, 41 cells). The margin is small, so placement may still
open these paths, and the layout run has not been made.

The unit runs by ``make synth-UNIT`` after the pipelining of the builder,
feed receive, TCP receive, TCP transmit and scheduler gave these worst
slacks for the units alone: feed receive +751, order builder +700, TCP
receive +725, TCP transmit +572 and trigger scheduler +136. The other units
are as first synthesized: dedup front +139, exact table +1,225, retransmit
manager +189. MAC transmit, with its arbiter's credits precomputed, gives
+510 with 3,733 cells (``make synth-mac_tx``). Its worst path starts at a
class length input, which arrives at 960 ps in the unit run, and no path
that starts at one of its registers is under +1,100.

The host interface gave +168 as first synthesized, on the path from the
trigger report input into the report FIFO. With trigger reports registered
at its input and the counters in a RAM bank, ``make synth-host_if`` gives
+560 against a target of at least +320, with 83,354 cells and 70
``fakeregfile_128x64`` macros (``doc/host_if.rst``). Its worst path is the
carry of the nanosecond counter's high part.

Feed receive, the dedup front and the exact table must each keep at least
+320 ps before placement. Their current figures are these.

================  ======================  =======  =====
Unit              Make target             Cells    Worst slack
================  ======================  =======  ============
feed receive      ``make synth-feed_rx``  12,206   +748
dedup front       ``make synth-dedup``    104,295  +374
exact table       ``make synth-exact``    5,363    +1,225
================  ======================  =======  ============

The dedup front reached its figure from +139 by choosing the header to
compare on input, so that the compare starts from a register, by writing the
copy words a cycle after the compare, and by registering the takeover pick
before its header read. The compare of a header with the 64 entry IDs into
the status of the allocated entry then limited it, and swung between +82 and
+431 with small changes elsewhere in the unit. The 64 ID comparisons are now
made a cycle early, on the ID that enters the compare register, so the
compare cycle starts from one equality bit per entry. The worst path now runs
from the entry status through the exact-table report pick into the report
store's read. The takeover header
store (64 x 41 bits) and the arrival store (64 x 24 bits) are below 4,096
bits and are built from flip-flops.

The order builder, TCP receive and MAC transmit were synthesized again from
the current RTL, each with a target of at least +320 ps alone.

==============  =====================  ======  ======  ====
The retransmit manager with its read path, timer wheel and drain was
synthesized alone by ``make synth-retx``.

==========  ===================  =======  ========  ======  ============
Top         Cells                Area     Macros    TNS     Worst slack
==========  ===================  =======  ========  ======  ============
gsk_retx    127,471              141,686  160       0       +326
==========  ===================  =======  ========  ======  ============

The data RAMs of both ports are now read, so all 32 ``fakeram7_256x256``
macros stay, with 128 ``fakeregfile_128x64`` macros for the block links, the
second link copies, the segment tables and the free-block rings. The
duplicate ACK is registered before its count is looked up, which takes the
input off the worst path. The worst path now runs from the walker's session
register into the pending walk bits, followed by the data RAM read into the
acknowledged check of the selected segment (+357) and the retiring segment
into the session tails (+423). The full design has not been synthesized
again with this unit.
=======
The trigger scheduler was synthesized again by ``make synth-sched`` after
its split into modules, the two-cycle offer and its retiming. Its target
for the unit alone is a worst setup slack of +320 ps before placement.

===================  =======  ======  ===========  ======  ============
Top                  Cells    Area    Register     TNS     Worst slack
                                      memories
===================  =======  ======  ===========  ======  ============
gsk_trigger_sched    280,069  37,165  1 (912 b)    0       +275
===================  =======  ======  ===========  ======  ============

The target is missed by 45 ps. The three worst paths of that run are the
pick from a ready bit into the popped queue's head (+275, 40 cells), the
enqueue into the node's queue tag (+279, 16 cells) and the enqueue into the
ready bits (+314, 25 cells). The full design has not been synthesized again
with this scheduler.

In ``gsk_retx`` the data RAM of each order port (``u_data_ram``, 4,096 x
256 bits) is written but never read, so synthesis removes its 32
``fakeram7_256x256`` macros. The other memories of every unit map to
macros.

MAC transmit and host interface in the full design
--------------------------------------------------

Two path groups of these units were under +320 ps in the full design, although
the unit runs gave them far more slack. The MAC arbiter now holds the credit
of each class's next visit and its differences in registers, formed a cycle
ahead for every outcome of the pick. A raw store of the host interface keeps
its head descriptor and the record's word count in registers, and the host
receive stream has a two-word output buffer, so ``i_hrx_tready`` no longer
reaches the stores' pops. ``make synth`` was run once after these changes.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Path group
     - Before
     - After
     - Target
   * - ``u_mac_tx.u_arb.ptr_r`` into ``u_arb.deficit_r``, both ports
     - +202
     - above +769
     - at least +320
   * - raw store ``u_desc.rd_ptr_r`` into ``u_data.ram_count_r``
     - +269
     - above +769
     - at least +320

Neither group is among the 2,000 paths that the run reports, whose last is at
+769. The only host interface paths reported run from the nanosecond
counter's cycle register into the scheduler's token credits (+517 and
above). The worst slack of that run is -50 ps, with 486 of the 2,000 paths
under +320, all from the scheduler's ready bits into its queue heads (447
paths), the dedup front's entry status into the scheduler's read deadline
and the dedup front's arrival copy into the scheduler's enqueue kill. The
same scheduler RTL gave +177 on the same path group in an earlier run that
had the MAC change and only the first of the host interface changes, so that
group moves by about 200 ps between runs.
