Exposure loop
=============

The exposure loop applies the order and the report-lane event of one window together, in round
W+4 of their arrival window W. The round spends its four cycles as four registered stages, L0 to L3,
one per phase. The earlier arrival applies first inside the round, and the report lane wins a tie
(``report_goes_first`` in ``erd_pkg``). Walker visits and register accesses ride the report lane
with arrival phase 3. The later event sees the earlier one through cross-lane selects. Round W+4
starts from the registered final images of round W+3, so every event sees the decided effect of
every earlier order and report.

The loop lives in two units. ``erd_order_table`` holds the open-order ways, their history, the
report effects (``erd_report_proc``) and the fill release product. ``erd_exposure`` holds the
position ways, the account state rows, their histories, the position and credit arithmetic and the
account bucket. Each unit keeps its own phase from ``erd_phase_ring``. The open-order and position
tables take their ways, slot mux, write history and L4 write-back from one module,
``erd_table_banks``. The account rows keep their own copy of that logic, because a rejected order
also writes its account bucket.

Schedule
--------

Every table sits behind ``erd_sram_sp``, which registers address, enable, write enable and write
data once per group of macros. A request presented in cycle t reaches the macros in cycle t+1 and
its read data is valid in cycle t+2. The table slot phases below are the phases in which a unit
presents its request, so all clients of a table move together and keep their order.

.. list-table:: Rounds of one window's events
   :header-rows: 1

   * - Round
     - Order lane
     - Report lane
   * - W+2
     - read request at phase 0, ways taken at phase 2
     - read request at phase 1, ways taken at phase 3
   * - W+3
     - phase 1: history lookup, merge with the ways read, per-way bits and chosen rows
     - as the order lane, on the second lookup port
   * - W+4
     - L0 resolve, L1 report effects and reservations, L2 sums and order flags, L3 images
     - L0 to L3 with the order
   * - W+5
     - L4 decision picks the images, L5 results; write request at phase 2
     - write request at phase 3

The write history of each state table holds the final images of rounds W+1 and W+2, two lanes
each, so it has four entries. Round W+2 pushes at phase 0 of W+3 and the lookups of window W run at
phase 1, so they see that push. Round W+3 comes from the bypass registers at L0.

Resolve
-------

Store-to-load forwarding follows High-Performance Superscalar CPU: Microarchitecture Analysis and
Design, section 8.3: per way, the youngest older write wins, landed or not, and the array row counts
only when nothing newer holds the way.

* W+3, phase 1. Each lane merges the ways it read at W+2 with the history (``erd_order_reduce``)
  and keeps per-way valid, key-match, account-and-instrument and markable bits and the rows it may
  need: the matched way, the way an access names, or for a visit the two lowest markable ways. Keys
  are unique in a set, so one row is enough for a key event.
* L2 and L3 of round W+3. Each final image of that round (the order's accept and reject images, the
  report lane's images for both outcomes) is compared with the keys and sets of the next round's
  events. The result is a few bits per image and next event: covers (same set, written or held),
  way, valid, match, same account and instrument, markable.
* L0. The decision of round W+3 arrives (``eval_otable_accept_l4``) and picks one image per lane.
  Per way the later image of round W+3 wins over the earlier one, both over the merged view
  (``erd_order_resolve``). Only bits and the chosen entries go on to L1.

A visit chooses among markable ways, and some of them may be covered by round W+3 images. The
merge therefore leaves out of the visit's candidates every way that round W+3 will cover in either
outcome of its order: the way a cancel or replace matched and the report's hit or named way. Round
W+3 covers those ways in both outcomes. A rejected cancel or replace holds its entry's pre-image, a
report ahead of it that closes or rewrites the entry covers the way with its own image, and an
access read holds the row it read. A new order leaves out no way. It writes a way that is free in
the merged view, which is never a candidate, or a way that the report ahead frees, which the
report's term leaves out already. A visit of the same set in round W+3 is not left out, and it can
take one candidate by marking it. The first markable way of the L0 view is therefore always held,
and so is the second unless a visit of the same set marked a candidate in round W+3.

The second markable way is needed only when a client cancel accepted earlier in the visit's own
round takes the first. A way counts as found only when L0 holds its row: it is covered by a round W+3
image or it is one of the two ways the merge kept. Otherwise the visit marks nothing. Its result still
counts every markable way left in the set, so the walker comes back to the set in the same lap (see
Walker visits).

The position table and the account rows resolve the same way with keys of account and instrument,
or the account index. Their sets are reduced to bits and one row when they are read.

Cross-lane selects
------------------

The later event's pre-image of every index it shares with the earlier event (the open-order set,
the position set, the account) is the earlier event's post-image, way-valid bits included.

