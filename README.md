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
  The auction's scan steps and uncross fills are ops of the same pipeline,
  and the auction unit holds the scan step datapath. Limit, market, IOC, FOK and minimum quantity with
  pre-scan, post-only, icebergs with refill, self-trade prevention in four
  modes (also on modified orders), price bands, cancel, modify (checked before
  any write), session mass cancel through a walker of the session list,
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
| Release to first beat of the aggressor's execution report | at most 48 cycles | 33 (small), 35 (default, large) | top_latency, top_latency_default, top_latency_large |
| Single-op messages, 8 instruments, each port on its own 4 instruments | 4 cycles per message | 4.00 (three builds) | top_throughput_8inst_split, _default, _large |
| Single-op messages, 8 instruments, random sessions on both ports | 4 cycles per message | 4.00 (small, large), 4.01 (default), feed busy 0.749 to 0.750 | top_throughput_8inst, _default, _large |
| Aggressors that each fill one resting order, 8 instruments | 4 cycles per message | 4.00 (three builds) | top_review_p1, _default, _large |
| Single-op messages, one instrument | 16 cycles per message | 16.00 (three builds) | top_throughput_1inst, _default, _large |
| Sweep | 4 cycles per fill | 4.00 (three builds) | top_sweep_rate, _default, _large |
| Sweep through icebergs | 4 cycles per fill | 4.00 | top_iceberg_sweep_rate |
| Session mass cancel | 4 cycles per order | 4.00 (three builds) | top_mass_cancel_session_rate, _default, _large |
| Session mass cancel of one instrument in a full book | 4 cycles per order | 4.00 (three builds) | top_mass_cancel_one_inst_rate, _default, _large |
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
placed, so wires have zero length. Its last run was made on the two-cycle
core before the late changes listed below. Synthesis took 1 h 43 min
(2.6 GB peak) and the timing script 26 min (6.6 GB peak). It ended with
1,076,666 standard cells, 144,704 buffers added by the repair, and 1,634
fakeram and fakeregfile macros of 3,553,368 um2, with no slew, capacitance
or fanout violation left, and `make synth` failed on the three negative
slacks of the table. The only array over 4,096 bits in flops is the reorder
buffer's stored results (Corella-ME Architecture, section 5).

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

The three failing units fail on paths of the matching core. The match path
runs from the order data through the c8 fill arithmetic (71 cells), the
ladder path is the search mask of the core in front of the find-first-set
(68 of its 75 cells are in the core), and the dispatch path starts in the
core's stage registers. After that run the search mask became one compare
per bit (612 ps against 3,534 ps for the pair of a scan step, mapped alone
with Yosys and ABC), the c8 arithmetic was made parallel (3,669 ps to
1,755 ps of logic in `crl_match_exec`, same mapping), the scan step datapath
moved into the auction unit with a carry-save row, and the core was split
into smaller modules. `make synth` was not run again on those changes.

The units changed for timing outside the core were measured one at a time
with `syn/run unit NAME`, which maps the unit alone with Yosys and ABC on
the slow-corner Liberty and times it with OpenSTA, with 40 % of the period
as input and output delay on its ports. The table gives the worst setup
slack before and after the fixes.

| Unit | Before (ps) | After (ps) |
|---|---|---|
| ingress | -187.9 | +187.6 |
| journal | -224.6 | +69.5 |
| control | -107.0 | +133.2 |
| risk | +100.9 | +154.6 |
| crl_mul32 (four stages) | -168.9 | +84.3 |

`syn/run unit match` on the final matching core (Yosys and ABC with the
flow's adder map, OpenSTA at the slow corner, 40 % of the period as port
delay) gives +83 ps between registers inside the core, -523 ps from the
order read data (an input with 750 ps of delay, so about 1.6 ns of logic
follows it) and -488 ps to `issue_ready_o`, the handshake into the
dispatcher. It ended with `FAIL crl_match worst setup slack -522.8 ps`.
## Running the checks

The CI command is:

