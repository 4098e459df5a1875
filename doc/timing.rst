Timing after synthesis
======================

Erdre-PTR runs on one clock, ``clk``, at 425 MHz (2,353 ps) on ASAP7. We synthesize the full-size
gate with the stock OpenROAD flow scripts and time the netlist with OpenSTA at the slow corner,
before any placement. The figures in this note were measured by ``make synth`` on commit e4532a7,
unless a figure names another commit.
The "before" columns come from the first synthesis of the gate (commit 95a41ab), which applied the
two events of a window one after the other in two-cycle sub-slots and drove every macro of a table
from one net.

Runs
----

.. list-table:: Timing runs
   :header-rows: 1
   :widths: 22 18 60

   * - Command
     - Design
     - Steps
   * - ``make synth``
     - ``erd_gate``, full size
     - The flow's ``synth`` step from ``syn/config.mk`` (Yosys with the slang front end,
       ``SYNTH_ARGS = -noabc``, hierarchical, then the flow's own ABC mapping at 2,353 ps),
       followed by ``sta`` with ``syn/report_timing.tcl`` and ``syn/constraint.sdc`` on
       ``1_2_yosys.v``. The report is ``build/syn/reports/erd_gate_FULL_timing.rpt``, and the
       target fails when any endpoint fails.
   * - ``make -C syn unit-timing``
     - the units listed in ``syn/Makefile`` at ``ERD_SIZE_SMALL``
     - ``synth -flatten -noabc``, ``dfflibmap`` and ``abc -D 2353`` with the slow-corner
       libraries, then ``sta`` with the same script and an ideal clock. Unit inputs and outputs
       are not constrained, so paths that cross units are not seen there.

Both runs time setup only, with the ASAP7 RVT slow-corner libraries (SS, 0.63 V, 100 C) and the
PDK's ``fakeram7`` libraries, an ideal clock with no latency or uncertainty and no wire load.
Inputs and outputs are constrained at 706 ps (30% of the period) maximum and 20 ps minimum. The
asynchronous ``rst_n`` and ``kill_pin`` are false paths, and recovery and removal on the resets are
not checked, because the reset net is buffered only at placement. The script reports one view:
every data path as synthesized.

``make synth`` took about 25 minutes of wall time on a shared 8-core machine, with the flow's
``NUM_CORES`` capped at four.

Result
------

On commit 134ee16, which gives every port between layout tops at the level of the gate a flop on
one side (see Paths between layout tops), ``make synth`` meets setup at all 144,315 endpoints. The
worst slack is +314.5 ps, from ``ingress_all_report_w3`` to ``early_first_entry_q`` of
``u_order_table``. ``u_exposure`` has +505.1 ps, ``u_rate_kill`` +889.1 ps, ``u_ingress``
+970.8 ps, ``u_regs`` +1,217.1 ps and ``u_ref_tables`` +1,392.7 ps. The netlist has 688,562 cells
in the synthesis statistics, and six drivers are above their capacitance limit, the synchronized
reset the largest. The run took 26:44 of wall time at a peak of 2.50 GB, beside a unit layout and
the test builds. The rest of this section gives the run of commit e4532a7.

Every endpoint meets setup at the slow corner. The worst slack is +248.2 ps over 143,630
endpoints. The run took 36 minutes of wall time with the flow's ``NUM_CORES`` at four and peaked at
2.44 GB.

.. list-table:: Worst endpoint per unit, ``make synth``, slow corner
   :header-rows: 1
   :widths: 16 12 12 60

   * - Unit
     - Before (ps)
     - After (ps)
     - Worst endpoint after
   * - ``u_order_table``
     - -15,731.8
     - 248.2
     - ``u_report_proc.release_l2[58]``, from ``ingress_all_order_w4[135]``
   * - ``u_exposure``
     - -3,481.8
     - 448.2
     - ``short_over_q``, from ``u_order_table.u_report_proc.reservation_reject_l2[0]``
   * - ``u_rate_kill``
     - 640.6
     - 752.2
     - ``u_token_buckets.elapsed_q[38]``, from ``ingress_all_order_w3[78]``
   * - top-level outputs
     - 928.1
     - 929.7
     - ``m_egress_tuser[0]``
   * - ``u_regs``
     - 653.5
     - 1,077.0
     - ``table_error_q``, from ``s_report_tvalid``
   * - ``u_notional_mul``
     - 510.5
     - 1,079.9
     - ``scaled_bps_w2[38]``
   * - ``u_audit``
     - 1,167.1
     - 1,114.9
     - ``u_counters.drop_count_q[31]``
   * - ``u_ref_tables``
     - -4,382.8
     - 1,136.4
     - ``g_bank[0].u_staging_bank.fill_count[3]``
   * - ``u_ingress``
     - 1,123.4
     - 1,231.5
     - ``u_egress_skid.u_skid.entry_q[3777]``
   * - ``u_check_eval``
     - 1,586.6
     - 1,588.6
     - ``u_verdict_wheel.verdict_client_order_id[24]``
   * - ``u_ref_price``
     - -683.9
     - 1,655.5
     - ``u_price_ram`` request stage, ``tile_write_data[100]``
   * - ``u_reset_sync``
     - 2,223.8
     - 2,223.8
     - ``sync_rst_n``

``u_report_proc`` is no longer a unit of its own. It sits inside ``u_order_table``.

The worst path is inside the round. It starts at bit 135 of the order lane record of W+4 and ends
at the fill release rows of ``u_report_proc.release_l2`` (+248.2 ps). The worst paths of round W+3 compare a lane's set index with the history entries,
choose the youngest hit per way and load ``early_first_entry_q`` (+300.2 ps) and
``early_second_entry_q`` (+337.2 ps). The position sums and compare of L2 load
``u_exposure.short_over_q`` at +448.2 ps.

This run includes the walker that takes one set per idle report window, its rearm by an open-order
WRITE and the bucket rule for orders rejected with GATE_DISABLED. The rearm adds one term to the
walker's restart from the report slot, and ``u_rate_kill`` went from +839.4 to +752.2 ps at a
bucket path that the change does not touch. The run before it, on commit 92260fe, gave +253.8 ps
over 142,948 endpoints.

Run after the position range logic
----------------------------------

``make synth`` on commit b6be521, which adds the position range logic and the registered round
terms of the open-order table, fails setup at 195 endpoints, all in ``u_exposure``. The worst slack
is -4,273.1 ps over 143,633 endpoints, from ``u_exposure/round_q[9]`` (``order_new``) through
``u_position_check`` to ``report_open_sell_q[66]``. Every other unit meets, ``u_order_table`` with
+270.4 ps at ``early_first_entry_q[5]``. The gate maps to 683,359 cells, 77,089 of them flops, and
739 macros. The run took 55:26 of wall time at a peak of 2.49 GB (``/usr/bin/time``) beside two
layouts and test builds.

The failing paths are slew, not logic depth. ``order_moves`` (``order_new`` or ``order_replace``)
enters ``u_position_check``, where a gated copy of it selects the order's terms of the value and
range sums. The flow's synthesis leaves that copy on an ``INVx1`` that drives 260 loads (299 fF,
4.2 ns of slew) and then on a second ``INVx1`` with 208 loads. Those two stages take 3.7 ns of the 6.6 ns path, and the sum tree behind them about 1 ns.
The same logic at 4,096 entries, laid out alone as ``erd_position_check`` with the flow's buffering
after placement, meets with +255.9 ps (see Unit layouts). Commit 3b1303f therefore gives every
sum of the order's image (16 in all) its own register copy of ``order_moves`` and of
``report_first`` and ``same_position`` together, kept apart in synthesis, and moves the constant
of the long compare at net 2^47 - 1 into the limit row. ``make synth`` on commit 0a800d7, which
has these copies, meets setup at every one of 143,665 endpoints. The worst slack is +292.1 ps, in
``u_order_table`` from ``u_ingress/ingress_all_order_w3[62]`` to ``early_first_entry_q[5]``, and
``u_exposure`` now meets with +548.5 ps, from ``u_position_table/found_l1[0]`` to
``short_positive_q``. The synthesis statistics give 689,710 cells for the gate. The run took 19:53
at a peak of 2.50 GB (``/usr/bin/time``), with ``NUM_CORES`` at two, beside four unit layouts in
turn and test builds.

Attempts
--------

* The first synthesis of the round loop (commit 687b1fd) missed by 108.3 ps at two endpoints,
  ``u_exposure.short_over_q`` and ``short_positive_q``. The order lane's account field was compared
  with the report's in the round, and the result drove a select of 123 loads in front of the
  position sum tree and compare of L2. The round's event flags are now decoded from the lane
  records at the end of W+3 and held in one register (``round_q``), so no lane compare sits in front
  of the sums.
* The second synthesis (commit 3c6da75) met setup everywhere, with a worst slack of +307.4 ps, and a
  run on commit d692499, which adds two functional fixes to the open-order images, gave +307.5 ps.
* The way banks, slot mux, write history and write-back of the open-order and position tables were
  then moved into one module, ``erd_table_banks``, with eqy proofs that both tables are unchanged at
  the small size. A run on that RTL (commit 694feb5) gave +311.1 ps. The run on commit 92260fe,
  which also gives a waiting table command the report slot ahead of a walker visit, gave +253.8 ps
  at a path that the slot change does not touch. The flow's mapping of the order table differs
  between the two runs, and we did not pursue the 57 ps.

Macro fan-out
-------------

``erd_sram_sp`` registers every request signal at the wrapper, and keeps one copy of each per block
of at most four macros that it drives: write data per block of four tile rows, chip enables per
block of four tile columns, and address and write enable per run of four tiles. No flop drives
more than four macro pins at any full-size table. The phase is decoded in every unit from its own
``erd_phase_ring``, so no phase net leaves ``erd_ingress``.

Eight drivers are above their capacitance limit after ``make synth``. One is the synchronized
reset (10,823 fF), which is a false path and is buffered at placement. The other seven are nets
inside ``u_exposure.u_position_check`` of up to 133 fF on x2 gates, and the paths through them
meet timing with the margins above.

Size of the full build
----------------------

``make synth`` maps the full gate to 666,153 standard cells, 77,086 of them flops, and 739 macros
(592 ``fakeram7_2048x39`` and 147 ``fakeram7_256x256``, unchanged). The per-unit table below is
from the run on commit 92260fe (662,615 cells and 76,404 flops), before the walker change. The
first synthesis had 534,615 cells and 58,221 flops, so the gate is 25% larger in cells and 32% in
flops. The shared table banks
added about 3,300 cells against commit d692499 (659,325), because the hierarchical flow no longer
optimizes the slot mux together with the table around it.

.. list-table:: Cells and flops per unit, ``make synth`` (from ``synth_stat.txt``)
   :header-rows: 1
   :widths: 22 13 13 13 13 10

   * - Instance
     - Cells before
     - Cells after
     - Flops before
     - Flops after
     - Macros
   * - ``u_order_table``
     - 132,463
     - 181,543
     - 10,209
     - 17,476
     - 384
   * - ``u_exposure``
     - 110,681
     - 172,187
     - 11,820
     - 11,919
     - 168
   * - ``u_ref_tables``
     - 56,585
     - 92,595
     - 4,359
     - 16,926
     - 139
   * - ``u_notional_mul``
     - 50,537
     - 52,081
     - 3,355
     - 3,375
     - 0
   * - ``u_rate_kill``
     - 52,243
     - 48,640
     - 6,383
     - 6,043
     - 0
   * - ``u_ingress``
     - 44,812
     - 40,708
     - 8,984
     - 8,318
     - 0
   * - ``u_audit``
     - 43,291
     - 36,122
     - 7,133
     - 5,789
     - 0
   * - ``u_regs``
     - 29,512
     - 26,521
     - 4,112
     - 4,108
     - 0
   * - ``u_check_eval``
     - 7,591
     - 7,220
     - 1,383
     - 1,387
     - 0
   * - ``u_ref_price``
     - 4,031
     - 4,803
     - 475
     - 1,021
     - 48
   * - top level
     - 2,869
     - 195
     - 8
     - 42
     - 0

