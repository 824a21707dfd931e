# Corella-ME

Corella-ME is an exchange matching engine written in synthesizable
SystemVerilog for an ASIC on ASAP7 at 533 MHz (period 1.876 ns). Sixteen
timestamped gateway ports are merged by a fair sequencer, orders are matched
in per-instrument price ladders backed by a 65,536-order pool, and every input
and result is written to a journal ring in host memory.

This is release 1.0. Every feature below works at the top level, and the
timing at 533 MHz is not yet closed at full size (see Known issues).

## Block diagram

```
 gw rx[P] --> ingress --> sequencer --> front (risk, --> dispatch --> book pipeline --> reorder --+--> journal writer --> AXI4 ring
   AXIS        |  ^         ^    ^       instrument)     window,       (match, pool,     buffer   |                     (128-bit)
               |  |         |    |          |            scoreboard     ladder, auction)          +--> report and feed --> gw tx[P]
               |  |         |    +-- replay reader (AXI4 reads)                                                        --> feed (AXIS)
               |  +-- cancel-on-disconnect     |
               |            +-- admin mailbox  +-- front rejects go straight to the reorder buffer
               +-- ingress rejects -------------------------------------------------------------> report
  time_i --> ingress, sequencer, control        APB4 --> control (registers, counters, interrupts) --> irq_o
```

The top level is `crl_engine` (rtl/crl_engine.sv). Its twelve units each have
their own folder under rtl/. The named builds are thin wrappers in
rtl/builds/: `crl_default`, `crl_lean` (auctions, icebergs, self-trade
prevention and price bands left out), `crl_small` and `crl_large` (the range
corners), and `crl_min` and `crl_min2` (the low end of every tested range:
2 ports, 16 sessions, 1 instrument, 64 ticks, 1,024 orders, and one or two
messages in flight). Each has a file list rtl/crl_<build>.f.

## Features that work

The items below run at the top level and are checked by the testbench
against its reference model.

- Gateway frame checks, per-session sequence numbers (duplicates dropped, gaps
  rejected), session definitions applied at ingress no later than their
  journal record, token-bucket throttles, heartbeats, a future-timestamp bound,
  and session-down with cancel-on-disconnect, also for a failed port and a
  port idle past its bound. Every disconnect enters the sequenced stream, as
  a session mass cancel or a session-down message. A disconnect carries its
  session's port and waits only for room in that port's queue, so traffic
  on other ports never holds it, and a new definition of the session drops
  a disconnect that is still waiting.
- Fair sequencer: watermarks, skew window 0 to 10 us, late frames raised and
  flagged, rotating tie rank, pipelined merge tree, global sequence number.
- Front pipeline: tick and lot conversion without a divider, quantity limits,
  permissions, 48-bit notional limit through a pipelined 32x32 multiply,
  config barriers, slot allocation in sequence order, pool-empty reject.
  An instrument definition waits until it is the oldest message in flight
  and is refused while orders of the instrument hold slots, counted per
  instrument from the slots taken and returned. An accepted definition
  returns the instrument to closed and sends that state on the feed.
- Dispatcher: per-instrument serialization, barriers, two-op park rule, and
  a registered take of the matching core's issue offer.
- Matching core as an overlapped op pipeline: a new op every 4 cycles, up to
  three ops of different messages in flight, the order data, links, level
  entries and bitmap rows read with two cycles of latency in every build,
  every RAM access at a fixed offset from issue, continuation and
  speculative continuation, bypasses by address, credits, park and resume.
  Stages c5 to c7 register every term of the c8 arithmetic that does not
  need the order row read at c6 (the progress, level counts, pre-scan
  terms, a named op's sums, a fill's level totals less its quantity and the
  high parts of the level totals), the c8 stage forms the book write data
  and the outcome and selects between the row read and the row the op
  carries after its arithmetic, and a c9 stage the progress sums and the
  result record. The slot choice is prepared in the cycle before each pick
  for both possible reorder buffer heads. Every address, request and write
  data of the core's RAM ports leaves a register loaded one cycle ahead.
  The auction's scan steps and uncross fills are ops of the same pipeline,
  and the auction unit holds the scan step datapath. Limit, market, IOC, FOK and minimum quantity with
  pre-scan, post-only, icebergs with refill, self-trade prevention in four
  modes (also on modified orders), price bands, cancel, modify (checked before
  any write), session mass cancel through a walker of the session list
  that visits one entry every 2 cycles on two-cycle session-list arrays,
  instrument mass cancel as a sweep, trading states and halts, the auction
  uncross and indicative price and volume. A book crosses only in call:
  pre-open refuses a price that would cross, and every change out of call
  runs the uncross first. Every tick of the crossed range
  is an uncross candidate, and the uncross executes its volume as a sweep
  down the bids and a sweep up the asks, one resting order per fill, with
  icebergs refilled to the tail. Level counts and totals and the auction
  sums are wide enough that no total wraps.
