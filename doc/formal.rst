Formal proofs
=============

``make formal`` runs SymbiYosys on four small harnesses in ``formal/``. Each harness instantiates
one unit, or the migration engine with three map pipelines, and ties the configuration to
constants.
The properties sit in checker modules in ``rtl/chk`` (files ending in ``_prop_chk.sv``). The
ingress and read tracker checkers are bound to their units. The migration checker is
instantiated by its harness and bound to the first port's read and write maps of ``hbc_top`` by
``hbc_migrate_prop_bind.sv``. All of them are listed in ``rtl/hbc_chk.f``, so the same assertions
run in the top-level benches of ``make test``.

The scheduler checker checks the commands against the raw timing registers, so that its rules do
not depend on ``hbc_sched_derive``, which turns those registers into the spacings the scheduler
takes. The scheduler never sees the registers, so the checker is instantiated by its harness, by
``hbc_pc_sched_prop_bind.sv`` once for every PC of ``hbc_top`` (from the register outputs), and
by ``dv/sched/hbc_pc_sched_prop_bind.sv`` on the wrapper of the scheduler bench. The scheduler
harness also reads the bound checkers of the scheduler and its refresh slice
(``hbc_pc_sched_chk.sv``, ``hbc_refresh_chk.sv``), whose invariants over the queue, the hit bits,
the wait and link chains and the refresh credits are proved in a task of their own. No harness
reads the checkers of the primitives (``hbc_fifo_chk.sv``, ``hbc_age_matrix_chk.sv`` and the
others of ``rtl/prim``), so their assertions run in simulation only.

Method
------

Every property is a single expression over registered monitor state, written once as
``assert property (@(posedge clk) disable iff (!rst_n) expr)``. Yosys accepts that form and
Verilator checks it as concurrent SVA. Nothing uses implications or sequences. The scheduler and
refresh bound checkers were written with implications and have been rewritten in this form
(``a |-> b`` as ``!a || b``, and ``a |=> b`` with ``a`` registered), and their one-hot checks no
longer use ``$onehot0``, which Yosys lacks.

The monitors follow the environment and monitor split of the case study on model checking the FIRE
automotive safety chip (its sections on the environment and on the monitor). A monitor watches the
ports, recognizes a legal request sequence and keeps a few flags and counters about it. A property
then states what must hold while that flag is set. Where a unit has many requests in flight, the
monitor watches one of them, chosen by the solver.

* In formal the choice is a wire left undriven, which SymbiYosys turns into a free input. In
  simulation a 16-bit LFSR makes the choice.
* Environment rules are assumptions, which Verilator checks like assertions. Where a simulation
  bench may legally break a rule (for example ticks closer than REF_TREFI / 2 after a change of
  REF_TREFI, or a bench that reuses a tag), the scheduler monitor instead drops a legal flag for
  good and the dependent properties stop there. The assumption is then made only under
  ``FORMAL``.
* Every task runs from reset. A register without a reset in a harness (such as the watched line)
  starts at a value the solver picks and holds it. The migration tasks begin after a fixed opening
  that the sby script simulates (see Harness environments).

Sizes
-----

The formal build reads ``formal/hbc_cfg_pkg.sv`` in place of a build package. It has two ports,
one stack, 8 PCs, a 4-entry PC queue and 4 device granules, and the harnesses use 2-bit AXI IDs
for the read tracker and 1-bit IDs for the isolation harness. The scheduler harness reads
``formal/hbc_cfg_sched_pkg.sv``, which has the same sizes and 4 banks in 2 bank groups
(NUM_BANKS 4, BG_W 1) in place of the 16 banks in 4 bank groups of both builds. The bank and
bank-group counts are build-package constants for this reason, and no scheduler or refresh RTL
assumes particular values. Some sizes are constants of ``hbc_pkg`` that the build packages cannot
change, so those units are proved at their full size.

.. list-table::
   :header-rows: 1

   * - constant
     - formal value
     - what a smaller proof would need
   * - TRACKER_DEPTH (read tracker)
     - 128
     - TRACKER_DEPTH and TAG_W taken from the build package, so that 8 entries can be tried
   * - TABLE_ENTRIES (migration)
     - 64, of which the start check reads 2
     - already set by the engine's CHECK_ENTRIES parameter (TABLE_ENTRIES in both builds), the
       number of entries the start check reads, so a copy can begin within ten cycles of reset
   * - QUEUE_DEPTH (scheduler)
     - 4
     - already set by the build package

Harness environments
--------------------

Each harness leaves every input free except for the rules below.

* Read tracker. The map side returns data or an error completion only for a tag that is in flight,
  once. ``iso_hold`` and the error report handshakes are free. In the ``order`` task bursts are
  full-line INCR bursts inside their 4 KB page, the port owns every granule and the extent table
  keeps its first value. A line revoked at the exit never reaches the map, so a table change there
  would shift the line numbering of the marker. The ``free`` task has no such limit, and both
  tables are free in every cycle.