The "before" row of ``u_order_table`` includes ``u_report_proc`` (12,729 cells and 49 flops),
which is now inside it.

Most of the growth is the replicated request stage of the RAM wrapper (about 17,000 flops over the
gate, 8,224 of them in the instrument table, whose 128 single-column macros need 32 copies of every
write-data bit) and its read row selects, the loop's two-lane histories of four entries, and the
images that the loop keeps for both outcomes of an order. The units outside the loop other than
the reference tables are smaller than before.

Layout configuration
--------------------

``make pnr`` runs the stock flow on the whole gate with every table cut to 4,096 entries
(``ERD_SIZE_PNR``). ``make pnr TOP=<module>`` runs it on one unit or sub-module at the same size.
Both read ``syn/config.mk`` and ``syn/constraint.sdc``. The flow nickname is the top followed by the
size (``erd_gate_PNR``, ``erd_exposure_PNR``), so each design has its own folders under
``build/syn``.

Every top gets the same constraints:

* ``clk`` at 2,353 ps. A combinational top has no ``clk`` port and gets a virtual clock of that
  period for its port delays.
* Every other input and every output has a maximum delay of 706 ps and a minimum delay of 20 ps
  against ``clk``, except that a combinational sub-module takes its maximum delays from its unit
  and ``erd_check_eval`` takes the input delay of ``expo_eval_flags_l3`` from ``erd_exposure`` (see
  Port budgets below). The gate's ports are timed from the clock edge at its ``clk`` port. A unit's ports
  are driven and sampled inside the gate by flops on the same clock tree as its own, so a unit with
  flops times them from the clock arrival at one of its flops (``-reference_pin``). That flop is the
  first by name among those that reach an output. Before the clock tree step this is the ideal
  edge, and after it the arrival carries the tree's delay at each corner.
* Setup and hold are both timed at the slow corner (WC) and at the fast corner (BC).
* ``kill_pin`` is a false path because ``erd_sync`` samples it. The gate's ``rst_n``, which is
  ``async_rst_n`` of ``erd_reset_sync``, is a false path because the synchronizer releases it. A
  unit's ``rst_n`` is the synchronized reset, so in a unit layout it is an ordinary input and is
  timed against the recovery and removal checks of the flops it clears.
* The synthesis and floorplan steps time data pins only. The synchronized reset is still one
  unbuffered net there, so ``syn/data_pins_only.tcl`` turns recovery and removal off in those
  steps. From global placement on, OpenSTA checks them by default, and the resizer buffers the
  reset net after global placement.

A layout meets its target when every net is routed, the router leaves no DRC violation, and no
setup or hold slack is negative at either corner, WC or BC.

A unit has thousands of port bits for few cells. Its pins may take every track, and its die is
sized at 20% utilization instead of the gate's 30%. Seven tops get a lower figure in
``syn/config.mk``, chosen from the area of the quick synthesis below so that their port bits take
at most half of the edge tracks.

Two flow hooks add figures to the metrics of a run. ``syn/corner_slack.tcl`` writes setup and hold
slack per corner after floorplan, detailed placement, clock tree, global routing and the final
report, because the flow's own metrics take the worst corner. ``syn/unrouted_nets.tcl`` counts the
unrouted nets after detailed routing, before the flow's own check stops on the first one.

``make pnr-row TOP=<module>`` prints one row of figures for a run with ``syn/layout_row.py``. The
figures are cells, flops, macros, utilization, the WNS and TNS of setup and of hold at WC and at BC,
router DRC violations, unrouted nets, and the run time and peak memory summed and maximized over
the step logs. WNS here is the signed worst slack. For a run that has not finished, the row names
the last completed step, marks every figure with the step it comes from, and gives "not reached"
for the rest. A report, log or metric that the script cannot find or read is printed as "missing"
and named on the error output. The script exits non-zero for an unfinished run and for anything
missing.

Port budgets
~~~~~~~~~~~~

A combinational sub-module has no flops. In the gate each of its paths starts at flops in front of
it and ends at flops behind it in the same cycle, so the 706 ps input and output delays left it
941 ps where the unit gives it more on some paths and less on others. Each of the nine
combinational layout tops in ``BUDGET_TOPS`` of ``syn/config.mk`` therefore takes the maximum delays
of its place in its unit. The clock stays at 2,353 ps and the minimum delays stay at 20 ps on every
port, so the budget does not relax the clock.

``make -C syn port-budget-<unit> UNIT_SIZE=PNR`` maps the enclosing unit (``erd_order_table`` or
``erd_exposure``) as ``unit-timing`` does, with the combinational tops kept as modules and the rest
flattened, and ``syn/port_budget.tcl`` times it with OpenSTA at 2,353 ps on the slow-corner
libraries:

* The input delay of a bus is the latest arrival at any of its bits.
* The output delay of a bus is the period less the earliest required time of any of its bits at
  the loads outside the top.
* A top with two instances takes the worse of the two.
* The inputs of both units are register outputs of the units that drive them (we read each driver
  in the RTL), so they are launched at the slowest clock-to-output delay among the unit's own
  flops.
* ``expo_eval_flags_l3`` is split with ``erd_check_eval`` (see Paths between layout tops below).
  Every other unit output is a register output, and the script stops if a kept top reaches one.

The delays are written to ``syn/budget/<top>.sdc``, and ``syn/constraint.sdc`` sources that file
when ``syn/config.mk`` names the top. The fragment sets the maximum delays only. The fragments are
generated, and each names the command and the commit it came from.

The budgets must not add up to more than the period on any path. We rely on three points, and the
script checks the last two:

* A top between flops is given, on every path, the time between the latest arrival at its input
  and the earliest required time at its output, as measured in one run of its unit. The input
  delay, the top's share and the output delay therefore add up to at most the period, with the
  unit's own logic as synthesized. Where the unit run itself misses on a path, a top on it is given
  less than its own delay in that run.
* Where one kept top feeds another, each would be given the whole slack of their common path. The
  script looks for the output drivers of every kept top in the fan-in of every kept input. At both
  ends of such a chain the delay is set to the middle of the pin's slack, so the first top must be
  done by the time the second is taken to start, and the two share the slack.
* No kept top reaches a unit output other than ``expo_eval_flags_l3``, so no budget path runs into
  logic of another unit that the run does not see.

.. list-table:: Port budget runs
   :header-rows: 1
   :widths: 26 10 14 50

   * - Command
     - RTL commit
     - Unit inputs launched at
     - Found
   * - ``make -C syn port-budget-erd_order_table UNIT_SIZE=PNR``
     - 915bd8f
     - 135.8 ps
     - One chain. Nine decision outputs of ``erd_order_apply`` (the accepts, the visit marks and
       ``report_hit_reject``) feed eight inputs of ``erd_order_images``. The two instances of
       ``erd_order_reduce`` and of ``erd_order_resolve`` meet on no path.
   * - ``make -C syn port-budget-erd_exposure UNIT_SIZE=PNR``
     - 3dd45c1
     - 135.9 ps
     - No chain. ``expo_eval_flags_l3`` arrives at 540.1 ps and takes 242.9 ps to the flops of
       ``erd_check_eval``, so it is split at 1,325.1 ps, as on commit a518104.

The scripts do not report the unit's own slack. A separate OpenSTA query on each budget netlist,
with the same clock and unit port delays (242.9 ps on ``expo_eval_flags_l3`` for the exposure run),
gives a worst slack of +288.5 ps in ``erd_order_table`` (no failing endpoint of 23,816) on commit
915bd8f and +384.9 ps in ``erd_exposure`` on commit 3dd45c1, at ``report_open_low_q`` (+361.8 ps on
commit a518104). The worst path of ``erd_order_table`` runs from
``ingress_all_report_w4[203]`` through the reservation compare of ``u_apply`` to
``otable_expo_order_reservation_l2``. The paths through ``u_apply/insert_accept`` have +451.8 ps. On
commit bbfdc6b, before the accept images were split by decision (see Unit layouts), the same query
gave +286.1 ps, from ``ingress_all_report_w3[123]`` through the history merge of round W+3 and
``g_reduce[1].u_reduce`` to ``early_second_entry_q``, and +449.5 ps through
``u_apply/insert_accept``. Before the round terms were registered (see Unit layouts), the same query
gave -94.0 ps in ``erd_order_table`` on commit e21a7b6, and again on 4f9015b, where it failed at 258
endpoints. The run of ``erd_exposure`` on commit 9426eab, before the position range logic, gave
+354.1 ps.

Beside other builds, the order table run on bbfdc6b took 18:54 for both steps at a peak of 0.79 GB
(``/usr/bin/time``), while other builds held most of the machine's memory. The run on 915bd8f took
9:08 at a peak of 0.80 GB, beside two layouts and several test builds. On commit a518104 the
netlist step took 3:26 for ``erd_exposure``, and the timing step took 1:32, including the
``unit-timing`` run of ``erd_check_eval``. Their memory was not measured. On commit 3dd45c1 the
whole exposure target took 6:05 at a peak of 0.64 GB (``/usr/bin/time``) beside other builds.

With the budgets, the worst paths of the two failed layouts get more room than the 941 ps they had.
``erd_order_apply`` has 2,047 ps from ``report_lane`` (254.1 ps) to ``order_reservation``
(51.8 ps), and ``erd_position_check`` has 2,126.6 ps from ``report_first`` (181.2 ps) to
``long_over`` (45.2 ps), against 2,130.3 ps in the budget of commit 9426eab with which it was laid
out before. The budget of commit 3dd45c1 gives it 2,116.1 ps on that path (189.0 ps and 47.9 ps).
The chained outputs of ``erd_order_apply`` get less. ``insert_accept`` must be ready
465.8 ps after the edge (output delay 1,887.2 ps).

Paths between layout tops
^^^^^^^^^^^^^^^^^^^^^^^^^

A path that leaves one layout top without passing a flop and ends at flops in another top is timed
in both layouts. Each layout must see the same split point on it, or the two together can take
more than the period. Inside a unit the chained kept tops are split as above. One path that crosses
two units is split. ``expo_eval_flags_l3`` leaves ``erd_exposure`` from the L2 registers through
``erd_exposure_update`` and the flag logic of the unit, and reaches the decision flops of
``erd_check_eval`` through its reason logic.

``make -C syn port-budget-erd_exposure UNIT_SIZE=PNR`` splits that path in the same run that writes
the exposure budgets:

* ``syn/port_load.tcl`` times the reason logic on the ``unit-timing`` netlist of ``erd_check_eval``
  with the flags launched at the edge. The period less the earliest required time of any flag bit is
  the delay behind the port (L, setup included).
* ``syn/port_budget.tcl`` takes the latest arrival at any flag bit inside ``erd_exposure`` with its
  sub-modules (A).
* The split point is the middle of the slack, S = (A + 2,353 - L) / 2. In the exposure run the port
  gets an output delay of 2,353 - S, and the budgets of the kept tops on the path follow from it.
  S is written once, as the input delay of ``expo_eval_flags_l3`` in
  ``syn/budget/erd_check_eval.sdc``, which ``syn/config.mk`` gives to the ``erd_check_eval``
  layout.

That input delay is timed from the reference flop of ``syn/constraint.sdc``, like the default
delays, so the fragment refers to ``port_reference`` and is only read through that file. Every
other port of ``erd_check_eval`` keeps the default delays. The two sides add up to the period, and
each has half of the slack of the path as synthesized.

.. list-table:: Split of ``expo_eval_flags_l3``, commit a518104 (A, L and S unchanged on 3dd45c1)
   :header-rows: 1
   :widths: 60 20

   * - Figure
     - Value
   * - Arrival at the port inside ``erd_exposure`` (A)
     - 540.1 ps
   * - Reason logic of ``erd_check_eval``, setup included (L)
     - 242.9 ps
   * - Split point, input delay in ``erd_check_eval`` (S)
     - 1,325.1 ps
   * - Output delay of the port in the exposure run
     - 1,027.9 ps
   * - Slack from the flags in the ``unit-timing`` netlist of ``erd_check_eval`` with
       ``syn/constraint.sdc`` and the fragment (at ``eval_kill_accept_l4``)
     - +785.0 ps

