Layout
======

The block is laid out unit by unit on the ASAP7 PDK by the stock
OpenROAD-flow-scripts flow, because the full design of about 850,000 cells (``make synth``) is
too large for one layout run. Each unit is synthesized alone with the
constraints of the full design (see the synthesis page), and its netlist is
placed, given a clock tree, routed and timed at both corners. The router,
the synthesis tool and their versions are given in ``tools/README.rst``.

The settings are in ``pnr/config.mk``, which the flow reads as its design
configuration, and the constraints are ``syn/gsk_toe.sdc``. Both are the same
for every unit, apart from the floorplan of the dedup front, the density
of the scheduler and the macro halo of the retransmit manager (see the
sections on these units below). The Makefile passes the unit's name,
top module and netlist.

=========================  ==================================================
Setting                    Value
=========================  ==================================================
Platform                   ``asap7``, 7.5-track RVT cells
Corners                    ``WC`` (SS, 0.63 V, 100 C) for every step, ``WC``
                           and ``BC`` (FF, 0.77 V, 25 C) for timing
Macros                     the fakeram and fakeregfile shapes that the
                           netlist instantiates (``ADDITIONAL_LEFS``,
                           ``ADDITIONAL_LIBS``), placed by the flow's macro
                           placer with a 2 um halo (6 um for the
                           retransmit manager), then moved onto the via
                           grid of their pins (``pnr/macro_pins.tcl``)
Core utilization           40 %, placement density 0.60 (0.50 for the dedup
                           front and the scheduler)
Pins                       every track of M4 and M6 (horizontal) and of M5
                           and M7 (vertical), because the units carry wide
                           buses between them
Hold margin                40 ps (``HOLD_SLACK_MARGIN``)
Port delay reference       a flip-flop clock pin of median insertion delay,
                           set after the clock tree (``pnr/unit_clock.tcl``)
Threads                    3 (``PNR_THREADS``)
=========================  ==================================================

The platform has macro Liberty at the typical corner only, so macro timing
is typical at both corners. The macros have no layout in the platform's GDS
(``GDS_ALLOW_EMPTY``).

Clock reference
---------------

The constraints count every port delay from the clock at the unit's
registers, with a skew allowance between units (synthesis page,
Constraints). Before the clock tree the clock is ideal and the reference is
the clock edge. Once the tree is built, ``pnr/unit_clock.tcl`` runs in
place of the repair that the flow's clock tree step would make
(``SKIP_CTS_REPAIR_TIMING``). It sorts the clock pins of the unit's
flip-flops by their clock arrival at the slow corner, takes the median pin
as the reference, reads the constraints again with that pin, and then
makes the setup and hold repair and the detailed placement of the step.
Every later step reads the constraints with the reference, so each corner
counts the port delays from the arrival at that pin at its own corner. The
log of the clock tree step names the reference pin and the spread of the
flip-flops' insertion delay.

Hold is repaired with a margin of 40 ps in every unit. The clock arrival at
the reference pin is estimated before routing, and in runs of the exact
table and the retransmit manager it moved by up to 32 ps at the fast
corner once the clock wires were extracted, which moved the hold
requirement of every unit output with it. With the earlier margin of 20 ps
both units missed hold at the fast corner on a unit output (-12.3 ps and
-2.5 ps).

Sizes
-----

Every unit is laid out at the product's sizes, and only such a run gives
the unit's results. With the define ``GSK_LAYOUT_SIZES``, ``gsk_pkg`` gives
the smaller layout sizes below, and every other size stays the product's.
A run at the layout sizes takes a fraction of the time and is kept as a
quick check of the settings on the three largest units.

============================================  =======  ======
Size                                          Product  Layout
============================================  =======  ======
Sessions (``NUM_SESSIONS``)                   64       16
In-flight entries (``NUM_ENTRIES``)           64       16
Retransmit blocks per port (``NUM_BLOCKS``)   2,048    512
============================================  =======  ======

At the layout sizes ``CAPS`` reads 0x00804010, an install is refused when
``ENTRY_CAP`` is above 16 or ``BLOCK_CAP`` above 512, ``ENTRY_RESERVE`` of
16 or more acts as 15, a trigger whose
session byte is 16 or above is malformed, as one with bit 6 or 7 set is at
the product's sizes, a trigger report's ``SOURCE`` holds bits 3:0 of the
session byte where the product's holds bits 5:0, and the session readback words of sessions 16 to 63
answer OKAY with free data. The register map, the counters and the timing
rules are otherwise those of the product, with only the session, entry and
block counts smaller.

``make pnr-quick-UNIT`` lays out one unit at the layout sizes, and
``make pnr-quick`` the units of ``PNR_QUICK_UNITS`` (the dedup front, the
trigger scheduler and the retransmit manager). These runs work in
``build/pnr-quick`` and ``build/equiv-quick``, so they never replace a run
at the product's sizes. Each run records its size, ``whole`` or ``reduced``,
and the results table shows it. ``make pnr-table`` fails every unit whose
run is not ``whole``, and ``make pnr-quick-table`` every unit whose run is
not ``reduced``. ``make pnr`` refuses a non-empty ``PNR_REDUCED``, the list
of units that the quick targets lay out at the layout sizes.

A layout run synthesizes its unit into its own folder, with the define
where the run is at the layout sizes, so ``make synth-UNIT`` keeps the
product's sizes. The equivalence check reads the sources with the same
define. The top-level tests of ``dv/tests.list`` whose names end in ``_sizes`` or
start with ``tl_sizes`` run the whole block at the layout sizes, and the
host interface's unit test has a layout-size line. Lint and the formal
proofs run at the product's sizes only.