- Execution reports to each session's bound port (decrement reductions to
  both sessions), feed events of two to four beats (three for every order,
  cancel, modify, fill and mass cancel event) with a 32-bit time offset, a
  time event per channel when the upper half of the time changes, and
  per-channel sequence numbers, the slow-port rule, durable output.
- Order pool session lists updated from the retire stream by pipelined list
  passes with a bypass by address, so a fill that frees a resting order
  still retires within its 4-cycle slot.
- Journal ring writer with retry on error responses, ring-full stall and
  commit pointer. Replay of the ring after a reset restores the books, the
  session sequence numbers, the next global sequence number and the tie
  priority state, compares every regenerated result bit for bit, and stops
  with an interrupt and the sequence number at a divergence.
- APB4 registers, 64-bit counters (ingress rejects per reason and per port),
  interrupts, admin mailbox, C register header sw/crl_regs.h.
- The lean build (auctions, icebergs, self-trade prevention and price bands
  left out) rejects a message that asks for a removed feature as unsupported.

## Measured results

Each figure below was printed by the named test of `make test` and is
checked by that test against its target. "Three builds" means
the small corner, the default build and the large corner.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Release to first beat of the aggressor's execution report | at most 48 cycles | 36 (three builds) | top_latency, top_latency_default, top_latency_large |
| Single-op messages, 8 instruments, each port on its own 4 instruments | 4 cycles per message | 4.00 (three builds) | top_throughput_8inst_split, _default, _large |
| Single-op messages, 8 instruments, random sessions on both ports | 4 cycles per message | 4.00 (small, large), 4.01 (default), feed busy 0.749 to 0.750 | top_throughput_8inst, _default, _large |
| Aggressors that each fill one resting order, 8 instruments | 4 cycles per message | 4.00 (three builds) | top_review_p1, _default, _large |
| Single-op messages, one instrument | 16 cycles per message | 16.00 (three builds) | top_throughput_1inst, _default, _large |
| Sweep | 4 cycles per fill | 4.00 (three builds) | top_sweep_rate, _default, _large |
| Sweep through icebergs | 4 cycles per fill | 4.00 | top_iceberg_sweep_rate |
| Session mass cancel | 4 cycles per order | 4.00 (three builds) | top_mass_cancel_session_rate, _default, _large |
| Session mass cancel of one instrument in a full book | 4 cycles per order | 4.00 (three builds) | top_mass_cancel_one_inst_rate, _default, _large |
| Session mass cancel of one instrument, one or three orders of another instrument between cancelled ones | 4 cycles per visited order | 2.00 (4.00 and 8.00 per cancelled order) | book_mass_session_gap1, book_mass_session_gap3 |
| Instrument mass cancel | 4 cycles per order | 4.00 (three builds) | top_mass_cancel_inst_rate, _default, _large |
| Instrument mass cancel over lone icebergs | 4 cycles per order | 4.00 (small, default) | top_mass_cancel_icebergs_rate, _default |
| Auction scan step | none (the requirements give no auction figure) | 12.00 (small), 12.08 (default), 11.92 (large) | top_auction_rate_check, _default, _large |
| Uncross fill, each side | 4 cycles per fill | 4.00 (three builds), and the switch between the sides takes 12 cycles | top_auction_rate_check, _default, _large |
| Op slot use beside 4-step auction scans on another instrument | every slot | 0.94 (small, default), 0.98 (large), missed; 1.00 with the traffic alone | top_scan_slot_use, _default, _large (known failing) |
| Sequencer release at 17 and 33 inputs | 4 cycles per release | 2.83 and 2.93 | seq_release_rate_17, seq_release_rate_33 |
| Ingress session stage | 2 cycles per message | 2.00 | ingress_rate |

