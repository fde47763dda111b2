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

`walk_model.h` holds the outcome of one visit as the Migration and Rebalancer visits sections and the
register tables state it, written without the RTL. For one visit of a region it gives the source and
target stack, the number of entries to move and whether the visit reports that the target has no
free slot:

- one stack hot and the other not: from the hot stack, up to the step, never below the floor share,
- no stack hot: from the lowest stack above its home share to the lowest one below it, up to the
  step, the excess and the shortfall, with no floor share,
- both stacks hot, one stack only, or nothing to move: no write and no report,
- the moved entries are the lowest-indexed entries of the source, each to the next lowest slot below
  the target's budget (128 at most) that no entry of the region uses on that stack,
- a target with fewer free slots than entries to move takes as many as fit, with no report, and a
  target with no free slot leaves the region as it is and reports.

`visit_model.h` runs the visit timing of the Rebalancer visits section beside the design, cycle by
cycle, and gives the exact rebalancer outputs of every cycle. Cycle n is the one that edge n ends:

| step | cycle |
|---|---|
| idle cycles with automatic mode on and no migration running are counted, and the count returns to 0 with automatic mode off | every idle cycle |
| a visit begins, at the next enabled region after the one visited last (the lowest after reset), with the hot flags of this cycle | n, where the count reaches REBAL_INTERVAL (0 acts as 1) |
| the 64 current entries are read | n + 1 to n + 64 |
| the move is chosen with REBAL_CTRL of this cycle, and a visit with nothing to move ends | n + 65 |
| the free slots are counted | n + 66 |
| a visit with no free slot on the target ends | n + 66 |
| the no-free-slot report, in a cycle that is counted | n + 67 |
| staging entries 0 to 63 in index order, one per cycle | from n + 68 |
| the start | s, the cycle after the 64th write |
| three cycles of waiting | s + 1 to s + 3 |
| the count begins again, and after a start that was made it holds until the migration has ended | from s + 4 |
| a visit is dropped when automatic mode is off, a migration runs or its region is disabled in cycle c, and it ends at edge c. The staging write due in cycle c is made, and no write or report follows | any cycle c from n + 1 to the one before the 64th write |
| the count after such a drop | from c + 1 |
| a drop for the same reasons drops only the start, so the 64th write is made and the waiting follows as after a start | the cycle of the 64th write or s |

The moved entries take the target's free slots in ascending order. Before the write of each moved
entry the walk pauses one cycle for every slot in use between the free slot taken last and its own,
so an unmoved entry is written with the pauses of the moved entries before it and no others. The
report cycle is outside the visit, so no drop applies to it. The model keeps one state and gives
one output for every cycle, and the test fails in the first cycle in which the ports differ from it.

The model also counts the drops of every test by the point of the visit at which they fall: the
table scan, the choice (n + 65), the slot count (n + 66), the cycle before the first write of a
moving visit (n + 67), a staging write before the 64th, a pause of the slot walk, the 64th write and
the start. A drop at the choice or the slot count is counted by the outcome the visit would have
had (a move, a report, or at the choice nothing to move). The counts are printed on the result
line of each test.

The bench drives the register fields as ports of the wrapper. A value driven in cycle c is the
condition of cycle c, as after a register write with its access phase in cycle c - 1.

The bench also checks every visit as a whole:

- A visit that moves writes all 64 staging entries of one region once each and then starts, never
  in the cycle of a write. Unmoved entries repeat the current table. The staging table passes the
  engine's start check.
- The moves and the report match the model for some state of the inputs between the point where
  the walk last had to decide (the end of the last visit, the end of a migration, automatic mode
  turned on or reset) and the end of the visit. A visit that moves nothing writes nothing.
- Nothing comes out while a migration runs or with automatic mode off in the cycle before, and no
  start comes in a cycle with automatic mode off or with its region disabled.
- Where a walk comes to rest, the table reached and the number of visits taken are those of the
  model repeated from the starting table.
- The hot flag and THERM_STATUS code follow the pins four cycles later.

## Tests

Every test runs the visit timing in every cycle from its first reset.