Checks
------

A unit passes when all of these hold:

- the flow ran to its end and wrote the final netlist, DEF, GDS and SDC,
- every signal net with two or more pins has a wire,
- the router's DRC report lists no violation,
- every port but the clock has a minimum and a maximum delay, counted from
  the reference pin, in the final SDC,
- each input of every XOR and XNOR cell type in the unit has a timed setup
  and hold path at ``WC`` and at ``BC`` (see the fast-corner arcs below),
- no path has negative setup or hold slack at ``WC`` or at ``BC``, after
  extraction, with the clock at 312.5 MHz and the minimum and maximum port
  delays of the constraints,
- the routed netlist is proved equal to the unit's sources.

The flow's final step runs ``pnr/signoff.tcl``, which writes the worst setup
and hold slack at each corner, every failing path, the count of nets
without a wire and the worst slack through each input of the XOR and XNOR
cells to ``6_signoff.rpt``. ``pnr/check.py`` reads that report, the
router's DRC report, the pins of the final DEF, the port delays of the final
SDC and the cell count of synthesis, prints one ``PASS`` or ``FAIL`` line and
writes ``result.json`` into the run's folder. A missing report, a line that
it cannot read or a flow that stopped fails the unit. A flow that runs past
``PNR_TIMEOUT`` (4 hours) is stopped and fails.

The equivalence check proves each routed netlist equal to the unit's
sources, with the RAM macros compared at their pins. Only a proof passes; a
difference, an undecided run or a run that cannot start fails. Where the
sources leave a value open (an x), the netlist may take any value there.

Running
-------

========================  ======================================================
Target                    Action
========================  ======================================================
``make pnr``              synthesis, layout and equivalence of every unit at the
                          product's sizes, then the results table
``make pnr-UNIT``         synthesis and layout of one unit (``make pnr-dedup``)
``make equiv-UNIT``       equivalence of one unit, after ``make pnr-UNIT``
``make equiv``            equivalence of every unit laid out
``make pnr-table``        the results table of the runs in ``build/pnr``
``make pnr-quick-UNIT``   layout and equivalence of one unit at the layout
                          sizes, then its row of the quick table
``make pnr-quick``        the same for the units of ``PNR_QUICK_UNITS``
``make pnr-quick-table``  the results table of the runs in ``build/pnr-quick``
``make gate-test``        one top-level test on the netlist of ``make synth``
``make gate-xstart``      the netlist of ``make synth`` from unknown state
``make gate``             both gate-level checks
========================  ======================================================

``make pnr`` goes on past a failing unit. It ends with a table in the form of
the results below and one ``PASS`` or ``FAIL`` line per unit, and exits
nonzero when any unit fails its layout or its equivalence, has no result
or was not laid out whole.
``PNR_UNITS`` chooses the units, ``PNR_JOBS`` the number of units laid out
at once (1 by default) and ``PNR_THREADS`` the threads of each run. An
equivalence result older than the netlist it checked is shown as stale and
fails.

A layout run works in ``build/pnr/UNIT`` (``build/pnr-quick/UNIT`` at the
layout sizes), with its synthesis in ``synth``,
the flow's own ``logs``, ``reports`` and ``results`` folders, ``flow.log``,
``result.json`` and the log and exit status of the equivalence check
(``equiv.log``, ``equiv.status``). The equivalence check works in
``build/equiv/UNIT`` (``build/equiv-quick/UNIT``).

Gate-level checks
-----------------

``make gate-test`` runs ``tc_basic_sf_sim`` on the full-design netlist of
``make synth`` with the PDK's cell models and the macro simulation models,
through the same C++ harness and reference model as the RTL test. The
flip-flop models of the PDK are tables that Verilator does not run, so the
platform's plain flip-flop models stand in for them.

``make gate-xstart`` runs the same netlist in four states, every flip-flop
and RAM word starting unknown, with idle links and an idle host. Reset is
held for 16 cycles. From the first cycle after reset, for 256 cycles, every
control output must be known: the XGMII transmit control lanes, the
AXI4-Lite ready and valid outputs, the host stream ``tvalid`` and
``tready``, and the interrupt.

Results
-------

Every unit is laid out at the product's sizes in a fresh run of
``make pnr-UNIT``, and its routed netlist is checked by ``make equiv-UNIT``
after it. The units were laid out on the four commits in the table, and
at each of them the unit's RTL, the constraints and the layout settings are
those of this tree. Slack is in ps after extraction, as ``make pnr-table``
prints it. Feed receive and MAC transmit are laid out once each, as the
instance of feed A (``FEED`` 0) and of port 0 (``PORT`` 0). The time is the
wall time of synthesis and layout with 2 or 3 threads on a shared 8-core
machine while tests ran beside them.