The split takes room from ``erd_exposure_update``. Its outputs ``order_found`` and
``order_position_room`` feed the flags, and their output delays went from 299.8 and 296.6 ps to
1,084.7 and 1,081.4 ps. The layouts of ``erd_exposure_update`` and ``erd_check_eval`` on commit
38d8415 were made with these delays, and both meet at both corners (Unit layouts).

The slack check above read ``syn/constraint.sdc`` with the fragment, as the layout does. The same
netlist misses by 553.6 ps from ``ingress_all_order_w2[248]`` to
``u_static_checks.reference_age_w2[63]``, with or without the fragment. The quick synthesis maps
the unit without its port delays, and the layout of ``erd_check_eval`` on the default delays met
setup.

The ports between ``erd_ingress`` and ``erd_rate_kill`` need no split, because every one of them
has a flop on one side:

* The kill bits reach ``erd_ingress`` from their flops (``kill_all_global_q``,
  ``kill_all_session_q`` and ``kill_all_account_q``), and ingress selects the bit of the session and
  account that it sampled from the first beat.
* The walker registers its offer (``kill_ingress_visit_valid_q`` and ``kill_ingress_visit_q``) from
  its next state. The oldest gate cancel waits in a head register in front of the cancel queue, so
  ``kill_ingress_cancel_valid`` and ``kill_ingress_cancel_record`` are flops, and
  ``ingress_kill_cancel_ready`` is the inverted output of a flop of the egress skid buffer.
* ``erd_ingress``, ``erd_rate_kill`` and ``erd_regs`` each decide the grants of the report slot
  from the same terms, so no grant crosses. They are the ingress flop ``ingress_all_slot_idle_q``
  (the last phase of a window in which no report has arrived before), ``regs_ingress_open_q``,
  ``regs_ingress_access_valid`` and ``s_report_tvalid``. The last is a port of the gate, so its
  706 ps input delay holds in the gate and in every layout. The bound checker of
  ``erd_rate_kill`` asserts in every cycle that the access grant of ``erd_regs`` equals that of
  ``erd_ingress`` (``access_grant_a``) and that the walker grants equal theirs.

Some paths cross two layout tops with a budget on one side only. In each, a kept combinational top
meets a top with flops, whose layout keeps the default delays on the ports between them. The
budget counts the logic of the other top as synthesized, while its layout can use up to 1,647 ps
for it.

.. list-table:: Paths with a budget on one side only
   :header-rows: 1
   :widths: 34 40 26

   * - Path
     - Budgeted side
     - Other layout
   * - ``erd_exposure_update`` into the image ports of ``erd_position_table``
     - output delays of 349.6 ps (``position_order_image``), 272.5 ps (``position_order_writes``),
       136.7 ps (``position_order_way``), 431.0 ps (``position_report_image``), 90.2 ps
       (``position_report_writes``) and 49.7 ps (``position_report_way``)
     - 706 ps input delay
   * - ``erd_exposure_update`` into ``image`` and ``image_writes`` of ``erd_account_state``
     - output delays of 49.9 ps (``account_image``) and 92.9 ps (``account_image_writes``)
     - 706 ps input delay
   * - ``erd_order_apply`` into the ``_l1`` decision inputs of ``erd_report_proc``
     - output delays of 132.5 ps (``report_hit_accept``) and 120.6 ps (``cancel_accept``). The
       outputs chained to ``erd_order_images`` (``report_hit_reject``, ``insert_accept`` and
       ``replace_accept``) take the worse of both loads.
     - 706 ps input delay
   * - ``lookup_hit`` and ``lookup_row`` of ``erd_fwd_history`` (in ``erd_table_banks``) through
       the row merge into ``rows`` of ``erd_order_reduce``
     - 1,021.7 ps input delay on ``rows``
     - 706 ps on ``lookup_index`` and on both outputs

The figures of ``erd_order_table`` are from its run on commit 915bd8f. The outputs of
``erd_position_table``, ``erd_account_state`` and ``erd_report_proc`` that feed kept tops are
register outputs, so the only term their layouts add is the route from the flop to the port. The
budgets take it as the unit launch time (see Known issues in ``README.md``).

We have not split these four paths. The flopped tops are flattened in the budget netlists, so
their pins are not seen there, and keeping them as modules would change the mapping from which
every budget of the unit comes.

No path between ``erd_regs`` and ``erd_ref_tables`` needs a budget, because every port between them
has a flop on one side:

* The request fields are register outputs of ``erd_regs``, except ``commit``, which is decided in
  its phase-3 cycle. ``erd_ref_tables`` loads it straight into a flop, and resets the drain slot and
  empties the bank that has just become open one cycle later. That bank has no tag left by then,
  and nothing reads its count in that cycle.
* The bank roles come from ``regs_tables_open_bank_q``, the low bit of the epoch, so both units
  change them at the end of the commit cycle.
* Every field of ``tables_regs_reply_q`` leaves from a flop. Done is registered one cycle ahead. The
  read row is registered with done and lands in the data window of ``erd_regs`` one cycle later,
  and a register read in that cycle takes it from the port. Draining is registered for both
  outcomes of a commit in the cycle before, and ``erd_regs`` picks one with its own copy of that
  commit.

The bound checker of ``erd_ref_tables`` asserts in every cycle that the registered draining and
done equal those of the drainer and the command (``draining_exact_a``, ``done_exact_a``), and that
the bank emptied late holds no tag (``open_bank_empty_after_commit_a``). In
``price_regs_response`` of ``erd_ref_price``, done is registered one cycle ahead from the write
issue and the read stage before the last (``done_exact_a`` in its checker). The read row is loaded
into a flop at the port of ``erd_regs`` in every cycle, and it lands in the data window in the same
way as a table row.

The other ports of ``erd_regs`` toward layout tops leave from a flop:

* ``regs_ingress_open_q`` and ``regs_audit_counter_index`` (loaded at the read address handshake).
* Every field of ``regs_ingress_access``. The ``write`` field is held from the start of the access.
  The table and row are the ``TABLE_SELECT`` and ``TABLE_ROW`` registers, which no write can change
  while the access runs, because the front end holds one write until its response.
* ``regs_kill_write_valid``, ``regs_kill_write_level``, ``regs_kill_write_index``,
  ``regs_kill_write_value`` and ``regs_kill_write_mask``. A register on the ``erd_rate_kill`` side
  would move every kill by a cycle at the gate's ports. So ``erd_axil_slave`` also gives the write
  request of the next cycle, from the terms that load its write registers, and ``erd_regs``
  decodes the kill write from it into flops. They show the values of a decode of the held write in
  the same cycles, which the checker of ``erd_regs`` asserts in every cycle
  (``kill_write_exact_a``).

We found these ports by classifying every port of every layout top, and of the logic of
``erd_gate``, ``erd_exposure`` and ``erd_order_table`` around them, on a Yosys synthesis of the gate
at the test size with those modules kept, timed port by port in OpenSTA and checked against the
RTL. That was a one-off run on commit c77b056, not a make target. It found the ports named above at
the level of the gate and the four one-sided paths, and nothing else. It has not been run again on
the mended RTL, whose new ports were checked by reading the changed units. The logic of
``erd_exposure`` and ``erd_order_table`` outside their layout tops drives and samples many ports of
those tops through glue logic. Those paths are timed only by ``make synth``, because the glue is in
no layout top. One of them ends in ``erd_regs``: ``otable_regs_read_row_l5`` is a two-way select of
flops in the glue of ``erd_order_table`` and feeds the select in front of the read data register.

Size at 4,096 entries
---------------------

The synthesis of ``make pnr`` on commit d1965cf maps the whole gate to 602,631 standard cells,
62,633 of them flops, and 89 macros (83 ``fakeram7_256x256`` and 6 ``fakeram7_2048x39``), from the
flow's ``synth_stat.txt``. Its floorplan step removes 15,637 instances that drive nothing, which
leaves 587,083 instances. That is far past what this flow routes on a 24 GB machine. About 30,000
cells route in an hour, and 60,000 cells take 18 GB. So the gate is also laid out unit by unit at
the same size.

We count each unit and sub-module with ``make -C syn unit-timing-<module> UNIT_SIZE=PNR``, one at a
time. It is a flat Yosys synthesis with ABC at 2,353 ps on the slow-corner libraries. The flow
keeps every module boundary, so it maps the same instance to more cells, and the "in make pnr"
column gives the count of that instance in the gate's synthesis. We lay out a top alone when the
flow's count is below about 55,000 cells. Every unit except ``erd_exposure`` and
``erd_order_table`` qualifies. Those two are laid out by their sub-modules.

.. list-table:: Layout tops at 4,096 entries
   :header-rows: 1
   :widths: 24 12 12 9 8 10 10

   * - Top
     - Cells, quick synthesis
     - Cells in make pnr
     - Flops
     - Macros
     - Port bits
     - Utilization
   * - ``erd_ingress``
     - 37,558
     - 41,203
     - 8,318
     - 0
     - 4,615
     - 20%
   * - ``erd_regs``
     - 21,241
     - 26,670
     - 4,105
     - 0
     - 5,805
     - 15%
   * - ``erd_ref_tables``
     - 46,641
     - 49,758
     - 8,335
     - 27
     - 2,844
     - 20%
   * - ``erd_ref_price``
     - 2,382
     - 2,557
     - 496
     - 6
     - 1,436
     - 20%
   * - ``erd_notional_mul``
     - 37,332
     - 52,081
     - 3,055
     - 0
     - 1,698
     - 20%
   * - ``erd_check_eval``
     - 6,622
     - about 7,300
     - 1,404
     - 0
     - 3,998
     - 10%
   * - ``erd_rate_kill``
     - 42,045
     - 48,527
     - 5,926
     - 0
     - 5,270
     - 20%
   * - ``erd_audit``
     - 30,040
     - 36,122
     - 5,789
     - 0
     - 2,413
     - 20%
   * - ``erd_position_table`` (in ``erd_exposure``)
     - 30,861
     - 30,820
     - 3,323
     - 16
     - 1,752
     - 20%
   * - ``erd_account_state`` (in ``erd_exposure``)
     - 32,696
     - 33,979
     - 4,709
     - 8
     - 3,211
     - 20%
   * - ``erd_credit_check`` (in ``erd_exposure``)
     - 34,826
     - 53,656
     - 0
     - 0
     - 2,245
     - 20%
   * - ``erd_position_check`` (in ``erd_exposure``)
     - 10,784
     - 16,337
     - 0
     - 0
     - 1,996
     - 20%
   * - ``erd_exposure_update`` (in ``erd_exposure``)
     - 4,412
     - 5,193
     - 0
     - 0
     - 5,837
     - 2%
   * - ``erd_exposure_figures`` (two in ``erd_exposure``)
     - 3,091
     - 3,956
     - 0
     - 0
     - 1,251
     - 20%
   * - ``erd_bucket_update`` (in ``erd_exposure``)
     - 951
     - 1,394
     - 0
     - 0
     - 227
     - 20%
   * - ``erd_fwd_history`` (in ``erd_order_table``)
     - 43,739
     - 40,564
     - 1,922
     - 0
     - 4,726
     - 20%
   * - ``erd_report_proc`` (in ``erd_order_table``)
     - 17,552
     - 19,296
     - 1,299
     - 0
     - 3,181
     - 20%
   * - ``erd_order_images`` (in ``erd_order_table``)
     - 20,490
     - 18,463
     - 0
     - 0
     - 6,784
     - 6%
   * - ``erd_order_reduce`` (two in ``erd_order_table``)
     - 12,337
     - 10,835
     - 0
     - 0
     - 3,991
     - 13%
   * - ``erd_order_resolve`` (two in ``erd_order_table``)
     - 5,474
     - 5,102
     - 0
     - 0
     - 2,865
     - 10%
   * - ``erd_order_apply`` (in ``erd_order_table``)
     - 2,770
     - 3,773
     - 0
     - 0
     - 2,471
     - 7%

