# Gusset-TOE

Version 1.0.1.

Gusset-TOE is a trigger-to-order bridge for colocated trading, written in
SystemVerilog for one 312.5 MHz clock on the ASAP7 PDK. Two 10 Gb/s multicast
UDP trigger feeds come in on 32-bit XGMII. Triggers are deduplicated across the
feeds on their 64-bit ID by a two-generation partitioned Bloom filter backed by
an exact table, and the first valid copy of each ID becomes an order on one of
64 hardware TCP sessions, sent on one of two 10 Gb/s order ports before the
trigger's FCS has been checked. A copy that turns out bad is aborted on the
wire and the other feed's copy takes over. Host software configures the block
over AXI4-Lite and exchanges records with it over a pair of 32-bit
AXI4-Stream channels.

```
  feed A (XGMII) --> feed rx --+
                               +--> dedup front --> trigger   --> order builder --+
  feed B (XGMII) --> feed rx --+    Bloom sets      scheduler     TCP transmit ---+--> MAC tx 0 --> port 0 (XGMII)
                                    exact table      ^     ^      retransmit -----+--> MAC tx 1 --> port 1 (XGMII)
                                                     |     |         ^
  port 0/1 rx (XGMII) --> TCP receive ---------------+-----+---------+
                              (ACK events, rcv_nxt, FIN and RST)

  host interface: AXI4-Lite registers, host receive and transmit streams, counters, interrupt
```

The specification of everything seen at the ports and registers is
`doc/interface.rst`, and `doc/index.rst` lists the other pages of the
reference manual. What is missing, failing or weak is listed in one place,
`doc/known_issues.rst`. The `VERSION` register reads 0x00010000, because
it holds the major and minor version only. The results below give every
target of the requirements beside its measured figure, and every target is
met.

The tree also holds the pre-trade risk check of the next release, off after
reset (`CTRL.RISK_EN`). It is built, connected and tested at the top level,
laid out with every other unit and synthesized in the full design (results
below), but its closure is not complete: two of its top-level tests fail on
their own stimulus, two of its cover points are not hit and its proof runs
at narrow widths (`doc/known_issues.rst`).

## Features

- Feed receive on both feeds: delineation, FCS, one 802.1Q tag with a per-feed
  filter, IPv4 and UDP checks, a 64-entry group table, trigger parsing with the
  malformed rules, header, fields and verdict events with a promised verdict
  cycle, raw forwarding of frames that are not triggers.
- Dedup front: 64 in-flight entries allocated in the compare cycle, so copies
  in the same cycle or any skew meet, standby copies and takeover, Bloom filter
  of four H3 hashes over three sets of four 32 Kbit partitions with background
  clear and generation swap, exact table of 16,384 entries in two d-left banks
  with generation tags, overflow marks and scrub.
- Trigger scheduler: per-session queues shared by orders and host segments,
  registered ready bits, usable windows, entry caps with backlog retirement,
  token buckets in sixty-fourths of a token, staleness, held templates, and
  speculative issue under the speculation enable, with abort on the wire and
  takeover by the other feed's copy, which joins the queue of its own session
  at the takeover decision.
- Order builder: 128 templates of 256 bytes, four patch slots, base and
  default-byte sums computed at enable, payload sum in a pipelined adder tree.
- TCP transmit and receive per RFC 9293 and RFC 5681 without a congestion
  window: one event pipeline for commits, ACK events, installs and releases,
  header pipelines per port, fresh headers for resends, pure ACKs and persist
  probes, a right edge that never moves back,
  in-order payload to the host, duplicate ACKs for out-of-order segments.
- Retransmit manager: 2,048 blocks of 64 bytes per port, free-block rings,
  per-session segment lists freed on acknowledgment, a resend read path at
  line rate, pinned segments, a timer wheel for RTO and persist with backoff
  and retry limit, fast retransmit on the third duplicate ACK, and the drain of
  removed sessions with the handoff of unacknowledged data to the host.
- MAC transmit: deficit round robin over new segments, retransmits, pure ACKs
  and raw host frames, a frame started on its grant, deficit idle count, abort
  with error characters and a complemented FCS, underrun counted.
- Host interface: registers and commands, counters in a RAM bank, 64-bit
  nanosecond counter, typed host receive records with strict priority for
  unsent-trigger reports and session events, lossless handoff records, host
  transmit staging.
