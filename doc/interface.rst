=============================
Corella-ME Interface
=============================

1 Overview
==========

Corella-ME takes 32-byte order frames on its gateway ports, sequences them,
matches them and returns 32-byte execution reports on the same ports. Book
changes leave as order-by-order feed events of at most 32 bytes, and every sequenced
input and every op result is written to a journal ring in host memory.
Control and counters are on APB4. All interfaces are synchronous to
``clk_i``. Every multi-byte field is little-endian, and bit 0 of a 32-byte
frame is bit 0 of its first byte.

Field names in this document are those of ``crl_pkg``. Enumerated values
are given in hexadecimal.

2 Ports
=======

The top-level ports of ``crl_engine`` are listed below. The bus signals are
carried in request and response structs that are type parameters of the top
level, with the ``crl_pkg`` structs as defaults.

====================  =========  ========================  ======================================
Port                  Direction  Type                      Function
====================  =========  ========================  ======================================
``clk_i``             in         logic                     clock, 533 MHz
``rst_ni``            in         logic                     active-low reset, asynchronous assert,
                                                           synchronous release
``time_i``            in         logic [63:0]              time in ns, non-decreasing
``gw_rx_req_i[p]``    in         ``crl_axis_req_t``        gateway frames of port p
``gw_rx_rsp_o[p]``    out        ``crl_axis_rsp_t``        ``tready`` of port p
``gw_tx_req_o[p]``    out        ``crl_axis_req_t``        reports to port p
``gw_tx_rsp_i[p]``    in         ``crl_axis_rsp_t``        ``tready`` of port p's reports
``feed_req_o``        out        ``crl_axis_req_t``        feed events
``feed_rsp_i``        in         ``crl_axis_rsp_t``        feed ``tready``
``axi_req_o``         out        ``crl_axi_req_t``         journal AXI4 master requests
``axi_rsp_i``         in         ``crl_axi_rsp_t``         journal AXI4 master responses
``apb_req_i``         in         ``crl_apb_req_t``         APB4 slave requests
``apb_rsp_o``         out        ``crl_apb_rsp_t``         APB4 slave responses
``irq_o``             out        logic                     level interrupt
====================  =========  ========================  ======================================

The gateway arrays have NumPorts elements.

3 Bus Rules
===========

3.1 AXI4-Stream
---------------

Every gateway frame and report is 32 bytes in four 64-bit beats. A feed
event has two, three or four beats (section 7.2). Beat k carries bits
[64k+63:64k]. ``tkeep`` is all ones and ``tlast`` is high on the last beat
only. A source holds ``tvalid`` and the beat until ``tready`` is high. On
the feed, ``tdest`` carries the instrument's feed channel. On gateway
reports ``tdest`` is zero.

A received frame with ``tlast`` before its fourth beat is discarded up to
and including that beat. A frame without ``tlast`` on its fourth beat is
discarded through the next ``tlast``. Both are rejected as malformed, and
the missing beats of a short frame read as zero for the report. ``tkeep``
of a received beat is not checked.

A port's ``tready`` is low while ``rst_ni`` is low, during the
initialization walk, while the port's queue is full, while the port's queue
keeps its last place for a waiting disconnect (section 6.1) and in replay
mode.

3.2 AXI4 Master
---------------

The journal master writes only INCR bursts (``AxiBurstIncr``) of 16-byte
beats with all byte strobes set. A burst has at most 16 beats and never
crosses a 4 KB boundary. It is closed at the page end or after 8 cycles
without a new 16-byte unit. Up to 8 bursts can be outstanding. Every write
uses ID 0, so responses return in order, and write data can be offered
before its address handshake. Writes use size 4 (16 bytes), cache 0011 and
prot 000. ``b_ready`` is high from the end of the initialization walk. The
data of a burst is kept until its OKAY response, and error handling is
given in section 7.3. Reads are issued only in replay mode, as INCR bursts
of up to 8 beats within a page and within the replay range, and ``r_ready``
is high while replay is running. IDs are 4 bits wide and addresses 64 bits.

3.3 APB4 Slave
--------------

Addresses are 16-bit byte addresses of 32-bit registers. Every access
completes without wait states (``pready`` high in the access phase), except
that ``pready`` is low while ``rst_ni`` is low and rises at the first clock
edge after reset. ``pstrb`` is honoured on every writable register and
``pprot`` is ignored. ``pslverr`` is set for the accesses listed below,
which then have no effect:

* an access to an unmapped address,
* a write to a read-only register,
* a write of 1 to the doorbell bit of ``RegMailboxCtrl`` while the mailbox
  is full, during the initialization walk, or while the type byte of the
  mailbox frame (bits 7:0 of ``RegMailboxData`` word 0) is 80 or above,
* a ``RegCodRequest`` write while an earlier request is pending (section
  8.1) or during the initialization walk.

Read data and the address check are taken at the clock edge that ends the
setup phase, so a read returns the register as it was at that edge. A write
takes effect at the edge that ends its access phase, and a read whose setup
phase follows it sees the new value.

4 Frames
========

4.1 Header
----------

Every frame begins with the 64-bit header and the 64-bit timestamp listed
below.

==========  ===============  =================================================
Bits        Field            Content
==========  ===============  =================================================
7:0         ``msg_type``     message type (section 4.2)
15:8        ``flags``        zero from a gateway, sequencer flags in the
                             journal (section 7.3)
31:16       ``session``      session number
63:32       ``session_seq``  session sequence number, starting at 1
127:64      ``timestamp``    gateway timestamp in ns
255:128     ``body``         message body (sections 4.3 and 5)
==========  ===============  =================================================

4.2 Message Types
-----------------

The message types are listed below. Admin types are accepted only from the
APB mailbox and are malformed on a gateway port.

==========================  =====  ========  ==========================================
Type                        Value  Source    Body
==========================  =====  ========  ==========================================
``MsgNewOrder``             01     gateway   new order
``MsgCancel``               02     gateway   cancel
``MsgModify``               03     gateway   modify
``MsgMassCancel``           04     gateway   mass cancel
``MsgHeartbeat``            05     gateway   none, all zero
``MsgSessionDown``          06     gateway   none, all zero, also sequenced by ingress
``MsgInstDefine``           10     admin     instrument definition
``MsgTradingState``         11     admin     trading state
``MsgSessionDefine``        12     admin     session definition
``MsgRefPrice``             13     admin     reference price
``MsgIndicative``           14     admin     mass cancel layout (instrument only)
``MsgGlobal``               15     admin     global settings
``MsgAdminMassCancel``      16     admin     mass cancel layout (instrument only)
==========================  =====  ========  ==========================================

Every reserved field must be zero, or the frame is malformed. The body of a
heartbeat or session-down frame must be all zero.

4.3 New Order
-------------

The new-order body is laid out as follows.

==========  ===============  ====================================================
Bits        Field            Content
==========  ===============  ====================================================
143:128     ``instrument``   instrument number
144         ``side``         0 buy, 1 sell
147:145     ``ord_type``     0 limit, 1 market, 2 iceberg, 3 minimum quantity
149:148     ``tif``          0 day, 1 IOC, 2 FOK
150         ``post_only``    1 for post-only
153:151     ``stp_mode``     0 none, 1 cancel resting, 2 cancel aggressor,
                             3 cancel both, 4 decrement
159:154     reserved
191:160     ``price``        signed price in price units, unused for market
223:192     ``quantity``     quantity in units
255:224     ``aux_qty``      iceberg display size or minimum quantity, zero for
                             other order types
==========  ===============  ====================================================

A market order with day time in force is treated as IOC. Post-only is
invalid with a market order or with IOC or FOK time in force.

4.4 Cancel and Modify
---------------------

The cancel body is laid out as follows.

==========  ===============  ================================
Bits        Field            Content
==========  ===============  ================================
143:128     ``instrument``   instrument of the order
159:144     reserved
191:160     ``order_id``     exchange order ID
255:192     reserved
==========  ===============  ================================

