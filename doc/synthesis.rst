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
design, every unit and every layout run. Each port is either a block pin or a
unit port. A block pin keeps its name in the unit that owns it, so the file
tells the two apart by name, and every port that is not a block pin faces
another unit.

=====================  ==================================================
Constraint             Value
=====================  ==================================================
Clock ``core_clock``   3,200 ps on ``i_clk``
Port delay reference   the ideal edge before the clock tree, the clock at
                       a register of median insertion delay after it
Block pin inputs       960 ps maximum, 100 ps minimum (``i_rst_n``,
                       XGMII receive, AXI4-Lite and AXI4-Stream inputs)
Block pin outputs      960 ps maximum, -100 ps minimum (XGMII transmit,
                       AXI4-Lite and AXI4-Stream outputs, ``o_irq``)
Unit skew allowance    20 ps on each side of a path between units (40 ps
                       between two units)
Unit inputs            820 ps maximum, 30 ps minimum
Unit outputs           2,420 ps maximum, -70 ps minimum
Arrival entry          1,420 ps maximum output delay on the scheduler's
                       ``o_arrival_entry``, 1,820 ps maximum input delay
                       on the dedup front's ``i_arrival_entry``
Host segment ready     1,820 ps maximum output delay on the scheduler's
                       ``o_hseg_ready``, 1,420 ps maximum input delay on
                       the host interface's ``i_hseg_ready``
Host segment data      2,020 ps maximum output delay on the host
                       interface's ``o_hseg`` and ``o_hseg_rd_data``,
                       1,220 ps maximum input delay on the scheduler's
                       ``i_hseg`` and the order builder's
                       ``i_hseg_rd_data``
Input drive            ``BUFx2_ASAP7_75t_R``
Output load            2 fF
=====================  ==================================================

The block pins face the PCS and the host, which register both sides, so
each gets 30 % of the period outside the block. For hold, every block input
counts on its sender holding it for 100 ps after the clock edge at the pin
(a minimum input delay of 100 ps). Every block output must likewise hold
its value for 100 ps after that edge (a minimum output delay of -100 ps).
The XGMII receive pins are
block pins in feed receive and TCP receive, the XGMII transmit pins in MAC
transmit, and the AXI pins and the interrupt in the host interface.

A path between two units is split at the port. The driving unit must bring
its output from a register to the port within the first 800 ps of the
cycle, which its output delay of 2,400 ps enforces, and the receiving unit
gets the other 2,400 ps, which its input delay of 800 ps leaves to it. The
output delay of the driver plus the input delay of the receiver is one
period on every path between units, so two units that meet their
constraints alone also meet the clock together, apart from the wire between
them. A quarter of the period is ample for a clock-to-output delay, an
inverter and port buffering, and leaves room for a gate or two, while a
unit output that is driven through deeper logic fails in its own unit run.
For hold, every unit output must hold its value for 50 ps after the edge
(a minimum output delay of -50 ps), and every unit input counts on that
(a minimum input delay of 50 ps).

The split is counted from the clock at the registers, not from the clock
pin. In the block, a balanced clock tree gives the registers of every unit
the same insertion delay, so a driving unit's output starts that much after
the edge at the root, and the receiving unit's registers capture that much
after the next one. A unit laid out alone has only its own tree, so the
layout flow stands in for the others with the unit's own clock. Once the
unit's clock tree is built, it takes the register clock pin whose insertion
delay at the slow corner is the median of the unit's registers and counts
every port delay from the clock's arrival at that pin
(``set_input_delay -reference_pin``). The latency is therefore the unit's
own median insertion delay, at each corner, and it is written to the log of
the clock tree step. A fixed latency on a virtual clock was not used,
because it holds one value for both corners while a tree at the fast
corner takes about half the time, so every output would need hold buffers
there. Before the clock tree, in synthesis and placement, the clock is
ideal and the reference is the edge itself. The units' sign-off assumes a
top-level clock tree with at most 40 ps between the insertion delays of any
two units. Each side of a path between units takes half of that on top of
the split. Its maximum input and output delays are 20 ps larger and its
minimum ones 20 ps smaller, so the two sides together cover 40 ps between
the driver's clock and the receiver's.