The quick synthesis maps ``erd_exposure`` to 124,583 cells with 24 macros and ``erd_order_table`` to
146,827 cells with 32 macros (164,146 and 174,289 in ``make pnr``). Flops, macros and port bits in
the table are from the quick synthesis. The flow merges the logic of ``erd_check_eval`` outside its
two sub-modules into the top level, so its count in ``make pnr`` is approximate. The quick count of
``erd_order_images`` is from commit 915bd8f, which builds its accept images per decision (see
Accept images of the report lane). Its count in ``make pnr`` and the other counts predate that
change.

* ``erd_fwd_history`` is the write history inside the open-order table's ``erd_table_banks``, and
  its default parameters are that instance's. The whole ``erd_table_banks`` (58,497 cells in
  ``make pnr``) is above the limit, so its four RAM banks and slot mux (about 14,500 cells in the
  quick synthesis, and the 32 macros) are not laid out alone.
* Each loop unit also has logic of its own outside these sub-modules (14,855 cells in
  ``erd_exposure`` and 42,386 in ``erd_order_table`` in ``make pnr``), which is laid out only with
  the gate.
* A combinational sub-module is timed against the port budgets above, which take the logic around
  it in its unit as synthesized. Only the gate layout times the whole round with wires.
* ``erd_reset_sync`` is two flops and is not laid out alone.

The next step for the two loop units is to lay each out with its sub-modules as macros, from the
abstracts of their finished layouts (the flow's ``generate_abstract`` target). That also places the
units' own logic and times the round inside each unit.

The units are laid out in turn with::

    for top in erd_ingress erd_regs erd_ref_tables erd_ref_price erd_notional_mul \
        erd_check_eval erd_rate_kill erd_audit erd_position_table erd_account_state \
        erd_credit_check erd_position_check erd_exposure_update erd_exposure_figures \
        erd_bucket_update erd_fwd_history erd_report_proc erd_order_images \
        erd_order_reduce erd_order_resolve erd_order_apply; do
      make pnr TOP=$top; make pnr-row TOP=$top
    done

Unit layouts
------------

Each row below is the output of ``make pnr-row TOP=<module>`` after ``make pnr TOP=<module>`` on a
clone of the commit it names. These runs were read when the script gave setup at WC and the hold
WNS at BC only, and their build folders no longer exist. Setup at BC, hold at WC and the hold TNS at
BC were therefore not read for any row, and no row can be called met. The last column judges each
row against the target (see Layout configuration). A row that misses on a figure that was read is
not met, and every other finished row is not known.

The runs of commit 91db935 went in two queues, each on two cores (cores 4 and 5, and 6 and 7) with
the flow's ``NUM_CORES`` at two, beside the CI and other builds of the machine. A queue starts its
next top only with 8 GB of memory available. The earlier runs were made one top at a time on four
threads. ``syn/`` and the RTL of these tops are the same in commits ab6e5ad and 91db935, apart from
one comment. The runs of commit 214feef predate the port delays of the current
``syn/constraint.sdc`` (see below), and those of the combinational tops before commit 9426eab
predate the port budgets. The runs of commits 9426eab and 3770c38 were made in a work tree at that
commit, one after the other, with ``NUM_CORES`` at two on cores 0 to 5, beside other builds. Their
RTL is that of commit e21a7b6. A figure marked with a step comes from that step, because the run
stopped before the final report.

The runs of commits 4f9015b, cb82e99, 7b27d43 and 0007b71 were made in two queues, each in a clone of main
at the commit it names, with ``NUM_CORES`` at four on cores 2 to 7, beside test builds and
``make synth``. ``erd_position_check`` was laid out on commit 4f9015b, with the position range logic
and the budget of commit 9426eab. The budget of commit a518104 differs from it by at most 8.4 ps on
any port, less than the 255.9 ps of setup slack that the run left. The other rows of these commits
use the budgets of commits a518104 (``erd_exposure``) and bbfdc6b (``erd_order_table``), which were
those of ``syn/budget`` at the time. The runs of commit 3c19b45 were made the same way, in two
queues with ``NUM_CORES`` at four and at two on all eight cores, beside test builds and the
synthesis of ``make gls``, and use the same budgets. The order-table budgets have since been
regenerated on commit 915bd8f (see Accept images of the report lane below), which gives
``erd_order_reduce`` 34.8 ps less on ``rows`` than the budget its row of commit 3c19b45 met with
0.4 ps to spare.

The exposure budgets in ``syn/budget`` are now those of commit 3dd45c1, which gives every sum of
the order's image in ``erd_position_check`` its own copy of two round flags (see Run after the
position range logic). The exposure rows of commits c77b056 and 38d8415 use them, and the earlier
exposure rows do not. Against the budgets that those earlier layouts used, they take at most this
much more time from a top on any port:

* ``erd_position_check``: 11.4 ps (``report_first``), and the copies of the round flags are new
  ports that its earlier layouts did not have.
* ``erd_exposure_update``: 7.8 ps (``report_first``).
* ``erd_exposure_figures``: 74.7 ps (``position_before``).
* ``erd_bucket_update``: 16.5 ps (``level``).

Each is less than the setup slack that the top's earlier layout left.