The scan step figure is the slope between a book of half and of full size,
so the fixed latency of the first op and the record op is left out.

`make synth` (`syn/run synth`) synthesizes the default build at full size
with the OpenROAD flow's Yosys step on ASAP7, with the twelve units kept as
modules, and then times the netlist with its own OpenROAD script: it counts
cells per unit, buffers the high-fanout nets with
`repair_design -pre_placement`, and reports the worst setup slack per unit on
data pins and macro inputs at the slow corner, at 1,876 ps. No cell is
placed, so wires have zero length. Its last run was made on this release's
RTL before the instrument definition rule, whose risk count tables and
formatter change it does not contain (`syn/run unit risk` gives +233.6 ps
and `syn/run unit report` +13.9 ps with them). Synthesis took 41 min
(2.7 GB peak) and the timing script 22 min (6.7 GB peak), beside other
builds. It ended with 1,066,731 cells after synthesis, 145,019 buffers
added by the repair and 1,633 fakeram and fakeregfile macros of
3,553,266 um2, with no slew, capacitance or fanout violation left, and
`make synth` failed on the negative slack of the matching core. The arrays
over 4,096 bits in flops are the reorder buffer's stored results (9,088
bits) and the core's stage register (7,752 bits).

| Unit | Cells | Area (um2) | Macros | Worst slack (ps) | Failing endpoints |
|---|---|---|---|---|---|
| ingress | 146,651 | 21,063 | 13 | +246 | 0 |
| sequencer | 285,767 | 40,564 | 0 | +646 | 0 |
| risk | 65,303 | 9,375 | 24 | +325 | 0 |
| instrument | 5,069 | 763 | 10 | +990 | 0 |
| dispatch | 18,830 | 2,896 | 24 | +973 | 0 |
| match | 142,263 | 19,929 | 2 | -168 | 40 |
| order pool | 90,031 | 9,617 | 872 | +549 | 0 |
| ladder | 52,972 | 4,970 | 644 | +709 | 0 |
| auction | 30,596 | 5,252 | 0 | +472 | 0 |
| journal | 166,106 | 21,955 | 2 | +305 | 0 |
| report | 168,075 | 22,601 | 18 | +360 | 0 |
| control | 40,004 | 5,748 | 24 | +249 | 0 |
| engine glue | 83 | 8 | 0 | +1,268 | 0 |

The worst match path runs from the row-read flag of the execute stage
(`u_exec.row_read_q`), which selects the order row read from the RAM over
the row the op carries, to a bit of the c10 stage register (`op_q[10]`),
47 cells deep. The same path has +53 ps in the minimum-range build. Timed
again there without the repair's buffers (OpenSTA on the netlist of
`syn/run synth min`), it has +230.5 ps and runs through the flag's buffers
and about 30 cells of adder and compare logic (XNOR, majority and XOR
cells), whose flattened names do not say which RTL signals they compute,
so the path has not been traced to the RTL. The run before this release, on the RTL before the
c7 stage, the early slot choice, the registered auction context and the
auction entry register, had failed in match at -122 ps and in auction at
-396 ps.

`syn/run synth min` and `syn/run synth small` ran the same steps on the
minimum-range build and the small corner, on the same RTL as the full-size
run. The minimum-range build passed, with synthesis in 18 min (1.3 GB peak)
and the timing script in 4 min (2.7 GB peak). It gave 421,548 cells after
synthesis, 465,220 after the repair and 43 fakeram and fakeregfile macros.
The small corner gave 538,161 cells after synthesis, 594,271 after the
repair and 77 macros (synthesis 31 min, timing 4 min, 3.3 GB peak), and
failed in match at -41 ps over 22 endpoints on the path of the full-size
run. Neither left a slew, capacitance or fanout violation. The table gives
the cells after the repair and the worst setup slack per unit at the slow
corner, for the minimum-range build and then the small corner.

