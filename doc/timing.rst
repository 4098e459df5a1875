Timing after synthesis
======================

Erdre-PTR runs on one clock, ``clk``, at 425 MHz (2,353 ps) on ASAP7. We synthesize the full-size
gate with the stock OpenROAD flow scripts and time the netlist with OpenSTA at the slow corner,
before any placement. Five units of the order and report loops are also mapped alone at the test
size, which takes a minute or two each and is the quicker way to try a change. Every figure in
this note was measured on the RTL of commit 95a41ab.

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
       ``1_2_yosys.v``. The report is ``build/syn/reports/erd_gate_FULL_timing.rpt``.
   * - ``make -C syn unit-timing``
     - ``erd_exposure``, ``erd_order_table``, ``erd_check_eval``, ``erd_notional_mul``,
       ``erd_token_buckets`` at ``ERD_SIZE_SMALL``
     - ``synth -flatten -noabc``, ``dfflibmap`` and ``abc -D 2353`` with the slow-corner
       libraries, the flow's don't-use cells and its driver and load for ABC, then ``sta`` with
       the same script and an ideal 2,353 ps clock only. Reports are in
       ``build/syn/units/<unit>/``. One unit runs with ``make -C syn unit-timing-<unit>``.

Both runs time setup only, under these conditions:

* ASAP7 RVT slow-corner libraries (SS, 0.63 V, 100 C) and the PDK's ``fakeram7`` libraries,
* ideal clock with no latency or uncertainty, and no wire load,
* inputs and outputs constrained at 706 ps (30% of the period) maximum and 20 ps minimum, with
  ``rst_n`` and ``kill_pin`` false paths (``make synth`` only),
* recovery and removal on the asynchronous resets not checked, because the reset net is buffered
  only at placement.

The script ends with a verdict from its last view (see below) and exits with an error when an
endpoint fails there, so ``make synth`` fails at present. It took 21 minutes of wall time
(19.5 minutes in Yosys, 1.3 GB peak), and the timing step about one minute and 2 GB. The flow's
``NUM_CORES`` is capped at four.

Size of the full build
----------------------

``make synth`` maps the full gate to 534,615 standard cells and 739 macros. The macros are 97% of
the area.

.. list-table:: Cells and area after ``make synth`` (from ``synth_stat.txt``)
   :header-rows: 1
   :widths: 40 20 20

   * - Item
     - Count
     - Area (um2)
   * - Standard cells
     - 534,615
     - 68,656
   * - of which flops
     - 58,221
     - 21,492
   * - ``fakeram7_2048x39``
     - 592
     - 1,985,483
   * - ``fakeram7_256x256``
     - 147
     - 404,527
   * - Total
     - 535,354
     - 2,458,666

.. list-table:: Cells per unit after ``make synth``
   :header-rows: 1
   :widths: 30 20 20 20

   * - Instance
     - Cells
     - Flops
     - Macros
   * - ``u_order_table``
     - 119,734
     - 10,160
     - 384
   * - ``u_exposure``
     - 110,681
     - 11,820
     - 168
   * - ``u_ref_tables``
     - 56,585
     - 4,359
     - 139
   * - ``u_rate_kill``
     - 52,243
     - 6,383
     - 0
   * - ``u_notional_mul``
     - 50,537
     - 3,355
     - 0
   * - ``u_ingress``
     - 44,812
     - 8,984
     - 0
   * - ``u_audit``
     - 43,291
     - 7,133
     - 0
   * - ``u_regs``
     - 29,512
     - 4,112
     - 0
   * - ``u_report_proc``
     - 12,729
     - 49
     - 0
   * - ``u_check_eval``
     - 7,591
     - 1,383
     - 0
   * - ``u_ref_price``
     - 4,031
     - 475
     - 48
   * - top level
     - 2,869
     - 8
     - 0

Full gate
---------

The script reports the netlist twice. The first view times every path as synthesized. The flow
maps each kept module on its own, so a net that leaves a module and fans out in its parent or into
macros is never buffered. After ``make synth``, 966 driver pins are above their capacitance limit
(46 fF for the x1 gates). The largest are the synchronized reset (13,044 fF), the address, enable
and write nets of the open-order table, which reach all 384 of its macros (1,920 fF each), and
those of the position table (160 macros, 800 fF). Placement buffers these nets, so the second view
disables the overloaded drivers and shows the paths that are long in logic. Note that it drops
every path through those nets, which is why it has fewer endpoints.

