# Top-level testbench

The testbench drives `hbc_top` through a C++ Verilator harness. Every host port has its own AXI4
agent, the register port has an APB agent, and every PC of every stack has an HBM command model
(`dv/common/hbm_model.*`) that checks each command, data beat and refresh bound in every cycle.
One tick model per stack computes the refresh ticks and the hot flag from the temperature input
and feeds them to the PC models of that stack.

Expected values come from the transaction-level model in `dv/common/tlm.*`, written from the
interface specification. It keeps host-visible memory by device line address and predicts the
data and response of every read beat and every B. It knows nothing of stacks, hashes or
migration. A register model beside it predicts PSLVERR and read data of every APB access.

## Running

```
make -C dv/top run BUILD=large          # or BUILD=small
make -C dv/top run BUILD=small LONG=1   # longer random runs and measurement windows
make -C dv/top selftest                 # TLM and burst rules in pure C++
```

The build goes to `build/top/<build>/`. Tests and their fixed seeds are listed in
`dv/tests/cases/top_tests.txt`, and the runner starts them in parallel (`JOBS`, default `nproc`).
An entry may end in plusargs for the bench, which become part of its log name. `+idle_close=1`
sets SCHED_CTRL bit 31 (idle row close) at every bring-up of every bench the test builds, while
the PHYs are low, and reads it back. Each
test prints a PASS or FAIL line, and the run ends with `N passed, N failed`. One test can be run
by hand:

```
build/top/large/hbc_top_tb +test=random_traffic +seed=11 [+long]
```

With `GATE=1` the file list (`FLIST`) names a gate-level model of `hbc_top` instead of the RTL,
and the block libraries and bound checkers are left out. `make gate` builds it this way.

## What the harness does

- Reset is asserted for 8 cycles, then PHY-ready rises per stack a few cycles apart. Random
  initial state comes from `--x-initial unique` with the seed taken from the test name.
- After every reset the first command of each PC must be its recovery PREA, registered at the edge
  at which the tick model of its stack stops holding the tick counter (Clock and reset), so the
  tick model starts on the block's own edge.
- Tests that set `phy_keeps_reads` keep a PHY that outlives a block reset. The data of every RD
  registered before the reset still comes back at RD + RL and RD + RL + 1, in reset and after it,
  and the bench counts the beats that arrive once the block has left reset.
- Tests that set `keep_dram_refresh` run a second tick model per stack for the DRAM's own refresh
  clock, which is not held by a block reset. The HBM models then check what each bank owes the
  DRAM across block resets (doc/test_plan.rst, Reset with the DRAM kept).
- The tables are programmed over APB before traffic. Every APB write and read is checked against
  the register model, including refused writes.
- Host agents insert random gaps on AW, W and AR, drop RREADY and BREADY at random, send W beats
  ahead of AW, use several IDs and exclusive accesses, and cover INCR, WRAP and FIXED bursts of
  every size.
- Read data lines from the HBM models carry noise while their valid is low.
- A watchdog fails the test when a port makes no progress for 20,000 cycles with requests
  outstanding.
- At the end every HBM model must be idle with no violation, and no assertion may have fired.

## Checks that are ranges

A read and a write to one line in flight together may return any prefix of that line's writes in
AW order, from the writes whose B came before the AR up to those whose AW came before the beat. We
keep writes at beat granularity inside the window, so a burst that writes one line twice is also
allowed to show its first beat alone. CNT_RD_LINES and CNT_WR_LINES are checked against a range
for narrow WRAP bursts that return to their first line, because the number of line requests for
those is not fixed.

A write that may or may not land adds its bytes to the line as candidates beside the values they
held. This covers a write in flight while its region is enabled or disabled or its extent or owner
entry is revoked, and a write whose extent was written in its handshake cycle. A read must return
one of the candidates, and a read after the write's B narrows them to the value read. A byte keeps
at most four candidates, and one that would need a fifth is not compared until the next write of
the port to it, which takes effect after the others in AW order and makes it known again. A read
that an extent or owner write may revoke sees no write whose AW came at or after that write. Lines
that no write has reached since reset are not compared, because DRAM contents after a reset are
undefined.