The modify body is laid out as follows.

==========  ===============  ================================
Bits        Field            Content
==========  ===============  ================================
143:128     ``instrument``   instrument of the order
159:144     reserved
191:160     ``order_id``     exchange order ID
223:192     ``price``        new price
255:224     ``quantity``     new open quantity
==========  ===============  ================================

The new quantity replaces the order's open quantity (visible plus hidden),
not its original quantity, so quantity that has already filled is not
counted in it.

The exchange order ID holds the slot in bits [16:0] and a generation count
in bits [31:17]. When NumOrders exceeds 131,072 the slot takes bits [17:0]
and the generation bits [31:18]. A slot handed out for the first time has
generation 0, and every reuse increments it.

4.5 Mass Cancel
---------------

The mass-cancel body is laid out as follows. ``MsgIndicative`` and
``MsgAdminMassCancel`` use the same layout.

==========  ===============  ===============================================
Bits        Field            Content
==========  ===============  ===============================================
143:128     ``instrument``   instrument, or ``AllInstruments`` (FFFF) for
                             every instrument of the session
255:144     reserved
==========  ===============  ===============================================

A gateway mass cancel with ``AllInstruments`` cancels every order of the
session. Otherwise it cancels the session's orders on one instrument. An
admin mass cancel cancels every order on the instrument. A mass cancel with
``session_seq`` 0 was generated by cancel-on-disconnect.

4.6 Heartbeat and Session-Down
------------------------------

A heartbeat advances its port's watermark and is never sequenced. Its
session field and session sequence number are not checked (section 6.1). A
session-down frame names the session that has disconnected, which must be
bound to the port. Its sequence number is not checked. Ingress turns every
disconnect into a sequenced message of the session (section 6.1). A
sequenced ``MsgSessionDown`` has ``session_seq`` 0 and an all-zero body, and
it completes in the front pipeline with ``ResAdminAck`` and no report.

5 Admin Messages
================

Admin frames are written into the APB mailbox and queued by the doorbell.
They are stamped with ``time_i`` when they enter the sequencer's control
port.

The instrument definition body is laid out as follows.

==========  ================  ==================================================
Bits        Field             Content
==========  ================  ==================================================
143:128     ``instrument``    instrument number
151:144     ``channel``       feed channel
152         ``enable``        1 defines the instrument, 0 removes it
159:153     reserved
191:160     ``base_price``    price of tick 0 of the ladder
207:192     ``tick_size``     tick size in price units, nonzero
223:208     ``lot_size``      lot size in units, nonzero
239:224     ``band_ticks``    price band half width in ticks, 0 for no band,
                              ignored when bands are removed from the build
255:240     ``max_lots``      largest order quantity in lots
==========  ================  ==================================================

The trading state body is laid out as follows.

==========  ================  ==================================================
Bits        Field             Content
==========  ================  ==================================================
143:128     ``instrument``    instrument number
146:144     ``state``         0 closed, 1 pre-open, 2 call, 3 continuous,
                              4 halted
255:147     reserved
==========  ================  ==================================================

The session definition body is laid out as follows.

==========  =========================  ===========================================
Bits        Field                      Content
==========  =========================  ===========================================
143:128     ``session``                session number
149:144     ``port``                   port the session is bound to
150         ``enable``                 1 enables the session
151         ``cancel_on_disconnect``   1 cancels the session's orders on
                                       disconnect
159:152     ``permissions``            bit 0 trade, bit 1 market orders,
                                       bit 2 icebergs, bit 3 FOK
175:160     ``stp_group``              self-trade group, 0 for none
191:176     ``throttle_burst``         token bucket size
207:192     ``throttle_rate``          tokens per 1,024 ns, 0 for no throttle
255:208     ``notional_limit``         largest price times quantity of one order
==========  =========================  ===========================================

A session definition resets the expected session sequence number to 1 and
fills the token bucket. The bucket is refilled when the session is served,
with tokens = min(burst, tokens + rate x ((time_i - last) >> 10)), where last
advances by whole periods of 1,024 ns only.

The reference price body is laid out as follows.

==========  ================  ==================================================
Bits        Field             Content
==========  ================  ==================================================
143:128     ``instrument``    instrument number
159:144     reserved
191:160     ``price``         reference price, rejected off the ladder with
                              ``RsnOutsideLadder`` and off a tick with
                              ``RsnOffTick`` (checks 6 to 8 of section 6.3)
255:192     reserved
==========  ================  ==================================================

The global settings body holds ``accept_orders`` in bit 128 and is reserved
above. When ``accept_orders`` is 0, new orders are rejected with
``RsnMarketClosed``. It is 1 after reset.

Instrument, session and global definitions are config barriers. They
complete with an admin acknowledgement and take effect at their sequence
point. Trading state changes, reference prices, indicative requests and
admin mass cancels are instrument messages. A reference price completes
with ``ResAdminAck``, which carries the price in its record.

6 Processing Rules
==================

6.1 Ingress Checks
------------------

Ingress checks each gateway frame in the order listed below. The first
failure decides the outcome.

===  ================================================  ==========================  ==============
No.  Check                                             Reason                      Report
===  ================================================  ==========================  ==============
1    Gateway type, zero flags and reserved fields,     ``RsnMalformed``            yes
     ``tlast`` on beat 4
2    Session below NumSessions                         ``RsnUnknownSession``       no, counted
3    Timestamp not below the port's previous accepted  ``RsnTimeBackwards``        yes
     timestamp
4    Timestamp not more than ``RegFutureBound`` above  ``RsnFutureTimestamp``      yes
     ``time_i``
5    Session defined and enabled                       ``RsnSessionDisabled``      yes
6    Session bound to this port                        ``RsnWrongPort``            yes
7    Session sequence number equal to the expected     duplicate: dropped          no, counted
     one                                               gap: ``RsnSeqGap``          yes
8    Token available                                   ``RsnThrottled``            yes
===  ================================================  ==========================  ==============

A heartbeat goes through checks 1, 3 and 4 only. Every accepted frame,
heartbeats included, sets the port's previous timestamp to its own. A
rejected or dropped frame changes neither the previous timestamp nor the
expected sequence number. An accepted message advances the expected number
by one. An ingress reject is an ``RptRejected`` report to the frame's port
with the frame's session, sequence number and timestamp and a zero body. It
is neither sequenced nor journaled. A malformed frame, and a heartbeat
rejected by check 3 or 4, is reported only when its session field is below
NumSessions. A throttled frame increments both the ``ingress_reject`` and
the ``ingress_throttled`` counters.

Check 4 compares with ``time_i`` as it was two cycles earlier, so a frame
within about 4 ns of the bound can be taken either way. The token bucket's
refill time starts when ingress applies the session definition, rounded
down to a multiple of 1,024 ns.

Ingress applies a session definition in the cycle its retire beat is first
offered, which is no later than the cycle its journal record is loaded, so
a frame that reaches ingress after the record is committed to the ring
meets the new definition. A frame checked earlier can meet the previous
one.

A session-down frame disables the session, so its later frames are rejected
with ``RsnSessionDisabled``. It also places one sequenced message of the
session in the port queue, behind every frame the session sent before. The
message is a mass cancel for all the session's instruments when the session
has cancel-on-disconnect enabled, and a ``MsgSessionDown`` otherwise. Both
carry ``session_seq`` 0 and the session-down frame's timestamp. Every
disconnect is therefore in the journal, and replay disables the same
sessions.

Cancel-on-disconnect runs for one session on a ``RegCodRequest`` write, and
for every session bound to a port when the port is failed (section 7.1) or
when ``RegIdleBound`` is nonzero and the port, having received a frame or
heartbeat, then receives nothing for that many ns. Each session that is
still enabled is disabled and gets the same sequenced message as for a
session-down frame, stamped with its port's latest accepted timestamp. A
heartbeat that passes checks 1, 3 and 4 is accepted and counts here, so the
stamp can be that of a heartbeat received after the port's last sequenced
frame. A session that is already disabled gets nothing.