| test | builds | stimulus | checked |
|---|---|---|---|
| hot_to_floor | large | seven settings of step (0 to 64), floor share (0 to 70), home shares and budgets (48 to 255), each on a random region: both cold, stack 0 hot, warm inside the hysteresis, both cold, stack 1 hot, both hot, both cold | the tables of every visit, the floor share, the return to the home shares, no visit at rest, warm or with both stacks hot |
| target_slots | large | twelve targets: scattered slots, a budget cut under slots in use, budgets of 0, 32 to 40, 128, 129, 130, 200 and 255, fewer free slots than entries to move, a step of 100 and 127 | each moved entry at the lowest free slot, a report at every visit once the target is full and the table unchanged |
| interval | large | a region with a full target at REBAL_INTERVAL 3, 150, 257, 1000 and 2048, then beside two regions at their floor at 400 and 1111 | reports at the period of the visit timing, one interval per region, 65 cycles per quiet visit and 66 for the reporting one |
| in_turn | large | two rounds of three to eight regions with random tables, budgets, home shares, step and floor, one stack hot and then both cold, engine busy 80 to 300 cycles | every region's own sequence of tables, one turn per region, no region passed over |
| busy | large | migrations of 500 to 1,800 cycles at REBAL_INTERVAL 600, then four software migrations of three to eight intervals that swap another region's table, with automatic mode turned on while they run | nothing while busy, the swapped table used by the next visit |
| visit_cut | large | automatic mode off, a reset, or the region disabled and loaded again, from a cycle in the table scan, from the cycle after the first, a random and the 63rd staging write, from the start and after the start (a region disable once the migration has ended) | no start after a cut, the count again from c + 1 or s + 4, the next visit writes all 64 entries at the time the visit timing gives, the walk carries on from the tables as they stand |
| visit_drop | large | one region set up to move, to report a full target or to rest, with its target at slots 0 to 15 so that the walk pauses 16 cycles before entry 0 moves, and its visit dropped by automatic mode off, the region disabled or a migration at each of the 11 counted kinds of drop, every kind with every cause | every cycle against the model, the drop counted at the kind aimed at, and at least one drop of each kind |
| random | both | 360,000 cycles of random codes, region setups and tables, step and floor, automatic mode, interval, software migrations and resets. After 20% of the random events a visit is dropped by automatic mode off or its region disabled, at the next drop point in turn: scan, choice, slot count, n + 67, a write, a pause, the 64th write and the start (scan and choice only in the small build) | every visit against the model, at least one drop at each point aimed at, at least 20 moving visits and 3 reports in the large build |
| one_stack | small | every region enabled or not, home shares from 0 to 64, the stack hot and cold | no staging write and no start |

In visit_cut only the region disable shows when the count begins again. With automatic mode off
the count stays at 0, and a reset starts the walk afresh. The cycle after the 63rd write is the
cycle of the 64th write unless entry 63 is a moved entry with pauses before it. A copy of the model
that counts again from s + 3 or from s + 5, or that ends a drop in the cycle of the 64th write like
an earlier drop, fails visit_cut in every seed from 1 to 11. On seed 1 a copy that makes no
staging write in the cycle of an earlier drop fails visit_cut, visit_drop and random, and one that
keeps the report of a visit dropped at its choice or slot count fails visit_drop and random.

## Cases checked by a weaker rule

The small build has one stack, so no visit there has an output. Its visit timing is seen only as
the absence of every staging write, start and report.

## Limits

- The region geometry and stack bases are fixed in the wrapper, because the walk works in table
  entries and slots. THERM_CTRL stays at its reset values.
- The engine model is never faster than a start check (70 cycles busy). A start that the engine
  would refuse fails the test.
- A region is disabled for six cycles while the bench loads it, where software over APB takes far
  longer. An aimed drop disables the region or clears automatic mode for 1 to 20 cycles.
- The migration that drops a visit in visit_drop is driven into `mig_busy` with automatic mode on.
  MIG_CTRL is refused in automatic mode, so at the top level no migration can begin during a visit.
- The random test aims at points and not at outcomes, so its drops at the choice or slot count of
  a reporting visit are few (none in some seeds). visit_drop makes them in every run.
