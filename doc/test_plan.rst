Test plan
=========

The gate is verified at the top level by one module-based SystemVerilog testbench (``erd_tb_top``).
Bus-functional models drive the order, report and reference price streams, sink egress and audit with
random backpressure, run the AXI4-Lite port and the time of day, and a transaction-level reference
model written from the specification predicts every verdict, egress record, audit record and counter.
The scoreboard compares them as they appear. Bound checker modules in ``dv/checkers`` hold the
concurrent assertions of every unit and run in every test.

The scoreboard also checks the ready and hold rules of the AXI4-Lite port in every test:

- ``awready`` and ``wready`` are low from their own handshake to the b handshake and high in the
  cycle after it,
- ``arready`` is low from its handshake until the read data is taken,
- a write response or read data held without ready keeps its value.

A test is a task selected with ``+TEST=<name>``. The suite is the list in ``dv/tests/test_list``, and
``make top-test`` runs it on the test build (``ERD_SIZE_SMALL``). Each line holds a test name, a
seed, a cycle bound (``max_cycles``) and, for a run that fails on the design as it is, the mark
``known``. Every test ends with the same final checks: no record left half sent, every record the
model expects was seen, all counters read back equal to the model's, and the model found no broken
invariant.

The bound is passed to the testbench watchdog as ``+TIMEOUT=<cycles>``. A run still going at its
bound fails with a watchdog error, so a hung test ends in seconds rather than minutes. The bound of
each run is twice the cycle count at which it passed when the bounds were set, plus 2,000, rounded
up to a multiple of 1,000. The pass line gives that count (``TEST smoke PASSED at cycle 1374``).
A line without a bound fails, and the testbench also fails a run given no ``+TIMEOUT``.

