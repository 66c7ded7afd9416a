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

The unit figures below were produced by ``make synth-UNIT`` and the full
design by ``make synth``, at the slow corner. Slack is in ps, area in um2.

==========  ===================  =======  ========  ======  ============
Unit        Top                  Cells    Area      Macros  Worst slack
==========  ===================  =======  ========  ======  ============
feed_rx     gsk_feed_rx          12,234   1,718     0       43
dedup       gsk_dedup            80,003   31,601    28      139
exact       gsk_exact_table      5,363    47,700    14      1,225
sched       gsk_trigger_sched    258,234  33,506    0       -308
build       gsk_order_build      39,046   17,308    11      -261
tcp_tx      gsk_tcp_tx           97,901   14,740    4       -266
retx        gsk_retx             46,670   33,083    96      189
tcp_rx      gsk_tcp_rx           70,706   14,780    16      -35
mac_tx      gsk_mac_tx           2,157    294       0       256
host_if     gsk_host_if          89,870   30,281    64      168
Full        gsk_toe              711,320  226,118   233     -594
==========  ===================  =======  ========  ======  ============

The full design misses the clock. Its worst paths, by unit, are these:

=======  ===========  =====  ========================  ===========================
Unit     Worst slack  Cells  Start                     End
=======  ===========  =====  ========================  ===========================
sched    -594         67     ``act_r``                 ``u_queues.next_r``,
                                                       ``sess_ent_r``,
                                                       ``port_ent_r``
build    -250         73     ``u_sum.term_r``          ``u_sum.o_psum``
tcp_tx   -220         52     ``u_event.s1_event``      ``u_event.s1_event``
feed_rx  -194         57     ``u_xgmii.o_sof``         ``u_trig.udp_sum_r``
tcp_rx   -166         57     ``u_xgmii_rx.o_sof``      ``u_parse.tcp_sum_r``
=======  ===========  =====  ========================  ===========================

Paths inside a unit lose more in the full design than in the unit run,
because the wire and clock tree estimates grow with the design. The paths
from unit inputs that miss in the unit runs of ``gsk_order_build``
(``i_fld_rd_data``) and ``gsk_tcp_tx`` (``i_rcv_nxt``) are not among the
worst in the full design.

In ``gsk_retx`` the data RAM of each order port (``u_data_ram``, 4,096 x
256 bits) is written but never read, so synthesis removes its 32
``fakeram7_256x256`` macros. The other memories of every unit map to
macros.
