Known issues
============

These are the targets the block misses, the tests that fail and stay in the suite, and the
weaknesses we know of, each with its reason. A listed failing test is named in
``dv/known_failures.txt`` with the checks it is expected to fail.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - issue
     - reason
   * - The PC scheduler with its refresh slice is 10,631 cells against the 6,000 target (``make synth-pc``).
     - The refresh timers counting up as ages took it from 10,583 to 10,631 cells. Idle row close took it from 10,074 to 10,583 cells, and the build with IDLE_CLOSE 0, where every idle-close term is a constant, maps to 10,363, so the option costs between 220 and 509 cells and the rest is mapping variation that we could not explain (an equivalence check of that build against the RTL before the change did not finish). Before idle close, this was the fourth structure (14,727, then 11,641, then 8,937, then 10,211, 10,271 after the aged PRE was freed from the bank-group ACT spacings, and 10,074 after tRCD was ended by the newest ACT of each bank, a change that mapped 64 cells larger in the timing unit alone, so the drop is mapping variation). The open row of every bank, the ACT compare across the queue that replaced the row links, the per-bank precharge rule and the oldest-request rules added about 1,300 cells, and the two levers that paid (binary bank compares, the enqueue registered a cycle before the queue) took back about 560. Mapped alone the timing unit is 2,112 cells and the refresh slice 860, so the queue, age matrix, selection and glue are over 6,000 by themselves. An independent recompute of the new parts' budget came to the same conclusion. ``doc/architecture.rst`` has the budget with each part measured.
   * - p99 read latency with hot refresh at partial load is 27% above refresh off at half load, 34% at 0.4 load and 16.5% at 0.7 load in the large build, and 18% at 0.4 load in the small build, against the 15% target.
     - This is the refresh-duty floor of the design review (finding 13). About 8% of reads find their bank in tRFCpb. The half-load figure was 21% and the 0.7 point was met before the open-row hits and the per-bank precharge rule went in. The large build's perf_half_p99 and refresh_spread_p99 fail on it and are listed in ``dv/known_failures.txt``. Its 0.7 point got worse, from 15.6% (104 against 90 cycles) as listed before the R pick from the last winner to 16.5% (106 against 91) with it, but the large build was not run with the earlier pick on the same tree, so the share of the pick in that change was not measured. In the small build perf_half_p99 passes (112 against 100 cycles, +12.0%) and the 0.7 point of refresh_spread_p99 passes (+5.7%). Its 0.4 point got worse with the R pick from the last winner, from 17.0% to 18.2% above (104 against 88 cycles) on the listed seed, which passed before the router window (+13.3%), but on seeds 1 to 9 it was 15.6% to 20.7% before the window and 10.9% to 19.3% with it, so small.refresh_spread_p99 is listed too. The p99 pairs run with open page. Idle row close lowers p99 with refresh off more than with refresh on (small build: perf_half_p99 +19.5% and refresh_spread_p99 +31.2% and +18.1% with it on), so it does not help this target.
   * - The small build sustains R 0.735 and 0.741 and W 0.367 and 0.370 beats per cycle on its two ports at full load with hot refresh and idle row close on, against the 0.9 and 0.45 target.
     - small.perf_full fails on it and is listed in ``dv/known_failures.txt``. Its p99 at full load is met. Two changes were built and measured, and a third was tried. Before them the rates were R 0.622 and 0.660 and W 0.311 and 0.329. The router window (two admissible entries and a skid register per channel) gave R 0.689 and 0.693 with open page, and idle row close took that to 0.735 and 0.741. Each small-build read channel carries both ports' reads to the one stack, so it must be admitted about 0.9 times per cycle, and with 8 PCs per port each 8-entry queue carries twice the large build's load. With the window and idle close, the router checker still counts a read channel blocked in 27% of cycles, and a probe on a copy of the RTL found no admissible entry in about 19% of cycles (both window entries at PCs whose queues are full) and a lost PC arbitration in about 8%. A window of 3, 4 and 8 entries, built on a copy and not shipped, gave R 0.757 to 0.768, 0.781 to 0.787 and 0.800 to 0.807 with idle close, and the depth-4 router mapped to 66,185 cells against 44,140, so the window stays at two. Write watermarks from 2 to 8 and longer write batches gave no gain, and even with tRCD, tRP, tRAS, tRC, tRTW and tWTR at their minimum the rate stayed near 0.82 (probes on copies). The remaining limit is the service rate of the 8-entry schedulers at twice the large build's load per PC, and a faster scheduler was not built.
   * - A block reset keeps the DRAM's refresh allowance only after software has idled the block for N cycles, 1.5 ms at the reset values, and not at all at a REF_TREFI below 1,026 or at 0 or 1 modulo 32.
     - The owed counts restart at 0, and the recovery alone (1,026 cycles) is longer than the hot tick period, so every bank must be pulled in by K refreshes at the reset (3 at the reset values). Pull-ins are paced like every unforced REFpb, so an idle PC gains only T / P - 16 refreshes per tick period on its ticks, and none where REF_TREFI modulo 32 is 0 or 1. Below 1,026 the pace period is under 32 cycles or gives no gain. The interface specification (Reset with the DRAM kept) gives the rule and its limits, and N, K, the 1.5 ms and these REF_TREFI values are computed from its formulas with the register reset values. A shorter wait needs faster pull-in in an idle PC, an RTL change to the pace that was not made. Restarting the credits at the postponement limit would not remove the wait, because at the hot rate a bank at its limit at the reset passes it during the recovery. reset_keep_rule_hot and reset_keep_rule_normal put one bank at the limit when traffic stops, so a start with every bank of a PC at the limit, which no test sets up, is covered by the derivation only. The bound takes the temperature as steady from the reset to the first refreshes after it, and a change in that interval was not analysed. Without the rule, reset_keeps_dram sees real owed counts up to 13 against the limit of 8 in both builds.
   * - With a tick period under 8 x tRFCpb more forced REFabs occur.
     - The two shared refresh timers allow two REFpbs in flight per PC.
   * - A bank that a row-hit stream keeps busy is refreshed only by forced REFabs, which stop the whole PC for tRFCab.
     - Per-bank refresh takes idle banks only, as the refresh engine item of the Units list of the requirements gives it (round-robin over idle banks, forced all-bank refresh when credits run out), so a bank with queued requests is never chosen and reaches its postponement limit. In row_hit_refresh_due every one of the 10 refreshes of the streamed bank was a REFab, in both builds. Closing that bank early for a REFpb was not built.
   * - Write batches are short under random traffic.
     - In the large build perf_full averages 1.72 WRs per write batch (1.53 to 1.91 per PC), because the scheduler also enters write mode whenever no read is eligible, often with only a few writes queued, and returns to reads at the low watermark (2 queued writes in the large build). The large build meets the bandwidth target with it. In the small build, which misses that target, write watermarks from 2 to 8 and longer batches gave no gain (probes on copies), so batching is not the cause there. No figure of the requirements bounds the batch length, so the test reports it without a bound.
   * - The crossing to the hot rate with every bank at its postponement limit is reached only with the limit lowered.
     - top_mig_hot_at_postpone_limit sets the postponement limit to 1 (and then 2), which puts all 512 banks at the limit in 5 of 20 crossings. At the reset limit of 8 traffic never holds every bank that long, so the crossing at the full limit is not run.
   * - Formal depth is short of some cases.
     - The migration proofs start after a simulated reset and software start, in a region of two lines per bucket (below the smallest size the register block takes) that moves one bucket into the only hole of a full region. With any host traffic they end at step 12, after the first copy read and before its copy write. The copy write, host requests after it and the table swap (step 20) are reached at depth 22 only with one host write or one host read in the run, so write_before_copy_to_old and read_before_copy_to_old, which compare two host requests, stop at step 12. A walk over several moving buckets is checked in simulation only. The scheduler proofs are bounded: timing, recovery and refresh allowance at depth 36 (one pair of ticks), issue, address and same-line order at depth 16, the internal invariants at depth 18, and the scheduler is proved with 4 banks, not 16. The oldest request's service bound is checked in formal only at the smallest timings (63 cycles, depth 74, ``formal_sched_progress``). At other timings it is checked in simulation only.
   * - The postponement limit holds only while REF_TREFI / 2 is at least tRFCab and the forced refresh time F, a PC whose banks stay busy serves requests only while it is at least F + tRFCab + max(tRCD, 3) + 1, and the block does not check the timing registers against either.
     - The interface specification (Refresh) gives F = NUM_BANKS + 1 + max(tRFCpb, tRREFD, tRC, tRP + max(tRAS, tRCD, WL + 2 + tWR, tRTP)), 81 cycles at the reset values against a hot period of 780. The formal run with every timing free that broke the limit (REF_TREFI 32, tWR 3, tRP 4) has F = 18 with its 4 banks. sched_forced_refresh_time keeps the limit with F equal to the hot period and breaks it one cycle past, for every term but tRFCpb. Since a REFpb that takes a bank off the limit cancels the forced refresh, the tRFCpb profile reaches 45 of its 48 cycles and no REFab at the bound, so that term of F is no longer shown to be reached. Settings at the second bound leave such a PC one ACT and one column command per hot period. Below it the PC can stop serving altogether. A trace of the tRFCab profile of sched_forced_refresh_time (F 37 and tRFCab 48, the hot period) shows 394 REFabs and no ACT after the first of them, in both builds.
   * - No test shows when a tick enters the HBM command model's owed counts.
     - Every top-level test checks that each PC's recovery PREA is registered at the edge at which its stack's tick model stops holding the tick counter, and the thermal bench checks the tick generator against the tick model in every cycle, so the model's ticks fall on the block's own edges. A tick model started one edge early or late fails at the first recovery (run with one_pc_single, reset_recovery and refresh_pace). The owed count takes each tick from the next cycle on, as the Refresh section gives it, but owed counts that took the tick one edge earlier passed reset_recovery, refresh_pace, refresh_hot, row_hit_refresh_due and refresh_round_robin in the small build, and one edge later passed those and refresh_spread, phy_ready_drop and tick_hot_late. A tick only ever lets the block refresh more, and pull-in keeps one refresh of margin, so the block's commands never come within a cycle of either bound. Only a REFab that reaches the PHY exactly at the next tick would show the early side, and that needs a forced refresh of exactly F cycles at a tick period of F, which no top-level test sets up.
   * - In the top-level benches each migration property instance watches one line.
     - One instance watches the first line the engine copies, from its copy read on, and takes few host writes in most tests. The other watches device line 0 from reset, and only top_mig_first_line_hammer aims traffic at it. A fault that misplaces writes to other lines is caught by the read checks and the map checker alone. Against the finished-bucket fault below, the first instance fired in 3 of the 9 top-level migration tests that fail in the large build and in 4 of the 6 in the small build, and the line 0 instance only in top_mig_first_line_hammer.
   * - Some top-level tests compare no read data, and the measurement tests compare little.
     - counters, idle_close_refresh_off, refresh_round_robin and the six sched tests read only lines that they never wrote, so the transaction-level model checks their responses but no data, and their minimum of compared beats is 0. In the small build they read 17 to 622 such beats each. The measurement tests read random lines that their writes seldom reach, and in the small build compared 3 (router_hot_pc) to 14 (refresh_spread) of 24,000 to 60,000 read beats. Writing every line before it is read would change the bank states that the order tests set up and the load that the measurements set, so it was not done.
   * - The transaction-level model takes a burst accepted before an EXTENT or OWNER write completes as decoded with the old tables, unless its handshake is in the cycle of the write.
     - The interface specification lets such a burst be decoded with either value, because it can wait in the AR or AW queue past the write. The model also revokes a burst in flight only when its address becomes illegal, not when its extent entry comes to name another device granule of the same port, which the line check at the ingress exit revokes as well. Both make the model stricter than the specification, so a test could fail on a correct design but not pass a wrong one. router_hot_fence keeps port 1 idle when its granule comes back for this reason, and fence_full_pool sends the new owner's bursts only from the completion on.
   * - Mutant row 9 is waived.
     - It changes only the reset value of the read tracker's ``id_q``, which is read only behind its entry's valid bit, so no simulation can see it. Its eqy proof did not finish one partition in 11 minutes, and the Yosys equivalence passes did not finish their first structural step on the read path in 10 minutes, so it is not claimed as equivalent. It is one of the two waivers the requirements allow.
   * - The four scheduler rows of the mutant table were drawn on the changed RTL with the shares of the RTL before the change.
     - The scheduler, timing, refresh and derived-timing files were under change when the shares were computed, so their rows (27 to 30) were drawn afterwards, one each as the shares gave. The shares were not computed again.
   * - Equivalent mutants are proved with the equivalence passes of Yosys and a SymbiYosys miter, not with eqy or mcy, which the requirements name.
     - eqy cut the register block into 8,549 partitions and needed about 36 minutes per proof on one core, so rows 33 and 34 could not be proved in CI with it. The passes that eqy itself builds on prove them in 64 to 95 s per build. Row 32 holds only in the block, so its miter assumes that every table entry's stack is below NUM_STACKS, which bound checker assertions check in simulation only (with PWDATA held from the setup to the access phase, as APB requires and ``a_pwdata_after_setup`` checks). The miter's lemmas name the map's stage registers, so a rename in the RTL breaks it until it is updated.
   * - Paths between units have no setup or hold sign-off.
     - Every unit is laid out and timed alone against 500 ps maximum input and output delays, so a path that leaves one unit through its output logic and reaches a register of the next through that unit's input logic is allowed up to 4,000 ps by the two runs. The register decode into the register tables and the APB read flop, the refresh tick generator between the rebalancer's hot flag and the schedulers, and the ``sched_timing`` register bank that fans out to every scheduler are such paths. The 30 ps minimum delays at every port let each layout check hold against a neighbouring register, but this composes only while the top-level clock tree brings the edge to a receiving unit no later than to the sending unit plus that unit's own clock latency, and no top-level clock tree is built. ``make sta-top`` times the large build's top level over timing models of its synthesized units, before placement with an ideal clock. It misses setup at the slow corner by 659.3 ps (TNS -82,058 ps over 320 endpoints) and meets the fast corner (+483.4 ps setup, +5.5 ps hold). Every failing endpoint is a PC scheduler input at the end of an unbuffered top-level net, a ``sched_timing`` bit into 64 schedulers (up to 291 fF) or ``cfg_refresh`` through the tick generator's ``tick`` into 32, whose drivers take 118 to 141 ps at the load of a unit run, so a top-level buffer tree is expected to close them, but none is built. The named combinational chains meet with the nets as they are (decode to tables to the APB read flop +1,166.9 ps, the hot flag through the tick generator +1,033.7 ps). The run has no wires and no clock skew, and a model's hold figures are optimistic, so it is no sign-off. A first run over the flat synthesized netlist (2,021,708 cells) was swamped by the unbuffered synchronized reset net, and OpenROAD's ``repair_design`` on it passed 10.4 GB without finishing. Registering every boundary, replicating the ``sched_timing`` bank or giving each port its neighbour's budget would change units that are laid out already, and was not done. ``doc/layout.rst`` (Constraints) gives the port constraints.
   * - The thermal pin bound is checked from the rebalancer's ports only.
     - The interface specification (Temperature) assumes that each ``hbm_temp`` bit reaches its first synchronizer flop within 0.5 ns. The layout constraint file sets this as a 500 ps maximum delay from the thermal pins, which the rebalancer's layout meets (the worst bit has 439 ps of slack at the slow corner) and ``make synth`` and ``make sta-top`` check before placement. The wires from the block's pins to the rebalancer are part of no layout, so their share of the bound is not checked.
   * - Not every unit has a finished layout on the current RTL, so ``make pnr-report`` fails and release 1.0 is not declared.
     - ``make pnr-report`` reads the layout records in ``syn/pnr/records`` and fails every layout of ``syn/pnr/units.txt`` that has no record or whose record no longer matches the RTL. The constraint file gained minimum port delays, a driving cell and a load, which made every record before it stale. The refresh tick generator, the rebalancer and the register decode and APB sub-blocks were laid out again under it and have current records. The PC scheduler and the register control, regions, isolation and tables sub-blocks have records made under the earlier constraints and are to be laid out again. Layouts made before records were kept stayed in the build folder of the machine that made them, which was not kept, so the ingress read and write paths, the data lane, the address map's read pipeline and the migration engine have figures in ``doc/layout.rst`` but no record, and are to be laid out again. Of these the ingress read path (R pick from the last winner) and the migration engine (the budget in its start check) have changed since. The map's write and migration pipelines, the drain and the stack router at the small build's size have no finished layout. The write pipeline's one run with the clock-pin keep-out came down to one short on M6 in detailed routing and was stopped there, and the migration pipeline's one run with the one-track pin settings was ended by the memory limit beside other runs. The register block is laid out by its sub-blocks because its tables keep their size in the small build (71,048 cells large, 56,797 small); its largest sub-block, the tables, maps to 39,401 cells. The stack router with its window and the urgent write rule (83,851 cells large) is to be laid out at the small build's 16 PCs (44,330 cells). A layout takes from a few minutes to three hours and up to 18 GB here, so they run one at a time. ``doc/layout.rst`` lists each run.
   * - The gate-level run in Verilator is two-valued.
     - Only the Icarus reset check propagates X. In Verilator every flop starts from a random value drawn from the seed, so a dependence on initial state shows only for the seeds run.
   * - The migration map pipeline has no swap tail.
     - A request that read its entries in the cycle before the swap leaves with the old current entry. This is safe only because the engine never has a copy request in the map at a swap, so the re-read of the migration pipeline is not tested.
   * - A REGION_CFG write that disables a region waits for the lines in flight of every port and every region, not only for those of the region it disables, and holds every ingress exit meanwhile.
     - The disable uses the fence of the extent and owner writes, which counts lines in flight per port and not per region, so that the change stays small. A disable under load therefore pauses the other hosts' lines for as long as the wait, like an EXTENT or OWNER write. A disable of MIG_REGION during a migration waits too before it is refused.
   * - An EXTENT or OWNER write, and a REGION_CFG write that disables a region, have no bound on their PREADY wait once PC queues are loaded or a write line in flight finds its lane's write pool full, and wait as long as a PHY is down if a line in flight targets a full queue.
     - The fence waits until every line already past an ingress exit is in its PC queue. fence_loaded measured up to 8 cycles in the large build and 7 in the small one (CI run at commit e126dc7). region_disable_rewrite measured up to 37 cycles in the large build and 38 in the small one for a disable behind one PC's full queue. fence_full_pool measured 836 to 872 cycles in the large build for a write line to an empty PC whose lane's pool another PC held through a forced refresh with tRFCab at 900 (seeds 316 to 318), and each write completed 3 cycles after the last data beat of the lane's first WR, which frees a pool line. The small build cannot fill a lane's pool while one of its PCs is empty. The wait is what makes the write safe, because a line checked against the old value that is still short of its PC queue would otherwise meet the new owner's requests out of order, or be placed by a mix of old and new region values, and a line cannot reach a full queue while its PHY is down. A bounded wait with an error response would leave software unable to tell when the granule or region is safe to reuse. So software must not make these writes while it holds a PHY down with host traffic queued, and a bus watchdog must allow for a forced refresh (tRFCab plus the queue's drain) when queues are loaded.
   * - A burst that is both malformed and aimed at another host's extent is logged as a protocol error only.
     - The decoder checks the protocol first, so the burst gets SLVERR and does not count in CNT_ISO_ERR. No data moves either way, but isolation monitoring does not see such a probe.
   * - A read segment whose data lands after the R pick has passed its slot waits for a round of the other ready segments, also behind younger ones.
     - The pick rotates from the last winner, which bounds every wait at 127 segments picked after it, 131 sent at the R port, and 32,516 R handshakes, but is not oldest first. In late_line of the tracker bench a full-line read that landed last waited 7,997 R beats behind 125 narrow segments of 64 beats, where the pick from the youngest allocation sent it at once, inside another segment. With full-line reads a round is at most one beat per ready entry, and the small build's p99 figures moved by one or two cycles. Its perf_full p99 went from 146 against 144 cycles (+1.4%) to 148 against 142 (+4.2%), and the 0.4 point of refresh_spread_p99 from 17.0% to 18.2% above refresh off (listed above).
   * - At or below the low watermark, with no read eligible or the write pool nearly full, the write mode can change every cycle.
     - The batching rule is followed as written. Both the switch to writes and the return to reads then hold at once, so the mode register alternates until one condition clears. Only the mode register shows it, because no write can issue in that state or the lane is taking writes anyway.
   * - The rebalancer walk bench sees the visit timing of the small build only as the absence of every output, and its random test rarely drops a reporting visit at its choice or slot count.
     - In the small build no visit has an output, so a drop there shows nothing at the ports. The random test aims its drops at points of a visit and not at outcomes, so in some seeds no reporting visit is dropped at its choice or slot count, and visit_drop covers those drops in every run. A migration can drop a visit only in visit_drop, which drives it into the rebalancer with automatic mode on, as the top level cannot.
   * - A listed known failure matches on the text of its failure messages.
     - ``dv/run_all.sh`` counts a listed test as known only when every failure message it printed contains one of the checks listed for it, so a crash, a watchdog or another failed check of perf_half_p99 fails CI. A new failure whose message happens to contain a listed check's text, in a test that also fails that check, would still pass as known. The top-level bench lists at most 40 messages per test and then says that more were cut, which never matches.
   * - While any entry is aged, a younger aged hit of a bank holds the PRE of an older aged miss of that bank.
     - The precharge rule for aged requests is the scheduler's stricter form, which the interface specification adopted after sched_age_order failed on the looser rule (a PRE for an aged request never closes a row that an older aged request targets). Only the oldest queued request is never held back by a younger one, so another older aged miss can wait for the younger hits of its bank, and a younger aged request of another bank can take the row bus first. sched_age_order passes seeds 1 to 40 on the large build. On the small build seed 17 (outside the list) fails the bench's own minimum of 50 compared request pairs with 44 pairs and no violation. The checks of the oldest request's bank and direction holds apply rarely (2 and 0 column commands in the listed large run, none in the small one), and no stimulus aims at them.
   * - The oldest request's progress rests on at most one column command every other cycle.
     - While the oldest entry is an aged miss, its bank takes no column command, and its row command wins the cycle after each column command, which the shared readiness leaves free. The PRE of that entry can still be held by new hits to its open row from the last two cycles, which only the queue depth bounds. While the oldest entry is an aged hit, the other direction takes no column command, which also idles that direction while the hit waits for tRCD or its grant.
   * - A refresh request can wait up to 15 cycles after a refresh run ends, and an idle bank at the refresh pointer that waits for its own timing holds every REFpb of its PC.
     - The scan takes one bank per cycle and requests only in a run that starts at the pointer, so the order does not depend on where the scan happened to be. The wait is up to 63 cycles, or tRFCpb for a bank that was just refreshed. Only refreshes are delayed, and the refresh bounds hold.
   * - A fault that sends host writes to a finished bucket to the old slot until the swap passes the formal migration tasks.
     - The formal harness moves one bucket, and with one moving bucket the map takes the new slot anyway. Only simulation catches this fault. Planted in a copy of the map for the buckets that move, it fails map_swap of the map testbench in both builds on the location of its requests, and 9 of the 17 top-level migration tests in the large build, 6 of the 13 in the small build and migration_live in the large build, each on reads that miss the model and on the map checker. It is not a row of the mutant table, so ``make mutants`` does not run it.
   * - The checkers of the primitives run in simulation only, and the synchronizer checkers see one clock.
     - No formal harness reads them, so the proofs of the scheduler, ingress and migration do not assert the age matrix order, the FIFO order or the RAM port rule. The benches drive the temperature inputs on the clock, so ``hbc_sync_chk`` checks only the latency and the reset value, and a code that comes out as a mix of old and new bits is left to the rebalancer's agreement filter.
   * - An OWNER write that names a port the build lacks is refused also when it clears valid, so it does not revoke the granule.
     - The register block refuses an OWNER write whose bits [1:0] are not below the port count, whatever bit 31 holds, so that a refused write changes nothing, as every refused write does. In the small build a write of 0x0000_0002 therefore completes with PSLVERR and leaves the granule with its owner, and software must revoke with a port that the build has and bit 31 clear. The write still waits for the lines in flight, like every OWNER write. The check sits in the APB sub-block and not in the isolation sub-block that holds OWNER, which the architecture (Register block) states as the one exception to its rule. field_bits and owner_port of the register testbench and registers of the top-level bench check it.
   * - A TABLE entry is checked against its region's budget only when it is written, so a region can keep entries in slots that another region uses.
     - A lower REGION_SHARE of a disabled region and the enable of the region look at the entries no more, and the address map never reads a budget. A migration's start check compares every staging entry that moves with MIG_REGION's budget as it stands at the start (code 3), so a STAGING entry written under another MIG_REGION, or past a budget lowered afterwards, is refused at the start. It does not compare the entries that the staging table keeps from the current table, so such a region can still migrate and keep them. A REGION_SHARE write to a disabled MIG_REGION during its migration also leaves the entries that the swap installs past the new budget. Software must keep every entry below its region's budget. Checking the TABLE entries at the enable is an RTL change that was not made. The interface specification (Refused writes, Migration) gives the rules, budget_at_write of the register testbench checks that the entries stay as written, and refuse_past_budget, budget_latched and unmoved_past_budget of the migration testbench check the start.
   * - The block does not check that the slots of a table are distinct or that regions do not overlap.
     - Two entries that name one slot, or two regions that share slots, make their lines share DRAM locations. The interface specification (Address mapping) gives the results as undefined, and only a migration's start check refuses a staging table whose entries share a slot.
   * - Timing writes with commands in flight are checked at the spacings the tests aim at.
     - Each sched_retime_<register> test writes its register just after a command that starts a spacing of it, and on seeds 0 to 8 of both builds at least 18 of 32 raises and 18 of 32 lowerings landed inside a running spacing in every one of them. The rule that a spacing starting from edge n + 2 takes the new value is exercised only where such a command comes soon after the PHY returns. A copy of the bench wrapper that gave the scheduler every timing value 3 cycles late was caught by the tRP, tRAS, tRC, tWR and tRTP tests in the small build, and passed those of tRCD, tRRD_S, tRRD_L, tFAW, tCCD_S, tCCD_L, tWTR_S, tWTR_L, tRTW, tRFCpb, tRFCab and tRREFD and sched_retime_mix. Effects of one register's write on the spacings of the others are looked for by sched_retime_mix only. There a register can land no write in a run. On seeds 0 to 8 of both builds tRAS, tRC and tFAW landed at most 4 times each way, because random starting values seldom let them hold a command, and tRFCpb and tRREFD at most 5 and 2 times.
   * - The small build's migration test moves 4 buckets, and its host bandwidth loss is close to its bound.
     - top_mig_small_rate_cap moves 4 buckets where the large build moves 6, because the spare entries of a one-stack table allow no more. Before the router window it lost W 0.090 beats per cycle against the 0.10 bound on its seed, and 0.002 to 0.074 on seeds 2 to 4 (not in the list). With the window it loses R 0.068 and W 0.052 on its seed.
   * - The PCs of a stack can issue their first REFpbs together after reset.
     - In the small build at seed 405, PCs 0 to 5 issued their first REFpb in one cycle, PCs 6 to 10 followed 16 cycles later and PCs 11 to 15 32 cycles later, despite the pace pulse of each PC being offset by three cycles. The specification allows it, but the stagger is weaker than the pulses suggest.
   * - end_edges rests on repeated runs, and reset_apb_edges and locked_phy_edge check part of their rules only.
     - end_edges finds the swap edge w from TABLE reads in runs that replay one stimulus, and checks the busy clear, INT_STATUS bit 1 and the refusals against it. The TABLE read edge cannot be checked on its own, because no port shows w. The interface specification ties w only to these register effects, so a design with all of them one edge late looks the same at the ports as one whose swap comes an edge later. reset_apb_edges also writes EXTENT with the setup phase ending from r - 2 to r + 3. No reset follows those writes, so a write wrongly taken at r + 1 or lost at r + 2 shows in the read-back and in whether host traffic through the entry passes. For the EXTENT write held while ``rst_n`` falls, the reset clears every register, so a write that was dropped and one that was taken and then cleared look the same at the ports. For that write the test checks only that it does not come back after the reset, by read-back and by traffic through its entry once its granule is owned and mapped. locked_phy_edge checks the edge n + 2 for tRCD, tRRD_S and tCCD_S, on the spacing that the first command after the PHYs return starts. In both builds the first ACT came at the first edge with the PHYs ready and already used the new value at n + 1, which the rule allows, so at n + 1 only the smaller of the two values is checked. The first RD came at n + 2 even with the PHYs back at n + 1, so no column-to-column spacing started at n + 1. The RD after an ACT and the second RD came one cycle after tRCD and tCCD_S allowed, so those two checks would also pass a value one cycle short, and only tRRD_S was met exactly. Spacings that started before the PHYs went down, and the other 14 registers, are checked at this edge only by the scheduler bench.
   * - With idle row close on, the top-level refresh pointer model cannot tell an idle PRE from the PRE that closes a bank for its REFpb.
     - The PRE is the same on the bus. idle_close_refresh_hot keeps both readings until the next REFpb, so while the bit is set it does not check that the REFpb after a refresh PRE goes to that bank. refresh_round_robin checks it exactly with the bit clear. The scheduler bench's row rules also treat every PRE that is not a refresh command as a queue PRE, which they allow since an idle PRE closes only a row no queued request targets.
   * - Some idle-close assertions restate the RTL or hold only indirectly.
     - ``a_idle_field_on`` repeats the enable term. That an idle PRE never ends a refresh run is not asserted on the run itself, and follows from ``a_idle_no_refresh``, because the refresh slice has no idle-close input.
   * - The router's write wait bound holds only while the PC credits and pool offers of the lane come back within 64 cycles.
     - ``a_write_wait`` checks a write head against the bound of the architecture (3,700 cycles in the small build, 6,166 in the large) only if no PC of its lane kept a zero credit count and its lane's pool offer was not down for more than 64 cycles while it waited. A head that waits through a longer gap, such as the bring-up after reset or a PHY drop, is not checked. The checker prints the count of such heads per write channel. In the small build's router tests of ``dv/top`` and ``dv/top_mig`` and its perf_full it left 1 to 9 write heads per test unchecked, and it counted no urgent head, so the urgent rule runs only in the router testbench. The conditions that the second entry target another PC and, for a write, another lane cannot change the choice, because such an entry could not request anyway, so a fault that drops them is not caught.
   * - In the large build a write head can become urgent while its lane's pool is full, such as during a PHY stall.
     - The head counts the cycles in which its PC has a credit, and a PC with room in its queue keeps its credits while the 16 pool lines of its lane are taken by writes to the lane's other PCs. The urgent head then holds the lane. If reads fill its own PC meanwhile, a write to an empty PC of the same lane waits until that PC frees an entry, which its column commands bound once the PHY is back. Counting only cycles with a pool offer as well would avoid it, but in a lane whose pool is refilled as fast as it drains a head could then lose every chance without counting, which is the wait the rule removes, so the count is kept as it is. The small build cannot reach the case, because its 16 pool lines equal the two 8-entry queues of a lane. router_large_urgent_full_pool runs it in the router testbench, with PC 0's first free entry 12 and 300 cycles after the stall. In both runs the urgent write was admitted one cycle after PC 0 freed that entry, and the write to the empty PC 16 one cycle after it, although it had had a pool line and a credit at its PC for 11 and 299 cycles. In the 300-cycle run the writes to the lane's other PCs turned urgent and each took the lane from the holder once, which the rule allows. The order in which the lane arbiter ranks the write channels is not given, so whether a write that turns urgent behind the holder takes the lane from it is not fixed by the documents, and the test accepts either. The whole block does not run the case.
   * - No test sends a FIXED write longer than 16 beats, and FIXED reads of 17 to 256 beats run in the read tracker bench and in one top-level test only.
     - AXI4 limits FIXED bursts to 16 beats, and the block takes longer ones as one segment of up to 256 beats in one line. The interface specification gives this only by leaving such bursts out of its list of protocol errors, and the architecture states the 256-beat segment. The tracker bench sends FIXED reads of every length up to 256 alone, behind and among other segments and in random traffic, and fixed_long_read sends them at every size through the whole block. The top-level random traffic and bursts_directed still draw FIXED lengths of 1 to 16, so a long FIXED write and long FIXED reads under random top-level traffic are not run. The closest wait to the beat bound was 32,377 of its 32,516 R beats (fixed_late_line).
   * - The router window tests separate the window from in-order service by a few percent.
     - Under a lasting overload of one PC a channel's long-run rate is fixed by its share of that PC, so router_hot_pc holds the PC full with writes and checks only the reads of other PCs against a bound from the window rule and a round-robin wait. In-order service missed it by a few percent (0.83 to 0.91 of the reference), and one port reached 0.92 of the reference against 0.99 for the other. router_hot_mig does not assert that a pass happened, which the cover points of the router checker show in ``make coverage`` only. The model handles EXTENT and OWNER writes that revoke, so router_hot_fence lets a port go idle before its granule comes back.
   * - Only a directed test makes the migration engine's copy read pass a blocked head in the router, and its check of the pass rests on a timing the ports do not show.
     - router_mig_read_pass hits ``c_pass_mig_read`` (4 times in each build on its seed) with a layout made for it. Offset 0 of every moving bucket is alone on a PC that port 1 holds full with one write in flight at a time, and tWR is raised to 40. No other test hits the point, because the engine keeps at most 4 lines of a bucket in flight and random traffic seldom blocks one copy read at a full PC while the next targets another PC. The architecture lets up to three copy reads pass one that waits, but on seeds 1 to 8 of the small build one or two did, because the later copy reads reached the router only after the waiting one was queued. The test reads a pass from B counts and column commands and takes it that a queue entry leaves at most 3 cycles before its command appears, which neither the specification nor the architecture gives. It missed one pass of four on two of those seeds (a REFpb held the passing read), so it requires a pass in only half of the buckets.
   * - A migration line waits long behind a PC held full.
     - Each copy's fence waits for the requests in flight before it, and with one PC full the large build took about 500 cycles per line in router_hot_mig until the hot traffic was cut. No figure of the requirements bounds it, and the rate cap is met.
   * - The last two-core CI run took 144.8 minutes, past the 120-minute limit and the half hour it aims at.
     - The run on 2026-12-20 at commit 2944346 took 8,687 s with ``taskset -c 0,1`` and passed every check (506 passed, 0 failed): make test 98.4 minutes (the large-build top-level benches 46.6, of which about 14 are their build, the large migration benches 25.2, the small-build top-level benches 15.1), mutants 35.1 and formal 7.3. A layout on four cores and six other builds and test runs on the other two shared the machine, and the mutant run, which builds a copy of a bench per row, took 2,105 s against 876 s in a run on a less loaded machine, so part of the figure is the load. The run before, at commit b8eb283 on a similarly loaded machine, took 8,846 s. Since that run the suite gained fixed_long_read, fence_full_pool and start_past_budget at the top level. A run at commit ece49a7, with short_reset_rd_landing added, on two cores while a layout, ``make synth``, the top-level timing run and other runs shared the other six, passed lint, elab and every bench up to the small build's migration bench and was still in make test after 127 minutes (the large build's top-level benches took 3,640 s of it). It must be measured again on a quiet machine, and cut down if it stays over the limit.
   * - The migration messages model is bounded at two writes and one read, and the pipeline model at three host writes with no reads.
     - Larger models did not finish in five minutes. ``model/README.md`` lists what each leaves out.
   * - In the small build's migration tests but one, buckets 60 to 63 stand as spare entries that hosts never touch.
     - Every slot a one-stack table uses must be distinct, so a test frees a target slot by pointing a spare entry at the moving bucket's slot. router_mig_read_pass instead gives the region a budget of 128 slots and has no spare entries.