=====================  ===========  =======  ========  =======  ========  =======  =====  ===========  ======  =======
Unit                   Commit       Cells    Setup WC  Hold WC  Setup BC  Hold BC  DRC    Equivalence  Result  Minutes
=====================  ===========  =======  ========  =======  ========  =======  =====  ===========  ======  =======
feed receive (feed A)  ``5a4013f``  12,508   +430.3    +55.0    +612.3    +36.2    0      proved       pass    1
dedup front            ``5663fd7``  111,174  +145.7    +52.4    +481.1    +25.8    0      proved       pass    9
exact table            ``5663fd7``  6,048    +487.8    +60.9    +640.6    +11.8    0      proved       pass    2
trigger scheduler      ``a3f1337``  276,929  +337.5    +49.0    +450.8    +32.6    0      proved       pass    11
order builder          ``5a4013f``  42,590   +301.5    +57.7    +557.1    +18.5    0      proved       pass    5
TCP transmit           ``5663fd7``  113,493  +409.0    +34.6    +534.4    +34.8    0      proved       pass    4
retransmit manager     ``788cf4a``  130,931  +335.7    +48.0    +573.8    +19.5    0      proved       pass    9
TCP receive            ``5663fd7``  78,668   +205.5    +62.1    +503.8    +30.3    0      proved       pass    3
MAC transmit (port 0)  ``5663fd7``  3,865    +502.7    +57.2    +644.4    +39.7    0      proved       pass    1
host interface         ``5663fd7``  90,845   +330.4    +43.5    +558.7    +27.7    0      proved       pass    5
risk check             ``5663fd7``  92,082   +435.4    +44.7    +623.0    +28.8    0      proved       pass    5
=====================  ===========  =======  ========  =======  ========  =======  =====  ===========  ======  =======

The block outputs of MAC transmit and the host interface are timed with the
minimum output delay of -100 ps (synthesis page, Constraints), so each of
them holds 100 ps past the clock at the unit's reference pin. The dedup
front, the exact table and the risk check gave the same cell counts and
slacks as their runs of release 1.0.1 and of the risk check below, because
their RTL has not changed since.

The clock reference of each run is below, with the spread of the insertion
delay over the unit's flip-flops at the slow corner, both from the log of
the clock tree step, and the worst setup slack of the unit's synthesis in
the same run, before placement.

=====================  ==============  ===============  =========
Unit                   Reference (ps)  Flip-flops (ps)  Synthesis
=====================  ==============  ===============  =========
feed receive (feed A)  131.5           129.8 to 133.2   +211.7
dedup front            628.6           296.1 to 643.9   +240.8
exact table            429.7           428.2 to 458.0   +496.3
trigger scheduler      371.1           367.8 to 375.2   +156.6
order builder          283.0           278.2 to 291.0   +246.8
TCP transmit           380.6           90.1 to 387.6    +488.5
retransmit manager     682.9           388.9 to 700.6   +461.0
TCP receive            271.5           263.5 to 289.0   +305.1
MAC transmit (port 0)  92.3            91.4 to 93.0     +462.9
host interface         649.3           269.4 to 667.8   +313.4
risk check             258.4           253.7 to 264.9   +276.9
=====================  ==============  ===============  =========

Release 1.0.1 runs
------------------

Every figure below comes from ``make pnr`` on commit ``f3e0bcc`` of the
tree, with each unit laid out in a fresh run at the product's sizes and its
routed netlist checked by ``make equiv-UNIT`` in the same command. Slack is in
ps after extraction, as ``make pnr-table`` prints it. Feed receive and MAC
transmit are laid out once each, as the instance of feed A (``FEED`` 0) and
of port 0 (``PORT`` 0). ``make pnr`` was started three times side by side,
each with a part of the units in ``PNR_UNITS`` and never more than two of
the large units at once. The runs of the dedup front, the host interface and
TCP receive stopped when the disk filled and were started again from the
beginning. The time is the wall time of synthesis and layout with 2 or 3
threads on the shared 8-core machine while other jobs ran, so it varies by a
factor of five or more from run to run.

=====================  =====  =======  ========  =======  ========  =======  =====  ===========  ======  =======
Unit                   Size   Cells    Setup WC  Hold WC  Setup BC  Hold BC  DRC    Equivalence  Result  Minutes
=====================  =====  =======  ========  =======  ========  =======  =====  ===========  ======  =======
feed receive (feed A)  whole  12,508   +430.3    +55.0    +612.3    +36.2    0      proved       pass    3
dedup front            whole  110,125  +188.7    +55.7    +499.4    +31.4    0      proved       pass    6
exact table            whole  6,048    +487.8    +60.9    +640.6    +11.8    0      proved       pass    3
trigger scheduler      whole  261,312  +352.8    +39.6    +461.9    +33.9    0      proved       pass    46
order builder          whole  36,979   +320.4    +54.7    +561.0    +29.9    0      proved       pass    6
TCP transmit           whole  113,344  +311.4    +42.0    +551.8    +38.0    0      proved       pass    6
retransmit manager     whole  130,458  +473.6    +64.5    +631.2    +1.8     0      proved       pass    44
TCP receive            whole  78,507   +162.9    +54.1    +472.7    +34.6    0      proved       pass    5
MAC transmit (port 0)  whole  3,803    +504.2    +58.0    +651.2    +39.9    0      proved       pass    2
host interface         whole  84,691   +324.9    +49.3    +590.9    +34.5    0      proved       pass    7
=====================  =====  =======  ========  =======  ========  =======  =====  ===========  ======  =======

A run at the layout sizes fails the table, whatever its figures (see
Sizes). Every unit routes with no router violation, with each RAM macro
moved onto the via grid of its pins (see the macro pins below), and every
routed netlist is proved equal to its sources.

The clock reference of each run is below, with the spread of the insertion
delay over the unit's flip-flops at the slow corner, both from the log of
the clock tree step, and the worst setup slack of the unit's synthesis in
the same run, before placement.

=====================  ==============  ===============  =========
Unit                   Reference (ps)  Flip-flops (ps)  Synthesis
=====================  ==============  ===============  =========
feed receive (feed A)  131.5           129.8 to 133.2   +211.7
dedup front            547.1           233.3 to 565.3   +319.3
exact table            429.7           428.2 to 458.0   +496.3
trigger scheduler      367.2           362.9 to 371.3   +200.5
order builder          260.7           257.6 to 265.6   +296.8
TCP transmit           428.0           195.6 to 431.7   +476.1
retransmit manager     545.7           358.8 to 576.5   +425.7
TCP receive            270.7           265.7 to 292.5   +158.9
MAC transmit (port 0)  91.3            90.6 to 92.3     +512.3
host interface         531.7           215.4 to 556.6   +381.0
=====================  ==============  ===============  =========