.. list-table:: Summary, ``make synth``, slow corner
   :header-rows: 1
   :widths: 40 15 17 14 14

   * - View
     - WNS (ps)
     - TNS (ps)
     - Endpoints
     - Violating
   * - All paths
     - -15,731.8
     - -72,686,128
     - 124,765
     - 41,346
   * - Paths through no overloaded net
     - -1,707.0
     - -606,289
     - 63,301
     - 1,238

.. list-table:: Worst endpoint per unit, ``make synth``
   :header-rows: 1
   :widths: 16 10 10 10 10 44

   * - Unit
     - Slack, all paths (ps)
     - Violating, all paths
     - Slack, no overloaded net (ps)
     - Violating, no overloaded net
     - Worst endpoint in the second view
   * - ``u_exposure``
     - -3,481.8
     - 2,253
     - -1,707.0
     - 301
     - ``new_notional_q[87]``
   * - ``u_order_table``
     - -15,731.8
     - 5,577
     - -1,038.0
     - 937
     - ``image_a_q[361]``
   * - ``u_ref_tables``
     - -4,382.8
     - 33,500
     - 819.3
     - 0
     - ``g_bank[1].u_staging_bank.key_q[469]``
   * - ``u_ref_price``
     - -683.9
     - 16
     - 1,492.4
     - 0
     - ``u_price_ram`` macro ``wd_in[18]``
   * - ``u_notional_mul``
     - 510.5
     - 0
     - 510.5
     - 0
     - ``scaled_bps_w2[38]``
   * - ``u_rate_kill``
     - 640.6
     - 0
     - 640.6
     - 0
     - ``u_token_buckets.level_refilled_a1[10]``
   * - ``u_regs``
     - 653.5
     - 0
     - 653.5
     - 0
     - ``regs_state_write_row_q[239]``
   * - top-level outputs
     - 928.1
     - 0
     - 928.1
     - 0
     - ``m_egress_tdata[247]``
   * - ``u_ingress``
     - 1,123.4
     - 0
     - 1,123.4
     - 0
     - ``u_egress_skid.u_skid.entry_q[1703]``
   * - ``u_audit``
     - 1,167.1
     - 0
     - 1,167.1
     - 0
     - ``drop_count_q[31]``
   * - ``u_check_eval``
     - 1,586.6
     - 0
     - 1,586.6
     - 0
     - ``u_verdict_wheel.verdict_sequence[22]``
   * - ``u_report_proc``
     - 1,696.3
     - 0
     - 1,696.3
     - 0
     - ``fill_digits_q[31]``
   * - ``u_reset_sync``
     - 2,223.8
     - 0
     - 2,223.8
     - 0
     - ``sync_rst_n``

The 20 worst endpoints of the first view are bits of ``read_select_q`` in the open-order table
banks, all at -15,731.8 ps. The table below names each register, bus or macro row once, by
its worst bit. All 20 paths start at ``u_ingress.ingress_all_cycle_q``, the phase counter behind
``ingress_all_phase_q``.