* Isolation. The harness models the fence of the register block. An EXTENT or OWNER write may
  start its setup phase in any cycle outside another such write, and ``iso_hold`` is high from the
  next cycle. The access phase ends in the first cycle with ``iso_busy`` low. At that edge both
  tables take any new value and ``iso_hold`` falls. Otherwise the tables hold, and they start at
  any value. The map may take a line or admit one in any cycle, but a line is admitted
  (``adm_rd_valid``, ``adm_wr_valid``) or completed outside every region (``map_rd_err_valid``,
  ``map_wr_err_valid``) only after the map has taken it.
* Scheduler. The harness drives ``hbc_sched_derive`` with the timing registers, as ``hbc_top``
  does, and the scheduler takes its spacings and its age tick. The registers hold short values
  (tRCD 4, tRP 2, tRAS 3, tRC 6, tRRD_S 1, tRRD_L 3, tFAW 4, tCCD_S 1, tCCD_L 3, tWTR_S 1,
  tWTR_L 2, tRTW 3, tWR 1, tRTP 1, tRFCpb 4, tRFCab 6, tRREFD 1), the age cap is 4, REF_TREFI is
  32 (its smallest legal value), the postponement limit is 1 and the pull-in limit 2. tRCD above
  3 takes the pending-bit path of the timing unit, and tRC - tRP and tRCD, not tRAS, set the ACT
  to PRE spacing. The recovery count of the derive unit needs 1,024 ready cycles, so its output is left
  unused, and ``recovered`` rises in a cycle the solver picks and stays high until reset. The tick
  counter is held while refresh is off, the PHY is not ready or recovery is not over, so a tick
  needs REF_TREFI / 2 such cycles in a row, which covers the hot period. The pace input is free.
  The progress task sets the harness parameter ``SHORT_TIMING``, which puts every timing register
  at 1, the age cap at 2 and REF_TREFI at 74 (see the service bound under Properties), and holds
  the PHY ready. The other tasks keep the values above.
  Idle row close (SCHED_CTRL bit 31) is a free input of the harness, so every scheduler task
  proves its properties with the field on, off and changing in any cycle. A constant 1 would
  leave the open-page behaviour of the reset value unproved, and the scheduler registers the field
  and needs no rule about when it may change, so a free input gives the stronger result.
  Requests use two rows, the four banks, two columns and eight tags. An enqueue needs a free
  credit, and a tag is not reused while its request is queued.
* Migration. The harness has the engine, the migration map and one port's host read and write maps.
  Region 0 is the only enabled region, at 128 lines on one stack, so a bucket has two lines. That is
  below the region size the register block accepts, but the map and the engine take the lines per
  bucket from ``size_log2`` and have no special case for the smallest size. The start check reads 2
  entries (``CHECK_ENTRIES``). The current table puts bucket i in slot i, and the budget of 65 slots
  leaves slot 64 as the only hole, so the region is full. The staging table moves bucket 0 into the
  hole and keeps every other entry. No unit reads the budget, so the swap cover checks from the
  tables that the region is full. Both tables keep their contents across a reset, which stands for
  software writing them again, and the swap copies staging into the current table as the register
  block does.

  Host requests use the four lines of buckets 0 and 1 and four tags per map, with no tag reused
  while its request is in the map or the router. The watched line is one of these four lines, chosen
  by the solver. A router and PC queue model admits requests and returns copy data whenever the
  solver chooses, and it reports its old-epoch requests to the fence. Reset can be asserted in any
  cycle after the opening.

  Every task begins after an opening of 8 cycles with reset in cycle 0, a software start in cycle 1
  and no host request, admission or return. The script simulates it with ``sim -w`` and the solver
  starts from the state it ends in, where the engine has passed the start check and started its
  first line. The assertion ``opening_simulated`` fails at step 0 if that step is left out. The
  ``writes`` task allows at most one host write and no read in the run, the ``reads`` task one read
  and no write, and the cover task one of each (``HBC_FV_WRITES``, ``HBC_FV_READS``). The ``safety``
  task has no such limit.

Properties
----------

