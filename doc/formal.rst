Formal proofs
=============

Four small ordering structures of the gate are proved with SymbiYosys: the FIFO wrapper
(``erd_fifo``), the write history ring (``erd_fwd_history``), the verdict timing wheel
(``erd_verdict_wheel``) and the egress skid buffer with its cancel merge (``erd_egress_skid``). These
are the places where a lost, duplicated or reordered entry is easy to miss in simulation, because
it needs a rare fill level, an eviction in the same cycle as a lookup, or a slot reused one lap
later.

Three units are proved for ownership and progress. The open-order table (``erd_order_table``) and
the position table inside ``erd_exposure`` must hold every key in at most one valid way of its set,
whatever events meet on it in one round. The register block (``erd_regs``) must answer a
state-table command within its bound of 16 windows, and its AXI4-Lite front end
(``erd_axil_slave``) must give one response per request, in order. The cancel-all walker
(``erd_kill_walker``) must end a walk that no new kill or rearm extends within its stated bound.

Each block has a harness ``dv/formal/erd_<block>_prop.sv`` that instantiates it, states the
environment as assumptions and the properties as immediate assertions, and a
``dv/formal/erd_<block>.sby`` that reads the sources with ``read_slang``. ``make formal`` runs
every task of every ``.sby`` file in ``$(BUILD)/formal`` and fails unless each one ends in PASS,
so an induction that does not close (UNKNOWN), a time-out or a tool error is a failure.

Method
------

Every harness assumes reset low in the first cycle and leaves reset free afterwards, so resets in
mid-traffic are covered. Assertions are checked only outside reset. This start, and a one-hot
window phase that runs from reset as the units' phase rings do, come from one module
(``dv/formal/erd_formal_reset.sv``) that every harness instantiates, directly or through the lane
environment of the table proofs (``erd_formal_lanes``). SymbiYosys accepts only
one-expression assertions here, so each property is an immediate assertion in an ``always_comb``
block, and "previous cycle" values are harness registers.

Ordering is checked with a tracked token. The solver picks one data value, which may be pushed at
most once after reset, and the harness follows it with a count of the entries ahead of it. The
token must leave exactly when that count is zero, with its own data, and no other pop may carry its
value. Since the value is arbitrary, this covers every entry. ``read_slang`` keeps the
``anyconst`` attribute on a wire but makes no constant of it, which leaves the wire free in every
cycle. The token is therefore a register that holds its value and has no initial value, so the
solver picks it once. The wheel tracks one order instead of one value: the first decide that the
solver marks after reset.

The wheel, the skid and the history proofs close by k-induction only with extra assertions that
tie the block's internal registers to the harness counts (marked as induction invariants in the
harness). They are checked like the other assertions, so they cannot weaken the proof, but they
name internal signals and have to follow any rename in the RTL.

The same properties are written as concurrent SVA in bound checkers, so that they run in Verilator
with the testbench:

* ``erd_fifo_chk`` (already bound from ``erd_bind_wrappers.sv``) holds the FIFO properties. It
  checks order against a queue of every push instead of one token,
* ``erd_fwd_history_formal_chk``, ``erd_verdict_wheel_formal_chk`` and
  ``erd_egress_skid_formal_chk`` are bound from ``dv/checkers/erd_bind_formal.sv``. They use a
  log of the last pushes, a verdict store indexed by arrival stamp and a beat queue in place of
  the token, and they also check each formal assumption as an assertion.

The induction invariants have no SVA copy because they describe internals, not behaviour.

The ownership and progress properties are in ``erd_table_keys_formal_chk`` (bound to both tables),
``erd_regs_formal_chk`` and ``erd_axil_slave_formal_chk``, also bound from
``dv/checkers/erd_bind_formal.sv``. The table checker keeps the valid bit and key of every way from
the bank write port instead of reading the RAM, because the test build keeps its arrays in macro
models.

Formal build
------------

