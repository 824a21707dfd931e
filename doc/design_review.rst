==========================
Corella-ME Design Review
==========================

1 Findings
==========

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. Each fault was shown with a concrete
case and the plan was fixed before RTL was written. Rows R1 to R12 come from
the first review and rows S1 to S6 from a second review of the fixed plan.
The rules that settle S1 to S6 are stated in the Corella-ME Architecture,
section 10. Rows P1 to P8 of section 2 cover the matching core's op
pipeline.

Every finding is listed in the table below with its failing case, severity,
fix and the tests or runs that cover it. "Covered, passes" means that every
named test exists and passes in ``make test``. "Covered, fails (known
issue)" means that the test is run but is listed in
``dv/tests/known_failing.txt``. "Covered, fails" without that note marks a
test that fails and is not yet on that list. "Not covered yet" is followed
by the reason. A protocol model named in the table is run by
``make model`` outside CI.

.. list-table::
   :header-rows: 1
   :widths: 5 36 8 31 14 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - R1
     - Slot numbers depended on dispatch timing. A new order on one instrument
       could take a slot returned by a cancel on another instrument in one run
       and a fresh slot in another run, so replay diverged and order IDs could
       not be predicted.
     - serious
     - Slots are allocated in the front pipeline in sequence order and
       returned at retire. Session lists change only at retire, and ops never
       write state shared across instruments.
     - top_determinism, top_random_8inst
     - covered, passes
   * - R2
     - A fill-or-kill order in cancel-aggressor mode counted the quantity
       beyond an own-group order, started filling and was then cancelled at
       that order, leaving a partial fill. Cancel-both, decrement and minimum
       quantity failed alike.
     - serious
     - The pre-scan counts in priority order and follows the self-trade mode.
       It skips own-group orders in cancel-resting mode and stops at the first
       one in the other modes.
     - top_fok_stp_prescan, book_fok_own_group
     - covered, passes
   * - R3
     - A modify that moved a bid above the best ask was appended at the new
       price without matching, leaving a crossed book. The single move op also
       needed two level entries.
     - serious
     - A price change or increase is an unlink followed by the ordinary
       new-order sequence, and a decrease is one reduce op. Level links are
       split into next and prev arrays.
     - top_modify_cross, book_modify
     - covered, passes
   * - R4
     - A mass cancel for a disconnected session was stamped with ``time_i`` and
       was sequenced ahead of an order that the session had sent earlier from
       a gateway whose clock runs ahead. A session-down frame also cancelled
       every session on its port.
     - serious
     - The mass cancel enters the session's own port queue behind its
       accepted frames, with the port's latest timestamp raised to the
       watermark, and ingress disables the session. A session-down frame
       cancels only its own session.
     - top_session_down_order, ingress_session_down, sequencer model
     - covered, passes
   * - R5
     - A cancel that named the wrong instrument with a live order ID was
       serialized on that instrument and edited the other instrument's level
       while an op there could be filling the same order.
     - serious
     - The order data holds its instrument. Before any write, an op on a named
       order requires the row to be in use on the message's own instrument,
       then checks generation and session. A row on another instrument is
       answered with ``RsnUnknownOrder``, because its state can change under
       ops that run unordered with the message.
     - top_wrong_instrument_cancel, book_named_cancel, book_stale_busy
     - covered, passes
   * - R6
     - Reports and trades left before their journal write was acknowledged. A
       reset or error response then lost the records, and after replay the
       same sequence numbers were issued again and a resting order filled
       twice.
     - serious
     - The writer keeps data until OKAY and retries errors, then stops with
       the data held. A durable-output option holds outputs until commit. The
       reset caveat of the default mode is documented.
     - top_journal_error_retry, journal_error_retry, journal_retry_limit,
       report_durable
     - covered, passes
   * - R7
     - With one instrument in call and 64 to 200 crossed levels, every book
       change reran a scan of one level per cycle inside one op, giving 12 to
       50 cycles per message against 4.
     - serious
     - The scan is made of auction-step ops of at most four level entries.
       Indicative values come from a sequenced periodic message for each
       changed instrument in call.
     - book_auction_uncross, book_auction_random, top_auction_uncross
     - covered for function. The scan rate is not measured, and each scan op
       takes about 19 cycles, so a scan of many levels is slower than 4
       cycles per message
   * - R8
     - A live port that took one report every 50 us against a 100 us timeout
       never had a full queue for 100 us at a stretch. It was never failed and
       stalled retire for every port.
     - serious
     - The formatter adds up its waiting time on each port since the queue
       last drained below half and fails the port when the sum passes the
       timeout.
     - top_slow_port, report_slow_port
     - covered, passes
   * - R9
     - Recomputing a 33-input minimum over 64-bit timestamps after each
       release took 7 to 13 cycles against 4.
     - serious
     - A pipelined merge tree of two-input nodes with one-entry buffers and
       subtree bounds. The tie rank rotates with the timestamp, so each node
       resolves ties alone.
     - seq_release_rate_17, seq_release_rate_33, sequencer model
     - covered, passes
   * - R10
     - A sweep through icebergs sent an execute and a refill event for each
       fill, 8 feed beats per fill, so the sweep ran at 8 cycles per fill.
     - serious
     - One execute-and-replenish event per refilling fill.
     - top_iceberg_sweep_rate
     - covered, passes
   * - R11
     - The reset walk was too short for a free stack of 65,536 slots. Without
       a walk the first allocations returned unknown slots.
     - serious
     - Slots come from a high-water counter first and the free FIFO after
       that. The walk of every order row was added later by S6.
     - top_pool_exhaustion, top_reset_mid_traffic, risk_pool_empty,
       formal_free_list
     - covered, passes
   * - R12
     - The ingress session stage claimed one message per cycle with a
       read-modify-write on a single-port RAM.
     - minor
     - One message every 2 cycles, which is above the release rate.
     - ingress_rate, top_ingress_rate
     - covered, passes
   * - S1
     - A post-only modify to a crossing price unlinked the order in its first
       op and was rejected afterwards. The order stayed in use and on its
       session list but in no level, and a later cancel unlinked it again
       through stale links.
     - serious
     - Every check that can reject a modify runs in its first op, before any
       write. The order is unlinked only when all pass, and otherwise it
       stays resting with its priority.
     - top_modify_reject_keeps_order
     - covered, passes
   * - S2
     - A frame stamped far in the future after a clock fault never released.
       Its port stopped for good, and while a neighbouring port was idle the
       merge node passed no bound, so other ports stopped too.
     - serious
     - Ingress rejects a stamp more than a programmable bound above
       ``time_i``. Every merge node passes up the minimum over its children
       of head timestamp or bound.
     - seq_future_timestamp, sequencer model
     - covered, passes
   * - S3
     - An iceberg ahead of an own-group order in one level had its hidden
       quantity counted by the pre-scan. The iceberg refilled behind the
       own-group order, so a fill-or-kill order filled 10 and was cancelled
       with 40 open.
     - serious
     - In the three stopping modes a level's hidden quantity counts only when
       the whole level holds no own-group order. Ahead of such an order only
       visible quantity counts.
     - top_fok_iceberg_own_group, book_fok_own_group
     - covered, passes
   * - S4
     - The uncross looked only at occupied levels. With buys at 110 and 105
       and sells at 100 and 108, the prices 106 and 107 execute 100 with no
       imbalance but were never considered.
     - serious
     - Gaps between adjacent occupied levels are candidate ranges. The final
       tie goes to the tick nearest the reference price, lower tick first.
     - auction_gap_price, book_auction_uncross, top_auction_uncross
     - covered, passes
   * - S5
     - With durable output on, a mass cancel of thousands of orders filled
       the formatter FIFO while its later records could not reach the
       journal, so the commit pointer never passed them and the engine hung.
     - serious
     - Each result is released once the input record and its own record are
       committed. The writer flushes a partial burst after 8 idle cycles.
     - top_durable_mass_cancel, report_durable, journal_partial_flush
     - covered, passes
   * - S6
     - After reset the order RAM kept an old order's row. A cancel by its old
       ID matched a slot already handed to a new order and returned it to the
       free FIFO.
     - serious
     - The initialization walk clears the in-use flag and generation of every
       order row and takes max(2 x NumInstruments, NumSessions, NumOrders)
       cycles.
     - top_reset_stale_cancel
     - covered, passes