.. list-table::
   :header-rows: 1

   * - property
     - checker
     - meaning
   * - ``tag_fresh``
     - ingress read
     - a line request never carries a tag that is still in flight
   * - ``no_invented_beat``
     - ingress read
     - R is valid only for an ID with an open burst
   * - ``burst_length``
     - ingress read
     - the watched burst gets exactly AxLEN + 1 beats, once its same-ID predecessors have ended
   * - ``id_order``, ``own_data``
     - ingress read
     - a beat carrying the watched burst's data leaves only after every earlier burst of its ID has
       ended, and every OKAY beat of the watched burst in that turn carries its data
   * - ``free_count_range``
     - ingress read
     - the free entry count never wraps below zero (it stays at or below 128)
   * - ``read_isolation``, ``write_isolation``
     - ingress
     - a line is placed in the request register towards the map only if the owner table gives its
       device granule to this port in the cycle it is placed
   * - ``read_handover``, ``write_handover``
     - ingress
     - a line is handed to the map only if the owner table gives its device granule to this port in
       that cycle
   * - ``fence_drained``
     - ingress
     - when a table change takes effect, no line placed under the old tables is still in flight
   * - ``dram_timing``
     - scheduler
     - every command keeps the timing and bank-state rules of the interface specification, checked
       against a model of the last command per bank, per bank group and per PC that is computed
       from the raw timing registers. Every bank counts as open after a reset, because the HBM
       keeps its banks. In simulation each spacing is held to the smallest register value held
       since it started, as Refused writes allows for a write, and the formal harnesses hold the
       registers constant and use them directly.
   * - ``recovery_first``
     - scheduler
     - after a reset the first command is a PREA, issued only after a cycle with ``recovered``
       high
   * - ``command_after_ready``, ``column_after_grant``
     - scheduler
     - a command follows a cycle with the PHY ready, and a RD or WR a cycle with its lane grant
   * - ``refresh_allowance``
     - scheduler
     - no bank owes more than the postponement limit or has pulled in more than the pull-in limit
   * - ``issue_once``, ``issue_address``
     - scheduler
     - every column command matches exactly one queued request and addresses its bank, row and
       column
   * - ``line_order``
     - scheduler
     - a request never issues while an older request to the same line is queued
   * - ``oldest_progress``
     - scheduler
     - the oldest request issues within the service bound below, counted in cycles with the PHY
       ready, both lane grants given and the recovery PREA issued
   * - ``a_*`` (internal)
     - ``hbc_pc_sched_chk``, ``hbc_refresh_chk``
     - the queue, credit, pick, age, link, wait, hit-bit, tRCD and idle-close invariants of the
       scheduler and the credit, pacing and forced-refresh invariants of the refresh slice
   * - ``write_held_during_copy``
     - migration
     - no host write to the watched line leaves the map between its copy read and the admission of
       its copy write
   * - ``write_after_copy_to_new``
     - migration
     - a host write that leaves after the copy goes where the copy write went
   * - ``write_before_copy_to_old``, ``copy_after_writes``
     - migration
     - host writes before the copy all go to one location, the copy reads that location, and it
       leaves only once those writes are admitted
   * - ``write_leaves_once``
     - migration
     - a host write leaves the map at most once
   * - ``writes_in_map_fit``
     - migration
     - the map never holds more host write lines than the checker's queue of 8 watch flags
   * - ``read_held_during_copy``
     - migration
     - no host read of the watched line leaves the read map between its copy read and the
       admission of its copy write
   * - ``read_after_copy_to_new``, ``read_before_copy_to_old``
     - migration
     - a read that leaves after the copy goes where the copy write went, and a read that leaves
       before the copy read goes where the host writes and reads before it went

The service bound of ``oldest_progress`` is computed from the registers as the age cap plus
2 x max(tRAS, WL + 2 + tWR, tRTP), 2 x tRP, tRFCab, tRFCpb, tRCD, tRC, tRTW, WL + 2 + tWTR_L,
tCCD_L and 32 cycles. It covers one forced refresh, one REFpb under way, closing and reopening the
bank, one turnaround, the two selection stages and the 15-cycle write stall. A request becomes
the oldest once the at most QUEUE_DEPTH - 1 requests ahead of it have issued, so QUEUE_DEPTH times
this bound limits every wait. That product is not checked on its own.

The bound takes "oldest first" of Scheduling parameters (interface specification) literally. Once
the oldest request is aged, no younger request issues ahead of it, so it waits only for its own
bank, one refresh and the commands already issued.

At the timings of the other scheduler tasks the bound is 88 cycles, more than twice the deepest of
them. The progress task (``formal_sched_progress``) therefore runs with the smallest values:

.. list-table::
   :header-rows: 1

   * - setting
     - value
     - reason
   * - every timing register
     - 1
     - the least spacing that a rule between two commands can ask for
   * - age cap
     - 2
     - H = 1, the least H, so an entry ages exactly 3 cycles after its enqueue. Caps of 0 and 1
       give the same H, and the age term would fall further short of those 3 cycles.
   * - REF_TREFI
     - 74
     - the bound allows for one forced refresh. The hot period is then 37 cycles, so the first
       tick comes at step 38 at the earliest and a second one not before step 75, past the depth
   * - postponement and pull-in limits
     - 1 and 2
     - as in the other tasks

With WL = 4, WL + 2 + tWR and WL + 2 + tWTR_L are 7, and the bound is
2 + 2 x 7 + 2 x 1 + 1 + 1 + 1 + 1 + 1 + 7 + 1 + 32 = 63 cycles. The values are legal. F of Refresh
is 5 + 2 + 7 = 14 cycles, and both F and tRFCab are within the hot period of 37.

The 32-cycle constant stays as it is. We counted the cycles that no register term covers at these
values from Scheduling parameters and Refresh:

* one cycle of ageing past the cap (2H + 1 = 3 against a cap of 2),
* the two selection stages,
* NUM_BANKS + 1 = 5 cycles for the forced refresh to find the bank at the limit,
* one cycle on each of the eight terms at 1 (2 x tRP, tRFCab, tRFCpb, tRCD, tRC, tRTW, tCCD_L),
  because the scheduler keeps two cycles between commands to one bank, as F does for tRP,