```
make lint test elab formal mutants-ci
```

`make lint` runs Verilator -Wall and slang on the six named builds,
`make test` runs every test listed in dv/tests/*.list on fixed seeds and ends
with the line `N passed, N failed`, and `make elab` reads each build with Yosys
and fails on a latch, a combinational loop, or an undriven or multiply driven
net. `make formal` runs the SymbiYosys proofs at small sizes: the release
order of the sequencer and the reorder buffer's order are bounded checks
(depth 16 and 12), the free list, the scoreboard and the dispatcher are full
proofs. `make mutants-ci` runs the mutant rows of the units listed in
dv/mutants/ci_units.txt, each against its named test, and ends with
`N passed, N failed`. A killed, proved-equivalent or waived mutant passes, and
a survivor, a baseline failure, a build error or a time-out fails. The
mutants are deliberate test bugs applied to copies of the source
(dv/mutants/crl_mutants.tsv). `.ci/run` installs what is missing (ccache
included), runs the five targets and closes with one line that adds up their
counts. A clean-clone run of `.ci/run` with an empty HOME took 24 minutes
7 seconds on an 8-core machine (135 CPU-minutes), while a single-unit
synthesis ran beside it for part of the time, and ended with
`437 passed, 0 failed`.

Outside CI: `make model` runs the two Murphi protocol models (needs rumur),
`make mutants` runs and records every row of the mutant table,
`make coverage` the coverage report, and `make synth` and `make pnr` the
OpenROAD flow (configuration in syn/, constraints in
syn/crl_constraints.sdc; pnr takes the small corner build). In `make pnr`
the false path from rst_ni holds until placement, and reset recovery and
removal are timed from clock tree synthesis on. `syn/run synth BUILD`
runs the synthesis report on another build, and `syn/run unit NAME`
synthesizes and times one unit alone.

## Known issues

Each line below is a missed target, a feature not yet built, a failing test or
a weakness found by review, with its reason.

- A session mass cancel of one instrument takes more than 4 cycles per
  cancelled order when several orders of other instruments lie between two
  cancelled ones in the session's list: 4.00 with one between them
  (book_mass_session_gap1) and 6.44 with three (book_mass_session_gap3,
  listed as known failing), because the walker's reads and the retire
  path's list updates share the single-ported session links. The walker
  follows one link per cycle through that array, which cannot meet
  1,876 ps at full size. The fix of review row T10 (split next and prev
  arrays read in two cycles) was built and taken out again, because it made
  a fill that frees a resting order take 8 cycles at retire.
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
- Timing at 533 MHz is not closed. The last full-size `make synth` failed
  on paths of the matching core (match -1,038 ps, ladder -1,154 ps,
  dispatch -112 ps) and was not rerun after the changes made for them. The
  c8 stage still chains a 34-bit carry chain between the order row and the
  level write data, and several book RAM addresses come through more logic
  than a register and one 2:1 mux (design review, rows C1 and C4). The
  timing was read before placement with zero wire length. The order pool's
  free FIFO uses fakeregfile_128x64 macros with 47 of 64 bits unused.
- Replay does not restore port watermarks, ports' previous timestamps, token
  buckets, idle timers or failed ports (Corella-ME Interface, section 7.4).
- Large-corner top-level tests take one to several minutes of CPU each.
- Mutant m022 (order pool) is killed by formal_link_port, a check of the
  pool's next-link port against the read-and-hold behaviour of the RAM
  wrapper. The matching core never uses that hold, so no test of the engine
  sees the fault. The core's rule that link read data is used exactly two
  cycles after its read is asserted in simulation (book_link_rules) but not
  proved.
- Mutant m007 (dispatch) is waived with its reason, not proved.
- CI takes 135 CPU-minutes, so it is estimated at about 70 minutes on a
  2-core machine, past the half hour (not measured on such a machine).
- `make coverage` is not part of CI, and no test-plan cover points exist yet.
- Two proofs are bounded: release order at depth 16 and the reorder buffer
  at depth 12.