Two scheduler outputs are decoded from unit inputs in the same cycle, so
they cannot leave within 800 ps of the edge. ``o_arrival_entry`` is the
priority encode of the dedup front's entry status (``i_ent_status``), and
``o_hseg_ready`` is low whenever ``i_enq_valid`` is asserted. These two
port pairs take a per-port split instead of the unit budgets. The
scheduler's output may leave 1,800 ps after the edge for the arrival entry
and 1,400 ps after it for the host segment ready, and the receiving unit's
input delay is raised to the same figure, so the two delays still add up to
one period. The receivers have the rest of the cycle for short logic. The
dedup front indexes its arrival-cycle array, built from flip-flops, and the
active copy in its status table, and the host interface pops its staged
host segment FIFO. Registering either output would add a cycle to the
arrival read or to the host segment handshake, and the split was chosen to
avoid that.

Every register resets synchronously, so ``i_rst_n`` is timed as a data input
with the block pin budgets. It reaches data pins only, and its fan-out tree
is built in layout. The constraints contain no false path, multicycle path
or other exception.

Running
-------

``make synth`` synthesizes the full design from ``rtl/gsk_toe.f``.
``make synth-UNIT`` synthesizes one unit of the Makefile's ``UNITS`` list
(``make synth-dedup``, for example). ``SYNTH_THREADS`` sets the thread count
(3) and ``SYNTH_PATHS`` the number of endpoints in the timing report (2,000).
The synthesis tool and its script are described in ``tools/README.rst``.

A run writes into ``build/synth/UNIT`` (``build/synth/gsk_toe`` for the full
design) and fails if synthesis fails or a report is missing.

``make synth-cells-UNIT`` synthesizes one unit with every submodule kept, and
writes the cells and area of each module, without those of its submodules,
to ``build/synth-cells/UNIT/cells_by_module.txt``. Logic is still optimized
across the module borders and then assigned to the modules, so the total is
within a few tenths of a percent of ``make synth-UNIT``. The run fails when
the module counts do not add up to the total. ``SYNTH_CELLS_DEFINES``
adds defines (``GSK_LAYOUT_SIZES`` for the layout sizes).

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
``outputs.rpt``        Worst path into every output
``logic_outputs.txt``  Outputs whose worst path passes a gate other than an
                       inverter or buffer after its register (``logic``),
                       or starts at an input (``input``)
``estimate.rpt``       Latest paths of the estimate that synthesis sized
                       against, four of each kind
``summary.txt``        Figures, the three worst paths, one for each pair
                       of start and end registers, and the outputs of
                       ``logic_outputs.txt``
``stages/``            The design at inner stages of synthesis, which guides
                       the equivalence check
=====================  ==================================================

Synthesis times setup alone and places no hold buffer. ``make synth-check``
times the netlist of ``make synth`` for hold at the fast corner (FF, 0.77 V,
25 C) with the same constraints and ideal clock. It prints one line with the
worst setup slack at the slow corner, the worst hold slack at the fast
corner, and the worst hold slack into the write data pins of the RAM macros
and into the block outputs. It fails if either of the first two is
negative.

Hold into the macro write data is timed and reported first, and then taken
out of the hold check by a false path in ``syn/hold.tcl``. The macro Liberty
gives one flat hold time of 50 ps at the typical corner, and a flip-flop
that drives the write data with no gate between misses it by a few ps at
the fast corner. The layout flow repairs hold on these paths with buffers,
which synthesis cannot place. The exception is in the hold check alone, not
in ``syn/gsk_toe.sdc``, so layout still sees and repairs these paths. Hold
into the block outputs is reported and taken out in the same way, because
a register that drives its output pin through no gate cannot hold 100 ps
past an ideal clock edge. The layouts of MAC transmit and the host
interface repair and sign off that hold.

