# Rebalancer walk testbench

The testbench drives `hbc_rebalancer` with automatic mode on through the flat-port wrapper
`hbc_rebal_tb.sv`, with the bound checker of the unit compiled in. It sets the temperature codes,
REBAL_CTRL, REBAL_INTERVAL, the enable, slot budget and home share of every region and the current
tables, and it watches the staging writes, the start and the no-free-slot report. A small model of
the migration engine answers every start the way the Migration section of the interface
specification describes it: busy from the cycle after the start, the start check, the swap of the
staging table into the current table and busy low two cycles later.

Run it with `make run` (both builds) or `make run-large SEED=n ARGS=--test=in_turn`. Setting
`REBAL_TRACE=1` prints every visit.

## Model

`walk_model.h` holds the walk as the Migration section and the register tables state it, written
without the RTL. For one visit of a region it gives the source and target stack, the number of
entries to move and whether the visit must report that the target has no free slot:

- one stack hot and the other not: from the hot stack, up to the step, never below the floor share,
- no stack hot: from the stack above its home share to the one below it, up to the step and no
  further than the home share,
- both stacks hot, or one stack only: nothing,
- the moved entries are the lowest-indexed entries of the source, each to the next lowest slot below
  the target's budget (128 at most) that no entry of the region uses on that stack,
- a target with no free slot leaves the region as it is and reports.

Every visit the bench sees is checked against it:

- A visit that moves writes all 64 staging entries of one region once each and then starts, never
  in the cycle of a write. Unmoved entries repeat the current table. The staging table passes the
  engine's start check.
- The moves and the report match the model for some state of the inputs between the point where
  the walk last had to decide (the end of the last visit, the end of a migration, automatic mode
  turned on or reset) and the end of the visit. A visit that moves nothing writes nothing.
- Nothing comes out while a migration runs or with automatic mode off in the cycle before, and no
  start comes in a cycle with automatic mode off or with its region disabled.
- Visits keep one turn per enabled region, a region that must act is not passed over, and a region
  that must act gets a visit within one more turn than there are enabled regions.
- Where a walk comes to rest, the table reached and the number of visits taken are those of the
  model repeated from the starting table.
- The hot flag and THERM_STATUS code follow the pins four cycles later.

## Tests

| test | builds | stimulus | checked |
|---|---|---|---|
| hot_to_floor | large | seven settings of step (0 to 64), floor share (0 to 70), home shares and budgets (48 to 255), each on a random region: both cold, stack 0 hot, warm inside the hysteresis, both cold, stack 1 hot, both hot, both cold | the tables of every visit, the floor share, the return to the home shares, no visit at rest, warm or with both stacks hot |
| target_slots | large | twelve targets: scattered slots, a budget cut under slots in use, budgets of 0, 32 to 40, 128, 129, 130, 200 and 255, fewer free slots than entries to move, a step of 100 and 127 | each moved entry at the lowest free slot, a report at every visit once the target is full and the table unchanged |
| interval | large | a region with a full target at REBAL_INTERVAL 3, 150, 257, 1000 and 2048, then beside two regions at their floor at 400 and 1111 | reports at one steady period, from one to one interval plus 100 cycles per turn, and one report per three turns with three regions |
| in_turn | large | two rounds of three to eight regions with random tables, budgets, home shares, step and floor, one stack hot and then both cold, engine busy 80 to 300 cycles | every region's own sequence of tables, one turn per region, no region passed over |
| busy | large | migrations of 500 to 1,800 cycles at REBAL_INTERVAL 600, then four software migrations of three to eight intervals that swap another region's table, with automatic mode turned on while they run | nothing while busy, the swapped table used by the next visit |
| visit_cut | large | automatic mode off, a reset, or the region disabled and loaded again, in the table scan, at the first, a random, the 63rd and the 64th staging write and at the start | no start after a cut, the next visit writes all 64 entries, the walk carries on from the tables as they stand |
| random | both | 240,000 cycles of random codes, region setups and tables, step and floor, automatic mode, interval, software migrations and resets | every visit against the model, at least 20 moving visits and 3 reports in the large build |
| one_stack | small | every region enabled or not, home shares from 0 to 64, the stack hot and cold | no staging write and no start |

## Cases checked by a weaker rule

The Rebalancer visits section of the interface specification gives the result in these cases, but
the model and the bench check only the weaker rule below. The bench prints what the design did in
each as a `left open` line in the log, and these lines are not checked.

- Whether REBAL_INTERVAL runs from one visit's start to the next or from the end of a visit, and
  whether it runs while a migration is busy. A gap of k turns may lie anywhere from k intervals less
  100 cycles to k intervals plus 100 cycles per turn, the length of the last visit and the busy
  cycles between. Only a gap shorter than one interval less 100 cycles fails.
- A target with fewer free slots than entries to move. Either the entries that fit move, with or
  without a report, or nothing moves and the visit reports.
- No stack hot with home shares that do not add up to 64, or with a home share below the floor
  share. Any move of the right shape up to the step (and up to the source's excess over its home
  share) is taken.
- A report from a visit with nothing to move and a full target, from a step of 0, and from the small
  build.
- The order of the 64 staging writes within a visit.
- A visit whose region is disabled, or whose inputs change, while it runs.

## Limits

- The region geometry and stack bases are fixed in the wrapper, because the walk works in table
  entries and slots. THERM_CTRL stays at its reset values.
- The engine model is never faster than a start check (70 cycles busy). A start that the engine
  would refuse fails the test.
- A region is disabled for six cycles while the bench loads it, where software over APB takes far
  longer.
