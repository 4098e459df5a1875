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

``erd_table_pipeline.m`` runs the state tables through the exposure loop
round by round. The two events of window W (the order and the report-lane
event) apply together in round W+4, and every table access in a round keeps
its cycle:

* phase 0: the history push of round W+3's final images (L4), the L0
  resolve of the round from the rows captured at W+3 and the bypass of round
  W+3, and the order-lane array read of window W+2,
* phase 1: the report-lane array read and the W+3 history lookup, which
  takes the youngest history entry per way over the rows read at W+2,
* phase 2 and 3: the order-lane and report-lane array writes of round W+3,
* end of phase 3 (L3): the decision, the accept and reject images of both
  lanes and the round's writes.

It contains the open-order set (two ways), the position set (one way) and
the account row of one account, each with its array rows, its four-entry
write history (an age-ordered shift register, oldest evicted first) and the
bypass. Inside the round the earlier arrival applies first and the report
lane wins a tie. The later event's pre-image of every table is the earlier
event's post-image, way-valid bits included. When the order is first, the
report's effects are computed on both of its outcomes and the decision picks
one. A rejected later order writes its checkpoint, the earlier event's
post-image, to the ways it would have changed. When both events write one
way, only the later image is pushed and written. A fill followed by a
replace of the same order in one round is checked as the loop does it, on
the L0 entry with two sums per check, each pair gated by the change against
the filled entry being positive.

Each round draws an order (new, cancel or replace), a report-lane event
(partial or full fill, cancel ack, ack of a replace, walker visit) and their
arrival order. Three client order ids K0 and K1 on one instrument and K2 on
another fall in the one open-order set. Quantities are 1 or 2 lots, prices 1
or 2 with a multiplier of 1, fills execute at price 2, the long limit is 3
and the credit limit 4. Orders are buys.

A serial machine applies the same events in arrival order with the rules of
the specification. The model checks that:

* the L0 pre-image of every round equals the serial state before the round,
* every verdict and reason equals the serial one, and the round's final
  images equal the serial state after it,
* the youngest copy of every row (unpushed round, history, array) equals
  the serial state, and the array equals it once the round's writes have
  landed,
* one event writes at most one way of each table, and both lanes read the
  same rows,
* no state is stuck (Rumur deadlock check).

Results
-------

The numbers come from ``make model`` and ``make model-variants`` with this
fragment included, on an 8-core host with two verifier threads per run (one
for the runs that must find a counterexample). The time is the wall time of
the verifier alone.

==========================  ===========================================  ========  ==========  =======
run                         setting                                      result    states      time
==========================  ===========================================  ========  ==========  =======
order_protocol              rules as specified                           passes    124,224     3 s
table_pipeline_cancel       new, cancel, fill, cancel ack, walker visit  passes    365,818     123 s
table_pipeline_replace      new, replace, fill, cancel ack, replace ack  passes    98,226      33 s
==========================  ===========================================  ========  ==========  =======

The replace run has only K0 and K1, which keeps it inside the limit. With
every event kind in one run the pipeline model explored 920,000 states in
300 s on one thread with 576,000 still queued, so it is split as above.
``make model`` took about three minutes and passes.

The specification adopted the rule change for P1 below, so the first
variant keeps the earlier rule and must find P1. The pipeline variants run
with new orders, fills and cancel acks only (the replace variants use the
event kinds of the replace run) and each puts back one fault of an earlier
loop or of the plan.

=====================================  =================================================  =======================  ==========  =======
variant                                setting                                            result                   states      time
=====================================  =================================================  =======================  ==========  =======
protocol_cancel_rule_before            walker cancel rule before the P1 change            finds P1                 61,758      1 s
protocol_unexpected_counted            unexpected reports applied, not errors             passes                   124,224     2 s
protocol_literal_replace               literal replace, change for P1                     passes                   145,636     2 s
protocol_request_takes_fills           fills reduce requested terms, P1 change            passes                   122,368     2 s
protocol_request_takes_fills_literal   the same with a literal replace                    finds P2                 8,769       < 1 s
protocol_key_reuse                     key reused, change for P1, channels of 3           finds P3                 14,774      < 1 s
protocol_key_reuse_exchange_rejects    the same, exchange rejects a used key              passes                   633,599     10 s
pipeline_lookup_before_push            lookup samples before round W+2 is pushed          finds T1                 219         < 1 s
pipeline_forward_unlanded              forwarding skips landed history writes             finds T2                 2,743       1 s
pipeline_history_3                     history of 3                                       passes                   15,727      3 s
pipeline_history_2                     history of 2                                       finds T3                 7,598       2 s
pipeline_no_drop                       both writes to one way kept                        finds T4                 324         < 1 s
pipeline_select_by_key                 cross-lane selects on equal keys only              finds T5                 37          < 1 s
pipeline_checkpoint_own_image          rejected later order writes its L0 pre-image       finds T6                 124         < 1 s
pipeline_replace_pre_fill              replace after a fill uses the pre-fill N           finds T7                 108         < 1 s
pipeline_replace_ungated               two-sum checks without the positive-change gate    finds T8                 450         < 1 s
pipeline_fill_live_release             fill releases live terms, closes at zero leaves    finds T9                 35          < 1 s
=====================================  =================================================  =======================  ==========  =======

``make model-variants`` took about three minutes and passes.

We also ran the protocol model with deeper channels and more kill changes.
At a channel depth of 8 the state count is the same as at 7 (384,502 with
unexpected reports applied, 124,224 with the change for P1), so the depth of
7 cuts no behaviour out. With the change for P1, four and five kill changes
per order life pass as well (163,804 and 200,428 states).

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

