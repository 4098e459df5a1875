Protocol models
===============

Two Rumur (Murphi) models check the open-order protocol and the state table
pipeline before the exposure loop RTL is written. Both live in ``dv/murphi``
and ``make model`` runs them (the fragment is ``dv/murphi/model.mk``). A
second target, ``make model-variants``, reruns them with the rule changes and
environment assumptions discussed below and checks that each one still gives
its known result, so every counterexample stays reproducible.

Each run rewrites the constants at the top of the model, generates C with
``rumur --threads 2`` (one thread for a run that must find a known
counterexample, so the search is breadth first and the trace is the
shortest), compiles it with ``cc -O2 -mcx16`` and runs it under a 300 s
limit. A run that cannot be built, reports an unexpected result or hits the
limit fails.

Order protocol model
--------------------

``erd_order_protocol.m`` follows one open-order entry through its whole life.
It contains:

* the gate's entry with valid, acknowledged, replace pending, cancel pending
  and cancel requested, live terms and requested terms (price and leaves, with
  U = price and N = leaves x price, the multiplier being 1),
* a client that sends new, cancel and replace requests whenever the gate
  would accept them (a request the gate rejects has no effect, so it is left
  out),
* the exchange's real order (open, price, leaves) with every answer it may
  give: ack or reject of a new order, cancel ack, reject of a cancel (also of
  a live order), an ack of a cancel ahead of its cancel ack, ack or reject of
  a replace carrying the live terms, partial and full fills, and unsolicited
  cancels,
* an ordered client to exchange channel and an ordered exchange to gate
  channel, seven messages deep each,
* a kill bit that can be set, released and set again in one order life, and
  the cancel-all walker as a lap bit that a kill or the cancel reject rule
  sets. A visit marks the entry or ends the lap, and it needs a free channel
  slot, which stands for the cancel queue credit.

Leaves run from 0 to 3 and prices take two levels. When everything has
drained, a rule starts the next order life from the initial state.

The model checks these properties:

* the reserved quantity Q never falls below the exchange's open quantity, and
  the reserved notional R never falls below the exchange's open notional,
* when the exchange's order is closed and both channels are empty, the entry
  is closed,
* when both channels are empty and the entry is valid, the entry's live terms
  equal the exchange's terms and no pending bit is set,
* while a kill is in force and the order is live at the exchange, a cancel is
  in flight, or the walker will mark the entry on its next visit, or a cancel
  reject is in flight that will start another lap. The walker visit stays
  enabled until it marks, so under weak fairness the order gets its cancel
  request,
* a report that the entry does not expect is an error (see the table below),
* from every reachable state both channels can drain (Rumur liveness), and
  no state is stuck (Rumur deadlock check).

A report for an entry that is not valid is counted and changes nothing, as
the specification says, so it is expected in every state. For a valid entry
the model expects:

=================================  ==========================================
report                             expected when
=================================  ==========================================
ack or reject answering new        acknowledged is 0
ack or reject answering replace    replace pending is 1
ack or reject answering cancel     cancel pending is 1
cancel ack                         cancel pending is 1
fill                               acknowledged is 1 and fill <= live leaves
unsolicited cancel                 acknowledged is 1
=================================  ==========================================

Table pipeline model
--------------------

``erd_table_pipeline.m`` runs one set of two ways of one state table cycle by
cycle on the fixed four-slot schedule. It contains:

* 4-cycle windows, with orders reading the array at W+2 phase 0 and reports
  at phase 1,
* the history lookup in the two cycles before the event's own sub-slot (W+3
  phases 2 and 3 for sub-slot A, W+4 phases 0 and 1 for sub-slot B) and the
  bypass of the sub-slot immediately before it,
* the apply in sub-slot A or B of W+4 in arrival order, with a report ahead of
  an order that arrives in the same cycle,
* the array write at W+5, orders at phase 2 and reports at phase 3, dropped
  when the history holds a younger write to the same way,
* an 8-entry write history, oldest evicted first.

Every window draws whether an order, a report, both (in either arrival order)
or nothing arrives. Each event then reads, looks up and applies, and at apply
it draws whether it writes way 0, way 1 or nothing. Walker visits and
register accesses ride the report lane with the same timing, so the report
lane covers them.

Every write adds one to a way. The model checks that each event's operand on
both ways equals what a serial machine applying the events in arrival order
holds, once after the lookup (history and array read together, before the
bypass) and once at apply. It also checks that the youngest history entry of
each way, or the array row when there is none, always equals the serial value,
that the array equals it whenever no write is pending, that no history entry
is evicted before its write has landed, and that no write lands after a
younger write to the same way. Covers confirm that a report in sub-slot A and
an order in sub-slot B of one window do write the same way, and that both
bypass paths deliver a value the lookup did not have.

Results
-------

