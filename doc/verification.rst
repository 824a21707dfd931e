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
the small build (``tb_top_small.f``) and at the default build
(``tb_top_default.f``).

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
                                                       and SLVERR injection. It holds the ring
                                                       and follows the host read pointer. It
                                                       serves no reads, so replay cannot run at
                                                       the top level.
Feed consumer              ``crl_tb_feed_sink.sv``,    Receives the feed, checks channel sequence
                           ``crl_tb_book.svh``         numbers and rebuilds every book
APB driver                 ``crl_tb_apb.sv``           Register access. Addresses are taken from
                                                       ``sw/crl_regs.h`` through
                                                       ``sw/crl_regs_dpi.c``.
Reference model            ``crl_tb_model.svh``        Transaction-level matching engine
Scoreboard                 ``crl_tb_scoreboard.svh``   Parses the journal ring and compares every
                                                       result record, report and feed event with
                                                       the reference model
=========================  ==========================  ==========================================

Unit testbenches exist for the common cells, the ingress, the sequencer, the
front pipeline (``crl_risk`` with ``crl_instrument``), the dispatcher, the
book (``crl_match`` with ``crl_order_pool`` and ``crl_ladder``, against its
own model in ``crl_book_model_pkg.sv``), the auction evaluator, the journal,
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
2    Original quantity equals filled plus cancelled plus   reference model, when a slot is released,     present
     resting                                               reported as a scoreboard error
3    Every fill is at the resting price in strict          feed consumer on every execute (resting       present
     price-time priority                                   price, best level, head of the level), and
                                                           every result record against the model
4    The feed-rebuilt books equal the engine's books       feed-rebuilt books against the model's        present
                                                           books at quiet checkpoints and at the end
                                                           of every test
5    Replaying the journal reproduces every output bit     journal unit tests (``journal_replay*``)      unit only
     for bit                                               compare regenerated results. A top-level
                                                           replay test is not built.
===  ====================================================  ============================================  ===========

The engine's books are not read by backdoor. Property 4 compares the books
rebuilt from the engine's feed with the model's books, and every result
record is compared with the model, so a difference in the engine's own
RAMs is seen only when it reaches an output. The conservation check of
property 2 runs inside the reference model. A ledger kept apart from the
model is planned.

3 Formal Properties
===================

Four properties are proved with SymbiYosys at small sizes (2 ports, 2
instruments, 4 messages in flight, and 4 order slots for the free list).
Each proof folder holds a wrapper of immediate assertions over registered
state and a ``.sby`` file with a proof task and a cover task. ``make formal``
(``formal/run``) runs every folder side by side, outside CI. The same
properties are written as concurrent assertions and run in Verilator by the
tests of ``dv/tests/signoff.list`` and by ``dispatch_proof_properties``.

===  =========================================  =====================  ==================  =======================  ===========================
No.  Property                                   Unit                   Folder              Proof                    Simulation test
===  =========================================  =====================  ==================  =======================  ===========================
1    The sequencer releases in (timestamp,      ``crl_sequencer``      ``release_order``   bounded, depth 16        formal_release_order
     rank) order
2    The free list never holds a slot twice     ``crl_order_pool``     ``free_list``       unbounded (PDR)          formal_free_list
3    The scoreboard never has two messages      ``crl_dispatch``       ``scoreboard``      unbounded (PDR)          formal_scoreboard
     issued or parked on one instrument
4    The reorder buffer loses and duplicates    ``crl_journal``        ``rob_order``       bounded, depth 12        formal_rob_order
     nothing
===  =========================================  =====================  ==================  =======================  ===========================

A fifth folder (``dispatch``) proves on the dispatcher's own ports that
issue is in order, one per instrument, that barriers issue alone and that a
resume happens only at the head. The last run of ``make formal`` passed all
five folders, covers included. The two bounded proofs say nothing beyond
their depth.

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

The book pipeline as built runs one message at a time (Corella-ME
Architecture, section 4.5), so the interleaving and parking that the
dispatch model explores are exercised in the dispatcher's unit tests but
not by the matching core.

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
                       messages in flight, auction evaluator, dispatcher proof properties
``book.list``          matching core with order pool and ladder, random at the small,
                       default and lean builds, heavy result stalls, directed cases
``journal.list``       reorder buffer, journal writer and replay reader with 1, 16 and 32
                       messages in flight
``back.list``          formatter and control
``top.list``           top-level tests at the small build and a subset at the default
                       build, with the target measurements