Tests
-----

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Stimulus
   * - smoke
     - A few accepted and rejected orders, an ack, two fills and an unknown cancel ack
   * - latency_random
     - 1,500 random orders with reports and reference updates, 3% framing errors, idle gaps on the
       sources and 70% egress ready
   * - full_rate
     - One order and one report in every window for 4,000 windows with egress ready, and no ingress
       stall allowed
   * - skid_backpressure
     - Egress stalled until the skid buffer is full, then released under random traffic and stalled
       again under load
   * - framing
     - Truncated orders, second beats without ``tlast`` and wrong kinds at every phase, bad types and
       sides, malformed reports, then random traffic with 20% framing errors
   * - framing_one_beat
     - One-beat records at every phase, alone and followed in the next cycle by a beat with
       ``tlast``, which waits while ``s_order_tready`` is low and is then taken as a one-beat record
       of its own
   * - reset_traffic
     - Three resets in the middle of random traffic, one with audit backpressure, and an access on
       every port in the first cycle out of reset
   * - static_checks
     - Directed orders at and one past every static limit: keys, quantity and notional, tick and lot,
       restricted classes, missing, cleared and stale references, collars in increments and basis
       points, disabled gate and kills
   * - kill
     - Kill bits from AXI4-Lite at every level and from the pin with orders around the kill edge,
       cancels and a replace of a killed account, which the kill rejects, an exchange reject of one
       of its gate cancels, whose order must then have exactly two gate cancels on egress, cancel
       acks of the account's other open orders, a second kill during a walk, then a clear and
       trading again. Every cancel, reject and ack names the session, account and instrument of its
       order. Some of the killed account's eight orders find their open-order or position set full,
       so the reject and the acks go to those that the model holds open
   * - reports
     - Every report type against every request, a fill or cancel ack beside a replace or cancel of
       the same order in both orders, exchange rejects of replaces and cancels, a cancel ack and a
       new order with the same key in one cycle, unknown reports, a fill of the old terms while a
       replace is pending, overfills and random report load
   * - exposure
     - Position limits, back-to-back orders on one position with the middle one rejected, credit at
       and one past the limit, duplicates, full open-order and position sets, replaces up and down,
       and overfills that saturate the executed notional and overflow the 96-bit credit sum
   * - buckets
     - Token buckets at exact refill boundaries, at the burst, across a time-of-day wrap and with
       the time stepping back
   * - commit
     - Table commands and COMMIT refused during init, a direct WRITE refused while enabled or
       draining, rows, sets and a table id out of range, commits between consecutive orders at each
       phase, session shadows, a full staging bank and a restage, a COMMIT refused while draining,
       reads through the open and active banks, and commits under random traffic
   * - audit_stall
     - Audit sink stalled long enough to drop records, then released
   * - axil_strobes
     - KILL_ACCOUNT_INDEX, TABLE_DATA and REF_MAX_AGE_LO written with random ``wstrb``, skewed
       address and data and a slow response ready, and read back, then an order
   * - replace_down
     - A replace down to 1 lot of a buy of 10 lots at the long limit, a new buy of 9 lots refused
       beside it, then a fill of the original terms, the exchange's reject of the replace and the
       rest of the fills, none of them unknown
   * - short_sell
     - A long sale, sales to flat and one past it in the next window, a short sale on a flat
       position, a replace whose delta makes the sale short, and the unrestricted class and buy side
   * - state_read_traffic
     - Every open-order, position and account state row read through the table window while an
       order arrives in every window and a report in about half of them. The test build uses 48
       order ids per session, 6 accounts and 6 instruments, and starts the sweep 600 cycles into
       the traffic. Larger builds scale the ids and those cycles with the open-order sets, and the
       accounts and instruments with the square root of that ratio (3,072 ids, 48 accounts, 48
       instruments and 38,400 cycles at 4,096 entries). At least 2 x OPEN_SETS of the rows read
       must be in use
   * - access_bound
     - State-table reads and writes with a report placed in each of the 24 windows after the
       command, or in all but the 1st, 16th or 17th, while orders flow
   * - walker_stall
     - Egress stalled in the middle of a walk of 14 gate cancels, and a walk of three that ends
       with egress stalled
   * - walker_order
     - One kill with orders in low sets arriving in the windows just before it, then a second kill
       once the walk has passed set 8
   * - random_full
     - Long random run with every traffic type, commits and kills on fixed seeds
   * - same_round_<report>
     - One test per report and the request it answers: same_round_ack_new, same_round_ack_replace,
       same_round_ack_cancel, same_round_partial_fill and same_round_full_fill (a live order),
       same_round_partial_fill_replace and same_round_full_fill_replace (under a pending replace),
       same_round_cancel_ack, same_round_reject_new, same_round_reject_replace,
       same_round_reject_cancel and same_round_unsolicited. The report meets, on one open order,
       position and account, a new order with another key, a new order with the same key, a
       replace and a cancel. Each pair is run with the report first, the order first, both in one
       cycle, and either one in the window before, on limits that the report moves. The rows of the
       case are read back after it.
   * - back_to_back
     - Four orders on one position in consecutive windows with the second rejected for the position
       or credit limit, its collar, as a duplicate, or as a replace, and with a report in every window
   * - fill_replace_adjacent
     - A fill and a replace of one order from seven cycles apart in one order of arrival to seven in
       the other, against a credit limit, a position limit, and a full fill that closes the order
   * - round_follow
     - A full fill and a new order of one account in one window, with the report first, the order
       first or both in one cycle, then orders one to six windows later that need both changes.
       Orders of adjacent windows with a report first in each: a limit, a new order and its cancel,
       a duplicate, consecutive fills with an overfill
   * - round_set_way
     - A full open-order or position set freed by the report of a window and taken by its order, in
       each arrangement; two new orders of adjacent windows wanting the last free way
   * - round_reject_keeps_report
     - A full or partial fill beside an order rejected for credit, position limit, unknown order,
       duplicate or zero quantity, and an accepted order beside an unknown or malformed report, with
       orders at and one past the limit in the next windows
   * - round_fill_replace_credit
     - A fill then a replace of the same order in one round or adjacent windows, at and one past
       the credit and position limits, measured from the filled terms
   * - round_fill_pending_replace
     - Fills of an order with a replace pending, up and down, then the exchange's ack or reject,
       with orders at the limits in the same and the next windows
   * - pipeline_*
     - The nine traces that the variants of the table pipeline model (make model-variants) found
       against faulty loops, one test each and two for the way freed in a round, each on one
       account with a long limit of 3 and a credit limit of 4: duplicates one and two idle windows
       after the first order (pipeline_duplicate_after_one_idle, pipeline_duplicate_after_two_idle),
       a fill four windows after a busy window (pipeline_history_depth), a fill and a new order of
       one key in one cycle (pipeline_fill_and_new_one_key), ways freed by a fill or, in a full set,
       by a cancel ack (pipeline_fill_frees_way, pipeline_cancel_frees_way), an order rejected beside
       a full fill (pipeline_full_fill_rejected_new), replaces after fills against the long limit
       and over the credit limit (pipeline_fill_replace_long_limit, pipeline_replace_over_credit),
       and a fill after a replace in one round (pipeline_replace_then_fill). Each checks its final
       state against the serial result.
   * - max_age_readback
     - REF_MAX_AGE written and read back with walking ones and zeros, random values and strobes, the
       high word alone and across a COMMIT
   * - ref_read_traffic
     - Every reference price row read six times through the table window while an order arrives in
       every window, with collars of three ticks, orders on both sides of them and feed beats on
       half of the instruments
   * - register_readback
     - CONTROL, the kill registers, TABLE_SELECT, TABLE_ROW and the session words written and read
       back, with the unmapped fourth word of a session block, then orders to show nothing stayed set
   * - reference_ignored
     - Reference beats with a wrong kind, an instrument out of range and an out-of-range clear, each
       followed by orders that a narrow collar would reject had the beat been applied
   * - reference_forward
     - A reference update from 2 cycles after to 12 cycles before an order of its instrument, on a
       collar that rejects the order only against the new reference
   * - bucket_one_short
     - Session and account buckets with a rate of 2^32 - 1 and a burst of one token, refilled for
       1 ns from empty, so an order finds one fraction unit less than a token
   * - state_write_traffic
     - Every open-order and position row in use rewritten with its own image while the gate is
       disabled and an order arrives at phase 3 of every window, then read back unchanged
   * - commit_staged_traffic
     - A COMMIT of a full staging bank that holds the traded instruments, under an order at phase 3
       and a report in every window, so orders and reports read staged rows while the bank drains
   * - staged_rows
     - Instrument and account rows staged and committed at each phase, with orders and reports
       before the COMMIT, through the drain and after it on prices and quantities that tell the old
       row from the new, reports flowing through every boundary with a fill of an open order sent
       with each COMMIT where one is open, restaging and read-back of the open bank during a drain,
       and a second COMMIT and a reference price STAGE refused
   * - random_mix
     - 4,000 orders of every kind with every report type, feed updates, framing errors and idle gaps,
       backpressure on egress, audit and AXI4-Lite, while a second process commits staged rows
       (multipliers included) under the fills, changes sessions, kills at every level, clears kills during walks, reads state tables and
       writes account state with the gate disabled
   * - walk_access
     - State-table reads and writes during a walk of 32 gate cancels at full, half and sparse report
       load, each with chosen idle windows, checked against the first idle slot and the bound
   * - walk_kill_stall
     - A second kill during a walk with egress stalled and reports flowing, for two accounts and for
       a session then an account
   * - kill_during_init
     - The kill pin held and the kill registers written during init, with a READ accepted in the
       cycle the streams open, then orders after init
   * - walk_write_remark
     - An entry marked by a walk and written back with both cancel flags clear, then marked again
       before a new kill's lap ends, and a write-back after the walker has passed the entry's set,
       marked again by the lap that the WRITE starts
   * - walk_rate
     - Kills with no traffic and egress ready: over an empty table with the kill bit rising at each
       phase, a second kill in the middle of such a walk at each phase, a table whose killed account
       holds 1, 2, 3 and 4 markable entries in four sets, and a kill during init. STATUS is read back
       to back, and each walk's length is printed with its bound. The gate cancels must leave in
       exactly set and way order
   * - walk_client_cancel
     - A client cancel of the entry that the lap's first visit would mark, arriving from three cycles
       before the kill write to one cycle after it, in a walk from idle and in a lap that begins in
       the middle of a walk. The test counts the cases whose cancel shares the window of that visit
   * - walk_cancel_reject
     - An account killed with one open order in each of three sets, one of them sharing its set with
       an order of an account that is not killed. The exchange rejects the first order's gate
       cancel, and the order fills one lot in the next window. The lap from the rearm must send
       that order exactly one more gate cancel, and STATUS.walking must read 0 by ts + 4V + 20 with
       ts the rearm cycle. A reject of the second order's cancel then starts a lap that must leave
       the first order alone, although it fills again with its second cancel pending. After cancel
       acks close the three orders, a kill of an account with no orders starts a lap that must
       send no gate cancel
   * - walk_dropped_visit
     - A set with two entries of a killed account, whose first visit leaves one and drops the visits
       behind it, and one killed entry in the next set. The visit of that set is dropped either from
       phase 2 of its round, with orders of the set in its own round and the round before, or one
       window later behind a fill of the set's killed entry and an order of the set, with another
       order of the set in its own round. Report and orders arrive in either order and in one cycle.
       The three entries must get one gate cancel each, in set and way order
   * - walk_write_passed
     - An entry of a killed account written back with both cancel flags clear before the walk's
       visit of its set, while that visit is in flight and after the walk has passed the set. It
       gets one gate cancel in the first case and two in the others, and STATUS.walking stays 1 for
       a lap after the WRITE's slot and reads 0 by the slot's last cycle + 4V + 20. A WRITE of an
       entry of an account not killed, with another account killed and no walk running, starts a
       walk of one lap with no gate cancel, and a WRITE with no kill bit set starts no walk.
       Last, an entry killed only through its session is written back after the walk has passed its
       set, and the session kill is cleared well before the lap from the WRITE's slot comes back to
       that set while an account kill keeps the walk going. The entry must get no further gate cancel
       and read back unmarked, the account's entries above the lap's start must get theirs, and
       STATUS.walking must keep the bounds above
   * - walk_write_settle
     - An entry written back with both cancel flags clear while the walker is held at its set, and
       again after eight idle windows with six empty sets above it, each followed by a walk to its
       end with no new kill. The entry must get exactly two gate cancels and read back
       marked, as the model holds it
   * - walk_clear_rekill
     - A kill cleared in mid-walk and set again, once with the walker held before the entry by a
       report in every window and once with the entry's gate cancel held in the stalled skid buffer
       at the clear, each with exactly one gate cancel for the entry
   * - walk_clear_visits
     - A walk from idle with no traffic over one account with an entry in set 2 and one in set 9, so
       that the visit of set s takes the slot of the s-th window ending after the kill bit rises.
       The kill is cleared first between the two visits and then, on a second walk, within a cycle
       or two of the edge at which the visit of set 9 still reads the bit set. Each entry must get
       a gate cancel exactly when the bit still reads 1 ten cycles after its visit's slot, and the
       model must allow and require exactly that count and leave no mark open
   * - walk_rekill_doubt
     - An entry of a killed account written back with both cancel flags clear while the model cannot
       yet tell whether a visit before the WRITE's slot marked it. In four rounds the kill is
       cleared and set again before that is known, with the walker held from the kill and with
       the walk's first visit marking the entry before the slot, a READ is accepted within a window
       of the WRITE's response, and the kill is cleared while the lap's gate cancel of the entry
       waits in the stalled skid buffer. The entry must get one, two, one and one gate cancels, the
       model must allow and require exactly that many, with at least one required right after the
       new kill, and it must leave no WRITE undecided. A fifth round writes back an entry of set 0 in
       the window after a walk's visit of the last set, so that only the WRITE's lap lets the walk
       return through set 0. The entry must get two gate cancels, and the model counts that lap
       only for visits after the WRITE's slot
   * - audit_clamp
     - Two orders placed on flat positions, then position rows written through the table window with
       a worst case at 2^47 - 1 and -2^47, orders that the position limits reject there, an order
       at -2^47, and a fill and a cancel ack of the first two orders whose figures pass 2^47 - 1,
       each record checked by hand against the saturated value as well as against the model
   * - refused_write_commit
     - A state WRITE refused at full report load, its response held until an order of the next
       window has opened the model's checkpoint, and a COMMIT that rolls back to it, then a READ of
       the row
   * - bucket_disabled
     - Orders rejected with GATE_DISABLED against session and account buckets: the time of day
       stepping back and forward across the disabled interval, a session rate committed while
       disabled, the enable edge between two adjacent windows, tick and unknown-cancel rejects that
       still refill, an account-state WRITE with an order of its account in the window before, the
       same window (phases 0, 2 and 3) and the window after, read back, and an enabled order right
       after such a WRITE
   * - lifecycle_limits
     - Fills that flip a position's sign, with orders at, one below and one past the long and short
       limits on each side of zero, replaces up and down after partial fills (one with the other
       side field), a cancel with the other side field, credit at and one past its limit against a
       replace of the filled leaves and a fill under a pending replace, a position set filled with
       two loop and static rejects on a fifth key first, freed by a cancel ack and by a fill to
       flat, and positions written at the ends of the 48-bit range against limits above the net
       range, which are read as its ends. Each verdict is held against the case's own reason as
       well as the model's
   * - lifecycle_notional
     - Prices at -2^39 and 2^39 - 1 with the largest multiplier, collar bounds in increments and in
       basis points that pass the ends of the price range, notionals of 2^64 - 2^40, 2^64 - 1 and
       exactly 2^64 against the maximum notional, ticks of 2^31 and 2^32 - 1 at the ends of the
       range, fills and a replace ack at -2^39, and overfills that saturate the executed notional
   * - lifecycle_reports
     - One client order id from all 32 sessions, with duplicates, reports whose session, account or
       instrument field matches an entry only in its low bits, cancels with the other side field
       and reuse of the id after the cancel acks. Answers to a request the entry is not waiting for
       (an ack or reject of a replace never asked, a reject of a new order with a replace pending,
       a cancel ack answering a new order), late reports of closed orders, and a full fill ahead of
       the cancel ack of a pending cancel, each followed by orders at the long limit. Last, fill
       reports by quantity: a full fill below the live leaves, fills of 0, a partial fill of the
       whole leaves, and a fill and an overfill of an entry with a replace pending
   * - lifecycle_keys
     - Cancels, replaces and reports of session 0, id 0, account 0 and instrument 0 on an empty
       table, then that key and id 2^64 - 1 of sessions 30 and 31 in use, closed and reused. An
       instrument row made invalid under an open order, then its fill and replace ack priced with
       the invalid row's multiplier. An entry written with an instrument field past the instrument
       count, filled and acked with a multiplier of 0. A cancel of quantity 0 at an unaligned price
       with no reference, and replaces with the other side field on a short-sell restricted sale.
       Account state written to 301 below 2^96 of credit, with orders at 2^96 - 1 and 2^96 against
       credit limits of 2^96 - 1 and 2^96 - 2, and an overfill that takes the sum past 2^96. The
       rows are read back at the end
   * - register_map_traffic
     - Under random orders, reports and feed beats with egress and audit backpressure and skewed
       address and data: all ones written to every read-only and unmapped word at rotating byte
       offsets, then read-back of the control words, the session blocks and random addresses.
       Register fields written with bits beyond their width, a READ through a select and row with
       high bits set, writes and reads started in one cycle, KILL_ACCOUNT written with indices at
       and past the account count and with bits above 15 set, and a READ with bit 4 of
       TABLE_COMMAND set. Seed 1 writes the even words of the map and seed 2 the odd ones.
       Counters read during traffic must never go back
   * - reset_mid_access
     - Reset in a walk whose gate cancel waits on a stalled egress behind held orders and
       reports, in a drain of staged rows that are not loaded again, while a state-table READ
       waits behind a report in every window, with only the address or only the data of a kill
       write taken, and with a write response and read data held by the master. Each is followed
       by an access in the first cycle out of reset, register read-back after init and orders of
       the account killed before the reset
   * - control_skew
     - Kill writes at every level and CONTROL writes with the address handshake nine cycles ahead
       of the data or the data five cycles ahead of the address, each with an order in the cycle
       of the later handshake or the cycle after, and write responses held at random. COMMITs
       with skewed handshakes at every phase between orders, with EPOCH and STATUS.open bank read
       right after the response. TABLE_STATUS read while a READ waits behind a report in every
       window (busy, and the read not held back by the command) and after its answer. The kill pin
       held across register clears and sets of the global bit, and one KILL_SESSION write that sets
       some sessions and clears others
   * - bucket_reasons
     - A session bucket and an account bucket of one token per 64 ns meet one rejected order of
       every kind: each framing error, both bad fields, the disabled gate, every key, kill, static
       and loop reason, and the other bucket's rate. A reject at the bucket's own time takes no
       token, and a reject 1,000 ns back moves the bucket time exactly when its reason uses the
       bucket, which a session field of 32 or more never does for the session bucket. The same
       refills and rejects then come in 14 consecutive windows with a fill of one order of the
       account in each, with a cancel and replaces at an empty bucket. Further cases: the tod held
       only in the arrival cycle of an order and of a reference update, on a bucket edge and on
       the age limit, the age across the tod wrap, a burst lowered by a commit with no time
       elapsed and a step back, the bucket of an account row that is not valid, and refills of
       one fraction unit per ns over 1.5 x 2^32 ns, 2^63 - 1 ns, 2^63 ns and 2^63 + 1 ns and of
       half a token per ns over 2^33, 2^49 and 2^62 ns
   * - audit_fifo_depth
     - The audit sink stalled with the FIFO empty: ten verdicts of which eight are kept, a record
       dropped with one beat free and kept with two, then an order and a report with room for one
       record, in one window either way round, in one cycle and in adjacent windows, and a walk of
       gate cancels with the FIFO full. AUDIT_DROPS is read after each step, and after the release
       every record and its gap flag is compared with the outcome the spec gives
   * - session_interleave
     - All 32 sessions, each with its own rate and burst, at one order and one report per window,
       with truncated, one-beat, unterminated and wrong-kind records and session fields of 32 and
       above among them. Egress stalls for 1 to 18 cycles from every phase, is ready every other
       cycle, then stalls for 26 and 34 cycles while sessions 17 and 31 are killed and reports are
       held back, so that the walker's gate cancels meet the stalls
   * - replace_collar_side
     - Replaces whose side field is the other side of their entry, priced one past and at the collar
       bound of their own side and past the bound of the entry's side, in increments (3 above, 8
       below) and in basis points (50 above, 200 below). Two more pass the collar only on their own
       side and then break the long or short limit of the entry's side, which their own side would
       not. The entries and positions are read back
   * - position_range
     - Open orders placed on flat positions whose rows are then written near the ends of the 48-bit
       range, with fills that take net past 2^47 - 1 and -2^47 (one an overfill) and up to exactly
       2^47 - 1, a cancel ack that takes open buy below 0, and a replace ack that takes open sell
       past 2^48 - 1. Each report is followed in its own window by an order that only the limited
       value decides. Then orders up to and one past 2^47 - 1 and 2^47 under limits of 2^48 - 1,
       and every position read back
   * - read_meets_write
     - A read of each directly written register (TABLE_DATA, TABLE_ROW, TABLE_SELECT,
       REF_MAX_AGE_LO, a session rate, CONTROL, KILL_SESSION, KILL_GLOBAL, KILL_ACCOUNT_INDEX)
       taken one cycle before, in the cycle of, and one and two cycles after the acceptance of a
       write of it, and a read of KILL_ACCOUNT around a write of the index. Each value is checked
       against the old or new value by the test as well as against the model
   * - walk_sinks_stalled
     - Egress and audit sinks stalled together from before an account kill whose walk wants 16
       gate cancels, with reports in half the windows and orders of another account held at
       ingress. While nothing leaves, state-table READs of each state table, a COMMIT of staged
       account rows and its drain, a session kill that adds 16 more cancels, and an open-order
       WRITE of an entry no kill covers, which starts another lap. The time of day wraps during
       the stall. The sinks are then released in either order, and exactly 32 gate cancels must
       leave in set order with at most two returns to a lower set
   * - reset_stalled_walk
     - Reset while both sinks are stalled, the walker's cancel queue is full, staged rows drain
       and a READ waits behind a report in every window, then reset again in the middle of init.
       Each time an order, a report and a reference beat wait for the first cycle out of reset
       and are taken only when the streams open, a table command in that cycle is refused and an
       ID read answers. After init the registers, counters and staged rows must read zero, and a
       new kill with both sinks stalled must give one gate cancel per open entry
   * - walk_matched_egress
     - An order in every window (cancels of unknown orders) and egress ready exactly every other
       cycle, which matches that inflow, with reports held back. An account with six open orders
       in six sets is killed eight windows in, and all six gate cancels must leave egress within
       the 152 windows that the pattern lasts after the kill
   * - state_rmw_overwrite
     - An open-order entry read, then acknowledged and filled by reports, and written back with the
       image read before them. The entry is then written back with a fill in the first window after
       the WRITE's acceptance and the second window idle or holding an unknown report, and with a
       fill in the window after the WRITE's slot, and a READ is held back by a fill of its first
       window. Each READ must show the written leaves and acknowledged flag, less only the fills
       placed after the WRITE, while the position keeps every fill. A replace of the entry is then
       checked against the written row
   * - walk_report_starved
     - An account with entries in five sets killed while an unknown report arrives in every window,
       at each phase in turn, for about 100 windows. STATUS.walking must read 1 and no gate cancel
       may leave meanwhile. Once the reports stop, the gate cancels must leave in set order and
       STATUS.walking must read 0 by tq + 4V + 20, where tq is the last cycle of the last window
       that held a report