The numbers come from ``make model`` and ``make model-variants`` with this
fragment included, on an 8-core host with two verifier threads per run (one
for the runs that must find a counterexample). The time is the wall time of
the verifier alone.

==========================  =============================  ====================================  ==========  =======
run                         setting                        result                                states      time
==========================  =============================  ====================================  ==========  =======
order_protocol              rules as specified             passes                                124,224     2 s
table_pipeline              as designed, history of 8      passes                                1,583,692   61 s
==========================  =============================  ====================================  ==========  =======

``make model`` took about a minute in total and passes. The specification adopted the rule change
for P1 below, so the first variant keeps the earlier rule and must find P1.

=====================================  =========================================  ============================  ==========  =======
variant                                setting                                    result                        states      time
=====================================  =========================================  ============================  ==========  =======
protocol_cancel_rule_before            walker cancel rule before the P1 change    finds P1                      18,342      < 1 s
protocol_unexpected_counted            unexpected reports applied, not errors     passes                        384,502     6 s
protocol_literal_replace               literal replace, change for P1             passes                        145,636     3 s
protocol_request_takes_fills           fills reduce requested terms, P1 change    passes                        122,368     2 s
protocol_request_takes_fills_literal   the same with a literal replace            finds P2                      8,769       < 1 s
protocol_key_reuse                     key reused, change for P1, channels of 3   finds P3                      14,774      1 s
protocol_key_reuse_exchange_rejects    the same, exchange rejects a used key      passes                        633,599     8 s
pipeline_history_6                     history of 6                               passes                        935,916     18 s
pipeline_history_5                     history of 5                               finds T4                      257,072     7 s
pipeline_lookup_at_w3                  lookup at W+3, own window bypass only      finds T1                      9,078       < 1 s
pipeline_forward_unlanded              youngest write not yet landed wins         finds T2                      41,400      1 s
pipeline_no_drop                       no write dropped                           finds T3                      40,306      < 1 s
=====================================  =========================================  ============================  ==========  =======

``make model-variants`` took 80 s in total and passes.

We also ran the protocol model with deeper channels and more kill changes.
At a channel depth of 8 the state count is the same as at 7 (384,502 with
unexpected reports applied, 124,224 with the change for P1), so the depth of
7 cuts no behaviour out. With the change for P1, four and five kill changes
per order life pass as well (163,804 and 200,428 states). The pipeline model
also passes with a saturation limit of 1 instead of 2 (957,360 states).

Findings in the order semantics
-------------------------------

P1 is a second cancel that the entry cannot count, and it fails the run with
the rules as specified. A client cancel is pending when a kill arrives. The
walker marks the entry because cancel requested is 0, so a second cancel goes
to the exchange. The exchange refuses the first cancel, and the reject clears
cancel pending and cancel requested although the walker's cancel is still out.
The cancel ack for it then arrives with cancel pending clear. Exposure stays
covered (the variant that applies such reports passes every other property),
but the entry no longer counts its open cancels, and the walker can send a
third cancel for an order that already has one out.

The specification now has the walker mark only an entry whose cancel pending
and cancel requested are both 0, and every reject of a cancel clears cancel
requested and, while any kill is set, starts another walker lap. Cancel
requested then only labels a cancel as gate-originated.

The directed test accepts a new order of 1 lot and a client cancel for it,
kills its account, and then sends the exchange ack of the new order, a reject
answering the cancel and a cancel ack. With the change, the walker emits no
cancel before the reject and exactly one gate cancel after it, the cancel ack
releases and closes the entry, and the walker cancel counter reads 1. With
the rules as specified, the walker emits its cancel before the reject and the
cancel ack arrives with cancel pending clear.

P2 is an under-reservation that the specification already avoids. If fills
were also taken from the requested leaves of a pending replace, the
reservation would be exact only for an exchange that takes, from the replace
quantity, every fill the gate had not applied when it accepted the replace
(FIX-style total quantity). An exchange that sets the open quantity to the
replace quantity as sent would then hold more than the gate reserves, from
the moment it applies the replace until its ack arrives. The specification
leaves the requested terms unchanged by fills, and with that rule the model
passes for both exchange behaviours. The reservation is conservative by the
filled quantity until the answer arrives.

The directed test accepts a new buy of 2 lots and acks it, accepts a replace
to 2 lots, and then sends a fill of 1 lot (executed before the exchange saw
the replace) followed by the replace ack carrying 2 lots. After the fill the
open buy quantity must still read 2 (a gate that also reduced the requested
leaves would read 1), and after the ack it reads 2.

