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
- Per-host extent tables of 256 MB granules and a global owner table. No host reaches another host's
  extent, and illegal bursts get DECERR.
- Eight regions with 64-entry weighted interleave tables, an XOR PC and bank hash, and live migration
  between tables with per-line holds, an epoch fence and a rate cap.
- Per-PC scheduler with an age matrix, row-hit-first two-stage selection with an age cap, shared bank
  and bank-group timing checks, and read/write batching.
- Per-bank refresh with postpone and pull-in credits, doubled rate above the hot threshold, and forced
  all-bank refresh when credits run out.
- 32-bit APB registers, error log, counters and an interrupt. The C header is
  `sw/include/hbc_regs.h`.

The interface is specified in `doc/interface.rst`, the design in `doc/architecture.rst`, and the
review findings and their tests in `doc/design_review.rst`.

## Layout

| folder | contents |
|---|---|
| rtl/ | SystemVerilog, file lists `hbc_large.f`, `hbc_small.f`, checkers `hbc_chk.f`, lint waivers `hbc_lint.vlt` |
| rtl/chk/ | bound checker modules with the concurrent assertions |
| dv/ | C++ Verilator benches, transaction-level model, HBM command model, test lists in `dv/tests/cases/` |
| doc/ | specification in reStructuredText |
| syn/ | elaboration, synthesis and timing scripts |
| model/ | Murphi models of the migration protocol |
| sw/include/ | C register header |

## How to run

The test command is `make test`. CI runs `bash .ci/run`, which installs what it needs and runs
`make lint test elab`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/hbc_lint.vlt` |
| `make test` | every unit and top-level bench with assertions on, closing with `N passed, N failed` |
| `make elab` | Yosys reads each build and fails on a latch, loop, undriven or multiply driven net |
| `make synth-pc` | one PC scheduler with its refresh slice, large build, synthesized for ASAP7 and timed at 400 MHz |
| `make synth` | the full large build synthesized for ASAP7 and timed at 400 MHz |
| `make model` | the Murphi models of the migration protocol (installs `rumur`) |

## Measured results

All figures are for the large build unless noted. Synthesis figures are from Yosys with the ASAP7
slow-corner (SS) libraries and OpenSTA at 2.5 ns, before placement, so wires carry no RC. The RAMs
(4 reorder RAMs of 128 x 512 and 16 write pools of 16 x 576) are black-box macros and are not
counted.

| figure | target | measured | make target |
|---|---|---|---|
| R beats per cycle per port, random 64 B, 2:1, all ports, hot refresh | 0.9 or more | 0.918 to 0.927 | `make test` (perf_full) |
| W beats per cycle per port, same run | 0.45 or more | 0.459 to 0.463 | `make test` (perf_full) |
| p99 read latency, hot refresh against refresh off, same workload and seed | no more than 15% above | 286 against 286 cycles (0%) | `make test` (perf_full) |
| p99 read latency at half load, hot against off | reported beside it | 101 against 84 cycles (+20%) | `make test` (perf_half) |
| copy rate of one migration at the reset rate cap | 10% of one port or less | 0.074 lines per cycle idle, 0.042 under full host load | `make test` (top_mig_rate_cap) |
| host bandwidth lost while that migration runs | reported | R 0.103 beats per cycle summed over the four ports (2.8%), W unchanged | `make test` (top_mig_rate_cap) |
| PC scheduler with refresh slice, cells | under 6,000 | 11,641 | `make synth-pc` |
| PC scheduler with refresh slice, worst setup slack at 400 MHz | 0 or more | +418 ps | `make synth-pc` |
| full large build, cells summed over units | none | 2.03 million | `make synth` |
| full large build, worst setup slack of any unit at 400 MHz | 0 or more | +514 ps (PC scheduler) | `make synth` |

`make synth` synthesizes each distinct unit once and multiplies by its instance count, because the
flattened design did not fit the session. Its own Yosys flow counts the scheduler at 12,659 cells,
and the flow of `make synth-pc` at 11,641. Paths between units are covered by the 20% input and
output delay budget at every unit boundary, and the top level adds no logic between units.
The perf and migration figures come from a CI run of `make test` on the final RTL, with the bound
checkers compiled in, and are printed in `build/test_logs/top_large.log` and `top_mig_large.log`.

## Known issues

| issue | reason |
|---|---|
| The PC scheduler with its refresh slice is 11,641 cells against the 6,000 target. | Two restructurings took it from 14,727 to 10,938 cells. The later fixes for throughput and the shared row-hit bit added about 700. The queue payload (544 flops, each with its enable mux on ASAP7), the per-bank timers and the shared timing checker are each over 1,000 cells. |
| p99 read latency at half load with hot refresh is 20% above refresh off. | This is the refresh-duty floor of the design review (finding 13). About 8% of reads find their bank in tRFCpb. |
| `make pnr`, `coverage`, `formal` and `mutants` are not built yet. | Not part of this work. The bound checkers carry the concurrent assertions, and the units' planted faults were run by hand, not by a make target. |
| The ingress read tracker's oldest-first R pick is approximate. | The pick rotates from just past the youngest entry, so an old entry that the allocator skipped can lose to a younger one. |
| Under a nearly full write pool, a PC in write mode drains all its writes once it has entered write mode. | It leaves write mode only after 15 cycles with no write able to go. |
| The host bandwidth loss during a migration (0.103 R beats per cycle over all ports) is above 10% of one port. | The test prints it as MISSED against that figure. The requirement bounds the copy traffic, which is met, and the loss is reported beside it. |
| The small build has no rebalancer test of its own, and the rebalancer has no unit testbench. | The rebalancer is tested at the top level in automatic mode (top_mig_auto_hot) and by the register test. |
| The migration messages model is bounded at two writes and one read, and the pipeline model at three host writes with no reads. | Larger models did not finish in five minutes. `model/README.md` lists what each leaves out. |
| In the small build's migration tests, buckets 60 to 63 stand as spare entries that hosts never touch. | Every slot a one-stack table uses must be distinct, so a test frees a target slot by pointing a spare entry at the moving bucket's slot. |
| Timing of the ingress read tracker is uncertain. | `make synth` shows +1,043 ps for the ingress, but a separate run with another mapping script and OpenROAD repair showed -511 ps on the tracker's free-entry and R pick loop. Neither run is placed, and the disagreement is not resolved. |
| `bash .ci/run` takes about 45 minutes against an aim of ten. | The Verilator compile of the large build takes 15 to 25 minutes, and the top-level tests of both builds follow it. |
| No synthesized netlist has been simulated. | Gate-level simulation belongs to the layout flow, which is not built yet. |
