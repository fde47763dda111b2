# Harborage-HBMC

Harborage-HBMC is a pooled-memory controller for an HBM-backed memory expander. It serves up to four
512-bit AXI4 host ports across two HBM3-class stacks of 32 pseudo-channels each, with per-bank
refresh that hides behind traffic and thermal-aware stack interleaving that rebalances live. One
clock, 400 MHz, ASAP7.

```
 AXI4 port x N --> ingress --> map pipelines --> stack router --> PC scheduler + refresh --> HBM row/col cmd
      ^           (isolation,   (region, table,   (credits,        (x PCs per stack)              |
      |            tracker,      hold, hash)       write pool)                                    v
      +--- R/B <-- reorder RAM <-- drain <-- data lanes (write pool, return FIFO) <----> HBM wdata/rdata
                   rebalancer + migration engine: one more requester on the routers
                   registers (APB): configuration, tables, errors, counters
```

## Features

- Two builds from one RTL: large (4 ports, 2 stacks of 32 PCs, 16-entry PC queues) and small
  (2 ports, 1 stack of 16 PCs, 8-entry queues).
- AXI4 slave ports with INCR, WRAP and FIXED bursts of every size, W ahead of AW, 128 outstanding
  read lines per port, per-ID reordering, B in AW order.
- Per-host extent tables of 256 MB granules and a global owner table. Every line is checked again
  as it leaves the ingress, so no host reaches another host's extent, even while software moves a
  granule. EXTENT and OWNER writes complete only once every line checked against the old value is
  in its PC queue, and so does a REGION_CFG write that disables a region, so the region can be
  rewritten at once. Illegal bursts and revoked lines get DECERR.
- A stack router per stack with credit-based admission and a two-entry window per requester
  channel, so a request to another PC passes a head whose PC queue or write pool is full, while
  each channel's requests to one PC keep their order.
- Eight regions with 64-entry weighted interleave tables, an XOR PC and bank hash, and live migration
  between tables with per-line holds, an epoch fence and a rate cap.
- Per-PC scheduler with an age matrix, row-hit-first two-stage selection from the open row of every
  bank, a per-bank precharge rule that never closes a row a queued request needs, an age cap that
  serves the oldest request first, shared bank and bank-group timing checks, read/write batching
  clock-gated queue payload and an optional idle row close (SCHED_CTRL bit 31, off at reset) that
  precharges open banks no queued request needs.
- Per-bank refresh round-robin over idle banks, with postpone and pull-in credits, paced REFpb with a
  different phase in each PC, doubled rate above the hot threshold, and forced all-bank refresh when
  a bank reaches its postponement limit. After a
  block reset the PCs wait out the DRAM's recovery time and precharge every bank.
- Temperature codes are taken only when two successive synchronized samples agree.
- 32-bit APB registers, error log, counters and an interrupt. The C header is
  `sw/include/hbc_regs.h`.

The interface is specified in `doc/interface.rst`, the design in `doc/architecture.rst`, the
review findings and their tests in `doc/design_review.rst`, the tests and cover points in
`doc/test_plan.rst`, the proofs in `doc/formal.rst`, the planted faults in `doc/mutants.rst`,
the layout flow in `doc/layout.rst` and the known issues in `doc/known_issues.rst`.

## Layout

| folder | contents |
|---|---|
| rtl/ | SystemVerilog, file lists `hbc_large.f`, `hbc_small.f`, checkers `hbc_chk.f`, lint waivers `hbc_lint.vlt` |
| rtl/chk/ | bound checker modules with the concurrent assertions and cover points |
| dv/ | C++ Verilator benches, transaction-level model, HBM command model, test lists in `dv/tests/cases/` |
| doc/ | specification in reStructuredText |
| formal/ | SymbiYosys harnesses and task files |
| mutants/ | mutant table and runner |
| syn/ | elaboration, synthesis, layout and gate-level scripts |
| model/ | Murphi models of the migration protocol |
| sw/include/ | C register header |

## How to run

