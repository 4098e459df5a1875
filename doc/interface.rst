Erdre-PTR interface specification
==================================

Erdre-PTR is an inline pre-trade risk gate. Client orders arrive on one AXI4-Stream, are forwarded at
once to the exchange encoder on the egress stream, and receive an accept or reject verdict exactly 32
cycles after their first beat on a separate verdict channel. Execution reports from the exchange, a
reference price feed, a time-of-day input, a kill pin and a 32-bit AXI4-Lite port complete the
interface. An audit stream carries one record per verdict, per report and per gate-originated cancel.

This document is the reference for verification. Every number and rule that a testbench needs is
given here once. Where it and the RTL disagree, this document decides which one is fixed.

The sizes below are those of the full build. Two smaller builds exist and differ only in table depths.
A fourth size (``ERD_SIZE_FORMAL``, two instruments, accounts and sets) is used only by the unit
proofs of the open-order table, the exposure unit and the register block (doc/formal.rst), and the
gate is never built at it.

.. list-table:: Build sizes
   :header-rows: 1

   * - Parameter
     - Full
     - Layout (``ERD_SIZE_PNR``)
     - Test (``ERD_SIZE_SMALL``)
   * - Instruments (instrument and reference price tables)
     - 32,768
     - 4,096
     - 256
   * - Accounts
     - 1,024
     - 1,024
     - 64
   * - Open-order sets x ways
     - 16,384 x 4
     - 1,024 x 4
     - 16 x 4
   * - Position sets x ways
     - 16,384 x 4
     - 1,024 x 4
     - 16 x 4
   * - Sessions
     - 32
     - 32
     - 32

Ports
-----

There is one clock, ``clk``, and one active-low asynchronous reset, ``rst_n``. Every input is
sampled and every output is driven on the rising edge of ``clk``, except ``rst_n`` and ``kill_pin``.

.. list-table:: Ports of erd_gate
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 425 MHz target
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, released through a two-flop synchronizer
   * - ``tod_ns``
     - in
     - 64
     - Time of day in ns, synchronous to ``clk``
   * - ``kill_pin``
     - in
     - 1
     - Asynchronous global kill, active high, level sensitive
   * - ``s_order_tvalid``, ``s_order_tready``, ``s_order_tdata``, ``s_order_tlast``
     - in/out/in/in
     - 1/1/256/1
     - Order stream, two beats per order
   * - ``s_report_tvalid``, ``s_report_tready``, ``s_report_tdata``, ``s_report_tlast``
     - in/out/in/in
     - 1/1/256/1
     - Execution report stream, one beat per report
   * - ``s_ref_tvalid``, ``s_ref_tready``, ``s_ref_tdata``
     - in/out/in
     - 1/1/128
     - Reference price feed, one beat per update
   * - ``m_egress_tvalid``, ``m_egress_tready``, ``m_egress_tdata``, ``m_egress_tlast``, ``m_egress_tuser``
     - out/in/out/out/out
     - 1/1/256/1/33
     - Egress stream to the exchange encoder, two beats per record
   * - ``verdict_valid``
     - out
     - 1
     - One-cycle pulse per order, no ready
   * - ``verdict_accept``, ``verdict_reason``
     - out
     - 1/8
     - Accept flag and reject reason (0 on accept)
   * - ``verdict_session``, ``verdict_client_order_id``, ``verdict_sequence``
     - out
     - 8/64/32
     - Session field, client order id and sequence number of the order
   * - ``m_audit_tvalid``, ``m_audit_tready``, ``m_audit_tdata``, ``m_audit_tlast``
     - out/in/out/out
     - 1/1/256/1
     - Audit stream, two beats per record
   * - ``s_axil_awvalid``, ``s_axil_awready``, ``s_axil_awaddr``
     - in/out/in
     - 1/1/12
     - AXI4-Lite write address, without ``prot``
   * - ``s_axil_wvalid``, ``s_axil_wready``, ``s_axil_wdata``, ``s_axil_wstrb``
     - in/out/in/in
     - 1/1/32/4
     - AXI4-Lite write data. ``wstrb`` is ignored, and every write is a whole word
   * - ``s_axil_bvalid``, ``s_axil_bready``, ``s_axil_bresp``
     - out/in/out
     - 1/1/2
     - AXI4-Lite write response
   * - ``s_axil_arvalid``, ``s_axil_arready``, ``s_axil_araddr``
     - in/out/in
     - 1/1/12
     - AXI4-Lite read address, without ``prot``
   * - ``s_axil_rvalid``, ``s_axil_rready``, ``s_axil_rdata``, ``s_axil_rresp``
     - out/in/out/out
     - 1/1/32/2
     - AXI4-Lite read data

Reset and initialization
------------------------

The gate has a single clock domain, so a reset always resets all of it. Counting the cycle that
begins at the first rising edge of ``clk`` at which ``rst_n`` is high as cycle 1, ``awready``,
``wready`` and ``arready`` rise in cycle 3 and the three streams open in cycle N + 2, where N is the
row count of the deepest table. While ``rst_n`` is low and in cycles 1 and 2, the gate is in reset:
every ``tready``, ``awready``, ``wready`` and ``arready`` is low, and ``m_egress_tvalid``,
``m_audit_tvalid``, ``verdict_valid``, ``s_axil_bvalid`` and ``s_axil_rvalid`` are low.

A reset in mid-traffic ends everything in flight. Orders whose verdict was not yet given get none.
A record partly sent on egress or audit is cut, and the receiver must discard it. Kill bits,
sessions, shadow and active configuration, staging banks, counters, sequence numbers and the epoch
return to zero. Table contents are not reset in the arrays, but the init sequencer clears them.

After reset the init sequencer writes the empty row (all zero) to every row of every table, one row
per cycle, for N cycles (N is 32,768 at full size, 4,096 in the layout build and 256 in the test
build). The AXI4-Lite port is open during init, but every table command and every COMMIT with bit 0
set is refused with SLVERR until STATUS.init_done is set. Cycle N + 2, in which the streams open, is
a phase-0 cycle, and from then on the phase is the cycle count since that cycle modulo 4.

Windows and pacing
------------------