* the row bus taken by refresh of the three other banks, at most one REFpb and one PRE each
  before the tick and again after it (12 cycles).

That makes 28 cycles. The write stall does not hold back an aged request, because aged requests
issue in either direction. This count is ours and is no proof of the bound. The task checks the
bound within its depth.

The task is a bounded proof with abc bmc3 to depth 74. The counter of the oldest request starts
after the recovery PREA, which comes at step 3 at the earliest, so it can first pass the bound at
step 69. A violation can therefore show at steps 69 to 73, with up to four cycles that do not
count or a later start. The PHY is held ready in this task, which cut its run time on a trial
copy of the scheduler from 186 s to 36 s. A cycle with the PHY not ready counts in no wait and
holds every command, and cycles without a lane grant, which also count in no wait, stay free.

The waits that the task checks overlap at most one tick. Over a longer run at these values a wait
could meet two forced refreshes, which the bound does not allow for, unless the hot period is at
least the bound plus F plus tRFCab (78 cycles). At REF_TREFI 32 a forced refresh can follow every
16-cycle tick and take most of it (Refresh), and no bound holds there.

The migration checker follows the writes to the watched line by their order, not by their tag.
Every line of a write burst carries the burst's tag, so several lines of one tag can be in the map
at once. The map keeps its lines in order, and the checker queues a watch flag for every host
write it takes, one cycle after the input handshake, once the map has said whether the line
matched a region. The flag at the head of the queue belongs to the next write that leaves. In the
router each stack admits the lines of one channel in order, so the checker counts, per stack and
tag, the admissions still to come before the last watched write is in its PC queue. A read line
keeps its tag to itself while it is in flight, so reads are followed by a flag per tag from the
read map's input to its output or its no-region completion.

A region's table and geometry change only while the region is disabled, so the checker drops the
copy state, with the new location it had kept, at every change of the region configuration. In
the benches the first instance then moves its watch to the next line that the engine copies. In
the harness the region configuration never changes. When a line is copied again after a finished
copy, the new copy read must read where the last copy wrote.

The bind places a second instance that watches device line 0 from reset on. In the migration
benches that is line 0 of bucket 0 of region 0, which the engine copies first whenever bucket 0
moves, so the host writes before its copy read are checked as well. The line is a constant of the
bind, because a line that changed under traffic would leave the checker with the locations of
another line.

The isolation checker sees a line leave the ingress when a request register that was empty or
handed over in the previous cycle is valid. The line was then placed at the last edge, so it is
checked against the tables of the previous cycle. The checker keeps its own count of lines in
flight, from these placements down to the admissions and the error completions of the map, and it
does not read ``iso_busy`` for it. A table change seen in a cycle took effect at the last edge. At
that point every line placed up to and including that edge must have been admitted or completed.
A line whose admission is signalled in the cycle that ends at that edge is in its PC queue when
the change takes effect, and it counts as done.

The handover pair is the promise of the interface specification for lines that reach the address
map. It holds only because the fence keeps the tables still while a line waits in a request
register. Three rules of the environment are assumptions in the checker: ``table_fenced`` (a table
changes only at the edge after a cycle with ``iso_hold`` high and ``iso_busy`` low) and
``rd_retire_live`` and ``wr_retire_live`` (no more admissions and error completions than lines
the map has taken). In the top-level benches Verilator checks them like assertions against the
register block and the map.

The extent part of the exit check (the entry is valid and still names the decoded granule) is not
stated as a property, because the line request carries no host granule.

Results
-------

.. list-table::
   :header-rows: 1

   * - task
     - properties
     - engine
     - depth
     - result
     - 2 cores (s)
     - 8 cores (s)
   * - ``formal_ingress_isolation``
     - ``read_isolation``, ``write_isolation``, ``read_handover``, ``write_handover``,
       ``fence_drained``
     - smtbmc, bitwuzla
     - bounded, 16
     - pass
     - 140
     - 125
   * - ``formal_ingress_iso_cover``
     - covers of the isolation task
     - smtbmc, yices
     - cover, 12
     - all three reached by step 10
     - 28
     - 27
   * - ``formal_ingress_rd_order``
     - every ingress read property, with the line marker
     - smtbmc, yices
     - bounded, 13
     - pass
     - 53
     - 46
   * - ``formal_ingress_rd_free``
     - every ingress read property except the marker pair, with any burst and any tables
     - smtbmc, yices
     - bounded, 12
     - pass
     - 35
     - 35
   * - ``formal_ingress_rd_cover``
     - covers of the order task
     - smtbmc, yices
     - cover, 13
     - both reached at step 12
     - 64
     - 54
   * - ``formal_sched_safety``
     - ``dram_timing``, ``recovery_first``, ``command_after_ready``, ``column_after_grant``,
       ``refresh_allowance``
     - abc bmc3
     - bounded, 36
     - pass
     - 211
     - 173
   * - ``formal_sched_order``
     - ``issue_once``, ``issue_address``, ``line_order``
     - abc bmc3
     - bounded, 16
     - pass
     - 115
     - 83
   * - ``formal_sched_internal``
     - the ``a_*`` invariants of ``hbc_pc_sched_chk`` and ``hbc_refresh_chk``
     - abc bmc3
     - bounded, 18
     - pass
     - 88
     - 74
   * - ``formal_sched_cover``
     - covers of the scheduler tasks
     - smtbmc, yices
     - cover, 36
     - all ten reached by step 34
     - 35
     - 31
   * - ``formal_sched_ready``
     - ``recovery_first``, ``command_after_ready``, ``column_after_grant``
     - abc pdr
     - unbounded
     - pass
     - 57
     - 28
   * - ``formal_sched_progress``
     - ``oldest_progress``, at the progress values
     - abc bmc3
     - bounded, 74
     - pass
     - 570, on a machine running other builds
     - not run
   * - ``formal_migrate``
     - every migration property, with any number of host requests
     - abc bmc3
     - bounded, 12 after the opening
     - pass
     - 43
     - not run
   * - ``formal_migrate_writes``
     - every migration property, with at most one host write and no read
     - abc bmc3
     - bounded, 22 after the opening
     - pass
     - 55
     - not run
   * - ``formal_migrate_reads``
     - every migration property, with at most one host read and no write
     - abc bmc3
     - bounded, 22 after the opening
     - pass
     - 45
     - not run
   * - ``formal_migrate_cover``
     - covers of the migration checker and the harness, with at most one host write and one read
     - smtbmc, yices
     - cover, 21 after the opening
     - all ten reached by step 20
     - 52
     - not run

