==============================
Corella-ME Verification Plan
==============================

1 Testbench
===========

The testbench is written in SystemVerilog and runs under Verilator 5 with
``--binary --timing --assert``. Every run starts from random initial state
and has assertions on. Expected values come from one transaction-level
reference model written from the specification, never from the RTL. Where
the model and the RTL disagree, the specification decides which one is
fixed.

The top-level testbench (``dv/top/tb_top.sv`` with ``tb_top_pkg.sv``) is
built from the shared components in ``dv/common`` listed below. It runs at
the small build (``tb_top_small.f``), the default build
(``tb_top_default.f``), the large corner (``tb_top_large.f``), the lean
build (``tb_top_lean.f``) and the two minimum-range builds
(``tb_top_min.f`` and ``tb_top_min2.f``, one instrument with one or two
messages in flight).

=========================  ==========================  ==========================================
Component                  File                        Function
=========================  ==========================  ==========================================
Gateway session models     ``crl_tb_gateway.sv``       One link model per port. Sessions have
                                                       their own clock offsets and link delays.
                                                       Reports see random or slow ``tready``.
                                                       Heartbeats and session-down frames are
                                                       sent.
Time source                ``crl_tb_time.sv``          ``time_i`` advancing 2 ns per cycle,
                                                       running through reset
Host memory model          ``crl_tb_host_mem.sv``      AXI4 slave with random AW, W and B stalls
                                                       and SLVERR injection on writes, and random
                                                       AR and R stalls, read delays and SLVERR
                                                       injection on reads. It holds the ring,
                                                       follows the host read pointer and fails a
                                                       run that reads outside replay or writes in
                                                       replay mode.
Feed consumer              ``crl_tb_feed_sink.sv``,    Receives the feed, checks channel sequence
                           ``crl_tb_book.svh``         numbers and rebuilds every book
APB driver                 ``crl_tb_apb.sv``           Register access. Addresses are taken from
                                                       ``sw/crl_regs.h`` through
                                                       ``sw/crl_regs_dpi.c``.
Reference model            ``crl_tb_model.svh``        Transaction-level matching engine
Scoreboard                 ``crl_tb_scoreboard.svh``   Parses the journal ring and compares every
                                                       result record, report and feed event with
                                                       the reference model. The stamp and place
                                                       in the port's order of every disconnect
                                                       without a session-down frame are checked
                                                       against the frames and heartbeats sent on
                                                       the port and the idle bound, skew and
                                                       requests seen on APB. Reports that a
                                                       failed port never takes are counted as
                                                       the expected ``report_drop``.
=========================  ==========================  ==========================================

Unit testbenches exist for the common cells, the ingress, the sequencer, the
front pipeline (``crl_risk`` with ``crl_instrument``), the dispatcher, the
book (``crl_match`` with ``crl_order_pool`` and ``crl_ladder``, against its
own model in ``crl_book_model_pkg.sv``), the auction unit, the journal,
the formatter and control. They are placed in ``dv/unit/<unit>``.

2 Correctness Properties
========================

The five properties of the requirements are checked at the places listed
below. Properties 1 to 4 are checked on every top-level run.

===  ====================================================  ============================================  ===========
No.  Property                                              Where checked                                 Status
===  ====================================================  ============================================  ===========
1    No book is crossed at rest outside call               feed consumer after every add, and the        present
                                                           model's books at every quiet checkpoint
2    Original quantity equals filled plus cancelled plus   per order on the reports the engine sent, at  present
     resting                                               every quiet checkpoint and at the end of
                                                           every test, and inside the reference model
                                                           when a slot is released
3    Every fill is at the resting price in strict          feed consumer on every execute (resting       present
     price-time priority                                   price, best level, head of the level), and
                                                           every result record against the model
4    The feed-rebuilt books equal the engine's books       feed-rebuilt books against the engine's RAMs  present
                                                           read through a testbench backdoor and
                                                           against the model's books, at quiet
                                                           checkpoints and at the end of every test
5    Replaying the journal reproduces every output bit     top_replay_outputs compares every report and  present
     for bit                                               feed event of an outputs-on replay with the
                                                           live run, and the journal unit tests compare
                                                           regenerated results
===  ====================================================  ============================================  ===========

The engine's books are read through a testbench backdoor, by hierarchical
references into the order pool, ladder and instrument RAM arrays made in
``crl_tb_feed_sink.sv``. At every quiet checkpoint each occupied bit of a
bitmap row is followed to its level entry, and the queue is walked through
the next links. The IDs and visible quantities must equal the feed-rebuilt
level, and the entry's count, tail and quantity sums must agree with the
walk. No order row may be in use outside a level. The trading state,
reference price and last trade price of every defined instrument must equal
the model's. A backdoor that cannot be read is an error.

Conservation is checked on the reports the engine sent, applied per order in
sequence order. The first report of a modify that re-enters its order sets
the original quantity to the order's fills and cancels so far plus the new
quantity. Fills, cancels and self-trade reductions plus the resting quantity
must equal the original quantity. The resting quantity is the visible part
from the feed-rebuilt book plus the hidden part from the engine, and the last
leaves reported must equal it. Orders of a session that missed reports,
because it was unbound or on a failed port, are not checked.

3 Formal Properties
===================

Six properties are checked with SymbiYosys at small sizes: 2 ports, 2
instruments and 4 messages in flight, with 4 order slots for the free list
and 16 for the link port. Each proof folder holds a wrapper of immediate
assertions over registered state and one or more ``.sby`` files, each with
a proof task and a cover task. ``make formal`` (``formal/run``) runs every folder side by side,
in CI. ``FORMAL_JOBS`` limits how many run at once and ``FORMAL_TIMEOUT``
sets the time limit of each (3,600 s). A proof that fails, times out or
ends undecided fails the target. The same assertions, invariants included,
are written as concurrent assertions and run in Verilator by the tests of
``dv/tests/signoff.list`` and by ``dispatch_proof_properties``.

The proofs and their lengths are listed below. PDR proves a property for
every reachable state and has no depth. A proof by k-induction of length k
checks every trace of k cycles from reset and shows that k cycles on which
every assertion holds are always followed by one on which they hold again.

===  =========================================  =====================  ==================  ===========================  ===========================
No.  Property                                   Unit                   Folder              Proof                        Simulation test
===  =========================================  =====================  ==================  ===========================  ===========================
1    The sequencer releases in (timestamp,      ``crl_sequencer``      ``release_order``   unbounded by parts,          formal_release_order
     rank) order                                                                           k-induction of length 2
2    The free list never holds a slot twice     ``crl_order_pool``     ``free_list``       unbounded, PDR               formal_free_list
3    The scoreboard never has two messages      ``crl_dispatch``       ``scoreboard``      unbounded, PDR               formal_scoreboard
     issued or parked on one instrument
4    The reorder buffer loses and duplicates    ``crl_journal``        ``rob_order``       unbounded, k-induction of    formal_rob_order
     nothing                                                                               length 2
5    The next-link port of the order pool       ``crl_order_pool``     ``link_port``       unbounded, PDR               formal_link_port
     returns the word last written to a slot
     two cycles after its read, and holds it
     until the next read's word is due
6    The ingress retire queue never overflows   ``crl_ingress``        ``retire_queue``    unbounded, k-induction of    every test, through
                                                                                           length 2 (12 at              ``a_retire_queue_room``
                                                                                           MaxInFlight 2)
===  =========================================  =====================  ==================  ===========================  ===========================

The cover tasks reach their cover points within 16 cycles (release order),
12 (free list and reorder buffer), 16 (scoreboard), 40 (link port) and 24
(dispatcher).

A property is rarely inductive alone, so the wrappers of the proofs by
k-induction add invariants, which are proved with the property. The
reorder buffer wrapper ties every live entry to its tag, its stored results
and its state in the stand-in of the matching core, describes the results
waiting in the pass-through queue by their ordinals, and relates the
retire register to the journal copy.

