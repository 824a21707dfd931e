# Corella-ME

Corella-ME is an exchange matching engine written in synthesizable
SystemVerilog for an ASIC on ASAP7 at 533 MHz (period 1.876 ns). Sixteen
timestamped gateway ports are merged by a fair sequencer, orders are matched
in per-instrument price ladders backed by a 65,536-order pool, and every input
and result is written to a journal ring in host memory.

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
  rejected), token-bucket throttles, heartbeats, a future-timestamp bound,
  and session-down with cancel-on-disconnect. Every disconnect enters the
  sequenced stream, as a session mass cancel or a session-down message.
- Fair sequencer: watermarks, skew window 0 to 10 us, late frames raised and
  flagged, rotating tie rank, pipelined merge tree, global sequence number.
- Front pipeline: tick and lot conversion without a divider, quantity limits,
  permissions, 48-bit notional limit through a pipelined 32x32 multiply,
  config barriers, slot allocation in sequence order, pool-empty reject.
- Dispatcher: per-instrument serialization, barriers, two-op park rule, and
  a registered take of the matching core's issue offer.
- Matching core as an overlapped op pipeline: a new op every 4 cycles, up to
  three ops of different messages in flight, the order data, links, level
  entries and bitmap rows read with two cycles of latency in every build,
  every RAM access at a fixed offset from issue, continuation and
  speculative continuation, bypasses by address, credits, park and resume.
  The c8 stage forms the book write data and the outcome, and a c9 stage the
  progress sums and the result record. Every address, request and write
  data of the core's RAM ports leaves a register loaded one cycle ahead.
  The auction's scan steps and uncross fills are ops of the same pipeline,
  and the auction unit holds the scan step datapath. Limit, market, IOC, FOK and minimum quantity with
  pre-scan, post-only, icebergs with refill, self-trade prevention in four
  modes (also on modified orders), price bands, cancel, modify (checked before
  any write), session mass cancel through a walker of the session list
  that visits one entry every 2 cycles on two-cycle session-list arrays,
  instrument mass cancel as a sweep, trading states and halts, the auction
  uncross and indicative price and volume. Every tick of the crossed range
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
| Auction scan step | none (the requirements give no auction figure) | 12.00 (three builds) | top_auction_rate_check, _default, _large |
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
placed, so wires have zero length. Its last complete run was made on the
two-cycle core before the timing changes of the core, the order pool and
the dispatcher described below. Synthesis took 1 h 43 min (2.6 GB peak) and
the timing script 26 min (6.6 GB peak). It ended with 1,076,666 standard
cells, 144,704 buffers added by the repair, and 1,634 fakeram and
fakeregfile macros of 3,553,368 um2, with no slew, capacitance or fanout
violation left, and `make synth` failed on the three negative slacks of the
table. A later run was stopped after 70 minutes of synthesis, because the
machine was shared with other builds and the run could not finish in the
time at hand, so no full-size figure exists for the current RTL. The only
array over 4,096 bits in flops is the reorder buffer's stored results
(Corella-ME Architecture, section 5).

| Unit | Cells | Area (um2) | Macros | Worst slack (ps) | Failing endpoints |
|---|---|---|---|---|---|
| ingress | 149,954 | 21,164 | 13 | +60 | 0 |
| sequencer | 285,751 | 40,594 | 0 | +564 | 0 |
| risk | 65,127 | 9,335 | 24 | +219 | 0 |
| instrument | 5,248 | 781 | 10 | +147 | 0 |
| dispatch | 18,794 | 2,892 | 25 | -112 | 1,146 |
| match | 162,875 | 23,481 | 2 | -1,038 | 3,971 |
| order pool | 88,407 | 9,273 | 872 | +255 | 0 |
| ladder | 52,967 | 4,972 | 644 | -1,154 | 138 |
| auction (old evaluator, inputs tied off) | 18,142 | 2,513 | 0 | +590 | 0 |
| journal | 166,593 | 22,003 | 2 | +108 | 0 |
| report | 168,632 | 22,746 | 18 | +404 | 0 |
| control | 38,797 | 5,576 | 24 | +94 | 0 |
| engine glue | 83 | 8 | 0 | +553 | 0 |

The three failing units failed on paths of the matching core: the c8 fill
arithmetic, the search mask in front of the find-first-set, and the path
from the core's stage registers through the issue handshake into the
dispatcher. Since then the search mask became one compare per bit, the c8
arithmetic was made parallel and then split over c8 and a new c9 stage,
every RAM address and write data of the core leaves a register, the
dispatcher registers its take of the issue offer, and the session lists
moved to two-cycle arrays.