P3 is a reused client order id. Reports carry no order generation, so after
the gate closes an entry, a late answer to a request of the old order matches
a new order with the same key. In the trace a new order and a replace are
accepted, the exchange rejects the new order and the gate closes the entry,
the client reuses the key for a new order, and the exchange's reject of the
old replace (carrying leaves 0) closes the new entry. The exchange then acks
the new order, which is live with nothing reserved. No rule of the gate can
tell the two orders apart, so the specification forbids reusing a client
order id within a session while the exchange may still report on the earlier
order, and an exchange that rejects a reused id also keeps the gate covered
(the variant with that exchange passes, although stale answers still reach
the new entry).

The directed test is the sequence above. Its expected result is the one the
specification states for a reused key, and it belongs with the
specification's assumption on client order ids.

Findings in the pipeline
------------------------

The pipeline as designed passes with a history of 8 and also of 6 entries. The
variants show which rules it depends on, and each failing case is a directed
test for the RTL.

T1 is a lookup made too early. If an event looks up the history at W+3 phase 2
whatever its sub-slot and bypasses only its own window's sub-slot A, it
misses the previous window's sub-slot B. In the test, in window W an order on
another position arrives first and the cancel ack of a 60-lot open buy
arrives after it, so the report applies in sub-slot B. In window W+1 a new
buy of 50 arrives alone on that position, with a long limit of 100. The order
must be accepted and the open buy quantity must then read 50.

T2 is forwarding that skips landed writes. If forwarding takes the youngest
history entry whose write has not landed, an event that read the array before
that write landed falls back to its stale read. In the test, a new order of
10 lots is accepted alone in window W. In window W+2 another order arrives
first and a fill of 10 lots for the new order after it. The fill read
the array at W+4 phase 1, before the order's write landed at W+5 phase 2, and
looks up at W+6. It must match the order (net 10, open buy 0) and must not be
counted as a report for an unknown order.

T3 is a pair of writes out of apply order. If no write is dropped, a report in
sub-slot A writes at W+5 phase 3 after the younger order in sub-slot B has
written at phase 2. In the test, a fill and a replace of the same order arrive
in the same cycle, so the fill takes sub-slot A. Afterwards the entry must
hold both the fill's effect on the live leaves and the pending replace, and a
cancel of the order in a later window must see both.

T4 is the history depth. With 5 entries, the report in sub-slot B of window
W+3 misses the write of window W's order. In the test, windows W to W+3 each
carry an order and then a report. Window W's order writes a row of the table,
the next five events write other rows of the same table, and window W+3's
report touches the first row. It read the array at W+5 phase 1, before the
first write landed at phase 2, so the write must still be in the history as
its sixth youngest entry, and the report must see it.

Decisions made in the models
----------------------------

These choices were made in writing the models and belong in the
specification:

* The gate applies every request and report to the entry atomically in
  arrival order. The pipeline model checks that the loop gives this serial
  view.
* Gate cancels join the client to exchange channel in apply order. On egress
  a walker cancel can follow a client order that applied after it, but no
  client order on a marked entry can be accepted, so for one entry the two
  orders agree.
* The exchange processes a replace with the total-quantity rule in the main
  run (a variant takes the quantity literally), and answers a replace or
  cancel of a closed order with a reject (a replace reject carries leaves 0).
  A replace that leaves 0 open is acked with leaves 0 and closes the order.
* The first arrival of a window takes sub-slot A, so an event alone in its
  window takes A.
* A lookup compares against the history as it stands at the start of its
  first cycle. An applied write enters the history at the end of its
  sub-slot's second cycle, so nothing is inserted between the two lookup
  cycles. In one cycle the lookup samples before that cycle's array write.
* The drop decision at W+5 looks at history entries younger than the write's
  own entry. The event applying in sub-slot B during the report write at
  phase 3 is not yet counted, which is safe because its write lands later.
* An event that writes nothing makes no history entry.

What the models leave out
-------------------------

* The protocol model has one entry and one key. Set full, account and
  instrument mismatches, limits, rate limits, fill prices and executed
  notional are not in it, and the multiplier is 1. A key is reused only in
  the P3 variants, whose channels are 3 deep to finish in seconds. A kill
  changes at most three times in one order life.
* The exchange never overfills. A pending-cancel ack followed later by fills
  is not modelled, because the ack changes nothing at the gate, so the gate
  sees the same sequence as fills followed by the cancel answer.
* The pipeline model has one set of one table. Writes to other sets only add
  history entries, and writes to the other way of the set load the history in
  the same way. The history is an age-ordered shift register instead of a
  ring with wrap-bit pointers.
* The pipeline's control does not depend on data, so the pipeline model keeps
  each copy of a way (array row, history entry, operand, write in flight) as
  the number of applied writes it misses, saturating at 2. An entry behind a
  younger write to its own way can never be selected again, so its contents
  are dropped from the state. Both reductions keep every lost or out-of-order
  update visible.
* Arrivals are drawn when a window reaches W+2 and the written way is drawn at
  apply, because nothing before those points depends on them. Tag compares,
  the checkpoint and the init sequencer are not modelled.