``signoff.list``       the four formal properties as concurrent assertions
=====================  ==================================================================

6.2 Directed Tests from the Models
----------------------------------

Every counterexample found by the protocol models is to become a directed
test. The table below names the test that covers each case now, or says
that none is written.

==================================  ===================================  =======================================================================
Case                                Covered by                           Description
==================================  ===================================  =======================================================================
Blocked head and bound              not written                          Port 0 queues a message at t, port 1 sends a heartbeat at t, control
                                                                         queues a message at t - 1. The control message must be released
                                                                         although the pair node holds the port 0 head.
Far-future stamp                    seq_future_timestamp                 A frame stamped all ones is rejected as a future timestamp, the port's
                                                                         previous timestamp is kept and other ports keep releasing.
Raised disconnect stamp             not written                          Cancel-on-disconnect on a port whose latest timestamp is below the idle
                                                                         bound, after other ports released above it. The mass cancel is raised
                                                                         to the watermark, flagged late and released in order.
Watermark equal to the head         not written                          An empty port's watermark equals the head's timestamp. The head is held
                                                                         until the watermark passes it, and a frame of lower rank at that
                                                                         timestamp that arrives meanwhile is released first.
Late frame                          seq_late_frame                       A frame below the idle bound is raised, flagged and released after the
                                                                         messages already released above its own stamp.
Head stream on a full FIFO          book_random_stress (in part)         The head sweeps while the retire path is held full. The head stops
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

The tests in ``dv/tests/known_failing.txt`` are run and reported but do not
fail CI. They are listed below.

==============================  ==========================================================
Test                            Reason
==============================  ==========================================================
top_throughput_8inst            10 cycles per message on 8 instruments against 4, because
                                the matching core runs one message at a time
top_throughput_8inst_default    as above, at the default build
==============================  ==========================================================

7 Mutants
=========

The mutant table ``dv/mutants/crl_mutants.tsv`` holds one row per one-line
fault: file, line, old text, new text, kind (control or datapath), the test
that must catch it and the status. ``scripts/mutants draw`` adds rows on
lines drawn with ``shuf`` and ``scripts/mutants run`` applies each row to a
copy of the source under ``build/signoff`` and runs its test. Waived
survivors are listed in ``dv/mutants/waivers.txt`` with their reasons, and
open rows are explained in ``dv/mutants/notes.txt``.

The table holds 27 of the 30 rows, and every row has been run. Of these,
21 were killed and 6 survived. Two survivors (m006 and m007) are waived.
The other four (m009, m017, m021 and m024) are open until each gets a new
test or an equivalence proof, and their analysis is kept in
``notes.txt``. ``make mutants`` runs outside CI.

8 Coverage
==========

``scripts/coverage`` (``make coverage``) compiles the listed tests with
``--coverage-line --coverage-user``, merges the data and fails when line or
branch coverage is below 90 %, when a run fails or when a cover point is
missed. Every exclusion is a line of ``scripts/coverage_exclusions.txt``
with its reason. The test plan's cover points are not written yet, and
coverage is not yet part of CI.

9 CI
====

CI runs ``.ci/run``, which installs the missing tools and runs
``make lint test elab`` on a clean clone. The three targets are listed
below.

========  ==========================================================================
Target    Check
========  ==========================================================================
lint      Verilator ``-Wall`` and slang on the four named builds and the common
          cells, each waiver with its reason
test      every test of ``dv/tests/*.list``, closing with ``N passed, N failed``
elab      Yosys ``read_slang`` on the four named builds and the common cells, failing
          on a latch, combinational loop, undriven or multiply driven net
========  ==========================================================================

``make test`` compiles each distinct pair of top module and file list once
and runs it once per seed. A line of a test list holds the name, the top
module, the file list relative to the repository root, comma-separated seeds
(passed as ``+seed=<n>``) and optional plusargs. ``make test TESTS=<regex>``
runs the matching names only.

A run starts from random initial state (``--x-initial unique``,
``--x-assign unique`` and ``+verilator+rand+reset+2``). It passes when it
prints a line ``TEST PASSED``, prints no line containing ``ERROR`` or
``FATAL`` and exits with 0. An SVA failure, a ``$error`` or ``$fatal`` and
the cycle watchdog of every testbench therefore fail it. A testbench prints
``TEST PASSED`` only after all its checks.

``make formal``, ``make mutants``, ``make coverage``, ``make model``,
``make synth`` and ``make pnr`` run outside CI.