2 Op pipeline
=============

The matching core was rebuilt as the overlapped op pipeline of the
Corella-ME Architecture, section 4.5. Rows P1 to P4 come from a review of the
op pipeline as first planned, and rows P5 to P8 from a review of the final
reservation table and op kinds before the RTL was written. Each review was
made by a reviewer who had only the requirements and the plan. Statuses use
the terms of section 1.

.. list-table::
   :header-rows: 1
   :widths: 5 36 8 31 14 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - P1
     - Eight instruments, each message a buy that fills exactly one resting
       sell. A successor issued speculatively 4 cycles later was dropped
       because the aggressor was used up, so every message cost two slots.
     - serious
     - A continuation issues once its predecessor's outcome is known, and
       speculatively only when no other op is ready for the slot.
     - top_review_p1, top_review_p1_default, top_review_p1_large,
       book_fill_one_8inst
     - covered, passes
   * - P2
     - A session mass cancel emptied an instrument's best bid in one op and
       came back to the same instrument two ops later, reading the stale best
       bid. A parked message resuming while its own last op was in flight
       could read a stale best ask in the same way.
     - serious
     - Every op keeps its copy of the instrument row and the book top row
       and takes every write to its instrument that lands while it is in
       flight, so it ends with the youngest. A named-order op reads the rows
       after the order row gives its instrument.
     - top_review_p2, book_mass_return, book_resume_own
     - covered, passes
   * - P3
     - A modify to a crossing price that filled completely left its row in
       use. A cancel of the old ID then passed the named-order check and the
       slot was freed twice.
     - serious
     - The unlink clears the in-use flag and a later place sets it again. An
       assertion in the order pool checks that no slot is returned while its
       row is in use.
     - top_review_p3, book_modify_filled_cancel
     - covered, passes
   * - P4
     - A 500-order mass cancel at the reorder buffer head kept emitting one
       result record per op while AXI writes were stalled, and records were
       lost.
     - serious
     - An op issues only with credit for its record. A slot without credit
       stays empty and ops in flight never stall.
     - top_review_p4, book_mass_stalled
     - covered, passes
   * - P5
     - In a pipelined uncross, a fill that used up the standing order wrote
       its level at c9, after the next fill had read the level at its c3 and
       found the dead order at the head.
     - serious
     - A fill that uses up the standing order ends speculation, and the next
       uncross fill reads the standing rows from the context only. The
       uncross as built runs one op at a time (README known issues), so the
       hazard cannot arise in it yet.
     - book_uncross_next_order, book_uncross_next_order_large,
       top_review_rules
     - covered, passes
   * - P6
     - An iceberg alone at its level refilled by writing its own links, so
       the level head pointed at a stale slot. A decrement against an iceberg
       had no rule for hidden quantity and could loop on zero-lot reductions.
     - serious
     - A refill of a lone order writes no link. A decrement takes the
       reduction from the hidden part first and never refills.
     - book_iceberg_lone_refill, book_stp_decrement_iceberg,
       top_review_rules
     - covered, passes
   * - P7
     - A session's mass cancel on one instrument swept every order of the
       book and skipped other sessions' orders one slot at a time, about
       4,000 cycles per cancelled order in a full book.
     - serious
     - The walk follows the session list in both scopes. The session links
       carry the instrument, so the walker skips other instruments without
       spending an op.
     - book_mass_session_one_inst, top_review_rules
     - covered, passes
   * - P8
     - A fill-or-kill order in cancel-resting mode ignored another session's
       hidden quantity behind an own-group order and was rejected although it
       could fill.
     - minor
     - In cancel-resting mode the pre-scan counts the visible and hidden
       quantity of every other-group order. The level rule stays for the
       three stopping modes.
     - book_fok_hidden_behind_own, top_review_rules
     - covered, passes

3 Full-Size Timing and Feed
===========================

The first full-size synthesis showed that one-cycle reads of the large
arrays cannot hold at the default build, and the first top-level throughput
runs showed that a four-beat feed event per op leaves the feed no headroom.
The plan was changed to two-cycle op arrays, bypass by address, auction
steps and uncross fills as pipeline ops, three-beat feed events and totals
that cannot wrap. Rows T1 and T2 come from those runs and rows T3 to T6
from a reviewer who had only the requirements and the changed plan. Rows T7
to T11 come from a second reviewer who had only the requirements, the plan
and the redrawn reservation table of the Corella-ME Architecture, section
4.5, and worked cases through it before its RTL was written. Statuses use
the terms of section 1.