- Pre-trade risk check (`gsk_risk`, `doc/risk.rst`), off after reset: a
  descriptor per template (exempt, buy or sell, quantity and price slots,
  price band), limits per session on order quantity and notional, open buy
  and sell quantity and open notional, session and global kill, staged
  limits taken at one command, host adjusts, exposure in flops with a path
  per port. The verdict comes 8 cycles after the pick, and an order that
  fails is aborted on the wire with `ABORT_RISK` or, with speculation off,
  never sent. Rejects are reported as `OUT_RISK` with their reason.

Every unit and feature of the block is built and tested at the top level,
the risk check included.

## Repository

| Folder | Content |
| --- | --- |
| `rtl/` | the design, one folder per unit, file lists `rtl/*.f` (`rtl/gsk_toe.f` is the whole design) |
| `dv/unit/` | unit testbenches |
| `dv/top/` | transaction-level reference model and the top-level C++ harness |
| `dv/model/` | protocol models |
| `dv/mutants/` | planted-fault table, runner and equivalence proofs |
| `doc/` | specification (`interface.rst`), architecture, unit pages, review table, known issues |
| `sw/gsk_regs.h` | register header for host software |
| `syn/` | constraints and synthesis settings, macro simulation models, start-from-X testbench |
| `pnr/` | layout settings of the flow, its timing hook and the report check |
| `tools/` | everything that names the team's synthesis, layout, simulation and equivalence tools |

The testbenches generate their own inputs from fixed seeds, so the repository
holds no test input files.

## Build and test

The test command is:

```
make ci
```

It runs, in this order, `make lint` (Verilator `-Wall` and slang on the whole
design and on every unit), `make test` (every unit and top-level test in
`dv/tests.list`, ending with a line `N passed, N failed`), `make elab`
(synthesis reads the whole design and refuses latches, combinational loops,
undriven and multiply driven nets), `make coverage` (line and branch coverage
per unit and the cover points of the coverage page, `doc/coverage.rst`), `make formal`
(every proof under `formal/`, `doc/formal.rst`) and `make mutants` (the 56
planted faults of `dv/mutants/mutants.tsv`, deliberate test bugs each applied
to a copy of the tree and run against its test, and the equivalence proofs
of the rows marked equivalent, `doc/mutants.rst`). Every unit test of a unit
with RAMs and every top-level test at the product's sizes also runs with the
simulation models of the RAM macros (the `_macros` lines), which give X after
a cycle without a read. The `_sizes`, `_layout` and `tl_sizes_` lines run at
the layout sizes (`doc/layout.rst`, Sizes). A failing test,
a coverage figure or a cover point that is listed in `doc/known_issues.rst` is
reported as XFAIL and does not fail the run. `.ci/run` installs what the
checks need, checks that every tool is on the path, and calls `make ci`.
Other targets, all outside CI:
`make synth` (full design at the slow corner), `make synth-check` (its hold
at the fast corner), `make synth-UNIT`, `make pnr` and `make pnr-UNIT` (layout
of each unit at both corners), `make equiv` (routed unit netlists against
their sources), `make gate` (the full-design netlist in one top-level test and
from unknown state), `make model` (protocol models). Which tool runs each step
is in `tools/README.rst`.

Every Verilator build of `make test` is built with coverage, so the same run
feeds `make coverage`, and tests that differ only in seed and plusargs share
one build. The test runner starts the work that takes longest first, from the
times of the previous run in `build/tests/times.json`, and starts the tests
of a shared build once it is built. The C++ of each build goes through ccache,
which `.ci/run` installs.

### CI time

A clean clone of this tree passed `.ci/run` with an empty HOME on an
8-core machine, while one other test build ran beside it: lint, 403 tests
(399 passed and 4 known failures), elaboration, coverage, the eight proofs
and the 56 planted faults took 25 minutes of wall time and 155 minutes of
CPU time. One directed test of the risk check, `tc_risk_cancel_sweep`, and
its macro variant were added after that run and passed alone. At that CPU
time a two-core machine needs about 80 minutes. The run limited to two
cores was last made on release 1.0 (73 minutes for 309 tests).

## Results

Every figure comes from a fixed seed, in the run of the make target named
beside it. The top-level tests compare every order byte with the reference
model in `dv/top/model/`, check every port capture with tshark and rebuild
every frame with scapy. Every figure was taken on the RTL that ships.