.. list-table:: Unit layouts at 4,096 entries
   :header-rows: 1
   :widths: 9 5 9 6 5 4 5 5 5 4 4 4 4 5 4 4 4 5 5 8

   * - Top
     - Commit
     - Reached
     - Cells
     - Flops
     - Macros
     - Util.
     - WC setup WNS (ps)
     - WC setup TNS (ps)
     - BC setup WNS (ps)
     - BC setup TNS (ps)
     - WC hold WNS (ps)
     - WC hold TNS (ps)
     - BC hold WNS (ps)
     - BC hold TNS (ps)
     - Router DRC
     - Unrouted nets
     - Run time
     - Peak memory
     - Target
   * - ``erd_ref_price``
     - 214feef
     - detailed placement, clock tree failed (RSZ-0060)
     - 17,354 (place)
     - 496 (synthesis)
     - 6 (place)
     - 20.5% (place)
     - 963.7 (place)
     - 0.0 (place)
     - not read
     - not read
     - not read
     - not read
     - 7.1 (place)
     - not read
     - not reached
     - not reached
     - 0:13:09 so far
     - 0.9 GB so far
     - not met, clock tree failed
   * - ``erd_check_eval``
     - 214feef
     - detailed placement, clock tree failed (RSZ-0060)
     - 9,801 (place)
     - 1,427 (synthesis)
     - 0 (place)
     - 10.8% (place)
     - 619.0 (place)
     - 0.0 (place)
     - not read
     - not read
     - not read
     - not read
     - 31.1 (place)
     - not read
     - not reached
     - not reached
     - 0:15:34 so far
     - 0.5 GB so far
     - not met, clock tree failed
   * - ``erd_bucket_update``
     - 214feef
     - all steps
     - 1,670
     - 0
     - 0
     - 22.4%
     - 185.8
     - 0.0
     - not read
     - not read
     - not read
     - not read
     - 73.3
     - not read
     - 0
     - 0
     - 0:10:59
     - 1.8 GB
     - not known, half the corners read
   * - ``erd_check_eval``
     - ab6e5ad
     - all steps
     - 10,004
     - 1,427
     - 0
     - 11.3%
     - 607.7
     - 0.0
     - not read
     - not read
     - not read
     - not read
     - 20.3
     - not read
     - 0
     - 0
     - 1:24:14
     - 6.0 GB
     - not known, half the corners read
   * - ``erd_exposure_figures``
     - 91db935
     - all steps
     - 5,337
     - 0
     - 0
     - 23.6%
     - 71.0
     - 0.0
     - not read
     - not read
     - not read
     - not read
     - 92.0
     - not read
     - 0
     - 0
     - 0:22:53
     - 1.4 GB
     - not known, half the corners read
   * - ``erd_order_apply``
     - 91db935
     - all steps
     - 6,145
     - 0
     - 0
     - 10.4%
     - -448.8
     - -53,615.3
     - not read
     - not read
     - not read
     - not read
     - 73.0
     - not read
     - 0
     - 0
     - 1:10:19
     - 1.8 GB
     - not met, WC setup
   * - ``erd_exposure_update``
     - 91db935
     - all steps
     - 11,299
     - 0
     - 0
     - 3.5%
     - 167.0
     - 0.0
     - not read
     - not read
     - not read
     - not read
     - 61.6
     - not read
     - 0
     - 0
     - 1:18:51
     - 5.5 GB
     - not known, half the corners read
   * - ``erd_order_resolve``
     - 91db935
     - all steps
     - 7,790
     - 0
     - 0
     - 13.4%
     - 30.8
     - 0.0
     - not read
     - not read
     - not read
     - not read
     - 76.8
     - not read
     - 0
     - 0
     - 0:53:10
     - 2.3 GB
     - not known, half the corners read
   * - ``erd_position_check``
     - 91db935
     - all steps
     - 29,842
     - 0
     - 0
     - 26.5%
     - -412.5
     - -57,809.0
     - not read
     - not read
     - not read
     - not read
     - 136.7
     - not read
     - 0
     - 0
     - 1:10:58
     - 4.6 GB
     - not met, WC setup
   * - ``erd_position_check``
     - 3770c38
     - all steps
     - 24,332
     - 0
     - 0
     - 22.6%
     - 409.7
     - 0.0
     - not read
     - not read
     - not read
     - not read
     - 129.6
     - not read
     - 0
     - 0
     - 0:46:02
     - 4.3 GB
     - not known, half the corners read
   * - ``erd_order_apply``
     - 9426eab
     - all steps
     - 5,252
     - 0
     - 0
     - 8.7%
     - -36.1
     - -36.1
     - not read
     - not read
     - not read
     - not read
     - 72.9
     - not read
     - 0
     - 0
     - 0:41:36
     - 1.9 GB
     - not met, WC setup
   * - ``erd_position_check``
     - 4f9015b
     - all steps
     - 46,225
     - 0
     - 0
     - 22.4%
     - 255.9
     - 0.0
     - not read
     - not read
     - not read
     - not read
     - 149.2
     - not read
     - 0
     - 0
     - 1:39:34
     - 6.7 GB
     - not known, half the corners read
   * - ``erd_exposure_update``
     - cb82e99
     - all steps
     - 11,283
     - 0
     - 0
     - 3.4%
     - 484.2
     - 0.0
     - not read
     - not read
     - not read
     - not read
     - 61.7
     - not read
     - 0
     - 0
     - 0:54:24
     - 5.9 GB
     - not known, half the corners read
   * - ``erd_bucket_update``
     - 7b27d43
     - all steps
     - 1,669
     - 0
     - 0
     - 22.4%
     - 1,079.5
     - 0.0
     - not read
     - not read
     - not read
     - not read
     - 73.2
     - not read
     - 0
     - 0
     - 0:06:49
     - 1.4 GB
     - not known, half the corners read
   * - ``erd_exposure_figures``
     - 7b27d43
     - all steps
     - 5,320
     - 0
     - 0
     - 23.5%
     - 499.5
     - 0.0
     - not read
     - not read
     - not read
     - not read
     - 91.2
     - not read
     - 0
     - 0
     - 0:19:49
     - 1.8 GB
     - not known, half the corners read
   * - ``erd_order_resolve``
     - 7b27d43
     - all steps
     - 7,733
     - 0
     - 0
     - 13.3%
     - 439.1
     - 0.0
     - not read
     - not read
     - not read
     - not read
     - 76.9
     - not read
     - 0
     - 0
     - 0:41:06
     - 2.6 GB
     - not known, half the corners read
   * - ``erd_order_apply``
     - 7b27d43
     - all steps
     - 4,833
     - 0
     - 0
     - 8.6%
     - 171.3
     - 0.0
     - not read
     - not read
     - not read
     - not read
     - 74.8
     - not read
     - 0
     - 0
     - 0:24:37
     - 2.3 GB
     - not known, half the corners read
   * - ``erd_order_images``
     - 0007b71
     - all steps
     - 25,587
     - 0
     - 0
     - 7.7%
     - -55.5
     - -110.9
     - not read
     - not read
     - not read
     - not read
     - 75.7
     - not read
     - 0
     - 0
     - 1:09:23
     - 8.6 GB
     - not met, WC setup
   * - ``erd_order_reduce``
     - 3c19b45
     - all steps
     - 17,377
     - 0
     - 0
     - 15.7%
     - 0.4
     - 0.0
     - not read
     - not read
     - not read
     - not read
     - 76.9
     - not read
     - 0
     - 0
     - 1:36:05
     - 4.3 GB
     - not known, half the corners read
   * - ``erd_order_images``
     - 95b009e
     - all steps
     - 29,248
     - 0
     - 0
     - 7.4%
     - 118.8
     - 0.0
     - not read
     - not read
     - not read
     - not read
     - 75.9
     - not read
     - 0
     - 0
     - 0:31:52
     - 9.3 GB
     - not known, half the corners read
   * - ``erd_report_proc``
     - 95b009e
     - all steps
     - 22,425
     - 1,305
     - 0
     - 21.5%
     - 148.6
     - 0.0
     - not read
     - not read
     - not read
     - not read
     - 25.6
     - not read
     - 0
     - 0
     - 0:22:19
     - 9.1 GB
     - not known, half the corners read
   * - ``erd_credit_check``
     - 95b009e
     - all steps
     - 54,254
     - 0
     - 0
     - 21.4%
     - 108.9
     - 0.0
     - not read
     - not read
     - not read
     - not read
     - 130.6
     - not read
     - 0
     - 0
     - 0:27:20
     - 9.5 GB
     - not known, half the corners read
   * - ``erd_notional_mul``
     - 95b009e
     - all steps
     - 55,022
     - 3,375
     - 0
     - 20.3%
     - 522.2
     - 0.0
     - not read
     - not read
     - not read
     - not read
     - 15.8
     - not read
     - 0
     - 0
     - 0:47:45
     - 20.6 GB
     - not known, half the corners read
   * - ``erd_order_apply``
     - 9e5269a
     - all steps
     - 4,654
     - 0
     - 0
     - 8.8%
     - 127.1
     - 0.0
     - 244.7
     - 0.0
     - 105.6
     - 0.0
     - 72.4
     - 0.0
     - 0
     - 0
     - 0:04:57
     - 2.2 GB
     - met
   * - ``erd_bucket_update``
     - c77b056
     - all steps
     - 1,669
     - 0
     - 0
     - 22.4%
     - 1,064.8
     - 0.0
     - 1,491.9
     - 0.0
     - 107.7
     - 0.0
     - 73.5
     - 0.0
     - 0
     - 0
     - 0:02:03
     - 1.4 GB
     - met
   * - ``erd_exposure_figures``
     - c77b056
     - all steps
     - 5,319
     - 0
     - 0
     - 23.5%
     - 477.0
     - 0.0
     - 1,110.3
     - 0.0
     - 143.5
     - 0.0
     - 91.1
     - 0.0
     - 0
     - 0
     - 0:04:01
     - 2.1 GB
     - met
   * - ``erd_audit``
     - c77b056
     - all steps
     - 40,472
     - 5,789
     - 0
     - 21.3%
     - 206.7
     - 0.0
     - 943.8
     - 0.0
     - 27.3
     - 0.0
     - 18.3
     - 0.0
     - 0
     - 0
     - 0:50:40
     - 14.9 GB
     - met
   * - ``erd_position_table``
     - c77b056
     - 5_1_grt, detailed routing stopped at 22.9 GB
     - 63,851 (5_1_grt)
     - 3,323 (synthesis)
     - 16 (5_1_grt)
     - 20.8% (5_1_grt)
     - 40.1 (5_1_grt)
     - 0.0 (5_1_grt)
     - 805.9 (5_1_grt)
     - 0.0 (5_1_grt)
     - 29.9 (5_1_grt)
     - 0.0 (5_1_grt)
     - 0.2 (5_1_grt)
     - 0.0 (5_1_grt)
     - not reached
     - not reached
     - 0:22:29 before routing, about 0:31 in routing
     - 22.9 GB in routing
     - not met, routing stopped
   * - ``erd_report_proc``
     - c77b056
     - all steps
     - 22,425
     - 1,305
     - 0
     - 21.5%
     - 148.6
     - 0.0
     - 878.2
     - 0.0
     - 37.3
     - 0.0
     - 25.6
     - 0.0
     - 0
     - 0
     - 0:21:37
     - 9.2 GB
     - met
   * - ``erd_order_resolve``
     - c77b056
     - all steps
     - 7,739
     - 0
     - 0
     - 13.3%
     - 421.4
     - 0.0
     - 1,035.9
     - 0.0
     - 113.5
     - 0.0
     - 76.4
     - 0.0
     - 0
     - 0
     - 0:07:40
     - 2.6 GB
     - met
   * - ``erd_order_reduce``
     - c77b056
     - all steps
     - 17,463
     - 0
     - 0
     - 15.7%
     - 16.8
     - 0.0
     - 627.7
     - 0.0
     - 108.9
     - 0.0
     - 75.5
     - 0.0
     - 0
     - 0
     - 0:17:14
     - 4.2 GB
     - met
   * - ``erd_credit_check``
     - c77b056
     - all steps
     - 54,254
     - 0
     - 0
     - 21.4%
     - 87.6
     - 0.0
     - 1,097.8
     - 0.0
     - 233.0
     - 0.0
     - 130.0
     - 0.0
     - 0
     - 0
     - 0:24:56
     - 9.4 GB
     - met
   * - ``erd_regs``
     - 38d8415
     - all steps
     - 37,296
     - 4,274
     - 0
     - 18.2%
     - 555.2
     - 0.0
     - 775.5
     - 0.0
     - 2.5
     - 0.0
     - 7.3
     - 0.0
     - 0
     - 0
     - 0:49:19
     - 15.4 GB
     - met
   * - ``erd_order_images``
     - 38d8415
     - all steps
     - 29,248
     - 0
     - 0
     - 7.4%
     - 118.8
     - 0.0
     - 416.8
     - 0.0
     - 112.1
     - 0.0
     - 75.9
     - 0.0
     - 0
     - 0
     - 0:37:14
     - 9.6 GB
     - met
   * - ``erd_check_eval``
     - 38d8415
     - all steps
     - 10,004
     - 1,427
     - 0
     - 11.3%
     - 607.7
     - 0.0
     - 919.6
     - 0.0
     - 11.4
     - 0.0
     - 20.3
     - 0.0
     - 0
     - 0
     - 0:15:45
     - 6.0 GB
     - met
   * - ``erd_exposure_update``
     - 38d8415
     - all steps
     - 11,296
     - 0
     - 0
     - 3.4%
     - 504.3
     - 0.0
     - 822.0
     - 0.0
     - 82.7
     - 0.0
     - 61.6
     - 0.0
     - 0
     - 0
     - 0:11:56
     - 6.1 GB
     - met
   * - ``erd_position_check``
     - 38d8415
     - all steps
     - 45,840
     - 0
     - 0
     - 22.3%
     - 255.9
     - 0.0
     - 1,227.4
     - 0.0
     - 242.5
     - 0.0
     - 135.1
     - 0.0
     - 0
     - 0
     - 0:20:08
     - 6.8 GB
     - met
   * - ``erd_account_state``
     - 38d8415
     - 5_1_grt, detailed routing stopped by the kernel at 24.3 GB
     - 60,081 (5_1_grt)
     - 4,709 (synthesis)
     - 8 (5_1_grt)
     - 21.2% (5_1_grt)
     - 166.0 (5_1_grt)
     - 0.0 (5_1_grt)
     - 674.4 (5_1_grt)
     - 0.0 (5_1_grt)
     - 22.0 (5_1_grt)
     - 0.0 (5_1_grt)
     - -19.9 (5_1_grt)
     - -33.2 (5_1_grt)
     - not reached
     - not reached
     - 0:48:53 to the stop
     - 23.2 GB to the stop
     - not met, routing stopped

The rows of commits c77b056 and 9e5269a were read by ``make pnr-row``, which reads setup and hold at
both corners, and the runs went one at a time with ``NUM_CORES`` at four, beside test builds and
``make synth``. The RTL of ``erd_bucket_update``, ``erd_exposure_figures``, ``erd_audit``,
``erd_report_proc``, ``erd_order_resolve``, ``erd_order_reduce`` and ``erd_credit_check`` and their
port budgets are the same in commit c77b056 and on main now, and so are those of ``erd_order_apply``
in commit 9e5269a. ``erd_audit`` was laid out twice. The kernel stopped the detailed routing of its
first run at 13.7 GB while test builds took the rest of the memory, and the second run went on from
global routing. Its row sums the step logs of both. ``erd_position_table`` grew to 63,851 cells
after global routing, and its detailed routing reached 22.9 GB, nearly all of the machine, with
6,357 violations at half of its first iteration. It was stopped there.

The rows of commit 38d8415 were read by ``make pnr-row`` in one clone of that commit, whose RTL,
``syn/`` and port budgets are those of main now, and the runs went one at a time. ``erd_regs`` was
laid out twice. The kernel stopped the detailed routing of its first run, with ``NUM_CORES`` at six,
at 13.0 GB while a ``.ci/run`` rehearsal took the rest of the memory. The second run, with
``NUM_CORES`` at four, went on from global routing, and its row sums the step logs of both. Its
hold slack is thin at both corners (+2.5 ps at WC, +7.3 ps at BC). ``erd_account_state``, with
``NUM_CORES`` at six, grew to 60,081 cells after global routing. A two-core ``.ci/run`` that had
started beside it lost its build to the kernel when detailed routing began, and was stopped. The
detailed routing then ran alone, reached 24.3 GB (``/usr/bin/time``) at 60% of its first iteration
with 4,838 violations, and was stopped by the kernel. This is its first attempt. Its hold at BC
after global routing was -19.9 ps. ``erd_order_images``, ``erd_check_eval``,
``erd_exposure_update`` and ``erd_position_check`` ran with ``NUM_CORES`` at four and nothing else
on the machine. ``erd_check_eval`` read the split input delay of ``expo_eval_flags_l3`` (1,325.1 ps,
in the final SDC of the run) and meets with it. Its hold slack is +11.4 ps at WC. ``erd_exposure_update`` and ``erd_position_check`` ran on the exposure
budgets of commit 3dd45c1 in ``syn/budget``, ``erd_exposure_update`` with the output delays of
``order_found`` and ``order_position_room`` that the split gives them, and ``erd_position_check``
with the copies of the round flags.

The cell counts after placement include the tap cells and the buffers that placement adds to a die
sized for the port bits. The run time of a row is the sum of the flow's step logs, and its peak
memory is the largest of any step. The whole ``make pnr`` was also run under ``/usr/bin/time``:

