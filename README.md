# Corella-ME

Corella-ME is an exchange matching engine written in synthesizable
SystemVerilog for an ASIC on ASAP7 at 533 MHz (period 1.876 ns). Sixteen
timestamped gateway ports are merged by a fair sequencer, orders are matched
in per-instrument price ladders backed by a 65,536-order pool, and every input
and result is written to a journal ring in host memory.

This is release 1.0 with the work that followed it. Every feature below
works at the top level, and `make synth` meets 533 MHz at full size. The
small corner misses it in the matching core by 68.9 ps. Six units of the
minimum-range build are laid out (see Measured results and Known issues).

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
  interrupts, admin mailbox, C register header sw/crl_regs.h. The mailbox
  refuses with `pslverr` a frame whose type byte is a journal record tag
  (80 or above), so every input record of the journal starts below 80.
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
| Session mass cancel of one instrument, one or three orders of another instrument between cancelled ones | 4 cycles per order | 4.00 with one between, 8.00 with three, missed (three builds) | book_mass_session_gap1, _default, _large; book_mass_session_gap3, _default, _large (known failing) |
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
data pins and macro inputs at the slow corner, at 1,876 ps. It also gives
each unit's worst register-to-register path and its worst path that
crosses the unit's boundary (port paths, which include the paths to and
from the engine's own ports). No cell is placed, so wires have zero length.
Its last run was made on this version's RTL before the mailbox's type
check, which adds one term to control's doorbell refusal, and was not
repeated after it. Synthesis took 37 min (2.7 GB peak) beside a CI run and the timing script 10 min (8.9 GB peak).
It ended with 1,073,993 cells after synthesis, 145,060 buffers added by the
repair and 1,637 fakeram and fakeregfile macros of 3,554,390 um2, with no
slew, capacitance or fanout violation left, and every unit met the clock.
The matching core has +217.1 ps, past the tenth of the period (+188 ps)
that it needs as an allowance for wires. Its worst path, 37 cells deep,
runs from the remaining quantity registered for c8 (`u_exec.remaining8`)
to the c8-to-c9 stage register. The arrays over 4,096 bits in flops are the
reorder buffer's stored results (9,088 bits) and the core's stage register
(7,079 bits). The table gives the cells after the repair and the worst
setup slack per unit at the slow corner.

| Unit | Cells | Area (um2) | Macros | Worst slack (ps) | Register paths (ps) | Port paths (ps) | Failing endpoints |
|---|---|---|---|---|---|---|---|
| ingress | 150,486 | 21,248 | 13 | +360 | +437 | +360 | 0 |
| sequencer | 286,925 | 40,702 | 0 | +588 | +588 | +629 | 0 |
| risk | 66,419 | 9,540 | 28 | +273 | +273 | +590 | 0 |
| instrument | 5,247 | 781 | 10 | +923 | +1,192 | +474 | 0 |
| dispatch | 18,733 | 2,871 | 24 | +1,015 | +1,149 | +474 | 0 |
| match | 142,855 | 20,254 | 2 | +217 | +217 | +247 | 0 |
| order pool | 90,046 | 9,617 | 872 | +590 | +947 | +247 | 0 |
| ladder | 52,972 | 4,969 | 644 | +790 | +1,215 | +459 | 0 |
| auction | 31,162 | 5,304 | 0 | +423 | +423 | +472 | 0 |
| journal | 166,106 | 21,955 | 2 | +305 | +305 | +384 | 0 |
| report | 167,345 | 22,565 | 18 | +477 | +895 | +477 | 0 |
| control | 40,673 | 5,880 | 24 | +270 | +653 | +46 | 0 |
| engine glue | 84 | 8 | 0 | +1,264 | +1,666 | +46 | 0 |