Control sends each disconnect to ingress with the session's port, which
is the walked port or, for a ``RegCodRequest`` write, the port of the
session's latest definition. A request for a session that no list holds
is dropped, because its definition disabled it. The frames that the port
has received when the message reaches ingress, at most two, go ahead of it,
and the message is then placed when the queue has room. While it waits
after those frames, ingress takes a frame or heartbeat from that port only
if room for the message is left after it, so a full queue keeps the room
that its next release gives it. The other ports are not held.

The sessions of a failed or idle port are taken in the order of the port's
cancel-on-disconnect list (section 8.1), at most 6 cycles apart, and a
session that is already disabled takes its turn as well. A walk starts when
the idle bound runs out, when the port is failed, or when a
``RegCodRequest`` write completes. The session at position n of the list,
counted from 0, is placed at most F + 6n cycles after the start while its
port's queue has room. F is 24 for a request or a failed port. For an idle
port F is 21 plus the greater of NumPorts and 3, because the idle check
visits one port per cycle. When the queue is full, the session is placed at
most 30 cycles after the queue's third release that follows the placement of
the session before it (or the start, for n = 0), if that is later. A full
queue gains room when it releases a message under the rule of section 6.2,
so a walk of a port whose queue is full, or is filled by the walk's own
messages, is paced by that port's releases. These depend on ``RegSkew``, on
the timestamps queued on the other ports and on the MaxInFlight limit.
Session definitions retired during the walk are applied first and add their
own cycles.

A definition of the session that retires while its disconnect waits drops
the disconnect, so a session that logs on again is not cancelled after its
new definition. A disconnect placed before the definition retires keeps its
place, which can follow the definition in the sequence, because a
definition retires some time after it is sequenced. If the session table
holds another port for the session than the one sent with the disconnect,
because a definition has moved the session since, the session is left as it
is and gets no message.

6.2 Sequencing
--------------

Each port has a queue of eight entries. The watermark of a port is the
greater of its latest queued message or heartbeat timestamp and ``time_i``
minus ``RegSkew``. The control port (index NumPorts) has watermark
``time_i``. An entry below its port's watermark when it enters the queue is
late. Its timestamp is raised to the watermark, its late flag is set and the
late counter is incremented. Reports, feed events and the journal carry this
effective timestamp.

The smallest queue head by effective timestamp and rank is released once
every port with an empty queue has a watermark strictly above its
timestamp. For a timestamp t, the base port is t[5:0] reduced into
[0, NumPorts] by repeated subtraction of NumPorts + 1, and the rank of input
p is (p - base) modulo NumPorts + 1. The lower rank is released first.

The late check compares an entry with ``time_i`` minus ``RegSkew`` as it
was 4 or 5 cycles before the sequencer takes the entry from ingress, which
on idle queues is 8 or 9 cycles after the frame's last beat is accepted. A
frame a few ns below the current ``time_i`` minus ``RegSkew`` is therefore
not late. The watermarks reach the release decision a few cycles late, and
the control port's watermark trails ``time_i`` by 3 cycles. The bound from
``time_i`` minus ``RegSkew`` never decreases, so a larger skew written at
run time takes effect gradually. In replay mode nothing is released from
the ports, so admin frames on the control port wait until replay ends.

Each release takes the next global sequence number, which is 1 for the first
message after reset. At most MaxInFlight messages are between release and
retire.

6.3 Front Checks
----------------

The front pipeline checks a new order in the order listed below. The first
failure rejects the order with the reason given.

===  ====================================================================  ========================
No.  Check                                                                 Reason
===  ====================================================================  ========================
1    Instrument below NumInstruments and defined                           ``RsnBadInstrument``
2    ``accept_orders`` set                                                 ``RsnMarketClosed``
3    Permission to trade, and for market orders, icebergs and FOK          ``RsnPermission``
4    Valid order type, time in force, self-trade mode, post-only           ``RsnBadField``
     combination, quantity above 0, 0 < ``aux_qty`` <= quantity for
     icebergs and minimum quantity
5    Feature present in the build (iceberg, self-trade prevention)         ``RsnUnsupported``
6    Price not below ``base_price``                                        ``RsnOutsideLadder``
7    Price minus ``base_price`` an exact multiple of the tick size         ``RsnOffTick``
8    Tick index below NumTicks                                             ``RsnOutsideLadder``
9    Quantity an exact multiple of the lot size                            ``RsnLotSize``
10   Quantity in lots not above ``max_lots``                               ``RsnQtyLimit``
11   ``aux_qty`` an exact multiple of the lot size, for icebergs and       ``RsnLotSize``
     minimum quantity
12   Absolute price times quantity not above the notional limit            ``RsnNotional``
13   Order slot available (below)                                          ``RsnPoolEmpty``
===  ====================================================================  ========================

Checks 2, 3 and 12 apply to new orders only. Market orders carry no price
and skip checks 6 to 8 and 12. A cancel is checked for its instrument
(check 1) only. A modify is checked for its instrument, then for a new
quantity above 0 (``RsnBadField``), then for its new price (checks 6 to 8)
and lots (checks 9 and 10).

A new order that passes takes an order slot. When none is free, it waits
until it is the oldest message in flight and then 16 cycles more. If there
is still none, it is rejected with ``RsnPoolEmpty``.

Admin messages are checked as follows. A trading state change, a
reference price, an indicative request and an admin mass cancel for an
instrument at or above NumInstruments or not defined are rejected with
``RsnBadInstrument`` before any other check. A trading state change to call
is unsupported without the auction feature, as is an indicative request. An
instrument definition for an instrument at or above NumInstruments is
rejected with ``RsnBadInstrument``, and one that is enabled with a zero tick
or lot size with ``RsnBadField``. A trading state above 4 and a session
definition for a session at or above NumSessions are rejected with
``RsnBadField``. An admin mass cancel for ``AllInstruments`` is rejected
with ``RsnBadInstrument``. An admin frame whose type is below 80 and is
either not listed in section 4.2 or ``MsgHeartbeat`` is rejected with
``RsnMalformed``. A frame whose type is 80 or above is refused at the
doorbell (section 3.3), so it is neither sequenced nor journaled.

An instrument definition, with the enable bit set or clear, waits in the
front until it is the oldest message in flight, and is then rejected with
``RsnBookNotEmpty`` when any order of that instrument holds an order slot.
This check comes after the checks above. Because every older message has
retired by then, the orders that hold slots are exactly the resting orders
of the book in every trading state. A definition that passes replaces the
previous one of a defined instrument and returns it to closed with no
reference price and no last price. A removal (enable bit clear) that passes
leaves the instrument undefined. No uncross runs for a definition, because
the book is empty. Every definition that passes sends ``FeedState`` with
the state closed on the channel that the definition names, so a feed
consumer sees the return to closed. A rejected definition, like every admin
result, is seen by the host in the journal.

A reject from the front carries the target order ID (0 for a new order),
the instrument and the requester's session, with price and quantity 0. A
band width above 2047 ticks acts as 2047. The band and the self-trade group
are taken for new orders and modifies only.

6.4 Trading States
------------------

The table below gives what each trading state allows. A message that the
state forbids is rejected with ``RsnStateForbids``.

==============  =================================  ========  ==================  ===========
State           New order                          Cancel    Modify              Mass cancel
==============  =================================  ========  ==================  ===========
Closed          rejected                           allowed   rejected            allowed
Pre-open        rests without matching, a price    allowed   allowed, no match,  allowed
                that would cross, IOC, FOK and               a price that would
                market rejected                              cross rejected
Call            rests without matching, the book   allowed   allowed, no match   allowed
                may cross, IOC, FOK and market
                rejected
Continuous      matches                            allowed   allowed             allowed
Halted          rejected                           allowed   rejected            allowed
==============  =================================  ========  ==================  ===========