The table and register proofs read the package with ``ERD_SIZE_FORMAL``: two instruments, two
accounts, and two sets of four ways in each hashed table. Init then takes two cycles. Arrays of up
to 4,096 bits stay in flops inside ``erd_sram_sp``, so both tables are proved on the wrapper's own
array and request stage. The define is used by no other build, so lint and elaboration of the
shipped sizes are unchanged.

Ownership of keys
-----------------

The harness drives the unit the way ingress, the register block and the check evaluator do. It
keeps its own phase ring and init sequence, and it moves one order-lane and one report-lane event
into w2 at every window end and on to w3 and w4. Orders, reports, walker visits and state-table
accesses take the forms that ingress gives them, kill bits and products are free, and streams are
closed during init. The decision is registered at phase 3, as in ``erd_check_eval``, and may accept
only an order that passed its static checks and whose own loop flags are clear (duplicate and set
full for a new order, unknown order and cancel pending for a cancel, and replace pending too for a
replace). In the exposure proof the open-order table's results are free registers loaded at
phase 1, with the report's result equal for both outcomes of the order unless the order goes first
on the same open order.

At phase 1 of every window after init, the array holds every write-back of the rounds before the
last one, and the last round's two write-backs are still held in the bank for its order and report
slots. The harness lays them over the array, so it sees the table as the last round leaves it, one
window before the array does.

* ``key_unique_a``: no two valid ways of a set hold the same key (session and client order id, or
  account and instrument).
* ``key_home_a``: a valid entry sits in the set its key hashes to.
* ``view_unique_a`` and ``round_unique_a`` (order table), ``order_round_unique_a`` and
  ``report_round_unique_a`` (position table): the view of an event before its round and after the
  bypass of the round before shows at most one way with its key. These are ``unique_before_round_a``
  and ``unique_in_round_a`` of ``erd_order_table_chk`` and ``unique_in_round_a`` of
  ``erd_exposure_chk`` in SVA.

Three limits apply to these two proofs, and all three are restrictions of the environment beyond the
unit's input contract.

* A register WRITE of either table writes a row with the valid bit clear. Software chooses the key
  and set of a row it writes, and the gate does not check them, so a written valid row may repeat a
  key. The SVA checker leaves out a way last written by a register WRITE for the same reason.
* Values are small: client order ids below 8, sessions below 2, account and instrument fields below
  4, quantities below 4, and zero prices, times of day, sequence numbers and products. This keeps
  16 order keys and 16 position keys over the two sets, accounts and instruments out of range,
  partial, full and excess fills and zero quantities. Without it a single cycle past a depth of 25
  took the solver over four minutes, against under half a minute with it.
* The proofs are bounded at a depth of 19 cycles, cycle 0 being the reset cycle. Events first
  enter w2 at the end of cycle 4, so the depth covers the rounds of the events of the first two
  windows of traffic (up to four events, two per round) on a table cleared by init. Their views
  are checked at cycles 10, 13, 14 and 17, and the table as the first round leaves it at cycle 18.

Progress of register accesses
-----------------------------

The ``erd_regs`` harness drives the AXI4-Lite port as a master that holds each valid and its payload
until the handshake, with ``bready`` and ``rready`` free. The slot flop ``ingress_all_slot_idle_q``
is free in the last phase of a window and low otherwise, and ``s_report_tvalid`` and the other
inputs are free, so an offered access can be taken only at a window end after init. The harness follows a state-table command from the cycle after its write is accepted (tw) and
numbers the windows whose phase-0 cycle comes after tw from 1.

* ``offer_in_window_a`` and ``offer_every_window_a``: the access is offered at the end of each of
  windows 1 to 16 until it is taken, and at no other window end.
* ``refused_exact_a`` and ``refused_error_a``: an access that is never taken gets its write response
  exactly in the cycle after the end of window 16, with SLVERR, and none earlier.
* ``taken_bound_a``: an access taken at the end of window k is answered by the cycle after the end
  of window k + 5.

The proof is unbounded (abc pdr).

