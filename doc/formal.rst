Formal proofs
=============

``make formal`` runs SymbiYosys on four small harnesses in ``formal/``. Each harness instantiates
one unit, or the migration engine with two map pipelines, and ties the configuration to constants.
The properties sit in checker modules in ``rtl/chk`` (files ending in ``_prop_chk.sv``). The
ingress, read tracker and scheduler checkers are bound to their units. The migration checker is
instantiated by its harness and bound to the first port's write map of ``hbc_top`` by
``hbc_migrate_prop_bind.sv``. All of them are listed in ``rtl/hbc_chk.f``, so the same assertions
run in the top-level benches of ``make test``, and the scheduler bench picks up the scheduler
checker as well.

Method
------

Every property is a single expression over registered monitor state, written once as
``assert property (@(posedge clk) disable iff (!rst_n) expr)``. Yosys accepts that form and
Verilator checks it as concurrent SVA. Nothing uses implications or sequences.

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
* Every task runs from reset. A register without a reset in a harness (the migration tables and
  the watched line) starts at a value the solver picks and holds it.

Sizes
-----

The formal build reads ``formal/hbc_cfg_pkg.sv`` in place of a build package. It has two ports,
one stack, 8 PCs, a 4-entry PC queue and 4 device granules, and the harnesses use 2-bit AXI IDs
for the read tracker and 1-bit IDs for the isolation harness. Some sizes are constants of
``hbc_pkg`` that the build packages cannot change, so those units are proved at their full size.

.. list-table::
   :header-rows: 1

   * - constant
     - formal value
     - what a smaller proof would need
   * - TRACKER_DEPTH (read tracker)
     - 128
     - TRACKER_DEPTH and TAG_W taken from the build package, so that 8 entries can be tried
   * - TABLE_ENTRIES (migration)
     - 64
     - TABLE_ENTRIES from the build package, because the start check reads every entry and no copy
       can begin before about cycle 70
   * - NUM_BANKS (scheduler)
     - 16
     - NUM_BANKS and BG_W from the build package
   * - QUEUE_DEPTH (scheduler)
     - 4
     - already set by the build package

Harness environments
--------------------

Each harness leaves every input free except for the rules below.

* Read tracker. The map side returns data or an error completion only for a tag that is in flight,
  once. In the ``order`` task bursts are full-line INCR bursts inside their 4 KB page and the port
  owns every granule. The ``free`` task has no such limit.
* Isolation. None. The extent and owner tables are free inputs in every cycle.
* Scheduler. The timing registers hold short values (tRCD 2, tRP 2, tRAS 3, tRC 5, tRRD_S 1,
  tRRD_L 2, tFAW 4, tCCD_S 1, tCCD_L 2, tWTR_S 1, tWTR_L 2, tRTW 2, tWR 1, tRTP 1, tRFCpb 4,
  tRFCab 6, tRREFD 1), the age cap is 4, REF_TREFI is 48 and both refresh limits are 1. Requests
  use two rows, four banks in two bank groups, two columns and eight tags. An enqueue needs a free
  credit, a tag is not reused while its request is queued, and ticks are at least REF_TREFI / 2
  apart.
* Migration. Region 0 is the only enabled region, at 1,024 lines on one stack. Host requests are
  writes to region 0 with four tags, none reused while in the map or the router. A router and PC
  queue model admits requests and returns copy data whenever the solver chooses, and it reports
  its old-epoch requests to the fence.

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
     - a line leaves for the map only if the owner table gives its device granule to this port in
       that cycle
   * - ``dram_timing``
     - scheduler
     - every command keeps the timing and bank-state rules of the interface specification, checked
       against a model of the last command per bank, per bank group and per PC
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
       ready and both lane grants given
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

The service bound of ``oldest_progress`` is computed from the registers as the age cap plus
2 x max(tRAS, WL + 2 + tWR, tRTP), 2 x tRP, tRFCab, tRFCpb, tRCD, tRC, tRTW, WL + 2 + tWTR_L,
tCCD_L and 32 cycles. It covers one forced refresh, one REFpb under way, closing and reopening the
bank, one turnaround, the two selection stages and the 15-cycle write stall. A request becomes
the oldest once the at most QUEUE_DEPTH - 1 requests ahead of it have issued, so QUEUE_DEPTH times
this bound limits every wait. That product is not checked on its own. At the formal timings the
bound is 83 cycles.