The retransmit manager's hold slack at the fast corner, +1.8 ps on a unit
output, is the smallest margin of the table. Its flip-flops are clocked over
a spread of 218 ps, and an output that leaves a flip-flop near the early
end of the tree needs the most hold delay against the reference.

Before this commit the same contract was laid out on two earlier commits,
with 40 ps of skew taken on each side of a unit port instead of 20 ps, and
with a hold margin of 20 ps. These runs show why the margin was raised.

=============  ======================================  ===================================================
Commit         Settings                                Runs
=============  ======================================  ===================================================
``6980ad7``    skew 40 ps a side, hold margin 20 ps    trigger scheduler pass (262,350 cells, setup +259.8,
                                                       hold +15.9 at the slow corner, +395.8 and +13.1 at
                                                       the fast corner); retransmit manager fail, hold
                                                       -2.5 ps at the fast corner on ``o_hoff[75]``; the
                                                       other runs of that commit were stopped
``4bb9164``    as above, retransmit manager hold       MAC transmit, feed receive and order builder pass;
               margin 50 ps                            exact table fail, hold -12.3 ps at the fast corner
                                                       on ``o_stat[2]``; the other runs were stopped
=============  ======================================  ===================================================

Risk check runs
---------------

The pre-trade risk check adds ``gsk_risk`` and changes the RTL of the
scheduler, the dedup front, the order builder, MAC transmit and the host
interface. These six units were laid out by ``make pnr`` on commit
``2e79cf9``, whose RTL is that of the tree with the risk check, in fresh
runs with the settings above. The other units' RTL and ports are those of
the results above. The first runs of the scheduler's equivalence check and
of the order builder stopped when the disk filled, and were started again.

=====================  =====  =======  ========  =======  ========  =======  =====  ===========  ======  =======
Unit                   Size   Cells    Setup WC  Hold WC  Setup BC  Hold BC  DRC    Equivalence  Result  Minutes
=====================  =====  =======  ========  =======  ========  =======  =====  ===========  ======  =======
dedup front            whole  111,174  +145.7    +52.4    +481.1    +25.8    0      proved       pass    17
trigger scheduler      whole  277,140  +327.3    +29.4    +453.5    +31.9    0      proved       pass    25
order builder          whole  43,627   +298.3    +54.6    +550.0    +29.5    0      proved       pass    3
MAC transmit (port 0)  whole  3,868    +504.6    +54.3    +651.4    +39.1    0      proved       pass    1
host interface         whole  90,808   +274.5    +44.5    +560.0    +29.5    0      proved       pass    6
risk check             whole  92,082   +435.4    +44.7    +623.0    +28.8    0      proved       pass    17
=====================  =====  =======  ========  =======  ========  =======  =====  ===========  ======  =======

=====================  ==============  ===============  =========
Unit                   Reference (ps)  Flip-flops (ps)  Synthesis
=====================  ==============  ===============  =========
dedup front            628.6           296.1 to 643.9   +240.8
trigger scheduler      424.7           419.7 to 427.0   +166.0
order builder          252.1           245.9 to 269.7   +219.4
MAC transmit (port 0)  93.5            92.5 to 94.0     +566.3
host interface         574.4           250.7 to 598.7   +331.6
risk check             258.4           253.7 to 264.9   +276.9
=====================  ==============  ===============  =========

The dedup front's field store has a copy per order port for the risk
check's reads, 16 more register-file macros, and its least setup slack fell
from +188.7 ps to +145.7 ps. The risk check's multiply and wide compares are
built from explicit prefix adders and carry-save partial products, because
synthesis made plain operators of that width into ripple chains.

Runs under the earlier contract
-------------------------------

Release 1.0 timed every unit port from the ideal clock edge, with no
reference pin and no skew allowance. Its results were these.

=====================  =====  =======  ========  =======  ========  =======  =====  ===========  ======  =======
Unit                   Size   Cells    Setup WC  Hold WC  Setup BC  Hold BC  DRC    Equivalence  Result  Minutes
=====================  =====  =======  ========  =======  ========  =======  =====  ===========  ======  =======
feed receive (feed A)  whole  12,478   +433.2    +48.2    +608.0    +19.2    0      proved       pass    10
dedup front            whole  110,330  +9.9      +46.0    +374.5    +20.7    0      proved       pass    71
exact table            whole  6,054    +99.2     +85.2    +394.9    +25.3    0      proved       pass    20
trigger scheduler      whole  261,452  +23.6     +55.2    +463.2    +18.9    0      proved       pass    60
order builder          whole  37,033   +230.7    +68.5    +505.3    +10.8    0      proved       pass    7
TCP transmit           whole  113,684  +140.5    +71.4    +432.7    +21.1    0      proved       pass    101
retransmit manager     whole  130,439  -61.0     +61.4    +303.0    +22.8    0      proved       fail    13
TCP receive            whole  78,706   +119.4    +65.7    +441.5    +16.7    0      proved       pass    10
MAC transmit (port 0)  whole  3,795    +578.1    +35.9    +689.3    +31.1    0      proved       pass    14
host interface         whole  85,116   +30.6     +64.4    +391.2    +9.1     0      proved       pass    71
=====================  =====  =======  ========  =======  ========  =======  =====  ===========  ======  =======

