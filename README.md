# Erdre-PTR

Erdre-PTR is an inline pre-trade risk gate for a market-access gateway ASIC, written in
SystemVerilog. Orders from 32 client sessions are forwarded at once to the exchange encoder and
checked against accounts, instruments, open orders, positions and rate limits. Every order gets its
verdict exactly 32 cycles after its first beat, at one order and one execution report every four
cycles. The target is 425 MHz on ASAP7.

```
                 +--------------------------------------------------------------+
 orders  ------->| erd_ingress  parser, window pacing, stamping, lane records    |---> egress
 reports ------->|      |           16-beat skid, gate cancel merge             |     (orders, gate
 ref feed ------>|      v                                                       |      cancels)
                 | erd_ref_tables  erd_ref_price   (config read, W+1)           |
                 |      v                                                       |
                 | erd_notional_mul  erd_check_eval (static checks, W+2..W+3)   |
                 |      v                                                       |
                 | exposure loop, round W+4, stages L0..L3:                     |
                 |   erd_order_table (open orders, report effects, fill release)|
                 |   erd_exposure (positions, credit, account bucket)           |
                 |   erd_rate_kill (session buckets)                            |
                 |      v                                                       |
                 | erd_check_eval  decide and verdict wheel (+32) --------------|---> verdict
                 | erd_audit       records, FIFO, counters ---------------------|---> audit
 AXI4-Lite ----->| erd_regs        registers, shadow commit, table window       |
 kill pin ------>| erd_rate_kill   kill bits, cancel-all walker                 |
                 +--------------------------------------------------------------+
```

The interface, record formats, reject reasons and register map are specified in
[doc/interface.rst](doc/interface.rst), and the exposure loop is described in
[doc/loop.rst](doc/loop.rst). The register header for software is
[sw/erd_regs.h](sw/erd_regs.h).

## Features

- Two-beat 256-bit order records, one-beat reports and 128-bit reference price beats, each stream
  paced to one start per four-cycle window.
- Verdict at exactly first beat + 32 cycles from a timing wheel, independent of egress and audit
  backpressure.
- 16-beat egress skid buffer. Ingress ready drops only when no whole order fits.
- Static checks: framing, unknown session, account and instrument, kill, gate disabled, quantity,
  maximum quantity and notional, tick and lot by reciprocal multiply with an exact back-check,
  restricted instruments, missing or stale reference price, collar in increments or basis points.
- Exposure loop that applies the order and the report-lane event of a window together in one
  four-stage round, the earlier arrival first, with the later event seeing the earlier one through
  cross-lane selects and every round starting from the decided images of the one before. Open
  orders with live and requested terms, positions, credit with 96-bit notional and the in-loop fill
  release product, session and account token buckets. Four-entry write histories per state table
  give store-to-load forwarding.
- Position values that never wrap: the position checks take a limit past the range of net at the
  range's end, a fill leaves net at 2^47 - 1 or -2^47, and a report leaves open buy and open sell
  at 0 or 2^48 - 1.
- Every table behind one RAM wrapper that registers its request and copies it per block of four
  macros, and every unit decoding its own copy of the window phase.
- Register accesses to state tables in idle report slots, ahead of walker visits, refused when
  none of the 16 windows after the command has an idle slot.
- Kill at global, session and account level from AXI4-Lite or the kill pin, with a cancel-all
  walker that takes one open-order set per idle report slot and sends gate cancels in set order.
  A set with nothing to cancel costs one window, so a walk over an empty full-size table takes
  16,384 windows plus the loop depth. An accepted WRITE of the open-order table while a kill bit
  is set starts another lap, as an exchange reject of a cancel does.
- Staged configuration committed at epoch boundaries, and an audit stream of two-beat records.

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | design, file list rtl/erd_gate.f |
| dv/ | testbench, reference model, bound checkers, unit tests, Murphi models, mutants, formal |
| doc/ | specification, design review, protocol models, test plan, timing, formal notes |
| syn/ | OpenROAD flow configuration and constraints |
| sw/ | register header |

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy and ccache, and for
the targets outside CI the OpenROAD flow scripts, Icarus Verilog 13 and Rumur.

