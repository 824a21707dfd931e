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

The top-level testbench is built from the components below. Each is marked
present when it is in the repository and planned otherwise.

=========================  ===============================================  =======
Component                  Function                                         Status
=========================  ===============================================  =======
Gateway session models     Sessions on every port with their own skewed     planned
                           clocks and link delays, random ``tready``
                           backpressure on reports, heartbeats and
                           session-down frames
Time source                Non-decreasing ``time_i`` in nanoseconds,        planned
                           advanced per cycle with occasional jumps
Host memory model          AXI4 slave with random AW, W and B stalls,       planned
                           SLVERR and DECERR injection, ring read pointer
                           updates and replay reads
Feed consumer              Rebuilds every book from the order-by-order      planned
                           feed and checks channel sequence numbers
APB driver                 Register access through the C register header    planned
Reference model            Transaction-level matching engine written from   present
                           the specification (``dv/common``)
Scoreboard                 Compares every report, feed event and journal    present
                           record with the reference model
=========================  ===============================================  =======

Unit testbenches exist only for the hardest units: the common cells, the
sequencer, the dispatcher, the book (matching core with order pool and
ladder), the auction unit, the journal and the formatter. Each checks
against its own model or an independent implementation. The other units are
tested at the top level.

2 Correctness Properties
========================

The five properties of the requirements are checked on every random
top-level run, at the places listed below.

===  ====================================================  ==========================================  =======
No.  Property                                              Where checked                               Status
===  ====================================================  ==========================================  =======
1    No book is crossed at rest outside call               feed consumer after every event, and        planned
                                                           book backdoor at checkpoints
2    Original quantity equals filled plus cancelled plus   scoreboard, per order at every report       planned
     resting
3    Every fill is at the resting price in strict          scoreboard against the reference model's    planned
     price-time priority                                   book
4    The feed-rebuilt books equal the engine's books       feed consumer against a backdoor read of    planned
                                                           the ladder and pool at checkpoints
5    Replaying the journal reproduces every output bit     replay test with outputs on, compared       planned
     for bit                                               with the live run
===  ====================================================  ==========================================  =======

3 Formal Properties
===================

Four properties are proved with SymbiYosys at small sizes. Each is written
as immediate assertions over registered state for the proof, and also as a
concurrent assertion in the unit, so it is checked in every simulation.

===  ====================================================  ==================  =======
No.  Property                                              Unit                Status
===  ====================================================  ==================  =======
1    The sequencer releases in (timestamp, rank) order     ``crl_sequencer``   planned
2    The free list never holds a slot twice                ``crl_order_pool``  planned
3    The scoreboard never has two messages issued or       ``crl_dispatch``    planned
     parked on one instrument
4    The reorder buffer loses and duplicates nothing       ``crl_journal``     planned
===  ====================================================  ==================  =======

A bounded proof states its depth in the formal report.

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

5 Corner Cases
==============

The five corner cases of the requirements are directed top-level tests,
listed below.

=============================  ==================================================================  =======
Test                           Case                                                                Status
=============================  ==================================================================  =======
top_sweep_window_edge          A sweep empties the far side out to the ladder window edge          planned
top_fok_exact_iceberg          An FOK equals exactly the quantity available across several         planned
                               levels, iceberg reserve included
top_stp_iceberg_sweep          A self-trade against an iceberg in the middle of a sweep            planned
top_halt_between_messages      A halt is sequenced between two in-flight messages on one           planned
                               instrument
top_pool_exhaustion            The order pool runs out, which ends in a reject and never a hang    planned
=============================  ==================================================================  =======

6 Test Plan
===========

6.1 Directed Tests from the Models
----------------------------------

Every counterexample found by the protocol models becomes a directed test.
The tests below are written by the unit designers.

==================================  ===================  =======================================================================  =======
Test                                Bench                Case                                                                     Status
==================================  ===================  =======================================================================  =======
seq_blocked_head_bound              sequencer            Port 0 queues a message at t, port 1 sends a heartbeat at t, control     planned
                                                         queues a message at t - 1. The control message must be released
                                                         although the pair node holds the port 0 head.