Unit testbenches
----------------

``make unit-test`` builds five testbenches of their own on the test build and runs each once with
seed 1. Each counts its checks and passes only with none failed. Expected values come from a
reference model inside the testbench or from the language's own arithmetic, never from the unit.

.. list-table:: Unit testbenches
   :header-rows: 1
   :widths: 18 22 60

   * - Name
     - Top
     - Stimulus and checks
   * - wrappers
     - ``erd_wrappers_tb``
     - The reset synchronizer, whose output must rise two edges after its input, the two-flop
       synchronizer, the FIFO wrapper against a queue under random pushes and pops with a reset in
       the middle, and the RAM wrapper in eleven shapes of macros and copy groups, with reads and
       writes at every tile row boundary
   * - booth
     - ``erd_booth_mul_tb``
     - The pipelined radix-4 Booth multipliers in twelve widths, signednesses and stage counts (two of
       them exhaustive at 8 x 8 bits), the product chains that issue two dependent products per
       window, the Dadda trees, Booth rows merged with accumulator rows, the prefix adders and the
       recoders, all against the language multiply and add, with a reset that drops the products in
       flight
   * - order_table
     - ``erd_order_table_tb``
     - ``erd_order_table`` alone, with a driver that plays the ingress lanes and the decision of the
       check evaluator. Directed cases, the report and order of one key in one window in every
       arrangement, 3,000 random windows with an account killed and cleared, and a read of every
       way. Flags, reservations, visit results, rewalks, overfills and read rows are checked against
       the testbench's own model of the entries
   * - exposure
     - ``erd_exposure_tb``
     - ``erd_exposure`` alone, with the reservations that a model of the open-order table hands it.
       Directed scenarios (position and credit limits, short-sell restriction, buckets with killed,
       framing and disabled orders and time steps back), sweeps of the state rows, random windows and
       random traffic cut by a reset, checked window by window against the testbench's model
   * - model
     - ``erd_model_selftest``
     - The transaction-level reference model alone, on directed scenarios whose verdicts, audit
       records and rows are worked out by hand from the specification