`syn/run synth min` ran the same steps on the minimum-range build, on the
RTL before the timing changes of the core, the order pool and the
dispatcher. It gave 414,814 cells after synthesis, 457,354 after the
repair and 43 macros (match 88,347, journal 64,371, risk 63,011, sequencer
45,188, ingress 41,316, report 36,241, auction 29,704, control 16,566,
order pool 15,445, dispatch 7,953, instrument 4,733, ladder 1,862 and 77
cells of glue, counted in the synthesized netlist). It failed on match
(-189 ps, 262 endpoints, into the scheduler's contexts) and auction (-25 ps,
2 endpoints, from the core's stage registers into the scan sums). The small
corner was not synthesized.

Units were also measured one at a time with `syn/run unit NAME`, which maps
the unit alone with Yosys and ABC on the slow-corner Liberty and times it
with OpenSTA. Ports take 40 % of the period as input and output delay,
except the read data of the core's RAMs and find-first-set units, which
start at their flop with 69 ps and a flop driver, and the ladder's request
inputs, which come from the core's flops. The table gives the worst setup
slack before and after the fixes.

| Unit | Before (ps) | After (ps) |
|---|---|---|
| ingress | -187.9 | +187.6 |
| journal | -224.6 | +69.5 |
| control | -107.0 | +133.2 |
| risk | +100.9 | +154.6 |
| crl_mul32 (four stages) | -168.9 | +84.3 |
| dispatch | +324.0 | +613.6 |
| ladder | not measured | +726.2 |
| match | -487.8 | -497.6 |

The match figures split as follows. Before the c8 split and the registered
ports, the core gave +83.1 ps between registers, +200.9 ps from the RAM
read-data flops and -487.8 ps to `issue_ready_o`. After them it gives
-96.0 ps between registers (from the order row through the used-up and
pre-scan compares and the next-kind choice into a context register),
-75.1 ps from the RAM read-data flops, -353.9 ps from the instrument row
read data (still at 40 %), -497.6 ps to `issue_ready_o` and -422.7 ps to
`auction_ctx_o`, and it ends with `FAIL crl_match worst setup slack
-497.6 ps`. A run on nearly the same RTL gave +160.2 ps between registers,
so the mapping moves by about 250 ps from run to run at this depth.
`issue_ready_o` now ends in one flop of the dispatcher after one gate.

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
of the sequencer is proved in parts by k-induction of length 2: each of the
three port queues and the merge node keep a slot contract, and the idle
inputs of the ports never fall. The assembled sequencer is also checked to
depth 16, and two links between the parts are argued from the RTL
(Corella-ME Verification, section 3). The reorder buffer's order is proved
by k-induction of length 2, and the free list, the scoreboard, the
next-link port of the order pool and the dispatcher are full proofs.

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
one line that adds up their counts. A clean-clone run of `.ci/run` with an
empty HOME on an 8-core machine ended with `503 passed, 0 failed` in
27 minutes 29 seconds and 191 CPU-minutes (CPU seconds: `make test` 8,573,
`make mutants-ci` 1,239, `make formal` 1,121, `make elab` 439, `make lint`
72, `make coverage` 8). In that run `make coverage` measured 99.8 % of lines
(2,587 of 2,591) and 98.7 % of branches (1,224 of 1,240) over the default
and lean builds, with all 198 cover points hit.

Outside CI: `make model` runs the two Murphi protocol models (needs rumur),
`make mutants` runs and records every row of the mutant table, and
`make synth` and `make pnr` run the OpenROAD flow (configuration in syn/,
constraints in syn/crl_constraints.sdc). `syn/run synth BUILD` runs the
synthesis report on another build, and `syn/run unit NAME` synthesizes and
times one unit alone.

`make pnr` (`syn/run pnr`) runs the stock OpenROAD flow on ASAP7 from
syn/crl_pnr.mk and syn/crl_constraints.sdc at 1,876 ps and checks the slow
(WC) and fast (BC) corners. The minimum-range build has 414,814 standard
cells after synthesis, so each of its twelve units is laid out alone with
the same config and constraints, and the 77 cells of engine glue are not
laid out. `syn/run pnr` fails unless every unit has non-negative setup and
hold slack at both corners, recovery and removal checks on rst_ni at both
corners with non-negative slack, a delay on every port, every signal net
routed and no router violation. Reset recovery and removal are timed from
clock tree synthesis on. `make pnr` has not been run on this build.

`make netlist-test` runs top_min_random (seed 1) in Verilator on the netlist
of `syn/run synth min`, with every cell replaced by its Liberty function,
the macros modelled by syn/crl_fakeram_models.sv, and an RTL engine beside
the netlist whose outputs are compared every cycle. `make netlist-reset`
starts the same netlist from unknown state in Icarus with the ASAP7 cell
models and checks that every valid, ready, pready, pslverr and irq output is
known from the release of reset through the initialization walk and 64
cycles after it. It passed on
the netlist of the RTL before the timing changes (1,088 cycles).
`make netlist-test` did not finish: Verilator had not built the 415,000-cell
netlist after 14 minutes at 5.3 GB.

## Known issues

Each line below is a missed target, a feature not yet built, a failing test or
a weakness found by review, with its reason.

- A session mass cancel of one instrument takes 2(k + 1) cycles per
  cancelled order when k orders of other instruments lie between two
  cancelled ones in the session's list (4.00 at k = 1, 8.00 at k = 3,
  book_mass_session_gap1 and book_mass_session_gap3), because the walker
  visits one entry every 2 cycles on the two-cycle session-list arrays. The
  target counts visited orders, 2.00 cycles each.