Time is cut into windows of four cycles (phases 0 to 3). Each input stream takes at most one
transfer start per window: one order first beat, one report beat and one reference price beat. After
a start, that stream's ``tready`` is low for the rest of the window, except that ``s_order_tready``
is high in the cycle right after an order's first beat for its second beat (unless the first beat
had ``tlast`` = 1). An idle stream whose
window has no start yet has ``tready`` high, unless the egress rule below holds the order stream off.
One order and one report per window therefore never see backpressure while egress is ready.

The arrival cycle of an order is the cycle of its first-beat handshake (t0). That of a report or
reference price update is the cycle of its handshake.

Order record
------------

An order is two beats. The keys are in beat 0. Price is a signed two's complement number of
instrument increments.

.. list-table:: Order beat 0
   :header-rows: 1

   * - Bits
     - Field
     - Values
   * - 7:0
     - kind
     - 0x4F
   * - 15:8
     - type
     - 0 new, 1 cancel, 2 replace
   * - 23:16
     - side
     - 0 buy, 1 sell
   * - 31:24
     - session
     - 0 to 31
   * - 47:32
     - account
     - below the account count
   * - 63:48
     - instrument
     - below the instrument count
   * - 127:64
     - client order id
     - any
   * - 255:128
     - client data
     - forwarded only

.. list-table:: Order beat 1
   :header-rows: 1

   * - Bits
     - Field
     - Values
   * - 39:0
     - price
     - signed
   * - 63:40
     - reserved
     - forwarded only
   * - 95:64
     - quantity
     - unsigned
   * - 255:96
     - client data
     - forwarded only

A cancel names the order to cancel by session and client order id and must carry its account and
instrument. A replace does the same and carries the new price and the new open quantity. Price and
quantity of a cancel are ignored.

Framing rules:

- The beat in the cycle right after a first beat is the second beat. If ``s_order_tvalid`` is low in
  that cycle, the order is truncated and a later beat starts a new order.
- A first beat with ``tlast`` = 1 is a one-beat record. It ends there, ``s_order_tready`` is low in the
  next cycle, and a later beat starts a new order. A second beat with ``tlast`` = 0 is still the
  second beat.
- A truncated order, a one-beat record, a second beat without ``tlast``, and a kind other than 0x4F
  are framing errors (reason FRAMING).
- A type above 2 or a side above 1 is a bad field (reason BAD_FIELD).

Every order first beat receives exactly one verdict, framing errors included.

Report record
-------------

A report is one beat with ``tlast`` = 1.

.. list-table:: Report beat
   :header-rows: 1

   * - Bits
     - Field
     - Values
   * - 7:0
     - kind
     - 0x52
   * - 15:8
     - report type
     - 0 exchange ack, 1 partial fill, 2 full fill, 3 cancel ack, 4 exchange reject, 5 unsolicited cancel
   * - 23:16
     - request answered
     - 0 new, 1 cancel, 2 replace
   * - 31:24
     - session
     - 
   * - 47:32
     - account
     - 
   * - 63:48
     - instrument
     - 
   * - 127:64
     - client order id
     - 
   * - 167:128
     - price
     - signed: fill price, or the live price for an ack or reject of a replace
   * - 175:168
     - reserved
     - 
   * - 207:176
     - quantity
     - fill quantity, or the live open quantity for an ack or reject of a replace
   * - 255:208
     - exchange data
     - ignored

A report with ``tlast`` = 0 or a kind other than 0x52 is malformed (FRAMING), and one with a report
type above 5 or a request above 2 is malformed (BAD_FIELD). A malformed report changes no state and is
counted.

Reference price beat
--------------------

.. list-table:: Reference price beat
   :header-rows: 1

   * - Bits
     - Field
     - Values
   * - 7:0
     - kind
     - 0x50 (other values are ignored, and the beat changes nothing)
   * - 15:8
     - flags
     - bit 0 clears the reference (it becomes missing), and a clear writes the all-zero row
   * - 31:16
     - instrument
     - out-of-range values are ignored
   * - 71:32
     - price
     - signed
   * - 127:72
     - reserved
     - 

An update is stamped with ``tod_ns`` of its arrival cycle. An order sees every update that arrived in
an earlier cycle than its first beat and none that arrived in the same or a later cycle.

Egress
------

Every order is forwarded beat by beat, in arrival order, through a 16-beat skid buffer. When every
beat of the earlier orders has left by the end of cycle t0 and ``m_egress_tready`` is high from cycle
t0 on, an order's two beats leave in cycles t0 + 1 and t0 + 2, or, when a gate cancel is on egress in
cycle t0 + 1, in the two cycles after that cancel's second beat. ``m_egress_tlast`` is 1 on the
second beat of every record and only there. An order with a framing error is still sent as a whole
two-beat record: a missing second beat is sent as all zeros. The data of every beat that arrived is
forwarded unchanged.

.. list-table:: Egress tuser
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - gate originated (1 for a cancel made by the kill walker)
   * - 32:1
     - sequence number: the order's sequence number, or the gate cancel sequence number

``s_order_tready`` is lowered only when the skid buffer has no room for another whole order beyond
those already accepted. Egress backpressure never moves a verdict. Gate-originated cancels enter egress
only between records. Their beat 0 has kind 0x4F, type 1, the entry's side, session, account,
instrument and client order id and zero client data. Their beat 1 is all zero.

Sequence numbers count from 0 after reset, modulo 2^32. Orders are numbered in arrival order, reports
in arrival order, and gate cancels in the order they are issued, each with its own counter.

Verdict
-------

The verdict of an order whose first beat arrived in cycle t0 is presented in cycle t0 + 32 with
``verdict_valid`` = 1, regardless of any other traffic, egress or audit backpressure, configuration
commit or kill. ``verdict_accept`` is 1 and ``verdict_reason`` is 0 for an accepted order.
``verdict_session`` and ``verdict_client_order_id`` repeat the order's fields, and
``verdict_sequence`` its sequence number. Verdicts are in arrival order, one per order.

Event order
-----------

Orders and reports change shared state (open orders, positions, credit, buckets). Their effect is that
of applying them one at a time in arrival order, with a report before an order that arrived in the same
cycle. Every order sees the decided effect of every earlier order and report, including one that
arrived in the previous cycle. The reference model applies events in exactly this order.

Walker visits and register accesses to state tables are also events of this sequence. Each one takes
the report slot of a window in which no report arrived and is ordered after a report or order of the
window before. Their position in the sequence is not otherwise fixed.