.. list-table:: Wall time and peak memory of ``make pnr``
   :header-rows: 1
   :widths: 30 14 20 18 18

   * - Top
     - Commit
     - Threads
     - Wall time
     - Peak RSS
   * - ``erd_ref_price``
     - 214feef
     - 4
     - 0:13:58
     - 0.97 GB
   * - ``erd_check_eval``
     - 214feef
     - 4
     - 0:16:38
     - 0.56 GB
   * - ``erd_bucket_update``
     - 214feef
     - 4
     - 0:12:46
     - 1.9 GB
   * - ``erd_check_eval``
     - ab6e5ad
     - 4
     - 1:25:43
     - 6.33 GB
   * - ``erd_exposure_figures``
     - 91db935
     - 2
     - 0:24:34
     - 1.41 GB
   * - ``erd_order_apply``
     - 91db935
     - 2
     - 1:11:54
     - 1.83 GB
   * - ``erd_exposure_update``
     - 91db935
     - 2
     - 1:20:32
     - 5.49 GB
   * - ``erd_order_resolve``
     - 91db935
     - 2
     - 0:54:41
     - 2.27 GB
   * - ``erd_position_check``
     - 91db935
     - 2
     - 1:12:46
     - 4.82 GB
   * - ``erd_order_apply``
     - 9426eab
     - 2
     - 0:44:15
     - 1.98 GB
   * - ``erd_position_check``
     - 3770c38
     - 2
     - 0:47:49
     - 4.50 GB
   * - ``erd_position_check``
     - 4f9015b
     - 4
     - 1:41:19
     - 6.98 GB
   * - ``erd_exposure_update``
     - cb82e99
     - 4
     - 0:56:11
     - 6.20 GB
   * - ``erd_bucket_update``
     - 7b27d43
     - 4
     - 0:08:08
     - 1.46 GB
   * - ``erd_exposure_figures``
     - 7b27d43
     - 4
     - 0:21:32
     - 1.88 GB
   * - ``erd_order_resolve``
     - 7b27d43
     - 4
     - 0:43:04
     - 2.71 GB
   * - ``erd_order_apply``
     - 7b27d43
     - 4
     - 0:26:26
     - 2.42 GB
   * - ``erd_order_images``
     - 0007b71
     - 4
     - 1:10:37
     - 9.03 GB
   * - ``erd_order_reduce``
     - 3c19b45
     - 4
     - 1:37:19
     - 4.54 GB
   * - ``erd_order_images``
     - 95b009e
     - 4
     - 0:32:32
     - 9.70 GB
   * - ``erd_report_proc``
     - 95b009e
     - 4
     - 0:23:01
     - 9.54 GB
   * - ``erd_credit_check``
     - 95b009e
     - 4
     - 0:28:06
     - 9.97 GB
   * - ``erd_notional_mul``
     - 95b009e
     - 4
     - 0:48:34
     - 21.62 GB
   * - ``erd_order_apply``
     - 9e5269a
     - 4
     - 0:05:36
     - 2.18 GB
   * - ``erd_bucket_update``
     - c77b056
     - 4
     - 0:02:41
     - 1.40 GB
   * - ``erd_exposure_figures``
     - c77b056
     - 4
     - 0:04:39
     - 2.09 GB
   * - ``erd_audit``, first run, stopped
     - c77b056
     - 4
     - 0:24:20
     - 13.67 GB
   * - ``erd_audit``, from global routing
     - c77b056
     - 4
     - 0:40:05
     - 14.93 GB
   * - ``erd_report_proc``
     - c77b056
     - 4
     - 0:22:18
     - 9.18 GB
   * - ``erd_order_resolve``
     - c77b056
     - 4
     - 0:08:28
     - 2.71 GB
   * - ``erd_order_reduce``
     - c77b056
     - 4
     - 0:17:55
     - 4.19 GB
   * - ``erd_credit_check``
     - c77b056
     - 4
     - 0:25:37
     - 9.45 GB
   * - ``erd_regs``, first run, stopped
     - 38d8415
     - 6
     - 0:19:48
     - 13.03 GB
   * - ``erd_regs``, from global routing
     - 38d8415
     - 4
     - 0:34:44
     - 16.17 GB
   * - ``erd_account_state``, stopped
     - 38d8415
     - 6
     - 0:49:25
     - 24.34 GB
   * - ``erd_order_images``
     - 38d8415
     - 4
     - 0:38:02
     - 10.02 GB
   * - ``erd_check_eval``
     - 38d8415
     - 4
     - 0:16:31
     - 6.33 GB
   * - ``erd_exposure_update``
     - 38d8415
     - 4
     - 0:12:40
     - 6.42 GB
   * - ``erd_position_check``
     - 38d8415
     - 4
     - 0:20:52
     - 7.14 GB

The four rows of commit 95b009e ran one at a time with ``NUM_CORES`` at four, beside ``make synth``
and test builds. ``erd_order_images`` has no negative figure among those read on that commit, with
the accept images built for every round decision in parallel and the order-table budgets of commit
915bd8f. ``erd_credit_check`` used
the exposure budgets of commit a518104, which were those of ``syn/budget`` on that commit.
``erd_notional_mul`` took 20.6 GB at its peak, most of the machine, so it must run alone.

``erd_check_eval`` has 0 router DRC violations and no unrouted net on commit ab6e5ad, with
+607.7 ps of setup slack at WC and +20.3 ps of hold slack at BC.

``erd_bucket_update``, ``erd_exposure_figures``, ``erd_exposure_update`` and ``erd_order_resolve``
are combinational. Their runs predate the port budgets, so their setup figure is the margin of their
logic within the 941 ps left between the 706 ps input and output delays. ``erd_exposure_update`` has
5,837 port bits on a die sized at 2% for its 5,193 cells. Placement more than doubled its cells,
mostly with the buffers that the resizer puts on the input and output ports (2,446 and 1,762), and
detailed routing took 58:49 of the run at a peak of 5.5 GB.

