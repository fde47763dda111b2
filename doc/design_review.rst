Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan.
They worked concrete cases through it and reported the faults below, each with its failing case. The
plan was fixed as stated before the RTL was written. Rows 24 to 29 come from the same review of the
restructured scheduler and refresh slice (open rows, the per-bank precharge rule, write batches and
round-robin refresh) and of its cell budget, made while that RTL was built, with the RTL at hand to
confirm each case, and the RTL was fixed after them. Rows 33 to 36 come from a review of the
small-build throughput change (the router window and idle row close) by a reviewer who had the
requirements, the plan and the specification, before that RTL was written. Row 37 was found in the
specification itself, when its Address mapping section was checked against the requirement that no
host reaches another host's extent, with the RTL at hand. Row 38 comes from working the router's
write wait, which was listed as a known issue, through a concrete case on the RTL, and the RTL was
fixed after it. Row 39 comes from an analysis of the read tracker's R pick, made with the RTL and
the tracker bench at hand. Rows 40 to 43 come from a review of the plans of rows 38 and 39 by a
reviewer who had the requirements, the plan, the specification and the two changes to them, and no
RTL. Rows 44 to 49 come from a review of the plan for the OWNER port check and the budget in the
migration start check, by a reviewer who had the specification, the architecture and the port
bindings of the engine's testbench and proof harness, and no RTL. The last column names the
test or run that covers the finding. Test names are those printed by ``make test`` unless a make target is named.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A host write reads the table in stage 3 with its offset at the pointer, takes the old entry, is held in stage 4 and leaves after the copy and release with the old location. Later reads go to the new copy and the write is lost. With no hold, the same happens if the release falls in the cycle the write is in stage 3.
     - high
     - Both table entries travel to stage 4, where the hold check and the old or new choice are made in one cycle against that cycle's migration state. Location is computed in stage 5.
     - top_mig_pointer_sweep and top_mig_swap_tail (both builds), the Murphi pipeline model (``make model``)
   * - 2
     - With several buckets moving, the pointer counted offsets while the window held single lines. A line copied and slid out of the window went unheld while the pointer had not advanced, so a host write went to the old location after its copy.
     - high
     - Bucket-major walk with a done mask. Lines of the current bucket retire in order, the hold covers the pointer up to the highest offset started, and only the pointer passing a line releases it.
     - top_mig_eight_buckets, mig_large_eight_buckets, the Murphi messages model (``make model``)
   * - 3
     - A legal narrow INCR read (ARLEN 255, ARSIZE 2 bytes, inside 4 KB) needed 256 tracker entries against 128, so AR never fired and the port hung.
     - high
     - One tracker entry per line touched, at most 64 for a legal burst. Narrow beats in one line are served from its slot, and narrow write beats are merged per line.
     - bursts_directed (both builds), with ARLEN 255 narrow reads and writes, WRAP and FIXED
   * - 4
     - Bank 0 gets a row-hit stream while banks 1 to 15 are pulled in to the limit. The forced REFab for bank 0 pushes banks 1 to 15 past the pull-in limit at every tick.
     - medium
     - REFpb pulls a bank in only to one short of the limit, and a second REFab never precedes another tick.
     - sched_rowhit_refresh_hot, sched_hot_at_postpone_limit, top_mig_hot_at_postpone_limit, and the HBM model's bound check in every scheduler and top-level test
   * - 5
     - A line that passes the isolation check but falls outside every enabled region was dropped in the map with no completion. Its B and every later B stalled, and its tracker entry never landed.
     - high
     - The map returns an error completion to the ingress. A write line counts as admitted with DECERR, and a read line lands with DECERR and zero data.
     - region_miss and region_disable_live (both builds)
   * - 6
     - Staging-table writes during a migration, two staging entries on one slot, or a moving bucket sent to a slot that another bucket is still leaving, each overwrote lines not yet copied.
     - high
     - Staging writes are refused while a migration runs. A start is refused, with an error status, if entries share a slot or a target slot is in use in the current table.
     - top_mig_swap_region_full, top_mig_two_bucket_swap, top_mig_staging_write_busy, mig_large_refuse_* and mig_small_one_stack_refusals
   * - 7
     - Stage 1 eligibility is a cycle old. A WR issues at t and a PRE to the same bank at t+1 inside tWR, a REFpb is followed by an ACT inside tRFCpb, and an entry issues twice.
     - high
     - Stage 2 masks banks commanded in the previous cycle or on the other bus in this cycle, and entries issued in the previous cycle. Per-bank down-counters include tWR and tRTP.
     - sched_twr_pre, sched_refpb_act, sched_register_sensitivity, and the HBM model in every test
   * - 8
     - A read to line X is enqueued in the cycle an older write to X issues and frees its slot. The read records a wait on the freed slot, a later write to X reuses the slot and waits for the read, and the two wait for each other forever.
     - high
     - The enqueue compare masks entries issuing in that cycle. A new entry's row-hit bit uses the bank state after this cycle's row command.
     - sched_same_line_wrw, sched_near_full_war
   * - 9
     - One map pipeline per port carries one line per cycle, but the bandwidth target needs 0.9 reads and 0.45 writes per cycle, so reads top out at 0.67.
     - high
     - A read and a write map pipeline per port, each with its own table read port, and one more for migration.
     - perf_full (R 0.919 to 0.923 beats per cycle per port)
   * - 10
     - In-order return FIFO drains from 16 lanes into 4 ports cap each port near 0.88 lines per cycle through head-of-line blocking.
     - high
     - A tag queue per destination in each lane's return FIFO, a round-robin grant per destination, and one accepted grant per lane per cycle.
     - perf_full, with the R rate reported per port
   * - 11
     - A scheduler with per-bank open-row registers and per-entry age counters comes to about 7,000 cells against 6,000.
     - high
     - An open bit per bank, a new entry's row hit inferred from queued hit entries, and one age counter for the oldest entry.
     - ``make synth-pc``: 10,631 cells, target missed, listed as a known issue
   * - 12
     - Stage 2 held the lane's cross-PC round-robin and its grant fan-out, about 2.75 ns against 2.5 ns.
     - high
     - The lane arbitrates on registered stage-1 candidate flags and returns a registered grant that stage 2 only ANDs in.
     - ``make synth-pc``: +693.6 ps at the slow corner, and ``make synth`` +406.8 ps over every unit
   * - 13
     - Under uniformly random reads the share that finds its bank refreshing equals the refresh duty (about 8% at the hot rate with HBM3-class tRFCpb), so at light load p99 rises by about 20% to 30%.
     - high
     - No scheduling order removes it. Refresh goes to idle banks and ready reads return oldest first. The target is checked on the bandwidth workload and at half and 0.4 load, and the partial-load misses are listed as known issues.
     - perf_full (p99 -3.3% in the large build, checked), perf_half_p99 (+26.9%) and refresh_spread_p99 (+34.2% at 0.4 load and +15.6% at 0.7 load in the large build), both listed as known failures