The release order is proved in parts, because no engine finished on the
whole sequencer. Every slot of the merge tree (the head of a port queue or
the buffer of a merge node) shows a head, its stamp, its rank and a bound to
its parent, and only the parent pops it. The key of an entry is its
(timestamp, rank) pair. Each slot must keep the three terms of the slot
contract given below.

=====  ======================================================================
Term   Rule
=====  ======================================================================
Hold   A head stays, with its stamp and rank, until the parent pops it
Order  No head has a key below the key of the last head popped from the slot
Bound  No head lies below the largest bound the slot showed while empty
=====  ======================================================================

The checks in the folder are listed below. The port proof runs once for each
of the three ports (``Port`` 0 to 2), because each port has its own rank
table. The node and port wrappers hold their own invariants, which are
proved with the contract.

===============================  ======================  ===============================  ===============================  ===========================
File and task                    Unit                    Assumed                          Asserted                         Engine
===============================  ======================  ===============================  ===============================  ===========================
``release_port0.sby``,           ``crl_sequencer_port``  The idle bound never falls, and  The contract, and every head     k-induction of length 2,
``release_port1.sby``,                                   a pop comes only with a head     carries the rank of its port at  Bitwuzla
``release_port2.sby``                                                                     its stamp
``release_node.sby``             ``crl_sequencer_node``  Both children keep the           The contract towards the         k-induction of length 2,
                                                         contract and are empty with a    parent, and a child is popped    Bitwuzla
                                                         zero bound in reset, and the     only with a head
                                                         parent pops only a full buffer
``release_order.sby``, ``idle``  ``crl_sequencer``       Time never wraps                 The idle bound and the idle      k-induction of length 2,
                                                                                          input of the control port never  Yices
                                                                                          fall
``release_order.sby``, ``bmc``   ``crl_sequencer``       Time never wraps                 The rank tables of the three     bounded, depth 16, Bitwuzla
                                                                                          ports equal the table of the
                                                                                          property, and releases leave in
                                                                                          key order
===============================  ======================  ===============================  ===============================  ===========================

The parts compose as follows. Node 1 merges port 1 and the control port, and
node 0, the root, merges node 1 and port 0. The ports take the idle bound of
the sequencer and the control port takes the delayed time, and the ``idle``
task shows that neither falls, so the port proofs apply to the three queues.
Both children of node 1 then keep the contract, so node 1 does, and then
both children of node 0 do, so the root does. A child is popped only with a
head, which the port proof assumes and the node proof asserts. The order
term at the root means that the root pops in key order. The root pops only
when the release register is free, and every pop loads the stamp and port of
the root head into that register, which holds them until they are taken.
Releases therefore leave in the order of the root pops. The property ranks a
release by its stamp and port with its own table, and the rank table check
compares constants, so depth 16 covers it in full.

The two links of the chain that are not slot contracts are proved in the
``release_links`` folder. ``release_links_node.sby`` gives a merge node
children whose heads carry the port that their rank names at their stamp,
and proves that the node head does too, so a node moves the port field with
the stamp and rank it takes. ``release_links_out.sby`` runs the assembled
sequencer and proves that the root pops only when the release register is
free or being taken, that the register is valid exactly while a pop is
owed, and that it holds the stamp and port of the root head at that pop, so
each pop is released once and in pop order. Both are k-induction of length
1 with Yices, and the sequencer asserts the same rules in simulation
(``a_pop_when_free``, ``a_release_as_popped``). The proof is then complete
by parts, and only the wiring of the tree (the constant port number of each
port slot and the connection of ports and nodes) is read from the RTL.

The simulation test asserts the three contract terms and the pop rule on all
five slots of the assembled tree, next to the invariants of the bounded
wrapper. The hold term is checked there against registered copies of the
heads, because a check with ``|=>`` and ``$stable`` on the hierarchical
references failed in Verilator on heads that the registered check shows
held. The cover tasks of the node and port files reach a second pop within
5 and 6 cycles.

The folder holds five ``.sby`` files, and ``formal/run`` runs each as its
own proof. Run one at a time on the shared machine, the port proofs took
271 s, 265 s and 205 s of wall time for ports 0, 1 and 2, the node proof
took 49 s, and the ``bmc``, ``cover`` and ``idle`` tasks took 174 s, 13 s
and 3 s. The folder times in the table at the end of this section predate
these files. The ``bmc`` task then ran on abc ``bmc3``. To the same depth
of 16, Bitwuzla through smtbmc took 49 s of CPU and Yices 88 s, against
264 s of process time for ``bmc3`` in the last CI run, so the task now
uses Bitwuzla.

Earlier tries on the whole sequencer did not finish. The bounded proof with
the invariants of the bounded wrapper reached depth 7 in 100 s and slowed by
about four times per step, so that wrapper asserts its invariants in
simulation only. Proofs by k-induction over them were stopped without a
result after 3 to 20 minutes per try, with Yices and Bitwuzla at lengths 1
to 4, at full width and with every stamp restricted to 256 values, and over
one port queue alone with Yices, Bitwuzla and Boolector. PDR on the
sequencer and on one port queue did not finish either, nor did PDR on the
sequencer with time and port stamps held below 16, which was stopped after
12 minutes.

The link port proof reads only the ports of ``crl_order_pool`` and holds
every input of the pool other than the next-link port idle. It covers the
behavioral arrays, and the macro view of the RAM wrapper is not in it. The
planted fault m022 (section 7.5), which ties the request of the next-link
RAM high, makes the port read on idle cycles, and ``a_read_held`` then fails
in the proof and in ``formal_link_port``.

The ``dispatch`` folder proves on the dispatcher's own ports that issue is
in order, one per instrument, that barriers issue alone, that a resume
happens only at the head, and that nothing is offered from the take of a
barrier until its finish (``a_barrier_quiet``). The matching core leaves
session walks out of its take (``issue_ready_o``) because every walk is a
barrier, and that the risk stage marks every mass cancel as a barrier is
read from the RTL and not proved. ``dispatch_proof_properties`` runs the
same assertions in Verilator.

The retire queue of ingress holds the session table updates of the retire
stream (definitions, and in replay the expected sequence numbers and
disconnects) until an issue slot of the session stage takes them. Its depth
is the in-flight limit. A first beat is pushed in the cycle it is first
offered, at most one per cycle, and an issue slot pops one entry every
other cycle once the initialization walk is over. The proof takes four
limits of the units around ingress as its environment, each read from the
RTL and listed below.

=====================  ========================================================
Limit                  Source in the RTL
=====================  ========================================================
Credits                The sequencer keeps at most MaxInFlight messages
                       between release and the take of their last retire beat.
Front latency          A release reaches the retire register no sooner than
                       14 cycles later, and the proof allows 13.
Replay reader          Each message is parsed from two ring units into a
                       one-entry register, so loads are at least two cycles
                       apart.
Live definitions       The risk stage accepts nothing after a configuration
                       message until its last beat is taken.
=====================  ========================================================

In the worst case MaxInFlight messages wait behind a slow head, offer their
first beats one per cycle when it completes, and the returned credits
release new messages that push at the rate of the pops. The bound is
proved with span bounds: for every span up to the front latency plus twice
the in-flight limit plus 8 cycles, the queue count plus the pushes that can
still come in that span, less its issue slots, stays within the bound. The
tasks and the bound each proves are listed below. Bounds of 3 at
MaxInFlight 4 and of 11 at 16 did not close by this method, so the tightest
bound is not known. In live operation only one definition is in flight at
a time, so the queue holds at most one entry, which is argued from the risk
stage and not proved. A copy of ingress that pushes a stalled beat again
fails ``a_push_room`` at step 37.

===========  ============  =======  ==============  ================
Task         MaxInFlight   Depth    Bound proved    Induction length
===========  ============  =======  ==============  ================
``prove``    4             4        4               2
``min2``     2             2        2               12
``default``  16            16       12              2
``large``    32            32       28              2
===========  ============  =======  ==============  ================

The last run of ``make formal`` with ``FORMAL_JOBS=1`` passed all six
folders, covers included, in 839 s of wall time on the shared machine while
other work kept it loaded. The times of each folder in that run are listed
below. Process time is the CPU time that sby reports for the proof task.

