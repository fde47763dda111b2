# Migration and thermal tests at the top level

These tests drive `hbc_top` through the top-level harness (`TopBench` in `dv/top`, the agents, the
transaction-level model and the HBM command models in `dv/common`) and add the cases where live
migration or a thermal change meets host traffic. The model knows nothing of migration, so every
read must match it exactly as it would without one. Every run also checks the three invariants of
the block: no write is lost or duplicated, no bank passes its postponement allowance (the HBM model
checks every bank in every cycle), and no host reaches another host's extent.

Region 0 is the region under test. It sits at device granule 0, which port 0 reaches through host
granule 0, so region line L has host address L x 64. Its table starts with entry i on stack
i mod 2 at slot i / 2, with a budget of 64 slots per stack.

The small build has one stack, so its 64 slots are all taken by the 64 entries and no slot is ever
free. We keep buckets 60 to 63 as dummies that hosts never touch. Before each migration the region
is disabled and one dummy is pointed at the slot of each bucket about to move, which frees the
dummy's own slot as the target. The staging table then has every slot distinct, as the start check
requires, and the dummy is left alone on the old slot once its bucket has moved.

## Running

```
make -s -C dv/top_mig run BUILD=large    # or BUILD=small
build/top_mig/large/hbc_top_mig_tb +test=pointer_sweep +seed=1 [+long]
```

The model and the testbench are built apart under `build/top_mig/<build>/`, so a testbench edit
does not verilate the RTL again. The tests and their seeds are listed in
`dv/tests/cases/top_mig_tests.txt`. Each prints `PASS <name>` or `FAIL <name> <reason>`, and the
run ends with `N passed, N failed`. Names carry the prefix `top_mig_` in the large build and
`top_mig_small_` in the small build. An entry's plusargs, such as `+idle_close=1`, are passed as in
`dv/top`.

## Tests

| test | builds | stimulus | checked |
|---|---|---|---|
| eight_buckets | large | 10 buckets of a 4096-line region move to free slots of the other stack under the full random burst mix from port 0 and random traffic on the other ports | MIG_STATUS, INT_STATUS[1], CNT_MIG_LINES = buckets x 64, TABLE and STAGING, read-back of the whole region |
| same_cycle_rw | both | MIG_STATUS and MIG_PTR are polled, and an AR and an AW to the line at the pointer (or one or two above it) are issued in one cycle | same-cycle handshakes counted, every read against the model, read-back of the moved buckets |
| pointer_sweep | both | one bucket of a 1024-line region moves back and forth, with a host write to offset 0 and to offset 5 one cycle later in every run, from 6 cycles before the start to 10 cycles after the pointer passes the line | the write is read back after its B, and the handshake cycle is checked against the intended one |
| hot_at_postpone_limit | both | heavy traffic with REF_TREFI 400, then the stack crosses the hot threshold at a spread of offsets from the tick, and cools again | HBM model bounds in every cycle, THERM_STATUS, refresh counters |
| swap_region_full | both | every slot of the budget is in use except one hole | a target in use is refused with code 2, two entries on one slot with code 1, INT_STATUS[2] and irq, then two accepted migrations through the hole under traffic |
| two_bucket_swap | both | A to a free slot, B to A's old slot, A to B's old slot, with traffic to A and B | tables after each step, read-back of the whole region |
| staging_write_busy | both | STAGING, MIG_REGION, MIG_CTRL, REGION_CFG and TABLE writes while a migration runs | PSLVERR on each, STAGING and MIG_REGION unchanged, the migration ends as loaded |
| reset_during | both | reset at 2 to 900 cycles after a start, under traffic | reset values of MIG_STATUS, CNT_MIG_LINES, INT_STATUS, MIG_REGION, TABLE and STAGING, then traffic to the moving buckets completes, and a final migration runs to its end |
| rate_cap | both | 6 buckets (384 lines) to the other stack in the large build and 4 (256 lines) within the one stack in the small build, at the reset rate cap, alone and under full host load, and the same load without a migration | copy lines per cycle and host beats lost, each at most 10% of one port |
| auto_hot | large | CTRL[1] set, stack 0 hot and stack 1 cool, then both cool | every table read matches the expected sequence of rebalancer steps, the floor holds, entries return to the home shares, and the data is read back |
| auto_hot_wide | large | as auto_hot with budgets of 128, stack 0's entries in slots 96 to 127 and stack 1's in slots 64 to 95 | as auto_hot, with the 7-bit slot field read back. A rebalancer that dropped slot bit 6 would see slots 0 to 31 of stack 1 as used and move entries to 32 and up |
| sw | small | three software migrations of four buckets between slots of the one stack, under traffic | as eight_buckets |
| status_walk | both | three buckets move at a MIG_RATE cap of 8/256 lines per cycle while MIG_STATUS and MIG_PTR are polled in turn | a second start refused, busy at once, buckets lowest first, the pointer rising from 0 to the bucket's end, the copy within the cap |
| auto_no_slot | large | CTRL[1] set with stack 0 hot, region 0 with no free slot on stack 1 and region 1 with eight | region 1 reaches the table of two rebalancer steps, region 0 unchanged, INT_STATUS[3] and irq, CNT_MIG_LINES |
| write_twice | both | every line of 8 moving buckets (4 in the small build) written twice across the migration, bytes 0 to 39 and then 24 to 63, the second after the first one's B | read-back of the whole region |
| first_line_hammer | both | three migrations that each move bucket 0, its neighbours 1 and 2 (and 3 in the large build) and one more. Port 0 keeps line 0 busy from 300 to 800 cycles before each start until 300 to 600 cycles after its end, with full and partial writes, narrow, WRAP and FIXED bursts, INCR and WRAP bursts over lines 0 to 7 with IDs 0 to 3, and reads | at least 10 write handshakes to line 0 before, during and after each migration, every read against the model, read-back of lines 0 to 7 and the moving buckets after each round and of the region at the end, the migration properties on line 0 |
| start_past_budget | both | STAGING written while MIG_REGION names region 1 (budget 128) with entry 5 at slot 110, then MIG_REGION set to region 0 (budget 96) and MIG_CTRL written, then entry 5 at slot 95. In the large build region 0 is then disabled, its stack 0 budget lowered to 16 and the region enabled, and the rebalancer runs one visit with stack 0 hot | code 3, INT_STATUS[2], the tables and the region read back unchanged, the second start taken and the region read back, the start result against the register model's start check, and in the large build the table of one rebalancer step with INT_STATUS[2] clear and MIG_STATUS[2:1] = 0 |
| router_hot_mig | both | region 0 of 2048 lines moves 4 buckets (3 in the large build) at MIG_RATE 128 while port 1 (and port 2) hold the PC of the first bucket's old location full and port 0 runs random traffic on the region | MIG_STATUS, INT_STATUS[1], CNT_MIG_LINES, TABLE and STAGING, read-back of the region, copies on the hot PC |
| end_edges | both | one bucket of a 1024-line region moves at MIG_RATE 1023, replayed from the same seed in new benches that differ only in their register accesses near the end, on an enabled and on a disabled MIG_REGION | TABLE, MIG_STATUS and INT_STATUS read back to back with both parities give the swap edge w, the busy clear at w + 2 and bit 1 at w + 3; STAGING, MIG_REGION, MIG_CTRL, REGION_CFG and TABLE writes ending at every edge from w - 1 to w + 4 are refused up to w + 2 and taken after; the column commands of every run must match |
| router_mig_read_pass | both | region 0 of 4096 lines starts 15 lines into a 16-line column group, so offset 0 of a bucket is alone on its PC. 4 buckets whose offset 0 is on one PC move at MIG_RATE 128 while port 1 holds that PC full with writes to one bank, one in flight at a time, with tWR at 40. Host traffic keeps off the moving buckets, their old PCs and the hot lane. The small build has a budget of 128 and no dummies | a copy read to another PC issued while the hot PC holds only hot writes and the offset 0 copy read is not queued, in at least half of the buckets, that copy read queued by the second entry the PC frees after it, every copy read after that of the line four below it, MIG_STATUS, INT_STATUS[1], CNT_MIG_LINES, TABLE and STAGING, read-back of the region |