The trigger scheduler's row of that table was its run with a placement
density of 0.50 and hold repaired to zero slack (scheduler section below).
That run took the synthesis and placement of the run before it, whose
settings are the same up to placement, and ran the flow from the clock tree
on, so its time is the sum of both parts.

The retransmit manager was laid out seven times at the product's sizes
(2,048 blocks per port and 64 sessions, 160 RAM macros on a die of 602 um
square). The macros leave about 210,000 um2 of rows for 19,400 um2 of cells,
so the registers are spread over the whole die, and its clock tree reached
them 284 ps to 676 ps after the clock pin in run 4 and up to 1,112 ps in
run 6, while every unit port is timed against the ideal clock edge. Hold
repair after the clock tree stopped at its buffer limit (42,162 buffers for
12,092 endpoints in run 4), and the buffers that it places on paths from
the unit inputs take setup time at the slow corner.

===  ==============================================  =======  ========  ===========
Run  Handoff output and walker                       Cells    Setup WC  Worst paths
===  ==============================================  =======  ========  ===========
1    ``o_hoff`` from the select between the ports    128,627  -240.0    ``o_hoff``
2    two-entry FIFO after the select                 128,592  -237.1    ``o_hoff``
3    output register with a skid register behind it  128,680  -74.5     inputs ``i_rst_n``, ``i_wnd_upd_valid``, ``i_sess_cmd``, ``i_tx_req``
4    as run 3, walk ended on a tail mark             130,384  -95.0     outputs ``o_rtx_pay_valid``, ``o_rtx_req_valid``, ``o_rtx_req``
5    RTL that ships, clock pin at the middle of the  130,439  --        clock tree 411 ps to 871 ps, 708 violations and
     bottom edge                                                        unrouted nets after detailed routing
6    RTL that ships, common settings                 130,439  --        clock tree 640 ps to 1,112 ps, -641.1 ps after
                                                                        global routing, 2,314 violations and unrouted
                                                                        nets after detailed routing
7    RTL that ships, macro halo of 6 um              130,439  -61.0     outputs ``o_rtx_pay_valid``, ``o_sess_evt``,
                                                                        ``o_init_done``, ``o_rtx_pay``, ``o_rtx_req``
===  ==============================================  =======  ========  ===========

The first two runs missed on ``o_hoff``: 453 ps of clock latency, 86 ps
from the clock to the register's output and the select logic and wire,
against the 800 ps in which a unit output must leave. With ``o_hoff``
registered, run 3 failed on inputs that fan out to the per-session
registers, behind chains of hold buffers, and run 4, of the RTL that ships,
failed on the reader's registered outputs (``u_rd.out_valid_r``,
``offer_r``), which leave the die more than 800 ps after the clock edge.
Both runs 3 and 4 were proved equal to their sources by ``make equiv-retx``.
The RTL that ships adds the handoff wait for granted segments (retransmit
page), a few hundred cells, and with it the macro placer put the macros
differently. Run 5 moved the clock pin to the middle of the bottom edge,
which shortened the dedup front's tree, and run 6 kept the common settings.
Neither routed. In run 6 the macro placer found more wires than tracks
between its macros. Run 7 keeps a halo of 6 um around every macro of this
unit (``pnr/config.mk``), which left 178,000 um2 of rows. It routed with no
violation, its clock tree reached the registers 405 ps to 713 ps after the
clock pin, and it met hold (+61.4 ps at the slow corner, +22.8 ps at the
fast corner), but missed setup at the slow corner by 61.0 ps on registered
outputs. It was the row of release 1.0. No RTL change closed the timing
paths of runs 3 and 4, because they already start or end at a register next
to the port. The ideal-edge unit budget did not count the clock latency that
the driving or receiving unit has too, which the contract of the results
above now counts.

The clock tree of the host interface reaches its flip-flops up to 600 ps
after the clock pin and its 70 RAM macros about 220 ps after it, so a path
from an input of the unit into a flip-flop needs up to 500 ps of hold
buffers. In its run of release 1.0, hold repair after clock tree synthesis found
9,767 endpoints and stopped at its buffer limit after 23,177 buffers, and
the repair after global routing found 3,468 and stopped at its limit after
27,804 buffers, with -15.1 ps of hold and -30.3 ps of setup left. After
detailed routing and extraction both were met. The worst setup path runs
from ``i_hseg_ready``, which arrives at 1,400 ps, into the FIFO behind the
head of the staged segment queue, and the worst hold path at the fast corner
from the unacked store's write pointer into the write address of its RAM.

No earlier run of the host interface passed. Before the host segment ports
were split (synthesis page), a run met hold and failed setup by -161.5 ps at
the slow corner on ``o_hseg_rd_data`` and ``o_hseg``. With the split, a run
failed setup by -35.8 ps on ``o_raw_pay``, which then left through the read
mux of the raw prefetch queue, and hold by -219.1 ps at the slow corner and
-147.3 ps at the fast corner from ``i_port_raw`` and ``i_feed_raw`` into the
write data of the raw store macros. Hold repair had found 13,951 endpoints
after clock tree synthesis and stopped at its buffer limit. The RAM write
pins and the heads of the two queues were then registered, and in a run of
that RTL the repair after global routing stopped at its limit with -172.7 ps
of hold left, from ``i_hseg_rd_addr`` into the read address of the segment
macros. That run was stopped in detailed routing. Registering every raw
beat on input then took about 4,600 flip-flops of the raw stores'
descriptor FIFOs off the unit's inputs, which gave the run above.

Dedup front at the product's sizes
----------------------------------