The scheduler tests (`sched_*`, `refresh_round_robin`) cannot see when a request enters its PC
queue, so they bound that cycle by the address handshake, by an OWNER write to an unused granule
made 32 cycles later (a fence), and by the first command of any later request of the same channel.
Their order checker accepts every order that these bounds and the DRAM timing leave open. The rules
and the points the specification leaves free are listed in `doc/test_plan.rst`.

## Compared beats

A read beat counts as compared when at least one of its bytes was checked against a known value or
a set of candidates. Every result line ends with four counts of read beats: compared, of lines
never written, left unchecked (written, but with every byte open) and with an error response. Each
test has a minimum of compared beats, and the runner fails a test that compares fewer. The
minimum is 1 unless the registration gives another. It is 0 where no read meets written data:

- `registers`, `counter_refresh_edge`, `temperature_split` and `end_edges` of `dv/top_mig` make no
  host read,
- `errors_irq`, `counter_error_edge`, `error_first_port` and `error_turns` read only through error
  responses, whose zero data is checked,
- `counters`, `idle_close_refresh_off`, `refresh_round_robin`, `locked_phy_edge` and the `sched_*`
  tests read only lines that they never wrote.

Tests with random traffic also set their own minimum of compared beats in their code (for example
200 in `random_traffic` and 1,000 in `bursts_directed`). `router_hot_fence` and `router_hot_reset`
read back the first line of every write answered OKAY, because their hot PC traffic almost never
reads a line it wrote.

## Measurements

`perf_full` and `perf_half` run the uniformly random 64-byte workload (two reads for every write,
all ports) twice on one seed, with refresh at the hot rate and with CTRL bit 0 clear. They report
the R and W beats per cycle of every port over the measurement window and the p99 read latency
from AR handshake to the last R beat, with a histogram. Every figure prints MET or MISSED. A missed
figure fails perf_full, and perf_half only reports its p99 figure. `refresh_spread` runs the same
kind of pair with single-line bursts at 0.4 and 0.7 reads per port per cycle.

The requirements state the p99 target without a load, and it is missed at partial load. We keep
perf_half and refresh_spread passing on their other checks and add `perf_half_p99` and
`refresh_spread_p99`, which run the same pairs on the same seeds with the p99 figure checked. They
are listed in `dv/known_failures.txt` for the large build with their p99 check, so `make test`
prints that miss as a known issue and fails on any other failure of them. A fault other than the
p99 miss also fails the unlisted test of the pair. The small build meets the p99 target in
perf_half_p99 and at the 0.7 point of refresh_spread_p99, and misses it at the 0.4 point, so
refresh_spread_p99 is listed for the small build too. It misses the bandwidth target as well, so
perf_full is listed for the small build with its bandwidth check.

| test | workload | checked | reported |
|---|---|---|---|
| perf_full | one read and half a write offered per port per cycle | R >= 0.9 and W >= 0.45 on every port (known failure in the small build), p99 hot no more than 15% above p99 off | histograms, mean WRs per write batch (a run of WRs on one PC's column bus between RDs), over all PCs and its range per PC |
| perf_half | half of that | | p99 hot against off |
| perf_half_p99 | as perf_half | p99 hot no more than 15% above p99 off (known failure in the large build) | |
| refresh_spread | 0.4 and 0.7 reads and half as many writes per port per cycle | banks of one PC inside tRFCpb at once, over every run from power-up, against the bound in Refresh of the interface specification, and 1,000 reads or more per run | p99 hot against off, banks refreshing in the window, read waits on refreshing banks |
| refresh_spread_p99 | as refresh_spread | as refresh_spread, and p99 hot no more than 15% above p99 off at both loads (known failure in the large build) | |

Every measurement names its page policy in its result line, and both runs of a pair use it.

`router_hot_pc` holds one PC full and checks the rate of the other PCs' traffic against the bound
of Router window in `doc/test_plan.rst`, with a reference run of the same lines and no hot PC. It
reports the R and W lines per cycle of every port to other PCs and to the hot PC, and the hot PC's
column commands per cycle. `router_hot_fence` and `router_hot_reset` run EXTENT and OWNER writes
and resets under the same traffic.