- book_session_cancel_pairs (seed 1) is listed as known failing. On the
  merged core and dispatcher timing it no longer makes the hazard it
  exists for, two session-list passes of which the second reads the next
  link that the first writes, although the lists it checks are correct.
- Beside 4-step auction scans spaced apart on one instrument, 0.94 of the
  op slots are used at a window of 16 messages and 0.98 at 32, against every
  slot, while the same single-op traffic alone uses every slot
  (top_scan_slot_use, _default, _large, known failing). About three slots
  of each scan period stay idle. Which slots idle cannot be seen from the
  ports, and the cause is not yet found. With scans back to back the
  figure is 0.37 to 0.57 and is printed only.
- The switch from the buy sweep to the sell sweep of an uncross costs a
  fixed 12 cycles, because the first sell fill is a known continuation of
  the last buy fill.
- Timing at 533 MHz is not closed. The last complete full-size
  `make synth` was made before the timing changes of this release and
  failed on match (-1,038 ps), ladder (-1,154 ps) and dispatch (-112 ps).
  On the current RTL, `syn/run unit match` fails at -96 ps between
  registers on the c8 path from the order row through the pre-scan and
  used-up compares into the context (design review, rows C1 and B2),
  -497.6 ps on the path from `rob_head_i` through the slot choice to
  `issue_ready_o`, and -422.7 ps to `auction_ctx_o` against a 40 % output
  budget. `syn/run unit dispatch` (+613.6 ps) and `syn/run unit ladder`
  (+726.2 ps) pass. The timing was read before placement with zero wire
  length, and the order pool's free FIFO uses fakeregfile_128x64 macros
  with 47 of 64 bits unused.
- At 2,048 ticks the follower's level tick passes one AND-OR level after its
  registers, and the session-list next address (four sources) and list-row
  write data pass more than a register and one 2:1 mux.
- The dispatcher still takes the finish, park and book-idle signals of the
  matching core combinationally into its state.
- Release to the first report beat grew from 33 to 36 cycles at the small
  corner with the c9 stage, against the one cycle the stage adds. The other
  two cycles were not traced. The target of 48 is met.
- Three assertions cannot fail as written (the core's search select and the
  walker's two read-phase checks), and the planned check that no walker
  read meets a list pass writing the same next link is missing (design
  review, rows B3 to B5).
- `make pnr` has not been run. The match (88,347 cells), journal (64,371)
  and risk (63,011) units of the minimum-range build are past what routes
  in the memory of this machine, paths between units are timed only as
  port budgets, and the engine glue is not laid out. A layout trial of the
  instrument unit reached detailed routing and was stopped there.
- `make netlist-test` does not finish on the 415,000-cell minimum-range
  netlist, and `make netlist-reset` has run only on the netlist of the RTL
  before the timing changes.
- Replay does not restore port watermarks, ports' previous timestamps, token
  buckets, idle timers or failed ports (Corella-ME Interface, section 7.4).
- Large-corner top-level tests take one to several minutes of CPU each.
- Mutant m022 (order pool) is killed by formal_link_port, a check of the
  pool's next-link port against the read-and-hold behaviour of the RAM
  wrapper. The matching core never uses that hold, so no test of the engine
  sees the fault. The core's rule that link read data is used exactly two
  cycles after its read is asserted in simulation (book_link_rules) but not
  proved.
- Mutant m007 (dispatch) is waived with its reason, not proved, and m043
  (instrument) is caught only by an RTL assertion, not by a check of the
  risk testbench.
- Two links of the release order proof, that a merge node moves an entry's
  port field with its stamp and rank and that each pop at the top of the
  tree reaches the release register in order, are argued from the RTL and
  checked only to depth 16 and in simulation.
- Line coverage counts only statements in procedural blocks, and toggle
  coverage is not measured. The cover code reads a few internal signals of
  the sequencer and the journal writer by name.
- CI takes 191 CPU-minutes against a budget of 150, of which `make test`
  takes 143, so on a 2-core machine it is estimated at about 95 minutes,
  inside the 120-minute limit but far past the half hour (not measured on
  such a machine).