Reject reasons
--------------

A verdict carries only the highest-priority failing reason. A lower code has priority.

.. list-table:: Reasons
   :header-rows: 1

   * - Code
     - Name
     - Applies to
     - Rule
   * - 0x00
     - NONE
     - 
     - accepted
   * - 0x01
     - FRAMING
     - all
     - framing error
   * - 0x02
     - BAD_FIELD
     - all
     - type or side out of range
   * - 0x03
     - GATE_DISABLED
     - all
     - CONTROL.enable was 0 in cycle t0 + 1
   * - 0x04
     - UNKNOWN_SESSION
     - all
     - session field 32 or above, or the session is not enabled
   * - 0x05
     - UNKNOWN_ACCOUNT
     - all
     - account field out of range, or its account row is not valid
   * - 0x06
     - UNKNOWN_INSTRUMENT
     - all
     - instrument field out of range, or its instrument row is not valid
   * - 0x07
     - KILL_GLOBAL
     - all
     - the global kill bit was set in cycle t0 + 1
   * - 0x08
     - KILL_SESSION
     - all
     - the session kill bit was set in cycle t0 + 1
   * - 0x09
     - KILL_ACCOUNT
     - all
     - the account kill bit was set in cycle t0 + 1
   * - 0x0A
     - BAD_QUANTITY
     - new, replace
     - quantity is 0
   * - 0x0B
     - MAX_QUANTITY
     - new, replace
     - quantity above the account's maximum quantity
   * - 0x0C
     - MAX_NOTIONAL
     - new, replace
     - order notional N above the account's maximum notional
   * - 0x0D
     - TICK
     - new, replace
     - \|price\| is not a multiple of the instrument's tick size
   * - 0x0E
     - LOT
     - new, replace
     - quantity is not a multiple of the instrument's lot size
   * - 0x0F
     - RESTRICTED
     - new, replace
     - the instrument is restricted for the account's class
   * - 0x10
     - REF_MISSING
     - new, replace
     - no valid reference price for the instrument
   * - 0x11
     - REF_STALE
     - new, replace
     - order tod minus reference stamp (modulo 2^64) above the maximum age
   * - 0x12
     - COLLAR
     - new, replace
     - outside the collar around the reference price
   * - 0x20
     - DUPLICATE
     - new
     - an open order with the same session and client order id exists
   * - 0x21
     - UNKNOWN_ORDER
     - cancel, replace
     - no open order with that session and client order id, account and instrument
   * - 0x22
     - CANCEL_PENDING
     - cancel, replace
     - the open order already has a cancel pending
   * - 0x23
     - REPLACE_PENDING
     - replace
     - the open order already has an unanswered replace
   * - 0x24
     - ORDER_SET_FULL
     - new
     - no free way in the open-order set
   * - 0x25
     - POSITION_SET_FULL
     - new
     - no position entry for (account, instrument) and no free way in its set
   * - 0x26
     - SHORT_SELL_RESTRICTED
     - new, replace (sell)
     - short-sell restricted for the account's class and open sell + dQ - net > 0
   * - 0x27
     - LONG_LIMIT
     - new, replace (buy)
     - net + open buy + dQ > long limit, or open buy + dQ > 2^48 - 1
   * - 0x28
     - SHORT_LIMIT
     - new, replace (sell)
     - open sell + dQ - net > short limit, or open sell + dQ > 2^48 - 1
   * - 0x29
     - CREDIT_OVERFLOW
     - new, replace
     - open notional + executed notional + dR is 2^96 or more
   * - 0x2A
     - CREDIT_LIMIT
     - new, replace
     - open notional + executed notional + dR > credit limit
   * - 0x2B
     - SESSION_RATE
     - new, replace
     - fewer than one token in the session bucket after refill
   * - 0x2C
     - ACCOUNT_RATE
     - new, replace
     - fewer than one token in the account bucket after refill

Codes 0x01 to 0x12 are static checks made on the configuration read for the order. Codes from 0x20
are decided in the exposure loop on state that includes every earlier event. A replace is checked on
its new terms for the static checks and on its delta for the loop checks. The static checks, the
collar among them, use the side field of the replace itself, because they are made before the entry
is read. The loop checks use the side of the entry it names. The position checks (0x26 to 0x28) apply to a replace only when its dQ is positive, and the
credit checks (0x29 and 0x2A) only when its dR is positive.

Static check arithmetic
-----------------------

- Unit notional U = \|price\| x multiplier and order notional N = quantity x U, exact unsigned integers
  (N fits 96 bits).
- Tick: q = (\|price\| x tick_recip) >> 40 and the price is aligned when q x tick_size = \|price\|.
  Software sets tick_recip = ceil(2^40 / tick_size). A wrong reciprocal can only cause a reject.
- Lot: q = (quantity x lot_recip) >> 32 and the quantity is aligned when q x lot_size = quantity, with
  lot_recip = ceil(2^32 / lot_size). A tick or lot size of 0 never aligns.
- Collar, with ref the reference price: a buy fails when price > ref + bound_buy, a sell when
  price < ref - bound_sell. With collar_bps = 0 the bounds are the signed collar_buy and collar_sell
  fields in increments. With collar_bps = 1 the bound is floor(\|ref\| x b x 6,871,948 / 2^36), where b
  is the low 16 bits of the collar field read as basis points.
- Every order uses the configuration (instrument row, account row, reference price, session
  configuration and global configuration) in force at its configuration read, which is the first
  phase-0 cycle after t0.

Open orders and reports
-----------------------

The open-order table is a 4-way set-associative table. The key is (session, client order id). An
entry holds the account, instrument, side, the live terms (price, open quantity ``leaves``, U and
N = leaves x U), the requested terms of an unanswered replace (open quantity and N), and the flags
acknowledged, replace pending, cancel pending and cancel requested. The requested terms are 0 while no
replace is pending.

An entry reserves open quantity Q and open notional R against its position and account:

- Q = max(live leaves, requested leaves) while a replace is pending, otherwise live leaves.
- R = max(live N, requested N) while a replace is pending, otherwise live N.

Every event that changes an entry moves the position's open buy or open sell by the change in Q, and
the account's open notional by the change in R (dQ and dR). A pending replace therefore never frees
exposure before the exchange answers, and a second replace is refused until it does.