* Report first. The report does not depend on the order, so it has one outcome. The order sees the
  report's image of its way (validity, key, cancel and replace pending, live terms), so a way the
  report freed is free for a new order and a cancel or replace of a closed entry is unknown.
* Order first. The report lane is computed for both outcomes of the order, and the decision picks
  one. The accept outcome sees the inserted entry (a report of the new key matches it, a visit may
  mark it), the cancel pending bit (a visit moves to its second candidate) or the requested terms of
  a replace (a fill then keeps the entry open and releases the change in the reservation).

The open-order table takes the lane compares behind these selects from the W+3 records and
registers them at the end of W+3: which event goes first, whether the two events share a set, and
whether a sound report names the key of a new order. The records move to W+4 on the same edge, so
the selects of a round start from flops.

Images and dropped writes
-------------------------

Checkpointed recovery follows High-Performance Superscalar CPU: Microarchitecture Analysis and
Design, section 4.6. Each event builds its image for both outcomes of the round's order, and the
images are registered at the end of L3 with the decision. A rejected order's image is its pre-image,
which includes the earlier report's change when both share a row. The exception is the account
bucket, which every well-formed order writes back with its refilled level and arrival time, taking a
token only on accept. An order rejected with GATE_DISABLED is left out. It writes no account image,
so its account row keeps the L0 pre-image, bucket fields included.

At L4 the decision picks the images for three uses: the bypass into the next round's L0, the history
push (earlier event on port 0, later on port 1) and the write data of W+5. When both events write one
index and way, only the later image is pushed and written, because it already holds both changes,
and the report lane's phase-3 write could otherwise land after the order's phase-2 write. A
rejected later order writes nothing to the open-order and position ways, so the earlier image stands
there. On the account row it writes its bucket and its pre-image, which is the earlier report's
image, unless it was rejected with GATE_DISABLED and writes nothing.

The account bucket time of the round's order is read in round W+3, before round W+3's images exist,
so ``erd_token_buckets`` takes the time of round W+3's order instead when that order wrote its
bucket on the same account. The session bucket time is forwarded in the same way from the orders
ahead of it that have not yet written the session flops. Nothing is forwarded from an order rejected with GATE_DISABLED, and nothing
from a report-lane WRITE of the account row, whose level reaches an order of the same or the next
round at L0 but whose time does not. Such an order is always rejected with GATE_DISABLED and writes
no bucket, because a WRITE is refused while the gate is enabled and the gate takes no CONTROL write
before the WRITE's response.

Fill release and reservations
-----------------------------

An entry reserves Q (quantity) and R (notional), the larger of live and requested terms while a
replace is pending. ``erd_report_proc`` and ``erd_order_apply`` hand ``erd_exposure`` each event's
reservation just before and after it (``reservation_t``) at L2, and ``erd_exposure`` adds the
changes to the positions and the account.

* The fill release f x U is made in L1 from radix-4 Booth rows of U, the live unit notional of the
  resolved entry (or of the order inserted earlier in the round), under the digits of f recoded in
  round W+3, and a Dadda tree down to a carry-save pair. L2 compresses that pair further with the
  other rows of each sum (Booth rows and Dadda compression as in section 6.2 of the same text). The
  live notional after the fill, N - f x U, takes one prefix add in L2.
* A fill's notional after is N - f x U, or the requested notional of a pending replace when that is
  larger. It is given as base, release and floor, and the compare of the two comes from the
  carry-save rows in L2.
* A replace after a fill of the same entry in one round takes over the report's starting point. Its
  notional after is max(N - f x U, N_new) and its credit check applies only when N_new > N - f x U.
  Under that condition the sum reduces to open + executed + N_new - R_before, so no carry-propagate
  form of the release is needed before the compare.
* Quantities are exact from L1 on. A replace is checked on position only when its new quantity is
  above the live leaves after the fill.

Every credit sum is one carry-save sum and one compare: open notional, executed notional after an
earlier fill (saturated at 2^96 - 1), the earlier report's change, the order's change and the negated
limit (or -2^96 for the overflow check). When one change term is floored the sum is made twice, with
the released term and with its floor, and the order is rejected if either exceeds the limit. The
sums are 100 bits wide, so every signed sum of four notionals is exact.

Position checks add net, the earlier fill, the open side, both quantity changes and the negated
limit in one sum each: long limit for a buy, short limit and the short-sell restriction for a sell.

Every position sum is 53 bits wide. Its top bits say whether the value left its 48-bit range, and
the image takes the nearer bound in a select after the sum. An order that follows a report on its
position must compare against the values that the report left, which can be limited: net at
2^47 - 1 or -2^47 after a fill, or an open side at 0 after a release (an open side above 2^48 - 1
fails the compare anyway). We handle that without putting one sum behind another:

* A fill or a quantity change is below 2^32, so whether the report took net past a bound or a side
  below 0 follows from a 32-bit carry and the high bits of the stored value. These flags need no
  wide sum.