Test command: `make ci`

| Target | What it runs |
| --- | --- |
| make lint | Verilator -Wall and slang on the small, layout and full builds |
| make elab | Yosys elaboration of the small and full builds: no latch, loop, undriven or multiply driven net |
| make test | the register header against the package, the unit testbenches (RAM wrapper, Booth multiplier, open-order table, exposure, reference model self-test) and the top-level test list on fixed seeds, each run with its own cycle bound, spread over the machine's cores, on a build that also records coverage and that make mutants takes from the compiler cache |
| make formal | the SymbiYosys proofs, JOBS at a time on one core each |
| make mutants | every live row of the mutant table (deliberate test bugs, each applied to a copy of the design) against the test its row names, on every seed that test has in the list. A survivor listed in dv/mutants/equivalent.tsv is judged by its eqy proof. ROWS="m07 m11" runs only those rows |
| make coverage | line, branch and cover-point coverage of the top-level runs of make test, against 90% of lines and branches and every cover point of the test plan |
| make model, make model-variants | the Murphi models and their fault variants (outside CI) |
| make synth | the OpenROAD flow's synthesis of the full-size gate and its setup timing (outside CI) |
| make pnr, make pnr TOP=module | the OpenROAD flow's layout at 4,096 entries of the gate or of one layout top, and make pnr-row TOP=module prints its figures (outside CI) |
| make -C syn port-budget UNIT_SIZE=PNR | the port delays of the combinational layout tops, timed inside erd_order_table and erd_exposure, and the input delay of expo_eval_flags_l3 in erd_check_eval, written to syn/budget (outside CI) |
| make gls | the gate-level test of the 4,096-entry netlist from the flow's synthesis, or NETLIST=file: a reset check from X in Icarus and the top-level tests of GLS_TESTS (smoke by default) in Verilator (outside CI). GLS_PARTS=reset or GLS_PARTS=runs runs one part alone |

make ci runs lint, elab, test, formal, coverage and mutants. Lint and elaboration, the unit and
top-level tests and the proofs run side by side on the machine's cores, and then the coverage
report runs beside make mutants. Every Verilator build compiles through one ccache folder,
build/ccache, so make mutants takes its baselines from the objects that make test compiled. The
simulation models compile at -O1, except for the files that hold testbench coroutines, which stay
at -O0 (dv/sim_objects.mk). The top-level runs start with the longest cycle bound first.

A run of .ci/run from a clean clone of commit bda60fe with an empty HOME, on the eight cores of an
otherwise idle machine, took 1,880 s and 224 CPU-minutes, and every target passed. On two cores
(taskset -c 0,1, nproc 2), from a clean clone of commit 0007b71 with an empty HOME, .ci/run passed
every target in 5,584 s (1:33:04) with 10,980 s of CPU (/usr/bin/time), under the 6,000 s that we
allow it there. The other six cores ran two layouts, make synth and test builds throughout, so the
figure is high by an unmeasured amount. The commits after 0007b71 up to the one that added this
figure changed documents and how one test (walker_stall) computes the end of its lap. The
two-core figure has not been measured again since. On commit 6b2d218, with 199 top-level runs,
.ci/run from a clean clone with an empty HOME passed every target in 1,356 s on eight cores shared
with a unit layout.

make mutants is kept short because each row builds on one compile job with ccache (installed by
.ci/run) serving what a one-line fault leaves unchanged, the testbench coroutines compile without
C++ optimization, the top-level and open-order testbenches are verilated without the passes that
would change the model's shared class header (for make test too, so that its builds fill the
cache), a row stops at the first seed that kills it, and a row listed in dv/mutants/equivalent.tsv
is proved before it is built, so that it is built and run only when its proof does not pass. A
top-level run that hangs is stopped by the testbench watchdog at the cycle bound that
dv/tests/test_list gives it. A proof is limited to 600 s on one core.

