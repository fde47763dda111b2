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
| burst_lowered | a full count at burst 15, then burst 1 and rate 1 before the start: the count is clipped, so at most two starts in 400 cycles |
| rate_zero | rate 0 with three lines of tokens held: exactly three starts, then busy with no more |
| burst_zero | a burst of 0 acts as 1 |
| refuse_shared_slot | two staging entries on one slot, code 1 |
| refuse_target_in_use | a swap of two buckets, code 2 |
| refuse_both | both faults, code 1 |
| nothing_moves | staging equals current, swap with no copies two edges after the check and the end two edges later |
| region_disabled | disabled region, swap with no copies at the same edges |
| reset_mid_check | reset during the start check |
| reset_mid_migration | reset after a random number of lines, then a full migration |
| back_to_back | a refused start and then a second migration from the swapped table, with the walk fields of the first kept through both checks |
| one_stack_high_slots | a region wholly on stack 0 with budget 128, ten buckets moving to free slots, most of them in 64..127, two of them equal to slots in use in their low six bits |
| one_stack_refusals | the same tables, code 2 for a target of 127 in use, code 1 for two entries on slot 90, then an accepted start |

The refusal tests, nothing_moves, region_disabled, back_to_back and one_stack_refusals step through the start check edge by edge. Busy, the result code and a refusal must change exactly at the 66th edge after the cycle of the start, and MIG_STATUS[13:8] and MIG_PTR must hold until then. After every migration the walk fields must show the last moving bucket and its line count.

Every test runs in both builds. Staging targets are drawn at random from the slots below the budget that neither table uses, so in the small build, whose current table fills slots 0..63 of its only stack, every moving bucket lands in 64..127. The engine itself does not see the budget, which the register block enforces on TABLE and STAGING writes.

## Address map around a swap or a start

A second testbench drives `hbc_addr_map` alone, with its bound checker, from a scripted migration state that follows the engine cycle by cycle. It builds and runs with the same `make run`, first as a host pipeline (`MIGRATION` 0) and then as the migration pipeline described below. Region 2 migrates and region 5 never does, and both have 16 offsets per bucket. Host reads and writes arrive in most cycles. The router input stalls for 0 to 10 cycles at every offset from 6 cycles before the event to 2 after it, so requests wait in stages 3 and 4 across the event. The bench computes each output's stack, PC, bank, row and column from the location formulas and compares them.

| test | what it covers |
|---|---|
| map_swap | The last bucket is walked with a hold, then done, the swap pulses and the two tail cycles follow. Requests go only to copied or held lines, so every one must end at its staging entry. |
| map_start | The staging table is written 1 to 8 cycles before the engine turns active with no hold, the pointer at 0 and a stale bucket. Nothing is copied, so every request must end at its current entry. |
| map_large_region | Region 2 is 2^12, 2^14, 2^17 and 2^20 lines in turn, with no migration, so bucket offsets are up to 14 bits and several of their bits fold onto one bucket bit. Every request must end at its current entry. |
| map_high_rows | Region 2 is 2^14 lines at a random stack base in each of six runs, with the top row bit of the base set in every second run, so every row bit enters the PC and bank folds. Every request must end at its current entry. |

The swap and start tests run 81 events each in both builds. The start test leaves far less time between the staging write and the start than the register block allows, so it checks the map alone and not the register lock.

### Migration pipeline

The testbench is also built as the engine's map pipeline of `hbc_top` (`MIGRATION` 1, `HAS_DATA` 1), in both builds. That pipeline has a copy read and a copy write channel per stack and ignores the hold and the done bits. It takes the staging entry only when the engine asks for it with `in_use_staging`, which the engine sets on its copy writes. The bench expects the staging entry when the flag is set and the line is in the region of the staging table (`cfg_mig_region`, region 2), and the current entry otherwise. A read must leave on channel 0 of its stack and a write on channel 1. The ready of each channel is drawn on its own, so a request often waits while the other channel of its stack is ready. In every build the bench also compares each output line with the data sent with the request.

| test | what it covers |
|---|---|
| map_engine_choice | Eight rounds at each region size from 2^10 to 2^20 lines, with new tables each round and full stalls of 1 to 10 cycles now and then. The flag is random on requests to regions 2 and 5, and three requests in ten pair it against the direction (a read with the flag, a write without). The bucket, pointer, hold and done bits of the migration state are drawn again every cycle and must have no effect. The engine stays active on region 2, because the map checker takes the staging entry only while it is. |
| map_engine_swap | The timeline and stalls of map_swap, with the engine's requests. A flagged request must end at its staging entry, which the swap leaves as it is. An unflagged request goes to a moving bucket only from the first cycle with the new current table, and must end at that table's entry. Before that cycle such a request is sent flagged. |

Each of the two tests counts the kinds of request that left the map and fails if one never did: flagged and unflagged requests to moving buckets, flagged requests to region 5, flagged reads, unflagged writes, waits on a channel while the other one of its stack was ready, and, in the swap test, requests in the map across the swap.

The swap test avoids unflagged requests to moving buckets before the swap because their entry depends on the cycle. Such a request that reads its entries in the cycle before the swap and leaves stage 4 in the next one carries the old current entry, which the map checker flags. The engine never has a copy read in the map at a swap, because the swap follows the admission of the last copy write.