.. list-table::
   :header-rows: 1
   :widths: 5 36 8 31 14 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - T1
     - At the default build the level entries and order data fill several
       hundred macros. A level read returned the head slot, which addressed
       the order data in the next cycle across two macro fields in one
       1,876 ps cycle, and synthesis showed one address net driving 512
       macros.
     - serious
     - The RAM wrappers take a read latency of one or two cycles, and the
       op arrays are read with two. The reservation table is redrawn with
       bypasses by address.
     - common_ram_1rw_array, common_ram_1rw_macro, common_ram_1r1w_array, common_ram_1r1w_macro, and every book and top-level test, which run the two-cycle schedule
     - covered, passes. Full-size timing of the op pipeline is not closed (section 4, C1 and C4)
   * - T2
     - Eight instruments with random sessions on two ports: every op emitted
       a four-beat feed event, so the feed ran at the book's rate and each
       bubble was lost for good, 4.02 to 4.03 cycles per message.
     - serious
     - Order, cancel, modify, fill and mass cancel events take three beats
       with a 32-bit time offset and a time event per channel when the upper
       half changes. An execute names the order and not its price.
     - top_throughput_8inst, top_throughput_8inst_default,
       top_throughput_8inst_large, report_random
     - covered, passes
   * - T3
     - Buys of 100 at 101 and 10 at 99, sells of 100 at 99 and 10 at 101,
       reference 95: a scan of occupied levels found 99 and 101 tied and took
       99, where the empty tick 100 has no imbalance.
     - serious
     - Each gap between occupied levels is a candidate, and within a winning
       gap the tick nearest the reference price is taken.
     - top_uncross_empty_tick, top_uncross_empty_tick_default,
       auction_gap_price
     - covered, passes
   * - T4
     - Two buys of 2,200,000,000 at one tick wrapped a 32-bit level total,
       and the uncross left the book crossed. At the large corner a 48-bit
       total and a 16-bit count can also wrap.
     - serious
     - Level counts have SlotW plus one bits, level totals, pre-scan and
       auction sums QtyW plus SlotW plus one bits, and the volume of the
       uncross records is 64 bits.
     - top_level_over_2e32, top_level_over_2e32_default, book_wide_level
     - covered, passes
   * - T5
     - The interface table gave the feed four-beat events while the budget
       needed three.
     - medium
     - The Corella-ME Interface, section 7.2, gives three-beat events, and
       rare events take two or four.
     - report_random, top_throughput_8inst
     - covered, passes
   * - T6
     - A read latency derived from each array's size gave the small and
       reduced builds a one-cycle schedule and the default build a two-cycle
       one, so the shipped schedule would never be placed and routed.
     - medium
     - The op arrays have a read latency of two cycles in every build.
     - book_random, book_random_default, book_random_lean,
       top_random_8inst_large, top_min_random (one per build, each on the
       two-cycle schedule, because the read latency of the op arrays is a
       constant of the order pool and the ladder)
     - covered, passes
   * - T7
     - An uncross behind a long head sweep on another instrument: its scan
       step parked at c11 while its fourth level entry and its evaluation
       landed at c11 to c13, so the sums went into the next message's
       context and the uncross price depended on timing.
     - serious
     - A scan step raises finish or park at c15, and its context stays busy
       until then.
     - top_uncross_behind_sweep, top_uncross_behind_sweep_default
     - covered, passes
   * - T8
     - Two buys and two sells of 2,200,000,000 crossing: the uncross volume
       of 4,400,000,000 was kept in the 32-bit aggressor quantity, so each
       sweep stopped after one fill and the book rested crossed.
     - serious
     - The uncross remainder has QtyW plus SlotW plus one bits. A fill takes
       the visible quantity when the remainder's upper bits are set.
     - top_level_over_2e32, book_wide_level
     - covered, passes
   * - T9
     - An admin mass cancel over levels that each hold one iceberg: the
       speculative successor kept the tick because of hidden quantity,
       although the cancel removes the whole order, so every order took 12
       cycles.
     - medium
     - Hidden quantity keeps the tick only for fills. A cancel keeps it only
       when the level count is above one.
     - top_mass_cancel_icebergs_rate, top_mass_cancel_icebergs_rate_default
     - covered, passes (4.00 cycles per order)
   * - T10
     - A session mass cancel of one instrument in a session whose orders
       alternate between two instruments: two walker reads and three unlink
       accesses per cancelled order on one single-ported session-link array
       read in one cycle, at least 5 cycles per order, and a one-cycle
       pointer chase across a macro field.
     - medium
     - Session next and prev links are two arrays with two-cycle reads. The
       walker reads in every other cycle and visits one entry every 2
       cycles. Retire list passes take the cycles between, read at c0 and
       write at c2, with a bypass by address from the pass issued one cycle
       ahead.
     - book_mass_session_gap1, book_mass_session_gap3,
       book_session_fill_neighbours, book_session_walk_unlinked,
       book_session_next_bypass, book_session_next_bypass_default,
       book_session_cancel_pairs, book_session_place_cancel, top_review_p1
     - covered, passes (4.00 cycles per cancelled order with one foreign
       order between and 8.00 with three, which fails as a known issue;
       top_review_p1 4.00 at three builds). Seed 1 of
       book_session_cancel_pairs fails (known issue) because it never makes
       the next-link bypass, which book_session_next_bypass makes
   * - T11
     - Bids 99 x 10, 100 x 20, 101 x 100 and asks 99 x 100, 101 x 10: the
       evaluation pass kept two of the four running sums it needs, so the
       buy volume at 100 could not be formed.
     - minor
     - The scan context keeps four running sums of QtyW plus SlotW plus one
       bits, parked with the context.
     - top_uncross_four_sums, top_uncross_four_sums_default, auction_scan_random
     - covered, passes

4 Built Matching Core
=====================