.. list-table:: Effect of an accepted order
   :header-rows: 1

   * - Order
     - Effect
   * - new
     - inserts the entry with live terms from the order
   * - cancel
     - sets cancel pending; exposure is released by the cancel ack
   * - replace
     - sets replace pending and the requested terms (new quantity and its N)

A client must not reuse a client order id within its session while the exchange may still report on
the earlier order with that id. Reports carry nothing that tells two such orders apart, so a late
report of the earlier order would be applied to the later one.

A report applies only when an entry with its session and client order id exists and has the same
account and instrument. Otherwise it changes no state and is counted as unknown.

.. list-table:: Effect of a report on its entry
   :header-rows: 1

   * - Report
     - Request
     - Effect
   * - exchange ack
     - new
     - sets acknowledged
   * - exchange ack
     - replace
     - live terms become the price and quantity carried, replace pending clears; a live quantity of 0
       closes the entry
   * - exchange ack
     - cancel
     - no change
   * - partial fill, full fill
     - any
     - see below
   * - cancel ack, unsolicited cancel
     - any
     - releases Q and R and closes the entry
   * - exchange reject
     - new
     - releases Q and R and closes the entry
   * - exchange reject
     - replace
     - live terms become the carried ones, replace pending clears; a live quantity of 0 closes
   * - exchange reject
     - cancel
     - cancel pending and cancel requested clear, and the walker starts another lap while any kill
       is set

A fill of f at price p moves net by +f for a buy and -f for a sell, adds f x \|p\| x multiplier to the
account's executed notional (saturating at 2^96 - 1) and reduces live leaves by min(f, leaves), with
live N reduced by f x U (to 0 when f is at least leaves). A fill above the live leaves is counted as an
overfill. Requested terms are not reduced by fills, so a pending replace stays conservatively
reserved. An entry closes when its live leaves reach 0 and no replace is pending. While a replace is
pending, it stays until the answer. Closing releases whatever Q and R remain. A position entry is freed
when its net, open buy and open sell are all zero. A freed way reads with valid 0, and its other fields are undefined.

The contract multiplier is the only instrument field a report uses. It prices the executed notional
of a fill and the new live U of an exchange ack or reject of a replace (U = \|p\| x multiplier,
N = leaves x U). It is read from the row of the report's instrument in force at the report's
configuration read (see Shadow commit and staging), and the row's valid bit is not checked. An
instrument field at or above the instrument count, which only an entry written through the table
window can hold, gives a multiplier of 0. A fill's release f x U uses the U held in the entry.

Positions, credit and rate limits
---------------------------------

The position table is a 4-way set-associative table keyed by (account, instrument) holding the signed
net position and the open buy and open sell quantities (48 bits each). A new order that finds no
entry takes a free way, or is rejected with POSITION_SET_FULL.

Net lies between -2^47 and 2^47 - 1, and open buy and open sell between 0 and 2^48 - 1. No event
wraps them:

- The position checks (0x26 to 0x28) use a long limit of at most 2^47 - 1 and a short limit of at
  most 2^47. A larger limit in the account row is taken as that value, and the row keeps the value
  written. An order that passes them therefore leaves open buy and open sell in range, and the fills
  of accepted orders keep net in range.
- A fill that would take net past its range sets it to 2^47 - 1 or -2^47. Executed notional, leaves
  and the overfill count take the whole fill as usual. Only overfills and rows written through the
  table window lead there.
- A report whose change would take open buy or open sell below 0 sets it to 0, and one that would
  take it above 2^48 - 1 sets it to 2^48 - 1. Open buy and open sell are otherwise sums of Q over at
  most 65,536 entries, so only rows written through the table window lead there.
- Every event limits the values it leaves before the next event sees them. An order that follows
  such a report in the same window starts from the limited values, and its position checks use
  them.

No flag or counter marks a limited value. Where no value was limited, every position equals accepted
open quantity plus fills minus releases. A limited value differs from that sum by the amount cut
off, and later events move it on from the limited value.

Account state holds open notional and executed notional (96 bits each) and the account token bucket.
Credit used is open notional plus executed notional.

Each session and each account has a token bucket. The level is a fixed-point number of tokens with 32
fraction bits, the rate is in tokens per ns with 32 fraction bits, and the burst is in whole tokens.
Every order that is not rejected with FRAMING, BAD_FIELD or GATE_DISABLED uses its buckets as
follows:

- elapsed = tod at t0 minus the bucket time, modulo 2^64. An elapsed value of 2^63 or more is a step
  backwards and counts as 0, so it refills nothing but the level is still clipped to the burst.
- level' = min(level + elapsed x rate, burst x 2^32), computed exactly.
- A new order or replace passes when level' is at least 2^32, and takes 2^32 if it is accepted. A
  cancel never takes a token.
- The bucket is written back with level' (less the token taken) and bucket time = tod at t0. This
  holds for an accepted order and for an order rejected with any other reason.

An order rejected with FRAMING, BAD_FIELD or GATE_DISABLED neither refills nor writes its session
bucket or its account bucket. Both keep the value of the decided state before it, and a READ of the
account state row returns that value. The next order that uses the bucket refills it over the whole
time since the bucket time left by the last order that used it, or by a WRITE of the row. It does so
at the rate and burst in force for that order, so a rate or burst committed while the gate was
disabled applies to the whole disabled interval. If that order's tod is behind the bucket time (an
elapsed value of 2^63 or more), it refills nothing and writes its own tod as the bucket time.

The session bucket is used only when the session field is below 32, and the account bucket only when
the account field is in range. The rate and burst are those in force for the order.

Kill
----

There are kill bits at three levels: one global bit, one per session and one per account. An order is
rejected with the kill reason of the first level (global, session, account) whose bit covering the order
was set in cycle t0 + 1. This applies to every order type.

- A kill bit written over AXI4-Lite takes its new value, set or clear, from the second cycle after
  the cycle in which the write was accepted (the later of the aw and w handshakes, tw). An order is killed by it exactly when
  t0 >= tw + 1.
- ``kill_pin`` sets the global bit through a two-flop synchronizer. If the pin is first sampled high at
  the clock edge ending cycle tp and held high for at least two cycles, an order is killed by it
  exactly when t0 >= tp + 2. A shorter pulse may be missed. The bit stays set until it is cleared
  over AXI4-Lite while the pin is low.