The test command is `make test`. CI runs `bash .ci/run`, which installs make, g++, python3, perl
and ccache, fails if Verilator, slang, Yosys, SymbiYosys or their solvers are missing, and runs
`make lint elab test coverage formal mutants`. The synthesis, layout and gate-level targets also need
`FLOW_HOME` to point at the OpenROAD flow scripts with the ASAP7 platform.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/hbc_lint.vlt` |
| `make test` | every unit and top-level bench with assertions on and coverage collected, closing with `N passed, N failed` |
| `make elab` | Yosys reads each build and fails on a latch, loop, undriven or multiply driven net |
| `make coverage` | merges the coverage of the last `make test`, fails under 90% of line or branch points of `rtl/` or on a cover point never hit; exclusions go in `dv/coverage_waivers.txt` |
| `make formal` | SymbiYosys proofs of the read tracker, isolation, PC scheduler and migration |
| `make mutants` | 34 deliberate one-line RTL faults (30 drawn, 4 put back from an earlier draw), each applied to a copy of `rtl/` and run against one named test or proved equivalent |
| `make synth-pc` | one PC scheduler with its refresh slice, large build, synthesized for ASAP7 and timed at 400 MHz |
| `make synth` | the full large build synthesized for ASAP7 and timed at 400 MHz, each unit alone |
| `make sta-top` | the top level of the large build timed over timing models of its synthesized units at both corners, before placement |
| `make pnr-eco UNIT=<unit> ECO_NETS="<nets>"` | reroutes the named nets of a finished layout, runs the steps after routing again and writes its record |
| `make pnr UNIT=<unit>` | one unit through the OpenROAD flow on ASAP7 at 400 MHz, WC and BC corners; `make pnr-all` runs every layout of `syn/pnr/units.txt` with its settings, and `make pnr-report` gives a row for each of them from the records in `syn/pnr/records`, failing on any that is missing, stale or misses a check |
| `make gate` | synthesizes the small build, checks its cell models against the platform's, checks from X in Icarus that it leaves reset with every control output known, then runs one top-level test on the netlist in Verilator |
| `make model` | the Murphi models of the migration protocol (installs `rumur`) |

## Measured results

All figures are for the large build unless noted. Synthesis figures are from Yosys with the ASAP7
slow-corner (SS) libraries and OpenSTA at 2.5 ns, before placement, so wires carry no RC. The RAM
wrappers (4 reorder RAMs of 128 x 512, 4 burst address RAMs of 128 x 34, the write pools of
16 x 576 and the migration engine's copy buffer of 4 x 512) are black boxes in synthesis and are not
counted.

| figure | target | measured | make target |
|---|---|---|---|
| R beats per cycle per port, random 64 B, 2:1, all ports, hot refresh, 10,000 cycles after 2,500 of warm-up | 0.9 or more | 0.930 to 0.939 with open page; small build 0.735 and 0.741 with idle row close (missed, listed) | `make test` (perf_full, both builds) |
| W beats per cycle per port, same run | 0.45 or more | 0.465 to 0.469, with 1.72 WRs per write batch on average (1.53 to 1.91 per PC); small build 0.367 and 0.370 (missed, listed), with 1.84 WRs per write batch (1.70 to 2.00 per PC) | `make test` (perf_full, both builds) |
| p99 read latency, hot refresh against refresh off, same workload and seed | no more than 15% above | 237 against 247 cycles (-4.0%); small build 148 against 142 (+4.2%, +1.4% with the earlier R pick), both runs with idle row close | `make test` (perf_full, both builds) |
| p99 read latency at half load, hot against off, open page | no more than 15% above | 100 against 79 cycles (+26.6%), missed, listed; small build 112 against 100 (+12.0%) | `make test` (perf_half_p99, both builds) |
| p99 read latency at 0.4 and 0.7 load, hot against off, open page | no more than 15% above | 98 against 73 cycles (+34.2%) at 0.4 load and 106 against 91 (+16.5%, +15.6% as listed with the earlier R pick) at 0.7 load, both missed, listed; small build 104 against 88 (+18.2%, missed, listed, and worse than +17.0% with the earlier R pick) and 149 against 141 (+5.7%) | `make test` (refresh_spread_p99, both builds) |
| copy rate of one migration at the reset rate cap, open page | 10% of one port or less | 0.0867 lines per cycle idle, 0.0401 under full host load; small build, four buckets within its one stack, 0.0847 idle and 0.0277 under load | `make test` (top_mig_rate_cap, top_mig_small_rate_cap) |
| host bandwidth lost while that migration runs | 10% of one port or less | R 0.009 and W 0.004 beats per cycle summed over the four ports (0.2% each); small build R 0.068 (5.8%) and W 0.052 (5.5%) summed over its two ports | `make test` (top_mig_rate_cap, top_mig_small_rate_cap) |
| PC scheduler with refresh slice, cells | under 6,000 | 10,631 with idle row close built in (missed, listed), against 10,583 before the refresh timers counted up, when the build without idle close was 10,363 | `make synth-pc` |
| PC scheduler with refresh slice, worst setup slack at 400 MHz | 0 or more | +693.6 ps | `make synth-pc` |
| line and branch coverage of `rtl/` | 90% or more | 572 of 574 line points (99.7%), 766 of 768 branch points (99.7%) | `make coverage` |
| cover points hit, none counted in reset | every one | 69 of 69 in the test plan, from the data of the CI run below | `make coverage` |
| formal tasks | every one proved | 15 of 15 pass, bounded except the ready task (scheduler timing, recovery and refresh at 36, queue order at 16, internal invariants at 18, the oldest request's service bound at 74 with every spacing 1, isolation at 16, read tracker at 12 and 13, migration at 12 after a simulated start with any host traffic and at 22 with one host request), every cover reached; 438 s on 2 cores in the CI run below | `make formal` |
| mutants killed, equivalent or waived (at most 2 waived) | every row | 34 of 34: 30 killed, 3 proved equivalent, 1 waived; of the 30 drawn rows 29 killed and 1 waived; 2,105 s on 2 cores in the CI run below | `make mutants` |
| refresh tick generator, laid out | routed, no DRC, no negative slack | 877 cells, 104 um², setup +736 ps WC and +1,155 ps BC, hold +7 ps WC and +18 ps BC, 0 DRC, 0 unrouted (recorded, current constraints) | `make pnr UNIT=refresh_tick`, `make pnr-report` |
| ingress read path, 128-entry tracker, laid out | as above | 51,641 cells and 9 macros, 9,138 um², setup +381 ps WC and +1,141 ps BC, hold +82 ps WC and +14 ps BC, 0 DRC, 0 unrouted; the R selection loop has +513 ps; RTL before the R pick change, not laid out again | `make pnr UNIT=ingress_rd` |
| ingress write path, laid out | as above | 55,165 cells, 7,271 um², setup +484 ps WC and +1,119 ps BC, hold +81 ps WC and +37 ps BC, 0 DRC, 0 unrouted | `make pnr UNIT=ingress_wr` with the pin settings of `doc/layout.rst` |
| PC scheduler with refresh slice and its 32 clock gates, laid out | as above | 12,076 cells, 1,719 um², setup +272 ps WC and +1,231 ps BC, hold +56 ps WC and +27 ps BC, 0 DRC, 0 unrouted (recorded) | `make pnr UNIT=pc_sched`, `make pnr-report` |
| rebalancer, laid out | as above | 18,636 cells, 1,701 um², setup +439 ps WC and +472 ps BC (the thermal pin bound), hold +23 ps WC and +15 ps BC, 0 DRC after an ECO of one short, 0 unrouted (recorded, current constraints) | `make pnr UNIT=rebalancer` with the pin settings of `doc/layout.rst`, then `make pnr-eco UNIT=rebalancer`, `make pnr-report` |
| data lane, laid out | as above | 29,547 cells and 13 macros, 5,512 um², setup +1,099 ps WC and +1,554 ps BC, hold +55 ps WC and +6 ps BC, 0 DRC, 0 unrouted | `make pnr UNIT=data_lane` with the pin settings of `doc/layout.rst` |
| address map read pipeline, laid out | as above | 19,063 cells, 1,679 um², setup +777 ps WC and +1,407 ps BC, hold +97 ps WC and +45 ps BC, 0 DRC, 0 unrouted | `make pnr UNIT=addr_map PARAMS="HAS_DATA 0" FLOW_VARIANT=read CLOCK_PIN_KEEPOUT=1` with the pin settings of `doc/layout.rst` |
| migration engine, laid out | as above | 35,766 cells (copy buffer in flops), 4,085 um², setup +925 ps WC and +1,655 ps BC, hold +84 ps WC and +30 ps BC, 0 DRC, 0 unrouted | `make pnr UNIT=migrate CLOCK_PIN_KEEPOUT=1` with the pin settings of `doc/layout.rst` and `CORE_UTILIZATION=30` |
| register block sub-blocks, laid out | as above | decode 246 cells (20 um², setup +1,094 ps WC and +1,315 ps BC, hold +86 ps WC and +39 ps BC) and APB 752 cells (72 um², setup +1,192 ps WC and +1,361 ps BC, hold +12 ps WC and +21 ps BC) under the current constraints, control 7,414 cells (944 um², setup +686 ps WC and +1,142 ps BC, hold +84 ps WC and +38 ps BC), regions 8,347 cells (931 um², setup +689 ps WC and +1,086 ps BC, hold +104 ps WC and +47 ps BC), isolation 20,255 cells (2,279 um², setup +498 ps WC and +998 ps BC, hold +106 ps WC and +49 ps BC), tables 43,554 cells (5,053 um², setup +317 ps WC and +906 ps BC, hold +111 ps WC and +51 ps BC); each with 0 DRC and 0 unrouted, all six recorded, the last four under the earlier port constraints and so stale | `make pnr UNIT=regs_<name>` with the settings of `syn/pnr/units.txt`, `make pnr-report` |
| small build from X in Icarus, control outputs known after reset | every one | met (551,960 cells with 640 clock gates) | `make gate` |
| small build netlist, one top-level test | passes | one_pc_single passes on the 551,960-cell netlist with its clock gates (1,307 cycles in 4.8 s, after a 22.0-minute, 4.2 GB Verilator build) | `make gate` |
| full large build, cells summed over units | none | 1,989,135 (the ingress 98,604 per port, the PC scheduler 11,055 per PC in this flow's mapping, the stack router 83,851 per stack, the register block 71,702) | `make synth` |
| full large build, worst setup slack of any unit at 400 MHz, each unit alone | 0 or more | +223.7 ps (migration engine, a register path through one inverter of 1,664 ps that drives a wide fan-out), stack router +375.9 ps, rebalancer +464.8 ps on the thermal pin bound | `make synth` |
| full large build, paths between units, before placement | no negative slack at WC and BC | setup -659.3 ps WC (320 scheduler inputs at the end of unbuffered top-level nets, missed, listed) and +483.4 ps BC, hold +36.0 ps WC and +5.5 ps BC (optimistic through the models) | `make sta-top` |
| `bash .ci/run` on a clean clone, 2 cores (`taskset -c 0,1`) | inside the 120-minute CI limit, aiming at about 30 minutes | 144.8 minutes on 2026-12-20 at commit 2944346 (506 passed, 0 failed, 4 known failures run), missed, listed, of which make test 98.4 minutes, mutants 2,105 s and formal 438 s, while a layout and six test and build runs shared the other six cores; a run at ece49a7 on a machine loaded the same way was still in make test after 127 minutes | `bash .ci/run` |

The perf_full, perf_half_p99 and refresh_spread_p99 runs give each port two 256 MB granules, each
one region whose table places entry i on stack i mod 2 at slot i / 2 (slot i in the small build). A
port sends single-beat 64-byte INCR bursts with IDs 0 to 7 and full write strobes to uniformly
random lines of its two granules, with RREADY and BREADY high. At load x (1 for full load) it gains
x read and x / 2 write credits per cycle, capped at 4, and queues a burst per credit while fewer
than four of that kind wait for their address handshake (perf_full and perf_half_p99 also keep the
writes within half the reads plus one). Every stack is held at code 230, above the hot threshold,
and the refresh-off run of each pair clears CTRL bit 0 and replays the same address stream. Latency
runs from the AR handshake to the R handshake for the reads whose AR handshake falls in the window,
and p99 is the nearest rank over all ports. The refresh_spread_p99 window is 12,000 cycles after
2,500. The rate_cap runs make region 0 a 4,096-line region at the start of device granule 0, with
the same table and a budget of 64 slots per stack. They move buckets 3, 12, 21, 30, 39 and 48 to
slots 40 to 45 of the other stack (in the small build buckets 3, 12, 21 and 30 to slots 60 to 63,
freed by pointing the unused buckets 60 to 63 at their old slots) at the reset MIG_RATE (25/256 line
per cycle, burst 4), with the stacks cold and refresh at the cold rate. The copy rate is the growth
of CNT_MIG_LINES divided by the cycles from the MIG_CTRL write to the first MIG_STATUS poll that
reads busy clear, with 8 cycles between polls. The loss compares the R and W beats of all ports at
full load in the 4,500 cycles after 1,500 of warm-up, with the migration started as they begin,
against a run with no migration. Half of port 0's bursts go to region 0 (outside buckets 60 to 63 in
the small build), and every other burst to its port's second granule.

A layout marked recorded has its reports in `syn/pnr/records`, and `make pnr-report` checks it
against the current RTL and constraints. The other layout rows were made before records were kept,
their build folders are gone, and `make pnr-report` lists those units as missing until they are laid
out again. Every layout row not marked with the current constraints was made when the minimum port
delay equalled the maximum (500 ps) and ports had no driving cell or load, so its hold figures at the
ports say nothing.

`make synth` synthesizes each distinct unit once and multiplies by its instance count, because the
flattened design did not fit in memory here. It maps with ABC's speed script, so its PC scheduler
count differs from that of `make synth-pc`, which uses the flow's own synthesis and is the figure
against the target. It was run on commit d6f71af in 1,619 s with two jobs, beside a layout and a
two-core CI run. Each unit is timed alone against the port constraints of the layouts (500 ps
maximum input and output delay), which do not add up to one period across a boundary, so paths
between units are timed only by `make sta-top`, before placement (`doc/layout.rst`,
Constraints). The top level adds no logic between units except the OR of the four ingress isolation
busy flags into the register block. The perf and migration figures are printed in
`build/test_logs/top_large.log` and `top_mig_large.log`, each with its page policy. The large build's perf_full with idle row close (`dv/top/obj_large/Vtop +test=perf_full +seed=101 +idle_close=1`, run once by hand, not in the test list and not measured by a make target) gave R 0.928 to 0.937 and W 0.464 to 0.469 beats per cycle, and p99 249 against 256 cycles. The two-core CI run had its two cores to itself, while a layout, `make synth` and other tests ran on the other six.

## Known issues

Every missed target, listed failing test and open weakness is given with its reason in
`doc/known_issues.rst`. The missed targets are these:

- the PC scheduler with its refresh slice is 10,631 cells against 6,000 (`make synth-pc`),
- p99 read latency with hot refresh at partial load in the large build is 27% above refresh off at
  half load, 34% at 0.4 load and 16.5% at 0.7 load, and 18.2% at 0.4 load in the small build,
  against 15%, and the 0.7 point of the large build and the 0.4 point of the small build got worse
  with the R pick from the last winner (`make test`),
- the small build sustains R 0.735 to 0.741 and W 0.367 to 0.370 beats per cycle per port with
  idle row close, against 0.9 and 0.45, after the router window and idle row close were built and a
  deeper window was tried (`make test`),
- CI took 144.8 minutes on two cores of a loaded machine, against the 120-minute limit and the
  half hour it aims at,
- paths between units have no setup or hold sign-off after layout, because the unit port budgets do
  not compose, and before placement the top level misses setup by 659.3 ps at the slow corner on
  unbuffered top-level nets (`make sta-top`),
- not every unit has a finished layout yet, so release 1.0 is not declared (`make pnr-report`).