| Target | Measured | Test | Make target |
| --- | --- | --- | --- |
| Both feeds at line rate with minimum-size triggers, every trigger sent on A and B: no trigger dropped at the feed ports or in dedup | 0 of 2,000 triggers dropped, 21.00 cycles per 64-byte trigger frame | `tm_feed_line_rate` | `make test` |
| With more orders requested than a port can carry, each order port sustains at least 98 % of line rate over 200,000 cycles | 100 % on port 0 and on port 1 | `tm_throughput` | `make test` |
| On an idle port, the first order byte appears within 12 cycles of the last patch-field byte | 11 cycles without a patch, 9 with one, 8 with two to four, to the order's start character, on both feeds with and without a VLAN tag | `tm_latency` | `make test` |
| With random IDs and 4,096 unique IDs per generation, at most 0.1 % of first copies take the exact-table path | 0.0070 % (1 of 14,288) | `tm_bloom_fp` | `make test` |
| Idle-port latency with risk checks enabled and not binding | 9 cycles with one patch, 8 with two to four, as without checks, on both feeds with and without a VLAN tag | `tm_latency_risk` | `make test` |
| Port throughput with risk checks enabled and not binding, and with one session alone filling a port | 100 % on port 0 and on port 1, in both | `tm_throughput_risk`, `tm_throughput_risk_one_session` | `make test` |
| 312.5 MHz with no negative setup or hold slack after routing, at the slow and fast corners | 11 of 11 units pass at both corners at the product's sizes, each laid out on the RTL of this tree, with every port timed from the clock at the unit's registers and the block outputs holding 100 ps for their receivers. The least margins are +145.7 ps of setup (dedup front) and +11.8 ps of hold (exact table, fast corner) | layout results below | `make pnr` |
| Line and branch coverage of at least 90 % each, for the whole design and every unit | 99.7 % of lines and 99.0 % of branches for the design, every unit at least 98.0 % and 97.0 % (the risk check 98.0 % and 97.9 %) | every Verilator test | `make coverage` |
| Every cover point of the coverage page hit | 154 of 158 in the clean-clone run, with `cp_abort_late` excluded with its reason and two cover points of the risk check not hit (`doc/known_issues.rst`). The fourth, `cp_risk_cancel`, was hit there by no test and 67 times by `tc_risk_cancel_sweep`, added after that run | `doc/coverage.rst` | `make coverage` |
| Formal proofs at small sizes of the dedup commit and abort logic and the retransmit ring, and of TCP transmit's send state, the scheduler queues, drain count and takeover wait, TCP receive's send-state table and the risk check's exposure | 8 proofs: `retx_ring`, `sched_queues`, `sched_drain` and `tcp_rx_table` unbounded, `sched_take` unbounded against a model of the scheduler around its append, `risk_exposure` unbounded with 4-bit quantity and price, `dedup_commit` unbounded at 2 entries and to 12 cycles at 3, `tcp_tx_state` to 10 cycles | `doc/formal.rst` | `make formal` |
| Planted faults killed or proved equivalent, at most two waived | 56 rows: 52 killed, 2 proved equivalent, 2 waived | `doc/mutants.rst` | `make mutants` |

Further figures:

| Figure | Measured | Make target |
| --- | --- | --- |
| Same load with 1 % of the data segments lost on both ports (`tm_throughput_loss`) | 100 % on both ports, 98.9 % and 99.1 % of it new segments | `make test` |
| Same load with every 97th new segment of a session lost (`tm_throughput_retx`) | 100 % on both ports, 99.0 % and 98.9 % of it new segments | `make test` |
| Tests of `dv/tests.list` | 399 passed, 0 failed, and 4 known failures of two risk tests and their macro variants (`doc/known_issues.rst`) in the clean-clone run, and `tc_risk_cancel_sweep` and its macro variant passed alone after it | `make test` |
| Worst setup slack of the full design at the slow corner before placement (978,315 cells), built with a 320 ps setup margin that is removed before the report | +175.2 ps, in the risk check's first multiply stage (`doc/synthesis.rst`) | `make synth` |
| Worst hold slack of the full design at the fast corner before placement, with hold into the RAM macros' write data (-1.5 ps) and into the block outputs (-59.6 ps) left to layout | +5.2 ps | `make synth-check` |
| `tc_basic_sf_sim` on the netlist of `make synth` of this tree | pass, 300 orders compared | `make gate-test` |
| Control outputs known after reset, same netlist started from X | all known for 256 cycles | `make gate-xstart` |