The times are wall-clock seconds of each task in the two CI runs of ``bash .ci/run``, on clean
clones at commits e65049b (two cores) and 09ddaf0 (eight cores), whose RTL and proofs are those
described here. CI runs as many tasks at a time as there are cores. In the two-core run
(``taskset -c 0,1``) the cores were shared with a layout and other builds for most of the time, and
``make formal`` took 446 s. The eight-core run had the machine to itself, and ``make formal`` took
173 s. The progress task was added later and has been in neither run. Its time is from a run of
that task alone under ``taskset -c 0,1``, with other work on the remaining cores of the machine.

The four migration tasks came later, and their times are from one run of ``taskset -c 0,1 make
formal`` on a clone with the RTL and proofs described here, while other builds loaded the machine
(load average about 14). All 14 tasks passed and ``make formal`` took 653 s. The migration tasks
took 195 s of task time in that run, against 1,081 s for the other ten, which ran 20% to 35% slower
than in the two-core CI run. They have not been run in CI.

Idle row close was then added to the scheduler harness, and the six scheduler tasks were run
again with two at a time on a machine shared with other builds. All passed, in 230 s (safety),
93 s (order), 61 s (internal), 70 s (cover), 78 s (ready) and 47 s (progress). These times come
from one run outside CI and are not in the table above.

The isolation task uses bitwuzla. With yices, step 13 alone took over four minutes. The scheduler
tasks use abc bmc3. On an early version of the scheduler harness it took 41 s for step 13 of the
whole property set, and smtbmc with yices 100 s.

A failed cover fails its task, because a bounded proof whose depth never reaches the case it
guards proves nothing about that case. The isolation covers ask for a table change after a fenced
write has waited for a line, and after such a change for a line that leaves and for a line that is
revoked. The read covers ask for a beat of the watched burst that follows the end of a same-ID
burst ahead of it, with the marker and with RLAST. The scheduler covers, with the first step
that reaches each in the run with idle close in the harness, ask for a pull-in REFpb (7), an idle
PRE and a request whose handshake meets an idle PRE on the row bus (13 each), two column commands
within reach of one bank group's tCCD_L (14), a request that issues behind an earlier request to
its own line (14), a REFpb to a bank that the refresh slice passed over busy on an earlier lap
(16), an ACT that reopens a bank (17), a RD after a WR to its bank group (19), the PREA of a forced
refresh (21) and a tick that follows a forced REFab after an earlier tick (34). The last is the
case that ``refresh_allowance`` guards, because a bank at the postponement limit then owes one more
unless the REFab came in time. The two idle-close covers are in the harness
(``hbc_pc_sched_fv.sv``).

The migration covers, with the first step after the opening that reaches each, ask for a host
write to the watched line taken in the cycle of its copy read (3), a host read and a host write to
that line taken in one cycle while its copy is under way (3), a host write before the copy that
follows an earlier request to the line (6), a reset while a copy read waits for its data and a
host request is in flight (8), the copy write of the line admitted (16), with a host write to the
line waiting in the map (16), the copy read leaving the map after host requests to the line (16),
a host write and a host read of the line leaving after the copy (20) and the table swap with the
region full after a copy (20). The swap and the reset covers are in the harness
(``hbc_migrate_fv.sv``), because the checker does not see the tables or the reset.

