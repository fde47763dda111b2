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
  in its PC queue. Illegal bursts and revoked lines get DECERR.
- Eight regions with 64-entry weighted interleave tables, an XOR PC and bank hash, and live migration
  between tables with per-line holds, an epoch fence and a rate cap.
- Per-PC scheduler with an age matrix, row-hit-first two-stage selection from the open row of every
  bank, a per-bank precharge rule that never closes a row a queued request needs, an age cap that
  serves the oldest request first, shared bank and bank-group timing checks, read/write batching
  and clock-gated queue payload.
- Per-bank refresh round-robin over idle banks, with postpone and pull-in credits, paced REFpb with a
  different phase in each PC, doubled rate above the hot threshold, and forced all-bank refresh when
  a bank reaches its postponement limit. After a
  block reset the PCs wait out the DRAM's recovery time and precharge every bank.
- Temperature codes are taken only when two successive synchronized samples agree.
- 32-bit APB registers, error log, counters and an interrupt. The C header is
  `sw/include/hbc_regs.h`.

The interface is specified in `doc/interface.rst`, the design in `doc/architecture.rst`, the
review findings and their tests in `doc/design_review.rst`, the tests and cover points in
`doc/test_plan.rst`, the proofs in `doc/formal.rst`, the planted faults in `doc/mutants.rst` and
the layout flow in `doc/layout.rst`.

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
| `make synth` | the full large build synthesized for ASAP7 and timed at 400 MHz |
| `make pnr UNIT=<unit>` | one unit through the OpenROAD flow on ASAP7 at 400 MHz, WC and BC corners (`make pnr-report` summarizes every layout) |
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
| R beats per cycle per port, random 64 B, 2:1, all ports, hot refresh, 10,000 cycles after 2,500 of warm-up | 0.9 or more | 0.919 to 0.923; small build 0.622 and 0.660 (missed, listed) | `make test` (perf_full, both builds) |
| W beats per cycle per port, same run | 0.45 or more | 0.459 to 0.461, with 1.71 WRs per write batch on average (1.54 to 1.87 per PC); small build 0.311 and 0.329 (missed, listed), with 1.76 WRs per write batch (1.60 to 1.95 per PC) | `make test` (perf_full, both builds) |
| p99 read latency, hot refresh against refresh off, same workload and seed | no more than 15% above | 232 against 246 cycles (-5.7%); small build 138 against 128 (+7.8%) | `make test` (perf_full, both builds) |
| p99 read latency at half load, hot against off | no more than 15% above | 99 against 78 cycles (+26.9%), missed, listed; small build 109 against 99 (+10.1%) | `make test` (perf_half_p99, both builds) |
| p99 read latency at 0.4 and 0.7 load, hot against off | no more than 15% above | 98 against 73 cycles (+34.2%) at 0.4 load and 104 against 90 (+15.6%) at 0.7 load, both missed, listed | `make test` (refresh_spread_p99) |
| copy rate of one migration at the reset rate cap | 10% of one port or less | 0.0867 lines per cycle idle, 0.0444 under full host load; small build, four buckets within its one stack, 0.0847 idle and 0.0359 under load | `make test` (top_mig_rate_cap, top_mig_small_rate_cap) |
| host bandwidth lost while that migration runs | 10% of one port or less | R 0.004 beats per cycle summed over the four ports (0.1%), W none (-0.006, within run-to-run noise); small build R 0.039 (3.8%) and W 0.090 (9.9%) summed over its two ports | `make test` (top_mig_rate_cap, top_mig_small_rate_cap) |
| PC scheduler with refresh slice, cells | under 6,000 | 10,074 (missed, listed) | `make synth-pc` |
| PC scheduler with refresh slice, worst setup slack at 400 MHz | 0 or more | +774.5 ps | `make synth-pc` |
| line and branch coverage of `rtl/` | 90% or more | 547 of 549 line points (99.6%), 732 of 736 branch points (99.5%) | `make coverage` |
| cover points hit, none counted in reset | every one | 58 of 58 in the test plan, from the data of the CI run below | `make coverage` |
| formal tasks | every one proved | 15 of 15 pass, bounded except the ready task (scheduler timing, recovery and refresh at 36, queue order at 16, internal invariants at 18, the oldest request's service bound at 74 with every spacing 1, isolation at 16, read tracker at 12 and 13, migration at 12 after a simulated start with any host traffic and at 22 with one host request), every cover reached; 1,030 s on 2 cores in the CI run below | `make formal` |
| mutants killed, equivalent or waived (at most 2 waived) | every row | 34 of 34: 30 killed, 3 proved equivalent, 1 waived; of the 30 drawn rows 29 killed and 1 waived; 1,124 s on 2 cores in the CI run below | `make mutants` |
| refresh tick generator, laid out | routed, no DRC, no negative slack | 334 cells, setup +1001 ps WC and +1274 ps BC, hold +108 ps WC and +49 ps BC, 0 DRC, 0 unrouted | `make pnr UNIT=refresh_tick` |
| ingress read path, 128-entry tracker, laid out | as above | 51,641 cells and 9 macros, 9,138 um², setup +381 ps WC and +1,141 ps BC, hold +82 ps WC and +14 ps BC, 0 DRC, 0 unrouted; the R selection loop has +513 ps | `make pnr UNIT=ingress_rd` |
| ingress write path, laid out | as above | 55,165 cells, 7,271 um², setup +484 ps WC and +1,119 ps BC, hold +81 ps WC and +37 ps BC, 0 DRC, 0 unrouted | `make pnr UNIT=ingress_wr` with the pin settings of `doc/layout.rst` |
| PC scheduler with refresh slice and its 32 clock gates, laid out | as above | 11,735 cells, 1,683 um², setup +404 ps WC and +1,302 ps BC, hold +80 ps WC and +37 ps BC, 0 DRC, 0 unrouted | `make pnr UNIT=pc_sched` |
| rebalancer, laid out on the RTL before the start check of review row 22 | as above | 18,685 cells, 1,708 um², setup +529 ps WC and +1,420 ps BC, hold +67 ps WC and +31 ps BC, 0 DRC, 0 unrouted | `make pnr UNIT=rebalancer` with the pin settings of `doc/layout.rst` |
| data lane, laid out | as above | 29,547 cells and 13 macros, 5,512 um², setup +1,099 ps WC and +1,554 ps BC, hold +55 ps WC and +6 ps BC, 0 DRC, 0 unrouted | `make pnr UNIT=data_lane` with the pin settings of `doc/layout.rst` |
| address map read pipeline, laid out | as above | 19,063 cells, 1,679 um², setup +777 ps WC and +1,407 ps BC, hold +97 ps WC and +45 ps BC, 0 DRC, 0 unrouted | `make pnr UNIT=addr_map PARAMS="HAS_DATA 0" FLOW_VARIANT=read CLOCK_PIN_KEEPOUT=1` with the pin settings of `doc/layout.rst` |
| migration engine, laid out | as above | 35,766 cells (copy buffer in flops), 4,085 um², setup +925 ps WC and +1,655 ps BC, hold +84 ps WC and +30 ps BC, 0 DRC, 0 unrouted | `make pnr UNIT=migrate CLOCK_PIN_KEEPOUT=1` with the pin settings of `doc/layout.rst` and `CORE_UTILIZATION=30` |
| small build from X in Icarus, control outputs known after reset | every one | met (541,039 cells with 640 clock gates) | `make gate` |
| small build netlist, one top-level test | passes | one_pc_single passes on the 541,039-cell netlist with its clock gates (1,307 cycles in 2.8 s, after a 14.5-minute, 4.1 GB Verilator build) | `make gate` |
| full large build, cells summed over units | none | 1,950,168 (the ingress 98,994 per port, the PC scheduler 10,860 per PC in this flow's mapping) | `make synth` |
| full large build, worst setup slack of any unit at 400 MHz | 0 or more | +681.4 ps (stack router) | `make synth` |
| `bash .ci/run` on a clean clone, 8 cores | about 30 minutes | 22.2 minutes at commit e3f21aa (274 passed, 0 failed), not measured again since 30 tests were added | `bash .ci/run` |
| `bash .ci/run` on a clean clone, 2 cores (`taskset -c 0,1`) | inside the 120-minute CI limit, aiming at about 30 minutes | 76.4 minutes on 2026-12-20 at commit e126dc7 (370 passed, 0 failed, 2 known failures run), of which make test 36.1 minutes, formal 1,030 s and mutants 1,124 s | `bash .ci/run` |

`make synth` synthesizes each distinct unit once and multiplies by its instance count, because the
flattened design did not fit in memory here. It maps with ABC's speed script, so its PC scheduler
count differs from that of `make synth-pc`, which uses the flow's own synthesis and is the figure
against the target. It was run on commit e126dc7, whose RTL is the current one. Paths between units are covered by the 20% input and output
delay budget at every unit boundary. The top level adds no logic between units except the OR of the
four ingress isolation busy flags into the register block. The perf and migration figures are printed in
`build/test_logs/top_large.log` and `top_mig_large.log`. The two-core CI run had its two cores to itself, while layouts ran on the other six.

## Known issues

| issue | reason |
|---|---|
| The PC scheduler with its refresh slice is 10,074 cells against the 6,000 target. | This is the fourth structure (14,727, then 11,641, then 8,937, then 10,211, 10,271 after the aged PRE was freed from the bank-group ACT spacings, and 10,074 after tRCD was ended by the newest ACT of each bank, a change that mapped 64 cells larger in the timing unit alone, so the drop is mapping variation). The open row of every bank, the ACT compare across the queue that replaced the row links, the per-bank precharge rule and the oldest-request rules added about 1,300 cells, and the two levers that paid (binary bank compares, the enqueue registered a cycle before the queue) took back about 560. Mapped alone the timing unit is 2,125 cells and the refresh slice 860, so the queue, age matrix, selection and glue are over 6,000 by themselves. An independent recompute of the new parts' budget came to the same conclusion. `doc/architecture.rst` has the budget with each part measured. |
| p99 read latency with hot refresh at partial load in the large build is 27% above refresh off at half load, 34% at 0.4 load and 16% at 0.7 load, against the 15% target. | This is the refresh-duty floor of the design review (finding 13). About 8% of reads find their bank in tRFCpb. The half-load figure was 21% and the 0.7 point was met before the open-row hits and the per-bank precharge rule went in. The large build's perf_half_p99 and refresh_spread_p99 fail on it and are listed in `dv/known_failures.txt`. In the small build perf_half_p99 passes (109 against 99 cycles, +10.1%). |
| The small build sustains R 0.622 and 0.660 and W 0.311 and 0.329 beats per cycle on its two ports at full load with hot refresh, against the 0.9 and 0.45 target. | small.perf_full fails on it and is listed in `dv/known_failures.txt`, and its p99 at full load is met (+7.8%). With 8 PCs per port instead of 16, each PC must carry 0.17 lines per cycle, twice the large build's load, with half its queue depth. Probes on a copy of the RTL (not shipped) found the DRAM side far from its limits (row bus 26% busy, ACTs at 0.12 per cycle against 0.5 for tFAW) and the PC queues half full on average, because the stack router serves each channel in order and a PC without queue credit stalls its channel for every PC behind it. A router that let a channel pass a stalled PC reached 0.83 of the target at 16 entries of lookahead, where each 8-entry scheduler saturated at about 0.155 lines per cycle (36 cycles from enqueue to column command, 82% of reads needing their own PRE). A trial with 16-entry queues in the small build gave R 0.83 to 0.85. Meeting the target needs a faster scheduler as well as a router that passes stalled PCs, and neither was built. |
| After a block reset the refresh credits restart at zero, so the DRAM's refresh allowance is not kept across a block reset. | The DRAM is not reset, and the block cannot know what it owed before the reset. Refreshes owed then, and those of the reset and its 1,024 recovery cycles, are not paid back, so a bank can pass its postponement allowance and data kept in the DRAM across a block reset can lose its retention margin. |
| With a tick period under 8 x tRFCpb more forced REFabs occur. | The two shared refresh timers allow two REFpbs in flight per PC. |
| A bank that a row-hit stream keeps busy is refreshed only by forced REFabs, which stop the whole PC for tRFCab. | Per-bank refresh takes idle banks only, as the refresh engine of the requirements is written, so a bank with queued requests is never chosen and reaches its postponement limit. In row_hit_refresh_due every one of the 10 refreshes of the streamed bank was a REFab, in both builds. Closing that bank early for a REFpb was not built. |
| Write batches are short under random traffic. | perf_full averages 1.71 WRs per write batch (1.54 to 1.87 per PC), because the scheduler also enters write mode whenever no read is eligible, often with only a few writes queued, and returns to reads at the low watermark (2 queued writes in the large build). The bandwidth target is met with it, and no figure of the requirements bounds the batch length, so the test reports it without a bound. |
| The crossing to the hot rate with every bank at its postponement limit is reached only with the limit lowered. | top_mig_hot_at_postpone_limit sets the postponement limit to 1 (and then 2), which puts all 512 banks at the limit in 5 of 20 crossings. At the reset limit of 8 traffic never holds every bank that long, so the crossing at the full limit is not run. |
| Formal depth is short of some cases. | The migration proofs start after a simulated reset and software start, in a region of two lines per bucket (below the smallest size the register block takes) that moves one bucket into the only hole of a full region. With any host traffic they end at step 12, after the first copy read and before its copy write. The copy write, host requests after it and the table swap (step 20) are reached at depth 22 only with one host write or one host read in the run, so write_before_copy_to_old and read_before_copy_to_old, which compare two host requests, stop at step 12. A walk over several moving buckets is checked in simulation only. The scheduler proofs are bounded: timing, recovery and refresh allowance at depth 36 (one pair of ticks), issue, address and same-line order at depth 16, the internal invariants at depth 18, and the scheduler is proved with 4 banks, not 16. The oldest request's service bound is checked in formal only at the smallest timings (63 cycles, depth 74, `formal_sched_progress`). At other timings it is checked in simulation only. |
| The postponement limit holds only while REF_TREFI / 2 is at least tRFCab and the forced refresh time F, and the block does not check the timing registers against it. | The interface specification (Refresh) gives F = NUM_BANKS + 1 + max(tRFCpb, tRREFD, tRC, tRP + max(tRAS, tRCD, WL + 2 + tWR, tRTP)), 81 cycles at the reset values against a hot period of 780. The formal run with every timing free that broke the limit (REF_TREFI 32, tWR 3, tRP 4) has F = 18 with its 4 banks. sched_forced_refresh_time keeps the limit with F equal to the hot period and breaks it one cycle past, for every term but tRFCpb. Since a REFpb that takes a bank off the limit cancels the forced refresh, the tRFCpb profile reaches 45 of its 48 cycles and no REFab at the bound, so that term of F is no longer shown to be reached. Settings that only just meet the rule leave few cycles for column commands. |
| No test shows when a tick enters the HBM command model's owed counts. | Every top-level test checks that each PC's recovery PREA is registered at the edge at which its stack's tick model stops holding the tick counter, and the thermal bench checks the tick generator against the tick model in every cycle, so the model's ticks fall on the block's own edges. A tick model started one edge early or late fails at the first recovery (run with one_pc_single, reset_recovery and refresh_pace). The owed count takes each tick from the next cycle on, as the Refresh section gives it, but owed counts that took the tick one edge earlier passed reset_recovery, refresh_pace, refresh_hot, row_hit_refresh_due and refresh_round_robin in the small build, and one edge later passed those and refresh_spread, phy_ready_drop and tick_hot_late. A tick only ever lets the block refresh more, and pull-in keeps one refresh of margin, so the block's commands never come within a cycle of either bound. Only a REFab registered exactly at the next tick would show the early side, and that needs a forced refresh of exactly F cycles at a tick period of F, which no top-level test sets up. |
| In the top-level benches each migration property instance watches one line. | One instance watches the first line the engine copies, from its copy read on, and takes few host writes in most tests. The other watches device line 0 from reset, and only top_mig_first_line_hammer aims traffic at it. A fault that misplaces writes to other lines is caught by the read checks and the map checker alone. Against the finished-bucket fault below, the first instance fired in 3 of the 9 top-level migration tests that fail in the large build and in 4 of the 6 in the small build, and the line 0 instance only in top_mig_first_line_hammer. |
| Mutant row 9 is waived. | It changes only the reset value of the read tracker's `id_q`, which is read only behind its entry's valid bit, so no simulation can see it. Its eqy proof did not finish one partition in 11 minutes, and the Yosys equivalence passes did not finish their first structural step on the read path in 10 minutes, so it is not claimed as equivalent. It is one of the two waivers the requirements allow. |
| The four scheduler rows of the mutant table were drawn on the changed RTL with the shares of the RTL before the change. | The scheduler, timing, refresh and derived-timing files were under change when the shares were computed, so their rows (27 to 30) were drawn afterwards, one each as the shares gave. The shares were not computed again. |
| Equivalent mutants are proved with the equivalence passes of Yosys and a SymbiYosys miter, not with eqy or mcy, which the requirements name. | eqy cut the register block into 8,549 partitions and needed about 36 minutes per proof on one core, so rows 33 and 34 could not be proved in CI with it. The passes that eqy itself builds on prove them in 64 to 95 s per build. Row 32 holds only in the block, so its miter assumes that every table entry's stack is below NUM_STACKS, which bound checker assertions check in simulation only (with PWDATA held from the setup to the access phase, as APB requires and `a_pwdata_after_setup` checks). The miter's lemmas name the map's stage registers, so a rename in the RTL breaks it until it is updated. |
| Five units have no finished layout: the address map's write and migration pipelines, the stack router, the drain and the register block's sub-blocks. So `make pnr-report` does not give every unit's row, and release 1.0 is not declared. | The map takes whole configuration tables, about 7,000 ports, which did not fit the die edge at the platform's pin spacing. With pins on two layer pairs at one track and the clock-pin keep-out, the map's read pipeline and the migration engine met every check. The migration pipeline's detailed routing reached 10 GB and was ended by the memory limit beside other runs, and the write pipeline was stopped to free memory; neither has been run again with the keep-out. No layout was started for the stack router, the drain or the register block. The router and the register block are past 40,000 cells (70,473 and 70,853 in `make synth`); the router would be laid out at the small build's size (35,600 cells), while the register block's tables do not shrink, so it is split into sub-blocks that are laid out one by one. The largest, the current and staging tables, maps to 39,401 cells in the large build with `syn/synth_unit.sh`, close to the limit. The ingress decoder and exit check are inside the two ingress path layouts. Only the layouts of this machine's current build folder are read by `make pnr-report`, and the earlier layouts of the ingress read path, the refresh tick generator, the rebalancer and the data lane are not in it. `doc/layout.rst` lists each run. |
| The gate-level run in Verilator is two-valued. | Only the Icarus reset check propagates X. In Verilator every flop starts from a random value drawn from the seed, so a dependence on initial state shows only for the seeds run. |
| The migration map pipeline has no swap tail. | A request that read its entries in the cycle before the swap leaves with the old current entry. This is safe only because the engine never has a copy request in the map at a swap, so the re-read of the migration pipeline is not tested. |
| A line in flight when its region is disabled can be misplaced, in another region's slots too, if the region's base, size, stack bases or table are written before it completes. | Each map stage reads the region's configuration in its own cycle, and the block does not check this. The interface specification (Address mapping) gives the result as undefined and the EXTENT or OWNER write that software makes first to avoid it. |
| An EXTENT or OWNER write has no bound on its PREADY wait once PC queues are loaded, and waits as long as a PHY is down if a line in flight targets a full queue. | The fence waits until every line already past an ingress exit is in its PC queue. fence_loaded measured up to 8 cycles in the large build and 7 in the small one (CI run at commit e126dc7). APB allows the wait, but a bus watchdog could fire on it. |
| A burst that is both malformed and aimed at another host's extent is logged as a protocol error only. | The decoder checks the protocol first, so the burst gets SLVERR and does not count in CNT_ISO_ERR. No data moves either way, but isolation monitoring does not see such a probe. |
| The ingress read tracker's oldest-first R pick is approximate. | The pick rotates from just past the youngest entry, so an old entry that the allocator skipped can lose to a younger one. |
| At or below the low watermark, with no read eligible or the write pool nearly full, the write mode can change every cycle. | The batching rule is followed as written. Both the switch to writes and the return to reads then hold at once, so the mode register alternates until one condition clears. Only the mode register shows it, because no write can issue in that state or the lane is taking writes anyway. |
| The rebalancer walk bench takes either outcome for the staging write due in the cycle of a drop, and does not check the report of a visit dropped at its choice or slot count. | The interface specification (Rebalancer visits) now says that the write due in the cycle of the drop is made and that such a visit makes no report, but the bench's visit model was written before those two sentences and still accepts the write or none in that cycle. Its random test drops no visit at its choice or slot count. Every other cycle of a visit is checked exactly. In the small build no visit has an output, so its timing is seen only as the absence of one. |
| A listed known failure matches on the text of its failure messages. | `dv/run_all.sh` counts a listed test as known only when every failure message it printed contains one of the checks listed for it, so a crash, a watchdog or another failed check of perf_half_p99 fails CI. A new failure whose message happens to contain a listed check's text, in a test that also fails that check, would still pass as known. The top-level bench lists at most 40 messages per test and then says that more were cut, which never matches. |
| While any entry is aged, a younger aged hit of a bank holds the PRE of an older aged miss of that bank. | The precharge rule for aged requests is the scheduler's stricter form, which the interface specification adopted after sched_age_order failed on the looser rule (a PRE for an aged request never closes a row that an older aged request targets). Only the oldest queued request is never held back by a younger one, so another older aged miss can wait for the younger hits of its bank, and a younger aged request of another bank can take the row bus first. sched_age_order passes seeds 1 to 40 on the large build. On the small build seed 17 (outside the list) fails the bench's own minimum of 50 compared request pairs with 44 pairs and no violation. The checks of the oldest request's bank and direction holds apply rarely (2 and 0 column commands in the listed large run, none in the small one), and no stimulus aims at them. |
| The oldest request's progress rests on at most one column command every other cycle. | While the oldest entry is an aged miss, its bank takes no column command, and its row command wins the cycle after each column command, which the shared readiness leaves free. The PRE of that entry can still be held by new hits to its open row from the last two cycles, which only the queue depth bounds. While the oldest entry is an aged hit, the other direction takes no column command, which also idles that direction while the hit waits for tRCD or its grant. |
| A refresh request can wait up to 15 cycles after a refresh run ends, and an idle bank at the refresh pointer that waits for its own timing holds every REFpb of its PC. | The scan takes one bank per cycle and requests only in a run that starts at the pointer, so the order does not depend on where the scan happened to be. The wait is up to 63 cycles, or tRFCpb for a bank that was just refreshed. Only refreshes are delayed, and the refresh bounds hold. |
| A fault that sends host writes to a finished bucket to the old slot until the swap passes the formal migration tasks. | The formal harness moves one bucket, and with one moving bucket the map takes the new slot anyway. Only simulation catches this fault. Planted in a copy of the map for the buckets that move, it fails map_swap of the map testbench in both builds on the location of its requests, and 9 of the 17 top-level migration tests in the large build, 6 of the 13 in the small build and migration_live in the large build, each on reads that miss the model and on the map checker. It is not a row of the mutant table, so `make mutants` does not run it. |
| The checkers of the primitives run in simulation only, and the synchronizer checkers see one clock. | No formal harness reads them, so the proofs of the scheduler, ingress and migration do not assert the age matrix order, the FIFO order or the RAM port rule. The benches drive the temperature inputs on the clock, so `hbc_sync_chk` checks only the latency and the reset value, and a code that comes out as a mix of old and new bits is left to the rebalancer's agreement filter. |
| CI takes 76.4 minutes on two cores, over the half hour it aims at. | make test is 36.1 minutes of it, with the large-build top-level benches the longest (16.8 minutes), then mutants (18.7 minutes, in which the three proofs of the restored rows take 161, 193 and 176 s of job time) and formal (17.2 minutes, 8.8 of them the progress task). The run had its two cores to itself, but a layout and `make gate` ran on the other six, so memory bandwidth was shared; the previous run, beside one layout, took 56.5 minutes. |
| The migration messages model is bounded at two writes and one read, and the pipeline model at three host writes with no reads. | Larger models did not finish in five minutes. `model/README.md` lists what each leaves out. |
| In the small build's migration tests, buckets 60 to 63 stand as spare entries that hosts never touch. | Every slot a one-stack table uses must be distinct, so a test frees a target slot by pointing a spare entry at the moving bucket's slot. |