A book may cross only in call. In pre-open, a new order or a modify whose
price reaches the best opposite price is rejected with ``RsnStateForbids``,
and a modify rejected this way leaves the order as it was. With the auction
feature present, every change from call to another state runs the uncross
first. The auction steps and fills are followed by the state change, so the
book no longer crosses once the instrument has left call.

6.5 Book Rules
--------------

A new order in the continuous state is processed as follows:

1. With a nonzero band and a valid reference price, a limit price outside
   the reference price plus or minus the band is rejected with
   ``RsnPriceBand``. The reference price is taken at the order's first op.
   Bands are not applied in call or pre-open.
   A market order is limited to the band edge, or to the ladder end with no
   band.
2. A post-only order that would cross is rejected with ``RsnPostOnlyCross``.
3. An FOK or minimum-quantity order counts the quantity it can reach, in
   priority order up to its limit, against the quantity it needs, which is
   its whole quantity with FOK time in force and ``aux_qty`` otherwise. If
   it is short, it is rejected with ``RsnFokUnfilled`` with FOK time in
   force, a minimum-quantity order included, and with ``RsnMinQtyUnmet``
   otherwise.
4. The order fills against the head of the best opposite level while that
   level crosses its limit. A fill is for the smaller of the remaining and
   the resting visible quantity, at the resting order's price.
5. A day limit remainder rests at the tail of its level. An IOC remainder is
   cancelled with ``RsnIocRemainder``. A market remainder is cancelled with
   ``RsnBandRemainder`` when opposite quantity is left beyond the band edge
   that stopped it, and with ``RsnMarketRemainder`` otherwise, as is a
   market order that finds the opposite side empty.

A resting iceberg whose visible quantity is used up and which has hidden
quantity left refills the smaller of its display size and its hidden
quantity and moves to the tail of its level.

When the head resting order is in the aggressor's self-trade group (both
nonzero and equal), the aggressor's mode decides the outcome, as listed
below.

======================  ==========================================================
Mode                    Outcome
======================  ==========================================================
none                    the orders trade
cancel resting          the resting order is cancelled and matching continues
cancel aggressor        the aggressor's remainder is cancelled
cancel both             the resting order is cancelled, then the aggressor's
                        remainder
decrement               both are reduced in one op, a resting order that reaches
                        zero is cancelled, and matching continues while the
                        aggressor has quantity
======================  ==========================================================

Every cancel in the table carries ``RsnSelfTrade``. A self-trade cancel or
reduction is not a trade and leaves the instrument's last trade price alone.

A decrement reduces both orders by the smaller of the aggressor's remaining
quantity and the resting order's visible plus hidden quantity. The resting
order loses hidden quantity first, so its visible quantity and its place in
the queue stay until the hidden part is gone, and a decrement never refills
an iceberg. A decrement is one result record that reports the reduced
quantity to both sessions. It is ``ResReduce`` when the resting order
survives and ``ResCancel`` when it is used up, with reason ``RsnSelfTrade``
and ``stp_contra`` set. ``order_id``, ``order_session`` and ``leaves``
belong to the resting order, ``contra_id``, ``contra_session`` and
``contra_leaves`` to the aggressor, and ``quantity`` is the reduction. When
a reduction uses up the aggressor (``contra_leaves`` 0), no separate cancel
of the aggressor follows. The reports of section 7.1 then add up, for every
order, to its original quantity.

The FOK and minimum-quantity count follows the same mode. In cancel-resting
mode, own-group orders are skipped and all other visible and hidden quantity
is counted. In the other three modes, counting stops at the first own-group
order. Ahead of it in its level only visible quantity is counted, and a
level's hidden quantity is counted only when the whole level holds no
own-group order.

A cancel or modify is checked against the order it names before any
write. The named order must meet every condition below, or the message is
rejected with ``RsnUnknownOrder``:

* the slot is below NumOrders,
* the row is in use on the message's instrument,
* the generation equals the row's,
* the session equals the row's.

The same rule applies to each order that a session mass cancel reaches in
its walk. A row on another instrument can change under ops that run
unordered with the message, so no check may tell the failures apart. The
reject record therefore carries nothing read from the row. Its
``order_id`` is the ID named in the request, or in a walk the slot reached
with the generation bits zero, and its price, quantity and leaves are zero.

A modify at the same price whose new quantity is not above the order's open
quantity reduces the order in place and keeps its priority. The reduction
takes an iceberg's hidden quantity first, so the visible quantity changes
only when the new quantity is below it. A modify that changes the price or
increases the quantity is checked for trading state, band and post-only
against the current book first. If a check fails, the modify is rejected and
the order stays as it was. Otherwise the order is removed and entered again
at the new price with the new quantity, keeping its ID, and it can trade.
The order keeps its self-trade mode and group, post-only flag, time in
force and iceberg display size, so self-trade prevention applies to the
new-order sequence of a modify as to any new order.

A mass cancel removes one order per op and ends with a count of the
cancelled orders. Orders cancelled by it carry ``RsnMassCancel``, or
``RsnDisconnect`` for one generated by cancel-on-disconnect. A session mass
cancel, for one instrument or for all, takes the session's orders in the
order in which they first rested, and a modify keeps an order's place in it.
An admin mass cancel takes the instrument's buy orders and then its sell
orders, tick by tick upward and each level in queue order. A session mass
cancel marks every instrument whose book it changed for the next indicative
message, as any other book change does.

The FOK and minimum-quantity count is journaled as ``ResStep`` results.
There is one per level, or one per order when self-trade prevention
applies, and the quantity of each is the count so far.

At a tick t, B is the buy quantity (visible plus hidden) at t and above and
S the sell quantity at t and below. The executed volume at t is the smaller
of B and S, and the imbalance is the absolute difference of B and S. The
uncross price has the greatest executed volume, then the least imbalance,
then the smallest distance to the reference price, and the lower tick on
equal distance. Every occupied level in the crossed range and every tick in
a gap between adjacent occupied levels is a candidate. A gap, over which B
and S do not change, stands for its tick nearest the reference price.
Without a valid reference price the distance is taken from tick 0, so a gap
stands for its lowest tick, and of the candidates with equal volume and
imbalance the lowest tick wins. Auction fills are at the uncross price.

The scan is a sequence of ``ResStep`` results, one per op, each op
reading at most four level entries. An uncross ends its scan with one
``ResUncross`` record that gives the uncross price and the volume V. It then
executes V as two sweeps at the uncross price, first down the buy side from
the best bid and then up the sell side from the best ask, each in strict
price-time priority until V is used up. Every fill is one ``ResAuctionFill``
record for one resting order, with that order's ID, session and side, the
fill quantity, its leaves after the fill and its visible quantity after the
fill. An iceberg whose visible quantity is used up and which has hidden
quantity left is refilled to the tail of its level in the same op, exactly
as in a continuous fill (``refill`` set), so no order rests with zero
visible quantity. The message ends with ``ResState``. When the book does
not cross, the ``ResUncross`` record is still sent, with price, volume and
imbalance zero, and no fill follows it.

For ``ResIndicative`` and ``ResUncross`` the volume is 64 bits wide, because
the quantity on one side of the crossed range can pass 2^32. Its bits
[31:0] are in ``quantity`` and its bits [63:32] in ``order_id``. The
imbalance is carried in ``leaves`` (bits [31:0]) and ``contra_leaves``
(bits [63:32]) of the internal result and is not journaled.

An indicative message in call ends with ``ResIndicative``: the uncross
price, the volume in ``quantity`` and the imbalance in ``leaves``, all zero
when the book does not cross. Outside call it ends with ``ResNone``.

7 Outputs
=========

7.1 Reports
-----------

Reports are 32-byte frames laid out as follows.

==========  =================  =====================================================
Bits        Field              Content
==========  =================  =====================================================
7:0         ``report_type``    report type
15:8        ``reason``         reason code, or liquidity flag of a fill
31:16       ``session``        session the report is for
63:32       ``session_seq``    sequence number of the request, or 0 (below)
127:64      ``timestamp``      effective timestamp of the message
159:128     ``order_id``       exchange order ID, or 0
191:160     ``price``          price
223:192     ``quantity``       quantity of this event
255:224     ``leaves``         quantity still open
==========  =================  =====================================================