swap_tail and swap_stream sweep host writes across the table swap. swap_stream also leaves host
requests waiting in stage 3 of the map across the swap and its two-cycle tail, and
`cov_reread_at_swap` counts each one that then leaves with the current entry it read again after the
swap. The map testbench in `dv/mig` leaves the cover module out, so the count comes from the top
level alone. On seed 1 it is 11 in the small build and 5 in the large. With the reread removed from a
copy of the map, swap_stream fails in the small build. A write that waited across the swap goes to
the slot the bucket left, a later read misses it, and the map checker's entry assertion fires.

## Measurements

`rate_cap` reports the copy rate over the whole migration as lines per cycle, from CNT_MIG_LINES and
the cycles between the start and the first MIG_STATUS read with busy clear. The target is 0.10
lines per cycle, which is 10% of one port's bandwidth on both R and W because each copied line is
one read and one write. The host figure is the drop in R and W beats per cycle, summed over all
ports, between two runs of the same offered load on the same seed, one with the migration running.
Each figure prints MET or MISSED, and a missed one fails the test. A host figure that rises by more
than 0.05 beats per cycle with the migration running means the two runs did not see the same load,
and it fails as well.

In the small build the host figure on the listed seed is W 0.090 beats per cycle against the 0.10
limit. On seeds 2 to 4, which are not in the list, it was between 0.002 and 0.074 for W and 0.001
and 0.075 for R, so the figure moves by most of the limit from seed to seed.

## Limits

- The migration properties watch one line per checker instance. One instance watches device line 0,
  which is region line 0, from reset on, and the other the first line copied. Only
  `first_line_hammer` aims traffic at line 0 across its copy. Writes held across the copy are
  counted once per copy (`write_during_copy_seen`), not one by one.

- The hold, the fence and the epoch are not visible at the ports, so the sweep aims at them only
  through timing. The pointer is polled over APB, which resolves it to about three cycles.
- In the small build the dummy buckets leave four of the 64 buckets untested, and at most four
  buckets move in one migration.
- The rebalancer never moves an entry into slots 64 to 127. Each move takes the lowest free slot
  of the target stack, and with at most 63 of the region's entries there one of slots 0 to 63 is
  always free. auto_hot_wide therefore reaches those slots only as the sources of moves, in host
  traffic, and as slots in use on the target stack that a 6-bit compare would take for slots 0
  to 63.
- `hot_at_postpone_limit` lowers the limits (1 with no pull-in, then 2 with a pull-in of 1) to put
  every bank of the stack at its limit at once. Random traffic alone never keeps every bank busy
  long enough to reach the default limit of 8.
