Exposure loop
=============

The exposure loop applies the order and the report-lane event of one window together, in round
W+4 of their arrival window W. The round spends its four cycles as four registered stages, L0 to L3,
one per phase. The earlier arrival applies first inside the round, and the report lane wins a tie
(``report_goes_first`` in ``erd_pkg``). The later event sees the earlier one through cross-lane
selects. Round W+4 starts from the registered final images of round W+3, so every event sees the
decided effect of every earlier order and report.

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
     - state read request at phase 0, ways valid at phase 2
     - state read request at phase 1, ways valid at phase 3
   * - W+3
     - history lookup, key compares of array ways and history rows, same-key and same-set flags
       against the other event of the round and against both events of round W+3, fill digits and
       bucket elapsed time
     - as the order lane
   * - W+4
     - L0 resolve, L1 and L2 arithmetic, L3 compare and decide
     - L0 to L3 with the order
   * - W+5
     - decision selects the images (L4); write request at phase 2
     - write request at phase 3

The write history of each state table holds the final images of rounds W+1 and W+2, two lanes
each, so it has four entries. Round W+3 comes from the bypass registers. When both events of a
round write the same index and way, only the later image is pushed and written.

Stages
------

* L0, resolve: per way, the youngest of the round W+3 bypass, the history and the array row. Only
  per-way valid and match bits and the selected entry go on.
* L1 and L2: report effects, the fill release f x U as radix-4 Booth rows under the fill digits,
  compressed over L1 and L2, the order's deltas, position figures and the bucket refill. L2 folds
  each check into carry-save form.
* L3: one carry-propagate compare per check and the decision. Accept and reject images of every
  table touched are registered with the decision.
* L4 (phase 0 of W+5): the registered decision selects the images for the bypass into the next
  round's L0, the history push and the write data. The reason is encoded.
* L5 (phase 1 of W+5): results that depend on the decision (report hit, overfill, walker mark,
  register read rows, audit figures) are registered and leave the loop units.

Signals between units
---------------------

Suffixes name the stage in which a signal is valid. Every signal below is driven by a flop unless
the table says it is combinational.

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
     - L3, combinational from the L3 compares
     - position set full, short-sell restricted, long and short limit, credit overflow and
       limit, account rate
   * - ``kill_eval_session_rate_l3``
     - logic
     - L3
     - the session bucket has no whole token for the order
   * - ``eval_otable_accept_l4``, ``eval_expo_accept_l4``, ``eval_kill_accept_l4``,
       ``eval_audit_accept_l4``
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
     - L1 to L3
     - saturated account refill for the round's order, elapsed time taken from round W+3's order
       when it was well formed and on the same account
   * - ``otable_kill_visit_valid_l5``, ``_mark_l5``, ``_entry_l5``, ``otable_kill_rewalk_l5``
     - logic, ``order_entry_t``
     - L5
     - walker visit result after the decision, the marked entry's keys and side, and a cancel
       reject that rearms the walk
   * - ``otable_audit_report_hit_l5``, ``otable_audit_overfill_l5``
     - logic
     - L5
     - the report matched an entry, the fill exceeded the live leaves
   * - ``expo_audit_order_figures_l5``, ``expo_audit_report_figures_l5``
     - ``audit_figures_t``
     - L5
     - credit used and worst-case position before and after, per lane
   * - ``otable_regs_read_valid_l5``, ``otable_regs_read_row_l5``, ``expo_regs_read_valid_l5``,
       ``expo_regs_read_row_l5``
     - logic, row
     - L5
     - register read of a state table through the report lane