Every order arriving four or more cycles after a kill is therefore rejected.

A new kill (a bit going from 0 to 1) starts the cancel-all walker. It visits the open-order sets in
windows with an idle report slot, at most one visit per window. A visit marks at most one valid entry
of a killed scope whose cancel requested and cancel pending flags are both 0 (an entry with a client
cancel in flight is left to that cancel), in the lowest such way. It sets the entry's cancel requested
and cancel pending flags and sends a gate cancel on egress and an audit record. The walker changes no
exposure; the exchange's cancel ack releases it.

The walker does not wait for one visit's result before it launches the next. It takes one set after
the other, and the result of a visit comes back five windows after the visit took its slot, with the
number of markable entries that the set still holds after the visit. When the last visit launched to
a set reports r > 0 entries left:

- every visit launched after it is dropped, so it marks nothing and sends no gate cancel,
- the next r visits go to that set,
- the walk then goes on with the set after it, so the sets of the dropped visits are visited again.

A set with no markable entry therefore costs one visit. A set whose first visit of a lap finds k >= 2
markable entries costs at most k + 3 visits more than that: k - 1 visits to the set and up to four
dropped visits. A client cancel that takes the entry a visit would mark, accepted earlier in the
visit's own round, can leave the visit with nothing to mark. Its result still counts what is left, so
the set costs at most five visits more and its entries are marked in the same lap.

A walk ends after one full lap that began once every order that arrived before the newest kill had
applied. Every visit launched in or after the cycle in which the kill bit goes to 1 applies after all
of those orders, so the lap begins with the set that the walker takes next in that cycle. The walk ends
when it has launched a visit to every set of the lap, every visit has returned and none has left
entries to revisit. A kill during a walk extends the walk, so no open order of a killed scope is
missed.

Two events rearm the walker while any kill bit is set: an exchange reject of a cancel and an accepted
WRITE of the open-order table. A rearm starts another lap in the same way as a new kill, with the set
that the walker takes next in the cycle of the rearm, or starts a walk at set 0 when no walk runs. The
walk then ends one full lap after the newest kill or rearm.

- A cancel reject rearms in the cycle in which its result reaches the walker, 18 cycles after the last
  cycle of the window in which the report arrived.
- A WRITE rearms in the cycle in which it takes its report slot, the last cycle of that window. No
  visit is launched in that cycle, and every visit launched later applies after the WRITE and sees the
  written row. Every accepted WRITE of the open-order table rearms, whatever row it writes, and a
  refused command never does. The kill bits cannot be cleared while the command waits, because the
  AXI4-Lite port takes one write at a time, and a kill from ``kill_pin`` starts a lap of its own.

A walk that starts while no walk runs begins at set 0 and takes the sets in ascending order, wrapping
from the last set to set 0 when it is extended. Gate cancels leave in the order of the visits that
marked their entries, and the visits that are not dropped go through the sets in ascending order,
staying on a set until it has nothing left to mark. For one kill with no rearm during the walk, the
gate cancels therefore leave in ascending order of the set index of their (session, client order id),
and those of one set leave in ascending way order unless a client cancel takes an entry as described
above. Each later kill or rearm can add one return through set 0.

The walker makes no visit before init is done, so the visits of a walk started by a kill during init
begin in the first idle report slot after init. A state-table command takes an idle report slot
ahead of a visit. A WRITE of an open-order entry replaces its flags too. After a WRITE that rearms the
walker, every valid entry with both cancel flags 0 whose scope is still killed when a visit of its set
samples the kill bits (below) is marked before the walk ends, and gets exactly one gate cancel from
the visits that apply after the WRITE, unless a later event closes the entry or sets one of its
cancel flags first. For an entry whose flags the WRITE clears, note that:

- a visit launched before the WRITE's slot applies before the WRITE, so when it has marked the entry,
  the entry gets a second gate cancel for the same client order id,
- a visit launched after the slot in the lap that was running may mark the entry, and the new lap
  then finds it marked.

A WRITE of an entry whose scope is not killed starts a lap that marks nothing for that entry, and a
WRITE while no kill bit is set starts nothing.

A visit taken in cycle E (the last cycle of its window) takes the kill bits of cycle E + 10 for the
ways it reads and those of cycle E + 12 for ways written in the round before its own. A kill bit that
changes between E + 10 and E + 12 therefore leaves it free whether that visit marks an entry of the
scope, and a visit taken up to 12 cycles before a kill bit falls can still mark an entry of that
scope. The count of entries left uses the kill bits of cycle E + 16.

A visit needs a credit, and the walker has eight, one per entry of its gate cancel queue. A visit takes
one when it is launched and returns it with its result when it marks nothing, otherwise when its gate
cancel leaves the queue for the egress skid buffer. No gate cancel is lost with egress stalled. At most
four visits are in flight when the walker launches the next, so it waits for a credit only while four
or more gate cancels wait in its queue.

STATUS.walking is 1 from the cycle after a new kill or rearm until the walk has ended and every gate
cancel it queued has been taken into the egress skid buffer, so a rearming WRITE sets it before the
command's write response. Gate cancels enter egress through the skid buffer, so with egress stalled
the bit stays 1 while a cancel of the walk still waits for room there. With egress ready,
STATUS.walking is 0 from the later of these two cycles at the latest:

- 20 cycles after the cycle in which the walk's last visit took its slot (the last cycle of its
  window),
- the first cycle in which the walk's last gate cancel is valid on egress, when the walk sends one.

When no order, report or table command arrives from the kill until STATUS.walking falls and egress is
ready, take a walk started from idle by a kill bit that goes to 1 at the end of cycle tr (tr = tw + 1
for a kill written in cycle tw), and let ts be the later of tr and the last cycle of init. The walk
launches a visit in every window that ends after ts, and STATUS.walking reads 0 from cycle
ts + 4V + 20 at the latest, where V is the number of visits: one per set plus the extra visits above.
A walk over a table with nothing to mark takes 16,384 visits at full size, about 154 us at 425 MHz.

The same bound holds from a rearming WRITE, with a walk running or not, when nothing else arrives from
the WRITE's slot until STATUS.walking falls and egress is ready. Then ts is the cycle in which the WRITE
takes its slot, and V counts every visit launched after ts, including those of a rewind by a visit
launched before ts.

