# Migration engine testbench

The testbench drives `hbc_migrate` alone, with its bound checker, from C++ models of the migration map pipeline, the stack routers and two host map pipelines. Run it with `make run` (both builds) or `make run-large SEED=n`.

The models work as follows:

- the migration map accepts requests with a random `map_ready`, stamps the epoch two cycles later and fixes the location from the current or staging entry,
- each router admits copy reads and copy writes after random delays, one per channel and stack per cycle, so admissions reorder across stacks,
- a copy read takes the line from the bench memory when it is admitted and returns it 2 to 20 cycles later,
- the host read and write pipelines read both entries in stage 3, choose in stage 4 against the cycle's `mig_state`, read the entries again while held, and apply or check data at admission,
- `epoch_busy` comes from the models' own in-flight requests plus random phantom traffic that stretches the fence,
- `mig_swap` copies the staging table into the current table at that edge.

Expected values come from these models and the choice rule, never from the design. Every cycle the bench checks that a started line is held until its copy write is admitted, that no line chooses its new location before then, that no started line chooses its old one, that a copy read comes only after a cycle in which every source was clear of the old epoch, and that a line starts only with a token in its own token count. At the end of a migration it checks that every moving line was copied exactly once from its old to its new location with the data read, that the swap came once after the last admission, that the engine stayed active with every bucket done for two more cycles, and that every line of the region holds its latest data at its final home.

## Tests

| test | what it covers |
|---|---|
| eight_buckets | 8 moving buckets at the default rate, host traffic aimed at the pointer |
| fast_rate_reorder | 12 buckets, rate 1023, slow and reordered admissions |
| slow_fences | heavy phantom traffic on every epoch source, 32 lines per bucket |
| rate_bound | fast pipeline, rate 12 and burst 6, starts bounded by burst plus rate |
| burst_zero | a burst of 0 acts as 1 |
| refuse_shared_slot | two staging entries on one slot, code 1 |
| refuse_target_in_use | a swap of two buckets, code 2 |
| refuse_both | both faults, code 1 |
| nothing_moves | staging equals current, swap with no copies |
| region_disabled | disabled region, swap with no copies |
| reset_mid_check | reset during the start check |
| reset_mid_migration | reset after a random number of lines, then a full migration |
| back_to_back | a second migration from the swapped table |
| one_stack_high_slots | a region wholly on stack 0 with budget 128, ten buckets moving to free slots, most of them in 64..127, two of them equal to slots in use in their low six bits |
| one_stack_refusals | the same tables, code 2 for a target of 127 in use, code 1 for two entries on slot 90, then an accepted start |

Every test runs in both builds. Staging targets are drawn at random from the slots below the budget that neither table uses, so in the small build, whose current table fills slots 0..63 of its only stack, every moving bucket lands in 64..127. The engine itself does not see the budget, which the register block enforces on TABLE and STAGING writes.

## Address map around a swap or a start

A second testbench drives `hbc_addr_map` alone, with its bound checker, from a scripted migration state that follows the engine cycle by cycle. It builds and runs with the same `make run`. Region 2 migrates and region 5 never does, and both have 16 offsets per bucket. Host reads and writes arrive in most cycles. The router input stalls for 0 to 10 cycles at every offset from 6 cycles before the event to 2 after it, so requests wait in stages 3 and 4 across the event. The bench computes each output's stack, PC, bank, row and column from the location formulas and compares them.

| test | what it covers |
|---|---|
| map_swap | The last bucket is walked with a hold, then done, the swap pulses and the two tail cycles follow. Requests go only to copied or held lines, so every one must end at its staging entry. |
| map_start | The staging table is written 1 to 8 cycles before the engine turns active with no hold, the pointer at 0 and a stale bucket. Nothing is copied, so every request must end at its current entry. |
| map_large_region | Region 2 is 2^12, 2^14, 2^17 and 2^20 lines in turn, with no migration, so bucket offsets are up to 14 bits and several of their bits fold onto one bucket bit. Every request must end at its current entry. |

The swap and start tests run 81 events each in both builds. The start test leaves far less time between the staging write and the start than the register block allows, so it checks the map alone and not the register lock.