The report types and the results that produce them are listed below.

====================  =====  ============================================================
Report                Value  Sent for
====================  =====  ============================================================
``RptAccepted``       81     a new order that rests, quantity 0
``RptFill``           82     a fill, one report to each side, reason ``LiqAggressor`` (02),
                             ``LiqPassive`` (01) or ``LiqAuction`` (03)
``RptCancelled``      83     a cancelled order, quantity cancelled, leaves 0, with reason,
                             or the aggressor's side of a self-trade decrement
``RptModified``       84     a modify that reduced in place (quantity = reduction) or
                             rested at its new price (quantity 0)
``RptRejected``       85     a rejected gateway message, with reason, price, quantity and
                             leaves 0, and as order ID the ID that a cancel or modify
                             names, the ID given to a new order that the book rejects
                             (trading state, band, post-only, FOK, minimum quantity), the
                             slot that a mass cancel walk reached (section 6.5), or 0
                             otherwise, as for a new order that the front rejects
``RptMassDone``       86     the end of a mass cancel, quantity = orders cancelled
====================  =====  ============================================================

A report carries the request's ``session_seq`` only when it goes to the
session of the input record and the message did not come from the control
port. Every other report carries 0. In a fill, the aggressor's report
carries it and the resting order's report carries 0. When both reports of
a fill go to one port, the aggressor's is sent first. Rejects and mass-done
reports are not sent for messages from the control port, and a mass cancel
with ``session_seq`` 0 (from cancel-on-disconnect) sends no mass-done
report.

An auction fill gives one ``RptFill`` with ``LiqAuction`` to the session
of the resting order it names, at the uncross price, with ``session_seq``
0.

A self-trade decrement record (``stp_contra`` set, section 6.5) gives two
reports, in this order. The resting order's session gets the report of any
``ResReduce`` or ``ResCancel``. The aggressor's session then gets an
``RptCancelled`` with reason ``RsnSelfTrade``, the request's
``session_seq``, the aggressor's order ID, the reduction as ``quantity``,
the aggressor's remaining quantity as ``leaves`` and the record's price. The
feed carries only the resting order's change.

Every report goes to the port the session is bound to. A session is bound
when its definition is retired with ``ResAdminAck``, its enable bit is set
and its port is below NumPorts. A disconnect leaves the session bound, so
the reports of its disconnect cancels and of later fills of its resting
orders still go to its port. A report for an unbound session is
discarded without being counted. A report for a failed port is discarded
and counted in ``report_drop``, ingress rejects included. Reports
suppressed in replay mode are not counted.

The formatter adds up the cycles in which a port's report queue is at least
half full and the port does not take a beat, and clears the sum when the
queue drains below half. When the sum exceeds ``RegPortTimeout``, the port
is failed. Its bit in ``RegPortFailed`` and the ``port_failed`` interrupt
status are set, and cancel-on-disconnect runs for every session bound to
it. The report already on the wire is finished, and every later report for
the port is discarded and counted until 1 is written to its bit, which
returns the port to service.

7.2 Feed Events
---------------

A feed event is two, three or four 64-bit beats. The events that orders,
cancels, modifies, fills and mass cancels produce take three beats (24
bytes), so the feed is busy at most three cycles in four at the book's
single-op rate. Beat 0 is common to every event, and beat 1 starts with the
low half of the message's effective timestamp, as follows.

==========  =================  =====================================================
Bits        Field              Content
==========  =================  =====================================================
7:0         ``event_type``     event type
15:8        ``flags``          bit 8 side of the order (1 sell), bit 9 set on an
                               execute when the aggressor sold, bit 10 set on an
                               execute in an uncross, other bits zero
31:16       ``instrument``     instrument
63:32       ``channel_seq``    sequence number on the instrument's channel
95:64       ``time_offset``    effective timestamp bits [31:0] in ns, or the
                               upper half on ``FeedTime``
127:96      ``order_id``       order ID, or the field named in the next table
==========  =================  =====================================================

The event types, their lengths and the remaining fields are listed below.
Bits [127:96] of an event without an order hold the value in the column
"Bits 127:96".

=========================  =====  =====  ===============  ============================  ==============================
Event                      Value  Beats  Bits 127:96      Bits 159:128                  Bits 191:160
=========================  =====  =====  ===============  ============================  ==============================
``FeedAdd``                01     3      order ID         price                         visible quantity
``FeedExecute``            02     3      order ID         fill quantity                 visible quantity after the fill
``FeedExecReplenish``      03     3      order ID         fill quantity                 new visible quantity, the order
                                                                                        moves to the tail
``FeedDelete``             04     3      order ID         visible quantity removed      0
``FeedReduce``             05     3      order ID         reduction, hidden included    new visible quantity
``FeedState``              06     2      new state        --                            --
``FeedIndicative``         07     4      price            volume bits [31:0]            volume bits [63:32]
``FeedUncross``            08     3      uncross price    volume bits [31:0]            volume bits [63:32]
``FeedTime``               09     2      0                --                            --
=========================  =====  =====  ===============  ============================  ==============================

``FeedIndicative`` carries the imbalance of section 6.5 in its fourth beat
(bits [255:192]). A ``FeedReduce`` is sent for every nonzero reduction,
also one that takes only hidden quantity and leaves the visible quantity
unchanged, so the feed shows that the order holds hidden quantity. A
consumer takes the new visible quantity from bits [191:160]. An execute
names the order and not its price. The price of a continuous execute is the
resting order's price, which the consumer holds from the order's
``FeedAdd``, and the price of an execute in an uncross is the price of the
``FeedUncross`` event that precedes the uncross fills on the channel.

Each channel keeps the upper half of the timestamp of its last event. Before
an event whose effective timestamp has another upper half, and before the
channel's first event after reset, the formatter sends ``FeedTime`` with
bits [63:32] of that timestamp in ``time_offset``, the instrument of the
event that follows and flags zero. A consumer forms the
full time of an event from the last ``FeedTime`` on its channel and the
event's ``time_offset``.

Every event, ``FeedTime`` included, takes the next sequence number of its
channel. Each channel's sequence number is 1 for its first event after reset
and increases by one per event. An op emits at most one event besides a
``FeedTime``, and a reduce by zero emits none. ``ResUncross`` produces
``FeedUncross``, and each ``ResAuctionFill`` a ``FeedExecute`` or
``FeedExecReplenish`` with flag bit 10 set and bit 9 zero. An instrument
definition that passes produces ``FeedState`` closed on the channel it names
(section 6.3).

7.3 Journal
-----------

The journal is written into a ring at ``RegRingBase`` of ``RegRingSize``
bytes. The base must be aligned to 4 KB and the size must be a power of two
of at least 4 KB. The ring settings must not change while the writer runs.
The pointers are byte offsets into the ring. Records are written in retire
order. For each message, a 32-byte input record comes first and its 16-byte
result records follow, at most one per op.

The input record is the sequenced frame (section 4.1) with the effective
timestamp and the sequencer flags in bits [15:8], laid out as follows.

==========  ==============  ============================================
Bits        Field           Content
==========  ==============  ============================================
13:8        ``port``        input the message came from, NumPorts for
                            the control port
14          ``replayed``    1 when injected by replay
15          ``late``        1 when the timestamp was raised
==========  ==============  ============================================

The result record is laid out as follows.

==========  ====================  ============================================
Bits        Field                 Content
==========  ====================  ============================================
7:0         ``tag``               80 plus the result kind
15:8        ``reason``            reason code
17:16       reserved
18          ``stp_contra``        a self-trade decrement, reported to both sessions
19          ``aggressor_done``    the aggressor is fully filled
20          ``side``              side of the subject order
21          ``refill``            an iceberg refilled
22          ``was_resting``       the subject order was resting
23          ``last``              last result of the message
31:24       reserved
63:32       ``order_id``          subject order
95:64       ``price``             price
127:96      ``quantity``          quantity
==========  ====================  ============================================