Every checker of ``rtl/hbc_chk.f`` is compiled into the top-level and top-level migration benches
of both builds, and the scheduler, refresh and scheduler property checkers into the scheduler bench
(large, small and the large build through the clock-gate model). In both CI runs every test of
``make test`` passed (269 of 269, with no test listed in ``dv/known_failures.txt``), so no property
fired anywhere. With the refresh slice changed to force one owed refresh late, ``refresh_allowance``
fired in ``sched_hot_at_postpone_limit`` together with ``a_postpone_bound``. The checkers of the
primitives came after those runs. The age matrix and gated register checkers are also compiled
into the scheduler bench, the RAM wrapper checker into the migration and RAM layout benches, and
the synchronizer checker into the rebalancer and thermal benches. The Primitive checkers section
of the test plan gives the runs made with them.

The migration checker that follows writes by their order was run in the top-level and migration
benches of both builds, and every test passed. In the large build migration_live also ran with
seeds 1 to 4, and top_mig_eight_buckets with seeds 2 to 5.

With the second instance on device line 0, top_mig_first_line_hammer passed with seeds 1 to 3 in
both builds, and the migration lists and top-level lists of both builds passed once. The counts
below are the hits of the cover points in the line 0 instance, per seed of
top_mig_first_line_hammer. Writes before the copy are counted only up to the first copy of the
line after a region change. In the large build no round disables the region, so the writes before
the later copies are checked against the last copy's new location and count as after a copy.

.. list-table::
   :header-rows: 1

   * - build
     - ``write_before_copy_seen``
     - ``write_during_copy_seen``
     - ``write_after_copy_seen``
     - ``copy_read_seen``
   * - large, seeds 1 to 3
     - 53, 68, 56
     - 3 of 3 copies in each
     - 2128, 2135, 2130
     - 3 in each
   * - small, seeds 1 to 3
     - 115, 91, 100
     - 3 of 3 copies in each
     - 1492, 1432, 1491
     - 3 in each

With the read properties added, the top-level migration bench passed in the small build (13 of
13 tests) and the large build (17 of 17), seed 1, and so did the migration unit bench (40 of 40),
which runs the engine with its default start check length. The bench hits of the new covers were
not counted.

The fault that sends host writes to a finished bucket to its old slot until the swap, applied to a
copy of the RTL, fired ``write_after_copy_to_new`` in both instances in the small build's
top_mig_first_line_hammer (seed 1), besides the map checker and the read-back.

The isolation checker is in the same list, so it runs in every top-level test of both builds. In
the eight-core CI run its cover ``change_after_wait`` (a table change after a fenced write has
waited for a line) was hit 57 times in the large top-level bench and 50 times in the small one.

A PDR run of the migration harness was stopped after seven minutes without a result. PDR runs of
``dram_timing``, ``refresh_allowance`` and ``issue_once`` alone on the scheduler harness were
stopped after six minutes each, under a load average of about 16, without a result.

Findings
--------

Every property of ``make formal`` holds within its depth.

``oldest_progress`` failed in the progress task at step 70 before the scheduler's rules for the
oldest request went in (see Age cap in the architecture notes). The oldest request was a read to
bank 0, row 0, enqueued at step 3. Its row was opened at step 8, and it was a row hit from step 9 on.
Younger aged writes issued a WR at steps 11, 13, 16, 20, 24, 28, 34, 38, 44, 48, 54 and 60, two to
six cycles apart, and each keeps reads out for WL + 2 + tWTR_S = 7 cycles. Aged requests issue
oldest eligible first, so a younger aged write whose timing is met goes ahead of the older read
that waits for its turnaround. At an age cap of 2 a new write is aged three cycles after its
enqueue, and the three younger slots supply writes often enough. A tick at step 59 forces a
refresh (PREA at step 67, REFab at step 69). At step 70 the read has waited 64 counted cycles and
has not issued. Only one cycle (step 10) lacks a lane grant. The bound allows for one turnaround,
as it should under "oldest first", so this was a fault of the scheduler, not of the bound. With
the other direction's column commands dropped while the oldest entry is an aged hit, and the
column commands of its bank dropped while it is an aged miss, the task passes.

Before the scheduler guarded each PRE against the rows that queued hits still need, the task
failed at step 70 in another way. The oldest request was a write whose row was opened nine times
(steps 7 to 67). Three to six cycles after each of the first eight ACTs, before its WR could go, a
PRE for a younger aged write to another row of the bank closed it again. With every spacing at 1
a PRE is legal as soon as the column of the opened row (tRCD = tRAS), so one cycle in which the
column bus is taken or tCCD_S holds the WR back lets the PRE in. The scheduler bench shows the
same case at the largest spacings.

We ran the task on trial changes of ``hbc_pc_sched.sv``, made on copies outside the repository:

.. list-table::
   :header-rows: 1

   * - change
     - result
   * - while any request is aged, only aged requests of the oldest request's direction take the
       column bus
     - pass in 73 s
   * - the same, with the age update removed (no request ever ages)
     - fails at step 69 in 128 s. Younger row hits and the read and write modes keep the oldest
       request waiting.
   * - the same, with the oldest entry's bank no longer exempt from the PRE guard
     - pass in 59 s, so the task does not show what the exemption is for
   * - on the scheduler before the PRE guard, a guard of our own (no PRE for an aged request to a
       bank where another aged request is a row hit)
     - fails at step 70, by the WR run above
   * - on the scheduler before the PRE guard, only the oldest aged request issues while any request
       is aged
     - pass in 36 s, and fails at step 69 in 50 s with the age update removed