The matching core on two-cycle op arrays was read as built by a reviewer
who compared the RTL with the Corella-ME Architecture, section 4.5, and the
requirements. Stage delays in this table were read from Yosys and ABC
mappings of single modules onto the ASAP7 slow-corner cells, without wires,
clock-to-output or setup time, so they are lower bounds. Statuses use the
terms of section 1, and "open" marks a finding that is listed in the
README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 36 8 31 14 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - C1
     - The c8 stage of a fill chains the visible plus hidden sum, the
       decrement compare, the fill size, the visible subtract, the refill,
       the 51-bit level update and the zero test of the remainder:
       3,682 ps of logic at the default build against 1,876 ps.
     - serious
     - The fill, place, unlink and pre-scan sums are formed in parallel from
       the row, and the row select is registered at c7. c8 now forms only
       the book write data, the self-trade action and the outcome. The
       progress sums and the result record moved to a c9 stage
       (``crl_match_account``), so records leave at c10 and scan step
       records at c15. No RAM offset moved.
     - every book and top-level test (behaviour), ``syn/run unit match``
       (timing)
     - fixed in the unit run: ``syn/run unit match`` on this release
       gives +238.3 ps register to register and +273.5 ps from the RAM
       read-data flops, and passes at +103.6 ps. No full-size run of this
       release exists, and the last one failed at -122 ps in match
   * - C2
     - The search masks ahead of the find-first-set were formed as a
       subtract across the 512-bit row, 3,534 ps for the pair of a scan step.
     - serious
     - One compare per bit of the row, 612 ps for the pair of a scan step
       with the row AND by the same mapping.
     - book_random, book_random_dense, book_random_8inst,
       book_auction_random, ``syn/run unit match``
     - covered, passes
   * - C3
     - The last level entry of a scan step went through two 51-bit adders
       in series at c11 (2,081 ps).
     - medium
     - The core registers each level entry in the cycle that forms it (c5,
       c6, c8, c11), with visible plus hidden as one quantity, and the
       auction unit takes it one cycle later, with its context write at
       c15. Every adder of the sums has two registered operands behind at
       most a 2:1 mux, and the carry-save rows are gone (section 7).
     - auction_scan_random, auction_gap_price, book_auction_uncross,
       top_uncross_four_sums, ``syn/run unit auction``
     - fixed in the unit run: ``syn/run unit auction`` gives +265.8 ps,
       and the core's entry register is timed by ``syn/run unit match``
   * - C4
     - Several book RAM addresses come through more than a register and one
       2:1 mux: the level entry address through the follower tick choice,
       the order and next link addresses through a three-way mux with a
       decoded select, and the instrument row address of a walk cancel
       through a compare of the order row. Each of these nets fans out to
       hundreds of macros, and no wrapper registers the address at the root
       of its tree.
     - serious
     - Every order, link, level, bitmap and instrument row request, address
       and write data leaves a register loaded one cycle ahead. The
       follower's tick is chosen and registered at c2, and a walk cancel
       reads its instrument rows at c3 from a register. One register drives
       both bitmap row ports, so the ladder's read or write choice folds
       away. At 2,048 ticks the follower's tick passes one AND-OR level
       after its registers.
     - book_follow_tick, book_follow_tick_large, book_walk_row and every
       book and top-level test, ``syn/run unit ladder``
     - fixed (``syn/run unit ladder`` +726 ps without the buffer tree of the
       request nets; ``make synth`` not rerun)
   * - C5
     - The session walker addresses the session links with their own read
       data, one link per cycle through a 32:1 row mux, the pattern of row
       T1.
     - medium
     - The session-list arrays are read with two cycles of latency, and the
       walker addresses a next link from the registered data of its
       previous read, one read every 2 cycles. Retire passes are pipelined
       with a bypass by address (Corella-ME Architecture, section 4.5.6).
     - book_session_walk_unlinked, book_session_walk_backlog,
       book_mass_session_gap1, book_mass_session_gap3, top_review_p1,
       top_review_p1_default, top_review_p1_large
     - fixed (``make synth`` not rerun)
   * - C6
     - The lean build generated the scan step datapath, although no
       message of that build can start a scan.
     - minor
     - Without the auction feature the auction unit's outputs are constant,
       so its datapath has no load, and the core's step logic is gated by
       the same parameter. The lean build was not synthesized to show the
       removal.
     - top_random_8inst_lean, ``make lint`` and ``make elab`` (crl_lean)
     - covered, passes
   * - C7
     - The separate uncross evaluator was still instanced with its inputs
       tied off, and two fields of the auction context served only it.
     - minor
     - The evaluator and the fields are removed, and the scan step
       datapath is the auction unit.
     - auction_scan_random, auction_gap_price
     - covered, passes
   * - C8
     - The one-request assertions of the level entries and the bitmap rows
       left out the reads of a scan step.
     - minor
     - The scan step reads are in both assertions.
     - book_auction_random, top_auction_uncross
     - covered, passes
   * - C9
     - The text of the Corella-ME Architecture, sections 4.5.2 to 4.5.8,
       gave drop, write and bypass cycles of an earlier schedule.
     - medium
     - The text follows the reservation table and the RTL.
     - none (document)
     - fixed
   * - C10
     - The pre-scan total was 50 bits wide while level totals have 51 at the
       large corner, so a level holding close to 2^50 would wrap it.
     - minor
     - The total has one bit above the level totals.
     - none, because such a level needs about 2^18 orders of the largest
       quantity at one tick, which no test can hold
     - fixed, not covered

5 Timing Closure Changes
========================

Three changes made for the clock were reviewed as plans before they were
built, by a reviewer who had only the requirements and the plans: the
registered take of the issue offer in the dispatcher, the split of the
core's c8 stage with registered RAM ports, and the session lists on
two-cycle arrays with pipelined retire passes. No fault could be shown in
the dispatcher change. The findings on the other two are rows Q1 to Q3.
The built RTL of the core and the order pool was then read against the
plans, with cycles worked by hand and no simulation, and its findings are
rows B1 to B6.