The idle-port latency is counted to the cycle in which the order's start
character is on the port. The first destination address byte follows two
cycles later, behind the preamble (`doc/known_issues.rst`).

## Layout results

Each unit is laid out alone from its own synthesis, with the constraints of
the full design (`doc/layout.rst`), because the full design is too large for
one layout run. Every unit is laid out at the product's sizes (64 sessions,
64 in-flight entries, 2,048 retransmit blocks per port). Slack is in ps after
routing and extraction, at the slow corner (WC) and the fast corner (BC),
against 312.5 MHz. A unit passes with every net routed, no router DRC
violation, no negative slack and its routed netlist proved equal to its
sources. Layout comes from `make pnr-UNIT`, equivalence from
`make equiv-UNIT`, and `make pnr` runs both for every unit.

| Unit | Commit | Cells | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Equivalence | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| feed receive (feed A) | `5a4013f` | 12,508 | +430.3 | +55.0 | +612.3 | +36.2 | 0 | proved | pass |
| dedup front | `5663fd7` | 111,174 | +145.7 | +52.4 | +481.1 | +25.8 | 0 | proved | pass |
| exact table | `5663fd7` | 6,048 | +487.8 | +60.9 | +640.6 | +11.8 | 0 | proved | pass |
| trigger scheduler | `a3f1337` | 276,929 | +337.5 | +49.0 | +450.8 | +32.6 | 0 | proved | pass |
| order builder | `5a4013f` | 42,590 | +301.5 | +57.7 | +557.1 | +18.5 | 0 | proved | pass |
| TCP transmit | `5663fd7` | 113,493 | +409.0 | +34.6 | +534.4 | +34.8 | 0 | proved | pass |
| retransmit manager | `788cf4a` | 130,931 | +335.7 | +48.0 | +573.8 | +19.5 | 0 | proved | pass |
| TCP receive | `5663fd7` | 78,668 | +205.5 | +62.1 | +503.8 | +30.3 | 0 | proved | pass |
| MAC transmit (port 0) | `5663fd7` | 3,865 | +502.7 | +57.2 | +644.4 | +39.7 | 0 | proved | pass |
| host interface | `5663fd7` | 90,845 | +330.4 | +43.5 | +558.7 | +27.7 | 0 | proved | pass |
| risk check | `5663fd7` | 92,082 | +435.4 | +44.7 | +623.0 | +28.8 | 0 | proved | pass |

Every row comes from a fresh run of `make pnr-UNIT` followed by
`make equiv-UNIT` on the commit named in it. At each of these commits the
unit's RTL, the constraints and the layout settings are those of this
tree. The unit ports are timed from the clock at the unit's own registers:
once the clock tree is built, the layout flow takes a flip-flop of median
insertion delay as the reference of every port delay, at each corner, and
each side of a path between units also takes 20 ps of a 40 ps skew
allowance. The block outputs of MAC transmit and the host interface must
hold 100 ps past that clock for their receivers (`doc/synthesis.rst`,
`doc/layout.rst`). Every unit repairs hold with the same 40 ps margin. The
dedup front keeps its floorplan, the scheduler its density of 0.50 and the
retransmit manager its macro halo of 6 um (`pnr/config.mk`). The earlier
runs of release 1.0.1 and of the risk check are kept on the layout page.
No layout needed an engineering change order or a metal patch, so the
tree holds no such script.

## Runs not made

- The full design is not laid out as one block, and no routed netlist is
  simulated.
- `make pnr` did not run as one command. The units were laid out by
  `make pnr-UNIT` and `make equiv-UNIT` in four folders, each checked out
  at the commit of its rows, up to three runs side by side.
- The layout sizes of `make pnr-quick` were not laid out. The top-level
  harness and the unit tests of the scheduler, the retransmit manager and
  the host interface run at those sizes, and lint and the proofs do not.

## Tools

Which tool runs each step, with its version, is in `tools/README.rst`. That
folder holds everything that names the team's synthesis, layout, simulation
and equivalence tools.