With every scheduler timing register free in a small range and held after reset (tRCD 1 to 5,
tRP 1 to 4, tWR and tRTP 1 to 3, tRFCpb 1 to 6 and so on), ``refresh_allowance`` failed at step 35
with tWR 3 and tRP 4. A tick put bank 0 at the postponement limit of 1, and the forced refresh
started four cycles later. Its PREA had to wait WL + 2 + tWR = 9 cycles after a WR, and its REFab
a further tRP, so the REFab came one cycle after the next hot tick (16 cycles on) and every bank
owed 2 for that cycle. The allowance therefore holds only while half of REF_TREFI is at least the
forced refresh time F that the interface specification gives (Refresh), and with 4 banks F is 18
cycles here (5 + tRP + WL + 2 + tWR). At the shipped values F is 81 cycles against a hot period of
780. The run with free timings took seven and a half minutes to reach step 35, so ``make formal``
keeps fixed values, for which F is 14 cycles.

We then checked F at its limit in this harness, outside ``make formal``, with every assertion but
``refresh_allowance`` removed and tWR raised from 1 so that F is the hot period or one cycle more.
With tWR 4 (F = 17) the task failed at step 35 after 60 s. The trace has a tick at step 17, the last
WR at step 22, the PREA at step 32 and the REFab at step 34, one cycle after the next tick, which is
the longest case of F. With tWR 3 (F = 16) it passed to depth 38, past the second tick, and was
stopped after nine minutes (step 38 ended at 500 s). ``sched_forced_refresh_time`` in the scheduler
bench checks the same bound with 16 banks.

A first port of the scheduler harness let ticks come REF_TREFI / 2 apart across cycles with the
PHY not ready. ``refresh_allowance`` failed there at step 33, with the REFab held back by the PHY
until the next tick. The tick counter is held at 0 in such cycles, and the harness now follows it.

In the large build, ``write_after_copy_to_new`` fired in migration_live (seed 111) and
top_mig_eight_buckets (seed 1), while every read returned the expected data. The checker then
followed the watched write through the map by its tag. In migration_live the watched line 0x400003
was the second line of a four-line WRAP burst (lines 0x400002, 0x400003, 0x400000 and 0x400001,
tag 62). Line 0x400002 left first, was taken for the watched write, and its location (stack 0,
PC 20, bank 4) was compared with the copy write's (stack 0, PC 16, bank 2). The watched write left
one cycle later at the copy write's location. All four firings in top_mig_eight_buckets had the
same cause. We traced both runs, and three more seeds of each test, and matched every write of
port 0 to its line by the map's order. Every write to a copied line went to the copy read's
location before its copy, none left during it, and every one after it went to the copy write's
location. No write was lost or misplaced, and the checker was corrected as described above.

The isolation task failed at step 6 on the ingress that checked ownership once per burst, when the
burst was decoded. The ingress now checks every line again at its exit and fences extent and owner
writes, and the reworked properties pass to depth 16. The earlier property read the owner table at
the map handshake with both tables free in every cycle. Under the fence it is ``read_handover``
and ``write_handover``.

Three faults in the host map, each applied to a copy of the RTL, were run through the migration
tasks. With reads no longer held (``stage4_hold`` only for writes), ``read_held_during_copy``
failed in ``formal_migrate_reads`` at step 5. With reads of a copied line of the current bucket
sent to the old slot until the bucket is done, ``read_after_copy_to_new`` failed in the same task
at step 20, a case that ``formal_migrate`` (depth 12) cannot reach. Host writes to a finished
bucket sent to its old slot until the swap passed ``formal_migrate_writes``. With one moving
bucket the engine's bucket stays current after it is done and its pointer stays past the last
line, so the map chooses the staging entry anyway. This fault needs a second moving bucket, which
the harness does not have, and the top-level benches catch it (see below).

We also ran one-line mutations of the ingress and of the scheduler through the tasks named in
``formal/mutants.sh``, which is not part of ``make formal`` (``bash formal/mutants.sh <folder>
[names]``). Each one failed its task.

.. list-table::
   :header-rows: 1

   * - mutation
     - change
     - properties failing at the first failed step
   * - ``rd_exit_open``
     - the read exit ignores ``iso_hold``
     - ``fence_drained``
   * - ``wr_exit_open``
     - the write exit ignores ``iso_hold``
     - ``fence_drained``, ``write_handover``
   * - ``rd_exit_unchecked``
     - a read line leaves without the exit check
     - ``read_isolation``
   * - ``flight_without_writes``
     - the lines-in-flight count leaves out write lines
     - ``fence_drained``
   * - ``recovery_ignored``
     - the recovery PREA does not wait for ``recovered``
     - ``recovery_first`` (safety, step 3)
   * - ``force_late``
     - a forced refresh starts one owed refresh past the postponement limit
     - ``refresh_allowance`` (safety, step 35)
   * - ``rcd_unpended``
     - the derive unit sets the tRCD pending bit only above 4
     - ``dram_timing`` (safety, step 10)
   * - ``issued_kept``
     - an entry stays valid after its column command
     - ``issue_address`` (order, step 14)
   * - ``wait_dropped``
     - a request to a queued line does not wait for it
     - ``line_order`` (order, step 11)
   * - ``hit_kept_on_pre``
     - a PRE does not clear the hit bits of its bank
     - ``a_hit_row_open`` (internal, step 13)