.. list-table::
   :header-rows: 1
   :widths: 5 36 8 31 14 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - Q1
     - An admin mass cancel removes a lone iceberg at bid 100 (next bid
       101). The plan's tick rule kept tick 100 because the level had hidden
       quantity, so the follower was dropped at its c5 and the next cancel
       issued 12 cycles after the first instead of 4.
     - minor
     - After a cancel kind the follower keeps its tick only when the level
       count is above one, as before the change. The choice moved from c3
       to c2 unchanged.
     - book_follow_tick, book_follow_tick_large,
       top_mass_cancel_icebergs_rate
     - covered, passes
   * - Q2
     - A crossing modify's fill beat with a linked aggressor is taken, its
       probe issues and frees both queue entries, two more beats are taken,
       and the aggressor's pass comes back as a fourth task for three
       entries, so a slot is lost or stays on its session list.
     - serious
     - The aggressor's entry stays counted from the beat's acceptance until
       the probe's c2, where it is dropped or issued from its own register.
       The assertion ``a_queue_entries`` checks the count.
     - book_session_modify_contra
     - covered, passes
   * - Q3
     - A session mass cancel of one instrument with three orders of another
       instrument between two cancelled ones visits four entries per
       cancelled order at 2 cycles each, 8 cycles per cancelled order
       against 6.44 before.
     - medium
     - None. The walk visits one entry every 2 cycles, so a cancelled
       order costs 2(k + 1) cycles with k foreign orders between, and the
       target of 4 cycles per cancelled order is missed for k above 1
       (Corella-ME Architecture, section 4.5.6). It is listed as a known
       issue.
     - book_mass_session_gap1, book_mass_session_gap3
     - covered, 4.00 cycles per cancelled order at one foreign order
       between, 8.00 at three, which fails (known issue)
   * - B1
     - The core loaded separate bitmap read and write row registers, and
       the ladder chose between them and then the start-up walk row, so
       every bitmap access passed two 2:1 muxes before the macro field.
     - medium
     - One register drives both bitmap row ports, so the ladder's choice
       folds away and only the walk mux remains.
     - book_random, book_random_dense, book_random_8inst,
       ``syn/run unit ladder``
     - fixed
   * - B2
     - The pre-scan's reached flag at c8 is still a sum of five terms (sum,
       visible, hidden, carried and the needed quantity) behind the
       context and count selects, and it feeds the next-kind choice into
       the context register. ``syn/run unit match`` reports -96 ps register
       to register on this path.
     - medium
     - A c7 stage reads the progress, forms the pre-scan slack and the
       level-end and level-reached flags, and registers them, so the c8
       test is one carry-save row against the order row. The slack is not
       kept in the context, because a parked context would lose it.
     - book_core_fok_levels, book_core_fok_levels_default,
       book_core_slack_follow, book_fok_exact_iceberg, book_fok_queue,
       top_fok_exact_iceberg, ``syn/run unit match``
     - fixed (+172.4 ps register to register in one run)
   * - B3
     - The assertion ``a_search_select_one`` of the core's ports cannot
       fail, because both select flags come from one signal.
     - minor
     - ``a_level_tick_c3`` compares the level port's c3 row and tick with
       the pipeline's own copy. A local swap of the two search indices
       made it fire in book_follow_tick_large.
     - book_follow_tick_large and every book test
     - fixed
   * - B4
     - The plan's assertion that no walker read of a next link meets a list
       pass writing that link in the next cycle is missing, so the barrier
       argument that the walker needs no bypass is not checked.
     - medium
     - ``a_walker_read_not_rewritten`` compares recent walker reads of a
       next link with every next-link write of a list pass that was running
       at the read. Holding unlink passes back by a plusarg in a local copy
       made it fire in book_session_walk_unlinked.
     - book_session_walk_unlinked, book_session_walk_backlog
     - fixed
   * - B5
     - The walker's two new assertions hold by construction, because both
       reads are gated by the flag they test.
     - minor
     - ``a_walker_read_phase`` in the pool checks every walker read
       against the pool's own walker phase register. Removing the phase
       turn at the head read in a local copy made it fire.
     - book_session_walk_unlinked, book_session_walk_backlog,
       book_mass_session_gap1, book_mass_session_gap3
     - fixed
   * - B6
     - A retire beat with no pool task waits one cycle behind a fill beat
       whose probe is in flight, although the plan takes such beats at
       once.
     - minor
     - None. The beat costs one cycle of the retire path and no task is
       lost.
     - top_review_p1 (4.00 at three builds)
     - covered, passes

6 Second Timing Pass and Soak Findings
======================================

The c8 and c9 stages, the slot choice and a registered set of session-list
ports were planned again for the clock, and each plan was read by a
reviewer who had only the requirements, the plans and the RTL, with cycles
worked by hand. Rows K1 to K3 are the findings on the core stages, S1 and
S2 on the slot choice, and L1 to L3 on the session-list ports. The
session-list port change was built on its own but is not part of this
release, because the order pool met the clock at full size without it and
the change cost op slots beside scans. Rows V1 and V2 were found by the
top-level soak tests, and D1 by reading the account stage.

.. list-table::
   :header-rows: 1
   :widths: 5 36 8 31 14 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - K1
     - The plan wrote the c9 sums as the context's progress with the sum
       fields replaced. At the side switch of an uncross the c8 outcome
       resets the volume for the sell side, and c9 would write it back, so
       one bid of 100 at 101 against asks of 60 at 99 and 40 at 100 filled
       the bid with no contra fill.
     - serious
     - ``crl_match_sums`` keeps the per-kind choice of fields and the
       side-switch exception, read from the context. ``a_outcome_held``
       checks the other fields.
     - book_auction_uncross, book_auction_random, top_auction_uncross
     - covered, passes
   * - K2
     - The market band compares of the plan wrapped near the ladder ends
       (band 20, reference 10, best ask 5).
     - medium
     - Both compares are formed in TickW + 1 bits with a borrow bit.
     - book_core_band, book_core_band_large
     - covered, passes
   * - K3
     - The planned check that the c7 copy of the progress equals the c8
       context read fired on a modify to a price that does not cross.
     - minor
     - ``a_prog_held`` leaves out ops whose progress comes from the op.
     - book_modify, book_core_slack_follow
     - covered, passes
   * - S1
     - The early speculative condition took the next-state kinds of c3 and
       c7, which put the named-order check on its path.
     - minor
     - It takes the kinds at c2 and c6, and assertions check that the set
       membership is the same one stage later.
     - book_sched_cases, book_random_8inst
     - covered, passes
   * - S2
     - The plan's reason for registering the other c3 outputs of a scan
       step was wrong for the evaluate flag, which the c10 step update
       writes.
     - minor
     - None. Those outputs were not registered.
     - none (plan text)
     - closed
   * - L1
     - A slot returned without ever being linked took its successor and
       prev-link request from stale next-link data, so a short FOK could
       write the prev link of a live order.
     - serious
     - Those terms apply to linked unlinks only, and every bypass compare
       includes the writer's enable.
     - none, because the change is not in this release
     - fixed on its branch, not built here
   * - L2
     - A linked aggressor found at a probe's c2 was counted nowhere in that
       cycle, so a beat could be taken one cycle early.
     - medium
     - The reserve count includes a probe at c2.
     - none, because the change is not in this release
     - fixed on its branch, not built here
   * - L3
     - With writes at c3 a probe beat holds the pool for 4 cycles and a
       pair of passes for 5.
     - minor
     - None. It is inherent to c3 writes on single-port arrays.
     - none, because the change is not in this release
     - accepted on its branch, not built here
   * - V1
     - Orders rested without matching in pre-open, so a sell at 32 and a
       buy at 33 left the book crossed, and it stayed crossed after the
       change to continuous, against the rule that a book crosses only in
       call.
     - serious
     - Pre-open rejects a new order or modify whose price reaches the best
       opposite price with ``RsnStateForbids``, and every change out of
       call runs the uncross first (Corella-ME Interface, section 6.4).
     - top_soak_preopen_cross, book_state_cross, book_state_cross_lean
     - covered, passes
   * - V2
     - Ingress applied a session definition when its retire beat was
       accepted. While the formatter or the pool stalled retire, the
       definition was already in the journal, and a frame sent after the
       commit was rejected as disabled.
     - medium
     - Ingress takes the beat in the first cycle it is offered, and a stall
       flag keeps a held beat from being applied twice (Corella-ME
       Interface, section 6.1).
     - top_session_redefine_stalled, top_soak_mixed
     - covered, passes
   * - D1
     - The account stage instanced the book write datapath a second time
       with its book outputs unused, and rewrote the whole progress field
       at c9 from copies of the c8 values.
     - minor
     - ``crl_match_sums`` forms the sums and record quantities once from a
       small term bundle. The scheduler still writes the whole progress
       field, with the sum fields replaced.
     - book_random, book_random_8inst, book_auction_random,
       top_random_8inst
     - fixed

