Design review
=============

The plan was reviewed before design work by reviewers who had no part in it, and again later by a
reader of the plan and the requirements. Each finding below was worked as a concrete case against the
plan and fixed there. The last column names the directed test or run that covers the case in this
repository.

The exposure loop was later rebuilt so that the order and the report of one window pass through
the loop together in one four-cycle round, the earlier arrival first and a report first on a tie,
with the later event seeing the earlier one's effect. That plan got the same kind of review, and
rows RL1 to RL5 hold its findings. Rows DR1 and DR2 say how the round covers the cases they found in
the earlier loop.

Later, the order of a state-table command and a walker visit that want the same idle report slot
was changed. Visits used to come first, and because the walker keeps launching visits to its current
set while it holds credits, a command issued during a walk under any report load was refused at its
bound. The change was first written as turn-taking between the two and reviewed in that form, and
rows WA1 to WA3 hold the findings. After WA1 a waiting command simply goes ahead of a visit.

Later still, the walker was changed to take one set per idle report window and to come back to a
set only when a visit leaves markable entries there, dropping the visits launched in between. That
plan was reviewed the same way, and rows WK1 to WK9 hold the findings. WK9 is a fault in the earlier
resolve stage that came up while the plan was written.

To close WK1, an accepted WRITE of the open-order table now rearms the walker while any kill bit is
set, as a cancel reject does. The plan took the rearm when the WRITE applies in the loop. It was
reviewed the same way, and rows WR1 to WR4 hold the findings. After WR1 the rearm is taken in the cycle
in which the WRITE takes its report slot.

Then an order rejected with GATE_DISABLED stopped refilling and writing its session and account
buckets, because such an order could meet an account-state WRITE in the loop and write the written
level with the bucket time from before the WRITE. Rows BK1 to BK6 hold the review of that plan.