==================  ===============  ====================================
Folder              Wall time (s)    Process time of the proof task (s)
==================  ===============  ====================================
``dispatch``        67               30
``free_list``       24               11
``link_port``       9                3
``release_order``   653              297
``rob_order``       40               26
``scoreboard``      45               33
==================  ===============  ====================================

The folders added after that run were timed alone with ``sby -f`` on the
loaded machine, as wall time and CPU time of the whole file: ``dispatch``
with the barrier property 37 s and 40 s, ``release_links`` 9 s and 15 s,
and ``retire_queue`` 65 s and 91 s. The cover tasks reach the retire queue
count of 3 at step 37, the release link covers at steps 3 and 11, and the
barrier cover at step 5.

4 Protocol Models
=================

Two Murphi models are checked with rumur by ``make model``, outside CI. The
generated C is compiled with ``-O2 -mcx16`` and a run past five minutes
fails. Both pass. The run times below were measured on 8 threads and on 2
cores of a shared, busy machine.

=================  ==============  ===========  ===========  =======================================
Model              States          8 threads    2 cores      Checks
=================  ==============  ===========  ===========  =======================================
``crl_sequencer``  2,203,306       about 30 s   about 85 s   release in (timestamp, rank) order, no
                                                             loss, no duplicate, no order after its
                                                             session mass cancel, every due message
                                                             released before time advances, every
                                                             run drains, no deadlock
``crl_dispatch``   545,822         about 40 s   about 90 s   per-instrument order, trading state at
                                                             the sequence point, output order, no
                                                             loss, no duplicate, scoreboard matches
                                                             the window, record slots never
                                                             overflow, no deadlock
=================  ==============  ===========  ===========  =======================================

The sequencer model has two gateway ports and the control port, one session
per port, port queues of two entries, a control queue of one, at most three
messages per port and two admin messages per run, and timestamps from 0 to 3
with a skew window and future bound of one unit. It leaves out the following:

* the session stage of ingress (sequence numbers, token buckets) and the
  port idle timeout
* merge trees deeper than one pair node and a root
* the cycle latency of the tree and the staleness of registered bounds,
  because the tree settles between steps of abstract time
* the reorder buffer stall on release, which the dispatch model covers
* replay injection
* fairness of the rotating rank

The dispatch model has two instruments, a window of three entries, a book
pipeline of three slots, a retire FIFO of two records and six messages per
run. One model step is one 4-cycle op slot. It leaves out the following:

* what an op does to the book, since only op and record counts are kept
* the parked context and the front pipeline latency
* the separate journal and formatter FIFOs, which are one retire FIFO in the
  model because both stall retire alike
* the retire FIFO contents, which keep their order by construction and are
  modelled by occupancy only
* timing inside a slot
* slot allocation and return, except the wait of an order that finds the
  pool empty

The book unit testbench issues into the op pipeline through a stand-in for
the dispatcher that follows the Corella-ME Architecture, section 4.4, so
the interleaving, parking and resuming that the dispatch model explores are
also run on the matching core (book_park_resume, book_resume_own,
book_random_8inst).

5 Corner Cases
==============

The five corner cases of the requirements are directed top-level tests. The
book unit bench runs each of them against its own model as well. The tests
are listed below.

=============================  ==========================  ==================================================================
Top-level test                 Unit test                   Case
=============================  ==========================  ==================================================================
top_sweep_window_edge          book_sweep_window_edge      A sweep empties the far side out to the ladder window edge
top_fok_exact_iceberg          book_fok_exact_iceberg      An FOK equals exactly the quantity available across several
                                                           levels, iceberg reserve included
top_stp_iceberg_sweep          book_stp_iceberg_sweep      A self-trade against an iceberg in the middle of a sweep
top_halt_between_messages      book_halt,                  A halt is sequenced between two in-flight messages on one
                               dispatch_halt_between       instrument
top_pool_exhaustion            book_pool_exhaust,          The order pool runs out, which ends in a reject and never a hang
                               risk_pool_empty
=============================  ==========================  ==================================================================

Each of the five tests also runs at the default build (suffix ``_default``),
and the window edge sweep at the large corner. The tests below add to the
corner cases.

=============================  ==================================================================
Top-level test                 Case
=============================  ==================================================================
top_sweep_sparse_edge          Sparse levels at every power-of-two distance from both window
                               edges, swept by a limit at the top tick and by a market order to
                               the ladder end (small, default and large)
top_fok_short_iceberg          FOK and minimum quantity one over, exactly at and one under the
                               quantity available with iceberg reserve (small and default)
top_stp_iceberg_modes          An own-group iceberg in the middle of a sweep in every self-trade
                               mode (small and default)
top_halt_between_busy          A halt behind a parked sweep while other instruments sweep (small
                               and default)
top_pool_in_flight             A cancel and a new order in flight together on a full pool
top_market_band_edge           Market orders swept into the band edge and past the ladder end,
                               and modifies held to the band (small and default)
=============================  ==================================================================

6 Tests
=======

6.1 Test Lists
--------------

Each area keeps its own test list in ``dv/tests``. The lists are given
below.

=====================  ==================================================================
List                   Content
=====================  ==================================================================
``common.list``        common cells, RAM wrappers in array and macro form
``front_seq.list``     ingress and sequencer, at the default, small and large builds,
                       with release rate at 17 and 33 inputs and ingress rate
``front_book.list``    front pipeline (default and lean), dispatcher with 1, 16 and 32
                       messages in flight, auction unit, dispatcher proof properties
``book.list``          matching core with order pool and ladder, random at the small,
                       default and lean builds, heavy result stalls, directed cases,
                       link read rules asserted (``book_link_rules``), the c7 terms
                       (``book_core_*``), the early slot choice (``book_sched_cases``),
                       the session-list next-link bypass (``book_session_next_bypass``,
                       and ``book_session_cancel_pairs_long``, which prints per round
                       whether it made the bypass), level totals across 2^32 after
                       reduces, cancels and a walk (``book_core_named_wide``),
                       the session mass cancel of one instrument with other
                       instruments' orders between (``book_mass_session_gap1`` and
                       ``book_mass_session_gap3``, also at the default and large
                       builds) and books kept uncrossed outside call
                       (``book_state_cross``)
``journal.list``       reorder buffer, journal writer and replay reader with 1, 16 and 32
                       messages in flight
``back.list``          formatter and control
``top.list``           top-level tests at the small build and a subset at the default
                       build, with the target measurements, four soak tests of mixed
                       traffic, journal faults and reset with replay
                       (``dv/top/tb_top_soak.svh``), a session defined again
                       while retire is stalled, and instrument definitions over
                       resting and emptied books (section 6.6), and the edge tests of
                       the execute stage (``top_exec_*``, small and default builds):
                       aggressors one unit either side of the head's visible
                       quantity, exact iceberg refills, decrement self-trade at
                       the equality, self-trade in mid-sweep, FOK and minimum
                       quantity at exactly the quantity available, uncross volume
                       ending on an order, level totals across 2^32 and a seeded
                       random test aimed at book edges, and the mailbox record
                       type test (section 6.8)
``core.list``          directed uncross and wide-level tests, an uncross behind a sweep,
                       books whose uncross needs all four running sums, the mass
                       cancel rate over lone icebergs, the auction rate checks,
                       random traffic with auctions, bands in call and late
                       indicative retires, op slot use beside auction scans at three
                       builds, at the small and default builds, and replay on a
                       third seed
``min.list``           random traffic, the error test, pool exhaustion and auction
                       rounds at the two minimum-range builds, and the mailbox record
                       type test at the build with one message in flight
``signoff.list``       the five formal properties and the release order invariants and
                       slot contract as concurrent assertions
``cover.list``         directed tests that hit test-plan cover points (section 8.3)
``probe_book.list``    black-box probes of modify chains, mass cancels racing with
                       fills, auctions beside continuous trading with replay, bands
                       and sweeps to the window edge, pool churn and admin requests
                       at their limits, at the small build and partly at the default
                       build