The loop as planned passes both runs. The variants show which of its rules
the result depends on, and each failing case is a directed test. In every
test one session and account send buys, the multiplier is 1, the long limit
is 3 lots, the credit limit is 4 and fills execute at price 2. K0 and K1
trade one instrument, and K0, K1 and K2 share one open-order set, which a
test at four ways fills with two more keys of that set first. Window W+k is
k windows after the first order.

T1 is a lookup that samples the history too early. Round W+2 pushes its
final images at phase 0 of W+3, and the W+3 lookup must see them, because
the array read at W+2 missed them and the bypass holds only round W+3. A new
buy of K0 (1 lot at 1) is accepted in window W, window W+1 is idle, and a
second new buy of K0 in window W+2 must be rejected as a duplicate. The
faulty loop accepts it.

T2 is forwarding that skips landed writes. A write of round W+1 lands at W+2
phase 2, after the W+2 read, so its history entry is still needed although
it has landed. A new buy of K0 is accepted in window W, windows W+1 and W+2
are idle, and a new buy of K0 in window W+3 must be rejected as a duplicate.

T3 is a history that is too short. With two entries, window W+4 misses K1 in
this sequence: K0 new (W), K1 new at phase 0 and a 1-lot fill of K0 at
phase 1 (W+1), K0 new again (W+2), idle (W+3), full fill of K1 (W+4). The
fill must match K1 and leave net 2, open buy 1, open notional 1 and
executed notional 4. One set of two ways cannot need more than three
entries, so the model does not show the need for the planned four, which
comes from writes to other sets.

T4 is a pair of writes to one way. A new buy of K0 is accepted in window W.
In window W+1 a fill of K0 for 1 lot and a new buy of K0 arrive in the same
cycle. If both writes are kept, the fill's image lands at phase 3 over the
order's. The new K0 must stay open with open buy 1 and open notional 1.

T5 is a select on equal keys only (RL1). A new buy of K0 is accepted in
window W. In window W+1 a fill of K0 for 1 lot closes it and a new buy of K1
arrives in the same cycle or later. K1 must take the way K0 freed, as the
lowest free way. In a full set the same case with a cancel ack of K0 makes
the faulty loop reject K1 with ORDER_SET_FULL.

T6 is a checkpoint without the earlier report (RL2). A new buy of K0 for 2
lots at 1 is accepted in window W. In window W+1 a full fill of K0 and a new
buy of K0 for 1 lot arrive, the fill first or in the same cycle. The order
must be rejected with CREDIT_LIMIT (0 + 4 + 1 > 4), and afterwards net is 2,
open buy 0, open notional 0 and executed notional 4. The faulty loop writes
the order's L0 pre-image and loses the fill.

T7 is a replace after a fill of the same order that uses the pre-fill N
(RL3). A new buy of K0 for 2 lots at 1 is accepted in window W. In window
W+1 a 1-lot fill of K0 and a replace of K0 to 2 lots at 1 arrive, the fill
first or in the same cycle. The replace is accepted, leaving open buy 2 and
open notional 2, so a new buy of K1 for 1 lot in window W+2 must be rejected
with LONG_LIMIT. The faulty loop reserves 1 lot and 1 less and accepts it.

T8 is the same two-sum check without the gate on a positive change. A new
buy of K0 for 1 lot is accepted in window W. In window W+1 a 1-lot fill
closes K0 and a new buy of K0 for 2 lots is accepted. In window W+2 a 1-lot
fill of K0 and a replace of K0 to 1 lot at 1 arrive, the fill first. Credit
used is then 5, over the limit, but the replace adds nothing, so it must be
accepted. The ungated check rejects it with CREDIT_LIMIT.

T9 is a fill that releases live terms under a pending replace (RL5). A new
buy of K0 for 1 lot is accepted in window W. In window W+1 a replace of K0 to
1 lot at 1 arrives first and a 1-lot fill of K0 after it. The entry must stay
open with live leaves 0 and the replace pending, with open buy 1 and open
notional 1.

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
* The history push of a round happens at L4, phase 0 of the next round, and
  the W+3 lookup samples the history at phase 1, after that push (T1).
* The youngest history entry of a way wins whether its write has landed or
  not (T2).
* A rejected later order writes its checkpoint, the earlier event's
  post-image, to every way it would have changed, so the drop of the earlier
  write never depends on the decision (T4, T6).
* In a fill then a replace of the same order in one round, each two-sum
  check applies only when the replace's change against the filled entry is
  positive. The plan's form without that gate rejects replaces that the
  specification accepts (T8).
* An event that writes nothing makes no history entry, and a walker visit
  uses the report lane with the same timing as a report. Its place against
  the order of its window is drawn both ways.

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
* The pipeline model has one set per table, a position set of one way and
  one account, and orders are buys. Sets of four ways and writes to other
  sets are not in it, so it cannot show the need for a history of four. The
  history is an age-ordered shift register instead of a ring with wrap-bit
  pointers, and an entry behind a younger write to its way is dropped from
  the state, because it can never be selected again.
* Events are drawn at L3, because with one set nothing earlier depends on
  them. Hashing, tag compares, static checks, token buckets, kill bits,
  register accesses, cancel rejects, the replace reject and the init
  sequencer are not modelled.
* The arithmetic is exact on small numbers and says nothing about timing.
  Executed notional saturates at 5 instead of 2^96 - 1 to keep the state
  finite. An exchange fill never exceeds the live leaves, and the ack of a
  replace carries the requested price and never more than the live leaves.
* Replace and cancel run in different runs, so a replace never meets a
  client cancel or a walker visit in the model.