make pnr lays out the whole gate with every table cut to 4,096 entries. At that size the gate still
has 602,631 cells, far more than routes on a 24 GB machine, so its units are also laid out one at a
time from the same config.mk and constraint.sdc, and erd_exposure and erd_order_table by their
sub-modules. A combinational sub-module takes its maximum port delays from the flops around it in
its unit (syn/budget). The path from expo_eval_flags_l3 of erd_exposure to the flops of
erd_check_eval is split at one point, which both budgets use. Every other port between layout tops
at the level of the gate has a flop on one side, so its default 706 ps holds in both layouts. The
layout tops, their sizes, the port budgets and the paths between tops are described in
[doc/timing.rst](doc/timing.rst).

## Measured results

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Verdict latency | exactly 32 cycles after the first beat | 32 for every order of every passing test, checked by the scoreboard | make test |
| Throughput | one order and one report every 4 cycles without backpressure | 4,000 orders and 4,000 reports in 3,999 windows, 0 stall cycles on either input | make test (full_rate) |
| Egress backpressure | 16 beats taken before ingress ready drops | 16 beats (eight orders) taken with egress stalled, verdicts unmoved | make test (skid_backpressure) |
| Kill | every order 4 or more cycles after a kill rejected | kill test passes for AXI4-Lite and pin at every level | make test (kill) |
| Walk | a set with nothing to cancel costs one idle report window; STATUS.walking down by ts + 4V + 20 with no traffic | 16 empty sets at the test size: STATUS.walking read 0 between 77 and 85 cycles after the kill, against a bound of 84 (a STATUS read takes about five cycles); 34 visits with 10 gate cancels: down between 149 and 154 cycles, bound 156 | make test (walk_rate) |
| Clock | 425 MHz (2,353 ps) at the slow corner | met after synthesis at full size: worst slack +314.5 ps over 144,315 endpoints, in u_order_table, u_exposure +505.1 ps (commit 134ee16) | make synth |
| Full-size size | below the first synthesis (534,615 cells, 58,221 flops) | 688,562 cells in the synthesis statistics, not met (commit 134ee16) | make synth |
| Protocol models | no error | order protocol 124,224 states, table pipeline 365,818 and 98,226 states in two runs, no error; every fault variant fails as expected | make model, make model-variants |
| Formal | proofs close | 10 of 10 pass in the .ci/run rehearsal of commit 6b2d218: the FIFO, the AXI4-Lite slave and the state-table access bound unbounded, the history, wheel, skid and the walker's walk-end bound by k-induction, and key ownership of both hashed tables bounded at 19 cycles from reset (doc/formal.rst) | make formal |
| Mutants | every live mutant killed or shown equivalent | 32 live rows, 17 control and 15 data. In the .ci/run rehearsal of commit 6b2d218 they gave 26 killed and 6 proved equivalent by eqy (m34, m39, m42, m53, m54, m55), with none waived or surviving. m38 is now killed by a bound assertion of the reference tables | make mutants |
| Coverage | 90% of lines and branches, every cover point | lines 2,771 of 2,772 (100.0%), branches 1,333 of 1,346 (99.0%), 115 of 115 cover points hit, over the 199 passing runs of the .ci/run rehearsal of commit 6b2d218 | make coverage |
| Unit layouts | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners (WC and BC) | Met at both corners, with 0 DRC and 0 unrouted nets, by thirteen of the 21 tops: erd_order_apply (setup +127.1 ps at WC and +244.7 ps at BC, hold +105.6 ps at WC and +72.4 ps at BC, commit 9e5269a), erd_bucket_update (+1,064.8, +1,491.9, +107.7, +73.5 ps), erd_exposure_figures (+477.0, +1,110.3, +143.5, +91.1 ps), erd_audit (+206.7, +943.8, +27.3, +18.3 ps), erd_report_proc (+148.6, +878.2, +37.3, +25.6 ps), erd_order_resolve (+421.4, +1,035.9, +113.5, +76.4 ps), erd_order_reduce (+16.8, +627.7, +108.9, +75.5 ps) and erd_credit_check (+87.6, +1,097.8, +233.0, +130.0 ps) on commit c77b056, and erd_regs (+555.2, +775.5, +2.5, +7.3 ps), erd_order_images (+118.8, +416.8, +112.1, +75.9 ps), erd_check_eval (+607.7, +919.6, +11.4, +20.3 ps, on the split input delay of expo_eval_flags_l3), erd_exposure_update (+504.3, +822.0, +82.7, +61.6 ps) and erd_position_check (+255.9, +1,227.4, +242.5, +135.1 ps) on commit 38d8415. The RTL and budgets of these tops on those commits are those of main. Not known for erd_notional_mul, which routed cleanly earlier with no negative setup at WC or hold at BC, but whose setup at BC and hold at WC were not read (doc/timing.rst). Not met by erd_position_table (stopped in detailed routing at 22.9 GB), erd_account_state (stopped by the kernel in detailed routing at 24.3 GB) and erd_ref_price (stopped earlier), and erd_ingress, erd_ref_tables, erd_rate_kill and erd_fwd_history have not been laid out | make pnr TOP=module, make pnr-row |
| Gate-level netlist | passes one top-level test, and leaves reset from X with every control output known | On the 603,423-cell netlist of commit 91db935: reset from X passed in Icarus, with every control output known in all 4,366 cycles and all 1,023 STATUS reads during init known. smoke seed 1 passed at cycle 5,214, and static_checks, reports, exposure, buckets, skid_backpressure, kill, commit, full_rate, walk_rate, kill_during_init and reset_traffic passed on seed 1. random_mix had not finished | make gls |