.. list-table:: Worst 20 registers, all paths, ``make synth``
   :header-rows: 1
   :widths: 12 30 58

   * - Slack (ps)
     - Startpoint
     - Endpoint
   * - -15,731.8
     - ``u_ingress.ingress_all_cycle_q[1]``
     - ``u_order_table.g_bank[0].u_bank.g_macros.g_row_select.read_select_q[0]``
   * - -10,874.1
     - ``u_ingress.ingress_all_cycle_q[0]``
     - ``u_order_table.g_bank[0].u_bank`` macro ``g_row[0].g_column[0]``, ``addr_in[0]``
   * - -4,382.8
     - ``u_ingress.ingress_all_cycle_q[1]``
     - ``u_ref_tables.u_instrument_ram.g_macros.g_row_select.read_select_q[104]``
   * - -4,323.6
     - ``u_ingress.ingress_all_cycle_q[1]``
     - ``u_ref_tables.u_account_ram.g_macros.g_row_select.read_select_q[0]``
   * - -3,481.8
     - ``u_ingress.ingress_all_cycle_q[0]``
     - ``u_exposure.u_position_table.g_bank[0].u_bank`` macro ``g_row[0].g_column[0]``,
       ``addr_in[10]``
   * - -2,590.8
     - ``u_ingress.ingress_all_cycle_q[1]``
     - ``u_ref_tables.u_account_ram`` macro ``g_row[0].g_column[0]``, ``we_in``
   * - -2,590.8
     - ``u_ingress.ingress_all_cycle_q[1]``
     - ``u_ref_tables.u_instrument_ram`` macro ``g_row[0].g_column[0]``, ``we_in``
   * - -1,915.3
     - ``u_ingress.ingress_all_cycle_q[1]``
     - ``u_exposure.u_position_table.g_bank[0].u_bank.g_macros.g_row_select.read_select_q[0]``
   * - -1,707.0
     - ``u_ingress.ingress_all_cycle_q[0]``
     - ``u_exposure.new_notional_q[87]``
   * - -1,038.0
     - ``u_ingress.ingress_all_cycle_q[0]``
     - ``u_order_table.image_a_q[361]``
   * - -1,038.0
     - ``u_ingress.ingress_all_cycle_q[0]``
     - ``u_order_table.image_b_q[361]``
   * - -946.3
     - ``u_ingress.ingress_all_cycle_q[0]``
     - ``u_exposure.position_change_q``
   * - -843.4
     - ``u_ingress.ingress_all_cycle_q[0]``
     - ``u_exposure.old_notional_q[46]``
   * - -786.8
     - ``u_ingress.ingress_all_cycle_q[0]``
     - ``u_exposure.expo_eval_flags_a1[5]``
   * - -753.5
     - ``u_ingress.ingress_all_cycle_q[0]``
     - ``u_exposure.new_quantity_q[24]``
   * - -683.9
     - ``u_ingress.ingress_all_cycle_q[1]``
     - ``u_ref_price.u_price_ram.g_macros.g_row_select.read_select_q[10]``
   * - -229.0
     - ``u_ingress.ingress_all_cycle_q[0]``
     - ``u_exposure.old_quantity_q[26]``
   * - -30.3
     - ``u_ingress.ingress_all_cycle_q[0]``
     - ``u_exposure.executed_q[89]``
   * - -8.2
     - ``u_ingress.ingress_all_cycle_q[0]``
     - ``u_order_table.otable_audit_overfill_a1``
   * - 97.3
     - ``u_ingress.ingress_all_cycle_q[0]``
     - ``u_exposure.fill_quantity_q[4]``

The ten failing registers of the second view are the rows from ``new_notional_q`` down to
``otable_audit_overfill_a1`` above, apart from the ``u_ref_price`` row, with the same slack. The
macro rows and the ``read_select_q`` registers pass there (``u_order_table`` ``read_select_q`` at
+419.4 ps), so they fail on load alone.

Paths to pipeline
-----------------

**Apply sub-slot a0.** Every failing path of the second view runs through the same chain in one
cycle. It starts at the phase counter, decodes the phase, resolves the open-order hit and
forwarding, and then either goes straight into ``u_exposure`` or first through the fill notional
of ``u_report_proc`` (Booth rows, Dadda tree and adder) and back through ``u_order_table.u_apply``.
The arrival times along the worst path (to ``u_exposure.new_notional_q[87]``) are:

.. list-table:: Arrival along the worst a0 path, second view of ``make synth``
   :header-rows: 1
   :widths: 50 25 25

   * - Segment
     - Arrival (ps)
     - Net at the end of the segment
   * - ``u_ingress``, phase counter and its decode
     - 297
     - ``ingress_all_phase_q``
   * - ``u_order_table``, hit and forwarding, then ``u_apply``
     - 1,930
     - ``otable_report_entry_a0``
   * - ``u_report_proc``, fill notional
     - 3,197
     - ``report_otable_effect_a0``
   * - ``u_order_table.u_apply``
     - 3,397
     - ``otable_expo_new_entry_a0``
   * - ``u_exposure``, ``u_new_notional_max`` and the register input
     - 4,041
     - ``new_notional_q``

The required time is 2,334 ps after setup. The order-table part alone takes 1,930 to 2,040 ps to
reach ``u_exposure`` or ``u_report_proc``. The paths that skip ``u_report_proc`` fail as well,
``old_notional_q`` by 843 ps through ``u_old_notional_max`` and ``executed_q`` by 30 ps. So the
report multiply has to leave the a0 cycle, and the hit and forwarding logic cannot share a cycle
with the compares in ``u_exposure``.

**Phase decode.** The phase counter is the startpoint of all ten failing paths of the second view.
Each of its bits leaves ``u_ingress`` through one BUFx2 that drives 43 to 47 loads, at 258 to
297 ps, before any unit decodes it.