The runs of this section were made under the earlier contract, which timed
every unit port from the ideal clock edge. Its floorplan settings are kept.
At the product's sizes (``make pnr-dedup``) the dedup front has
110,330 cells after synthesis, about 23,700 of them registers, and 24
macros, the twelve Bloom arrays (``fakeram_256x128``, 16.7 um by 84 um) and
twelve register files of the field and report stores. The die is 300 um
square.

With the common settings the macro placer set the Bloom arrays side by side
across the middle of the die, from 95 um to 187 um in y. The cells crowded
below them, next to the 3,234 pins of the bottom edge, the upper part of the
die stayed empty and the clock pin fell on the left edge. The first pass of
global routing was over capacity on 14,285 gcell edges by 29,173 tracks.
After eight passes of rerouting, 39 edges were still one track over, the
tightest place (107 % of what detailed routing can fill) just below the
Bloom arrays at (123, 94) um, and the run went on to timing repair.

The clock tree reached the registers through up to 12 levels, 303 ps to
643 ps after the edge at the clock pin. The unit ports are timed from the
ideal clock edge, so this latency is taken off the 800 ps in which an output
must leave, and it is added to the hold time of every register that an input
reaches through a few gates, against the 50 ps minimum input delay. After
the clock tree, setup failed by up to 325 ps on ``o_trig_rpt`` and
``o_action_done_ready``, which left through logic, and hold failed at 8,535
endpoints by up to 572 ps. The hold repair of that step stopped at its limit
of 27,472 buffers, a quarter of the cells.

The dedup front differs from the common settings in three ways:

- ``o_trig_rpt`` and ``o_action_done_ready`` leave from registers (dedup
  page, reports and readies), with no change of any cycle at the pins.
- ``pnr/config.mk`` fences the macros into a band along the top edge, from
  170 um up (``RTLMP_FENCE_LX`` to ``RTLMP_FENCE_UY``), so that the cells
  form one block below them, and lowers the placement density to 0.50 to
  leave room for hold buffers next to the input pins.
- ``pnr/dedup_pins.tcl`` (``IO_CONSTRAINTS``) places the clock pin at the
  middle of the bottom edge, below the cells.

To find what moves the latency, the clock tree of the first run was built
again in the router alone, on the same placement. Sink clusters of up to 64
registers within 100 um gave 277 ps to 657 ps, a slew aim of 80 ps gave
312 ps to 652 ps with 10 levels, and the clock pin at the middle of the
bottom edge gave 228 ps to 524 ps. Only the position of the clock pin
helped.

Each row below is one run of ``make pnr-dedup`` with
``PNR_THREADS=3``. The overflow is that of the first pass of global routing
and, after the slash, what was left after rerouting. Slack is in ps at the
slow corner, taken at the step named.

.. list-table::
   :header-rows: 1
   :widths: 24 14 12 16 16 18

   * - Run
     - Global route overflow (tracks)
     - Clock latency (ps)
     - Setup WC
     - Hold WC
     - End
   * - common settings, RTL before the change
     - 29,173 / 39
     - 303 to 643
     - -304.6 after global routing
     - -614.2 at 1,702 endpoints after global routing, before its repair
     - stopped during timing repair after global routing
   * - fence, density 0.50, clock pin, pins kept off the top edge
     - 42,838 / 216
     - 222 to 519
     - -109.3 after the clock tree
     - -463.3 at 8,040 endpoints after the clock tree, before its repair
     - stopped during timing repair after global routing
   * - fence, density 0.50, clock pin
     - 30,599 / 9
     - 223 to 534
     - +9.9 at sign-off
     - +46.0 at sign-off
     - passed, no router violation

In the second run the pins were kept off the top edge, and the register
files of the field store, which the fence had put in the band, were far from
their pins. ``o_fld_rd_data`` missed setup by 109 ps and the overflow
gathered on M6 around those macros (x from 90 um to 110 um, y from 250 um
up). In the third run the pin placer put 810 of the pins on the top edge,
beside those macros, and the tightest place of global routing was at
(131, 259) um with 105 %.

The third run passes every check of this page, with the figures of the
results table, and ``make equiv-dedup`` proves the routed
netlist equal to the sources. Its hold repair after the clock tree again stopped at the
buffer limit (27,141 buffers, 7,814 endpoints failing before it), and the
repair after global routing met hold with 10,186 more. The worst setup path
at the slow corner runs from the field store's copy select register
(``u_store.fld_copy_r``) through the read mux into ``o_fld_rd_data``
(+9.9 ps), and the worst hold path at the fast corner into the write port
of a Bloom array (+20.7 ps). Timing repair placed 48,835 buffers in all,
and the cell area after routing is 40,729 um2 (46 % of the core). The run
took 71 minutes, with global routing started twice, because the first try
was stopped and the flow was taken up again from the clock tree.

Scheduler at the product's sizes
--------------------------------

The runs of this section were made under the earlier contract. The hold
repair to zero slack that they needed is no longer used, and the scheduler
repairs hold with the common margin. Before its session heads were narrowed (scheduler page), the scheduler had
340,732 cells at the product's sizes, and its layout at that size was
stopped at the floorplan. Two runs of ``make pnr-sched`` followed.

The first, of 244,866 cells on the RTL before ``o_done`` was registered and
before the takeover join, was stopped in global routing. These figures are
from the logs of its steps, at the slow corner.

=============================  ==================================================
Step                           State
=============================  ==================================================
Floorplan                      33,363 um2 of cells at 40 % utilization
Placement                      36,456 um2 after resizing, 44 % utilization
Clock tree                     insertion delay 371.7 to 379.3 ps, skew 7.6 ps
Repair after the tree          setup -243.6 ps on ``o_done`` before the repair;
                               hold failing at 9,936 endpoints, the worst
                               -322.6 ps into the registered copy of
                               ``i_tpl_info``