Timing, the layouts and the gate-level test are described in
[doc/timing.rst](doc/timing.rst).

## Known issues

- The gate is larger than its first synthesis: 688,562 cells (commit 134ee16) against 534,615
  (make synth). Most of the growth is the replicated request stage of the RAM wrapper (about
  17,000 flops, 8,224 of them in the instrument table, whose 128 single-column macros need 32
  copies of every write-data bit), the loop's two-lane histories and the images it keeps for both
  outcomes of an order. Two passes at the area were made (the wrapper copies and the units outside
  the loop). Not yet applied: the open-order table still captures the order lane's whole set at
  W+2, where its way bits and matched row would do. The walker's gate cancel queue grew from four
  to eight entries.
- erd_ingress still passes whole lane records from stage to stage (w1 to w5), although each later
  stage is read for only some fields by its consumers.
- make synth times setup at the slow corner only, before placement. Hold, the fast corner and
  wire delays are timed only in the unit layouts.
- The whole gate at 4,096 entries (602,631 cells in the run of commit d1965cf) cannot be laid out
  on a 24 GB machine. Its best run passed floorplan, macro placement, the power grid, the first
  global placement and pin placement, and was stopped in the main global placement (make pnr,
  doc/timing.rst).
- Unit layouts are not finished. Of the 21 layout tops, thirteen meet the layout target at both
  corners (make pnr TOP=module, make pnr-row, doc/timing.rst). Hold slack is thin in erd_regs
  (+2.5 ps at WC, +7.3 ps at BC) and erd_check_eval (+11.4 ps at WC). erd_notional_mul was laid
  out to the end before make pnr-row read both corners, and its setup at BC and hold at WC are not
  known. WC can be the worse hold corner: on the port paths of erd_ref_price, with the port delays
  of commit 214feef and before hold repair, hold was -373.4 ps at WC against -286.0 ps at BC. Hold
  at BC was +15.8 ps in erd_notional_mul. erd_position_table grew to 63,851 cells after global
  routing and was stopped in detailed routing at 22.9 GB. erd_account_state grew to 60,081 cells
  after global routing, and its detailed routing, alone on the machine once a two-core .ci/run
  beside it had lost its build and been stopped, reached 24.3 GB and was stopped by the kernel
  (first attempt). Runs of erd_ref_price were stopped in detailed routing at
  about 11 GB. Four tops have not been laid out: erd_ingress, erd_ref_tables, erd_rate_kill and
  erd_fwd_history. Detailed routing of erd_audit reached 14.9 GB, erd_regs 15.4 GB and
  erd_notional_mul 20.6 GB, so such a run must have the machine to itself. The logic of erd_exposure
  and erd_order_table outside their sub-modules, and the RAM banks and slot mux of erd_table_banks,
  are in no layout top yet.