``probe_link.list``    probes of token buckets, the idle bound, failed ports,
                       disconnect walks, a lagging ring, skew writes, the full
                       mailbox, session state after replay, bursts on every port and
                       disconnects beside flooded and held port queues,
                       black-box except for the times at which a disconnect enters
                       ingress and a message leaves the sequencer, which the
                       disconnect placement checks read inside the engine
``scoreboard.list``    the disconnect stamp check with an idle bound below the skew
                       window at the small build, and a failed port at the default
                       build
=====================  ==================================================================

6.2 Directed Tests from the Models
----------------------------------

Every counterexample found by the protocol models is to become a directed
test. The table below names the test that covers each case now, or says
that none is written.

==================================  ===================================  =======================================================================
Case                                Covered by                           Description
==================================  ===================================  =======================================================================
Blocked head and bound              top_seq_blocked_head                 Port 0 queues a message at t, port 1 sends a heartbeat at t, control
                                                                         queues a message at t - 1. The control message must be released
                                                                         although the pair node holds the port 0 head.
Far-future stamp                    seq_future_timestamp                 A frame stamped all ones is rejected as a future timestamp, the port's
                                                                         previous timestamp is kept and other ports keep releasing.
Raised disconnect stamp             top_seq_raised_disconnect            Cancel-on-disconnect on a port whose latest timestamp is below the idle
                                                                         bound, after other ports released above it. The mass cancel is raised
                                                                         to the watermark, flagged late and released in order.
Watermark equal to the head         top_seq_watermark_equal              An empty port's watermark equals the head's timestamp. The head is held
                                                                         until the watermark passes it, and a frame of lower rank at that
                                                                         timestamp that arrives meanwhile is released first.
Late frame                          seq_late_frame                       A frame below the idle bound is raised, flagged and released after the
                                                                         messages already released above its own stamp.
Head stream on a full FIFO          book_mass_stalled                    The head sweeps while the retire path is held full. The head stops
                                                                         issuing before its results have no place.
Non-head sweep parks                dispatch_barrier_meets_park          A sweep behind the head runs two ops, parks with its instrument busy
                                                                         and resumes only as the head.
Barrier behind an older message     dispatch_barrier_meets_park          A mass cancel arrives behind an unfinished message on another
                                                                         instrument and issues only as the head.
Barrier holds younger messages      dispatch_barrier_meets_park          A message on another instrument is released behind a mass cancel. It
                                                                         does not issue before the mass cancel has finished.
Halt right before an order          dispatch_halt_between (in part)      A halt and an order on one instrument are released in consecutive
                                                                         slots. The order sees the halted state.
Same instrument back to back        dispatch_issue_rate_1                Two single-op orders on one instrument issue 16 cycles apart and in
                                                                         order.
Halt with a sweep in flight         top_halt_in_flight_state             A sweep on an instrument is still in flight when a halt for it is
                                                                         released. Every fill of the sweep sees the state before the halt.
==================================  ===================================  =======================================================================

6.3 Review Tests
----------------

The tests that cover the design review findings, and their status, are
named in the design review table.

6.4 Known Failing Tests
-----------------------

The runs listed in ``dv/tests/known_failing.txt`` are run and reported but
do not fail CI. Each line names a test, the seeds it excuses, one or more
regular expressions and the reason. A failing run of a listed seed is known
failing only when each of its ERROR and FATAL lines matches one of the
expressions and each expression matches one of those lines. The
expressions name the failure and the closing error count of the bench, so
a second failure in the run, a failure on another seed, a time-out, a crash
or a broken build fails ``make test``. A listed run is given a Verilator
error limit of 100, so it does not stop at its first ``$error`` and the
checks after the named failure are run as well. The runs listed in this
release are given below, each on seed 1.

====================================  ==============================================
Test                                  Failure named
====================================  ==============================================
``top_scan_slot_use``                 0.9396 of the op slots beside scans apart
``top_scan_slot_use_default``         0.9398 of the op slots beside scans apart
``top_scan_slot_use_large``           0.9799 of the op slots beside scans apart
``book_session_cancel_pairs``         no round made the next-link bypass
``book_mass_session_gap3``            8.00 cycles per cancelled order, target 4.00
``book_mass_session_gap3_default``    8.00 cycles per cancelled order, target 4.00
``book_mass_session_gap3_large``      8.00 cycles per cancelled order, target 4.00
====================================  ==============================================

The README lists them with the known issues.

6.5 Soak Tests
--------------

The soak tests in ``dv/top/tb_top_soak.svh`` run one traffic loop of
every message kind on 8 instruments, with sweeps, market, FOK, minimum
quantity, iceberg and post-only orders, every self-trade mode, cancels and
modifies aimed at icebergs, session and admin mass cancels, halts, call
and uncross, reference moves, session-downs with redefinition, and
changing backpressure on reports, feed and AXI. ``top_soak_pool`` empties
the pool, ``top_soak_journal`` fills a 4 KB ring and injects error
responses, ``top_soak_skew`` runs skews up to 10 us with late frames on
every port, and ``top_soak_reset_replay`` resets the engine in traffic and
replays the ring. Every result is checked by the model and the scoreboard,
and a hang is caught by the cycle watchdog. ``top.list`` holds the mixed,
journal and reset soaks on one or two seeds at the small build, and the
pool and skew soaks are run by hand. Seeds 1 to 18 of the mixed, journal,
skew and reset soaks at the small build, 1 to 6 at the default build and
1 to 3 at the lean and minimum-range builds were run by hand on earlier
versions of the soak file, and their failures are the design review rows
V1 and V2. The soaks leave out port failure by output timeout, the idle
bound, the indicative timer and an outputs-on replay after a reset in
traffic.

The probe tests of ``probe_book.list`` and ``probe_link.list`` were written
from the interface and the top-level ports only, each aimed at a
combination that the directed and soak tests do not make. Each was shown
to fail on a copy of the model or the bench with one rule broken. They
found the idle bound fault of design review row V3 and the undefined
instrument rule of row V4. They leave out a cancel-on-disconnect request
written while another is pending, counters past 2^32 and a replay range
that wraps the ring.

6.6 Instrument Definitions
--------------------------

An instrument definition, enabled or a removal, is refused with
``RsnBookNotEmpty`` while any order of the instrument holds an order slot,
counted once every older message has retired. One that passes returns the
instrument to closed with no reference price and no last price. The model
applies this rule, and the tests below make each case on instrument 4 (3
to 7 for ``top_redefine_emptied``) of the small build. The definitions
give the instrument a base price 500 higher and twice the tick size, so a
definition applied by mistake changes every later price.

==============================  ===================================================  ==========
Test                            Book when the definition is checked                  Expected
==============================  ===================================================  ==========
top_redefine_busy_buy           one resting buy, continuous                          refused
top_redefine_busy_sell          one resting sell, continuous                         refused
top_redefine_busy_iceberg       one iceberg refilled twice, its 5 visible all once   refused
                                hidden and nothing hidden left
top_redefine_busy_pre_open      a buy and a sell resting in pre-open                 refused
top_redefine_busy_call          a crossed book in call                               refused
top_redefine_busy_halted        a buy and a sell resting, halted                     refused
top_redefine_busy_closed        a buy and a sell resting, closed                     refused
top_redefine_busy_removal       a buy and a sell resting, removal (enable clear)     refused
top_redefine_busy_behind        an order that rests, released a few cycles ahead of  refused
                                the definition and still in flight
top_redefine_emptied            the last orders gone by a cancel, an IOC fill, an    accepted
                                uncross, a session mass cancel and
                                cancel-on-disconnect, each message sequenced right
                                ahead of the definition
top_redefine_new_ladder         emptied by an admin mass cancel after trading        accepted
==============================  ===================================================  ==========