End of the clock tree step     setup -201.7 ps on ``o_done`` (117 endpoints,
                               -16,864 ps in all), hold +19.9 ps after 54,885
                               hold buffers, 42,197 um2 at 51 % utilization
Global routing                 357,383 nets, 992 tracks over on 968 gcell
                               edges after nine passes (the tightest place
                               115 % of what detailed routing can fill); after
                               its repairs setup -217.8 ps on ``o_done``
                               (151 endpoints) and hold +19.9 ps, from 6,971
                               hold endpoints failing before them
=============================  ==================================================

The insertion delay of the clock tree delays every register output, while
every unit output is timed against the unit budget from the ideal clock
edge at the port. ``o_done`` left through the read mux of the done
FIFOs and the choice between them, which had +284 ps before placement, and
it failed by the insertion delay. It is now registered from the FIFO heads
of the next cycle, with the same value in every cycle. The same delay
makes every input that is registered with no logic before it fail hold
against the minimum input delay of 50 ps, and the registers that take
``i_ent_status`` and ``i_tpl_info`` are the largest group of these.

The second run, with ``o_done`` registered and the takeover join, passed
(259,288 cells, 77 minutes with 4 threads, setup +16.6 ps and hold +60.4 ps
at the slow corner, +317.1 ps and +26.3 ps at the fast corner, no router
violation). The RTL that ships adds the requeue one cycle after the frame
end and the exact drain count, and forms the stale bit in one stage as that
run did. A third run, of an RTL that registered the age of every entry
behind its stale bit (264,068 cells), met setup (+37.8 ps) and hold after
global routing, but detailed routing stopped with 9,190 violations, in a
band near the lower edge where global routing had asked for up to 145 % of
the tracks that detailed routing can fill.

The RTL that ships (261,452 cells) was then laid out three times.

===  ==========================================  ==================================================
Run  Settings                                    End
===  ==========================================  ==================================================
4    common settings, density 0.60               after global routing -303.3 ps, on the stale
                                                 compare of an entry, through a ripple of 24
                                                 full adders; detailed routing killed by the
                                                 operating system for memory after its fifth
                                                 round, with 185 violations left
5    density 0.50                                no router violation, hold met, setup -16.8 ps at
                                                 the slow corner from ``i_tx_done_valid`` and
                                                 -12.1 ps from ``i_ent_status``
6    density 0.50, hold repaired to zero slack   pass (release 1.0)
===  ==========================================  ==================================================

The clock tree of runs 5 and 6 reaches the registers 371 ps to 381 ps after
the clock pin, which sits at the middle of the left edge. Every unit input
is timed against a minimum input delay of 50 ps from the ideal edge, so each
path from an input into a register takes about 330 ps of hold buffers at
the fast corner. In run 5 the path from ``i_tx_done_valid`` carried about
750 ps of them at the slow corner before its logic. Run 6 repairs hold to
zero slack instead of 20 ps, and its hold slack after extraction is
+55.2 ps at the slow corner and +18.9 ps at the fast corner.

Routing at the macro pins
-------------------------

The signal pins of the RAM macros are 24 nm squares on M4 at the macro's
edge, and the macro's own M4 supply rails start 24 nm inside them. The
router can reach these pins through a via from an M3 or an M5 track, and the
M4 pad of that via is 40 nm (M3) or 46 nm (M5) long. Where the track runs
over the inner part of the pin, the pad reaches past the pin's inner edge
and comes within the spacing of a rail or shorts to it. Whether this happens
depends on where the macro's pin edge falls on the track grid (36 nm pitch
on M3, 48 nm on M5), so one macro of a unit can fail at every pin while the
others route clean. In the order builder's run without the shift (previous
RTL), all 326 violations lay at the pin column of one descriptor macro,
where the wires ended 7 nm past the pins.

``pnr/macro_pins.tcl`` runs after macro placement (``POST_MACRO_PLACE_TCL``)
and moves each macro along x by at most 96 nm. A via on an M3 or M5 track is
clear of the rails when its pad overlaps the pin and ends inside the pin's
inner edge. The macro is moved to the position where an M3 and an M5 track
give such a via on every pin column with the largest margin, and to the
nearest one among equals. It is kept inside the core and off the other
macros. The log of the macro placement step (``2_2_floorplan_macro.log``)
lists each shift and the margin left. The margin was 8 nm or more at every
macro in the runs of the order builder and TCP receive, and in those of
the exact table (14 macros), TCP transmit (5) and the retransmit manager at
the product's sizes (160), where no macro was left without such a
position. In the retransmit manager the router's count fell from 28,965
after its first pass to 4,140 after its fifth, when 3,934 of them lay
within 1 um of 42 of the 160 macros, most as M4 spacing to a fixed shape at
the macro's edge, and to none after its eleventh.

Each row below is one run, with the command that repeats it on
``pnr/config.mk`` (``POST_MACRO_PLACE_TCL=`` leaves out the shift). The
earlier RTL is that before the unit outputs were registered, and the
previous RTL that before the order builder's lookup queue became a shift
queue and TCP receive's statistics were registered. Run times are the wall
time of the whole command, synthesis included, on a machine shared with
other jobs, and slack is in ps.