Slack is computed on estimated wires and ideal clocks, with buffer trees
counted on nets that reach eight or more data pins, as placement builds
them. Synthesis gives spare time back for area, so a small positive slack
on a unit that meets the clock does not by itself mark a critical path.

Synthesis sizes the netlist against its own estimate of the layout, with a
clock tree, wires of a rough placement and the buffers that it expects
layout to place, and not against the report. The two differ most on paths
through wide nets that a single gate drives. Without a margin, a full-design
run that met the clock by that estimate with 4 ps to spare missed it in the
report by 179.9 ps (-5,775.1 ps in all), from the scheduler's registered
template lookup through nets of fan-out 24 to 103 into the ready bits, and
the worst slack of the full design moved by about 200 ps between RTL
versions that differed only in logic elsewhere. The full design is
therefore built with a setup margin of 320 ps, a tenth of the period
(``SYNTH_FULL_MARGIN`` in ``syn/synth.mk``), which the build must keep by its
estimate. On that RTL the margin gave +338.5 ps with 66 more cells. The
margin is removed before the reports, so every figure is timed against the
constraints as read. The units are built without a margin, and so is the
synthesis inside ``make pnr-UNIT``. Building every buffer tree for timing
(-187.0 ps) and a fan-out limit of 20 on the design (-15.3 ps, 37,417 more
cells) did not close the same path.
When ``linked.rpt`` lists more macros than ``cells.rpt``, the summary names
the macros that were removed, which happens when nothing reads a memory.

Results
-------

Every figure below was taken before placement, slack in ps and area in um2.
Each unit has a target of at least +320 ps alone, and the full design the
same, a tenth of the period.

``make synth`` on the full design gives 978,315 cells (368,665 um2) and
meets the clock at the slow corner with a worst setup slack of +175.2 ps,
from the quantity register of the risk check's first multiply stage into
its cross-product register (depth 45). This is the run on commit
``788cf4a``, whose RTL is that of this tree.

``make synth-check`` on the same netlist gives a worst hold slack of
+5.2 ps at the fast corner. Into the macro write data the worst hold slack
is -1.5 ps, and into the block outputs -59.6 ps. These paths are left to
layout as described above.

The units synthesized alone with the unit budgets give the figures below.
The rows of the scheduler and the retransmit manager were taken from the
synthesis step of ``make pnr-sched`` and ``make pnr-retx``, which runs as
``make synth-UNIT`` does, on the RTL that ships. The other rows were taken
on RTL whose unit sources have not changed since.

=======================  =========================  ========  ============  ==========================
Unit                     Make target                Cells     Worst slack   Worst path
=======================  =========================  ========  ============  ==========================
feed receive             ``make synth-feed_rx``     12,478    +308          into ``o_hdr_valid``
dedup front              ``make synth-dedup``       110,330   +200          ``i_done`` to the report
                                                                            stage's ID register
exact table              ``make synth-exact``       6,054     +492          into ``o_init_done``
trigger scheduler        ``make synth-sched``       261,452   +189          ``i_ent_status`` to the
                                                                            takeover's source
                                                                            register
order builder            ``make synth-build``       36,973    +310          into ``o_fld_rd_valid``
TCP transmit             ``make synth-tcp_tx``      113,684   +229          ACK-due pick to a port's
                                                                            void flag
retransmit manager       ``make synth-retx``        130,439   +533          walk pending bit to the
                                                                            read enable of the segment
                                                                            RAM
TCP receive              ``make synth-tcp_rx``      78,706    +328          into ``o_pay_desc``
MAC transmit             ``make synth-mac_tx``      3,795     +560          ``i_new_pay_valid`` to the
                                                                            payload readies