The release 1.0 run failed in the matching core at -168 ps (small corner
-41 ps, minimum-range build +53 ps). Its path was traced with a unit run
that keeps the core's submodules (Corella-ME Design Review, section 10,
row M1). It starts at the execute stage's row-read flag
(`u_exec.row_read_q`), which selects the order row read from the RAM over
the row the op carries, and ends at the c8-to-c9 stage register
(`op_q[9].level.hidden[34]`, which the release 1.0 report named through an
alias as `op_q[10]`). In between lie the row select, a named op's reduce
sum (level hidden less row hidden plus message quantity less row visible)
built as two 34-bit adders in series, the carry select of the level
total's high part and the write-data selects, 36 logic levels before
mapping and 44 to 47 cells after it. The next worst register path had the
same shape in the fill datapath. The core now registers at c5 to c7 every
term of that arithmetic that does not need the row read at c6, selects the
row after the arithmetic, and leaves one carry chain in each c8 and c9
sum, with no RAM offset, issue slot or latency moved.

`syn/run synth small` and `syn/run synth min` ran the same steps on the
small corner and the minimum-range build, also before the mailbox's type
check. On that RTL the small
corner fails in the matching core at -68.9 ps over 3 endpoints, on a path
of 47 cells from the c9 stage register to the result record register
(`u_pipe.result_o`), and the minimum-range build passes with +164.3 ps in
the core (register paths +164 ps, port paths +165 ps). Every other unit
passes in both (synthesis 12 and 10 min, timing 4 and 3 min, 4.3 and
3.5 GB peak). The three runs were also made on an earlier state of this
change (without the last three commits of the core's rework, the
saturated pre-scan sum and the disconnect change), where every unit
passed. The table gives the worst setup slack per unit of those three
runs, with the register and port path figures of the matching core and
control.

| Unit | Default (ps) | Small (ps) | Minimum-range (ps) |
|---|---|---|---|
| ingress | +246 | +360 | +312 |
| sequencer | +545 | +832 | +904 |
| risk | +357 | +293 | +293 |
| instrument | +929 | +1,031 | +964 |
| dispatch | +1,023 | +1,050 | +1,141 |
| match | +225 | +192 | +188 |
| order pool | +520 | +584 | +595 |
| ladder | +797 | +1,041 | +1,041 |
| auction | +362 | +376 | +372 |
| journal | +305 | +371 | +438 |
| report | +444 | +593 | +473 |
| control | +249 | +304 | +425 |
| engine glue | +1,268 | +1,309 | +1,302 |
| match, register / port paths | +225 / +251 | +192 / +229 | +207 / +188 |
| control, register / port paths | +624 / +27 | +762 / +51 | +755 / +76 |

`syn/run unit NAME [BUILD] [flat|submodules]` synthesizes one unit alone
with the flow's own synthesis step and the settings of `make synth`, with
the build's configuration, and times it with the same script steps. Ports
take 40 % of the period as input and output delay, except the read data of
the core's RAMs and find-first-set units and the reorder buffer head, which
start at their flop with 69 ps and a flop driver, the ladder's request
inputs, which come from the core's flops, and the auction's level entry
inputs, which leave the core's entry registers (150 ps, set by
syn/crl_constraints.sdc, which also applies when the auction unit is laid
out alone). It reports the worst register path, the worst paths from the
flop-driven inputs, the other inputs and the instrument row, the worst
output path, and every pin of the ten worst paths. `submodules` keeps the
modules inside the unit, so that a path's cells can be read by module
port, and maps differently. The table gives the matching core's unit runs
beside `make synth` for the same RTL (register paths, ps). The two map the
same module differently: a cut of the core from the netlist of
`syn/run synth min`, timed alone with the unit script, agreed with the full
run within 3 ps, while the unit synthesized alone differed by 58 ps. A unit
figure is therefore an estimate with a spread of a few hundred
picoseconds, and a change is judged by its logic levels before mapping.

| RTL | Build | `syn/run unit match` | `make synth` or `syn/run synth BUILD` |
|---|---|---|---|
| release 1.0 | default | +83.8 | -168 |
| release 1.0 | small | -92.2 | -41 |
| release 1.0 | minimum-range | -4.8 | +53 |
| earlier state of the change | default | +156.7 | +225 |
| this version | default | +298.5 | +217.1 |
| this version | small | +250.8 | -68.9 |
| this version | minimum-range | +186.4 | +164.3 |

