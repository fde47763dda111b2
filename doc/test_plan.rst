Test plan
=========

The block is tested by C++ Verilator benches with the bound checkers compiled in. Every bench is
self-checking and prints one PASS or FAIL line per test. Expected values come from the
transaction-level model and the HBM command model, which were written from the specification.

Benches
-------

.. list-table::
   :header-rows: 1

   * - bench
     - design under test
     - builds
     - test list
   * - ``dv/sched``
     - one PC scheduler with its refresh slice, HBM command model self-test
     - large, small
     - named tests in ``sched_tb.cpp``
   * - ``dv/regs``
     - register block
     - large, small
     - named tests in ``hbc_regs_test.cpp``
   * - ``dv/ingress_rd``
     - ingress read path of one port, with a memory model at its map side
     - large, small
     - named tests in ``ingress_rd_tb.cpp``
   * - ``dv/mig``
     - migration engine
     - large, small
     - named tests in ``mig_tb.cpp``
   * - ``dv/mig`` (map bench)
     - address map pipeline around a table swap and a migration start, as a host pipeline and as
       the migration pipeline
     - large, small
     - named tests in ``map_swap_tb.cpp``
   * - ``dv/thermal``
     - rebalancer temperature path and one refresh tick generator per stack
     - large, small
     - named tests in ``thermal_tb.cpp``
   * - ``dv/rebal``
     - rebalancer in automatic mode, with a model of the migration engine at its ports
     - large, small
     - named tests in ``rebal_tb.cpp``
   * - ``dv/router``
     - one stack router, with models of the PC queues and write pools at its ports
     - large, small
     - named tests in ``router_tb.cpp``
   * - ``dv/top``
     - whole block, transaction-level model self-test
     - large, small
     - ``dv/tests/cases/top_tests.txt``
   * - ``dv/top_mig``
     - whole block, migration and thermal tests
     - large, small
     - ``dv/tests/cases/top_mig_tests.txt``

``make test`` runs every bench and ends with ``N passed, N failed``. The measurement tests print
the bandwidth, latency and migration figures of the requirements as MET or MISSED. A missed target
fails perf_full and rate_cap. perf_half and refresh_spread only report their p99 figures, and
perf_half_p99 and refresh_spread_p99 run the same workloads with those figures checked.

A test that fails today stays in the suite and is listed in ``dv/known_failures.txt`` with the
checks it is expected to fail and its reason. The first word of a line is the test name as
``make test`` prints it, so ``large.refresh_spread_p99`` covers the large build alone and
``sched_batching`` covers every build, the scheduler bench's clock-gate run (``large-icg``) included. Each check follows in double quotes and is a piece of the failure
message that the bench prints for it. A failure message is an indented line under the FAIL line
(the top-level benches) or, where none follows, the rest of the FAIL line (the scheduler bench).
``dv/known_failures.awk`` counts a FAIL line as a known issue only when every one of its failure
messages contains a check listed for its test. Any other failure of a listed test, a crash, a
watchdog, a test stopped without a result or a bench without its closing count still fails.
``dv/run_all.sh`` prints each known issue, each message that matched no check and the closing
count of known issues, and ``make test`` passes with the known issues alone. A listed test that
passes counts as passed and is reported as listed. ``formal/run.sh`` reads the same file, and a
listed task is known only when it ends in FAIL and every failed assertion of its log contains one
of its checks.

Features at the top level
-------------------------