- The port budgets have three limits (doc/timing.rst). They come from the quick synthesis of each
  unit with the combinational tops kept as modules, not from the flow's netlist. The unit inputs are launched at the slowest clock-to-output
  delay among the unit's own flops, which does not see the load that the driving flop has in other
  units. Four paths between a combinational top and a top with flops (two in each of erd_exposure
  and erd_order_table) are budgeted on the combinational side only, and the layout of the other top
  keeps the default 706 ps there (doc/timing.rst).
- expo_eval_flags_l3 is split between erd_exposure and erd_check_eval at 1,325.1 ps, the
  middle of the slack of its path (make -C syn port-budget-erd_exposure UNIT_SIZE=PNR, commit
  a518104), and the erd_check_eval layout reads that input delay from syn/budget/erd_check_eval.sdc.
  The split also tightens the output delays of order_found and order_position_room of
  erd_exposure_update from about 300 ps to about 1,085 ps. The layouts of erd_check_eval and
  erd_exposure_update on commit 38d8415 were made with these delays and meet at both corners.
- The scoreboard tests of make gls run the netlist in Verilator with flop models of our own
  (dv/gls/cells), because Verilator's lowering of the library's flop tables lets a flop take the
  value another flop stored in the same edge. With the library's tables, smoke failed on the
  netlist of commit 214feef. The flop models are two-state and leave X handling to the reset
  check, which keeps the library in Icarus.
- The watchdog bound of a make gls run is its row in dv/tests/test_list plus the cycles that the
  4,096-entry tables add to the inits, walks and read-backs that dv/gls/test_scale lists for the
  test. Every test that waits for an init, a walk or a sweep of a whole table is listed. Of these,
  walk_rate, kill_during_init and reset_traffic passed with their bounds on the RTL of commit
  91db935 at that size, and walk_rate also on its netlist. The counts of the other tests were read
  from the tests (dv/gls/gls.mk says how laps under load, sets with several entries and sweeps of
  the open-order table are counted) and have not been run at that size, on the RTL or on a netlist.
  The read-backs are counted from the register timing and the interface bound for a state-table
  command rather than measured.
- Some tests give a walk a fixed number of cycles rather than waiting for STATUS.walking to fall.
  At 4,096 entries a walk takes 1,024 windows or more, so such a test can fail there whatever its
  watchdog bound. state_read_traffic also requires 2 x OPEN_SETS rows in use, and its traffic
  (48 order ids in each of 4 sessions, 6 accounts and 6 instruments) cannot fill 2,048 at that
  size. This comes from reading the tests and has not been run.
- On two cores .ci/run left only 416 s of the 6,000 s that we allow it (5,584 s for commit
  0007b71 above, measured beside other work on the other cores), and it has not been measured
  again since the list grew from 189 to 199 runs. A two-core run of commit 6552937 beside a unit
  layout lost its build to the kernel when the layout's detailed routing took the memory, and was
  stopped. Commit 4f9015b, before the
  simulation models moved to -O1 and the runs to longest first, took 7,105 s and 13,688 s of CPU on
  the same setup: the top-level build took about 21 minutes, the list of runs about 55 minutes and
  make mutants 2,746 s with two rows at a time. For commit 0007b71 the first phase (lint,
  elaboration, header, unit tests, formal, and the top-level build and 189 runs) took 54 minutes
  and make mutants 2,389 s (4,212 s of CPU in the rows). The largest costs are the
  top-level testbench build (about 1,000 s of CPU with an empty cache), the list of runs, and one
  Verilator conversion and link of the whole testbench per top-level mutant row. The
  open-order unit testbench is verilated without the life, DFG and localize passes
  (dv/unit/order_table.f), because rows m37, m49 and m50 changed its class header and recompiled it
  whole. That took make mutants ROWS="m37 m49 m50" from 724 to 182 s of CPU. A top-level row
  spends most of its time in its build, so naming a shorter test in its row saves only
  seconds (make mutants on commit 4662021, doc/test_plan.rst).