host interface           ``make synth-host_if``     85,116    +395          into ``o_hoff_idle``
=======================  =========================  ========  ============  ==========================

The exact table, the retransmit manager, TCP receive, MAC transmit and the
host interface reach the +320 ps target. Feed receive, the dedup front, the
scheduler, the order builder and TCP transmit meet the clock short of the
target. The scheduler's worst path runs from the entry status input
through the takeover's entry pick into its source register (depth 37). Its
frame end reaches its queues one cycle later than the takeover's removal of
a node (scheduler page). In TCP
transmit the worst path runs from the registered due flags of the ACK unit
through the round-robin pick at a grant into the void flag of the port's
header pipeline (depth 54). The same path had +393 ps in a run in which only
the readback mask of the event pipeline differed, so its slack moves with
area recovery elsewhere in the unit. The event pipeline's worst path, into
the window announcement register, has +870 ps. In the dedup front the worst
path runs from ``i_done`` through the read mux of the 64 entry IDs into the
report stage's ID register (depth 23), where the select of the mux drives
over 100 gates at small sizes. The unsent report output ``o_trig_rpt``
leaves from a register.

Scheduler cells by module
~~~~~~~~~~~~~~~~~~~~~~~~~

The table compares wide and narrow session heads, each measured with
``make synth-cells-sched`` at the product's sizes on an RTL whose ``o_done``
leaves without a register. The narrow heads are those of the RTL that
ships. ``make synth-sched`` gave 340,924 cells with the wide heads and
246,332 with the narrow heads and ``o_done`` registered. Linking a takeover
copy into its new queue at the takeover brought it to 259,288, and the
requeue one cycle after the frame end and the exact drain count to the
261,452 of the unit table above.

===============================  ==========  ==========
Module                           Wide heads  Narrow
===============================  ==========  ==========
``gsk_sched_head``               106,562     20,998
``gsk_trigger_sched`` (own)      95,366      84,217
``gsk_sched_queues``             42,775      42,636
``gsk_sched_entries``            36,651      35,991
``gsk_sched_window``             34,556      34,781
``gsk_sched_session``            10,571      10,670
``gsk_sched_port`` (two)         8,518       9,098
``gsk_sched_done_fifo`` (two)    3,777       3,696
``gsk_sched_action``             1,481       1,388
``gsk_sched_hseg``               639         638
``gsk_rr_arb`` (three)           748         753
total                            341,644     244,866
===============================  ==========  ==========

The head module looks up template lengths and slot counts on two shared
ports (scheduler page, head evaluation), and each entry keeps only a live
read of its template's enable. Each session head reads only the code and
length of its head node and forms the block count from the length, and the
copy, template and patch count of an order are read by the picked entry
after the pick. With wide heads each of the 64 entries looks up the length
and slot count of its template from all 128 templates in every cycle, and
each of the 64 session heads reads a 31-bit summary of its head node through
a 72-way multiplexer, which makes most of the head module's cells. The top
module's own logic is smaller with narrow heads because its per-session head
registers and the pick multiplexers are narrower.

The other modules differ little between the two columns. The largest of
them hold the queues' next-node reads behind every queue's second node
(65 reads of 72 links), the stale check of every entry (age, deadline and
arrival per entry) and the template hold, and the window, ``issue_nxt``,
usable window and token credit of every session, which the ready bits need
in every cycle.

With the split of the two scheduler port pairs, a scheduler RTL without
the requeue one cycle after the frame end and the exact drain count gave
+316 ps (depth 14) from ``i_ent_status`` to ``o_arrival_entry`` and +286 ps
from ``i_enq_valid`` to ``o_hseg_ready`` in ``make synth-sched``. Under the
unit budget, against a required time of 800 ps, these paths miss (-469.6 ps
at depth 10 and -83.2 ps on one scheduler RTL), which is why they are
split.
On the receiving side the worst path of ``make synth-dedup`` from
``i_arrival_entry`` has +638 ps, into the read register of the
arrival-cycle array. In ``make synth-host_if`` the worst path from
``i_hseg_ready`` has +635 ps (depth 9), into the FIFO behind the head
register of the staged segment queue.