.. list-table::
   :header-rows: 1
   :widths: 14 9 37 7 8 8 8 8 9

   * - Unit
     - RTL
     - Command
     - DRC
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Run time
   * - order builder
     - earlier
     - ``make pnr-build POST_MACRO_PLACE_TCL=``
     - 68
     - not recorded
     - not recorded
     - not recorded
     - not recorded
     - not recorded
   * - order builder
     - earlier
     - ``make pnr-build POST_MACRO_PLACE_TCL= MACRO_PLACE_HALO="5 5"``
     - 9
     - not recorded
     - not recorded
     - not recorded
     - not recorded
     - not recorded
   * - TCP receive
     - earlier
     - ``make pnr-tcp_rx POST_MACRO_PLACE_TCL=``
     - 263
     - not timed
     - not timed
     - not timed
     - not timed
     - not recorded
   * - TCP receive
     - earlier
     - ``make pnr-tcp_rx POST_MACRO_PLACE_TCL= MACRO_PLACE_HALO="5 5"``
     - 662
     - not recorded
     - not recorded
     - not recorded
     - not recorded
     - not recorded
   * - order builder
     - previous
     - ``make pnr-build POST_MACRO_PLACE_TCL= VIA_IN_PIN_MIN_LAYER=M4 VIA_IN_PIN_MAX_LAYER=M4``
     - 326
     - not timed
     - not timed
     - not timed
     - not timed
     - not recorded
   * - order builder
     - previous
     - a router option that moves tracks to the pins (``tools/README.rst``)
     - 362
     - not timed
     - not timed
     - not timed
     - not timed
     - not recorded
   * - order builder
     - previous
     - ``make pnr-build POST_MACRO_PLACE_TCL=``
     - 326
     - not timed
     - not timed
     - not timed
     - not timed
     - 8 min
   * - TCP receive
     - previous
     - ``make pnr-tcp_rx POST_MACRO_PLACE_TCL=``
     - 1,793
     - not timed
     - not timed
     - not timed
     - not timed
     - 45 min
   * - order builder
     - previous
     - ``make pnr-build``
     - 0
     - +193.2
     - +68.5
     - +484.3
     - +19.7
     - 18 min
   * - TCP receive
     - previous
     - ``make pnr-tcp_rx``
     - 0
     - -281.1
     - +49.3
     - -139.2
     - +21.7
     - 26 min
   * - order builder
     - shipped
     - ``make pnr-build``
     - 0
     - +256.7
     - +70.2
     - +523.0
     - +17.2
     - 9 min
   * - TCP receive
     - shipped
     - ``make pnr-tcp_rx``
     - 0
     - +119.4
     - +65.7
     - +441.5
     - +16.7
     - 14 min

Both units route clean with the shift, and ``pnr/config.mk`` keeps it. The
run that keeps access vias inside M4 pins left 326 violations, as many as
the run without it.

Fast-corner arcs of the XOR cells
---------------------------------

In the platform's fast-corner library (``asap7sc7p5t_SIMPLE_RVT_FF``, whose
library name ends in ``250407``), each input of the XOR2 and XNOR2 cells has
three timing groups to ``Y``. Two of them carry a ``when`` condition on the
other input: for input ``A`` of ``XOR2x1``, a positive-unate group under
``!B`` and a negative-unate group under ``B``. The third is non-unate and has
no condition. The slow-corner library has only the two conditional groups.
The timer links every cell to its slow-corner library and takes from the
fast-corner library only the groups that the linked cell also has, so the
unconditional group is passed by at ``BC``, with a warning in every step
(``tools/README.rst``). OpenSTA drops the same groups, for both inputs.

The two conditions are complementary, so every transition at either input
is still timed at ``BC``, by the conditional group that applies to it and
with the fast-corner tables. The group passed by is a summary for tools
that do not evaluate conditions. At every point of its delay tables its
value lies between those of the two conditional groups for the same output
edge, so it adds no delay that the conditional groups do not already cover.
The same holds for the xp5 sizes, which synthesis does not use.

In the MAC transmit layout (``make pnr-mac_tx``), ``report_checks
-through`` the ``A`` pins of its 133 XOR2 and XNOR2 cells in OpenSTA, on the
final netlist, SDC and SPEF with the libraries of each corner, gives these
worst paths. Slack and cell delay are in ps.

=====  ======  ========  ================  ==========
Check  Corner  Slack     Cell on the path  Cell delay
=====  ======  ========  ================  ==========
setup  WC      +1,119.4  ``XNOR2x2``       72.0
setup  BC      +1,789.0  ``XNOR2x2``       26.7
hold   WC      +83.7     ``XOR2x2``        48.1
hold   BC      +58.9     ``XOR2x2``        23.6
=====  ======  ========  ================  ==========

``pnr/signoff.tcl`` therefore keeps the timer as it is and checks the
result: for each XOR2 and XNOR2 cell type in the unit, and for each of its
inputs, it writes the worst setup and hold slack of the paths through that
input at both corners. ``pnr/check.py`` fails the unit where such an input
has no timed path, which would be the case if a library dropped a
conditional group at one corner. In every unit laid out with these settings
each input of each such cell type has a timed path at both corners, and the
least hold slack through them at ``BC`` is +44.0 ps (host interface).

Gate-level results
------------------

``make gate-test`` passes on the netlist of ``make synth`` (978,315 cells) of
the RTL that ships.
``tc_basic_sf_sim`` on the netlist compared 300 orders and 300 frames with
the reference model in 24,540 cycles, and the frame checks and the
independent rebuild of every frame found all of them clean.
``make gate-xstart`` passes on the same netlist: every control output is
known from the first cycle after reset through the 256 cycles of the check.
Without any reset the same check found every control output unknown, in
one run on the netlist of an earlier version of the design, so it can fail.