Not covered
-----------

* The migration tasks are bounded, and the deep ones take a single host request. The ``safety``
  task lets hosts send any number of requests but ends at step 12 of 20 after the opening, which
  reaches the copy read of the first line (step 3), host requests in the cycle of the copy read
  and writes held behind it, but not the copy write (step 16). The ``writes`` and ``reads`` tasks
  reach the swap (step 20) with one host write or one host read. With one request
  ``write_before_copy_to_old`` and ``read_before_copy_to_old`` hold trivially, because they
  compare two host requests, so they are checked only to step 12, before any copy write. Runs
  with two host writes, two host reads, or one of each took 1.5 to 2 times longer for every step
  from step 12 on and were stopped at steps 16 to 18, after 35 to 87 s. The
  opening has no host request, so a host request meets the fence of the first line only after a
  reset, and otherwise from the second line on.
* The migration harness moves one bucket of two lines, in a region below the smallest size the
  register block takes, into the only hole of a full region. A walk over several buckets, a
  window with more than two lines in flight and a second migration after a swap are left to the
  migration benches. The start check reads 2 of the 64 entries, so its refusals are checked only
  in the ``mig`` unit bench. The tables are fixed, so the map's arithmetic for other slots is
  checked only by the map checker in simulation.
* In the
  Verilator benches ``rtl/chk/hbc_migrate_prop_bind.sv`` binds the checker twice to the first
  port's read and write maps. One instance watches the first line that the engine copies after
  reset or after the last change of the region configuration, from its copy read on, and sees few
  host writes in most tests. The other watches device line 0 from reset on, and
  top_mig_first_line_hammer keeps that line busy across three migrations that move bucket 0. Only
  one line is watched in each instance, so a fault that misplaces writes to other lines is caught
  by the read checks and the map checker alone. A planted fault that sends host writes to a
  finished moving bucket to its old slot until the swap fails migration_live and 9 top-level
  migration tests in the large build and 6 in the small build that way. The first instance fired
  as well in migration_live, top_mig_eight_buckets and top_mig_write_twice of the large build and
  in top_mig_small_status_walk, top_mig_small_sw and top_mig_small_write_twice, where the first
  copied line took a write after its bucket was done. Both instances fired in
  top_mig_first_line_hammer of both builds.
* The scheduler is proved with 4 banks in 2 bank groups, a 4-entry queue and one set of timing
  values. Where a value is 1 or 2, a wrong derived spacing goes unseen, because the counters keep
  two cycles between commands to one bank in any case (a planted tRP - 1 passed at tRP = 2).
* The scheduler proofs are bounded. Depth 36 of the safety task reaches one pair of ticks (the
  second comes at step 32 at the earliest) with a forced refresh between them, so the allowance is
  checked at a postponement limit of 1 over one tick period. The order task (depth 16) reaches a
  same-line issue at step 14, and the cost of its properties grows about 2.5 times a step from
  there. The internal invariants (depth 18) are cheaper to check and catch some faults that the
  order task misses, such as a hit bit kept across a PRE (``hit_kept_on_pre`` passes the order
  task).
* ``oldest_progress`` is checked in formal only at the progress values (every spacing 1, age cap
  2, REF_TREFI 74) and only to depth 74, so every wait it checks overlaps at most one tick. At
  other values it runs in the scheduler and top-level benches. A PDR run of it on a trial copy of
  the scheduler that passes the task, with REF_TREFI 160, was stopped after 15 minutes without a
  result.
* ``recovered`` is free in the harness, so the 1,024-cycle wait of ``hbc_sched_derive`` is checked
  only by ``sched_reset_recovery`` in the scheduler bench. The pace input is free, which allows
  more pulses than the pace counter gives.
* PDR runs of ``dram_timing``, ``refresh_allowance`` and the queue properties did not close in
  five to seven minutes each and are not part of the target.
* The isolation harness has one port, so the fence there waits for that port alone. In
  ``hbc_top`` the register block waits for the lines of every port.
* Within depth 16 the isolation task reaches one fenced write that waits for a line (its change
  takes effect at step 9) and the lines that leave after it. No cover asks for a second fenced
  write with lines in flight, so whether the depth reaches one is not known.
* The interface specification bounds the wait of a fenced write at 8 access cycles when every line
  in flight goes to a different PC with an empty queue. That bound needs the map and the router
  and is not checked in formal.
* The order task covers only full-line INCR bursts. Narrow, WRAP and FIXED bursts and burst errors
  are in the free task, where order is checked by beat counts only.
* Request data is not checked in formal. The transaction-level model checks it in simulation.