seq_future_timestamp                sequencer, top       A frame stamped all ones is rejected as a future timestamp, the port's   planned
                                                         previous timestamp is kept and other ports keep releasing.
seq_cod_stamp_raised                sequencer            Cancel-on-disconnect on a port whose latest timestamp is below the idle  planned
                                                         bound, after other ports released above it. The mass cancel is raised
                                                         to the watermark, flagged late and released in order.
seq_equal_watermark_tie             sequencer            An empty port's watermark equals the head's timestamp. The head is held  planned
                                                         until the watermark passes it, and a frame of lower rank at that
                                                         timestamp that arrives meanwhile is released first.
seq_late_frame                      sequencer            A frame below the idle bound is raised, flagged and released after the   planned
                                                         messages already released above its own stamp.
dispatch_head_stream_full_fifo      dispatch, journal    The head sweeps while the retire FIFO is held full. The head stops       planned
                                                         issuing before its results have no place.
dispatch_nonhead_sweep_park         dispatch             A sweep behind the head runs two ops, parks with its instrument busy     planned
                                                         and resumes only as the head.
dispatch_barrier_behind_older       dispatch             A mass cancel arrives behind an unfinished message on another            planned
                                                         instrument and issues only as the head.
dispatch_barrier_holds_younger      dispatch             A message on another instrument is released behind a mass cancel. It     planned
                                                         does not issue before the mass cancel has finished.
dispatch_halt_back_to_back          dispatch, top        A halt and an order on one instrument are released in consecutive        planned
                                                         slots. The order sees the halted state.
dispatch_same_instrument_b2b        dispatch             Two single-op orders on one instrument released back to back issue 16    planned
                                                         cycles apart and in order.
top_halt_in_flight_state            top                  A sweep on an instrument is still in flight when a halt for it is        planned
                                                         released. Every fill of the sweep sees the state before the halt.
==================================  ===================  =======================================================================  =======

6.2 Review Tests
----------------

The tests that cover the design review findings are named in the design
review table. They are planned unless that table says otherwise.

6.3 Unit and Random Tests
-------------------------

The unit benches run directed and random tests on fixed seeds with
backpressure, errors and reset under traffic. The sequencer bench covers
equal timestamps on several ports, a silent port released by the idle bound,
a late frame, skew 0 and 10 us, a full port queue, a full reorder buffer, a
far-future frame and the release rate at 17 and 33 inputs. The dispatch bench
covers a halt between two messages on one instrument, a barrier meeting a
parked message, MaxInFlight 1 and 32, and the model tests above. The
top-level random tests run limit, market, IOC, cancel and modify traffic on
one instrument and on many, with backpressure on every output, error cases
and a reset in mid-traffic followed by an access in the first cycle after
reset on every port and on APB.

7 Test Lists and CI
===================

CI runs ``make lint test elab`` on a clean clone. ``make test`` compiles each
distinct pair of top module and file list once and runs it once per seed.

Each area keeps its own test list in ``dv/tests``, one test per line, with
``#`` starting a comment. The fields of a line are listed below.

==========  ==========================================================
Field       Content
==========  ==========================================================
name        test name, used by ``make test TESTS=<regex>``
top         top module of the testbench
file list   ``.f`` file relative to the repository root, naming
            ``rtl/crl_pkg.sv``, the RTL files and the testbench files
seeds       comma-separated seeds, passed as ``+seed=<n>``
plusargs    optional, passed to the run unchanged
==========  ==========================================================

A run starts from random initial state (``--x-initial unique``,
``--x-assign unique`` and ``+verilator+rand+reset+2``). It passes when it
prints a line ``TEST PASSED``, prints no line containing ``ERROR`` or
``FATAL`` and exits with 0. An SVA failure, a ``$error`` or ``$fatal`` and
the cycle watchdog of every testbench therefore fail it. A testbench prints
``TEST PASSED`` only after all its checks. A test named in
``dv/tests/known_failing.txt`` with its reason is still run and reported,
but its failure does not fail CI.

Coverage, formal and mutants join CI once every unit runs at the top level.
``make model`` and ``make pnr`` run outside CI.