- Rows m44 and m46 (booth) and m45 (exposure) also change their testbench's class header, so each
  recompiles its testbench. The same passes turned off would cost more run time than they save
  (booth run 171 s instead of 47 s, exposure run 81 s instead of 59 s), so those testbenches keep
  them.
- The top-level model compiles at -O1 except for its 66 files of testbench coroutines, because the
  largest of them (the tests, 35 MB) took more than 723 s of CPU at -O1 without finishing, against
  172 s at -O0. We measured the build command of make top-test and three of its runs on commit
  df7c3c1 (all at -O0) and on commit ac3e382, with JOBS=2 and an empty private ccache for each
  build. The six cores were shared with other builds throughout (load 11 to 18), so every figure is
  high, and the same Verilator conversion took 103 s of CPU in one rebuild and 136 s in the other.
  The three runs left byte-identical coverage data on both builds.

  | Measured (CPU s) | df7c3c1 | ac3e382 |
  | --- | --- | --- |
  | Top-level build, empty cache | 1,548 (1,587 s wall) | 1,591 (1,642 s wall) |
  | Top-level rebuild with the fault of m29, one job, load 16 | 167 | 294 |
  | smoke 1, full_rate 1, random_mix 1 | 5.4, 75.7, 118.2 | 3.1, 44.0, 68.5 |
  | exposure unit testbench, build and run, one job | 152, 98 | 153, 52 |
  | booth unit testbench, build and run, one job | 88, 77 | 135, 6 |

  A one-line fault shifts the split of the combinational functions that follow it, so the rebuild of
  m29 recompiled 9 of the 197 objects, among them the three largest model files. Alone and at a load
  of 16, that rebuild took 127 s more CPU at -O1. In make mutants ROWS="m29 m33", run later at a
  load of about 10 on the cache of each commit's build, row m29 took 130 s of CPU on df7c3c1 and
  131 s on ac3e382, build and run together. The runs take about 42% less CPU. On the tree of commit
  ac3e382 (with OPT_SLOW still -O0 -g0, which gives the same objects), make top-test with a full
  cache passed 185 of 185 runs in 4,437 s (3,935 s of CPU), so at -O0 the same list would have taken
  about 2,700 s more CPU on this machine. make coverage-report on those runs gave the same totals as
  before (2,645 of 2,646 lines, 1,298 of 1,311 branches, 115 of 115 cover points), and make
  unit-test passed all five testbenches.
- About 65% of the CPU of full_rate 1 at -O1 goes to committing the testbench's non-blocking
  assignments (perf record on the build above). Verilator inlines u_axil.write and u_axil.read at
  each of about 2,000 call sites, and every inlined non-blocking assignment gets a flag of its own,
  69,485 of them for the AXI4-Lite driver signals, which the model tests each time its NBA region
  runs. These flags and the variables of the inlined tasks also make up most of the 24 MB class
  header, which every object reads through a 312 MB precompiled header. Verilator will not keep the
  tasks out of line (no_inline_task or -fno-inline-funcs fail with IMPURE) because they use
  variables of erd_axil_master. A driver whose tasks hand each transfer to one process of its own
  would remove most of both costs, but it changes the testbench's timing code and has not been
  tried.
- Building the gate apart from the testbench, as a Verilator hierarchical block, was tried once and
  not kept. The checkers bound into erd_gate must then sit inside a wrapper module, because the
  testbench's own pass binds them to the block's empty stub. In the trial build the testbench pass
  took 92 s of CPU and the block 25 s, and a mutant row would still run both. The generated makefile
  verilated the block twice at once with -j 2, and the runs at -O0 took 7 to 15% more CPU (full_rate
  87.0 s, random_mix 126.8 s). Every run also crashed at exit while writing coverage, because the
  block's final code deletes its model, and the coverage counters with it, before the main program
  writes the file.