Every ``top_redefine_busy`` case except the last first sends an enabled
definition with a zero tick size, which must be refused with
``RsnBadField``, because that check comes first. Each case then opens the
instrument, sweeps both
sides of the book with IOC orders at prices of the old ladder and sends the
same definition again, which is accepted. In ``top_redefine_emptied`` each
message ahead is stamped a little in the future and the definition's
doorbell is rung just after that time, so the skew window holds both and
releases them 6 to 8 cycles apart, while the message is still in flight. A
release gap above 16 cycles fails the test. The mass cancel of
cancel-on-disconnect takes the stamp of a heartbeat sent ahead on its port.
Behind the uncross the definition is a second mailbox frame and follows
about 30 cycles later. After each accepted definition the model must hold
the instrument closed without a reference, and an order on the new ladder
must fill a resting one. ``top_redefine_new_ladder`` rests orders in
pre-open and sweeps them in continuous trading, and it also sends prices
off the new tick grid and below the new base. The engine's trading state
and reference and the feed-rebuilt book are compared with the model's at
every drain. ``top_redefine_busy_behind``, ``top_redefine_emptied`` and
``top_redefine_new_ladder`` also run at the default build.

6.7 Auction at the Minimum Range
--------------------------------

``top_min_auction`` and ``top_min2_auction`` run four auction rounds on the
one instrument of the minimum-range builds, with one and two messages in
flight. Each round puts the instrument into call, builds a book that
crosses from tick 0 to tick 63 with icebergs among random orders, takes an
indicative from the timer, cancels, moves and adds orders in call with the
timer at 60 cycles, takes a last indicative, and leaves call for
continuous trading, pre-open, halted and closed in turn. The first and the
last indicative and the uncross price and volume are compared with the
model's uncross of the book, the uncross must run at least one scan step
and leave no crossed book, and every fill is checked by the scoreboard. At
least two indicatives per round must be journaled.

6.8 Mailbox Frames Typed as Record Tags
---------------------------------------

The first byte of a journal unit tells its kind, so the doorbell of a
mailbox frame whose type byte is 80 or above is refused with ``pslverr``
and queues nothing. The model applies this rule, and
``top_admin_record_types`` checks it at the small, default and
minimum-range builds. The test defines instrument 0 and sessions 0 and 1
and rests a buy of 5 at 1001 as message 5. It then rings the doorbell of a
trading state change with the types 80, 8D, 8E, FE and FF. Each doorbell
must end with ``pslverr`` and leave ``RegMailboxCtrl`` at zero, the
mailbox-full bit of ``RegStatus`` clear and the data words as written. The
write and commit pointers, the release, retire, front reject and feed
counters and the journal must not move. A state change, a frame of the
unknown type 7F and a sell of 2 into the buy must then be messages 6, 7
and 8, with the 7F frame rejected with ``RsnMalformed`` and counted as a
front reject, and one more type is refused while the sell is in flight.
The engine is then reset and the ring is replayed up to the commit
pointer. Replay must end without divergence, with ``RegStatus`` 00000005
and ``RegReplaySeqLow`` 8. A refused doorbell, a state change as message 9
and a sell of 3 that fills the rest of the buy as message 10 follow. The
control unit test ``control_mailbox`` also rings the doorbell with each of
the five types and checks that nothing reaches the control port.

7 Mutants
=========

7.1 Mutant Table
----------------

A mutant is a one-line fault planted on purpose in a copy of the RTL to show
that a named test catches it. The rows of ``dv/mutants/crl_mutants.tsv`` are
these deliberate test bugs. Each row holds the unit, the file and line, the
old and the new text, the kind (control or datapath), the test that must
catch the fault and the status of the last run. A fault is never applied to
``rtl/`` and never selected through a switch in the design.

The table is committed before any of its rows is run. ``scripts/mutants``
refuses to run a row that differs from the committed table in anything but
its status. Later draws only append rows, and a run rewrites only the status
column. A row leaves the table only when its status is ``line gone`` or
``no build``, and ``scripts/mutants prune`` removes such rows. Until then the
status is the record of why the row went.

7.2 Drawing Rows
----------------

