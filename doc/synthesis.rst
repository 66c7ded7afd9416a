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

Every figure below was taken before placement at the slow corner, slack in
ps and area in um2. Each unit has a target of at least +320 ps alone, and the
full design the same, a tenth of the period.

``make synth`` on the full design gives a worst setup slack of +120 ps
(349,466 um2), short of the +320 ps target. Its worst path runs in TCP
transmit's event pipeline from the valid bit of its second stage into the
window announcement, and the scheduler's pick from its ready bits into a
port's offer register follows at +149. Earlier runs during the same work gave
+28, +80, +120, +90, +19 and -50 as the scheduler, the MAC and the dedup front
were restructured, and paths whose logic had not changed moved by up to about
200 ps between runs.

The units alone:

=======================  =========================  ============
Unit                     Make target                Worst slack
=======================  =========================  ============
feed receive             ``make synth-feed_rx``     +748
dedup front              ``make synth-dedup``       +572
exact table              ``make synth-exact``       +1,225
trigger scheduler        ``make synth-sched``       +203
order builder            ``make synth-build``       +696
TCP transmit             ``make synth-tcp_tx``      +515
retransmit manager       ``make synth-retx``        +350
TCP receive              ``make synth-tcp_rx``      +795
MAC transmit             ``make synth-mac_tx``      +510
host interface           ``make synth-host_if``     +560
=======================  =========================  ============

A unit run times the paths that cross its ports against the 960 ps port
budgets, so a path between two units can have far less slack in the full
design than in either unit alone. The dedup front compares the 64 entry IDs
a cycle early, on the ID that enters its compare register, and feed receive
gives its header event from logic, so that path is timed only in the full
design. The scheduler keeps the arrival cycle of every entry in its own
register array, read through the dedup front's port. Each of its queues
keeps the node behind the head in a register, so the pick from ``ready_r``
reaches the queue heads without a next-pointer read. The worst
path into the heads has +696 ps in ``make synth-sched`` (depth 14, from an
input), and none of the 2,000 worst paths of ``make synth`` ends there. In
``make synth`` the scheduler's worst path is the pick from ``ready_r`` into
the port's offer register, with +149 ps (depth 44). The retransmit manager
now reads its data RAMs, so all 32 ``fakeram7_256x256`` macros stay. Between
runs of successive versions of one unit, paths whose logic was not changed
moved by up to about 100 ps, so a small margin over the target is not firm.