Every feature of the requirements is exercised at the ports of ``hbc_top``, and the rules of the
interface specification are checked there except where ``doc/known_issues.rst`` says a check is
partial (the rebalancer's visit timing, for one, is checked cycle by cycle only in its own bench).
The tests are those of ``dv/tests/cases/top_tests.txt`` (``dv/top``) and
``top_mig_tests.txt`` (``dv/top_mig``). In every test the transaction-level model predicts each R
beat and B, the host agents check RLAST, per-ID R order and B in AW order, the register model
predicts PSLVERR and read data, the HBM command model checks every timing rule, bank state, data
beat and refresh bound in every cycle, and no assertion may fire. The third column names what the
test adds to these checks.

The model compares a read byte only where it knows the value or a set of candidates for it. Bytes
of lines that no write has reached since reset are not compared, and neither is a byte that writes
which may or may not land have left with more than four candidates. A read beat counts as compared
when at least one of its bytes was compared, and every result line gives the read beats compared,
of lines never written, left unchecked and with an error response. Every top-level test has a
minimum of compared beats and fails below it. The minimum is 1 unless the test sets a larger one,
and 0 for the tests in which no read meets written data, which ``dv/top/README.md`` lists. Among
those, counters, idle_close_refresh_off, refresh_round_robin and the sched tests read only lines
that they never wrote (see ``doc/known_issues.rst``).

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - feature
     - tests
     - checked against
   * - INCR, WRAP and FIXED bursts of every size, narrow and unaligned beats, write merging
     - bursts_directed, fixed_long_read, random_traffic, backpressure
     - the model's data for every byte, read-back of each shape, and in fixed_long_read FIXED reads of
       17 to 256 beats at every size with RREADY high in 70% of cycles, every beat compared and
       CNT_RD_LINES counting one line per FIXED read
   * - W beats ahead of AW, at least four
     - w_ahead_exclusive, random_traffic
     - W handshakes counted while AW is held
   * - exclusive access carried out and answered OKAY
     - w_ahead_exclusive, random_traffic
     - OKAY on every response, the written data read back
   * - protocol errors answered SLVERR with nothing written
     - protocol_errors, random_errors, error_writes_drop
     - zero data, ERR registers, read-back of the prefilled lines under each bad write
   * - 128 read lines outstanding per port, AR queue of three bursts ahead of the tracker
     - read_tracker_limit
     - AR handshakes counted with RREADY low for one-line, long and narrow bursts, against a model of the AR rule
   * - R backpressure does not stall the memory side
     - backpressure, read_tracker_limit
     - progress of the other port and of port 0's writes while its R is held
   * - per-ID reordering of R
     - random_traffic, all_ports_all_pcs
     - R of each ID in the AR order of that ID and any order across IDs, with 4 IDs per port and up
       to 24 bursts outstanding (random_traffic) and 8 IDs over reads to every PC (all_ports_all_pcs)
   * - read return and write data buffers shared by the PCs of a stack
     - all_ports_all_pcs, random_traffic, perf_full
     - lines of every port on every PC read back, with each lane serving several PCs and every port,
       and full load on every port in perf_full
   * - same host, same line order
     - random_traffic, backpressure, same_cycle_rw
     - the model's window of allowed states
   * - extent and owner isolation, DECERR, nothing written
     - isolation_random, error_writes_drop, counters, errors_irq
     - DECERR with zero data, CNT_ISO_ERR, the owner's lines read back unchanged
   * - check at the ingress exit, revoked lines, owner handover
     - isolation_reassign, isolation_revoke, isolation_owner_invalid
     - DECERR of the revoked burst, the new owner's data, and an owner entry cleared with its port
       field kept while a write's W beats are held and while a read waits for tracker entries
       (DECERR, nothing written, CNT_ISO_ERR, the error log, the old data read back)
   * - extent and owner write fence
     - isolation_reassign, fence_loaded, fence_full_pool
     - PREADY low only in fenced writes, at most 7 wait cycles behind lines to idle PCs, completion with
       a host's R and B held, and completion behind a full write pool once a pool line is free
       (Outcomes where requests meet)
   * - lines outside every region, region disable under traffic
     - region_miss, region_disable_live
     - DECERR per line, CNT_REGION_ERR
   * - region disable fence, then the region pointed at another region's slots
     - region_disable_rewrite
     - no column command in the other region's slots while its port is idle, that port's pages read
       back against the model, no wait with nothing in flight, at most 7 wait cycles behind lines to
       idle PCs, and a wait behind a full PC queue
   * - XOR PC and bank hash, interleave table, stack base
     - one_pc_single, one_pc_stream, all_ports_all_pcs
     - PC, bank, row and column of every column command from the address mapping rules
   * - lowest-indexed region wins, stack line address modulo the stack size
     - region_overlap_wrap
     - the same, on overlapping regions and a region that wraps past the stack's end
   * - register map, reset values, refused writes
     - registers, reset_values, staging_write_busy
     - the register model, with OWNER writes naming ports 0 to 3, zero status and counters after a
       reset under traffic
   * - locked registers refused while any PHY is ready
     - registers, phy_ready_drop
     - PSLVERR with one stack's PHY down and with all down
   * - DRAM timing registers
     - timing_registers
     - the HBM model with two sets of programmed values, tRCD above tRC - tRP and tRAS in one
   * - error log and interrupt
     - errors_irq, protocol_errors, error_first_port, swap_region_full, auto_no_slot
     - ERR_INFO and ERR_ADDR of the first error, the lower port first, INT_STATUS bits 0 to 3 and irq
   * - turns of one port's error sources
     - error_turns
     - ERR_INFO, ERR_ADDR and ERR_STATUS after read and write burst errors of port 0 and of the last
       port, alone, at one edge and one edge apart, against the model's round-robin turn
   * - counters
     - counters and the final check of most tests
     - the model's line and error counts, REFpb and REFab on the command buses
   * - per-bank refresh within the postponement and pull-in limits
     - every test, refresh_hot
     - the HBM model's owed count of every bank
   * - per-bank refresh round-robin over idle banks
     - refresh_round_robin
     - a model of every PC's refresh pointer from reset (bank 0, ascending), at tREFI 1560 with every
       PC idle, under reads to four banks of one PC, hot and at tREFI 800: no REFpb or PRE for one
       passes over a bank that could certainly take one, the REFpb after such a PRE goes to its bank,
       and no REFpb goes to a bank with a queued request
   * - idle row close (SCHED_CTRL bit 31) with refresh at the hot rate
     - idle_close_refresh_hot
     - the refresh pointer model of Refresh order with idle PREs, every REFab while a bank of its PC
       owes the postponement limit and never two without a tick between them, the hot deadline, no
       REFpb and no unrequested PRE to a bank with a queued request, and more PREs and some PRE that
       only idle close explains against the same seed with the bit clear, where there must be none
   * - idle row close with refresh off
     - idle_close_refresh_off
     - every open bank of the PC precharged within 20 cycles of its first legal PRE cycle once
       nothing is outstanding, the order rules of Scheduler order, and on the same seed with the bit
       clear no PRE that no request asked for and banks open at the ends of the quiet gaps
   * - refresh at the hot rate, a late hot crossing
     - refresh_hot, tick_hot_late, hot_at_postpone_limit
     - the tick model and the hot deadline
   * - forced REFab when the limit is reached, row-hit stream against a bank with refresh due
     - hot_at_postpone_limit, row_hit_refresh_due
     - refreshes of the streamed bank against its ticks, row hits on the stream
   * - refresh pacing, two credits and two timers per PC, refresh disabled
     - refresh_pace, refresh_spread
     - a pace model of the Refresh section, at most two banks inside tRFCpb
   * - temperature codes taken on two equal samples, hot flag with hysteresis, THERM_CTRL
     - registers, temperature_split
     - THERM_STATUS read back to back across changes whose bits arrive one cycle apart
   * - PHY ready low under traffic
     - phy_ready_drop
     - no command registered at an edge where the stack's ``hbm_phy_ready`` is low, tick held
   * - reset under traffic and during a migration
     - reset_under_traffic, reset_during, migration_live
     - no response during reset, the model with memory forgotten, no hold or busy left
   * - reset with the DRAM running, recovery
     - reset_keeps_dram, reset_recovery, every test for the PREA edge
     - no command for 1,024 PHY-ready cycles, a lone PREA first, registered at the edge at which the
       tick model of its stack stops holding the tick counter, tRP before the first ACT or refresh,
       and in reset_keeps_dram the real owed counts equal to the block's up to the first reset
   * - short reset with read data due
     - short_reset_rd_landing
     - resets of 1 to 8 edges from the edge after a RD, with the PHY ready throughout and returning
       the beats of every earlier RD at RD + RL, at least one such beat per reset after the block has
       left reset, no response and no assertion for them, then the later traffic and a read-back of
       every line against the model
   * - keep rule of Reset with the DRAM kept
     - reset_keep_rule_hot, reset_keep_rule_normal, reset_keep_rule_skipped
     - the real owed count of every bank within the postponement limit at every edge, reset edges
       included, and a breach without the rule (Reset with the DRAM kept, below)
   * - software migration, start check, table swap
     - eight_buckets, sw, two_bucket_swap, swap_region_full, staging_write_busy, status_walk
     - TABLE and STAGING, MIG_STATUS codes against the register model's start check, CNT_MIG_LINES,
       buckets lowest first and each from offset 0
   * - the budget in the start check
     - start_past_budget
     - code 3 after MIG_REGION is set to a region with a lower budget than the one STAGING was
       written under, the region read back with no line moved, a start below the budget taken, and
       in the large build a rebalancer start taken with 16 entries past a budget lowered while the
       region was disabled
   * - no write lost or duplicated across a migration
     - every ``dv/top_mig`` test, write_twice
     - read-back of the region, two overlapping writes to every moving line
   * - read and write to the line being migrated in one cycle, hold and swap timing
     - same_cycle_rw, pointer_sweep, swap_tail, swap_stream
     - the model, handshake cycles against the polled pointer
   * - host writes to the first copied line before, during and after its copy
     - first_line_hammer
     - the model, and the migration properties on device line 0 from reset
   * - table swap with the region full, reset during migration
     - swap_region_full, reset_during
     - refused codes, the moves through the one free slot, reset values
   * - thermal interleave and live rebalancing
     - auto_hot, auto_hot_wide, auto_no_slot (large build)
     - the expected table after every rebalancer step, the floor share, INT_STATUS bit 3, entries in slots 64 to 127 with budgets of 128
   * - row-hit-first selection, age matrix order
     - sched_row_hit_first, sched_open_row_hit, sched_age_order
     - the command order on one PC: queued hits in age order before an older miss and no PRE of their
       bank before the last of them, oldest ready first among equals and among aged requests in either
       direction, and young row hits held until every aged request has gone
   * - age cap
     - sched_age_cap
     - the miss's PRE inside the aged window of Scheduling parameters at caps of 64, 200 and 500, and
       no hit after the miss must be aged
   * - read/write turnaround batching
     - sched_batching
     - no batch ended above the low watermark within 15 cycles of its last WR, and one batch down to
       the low watermark from a queue above the high one; writes per batch reported
   * - bandwidth and p99 latency targets, migration share
     - perf_full, rate_cap, perf_half_p99 and refresh_spread_p99, in both builds (known failures:
       perf_full and refresh_spread_p99 in the small build, perf_half_p99 and refresh_spread_p99 in
       the large)
     - R and W beats per port, p99 with hot refresh against refresh off on the same seed, copy rate and host beats lost
   * - p99 latency at partial load, reported only
     - perf_half, refresh_spread
     - p99 with hot refresh against refresh off at 0.5, 0.4 and 0.7 load
   * - page policy of the measurements
     - perf_full, perf_half, perf_half_p99, refresh_spread, refresh_spread_p99, rate_cap
     - the policy named in the result line, SCHED_CTRL bit 31 read back after it is set, and the same
       setting in both runs of a pair
   * - stack router window, one PC held full
     - router_hot_pc
     - other-PC reads against the reference run and other-PC writes against the bound of Router
       window, the premise that hot writes are offered at twice the hot PC's rate or more
   * - extent and owner writes with a PC held full
     - router_hot_fence
     - every fenced write completes, at least half of them wait for lines in flight, and a granule
       in use is revoked while hot heads wait
   * - reset with a PC held full
     - router_hot_reset
     - at least half a queue of hot writes queued at each reset (B count less WRs on the hot PC),
       then a full round against the model
   * - migration through a full PC
     - router_hot_mig (``dv/top_mig``)
     - the migration ends as loaded with copies on the hot PC, read-back of the region, and
       enough host traffic during the copy
   * - copy read past a copy read waiting at a full PC
     - router_mig_read_pass (``dv/top_mig``)
     - a copy read to another PC issued while the hot PC holds only hot writes and the earlier
       copy read is not queued, in at least half of the buckets, the waiting copy read queued by
       the bound of Router window, every copy read after that of the line four below it, the
       migration ends as loaded and the region reads back

Router window
~~~~~~~~~~~~~

The router tests hold one PC full with single-line traffic from every port. Each read is sent to one
bank of the hot PC with chance 1/k (k is read_spacing), and each write with chance 1/4, always at a
row not in use, so every hot access needs a PRE and an ACT. The rest goes uniformly to PCs outside the
hot PC's lane (PC index mod 8 on the hot stack), because a lane's write pool is shared and the hot
writes can take all of it. Hot lines use ID 7 and the others IDs 0 to 6, so a hot read holds up no
other R. The hot writes are offered well above what one bank can serve, so the write channels hold
the PC full.

The bound comes from the window rule and the round-robin admission of a PC.

* A hot head is admitted by the N-th credit of the hot PC after it arrives, with N the number of host
  channels (8 in the large build, 4 in the small). A credit returns with each column command of the
  hot PC. For an arrival between two column commands we take w as the time from the earlier one to
  the N-th after it, plus 4 cycles for the credit return and the router.
* A hot line and the n - 1 lines up to the next hot one form a group, with n geometric of mean k.
  Lines are fed at the offered load L per cycle. While the head waits, later lines to other PCs are
  admitted past it, and the channel stops only when the next hot line is the second entry, n / L
  cycles after the head. A group therefore takes at most max(w, n / L) cycles.
* With q = 1 - 1/k, c = wL and m = floor(c), E[max(w, n / L)] = w + q^m (k + m - c) / L.
* The test averages this over every cycle of the window, from the column commands it saw, and
  takes the share s = (k / L) / E. Other-PC reads must reach s times the rate of a reference run that
  repeats the same lines with the hot slots left empty and the writes offered at the rate the hot
  run reached. Other-PC writes must reach (4 - 1) / E with k = 4 and the write load.

k is set from the second half of the warmup to 2LN / r, with r the hot PC's column commands per
cycle, which is twice the mean wait bound. A single head instead loses about its whole wait at
every hot read. Without the window the small build reached 0.88 to 0.91 of the reference against
shares of 0.89 to 0.90 (seeds 601 and 602), and the large build 0.83 to 0.90 against 0.90. With
the window the small build reached 0.92 to 0.99 against the same shares. Under a lasting
overload a channel's rate is fixed by its share of the hot PC whatever the window does, because
its lines to one PC keep their order, so only the read channels, whose hot share the PC can serve,
show the window.

router_mig_read_pass makes a copy read pass another one. Region 0 starts 15 lines into a 16-line
column group, so offset 0 of a bucket is alone on its PC, and the buckets that move are those whose
offset 0 falls on the hot PC. Port 1 holds that PC full with writes to one bank, each at a row of
its own and one in flight at a time, and tWR is set to 40, so the bank frees at most one queue
entry in 58 cycles (WL + 2 + tWR + tRP + tRCD). Host traffic keeps off the moving buckets, the PCs
of their old locations and the hot lane. The test reads the pass from the ports as follows.

* A write's B comes only once the write is in its PC queue, and we take it that an entry leaves
  the queue at most 3 cycles before its column command appears. When the B count of the hot writes
  at cycle t - 3, less the WRs seen on the hot PC up to t, equals the queue depth, the queue held
  only hot writes at t - 3.
* A copy read seen on another PC at or before t - 3, while the offset 0 copy read of its bucket has
  not been issued, was admitted before that copy read, which the engine sent first.
* After such a pass only the engine's read channel and port 1's write channel have lines for the
  hot PC, and its arbiter is round robin, so the waiting copy read must be queued by the second
  entry the PC frees, plus 4 cycles for the credit return and the router. A queue that still holds
  only hot writes after that fails the test.
* A line starts only once the line four below it is done, so every copy read must follow that of
  the line four below it, and at most three copy reads can pass one that waits.

At least half of the buckets must show a pass, because a REFpb of the passing copy read's bank can
hold its RD past the next free entry, and the hot PC must be full in at least half of the cycles
of the migration. On seed 1 each of the 4 buckets showed one pass in both builds, and
``c_pass_mig_read`` counted 4 in each, so the ports showed every pass the router made. On seeds 1
to 8 of the small build the test saw 3 to 8 passes against 4 to 8 counted by the cover point.

Outcomes where requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests check the edge at which two requests meet and which one wins, with the expected values
written in each test from the rule of the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - rule
     - test (bench)
     - checked
   * - a W1C write meeting new events (Error log and interrupt)
     - w1c_meets_set (``dv/regs``)
     - an event of every INT_STATUS bit at the edge of a clear of that bit and of all bits, and
       ERR_STATUS with a full clear and one new error, errors of two and of every port, partial clears
       including one that leaves bit 8 alone, against a model of the log, with ERR_INFO, ERR_ADDR and
       ``irq`` one edge later
   * - the end of a migration (Migration)
     - end_edges (``dv/top_mig``)
     - STAGING, MIG_REGION, MIG_CTRL and REGION_CFG writes on an enabled MIG_REGION, and TABLE and
       REGION_CFG writes on a disabled one, with their access phase ending at every edge from w - 1 to
       w + 4: PSLVERR up to w + 2, then taken. MIG_STATUS first reads idle at setup edge w + 3 and
       INT_STATUS bit 1 first reads set at w + 4
   * - APB access at a block reset (Register port)
     - reset_apb_edges (``dv/top``)
     - an ID read and INT_ENABLE and EXTENT writes with the setup phase ending from r - 2 to r + 3,
       a read and a write with ``rst_n`` falling in the access phase, and an EXTENT write held for 12
       access cycles when ``rst_n`` falls: PSLVERR and PRDATA 0 up to r + 1, and the register
       unchanged. A host write and read through the EXTENT entry written at the release get DECERR
       up to r + 1 and OKAY from r + 2. After the held write, 8 accesses through its entry get DECERR
       while a valid entry to the same owned and mapped granule passes
   * - refresh counters at edge n + 3 (Register map)
     - counter_refresh_edge (``dv/top``)
     - CNT_REFPB read back to back for three ticks at REF_TREFI 400, every read against the REFpbs on
       the command outputs up to four edges before its setup edge, with edges of up to six REFpbs on
       one stack
   * - error counters two edges after the log (Register map)
     - counter_error_edge (``dv/top``)
     - an isolation and a region error, each replayed four times, the log edge from ERR_STATUS and the
       count edge from CNT_ISO_ERR or CNT_REGION_ERR, and the isolation error at handshake + 4
   * - aliased device lines (Address decode and isolation)
     - alias_lines (``dv/top``)
     - writes through one host granule read back through the other, two writes through both aliases
       to one line in AW order, DECERR for the port whose entry names the granule without owning it,
       and random traffic over both aliases against the model
   * - locked writes against ``hbm_phy_ready`` (Refused writes)
     - locked_phy_edge (``dv/top``)
     - TIM_FAW, TIM_RTW and SCHED_CTRL with one stack's PHY rising at the access end (refused) or one
       edge later (taken), PSLVERR and read-back. Then TIM_RCD, TIM_RRD_S and TIM_CCD_S raised and
       lowered while requests wait in one PC, with every PHY back at n + 1 or n + 2. The spacing that
       the first command after the return starts must last the new value from n + 2 and at least the
       smaller value at n + 1, in the test and in the HBM model. Each register needs a raise whose
       spacing started at n + 2 and was held by the new value, and some spacing must start at n + 1
   * - an EXTENT or OWNER write while a write line in flight waits for its lane's write pool
       (Extent and owner writes)
     - fence_full_pool (``dv/top``, large build)
     - completion after the lane's first WR and by the 8th cycle after the edge at which its last
       data beat is sampled, the line's B OKAY and after that WR, and a read through the new path
       at the completion that returns the line's data. Bursts of the old port through the revoked
       entry with their handshake in the access phase get DECERR and write nothing, those through
       an entry the write leaves legal pass, and every line written reads back with its last value
   * - bits outside the fields and the build's field widths (Register map)
     - field_bits (``dv/regs``)
     - all-ones writes to REGION_BASE, REGION_STACK_BASE and EXTENT, sizes 0 and 31 of a disabled
       region, OWNER naming ports 0 to 3 with bits [30:2] set and bit 31 set and clear in each build,
       taken below the port count and refused with the entry unchanged at or above it (read-back and
       the owner output), and MIG_CTRL writes with bit 0 clear
   * - the port check of an OWNER write and its fence (Refused writes, Extent and owner writes)
     - owner_port (``dv/regs``)
     - ports 0 to 3 with bit 31 set and clear and 0 to 2 access cycles with lines in flight: the hold
       and PREADY low in each of them, PSLVERR at the end for a port the build lacks, and the owner
       output unchanged until the access phase ends and after it for a refused write
   * - the budget checked by the entry's own write (Refused writes)
     - budget_at_write (``dv/regs``)
     - a STAGING entry kept across a MIG_REGION write to a region with a lower budget and across a
       lower REGION_SHARE, a TABLE entry kept across a lower budget, the enable taken and the start
       sent to the engine with both entries past the budget (the engine's refusal is checked by
       ``dv/mig``), and REGION_BASE, REGION_STACK_BASE and REGION_SHARE of a disabled MIG_REGION
       taken during its migration
   * - the budget in the start check (Migration)
     - refuse_past_budget, budget_latched, unmoved_past_budget (``dv/mig``)
     - code 3 for a moving entry at and past MIG_REGION's budget while every other region has 128,
       each entry against the budget of its own stack, the result of the start cycle's budget with
       the budget of a disabled region lowered or raised in one of six cycles of the check, and an
       accepted start with unmoved entries past the budget. The expected code comes from a model of
       the check in the bench
   * - the order of the result codes (Migration)
     - refuse_order, refuse_both (``dv/mig``)
     - codes 1, 2 and 3 on different entries in each order of two, and codes 1 and 2 on one entry:
       the lowest code
   * - the end of the start check and the walk fields (Migration)
     - refuse_shared_slot, refuse_target_in_use, refuse_both, refuse_past_budget, budget_latched,
       refuse_order, nothing_moves, region_disabled, one_stack_refusals, back_to_back (``dv/mig``)
     - busy, the result code and the refusal at the 66th edge after the cycle of the start, the swap
       of a start that moves nothing two edges later and its end at the 70th edge, MIG_STATUS[13:8]
       and MIG_PTR held through the check and through a refused start after a migration, and the
       last bucket with its line count after every migration
   * - a lower burst and a rate of 0 (Migration)
     - burst_lowered, rate_zero (``dv/mig``)
     - the engine's token model against every line start after the burst falls from 15 to 1 with a
       full count, and exactly three starts from a count of three lines at a rate of 0, with busy held

The swap edge w and the log edge of a line error are not seen at the ports, so end_edges and
counter_error_edge run the same seed and stimulus several times in new benches and change only
the register reads and their parity. Both check that the replays agree (the column commands of
every run in end_edges, the handshake edge in counter_error_edge). In both builds the migration
of the disabled region issued no column command, so its w comes before the PCs leave their recovery.

fence_full_pool makes two OWNER and two EXTENT writes, each with the full-pool case of finding 43
of the design review set up at the ports. Both refresh limits are 1, so every tick forces a REFab
on every PC, with tRFCab at 900 and REF_TREFI at 2,400. After the REFab of one PC of a lane, one
port sends 16 writes to it (12 lines, four of them written twice), and their 16 B show that they
hold the lane's 16 pool lines, because a read-back of every earlier write left the pool empty and
no WR of the lane comes before the setup phase. Another port then has one write line in flight to an empty
PC of the same lane when the fenced write is made. The bound of 8 cycles is the one of the case
with free pools, counted from the moment the first pool line is free again. On seeds 316 to 318
every write waited 836 to 872 cycles and completed 9 cycles after the lane's first WR and 3 after
the edge at which its last data beat was sampled.

The small build cannot reach the case. A lane there serves two PCs with 8-entry queues, and a pool
line is held only from a write's admission to its PC queue until its WR data has been sent. While
one PC of the lane has an empty queue, the pool therefore holds at most the other PC's 8 queued
writes and the few whose data is still being sent, short of its 16 lines.

Some rules of the interface specification are checked in part or not at all.

* The rebalancer's first counted cycle after a start that was made (Rebalancer visits) is checked
  in pieces. The rebalancer bench counts from the first cycle in which the engine's busy is low, the
  migration bench checks the edge at which busy falls after a refused start or one that moves
  nothing, and end_edges checks busy at w + 2.
* No bench checks the edges of CNT_RD_LINES and CNT_WR_LINES against BVALID and RVALID (Register
  map). A scratch run of the small build, with 200 bursts of 1 to 8 lines on port 0, a third of
  them outside every region, and BREADY and RREADY high in 60% of cycles, found every line counted
  at least one cycle before the first edge at which its BVALID was high and four before its
  segment's first RVALID.
* No bench checks the edges of line errors at the log (Error log and interrupt). In a scratch run of
  the small build, single lines on idle channels reached the log at h + 9 (read outside every
  region), h + 8 (write outside every region) and h + 7 (read revoked by an OWNER write that ended
  two edges after the handshake). Over 60 write bursts of 1 to 16 lines outside every region, with
  read burst errors of the same port taking turns, the last line error reached the log at most one
  edge after the first edge at which BVALID was high, against the bound of three. With all four
  error sources of port 0 busy, the k-th of 582 read line errors outside every region reached the
  log at most one edge after the first RVALID of the k-th such segment, which is the bound.
* No bench counts the write bursts a port takes with BREADY held low (Responses and order). The
  scratch run took 68 with every W beat offered, as the rule gives, and 4 with W held back.
* The transaction-level model lets a read whose AR handshake shares an edge with a write's B return
  either order, and lets a burst whose address handshake shares an edge with the end of an extent,
  owner or region-enable write take either value. Both are looser than Where requests meet, which
  gives the write and the new value.
* read_tracker_limit checks the AR rule with RREADY low only for shapes in which every choice of
  the four beats in the R output queue frees the same number of entries, so the range that the
  rotation leaves elsewhere is not checked.

Scheduler order
~~~~~~~~~~~~~~~

The scheduler tests aim their traffic at one PC of port 0's first granule. They queue requests with
every ``hbm_phy_ready`` low and release them at once, so the age order is known. The cycle in which
a request enters its PC queue is not seen at the ports, so we bound it from both sides. It is at or
after the address handshake. It is at or before the completion of an OWNER write to an unused granule
made 32 cycles after the handshake, because that write is a fence. It also comes before the first
command of any later request of the same channel, because each channel is admitted in order.

The order checker in ``dv/top/sched_feature_tests.cpp`` keeps the DRAM timing table for that PC and
knows in every cycle which waiting request could legally take its next command (ACT, PRE, RD or WR).
It counts a request as ready from the cycle its own bank allows that command, and requires the rules
across banks (tRRD, tFAW, tCCD, tWTR, tRTW) only in the cycle of the check, because a design sees
its own bank counters a cycle or two late. At every queue command it applies these rules:

* While a request must be aged, no request that cannot yet be aged issues.
* An older request that must be aged, whose command goes on the same bus and was ready no later, is
  not passed over. On the column bus this holds between requests of one direction, because the
  mode holds while reads and writes are both aged.
* With nothing aged, an older request of the same direction and kind that was ready no later is not
  passed over.
* While one request is the oldest queued one, aged and a row miss in every cycle of the selection,
  no other request of its bank takes a column command. While it is aged and a row hit in every
  cycle of the selection, no request of the other direction takes a column command.
* No PRE for a request that cannot yet be aged closes a row that a queued request hits, and no PRE
  for an aged request closes a row that an older aged request hits. With refresh off, a PRE that no
  waiting request needs closes no row that a queued request hits.
* With nothing aged and only reads waiting, no ACT or PRE goes on a cycle with an idle column bus
  while a row hit has been legal for the three cycles of the selection. The first cycles after
  ``hbm_phy_ready`` rises are left out, because the first column command then comes a cycle after a
  row command.

It allows six cycles from a selection to its command at the pins, and takes it that every column
command reaches the pins as long after its selection as any other, so for the rules on the oldest
queued request a request served three or more cycles earlier had left the queue. A request is a row
hit while its bank is open at its row, and the checker counts it as one from the later of its
enqueue bound and the ACT of that row. An aged request may take a command ahead of an older aged one
only when the older one could not have taken its own, or when the older one is a row hit of the bank
of a row miss that may have been the oldest queued request in some cycle of the selection. A PRE
counts as ready only when no request that it may wait for was queued to its bank's open row in the
last six cycles. For a PRE outside the age cap that is any such request, and for an aged PRE an
older one that may be aged. With nothing aged, a PRE is also left unchecked against older requests
while any row hit of the PC waited in the last six cycles.

The interface specification leaves these points open. Where the checker takes a side, it is given:

* whether a PRE waits for row hits of its own bank only or of the whole PC,
* whether requests go in age order when nothing is aged. The checker takes it that they do within
  one direction and bus, from the age matrix of the requirements,
* whether an aged request of the mode's direction may take the column bus ahead of an older aged
  request of the other direction, other than the oldest queued one, while the mode holds. The
  checker takes it that it may. In sched_age_order a younger aged request went ahead of an older one
  in the small build's aged queue of 6 and in the large build's of 14,
* what an eligible read is. Every RD leaves a cycle in which no read can issue, so a write below the
  high watermark may start a batch after any RD, and the turnaround count has no bound.

Refresh order
~~~~~~~~~~~~~

refresh_round_robin keeps a model of the refresh pointer of every PC from reset. The pointer starts
at bank 0, moves to the bank after each REFpb and stays on a bank that a PRE closed for its REFpb,
whose REFpb must then come next. At every REFpb, and at every PRE for one, the banks from the
pointer up to the bank taken, in ascending order, were passed over. A bank passed over is a fault
when, through the last 20 cycles (one 16-cycle scan lap and a margin), it was idle, closed for at
least tRP, outside tRFCpb of its last REFpb and outside a forced refresh, and its owed count allowed
a pull-in, and when it also either owes at least as much as the bank taken or could take a REFpb on
its own through those cycles. On its own means the pace credits of a pace model of the Refresh
section allowed it, tRREFD was met and fewer than two banks of the PC were inside tRFCpb. A tick in
those cycles or the two before them lowers the owed count the checker uses by one, as a margin on
the cycle in which the tick is counted. The test fails unless it sees the first REFpb of every PC
after reset.

The Refresh section lets a bank that turned idle or became able to take a refresh within the last
16 cycles be passed over on that lap. Read literally, this allows any order right after a pace
pulse, because the second credit makes every bank that owes one refresh or fewer able at once. The
checker takes it that a change that reaches every bank of a PC alike (a pace credit, a refresh
timer, tRREFD or a tick) does not reorder them, so the bank at the pointer still goes first. This is
stricter than the literal text.

With idle row close on, a PRE that no queued request asked for is either an idle PRE, which leaves
the pointer alone, or a PRE for refresh, which moves it to its bank. idle_close_refresh_hot keeps
both readings until the next REFpb and takes each such PRE as one for refresh only if its pass-over
check from some possible pointer is clean. The REFpb is a fault only when the pass-over check fails
from every possible pointer, so the rule that the REFpb after a PRE for refresh goes to its bank is
not checked with the bit set. A PRE counts as an idle PRE when the next REFpb of the PC goes to
another bank, no forced refresh or other row command to its bank comes first, and no request to the
bank had its handshake from six cycles before the PRE up to that REFpb.

Reset with the DRAM kept
~~~~~~~~~~~~~~~~~~~~~~~~

With ``keep_dram_refresh`` set, the top-level bench runs a second tick model per stack for the
DRAM. It starts at the edge at which the block's tick counter first counts, is never held after
that, and keeps the REF_TREFI and THERM_CTRL values of its start. Each HBM model keeps the real
owed count of the interface specification (Reset with the DRAM kept) for every bank from these
ticks, across block resets, and flags a count above the postponement limit at every edge, reset
edges included (rule dram_postpone). From the start of the DRAM's tick model up to the next block
reset or REF_TREFI or THERM_CTRL write, the real count must equal the block's (rule dram_phase).
reset_keeps_dram turns this on and reports the peak and the breaches, because its resets come
under traffic without the keep rule.

reset_keep_rule_hot and reset_keep_rule_normal stream row hits to one bank from port 0, with random
traffic on the other ports, until that bank owes the DRAM the postponement limit. They then follow
the keep rule at the reset values, with the DRAM hot (code 230) or at the normal rate (code 100),
and reset the block one DRAM tick period less a cycle after a DRAM tick of stack 0, the phase at
which the block's counter misses the most DRAM ticks. After the reset the same bank is streamed for L + 6 tick periods, so
the block postpones it to the limit again. Each test fails unless:

* every bank owes the DRAM -K or less at the reset,
* Q is at most (K - 1) T + 1 on every stack,
* the DRAM has at most K ticks more than the block after the reset,
* the streamed bank reaches the limit in the block's count after the reset,
* the HBM models flag no dram_postpone.

reset_keep_rule_skipped resets the block at the hot rate as soon as the streamed bank owes the DRAM
the limit, with no wait. Its recovery is longer than a hot tick period, so the test expects a
dram_postpone on that PC before its recovery PREA and leaves the rule out of the final checks.

The keep-rule tests take about 620,000 cycles each, so the suite runs them in the small build
only. The results below are from their listed seeds, and both were also run once in the large
build. These runs were made before the refresh timers became ages.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - cycles
     - highest real owed count when traffic stopped, at the reset, after it
     - most DRAM ticks unseen by the block
   * - reset_keep_rule_hot
     - small
     - 621,000
     - 8, -7, 3
     - 3
   * - reset_keep_rule_normal
     - small
     - 639,583
     - 8, -8, 1
     - 2
   * - reset_keep_rule_skipped
     - small
     - 20,128
     - 8 at the reset, 17 after it, one dram_postpone on its PC 1,043 cycles after the reset
     - not measured
   * - reset_keep_rule_skipped
     - large
     - 20,794
     - 8 at the reset, 17 after it, one dram_postpone on its PC 1,052 cycles after the reset
     - not measured
   * - reset_keep_rule_hot
     - large
     - 621,304
     - 8, -7, 3
     - 3
   * - reset_keep_rule_normal
     - large
     - 640,247
     - 8, -8, 1
     - 2

Scheduler unit bench
~~~~~~~~~~~~~~~~~~~~

The unit bench in ``dv/sched`` drives one PC scheduler with its refresh slice and checks every
command against the HBM command model, the row rules of Scheduling parameters and the service
bound of the oldest request. Its README gives the bounds and the stimulus of every test. These
tests hold the oldest request behind younger aged traffic:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it adds
   * - sched_age_cap_rowhit_low
     - an aged row miss behind younger aged hits to its bank at age caps 8, 16, 32 and 48, ticks
       on and off. The miss must issue, within the service bound.
   * - sched_aged_write_behind_reads
     - an aged write behind aged reads to the other bank groups at age caps 8, 16 and 24, ticks on
       and off. The write must issue although the reads leave no gap for tRTW.
   * - sched_aged_read_behind_writes
     - the mirror, an aged read behind aged writes
   * - sched_idle_close_race
     - a read to the open row of an idle bank queued at every cycle from the one after the opening
       column command to the one after the idle PRE's decision, each in a replay of the same seed.
       Up to the decision cycle it must issue with no row command to its bank, and in the cycle after
       it must meet the PRE and take an ACT. The idle PRE of the run without the read must come
       within 20 cycles of its first legal cycle.
   * - sched_idle_close_quiet
     - refresh off. Each bank opened by a lone request, and groups of 4, 8 and 16 banks opened
       together, must be precharged within 20 cycles of the later of its first legal PRE cycle and
       the last column command. With the bit clear every bank must stay open with no PRE.
   * - sched_row_group_refresh
     - a request opens a row and issues, and up to four more requests to that row wait behind it
       while a tick with a postponement limit of 1 forces a refresh. In three rounds, one of them
       with writes among the waiting requests, every waiting request must issue after one ACT of
       its row, and the bank must see exactly PREA, REFab and that ACT from the first column
       command to the last.
   * - sched_row_group_aged
     - the same with refresh off and an age cap of 64, where an aged miss to another row of the
       bank closes it after the first request. The waiting requests are queued more than half the
       cap after the miss, so they age after it, and the bank must see exactly the miss's PRE and
       ACT and then one PRE and one ACT of the waiting requests' row.

Every REFab must come while some bank of the PC owes the postponement limit. The Refresh section
says that a REFab follows when a bank reaches the limit, and not whether it may still follow once a
REFpb has refreshed that bank, so the bench takes the stricter reading. The rule is checked in
every test of the bench.

These tests write the timing registers while commands are in flight. The HBM command model and the
scheduler property checker hold a spacing that starts from edge n + 2 of a write to the new value,
and one that starts earlier to the smallest value held from its start to its end (Refused writes).
A write lands when a spacing of its register was still running at its old value at edge n + 2 and a
later command ended it. Each write is made with phy_ready low at edge n, and in half of them at
edge n + 1 as well.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it adds
   * - sched_rcd_lowered, sched_rcd_raised
     - TIM_RCD lowered from 40 to 6 at every delay from 0 to 40 cycles after an ACT, and raised from
       6 to 60 before a forced refresh reopens the bank, whose RD must then wait 60 cycles
   * - sched_retime_rcd, _rp, _ras, _rc, _rrd_s, _rrd_l, _faw, _ccd_s, _ccd_l, _wtr_s, _wtr_l, _rtw,
       _wr, _rtp, _rfcpb, _rfcab, _rrefd
     - 64 writes of one register under traffic, raised and lowered in turn, each made just after a
       command that starts a spacing of that register. At least 12 raises and 12 lowerings must land.
   * - sched_retime_mix
     - 300 writes of a register picked at random among all 17, from random starting values, under
       mixed traffic with a postponement limit of 2, so that REFpbs and forced REFabs both come.
       At least 60 writes must land.
   * - sched_retime_refpb_timer
     - TIM_RFCPB raised from 60 to 90 while two REFpbs hold both refresh timers, with phy_ready
       high at edge n + 1, so that the next REFpb is decided with the old value and goes out as the
       new one takes effect. In each of 12 rounds the ACT to the younger REFpb's bank must wait the
       old 60 cycles.

Read tracker bench
------------------

The bench in ``dv/ingress_rd`` drives the read path of one port (AR queue, splitter, read tracker,
reorder RAM and R queue) with legal INCR, WRAP and FIXED bursts of every size. A memory model
answers each line request after a latency drawn per request, one line per cycle. The host granules
in use map to the device granules of the same number, so the model's data for a line names that
line, and every R beat is checked against the line that the AXI address rules give for it, together
with RRESP, RLAST and the order within each ID. The bench also checks the rule of Responses and order
in the interface specification that once a line segment has sent its first beat, every R beat up
to its last belongs to it. At the end of every test the line requests must equal the line segments
of the bursts taken, one per run of beats in one line.

The bench checks the wait bound of Responses and order on its own, in every test. A segment is
taken as ready four cycles after its data lands, which is the first cycle its beat can be on R, and
after the last R handshake of the segment ahead of it on its ID. The specification places neither
event at the ports, so these are its latest readings and the wait counted is never longer than the
block's own. From that cycle to its first beat, the R beats of other segments must be at most
32,516 and the other segments that send a beat at most 127. A segment whose line is in flight in
another segment at the same time is not counted, because the bench cannot tell which return is its
own. A segment sent before any data of its line came back fails.

The random tests vary the AR rate, the share of narrow, WRAP and FIXED bursts, the number of IDs
(2 to 128), RREADY (held high, random, periodic and mostly low) and the share of lines returned
hundreds of cycles late. late_line holds the lines of 128 reads and returns a full-line read last,
behind 127 narrow reads of 64 beats, so that it lands after the pick has passed its slot, and it
prints how many R beats it waited. The wait assertions of the tracker checker (``pick_wait_runs``
and ``pick_wait_beats``) run in every test. With the pick of the RTL before design review row 39,
full_lines and narrow_mix failed the segment rule and rready_periodic stopped on
``pick_wait_runs``. With the wait assertions turned off, every test of the bench failed the segment
rule and late_line sent the late line 4 R beats after its data, inside another segment.

FIXED reads longer than the 16 beats of AXI4 are not protocol errors for the block, so they are
served like the others, with every beat in the line of AxADDR and the whole burst one segment in one
tracker entry. The tests below send them with lengths up to 256 beats. The late tests also check the
wait from below, from the R pick of the architecture (a scan upward over the entries from the last
winner, where the entry is the line's tag). Every segment that has been ready for 16 cycles and whose
tag lies between the segment on R and the late one must go first, and so must the rest of the segment
on R.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - test
     - stimulus
     - checked besides the beats
   * - fixed_alone
     - every FIXED length from 16 to 256 beats, one burst at a time, at sizes 1 to 64 bytes and an
       unaligned address, with RREADY high in 70% of cycles
     - exactly one line request per burst
   * - fixed_late_line
     - a one-beat read returned last, behind 127 FIXED reads of 256 beats
     - the wait bound, and at least 100 ready segments ahead of it in the rotation
   * - fixed_late_segment
     - a FIXED read of 256 four-byte beats at an unaligned address returned last, behind 126
       single-line reads (FIXED of 17 to 256 beats, narrow INCR of 64 beats, WRAP of 16 beats and
       full lines) that land while RREADY is low, with a read of its ID behind it
     - as fixed_late_line
   * - fixed_tracker_fill
     - RREADY low for 3,000 cycles with 126 FIXED reads of 17 to 256 beats, then a four-line read
       and ten FIXED reads of 256 beats queued
     - exactly 129 bursts taken and ARREADY low (126 entries, then the four-line read and two more
       in the AR queue)
   * - fixed_long_mix
     - random, 35% FIXED of 1 to 256 beats, 32 IDs, 10% of lines 400 cycles late
     - the wait bound
   * - fixed_long_late
     - random, 60% FIXED of 1 to 256 beats, 128 IDs, RREADY high for 30 of every 50 cycles, 20% of
       lines 2,000 cycles late
     - the wait bound

fixed_late_line waited 32,377 R beats of 127 segments against the bound of 32,516, and the rotation
gave at least 30,585 beats of 120 segments. fixed_long_late first ran against a bound of 127
segments, which the specification gave then, and failed it in both builds with 128 to 130 other
segments in 7 waits. In one of them the line 0x3b6da4 landed in entry 61 just after the previous
segment of that entry had been picked, the last beats of the previous segments of entries 60 and 61
were still in the R output queue, and then every other entry sent one segment. The bound had left
out the up to four segments already picked into the R output path, which its beat bound counted,
so the specification now gives 131 segments and the test checks that. With FIXED lengths of 1 to 16
and 1 to 64 its knobs gave at most 99 and 121 segments, because the tracker seldom filled.
Each check of these tests failed on a copy of the bench with its expected value broken (a bound of
32,000 beats or 126 segments, other data, RLAST or RRESP on FIXED beats past the sixteenth, one more
line request per long FIXED burst, 130 bursts taken, ARREADY expected high, a rotation floor one
segment higher per entry, and long segments taken as never landed).

Rebalancer walk
---------------

The automatic table walk is tested on its own in ``dv/rebal``. A model of the walk, written from
the Migration and Rebalancer visits sections and the register tables of the interface
specification, gives for each visit the source and target stack, the entries that move, their slots
and whether the visit reports a full target. A second model runs the visit timing of the Rebalancer
visits section beside the design and gives the rebalancer outputs of every cycle: the counted idle
cycles, the region of each visit, its report at edge n + 67 in a counted cycle, its 64 staging
writes in index order from edge n + 68 with the pauses of the slot walk just before each moved
entry, the start in the cycle after the last write (cycle s) and the count again from cycle s + 4
after a start made or dropped. A visit dropped in a cycle c before the cycle of its 64th write ends
at edge c. It makes the staging write due in cycle c and no report, and the count takes cycle
c + 1. A drop in the cycle of the 64th write or of the start drops only the start. The bench
checks the outputs of every cycle against it, together with nothing while a migration runs or with
automatic mode off, no start in a cycle with its region disabled, and the table at which each walk
comes to rest. The bench README lists the stimulus of each test.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - test
     - builds
     - what it adds
   * - hot_to_floor
     - large
     - the floor share, the return to the home shares, nothing with both stacks hot, a warm code inside the hysteresis
   * - target_slots
     - large
     - the lowest free slot with scattered slots, budgets cut under slots in use and above 128, a full target reported at every visit
   * - interval
     - large
     - reports at the period of the visit timing with one and with three regions, 66 cycles for a reporting visit
   * - in_turn
     - large
     - up to eight regions walking at once, each to its own table, none passed over
   * - busy
     - large
     - migrations longer than the interval, software migrations that swap a table under automatic mode
   * - visit_cut
     - large
     - automatic mode off, reset and region reload at six points of a visit, no start after a cut or in the cycle of one
   * - visit_drop
     - large
     - a drop by automatic mode off, region disable and migration at each of 11 kinds of drop point, the choice and slot count of a moving and of a reporting visit among them, and at least one drop of each kind
   * - random
     - large, small
     - every visit against the model under random changes of every input, with visits also dropped at each drop point in turn and at least one drop at each
   * - one_stack
     - small
     - no staging write with one stack

The timing model keeps one state and gives one output for every cycle, including the cycle of a
drop. It counts every drop by the point at which it falls, and visit_drop and random fail when a
point they aim at saw no drop. In visit_cut only the region disable shows when the count begins
again after a drop, because the count stays at 0 while automatic mode is off.

In the small build no visit has an output, so its visit timing is checked only as the absence of
every staging write, start and report.

Router wait bound
-----------------

The write wait bound of the Stack router section of the architecture is tested in ``dv/router``,
where the bench plays the requesters, the PC queues and the write pools and so controls the cycle in
which every credit returns. The bench keeps its own credit count per PC and measures the credit gap
(longest run at zero) and the pool gap (longest run with no offer). It checks every write head
against the bound for those gaps, every request admitted exactly once, and no request admitted
ahead of an older one of its channel to the same PC.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - test
     - builds
     - what it adds
   * - write_starve
     - large, small
     - the case that starved a write before the urgent rule, at every phase of the two drains
   * - random_drain
     - large, small
     - random traffic and drains with a 600-cycle stall, every request admitted after the sources stop
   * - random_bound
     - large, small
     - the traffic of write_starve with noise and slipping drains, at least one urgent head
   * - urgent_full_pool
     - large
     - a write head that turns urgent while its lane's pool is full, with its PC filled by reads and
       a write to an empty PC of the same lane waiting behind it (known issues)

On the RTL before the urgent rule, write_starve failed at phase 0 in both builds, and random_bound
failed in the large build with a write head that waited 4,175 cycles against a bound of 1,525. A
mutant that keeps the urgent count but feeds the lane arbiter its plain requests fails write_starve
at phase 0 in both builds, on the bench's own check and on ``a_urgent_reserve``. With the test's
wait limit raised to 5,000 cycles, the small build also fails ``a_write_wait``, whose bound is 3,700
cycles there. Each of these runs was made on a copy outside the repository.

The router takes its reset through the reset synchronizer, as in the top level, and the bench holds
rst_n low for two cycles so that the router leaves reset on the same cycle as with a direct reset.
write_starve's worst phase depends on that cycle, because its phases move PC 0's drain against PC
8's but not against the lane arbiter's alternation. With the router released two cycles later, the
small build's longest wait fell from 264 to 5 cycles.

urgent_full_pool runs only in the large build, because a small-build lane cannot have its pool
taken while one of its PCs has room. While no PC drains, port 1 takes lane 0's 16 pool lines with
writes to PCs 8 and 24, port 0's write to PC 0 counts PC 0's credits for 64 cycles, and port 0's
reads fill PC 0. When the PCs drain again, port 1 writes to the empty PC 16 and ports 2 and 3 to PCs
8 and 24, and PC 0 frees its first entry 12 cycles later in one run and 300 in the other. The test
checks the following.

* No write of lane 0 is admitted ahead of the urgent one unless it is urgent itself, and no channel
  takes the lane from it twice.
* The urgent write is admitted by PC 0's second free entry after the stall, because one read
  channel can go first, and one entry later for each lane take after PC 0's first free entry.
* After the urgent write, no channel is admitted twice on lane 0 ahead of the write to PC 16.
* The urgent write is admitted within (2 N_W - 1) (P + (N_C / 2 + 1) (G + 1)) cycles of the end of
  the stall, and every later head of lane 0 within W, for lane 0's gaps G and P after the stall.
* A migration write to PC 1 on lane 1 is admitted within W while lane 0 has the urgent head.
* The pool lines are all taken, the write to PC 0 has counted to urgent and the reads fill PC 0
  before the stall ends, and every request drains afterwards, admitted once and in order per
  channel and PC as in every test of the bench.

The bench counts credit cycles on its own credit mirror, so it takes a head as urgent from 36 credit
cycles on and as not urgent at 28 or fewer. The specification and the architecture do not give the
order in which the lane arbiter ranks the write channels, so no check depends on which urgent head
may take the lane from the holder. In the 300-cycle run ports 2 and 3 took it once each, and port 1's
write to PC 16, whose channel took the last pool line, waited for the holder. The write to PC 16
waited 11 and 299 cycles with a pool line and a credit at its PC and was admitted one cycle after the
urgent write, which was admitted one cycle after PC 0 freed its first entry. With the expectation of
each check broken in a copy of the bench, the test failed on that check.

Primitive checkers
------------------

Every primitive in ``rtl/prim`` has a bound checker of its own, so a FIFO overflow or a two-hot
grant fires where it happens, not only where it changes the outputs of the unit around it. Each
checker asserts the contract that the primitive's users rely on. Where a result depends on history,
the checker keeps a small model written from that contract rather than from the primitive's code.

.. list-table::
   :header-rows: 1
   :widths: 18 56 26

   * - checker
     - assertions
     - benches
   * - ``hbc_fifo_chk``
     - The count, push_ready and pop_valid agree with a model count of the pushes and pops taken.
       The head equals the oldest entry of a shifting model queue. A push refused by a full queue
       is offered again unchanged.
     - top-level (ingress AR, AW, W and R queues, data lane landing and destination queues)
   * - ``hbc_rr_arb_chk``
     - The grant is one-hot or zero, goes only to a requester and is given whenever any request
       is. It stays the same while no grant was taken and the requests do not change. A request
       held high is granted after at most N - 1 taken grants to the others.
     - top-level (data lane, drain, stack router, ingress error pick)
   * - ``hbc_age_matrix_chk``
     - An allocation is one-hot. The order is antisymmetric and, among the slots allocated since
       the reset, equal to a rank model of the allocation order. Each pick is one-hot or zero, a
       requester, given whenever any request is, and the model's oldest requester.
     - scheduler, top-level
   * - ``hbc_gated_reg_chk``
     - The register loads d after an enabled edge and holds otherwise. With a reset it holds the
       reset value until its first load.
     - scheduler (also through the clock-gate model), top-level
   * - ``hbc_ram_1r1w_chk``
     - No read and write go to one address in the same cycle. The read data equals a model of the
       last word written at that address, and holds while rd_en is low.
     - migration, RAM layout view, top-level
   * - ``hbc_sync_chk``
     - The output is zero until the first sample has passed every stage, and from then on equals
       the input of STAGES edges before.
     - rebalancer, thermal, top-level
   * - ``hbc_rst_sync_chk``
     - The output is asserted by the first edge after the input is, and is released on the
       STAGES-th edge after the input's release and at no other time.
     - top-level

Some of these rules are the users' side of a handshake rather than the primitive's own:

* The FIFO takes no push while full. On the AXI queues the host must keep offering the beat. The R
  queue and the data lane queues ignore push_ready because their credits keep them from filling,
  so a push into a full queue there would be lost. Both show as a refused push that is not offered
  again.
* The flop view of the RAM wrapper returns the old word on a read of the word written in the same
  cycle, but the register-file macros of the layout view leave that read undefined, so no user may
  read and write one address at once. The read data of such a cycle is not compared.
* A FIFO may see pop_ready while empty (AXI RREADY does), and no pop is taken.

The RAM wrapper has no reset, so its checker starts from declared initial values and follows the
ports from the first edge, as the array does. The port rule is checked from the second edge, after
the reset of the drivers has taken hold. The reset synchronizer's checker starts after the first
edge with the reset asserted. The formal harnesses read their own file lists, which leave these
checkers out.

Every bench of ``make test`` is built with the checkers of the units and primitives it contains,
the top-level benches with the whole of ``rtl/hbc_chk.f``, in both builds, so each passing run of
``make test`` shows that none of them fired.

To show that each checker can fire, one fault per primitive was planted in a scratch copy of the
tree, and one bench was run on the copy:

.. list-table::
   :header-rows: 1
   :widths: 16 34 22 28

   * - primitive
     - planted fault
     - bench and test
     - assertions that fired
   * - ``hbc_fifo``
     - a push is taken while the queue is full (``push_fire`` without ``push_ready``)
     - top-level small, w_ahead_exclusive
     - ``a_count``, ``a_push_ready``, ``a_pop_valid`` and ``a_pop_data`` of the W queues
   * - ``hbc_rr_arb``
     - the winner keeps its priority (the mask taken as ``~(grant - 1)``)
     - top-level small, random_traffic (seed 11)
     - ``a_wait_bound`` of the stack router's lane arbiters. Over the 54 tests of the small build
       it fired in 16, also at the router's PC arbiters, the drain and the ingress error pick.
   * - ``hbc_age_matrix``
     - a new entry is made older than every lower slot
     - scheduler large, sched_rand_mix_a
     - ``a_order`` and ``a_pick_oldest``, with ``a_new_youngest`` of the scheduler checker
   * - ``hbc_gated_reg``
     - the register without reset loads on every edge
     - scheduler large, sched_rand_mix_a
     - ``a_hold`` of the queue payload registers
   * - ``hbc_ram_1r1w``
     - the read port loads on every edge
     - migration large, every test
     - ``a_read_data`` and ``a_read_held`` of the copy buffer, in 14 of the 15 tests
   * - ``hbc_sync``
     - one stage instead of two
     - rebalancer large, every test
     - ``a_reset_zero`` in each of the 7 tests
   * - ``hbc_rst_sync``
     - the output follows the input
     - top-level small, reset_under_traffic
     - ``a_release_sync`` at the first release and at the resets of the test

Model build
-----------

In the top-level benches the PC scheduler and the data lane are verilated on their own as Verilator
libraries (``--lib-create``), and the top links one copy of each per instance. Each library is
given the checkers bound inside it, and the top gets the others. The FIFO, arbiter and RAM
wrapper are used both in the data lane and outside it, so their checkers go into the lane's
library and into the top. We could not use
``--hierarchical``, because the top-level pass then fails on the checkers that connect to signals
inside the scheduler and the lane. The generated C++ is compiled at ``-O1``, and ccache is used
when it is installed.

.. list-table::
   :header-rows: 1

   * - large build, top-level model
     - before
     - after
   * - verilation
     - 178 s
     - 25 s (top 22 s, both libraries 3 s)
   * - generated C++
     - 285 files, 259 MB
     - 40 + 16 + 12 files, 42 MB
   * - compile
     - about an hour of CPU (estimated)
     - 299 s of CPU
   * - build, wall time
     - not finished after 14 minutes
     - 295 s from a cold ccache

The figures were measured with ``make -C dv/top build BUILD=large`` and three jobs (``JOBS=3``) on
a machine shared with other jobs, so the wall times are long. The new model was built with
coverage on. The build before the change was stopped after 14 minutes, with 25 of its 285 files
compiled. Its CPU time is estimated from one file of 1.2 MB of scheduler code, which took 20 s at
``-O2``, against 201 MB of such code in the model. The largest file of the new model took 93 s at
``-O2`` and 21 s at ``-O1``.

Coverage
--------

``make test`` builds every model with ``--coverage-line --coverage-user`` (``COVERAGE=1``, the
default). Each test process writes its counts into ``build/coverage/data/<bench>`` when the bench
calls ``final()``. ``make coverage`` then merges them without building anything.

* Points are merged by source location. The instance path and the parameter suffix of the module
  name are dropped first, so a line counts as covered when any instance in any bench ran it.
* Line and branch figures count the points of ``rtl/`` without ``rtl/chk/``, in the two kinds that
  ``verilator_coverage`` reports. It counts a statement block as a line point, and each arm of an
  ``if`` or a ``case`` as a branch point.
* The target is 90% of the line points and 90% of the branch points, in total. The figures of each
  design unit (one file each) are printed beside the total.
* Every exclusion is a line of ``dv/coverage_waivers.txt``, with the file, the line and the reason.
* Every cover point listed below must be hit at least once.

``make coverage`` fails if there is no data, if the report cannot be read, if a figure is below
90%, if a waiver matches no point, or if a cover point below is missing from the data or was never
hit.

With coverage on, a top-level test of the small build ran about 1.6 times as long as without
(random_traffic, seed 11: 5.7 s against 3.6 s of CPU). We keep it on in ``make test`` because a
second set of builds only for coverage would cost more than that.

Cover points
------------

The cover points are ``cover property`` statements in the ``*_cov.sv`` checkers of ``rtl/chk``,
bound like the assertion checkers, the pass and urgent points of the router checker, the pick
point of the read tracker checker and the reachability points of the migration property checker.
``make coverage`` prints each with its hit count, summed over instances and over every bench, unit
and top-level alike, so a point counts as hit if any bench reaches it. Points marked internal read
signals inside the unit, and will move with the unit when its internals change.

.. list-table::
   :header-rows: 1

   * - cover point
     - checker
     - what is hit
     - signals
   * - ``cov_same_cycle_rw_hold``
     - hbc_top_cov
     - a read pipeline and a write pipeline both held on the moving lines in one cycle
     - internal (map hold)
   * - ``cov_hot_at_postpone_limit``
     - hbc_refresh_cov
     - a tick that comes less than three quarters of the last tick interval after it, while every
       bank has been at its postponement limit since that tick
     - internal (credit counters)
   * - ``cov_hit_stream_refresh_due``
     - hbc_pc_sched_cov
     - a fourth column command in a row to one bank while that bank owes a refresh
     - ports and credit counters
   * - ``cov_swap_region_full``
     - hbc_migrate_cov
     - a table swap while the old and new tables leave at most one slot of the region budget free
     - internal (slot maps)
   * - ``cov_reset_during_migration``
     - hbc_migrate_cov
     - reset asserted in the cycle after the engine was busy
     - ports
   * - ``cov_row_act``, ``cov_row_pre``, ``cov_row_prea``, ``cov_row_refpb``, ``cov_row_refab``
     - hbc_pc_sched_cov
     - each row command kind on ``row_cmd``
     - ports
   * - ``cov_refab_forced_queued``
     - hbc_pc_sched_cov
     - a REFab (always forced) with requests waiting in the queue
     - ``evt_refab`` and queue valid bits
   * - ``cov_refpb_pullin``
     - hbc_refresh_cov
     - a REFpb to a bank that owes nothing
     - internal
   * - ``cov_refpb_postponed_busy``
     - hbc_refresh_cov
     - the scan passes a bank that owes a refresh because a request to it is queued
     - internal
   * - ``cov_refpb_postpone_limit_busy``
     - hbc_refresh_cov
     - the same, with the bank at its postponement limit
     - internal
   * - ``cov_queue_full``
     - hbc_pc_sched_cov
     - every queue entry valid
     - internal
   * - ``cov_write_pool_near_full``
     - hbc_pc_sched_cov
     - ``pool_near_full`` while the PC offers a write
     - ports
   * - ``cov_write_pool_full``, ``cov_write_pool_near_full_alloc``
     - hbc_data_lane_cov
     - every write pool entry in use, and an allocation while the pool is nearly full
     - internal
   * - ``cov_to_write_high``, ``cov_to_write_pool``, ``cov_to_write_no_read``, ``cov_to_write_aged``
     - hbc_pc_sched_cov
     - read to write mode because of the high watermark, the nearly full pool, no live read, or an
       aged write
     - internal
   * - ``cov_to_read_empty``, ``cov_to_read_stalled``, ``cov_to_read_low``, ``cov_to_read_aged``
     - hbc_pc_sched_cov
     - write to read mode because no write is queued, writes stalled for 15 cycles, the low
       watermark, or an aged read
     - internal
   * - ``cov_age_cap``
     - hbc_pc_sched_cov
     - the oldest entry issues while the age cap holds the selection
     - internal
   * - ``cov_ar_fixed_narrow``, ``cov_ar_fixed_unaligned``, ``cov_ar_incr_narrow``,
       ``cov_ar_incr_unaligned``, ``cov_ar_wrap_narrow``, ``cov_ar_wrap_unaligned``
     - hbc_ingress_cov
     - an AR handshake of each burst type with a size under 64 bytes, and with an address off the
       64-byte line
     - ports
   * - ``cov_aw_fixed_narrow``, ``cov_aw_fixed_unaligned``, ``cov_aw_incr_narrow``,
       ``cov_aw_incr_unaligned``, ``cov_aw_wrap_narrow``, ``cov_aw_wrap_unaligned``
     - hbc_ingress_cov
     - the same on AW
     - ports
   * - ``cov_err_protocol_rd``, ``cov_err_protocol_wr``, ``cov_err_isolation_rd``,
       ``cov_err_isolation_wr``, ``cov_err_region_rd``, ``cov_err_region_wr``
     - hbc_ingress_cov
     - an error report of each kind, for a read and for a write
     - ports
   * - ``cov_r_slverr``, ``cov_r_decerr``, ``cov_b_slverr``, ``cov_b_decerr``
     - hbc_ingress_cov
     - each error response on R and on B
     - ports
   * - ``cov_pick_past_older``
     - hbc_ingress_rd_chk
     - an R pick while an older entry of the port's tracker is ready and waits
     - internal
   * - ``cov_hold_stalls_read``, ``cov_hold_stalls_write``
     - hbc_addr_map_cov
     - a host request held at stage 3 of the map by the migration hold
     - internal
   * - ``cov_reread_at_swap``
     - hbc_addr_map_cov
     - a host request waiting in stage 3 of the map reads a new current entry after a table swap,
       then leaves with its current entry once the swap tail has ended
     - internal
   * - ``cov_epoch_fence_wait``
     - hbc_migrate_cov
     - the epoch fence waiting on a request of the old epoch
     - internal
   * - ``cov_migration_refused``
     - hbc_migrate_cov
     - a migration start refused by the table check
     - ports
   * - ``cov_refused_past_budget``
     - hbc_migrate_cov
     - a start refused with code 3
     - ports
   * - ``write_before_copy_seen``, ``copy_read_seen``
     - hbc_migrate_prop_chk
     - a host write to the watched line leaves the map after an earlier one and before the copy
       read, and a copy read leaves while the location of the line is known
     - ports of the map and the engine
   * - ``write_during_copy_seen``, ``write_after_copy_seen``
     - hbc_migrate_prop_chk
     - the copy write is admitted while a host write to the line waits in the map, and a host write
       leaves the map after the copy
     - ports of the map and the engine
   * - ``cov_idle_pre``, ``cov_idle_pre_refresh_off``
     - hbc_pc_sched_cov
     - an idle PRE on the row bus, and one with refresh disabled
     - internal (idle-close request)
   * - ``cov_idle_pre_arrival_drop``, ``cov_idle_pre_then_arrival``
     - hbc_pc_sched_cov
     - an idle PRE dropped because a request to its bank arrived in its cycle, and a request to the
       bank arriving while the idle PRE is on the row bus
     - internal (idle-close request)
   * - ``c_pass_port_read``, ``c_pass_port_write``, ``c_pass_mig_read``, ``c_pass_mig_write``
     - hbc_stack_router_chk
     - a port's read, a port's write and the migration engine's copy read and copy write admitted
       from the second window entry ahead of a head that cannot request
     - internal (router window)
   * - ``c_urgent_admitted``, ``c_urgent_checked``
     - hbc_stack_router_chk
     - an urgent write head admitted, and one admitted with the premise of the wait bound held
     - internal (urgent flag)

Results
-------

A run of ``bash .ci/run`` on a clean clone with two cores (``taskset -c 0,1``) gave the following
with no exclusion, on the commit before these results were written in. The cover points are those
of the list above, counted on the data of that run. The count is summed over every bench, and no
cover point counts while its unit's reset is asserted.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - line points of ``rtl/``
     - 90% or more
     - 572 of 574 (99.7%)
   * - branch points of ``rtl/``
     - 90% or more
     - 766 of 768 (99.7%)
   * - cover points hit
     - every one
     - 69 of 69

In that run ``c_urgent_admitted`` and ``c_urgent_checked`` were hit 769 and 264 times and
``cov_pick_past_older`` 567,447 times.

Every design unit is at 100% except three.

* hbc_sched_derive (8 of 8 lines, 19 of 20 branches). The zero age period (an age cap of 0 or 1)
  is never run, because no test programs it.
* hbc_migrate (50 of 51 lines, 68 of 68 branches). The ``default`` arm of the phase case is never
  run.
* hbc_rebalancer (30 of 31 lines, 57 of 58 branches). The ``default`` arm of its state case is
  never run.