The result kinds are listed below with what the record's fields hold and
the report and feed event that the formatter makes from each. "Its" refers
to the order that ``order_id`` names. A market order's price is the price
field of its frame. ``ResUnlink`` removes a modified order from its level
before it enters again at its new price, ``ResStep`` is one op of a
pre-scan or an auction scan, and ``ResNone`` ends an indicative request
outside call.

==================  =====  ===============  ===============  ==============  ========  ===========  ============================  ======================
Kind                Value  order_id         price            quantity        side      was_resting  Report                        Feed event
==================  =====  ===============  ===============  ==============  ========  ===========  ============================  ======================
``ResNone``         0      0                0                0               0         0            none                          none
``ResPlace``        1      the order        its price        0               its side  0            ``RptAccepted``, or           ``FeedAdd``
                                                                                                    ``RptModified`` for a
                                                                                                    modify, with leaves the open
                                                                                                    quantity
``ResFill``         2      resting order    its price        fill quantity   its side  1            ``RptFill`` to each side      ``FeedExecute``, or
                                                                                                                                  ``FeedExecReplenish``
                                                                                                                                  with ``refill``
``ResCancel``       3      cancelled order  its price        quantity        its side  1 if it      ``RptCancelled``, and the     ``FeedDelete`` of the
                                                             cancelled                 rested       aggressor's ``RptCancelled``  visible quantity if it
                                                                                                    with ``stp_contra``           rested
``ResReduce``       4      reduced order    its price        reduction       its side  1            ``RptModified`` with leaves   ``FeedReduce``, none
                                                                                                    the open quantity, and the    for a reduction of 0
                                                                                                    aggressor's ``RptCancelled``
                                                                                                    with ``stp_contra``
``ResUnlink``       5      modified order   its old price    open quantity   its side  1            none                          ``FeedDelete`` of the
                                                                                                                                  visible quantity
``ResReject``       6      as in            0                0               0         0            ``RptRejected``, none for     none
                           ``RptRejected``                                                          the control port
``ResState``        7      0                0                0               0         0            none                          ``FeedState`` with the
                                                                                                                                  new state
``ResIndicative``   8      volume bits      indicative       volume bits     0         0            none                          ``FeedIndicative``
                           [63:32]          price            [31:0]
``ResAuctionFill``  9      resting order    uncross price    fill quantity   its side  1            ``RptFill`` with              ``FeedExecute`` or
                                                                                                    ``LiqAuction`` to the         ``FeedExecReplenish``,
                                                                                                    resting order's session       flag bit 10 set
``ResMassDone``     A      0                0                orders          0         0            ``RptMassDone``, none for     none
                                                             cancelled                              the control port or
                                                                                                    ``session_seq`` 0
``ResAdminAck``     B      0                the reference    0               0         0            none                          ``FeedState`` closed
                                            price of                                                                              for an instrument
                                            ``MsgRefPrice``                                                                       definition
                                            or 0
``ResStep``         C      the order in a   0                count so far    0         0            none                          none
                           pre-scan,                         in a pre-scan,
                           otherwise 0                       otherwise 0
``ResUncross``      D      volume bits      uncross price    volume bits     0         0            none                          ``FeedUncross``
                           [63:32]                           [31:0]
==================  =====  ===============  ===============  ==============  ========  ===========  ============================  ======================

The header record is laid out as follows.

==========  ==================  ============================================
Bits        Field               Content
==========  ==================  ============================================
7:0         ``tag``             FF
63:8        ``record_count``    input and result records written since
                                reset, before this header
127:64      reserved
191:128     ``gseq``            sequence number of the next input record
255:192     ``timestamp``       ``time_i`` when the header's second unit is
                                written
==========  ==================  ============================================

A header record is the first record of every 4 KB page, and the ring begins
on a page. An input record that would start in the last 16-byte unit of a
page is moved to the next page, and that unit is filled with a pad, which
is the first half of a header record. No record therefore crosses a page or
the end of the ring.

A reader classes the ring in 16-byte units. The first two units of every
page hold its header record, and the unit after the first unit of an input
record holds that record's second half. Every other unit is classed by its
first byte, as listed below. The replay reader classes units in the same
way.

==========  ==============================================================
First byte  Unit
==========  ==============================================================
00 to 7F    first half of an input record, the byte being its message type
80 to FE    result record, ``JrnResultTag`` (80) plus the result kind
FF          pad (``JrnHeaderTag``), skipped and not counted as a record
==========  ==============================================================

The result kinds run from 0 to D, so a result record starts with 80 to 8D
and never with FF. An input record always starts with a type below 80.
Ingress rejects every other type from a gateway before sequencing, the
doorbell refuses it from the mailbox (section 3.3), and the messages that
the engine makes itself (disconnect mass cancels, session-down messages and
indicative requests) have types below 80.

``RegWritePtr`` is where the next record goes. ``RegCommitPtr`` is the end
of the last whole record covered by OKAY responses in order. The writer
checks ring room on pointers two cycles old. It stops when (write pointer
minus ``RegHostReadPtr``) modulo the ring size reaches the ring size minus
64, so it never fills the last 16 bytes before the host read pointer.

After an error response, no new burst starts until every outstanding write
has been answered. A burst whose address is offered in the cycle after the
error response can still start, and its response is awaited with the
others. Then only the bursts without an OKAY are sent again, and
``journal_retry`` counts each burst sent again. When a retry round fails
after as many rounds as the retry limit of ``RegJournalCtrl``, with no
commit between them, the writer stops.
The sequencer then stops releasing, the data stays held, ``RegStatus`` bit
1 is set and the journal-stopped interrupt is raised. Writing 1 to the
retry-resume bit restarts the retries.

With durable output set, the outputs of each result leave only when the
message's input record and that result's record are committed. The hold is
released one cycle after the committed 16-byte units reach the units of
those records. Input records count 2 units and result records 1, and
headers and pads are not counted. The hold is skipped when outputs are
suppressed and in replay mode. Without durable output, outputs can leave
before their records are committed, and after a reset the outputs past the
commit pointer are in no journal.

7.4 Replay
----------

Replay rebuilds the engine's state from the journal by running the
journaled inputs again. It is started after a reset, before any live
message, on a range that begins with the first page written after the reset
that the journal continues from. With replay mode set, the gateway ports
accept nothing and the control port releases nothing. Writing the start bit
with replay mode set reads the ring from ``RegReplayBegin`` to
``RegReplayEnd``. ``RegReplayBegin`` must be the start of a page and
``RegReplayEnd`` the end of a message, that is of a result record with
``last`` set. A commit pointer read before the reset can fall inside a
message, and the host then ends the range at the last whole message before
it. Reads are INCR bursts of up to 8 beats within a page. Results ahead of
the first input record in the range are skipped.

Every input record is injected after the sequencer with its journaled
sequence number, timestamp, port and late flag, and with the replayed flag
set. The message then runs through the front pipeline and the books as it
did live, so order slots, order IDs, books and trading states come out the
same. Every regenerated result record is compared bit for bit with the
journaled one, together with its message's sequence number and its position
as the first result of the message.

The state listed below is restored as replay retires each message.

==============================  ============================================================
State                           Restored from
==============================  ============================================================
Instruments, sessions, globals  the journaled definitions, run again
Books, order pool, trade state  the journaled orders, cancels, modifies and admin messages
Expected session sequence       each retired gateway message sets its session's expected
number                          number to its ``session_seq`` plus one
Disabled sessions               each retired disconnect (``MsgSessionDown``, or a mass
                                cancel with ``session_seq`` 0) disables its session again
Next global sequence number     the last injected sequence number plus one
Channel sequence numbers        every regenerated feed event, suppressed or not
Journal position                the writer continues at ``RegReplayEnd`` with the record
                                count and next sequence number that follow the range
==============================  ============================================================