The host interface's segment read data (``o_hseg_rd_data``) leaves through
the bank mux behind the segment macros, and the staged host segment
(``o_hseg``) from the head register of its queue. These two port pairs are
split at 1,200 ps. In a variant in which ``o_hseg`` left through the read
mux of its queue, both met the unit budget by +252 ps before placement, but
the layout of the host interface missed them by up to 161.5 ps at the slow
corner. The scheduler and the order builder take them into registers after
little logic. None of the 2,000 worst paths of
``make synth-sched`` starts at ``i_hseg`` (the last of them has +385 ps) and none
of those of the synthesis in ``make pnr-build`` starts at ``i_hseg_rd_data`` (the least
has +1,140 ps). With the split, ``make synth-host_if`` gives +601 ps into
``o_hseg_rd_data``.

A unit run times its ports against the unit budgets above, so a path between
two units is checked in both runs, each against its share of the period. The
summary of each run names the outputs that leave through logic rather than
straight from a register. Such an output uses the driving unit's 800 ps, and
it fails where its logic does not fit. The worst slack of each such output
is in ``outputs.rpt``.

=======================  ==================================================
Unit                     Outputs through logic (from an input)
=======================  ==================================================
feed receive             ``o_hdr`` (+543), ``o_hdr_valid`` (+308)
dedup front              ``o_action_done_ready``, ``o_arrival``,
                         ``o_fld_rd_data``, ``o_frame_done_ready``,
                         ``o_xscrub_valid``
exact table              none
order builder            ``o_cfg_done``, ``o_fld_rd_copy`` (+359),
                         ``o_fld_rd_entry`` (+359), ``o_fld_rd_valid``
                         (+310), ``o_pay``
trigger scheduler        ``o_stat`` (+611), ``o_arrival_entry`` (+316),
                         ``o_hseg_ready`` (+286) (the last two from inputs)
host interface           ``o_hoff_idle``, ``o_hoff_ready``,
                         ``o_hseg_rd_data``, ``o_pay_ready``,
                         ``o_pay_space``, ``o_raw_pay_valid``,
                         ``o_raw_tx_valid``, ``o_sess_rd_valid``,
                         ``o_tpl_cfg_valid``,
                         ``o_axil_arready``, ``o_axil_awready``,
                         ``o_axil_wready``, ``o_htx_tready`` (the last four
                         from inputs)
TCP transmit             ``o_ack_evt_ready`` (+582), ``o_rd_state`` (+458)
retransmit manager       ``o_init_done`` (+567), ``o_rtx_req_valid`` (+599),
                         ``o_rtx_pay_valid`` (+620)
TCP receive              ``o_ack_evt_valid``, ``o_ack_force_valid``,
                         ``o_pay``, ``o_pay_valid``, ``o_pay_first``,
                         ``o_pay_desc``, ``o_raw``, ``o_raw_valid``,
                         ``o_sess_close_valid``, ``o_sess_evt_valid``
MAC transmit             none
full design              ``o_axil_awready``, ``o_axil_wready``,
                         ``o_axil_arready`` (from ``i_rst_n``),
                         ``o_htx_tready``
=======================  ==================================================

The scheduler's figures in this table are those of the RTL that ships
without its requeue one cycle after the frame end and its exact drain
count. In the
unit runs only the scheduler and the host interface have outputs that
follow inputs. The host interface's four are block pins with 960 ps on
each side (``o_axil_awready``, ``o_axil_wready`` and ``o_axil_arready``
+908 ps, ``o_htx_tready`` +1,385 ps), and the scheduler's two are the split
port pairs above.
