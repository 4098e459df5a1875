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
- Every table behind one RAM wrapper that registers its request and copies it per block of four
  macros, and every unit decoding its own copy of the window phase.
- Register accesses to state tables in idle report slots, refused after 16 busy windows.
- Kill at global, session and account level from AXI4-Lite or the kill pin, with a cancel-all
  walker that sends gate cancels in idle report slots.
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

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, and for the targets
outside CI the OpenROAD flow scripts and Rumur.

Test command: `make ci`

| Target | What it runs |
| --- | --- |
| make lint | Verilator -Wall and slang on the small, layout and full builds |
| make elab | Yosys elaboration of the small and full builds: no latch, loop, undriven or multiply driven net |
| make test | the register header against the package, the unit testbenches (RAM wrapper, Booth multiplier, open-order table, exposure, reference model self-test) and the top-level test list on fixed seeds, spread over the machine's cores |
| make formal | the SymbiYosys proofs |
| make mutants | every live row of the mutant table (deliberate test bugs, each applied to a copy of the design) against the test its row names, on every seed that test has in the list. A survivor listed in dv/mutants/equivalent.tsv is judged by its eqy proof |
| make coverage | line, branch and cover-point coverage of the top-level tests (outside CI) |
| make model, make model-variants | the Murphi models and their fault variants (outside CI) |
| make synth, make pnr | the OpenROAD flow (outside CI) |

make ci runs lint, elab, test, formal and mutants. A rehearsal of .ci/run from a clean clone with
an empty HOME took 746 s on 8 cores before mutants were added to it.

make mutants has to fit in the rest of CI's half hour, which leaves it about 900 s on 8 cores. We
keep it there as follows:
- Each row builds on one compile job, and ccache (installed by .ci/run) shares the objects that a
  one-line fault leaves unchanged. The unmutated builds run first and fill the cache.
- The unit testbenches compile without C++ optimization and without Verilator's gate pass, in make
  test as well.
- The top-level baseline and rows are verilated without Verilator's life, gate, DFG and localize
  passes. This saves most of the verilation time and keeps a one-line fault from changing the
  model's class header, which every object includes.
- The pool starts the longest jobs first: rows with a proof, then top-level rows, then unit rows.
- A row stops at the first seed that kills it, and a proof is limited to 300 s on one core.

## Measured results

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Verdict latency | exactly 32 cycles after the first beat | 32 for every order of every passing test, checked by the scoreboard | make test |
| Throughput | one order and one report every 4 cycles without backpressure | 4,000 orders and 4,000 reports in 3,999 windows, 0 stall cycles on either input | make test (full_rate) |
| Egress backpressure | 16 beats taken before ingress ready drops | 16 beats (eight orders) taken with egress stalled, verdicts unmoved | make test (skid_backpressure) |
| Kill | every order 4 or more cycles after a kill rejected | kill test passes for AXI4-Lite and pin at every level | make test (kill) |
| Clock | 425 MHz (2,353 ps) at the slow corner | worst slack +307.5 ps after synthesis at full size, no failing endpoint | make synth |
| Full-size size | below the first synthesis (534,615 cells, 58,221 flops) | 659,325 cells, 76,404 flops and 739 macros, not met | make synth |
| Protocol models | no error | order protocol 124,224 states, table pipeline 365,818 and 98,226 states in two runs, no error; every fault variant fails as expected | make model, make model-variants |
| Formal | proofs close | 5 of 5 pass: the FIFO unbounded, the history at the design's depth of four and the wheel and skid by k-induction (doc/formal.rst) | make formal |
| Mutants | every live mutant killed or shown equivalent | 24 killed, 0 equivalent, 2 waived, 4 survived, 0 not run, in 744 s at JOBS=4 on a shared machine (2,903 s of CPU); not met | make mutants |
| Coverage | 90% of lines and branches, every cover point | not measured on this design | make coverage |

make pnr and the gate-level netlist test have not been run. Timing details are in
[doc/timing.rst](doc/timing.rst).

## Known issues

- The gate is larger than its first synthesis: 659,325 cells and 76,404 flops against 534,615 and
  58,221 (make synth). Most of the growth is the replicated request stage of the RAM wrapper (about
  17,000 flops, 8,224 of them in the instrument table, whose 128 single-column macros need 32
  copies of every write-data bit), the loop's two-lane histories and the images it keeps for both
  outcomes of an order. Two passes at the area were made (the wrapper copies and the units outside
  the loop). Not yet applied: the open-order table still captures the order lane's whole set at
  W+2, where its way bits and matched row would do.
- erd_ingress still passes whole lane records from stage to stage (w1 to w5), although each later
  stage is read for only some fields by its consumers.
- make pnr and the gate-level netlist test were not run, and make synth times setup at the slow
  corner only, before placement.
- make coverage was not run on this design. The last measurement, on the previous loop, left 9 of
  103 cover points unhit, and cover points for the access bound and the walker order were not added.
- A full-size walk takes at least about 0.8 ms, because the walker keeps one visit in flight so
  that its gate cancels leave in set order.
- During a walk, visits take idle report slots before state-table accesses, so under report load an
  access can be refused after 16 windows. No test covers that case.
- No top-level test catches a staged instrument row being read before it drains; the account path
  is covered by the commit test.
- The testbench's general check of STATUS.walking fires only while more than nine gate cancels are
  due, the most that the skid buffer and the egress port can hold.
- make mutants fails on four survivors that are neither waived nor proved equivalent. On the final
  design the table holds 30 live rows (19 rows whose lines the loop rebuild removed were retired,
  m33 to m51 were drawn). m34 and m38 are waived with an argument from the code, not a proof. m39
  and m42 are argued equivalent, but dv/mutants/equivalent.tsv does not list them yet, so no proof
  is run for them. m33 (notional_floored default set) and m41 (first_way default set) survive their
  unit testbench and also the 62 loop-related top-level runs.
- make ci with mutants has not been rehearsed from a clean clone. The last full mutant run took
  744 s at JOBS=4 on a machine shared with other builds, from an empty compiler cache. Its 2,903 s
  of CPU would take about 1,500 s on a host with two cores, over CI's half hour.
- A walker visit can find its second markable way missing when the set was visited in the round
  before and a client cancel of the same round takes the first choice. The visit then marks
  nothing, and the entry is marked on the lap that follows that cancel (doc/loop.rst).
- A register write of an account state row in the same round as an order is not used for that
  order's bucket time. Such an order is always rejected (the gate is disabled for register
  writes), but its bucket is still written.