| Unit | Cells (min) | Macros (min) | Slack (min, ps) | Cells (small) | Macros (small) | Slack (small, ps) |
|---|---|---|---|---|---|---|
| ingress | 45,361 | 0 | +312 | 52,854 | 9 | +360 |
| sequencer | 49,754 | 0 | +948 | 49,854 | 0 | +727 |
| risk | 68,734 | 8 | +333 | 69,753 | 8 | +280 |
| instrument | 5,239 | 0 | +979 | 14,130 | 0 | +1,014 |
| dispatch | 8,715 | 0 | +1,089 | 18,729 | 24 | +1,050 |
| match | 106,136 | 0 | +53 | 106,030 | 0 | -41 |
| order pool | 19,557 | 28 | +768 | 19,526 | 28 | +629 |
| ladder | 2,132 | 3 | +1,013 | 8,404 | 4 | +1,033 |
| auction | 29,806 | 0 | +354 | 29,912 | 0 | +335 |
| journal | 71,470 | 2 | +466 | 165,979 | 2 | +371 |
| report | 39,331 | 2 | +443 | 39,648 | 2 | +655 |
| control | 18,904 | 0 | +425 | 19,371 | 0 | +304 |
| engine glue | 81 | 0 | +1,316 | 81 | 0 | +1,303 |

In both builds the worst match path is the one of the full-size run, 44
cells deep. The run of the minimum-range build before the timing changes
of the core, the order pool and the dispatcher had failed on match
(-189 ps) and auction (-25 ps).

Units were also measured one at a time with `syn/run unit NAME`, which maps
the unit alone with Yosys and ABC on the slow-corner Liberty and times it
with OpenSTA. Ports take 40 % of the period as input and output delay,
except the read data of the core's RAMs and find-first-set units and the
reorder buffer head, which start at their flop with 69 ps and a flop
driver, the ladder's request inputs, which come from the core's flops, and
the auction's level entry inputs, which leave the core's entry register
(69 ps, set by syn/crl_constraints.sdc, which also applies when the auction
unit is laid out alone). The table gives the worst setup slack before and after the timing changes.

| Unit | Before (ps) | After (ps) |
|---|---|---|
| ingress | -187.9 | +187.6 |
| journal | -224.6 | +69.5 |
| control | -107.0 | +133.2 |
| risk | +100.9 | +154.6 |
| crl_mul32 (four stages) | -168.9 | +84.3 |
| dispatch | +324.0 | +613.6 |
| ladder | not measured | +726.2 |
| match | -487.8 | +103.6 |
| auction | -183.0 | +265.8 |

On this release `syn/run unit match` gives +238.3 ps between registers,
+273.5 ps from the RAM read-data flops, +238.6 ps from the instrument row
read data (at 40 %), +195.9 ps to `issue_ready_o` and +190.5 ps to the
session-list read request (both from inputs at 40 %), and +103.6 ps from
the other inputs at 40 % (`result_stall_i` into the scheduler's
contexts), and passes. A run of the RTL before the auction entry register
gave +45.4 ps on the same path, and, before the reorder buffer head was
timed from its flop, -63.2 ps from that port at the 40 % budget. The
mapping moves by tens to hundreds of picoseconds from run to run at this
logic depth, so these margins are thin.

## Running the checks

The CI command is:

```
make lint test coverage elab formal mutants-ci
```