The tie rank of the sequencer follows from the timestamp alone, so no
priority state needs restoring. Port watermarks, the ports' previous
timestamps, token buckets, idle timers and failed ports are not journaled
and start afresh. Ingress rejects are not journaled and are not reproduced.

While replay runs, ``RegStatus`` bit 5 is set and ``RegReplaySeqLow`` and
``RegReplaySeqHigh`` hold the sequence number of the last message retired.
Replay ends cleanly when the whole range has been read and every injected
message has retired with all its journaled results met. Bit 5 then clears,
the writer takes its new position, and live operation can continue once
replay mode is cleared. The sequence registers then name the last message
of the range. Before live traffic starts, the host sets ``RegHostReadPtr``
so that the writer has room behind ``RegReplayEnd``.

A changed result record, a regenerated result with no journaled record to
meet, a journaled result that no message regenerates or a read error halts
replay at once. Fetching and injection stop, and a message already parsed is
not injected. Messages already injected, at most MaxInFlight, finish without
being compared. Every result retired after the one that halts replay has its
reports and feed events suppressed, outputs on or not, and channel sequence
numbers still advance. The writer keeps its position. The
``replay_mismatch`` counter counts the event once, ``RegStatus`` bit 3 is
set until the next start, the replay-divergence interrupt is raised and bit
5 clears once every read issued has returned. The sequence registers then
name the message whose result differs. When the difference is a missing or
extra result, which meets a record of the neighbouring message, they name
the lower of the two sequence numbers. After a read error they name the last
message retired before it. The books then hold only part of the range, so
the host resets the engine before it replays again or goes live.

Reports and feed events are suppressed unless the outputs-on bit is set.
With outputs on, every report and feed event of the live run is sent again
bit for bit, ingress rejects excepted. Nothing is written to the ring in
replay mode.

8 Registers
===========

8.1 Register Map
----------------

The registers are listed below. Every register is 32 bits wide, and bits not
named read as zero. Access types are RO (read only), RW (read and write),
RW1C (write 1 to clear), WO (write only, reads as zero) and W1S (write 1,
self-clearing).

=======  ====================  ======  ===========  ==================================================
Address  Register              Access  Reset        Content
=======  ====================  ======  ===========  ==================================================
0000     ``RegId``             RO      C0E1_0001    device identifier
0004     ``RegStatus``         RO      0000_0000    bit 0 initialization done, bit 1 journal stopped,
                                                    bit 2 replay mode (copy of ``RegReplayCtrl``
                                                    bit 0), bit 3 replay diverged (held until the
                                                    next replay start), bit 4 mailbox full,
                                                    bit 5 replay running
0008     ``RegIrqStatus``      RW1C    0000_0000    interrupt status (section 8.2)
000C     ``RegIrqEnable``      RW      0000_0000    interrupt enable, same bits
0010     ``RegSkew``           RW      0000_0000    skew window in ns, a write above 10,000 is
                                                    stored as 10,000
0014     ``RegFutureBound``    RW      000F_4240    future bound in ns (1,000,000)
0018     ``RegIdleBound``      RW      0000_0000    port idle bound in ns, 0 off
001C     ``RegPortTimeout``    RW      0001_0000    port output timeout in cycles (65,536)
0020     ``RegRingBaseLow``    RW      0000_0000    ring base address bits [31:0]
0024     ``RegRingBaseHigh``   RW      0000_0000    ring base address bits [63:32]
0028     ``RegRingSize``       RW      0001_0000    ring size in bytes (65,536)
002C     ``RegHostReadPtr``    RW      0000_0000    host read offset into the ring
0030     ``RegWritePtr``       RO      0000_0000    engine write offset
0034     ``RegCommitPtr``      RO      0000_0000    engine commit offset
0038     ``RegJournalCtrl``    RW      0000_0004    bits [7:0] retry limit, bit 8 durable output,
                                                    bit 9 retry resume (W1S)
003C     ``RegReplayCtrl``     RW      0000_0000    bit 0 replay mode, bit 1 outputs on,
                                                    bit 2 start (W1S)
0040     ``RegReplayBegin``    RW      0000_0000    first ring offset to replay
0044     ``RegReplayEnd``      RW      0000_0000    ring offset where replay ends
0048     ``RegIndicative``     RW      0000_0000    indicative interval in cycles, 0 off, reads
                                                    zero without the auction feature
004C     ``RegPortFailed``     RW1C    0000_0000    bit p set when port p has failed, writing 1
                                                    returns the port to service
0050     ``RegCodRequest``     WO      0000_0000    session number, queues a cancel-on-disconnect
                                                    request
0054     ``RegReplaySeqLow``   RO      0000_0000    replay sequence number bits [31:0] (section 7.4)
0058     ``RegReplaySeqHigh``  RO      0000_0000    replay sequence number bits [63:32]
0060     ``RegMailboxCtrl``    RW      0000_0000    bit 0 doorbell (W1S), bit 1 full (RO)
0080     ``RegMailboxData``    RW      0000_0000    eight words, word k at 0080 + 4k holds frame
                                                    bits [32k+31:32k]
0100     counters              RO      0000_0000    fourteen 64-bit counters (section 8.3)
0200     reason counters       RO      0000_0000    eight 64-bit ingress reject counters
0400     port counters         RO      0000_0000    two 64-bit counters per port
=======  ====================  ======  ===========  ==================================================

The mailbox holds one frame. A doorbell queues the eight data words as one
admin frame, which the sequencer stamps with ``time_i``. A doorbell that is
refused with ``pslverr`` (section 3.3) queues nothing and leaves the
mailbox, with any frame it holds, and the data words as they were, so
nothing of its frame is sequenced or journaled. The type byte is checked
because the journal takes every unit that starts with a byte of 80 or above
for a result record or a pad (section 7.3).

A cancel-on-disconnect request is pending from its write until control
takes it. Control takes it when no retired session definition waits to be
applied and no step of a walk is in progress. During a walk it therefore
takes the request between two sessions of the walk, and the request does
not wait for the walk to end.

When ``RegIndicative`` is nonzero, control queues one ``MsgIndicative`` at
every interval for each instrument in call whose book has changed since its
last indicative message. A change counts only when it is sequenced after
that message, so control learns of changes and of the indicative from the
retire stream, and it queues no second request for an instrument while its
last one has not retired. These messages share the control port with the
mailbox, which has priority. An indicative frame carries only its type and
the instrument.

A session is appended to the end of its port's cancel-on-disconnect list
when it is defined with its enable bit set and a port below NumPorts. A
redefinition on the same port keeps its place, a definition on another port
moves the session to the end of that port's list, and any other definition
removes it from its list. A session that has moved away and back is
therefore walked at its new place. When it moves away and back during a
walk of its port's list, after the walk has passed it, it can be sent
twice.

8.2 Interrupts
--------------

The interrupt causes are listed below. ``irq_o`` is high while any bit is set
in both ``RegIrqStatus`` and ``RegIrqEnable``.

===  ======================  ===============================================
Bit  Cause                   Set when
===  ======================  ===============================================
0    ``init_done``           the initialization walk ends
1    ``journal_stopped``     the journal writer stops after its retry limit
2    ``port_failed``         a port is failed by the output timeout
3    ``replay_divergence``   a replayed result differs from the journal
===  ======================  ===============================================

8.3 Counters
------------

Every counter is 64 bits wide and counts from zero after reset. Counter i
of the main block has its low word at 0100 + 8i and its high word at
0104 + 8i. Reading the low word takes a snapshot of the high word of the
same counter, which the next high-word read returns. A low-word read of
another counter, in any block, replaces the snapshot. An event is counted
two cycles after the unit reports it. The main counters are listed below.