7 Auction Entry Register and Probe Findings
===========================================

The full-size synthesis failed in the auction unit on a path from the
core's stage registers through the bit select of a bitmap row, the level
total adder and a three-input adder into the scan sums. The plan registers
the level entry in the core and moves every consumer in the auction unit
one cycle later, so the scan sums, the pick and the context write of a
step land at c13, c14 and c15, while the step record still leaves at c15
and no RAM offset moves. A reviewer with the requirements, the plan and
the RTL worked steps, the last totals step and the first evaluation step,
steps of one context 12 cycles apart, a head step beside other
instruments' ops, reset, and the lean, minimum-range and large builds.
Every case held, and rows E1 to E5 are the findings on the plan itself.
Rows V3 and V4 were found by the black-box probe tests of the top level.

.. list-table::
   :header-rows: 1
   :widths: 5 36 8 31 14 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - E1
     - The plan gave the auction's entry inputs the flop delay only in the
       unit run, so a layout of the auction unit alone, with 40 % of the
       period on every input, would fail at -95 ps on the entry adder.
     - medium
     - The layout constraints give the four entry inputs the flop delay
       when the auction unit is the design, with the reason in the SDC.
     - ``syn/run unit auction`` and ``syn/run pnr auction`` (the layout
       passes at +115.6 ps at the slow corner with the entry delay of
       row H2)
     - covered, passes
   * - E2
     - The plan's test list left out the uncross behind a sweep (row T7),
       whose sums now land in the pick cycle, and the lean build's wiring.
       No minimum-range test puts an instrument into call.
     - medium
     - top_uncross_behind_sweep, its default-build row, book_state_cross_lean
       and top_smoke_lean were run. top_min_auction and top_min2_auction put
       the minimum-range builds into call.
     - top_uncross_behind_sweep, top_uncross_behind_sweep_default,
       book_state_cross_lean, top_smoke_lean, top_min_auction,
       top_min2_auction
     - covered, passes. The minimum-range scan is run by top_min_auction
       and top_min2_auction
   * - E3
     - The planned step spacing check looked only at the tail stages, so a
       step of the same context 4 cycles behind would load its context
       before the earlier step's sums landed, unchecked.
     - minor
     - ``a_steps_spaced`` checks c8 to c15, and a copy with the check
       widened to c19 fires.
     - book_auction_uncross, book_auction_random
     - covered, passes
   * - E4
     - Comments on the c14 scan context and the pick-cycle rule of c7 would
       have become false, and the scheduler had no check that an offer
       never takes the context of the c15 scan write.
     - minor
     - Comments corrected, and ``a_offer_not_scan_context`` added.
     - top_random_auction_8inst
     - covered, passes
   * - E5
     - The plan's prototype predated the fill counter change, so its test
       results were taken against older checks.
     - minor
     - The change was built again on the current sources and every test
       of the plan was run there.
     - top_uncross_behind_sweep, top_uncross_behind_sweep_default,
       book_state_cross_lean, top_smoke_lean, auction_scan_random,
       auction_gap_price, book_auction_uncross, top_uncross_four_sums
     - covered, passes
   * - V3
     - With ports sending heartbeats, a write of ``RegIdleBound`` from 0
       found every armed port idle within 3 cycles and disconnected all its
       sessions, because the checks in flight had taken their deadline with
       the old bound of 0. At 2 ports, a port that returned after an idle
       disconnect was found idle again at once, because the scan came back
       to it before its check ended and cleared the mark of its frame.
     - serious
     - A change of the bound drops the checks in flight, the bound is
       registered with each check, and the scan takes at least three slots.
     - ingress_idle_write, ingress_idle_write_small,
       probe_link_idle_heartbeat, probe_link_idle_cod
     - covered, passes
   * - V4
     - An indicative request for a removed or out-of-range instrument was
       rejected with ``RsnBadInstrument`` by the design and answered with
       ``ResNone`` by the top-level model, and the interface named
       neither.
     - minor
     - Corella-ME Interface, section 6.3, rejects every instrument admin
       message for an undefined instrument before any other check, and the
       model follows it.
     - probe_indicative_undefined, probe_admin_edges
     - covered, passes

8 Instrument Definition Rule
============================