Later review cases
------------------

A second review worked further cases through the plan, and the scheduler redesign for area had its
budget recomputed by a reviewer who had no part in it. Each case was first run as a test or check
against the RTL of that time. The last column names what covers it now.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 14
     - A host write to the last moving bucket reads both table entries in stage 3 in the cycle of the swap pulse. Staging becomes current at the next edge and, in the plan, the engine goes idle, so stage 4 takes the old slot. The write is answered OKAY in the abandoned slot and later reads return old data.
     - high
     - Already handled in the RTL, and now stated. The engine stays active with every bucket done for two cycles after the swap pulse, and a request waiting in stage 3 reads both entries again every cycle. At a start the tables are locked from the MIG_CTRL write and the walk opens with no hold, so there is no start window.
     - mig_*_map_swap and mig_*_map_start (address map alone, every cycle offset), top_mig_swap_stream, top_mig_swap_tail, assertions a_entry_of_this_cycle, a_swap_tail and a_start_clean
   * - 15
     - Port 0 sends an AW to its granule and holds its W beats. Software moves the granule to port 1, port 1 writes it and gets its B, and then port 0's beats overwrite port 1's data. A read of port 0 waiting in its map pipeline can return port 1's data. Ownership was checked once per burst.
     - high
     - Every line is checked again against the current extent and owner tables as it leaves the ingress, and a failing line is revoked with DECERR and counted as an isolation error. An EXTENT or OWNER write closes every ingress exit from its setup phase and holds PREADY until every line already past an exit is in its PC queue. It never waits on a host channel.
     - isolation_reassign, isolation_revoke, register case extent_fence, formal_ingress_isolation (``make formal``), assertions map_rd_owned, map_wr_owned and exit_closed
   * - 16
     - After a common tick every bank of an idle PC owes a refresh. Idle banks got REFpb back to back, so all 16 banks of a PC were inside tRFCpb at once (measured on the previous RTL), and queues behind them filled.
     - medium
     - Unforced REFpbs, pull-ins included, are paced at one per REF_TREFI / 16 (REF_TREFI / 32 while hot) per PC, from one pace counter per stack with a different phase in each PC. Two credits, one kept for a postponed bank, and two shared refresh timers.
     - sched_refpb_pacing (both builds, at most 2 banks refreshing against a bound of 3), refresh_spread, refresh_hot, perf_full
   * - 17
     - A block reset leaves banks open or inside tRFCpb in the HBM, which is not reset. The scheduler restarted with every bank closed and sent ACT and REFpb to open banks.
     - high
     - After reset the PC waits 1,024 PHY-ready cycles with its stack's tick held, then issues one PREA and waits tRP before the first ACT or refresh.
     - sched_reset_recovery, sched_rand_reset_g and reset_keeps_dram (the HBM model keeps its state across the reset), assertion a_recovery_prea_first
   * - 18
     - A stack turns hot at 0.9 of a cold refresh period. The tick counter restarted at 0 without a tick, so the next tick came 2.8 hot periods after the last while the DRAM needed the hot rate.
     - high
     - The tick fires in the first hot cycle when the count is at or past the new end.
     - thermal_*_hot_late_in_period, thermal_*_tick_periods, tick_hot_late, assertion a_hot_deadline
   * - 19
     - The 8-bit temperature code passes one synchronizer per bit, so a change from 127 to 128 can be sampled for one cycle as 255 or 0. Through the hysteresis this sets or clears the hot flag falsely, and a hot stack can be refreshed at the cold rate.
     - high
     - A synchronized code is taken only when it equals the sample of the cycle before. The source must keep the bits of one change within half a cycle and change at most every three cycles.
     - thermal_*_temp_skew (each changing bit skewed by up to a cycle at random), thermal_*_model_match, assertions a_code_seen_twice and a_hot_held
   * - 20
     - The scheduler area budget gave the per-bank state 960 cells. Sixteen 6-bit counters with their loads alone map to 934, so the line was about 260 cells low, and the whole structure came to about 7,800 cells against the 6,000 requirement.
     - high
     - The split was corrected. No structure that keeps every feature and resets all control state was found under 6,000, so the target is listed as missed.
     - ``make synth-pc`` (10,631 cells)
   * - 21
     - A host holds RREADY low and sends 140 one-line reads. The interface text held AR until every line of the burst had a tracker entry, so it promised 128 AR handshakes. The port took 135, because three bursts wait in the AR FIFO and the decode register ahead of the tracker, and a line's entry is freed once its beats are in the four-beat R output queue.
     - low
     - The interface text was wrong and now gives the rule the ingress follows (AR queue of three bursts, entries taken at the head of the queue, freed as the last beat enters the R output queue). The 128-line requirement holds. The test's expected counts come from a small model of that rule.
     - read_tracker_limit (both builds, four burst shapes)
   * - 22
     - In automatic mode the rebalancer starts a migration of MIG_REGION, and a REGION_CFG write disabling that region has its access phase in the cycle of the start or in the cycle before it, or in the cycle after it while the engine is not yet busy. The register block counted only software starts as a running migration, so the disable was taken and TABLE writes to the region were then accepted. The engine ran anyway, and its swap overwrote the table that software had written.
     - high
     - The rebalancer's start reaches the register block, counts as a running migration in its own cycle and holds the refusal until the engine is busy, as a software start does. MIG_STATUS busy reads 1 from the same cycle. The rebalancer checks automatic mode and the region's enable again in the cycle of the start and drops the start if either is clear, which covers a write taken at the edge before it.
     - register cases auto_start_region and sw_start_region (both builds, a disable in every cycle from the start to the engine's busy, with busy one to three cycles after the start), rebal_large_visit_cut, assertions a_auto_start_enabled and a_mig_region_kept
   * - 23
     - A software migration of MIG_REGION while that region is disabled. TABLE writes of a disabled region were taken during the migration, and the swap at its end replaced the table that software had just written.
     - medium
     - TABLE writes to MIG_REGION are refused while a migration runs, whether the region is enabled or not.
     - register case table_of_migrating_region (both builds, a TABLE write in every cycle from the start to one past the engine's busy, and one to another disabled region that must be taken)
   * - 24
     - The open-row and batch parts of the scheduler were budgeted at 850 cells. An independent recompute from prototypes of each part in this flow found about 1,310, because the enqueue open-row check and the ACT row compare cost 1.5 to 1.8 times their calibration sums in context, and found that the levers listed (binary bank compares, the enqueue registered a cycle later, a duplicated pick register) cannot bring the structure under 6,000 cells.
     - high
     - The budget section was corrected to the measured figures. The target stays listed as missed, with the queue, age matrix and selection as the part that holds it up.
     - ``make synth-pc`` (10,631 cells)
   * - 25
     - The oldest entry is an aged miss of bank b and younger aged hits of b keep arriving. Stage 2 prefers a column command, so each time b is ready for a row command an aged hit takes the column bus, and in the next cycle b is masked by that command. With the age cap at 48 or less and refresh off the oldest entry never issues, and with refresh on it waits for the forced refresh.
     - high
     - While the oldest entry is an aged miss, the column candidates of its bank are dropped through the bank readiness, so its PRE goes after tRTP or tWR.
     - sched_age_cap_rowhit_low (age caps 8 to 48, ticks on and off), formal_sched_progress
   * - 26
     - Both directions are aged, so the mode holds, and younger aged reads to other bank groups issue every two cycles. The read age never reaches tRTW - 2, so the oldest aged write never gets a candidate flag or a grant. The mirror case, a read behind a stream of writes and WL + 2 + tWTR, is the same.
     - high
     - While any entry is aged and the oldest entry is a hit, the column commands of the other direction are dropped in stage 1 until it issues.
     - sched_aged_write_behind_reads, sched_aged_read_behind_writes (age caps 8 to 24), formal_sched_progress
   * - 27
     - A REFpb takes the bank at the postponement limit in the cycle the scan first sees it there. The force was decided from the count before that REFpb, so a PREA and a REFab followed while no bank owed the limit.
     - low
     - The forced refresh starts only when no REFpb takes the scanned bank off the limit in that cycle. Every REFab now comes while some bank of its PC owes the limit.
     - the REFab rule of the scheduler bench, in every test (sched_hot_at_postpone_limit and sched_rand_thermal_f failed it before)
   * - 28
     - A hit is enqueued while stage 1, a cycle old, has already let a PRE of its bank through, so the PRE decided in the next cycle closes the row the new hit needs.
     - medium
     - A registered copy of the last enqueued hit's bank holds a matching queue PRE, and so does a hit being written in the cycle of the decision. Only a PRE already decided in the cycle of the handshake can still close the row, which the interface specification states.
     - rule (a) of the scheduler bench's order checker, in every test
   * - 29
     - A register value above 63 for tRREFD (or tRC) was used as it stands in the derived spacings, so a refreshed bank was held for max(tRFCpb, tRREFD) up to 255 cycles, where the interface specification uses every spacing other than tRFCpb and tRFCab above 63 as 63.
     - medium
     - Every derived spacing takes such a register as 63, and a refreshed bank is freed after tRFCpb.
     - sched_register_sensitivity (tRFCab case)
   * - 30
     - Two aged reads miss in banks of one bank group, the older one's bank open, and an ACT of that group has just gone. Stage 2 asked the group's ACT readiness (tRRD_S, tRRD_L, tFAW) of every row command, so the older read's PRE waited out tRRD_L while a younger aged read of another group took the row bus first (sched_age_order, large seeds 6 and 34 outside the list).
     - medium
     - While any entry is aged, the PRE of a miss to an open bank no longer waits for its group's ACT readiness. Outside aged mode row eligibility is unchanged. Freeing every PRE from the group spacings also lowered refresh-off latency and moved small.refresh_spread_p99 past its 15% bound, so only the aged case was taken.
     - sched_age_order (seeds 1 to 40 on the large build, the checker now with the oldest request's bank and direction holds that the interface specification states)
   * - 31
     - A read opens a bank with a large TIM_RCD, the PHY goes down and TIM_RCD is written lower before the ACT's age in the ACT history reaches the old clearing age. tRCD ended only when that age equalled the clearing age, and the new one was already past, so the bank's column commands waited for the next PREA, that is the next forced refresh, and for ever with refresh off.
     - medium
     - tRCD ends once the newest ACT of the bank in the history is at or past the clearing age. An older ACT of the same bank is passed over, so it never ends the tRCD of a later one, and with the registers unchanged every spacing is as before.
     - sched_rcd_lowered (both builds, TIM_RCD lowered from 40 to 6 from 0 to 40 cycles after the ACT, refresh off), assertion a_rcd_clears
   * - 32
     - A read opens a bank with TIM_RCD at 6, the PHY goes down and TIM_RCD is raised to 60 within the old tRCD. A forced refresh then closes the bank, which the act_pre of the old value allows, and the read opens it again. The history age of the first ACT reached the new clearing age while the second ACT was within tRCD and ended it, so the RD went 48 cycles after its ACT against the new 60.
     - medium
     - The fix of row 31. Each history entry is marked while no later ACT of its bank is in the history, and only a marked entry ends its bank's tRCD.
     - sched_rcd_raised (both builds, four rounds with a forced refresh in tRCD), assertions a_rcd_newest and a_rcd_newest_marked
   * - 33
     - Idle close rides on the refresh slice's request path. An idle PRE that loses the row bus stops the scan and ends the run, and one that goes out puts the refresh pointer on its bank, so that bank is refreshed again while idle banks that owe a refresh are passed over. Runs become rare, a lap takes more than 16 cycles and the forced refresh time F no longer holds.
     - high
     - Idle close is a request of its own, decided in every cycle and dropped when it loses the row bus. The refresh slice never sees it, so it never holds the scan, ends a run or moves the pointer. It is blocked during a forced refresh, reset recovery and while the PHY is not ready.
     - idle_close_refresh_hot (both builds, REFpb order against the pointer model, REFab rule and both refresh bounds for every bank), assertions a_idle_no_refresh, a_idle_pointer_kept and a_idle_scan_moves, the scheduler proofs with idle close as a free input (``make formal``)
   * - 34
     - With idle close gated by the refresh enable, the refresh-off run of a p99 pair runs open page and the refresh-on run closes idle rows, so the pair no longer measures refresh alone.
     - medium
     - Idle close has its own field (SCHED_CTRL bit 31) and ignores CTRL bit 0. Both runs of a pair use one setting, and each perf run prints its page policy.
     - idle_close_refresh_off (both builds), sched_idle_close_quiet, the page policy in the result line of perf_full, perf_half, perf_half_p99, refresh_spread_p99 and the migration rate-cap tests
   * - 35
     - A head and a spare behind it are only the skid buffer of a registered ready. While the head is blocked the channel moves at most one request every two cycles, so the window recovers about half of the head-of-line loss.
     - medium
     - Two admissible entries with a skid register behind them. The entries behind a leaving one move up in the same cycle, so the window refills at once and the registered ready costs no cycle.
     - router_hot_pc (both builds, rate of the other PCs' reads with one PC held full), assertions a_window_bound, a_ready_registered, a_adm_order and a_pass_head_blocked, the blocked fraction printed by the router checker
   * - 36
     - The idle-close logic sits in all 64 scheduler instances of the large build, whose scheduler already misses its area target.
     - low
     - Counted in the scheduler's area, and the build parameter IDLE_CLOSE leaves it out. Both shipped builds keep it, because the register field is part of the interface.
     - ``make synth-pc``: 10,583 cells with idle close, 10,363 with IDLE_CLOSE 0, against 10,074 before, all three on the RTL before the refresh timers became ages (10,631 with them)
   * - 37
     - Port 0's lines to region 0 wait in the map behind a full PC queue when software disables region 0 and at once writes its REGION_STACK_BASE and TABLE entries to point at region 2, which holds port 1's data. The disable completed in its first access cycle, so a line still in stage 3 took the new stack base in stage 4 and was written into region 2's slots. The specification left this to an extra EXTENT or OWNER write by software.
     - high
     - A REGION_CFG write that disables an enabled region raises the isolation hold from its setup phase, like an EXTENT or OWNER write, and every write is taken only in the access cycle with PREADY high. The region therefore stays enabled until every line in flight is in its PC queue, and no line in flight reads a disabled region's configuration. Mapped alone in the small build, hbc_regs_isolation grew from 6,061 to 6,106 cells and hbc_regs_regions from 4,399 to 4,404.
     - region_disable_rewrite (both builds). Run on the RTL before the fix, it failed in the small build on seeds 315, 1 and 2 with 6 or 7 WRs in region 2's slots and port 1's data overwritten. Also the register bench's region_fence and assertions a_disable_held, a_enable_not_held, a_disable_drained, a_fence_waits and a_region_fenced
   * - 38
     - Port 0 writes one line to PC 0 of the small build, whose queue a read stream keeps full, while port 1 and the migration engine stream writes to PC 8, the other PC of lane 0. PC 8 drains every 4 cycles and PC 0 every 8. The lane grant alternates between port 1 and the engine, and PC 0's credit always comes while the engine has the lane, so the read takes it. The write waited without bound (100,000 cycles in the router testbench) while the rest of the block ran, because a lane grant whose PC has no credit passes on with no allocation and the lane arbiter never counts the loss.
     - high
     - A write head that has let 32 credits of its PC go is urgent. A lane with an urgent head serves urgent heads only, the granted one keeps the grant through cycles without a credit, and an urgent head is not passed. The head is then admitted within the bound of the Stack router section of the architecture while the lane's credits and pool offers come back within its gaps. The rule costs 190 cells in the small build and 417 in the large.
     - router_large_write_starve and router_small_write_starve (every phase of the two drains). Run on the RTL before the fix, both failed at phase 0. Also router_large_random_bound and router_small_random_bound and assertions a_write_wait, a_urgent_reserve, a_urgent_flag and a_urgent_not_passed
   * - 39
     - The R pick scanned from just past the youngest allocation, and the allocator skips occupied slots, so it can pass an entry that is ready and waiting, such as a run of ready segments in front of the only free slot. The entry then waits behind everything allocated since, and it can be passed again on a later lap. The bound we could show was 128 x 127 / 2 segments (2,080,768 beats), because the slot that each pass lands in stays occupied until the entry is sent. In the tracker bench with a periodic RREADY, one entry waited through more than 127 other segments by cycle 623.
     - medium
     - The pick scans from the last winner, which keeps it until its last beat, so the scan start never passes a ready entry. A ready entry waits for at most 127 segments picked after it (131 at the R port, with the four beats already picked) and 32,516 R handshakes, and a segment's beats are no longer split by another segment, which the interface specification now states. An entry whose data lands after the scan has gone by still waits behind younger entries, for at most one round (known issues).
     - ingress_rd bench (both builds). With the old pick full_lines and narrow_mix failed the segment rule and rready_periodic stopped on the 127-segment assertion, and with that assertion off every test of the bench failed the segment rule. Also the assertions pick_wait_runs and pick_wait_beats, cover point cov_pick_past_older, formal_ingress_rd_order and formal_ingress_rd_free
   * - 40
     - Large build, PHY low or bring-up. Port 2's 16 writes to PC 8 take every pool line of lane 0. A write head of port 0 to PC 0, whose queue has room, has a credit in every cycle but no pool offer, so it counts 32 misses and turns urgent, against the plan's sentence that a PHY stall makes no head urgent. Reads then fill PC 0, and once the PHY is back a write to the empty PC 16 of the same lane waits until PC 0 frees an entry.
     - low
     - No RTL change. Counting only cycles with a pool offer as well would let a head lose every chance unseen in a lane whose pool refills as fast as it drains, which is the wait the rule removes. The wait is bounded by PC 0's column commands once the PHY is back. The plan, the RTL comment and the known issues now say so, and the small build cannot reach it.
     - router_large_urgent_full_pool (the router testbench only). Listed in the known issues
   * - 41
     - The plan said the granted urgent head keeps the lane until it is admitted, while its bound let each other writer take the lane from the holder once. With the first reading applied to the RTL a newly urgent head could take the grant whenever it came up.
     - low
     - The lane arbiter's priority moves only when a pool entry is taken, so before the holder is admitted the grant can pass only to an urgent head above the last winner, and each other write channel takes it at most once. The plan now states that rule, which the bound already counted.
     - router_large_random_bound and router_small_random_bound, assertion a_write_wait
   * - 42
     - The plan said a segment of a legal burst that reaches memory has at most 64 beats. A FIXED read of ARSIZE 6 and ARLEN 255 is not among the refused bursts, keeps every beat in one line and is one segment of 256 beats, so a wait bound built on 64 beats would fail on it.
     - low
     - The plan now says so. The bound of the specification and the tracker checker already count 256 beats per entry.
     - Assertion pick_wait_beats, the FIXED tests of the ingress_rd bench and fixed_long_read
   * - 43
     - Large build. Port 2 fills PC 8 with 16 writes, which take every pool line of lane 0, and PC 8 enters a forced refresh. Port 0's write line to the empty PC 0 is the only line in flight, and software makes an OWNER write. The line waits for a pool line for tRFCab and more, although the specification promised completion by the 8th access cycle when every line in flight goes to a PC with an empty queue.
     - low
     - The specification's bounded case now also needs a free line in the write pool of each write line's lane, and its list of what the fence waits for names the pool.
     - fence_loaded (the bounded case with idle PCs and free pools) and fence_full_pool (large build, two OWNER and two EXTENT writes behind a lane's full pool during a forced refresh with tRFCab at 900). Each completed 9 cycles after the lane's first WR and 3 after its last data beat, within the 8 cycles of the bounded case. The small build cannot reach the case
   * - 44
     - A disabled MIG_REGION has a budget of 100 on stack 0, and STAGING[63] moves to slot 80. MIG_CTRL is taken at edge e, and a REGION_SHARE write that lowers the budget to 64 ends at e + 2. The plan compared each entry with the budget of the cycle in which it was read and held that the budget could not change while busy, but a disabled region's REGION_SHARE stays writable. Entry 63 saw 64 and the start was refused with code 3, while the same write at e + 67 let the swap install slot 80, and a write at e + 64 to e + 66 gave a result that the specification could not predict.
     - medium
     - The engine takes MIG_REGION's budgets on both stacks in the cycle of the start and compares every moving entry with them. The specification says that the check uses the budgets as they stand after edge e (s - 1 for the rebalancer), so a later REGION_SHARE write does not change its result. Mapped alone in the large build (``syn/synth_unit.sh``), the engine grew from 18,160 to 18,805 cells, and its worst setup slack at the slow corner went from +1,283.2 to +1,315.0 ps, starting at the MIG_RATE input both times.
     - budget_latched (``dv/mig``, both builds), the budget lowered from 100 to 64 and raised from 64 to 100 in six cycles of the check, from the cycle after the start to the 66th. A copy of the engine that compared with the live budget failed it in both builds
   * - 45
     - Large build. Region 0 is disabled with its TABLE at stack 0 slots 0 to 63 under a budget of 100, its REGION_SHARE is lowered to 32, and it is enabled. With stack 0 hot the rebalancer moves entries 0 to 3 and writes entries 4 to 63 as they stand. A check of every entry against the budget refused the start with code 3 at s + 66, and every later visit made the same choice and was refused again, where the plan said that the rebalancer never sees code 3.
     - medium
     - Only an entry that differs from the current entry of the same index is compared with the budget, as code 2 treats entries. These are the buckets that move. The rebalancer's moved entries lie below the target's budget, which cannot change while the region is enabled, so its starts are never refused with code 3, which the specification now states.
     - unmoved_past_budget (``dv/mig``, both builds) and start_past_budget (``dv/top_mig``, large build), a rebalancer start taken with 16 entries of stack 0 past a budget of 16. A copy of the engine that compared every entry failed both
   * - 46
     - STAGING[0] moves to slot 100 past a budget of 64, written under another MIG_REGION, and STAGING[40] and STAGING[41] share a slot. The plan said that the lowest code wins, but the specification did not rank the codes, and refuse_both raised codes 1 and 2 on one entry, so an engine that kept the first failure it found (code 3 here) passed every listed test.
     - low
     - The specification says that MIG_STATUS[2:1] gives the lowest code whose condition holds for any entry. The engine keeps one flag per condition over the whole table and reports the lowest flag set, which it already did for codes 1 and 2.
     - refuse_order (``dv/mig``, both builds), codes 1, 2 and 3 on different entries in each order of two. A copy of the engine that kept the code of the first failing entry failed it in both builds
   * - 47
     - The plan gave the engine a new budget input wired through hbc_regs and hbc_top. The engine bench, which builds hbc_migrate alone, would leave it at 0 or at a value drawn from the seed, so every start would be refused with code 3, and the formal harness would leave it free, so its two-entry opening could fail. It duplicates ``cfg_region_stack``, which the engine already takes.
     - low
     - No new port. The engine reads the budgets of ``cfg_region_stack[cfg_mig_region]``, which the bench and the harness already drive (the harness with budget 65), and hbc_regs and hbc_top are unchanged by this part. The bench predicts code 3 from the budgets it drives.
     - every ``dv/mig`` test, among them refuse_past_budget, where every other region has budget 128, and start_past_budget (``dv/top_mig``, both builds), where MIG_REGION moves from a region with budget 128 to one with 96 after STAGING is written. On the RTL before the change refuse_past_budget failed in both builds and start_past_budget in the small build. Also the four migration tasks of ``make formal``, run on their own with SymbiYosys
   * - 48
     - Small build, port 0 with a line in flight, and OWNER[d] = 0x8000_0002. The plan checked the port in hbc_regs_apb from the PWDATA of the access phase, which adds a path from PWDATA to PSLVERR and to the owner write enable and departs from the architecture's rule that data checks are made and registered in the setup phase. It did not say whether PREADY is held for a refused OWNER write.
     - low
     - The check is made in the setup phase and registered, as the rule asks, but stays in hbc_regs_apb rather than in hbc_regs_isolation as the review proposed. It needs only PWDATA[1:0] and the port count, so the isolation sub-block and its layout record stay as they are, and the architecture states this one exception. A refused OWNER write keeps the isolation hold, so PREADY is low while lines are in flight, and the specification now says so.
     - owner_port (``dv/regs``, both builds, with 0 to 2 cycles of lines in flight), which a copy that dropped the hold of a refused write failed in the small build, and field_bits
   * - 49
     - The register map, Refused writes, the C header, field_bits, the test plan row of budget_at_write and the known issues still described a small-build OWNER write naming port 2 or 3 as taken, and the budget as checked only by the entry's write.
     - low
     - Updated with the change. field_bits now expects PSLVERR and an unchanged entry for ports 2 and 3 in the small build, with bit 31 set and clear. The header has HBC_MIG_ERROR_PAST_BUDGET, and the known issues keep the TABLE entry that is checked only at its write and the refused write that clears valid.
     - field_bits and header (``dv/regs``, both builds). field_bits failed in the small build on the RTL before the change, and header on a copy of the header with code 3 given as 2. Also registers (``dv/top``), whose register model refuses the same OWNER writes and which failed in the small build on the RTL before the change
