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
corners). Each has a file list rtl/crl_<build>.f.

## Features that work

The items below run at the top level and are checked by the testbench
against its reference model.

- Gateway frame checks, per-session sequence numbers (duplicates dropped, gaps
  rejected), token-bucket throttles, heartbeats, session-down with
  cancel-on-disconnect, a future-timestamp bound.
- Fair sequencer: watermarks, skew window 0 to 10 us, late frames raised and
  flagged, rotating tie rank, pipelined merge tree, global sequence number.
- Front pipeline: tick and lot conversion without a divider, quantity limits,
  permissions, 48-bit notional limit through a pipelined 32x32 multiply,
  config barriers, slot allocation in sequence order, pool-empty reject.
- Dispatcher: per-instrument serialization, barriers, two-op park rule.
- Matching: limit, market, IOC, FOK and minimum quantity with pre-scan,
  post-only, icebergs with refill, self-trade prevention in four modes, price
  bands, cancel, modify (checked before any write), session and instrument
  mass cancel, trading states and halts, the auction uncross and indicative
  price and volume.
- Execution reports to each session's bound port, feed events with
  per-channel sequence numbers, the slow-port rule, durable output.
- Journal ring writer with retry on error responses, ring-full stall and
  commit pointer; replay reader with bit-for-bit compare (unit tested).
- APB4 registers, 64-bit counters, interrupts, admin mailbox, C register
  header sw/crl_regs.h.

## Measured results

Each figure below was printed by the named test of `make test`, at the small
build unless noted, and the test checks it against the requirement's target.
The large corner has not been measured.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Release to first beat of the aggressor's execution report | at most 48 cycles | 31 cycles (small and default builds) | top_latency, top_latency_default |
| Single-op messages, 8 instruments interleaved | 4 cycles per message | 10.00 (missed, both builds) | top_throughput_8inst, top_throughput_8inst_default |
| Single-op messages, one instrument | 16 cycles per message | 13.00 (both builds) | top_throughput_1inst, top_throughput_1inst_default |
| Sweep | 4 cycles per fill | 4.00 (both builds) | top_sweep_rate, top_sweep_rate_default |
| Sweep through icebergs | 4 cycles per fill | 4.00 | top_iceberg_sweep_rate |
| Sequencer release at 17 and 33 inputs | 4 cycles per release | 2.83 and 2.93 | seq_release_rate_17, seq_release_rate_33 |
| Ingress session stage | 2 cycles per message | 2.00 | ingress_rate |

Timing at 533 MHz has not been measured on the engine: no `make synth` or
`make pnr` run has been made yet.

## Running the checks

The CI command is:

```
make lint test elab formal
```

`make lint` runs Verilator -Wall and slang on the four named builds,
`make test` runs every test listed in dv/tests/*.list on fixed seeds and ends
with the line `N passed, N failed`, and `make elab` reads each build with Yosys
and fails on a latch, a combinational loop, or an undriven or multiply driven
net. `make formal` runs the SymbiYosys proofs at small sizes: the release
order of the sequencer and the reorder buffer's order are bounded checks
(depth 16 and 12), the free list, the scoreboard and the dispatcher are full
proofs. `.ci/run` installs what is missing, runs the four targets and closes
with one line that adds up their counts.

Outside CI: `make model` runs the two Murphi protocol models (needs rumur),
`make mutants` the mutant table,
`make coverage` the coverage report, and `make synth` and `make pnr` the
OpenROAD flow (configuration in syn/, constraints in
syn/crl_constraints.sdc; pnr takes the small corner build).

## Known issues

Each line below is a missed target, a feature not yet built, a failing test or
a weakness found by review, with its reason.

- The matching core runs one message at a time instead of the slotted op
  pipeline of the architecture, so single-op messages on 8 instruments take
  10 cycles each against a target of 4 (top_throughput_8inst and
  top_throughput_8inst_default fail and are listed as known failing). This
  also breaks the rule against a one-request-at-a-time state machine where
  throughput is specified.
- The targets are measured at the default build and the small corner only;
  the large corner has no top-level test yet.
- The mass-cancel rate (target 4 cycles per order) is not measured; the
  state sequence of the matching core takes about 6 cycles per order.
- Auction ops are longer than the op slot: a scan op takes about 19 cycles,
  an uncross fill about 14 and a gap-price op about 32, against the rule of
  at most 12 cycles from first read to last write. In an uncross, icebergs
  give visible then hidden quantity without refill. The auction scan rate is
  not measured.
- Self-trade prevention does not apply to a modified order, because the order
  row does not keep the self-trade mode.
- In decrement mode only the reduction that uses up the aggressor is reported
  to it (in its closing cancel); earlier reductions are not, so the
  aggressor's reports alone do not add up to its original quantity.
- A fill step that only cancels or reduces a resting order for self-trade
  prevention also sets the instrument's last trade price (found by review,
  not yet tested).
- A session mass cancel does not mark the book as changed for the periodic
  indicative message.
- Replay has been run in the journal's unit tests only: the top-level host
  memory model serves no AXI reads. Replay cannot disable again a session
  whose disconnect put nothing in the sequenced stream (no cancel-on-disconnect
  set).
- The top-level scoreboard accepts RsnUnknownOrder and RsnStaleOrder for each
  other; the named-order rule now makes them deterministic, so the check is
  weaker than it needs to be.
- Three directed tests named by the protocol models are not written: a
  blocked head with a lower bound, the raised disconnect stamp, and a
  watermark equal to the head.
- Ingress counters are kept per event kind, not per port and reason.
- crl_match.sv is about 1,900 lines and is not split into sub-modules, and
  its feature switches are constant conditions rather than generate blocks.
- The front pipeline takes 12 cycles against a budget of 10; the latency
  target is still met.
- Timing has not been closed or measured: `make synth` and `make pnr` have
  not been run on the engine. Stages of the matching core (fill arithmetic on
  RAM outputs, the 512-bit mask in front of the find-first-set), the
  formatter's reject arbitration and the APB read path are timing risks.
- `make mutants` and `make coverage` are not part of CI yet. The mutant
  table (dv/mutants/crl_mutants.tsv, deliberate test bugs applied to copies)
  holds 30 rows. Its last full run took 25 minutes on this machine and left
  rows of the match, ingress, order pool and ladder units marked "baseline
  fails" (their named test did not pass on the unchanged copy in that run),
  so those rows are not yet shown to be killed. Coverage was last measured
  over the passing unit tests only (98.4% of lines, 97.0% of branches of
  rtl/, no top-level runs), and no test-plan cover points exist yet.
- Two proofs are bounded: release order at depth 16 and the reorder buffer
  at depth 12.