* Nine more compare sums of seven rows run beside the three main ones. They hold net at either bound,
  or take the order's own change alone (a small sum of its own) for a side left at 0. Cases that the
  bound decides by itself have no sum.
* The flags select the result, and the main compares come last, behind one gate.

Stages
------

.. list-table:: Work per stage
   :header-rows: 1

   * - Stage
     - erd_order_table
     - erd_exposure
   * - L0
     - resolve both lanes, free way
     - resolve positions and account rows
   * - L1
     - report effects for both outcomes, visit and access choices, reservations, f x U pair
     - executed notional with saturation, bucket refill and clamp
   * - L2
     - order flags after the report, order target way, N - f x U
     - position values, open notional sums, credit and position compares, floor compares
   * - L3
     - images, bypass bits of the next round
     - set-full and flags (combinational to the decide), images
   * - L4
     - pick images, drop, push, bypass
     - pick images, drop, push, bypass, audit figures
   * - L5
     - walker result, report hit and overfill, register read
     - audit figures, register read

Walker visits
-------------

The walker launches a visit at the end of window V in an idle report slot and does not wait for its
result before the next. The visit is read in round V+2, merged in V+3, applied in round V+4 and
decided at L4 in phase 0 of V+5. Its result reaches the walker at L5, phase 1 of V+5, so a result is
known before the launch at the end of the same window.

* L1 to L3. The visit marks the lowest markable way of its L0 view, or the next one when the order
  ahead of it in the round cancels that entry. A visit that follows the order can mark the entry that
  the order inserted.
* L3. For each outcome of the round's order we register the markable ways of the set after the round
  (``visit_left``): the L0 view, overridden at the order's way by its image when the order shares the
  set, and at the visit's way by the marked image.
* L4. The decision picks one outcome and we count its ways, 0 to 4 (``otable_kill_visit_left_l5``).

When the last visit launched to a set comes back with entries left, the walker drops every visit
launched after it, sends that many visits to the set and goes on with the next set. At most four
visits are launched between a visit and its result, so a rewind moves the walk pointer back by at
most four sets. A restart in the same window can have put the lap end 2^n + 4 ahead of the pointer
(2^n sets), and the equality test of the wrap-bit pointers stays exact only with at least eight sets.
The walker refuses to elaborate with fewer. With eight or more, the dropped visits are also always of
other sets than the revisits that follow them. Every visit
carries the walker's generation bit in its lane record (``visit_generation``). The walker flips the
bit at the end of phase 1 of V+5, and the open-order table compares it with the visit's copy from
phase 2 of the round on. A visit whose copy differs is treated as an idle report lane in
``erd_order_apply`` and ``erd_order_images``, so it writes nothing, covers nothing for the next
round and reports neither a mark nor entries left. Nothing in the order table or the exposure unit
loads a visit's effect into a register before the end of phase 2 (the order flags are first), so the
late compare is enough. The ways that the merge leaves out for round W+3 come from that round's order
and report only, never from a visit. The visits dropped at one flip were launched in windows V+1 to V+4 and all
leave their rounds before the next flip, which is caused by a visit launched after it, so one bit
tells them apart.

A cancel reject rearms the walker from its L5 result (``otable_kill_rewalk_l5``), because only the
round knows whether the report hit an entry. A WRITE of the open-order table needs nothing from the
round, so ``erd_rate_kill`` sees it in the cycle in which it takes the report slot
(``kill_walker_write_taken``, from the same slot flop of ``erd_ingress`` and ``s_report_tvalid``),
and the new lap begins there. No visit is launched in that cycle, so every visit of the new lap
follows the WRITE in the report lane and reads the written row, from the history or through the
round W+3 cover rule when it is close behind.

A visit that is not dropped marks at most one entry, and a dropped one marks none. Each round
therefore still makes at most one write-back, one history push and one audit record on the report
lane, and the history depth of four and one audit record per lane per window hold as before.

Signals between units
---------------------

Suffixes name the stage in which a signal is first valid. Every signal below is driven by a flop
unless the table says otherwise. L5 results are loaded at the end of L4 and hold until the end of the
next L4.

