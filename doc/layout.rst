Layout
======

The block is laid out unit by unit on the ASAP7 PDK by the stock
OpenROAD-flow-scripts flow, because the full design of about 700,000 cells is
too large for one layout run. Each unit is synthesized alone with the
constraints of the full design (see the synthesis page), and its netlist is
placed, given a clock tree, routed and timed at both corners. The router,
the synthesis tool and their versions are given in ``tools/README.rst``.

The settings are in ``pnr/config.mk``, which the flow reads as its design
configuration, and the constraints are ``syn/gsk_toe.sdc``. Both are the same
for every unit. The Makefile passes the unit's name, top module and netlist.

=========================  ==================================================
Setting                    Value
=========================  ==================================================
Platform                   ``asap7``, 7.5-track RVT cells
Corners                    ``WC`` (SS, 0.63 V, 100 C) for every step, ``WC``
                           and ``BC`` (FF, 0.77 V, 25 C) for timing
Macros                     the fakeram and fakeregfile shapes that the
                           netlist instantiates (``ADDITIONAL_LEFS``,
                           ``ADDITIONAL_LIBS``), placed by the flow's macro
                           placer with a 2 um halo, then moved onto the via
                           grid of their pins (``pnr/macro_pins.tcl``)
Core utilization           40 %, placement density 0.60
Pins                       every track of M4 and M6 (horizontal) and of M5
                           and M7 (vertical), because the units carry wide
                           buses between them
Hold margin                20 ps (``HOLD_SLACK_MARGIN``)
Threads                    3 (``PNR_THREADS``)
=========================  ==================================================

The platform has macro Liberty at the typical corner only, so macro timing
is typical at both corners. The macros have no layout in the platform's GDS
(``GDS_ALLOW_EMPTY``).

Sizes
-----

A unit past 40,000 cells may be laid out at reduced sizes, from the same
settings and constraints. With the define ``GSK_LAYOUT_SIZES``, ``gsk_pkg``
gives these sizes, and every other size stays the product's:

============================================  =======  ======
Size                                          Product  Layout
============================================  =======  ======
Sessions (``NUM_SESSIONS``)                   64       16
In-flight entries (``NUM_ENTRIES``)           64       16
Retransmit blocks per port (``NUM_BLOCKS``)   2,048    512
============================================  =======  ======

The Makefile lists the units that are laid out at these sizes in
``PNR_REDUCED``: the dedup front, the trigger scheduler and the retransmit
manager. The results give such a run the size ``reduced``. A layout
run synthesizes its unit into its own folder, with the define where the unit
is listed, so ``make synth-UNIT`` keeps the product's sizes. The equivalence
check reads the sources with the same define. ``make pnr-UNIT PNR_REDUCED=``
lays out a listed unit whole.

The tests, lint and formal proofs run at the product's sizes only. The
layout sizes are checked by synthesis and by the equivalence of the routed
netlist with the sources at the same sizes, not by simulation.

Checks
------

A unit passes when all of these hold:

- the flow ran to its end and wrote the final netlist, DEF, GDS and SDC,
- every signal net with two or more pins has a wire,
- the router's DRC report lists no violation,
- every port but the clock has a minimum and a maximum delay in the final
  SDC,
- no path has negative setup or hold slack at ``WC`` or at ``BC``, after
  extraction, with the clock at 312.5 MHz and the minimum and maximum port
  delays of the constraints,
- the routed netlist is proved equal to the unit's sources.

The flow's final step runs ``pnr/signoff.tcl``, which writes the worst setup
and hold slack at each corner, every failing path and the count of nets
without a wire to ``6_signoff.rpt``. ``pnr/check.py`` reads that report, the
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

=======================  =====================================================
Target                   Action
=======================  =====================================================
``make pnr``             synthesis, layout and equivalence of every unit, then
                         the results table
``make pnr-UNIT``        synthesis and layout of one unit (``make pnr-dedup``)
``make equiv-UNIT``      equivalence of one unit, after ``make pnr-UNIT``
``make equiv``           equivalence of every unit laid out
``make pnr-table``       the results table of the runs in ``build/pnr``
``make gate-test``       one top-level test on the netlist of ``make synth``
``make gate-xstart``     the netlist of ``make synth`` from unknown state
``make gate``            both gate-level checks
=======================  =====================================================

``make pnr`` goes on past a failing unit. It ends with a table in the form of
the results below and one ``PASS`` or ``FAIL`` line per unit, and exits
nonzero when any unit fails its layout or its equivalence, or has no result.
``PNR_UNITS`` chooses the units, ``PNR_JOBS`` the number of units laid out
at once (1 by default) and ``PNR_THREADS`` the threads of each run. An
equivalence result older than the netlist it checked is shown as stale and
fails.

A layout run works in ``build/pnr/UNIT``, with its synthesis in ``synth``,
the flow's own ``logs``, ``reports`` and ``results`` folders, ``flow.log``,
``result.json`` and the log and exit status of the equivalence check
(``equiv.log``, ``equiv.status``). The equivalence check works in
``build/equiv/UNIT``.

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