**Macro fan-out.** Each address and write-enable net of a table drives every macro of that table:
384 in ``u_order_table`` (1,920 fF), 160 in ``u_exposure.u_position_table`` (800 fF) and 48 in
``u_ref_price`` (240 fF). In ``u_ref_tables`` the address and write-data nets reach about 130
macros each (660 fF), and the write-data nets of the two tables above reach 32 macros each. A
buffer tree fixes the load, but 384 macros of 3,354 um2 cover about 1.3 mm2, so these nets will
also be long. In the worst case (``u_order_table``) the driver's input arrives at 832 ps,
574 ps of it in a chain of ten BUFx2 that ABC built on the phase bit. That leaves room for a
buffer tree but not for much wire.

Units at the test size
----------------------

``make -C syn unit-timing`` finds no failing register-to-register path in the five loop units at
``ERD_SIZE_SMALL``. The unit inputs and outputs are not constrained there, so the a0 path above,
which crosses units, is not seen. The test size also keeps most tables in flops, not macros.

.. list-table:: Unit estimates, ``make -C syn unit-timing``, slow corner
   :header-rows: 1
   :widths: 16 10 8 7 9 25 25

   * - Unit
     - Cells
     - Flops
     - Macros
     - Slack (ps)
     - Start flop
     - End flop
   * - ``erd_exposure``
     - 131,813
     - 23,566
     - 2
     - 641.1
     - ``u_position_table.pushed_set_q[3]``
     - ``expo_eval_flags_a1[2]``
   * -
     -
     -
     -
     - 664.6
     - ``sell_q``
     - ``u_position_table.pending_row_q[177]``
   * -
     -
     -
     -
     - 686.8
     - ``u_account_state.pushed_index_q[1]``
     - ``executed_q[30]``
   * - ``erd_order_table``
     - 90,734
     - 9,967
     - 8
     - 879.0
     - ``report_set_w3_q[0]``
     - ``otable_audit_report_hit_a1``
   * -
     -
     -
     -
     - 897.4
     - ``report_set_w3_q[0]``
     - ``image_b_q[1]``
   * -
     -
     -
     -
     - 942.0
     - ``report_set_w3_q[0]``
     - ``candidate_q[62]``
   * - ``erd_check_eval``
     - 8,077
     - 1,371
     - 0
     - 1,462.5
     - ``u_static_checks.max_notional_w4[1]``
     - ``u_static_checks.static_decide_reject_w4``
   * -
     -
     -
     -
     - 1,736.0
     - ``u_verdict_wheel.slot_stamp_q[38]``
     - ``u_verdict_wheel.verdict_q[103]``
   * -
     -
     -
     -
     - 1,759.2
     - ``u_static_checks.ref_max_age_w2[34]``
     - ``u_static_checks.reference_stale_w3``
   * - ``erd_notional_mul``
     - 37,665
     - 3,035
     - 0
     - 1,242.8
     - ``u_tick_mul.out_valid``
     - ``u_tick_mul.split_merge_rows_q[255]``
   * -
     -
     -
     -
     - 1,254.1
     - ``u_order_mul.merge_add_carry_q[6]``
     - ``u_order_mul.out_product[90]``
   * -
     -
     -
     -
     - 1,258.2
     - ``u_lot_mul.merge_add_carry_q[6]``
     - ``u_lot_mul.out_product[62]``
   * - ``erd_token_buckets``
     - 33,742
     - 4,671
     - 0
     - 175.7
     - ``session_bucket_q[1344]``
     - ``kill_eval_session_rate_a1``
   * -
     -
     -
     -
     - 203.4
     - ``session_bucket_q[1344]``
     - ``level_refilled_a1[10]``
   * -
     -
     -
     -
     - 469.8
     - ``account_match_w3``
     - ``u_refill_mul.split_merge_rows_q[183]``

The token buckets have the least margin. Their logic does not depend on the build size, so the
175.7 ps path exists at full size too. The full gate reports 640.6 ps for ``u_rate_kill``, with a
different ABC mapping.

What was not run
----------------

* No placement, clock tree, routing or wire parasitics. ABC leaves chains of BUFx2 at fanout 10,
  which are slower than the buffer trees placement builds, so some paths look worse than they will
  be.
* No buffered run of the full netlist. OpenROAD's ``repair_design`` inserted no buffers into the
  unplaced netlist, and the flow's floorplan step (not run) removes buffers and resizes cells but
  does not buffer nets.
* No hold check and no fast corner.
* No recovery or removal check on the asynchronous resets.
* ``make pnr`` (the 4,096-entry layout) was not run. The full-size synthesis finished in 21
  minutes, so the smaller build was not needed here.
* Whether every path from the phase counter is functionally possible was not analysed. STA
  reports them as topological paths.