The ``erd_axil_slave`` harness uses the same master and a register side that answers each issued
write or read once, in its valid cycle or later. The properties (``erd_axil_slave_formal_chk`` has
each with the same name) say that at most one write and one read are open, that each whole request
is passed on once with the handshaked address and data and held until its response, that
``bvalid`` and ``rvalid`` are high exactly from the cycle after the register side answers until the
master takes the response, with the answered code and data, and that no ready is high in reset or
in its first cycle after. One request per channel in flight makes these responses in order. The
proof is unbounded (abc pdr).

Walk end
--------

The ``erd_kill_walker`` harness holds the walker alone. The order table, ingress and egress are
replaced by assumptions that follow the specification's section Kill:

* After init (a free, sticky open flag), ingress takes the offered visit at every window end whose
  report slot is free (a free input). An open-order WRITE takes a slot that is then not free.
* The result of a visit taken at the end of window V comes back at phase 1 of window V + 5. A visit
  launched before a rewind (its generation differs from the walker's) is dropped, so it marks nothing
  and leaves 0.
* The harness keeps the count of markable entries of every set. At the start of a walk the counts
  are free (0 to 4, any table). A live visit to a set that holds m entries may mark only if m > 0,
  and leaves at most m - 1 when m > 0 (it marks one, or a client cancel of its own round took it),
  else 0. The count then becomes what the visit left. No other event raises a count, because the
  only events that make an entry markable again (a new kill, a cancel reject and a WRITE) are
  excluded below, and reports and client cancels may lower it freely through the results.
* No kill bit rises, no cancel reject arrives and no open-order WRITE rearms the walker while
  STATUS.walking is 1, so every walk starts from idle at set 0.
* A gate cancel leaves the queue in its first valid cycle (egress ready, no client record in the
  way).

From the counts at the start the harness takes the budget of the walk,

    B = sum over the sets of (1 if k < 2, else k + 4),

that is one visit per set and k + 3 more for a set whose first visit finds k >= 2 markable entries,
the specification's V. It counts the windows with a free slot after the start, and
``walk_windows_a`` says that STATUS.walking reads 0 from 20 cycles after the end of the B-th of
them. With report traffic free this is the bound in windows with idle report slots. When every
window after ts has an idle slot, the B-th ends by ts + 4B, which gives the specification's form
ts + 4V + 20. That form is not asserted separately.

The proof is unbounded, by k-induction at a depth of 8 with bitwuzla. Measured while the host
carried a load of about 40, it took 48 s of wall time and 22 s of processor time under
``taskset -c 2-7`` (basecase and induction run side by side), and 254 s of wall time and 63 s of
processor time on one core (``taskset -c 7``), and 24 s in the last ``make formal`` run below. With
yices it took 215 s in a ``make formal`` run and 786 s on one loaded core, so the harness uses bitwuzla. With yices a depth of 6 was
slower than 8, and an earlier form of the harness with fewer invariants did not finish at a depth
of 24. The proof closes only with induction invariants (named ``*_i``) that describe the walk's
state:

* the harness phase equals the walker's and is one-hot, a running walk is tracked, its lap ends at
  pointer 16, and an idle walker has reached the lap end with nothing in flight,
* credits plus visits in flight plus queued gate cancels make eight, the flight queue holds the
  harness's visits in launch order with their pointer and last flag, and a queued gate cancel
  leaves in the cycle after it is queued,
* dropped visits are older than live ones, live revisits come before live first visits and only the
  youngest is the last, and live first visits go up one set at a time to the set below the next
  set,
* while revisits are pending or out, the revisited set is below the next set and holds no more
  markable entries than the revisits still to come,
* the windows left are at least the work left: the budget of every set from the oldest live first
  visit that can still rewind on (or from the next set), the pending revisits, and for that visit
  the entries it can leave plus the windows until its result,
* once the windows are used up, every visit still out was launched before the last of them.

The work left reads the budget of the sets from each set on out of a table stored at the start,
instead of summing it again. When it summed the budget a second time, the solver took over a minute
for each of the first cycles of the base case. The invariants name walker internals (the pointers,
the revisit count and the flight queue's entries), so they have to follow any rename in the RTL.

The harness uses the test build (``ERD_SIZE_SMALL``), which has the walker's smallest legal size.
The walker needs at least eight sets, and the formal build's two sets do not elaborate it. At 16
sets of four ways with eight credits, visits collide in every way the design allows: up to four
dropped visits behind a rewind, up to three revisits of one set, a rewind at the last set of the
lap, and launches held back by a rewind result near the lap end.

The checker ``erd_kill_walker_formal_chk`` (bound to ``erd_gate`` from
``dv/checkers/erd_bind_formal.sv``) checks the same bound in simulation. It takes k of a set from
its first live visit (what it left, plus one when it marked or left any), which gives the same or a
smaller budget, records the last cycle of every window with a slot free for a visit, and asserts
when STATUS.walking falls that it fell no later than 20 cycles after the B-th. A walk is checked
only when it started from idle and saw no new kill, no cancel reject, no open-order WRITE (from
eight windows before its start) and no gate cancel held back by egress. The checker also asserts
the count assumption on every later live visit of a set in a checked walk (``live_mark_a``,
``live_left_a``). The result timing and the quiet dropped visits are already asserted in
``erd_rate_kill_chk`` (``visit_returns_a``, ``dropped_quiet_a``).

Sizes and results
-----------------

The times are wall times from ``make formal`` runs on a shared 8-core host (under
``taskset -c 2-7``). The whole target took 3 min 17 s before the walker proof was added. With it,
the target took 5 min 10 s while the host carried a load of about 18, and every proof took one and a
half to two times as long as in the earlier run (``erd_egress_skid_client`` 52 s, ``erd_exposure``
65 s, ``erd_order_table`` 89 s). The table gives the earlier run's times, and for
``erd_kill_walker`` the loaded run's. A run before the walker proof moved from yices to bitwuzla
took 12 min 52 s at a similar load with a testbench build beside it, 215 s of it on the walker. An earlier run on the same host,
while it was short of memory, took 32 min and timed out on ``erd_egress_skid_merge``.

=========================  ==============================================  ===================  ================================  ======
proof                      size                                            engine               result                            time
=========================  ==============================================  ===================  ================================  ======
erd_fifo                   DEPTH 4, WIDTH 4                                abc pdr              proved, unbounded                 13 s
erd_fwd_history            DEPTH 4 (the design's), two push and two        smtbmc bitwuzla      proved by k-induction, depth 4    1 s
                           lookup ports, 4 ways, 2 index bits, 4 row bits
erd_verdict_wheel          full size (8 slots, 6-bit stamp, 113-bit        smtbmc bitwuzla      proved by k-induction, depth 4    13 s
                           verdict)
erd_egress_skid_client     full size (16 beats of 256 bits)                smtbmc bitwuzla      proved by k-induction, depth 4    34 s
erd_egress_skid_merge      full size                                       smtbmc bitwuzla      proved by k-induction, depth 4    4 s
erd_axil_slave             12-bit addresses                                abc pdr              proved, unbounded                 2 s
erd_regs                   formal build, full register map                 abc pdr              proved, unbounded                 18 s
erd_order_table            formal build (2 sets of 4 ways), small values   abc bmc3             bounded, depth 19                 65 s
erd_exposure               formal build (2 position sets of 4 ways),       abc bmc3             bounded, depth 19                 44 s
                           small values
erd_kill_walker            test build (16 sets of 4 ways), 8 credits       smtbmc bitwuzla      proved by k-induction, depth 8    24 s
=========================  ==============================================  ===================  ================================  ======

The history is proved at the depth the design uses, four entries, with both push ports and both
lookup ports. PDR took 10 minutes for the two ports together and did not finish within 15 minutes
for one port alone. The induction invariants say that the youngest push of the tracked index and way
sits exactly its age below the newest slot, and that no newer slot holds that index and way. With
them k-induction closes at depth 4 in about a second.

Environment
-----------

===================  ==================================================================================
block                assumption
===================  ==================================================================================
all                  reset is low in the first cycle
erd_fwd_history      the tracked way is below ``WAYS_USED``, and port 0 is the older push of a cycle
erd_verdict_wheel    the cycle stamp steps by one every cycle, from any start value
erd_verdict_wheel    a decide comes 2 to 30 cycles after its first beat (the gate writes 18 to 21)
erd_verdict_wheel    at most one order per four-cycle window among the orders not yet released
erd_egress_skid      a client beat is pushed only while ``client_free_count`` is not zero
erd_egress_skid      a gate cancel has kind 0x4F, type 1, side 0 or 1 and zero client data
erd_axil_slave       a master valid holds with its payload until its handshake
erd_axil_slave       the register side answers an issued request once, in its valid cycle or later
erd_regs             the same master, and an access taken only when offered at a window end after init
erd_order_table      lanes in the forms ingress gives them, moved on at every window end, idle in init
erd_order_table      an accepted order passed its static checks and its own loop flags are clear
erd_order_table      a register WRITE writes a row with the valid bit clear, and values are small
erd_exposure         as for erd_order_table, with the position set full flag as the loop flag
erd_exposure         the report's result is the same for both outcomes of the order unless the order
                     goes first on the same open order, and a shared entry has one key and place
erd_kill_walker      a visit is taken at a window end with a free slot after init, and its result
                     comes back five windows later, quiet when dropped
erd_kill_walker      a live visit to a set with m markable entries marks only if m > 0 and leaves at
                     most m - 1 (0 when m = 0), and only live visits change the counts
erd_kill_walker      no new kill, cancel reject or open-order WRITE rearm while STATUS.walking is 1
erd_kill_walker      a gate cancel leaves the queue in its first valid cycle
===================  ==================================================================================

We also ran the wheel proof with the decide window widened to 1 and to 31 cycles. Both fail
``release_exact_a``: a decide one cycle after arrival can overwrite the slot of an order from the
previous lap that is not yet released, and a decide 31 cycles after arrival comes after its
release check. The wheel has no margin beyond 2 to 30 cycles.

Properties
----------

``erd_fifo`` (SVA in ``erd_fifo_chk``):

=====================  ==============================================================  ========================================
formal                 property                                                        SVA
=====================  ==============================================================  ========================================
ready_exact_a          ``push_ready`` is low exactly when DEPTH entries are held       ready_exact_a, full_not_ready_a
valid_exact_a          ``pop_valid`` is high exactly when an entry is held             valid_exact_a, empty_not_valid_a
fill_exact_a           ``fill_count`` equals pushes minus pops since reset             count_model_a, count_step_a
free_exact_a           ``free_count`` equals DEPTH minus that count                    count_sum_a
token_in_order_a       the tracked entry leaves after exactly the entries ahead of it  pop_order_a
token_once_a           its value leaves only then, so it is never duplicated           pop_order_a
token_held_a           while inside, the entries ahead are fewer than those held       (queue model)
stall_valid_a          a refused pop keeps ``pop_valid`` and ``pop_data`` the next     pop_hold_valid_a, pop_hold_data_a
                       cycle (also stall_data_a)
=====================  ==============================================================  ========================================

``erd_fwd_history`` (SVA in ``erd_fwd_history_formal_chk``):

=============  ===================================================================================
property       meaning
=============  ===================================================================================
lookup_hit_a   on either lookup port, ``lookup_hit`` of a way is set exactly when one of the last
               DEPTH pushes before the current cycle has that index and way, counting both ports
               of a cycle with port 1 the younger
lookup_row_a   on a hit, ``lookup_row`` is the row of the youngest of those pushes
=============  ===================================================================================

``erd_verdict_wheel`` (SVA in ``erd_verdict_wheel_formal_chk``):

=================  ===============================================================================
property           meaning
=================  ===============================================================================
release_exact_a    ``verdict_valid`` is high in a cycle exactly when a decided order arrived
                   VERDICT_LATENCY cycles earlier, so every verdict is released once, on time and in
                   arrival order, and nothing else is released
tracked_*_a        the tracked order's verdict fields appear with its release (``release_data_a``
                   in SVA, for every order)
=================  ===============================================================================

``erd_egress_skid`` (SVA in ``erd_egress_skid_formal_chk``):

==========================  ==========================================================================
property                    meaning
==========================  ==========================================================================
free_exact_a                ``client_free_count`` is SKID_DEPTH minus client beats held
pop_exact_a                 ``client_pop`` is high exactly when a client beat leaves on egress
token_data_a                the tracked client beat leaves after exactly the client beats ahead of
                            it, with its data, last flag and sequence number (also token_last_a and
                            token_sequence_a, ``client_order_a`` in SVA). The skid stores neither
                            flag nor number, so both are expected from the beat's place in push
                            order, two beats to a record and records numbered from 0
token_once_a                no other client beat carries its value
cancel_ready_a              ``ingress_kill_cancel_ready`` is high exactly when no cancel is held
cancel_held_a               a gate beat leaves only while a cancel is held
cancel_first_a              its first beat is the accepted record, without ``tlast``
                            (also cancel_first_open_a)
cancel_second_a             its second beat is all zero, with ``tlast`` (also cancel_second_last_a)
cancel_sequence_a           gate cancels are numbered 0, 1, 2 ... after reset
record_whole_a              once a record has started, beats from the other source wait until it
                            ends
cancel_wait_a               a held cancel waits behind at most one client record
client_wait_a               a waiting client beat waits behind at most one gate cancel
merge_offered_a             a beat is offered in every cycle in which one may leave: a client beat
                            is held, or a cancel is held and no client record is half sent
stall_valid_a               a refused beat stays valid and unchanged (also stall_data_a,
                            stall_last_a and stall_user_a, ``stall_hold_a`` in SVA)
==========================  ==========================================================================

``erd_kill_walker`` (SVA in ``erd_kill_walker_formal_chk``):

=================  ================================================================================
property           meaning
=================  ================================================================================
walk_windows_a     STATUS.walking reads 0 from 20 cycles after the B-th window with a free slot after
                   the start of a walk with no rearm (``walk_windows_a`` in SVA, checked when
                   STATUS.walking falls)
=================  ================================================================================

Checks of the harnesses
-----------------------

To confirm that the properties can fail, we applied one-line faults to copies of the RTL and
reran the proofs: a pop from the write index, a FIFO that is never full, a pointer that moves on
``pop_ready`` alone, a lookup that picks the oldest match, a second push port that writes the
first port's slot, a lookup that drops the newest entry's row, a release one cycle early, a release without the stamp
match, a release slot cleared ahead of a write, a lost verdict write, a pop on every egress beat,
the wrong ``tlast`` bit, a merge choice that is not held, ``merge_owned_q`` cleared on a stall, a
second cancel beat that repeats the record and a cancel sequence that steps on every beat. Each
one failed a proof. A merge that offers nothing in the cycle after a record ends fails the
induction of ``erd_egress_skid_merge`` at ``merge_offered_a`` (UNKNOWN, a failure for
``make formal``), and a 10-step BMC of the same task finds the failing trace. A merge that always
prefers a held cancel at a record boundary still passes, because a new cancel cannot be taken in
the cycle its predecessor ends, so the client record always gets in first. The bounds above allow
that choice.

For the walker proof we applied three faults to copies of the walker: one revisit more than the
result left, a rewind that resumes at the rewound set instead of the set after it, and STATUS.walking
held one cycle longer. The first two break the induction invariants (``work_i``,
``revisit_next_i``), and the third fails ``walk_windows_a`` itself, so the tail of 20 cycles has no
slack. These faults were run before the merge of the WRITE rearm and not repeated after it.

For the register proofs we applied the same kind of faults: a write started flag cleared on
``bready`` alone, read data taken with ``read_valid``, ready high in reset, a 17th offer, a sixth
window in the loop, an offer in the window of the command and a wait that never expires. Each one
failed a proof. No fault was applied to the table proofs.

The exposure proof first failed with free order-table results, in a round where the order's replace
came after an acknowledgement of the same position and the two outcomes of the report differed.
The open-order table never gives such results, so the harness now assumes it, as stated above.

With the checkers added to its file list, the top-level testbench ran smoke, skid_backpressure,
latency_random, full_rate, reset_traffic and framing (seed 1) and none of these assertions failed.
No gate cancel was sent in those runs.

With the ownership, register and AXI4-Lite checkers bound as well, the top-level testbench ran
smoke, random_full, access_bound, walk_access and random_mix (seed 1), and all five passed with no
assertion failure. A first build had taken the key bits of ``key_home_a`` in the wrong order and
failed it in every test, so the open-order unit testbench was also run with the fixed checker bound,
with no failure.

With ``erd_kill_walker_formal_chk`` bound, the top-level testbench (test build with line and cover
point coverage, after the merge of the WRITE rearm) ran the walker tests kill, kill_during_init,
walker_stall, walker_order, walk_access, walk_kill_stall, walk_clear_rekill, walk_rate,
walk_client_cancel, walk_write_passed, walk_write_remark and walk_write_settle, with the seeds of
the test list. No assertion of the checker failed. The cover point ``walk_checked_c`` counts 23
checked walks: kill 1 and 1, kill_during_init 1 and 1, walk_access 2 and 2, walker_order 1 and 1,
walk_rate 6 and walk_client_cancel 7. The walks of walker_stall and walk_kill_stall wait for egress
and those of walk_clear_rekill are rearmed, so none of them is checked. walk_write_passed (seed 1),
walk_write_remark and walk_write_settle (seeds 1 and 2) failed on their own scoreboard checks: each
sees one gate cancel more than it expects, in a lower set after set 15, which is the new lap that a
WRITE now starts. A failing run writes no coverage data, so their checked walks are not counted.

Not covered
-----------

* The account table's single-way instance of the history and the full row widths, which are
  covered only in simulation.
* The FIFO at any DEPTH but 4 (the skid proof does cover the DEPTH 16 instance inside the skid).
* Liveness: nothing proves that egress is ever ready. While it is ready, a beat leaves in every
  cycle in which one may (``merge_offered_a``), so the wait bounds, which count records, also bound
  the cycles. The egress cycles of an order in doc/interface.rst follow from these and from one
  point that is asserted in simulation only (``skid_push_pattern_a`` in ``erd_ingress_chk``):
  ingress pushes an order's beats into the skid buffer in cycles t0 and t0 + 1.
* The walk-end bound of a walk that a new kill, a cancel reject or an open-order WRITE extends, and
  of a walk whose gate cancels wait for egress. The proof assumes none of these, and the SVA checker
  skips such walks. The specification's form ts + 4V + 20 is only derived from the proved one, not
  asserted. The form that counts from the walk's last visit is asserted in simulation for every
  walk, extended or not and with gate cancels waiting or not (``walk_end_bound_a`` in
  ``erd_rate_kill_chk``).
* The walker's environment itself. The order table is not in the proof, so the result timing, the
  quiet dropped visits and the falling counts of markable entries are assumptions, checked only in
  simulation (``erd_rate_kill_chk`` and ``erd_kill_walker_formal_chk``). The first live visit of a
  set is not checked against the table's real count.
* The walker at more than 16 sets. The proof's arithmetic does not depend on the size, but it was
  run at 16 sets only.
* Key ownership beyond a depth of 19 cycles from reset, with register WRITEs of valid rows, or with
  values outside the small ranges above. There is no unbounded proof of ownership. k-induction would
  need invariants over the history, the images and the captured set rows of both tables. A task
  that started from any table with unique keys reached a depth of 16 in about a minute and did not
  finish cycle 17 in the minutes after, so it was left out.
* The account state table (one way, no key) and the progress of configuration-table commands and
  COMMIT, whose completion depends on the reference tables.
* The exact alternation rule at record boundaries (see the passing fault above), the zero-filled
  second beat of a truncated order (an ingress property) and the wheel's use of the real cycle
  counter and decide schedule, which are covered by assertions in simulation only.