The formal proofs of ``make formal`` and their concurrent copies in the bound checkers are described
in doc/formal.rst.

Requirements and coverage
-------------------------

Every requirement below is checked by the scoreboard or the model in the tests named, and reached by
the cover points named. The cover points are ``cover property`` statements in ``dv/checkers/erd_cover.sv``,
bound to ``erd_gate`` by ``dv/checkers/erd_bind_cover.sv``. Reason cover points are written
``cover_reason_<name>``, one per code from 0x01 to 0x2C.

.. list-table:: Specification
   :header-rows: 1
   :widths: 6 34 20 40

   * - Id
     - Requirement
     - Tests
     - Cover points
   * - S1
     - Reset: every ready low and every valid low in reset and for two cycles after, everything in
       flight ends, init clears the tables, table commands and COMMIT with bit 0 set refused until
       init is done, streams open in the cycle after init
     - reset_traffic, reset_mid_access, reset_stalled_walk, smoke
     - cover_reset_mid_traffic, cover_reset_mid_egress_record, cover_register_first_cycle,
       cover_order_first_open_cycle, cover_report_first_open_cycle
   * - S2
     - Windows: one transfer start per stream and window, the second beat in the cycle after the
       first, no backpressure at one order and one report per window
     - full_rate, latency_random
     - cover_order_report_same_cycle, cover_order_last_phase, cover_full_rate_run
   * - S3
     - Order framing errors and bad fields, each order with exactly one verdict
     - framing, framing_one_beat, session_interleave
     - cover_order_one_beat, cover_order_truncated, cover_order_second_without_last,
       cover_order_wrong_kind, cover_reason_framing, cover_reason_bad_field
   * - S4
     - Malformed reports change no state and are counted
     - framing
     - cover_report_framing, cover_report_bad_field
   * - S5
     - Reference price: an order sees updates of earlier cycles only, clear flag, ignored beats
     - static_checks, latency_random, random_full, ref_read_traffic, reference_ignored,
       reference_forward
     - cover_reference_with_order, cover_reference_before_order, cover_reference_clear,
       cover_reference_ignored, cover_reason_ref_missing, cover_reason_ref_stale
   * - S6
     - Egress: every order forwarded whole through a 16-beat skid buffer, missing beats sent as zero,
       ingress held only when the skid buffer has no room, gate cancels only between records. The
       cycles in which an order's beats leave are checked by the skid buffer's assertions
       (doc/formal.rst), not by the scoreboard
     - skid_backpressure, framing, kill, session_interleave, walk_sinks_stalled,
       walk_matched_egress
     - cover_skid_full, cover_gate_cancel_egress, cover_gate_cancel_waiting,
       cover_verdict_egress_stalled
   * - S7
     - Verdict exactly 32 cycles after the first beat, in arrival order, with session, client order
       id and sequence number
     - every test
     - cover_verdict_accept, cover_verdict_egress_stalled, cover_verdict_audit_stalled,
       cover_verdict_at_commit, cover_verdict_during_walk
   * - S8
     - Event order: a report before an order of the same cycle, every event sees the decided effect
       of all earlier ones, walker visits and state accesses in idle report slots
     - reports, exposure, random_full, state_read_traffic, same_round_*, round_follow,
       round_reject_keeps_report
     - cover_order_report_same_cycle, cover_report_then_order_one_account,
       cover_order_then_report_one_account, cover_orders_adjacent_one_account,
       cover_orders_adjacent_one_position, cover_walker_visit_with_order, cover_access_with_order
   * - S9
     - Static reasons 0x03 to 0x12 and their priority, with the arithmetic of notional, tick, lot
       and both collar forms, a replace collared on its own side field
     - static_checks, lifecycle_notional, lifecycle_keys, replace_collar_side
     - cover_reason_gate_disabled to cover_reason_collar
   * - S10
     - Open orders: duplicate, unknown order, cancel pending, replace pending, full set, replace
       checked on its delta
     - reports, exposure, replace_down, random_full, same_round_*, round_set_way,
       round_fill_pending_replace, lifecycle_limits, lifecycle_reports, lifecycle_keys
     - cover_reason_duplicate, cover_reason_unknown_order, cover_reason_cancel_pending,
       cover_reason_replace_pending, cover_reason_order_set_full
   * - S11
     - Report effects on an entry, unknown reports counted, overfills counted
     - reports, random_full, lifecycle_reports, lifecycle_keys
     - cover_ack_new, cover_ack_replace, cover_ack_cancel, cover_partial_fill, cover_full_fill,
       cover_cancel_ack, cover_unsolicited_cancel, cover_reject_new, cover_reject_replace,
       cover_reject_cancel, cover_report_unknown, cover_report_overfill
   * - S12
     - Position and credit checks, short-sell restriction, position set full, notional saturation,
       positions limited to their range
     - exposure, short_sell, back_to_back, round_set_way, round_fill_replace_credit,
       lifecycle_limits, lifecycle_notional, lifecycle_keys, position_range
     - cover_reason_position_set_full, cover_reason_short_sell_restricted,
       cover_reason_long_limit, cover_reason_short_limit, cover_reason_credit_overflow,
       cover_reason_credit_limit
   * - S13
     - Token buckets per session and account, exact fixed-point refill, step back refills nothing,
       neither bucket used by an order rejected with GATE_DISABLED
     - buckets, bucket_one_short, bucket_disabled, bucket_reasons
     - cover_session_bucket_one_token, cover_session_bucket_one_short,
       cover_session_bucket_at_burst, cover_account_bucket_one_token,
       cover_account_bucket_one_short, cover_refill_across_wrap, cover_refill_step_back,
       cover_reason_session_rate, cover_reason_account_rate
   * - S14
     - Kill bits at three levels from AXI4-Lite and the pin, with their exact edge
     - kill, static_checks, control_skew
     - cover_kill_pin, cover_kill_write_global, cover_kill_write_session,
       cover_kill_write_account, cover_order_killed_at_edge, cover_order_before_kill,
       cover_reason_kill_global, cover_reason_kill_session, cover_reason_kill_account
   * - S15
     - Cancel-all walker: one mark per visit, entries with a cancel in flight left alone, a set
       with entries left visited again and the visits in between dropped, a new lap after an
       exchange reject of a cancel, a kill during a walk extends it, gate cancels in set order from
       set 0 with one return per extension and in way order within a set, STATUS.walking held while
       gate cancels wait for egress and down by 20 cycles after the walk's last visit or once its
       last gate cancel is valid on egress (bound checker, every walk) and by ts + 4V + 20 with no
       traffic, no visit before init, a new lap after a WRITE of an open order while a kill bit is
       set, which marks a written-back entry again (a second time only when the entry's next gate
       cancel came from a visit before the WRITE's slot), a client cancel that takes the entry a
       visit would mark, every gate cancel from a visit (placed by the tod of its audit record)
       whose kill bits cover the entry's scope, and no visit while a report arrives in every window,
       with the bound counted from the last window that held one
     - kill, walker_stall, walker_order, walk_kill_stall, kill_during_init, walk_write_remark,
       walk_rate, walk_client_cancel, walk_cancel_reject, walk_dropped_visit, walk_write_passed,
       walk_write_settle, walk_clear_rekill, walk_rekill_doubt, walk_clear_visits, random_mix,
       random_full, walk_sinks_stalled, reset_stalled_walk, walk_matched_egress, walk_report_starved
     - cover_walker_mark, cover_walker_rewalk, cover_walker_write_rearm, cover_walker_entries_left,
       cover_walker_visit_dropped, cover_walker_dropped_visit_busy_set, cover_kill_during_walk,
       cover_kill_cleared_during_walk, cover_walker_visit_with_order,
       cover_walker_visit_with_client_cancel, cover_audit_gate_cancel,
       cover_walk_marks_two_sets, cover_walk_return_after_kill, cover_gate_cancel_stalled_walk,
       cover_walk_end_after_gate_cancel
   * - S16
     - Registers and counters, refused commands with SLVERR, AXI4-Lite ready and hold rules
       (scoreboard, every test). A read that meets a write returns the register of the cycle
       after the read: the new kill bits from one cycle after the write, TABLE_DATA and
       TABLE_STATUS (busy included) by the table command's write response, and EPOCH,
       STATUS.open bank and STATUS.draining from one cycle before the commit boundary (model,
       every test)
     - smoke (final checks), commit, max_age_readback, register_readback, axil_strobes,
       register_map_traffic, read_meets_write, control_skew
     - cover_write_refused
   * - S17
     - Shadow commit at a window boundary for orders and reports (a report's multiplier from the
       row in force at its configuration read), drain, staging bank of 64 rows, reads through the
       banks, state table accesses as events
     - commit, commit_staged_traffic, staged_rows, random_mix
     - cover_commit_between_orders, cover_config_read_draining, cover_staging_bank_full,
       cover_verdict_at_commit, cover_access_with_order
   * - S18
     - Audit: one record per verdict, report and gate cancel, drop with the gap flag on the next
       record, never a wait on the sink, worst-case position figures saturated at 2^47 - 1
     - audit_stall, reset_traffic, audit_clamp, audit_fifo_depth
     - cover_audit_drop, cover_audit_gap, cover_audit_gate_cancel, cover_verdict_audit_stalled
   * - S19
     - State-table commands: the first idle report slot of the 16 windows after acceptance, a
       response by the cycle after the fifth window past it, SLVERR with TABLE_STATUS.error and no
       change in the cycle after the 16th, reports never slowed, and a READ value the row held
       where the access was placed, after every event of the windows before its slot and ahead of
       a walker visit. A WRITE replaces the whole row after every report of the windows before its
       slot. A command that the next command follows within four cycles is judged like any other
     - access_bound, state_read_traffic, state_write_traffic, commit, walk_access,
       refused_write_commit, state_rmw_overwrite
     - cover_access_with_order, cover_access_waited, cover_access_last_window,
       cover_access_refused_at_bound, cover_write_refused

.. list-table:: Targets, acceptance invariants and corner cases
   :header-rows: 1
   :widths: 6 34 20 40

   * - Id
     - Requirement
     - Tests
     - Cover points
   * - T1
     - Every verdict at exactly cycle 32, including commits, kills and full report load
     - every test, full_rate, commit, kill
     - cover_verdict_at_commit, cover_verdict_during_walk, cover_full_rate_run
   * - T2
     - One order and one report every window with no ingress backpressure while egress is ready
     - full_rate
     - cover_full_rate_run
   * - T3
     - Every order arriving 4 or more cycles after a kill is rejected
     - kill
     - cover_order_killed_at_edge, cover_order_before_kill
   * - A1
     - Exactly one verdict per order, in order, at cycle 32 (scoreboard)
     - every test
     - cover_verdict_accept and the reason cover points
   * - A2
     - Each position equals accepted open quantity plus fills minus releases (model ledger, checked
       after every event)
     - every test
     - cover_partial_fill, cover_full_fill, cover_cancel_ack, cover_reject_new
   * - A3
     - No accepted order breaches a limit in force (model re-check of every accept)
     - every test
     - cover_verdict_accept, cover_commit_between_orders
   * - C1
     - Back-to-back orders on one position with the middle one rejected
     - back_to_back, exposure, random_full
     - cover_orders_adjacent_one_position, cover_position_middle_rejected
   * - C2
     - A fill and a replace of one order in adjacent slots
     - fill_replace_adjacent, round_fill_replace_credit, same_round_partial_fill, reports
     - cover_fill_then_replace, cover_replace_then_fill
   * - C3
     - An epoch commit between consecutive orders
     - commit
     - cover_commit_between_orders
   * - C4
     - A token bucket at exact refill boundaries and across the time-of-day wrap
     - buckets
     - cover_session_bucket_one_token, cover_session_bucket_one_short,
       cover_account_bucket_one_token, cover_account_bucket_one_short, cover_refill_across_wrap,
       cover_tod_wrap
   * - C5
     - A kill arriving in the middle of a cancel-all walk
     - kill
     - cover_kill_during_walk

Cover points
------------

Most cover points read the gate's ports and the lane records of ``erd_gate``. Lane covers sample at
phase 0, when the lanes of the window are settled, so they count windows and not cycles. A few points
need a signal that no gate net carries, and the bind takes it from inside the unit: the window phase
and the skid buffer free count (``u_ingress``), the audit drop (``u_audit``), the session bucket
level and the refill inputs (``u_rate_kill.u_token_buckets``) and the account bucket level and the
round's bucket flags (``u_exposure``). A rename there breaks the coverage build, which is intended.

The walker checker ``erd_kill_walker_formal_chk`` holds one more ``cover property``,
``walk_checked_c``, which counts the walks that its bound applies to. It is not a point of this
plan, and ``make coverage`` neither counts nor requires it.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 36 64

   * - Cover point
     - Hit when
   * - cover_verdict_accept
     - a verdict accepts
   * - cover_reason_<name>
     - a verdict rejects with that reason (31 points)
   * - cover_verdict_egress_stalled
     - a verdict is given while egress has a beat and no ready
   * - cover_verdict_audit_stalled
     - a verdict is given while the audit stream has a beat and no ready
   * - cover_verdict_at_commit
     - a verdict is given in the phase-3 cycle at whose end a commit takes effect
   * - cover_verdict_during_walk
     - a verdict is given while a walk runs
   * - cover_order_report_same_cycle
     - an order first beat and a report arrive in one cycle
   * - cover_order_last_phase
     - an order first beat arrives at phase 3, so its second beat opens the next window
   * - cover_full_rate_run
     - 16 windows in a row each take an order and a report
   * - cover_skid_full
     - the skid buffer has no free entry
   * - cover_gate_cancel_egress
     - a gate cancel beat leaves on egress
   * - cover_gate_cancel_waiting
     - a gate cancel waits behind another one still held for egress
   * - cover_order_one_beat
     - a first beat carries ``tlast``
   * - cover_order_truncated
     - the cycle after a two-beat first beat has no valid beat
   * - cover_order_second_without_last
     - a second beat arrives without ``tlast``
   * - cover_order_wrong_kind
     - a first beat has a kind other than 0x4F
   * - cover_report_framing
     - a report arrives with a wrong kind or without ``tlast``
   * - cover_report_bad_field
     - a report arrives with a type above 5 or a request above 2
   * - cover_reference_with_order
     - a reference update and an order first beat for one instrument arrive in one cycle
   * - cover_reference_before_order
     - an order first beat arrives the cycle after a reference update of its instrument
   * - cover_reference_clear
     - a reference update clears its price
   * - cover_reference_ignored
     - a reference beat with a wrong kind or an instrument out of range arrives
   * - cover_report_then_order_one_account
     - a report and an order of one account share a window, and the report applies first (it arrived
       in the same cycle as the order or earlier)
   * - cover_order_then_report_one_account
     - the same with the order applied first
   * - cover_orders_adjacent_one_account
     - orders of one account arrive in adjacent windows
   * - cover_orders_adjacent_one_position
     - orders of one account and instrument arrive in adjacent windows
   * - cover_position_middle_rejected
     - three orders on one position decide in three windows in a row, the first accepted and the
       second rejected
   * - cover_fill_then_replace
     - a fill and a replace of one order share a window, and the fill applies first
   * - cover_replace_then_fill
     - the same with the replace applied first
   * - cover_ack_new, cover_ack_replace, cover_ack_cancel
     - an exchange ack applies to an entry, answering that request
   * - cover_partial_fill, cover_full_fill
     - a fill applies to an entry
   * - cover_cancel_ack, cover_unsolicited_cancel
     - a cancel ack or an unsolicited cancel applies to an entry
   * - cover_reject_new, cover_reject_replace, cover_reject_cancel
     - an exchange reject applies to an entry, answering that request
   * - cover_report_unknown
     - a well-formed report matches no entry
   * - cover_report_overfill
     - a fill above the live leaves applies
   * - cover_kill_pin
     - ``kill_pin`` rises
   * - cover_kill_write_global, cover_kill_write_account
     - a register write of 1 to the global kill bit, or to the kill bit of an account below the
       account count
   * - cover_kill_write_session
     - a KILL_SESSION write sets a session bit that was clear
   * - cover_order_killed_at_edge
     - an order arrives in the last cycle before a kill bit covering it is set, and is killed
   * - cover_order_before_kill
     - an order arrives two cycles before the first kill bit is set, and is not killed
   * - cover_kill_during_walk
     - a kill bit goes from 0 to 1 while a walk runs
   * - cover_kill_cleared_during_walk
     - a kill bit is cleared while a walk runs
   * - cover_walker_mark
     - a walker visit marks an entry
   * - cover_walker_rewalk
     - an exchange reject of a cancel asks the walker for another lap
   * - cover_walker_write_rearm
     - a state-table WRITE of the open-order table enters the loop while a kill bit is set
   * - cover_walker_entries_left
     - a walker visit leaves markable entries in its set
   * - cover_walker_visit_dropped
     - a walker visit launched after a visit that left entries is dropped
   * - cover_walker_dropped_visit_busy_set
     - a dropped walker visit shares its round with an order of the visited set, and the round
       before held a report that hit an entry of that set
   * - cover_walker_visit_with_order
     - a walker visit and an order share a window
   * - cover_walker_visit_with_client_cancel
     - a walker visit and a client cancel of an entry in the visited set share a window
   * - cover_walk_marks_two_sets
     - a walker visit marks an entry in another set than the first mark of its walk
   * - cover_walk_return_after_kill
     - after a kill during the walk, a visit marks an entry in a lower set than the walk's last mark
   * - cover_gate_cancel_stalled_walk
     - during a walk, a gate cancel waits for the skid buffer while egress holds a beat without
       ready
   * - cover_walk_end_after_gate_cancel
     - STATUS.walking falls more than 20 cycles after the slot of the walk's last visit, held by a
       gate cancel
   * - cover_session_bucket_one_token
     - a new order or replace finds exactly one token in its session bucket after the refill
   * - cover_session_bucket_one_short
     - the same with one fraction unit less than a token
   * - cover_session_bucket_at_burst
     - a session bucket refills to exactly its burst
   * - cover_account_bucket_one_token, cover_account_bucket_one_short
     - the same two cases for the account bucket
   * - cover_refill_across_wrap
     - a refill's time of day is numerically below the bucket time but less than 2^63 ahead of it
   * - cover_refill_step_back
     - a refill sees the time of day step back (elapsed of 2^63 or more)
   * - cover_tod_wrap
     - ``tod_ns`` wraps through zero
   * - cover_commit_between_orders
     - orders in adjacent windows read different epochs
   * - cover_config_read_draining
     - an order reads its configuration while the active bank drains
   * - cover_staging_bank_full
     - a staging command is refused because the bank is full
   * - cover_write_refused
     - an AXI4-Lite write is answered with SLVERR
   * - cover_access_with_order
     - a state table access and an order share a window
   * - cover_access_waited
     - a state table access takes a report slot after at least one window refused it
   * - cover_access_last_window
     - a state table access takes the report slot of its 16th window
   * - cover_access_refused_at_bound
     - a state table access is refused in its 16th window and stops waiting
   * - cover_audit_drop
     - an audit record is dropped
   * - cover_audit_gap
     - an audit record leaves with the gap flag set
   * - cover_audit_gate_cancel
     - a gate cancel audit record leaves
   * - cover_reset_mid_traffic
     - ``rst_n`` falls while a lane holds an event
   * - cover_reset_mid_egress_record
     - ``rst_n`` falls between the two beats of an egress record
   * - cover_register_first_cycle
     - an AXI4-Lite address is taken in the first cycle the port is ready after reset
   * - cover_order_first_open_cycle, cover_report_first_open_cycle
     - an order first beat or a report is taken in the cycle the streams open

Coverage measurement
--------------------

``make top-test`` builds the testbench with ``--coverage-line`` and ``--coverage-user`` (the cover
files come in with ``dv/checkers/checkers.f``) and runs every line of ``dv/tests/test_list`` on it
with its own seed. ``make coverage`` runs ``make top-test`` and merges the data files of the passing
runs with ``verilator_coverage``. A run that fails is not counted, and the target fails while any
run not marked known fails.

Only points in ``rtl/`` are counted. The testbench, the checkers, the model and the RAM models in
``dv/`` are left out. The figures are counted as follows.

- Lines are the lcov line records that ``verilator_coverage --write-info`` makes from these points.
  A line is covered when a point spanning it was hit. A continuous assignment without a conditional
  operator carries no point, so the line figure covers procedural code, functions and conditional
  assignments.
- Branches are the arm points: both arms of every ``if`` (an ``else`` that is left out included),
  every ``case`` item including ``default``, and both sides of every conditional operator that
  Verilator instruments. Verilator has no separate branch switch. Its line coverage types most of
  these points ``branch`` (comments ``if``, ``else``, ``cond_then``, ``cond_else``) and some
  ``line`` (comments ``if``, ``else``, ``elsif``, ``case``), and both kinds are counted. The
  ``block`` points of straight code are lines only.
- Points of one module are merged over its instances with the same parameters. A module built with
  several parameter sets has points for each set, so its lines count once but its arms count once
  per set.

The target fails below 90% of lines or 90% of branches, when a cover point of this plan was never hit,
or when the number of cover points in the data differs from the number in ``erd_cover.sv``. It
prints the table by unit and every cover point with its count, and leaves the uncovered lines and
branches in ``uncovered.txt`` and annotated sources in ``annotated/`` under the coverage build folder.

Exclusions are entries ``file:line:word`` in ``EXCLUDE`` of ``dv/tests/coverage.mk``. The word must
still be on that line, or the target fails, so an exclusion cannot silently move to other code. Every
exclusion is listed here with its reason.

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 34 66

   * - Lines
     - Reason
   * - ``erd_audit_counters.sv`` 34 to 35 (``word_of``)
     - Constant function. It is called only in localparam declarations, so it runs during
       elaboration and never in simulation.
   * - ``erd_check_eval.sv`` 57 to 58 (``flag_set``)
     - Constant function, as above. The ``flag_of`` it calls is also used at run time and stays
       counted.
   * - ``erd_dadda_tree.sv`` 12 to 30 (``dadda_target``, ``level_count``, ``height_after``)
     - Constant functions that size the tree, as above
   * - ``erd_notional_mul.sv`` 85 to 102 (``scale_term_count``, ``scale_term_shift``)
     - Constant functions that place the basis-point scale terms, as above
   * - ``erd_regs.sv`` 455 (``default`` of the engine case)
     - The engine register is reset to IDLE and only ever loaded with one of its five named states,
       so the default arm cannot be reached.
   * - ``erd_product_chain.sv`` 51 (``single_issue``)
     - The single-product input is tied to 0 in the order, report and lot chains, so the arm cannot
       be reached there. The exclusion is by line, so it also drops the tick chain's points for this
       line, which are hit (the collar products).

Results
-------

``make coverage`` reports the runs of ``make test``, whose top-level build records line and
cover-point coverage, so ``make ci`` runs the test list once for both. In a rehearsal of
``.ci/run`` from a clean clone of commit bda60fe, all 185 runs of the test list passed and were
measured, and the target passed.

.. list-table:: Measured coverage
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Figure
     - Covered
     - Total
     - Result
     - Target
   * - Lines in ``rtl/``
     - 2,645
     - 2,646
     - 100.0%
     - 90%
   * - Branches in ``rtl/``
     - 1,298
     - 1,311
     - 99.0%
     - 90%
   * - Cover points
     - 115
     - 115
     - all hit
     - all hit

The per-unit figures below come from an earlier run of 144 runs, which left 1 line and 9 branches
uncovered. The run of commit bda60fe left the same line and branches uncovered and four more
branches, the bare returns of the range functions in ``erd_position_check.sv`` (lines 112, 113, 122
and 123), which the tool does not count (see below). Every unit not at 100% is listed with what its
uncovered code needs. The line numbers here and in the paragraph after the table are those of commit
bda60fe, and later changes to these files can move them.

.. list-table:: Units below 100%
   :header-rows: 1
   :widths: 24 12 12 52

   * - Unit
     - Lines
     - Branches
     - Uncovered
   * - ``erd_exposure_figures.sv``
     - 14/14
     - 14/16
     - Line 95: a worst-case position figure clamped at the negative limit. No stored position
       reaches it, because net is at least -2^47 and the open quantities are unsigned.
   * - ``erd_order_table.sv``
     - 151/152
     - 55/57
     - Lines 89 and 95 and the return on line 96: taken, not counted (see below).
   * - ``erd_position_check.sv``
     - 128/128
     - 20/24
     - Lines 112, 113, 122 and 123: bare returns of ``net_limited`` and ``open_limited``.
       position_range sends fills and reports past each bound and passes, but the tool does not
       count such arms (see below).
   * - ``erd_exposure.sv``, ``erd_order_resolve.sv``
     - 169/169, 46/46
     - 43/45, 15/18
     - Taken, but not counted by the tool (see below)

Verilator 5.052 never counts an ``if`` arm whose body is a bare ``return``, because the arm's
counter is placed after the return. We keep such arms in the count as uncovered rather than exclude
them. They are ``erd_exposure.sv`` 98 and 107, ``erd_order_resolve.sv`` 104 to 106 and
``erd_order_table.sv`` 89 and 95 (with the return on line 96). The count of each function's block
less the count of the arm's ``else`` gives the times the arm was taken, and it is above zero for
every one of them. The ``if`` arm at ``erd_exposure_figures.sv`` 95 is the same case. It was taken
only for the positive clamp.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate test bugs. Each row is a one-line
fault in a design file and names the test that must fail on it. ``dv/mutants/draw.sh`` draws the
rows with ``shuf`` from a fixed seed over every unit but the package and the top level, and keeps
at least 15 live rows of each kind (control and data). ``make mutants`` applies each live row to a
copy of ``rtl/`` under the build folder and runs its test, a unit testbench once or a top-level
test on every seed that the test has in ``dv/tests/test_list``. A row is judged as follows:

- killed, when its test fails with the fault and passes without it,
- equivalent, when its eqy proof listed in ``dv/mutants/equivalent.tsv`` passes,
- waived, when it survives and ``dv/mutants/waivers.tsv`` gives the reason that no test kills it.

Any other survivor fails the target, and at most two rows may be waived. New rows are committed
before they are run, and a later draw only adds rows. A row keeps its fault. When its line moves,
``draw.sh`` follows the exact text to its new line, and when the line is gone the row becomes a
comment that names the file and line. A row that does not build leaves the table the same way.

.. list-table:: Mutant table at commit e69654e
   :header-rows: 1
   :widths: 40 60

   * - Rows
     - Count
   * - Drawn
     - 55 (m01 to m55)
   * - Retired, line gone
     - 23, the last two m31 and m41
   * - Live
     - 32, of which 17 control and 15 data
   * - With an eqy proof
     - 6 (m34, m39, m42, m53, m54, m55)
   * - Waived
     - 0

Row m41 was drawn on the default assignment of ``first_way`` in ``erd_order_resolve.sv``, which has
since moved into ``lowest_way``, and m31 on the short limit register in ``erd_exposure.sv``, which
now clamps the limit. We retired both with ``draw.sh`` rather than give them new faults. Its draw at
the default seed added no row, because both kinds still had at least 15 live rows, so there was no
new row to run. In the ``.ci/run`` rehearsal of commit e69654e, the 32 live rows gave 26 killed and
6 equivalent. m38 sets the drainer read pipeline at reset, and the bound checker of the reference
tables now sees it, because it asserts that the registered draining flag equals the drainer's
(``draining_exact_a``). Its waiver was therefore removed.

A top-level row costs mostly its build, so a shorter test saves little. We checked this on five
rows that name longer tests, with ``make mutants ROWS="m11 m13 m29 m30 m36" JOBS=2`` on commit
4662021, a scratch copy of the table that named smoke for those rows, and the runner changed to run
every seed after a kill. The compiler cache was empty and the machine was shared with other builds
and a layout. The runner's baseline build of the testbench timed out at 1,200 s, so it reported
every row as not run, and the results below are read from the row logs. CPU time is the figure
that make mutants printed, and wall time comes from the row folders.

.. list-table:: Rows run against smoke
   :header-rows: 1
   :widths: 10 16 44 15 15

   * - Row
     - Named test
     - Smoke, seeds 1 and 2
     - CPU
     - Wall
   * - m11
     - reset_traffic
     - killed at cycle 7, where an ingress checker assertion stops the run in the first init
     - 544 s
     - 1,043 s
   * - m13
     - commit
     - survived
     - 521 s
     - 1,003 s
   * - m29
     - reports
     - killed, audit mismatch at cycle 741
     - 185 s
     - 349 s
   * - m30
     - commit
     - survived
     - 143 s
     - 273 s
   * - m36
     - static_checks
     - killed, ``static_first_a`` assertion
     - 141 s
     - 173 s

A second run with the cache filled passed smoke on both seeds without the fault. In it m11 took
139 s of CPU and 298 s of wall time, of which 294 s was the build, and m13 took 149 s and 313 s. We
stopped that run after those two rows to free memory for other builds. We kept the test of every
row, because smoke does not kill m13 and m30, and for the others it would save only seconds of run
time.
