Formal proofs
=============

Four small ordering structures of the gate are proved with SymbiYosys: the FIFO wrapper
(``erd_fifo``), the write history ring (``erd_fwd_history``), the verdict timing wheel
(``erd_verdict_wheel``) and the egress skid buffer with its cancel merge (``erd_egress_skid``). These
are the places where a lost, duplicated or reordered entry is easy to miss in simulation, because
it needs a rare fill level, an eviction in the same cycle as a lookup, or a slot reused one lap
later.

Each block has a harness ``dv/formal/erd_<block>_prop.sv`` that instantiates it, states the
environment as assumptions and the properties as immediate assertions, and a
``dv/formal/erd_<block>.sby`` that reads the sources with ``read_slang``. ``make formal`` runs
every task of every ``.sby`` file in ``$(BUILD)/formal`` and fails unless each one ends in PASS,
so an induction that does not close (UNKNOWN), a time-out or a tool error is a failure.

Method
------

Every harness assumes reset low in the first cycle and leaves reset free afterwards, so resets in
mid-traffic are covered. Assertions are checked only outside reset. SymbiYosys accepts only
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

Sizes and results
-----------------

The times are wall times from one ``make formal`` run on a shared 8-core host. The whole target
took 1 min 53 s.

=========================  ==============================================  ===================  ================================  ======
proof                      size                                            engine               result                            time
=========================  ==============================================  ===================  ================================  ======
erd_fifo                   DEPTH 4, WIDTH 4                                abc pdr              proved, unbounded                 8 s
erd_fwd_history            DEPTH 4 (the design's), two push and two        smtbmc bitwuzla      proved by k-induction, depth 4    1 s
                           lookup ports, 4 ways, 2 index bits, 4 row bits
erd_verdict_wheel          full size (8 slots, 6-bit stamp, 113-bit        smtbmc bitwuzla      proved by k-induction, depth 4    8 s
                           verdict)
erd_egress_skid_client     full size (16 beats of 256 bits)                smtbmc bitwuzla      proved by k-induction, depth 4    23 s
erd_egress_skid_merge      full size                                       smtbmc bitwuzla      proved by k-induction, depth 4    3 s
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
stall_valid_a               a refused beat stays valid and unchanged (also stall_data_a,
                            stall_last_a and stall_user_a, ``stall_hold_a`` in SVA)
==========================  ==========================================================================

Checks of the harnesses
-----------------------

To confirm that the properties can fail, we applied one-line faults to copies of the RTL and
reran the proofs: a pop from the write index, a FIFO that is never full, a pointer that moves on
``pop_ready`` alone, a lookup that picks the oldest match, a second push port that writes the
first port's slot, a lookup that drops the newest entry's row, a release one cycle early, a release without the stamp
match, a release slot cleared ahead of a write, a lost verdict write, a pop on every egress beat,
the wrong ``tlast`` bit, a merge choice that is not held, ``merge_owned_q`` cleared on a stall, a
second cancel beat that repeats the record and a cancel sequence that steps on every beat. Each
one failed a proof. A merge that always prefers a held cancel at a record boundary still passes,
because a new cancel cannot be taken in the cycle its predecessor ends, so the client record
always gets in first. The bounds above allow that choice.

With the checkers added to its file list, the top-level testbench ran smoke, skid_backpressure,
latency_random, full_rate, reset_traffic and framing (seed 1) and none of these assertions failed.
No gate cancel was sent in those runs.

Not covered
-----------

* The account table's single-way instance of the history and the full row widths, which are
  covered only in simulation.
* The FIFO at any DEPTH but 4 (the skid proof does cover the DEPTH 16 instance inside the skid).
* Liveness: nothing proves that a record which has started is ever finished or that egress is
  ever ready. The wait bounds count records, not cycles.
* The exact alternation rule at record boundaries (see the passing fault above), the zero-filled
  second beat of a truncated order (an ingress property) and the wheel's use of the real cycle
  counter and decide schedule, which are covered by assertions in simulation only.
