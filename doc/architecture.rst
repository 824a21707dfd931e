=========================
Corella-ME Architecture
=========================

1 Design
========

Corella-ME runs on one clock (``clk_i``, 533 MHz, period 1.876 ns) with one
active-low asynchronous reset (``rst_ni``). Gateway frames of 32 bytes are
checked per port and per session and wait in per-port queues. The fair
sequencer releases them in timestamp order and gives each one a 64-bit global
sequence number. A front pipeline checks each message against the static
instrument and session settings. The dispatcher issues messages to a single
book pipeline, which serializes the work on one instrument and interleaves
different instruments. The reorder buffer restores sequence order and hands
the results to the journal writer and to the report and feed formatter, so
every output leaves in global sequence order.

The data path is shown below.

::

   gw rx[P] -> ingress -> sequencer -> front -> dispatch -> book pipeline -> reorder buffer -+-> journal writer -> AXI4 ring
                 |           ^  ^        |                 (match, pool,                      |
                 | rejects   |  |        +- front rejects   ladder, auction,                  +-> formatter -> gw tx[P], feed
                 +-----------|--|---------------------------------------> formatter
   time_i -> ingress,        |  +-- replay reader (AXI4 reads)
             sequencer,      +----- control (APB4, mailbox, counters, cancel-on-disconnect)
             control

Every output and every exchange order ID depends on the sequenced stream
alone and never on timing. Replay and the reference model therefore
reproduce them exactly. The state of one instrument is changed only by that
instrument's ops, which run in sequence order. State shared across
instruments is changed only in sequence order. Order slots are allocated in
the front pipeline and returned at retire, and session lists are linked and
unlinked at retire.

2 Configuration
===============

Every module takes one parameter ``Cfg`` of type ``crl_pkg::crl_cfg_t``. The
fields and their ranges are listed below. Field widths are derived from the
struct in ``crl_pkg``.

========================  ==========  ================
Field                     Default     Tested range
========================  ==========  ================
NumPorts                  16          2 to 32
NumSessions               1,024       16 to 4,096
NumInstruments            256         1 to 1,024
NumTicks                  512         64 to 2,048
NumOrders                 65,536      1,024 to 262,144
MaxInFlight               16          1 to 32
EnAuction                 1           0 or 1
EnIceberg                 1           0 or 1
EnStp                     1           0 or 1
EnPriceBand               1           0 or 1
========================  ==========  ================

NumTicks and NumOrders are powers of two. MaxInFlight is the number of
sequenced messages between release and retire.

Four named builds are used throughout, as listed below.

=========  =================  =============================================
Build      Wrapper            Settings
=========  =================  =============================================
default    ``crl_default``    the defaults above
lean       ``crl_lean``       the defaults with all four features removed
small      ``crl_small``      2 ports, 16 sessions, 8 instruments, 64 ticks,
                              1,024 orders, 16 in flight
large      ``crl_large``      32 ports, 4,096 sessions, 1,024 instruments,
                              2,048 ticks, 262,144 orders, 32 in flight
=========  =================  =============================================

The default and lean builds are shipped. The targets are measured at the
default build and at both corners. One instrument and one message in flight
cannot carry the eight-instrument target, so they get functional tests only.

3 Units
=======

The twelve units are listed below. Each has one top module of the same name
and may be split into several files.

================================  ==================  ==========================================
Unit                              Module              Function
================================  ==================  ==========================================
Ingress                           ``crl_ingress``     Frame assembly, field checks, session
                                                      binding, session sequence check, token
                                                      buckets, heartbeats, ingress rejects
Fair sequencer                    ``crl_sequencer``   Port queues, watermarks, merge tree,
                                                      rotating tie rank, global sequence number,
                                                      control port
Dispatcher and scoreboard         ``crl_dispatch``    Window, per-instrument serialization,
                                                      barriers, parking and resume
Instrument table                  ``crl_instrument``  Static definitions for the front, trading
                                                      state and reference price for the book
Validation and risk               ``crl_risk``        Front checks, tick and lot conversion,
                                                      notional multiply, permissions, slot
                                                      allocation
Order pool                        ``crl_order_pool``  Slots, high-water allocator, free FIFO,
                                                      generations, level links, session lists
Price ladder                      ``crl_ladder``      Level entries, occupancy bitmaps,
                                                      two-level find-first-set
Matching core                     ``crl_match``       Op sequencing for every order type, fills,
                                                      modify, icebergs, self-trade prevention,
                                                      pre-scan, mass cancel walks
Auction uncross                   ``crl_auction``     Scan step datapath, crossed-range sums,
                                                      candidate prices, uncross price pick
Report and feed formatter         ``crl_report``      Execution reports per session port, feed
                                                      events, channel sequence numbers, port
                                                      output queues
Journal reorder buffer            ``crl_journal``     Reorder buffer, journal writer, replay
                                                      reader and compare
Control                           ``crl_control``     APB4 registers, counters, interrupts, admin
                                                      mailbox, cancel-on-disconnect
================================  ==================  ==========================================

The top level is ``crl_engine``. The common cells are ``crl_ram_1rw``,
``crl_ram_1r1w``, ``crl_fifo``, ``crl_skid``, ``crl_rr_arb``, ``crl_ffs`` and
``crl_mul32``. Every RAM larger than a few hundred bits sits behind one of
the two RAM wrappers. ``crl_skid`` is a two-entry skid buffer with a
registered ready. No unit instantiates it in any build, and it is tested
alone.

4 Message Flow
==============

4.1 Ingress
-----------

Each port has its own frame assembler and field checks. A frame must have a
known gateway type, zero flags and reserved fields, ``tlast`` on the fourth
beat, a session in range, and a timestamp that is neither below the port's
previous accepted timestamp nor more than the future bound above
``time_i``. The future bound is an APB register in nanoseconds with a reset
value of 1,000,000. A rejected frame does not advance the port's previous
timestamp. Without this bound, a single frame stamped far in the future
would block its port for good and could stop the engine.

A shared session stage serves the ports round-robin at one message every 2
cycles, because its session table is single-ported. It checks that the
session is defined, enabled and bound to the port, that the session sequence
number equals the expected one and that the session's token bucket holds a
token. A lower number is a duplicate, which is dropped and counted. A higher
number is a gap, which is rejected and leaves the expected number unchanged.
Back-to-back messages of one session are forwarded through the
read-modify-write.

An accepted heartbeat advances the port's previous timestamp and its
watermark and is not sequenced. A session-down frame disables the
session at ingress, so its later frames are rejected. When the session has
cancel-on-disconnect enabled, a session mass cancel carrying the frame's
timestamp enters the port queue behind every frame the session sent before.
Ingress rejects are returned to the port through the formatter's port
arbiter and are neither sequenced nor journaled.

Each port has at most two messages in the session stage at a time. One port
alone therefore reaches about one frame per 3.5 cycles, and the rate of one
message per 2 cycles needs two active ports. Ingress rejects wait in a
reject queue of four entries. When the formatter stops taking them, the
queue fills and the session stage stops for every port. Every access to a
session's table row refills its token bucket, which gives the same result
as refilling only at the throttle check.

4.2 Fair Sequencer
------------------

Each port has a queue of eight accepted entries, and the port's ``tready``
falls when it is full. The watermark of a port is the greater of its latest
message or heartbeat timestamp and ``time_i`` minus the skew window. The skew
window is set by APB from 0 to 10,000 ns. The control port has index
NumPorts, takes admin frames from the mailbox stamped with ``time_i``, and
its watermark is ``time_i``.

An entry whose timestamp is below its port's watermark when it enters the
queue is late. Its effective timestamp is raised to the watermark, it is
flagged and it is counted. This applies to every entry, including the mass
cancel that control queues for cancel-on-disconnect with the port's latest
timestamp (section 11.2).

The smallest head by effective timestamp and rank is released once every
port with an empty queue has a watermark strictly above its timestamp. The
rank rotates with the timestamp over all NumPorts + 1 inputs. The base
input is the timestamp folded into [0, NumPorts] and the rank of input p is
(p - base) modulo NumPorts + 1, lower first. Any node can therefore resolve a
tie from the two timestamps alone, and the rank used is journaled with the
input. The base is taken from the low PortW bits of the timestamp (6 bits)
and folded by a table built at elaboration.

The rule is built as a pipelined merge tree of two-input nodes. Each node
holds a one-entry buffer and makes one comparison per cycle. It forwards the
smaller head when the other side has a larger head, or has no head and a
bound strictly above the head's timestamp. Every node passes upward a lower
bound on any future release from its subtree, which is the minimum over its
two children of the child's head timestamp, or of the child's bound when the
child has no head. A node never waits for both children to be empty before
it passes a bound upward. A release loop that recomputes the full minimum
after every release cannot close in 4 cycles and is not used.

Release at the root assigns the global sequence number (1 after reset) and a
reorder buffer index, and stalls when MaxInFlight messages are between
release and retire. The root sustains one release per 4 cycles at 33 inputs.

The bounds are registered, so they lag a few cycles per tree level, and the
control port's watermark trails ``time_i`` by 3 cycles. The idle bound is
held monotonic, so a larger skew window written at run time takes effect
gradually as ``time_i`` advances. While replay mode is on the tree is held,
and admin frames on the control port wait until replay ends.

4.3 Front Pipeline
------------------

The front pipeline (``crl_risk`` with the static half of ``crl_instrument``)
takes one message per cycle at a fixed latency of 12 cycles from accept to
the reorder buffer and dispatcher writes, two more than the plan allowed. It
decodes the frame and converts the price to a tick index, which must be an
exact multiple of the tick size inside [0, NumTicks) above the instrument's
ladder base. It checks the lot multiple, the quantity limits, the session's
permissions and the notional against the session limit. The notional is a
32 x 32 multiply in ``crl_mul32``. Division is a multiply by a reciprocal
that ``crl_instrument`` computes with a serial divider when an instrument is
defined, followed by a multiply back to prove the result exact. A message
that fails is written to its reorder buffer entry as complete with a reject
result.

Every new order that passes takes its order slot here, in sequence order.
Fresh slots come from a high-water counter until it reaches NumOrders, and
returned slots come from the free FIFO after that. The sequence of slots
handed out is therefore fixed by the sequenced stream. When neither has a
slot, the order waits until it is the reorder buffer head and then 16
cycles more, because the pool returns a freed slot within 8 to 10 cycles of
its retire beat. If there is still none, it is rejected with
``RsnPoolEmpty``.

An admin message that changes instrument, session or global settings is a
config barrier. It completes in the front and takes effect at retire, and
the front holds every younger message until it has retired, because the
front reads those settings ahead of dispatch. Every unit that keeps a copy
of a definition applies it from the retire stream, and only when the
beat's result is ``ResAdminAck``.

An instrument definition is refused while orders of the instrument hold
slots, so that a new base price or tick size never lands under resting
orders. The front counts, per instrument, the slots it hands out and the
slots that the retire stream returns (one for a result with ``PoolFree`` or
``PoolUnlinkFree``, one more with ``free_contra``), in two tables of
NumInstruments rows that each take one read-modify-write per cycle with a
forward of the row being written. A definition that passed its other checks
waits at the reorder buffer head, as the pool-empty wait does, until both
tables have been idle for their read latency and one more cycle. It then
compares the two rows of its instrument and is refused with
``RsnBookNotEmpty`` when they differ. The front's initialization walk covers
max(NumSessions, NumInstruments) rows, so both tables start at zero.

4.4 Dispatch and Hazards
------------------------

The window has MaxInFlight entries indexed like the reorder buffer.
Instrument messages (orders, cancels, modifies, trading state changes,
reference prices and indicative requests) issue oldest first when no older
message on the same instrument is waiting, issued or parked. The scoreboard
holds the instruments that are issued or parked and is released when the
message's last op has written. A trading state change therefore takes effect
exactly at its sequence point, and a halt sequenced between two messages on
one instrument splits them. One message issues per 4-cycle slot at most,
and insert to issue takes 3 cycles.

The pick is made in the cycle before a slot. The picked message is read from
the window into the issue register, and its entry counts as issued from that
cycle on, so its instrument stays busy while the offer waits. The matching
core raises ``issue_ready`` late in its slot choice, so the dispatcher only
registers the take and acts on it one cycle later. The table below gives the
issue timing around a slot that starts in cycle S.

=====  ===============================================================
Cycle  Dispatcher
=====  ===============================================================
S-1    Pick, entry marked issued, message and context RAMs read
S      Offer valid, the core takes it or refuses it
S+1    Take registered, offer dropped
S+3    Next pick
=====  ===============================================================

An offer that the core refuses stays in the issue register unchanged and is
offered again in every slot. No other message is picked while it waits, and a
parked head that becomes resumable in that time resumes after it.

Barriers are every mass cancel and every session, instrument or global
definition change. A barrier issues only as the reorder buffer head with the
book pipeline idle, and nothing younger issues until it finishes.

A message that is not the reorder buffer head runs at most two ops. It then
parks in its window entry with its context (remaining quantity, cursor,
progress flags and auction sums), keeps its instrument busy and resumes as
soon as it becomes the head. Its resume goes ahead of any new issue, and it
reads the instrument state and the book again when it resumes.
The rule bounds the result records that a younger message holds to the two
slots of its reorder buffer entry. Without it, a long sweep behind the head
has nowhere to put its third result (section 11.3).

4.5 Book Pipeline
-----------------

The matching core (``crl_match``) is a pipeline of ops. An op is one step
of a message: it reads the instrument's rows, touches at most one resting
order and one level entry, and emits at most one result record. A new op
may enter every 4 cycles, in a slot cycle counted by a free-running phase
counter, and an op's last write is at c10. Up to three ops of different
messages are therefore in flight, and eight interleaved instruments reach
one single-op message per 4 cycles. ``crl_match`` drives ``crl_order_pool``,
``crl_ladder`` and the instrument's dynamic table, which have no other
client while the pipeline runs, and it feeds the scan steps of an auction
message to ``crl_auction``.

The core is split into the modules below.

=========================  ===================================================
Module                     Function
=========================  ===================================================
``crl_match``              Slot counter, book top table, port and result merge
``crl_match_sched``        Message contexts, op pick, continuations, finish
``crl_match_walk``         Session list walk of a session mass cancel
``crl_match_pipe``         Stage registers c0 to c11, snoops and bypasses
``crl_match_resolve``      First-op resolution at c1
``crl_match_named``        Named-order check at c2
``crl_match_follow``       Level tick of a speculative follower at c2
``crl_match_exec``         Terms from c5 to c7, write data and outcome at c8
``crl_match_account``      Progress sums and result record at c9
``crl_match_sums``         Progress sums and record quantities at c9
``crl_match_write``        Order, level, bitmap and link writes of an op
``crl_match_record``       Result record of an op
``crl_match_best``         New best bid and ask at c9
``crl_match_ports``        Request registers of the arrays and instrument rows
``crl_match_step``         Scan step entries, requests and outcome
=========================  ===================================================

Four rules hold for every op:

1. Every single-ported RAM access sits at a fixed cycle offset from the
   op's issue cycle c0, whatever the op kind, and the offsets of one port
   differ modulo 4. Two ops issued a multiple of 4 cycles apart never meet
   on a port, so the normal path has no arbitration and no stall. An
   assertion in ``crl_match_ports`` checks one request per port and cycle.
2. Ops on one instrument see the previous op's writes, through the
   schedule below or through the bypasses of section 4.5.3.
3. Ops never write structures shared across instruments. Slot return and
   session-list updates are made by the order pool from the retire stream.
4. From an op's first read of instrument state (c0) to its last write (c10)
   takes 10 cycles, inside the limit of 12.

4.5.1 Reservation Table
~~~~~~~~~~~~~~~~~~~~~~~

The offsets below are cycles after issue. A read requested in cycle cN
returns its data in cN plus the array's latency. Op kinds that do not need an access leave its
cycle unused.

=====================================  =======  ==============================  ======  ============
Array                                  Latency  Reads                           Writes  Residues
=====================================  =======  ==============================  ======  ============
Instrument dynamic row, book top row   1        c0, c3 for a walk cancel        c10     0, 3 / 2
Order data                             2        c0 named, c6 head or cursor     c9      0, 2 / 1
Level next links                       2        c0 named, c6 next of c6 order   c9      0, 2 / 1
Level prev links                       2        c0 named                        c9      0 / 1
Level entries                          2        c3, and c4, c6, c9 in a scan    c9      3, 0, 2, 1 / 1
                                                step
Occupancy bitmap row                   2        c2, c3 named, c4 second row     c9      2, 3, 0 / 1
                                                of a scan step
=====================================  =======  ==============================  ======  ============

A named op (cancel, modify, walk cancel) takes its slot from the message or
from the walker and reads the order row and both links at c0. A fill,
sweep, uncross fill or pre-scan step by order reads the head of its level,
or the cursor order of the context, at c6. The walker hands over the slot
alone, so a walk cancel reads its instrument rows at c3 with the instrument
of its order row, which is registered at c2. The dynamic row and the top
row have separate read and write ports, and the read offsets c0 and c3
differ modulo 4.

Every address, write data, request and write enable of these ports leaves a
flop, because the address and data nets of a banked array fan out over the
whole macro field. ``crl_match_ports`` forms each request from the op that
enters the stage of the access at the next edge and registers it. The
phase fixes the op that owns the next access of each port, so one register
per port serves all its offsets. The registers are loaded as listed below.

=====================================  =====================================
Port                                   Loaded from (for the access at)
=====================================  =====================================
Order data, next links                 picked op (c0), bypassed head or
                                       cursor slot at c5 (c6), write at c8
                                       (c9)
Prev links                             picked op (c0), write at c8 (c9)
Level entries                          op at c2 (c3), scan step at c3 (c4),
                                       c5 (c6) and c8 (c9), write at c8 (c9)
Bitmap rows                            op at c1 (c2), named op at c2 (c3),
                                       scan step at c3 (c4), write at c8 (c9)
Instrument rows, read                  picked op (c0), walk cancel at c2 (c3)
Instrument rows, write                 op at c9 (c10)
=====================================  =====================================

At 2,048 ticks a follower's level tick is the exception. Its predecessor's
search result is registered only one cycle before the read, so the tick
passes one AND-OR level after the flops (section 4.5.1, followers).

The ops of a modify's new-order sequence resolve at c1, before a row read
at c0 could return. The unlink op therefore copies the attributes that the
order keeps (side, post-only, time in force, self-trade mode and group,
iceberg peak) into the ``kept`` field of ``crl_ctx_t``, which parks with
the context, and every later op of the message takes them from there.

The work of a fill op is placed in its stages as listed below. The other op
kinds use the same stages and leave out what they do not need.

=====  ========================================================================
Cycle  Work
=====  ========================================================================
c0     instrument rows read; named order row, next and prev link read
c1     instrument rows arrive; a first op resolves its kind, side and tick
       (reject, pre-scan step, fill, place, remainder)
c2     bitmap row read of the side in ``op_q[2]``; named check; a
       follower's level tick chosen
c3     level entry read; a named op reads the bitmap row of its row's side,
       and a walk cancel its instrument rows
c4     bitmap row arrives and enters both find-first-set units
c5     level entry arrives and is bypassed (section 4.5.3); the head slot is
       loaded into the order and next port address registers; message
       quantity registered
c6     head order and its next link read; find-first-set result registered
       (512 ticks or fewer); progress of the message, level count and
       carried fill quantity registered; a named op's level differences
       registered
c7     find-first-set result registered (more than 512 ticks); terms of the
       c8 compares, a fill's level totals less its quantity, the high parts
       of the level totals plus and minus one and a named op's new totals
       registered
c8     head order and next link arrive; compares on the row, book write
       data, self-trade action, outcome written to the context; pre-scan
       terms of c9 reduced to one carry-save row
c9     order, link, level and bitmap writes; progress sums, record
       quantities and result record formed, sums written to the context
c10    result record to the reorder buffer; instrument dynamic row and book
       top row written
c11    finish or park to the dispatcher
=====  ========================================================================

The instrument dynamic row arrives at c1 from its RAM macro without an
output register, so little logic may follow it. The snoop of section
4.5.3 chooses among the registered copies first, and the read data enters
its last mux. The price band is tested by comparing the reference tick
with sums formed from the message and the top row (a tick is above the
band when the tick less the band width exceeds the reference tick, and a
banded market buy reaches the best ask when the ask less the band width is
at most the reference tick), so no adder follows the row. The bitmap row
request of c2 is made for every first op, whatever it resolves to, and its
side is chosen from the trading state and the limit tick alone. A market
order that the band stops before the best opposite tick ends in a
remainder, which reads nothing, so its side does not depend on the band.

The order row and next link arrive at the start of c8 from the wrapper's
output register. Only what the writes at c9 and the outcome need is formed
in c8, and every c8 sum that uses the row is formed in parallel with the
compares that select it. The level totals less the quantity that a fill
may take (its remaining quantity, or the uncross volume left) do not
depend on the row, so they are formed at c7 and registered. A three-term
sum that shares a two-term part with another sum is written as one
full-adder row and one carry chain (``add3`` in ``crl_match_pkg``), because
synthesis otherwise forms the shared part once and puts a second carry
chain after it.
The remaining quantity is compared with the head order's visible quantity,
and for a decrement with its visible plus hidden quantity as one carry-save
sum, and the new quantities are then chosen among the candidate sums. A
level total changes by less than 2^33 in one op, so the change is added to
its low 32 bits and the high bits are taken from the old value, its
increment or its decrement (a carry-select split). The increment and the
decrement are formed at c7 and registered, so that synthesis cannot share
one incrementer between them behind the late select. A fill chooses among
the low words of its candidate totals first, so each total passes one
carry select after its sums. The outcome takes three
flags from the compares (remaining quantity used up, uncross volume used
up, pre-scan sum reached) instead of testing the written sums.

No choice between the row read at c6 and the row that a named op holds
since c2 comes before an adder. A cancel, reduce or walk cancel forms its
new level totals and order quantities from its own row. The level less
the row is formed at c6, where the level entry is final, and the message
quantity (registered at c5) is added at c7. The results are registered
and c8 only selects them. A swept order subtracts the read row from its
level directly at c8, as a fill does. The row source is decoded from the
op's kind at c7 and registered, and it picks only the row quantities of
the c9 terms.

Everything in these compares that does not depend on the row is prepared
before c8 in ``crl_match_exec`` and registered. The op reads the progress
of its message at c6 (from the context, or from the op itself for the
first op of a message), together with the count that ends a level and the
hidden quantity carried to the level end, and registers them, so no
context select comes before the c7 sums. At c7 it forms the pre-scan
slack, which is the needed quantity less the pre-scan sum and the carried
quantity. A pre-scan step by order then tests the row's visible quantity,
plus its hidden quantity where it counts, against the slack as one
carry-save row and one carry chain. A step by level is decided at c7 from
the level entry, which is final at c6. The pre-scan keeps only the low
word of its sum, because a level total of 2^32 or more always reaches the
needed quantity.

The context that c6 reads already holds the sums of the op issued 4 cycles
earlier, which wrote them at the end of its c9 (the reader's c5). No op
writes the progress of that context between c6 and c8, and assertions
check that the progress registered at c6 equals the context at c7 and at
c8.

The progress sums of the message (remaining and filled quantity, pre-scan
sum, the counts of a scan, walk or sweep, the uncross volume left) and the
quantities of the result record are formed at c9 in ``crl_match_sums``,
from the op at c9 and the row quantities, fill flags and pre-scan terms
registered at c8. Each sum is formed in one place only. The record is built
from the op at c9, whose row holds the write data by then. The fields that
a record quotes from the row are unchanged by the write, and the read
quantities come from the registered terms. The pre-scan sum adds the two
vectors of a carry-save row formed at c8. The record takes the c8 compare
that the aggressor is used up instead of testing its remaining quantity
for zero after the subtract, and the quantity of a reduce record is formed
at c7 with the other sums of the named op. The outcome
at c8 writes every other field of the progress, and the next kind, done
and cursor, so the drop tests and the continuation cycles do not move. At
c9 only the sum fields of the context change. The first reader of the sums
is the c6 of the op issued 4 cycles later, in the cycle after the write,
and the park at c11.

A named op's bitmap row arrives at c5 and its find-first-set runs from c6,
with the result by c8 (512 ticks) or c9 (2,048 ticks), in time for its
top-row write at c10. The find-first-set units take one input per cycle, so
the c4 input of most ops and the c6 input of named ops and scan steps do not
meet. The result record leaves at c10. A scan step's record is ready at
c14, which has the residue of c10, so it waits a cycle and leaves at c15.
The two residues never meet, so at most one record leaves per cycle.

The outcome of an op (its next op kind, the next tick, the remaining
quantity) is computed at c8 and is known from c9. A continuation whose
predecessor's outcome is known therefore takes the slot 12 cycles after its
predecessor. A fill, sweep, pre-scan or uncross-fill continuation may be
issued speculatively 4 or 8 cycles after its predecessor. A scan step learns
the ticks of the next step from its find-first-set results at c10, so the
next step is a known continuation 12 cycles after it.

A speculative successor issued 4 cycles after its predecessor reads its
level at c3, which is the predecessor's c7. Its tick is chosen at c2 and
loaded into the level address register, and it takes its side from the
predecessor at issue (the switch of an admin sweep to the asks is decided at
c1). At 512 ticks or fewer the predecessor's search result is registered by
its c6, in time for the choice. At 2,048 ticks it is registered only at the
predecessor's c7, so the choice at c2 registers which source to take, and
the tick at c3 is an AND-OR of the held tick and the two search results. After a fill the
successor keeps the predecessor's tick when the predecessor's level entry
(registered at its c5) has a count above 1 or nonzero hidden quantity,
because the head order then leaves the front of the queue or refills in
place. After a cancel kind (an admin sweep) it keeps the tick only when the
count is above 1, because a cancel removes the order with its hidden
quantity. Otherwise it takes the predecessor's find-first-set result. A pre-scan step by
level always takes the find-first-set tick, and a pre-scan step by order
keeps the tick until its predecessor has read the last order of the level.
The successor is dropped at its own c5 (the predecessor's c9), before any
write or record, when the predecessor's outcome in the context ends the
message, chooses another op kind, or moves to another tick or side than the
one the successor read. A successor issued 8
cycles after its predecessor takes its tick from the outcome register and
is dropped at its c1 when the outcome ends the message or chooses another
op kind. Scan steps are never issued speculatively. The successor of a dropped op is dropped with it, and both give
their places in the two-record credit back.

A wrong guess costs 12 cycles for the op. It is wrong every time only where
a lone order with hidden quantity is removed whole, which is a self-trade
removal of a lone iceberg (the group is known at c8 only). Such removals
run at 12 cycles each, and ordinary fills, lone icebergs that refill and
removals that leave a count above 1 run at 4.

A scan step writes nothing, so its fourth level read takes its own c9, the
level write offset of every other kind. Its offsets c3, c4, c6 and c9 then
cover the four residues without meeting any other op. Its last entry is
formed at c11 and reaches the auction unit from the core's entry register
at c12, and the step stays in flight to c15 in the auction unit.
Scan steps of one message are 12 cycles apart, so the reorder buffer head
never has more than three ops in flight.

4.5.2 Scheduler, Continuation and Credits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The core keeps three message contexts (``crl_match_sched``). A context
holds the book message, the aggressor's attributes and the progress fields
of ``crl_ctx_t``. The youngest op of the message updates it at c8 with the
kind of the next op and at c9 with the progress sums. Each slot goes to the first ready candidate with
credit in this order:

1. A continuation whose predecessor's outcome is known, which is 12 or more
   cycles after the predecessor's issue. The reorder buffer head comes
   first, then another running message that has issued fewer than two ops.
2. The dispatcher's offer: a resumed parked message that has become the
   head, or a new message when a context is free.
3. A speculative continuation, 4 or 8 cycles after a fill, sweep, pre-scan
   or uncross-fill op, when nothing above is ready.

A speculative op issued 4 cycles after its predecessor takes its tick at c2,
from the predecessor's level entry and find-first-set result, for its level
read at c3. One issued 8 cycles after takes its tick
from the context. The op is dropped before any write, at its c5 when issued
4 cycles after and at its c1 when issued 8 cycles after (the predecessor's
c9 in both cases), when the predecessor ended the message or chose another
kind of next op (rest, cancel the remainder, end the walk). An op issued 4
cycles after is also dropped when the predecessor moved to another tick or
side. A message that fills
exactly one resting order is therefore one slot, and a sweep or walk alone
takes every slot.

An op issues only with credit for its record. A message that is not the
reorder buffer head may have at most two records since issue or resume,
which its own entry holds. The head issues only while ``result_stall`` is
low, which the reorder buffer raises when its pass-through FIFO of 8 has
fewer than 4 free places. The head has at most three ops in flight, so
every record has a place, and ops in flight never stall. A slot without
credit stays empty. A message that is not the head parks when its second op reaches c11
without ending the message. Finish and park are raised in the last op's
c11, one cycle after its last write, so the dispatcher frees an instrument
only after its message's last write. The next message on that instrument
can take the slot 16 cycles after the previous op when the dispatcher
offers it by that op's c15. A context is held from the pick to its last
op's c11, and the pick in that cycle can already give it to a new message,
so three contexts carry one single-op message per slot.

The slot choice is prepared in the cycle before the pick cycle, so that the
pick and ``issue_ready`` leave a few gates after registers. In that cycle
ops sit only at c2, c6 and c10, and the only context write still to land
that the pick reads is a scan step's outcome at c10. A scan step's sums
land at c15, in the pick cycle itself, and change only the auction fields
of its context. That context holds a message with a step in flight, so an
offer never takes it in that cycle, which an assertion checks. The scheduler forms
each condition of the pick from that state as it will stand in the pick
cycle and registers it. The reorder buffer head can advance by one entry in
between, so every condition that depends on the head is formed for the
current head and for the entry after it. The pick cycle selects between the
two by comparing ``rob_head`` with its copy from the cycle before (bit 0
alone when MaxInFlight is even or 1). The stall, the dispatcher's offer,
the walker and the init flag are taken as they stand in the pick cycle. The
registers below are loaded in every cycle and read only in the pick cycle.

================  ===============================================================
Register          Holds, for the pick cycle
================  ===============================================================
``head_stay_q``   Context valid and its message is the head
``head_next_q``   Context valid and its message is the entry after the head
``few_ops_q``     Fewer than two ops since issue or resume (credit when not head)
``known_base_q``  Known continuation with no op at c3 or c7, credit aside
``step_q``        Next op is a scan step, which needs the head
``spec_base_q``   Speculative continuation possible, credit aside
``walk_base_q``   Session walk with a walk op next, credit aside
``busy_q``        An op of the context at c3 or c7
``ending_q``      Op at c11 ends or parks its message, per head case
``free_index_q``  Lowest free context, per head case
``ready_q``       An offer can be taken, per head case and stall value
``finish_q``      Finish at c11, per head case
``park_q``        Park at c11, per head case
``head_q``        ``rob_head`` of the cycle before
================  ===============================================================

``issue_ready`` is the offer's valid, the ``ready_q`` bit of the head case
and the stall, and, while the stall is high, the compare of the offer's
index with the head, about five gates from the ports. A session walk is a
barrier and runs with no other context and no offer, so walks are left out
of that term. The finish and park to the dispatcher are one multiplexer
after ``finish_q`` and ``park_q``. In simulation the scheduler also forms
the pick from the live inputs of the pick cycle in one cycle, and
assertions compare the two picks, the take and the finish in every slot.

The book pipeline's share of the latency budget (section 6) runs from the
issue handshake in the pick cycle before c0 to the record written into the
reorder buffer at the end of c10. For an order that fills one resting order
this is 12 cycles, against an allocation of 14.

4.5.3 Bypasses
~~~~~~~~~~~~~~

Every op keeps a copy of its instrument's dynamic row and top row from its
read to its write at c10. While in flight it snoops the write port, and a
write to its instrument replaces the copy. Writes land in age order, so the
copy ends as the youngest value. This covers a session mass cancel that
comes back to an instrument and every continuation. A walk cancel captures
its rows at c4. The ops issued 8 and 4 cycles before it write their rows at
its c2, before the read, and at its c6, after the capture. A named op reads next
and prev of its slot at c0, and the data arrives at c2. The ops issued 8
and 4 cycles earlier write their links at c9, which is the reader's c1 and
c5. From c1 to c7 the reader compares its slot with the link write
addresses and takes the write data on a match (two cancels of neighbours in
one queue).

The level entry read at c3 and the bitmap row read at c2 (c3 for a named
op) miss the c9 writes of the op issued 4 cycles earlier, which come at the
reader's c5. At c5 the reader compares its instrument, side and tick with
that level write, and its instrument and side with that bitmap write, and
takes the write data on a match. Order rows need no bypass (section 4.5.4).

A stale or mistaken ID can point into a row that another instrument's op
is writing. The named-order check fails before and after that write,
because the row is of another instrument or not in use, and the reject
record takes no field from the row. Every op that ends an order's life
clears its in-use flag, so a modified order that fills completely leaves a
dead row. A simulation-only shadow of the in-use flags in the order pool
backs an assertion that no slot is returned to the free FIFO while its row
is in use.

4.5.4 Orders, Cancels and Modifies
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A bitmap row read at c2 runs its find-first-set before the bypass at c5.
The only write it can miss is that of the op issued 4 cycles before on the
same row, which changes only that op's own tick. The search for the next
tick runs beyond the op's own tick, away from its predecessor's, and so
does the search for a new best after a fill. An admin sweep moves upward on
the bid side, so its search below its tick would meet the predecessor's
tick. That search is forced empty, because the sweep has cancelled every
bid below its tick. The bypassed row is what the op writes back at c9.

No order row read meets a pending write. Every head read is at c6, after
the c9 write of the op issued 4 cycles before, which comes at the reader's
c5. A named read at c0 can
precede the writes of the ops issued 4 and 8 cycles before, but those are
ops of the same message. Walk cancels of one session mass cancel each write
only their own row, never the next walked slot. A stale or
mistaken ID can point into another instrument's row while an op writes it.
The named-order check fails before and after that write, because the row is
on another instrument or not in use, and the reject record takes no field
from the row. An assertion checks that no named order read meets a pending
order write of its own message.

Every op that ends an order's life clears its in-use flag, so a modified
order that fills completely leaves a dead row. A simulation-only shadow of
the in-use flags in the order pool backs an assertion that no slot is
returned to the free FIFO while its row is in use.

4.5.5 Worked Cases
~~~~~~~~~~~~~~~~~~

The cases below give absolute cycles, with the older op W issued at 0 and
the younger op R at 4 (or 8 where stated).

*Sweep continuation.* A buy for 50 meets ask level 100 with H1 (visible 30)
ahead of H2. W fills H1, and R is issued speculatively.

=====  =======================================================================
Cycle  Event
=====  =======================================================================
5      W's level entry arrives (head H1, count 2)
6      W reads H1 and next(H1) = H2. R keeps tick 100 (c2), because W's
       entry has count 2
7      R reads level 100 (c3), which returns the old entry
8      W fills 30, removes H1, sets head H2 and count 1
9      W writes H1 and the level, and forms remaining 20 and ``ResFill``.
       R's level data arrives (c5) and the address compare selects W's
       write register, head H2
10     W's record leaves. R reads H2 and next(H2) (c6); H1's write has
       landed
12     R fills 20 with the remaining quantity that W wrote at 9, and ends
       the message
=====  =======================================================================

*Cancels of neighbours.* A session mass cancel walks X and then Y, which
follow each other in the queue A, X, Y, B of one level.

=====  =======================================================================
Cycle  Event
=====  =======================================================================
0      W reads X, next(X) = Y and prev(X) = A
4      R reads Y, next(Y) = B and prev(Y) = X (c0)
8      W computes next(A) = Y and prev(Y) = A and the level count
9      W writes them. R's prev copy snoops the write to slot Y and takes A.
       R's level entry arrives and takes W's write register
12     R computes next(A) = B and prev(B) = A
13     R writes them, and the queue is A, B
=====  =======================================================================

With R issued at 8, W's link writes at 9 are R's c1 and the same snoop
takes them.

*Level emptied while the message moves on.* A buy takes the last order H
(count 1, hidden 0) at ask 100, and the next ask is 101.

=====  =======================================================================
Cycle  Event
=====  =======================================================================
4      W's ask row arrives (bits 100 and 101) and enters the find-first-set
       above 100
5      W's level entry arrives with count 1 and no hidden quantity
6      R reads the ask row (c2), which still has bit 100. W's result 101 is
       registered and R loads it into the level address register (at 2,048
       ticks the result comes at 7 and R registers its source instead)
7      R reads level 101 (c3)
9      W clears bit 100 and writes the order. R's row copy takes W's row.
       R's search above 101 is unchanged
10     W's ``ResFill`` leaves and W writes best ask 101. R's top copy snoops
       it (c6)
=====  =======================================================================

*Mass cancel back on an instrument.* A session mass cancel reaches X on A
(alone at the best bid 100), Y on B and Z on A (alone at 99, with W2 at 98),
at 0, 4 and 8.

=====  =======================================================================
Cycle  Event
=====  =======================================================================
8      Z reads its order row (c0)
9      X clears bit 100 of A's bid row
10     X writes best bid 99. Z's order row has arrived (c2), and the
       instrument row index register is loaded with its instrument
11     Z reads A's top row (c3), which holds best bid 99, and A's bid row,
       which has the cleared bit
12     Z's top row arrives (c4) and is captured
16     Z empties 99, and its search below 99 gives 98 (by 17 at 2,048 ticks)
18     Z writes best bid 98 (c10), because its copy's best bid equals its
       own tick
=====  =======================================================================

*Iceberg refilled during the uncross.* The buy sweep at uncross price 100
has V = 60 left. Bid level 100 holds iceberg I (visible 10, hidden 40, peak
10) ahead of J (visible 20).

=====  =======================================================================
Cycle  Event
=====  =======================================================================
5      W's level entry arrives with count 2
7      R keeps tick 100 and reads level 100 (c3)
8      W fills 10 (V 50), refills I with 10 (hidden 30) and moves it to the
       tail: head J, tail I, next(J) = I, prev(I) = J
9      W writes I, the links and the level, and forms ``ResAuctionFill``
       with ``refill``. R's level entry takes W's write register (head J)
10     W's record leaves. R reads J and next(J) = I, which has landed
12     R fills 20 (V 30), removes J, head I, count 1, hidden 30
13     The next uncross fill, issued at 8, keeps tick 100 because R's level
       entry had count 2, takes R's level write at its c5 and reads I again
       at 14, now at the head
=====  =======================================================================

4.5.6 Orders, Cancels and Mass Cancels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first op of a new order reads the trading state, the reference tick and
the best opposite tick at c0 and resolves at c1 into a reject (trading
state, price band, post-only), a pre-scan step, a fill at the best opposite
tick, a place at its limit, or the cancel of its remainder. Price bands are
checked at the first op, and a market order stops at the band edge. Fills
are at the resting order's price, except in an uncross.

A cancel or modify checks the named order at c2, before any write: the slot
is below NumOrders, the row is in use, and its instrument, generation and
session equal the message's. Every failed check reports
``RsnUnknownOrder``, and the reject record carries the ID named in the
request and no field of the row. A modify that keeps the price and does not
increase the quantity is one reduce op and keeps priority. A modify that
changes the price or increases the quantity makes every check (trading
state, band, post-only against the current best) in its first op, then
unlinks the order, keeping its slot and ID, and runs the ordinary new-order
sequence at the new price with the order's own attributes, which the
unlink left in the context (section 4.5.1).

A resting iceberg whose visible part is used up refills from its hidden
quantity and moves to the tail of its level in the same fill op, and the
fill reports one execute-and-replenish record. When it is alone at its
level, the refill writes no link, because the ends of a queue come only
from the level entry (head, tail and count).

A session's mass cancel walks the session list. The walker
(``crl_match_walk``) reads the list head 15 or 16 cycles after the issue
handshake and then follows the next links into a 4-entry FIFO, passing
over orders of other instruments without an op. The session-list arrays
are read with a latency of two cycles. The walker reads in every other
cycle counted from its head read, and the next link of an entry is read in
the cycle its own read returns, so the walker visits one entry every 2
cycles while the FIFO has room. Every entry in the FIFO becomes one walk
cancel, 4 cycles per order, and the message ends with ``ResMassDone`` and
the count.

The mass-cancel target is 4 cycles per cancelled order. A walk of one
instrument spends the same 2 cycles on each entry of another instrument
that it passes over, so with k such entries between two cancelled orders a
cancelled order costs 2(k + 1) cycles. The walk meets the target for k up
to 1 and misses it for larger k (4.00 cycles at k = 1 and 8.00 at k = 3,
measured by ``book_mass_session_gap1`` and ``book_mass_session_gap3``).

The order pool keeps the session lists in four arrays, each read with a
latency of two cycles: the list row of each session (head, head
instrument, tail and count), and the next link (valid, slot, instrument),
the prev link (first flag, slot) and the linked flag of each slot. A clear
valid bit marks the tail and a set first flag the head, so an unlink needs
no compare against the list row. Each pool task of a retire beat becomes
one list pass, and every access of a pass sits at a fixed offset from its
issue cycle (c0), as listed below.

==============  ==================================  ======================================
Array           c0                                  c2
==============  ==================================  ======================================
List row        read                                write
Next link       read (unlink), end mark of the new  predecessor's link (unlink), old
                tail (link)                         tail's link (link)
Prev link       read (unlink)                       successor's link (unlink), own link
                                                    (link)
Linked flag     read                                write
Free FIFO                                           push of an unlinked slot
==============  ==================================  ======================================

Passes issue at most one per cycle, and never two cycles after another
pass, because that pass owns every port at its c2. Two passes can therefore
issue in consecutive cycles, and the next one four cycles after the first of
them. While a walk runs, passes issue only in the cycles between the
walker's reads. A pass can then miss the writes of the pass issued in the
cycle before it and of no other. It compares the session and slots that it
read with that pass's write addresses at c1, and takes the written list
row, next link, prev link or linked flag at c2.

A fill that ends its aggressor carries two tasks, the resting order and the
aggressor. A resting order is always on its list, so its pass reads the
aggressor's linked flag in place of its own. An aggressor that never rested
goes back to the free FIFO at c3 without a pass, and no pass issues in the
cycle after this one, so a fill that frees a resting order and ends a new
aggressor takes 3 cycles of the pool. The order of a modify is still on its
list when it fills, and it gets its own pass three cycles after the fill's,
4 cycles for the beat. Slots reach the free FIFO one per cycle and in
record order.

The tasks wait in a queue of three entries. A task whose pass reads the
aggressor's linked flag holds a second entry until that flag is known, and
a beat is taken while at most one entry is held. The last list write of a
beat then comes at most 12 cycles after the beat is taken. A session mass
cancel issues as the reorder buffer head, after its last older beat was
taken, so the walker's head read finds every older update written. During
the walk the only beats retired are its own cancels, which write the links
of entries that the walker has already passed.

The admin mass cancel of an instrument sweeps its book, buys then
sells, ticks upward, each level in queue order, one cancel of the level
head per op. Its first op finds the lowest bid tick with the low unit over
the whole row, and the sells start at the best ask of the op's top-row
copy. Its speculative successor keeps the tick while the level holds more
than one order and otherwise takes the next occupied tick, so it is wrong
only where the buys end and the sells begin.

4.5.7 Pre-Scan
~~~~~~~~~~~~~~

FOK and minimum-quantity orders first run a pre-scan of available quantity
from the best level to the limit, as scan ops that write nothing and emit
``ResStep``. Without self-trade prevention a scan op adds one level's
visible and hidden quantity. With it, a scan op reads one order in priority
order. In cancel-resting mode own-group orders are skipped and every other
order's visible and hidden quantity is counted. In cancel-aggressor,
cancel-both and decrement modes counting stops at the first own-group
order, ahead of it only visible quantity counts, and a level's hidden
quantity is added only after the whole level has shown no own-group order.
Sums saturate at the needed quantity. When the sum is reached the fill
sequence starts from the best tick, and when the scan runs out a last op
rejects the order, so a fill-or-kill order never executes in part.

4.5.8 Auction
~~~~~~~~~~~~~

An auction message (the uncross that takes an instrument out of call, or an
indicative request in call) runs as ordinary ops: scan steps, one record op
and, for an uncross, uncross fills and a state op. Its first op finds the
instrument in call at c1 and captures the best ask a and the best bid b from
its top row. A book that crosses (a at or below b) goes on to the scan, and
one that does not goes straight to the record op.

The crossed range runs from a to b. For a candidate tick p, the buy volume
B(p) is the bid quantity at ticks at or above p and the sell volume S(p) the
ask quantity at ticks at or below p, both inside the range. The executed
volume is min(B, S) and the imbalance is the difference between B and S.
The winner has the greatest volume, then the least imbalance, then the tick
nearest the reference price, and the lower tick on equal distance. The
candidates are every occupied tick of the range and every gap between two
adjacent occupied ticks, where B and S are constant. Within a gap the tick
nearest the reference price, clamped into the gap, stands for it.

A scan step covers the lowest and the highest tick not yet visited. It
reads the bid and ask level entries of the low tick at c3 and c4 and of the
high tick at c6 and c9 (two entries when the ticks are equal), and the bid
and ask bitmap rows at c2 and c4. The union of the two rows enters the low
unit above the low tick and the high unit below the high tick at c6, each
limited to the step's own range, and the results at c10 give the ticks of
the next step. The auction unit (``crl_auction``) sits beside the core in
``crl_engine`` and is connected to it by ports. The core forms each level
entry at c5, c6, c8 or c11 (the bitmap bit of the side and the level's
visible plus hidden quantity) and registers it, so the entries reach the
unit one cycle later. The register keeps the bitmap bit select and the
quantity adder out of the cycle of the sums, and every adder of the sums
then has two registered operands behind at most a 2:1 mux. The unit adds
the entries into the sums, compares the step's candidates with the best so
far over c13 and c14, and returns the new sums and best at c15, where they
are written into the context. The step's ``ResStep`` record also leaves at
c15. The ports of the unit carry the step at the core cycles listed below.

=====================================  ==========  ===============================
Port                                   Cycle       Carries
=====================================  ==========  ===============================
``step_valid_i``, ``totals_i``,        c3          step kept, pass, low and high
``low_tick_i``, ``high_tick_i``,                   tick, reference tick, base
``ref_valid_i``, ``ref_tick_i``,                   price and tick size
``base_price_i``, ``tick_size_i``
``entry_valid_i``, ``entry_side_i``,   c6, c7,     bid and ask entry of the low
``entry_occupied_i``,                  c9, c12     tick, then of the high tick
``entry_quantity_i``                               when it is not the low tick
``ctx_i``                              c8          sums and best as the previous
                                                   step left them
``next_low_i``, ``next_high_i``        c10         ticks of the next step
``step_valid_o``, ``ctx_o``            c15         new sums and best so far
=====================================  ==========  ===============================

The scan has two passes, both walking from the two ends:

1. The totals pass adds every bid into ``buy_total`` and every ask into
   ``sell_total``.
2. The evaluation pass keeps four running sums (the bids and asks below the
   low tick and above the high tick). At the low tick B is ``buy_total``
   less the bids below it, and S the asks below it plus its own asks. At
   the high tick S is ``sell_total`` less the asks above it, and B the bids
   above it plus its own bids. Each side evaluates its tick and the gap next
   to it on the inner side, and a gap between the two ticks of one step is
   evaluated once, by the low side.

A pass ends when the two walks cross or meet. The totals pass then starts
the evaluation pass over the whole range again, with a and b kept in the
context by the first op, and the end of the evaluation pass leads to the
record op. All sums have QtyW + SlotW + 1 bits and park with the context.

The outcome of a step is known at its c10, so the next step is a known
continuation 12 cycles after it. Scan steps run only while their message is
the reorder buffer head, and a message that is not the head parks after its
first op when a scan step comes next. A step therefore never parks or
finishes, and it holds its context until c15, when its sums land. The next
step loads the context at its c7, which is the previous step's c19, three
cycles after the sums can be read. An assertion checks that no step of the
same context is at c8 to c15 when a step loads it. The record op comes 12
cycles after the last step and reads the sums at its c8, after they have
landed.

The record op emits ``ResUncross``, or ``ResIndicative`` for an indicative
request, which ends there. The uncross price is the instrument's base price
plus the winning tick times the tick size, formed in the auction unit for
every candidate from the base price and tick size of the book message.

The uncross executes the volume V as two sweeps at the uncross price. The
buy sweep starts at the best bid and moves down, and the sell sweep then
starts at the best ask and moves up, each in strict price-time priority
until V is used up. An uncross fill is a fill op against the head order of
its level. The remainder of V is kept in ``buy_total`` of the scan context,
which has QtyW + SlotW + 1 bits, and is loaded again from the winning volume
for the sell sweep. At c8 the fill takes the order's visible quantity when
the upper bits of the remainder are set or its low 32 bits are at least the
visible quantity, so the stage needs one 32-bit compare, and the remainder
is reduced at full width. Each fill reports ``ResAuctionFill`` to the order's
session, sets the last trade price to the uncross price, and refills an
iceberg to the tail of its level in the same op. Uncross fills are issued,
speculated, parked and credited like any other fill. A state op then writes
the continuous state and emits ``ResState``.

4.6 Reorder Buffer and Outputs
------------------------------

A reorder buffer entry holds the input record and up to two results. Results
of the head pass straight through once its stored results have drained. The
head issues a further op only while the pass-through path has at least four
free places, which covers every op it can have in flight (section 11.3).
Retire hands each input record and its results to the journal writer and to
the formatter, each behind its own FIFO, and stalls when either is full.

The order pool takes its slot returns and session-list updates from the same
retire stream (section 4.5.6). A beat with pool tasks holds the pool for at
most 3 cycles, or 4 when it also frees the order of a modify, and the last
slot of a beat is returned at most 12 cycles after the pool takes it.

The formatter turns each result into execution reports for the sessions
involved, each sent on the session's bound port, and into at most one feed
event, which carries its instrument's channel and that channel's sequence
number. Events of orders, fills, cancels and mass cancels take three beats,
so the feed is busy at most three cycles in four at the book's single-op
rate. A channel's events carry only the low half of the timestamp. When an
event has another upper half than the channel's last event, or is the
channel's first since reset, a two-beat time event goes ahead of it in the
same queue entry and takes the sequence number before it. The sequence
number and the upper half of every channel are kept in one 256-row RAM and
advance for events that replay suppresses as well. A refilling iceberg fill
is one execute-and-replenish event. A mass cancel reports once to the
requester with the count of cancelled orders, and the book changes appear on
the feed. Feed backpressure stalls retire. An acknowledged instrument
definition writes its channel into the channel table and sends ``FeedState``
closed on that channel. The table write lands in the cycle of the
definition's own read, so the event takes the channel from the frame.

The formatter adds up the cycles it has waited on each port since that
port's queue last drained below half. When the sum passes the port timeout,
the port is failed. Its reports are discarded and counted, an interrupt is
raised and cancel-on-disconnect runs for its sessions. A slow but live port
is failed in the same way and cannot hold up the engine for longer than the
timeout.

4.7 Journal and Replay
----------------------

The journal is a ring in host memory. It holds 32-byte input records (the
sequenced frame with its effective timestamp, late flag and port) and
16-byte result records, one per op, in global sequence order. Header records
carry the full sequence number and time. The writer issues INCR bursts of up
to 16 beats that never cross 4 KB, all with AXI ID 0, and keeps up to 8
bursts outstanding. It publishes a commit pointer as write responses return and
stalls when the ring is full against the host's read pointer. It keeps each
burst's data until an OKAY response. An error response is retried up to a
programmable limit. After that, the sequencer stops releasing, the data stays
held and an interrupt is raised, and an APB command resumes the retries. A
partial burst is flushed once the writer's input FIFO has been empty for 8
cycles, so a commit never waits for more records.

By default outputs can leave before their journal records are committed,
which gives the latency target. After a reset, outputs past the commit
pointer are then in no journal. The durable-output option makes the
formatter release each result's outputs once the message's input record and
that result's own record are committed. It does not wait for the message's
later records, because a long sweep or mass cancel would otherwise fill the
formatter FIFO, stall retire and keep its own records from the writer.

In replay mode the gateway ports accept nothing. The replay reader fetches
records between two pointers, injects the input records after the sequencer
with their journaled sequence number and timestamp, and compares every
regenerated result record bit for bit with the journaled one. A divergence
stops replay and raises an interrupt. Port and feed outputs are suppressed
after all state updates, so channel sequence numbers still advance. An APB
option leaves the outputs on. Replay also restores the expected session
sequence numbers, the next global sequence number and the tie rank state,
so live operation can continue from the end of the ring.

4.8 Control
-----------

Control decodes APB4, holds the 64-bit counters, the interrupt status,
enable and clear registers, and an admin mailbox whose doorbell queues one
32-byte admin frame into the sequencer's control port. Cancel-on-disconnect
starts on a session-down frame (that session alone), on a port idle timeout
or a failed port (every session bound to the port), or on an APB request.
Control walks the port's session list. For each session with
cancel-on-disconnect enabled it disables the session at ingress and places a
session mass cancel in that session's own port queue, behind the frames
already accepted and stamped with the port's latest timestamp. Every frame
the session sent before the disconnect is thus sequenced ahead of its
cancel.

5 Storage
=========

The large arrays at the default build are listed below. Each sits behind
``crl_ram_1rw`` unless noted. The wrapper maps arrays over 4,096 bits to the
ASAP7 fakeram macros for synthesis.

=====================================  ===========  ===================  ============================
Array                                  Owner        Rows x bits          Accesses
=====================================  ===========  ===================  ============================
Order data                             order pool   65,536 x about 230   read, write per op
Level next links                       order pool   65,536 x 17          up to 4 per op
Level prev links                       order pool   65,536 x 17          up to 3 per op
Session next links, updated at retire  order pool   65,536 x 25          read, write per retired op
Session prev links, updated at retire  order pool   65,536 x 17          read, write per retired op
Linked flag of each slot               order pool   65,536 x 1           read, write per retired op
Free FIFO of returned slots            order pool   65,536 x 17          pop in front, push at retire
Session list heads, updated at retire  order pool   1,024 x 57           read, write per retired op
Book top rows (best bid, best ask)     match        256 x 24             read, write per op
Level entries                          ladder       262,144 x about 157  read, write per op
Occupancy bitmap, one row per side     ladder       512 x 512            read, write per op
Instrument static and dynamic tables   instrument   256 x about 250      front read, book read, write
Session ingress and risk settings      ingress,     1,024 each           one read-modify-write per
                                       risk                              message
Port queues, reorder buffer, port      sequencer,   small                ``crl_ram_1r1w`` or flops
output queues                          journal,
                                       report
=====================================  ===========  ===================  ============================

The order data row holds the in-use flag, generation, instrument, side,
tick, price, visible, hidden and peak quantity, session, self-trade group
and mode, post-only flag and time in force, each as its own field. A next
session link and a session list head also carry the instrument of the order
they name, so the walk of a mass cancel can pass over other instruments. The
linked flag tells the retire steps whether an aggressor that left the book
in one fill was ever on its session list, so its slot goes back without a
list pass.

One array over 4,096 bits is kept in flops: the stored results of the
reorder buffer (``stored_q`` in ``crl_journal_rob``, 9,088 bits at the
default build). In one cycle it can take the complete result of a new entry
from the front and a result of an older entry from the book, while the head
is read, and the single-write register file macros cannot take two writes
per cycle. The full-size synthesis (``make synth``) lists it as the only such
array.

6 Budgets
=========

The throughput targets follow from the 4-cycle op slot. A message that
touches one order (a resting add, a cancel, or an aggressor that fills
exactly one resting order) is one op. Eight or more interleaved instruments
give one message every 4 cycles and one instrument gives one every 16. A
sweep costs 4 cycles per fill and a mass cancel 4 cycles per order. Both are
measured with the counterparties' sessions on ports other than the
aggressor's, because one port carries one 32-byte report every 4 cycles.

The latency target is 48 cycles from release to the first beat of the
aggressor's execution report, for an order that fills one resting order on
idle queues. The allocation is given below with the figures of the built
units where one was counted. It leaves 8 cycles of margin. The book
pipeline figure is counted from the reservation table of section 4.5.1, and
the whole path is measured by ``top_latency``.

=====================================  ======  ========
Section                                Plan    Built
=====================================  ======  ========
Release to front pipeline              1
Front pipeline                         12      12
Window insert and issue                3       4 to 6
Book pipeline to result record         14      11
Reorder buffer to formatter            3
Formatter to first beat on the port    7       5
Total                                  40
=====================================  ======  ========

The formatter figure runs from the retire beat to the first beat on the
port (``report_latency``). The window figure depends on where the message
is inserted in the core's 4-cycle slot, because the dispatcher loads its
offer only in the cycle before a pick cycle, so ``top_latency`` measures
34 to 36 cycles by phase.

At one single-op message every 4 cycles the journal uses 3 of every 4
available beats (one input record and one result record). Every op emits
at most one feed event, and every event of an order, cancel, modify, fill
or mass cancel op takes three beats, so the feed is busy at most 3 of every
4 cycles. Each gateway port carries one report every 4 cycles.

The measured figures are listed below. The top-level figures come from the
small build unless the default build is named, and the unit figures from
the unit test named.

=================================  ==================  ======================  ====================================
Figure                             Target              Measured                Test
=================================  ==================  ======================  ====================================
Single-op messages, 8 instruments  4 cycles            4.00, 4.01 (default)    top_throughput_8inst, also default
Single-op messages, 1 instrument   16 cycles           16.00                   top_throughput_1inst, also default
Aggressor filling one order, 8     4 cycles            4.00                    top_review_p1, also default
instruments
Sweep                              4 cycles per fill   4.00                    top_sweep_rate, also default
Iceberg sweep                      4 cycles per fill   4.00                    top_iceberg_sweep_rate
Sweep of 101 fills (default)       4 cycles per fill   4.00                    book_sweep_window_edge
Release to first report beat       48 cycles           36 cycles               top_latency, also default
Accept to first report beat        none                54, 60 (default)        top_latency, top_latency_default
Session mass cancel                4 cycles per order  4.00                    top_mass_cancel_session_rate, also
                                                                               default
Admin instrument mass cancel       4 cycles per order  4.00                    top_mass_cancel_inst_rate, also
                                                                               default
Session mass cancel, one           4 cycles per order  4.00                    book_mass_session_one_inst
instrument
Session mass cancel, one           4 cycles per order  4.00, 8.00              book_mass_session_gap1, gap3
instrument, 1 or 3 orders of
another instrument between
cancelled ones
Auction scan step                  none                12.00                   top_auction_rate_check
Uncross fill, each side            4 cycles per fill   4.00                    top_auction_rate_check
Sequencer release, 17 inputs       4 cycles            2.83                    seq_release_rate_17
Sequencer release, 33 inputs       4 cycles            2.93                    seq_release_rate_33
Ingress session stage              2 cycles            2.00                    ingress_rate, top_ingress_rate
Dispatcher issue, 8 instruments    4 cycles            4.00                    dispatch_issue_rate_8
Dispatcher issue, 1 instrument     16 cycles           16.00                   dispatch_issue_rate_1
Book core, 1 instrument            none                15.86 cycles            book_interval_1inst
Book core, 8 instruments           4 cycles            4.00                    book_rate_8inst, also default
Journal beats per message          3 beats             3.03                    journal_measure
Formatter, fill reports            4 cycles per fill   4.00                    report_latency
=================================  ==================  ======================  ====================================

Accept latency counts from the accept of the frame's last beat.

At the slow corner a 32-bit add takes about 1.1 ns and a 16 x 16 multiply
about 1.5 ns. A pipeline stage therefore holds one 32-bit add with its
compare and mux. A 32 x 32 multiply takes three stages, a 64-bit timestamp
compare takes two stages or compares narrowed differences, and the
find-first-set takes two stages over 512 bits and three over 2,048.

7 Errors
========

Each error condition has one outcome, listed below. The reason codes are
given in the interface specification.

=============================================  ===========  ==============================================
Condition                                      Detected in  Outcome
=============================================  ===========  ==============================================
Malformed frame, unknown, unbound or           ingress      reject report when the session is known,
disabled session                                            counter
Timestamp backwards or beyond the future       ingress      reject report, previous timestamp kept
bound
Duplicate session sequence number              ingress      dropped and counted
Gap in the session sequence number             ingress      reject report, expected number unchanged
Throttled                                      ingress      reject report, counter
Late frame                                     sequencer    sequenced at the raised timestamp, flagged,
                                                            counted
Bad instrument, off tick, outside the          front        reject result, sequenced and journaled
ladder, lot, limits, notional, permission,
feature removed, order pool empty
Trading state forbids, band, FOK not           book         reject or cancel result
fillable, post-only would cross, minimum
quantity not met
Unknown, stale or foreign order ID, or an      book         reject result, nothing written
order on another instrument
Ring full                                      journal      stall
AXI error response                             journal      retried, then the sequencer stops with the
                                                            data held and an interrupt is raised
Port output stuck past the timeout             report       port failed, reports discarded, interrupt,
                                                            cancel-on-disconnect
Replay divergence                              journal      replay stops, interrupt
=============================================  ===========  ==============================================

8 Reset and Initialization
==========================

There is one reset domain. While ``rst_ni`` is low and during the
initialization walk that follows it, no gateway port accepts a frame, every
``tvalid`` is low, the AXI master starts nothing and the mailbox doorbell is
refused. APB register reads and writes are served from the first cycle after
reset, and a status bit shows the end of the walk.

The walk clears the bitmap rows, the session tables and the instrument valid
bits. It also clears the in-use flag and the generation of every order row,
because the order RAM keeps its contents through reset. Without this, a
cancel that names an order from before the reset could match a slot already
handed to a new order. The walk takes max(2 x NumInstruments, NumSessions,
NumOrders) cycles, which is 65,536 at the default build. Slots are still
handed out from the high-water counter first and from the free FIFO after
that. Messages in flight at reset are lost, and the host restores state by
replay.

9 Build Options
===============

The logic of a removed feature is not generated. A message that asks for it
is rejected in the front pipeline as unsupported, and its registers read as
zero. The lean build passes the same lint, test and elab as the default.

10 Design Decisions
===================

The second design review raised six cases, and a later amendment settled
the named-order checks. They are listed below, and the rules are stated in
their places above.

===  ==========================================================  ==========
No.  Decision                                                    Section
===  ==========================================================  ==========
1    A modify runs every check that can reject it in its first   4.5
     op and unlinks only when all pass.
2    Ingress rejects timestamps beyond the future bound, and     4.1, 4.2
     every merge node passes up the minimum of its children's
     head timestamp or bound.
3    The FOK and minimum-quantity pre-scan adds a level's        4.5
     hidden quantity only after the level has been scanned
     without an own-group order, in the three stopping modes.
4    The uncross evaluates gaps between occupied levels as       4.5
     candidate ranges and breaks the final tie by distance to
     the reference price, lower tick first.
5    Durable output releases each result once the input record   4.7
     and that result's record are committed, and the writer
     flushes partial bursts.
6    The initialization walk clears the in-use flag and          8
     generation of every order row.
7    A named order is compared only when its row is in use on    4.5
     the message's instrument, so a row on another instrument
     gives ``RsnUnknownOrder``.
===  ==========================================================  ==========

11 Protocol Models
==================

11.1 Models
-----------

Two Murphi models check the sequencer protocol and the dispatch, park and
reorder pipeline. ``make model`` runs both with rumur outside CI. Their
sizes and what they leave out are given in the verification plan. The
decisions and findings below are part of this specification.

11.2 Sequencer Model
--------------------

The model has two gateway ports and the control port, a merge tree of one
pair node and a root, abstract timestamps 0 to 3, a skew window and a future
bound of one unit, and one session per port. The following decisions were
made where the plan was open:

* The tie rank rotates over all NumPorts + 1 inputs, including the control
  port. Release order holds for any rank that is a total order over the
  inputs for each timestamp. The rotation serves fairness only, which the
  model does not check.
* The merge tree is taken to settle between two steps of abstract time,
  since its latency is a few cycles. Bounds are computed from the current
  state and the staleness of registered bounds is not modelled.
* A frame with an unrecoverable stamp (such as all ones) is represented by a
  stamp above every time the run reaches.

The model found the following:

* With the plan's original node rule, which passes a bound upward only when
  both children are empty, a settled tree can leave a message that is due
  unreleased. In the counterexample, port 0 queues an order at timestamp 1,
  port 1 sends a heartbeat at timestamp 1 and control queues an admin
  message at timestamp 0. The pair node holds the port 0 head, which waits
  for port 1, and passes no bound, so the admin message waits although port
  1 is past it. Decision 2 fixes this, and the model passes with it.
* Without the future bound, a frame with an unrecoverable stamp is never
  released and its port never drains. The model passes with the bound.
* The mass cancel that control queues for cancel-on-disconnect is stamped
  with the port's latest timestamp, which can lie below the idle bound after
  other ports' messages above it have been released. It must go through the
  same late check as a frame and be raised to the watermark. Otherwise it is
  released out of order.
* The release condition must be strict. When a watermark equal to the head's
  timestamp is accepted, a later frame at that timestamp with a lower rank is
  released after it.

11.3 Dispatch Model
-------------------

The model has two instruments, a window of three entries, a book pipeline of
three slots (12 cycles), a retire FIFO of two records and six messages per
run. One model step is one 4-cycle op slot. The messages are single-op
orders, three-op sweeps, trading state changes, two-op mass cancels, config
barriers, front rejects and new orders that find the order pool empty. The
following decisions were made where the plan was open:

* The scoreboard is released when a message's last op writes, not at retire.
  A trading state change writes the state in its own op.
* Any entry that can issue may take the slot, except that the head always
  wins when it can issue. This covers oldest-first selection and a matching
  core that keeps one message until it finishes or parks.
* The head issues a further op only when its stored results, its ops in
  flight and the new op fit in its two record slots plus the free space of
  the retire path. The pass-through path's limit of four free places in the
  RTL is this rule with a fixed margin for three ops in flight.
* A front reject enters the window complete with one stored result.
* A config barrier holds every younger release until it retires.
* An order that finds no free slot holds every younger release until it is
  the head and is then rejected. The case where a slot has been returned by
  then is an ordinary order at the head and is not modelled separately.

The model found the following:

* Without the head's room check, a head sweep whose results meet a full
  retire FIFO with both record slots taken has nowhere to put its next
  result.
* Without the two-op park rule, a sweep behind the head has nowhere to put
  its third result while the head's records wait on a full retire FIFO. With
  the rule, no deadlock remains, including with barriers, config barriers
  and orders waiting for a slot in the front.
* A barrier that may issue before it is the head overtakes older messages.
  When younger messages are not held behind an unfinished barrier, a younger
  message issues first and the barrier reaches the head with ops in the
  pipeline.
* When a barrier is the head, the book pipeline is always empty, because
  every older message has retired and every younger one is held. The
  pipeline-idle condition is kept in the RTL as a guard, but the model shows
  it adds nothing.
* The scoreboard alone keeps one instrument's messages in order, because
  selection of the oldest candidate already covers older waiting messages.
  Without the scoreboard, or when it is released at the issue of the last op
  instead of its write, a message issued right behind a halt on its
  instrument reads the state before the halt.
* Writing the trading state at release instead of in the op makes an older
  message still in flight see the new state.