A visit takes only a window whose report slot no report and no state-table command took. While a
report arrives in every window, the walker therefore launches no visit, marks no entry and makes no
new gate cancel, and a walk with a visit still to launch keeps STATUS.walking at 1, however long the
reports last. Both bounds above count from the report lane going idle. When a report arrives in
every window that ends after ts, up to the window that ends in cycle tq, and nothing arrives after tq
until STATUS.walking falls and egress is ready, STATUS.walking reads 0 from cycle tq + 4V + 20 at the
latest, with V counted as above.

Configuration registers
-----------------------

All registers are 32 bits, and address bits 1:0 are ignored. Every stored field is 0 after reset.
Reads of unmapped addresses and of write-only registers return 0 with OKAY. Writes to unmapped
addresses and to read-only registers are ignored with OKAY. Bits that a register does not store read
as 0. Reads of a shadow register return the shadow copy, which is active only after the next COMMIT.

The AXI4-Lite port takes one write and one read at a time. ``awready`` and ``wready`` each fall
after their own handshake and rise again in the cycle after the b handshake, and ``arready``
falls after its handshake until the read data has been taken. ``rresp`` is always OKAY, and
``bresp`` is OKAY or SLVERR.

.. list-table:: Registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x45524450
   * - 0x004
     - CONTROL
     - RW
     - bit 0 enable (0 after reset). While it is 0, every order is rejected with GATE_DISABLED or,
       with a framing error or bad field, with FRAMING or BAD_FIELD. A write accepted in cycle tw
       applies to orders with t0 >= tw + 1
   * - 0x008
     - STATUS
     - RO
     - bit 0 init done, bit 1 draining, bit 2 walking, bit 3 open staging bank
   * - 0x00C
     - EPOCH
     - RO
     - number of commits since reset
   * - 0x010
     - COMMIT
     - WO
     - a write with bit 0 set commits the open staging bank and the shadow registers, and one with
       bit 0 clear does nothing
   * - 0x014
     - KILL_GLOBAL
     - RW
     - bit 0 global kill
   * - 0x018
     - KILL_SESSION
     - RW
     - one kill bit per session
   * - 0x01C
     - KILL_ACCOUNT_INDEX
     - RW
     - bits 15:0 account selected for KILL_ACCOUNT
   * - 0x020
     - KILL_ACCOUNT
     - RW
     - bit 0 kill bit of the selected account. With an index at or above the account count, a
       write is ignored and a read returns 0.
   * - 0x024, 0x028
     - REF_MAX_AGE_LO, _HI
     - RW (shadow)
     - maximum reference age in ns, 64 bits
   * - 0x040
     - TABLE_SELECT
     - RW
     - bits 2:0 table id
   * - 0x044
     - TABLE_ROW
     - RW
     - bits 23:0 row (direct tables) or set, bits 25:24 way of a set-associative table (ignored
       for the other tables)
   * - 0x048
     - TABLE_COMMAND
     - WO
     - bits 3:0 command, 1 read, 2 write, 3 stage; the write response is given when the command is
       done
   * - 0x04C
     - TABLE_STATUS
     - RO
     - bit 0 busy, bit 1 error (last command refused)
   * - 0x080 to 0x0CC
     - TABLE_DATA
     - RW
     - 20 words of row image, row bit 0 in word 0 bit 0
   * - 0x100 + 16 s
     - SESSION_CONFIG
     - RW (shadow)
     - word 0 bit 0 enabled, word 1 rate, word 2 burst (low 16 bits), for session s
   * - 0x400 + 4 c
     - REASON_COUNT
     - RO
     - verdicts with reason code c (c = 0 counts accepts), for c below 64
   * - 0x500 + 4 t
     - REPORT_COUNT
     - RO
     - applied reports of type t, for t below 6 (0x518 and 0x51C read 0)
   * - 0x520
     - UNKNOWN_REPORTS
     - RO
     - reports that matched no entry
   * - 0x524
     - OVERFILLS
     - RO
     - fills above the live open quantity
   * - 0x528
     - AUDIT_DROPS
     - RO
     - audit records dropped
   * - 0x52C
     - WALKER_CANCELS
     - RO
     - gate cancels issued
   * - 0x530
     - MALFORMED_REPORTS
     - RO
     - reports with a framing error or bad field

Counters are 32 bits, wrap, and are cleared only by reset.

.. list-table:: Table ids
   :header-rows: 1

   * - Id
     - Table
     - Kind
   * - 0
     - instrument
     - configuration
   * - 1
     - account configuration
     - configuration
   * - 2
     - reference price
     - configuration
   * - 3
     - open orders
     - state
   * - 4
     - positions
     - state
   * - 5
     - account state
     - state

The read and write channels are independent, so a read can meet a write of the same register. Let
ta be the cycle of the ar handshake, tw the cycle in which the write is accepted (the later of the aw
and w handshakes) and tb the first cycle in which ``bvalid`` is high for that write. A read returns
the register as it stands in cycle ta + 1, and ``rvalid`` rises in cycle ta + 2 (ta + 3 for the
counter addresses 0x400 to 0x530). A write of any register other than COMMIT and TABLE_COMMAND
takes effect at the end of cycle tw + 1, and its tb is tw + 2.

.. list-table:: A read meeting a write of the same register
   :header-rows: 1

   * - Register
     - Read returns the written value or result when
     - Otherwise the read returns
   * - CONTROL, KILL_ACCOUNT_INDEX, TABLE_SELECT, TABLE_ROW, REF_MAX_AGE_LO and _HI,
       SESSION_CONFIG, TABLE_DATA (written over AXI4-Lite)
     - ta >= tw + 1
     - the value before the write
   * - KILL_GLOBAL, KILL_SESSION, KILL_ACCOUNT
     - ta >= tw + 1
     - the bits before the write
   * - TABLE_DATA after a READ command that completes with OKAY
     - ta >= tb - 1
     - the image before the command
   * - TABLE_STATUS after a TABLE_COMMAND write
     - ta >= tb - 1, with busy 0 and error 1 exactly when ``bresp`` was SLVERR
     - busy 0 and the previous error for ta <= tw, busy 1 and error 0 for tw + 1 <= ta <= tb - 2
   * - EPOCH, STATUS.open_bank and STATUS.draining after a COMMIT that is not refused
     - ta >= B - 1, where B is the boundary of Shadow commit and staging and tb = B
     - the values before the commit
   * - ID, COMMIT, TABLE_COMMAND, counters
     - no write changes what they read
     - ID 0x45524450, COMMIT and TABLE_COMMAND 0, each counter its count