Every figure below comes from ``make pnr-UNIT`` and ``make equiv-UNIT`` on
the current RTL and constraints, slack in ps after extraction, as
``make pnr-table`` prints it. Feed receive and MAC transmit are laid out
once each, as the instance of feed A (``FEED`` 0) and of port 0
(``PORT`` 0). The time is the wall time of synthesis and layout on the
shared 8-core machine with 3 threads, while other jobs ran on it, so it
varies by a factor of two or more from run to run.

=====================  =======  =======  ========  =======  ========  =======  ===  ===========  ======  =======
Unit                   Size     Cells    Setup WC  Hold WC  Setup BC  Hold BC  DRC  Equivalence  Result  Minutes
=====================  =======  =======  ========  =======  ========  =======  ===  ===========  ======  =======
feed receive (feed A)  whole    12,478   +433.2    +48.2    +608.0    +19.2    0    proved       pass    3
dedup front            reduced  81,721   +60.8     +50.4    +399.2    +23.1    0    proved       pass    22
exact table            whole    6,054    +99.2     +85.2    +394.9    +25.3    0    proved       pass    12
trigger scheduler      reduced  70,764   +108.0    +54.3    +435.1    +26.9    0    proved       pass    23
order builder          whole    37,033   +230.7    +68.5    +505.3    +10.8    0    proved       pass    19
TCP transmit           whole    113,684  +140.5    +71.4    +432.7    +21.1    0    proved       pass    8
retransmit manager     reduced  54,897   +102.1    +65.0    +420.7    +19.1    0    proved       pass    10
TCP receive            whole    78,706   +119.4    +65.7    +441.5    +16.7    0    proved       pass    13
MAC transmit (port 0)  whole    3,795    +578.1    +35.9    +689.3    +31.1    0    proved       pass    2
host interface         whole    84,129   -35.8     -219.1   +351.6    -147.3   0    proved       fail    28
=====================  =======  =======  ========  =======  ========  =======  ===  ===========  ======  =======

Nine of the ten units pass. Every unit routes with no router violation,
now that each RAM macro is moved onto the via grid of its pins (see the
macro pins below), and every routed netlist is proved equal to its
sources.

The dedup front, the trigger scheduler and the retransmit manager are laid
out at the layout sizes. At the product's sizes the dedup front (115,060
cells) stopped in global routing on congestion, and a run on an earlier
version of the RTL routed clean and failed setup at the slow corner by
-293.4 ps on ``o_trig_rpt``.
The scheduler's row is from the RTL before its session heads were narrowed
(synthesis page), and its layout at the product's sizes is described below.
The retransmit manager at the
product's sizes (128,627 cells) was stopped in detailed routing after
65 minutes in a run without the macro shift.

Scheduler at the product's sizes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before its session heads were narrowed, the scheduler had 340,732 cells at
the product's sizes, and its layout at that size was stopped at the
floorplan. With 244,866 cells it was laid out at that size with
``make pnr-sched PNR_REDUCED=``, on the RTL before ``o_done`` was
registered. The run had not ended when this page was written, so it has no
result and no equivalence check. These figures are from the logs of its
steps, at the slow corner.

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

The host interface fails. Its first run on the current RTL, before the host
segment ports were split (synthesis page), met hold and failed setup by
-161.5 ps at the slow corner on ``o_hseg_rd_data`` and ``o_hseg``. In the
run above, with the split, those ports pass, and setup fails by -35.8 ps on
``o_raw_pay``, which leaves through the read mux of the raw prefetch queue.
Hold fails by -219.1 ps at the slow corner and -147.3 ps at the fast corner
from ``i_port_raw`` and ``i_feed_raw`` into the write data of the raw store
macros, because hold repair after clock tree synthesis found 13,951
endpoints with hold violations and stopped at its buffer limit (23,244
buffers). The first run repaired hold on the same paths.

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
lists each shift and the margin left, which was 8 nm or more in the runs
of the order builder and TCP receive whose logs were read.

Each row below is one run, with the command that repeats it on the current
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
     - current
     - ``make pnr-build``
     - 0
     - +256.7
     - +70.2
     - +523.0
     - +17.2
     - 9 min
   * - TCP receive
     - current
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

Failing paths
-------------

These paths fail after extraction in the last run of the host interface
(``make pnr-host_if``). The slack is that of the worst endpoint of each
group.

=====  ======  =============================================  =====================================  ======  ======
Check  Corner  Start                                          End                                    Slack   Other
=====  ======  =============================================  =====================================  ======  ======
setup  WC      ``u_tx.g_port[0].u_raw.u_prefetch.rd_ptr_r``   ``o_raw_pay``                          -35.8   met BC
hold   WC      ``i_port_raw``, ``i_feed_raw``                 write data of the raw store macros     -219.1  -147.3 BC
=====  ======  =============================================  =====================================  ======  ======

Gate-level results
------------------

``make gate-test`` passes on the netlist of ``make synth`` (914,161 cells).
``tc_basic_sf_sim`` on the netlist compared 300 orders and 300 frames with
the reference model in 24,624 cycles, and the frame checks and the
independent rebuild of every frame found all of them clean.
``make gate-xstart`` passes on the same netlist: every control output is
known from the first cycle after reset through the 256 cycles of the check.
Without any reset the same check found every control output unknown, in
one run on the netlist of an earlier version of the design, so it can fail.