An instrument definition used to replace the definition of an instrument
whose book still held orders, so a new base price or tick size put orders
of two prices on one level, and a removal left orders on an undefined
instrument. The change refuses a definition while orders of the instrument
hold slots: the risk unit counts slots taken and returned per instrument,
and a definition waits at the reorder buffer head until the counts are
settled. A reviewer with the requirements, the plan and the RTL worked the
pool-empty wait, returns from every kind of result record, messages in
flight behind and ahead of the definition, reset in mid-traffic, replay and
the one-in-flight builds. The table gives the faults found on the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 36 8 31 14 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - I1
     - The risk unit's walk covered NumSessions rows only, and the count
       RAMs keep their contents over a reset. In a build with more
       instruments than sessions, an order resting on instrument 600 before
       a reset would make every later definition of 600 fail.
     - high
     - The walk covers max(NumSessions, NumInstruments) rows and clears both
       count tables, within the engine's walk.
     - ``a_walk_covers_table`` in every build, risk_random (reset in
       traffic)
     - covered, passes. No shipped build has more instruments than
       sessions, so the case itself is not run
   * - I2
     - The plan sized the counts at 18 and 20 bits, which matches no
       reading of the slot width.
     - minor
     - Counts are slot_w + 1 bits, which holds NumOrders.
     - ``a_held_in_range``, risk_random
     - covered, passes
   * - I3
     - The count tables repeat state that the core's per-instrument top
       row already holds.
     - minor
     - No change. Reading the top row would take the definition through
       the dispatcher, the scheduler and the record stage of the matching
       core, whose timing margin is the thinnest of the engine.
     - risk_random and top_redefine_busy_buy run the count tables built
       instead
     - not changed
   * - I4
     - A definition returns the instrument to closed with no feed event, so
       a consumer that saw the instrument in call keeps call.
     - medium
     - An acknowledged definition sends ``FeedState`` closed on the channel
       it names, and the formatter takes that channel from the frame
       because the table is written in the same cycle.
     - report_random, report_reset, top_redefine_new_ladder,
       top_redefine_emptied, and every top-level test, whose configuration
       definitions now send the event
     - covered, passes
   * - I5
     - A refused definition produces no report, so the host sees it only
       in the journal.
     - minor
     - No change. Every admin result is journaled (Corella-ME Interface,
       section 7.3), and the host reads admin results there.
     - top_redefine_busy_buy and the other refused-definition tests check
       the journal record
     - not changed


9 Disconnect Placement
======================

A probe of the link showed that a disconnect needed room in the queue of
every gateway port, so frames that kept two or more queues full could hold
a ``RegCodRequest`` for as long as the traffic lasted (row V5). The first
plan held every port's frames while a disconnect waited. A reviewer with
the requirements, the plan and the RTL of ingress and control worked
retire ops beside a waiting disconnect, walks of many sessions, queues held
by the skew window and by MaxInFlight, reset in mid-walk, replay and the
2-port, 1-in-flight and 32-port builds, and showed the faults N1 to N5.
The built rule takes the fix of N1: control sends the session's port with
each disconnect, and ingress holds only that port's frames, and only when
taking one would leave no room for the disconnect.

.. list-table::
   :header-rows: 1
   :widths: 5 36 8 31 14 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - V5
     - Ports 0 and 1 of the small build flood one instrument while a
       ``RegCodRequest`` is written. The request was placed 5,124 cycles
       after the write, and in a longer flood only after the traffic
       ended.
     - serious
     - The disconnect carries its port and waits for room in that queue
       alone (row N1).
     - probe_link_cod_flood, probe_link_cod_flood_default (fail on the
       earlier RTL, pass now)
     - covered, passes
   * - N1
     - Holding every port while a disconnect waits: one port's frames
       stamped 900 us ahead fill its queue, and a request for a session of
       another port stops every port until they are released, so healthy
       ports pass their idle bound and are disconnected.
     - serious
     - Control sends the walked port, or for a request the port of its
       session table, with each disconnect. Ingress needs room on that port
       only, lets the frames the port had already received go first, and
       then takes a frame from that port only while room for the
       disconnect is left. A session whose table row names another port
       when the disconnect is issued gets no message.
     - probe_link_cod_flood (held-queue part), ``a_cod_keeps_room``,
       ``a_cod_ahead_pending``
     - covered, passes. The port mismatch is not made by any test
   * - N2
     - Holding every port also held the heartbeats of the empty ports, on
       which the release of the full queues depends, so with a skew window
       of 10 us a disconnect waited about 10 us instead of about 500 ns.
     - medium
     - Fixed by N1. Only the disconnect's port is held.
     - probe_link_cod_flood_default (request and idle-walk parts)
     - covered, passes. The case with a 10 us window is not run
   * - N3
     - The plan bounded a walk's session n at 24 + 6n cycles, but every
       mass cancel of a walk enters the walked port's own queue, so a walk
       is paced by that port's releases and a long walk of a failed port
       with a full queue takes far longer.
     - medium
     - Corella-ME Interface, section 6.1, bounds each session from the
       later of the previous session's placement and room on the walked
       port, and says that a walk is paced by that port's releases.
     - probe_link_cod_flood (walk of a held port), probe_link_idle_cod
     - covered, passes. A walk of 64 sessions with 100 orders each is not
       run
   * - N4
     - A disconnect waiting in ingress or in control's offer register while
       the host redefines the session on another port was applied after
       the definition, and disabled the new logon.
     - medium
     - A retired definition of the waiting session drops the disconnect,
       in ingress and in control's offer register.
     - probe_link_cod_flood (definition part), control_cod_walk
     - covered, passes. A disconnect already placed before the definition
       retires is still sequenced after it, as section 6.1 states
   * - N5
     - A held port lowers ``tready``, which the stream rules did not list.
     - minor
     - Corella-ME Interface, section 3.1, lists the condition.
     - document only
     - fixed in the interface

10 Execute Stage Timing
=======================

The full-size synthesis of release 1.0 failed in the matching core at
-168 ps. The path was traced on a unit run of the flow's own synthesis
step that keeps the core's submodules: it starts at the row-read flag of
the execute stage (``u_exec.row_read_q``), which selects the order row read
from the RAM over the row the op carries, and ends at the c8-to-c9 stage
register (``op_q[9].level.hidden[34]``, which the report named through an
alias as ``op_q[10]``). In between lie the row select, the reduce sum of
a named op (level hidden less row hidden plus message quantity less row
visible) built as two 34-bit adders in series, the carry select of the
level total's high part, and the write-data selects, 36 logic levels
before mapping. The next worst path between registers had the same shape
in the fill datapath without the row select. The change moves every term
that does not need the RAM row to c5 to c7 and registers it, selects
between the RAM row and the carried row after the arithmetic, and leaves
one carry chain in each c8 and c9 sum. No RAM offset, issue slot or
latency moves. A reviewer with the RTL diff worked the context writes of
the op 4 cycles ahead, drops, continuations, resumed messages, the level
bypass at c5, the row source of every op kind and the widths of every
compare, and found no fault.