.. list-table:: Findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - With a report first in every window, an order of window W-1 applied in sub-slot B while the next
       order on the same account had already looked up the history. The later order passed a limit the
       earlier one had used, and its write erased the earlier exposure. The same held for a new order
       and its cancel, a duplicate new order and consecutive fills.
     - high
     - Both events of a window are applied in one round, and the later event takes the earlier one's
       post-image for every shared index, so an order sees the report of its own window. A round
       starts from the registered final images of the round before, so it also sees both events of
       the previous window.
     - top tests same_round_* (report first, order first and same cycle in one window, and the report
       or the order in the window before), back_to_back, round_follow (orders of adjacent windows with
       a report first in each: a limit, a new order and its cancel, a duplicate new order, consecutive
       fills), pipeline_duplicate_after_one_idle, pipeline_history_depth, full_rate and
       latency_random; unit tests order_table and exposure; table pipeline model (make model)
   * - DR2
     - A fill in sub-slot A and an order in B on one account: the order's write landed, the fill's was
       dropped, and a later order forwarded the dropped image and lost the order's notional.
     - high
     - The later event's image already holds the earlier event's change, and only that image is
       written and pushed to the history, so no dropped image is left to forward. A later event
       takes the youngest older entry of the history or bypass, landed or not, and the array only
       when there is none.
     - top tests round_follow (a fill and an order in one window in every arrangement, then orders one
       to six windows later that need both changes), round_reject_keeps_report,
       pipeline_duplicate_after_two_idle, pipeline_fill_and_new_one_key; unit tests order_table and
       exposure (a report and an order of one key or account in one window); table pipeline model
       (make model)
   * - DR3
     - An order rejected for another reason discarded its token refill, so a later order refilled from
       too old a time and was rejected for rate.
     - high
     - Every order that uses its buckets writes back its refilled level and arrival time, whether it
       is accepted or rejected, and only taking the token depends on the verdict. An order rejected
       with FRAMING, BAD_FIELD or GATE_DISABLED uses neither bucket (rows BK1 to BK6).
     - unit test exposure (buckets written by a killed order and kept by framing and disabled
       ones); top tests buckets (an order rejected for its tick still refills) and
       bucket_reasons (a reject moves the bucket time exactly when its reason uses the bucket)
   * - DR4
     - A walker visit marked up to four ways, making up to four history entries and audit records in one
       event, which overflowed the history and the audit FIFO.
     - high
     - A visit marks at most one entry. The walker comes back to a set while a visit leaves entries
       there (rows WK1 to WK9 for the current form).
     - unit test order_table (one mark per visit); bound checker erd_order_table_chk (pushes only
       at L4, never two to one way in a round); top test kill
   * - DR5
     - The walker checked queue room without counting visits in flight, so with egress stalled twelve
       cancel records were lost while their entries were marked.
     - high
     - A visit launches only with a cancel-queue credit, counting visits in flight, and returns it if it
       marks nothing.
     - bound checker erd_rate_kill_chk (credits and cancel queue); top tests kill and walker_stall
       (egress stalled in the middle of a walk)
   * - DR6
     - Staging loads and register reads ignored the active bank, so a committed row still waiting to
       drain was reloaded from the array and the next commit restored the old limit.
     - high
     - Reads of configuration tables take the open bank first, then the active bank, then the array.
       Direct writes are refused while a bank drains.
     - top test commit (read-back priority while the active bank drains, direct write and COMMIT refused while draining)
   * - DR7
     - A client cancel arriving after an account kill was accepted.
     - medium
     - Kill rejects every order type. The walker cancels for a killed scope.
     - top test kill (client cancels of a killed account)
   * - DR8
     - An exchange reject of a replace closed an order still working at the exchange, freeing 100
       lots that a later order then used.
     - medium
     - Reports name the request they answer. Acks and rejects of a replace carry the live terms.
       Only a reject of a new order closes the entry.
     - unit test order_table (reject of a replace and of a cancel); top test reports
   * - DR9
     - The audit record with both position and credit figures needed four beats, so a ready sink lost
       half the records at full load.
     - medium
     - The record carries credit used and the worst-case position on the touched side, before and
       after, and fits two beats (bit map in the interface specification).
     - every top test compares every audit record with the reference model
   * - SR1
     - A replace down from 100 to 10 freed 90 lots at once. A new buy of 90 passed, then the exchange
       filled the original 100 and the new order, for a net of 190 against a limit of 100.
     - high
     - An entry keeps live and requested terms and reserves the larger of each until the exchange
       answers. Only one unanswered replace is allowed per order.
     - order protocol model (make model); top test replace_down (a new buy beside a pending replace down is rejected for the long limit)
   * - SR2
     - A fill of the original terms arriving after an accepted replace down to 10 closed the entry, so
       the later replace reject and fills were unknown and the position was 90 short.
     - high
     - Fills apply to the live terms, and an entry with a pending replace stays until the answer.
     - order protocol model (make model); unit test order_table (fill with a replace pending); top test replace_down (fill of the original terms, then the replace reject, then the rest of the fills all match)
   * - SR3
     - A gate cancel rejected by the exchange left cancel requested set, so no later walk cancelled the
       order again while it kept filling on a killed account.
     - high
     - A reject of a cancel clears cancel requested and, while any kill is set, starts another lap.
     - order protocol model (make model, and make model-variants, whose run
       protocol_cancel_rule_before must find the fault); unit test order_table (a cancel reject
       clears both cancel flags and raises the rewalk flag to the walker); top test
       walk_cancel_reject (a second gate cancel within the bound of the lap from the rearm, after a
       partial fill, and none once the order is cancelled)
   * - SR4
     - The short-sell restriction was a static check, but whether a sell is short depends on the
       position, including earlier orders still in the loop.
     - medium
     - The restriction is checked in the loop as open sell + dQ - net > 0.
     - unit test exposure (short-sell restricted flag); top test short_sell (sales to flat and one
       past it in adjacent windows, a short sale on a flat position and a replace whose delta makes
       the sale short)
   * - SR5
     - A direct table write just after reset was accepted while the init sequencer was still clearing
       the tables, then erased.
     - medium
     - Every table command and every COMMIT with bit 0 set is refused with SLVERR until init is
       done, and STATUS shows init done.
     - top test reset_traffic (table command during init answers SLVERR)
   * - RL1
     - Open-order set S full with K1 to K4, then a cancel ack for K1 and a new order K5 of set S in one
       window, the ack first or in the same cycle. Cross-lane selects matched only equal keys, so K5
       saw four valid ways and was rejected for a full set, where it must be accepted. The same held
       for a position zeroed by a report in a full position set, and for two new orders that both
       took the last free way.
     - high
     - Same-set flags per table are formed before the round, and the later event's pre-image of
       every shared index is the earlier event's post-image, way-valid bits included.
     - top test round_set_way (a full open-order set freed by a cancel ack, a full fill, a reject of
       the new order or an unsolicited cancel, a full position set freed by a cancel ack or by a fill
       that brings the net to 0, each in every arrangement; the last free way wanted by new orders of
       adjacent windows one cycle apart and at drawn phases; a way freed and taken in one round and
       wanted again in the next window), pipeline_fill_frees_way, pipeline_cancel_frees_way; unit
       test exposure (a way of a full position set freed by the report of the round)
   * - RL2
     - Full fill of K (1,000 at 110) and, two cycles later in the same window, a buy of 600 on the same
       position and account rejected for credit. The fill's writes were dropped because the order was
       later, and the order's checkpoint was its pre-image without the fill, so the fill was lost. A
       45,000 order in the next window was accepted at 145,000 against a limit of 150,000, where the
       correct figure is 155,000.
     - high
     - The later event's checkpoint is the earlier event's post-image for every shared index. Only
       the later image is written and pushed.
     - top test round_reject_keeps_report (the case itself, and the later order rejected for a
       position limit, an unknown order, a duplicate or a zero quantity beside a full or partial fill,
       and an accepted order beside an unknown or malformed report, in every arrangement, with the
       next orders at and one past the credit limit), pipeline_full_fill_rejected_new; unit test
       exposure (a full fill beside a rejected order)
   * - RL3
     - Fill of 600 of K (1,000 at 100) and a replace of K to 1,100 in the next cycle, with the account
       at 100,000 of 150,000. Measured from the unfilled terms the replace adds 10,000 and is accepted
       20,000 over the limit. Measured from the filled terms it adds 70,000, but that took three
       carry-propagate steps in the decide stage.
     - high
     - The replace's change is max(-fU, N_new - N), checked as two carry-save sums in parallel. The
       quantity change is formed the same way. Each check applies only when the change against the
       filled entry is positive, which the table pipeline model showed to be needed.
     - top tests round_fill_replace_credit (the case in every arrangement, replaces at and one past
       the limit after fills at 100 and 90, a replace that adds nothing on an account already over its
       limit, and the quantity form against a position limit), fill_replace_adjacent,
       same_round_partial_fill, pipeline_fill_replace_long_limit, pipeline_replace_over_credit;
       unit test exposure (fill and replace of one order in one round, in both orders)
   * - RL4
     - The decide stage could not hold seven carry-save rows, a 96-bit compare, reason priority, the
       decision and the select of over a thousand image flops in 2.353 ns (a fill first, then an order
       on the same account).
     - high
     - Carry-save folding is done in L2, with one compare per check in L3. Accept and reject images
       are registered with the decision and selected where they are used (bypass, history push, write
       data), and the reason is encoded a cycle later.
     - make synth at full size. Its last run (commit b6be521) misses the clock by 4,273.1 ps in the
       position range sums of erd_position_check, a slew fault that README.md lists under Known
       issues. The same module laid out alone at 4,096 entries meets (make pnr
       TOP=erd_position_check, commit 4f9015b)
   * - RL5
     - K live 1,000 at 100, a replace to 1,200 accepted (1,200 and 120,000 reserved), then a full fill of
       the live 1,000. The plan subtracted 1,000 and N and closed K, leaving 200 and 20,000 reserved
       with no order behind them. The specification and the RTL already released the change in the
       reservation, so only the plan was wrong.
     - high
     - A fill releases the reservation before it minus the reservation after it, the reservation
       being the larger of the live and requested terms while a replace is pending. The entry stays
       until the exchange answers the replace.
     - top tests round_fill_pending_replace (the case with orders in the same and the next windows at
       the position and credit limits, a duplicate and a second replace refused while K stays, the
       ack with 200 live; a partial fill under a replace down and a reject with 0 live after the
       fill, both in every arrangement), same_round_partial_fill_replace,
       same_round_full_fill_replace, pipeline_replace_then_fill; unit test exposure (fills under
       a pending replace up and down)
   * - WA1
     - With turn-taking, a visit wants a slot only while the walker holds a cancel-queue credit, and
       credits return as egress takes gate cancels. A command then landed in a different window with
       egress stalled than with egress free, so its response (OKAY or SLVERR) and the round it
       applied in depended on egress backpressure.
     - medium
     - A waiting command takes the first idle report slot ahead of a visit, so its slot depends on
       report arrivals only. One command waits at a time, so the walker loses at most one slot per
       command.
     - top test walk_access (commands during walks at full and partial report load complete in the
       first idle slot); fill-in assertions in the ingress checker
   * - WA2
     - Software reads an open-order entry of a killed scope and writes it back with both cancel flags 0,
       while the walker is still visiting its set. A later visit marks the entry again and a second
       gate cancel for the same client order id is sent. The outcome was not stated.
     - low
     - Stated in the specification: a WRITE replaces the flags too, so a later visit of the same walk
       can mark the entry again. WRITE needs the gate disabled, so no verdict depends on it.
     - top test walk_write_remark (an entry marked, written back with both flags clear and marked
       again by a new kill's lap, and a write-back after the walker has passed its set)
   * - WA3
     - A kill during init (the kill pin held through reset) started a walk whose visits took idle
       report slots while the init sequencer owned every table slot, so a visit could read a row
       that init had not yet cleared.
     - medium
     - No visit or command takes a report slot before init is done. Commands were already refused
       with SLVERR during init.
     - top test kill_during_init (kill pin and kill register during init, a READ in the first cycle
       after init)
   * - WK1
     - An entry of a killed scope whose flags a WRITE clears after the last visit of its set in the
       lap is never marked, because a WRITE does not restart the lap.
     - medium
     - None in the design at first. WRITE needs the gate disabled and is a repair path, and the
       specification said that a WRITE does not rearm the walker. A WRITE of the open-order table
       now rearms the walker while any kill bit is set (rows WR1 to WR4).
     - top tests walk_write_remark and walk_write_passed (a write-back after the walker has passed
       the set is marked again by the lap that the WRITE starts)
   * - WK2
     - With four sets, a rewind after a restart in the same window put the pointer equal to the lap
       end, so the walk ended without visiting three sets of a later kill. The plan also gave the
       rewind distance as eight instead of four.
     - medium
     - The walker refuses to elaborate with fewer than eight sets, and the loop notes give the
       distance of four and the reason for the minimum. Every build has 16 sets or more.
     - make lint and make elab (elaboration check); no simulation test
   * - WK3
     - A kill written in the first cycle after reset starts a walk that cannot visit before init
       ends, so STATUS.walking fell long after the stated bound.
     - medium
     - The bound counts from the later of the kill and the last cycle of init.
     - top test walk_rate, kill_during_init
   * - WK4
     - A kill bit cleared while a visit is between its merge and its round left open whether the
       visit marks an entry of that scope.
     - medium
     - The specification gives the cycles whose kill bits a visit uses (E + 10 for the ways it reads,
       E + 12 for ways written in the round before, E + 16 for the count left) and says that a visit
       taken up to 12 cycles before a clear can still mark.
     - top test random_mix (kills cleared during walks, with the reference model allowing the open
       mark)
   * - WK5
     - The plan did not say which lanes decide the ways that the merge leaves out. If a visit's choice
       did, a register loaded at the end of phase 1 would depend on a visit that is dropped only
       from phase 2.
     - low
     - None in the design. Only the round's order and report decide them. The loop notes say so.
     - top test walk_dropped_visit (a visit dropped from phase 2 of its round with an order of its
       set in that round and the round before, and a visit dropped behind a report and an order of
       its set in the round its merge meets, with another order of the set in its own round);
       cover point cover_walker_dropped_visit_busy_set
   * - WK6
     - A restart in a phase-3 cycle that also launched a visit set the lap end one set past that
       visit, so the set was visited again at the end of the lap.
     - low
     - The lap end is taken from the pointer before a launch in the same cycle.
     - top test walk_rate
   * - WK7
     - Reset values of the new walker state and the fate of marked entries after a reset in mid-walk
       were not given.
     - low
     - None. All walker state is reset (eight credits, generation 0, no revisits, empty in-flight
       queue), and the specification already says that init clears the tables and that a record
       partly sent on egress is cut.
     - top test reset_mid_access (reset in a walk whose gate cancels wait on a stalled egress, then
       STATUS, the kill registers and WALKER_CANCELS read 0 and orders of the account killed before
       the reset)
   * - WK8
     - The second STATUS.walking bound names the walk's last gate cancel, which a walk with nothing
       to mark does not have.
     - low
     - That bound applies only when the walk sends a gate cancel.
     - top test walk_rate; assertion walk_end_bound_a of the bound checker erd_rate_kill_chk in
       every top-level test
   * - WK9
     - Three killed entries in ways 0 to 2 and visits of their set in adjacent rounds. The second
       visit merged the rows of ways 0 and 1 before the first one marked way 0, so at L0 it saw ways
       1 and 2 markable and held only the row of way 1. A client cancel of way 1 earlier in its round
       sent it to way 2, and resolve gave it the row of way 0, which it wrote marked into way 2.
     - high
     - A candidate counts as found only when L0 holds its row. Otherwise the visit marks nothing and
       its count of entries left brings the walker back to the set in the same lap.
     - unit test order_table (the case itself); top test walker_order (sets with two or more entries
       of killed scopes)
   * - WR1
     - The plan took the rearm when the WRITE applies, at its L5 result 18 cycles after its slot, but
       gave the walk-end bound from the WRITE's slot. With a kill set long before, no traffic and 16
       sets, a WRITE in the slot of window k (last cycle E) started a walk whose first visit went in
       window k + 5, and STATUS.walking fell by E + 100, where ts + 4V + 20 with ts = E gives E + 84.
       With a walk running, the visits of windows k + 1 to k + 4 saw the written row but did not
       count for the new lap.
     - medium
     - The rearm is taken in the cycle in which the WRITE takes its report slot, as for a new kill.
       No visit goes in that cycle, and every later visit follows the WRITE in the report lane. The
       lap begins with the set the walker takes next then, and ts + 4V + 20 holds with ts = E.
     - top test walk_write_passed (a WRITE before, during and after the visit of its set, with
       STATUS.walking read against the slot's last cycle + 4V + 20); assertions write_rearm_a,
       write_lap_a and write_no_kill_a of the bound checker erd_rate_kill_chk in every top-level
       test
   * - WR2
     - A WRITE took the slot right after a walk's last visits. With the rearm at L5, the walk ended
       and STATUS.walking read 0 for two cycles while the WRITE's entry was still unmarked, and the
       plan did not say where a rearm of an ended walk starts or when STATUS.walking rises for it.
       A cancel reject after the end of a walk left the same questions open.
     - medium
     - With the WR1 fix the rearm comes while that walk still runs. The specification now says that
       a rearm while no walk runs starts a walk at set 0, that STATUS.walking is 1 from the cycle
       after any rearm, so before a rearming WRITE's response, and in which cycle a cancel reject
       rearms.
     - top test walk_write_passed (a WRITE with another account killed and no walk running starts a
       walk of one lap, and one with no kill bit set starts none); assertion write_lap_a
   * - WR3
     - One account kill, a walk from idle, an entry in set 3 marked, then written back with both
       flags clear while the walker is at set 7. Gate cancels leave for sets 3, 10 and 3, against the
       ascending order promised for one kill with no cancel reject.
     - low
     - The order is promised only for a walk with no rearm, and every rearm, a WRITE included, can
       add one return through set 0.
     - top test walk_write_passed (gate cancel order with one return through set 0)
   * - WR4
     - Session 1 and account 7 killed, an entry of session 1 and account 3 written back with both
       flags clear, then the session kill cleared. The account kill keeps the walk going, and the
       visit of the entry's set marks nothing, where the plan said every such entry is marked.
     - low
     - The specification names the entries that are marked: those whose scope is still killed when a
       visit of their set samples the kill bits.
     - top test walk_write_passed (session 1 and account 7 killed, the entry of session 1 and
       account 3 written back after the walk has passed its set, and the session kill cleared before
       the earliest visit of that set in the lap from the WRITE's slot, 24 cycles before it on seeds
       1 and 2: the entry gets no further gate cancel and reads back unmarked, and the account 7
       entries above the lap's start get theirs)
   * - BK1
     - The loop notes kept the old rule for the account image of a rejected order and for the bucket
       time forwarded from round W+3. An order rejected with GATE_DISABLED at t0 = 4j+2 and an
       enabled order of the same account and session at 4j+4: with only the write-back changed, the
       second order refilled from the first one's time, 0.75 token where the rule gives 1.25, and a
       tod step back between the two turned a rate reject into an accept.
     - high
     - The account time of round W+3's order and the session times of the orders ahead are forwarded
       only from an order that wrote its bucket, and an order rejected with GATE_DISABLED writes no
       account image. The loop notes and the specification say so.
     - unit test exposure (disabled orders between orders of one account, with and without a step
       back); top test bucket_disabled (the enable edge between adjacent windows); bound checkers
       erd_rate_kill_chk and erd_exposure_chk (a disabled order changes no session row and no bucket
       field of a pushed account row)
   * - BK2
     - The response of a state-table command was bounded only from above. A WRITE answered at its
       slot would let CONTROL.enable rise for an order of the next window, which reads the written
       level at L0 and the bucket time from before the WRITE, refills to the burst and is accepted.
     - medium
     - None in the design. A WRITE that takes the slot of window k answers in the cycle after the
       last cycle of window k + 5, after its row has been pushed and written. The specification
       states this.
     - bound checker erd_regs_chk (response cycle of every WRITE); top test bucket_disabled (an
       enabled order right after a WRITE)
   * - BK3
     - The cycle in which a WRITE samples CONTROL.enable and the spacing of two AXI4-Lite writes were
       not given. Under one reading, a WRITE accepted in the cycle of the previous write's b handshake
       saw enable still 0 while the orders of its own window saw 1.
     - medium
     - None in the design. A WRITE accepted in cycle tw samples enable in cycle tw + 1, the value an
       order with t0 = tw samples, and ``awready`` and ``wready`` rise only in the cycle after the b
       handshake. The specification states both.
     - formal proof of the AXI4-Lite slave (one write at a time, make formal); top tests
       access_bound and commit (WRITE with the gate enabled refused)
   * - BK4
     - The obligation that no enabled order applies between a WRITE's check of CONTROL.enable and the
       moment its row is visible fails for a correct design. An order enabled at t0 = 4m+3 applies in
       round m+4, after the check of a WRITE accepted at 4m+5 and before that WRITE's round m+6.
     - low
     - The specification states the rule that holds instead: every order with t0 from tw to the cycle
       after the WRITE's response is rejected with GATE_DISABLED or an earlier reason, and every
       order before tw arrived in an earlier window and applies ahead of the WRITE.
     - top test bucket_disabled (a WRITE with an order of its account in the window before, the same
       window and the window after)
   * - BK5
     - Deferring the refill loses nothing only at one rate and burst. A COMMIT of a lower session rate
       while the gate is disabled turned an accept under the old rule into SESSION_RATE.
     - low
     - The specification drops the claim and says that the first order after a disabled interval
       refills over the whole time since its bucket time, at the rate and burst in force for it.
     - top test bucket_disabled (a session rate committed while the gate is disabled)
   * - BK6
     - A tod step back across a disabled interval: the first enabled order refills nothing, where
       the old rule refilled it from the disabled order's time.
     - low
     - Stated in the specification. That order writes its own tod as the bucket time.
     - unit test exposure (step back across a disabled order, then a refill from the new bucket
       time); top test bucket_disabled