`make lint` runs Verilator -Wall and slang on the six named builds,
`make test` runs every test listed in dv/tests/*.list on fixed seeds and ends
with the line `N passed, N failed`, and `make elab` reads each build with Yosys
and fails on a latch, a combinational loop, or an undriven or multiply driven
net.

`make test` builds every testbench with Verilator line, branch and user
coverage (line and branch counters on rtl/ only) and keeps each run's data.
`make coverage` merges the data of the last complete `make test` of the same
sources, or runs the suite itself when there is none. It counts lines and
branches over the points of the default and lean builds and fails below
90 % of either, on a missed test-plan cover point, a failed run, or an RTL
file without points or exclusion. Every exclusion has its reason in
scripts/coverage_exclusions.txt, and the cover points are listed in the
Corella-ME Verification document, section 8.

`make formal` runs the SymbiYosys proofs at small sizes. The release order
of the sequencer is proved in parts by k-induction: each of the three port
queues and the merge node keep a slot contract, the idle inputs of the
ports never fall, a merge node moves the port field with the stamp and rank
it takes, and each root pop is released once and in order. Only the wiring
of the tree is read from the RTL, and the assembled sequencer is also
checked to depth 16 (Corella-ME Verification, section 3). The reorder
buffer's order and the bound of the ingress retire queue are proved by
k-induction, and the free list, the scoreboard, the next-link port of the
order pool and the dispatcher, with its rule that nothing is offered while
a barrier runs, are full proofs.

`make mutants-ci` runs the mutant rows of the units listed in
dv/mutants/ci_units.txt, each against its named test, and ends with
`N passed, N failed`. A killed, proved-equivalent or waived mutant passes, and
a survivor, a baseline failure, a build error or a time-out fails. The
mutants are deliberate test bugs applied to copies of the source
(dv/mutants/crl_mutants.tsv). The table holds 33 drawn rows over the twelve
units and the common cells, 16 of them in control logic. After
`make mutants` and the reruns of the rows given new tests, 31 are killed,
m006 (sequencer) is proved equivalent by eqy, and m007 (dispatch) is waived
with its reason in dv/mutants/waivers.txt.

`.ci/run` installs what is missing (ccache included), runs the six targets,
prints the wall and CPU time of each and of the whole run, and closes with
one line that adds up their counts. The top-level, book and auction
benches are compiled at -O1, except the C++ files over 4 MB, which hold
their test tasks and are compiled at -O0. The probe tests are compiled
into the small and default top-level builds only, and those two builds
are compiled file by file, because Verilator would otherwise join their
test tasks with the model code at -O1. Five builds whose data adds nothing
to the coverage figures are compiled without counters. A clean-clone run
of `.ci/run` with an empty HOME on an 8-core machine, beside two syntheses
of the OpenROAD flow, ended with `573 passed, 0 failed` in 18 min 9 s of
wall time and 117 CPU-minutes (CPU seconds: lint 48, test 5,403, coverage
6, elab 278, mutants-ci 675, formal 631). In that run `make coverage`
measured 99.6 % of lines (2,739 of 2,749) and 98.9 % of branches (1,284 of
1,298) over the default and lean builds, with all 200 cover points hit.

Outside CI: `make model` runs the two Murphi protocol models (needs rumur),
`make mutants` runs and records every row of the mutant table, and
`make synth` and `make pnr` run the OpenROAD flow (configuration in syn/,
constraints in syn/crl_constraints.sdc). `syn/run synth BUILD` runs the
synthesis report on another build, and `syn/run unit NAME` synthesizes and
times one unit alone.

`make pnr` (`syn/run pnr`) runs the stock OpenROAD flow on ASAP7 from
syn/crl_pnr.mk and syn/crl_constraints.sdc at 1,876 ps and checks the slow
(WC) and fast (BC) corners. The minimum-range build has 421,548 standard
cells after synthesis, so each of its twelve units is laid out alone with
the same config and constraints, and the 78 cells of engine glue are not
laid out. `make pnr UNITS='ladder instrument'` lays out only the named
units, each in its own folder, and ends with one line per unit and a
closing verdict. A unit fails unless it has non-negative setup and hold
slack at both corners, recovery and removal checks on rst_ni at both
corners with non-negative slack, a delay on every port, every signal net
routed and no router violation. Reset recovery and removal are timed from
clock tree synthesis on. The table below gives the units laid out so far,
the ladder and the instrument unit on 2 cores, the dispatcher and control
on 3, and the auction unit on 6. The auction's first detailed route was
stopped by the machine's memory limit (11.3 GB peak beside other builds),
and the flow was resumed from its global route on 4 cores; its wall time
is the sum of both runs.

| Unit | Cells | Macros | Setup WC / BC (ps) | Hold WC / BC (ps) | Recovery / removal WC (ps) | Nets routed | Router violations | Wall |
|---|---|---|---|---|---|---|---|---|
| ladder | 3,129 | 3 | +556.2 / +855.9 | +44.3 / +30.7 | +1,083.8 / +75.4 | 2,970 of 2,970 | 0 | 59 min |
| instrument | 5,426 | 0 | +541.8 / +846.2 | +60.6 / +28.1 | +1,020.3 / +100.4 | 5,124 of 5,124 | 0 | 62 min |
| dispatch | 10,517 | 0 | +507.4 / +791.9 | +80.5 / +35.9 | +1,043.6 / +107.0 | 10,768 of 10,768 | 0 | 52 min |
| control | 21,148 | 0 | +29.0 / +195.7 | +69.8 / +31.1 | +73.5 / +102.7 | 20,050 of 20,050 | 0 | 79 min |
| auction | 29,826 | 0 | +169.7 / +691.5 | +43.7 / +18.0 | +1,093.2 / +74.3 | 27,973 of 27,973 | 0 | 85 min |

A layout of the report unit on 8 cores (37,926 cells and 2 fakeregfile
macros, 44 min, 14.9 GB peak) routed all 36,174 signal nets with no router
violation and met setup (+25.2 ps WC, +206.4 ps BC), recovery and removal,
and failed hold at both corners (-6.7 ps over 79 endpoints WC, -22.2 ps
over 144 BC). The worst hold path ends at a write-data pin of the channel
sequence table's macro, whose clock branch is delayed by the balancing
buffers of the clock tree and whose Liberty model asks for 50 ps of hold.
A hold margin for the flow's hold repair was not tried. `make
netlist-reset UNIT=report` and `make netlist-test UNIT=report` pass on its
routed netlist, which these zero-delay checks do not time.

`make netlist-test UNIT=name` runs top_min_random (seed 1) in Verilator
with the unit's routed netlist in place of its RTL inside a copy of
crl_engine, every cell replaced by its Liberty function and the macros
modelled by syn/crl_fakeram_models.sv, and with an RTL engine beside it
whose outputs are compared every cycle. `make netlist-reset UNIT=name`
starts the unit's routed netlist from unknown state in Icarus with the
ASAP7 cell models and checks that its control outputs
(dv/netlist/crl_unit_controls.txt) are known for 1,088 cycles after reset.
Both passed on the routed ladder, instrument, dispatch, control and
auction netlists. Without UNIT both targets take the whole-build netlist of `syn/run synth min`, on which
`make netlist-reset` passed before the timing changes and
`make netlist-test` did not finish its Verilator build.

## Known issues

Each line below is a missed target, a feature not yet built, a failing test or
a weakness found by review, with its reason.

- Timing at 533 MHz is not closed at full size. This release's `make
  synth` (on the RTL before the instrument definition rule) fails in match
  at -168 ps over 40 endpoints, on the path from the execute stage's
  row-read flag to the c10 stage register, whose cells have not been
  traced; every other unit passes, auction at +472 ps. `syn/run synth small` fails
  on the same path at -41 ps, `syn/run synth min` passes on it at +53 ps,
  and `syn/run unit match` passes at +103.6 ps. These are the best figures
  of two attempts at the clock, and the path has not been worked on after
  them.
- `make pnr` has passed on the ladder, instrument, dispatch, control and
  auction units of the minimum-range build. A layout of the order pool was
  stopped in macro placement after 30 minutes to free the machine for CI.
  The sequencer and ingress units (45,001 and 41,263 cells after
  synthesis) have not been laid out: the auction's 27,056 cells took
  85 minutes and 11.3 GB, so each would take most of a session's long-run
  time. The report unit was laid out and fails hold at the write-data pins
  of its macro (-6.7 ps WC, -22.2 ps BC), with setup met and every net
  routed. Match, journal and risk are past what routes in the memory of
  this machine. These are the results of two attempts at the layout. Paths
  between units are timed only as 40 % port budgets, and the engine glue
  is not laid out. The control unit closes setup at the slow corner by
  +29.0 ps.
- The netlist checks run one unit's routed netlist inside the RTL engine
  (`make netlist-test UNIT=name`) and from unknown state in Icarus
  (`make netlist-reset UNIT=name`), on one test and one seed, as a
  zero-delay simulation with every unit input held at zero for the reset
  check. The whole-build `make netlist-test` does not finish on the
  422,000-cell netlist.
- Beside 4-step auction scans spaced apart on one instrument, 0.94 of the
  op slots are used at a window of 16 messages (small, default) and 0.98 at
  32 (large), against every slot (top_scan_slot_use, _default, _large, known
  failing). The first op of an auction message emits no result record, so
  the test counts its slot as idle, and at a window of 16 the scan holds
  the reorder buffer head for about 19 slots while the traffic fills the
  other 15 entries, so the sequencer stops and the first new offer comes
  16 cycles after the scan retires. With scans back to back the figure is
  0.37 to 0.57 and is printed only.
- The switch from the buy sweep to the sell sweep of an uncross costs a
  fixed 12 cycles, because the first sell fill is a known continuation of
  the last buy fill.
- A session mass cancel of one instrument takes 2(k + 1) cycles per
  cancelled order when k orders of other instruments lie between two
  cancelled ones in the session's list (4.00 at k = 1, 8.00 at k = 3,
  book_mass_session_gap1 and book_mass_session_gap3), because the walker
  visits one entry every 2 cycles on the two-cycle session-list arrays. The
  target counts visited orders, 2.00 cycles each.
- book_session_cancel_pairs (seed 1) is listed as known failing, because
  on the current timing it no longer makes the hazard it exists for (two
  session-list passes of which the second reads the next link that the
  first writes). book_session_next_bypass makes that hazard by
  construction and passes.
- At 2,048 ticks the follower's level tick passes one AND-OR level after
  its registers, and the session-list next address (four sources) and
  list-row write data pass more than a register and one 2:1 mux. A version
  of the session lists with every address and write data from a register
  was built, and it is not in this release, because the op slot use beside
  scans fell from 0.94 to 0.89 at the default build with it.
- The scheduler writes the whole progress field of a context at c9, with
  the sum fields replaced, rather than the sum fields alone.
- The dispatcher takes the finish, park and book-idle signals of the
  matching core into its state a few gates after the core's registers,
  and the fast path to `issue_ready_o` leaves session walks out, because a
  walk is a barrier. That nothing is offered while a barrier runs is
  proved, and that the risk stage marks every session walk as a barrier is
  read from the RTL.
- A first op that resolves to a reject or a remainder reads its bitmap row
  at c2, whose data is not used.
- Release to the first report beat is 34 to 36 cycles at the small
  corner, by where the message reaches the dispatcher in the core's 4-cycle
  slot. The c9 stage added one cycle, and the earlier figure of 33 was
  measured at a better slot phase. The target of 48 is met.
- The scoreboard knows the failure cycle of a port only from the last read
  of `RegPortFailed` that showed it in service, so a failed-port disconnect
  stamp is checked to within the heartbeats received from then until the
  disconnect is journaled. The time from an idle lapse or a failure to the
  disconnect is not bounded by the interface and is not checked. In one
  round of probe_link_idle_cod the stamps put the first idle disconnect
  about 1.3 us after the bound ran out, against about 25 ns in the other
  idle cases; this is read from the stamps and has not been traced in the
  design. The report-drop count is compared only at drained checkpoints.
- No shipped build has more instruments than sessions, so the risk unit's
  walk over max(NumSessions, NumInstruments) rows is checked by an
  assertion in every build but not run where the instruments are the
  longer table.
- Replay does not restore port watermarks, ports' previous timestamps, token
  buckets, idle timers or failed ports (Corella-ME Interface, section 7.4).
- No run of `.ci/run` on a 2-core machine has been measured.
- Large-corner top-level tests take 39 to 86 s of CPU each, and each first
  runs the initial walk of 262,144 order slots.
- Mutant m022 (order pool) is killed by formal_link_port, a check of the
  pool's next-link port against the read-and-hold behaviour of the RAM
  wrapper. The matching core never uses that hold, so no test of the engine
  sees the fault. The core's rule that link read data is used exactly two
  cycles after its read is asserted in simulation (book_link_rules) but not
  proved.
- Mutant m007 (dispatch) is waived with its reason, not proved.
- Line coverage counts only statements in procedural blocks, and toggle
  coverage is not measured. The cover code and a few book tests read
  internal signals of the sequencer, the journal writer and the matching
  core by name.