===  ======================  ===============================================
i    Counter                 Counts
===  ======================  ===============================================
0    ``ingress_accept``      frames accepted by ingress
1    ``ingress_reject``      frames rejected by ingress
2    ``ingress_duplicate``   duplicates dropped
3    ``ingress_throttled``   frames rejected by a token bucket
4    ``heartbeat``           heartbeats accepted
5    ``late_frame``          entries raised to the watermark
6    ``release_msg``         messages released
7    ``front_reject``        messages rejected in the front pipeline
8    ``fill``                fill records, continuous and auction
9    ``retire_msg``          messages retired
10   ``report_drop``         reports discarded for a failed port
11   ``feed_event``          feed events sent
12   ``journal_retry``       journal bursts retried
13   ``replay_mismatch``     replayed results that differ from the journal
===  ======================  ===============================================

The ``fill`` counter is incremented once for every ``ResFill`` and every
``ResAuctionFill`` record (section 7.3), so every fill of a sweep and every
resting order filled in an uncross is counted. A continuous fill is one
record that covers the aggressor and the resting order. An uncross executes
the buy side and the sell side as separate sweeps, so every order it fills
has its own record. Self-trade cancels and reductions are not fills.

Messages injected by replay are counted in ``release_msg``,
``front_reject``, ``fill`` and ``retire_msg`` as live messages are.
``feed_event`` counts the events sent on the feed, ``FeedTime`` included,
so the events that replay suppresses are not counted.

The ingress rejects are also counted by reason, summed over the ports. The
counter of reason code r (``RsnMalformed`` 01 to ``RsnFutureTimestamp`` 08)
has its low word at 0200 + 8(r - 1). Each port p has two counters, listed
below, and the 16 bytes at 0400 + 16p hold them.

=========  ==============  ==================================================
Offset     Counter         Counts
=========  ==============  ==================================================
+0, +4     port accepted   frames of port p accepted by ingress, as in
                           ``ingress_accept``
+8, +C     port rejected   frames of port p rejected by ingress, as in
                           ``ingress_reject``
=========  ==============  ==================================================

Accepted heartbeats and dropped duplicates are in neither port counter,
and a rejected heartbeat is counted as a rejected frame. Addresses past the
last port are unmapped.

9 Reason Codes
==============

The reason codes are listed below. They appear in the reason byte of reports
and result records.

=========================  =====  =========  ============================================
Reason                     Value  Source     Meaning
=========================  =====  =========  ============================================
``RsnNone``                00     any        no reason
``RsnMalformed``           01     ingress    bad type, flags, reserved field or tlast
``RsnUnknownSession``      02     ingress    session out of range (counted only)
``RsnSessionDisabled``     03     ingress    session not defined or disabled
``RsnWrongPort``           04     ingress    session bound to another port
``RsnSeqGap``              05     ingress    session sequence number too high
``RsnThrottled``           06     ingress    no token left
``RsnTimeBackwards``       07     ingress    timestamp below the port's previous one
``RsnFutureTimestamp``     08     ingress    timestamp beyond the future bound
``RsnBadInstrument``       10     front      instrument out of range or undefined
``RsnOffTick``             11     front      price not on a tick
``RsnOutsideLadder``       12     front      price outside the ladder window
``RsnLotSize``             13     front      quantity not a lot multiple
``RsnQtyLimit``            14     front      quantity above the instrument limit
``RsnNotional``            15     front      notional above the session limit
``RsnPermission``          16     front      session lacks the permission
``RsnUnsupported``         17     front      feature removed from the build
``RsnBadField``            18     front      invalid field or combination
``RsnPoolEmpty``           19     front      no order slot available
``RsnMarketClosed``        1A     front      ``accept_orders`` is 0
``RsnBookNotEmpty``        1B     front      instrument definition while orders of the
                                             instrument hold order slots
``RsnStateForbids``        20     book       trading state forbids the message
``RsnPriceBand``           21     book       price outside the band
``RsnFokUnfilled``         22     book       FOK cannot fill in full
``RsnPostOnlyCross``       23     book       post-only order would cross
``RsnMinQtyUnmet``         24     book       minimum quantity not available
``RsnUnknownOrder``        25     book       named order not live on the instrument for
                                             the session
``RsnNoLiquidity``         29     book       not sent (a market order that finds
                                             nothing to match is cancelled, section 6.5)
``RsnRequested``           40     cancel     cancel requested
``RsnIocRemainder``        41     cancel     IOC remainder
``RsnMarketRemainder``     42     cancel     market order remainder
``RsnSelfTrade``           43     cancel     self-trade prevention
``RsnMassCancel``          44     cancel     mass cancel
``RsnDisconnect``          45     cancel     cancel-on-disconnect
``RsnBandRemainder``       46     cancel     market remainder stopped at the band edge
=========================  =====  =========  ============================================

10 Meeting Points
=================

The table below gives the outcome wherever two requests can meet on one
order, address or resource.

============================================  ==================================================================
Requests                                      Outcome
============================================  ==================================================================
A cancel and a fill of one order in flight    both are ops on one instrument and run in sequence order, and
                                              a cancel after a full fill is rejected with
                                              ``RsnUnknownOrder``
A cancel or modify naming the wrong           ``RsnUnknownOrder`` and nothing is written
instrument for a live order
Two messages on one instrument                run strictly in sequence order, the later one sees every write
                                              of the earlier one
A halt between two messages on one            the earlier message runs entirely before the halt, the later one
instrument                                    sees the halted state
A mass cancel and messages in flight          the mass cancel runs after every older message has finished, and
                                              no younger message starts before it ends
A config barrier and younger messages         younger messages wait in the front until the barrier retires
An instrument definition and resting orders   the definition is rejected with ``RsnBookNotEmpty`` while any
of that instrument                            order of the instrument rests, counted after every older message
                                              has retired
Equal effective timestamps on two inputs      the lower rank for that timestamp is released first
A frame and the idle bound of its port        a frame below the watermark is sequenced at the watermark
A session-down frame and frames of that       every frame accepted before it is sequenced before the
session                                       session's disconnect message, later frames are rejected
Slot allocation and slot return in one        independent, a slot returned in a cycle can be handed out at the
cycle                                         earliest in the next one
Two reports for one port                      sent in retire order, and ingress rejects take turns with retire
                                              traffic round-robin
Hardware set and APB clear of one interrupt   the set wins
status bit in one cycle
A counter increment and an APB access         counters are read-only, the increment is counted
Mailbox doorbell while full                   refused with ``pslverr``, frame not queued
Indicative message and mailbox frame          the mailbox frame enters the control port first
Host read pointer and engine write pointer    the engine never writes past the host read pointer, and a new
                                              read pointer takes effect in the next cycle
Replay and gateway traffic                    gateway ports accept nothing in replay mode
============================================  ==================================================================

11 Reset
========

There is one reset domain, so every unit is reset together. While ``rst_ni``
is low and during the initialization walk that follows, no gateway port
accepts a beat (``tready`` low), every ``tvalid`` is low, the AXI master
starts no transfer, and the mailbox doorbell and ``RegCodRequest`` writes
are refused with ``pslverr``. Cancel-on-disconnect walks and indicative
requests wait for the walk to end. The walk takes
max(2 x NumInstruments, NumSessions, NumOrders) cycles, which is 65,536 at
the default build. It clears the occupancy bitmaps, the session tables, the
instrument valid bits, the order count of every instrument and the in-use
flag and generation of every order row.

An APB transfer can begin in the first cycle after ``rst_ni`` rises, and
registers read their reset values of section 8.1 during the walk. An access
that is already in its access phase when ``rst_ni`` rises gets ``pready`` at
the first clock edge. ``RegStatus`` bit 0 and the ``init_done`` interrupt
status bit are set when the walk ends, and the
gateway ports accept frames once it has ended. The first message released
after reset has global sequence number 1, every channel sequence number
restarts at 1, every session is undefined and every instrument is
undefined. Messages in flight at reset are lost, and the host restores the
state by replay.

``rst_ni`` is also the reset of the AXI4, AXI4-Stream and APB4 interfaces,
because each AMBA interface has one reset, so their peers must be reset
with the engine. This holds for the reset before a replay (section 7.4) as
well. A reset of the engine alone would leave a journal burst in the
interconnect with write beats or a response outstanding that the engine no
longer expects.