.. list-table::
   :header-rows: 1
   :widths: 5 36 8 31 14 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - M1
     - ``make synth`` at full size failed in match at -168 ps over 40
       endpoints on the path above, and the small corner at -41 ps.
     - high
     - A named op's sums are formed at c6 and c7 from the carried row and
       the message quantity registered at c5. The progress, level count
       and pre-scan choices are registered at c6, and a fill's level totals
       less its quantity and the high parts of the level totals plus and
       minus one at c7. At c8 a fill chooses its low words before one carry
       select per total, and the c9 sums are single adders.
     - ``make synth``, ``syn/run synth small``, ``syn/run synth min``,
       book_core_named_wide(_default), every book test and the top-level
       rate, latency and random tests
     - fixed at full size. ``make synth`` gives +217.1 ps in match on this
       RTL. On the same RTL the small corner fails at -68.9 ps on the c9
       record path and the minimum-range build has +164.3 ps, where an
       earlier state of the change had +192 ps and +188 ps
   * - M2
     - ``syn/run unit match`` mapped the unit with its own Yosys script and
       passed at +103.6 ps while ``make synth`` failed at -168 ps, so the
       tool used to iterate did not predict the sign-off run.
     - medium
     - The unit run now uses the flow's own synthesis step with the
       settings of the full run, and reports register paths, port paths
       and every pin of the worst paths. On unchanged RTL it still differs
       from the full run by 58 to 254 ps, because Yosys and ABC map the
       same module differently when it is read alone. A cut of the core
       from the full netlist timed alone agrees with the full run within
       3 ps, so the difference lies in the mapping.
     - ``syn/run unit match`` at the default, small and minimum-range
       builds beside ``make synth``, README "Measured results"
     - measured, not removed
   * - M3
     - An FOK sell of 0xFFFE0001 against one bid level of 0x1_7FFF_7FFF,
       of which 0x1_561E_A9E0 is hidden, with no own-group order, was
       rejected in the cancel-aggressor, cancel-both and decrement modes.
       The pre-scan by order carries hidden quantity to the level end in a
       32-bit sum, which wrapped.
     - medium
     - The carried sum saturates at 2^32 - 1, which already reaches any
       needed quantity.
     - top_exec_prescan_wide_level(_default), which failed before the fix
     - covered, passes
   * - L4
     - The report unit's layout failed hold at the write-data pins of its
       fakeregfile macro (-6.7 ps WC, -22.2 ps BC). Hold repair found
       nothing to fix before routing (+4.4 ps at clock tree synthesis) and
       routing took about 30 ps from those pins.
     - medium
     - The flow repairs hold to 40 ps above zero (``HOLD_SLACK_MARGIN`` in
       syn/crl_pnr.mk).
     - ``syn/run pnr report``
     - covered, passes. BC hold is +6.7 ps at that pin
   * - M4
     - The control unit's APB read data leaves ``u_regs.read_data_q``
       through 22 cells to the engine's ``apb_rsp_o``, which has +46 ps
       in ``make synth`` (+27 ps on an earlier state). The unit laid out
       alone closes setup at +30.7 ps on a path from ``apb_req_i`` to
       ``apb_rsp_o``.
     - minor
     - No change yet. The figure is positive, and the read mux belongs
       before the register.
     - ``make synth`` (port paths), ``syn/run unit control``
     - not changed

11 Journal Tags and Port Minima
===============================

The admin mailbox queued any type byte, so a frame typed 80 to FF was
sequenced, rejected in the front and journaled with an input record that
a reader of the ring takes for a result or header record. The doorbell now
refuses such a frame. The layouts of the units credited every input with
5 % of the period as its minimum delay, more than a neighbour's flop gives
at the fast corner, so every input now takes 32 ps and the six units laid
out before were laid out again. A reviewer who had only the requirements
and the two changed rules worked cases through them, and rows J2, H2 and
H4 are its findings.

.. list-table::
   :header-rows: 1
   :widths: 5 36 8 31 14 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - J1
     - The mailbox holds a trading state change whose type byte is 80 and
       the doorbell is rung. The frame is sequenced as message 6, rejected
       with ``RsnMalformed`` and journaled with an input record that
       starts with 80. A replay of the ring halts with a divergence at
       message 5, and the same holds for 8D, 8E, FE and FF.
     - serious
     - A doorbell is refused with ``pslverr`` while the type byte is 80 or
       above, and nothing is queued. The journal writer asserts that every
       input record starts below 80.
     - top_admin_record_types(_default), top_min_admin_record_types,
       control_mailbox, which failed before the fix
     - covered, passes
   * - J2
     - With the refusal built, the interface still listed only a full
       mailbox and the initialization walk as reasons to refuse a
       doorbell, and said that an unknown admin type is rejected with
       ``RsnMalformed``.
     - medium
     - Corella-ME Interface, sections 3.3, 6.3, 7.3 and 8.1, state the
       refusal and how a reader classes a ring unit by its first byte.
     - document only
     - fixed in the interface
   * - H1
     - A unit laid out alone took 93.8 ps as the minimum delay of every
       input, which the hold check credits to the driver. The auction's
       level entries and the ladder's requests come straight from the
       matching core's flops, which give 36.5 ps (DFFASRHQNx1) to 46.2 ps
       (DFFHQx4) at the fast corner at their smallest slew and load, so
       the fast-corner hold slack of +18.0 ps and +30.7 ps that the two
       layouts reported rested on credit the driver does not give.
     - serious
     - Every input takes 32 ps, the fastest clock-to-output of any flop of
       the library at the fast corner. The ladder, instrument, dispatch,
       control, auction and report units were laid out again.
     - ``syn/run pnr`` of the six units, ``make netlist-reset`` and
       ``make netlist-test`` with each unit
     - covered, passes. The six units close hold at +6.7 to +38.2 ps at
       the fast corner
   * - H2
     - The auction's level entry ports took a maximum delay of 69 ps, the
       slow-corner delay of DFFHQNx1 at its smallest slew and load. The
       entry registers have no reset and map to DFFHQx4, which gives 93 to
       104 ps there, and a flop of that kind with its output buffer
       arrived after 135 ps on a routed unit.
     - medium
     - The entry ports take a maximum of 150 ps.
     - ``syn/run pnr auction``
     - covered, passes at +115.6 ps setup at the slow corner
   * - H3
     - The auction's layout with a hold repair margin of 40 ps stopped at
       clock tree synthesis: 4,565 endpoints had less than 40 ps of hold
       slack, and the resizer reached its limit of 5,965 buffers with the
       worst at 38.2 ps.
     - medium
     - The auction unit, which has no macro, repairs hold to 20 ps above
       zero.
     - ``syn/run pnr auction``
     - covered, passes with 971 hold buffers and +21.6 ps and +19.9 ps of
       hold at the slow and fast corners
   * - H4
     - The port delays are taken from the clock pin of one register of the
       unit, so a driver in another unit whose clock arrives earlier gives
       its data earlier than the minimum credits. An output minimum of 0
       only shows that an output changes after that clock.
     - minor
     - None. Skew between the clock trees of units is not known until the
       units are placed together.
     - none
     - not changed, a known issue