Results
-------

.. list-table::
   :header-rows: 1

   * - task
     - properties
     - engine
     - depth
     - result
     - time (s)
   * - ``formal_ingress_rd_order``
     - every ingress read property, with the line marker
     - smtbmc, yices
     - bounded, 13
     - pass
     - 100
   * - ``formal_ingress_rd_free``
     - every ingress read property except the marker pair, with any burst and any tables
     - smtbmc, yices
     - bounded, 12
     - pass
     - 66
   * - ``formal_ingress_rd_cover``
     - covers of the order task
     - smtbmc, yices
     - cover, 13
     - both reached at step 12
     - 70
   * - ``formal_ingress_isolation``
     - ``read_isolation``, ``write_isolation``
     - smtbmc, yices
     - bounded, 10
     - fail at step 6, see Findings
     - 31
   * - ``formal_sched_safety``
     - every scheduler property
     - smtbmc, yices
     - bounded, 12
     - pass
     - 94
   * - ``formal_sched_cover``
     - covers of the safety task
     - smtbmc, yices
     - cover, 12
     - both reached by step 11
     - 25
   * - ``formal_sched_ready``
     - ``command_after_ready``, ``column_after_grant``
     - abc pdr
     - unbounded
     - pass
     - 15
   * - ``formal_migrate``
     - every migration property
     - smtbmc, yices
     - bounded, 10
     - pass
     - 21

The times are wall-clock seconds of one ``make formal`` run with two tasks at a time, on a shared
8-core machine under a load average of about 28. The whole run took 3 min 36 s.

A failed cover fails its task, because a bounded proof whose depth never reaches the case it
guards proves nothing about that case. The read covers ask for a beat of the watched burst that
follows the end of a same-ID burst ahead of it, with the marker and with RLAST. The scheduler covers
ask for a request that issues behind an earlier request to its own line, and for two column commands
within reach of one bank group's tCCD_L.

The same checkers were compiled into the scheduler bench (both builds), the small top-level bench
and the small migration bench, and every test there passed with them. The migration bench has nine
tests, among them writes in the same cycle as the copy of their line, a sweep of the copy pointer
and writes across the swap. Whether the watched line also saw host writes during its copy in those
runs was not measured. The large top-level benches were not rerun with them.

A PDR run of the migration harness was stopped after seven minutes without a result.

Findings
--------

The isolation property fails on today's RTL in both directions, as expected from a check made once
per burst at its address handshake.

* Stimulus. Port 0 issues a one-beat FIXED read to host granule 0 in cycle 1. The extent entry
  maps it to device granule 3, and the owner entry of granule 3 is valid for port 0 in cycle 2,
  when the burst is decoded. Software clears that owner entry in cycle 3.
* Expected. No line for granule 3 leaves port 0 from cycle 3 on. It is either held or answered
  with an error.
* Seen. The line request for granule 3 is accepted by the map in cycle 5.
* The write trace is the same with a one-beat FIXED write whose W beat comes with AW. Its line
  also leaves in cycle 5.

The property stays as written. It should pass once the ingress checks ownership again per line at
its exit.

No other property failed within its depth.

Not covered
-----------

* The migration task does not reach a copy. The start check alone reads 64 entries one per cycle,
  so no copy read can leave before about cycle 70, and a cover run took over ten minutes to reach
  step 77 before it was stopped. Within depth 10 the task checks only the host map with a
  migration that has not started (``write_leaves_once`` and ``write_before_copy_to_old``). In the
  Verilator benches ``rtl/chk/hbc_migrate_prop_bind.sv`` binds the checker to the first port's
  write map, and it watches the first line that the engine copies.
* Depth 12 of the scheduler reaches no ACT after a PRE to the same bank and no RD after a WR to
  the same bank group. tRP and tRC before a reopen, WL + 2 + tWTR_L, and the refresh allowance (two
  ticks are 24 cycles apart) are therefore checked only in simulation. The same holds for
  ``oldest_progress``.
* PDR runs of ``dram_timing``, of the scoreboard properties and of ``refresh_allowance`` did not
  close in five to seven minutes each and are not part of the target.
* The order task covers only full-line INCR bursts. Narrow, WRAP and FIXED bursts and burst errors
  are in the free task, where order is checked by beat counts only.
* Request data is not checked in formal. The transaction-level model checks it in simulation.