A read accepted in the same cycle as a write (ta = tw) therefore returns the old value, and a read
accepted one cycle later (ta = tw + 1) returns the new one. Note also:

- A shadow register reads back the shadow copy, which a COMMIT leaves as it is.
- A refused or failed READ, every WRITE and every STAGE leave TABLE_DATA unchanged. Because the port
  takes one write at a time, no TABLE_DATA write can meet a running command.
- Every refused table command other than a STAGE into a full bank and a state-table command that
  finds no idle report slot answers at tb = tw + 2, so the interval tw + 1 to tb - 2 is empty for
  it.
- KILL_GLOBAL reads 1 while the kill pin holds the global bit, whatever was written (see Kill). A
  KILL_ACCOUNT write with an out-of-range index changes nothing.
- A counter read returns the count held in cycle ta + 1. Writes to counters are ignored.

Shadow commit and staging
-------------------------

Configuration changes while trading are staged and committed together at an epoch boundary.

- STAGE writes the whole TABLE_DATA image as one row of the instrument or account table into the
  open staging bank. STAGE of any other table is refused with SLVERR. A bank holds 64
  rows, and a 65th distinct row is refused with SLVERR. That refusal answers two cycles after the
  first phase-2 cycle at or after tw + 2, so between tw + 4 and tw + 7. Staging the same row again
  overwrites it.
- Session configuration and REF_MAX_AGE are written to shadow copies.
- COMMIT makes the open bank and the shadow copies active at the next window boundary B, which is
  the first phase-0 cycle at or after tw + 2 for a write accepted in cycle tw, and EPOCH increments
  there. The write response follows the boundary. An order or a report sees the new configuration
  exactly when its configuration read (the first phase-0 cycle after its arrival cycle) is at or
  after B, that is, when it arrives in cycle B - 4 or later. Each order therefore sees wholly old or
  wholly new limits, and an order and a report that arrive in one window see the same rows.
- The active bank's rows take effect at once for every read, and a drainer copies them into the
  tables in the background, one row per window. STATUS.draining is 1 until it is empty. A COMMIT
  of an empty bank leaves STATUS.draining at 0. A COMMIT while the active bank still drains is
  refused with SLVERR and changes nothing.
- READ of a configuration table returns the open bank's row if it is staged there, else the active
  bank's row if present, else the table row.
- WRITE of a configuration table writes the row directly. It is allowed only while CONTROL.enable is
  0 and nothing drains, and is refused with SLVERR otherwise. A report whose configuration read
  falls between the WRITE's tw and tb may see the old or the new row.
- READ and WRITE of a state table are events of the sequence (see Event order). READ returns the
  current value including every earlier event.
- A state-table command waits for a window whose report slot is idle. Reports come first, so the
  command is offered to the report slots of the 16 windows whose phase-0 cycle comes after tw, the
  cycle in which its TABLE_COMMAND write is accepted (the later of the aw and w handshakes). It takes
  the first of these slots in which no report arrived, ahead of a walker visit that wants the same
  slot, so its slot never depends on the walker or on egress. A command that takes the slot of
  window k receives its write response no later than the cycle after the last cycle of window k + 5,
  and a WRITE receives it exactly in that cycle. If none of the 16 slots is idle, the command gives
  SLVERR in the cycle after the last cycle of the 16th window, sets TABLE_STATUS.error and changes
  nothing, and a refused READ leaves TABLE_DATA unchanged. A command that takes the slot of the 16th
  window completes normally. A report stream at full rate is never slowed by a command.
- A state-table WRITE is refused with SLVERR when CONTROL.enable is 1 in cycle tw + 1, the cycle in
  which an order with t0 = tw samples it. The port takes one write at a time, so enable then stays 0
  until a CONTROL write accepted after the WRITE's response. Every order with t0 from tw to the cycle
  after that response is therefore rejected with GATE_DISABLED or an earlier reason, which covers
  every order of the WRITE's window and of the five windows after it. Every order with t0 before tw
  arrived in an earlier window and applies ahead of the WRITE. No order that uses a bucket meets the
  WRITE in the loop, and the first one after it reads the written bucket level and time together.
- A WRITE replaces the whole row with the TABLE_DATA image at its place in the sequence, the valid
  bit, keys, flags and bucket fields included. The row keeps nothing of the events placed before the
  WRITE, and every event placed after it starts from the written image. Those earlier events keep
  their effect on other rows, so a fill that a WRITE of its open-order entry takes back still counts
  in the position, the account state, the counters and the audit stream. Every report of a window
  before the WRITE's slot is placed before the WRITE. This includes a report that arrives after tw,
  because the WRITE waits for a window without one. A report of a later window is placed after it.
  The WRITE's slot is the window whose last cycle is 21 cycles before its write response.
  A valid open-order entry that software writes must have a position row for its account and
  instrument, and software must write that row when the table holds none. Open notional that a
  release would take below 0 is not specified until software rewrites the row.
- CONTROL.enable = 0 stops orders only. Reports go on changing state rows, and so do walker visits
  while a kill bit is set. A READ of a state row, a change by software and a WRITE of the result
  therefore undo every change that a report or visit placed between the READ and the WRITE made to
  the row. The reports lost are those of the windows after the READ's slot and before the WRITE's
  slot. A report changes an open-order entry when it applies to that entry, a position when it
  applies to an entry of its account and instrument, and an account state row when it applies to an
  entry of its account. Software can write a row back without such a loss only when enable was
  written 0 before the READ command and no report that changes the row arrives from the cycle in
  which the READ command is accepted to the WRITE's write response (the report stream held for that
  time, for example). An open-order entry must also be outside every killed scope.
- Every table command and every COMMIT with bit 0 set is refused with SLVERR until init is done. A
  COMMIT with bit 0 clear does nothing and answers OKAY, during init too. A refused command sets
  TABLE_STATUS.error, and a refused COMMIT leaves it as it is. A command value other than 1 to 3, a
  table id above 5 and a row or set at or above the table's depth are refused too.