``scripts/mutants draw --count N --seed S`` appends N rows. Candidate lines
are taken from the committed sources of every unit named with ``--unit``
(every folder of ``rtl/`` by default) and pooled, so ``shuf`` picks across
the units. Its random source is derived from S, so a draw can be repeated.
Declarations, reset branches, assertions and code under
```ifndef SYNTHESIS`` are never drawn. A line is control logic when it is a
condition or names a valid, ready, enable, state, pointer, count or similar
signal, and every draw brings the control rows of the whole table to half.

The fault of a drawn line is one of the fixed operators below, chosen from a
hash of the seed and the line.

========================  ================================================================
Operator                  Change
========================  ================================================================
invert condition          ``if (c)`` becomes ``if (!(c))``
swap == and !=            one equality compare is inverted
swap < and <=             one relational compare gains or loses equality
swap + and -              one addition or subtraction outside an index is swapped
swap & and |              one bitwise or logical AND becomes OR, or the reverse
constant +1 or 0          one literal on the right-hand side is raised by one or set to 0
drop AND/OR term          the term after one AND or OR is removed
stuck-at enable           an enable, valid, ready or request is tied to 0 or 1
========================  ================================================================

Each row names the test with the shortest file list that compiles the file,
a random test first, unless ``--test`` names one. When that test lets the
fault survive, the row gets a new test, an equivalence proof or one of the
two waivers of ``dv/mutants/waivers.txt``.

7.3 Running Rows
----------------

``make mutants`` (``scripts/mutants run``) runs every row and records the
status. The unchanged tree is copied to ``build/signoff/baseline``, and every
test named by the rows must pass on it first. When the record of the last
``make test`` (section 8.1) was written for the same sources and holds a
pass for every seed of those tests, it stands for that baseline. Otherwise
the tests are run in the copy, all in one ``run_tests`` call, so tests that
share a testbench binary never compile it twice into one folder.
Each row is then applied to its own copy under ``build/signoff`` and its
test is run on one core. Rows start longest baseline first, and a run stops
at the first failing seed.

A fault is written at the recorded line when that line still holds the old
text. When the line has moved, the old text is looked for in the whole
file, and the row is marked ``line gone`` unless the text occurs exactly
once. Taking the nearest of several copies could plant the fault in another
statement.

The copies share the compiler cache of ``make test`` (section 9.3), so a
mutant build compiles again only the C++ files that the fault changes. For
that reason a mutant build keeps the options of ``make test``, coverage
counters included. Verilator itself still runs in full for every mutant.

The statuses are listed below with their meaning in CI.

==================  ====================================================  ================
Status              Meaning                                               In CI
==================  ====================================================  ================
``killed``          a seed failed other than by a time-out, for example   pass
                    on an assertion or the testbench's cycle watchdog
``equivalent``      every seed passed, and ``dv/mutants/<id>.eqy``        pass
                    proves the change equivalent with eqy
``survived``        every seed passed                                     pass if waived,
                                                                          else fail
``timeout``         a seed reached the wall-clock limit of 300 s and      fail
                    no seed failed otherwise
``no build``        the copy did not compile                              fail
``no result``       ``run_tests`` reported nothing for the test, for      fail
                    example because it is no longer listed
``baseline fails``  the named test fails on the unchanged tree            fail
``line gone``       the old text is not found exactly once                fail
==================  ====================================================  ================

A wall-clock time-out and a build error are not kills, because they show no
check that caught the fault.

7.4 Mutants in CI
-----------------

A unit joins CI once every test that its rows name passes, and it stays.
The units in CI are listed in ``dv/mutants/ci_units.txt``. ``make
mutants-ci`` (``scripts/mutants ci``) runs exactly the rows of those units
as in section 7.3, prints one ``PASS`` or ``FAIL`` line per row and closes
with ``N passed, N failed``. It does not rewrite the table. A listed unit
without rows, a row that is not committed, or no row at all counts as a
failure.

7.5 Status
----------

The table holds 33 rows over the thirteen units, 16 of them in control
logic, and every unit has at least two rows and is listed in
``ci_units.txt``. The status of each row is that of its last
``scripts/mutants run``, and the results below are all that was run.

* ``make mutants`` ran every row with three jobs and ended with 29 killed,
  m022 proved equivalent and three survivors: m006 and m007, which were
  waived, and m044. m044 was given the new test ``control_write_isolation``,
  and ``scripts/mutants run --ids m044`` killed it. m006 was given an
  equivalence proof, its waiver was dropped, and ``scripts/mutants run
  --ids m006`` recorded it as equivalent. m022 was then named against the
  new test ``formal_link_port`` and killed. The table now stands at 31
  killed, one equivalent (m006) and one waived (m007).
* m043 (instrument), m044 (control) and m045 (auction) were drawn with one
  draw per unit (seeds 3101, 3102 and 3103), because each of those units
  had one row. m043 is killed in ``risk_random`` by the testbench's check
  of the config barrier hold, and by the ``define`` assertion of
  ``crl_instrument``.
* m006 (sequencer, ``seq_random``) resets ``key_rank_lt_q`` to 1. The
  register loads in every cycle and is read only while both snapshot valid
  bits are set, which reset clears. ``m006.eqy`` proves the merge node
  alone equivalent at its ports with a 1-bit entry, keeping the rank
  compare and the snapshot valid bits in one partition (induction depth
  2). The same setup fails when the rank compare is changed, or when both
  designs reset the snapshot valid bits to one.
* m007 (dispatch, ``dispatch_random``) is the one waived row. Its reason is
  in ``waivers.txt``, and no equivalence proof was made for it, because the
  argument rests on the reorder buffer head that the dispatcher receives.
* m022 (order pool) ties the request of the next-link RAM high, so the
  RAM reads on every cycle without a write and its read data no longer
  holds between reads. ``formal_link_port`` checks that port of the pool
  against the read-and-hold behaviour of the RAM wrapper and kills the row
  (``scripts/mutants run --ids m022``). The matching core takes link read
  data only two cycles after its own read, so no test of the engine sees
  the fault. That rule of the core is asserted in the four
  ``book_link_rules`` runs and is not proved. The earlier eqy proof of
  equivalence under the core's rules was removed with the new test.
* m009 and m010 (the old uncross evaluator), m037 (the old auction engine)
  and m038 (a line of the matching core before its split) lost their lines
  and were pruned, with the proof file of m009. m039 to m042 were drawn in
  their place over the split matching core and the auction unit.
* m011, m014, m015, m016, m017, m025 and m033 lost their lines earlier and
  were removed.

8 Coverage
==========

8.1 Measurement
---------------

Every testbench binary of ``make test``, apart from the builds listed in
section 9.2, is built with ``--coverage-line --coverage-user`` and
``dv/common/crl_tb_cover.vlt``. The configuration
file turns the line and branch counters off in ``dv/`` and ``formal/``, so
only the RTL is counted, while the covergroups and cover properties of the
testbench stay on. Each run writes its data to
``coverage/data/<test>_<seed>.dat`` in the build folder, and ``run_tests``
lists every run with its outcome in ``coverage/runs.tsv``, together with
whether every listed test ran and a hash of the sources the binaries were
built from.

``make coverage`` (``scripts/coverage``) reads that record. When the record
is missing, comes from a subset of the lists or does not match the sources,
the whole suite is run first, so ``make coverage`` alone still measures the
tree. After a complete ``make test`` it uses that run's data, so with
``coverage`` after ``test`` in CI the suite runs once. ``--any-data``
reports on whatever data is there and then fails.

The data of the passing runs are merged with ``verilator_coverage``. Points
are counted by source position, so instances, parameter variants and builds
share them. An RTL point counts when it exists in the top-level default or
lean build, the two shipped builds, and hits from every build and unit
testbench count toward it. A source line is covered when every line point on
it was hit, and each arm of an ``if``, ``case`` or ``?:`` is one branch. The
check
fails when any of the following holds:

* line or branch coverage is below 90 %,
* a run failed (its data are left out, as are those of the runs in
  ``known_failing.txt``, which do not fail the check),
* a cover point of section 8.3 was not hit,
* an RTL file has no counted point and no exclusion.

8.2 Exclusions
--------------

Each exclusion is one line of ``scripts/coverage_exclusions.txt`` with the
file, its lines and the reason. The packages and the build wrappers are
excluded whole, because they hold no statements, and so is ``crl_skid``,
which no unit of the shipped builds instantiates and
``common_skid_random`` tests alone. The check fails when a file excluded
whole has a point in a shipped build, and no line range covers a generate
branch, so no shipped module and no generate branch of a shipped build is
excluded whole.

Besides the whole files, three kinds of point are excluded, 27 points in
the last run. They are listed below.

==================================  ===========================================================
Points                              Reason
==================================  ===========================================================
a ``case`` item of a function that  Verilator 5.052 never counts such an item, although it
returns directly                    runs. A small test module showed it: items that assign
                                    a variable are counted, items that return are not.
the ``default`` arm of a state      every state value has its own arm, so no state reaches it
machine ``case``
``build_rank_table`` in             a constant function that builds a localparam at
``crl_sequencer_port``              elaboration and is never called at run time
==================================  ===========================================================

The first two are matched on the text of the line, so they stay in place
when the lines of a file move. Only the third names lines.

8.3 Cover Points
----------------

The cover points are covergroups in ``dv/top/tb_top_cover.svh``, included in
``tb_top``. Most sample each sequenced message as the scoreboard reads it
back from the journal ring, with its input record and result records. The
others watch the engine's ports, and three probes read the sequencer's port
watermarks and release handshake and the journal writer's ring room. The
covergroups are listed below.

==========================  ==============================================================  ==========================================
Covergroup                  Bins                                                            Sampled on
==========================  ==============================================================  ==========================================
``cg_message_outcome``      message kind with outcome: fill, fill and rest, fill and        every journaled message
                            cancel, rest, cancel, self-trade reduction, each reject
                            reason that the kind can meet, mass cancel with and without
                            cancels, acceptance of each admin message, and an instrument
                            definition refused with ``RsnBookNotEmpty`` or accepted for
                            an instrument already defined
``cg_ingress_reject``       each ingress reject reason                                      reject reports on the report ports
``cg_order_type``           time in force crossed with order type                           new orders past the front checks
``cg_self_trade``           mode crossed with an iceberg aggressor, an iceberg resting      new orders with a self-trade cancel or
                            order and a fill of the same aggressor before it                reduction
``cg_trading_state``        each of the 20 changes between the five states                  accepted trading state messages
``cg_state_message``        new order, cancel, modify and mass cancel crossed with the      instrument messages
                            state they meet
``cg_event``                FOK filled exactly across levels with reserve, FOK one lot      journal, ports and probes
                            short, sweep to the ladder edge with a remainder, halt
                            between two messages in flight, pool-empty reject, nonzero
                            indicative, uncross in a gap, uncross decided by the
                            reference price, ring full, write and read error responses,
                            AW, W and AR stalls, B and R held back, feed backpressure,
                            reset in traffic, APB access and gateway beat in the first
                            cycle after reset
``cg_sequencer``            tie, late frame and release on an idle-link bound, crossed      journal and release probe
                            with a skew window of 0 and 10,000 ns
``cg_report_backpressure``  each report port stalled by its receiver                        report ports
==========================  ==============================================================  ==========================================

A definition counts as accepted for an instrument already defined when an
accepted definition with the enable bit set is the last accepted definition
of that instrument in the journal since reset. Because such a definition
passes only over an empty book, this bin is the accepted side of the
``RsnBookNotEmpty`` rule.

A halt counts as sequenced between two messages in flight when it was
released before the message ahead of it on the instrument was committed to
the journal, and the message after it was released before the halt was
committed. An uncross counts for a gap or the reference price when the book
before the uncross, taken from the reference model, gives the journaled
price and volume and has no order at that tick, or several ticks of equal
volume and imbalance.

The directed tests of ``dv/tests/cover.list`` hit the points that the other
lists leave. They are listed below.

=========================  ====================================================================
Test                       Content
=========================  ====================================================================
top_cover_states           all 20 state changes on one path, with a new order, modify, cancel
                           and mass cancel in every state
top_cover_skew             ties, a late frame and idle-link releases at skew 0 and 10,000 ns,
                           with heartbeats off
top_cover_self_trade       each self-trade mode with an iceberg aggressor, an iceberg resting
                           order and after a fill
top_cover_rejects          modify rejects, cancel and mass cancel of a bad instrument, and
                           the admin rejects
top_cover_order_types      each order type with each time in force against a resting level
=========================  ====================================================================

The two definition bins are hit by the tests of section 6.6, the refusal by
``top_redefine_busy_*`` and the acceptance by ``top_redefine_emptied``,
``top_redefine_new_ladder`` and every ``top_redefine_busy_*`` run.

The bins below are not defined, because no run can reach them:

* ``RsnUnknownSession``, because such a frame is counted and gets no report,
  and a duplicate session sequence number, which is dropped and counted,
* ``RsnNoLiquidity``, which the specification lists but no rule produces,
* report ports 16 to 31, which only the large corner has. Bins that exist only
  outside the shipped builds are not counted.

8.4 Results
-----------

The figures below come from the clean-clone run of ``.ci/run`` described in
section 9.4. ``make test`` ended with ``524 passed, 0 failed`` and 4 known
failing, and ``make coverage`` merged 480 runs and ended with
``result: PASS``. The figures per unit are listed below.

==================  ========================  ========================
Unit                Lines                     Branches
==================  ========================  ========================
Auction             137 of 137 (100.0 %)      24 of 26 (92.3 %)
Common cells        64 of 64 (100.0 %)        42 of 42 (100.0 %)
Control             239 of 239 (100.0 %)      131 of 132 (99.2 %)
Dispatcher          46 of 46 (100.0 %)        24 of 24 (100.0 %)
Engine top          1 of 1 (100.0 %)          2 of 2 (100.0 %)
Ingress             249 of 249 (100.0 %)      72 of 74 (97.3 %)
Instrument          40 of 40 (100.0 %)        26 of 26 (100.0 %)
Journal             220 of 222 (99.1 %)       128 of 130 (98.5 %)
Ladder              21 of 21 (100.0 %)        4 of 4 (100.0 %)
Matching core       995 of 995 (100.0 %)      516 of 520 (99.2 %)
Order pool          132 of 134 (98.5 %)       90 of 92 (97.8 %)
Report              234 of 234 (100.0 %)      90 of 90 (100.0 %)
Risk                267 of 273 (97.8 %)       75 of 76 (98.7 %)
Sequencer           94 of 94 (100.0 %)        60 of 60 (100.0 %)
Total               2,739 of 2,749 (99.6 %)   1,284 of 1,298 (98.9 %)
==================  ========================  ========================

The line figure counts the lines of statements in procedural blocks, where
Verilator places its line points. Continuous assignments carry no point, so
their logic is seen only through the branches that use it, and toggle
coverage is not measured. All 200 cover point bins were hit.

The ten lines not run are the replay reader's handling of an orphan result
(2), two lines of the order pool's session-list passes (2), and the delay
stages of the risk unit's count tables for a read latency above one (6),
which no build has. The 14 branches not taken lie in the auction's
nearest-tick clamps (2), a cancel-on-disconnect walk that emits nothing
(1), the ingress token refill at a carry of the time and at a full bucket
(2), the replay reader's orphan result and late sequence compare (2), the
matching core's scheduler and level write (4), the order pool's
session-list passes (2), and the risk front end's wait for the order pool
to settle (1).

9 CI
====

9.1 Targets
-----------

CI runs ``.ci/run`` on a clean clone. It first installs every missing tool
with ``apt-get``, after ``apt-get update``, ccache included. slang, sby,
the Yices and Bitwuzla solvers and eqy have no Debian package and come with
the machine image, so CI fails before any check when one of them is missing.
An unset, missing or read-only ``HOME`` is replaced by a new temporary
folder.

The six targets below run even when one before them has failed. ``formal``
runs beside the others, because its longest proof keeps one core busy for
several minutes, and the rest run one after another. ``.ci/run`` prints the
wall-clock and CPU time of each target and of the whole run, and closes with
one line ``N passed, N failed`` over all of them. The CPU time of a target
covers every process it started and waited for. ``.ci/run`` exits with a
failure when any target fails or when one that should print a closing line
prints none.

==============  ==========================================================  ===================
Target          Check                                                       Counted as
==============  ==========================================================  ===================
``lint``        Verilator ``-Wall`` and slang on the six named builds and   one check
                the common cells, each waiver with its reason
``test``        every test of ``dv/tests/*.list`` (section 9.2)             one per seed
``coverage``    line, branch and cover point coverage from the data of      one check
                ``test`` (section 8)
``elab``        Yosys ``read_slang`` on the six named builds and the        one check
                common cells, failing on a latch, a combinational loop,
                or an undriven or multiply driven net
``formal``      the SymbiYosys proofs of section 3                          one per proof file
``mutants-ci``  the mutant rows of the units in CI (section 7.4)            one per row
==============  ==========================================================  ===================

``make mutants``, ``make model``, ``make synth``, ``make pnr``,
``make netlist-test`` and ``make netlist-reset`` run outside CI.

9.2 Test Runner
---------------

``make test`` (``scripts/run_tests``) reads every list of ``dv/tests``. A
line holds the name, the top module, the file list relative to the
repository root, comma-separated seeds (passed as ``+seed=<n>``) and
optional plusargs. ``make test TESTS=<regex>`` runs the matching names only.
Tests that differ only in seeds or plusargs share one binary, because each
distinct pair of top module and file list is compiled once per run. Builds
start largest source first, and each seed starts as soon as its binary is
ready. Builds go to ``build/test`` unless ``CRL_BUILD_DIR`` names another
folder.

A run starts from random initial state (``--x-initial unique``,
``--x-assign unique`` and ``+verilator+rand+reset+2``). It passes when it
prints a line ``TEST PASSED``, prints no line containing ``ERROR`` or
``FATAL`` and exits with 0. An SVA failure, a ``$error`` or ``$fatal`` and
the cycle watchdog of every testbench therefore fail it. A testbench prints
``TEST PASSED`` only after all its checks. A compile is stopped after
1,800 s and a run after 600 s of wall-clock time, and either counts as a
failure. The wall-clock and CPU time of every build and run are written to
``logs/times.tsv`` in the build folder, and the closing lines give the sums.
Every binary is built with coverage counters and every run writes its
coverage data (section 8.1), except the builds in the table below.
``--no-coverage`` builds none with counters. The coverage record lists
these builds, and their runs appear in it with no data file.

=======================  ====================================
Top module               File list
=======================  ====================================
``tb_top``               ``dv/top/tb_top_large.f``
``tb_top``               ``dv/top/tb_top_min.f``
``tb_top``               ``dv/top/tb_top_min2.f``
``tb_crl_book_default``  ``dv/unit/book/tb_crl_book_links.f``
``tb_crl_book_lean``     ``dv/unit/book/tb_crl_book.f``
=======================  ====================================

These builds run the RTL of the counted builds at other sizes or with an
extra checker. The data of the last clean-clone CI run (section 9.4), merged
without them, gave the same figures (2,587 of 2,591 lines, 1,224 of 1,240
branches and 198 of 198 cover points), and so did ``make coverage`` on the
data of ``make test JOBS=3`` after the change. One branch of
``crl_match_pipe`` (the three-stage find-first-set) is reached only at the
large corner, so the large-corner book build keeps its counters.

The book tests of ``tb_crl_book`` and ``tb_crl_book_default`` all use
``dv/unit/book/tb_crl_book_links.f``, which binds the link read checker
into the matching core, so each of the two tops is compiled once instead of
twice. All 103 runs of these tests passed with the checker bound, except
the known failing ``book_session_cancel_pairs`` (section 6.4). The counted
``tb_crl_book`` build now also holds the link checker, and ``make
coverage`` has not been run since.

9.3 Build Options
-----------------

Every testbench is compiled with the Verilator options below.

=================================  ==================================================================
Option                             Reason
=================================  ==================================================================
``--binary --timing --assert``     testbench timing controls and assertions on
``-Wno-fatal``                     warnings of testbench code do not stop a build, while ``make
                                   lint`` holds the RTL to ``-Wall``
``--x-initial unique``,            every run starts from random initial state, set by the seed
``--x-assign unique``
``OPT_FAST=-O0``,                  unit testbenches, whose cost is nearly all in g++. The two
``OPT_SLOW=-O0``                   levels are spelt alike, so ccache serves the second
                                   precompiled header from the first
``OPT_FAST=-O1``                   the top-level, book and auction testbenches, whose runs are
                                   long, with every C++ file over 4 MB at ``-O0``
``--output-groups 0``              the small and default top-level builds only (see below)
``--coverage-line``,               line, branch and cover point data for ``make coverage``, with
``--coverage-user``,               the line and branch counters limited to ``rtl/`` by the
``crl_tb_cover.vlt``               configuration file
=================================  ==================================================================

The table below compares g++ optimization levels on the same seven builds
and 33 runs of the ingress, control, report, sequencer and top-level tests
(``make test TESTS=<regex>``, three jobs, CPU seconds summed over all
processes of a shared and busy machine).

=========  =============  ==========  =====
Level      Compile (s)    Runs (s)    Sum
=========  =============  ==========  =====
``-O0``    426            175         601
``-O1``    750            22          772
``-O2``    1,145          22          1,167
=========  =============  ==========  =====

The builds at ``-O0`` cost 57 % of those at ``-O1``, and ``-O2`` gains
nothing at run time. A top-level run takes about eight times longer at
``-O0``, which does not pay at the large corner, where one run takes about
270 s of CPU at ``-O0``. The top-level testbench is therefore compiled at
``-O1`` and the unit testbenches at ``-O0``. At the default and lean
builds of the book testbench Verilator inlines the test tasks into one
coroutine of about 170,000 lines, which g++ compiles in about a minute at
``-O0``. At ``-O1`` it had not finished after 15 minutes, and at ``-O2``
``make test`` stopped the compile after 30.

The coroutine sits alone in one C++ file of 13 to 18 MB, while the model
code that the runs spend their time in lies in the other files. The book
and auction testbenches are therefore built at ``-O1`` with a makefile
(``crl_large_sources.mk``, written into each build folder by
``run_tests``) that compiles every file over 4 MB at ``-O0``, without the
precompiled header, which g++ takes only at the level it was built with.
The probe tests put the test tasks of the top-level testbench into one
file of about 6 MB, and the probes are compiled into the small and default
top-level builds only (``CRL_TB_PROBES``). No model file of any testbench
comes near 4 MB. The table below compares the CPU time of these builds and
their runs in the last CI run, all at ``-O0``, with ``make test JOBS=3``
after the change (section 9.4).

==================================================  ===============  ===============
Build                                               Before (s)       After (s)
==================================================  ===============  ===============
``tb_crl_book_large``, build                        173              226
``tb_crl_book_large``, 6 runs                       1,184            355
``tb_crl_book``, build                              138              172
``tb_crl_book``, 83 runs                            695              194
``tb_crl_book_default``, 6 runs                     258              62
``tb_crl_auction``, build and 6 runs                39               14
==================================================  ===============  ===============

A build that gets one job (``--build-jobs 1``, the normal case in CI) has
its C++ files joined into one file per job, because Verilator's
``--output-groups`` follows ``--build-jobs``. The large file of the book
builds stays outside the joined file, but the 6 MB file of the two probe
builds is joined with the rest and compiled at ``-O1``. Those two builds are
therefore compiled with ``--output-groups 0``, so that the 4 MB rule reaches
that file. The other builds compile and run faster joined. The table below
gives the CPU time of ``run_tests --jobs 1`` on one build, and of runs of the
same tests on both binaries, on a busy machine.

===================================  ==============  ==============
Build                                Joined (s)      One by one (s)
===================================  ==============  ==============
``tb_top_small.f``, build            418             239
``tb_top_small.f``, 5 runs           11.5            16.6
``tb_top_default.f``, build          510             312
``tb_top_default.f``, 5 runs         51.4            62.3
``tb_top_large.f``, build            197             299
``tb_top_large.f``, ``top_smoke``    35              42
``tb_crl_book``, build               112             121
===================================  ==============  ==============

A second build of each one by one, two at a time, took 296 s (small) and
342 s (default), so the two builds gain about 150 s and 180 s. The 117 runs
of the small build took 205 s joined and lose about 90 s one by one, and
the 40 runs of the default build lose about the same.

When ``ccache`` is installed, ``run_tests`` passes it to the Verilator make
files. Its cache lies in the build folder (``build/test/ccache``), so the
Verilator runtime is compiled once per run instead of once per build, and
``make mutants-ci`` compiles again only the C++ files that a fault changes.
A mutant build of the dispatcher testbench at ``-O2`` took 10 s of CPU
instead of 37 s. Verilator itself is not cached. When more builds than jobs
are waiting, each compile gets one job (``--build-jobs 1``).

9.4 Run Time
------------

``.ci/run`` closes with a table of the wall-clock and CPU time of each
target and of the whole run. CPU time covers every process that a target
started and waited for. ``formal`` runs beside the other targets, so its
wall time overlaps theirs. The last clean-clone run with an empty ``HOME``
on an 8-core machine, with two syntheses of the OpenROAD flow running
beside it, ended with ``573 passed, 0 failed`` in 18 minutes 9 seconds of
wall time and 117 CPU-minutes, within the aim of 150. Its targets are
listed below.

================  ============  ============
Target            Wall (s)      CPU (s)
================  ============  ============
``lint``          71            48
``test``          777           5,403
``coverage``      6             6
``elab``          103           278
``mutants-ci``    132           675
``formal``        834           631
whole run         1,089         7,041
================  ============  ============

Of the 5,403 s of ``test``, the 44 builds took 2,819 s and the runs
2,583 s. The six top-level builds took 166 to 379 s each, and the 29
large-corner runs (top level and book) took 1,282 s. The run before the
changes below took 180 CPU-minutes (test 8,293 s, of which builds 4,626 s
and runs 3,665 s, and about 2,300 s in 26 large-corner runs). No run on a
2-core machine has been measured, so ``.ci/run`` prints no figure for one.

The changes between the two runs are listed below. Their savings were
first measured on single builds and runs on a busy machine, and the whole
run then confirmed the total.

==========================================  ==========================================
Change                                      Measured on single builds and runs
==========================================  ==========================================
Book tests of ``tb_crl_book`` and           two builds fewer (110 s and 98 s), runs
``tb_crl_book_default`` on                  6 s longer
``tb_crl_book_links.f`` (section 9.2)
``OPT_SLOW=-O0`` on the unit builds         4 to 5 s per precompiled header, 19
                                            builds with two headers
Probe builds one by one (section 9.3)       builds about 150 s and 180 s shorter,
                                            runs about 180 s longer
Order pool shadow assertions on single      ``top_smoke_large`` 49.2 s of CPU before
bits                                        and 43.1 s after
==========================================  ==========================================

The order pool keeps three simulation-only arrays of one bit per slot
(``in_use_shadow``, ``linked_shadow`` and ``held_q``) for its assertions.
A ``perf`` profile of ``top_smoke_large`` put 32 % of its samples in the
sampling of those arrays while the assertions indexed them, and the
assertions now read one bit taken from the array by a continuous
assignment. Places still open:

- The three ``release_port`` inductions take 80 to 142 s each with
  Bitwuzla, 142 s for ``release_port0``. On that proof Yices and Boolector
  at the same depth were stopped unfinished after about 100 s of CPU, and
  ``--nopresat`` after 128 s, so no faster engine was shown. ``smtbmc
  --syn`` had not left synthesis after three minutes.
- In ``make elab`` the ``check`` pass on the flattened large build takes
  52 of its 109 s.
- The 6 MB file of test tasks of the small build compiles in 270 s at
  ``-O1`` and in 164 s at ``-Og``, against 26 s at ``-O0``.