- The reference model decides whether an entry written back with both cancel flags clear while a
  kill bit is set gets a second gate cancel from the visit slot of its next gate cancel, which the
  audit record's timestamp places before or after the WRITE's report slot. When that record was
  dropped, or when a cancel reject or a close changes the entry's cancels first, the second cancel
  is allowed without being required. After a clear, the cancel that a visit before the clear must
  send is required only for a walk started from idle by a kill, with no later kill or rearm, at
  most one entry to mark per set, egress ready and no report, order or table command since the
  kill, where the visit windows are known (walk_clear_visits). Otherwise it is not required,
  because a visit that marks nothing shows at no port (walk_write_passed checks that count). A
  return through set 0 that needs a WRITE's lap is checked against the WRITE's slot once the gate
  cancel's audit record gives its visit, and only against the WRITE's acceptance when that record
  is dropped. A state-table command that the next command follows within four cycles is placed
  when that command is accepted and judged against the response bound, like any other, once the
  windows begun before its response have ended.
- Once the audit sink has held a beat, the scoreboard matches audit records by search and accepts a
  gap flag with no record missing, so random traffic under audit backpressure is checked for the
  order and content of the records and the AUDIT_DROPS total, but not for whether each drop found
  the FIFO without room for both beats. Only audit_fifo_depth checks that, record by record, with
  the sink stalled from an empty FIFO and opened one beat at a time.
- The key ownership proofs of the open-order and position tables (make formal) are bounded at 19
  cycles from reset, with small key and value ranges and register WRITEs of invalid rows only. The
  concurrent checker of the same property runs in every top-level test. The walk-end bound is
  proved on the walker alone, with the open-order table's visit results assumed, for walks that no
  new kill, cancel reject or open-order WRITE extends and whose gate cancels leave at once.
  erd_kill_walker_formal_chk checks the same bound in the top-level tests.
- The reference model applies a WRITE of a configuration table in its accept cycle tw, so it
  expects the new row for a report whose configuration read falls between tw and tb. The
  specification allows the old or the new row there, and the design gives the old one, because it
  writes the row in a phase-2 cycle at tw + 3 or later. No test of the list sends such a report. A
  probe test outside the list, with fills around such a WRITE, failed on the model's expectation.
- The reference model checks a register read that meets a write by the register timing of
  doc/interface.rst. A directly written register or a kill bit reads new from one cycle after the
  write, TABLE_DATA and TABLE_STATUS (busy included) follow the write response of the table command
  before the read, and EPOCH, STATUS.open bank and STATUS.draining change from a read taken one
  cycle before the commit boundary. A few bits are still not checked. STATUS.draining is open while
  the model cannot tell whether a drain has ended, which includes the first eight cycles from the
  boundary of a COMMIT of an empty bank, where the specification requires 0. TABLE_STATUS.error is
  open after a refused COMMIT until the next table command, where the specification requires the
  value before the COMMIT. KILL_GLOBAL is open
  in a read taken up to four cycles after the kill pin is first sampled high, STATUS before init is
  done, and STATUS.walking once a kill has been set (the scoreboard judges that bit itself). A
  counter read during traffic is checked only for never going back and for not passing the orders
  and reports taken.
- A walker visit takes only an idle report slot, so a report in every window stops a walk. It makes
  no new gate cancel and does not end for as long as the reports last, and its bound counts from the
  last window that held a report (doc/interface.rst, Kill). walk_report_starved checks this, and
  session_interleave holds its reports back during its kill for that reason.
- No test takes a counter, a sequence number or EPOCH to its 32-bit wrap, because that needs
  2^32 events and no register loads them. The audit record's 8-bit epoch field is not taken past
  255 commits either. Their wraps are therefore untested.
- The hang probes (walk_sinks_stalled, reset_stalled_walk, walk_matched_egress) hold both sinks
  for a few hundred cycles only, and walk_matched_egress keeps egress at exactly half rate for
  608 cycles after its kill. Longer stalls, and a kill during a stall that never ends, are not
  run.