The unit script of release 1.0 mapped each unit with its own Yosys and
ABC calls and a Kogge-Stone adder map, and gave +103.6 ps for match where
`make synth` gave -168 ps. It was replaced, and its table of unit figures
before and after the timing changes of release 1.0 (match -487.8 and
+103.6 ps, auction -183.0 and +265.8 ps, ingress -187.9 and +187.6 ps,
journal -224.6 and +69.5 ps, control -107.0 and +133.2 ps, risk +100.9 and
+154.6 ps, the four-stage 32x32 multiply -168.9 and +84.3 ps, dispatch
+324.0 and +613.6 ps, ladder +726.2 ps after) cannot be reproduced with the
new script.

## Running the checks

The CI command is:

```
make lint test coverage elab formal mutants-ci
```

`make lint` runs Verilator -Wall and slang on the six named builds,
`make test` runs every test listed in dv/tests/*.list on fixed seeds and ends
with the line `N passed, N failed`, and `make elab` reads each build with Yosys
and fails on a latch, a combinational loop, or an undriven or multiply driven
net. A failing run of a test in dv/tests/known_failing.txt counts as known
failing, and not as failed, only on the seeds and with the failure messages
that its line names.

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
of `.ci/run` with an empty HOME on an 8-core machine, beside a layout of
the report unit on 6 cores, ended with `607 passed, 0 failed` in
16 min 51 s of wall time and 98 CPU-minutes (CPU seconds: lint 37, test
4,620, coverage 6, elab 210, mutants-ci 574, formal 483), with 7 runs
known failing. In that run `make coverage` measured 99.6 % of lines
(2,795 of 2,805) and 98.9 % of branches (1,304 of 1,318) over the default
and lean builds, with all 200 cover points hit.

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
clock tree synthesis on. Every input of a unit takes a minimum delay of
32 ps, the fastest clock-to-output of any flop of the library at the fast
corner, because the hold check credits the driver with that delay and a
unit's inputs come from flops of other units, at times through logic. An
output takes a minimum of 0, because the hold of a path between two units
is checked at the receiving unit. The table below gives the six units laid
out on this version's RTL and constraints, one at a time on 6 cores, in
part beside a CI run. The auction's wall time adds its first attempt,
which stopped at clock tree synthesis as described below, and its run from
the placement that attempt left.

| Unit | Cells | Macros | Setup WC / BC (ps) | Hold WC / BC (ps) | Recovery WC / BC (ps) | Removal WC / BC (ps) | Nets routed | Router violations | Wall | Peak |
|---|---|---|---|---|---|---|---|---|---|---|
| ladder | 3,839 | 3 | +544.2 / +845.6 | +59.9 / +35.8 | +1,011.5 / +1,068.5 | +78.0 / +48.5 | 3,678 of 3,678 | 0 | 6 min | 3.7 GB |
| instrument | 5,597 | 0 | +540.9 / +845.6 | +66.3 / +38.2 | +991.4 / +1,061.8 | +66.3 / +46.2 | 5,295 of 5,295 | 0 | 7 min | 3.4 GB |
| dispatch | 10,562 | 0 | +505.5 / +791.0 | +51.9 / +37.3 | +1,016.8 / +1,075.5 | +71.5 / +41.5 | 10,813 of 10,813 | 0 | 13 min | 5.1 GB |
| control | 20,844 | 0 | +30.7 / +206.3 | +57.1 / +38.1 | +98.1 / +592.8 | +60.5 / +51.7 | 19,759 of 19,759 | 0 | 21 min | 7.9 GB |
| auction | 30,793 | 0 | +115.6 / +690.6 | +21.6 / +19.9 | +1,049.8 / +1,091.9 | +56.9 / +38.7 | 28,941 of 28,941 | 0 | 29 min | 12.3 GB |
| report | 39,218 | 2 | +75.6 / +235.6 | +49.2 / +6.7 | +190.1 / +683.5 | +73.5 / +54.7 | 37,540 of 37,540 | 0 | 49 min | 14.2 GB |

The report unit's fakeregfile macro of the channel sequence table asks
for 50 ps of hold at its write-data pins, its clock branch is delayed by
the tree, and routing takes about 30 ps from those pins after hold repair
has worked on them. The flow therefore repairs hold to 40 ps above zero
(`HOLD_SLACK_MARGIN` in syn/crl_pnr.mk), and the report unit keeps
+6.7 ps BC at that pin. The auction unit repairs hold to 20 ps above zero.
At 40 ps, 4,565 of its endpoints were below the margin, nearly every
register of its scan pipeline, and the resizer stopped at its limit of
5,965 buffers (a fifth of the cells) with the worst at 38.2 ps. At 20 ps it
inserted 971 hold buffers at clock tree synthesis.

The sign-off report also gives the worst setup slack of register-to-register
paths and of paths that start or end at a port. In a unit laid out alone a
port carries 40 % of the period as input or output delay, while before
placement (`syn/run synth min`) a unit's port paths are its paths across
the unit boundary in the whole build. The table gives both, so the delay
that wires and the clock tree add is seen on the register paths apart from
the port budgets. The figures before placement were measured on earlier
RTL, and `syn/run synth min` gives a split only for the units named.

| Unit | Register paths before placement (ps) | Register paths after routing, WC (ps) | Port paths before placement (ps) | Port paths after routing, WC (ps) |
|---|---|---|---|---|
| ladder | +1,283 | +1,120.5 | +356 | +544.2 |
| instrument | not split | +1,087.3 | not split | +540.9 |
| dispatch | not split | +750.8 | not split | +505.5 |
| control | +755 | +772.6 | +76 | +30.7 |
| auction | not split | +276.8 | not split | +115.6 |
| report | +993 | +724.7 | +473 | +75.6 |

The report unit's worst port path after routing runs from `reject_i` to
`reject_ready_o` through 5 gates, between an input and an output budget of
750 ps each. Control's +30.7 ps after routing is of the same kind, from
`apb_req_i` to `apb_rsp_o`. Before placement its worst path within the
unit, from `apb_req_i` to the read data
register, had +425 ps, and that was the figure in the per-unit table. The
path that limits it leaves the read data register `u_regs.read_data_q`
through 22 cells to the engine's `apb_rsp_o` (`syn/run unit control`,
+26.5 ps at the 40 % output budget), whose endpoint is an engine port, so
the per-unit table did not count it for control. Its port path figure
before placement is +76 ps in `syn/run synth min` and +46 ps in
`make synth`.

`make netlist-test UNIT=name` runs top_min_random (seed 1) in Verilator
with the unit's routed netlist in place of its RTL inside a copy of
crl_engine, every cell replaced by its Liberty function and the macros
modelled by syn/crl_fakeram_models.sv, and with an RTL engine beside it
whose outputs are compared every cycle. `make netlist-reset UNIT=name`
starts the unit's routed netlist from unknown state in Icarus with the
ASAP7 cell models and checks that its control outputs
(dv/netlist/crl_unit_controls.txt) are known for 1,088 cycles after reset.
Both passed on the routed ladder, instrument, dispatch, control, auction
and report netlists. Without UNIT both targets take the whole-build netlist of `syn/run synth min`, on which
`make netlist-reset` passed before the timing changes and
`make netlist-test` did not finish its Verilator build.

## Known issues

Each line below is a missed target, a feature not yet built, a failing test or
a weakness found by review, with its reason.

- The matching core does not yet keep a tenth of the period at every
  build. `make synth` at full size passes with +217.1 ps in the core, but on
  the same RTL `syn/run synth small` fails at -68.9 ps over 3 endpoints (c9
  stage register to the result record register, 47 cells, not traced
  further) and `syn/run synth min` passes with +164.3 ps, against +188 ps.
  An earlier state of the change had +225, +192 and +188 ps. The unit runs
  (+298.5, +250.8 and +186.4 ps) did not predict the small corner's
  failure. All margins hold at zero wire length only.
- `make pnr` has passed on the ladder, instrument, dispatch, control,
  auction and report units of the minimum-range build. The report unit
  closes hold with a repair margin of 40 ps and keeps +6.7 ps BC at the
  write-data pins of its macro, so a change that moves the macro or its
  clock branch can fail it again. The auction unit repairs hold to 20 ps,
  because 40 ps needs more buffers than the resizer allows. The order pool, sequencer and ingress
  units have not been laid out (a layout of the order pool was stopped in
  macro placement after 30 minutes in an earlier attempt), because the
  report unit's layout and the full-size syntheses took this work's
  long-run time. Match, journal and risk are past what routes in the memory
  of this machine. Paths between units are timed only as 40 % port budgets,
  and the engine glue is not laid out. The port delays count from the clock
  pin of one register of the unit, so clock skew between the units' trees
  is not in the 32 ps input minimum, and an output minimum of 0 shows only
  that an output changes after that clock. The control unit closes setup
  at the slow corner by +30.7 ps on a port path.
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
- A session mass cancel of one instrument misses the target of 4 cycles
  per order when more than one order of other instruments lies between two
  cancelled ones in the session's list. With k such orders a cancelled
  order costs 2(k + 1) cycles, 4.00 at k = 1 and 8.00 at k = 3 at the
  small, default and large builds (book_mass_session_gap1 and
  book_mass_session_gap3, with _default and _large), because the walker
  visits one entry every 2 cycles on the two-cycle session-list arrays.
  The three gap3 rows are listed as known failing.
- book_session_cancel_pairs (seed 1) is listed as known failing, because
  on the current timing none of its four rounds makes the hazard it exists
  for (two session-list passes of which the second reads the next link
  that the first writes). The test prints per round whether it made the
  hazard and fails when none did. book_session_cancel_pairs_long (60
  rounds) makes it in 4 rounds at each of seeds 1 and 2, and
  book_session_next_bypass makes it by construction. The test draws its
  orders from the same random stream as the retire-delay and stall drivers,
  so a change of timing reshuffles its traffic.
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
  disconnect is journaled. The report-drop count is compared only at
  drained checkpoints.
- A disconnect waits for room in its session's port queue (Corella-ME
  Interface, section 6.1), so a walk is paced by that port's releases. The
  link probes time every idle disconnect and every disconnect of
  probe_link_cod_flood against that rule, from the stamps and two signals
  read inside the engine. The failed-port and requested disconnects of the
  other probes are not timed, a walk of 64 sessions with 100 orders each is
  not run, and no test makes a session whose table names another port than
  the one its disconnect was offered for (such a session gets no message).
  A disconnect already placed when a new definition of its session retires
  is still sequenced after the definition, as section 6.1 states. The
  ingress unit testbench does not reach the held port, the frames let
  through ahead of a disconnect or the drop by a definition, which only
  the top-level probes run.
- The control unit's APB read data leaves the read data register through
  22 cells to `apb_rsp_o`, which has +46 ps in `make synth` (+27 ps on an
  earlier state). The unit laid out alone closes setup at +30.7 ps on a
  path from `apb_req_i` to `apb_rsp_o`. The read mux belongs in front of
  the register.
- `syn/run unit NAME` maps a unit differently from `make synth`, by 58 to
  254 ps on the matching core's register paths for the same RTL, so its
  figures are estimates and only the full runs sign off. Its flop-driven
  inputs of the matching core and the ladder still start at 69 ps, the
  slow-corner delay of DFFHQNx1, while the routed ladder maps its
  registers without reset to DFFHQx4 (93 to 104 ps at the slow corner).
  If the driving registers map the same way, those port figures are
  optimistic by up to 35 ps and the delay of an output buffer.
- The core's rework registers the progress of a message at c6, which holds
  only under the pick's spacing rules. Assertions (`a_prog_early`,
  `a_count_early`, `a_quantity_held`, `a_fill_terms`, `a_highs`) check the
  early terms against the late ones in simulation, nothing proves them,
  and `a_fill_terms` does not check the level total less the partial
  quantity that a partial fill writes.
- No shipped build has more instruments than sessions, so the risk unit's
  walk over max(NumSessions, NumInstruments) rows is checked by an
  assertion in every build but not run where the instruments are the
  longer table.
- A reduce that takes only an iceberg's hidden quantity sends
  `FeedReduce` with the visible quantity unchanged, so the public feed
  shows that the order holds hidden quantity (Corella-ME Interface,
  section 7.2). This was found while the interface was completed and is
  not changed.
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