Table rows
----------

Row images are read and written through TABLE_DATA with bit 0 of the row in bit 0 of word 0. A READ
that completes with OKAY sets the TABLE_DATA bits above the row to 0.

.. list-table:: Instrument row (244 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - valid
   * - 24:1
     - contract multiplier
   * - 56:25
     - tick size
   * - 97:57
     - tick reciprocal
   * - 129:98
     - lot size
   * - 162:130
     - lot reciprocal
   * - 170:163
     - restricted, one bit per account class
   * - 178:171
     - short-sell restricted, one bit per account class
   * - 179
     - collar in basis points
   * - 211:180
     - collar buy
   * - 243:212
     - collar sell

.. list-table:: Account row (340 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - valid
   * - 3:1
     - account class
   * - 35:4
     - maximum quantity
   * - 99:36
     - maximum notional
   * - 195:100
     - credit limit
   * - 243:196
     - long limit
   * - 291:244
     - short limit
   * - 323:292
     - account bucket rate
   * - 339:324
     - account bucket burst

.. list-table:: Reference price row (105 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - valid
   * - 40:1
     - price
   * - 104:41
     - stamp (tod of the update)

.. list-table:: Open-order entry (467 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - valid
   * - 5:1
     - session
   * - 69:6
     - client order id
   * - 85:70
     - account
   * - 101:86
     - instrument
   * - 102
     - side (1 sell)
   * - 103
     - acknowledged
   * - 104
     - replace pending
   * - 105
     - cancel pending
   * - 106
     - cancel requested
   * - 146:107
     - live price
   * - 178:147
     - live leaves
   * - 242:179
     - live U
   * - 338:243
     - live N
   * - 370:339
     - requested leaves
   * - 466:371
     - requested N

.. list-table:: Position entry (177 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - valid
   * - 16:1
     - account
   * - 32:17
     - instrument
   * - 80:33
     - net (signed)
   * - 128:81
     - open buy
   * - 176:129
     - open sell

.. list-table:: Account state row (304 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 95:0
     - open notional
   * - 191:96
     - executed notional
   * - 239:192
     - bucket level
   * - 303:240
     - bucket time

Set index
---------

The set index of both set-associative tables is an XOR fold of the key: bit i of the key is XORed into
bit (i mod b) of the index, where b is log2 of the set count.

- Open orders: the key is {session (5 bits), client order id (64 bits)}, client order id in the low bits.
- Positions: the key is {account field (16 bits), instrument field (16 bits)}, instrument in the low
  bits.

Within a set, a new entry takes the lowest free way.

Audit
-----

Every order verdict, every report and every gate cancel produces one audit record of two beats
(beat 0 is bits 255:0). Records are in the order the events are applied. A record is written into a
16-beat FIFO when it has room for both beats. Otherwise the record is dropped, AUDIT_DROPS counts it,
and the next record written has the gap flag set. The gate never waits for the audit sink. With
``m_audit_tready`` held high, the records of the events of window W, walker visits included, have
been transferred by the end of window W + 6.

.. list-table:: Audit record (512 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 1:0
     - kind: 0 verdict, 1 report, 2 gate cancel
   * - 2
     - gap
   * - 10:3
     - reason: the verdict's reason; for a report 0 when applied, UNKNOWN_ORDER when unmatched,
       FRAMING or BAD_FIELD when malformed; 0 for a gate cancel
   * - 14:11
     - event type: low 4 bits of the order type or report type (1 for a gate cancel)
   * - 18:15
     - request answered, low 4 bits (reports), else 0
   * - 23:19
     - session (low 5 bits of the field)
   * - 39:24
     - account field
   * - 55:40
     - instrument field
   * - 119:56
     - client order id
   * - 151:120
     - sequence number of the order, report or gate cancel
   * - 159:152
     - low 8 bits of the epoch in force at the event's first phase-0 cycle after arrival
   * - 223:160
     - timestamp: tod at arrival (gate cancel: tod in the cycle its visit took the report slot)
   * - 271:224
     - worst-case position before, signed
   * - 319:272
     - worst-case position after, signed
   * - 415:320
     - credit used before
   * - 511:416
     - credit used after

The worst-case position is net + open buy for the buy side and open sell - net for the sell side. It
is taken on the side of the entry for a report and for a cancel or replace that matches its entry,
and on the order's own side otherwise. It is computed exactly from the stored position, with net
signed and open buy and open sell unsigned, and both audit figures are saturated to the signed
48-bit range. A value above 2^47 - 1 is given as 2^47 - 1, and no flag marks it. A value below -2^47
cannot occur. Credit used is open notional plus executed notional of the account, saturated at
2^96 - 1. For a rejected order after equals before. For an order rejected with a code from 0x01 to
0x06, an unmatched or malformed report, and a gate cancel, all four figures are 0.

Where requests meet
-------------------

- Two events on the same open order, position or account in one window or in adjacent windows: the
  later sees the earlier's decided effect (Event order). Examples are a fill and a replace of one order in
  the same window in either order, and back-to-back orders on one position.
- A report and an order in the same cycle: the report applies first.
- A fill and then a replace of the same order in one window: the replace's dQ and dR are taken
  against the filled entry, and its position and credit checks apply only when they are positive,
  even when earlier fills have taken the account over its credit limit.
- A reference price update and an order: see Reference price beat.
- A COMMIT and orders or reports: see Shadow commit and staging. A configuration READ meeting a
  drain sees the active bank's row until it has been written, so it never sees an older value.
- A state table register access and traffic: the access is one event in the sequence, placed after
  every event of the windows before its slot (Event order). Its order relative to the order of its
  own window is free. A WRITE takes back what earlier reports did to its row, and every order that a
  WRITE can meet in the loop is rejected with GATE_DISABLED, so it leaves the written buckets alone
  (see Shadow commit and staging).
- A kill and the walker: see Kill. A kill bit cleared during a walk stops further marks for that
  scope; entries already marked keep their flags.
- A WRITE of the open-order table and the walker: while any kill bit is set, the WRITE starts another
  lap in the cycle in which it takes its report slot, and every visit of that lap sees the written row
  (see Kill).
- A configuration WRITE during traffic is refused, so it never meets an order.
- An AXI4-Lite read and a write of the same register: see Configuration registers.