.. list-table:: Loop signals
   :header-rows: 1

   * - Signal
     - Type
     - Valid
     - Meaning
   * - ``otable_eval_flags_l3``
     - ``order_flags_t``
     - L3
     - duplicate, order set full, unknown order, cancel pending, replace pending, on the order's
       pre-image after any earlier report of the round
   * - ``expo_eval_flags_l3``
     - ``exposure_flags_t``
     - L3, combinational from L2 registers
     - position set full, short-sell restricted, long and short limit, credit overflow and
       limit, account rate
   * - ``kill_eval_session_rate_l3``
     - logic
     - L3
     - the session bucket has no whole token for the order
   * - ``eval_otable_accept_l4``, ``eval_expo_accept_l4``, ``eval_kill_accept_l4``
     - logic
     - L4
     - one copy of the decision per consumer unit, each its own flop: the round's order is
       accepted. 0 when the round has no order.
   * - ``eval_audit_reason_l5``
     - ``reason_e``
     - L5
     - reason of the round's order, also written to the verdict wheel
   * - ``expo_kill_bucket_time_w3``
     - ``TOD_WIDTH``
     - W+3, phases 2 and 3
     - account bucket time of the order's account from the history or the array
   * - ``kill_expo_refill_l1``
     - ``TOKEN_WIDTH+1``
     - L1 to L4
     - saturated account refill for the round's order, elapsed time taken from round W+3's order
       when it wrote its bucket on the same account. 0 for an order that writes no bucket.
   * - ``otable_expo_order_reservation_l2``, ``otable_expo_report_reject_l2``,
       ``otable_expo_report_accept_l2``
     - ``reservation_t``
     - L2 to L4
     - reservation before and after the order, and after the report for each outcome of the order
   * - ``otable_expo_same_entry_l2``
     - logic
     - L2 to L4
     - the report came first and the order is a replace of the entry it hit
   * - ``otable_expo_release_l2``
     - ``release_t``
     - L2 to L4
     - f x U as a carry-save pair, modulo 2^100
   * - ``otable_kill_visit_valid_l5``, ``_mark_l5``, ``_entry_l5``, ``_left_l5``,
       ``otable_kill_rewalk_l5``
     - logic, ``order_entry_t``, 3 bits
     - L5
     - the round's report lane was a visit (dropped or not), it marked an entry, the marked entry's
       keys and side, the markable entries left in the set (0 for a dropped visit), and a cancel
       reject that rearms the walk
   * - ``kill_otable_visit_generation_q``
     - logic
     - changes only at the end of phase 1
     - the walker's generation; a visit whose lane copy differs is dropped
   * - ``otable_audit_report_hit_l5``, ``otable_audit_overfill_l5``
     - logic
     - L5
     - the report matched an entry, the fill exceeded the live leaves
   * - ``expo_audit_order_figures_l5``, ``expo_audit_report_figures_l5``
     - ``audit_figures_t``
     - L5
     - credit used and worst-case position before and after, per lane
   * - ``otable_regs_read_valid_l5``, ``expo_regs_read_valid_l5``
     - logic
     - L5, one cycle
     - register read of a state table through the report lane
   * - ``otable_regs_read_row_l5``, ``expo_regs_read_row_l5``
     - row
     - L5
     - the row read. The open-order row is selected from the image registers by a registered
       outcome bit and holds through phase 3 of W+5.

Timing and size
---------------

Each loop unit was mapped alone at the test size with an ideal clock
(``make -C syn unit-timing-erd_order_table`` and ``-erd_exposure``). Both close at 2,353 ps with
every register-to-register path in one cycle.

.. list-table:: Unit estimates, test size
   :header-rows: 1

   * - Unit
     - Worst slack
     - Worst path
     - Flops
   * - erd_order_table
     - 311 ps
     - L0 entry registers, through the order's reservation after a same-round report, to its L1
       register
     - 13,752
   * - erd_exposure
     - 407 ps
     - round flags, through an open notional sum, to its L2 register
     - 21,983 (11,328 of them the position ways, kept in flops at this size)

We measured the cost of the range logic with ``make -C syn unit-timing-erd_exposure`` on commit
4213e11 against the same run on e21a7b6, the commit before the change. The worst slack of the unit
went from +534.6 ps (at ``report_open_low_q``) to +472.0 ps (at ``order_net_q``), and the quick
synthesis grew from 171,476 to 176,987 cells. ABC maps for the 2,353 ps target, so these margins are
those of a mapping that only had to meet it. ``make -C syn unit-timing-erd_position_check`` reports
no path, because the module has no flops and the target leaves its ports unconstrained. Its quick
synthesis grew from 10,784 to 16,527 cells.

.. list-table:: L2 position registers, ``make -C syn unit-timing-erd_exposure``, slack in ps
   :header-rows: 1

   * - Register
     - e21a7b6
     - 4213e11
   * - ``order_net_q``
     - 570.2
     - 472.0
   * - ``order_open_buy_q``
     - 639.0
     - 491.7
   * - ``order_open_sell_q``
     - 559.8
     - 493.2
   * - ``report_net_q``
     - 809.0
     - 597.3
   * - ``report_open_buy_q``
     - 577.0
     - 579.4
   * - ``report_open_sell_q``
     - 593.1
     - 515.2
   * - ``long_over_q``
     - 692.9
     - 508.0
   * - ``short_over_q``
     - 686.8
     - 535.5
   * - ``short_positive_q``
     - 708.5
     - 494.0