``erd_order_apply`` is routed with every net and no router DRC violation, but misses setup at WC by
448.8 ps at 215 endpoints, so it is not met. It is combinational as well, and its worst path takes
1,390 ps from ``report_lane[203]`` (bit 1 of the report's quantity) to ``order_reservation[219]``
(bit 55 of ``notional_base``). The path subtracts the report's quantity from the entry's leaves,
selects the live notional from the result and compares it with the order's 96-bit notional. Repair
after placement, in the clock tree step and after global routing left the worst slack between -449
and -532 ps. In the gate the same logic runs inside one cycle from flops (the report lane's
``report_w4_q`` in ``erd_ingress`` and the resolved entry of ``erd_order_table``) to the flop
``otable_expo_order_reservation_l2``, which the 941 ps between the port delays of a sub-module
layout do not model. The layout still counts as failed, because the constraints are the same for
every top.

With the port budgets (commit 9426eab), ``erd_order_apply`` is routed with every net and no
router DRC violation and misses setup at WC by 36.1 ps at one endpoint, so it is still not met.
The path of the earlier miss, from ``report_lane`` to ``order_reservation``, now meets. The failing
path runs from ``shared_set`` (input delay 622.7 ps) through an ``AND3x4`` and an ``AND4x2`` to
``insert_accept``, one of the chained outputs, which must be ready at 730.3 ps. That leaves
107.6 ps, and the routed path takes 143.7 ps, of which 48.4 ps are the input and output buffers
that the flow puts on the ports of a unit layout. The setup slack at WC was -68.4 ps after detailed
placement, -46.6 ps after the clock tree and -41.3 ps after global routing.

The budget of ``insert_accept`` was small because the unit run itself missed on that path. The
worst path of the budget netlist of ``erd_order_table`` on e21a7b6 (-94.0 ps) ran from
``ingress_all_report_w4[2]`` through the set compare of the two lanes, ``u_apply/insert_accept``
and the notional compare of ``u_report_proc`` to ``reservation_accept_l2[254]``. The chained pin
met at the middle of that negative slack, so ``erd_order_apply`` was given 47 ps less on it than its
own delay in that netlist. The quick synthesis keeps the combinational tops as modules and maps
them with ABC alone, so it is slower here than ``make synth``, which met setup at full size
(+248.2 ps at ``u_report_proc.release_l2[58]``). We did not time the budgets against a netlist of
``make synth`` or of the synthesis of ``make pnr``.

``erd_order_images`` (commit 0007b71, budget of commit bbfdc6b) is routed with every net and no
router DRC violation, but misses setup at WC by 55.5 ps at two endpoints, so it is not met. Both
paths start at ``visit_order_accept``, whose budget makes it arrive at 1,321.9 ps, and end at
``report_bypass[20]``, which must be ready at 2,298.8 ps. The routed path takes 1,032 ps through
about 17 cells and the port buffers. Its peak of 9.0 GB came from detailed routing of a die sized
at 6% for 6,784 port bits.

Since commit 97e5de6 the order table decodes the lane terms of the round from the W+3 records and
registers them at the end of W+3 (``round_q``): which event goes first, whether the two lanes share
a set, and whether a sound report names the key of a new order. Since bbfdc6b ``insert_accept`` is
made from that register and the L0 view bits alone. The budget run on bbfdc6b gives
``shared_set`` an input delay of 139.7 ps, so ``erd_order_apply`` has 341.2 ps to ``insert_accept``
in place of 107.6 ps. ``erd_order_apply`` has not been laid out again with these budgets.

With the budget of commit bbfdc6b (commit 7b27d43), ``erd_order_apply`` has no negative figure among
those read, with +171.3 ps of setup slack at WC and +74.8 ps of hold slack at BC, and neither do the
other three combinational tops that were laid out again with the budgets of that commit
(``erd_order_resolve``, ``erd_exposure_figures`` and ``erd_bucket_update``) and
``erd_exposure_update`` with the split of the exposure flags (commit cb82e99).

With its position range logic (commit 4f9015b), ``erd_position_check`` has no negative figure among
those read, with +255.9 ps of setup slack at WC and +149.2 ps of hold slack at BC. The range logic
took the routed top from 24,332 to 46,225 cells and the run from 0:46:02 to 1:39:34.

With the port budgets (commit 3770c38), ``erd_position_check`` has no negative figure among those
read, with +409.7 ps of setup slack at WC and +129.6 ps of hold slack at BC. Its worst setup path
runs from ``same_position`` (input delay 160.7 ps) to ``short_positive`` (output delay 45.5 ps) and
takes 1,737.1 ps. The slack at WC was +354.8 ps after detailed placement, +351.4 ps after the clock
tree and +283.1 ps after global routing.

Before the port budgets, on commit 91db935, ``erd_position_check`` was routed with every net and no
router DRC violation but missed setup at WC by 412.5 ps. It missed by 590.8 ps after detailed
placement, with a path of 1,532 ps from ``report_first`` to ``long_over``, and by 441.0 ps after the
clock tree, in the same way as ``erd_order_apply``. In the gate ``report_first`` comes from the flop
``round_q`` of ``erd_exposure`` and ``long_over`` loads ``long_over_q``, and ``make synth`` on
commit e4532a7 met setup at every endpoint of ``u_exposure`` (+448.2 ps at worst, at
``short_over_q``).

A run of ``erd_ref_price`` on commit ab6e5ad passed the clock tree step, where hold repair added
240 buffers, and global routing at +937.1 ps of setup slack at WC and no negative hold slack. Its
detailed routing reached about 11 GB while other builds held the rest of the machine and was
stopped, and its row was not kept. It is run again on commit 91db935.

Accept images of the report lane
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``erd_order_images`` was laid out on commit 0007b71 with the order-table budget of commit bbfdc6b
(``make pnr TOP=erd_order_images``, ``make pnr-row TOP=erd_order_images``). It was routed with every
net and no router DRC violation and met hold at BC with +75.7 ps, but missed setup at WC by 55.5 ps
(TNS -110.9 ps). The top had 25,587 cells after placement at 7.7% utilization, and the run took
1:09:23 at a peak of 8.6 GB. The worst path starts at ``visit_order_accept``, whose input delay of
1,321.9 ps is its split with ``erd_order_apply``, and ends at ``report_bypass[20]`` (output delay
54.2 ps), the markable bit of the accept outcome for the order lane of the next round. The decision
selected the report lane's accept image in front of the key compares and the kill lookup of the
bypass bits, so 15 logic cells and seven buffers followed the late input. The second worst path ends
at the same output. The quick synthesis of the same RTL against the same budget gave +277.3 ps on
that path, so the layout took 332.8 ps more than the estimate.

Since commit 915bd8f ``erd_order_images`` builds the report lane's accept image and its bypass bits
for every decision of the round in parallel, and the decisions select among them last. The four
candidates are the image that no decision moves, the new order's entry under the report
(``insert_accept``), the visit's second way (``visit_second_accept``) and the order's image under a
visit or an access (``visit_order_accept``, ``access_order_accept``). The outputs are unchanged for
every input. We checked this with a Yosys miter of the module before and after the change
(``miter -equiv`` and ``sat -prove``), which found no difference at ``ERD_SIZE_SMALL`` or
``ERD_SIZE_PNR``. The check is not part of the repository. The two extra kill lookups and six extra
key compares take the quick synthesis of the top from 17,186 to 20,490 cells.

``make -C syn budget-timing-<top> UNIT_SIZE=PNR`` maps one top as ``unit-timing`` does and times it
with ``syn/constraint.sdc`` and its fragment from ``syn/budget``, as the layout reads them. The
figures before the change were taken on commit 3c19b45, whose RTL and ``syn/`` are those of
0007b71, by setting ``SDC_FILE`` and ``ERD_PORT_BUDGET`` for ``unit-timing-erd_order_images`` in the
same way, because the target was added with the change (commit 10f438a). The order-table figures
are from the OpenSTA query on the budget netlist described under Port budgets.

.. list-table:: Accept images before and after the change, quick synthesis at 4,096 entries
   :header-rows: 1
   :widths: 52 24 24

   * - Figure
     - Before (RTL 3c19b45, budget bbfdc6b)
     - After (RTL 915bd8f, budget 915bd8f)
   * - Worst setup slack of ``erd_order_images`` against its budget
     - +277.3 ps at ``report_bypass[20]``
     - +446.9 ps at ``report_bypass[18]``
   * - Slack at ``report_bypass[20]``
     - +277.3 ps
     - +527.2 ps
   * - Input delay of ``visit_order_accept``
     - 1,321.9 ps
     - 1,486.8 ps
   * - Logic from ``visit_order_accept`` to the worst output
     - 699.6 ps
     - 363.0 ps
   * - Cells of ``erd_order_images``
     - 17,186
     - 20,490
   * - Worst slack in the budget netlist of ``erd_order_table``
     - +286.1 ps, none of 23,816 failing
     - +288.5 ps, none of 23,816 failing
   * - Slack through ``u_apply/visit_order_accept`` in that netlist
     - +588.3 ps
     - +957.6 ps
   * - Slack through ``u_apply/insert_accept`` in that netlist
     - +449.5 ps
     - +451.8 ps

The budget run splits each chained decision at the middle of its slack, so ``erd_order_apply`` gets
half of the gain. The output delay of its ``visit_order_accept`` went from 1,031.1 to 866.2 ps, and
``make -C syn budget-timing-erd_order_apply UNIT_SIZE=PNR`` meets with +218.0 ps at
``order_reservation`` from ``report_lane[203]`` and +500.5 ps at ``visit_order_accept``. The splits
of ``visit_second_accept`` (1,105.2 to 1,296.6 ps), ``access_order_accept`` (1,048.6 to 1,251.7 ps)
and of ``insert_accept`` at ``erd_order_images`` (904.4 to 1,066.3 ps) moved later as well. Those
of ``visit_mark_accept`` and ``visit_way_accept`` moved 12.2 and 14.4 ps earlier, and
``erd_order_apply`` meets there with +668.2 and +615.5 ps. The output delay of ``insert_accept`` at
``erd_order_apply`` is set by the load in ``erd_report_proc`` and went from 1,872.1 to 1,887.2 ps.

The unit's own logic mapped differently in the new run, so some ports that the change does not
reach moved too. ``rows`` of ``erd_order_reduce`` arrives 34.8 ps later (1,021.7 ps) and
``excluded`` 28.7 ps later (725.1 ps), which leaves ``erd_order_reduce`` that much less. Its quick
synthesis against the new budget meets with +304.0 ps (``make -C syn budget-timing-erd_order_reduce
UNIT_SIZE=PNR``), but its last layout, which did not finish, was at -237.3 ps after detailed
placement. ``image_entry`` and ``image_bits`` of ``erd_order_resolve`` arrive 9.3 and 9.2 ps later,
and its quick synthesis meets with +907.4 ps. None of the four order-table tops has been laid out with the budget of commit
915bd8f.

Hold at the ports of a unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the runs of commit 214feef, ``syn/constraint.sdc`` launched every input of a unit 20 ps after
the ideal clock edge, while the clock tree gives the unit's flops 250 to 510 ps of insertion delay.
Both tops with flops stopped in the clock tree step with ``RSZ-0060`` (maximum buffer count
reached), after hold repair had inserted 3,497 buffers in ``erd_ref_price`` and 2,000 in
``erd_check_eval``. We repeated the clock tree step of ``erd_ref_price`` on its placed database,
without hold repair, and timed it with OpenSTA:

.. list-table:: Worst hold paths of ``erd_ref_price`` after the clock tree, before repair, commit 214feef
   :header-rows: 1
   :widths: 40 30 15 15

   * - Path
     - Check
     - WC (ps)
     - BC (ps)
   * - ``rst_n`` to ``command_pending_q``
     - removal
     - -423.3
     - -309.9
   * - ``ingress_price_beat_q[23]`` to ``arriving_instrument_q[7]``
     - hold
     - -373.4
     - -286.0

In the gate these ports are driven by flops on the same clock tree, whose launch is just as late,
so the violations belonged to the port model and not to the RTL. A virtual clock with one latency
did not fit both corners (-123 ps at WC and -60 ps at BC with 250 ps). Since commit ab6e5ad a unit
with flops times its port delays from the clock arrival at one of its own flops
(``-reference_pin``), which follows the tree's delay at each corner. With that change,
``erd_check_eval`` ran through every step and met +20.3 ps of hold slack at BC, and
``erd_ref_price`` passed the clock tree step with 240 hold buffers.

The combinational tops have no clock tree, so the port model affects them only through their port
budgets.

Gate layout
-----------

The whole gate was started once with ``make pnr`` in the background, on a copy of the tree, beside
the other builds of the work period. Its runs are listed below, each with the step it reached. The
figures come from the flow's logs and from ``make pnr-row``.

.. list-table:: Whole-gate runs at 4,096 entries
   :header-rows: 1
   :widths: 22 78

   * - Run
     - Result
   * - Synthesis (config of commit d1965cf)
     - 602,631 cells, 62,633 flops and 89 macros in about 40 minutes, reused by the later runs
   * - Floorplan, same config
     - Stopped by the kernel's out-of-memory killer during the step's final report, after 40:56 at
       a peak of 3.3 GB, while other builds held most of the memory. A restart of the step with
       the same config was stopped by hand to take the constraints and hooks above.
   * - Floorplan to power grid, current constraints, 2 um macro halo
     - Floorplan completed in 25:31 at a peak of 3.4 GB: 618,429 standard cells and 89 macros at
       30.1% utilization (9.3% for the standard cells), worst setup slack -2,911.6 ps at WC and
       worst hold slack -2.3 ps at BC, before placement and buffering. Macro placement and tap
       cells completed. The power grid failed with PDN-0179, because a 1.1 um channel on M2 beside
       the macros could not be strapped.
   * - From macro placement, 10 um macro halo
     - Macro placement (0:54), the power grid (2:17) and the first global placement without pins
       (26:32, 2.8 GB peak) completed, and so did pin placement. The main global placement was
       still running when the run had to stop at the end of the work period, so no figure after
       placement exists.

The figures before placement show only that the gate fits its floorplan. The synchronized reset,
the phase rings and the request copies of the RAM wrappers are still unbuffered there.

Gate-level test
---------------

``make gls`` simulates the netlist of the 4,096-entry build (``ERD_SIZE_PNR``) with the ASAP7 RVT
cell models and ``empty.v`` from the flow's ``platforms/asap7/verilog/stdcell``, read where they
lie, and with our models of the ``fakeram7`` macros. Verilator reads our own flop models in place
of the sequential library (see below). The netlist is ``1_2_yosys.v`` of the flow's
synthesis at that size in ``build/syn``, which the target runs first through
``make -C syn synth-pnr`` (the flow finds it up to date if it is). ``NETLIST=<file>`` names an
existing netlist instead, and the target fails if the netlist is missing. The target is outside CI
and has two parts, which ``GLS_PARTS`` can name alone (``GLS_PARTS=reset`` runs only the Icarus
check, and ``GLS_PARTS=runs`` runs ``GLS_TESTS`` on an existing scoreboard build):

* The reset check (``dv/gls/erd_gls_reset.sv``) runs in Icarus Verilog 13, which keeps X. Every
  flop of the netlist starts at X, and the macro models are built with ``ERD_POWER_UP_X`` so that
  their arrays and outputs start at X too. The inputs are idle and known. From the first clock edge
  to 256 cycles after the streams open, every cycle checks that each ``tready``, ``awready``,
  ``wready`` and ``arready`` and ``m_egress_tvalid``, ``verdict_valid``, ``m_audit_tvalid``,
  ``s_axil_bvalid`` and ``s_axil_rvalid`` is known, and that all of them are low while the gate is
  in reset. During init the check reads ID, writes CONTROL, writes a COMMIT that must be refused
  and reads STATUS until init is done. Every response and STATUS bits 3 to 0 must be known.
* The scoreboard tests (``GLS_TESTS``, by default ``smoke`` on seed 1) run the top-level testbench
  and reference model in Verilator, built at ``ERD_SIZE_PNR`` around the netlist. The bound
  checkers are left out, because they look into RTL modules that the netlist no longer has.

Each run's watchdog bound is its row's in ``dv/tests/test_list``, which was set at the test size,
plus the cycles that the larger tables add to what the test does. ``dv/gls/test_scale`` counts the
inits of a test, the walks it waits for and its read-backs of the position and account tables, and
a test that it does not list is taken to do one init and nothing else. ``dv/gls/gls.mk`` reads the
sizes from the package and adds, for each of these:

.. list-table:: Cycles added at 4,096 entries
   :header-rows: 1
   :widths: 16 16 68

   * - Work
     - Added cycles
     - Rule
   * - Init
     - 3,840
     - one cycle per instrument row, 4,096 rows against 256
   * - Walk
     - 4,032
     - one window per open-order set, 1,024 sets against 16
   * - Read-back
     - 281,088
     - 4,032 more position rows at 54 cycles and 960 more account rows at 66 cycles

A row read is two register writes, the READ command and one register read per data word (six for a
position, ten for an account). With the gate idle a register access takes three cycles. The command
is counted at 30 cycles, the bound that the interface specification gives for a state-table command
that finds the first report slot idle (its response by the end of the fifth window after that
slot). On the RTL at this size, the READ commands of ``kill_during_init`` answered 26 cycles after
their write was accepted.

.. list-table:: Work counted per test
   :header-rows: 1
   :widths: 28 12 12 14 34

   * - Test
     - Inits
     - Walks
     - Read-backs
     - Bound on seed 1
   * - ``walk_rate``
     - 2
     - 10
     - 0
     - 58,000
   * - ``kill_during_init``
     - 3
     - 2
     - 0
     - 32,584
   * - ``reset_traffic``
     - 4
     - 0
     - 0
     - 34,360
   * - ``random_mix``
     - 1
     - 0
     - 1
     - 347,928

The walks of ``walk_rate`` are the four from an empty table, the four restarted by a second kill,
the walk over the marked sets and the walk after a kill during init. ``random_mix`` does not wait
for its walks, and its read-back is the check of every position and account row at the end. The
other tests that wait for a walk (``kill``, ``register_readback``, ``random_full``,
``walker_stall``, ``walker_order`` and the ``walk_`` tests) or sweep whole tables
(``state_read_traffic``, ``state_write_traffic`` and ``random_full``) are not counted yet, so they
get one init only.

A Verilator build of the whole netlist in one run does not fit the machine, so the scoreboard build
is hierarchical:

* ``dv/gls/hier_blocks.py`` writes every module of the netlist to a file of its own, under a plain
  name, and marks as a hierarchical block every module that holds at least ``GLS_HIER_CELLS``
  (10,000) cells together with its smaller children. The gate at 4,096 entries gives 26 blocks of
  10,835 to 56,138 cells, and 12,252 cells stay with the top level.
* ``dv/gls/build_blocks.sh`` runs Verilator once to plan the blocks and stops it when its make file
  starts, because that run holds the whole netlist (6.2 GB). It then verilates the blocks one at a
  time from the make file, with the netlist read as a library and without the testbench files, and
  compiles each block on the other jobs while the next one is verilated. The top level, with the
  testbench and model, is verilated and built last.
* The C++ is compiled without optimization.

The blocks have to be verilated one at a time, because Verilator's generated make file lists each
block's outputs as two targets, and parallel jobs verilate the block twice. A block run that reads
the whole netlist took over 4 GB for parsing alone, and one that also reads the testbench and
reference model takes about 4 GB and a minute more than the 0.3 GB and 19 s of a 10,835-cell block
without them.

The library's flops are UDP tables. Verilator 5.052 turns the tables of the flops on one clock into
blocking writes of each table's output in one function, in an order it chooses, so a flop that is
updated after the flop driving its ``D`` takes that flop's new value in the same edge. The
Verilator builds therefore read ``dv/gls/cells``, which models the two flops the netlist uses
(``DFFHQx4_ASAP7_75t_R`` and ``DFFASRHQNx1_ASAP7_75t_R``) with nonblocking assignments, in place
of the ``SEQ`` file of the library. The target fails before the netlist build if the netlist holds
another cell of that file. ``DFFASRHQNx1`` is modelled without the library's release of ``SETN``
while ``RESETN`` is low, because synthesis ties one of the two pins high (``SETN`` on 15,338 flops
and ``RESETN`` on 16 in the netlist of commit 214feef). Icarus schedules the tables correctly, and
the reset check keeps the library's models for their X handling.

The scoreboard part starts with ``dv/gls/erd_gls_flop_chain.sv``, which drives a one-cycle pulse
through four-flop chains of both cells, with an ``INVx1`` after each ``QN`` as synthesis leaves it,
and releases a copy of the netlist's reset synchronizer. Every stage must take the pulse exactly one
edge after the one before, and the synchronizer must release on the second edge. With the
library's tables the synchronizer released on the first edge, and the pulse reached the first two
stages of the reset chain in the same edge and never reached the third.

The scoreboard part was first run on the netlist of ``make -C syn synth-pnr`` on commit 214feef,
whose synthesis took 55:46 at a peak of 1.95 GB (``/usr/bin/time``) beside other builds. It has 605,717 standard cells,
63,279 of them flops, and 89 macros. The build of ``make -f dv/gls/gls.mk sim`` with ``JOBS=4``
verilated the 26 blocks and the top level in 1,507 s of Verilator time, at a peak of 1.85 GB in one
run (``u_order_table``, 56,138 cells, 216 s), and the top level with the testbench took 181 s at
1.1 GB. In this run a second compile loop, started by hand beside the script with the same make
files and flags, compiled 13 of the 26 blocks (``u_ingress`` was compiled by both at once), because
each block's C++ is one file (one output group, as ``--build-jobs 1`` implies) and the script
compiles one block at a time.

The build finished in 39:46 at a peak of 6.7 GB, which is the compile of the top level (one C++
group holding the testbench, the model and the 12,252 cells outside the blocks, at ``-O0``).
``smoke`` on seed 1 then failed after 10:46 at one core (0.15 GB). The streams opened 4,097 cycles
after reset release, where the RTL at this size opens them after 4,098, and an AXI4-Lite write was
still waiting for its response when the watchdog stopped the run at cycle 8,840. That build still
read the library's flop tables. In the netlist, the reset synchronizer is two ``DFFASRHQNx1``
flops with an ``INVx1`` on each ``QN``, and the flop chain check above releases that pair on the
first edge with the library's tables, which is the one cycle by which the streams opened early.

We then built the same netlist again with the flop models of ``dv/gls/cells``, from a work tree at
214feef with the current ``dv/gls`` files, through ``make -f dv/gls/gls.mk sim`` with
``JOBS=2`` on cores 2 to 7 (without the flop chain check, which was added after the build started
and passes on its own). The build took 56:53 beside other builds, and its largest process peaked
at 6.5 GB (``/usr/bin/time``). Sampled every 5 s, the build's processes together never held more
than 6.3 GB, during the compile of the top level. ``smoke`` on seed 1 passed at cycle 5,214, as on
the RTL, with the streams open 4,098 cycles after reset release. The run took 52 s and 67 MB.

The same build then ran eleven more tests on seed 1, each with the bound of ``gls.mk`` (its row
plus 3,840 cycles). ``static_checks``, ``reports``, ``exposure``, ``buckets``,
``skid_backpressure``, ``kill``, ``commit`` and ``full_rate`` passed. ``walk_rate``,
``kill_during_init``, ``reset_traffic`` and ``random_mix`` were stopped by the watchdog. These tests
walk the open-order table, which has 1,024 sets at this size against 16 in the test build, or
initialize more than once, so the 3,840 cycles added for one init do not cover them. The RTL at
this size, built like the RTL row of the table below, stopped all four at the same cycles with the
same sources and AXI4-Lite state. With a bound of 60,000 cycles, ``walk_rate``,
``kill_during_init`` and ``reset_traffic`` passed on the netlist at cycles 51,944, 24,318 and
23,549, and the last two passed on the RTL at the same cycles. ``random_mix`` was not run again
with a larger bound.

We synthesized the netlist of commit 91db935 with ``make -C syn synth-pnr``, as ``make gls`` does.
It took 1:56:34 at a peak of 1.95 GB (``/usr/bin/time``), with 41% of a core on a machine that the
CI rehearsal, two layouts and other builds shared. The flow's ``synth_stat.txt`` counts 603,423
standard cells, 63,279 of them flops (47,925 ``DFFHQx4`` and 15,354 ``DFFASRHQNx1``), and 89 macros
(83 ``fakeram7_256x256`` and 6 ``fakeram7_2048x39``). The reset check (``make gls`` with
``GLS_PARTS=reset`` and ``NETLIST`` set to that netlist) compiled in 2 min 45 s at a peak of 6.9 GB,
and its run passed in 46 min 4 s at a peak of 2.5 GB. Every control output was known in all 4,366
cycles and low while the gate was in reset, reset was released in cycle 4, the streams opened in
cycle 4,102, and all 1,023 STATUS reads during init came back known. The scoreboard build of that
netlist took 38 min 14 s at a peak of 6.7 GB. Seed 1 of ``smoke``, ``static_checks``, ``reports``,
``exposure``, ``buckets``, ``skid_backpressure``, ``kill``, ``commit``, ``full_rate`` and
``walk_rate`` passed on it, each with the bound of ``gls.mk``. ``smoke`` passed at cycle 5,214 in 1
min 4 s, ``full_rate`` at 22,126 in 3 min 54 s and ``walk_rate`` at 51,944, the cycle of the RTL at
this size, in 17 min 28 s. ``kill_during_init`` and ``reset_traffic`` passed too, at 24,318 (the RTL
cycle) and 23,549. ``random_mix`` was started after them and had not finished when these notes were
written.

The new bounds were tried on the RTL of commit 91db935 at this size, built like the RTL row of the
table below (31 min 19 s, 4.2 GB). ``walk_rate``, ``kill_during_init`` and ``reset_traffic`` passed
on seed 1 at cycles 51,944, 24,318 and 23,598, against bounds of 58,000, 32,584 and 34,360. Each
run had under a fifth of a core and took 1,112 s, 520 s and 508 s of user time. ``random_mix`` was
started there with a large bound and stopped by hand after 439 s of user time, because it could not
finish in the time we had. Its bound is therefore untested.

The reset check that passed was measured on the netlist of the synthesis step of ``make pnr`` on
commit d1965cf, given through ``NETLIST``. That netlist has 602,631 standard cells,
62,633 of them flops, and 89 macros (83 ``fakeram7_256x256`` and 6 ``fakeram7_2048x39``). The machine was shared with the layout and with
other builds, so the times are wall clock under load.

.. list-table:: Gate-level test at ``ERD_SIZE_PNR``
   :header-rows: 1
   :widths: 24 12 26 12 26

   * - Part
     - Result
     - Time
     - Cycles
     - Peak memory
   * - Reset check, Icarus, netlist of commit d1965cf
     - passed
     - compile 1 min 35 s, run 1 h 54 min
     - 4,366
     - 6.9 GB compile, 2.5 GB run
   * - ``smoke`` seed 1, Verilator, netlist of commit 214feef, library flop tables
     - failed
     - build 39 min 46 s, run 10 min 46 s
     - 8,840 (watchdog)
     - 6.7 GB build (top-level compile), 0.15 GB run
   * - ``smoke`` seed 1, Verilator, netlist of commit 214feef, flop models of ``dv/gls/cells``
     - passed
     - build 56 min 53 s, run 52 s
     - 5,214
     - 6.5 GB build, 67 MB run
   * - ``smoke`` seed 1 on the RTL at ``ERD_SIZE_PNR``, recorded with the runs of commit d1965cf
     - passed
     - build 11 min 54 s, run 6 s
     - 5,214
     - 3.8 GB build
   * - Reset check, Icarus, netlist of commit 91db935
     - passed
     - compile 2 min 45 s, run 46 min 4 s
     - 4,366
     - 6.9 GB compile, 2.5 GB run
   * - ``smoke`` seed 1, Verilator, netlist of commit 91db935, flop models of ``dv/gls/cells``
     - passed
     - build 38 min 14 s, run 1 min 4 s
     - 5,214
     - 6.7 GB build, 69 MB run
   * - ``walk_rate`` seed 1, Verilator, netlist of commit 91db935
     - passed
     - run 17 min 28 s
     - 51,944
     - 69 MB run
   * - ``walk_rate``, ``kill_during_init`` and ``reset_traffic`` seed 1 on the RTL of commit
       91db935 at ``ERD_SIZE_PNR``, bounds of ``gls.mk``
     - passed
     - build 31 min 19 s, runs 1,112 s, 520 s and 508 s of user time
     - 51,944, 24,318 and 23,598
     - 4.2 GB build, 35 MB run

The reset check found the control outputs known in all of its 4,366 cycles and low while the gate
was in reset. Reset is released in cycle 4 and the streams open in cycle 4,102. The 1,023 STATUS
reads during init all came back known. The run had about 45% of a core and used 2,630 s of user
time.

An earlier Verilator build of the whole netlist in one run reached 4.0 GB while still elaborating
and was killed by the kernel when the machine ran out of memory. Icarus cannot run the scoreboard
test instead, because it does not accept the reference model (unpacked structs are not supported).
The testbench and model do work at this size. The RTL row above is the top-level build of
``make test``, without coverage and with ``ERD_SIZE_PNR`` in place of ``ERD_SIZE_SMALL``, and init
takes 4,098 cycles there.

What was not run
----------------

* ``make synth`` times the full-size gate before placement, with no wire parasitics, no hold check,
  no fast corner and no recovery or removal check.
* The whole gate was not laid out again. Its best run stopped in global placement.
* Of the 21 unit layout tops, thirteen meet the layout target at both corners (Unit layouts).
  ``erd_notional_mul`` was laid out to the end before both corners were read, and has not been laid
  out again, so it is not known to meet it. The detailed routing of ``erd_position_table``
  (22.9 GB) and of ``erd_account_state`` (24.3 GB) was stopped for memory, and the runs of
  ``erd_ref_price`` were stopped before the end. Four tops were not started: ``erd_ingress``,
  ``erd_ref_tables``, ``erd_rate_kill`` and ``erd_fwd_history``.
* Every combinational top has been laid out with the port budget in ``syn/budget``. The budgets
  come from the quick synthesis of each unit with the tops kept as modules, not from a netlist of
  ``make synth`` or of ``make pnr``. The setup of the loop round with wires is timed only by the
  gate layout, which has not finished.
* The reset check of ``make gls`` was not run on the netlist of commit 214feef. Of the top-level
  tests, only those named above were run on a netlist, on seed 1.
