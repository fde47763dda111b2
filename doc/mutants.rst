Mutation testing
================

``make mutants`` plants 34 faults in the RTL, one line each, and checks that the testbenches catch
every one of them. Thirty were drawn from the RTL and four are faults of an earlier draw put back
in the table (Restored rows below). The faults are deliberate test bugs. Each one is applied to a copy of ``rtl/``
under ``build/mutants/<id>/rtl`` and never to the product, which has no define or switch for them.

Each mutant is built into the smallest bench that covers its line and run against one named test.
The bench sources and the bound checkers are read from the working tree, so only the one RTL line
differs from a normal build. The table of mutants is ``mutants/mutants.tsv`` and the script is
``mutants/run.sh``.

Running
-------

``make mutants`` runs ``JOBS`` mutants at a time (``nproc`` by default), each with one compile
job. The unmutated top-level build runs first and alone, with all ``JOBS`` slots, and fills the
ccache that the top-level mutants then hit. The top-level mutants and the equivalence proofs start
next, because they take longest. Before a kill is counted, every test named in the table is run
once on an unmutated copy of its bench and must pass.

* ``MUTANTS="3 17"`` runs only those rows.
* ``MUTANT_BUILD_LIMIT`` and ``MUTANT_TEST_LIMIT`` set the wall-clock limits of one build or proof
  and of one test run (1,800 s and 900 s).
* Every mutant leaves ``build.log``, ``test.log`` (or ``equiv/<build>/equiv.log`` or
  ``miter/<build>/sby.log`` for a proof) and a one-line ``result`` in its folder.

The run prints one PASS or FAIL line per unmutated test and per mutant, a count of killed, proved
and waived rows, and closes with ``N passed, N failed``. It exits non-zero when any line fails.

Verdicts
--------

.. list-table::
   :header-rows: 1

   * - verdict
     - meaning
   * - killed (assertion)
     - a bound checker in ``rtl/chk`` fired while the named test ran
   * - killed (watchdog)
     - a cycle bound of the testbench stopped the test (no progress, no command, or the oldest
       request past its bound)
   * - killed (mismatch)
     - the named test failed on a data or model check
   * - equivalent (equiv)
     - the equivalence passes of Yosys proved the mutated module equal to the original, alone, in
       both builds
   * - equivalent (miter)
     - the miter named in the note proved the mutated module equal to the original in the
       context the miter states, in both builds
   * - survived
     - the named test passed with the mutant in place
   * - error
     - the copy could not be made, the bench did not build, the proof did not finish, the run
       crashed, or the test ran past its wall-clock limit

A build error or a time-out is never a kill. A row passes when its result column says killed and
the run kills it, says equivalent and the proof passes, or says waived and it survives. Every other
outcome fails the run, so a survivor fails until it gets a new test, a proof or a waiver, and a
row that can no longer be applied or built fails as well. The table itself is checked first. Rows
1 to 30 are the draw and must be 30 rows, 15 of them control. A row above 30 must be a restored
row, whose note begins with ``restored``. Every location must name an RTL file, and every waived or
equivalent row must give its reason in the note column. At most two rows of the whole table may be
waived. Lines of
the table that begin with ``#`` record the draw and are not rows. ``MUTANT_PARTIAL=1`` accepts a
table with fewer rows (at most 30, and at most 15 of each class) and says so in the run's first
line. It is meant only for the time while rows are drawn, and neither CI nor ``make mutants``
sets it.

Proving equivalent rows
-----------------------

For an equivalent row the run does not simulate. It proves the mutated module equal to the
original in the small and in the large build, each time with that build's file list, and the row
passes only when both proofs pass. There are two methods, and the note of the row selects one.

* A row whose fault is invisible at the ports of its module is proved alone, with the equivalence
  passes of Yosys. Both versions are read (``read_slang``, ``prep -flatten``, ``async2sync``) and
  their nets are matched by name (``equiv_make``, then ``equiv_struct -icells``).
  ``equiv_induct -seq 1`` shows that no matched net can differ in the cycle after one in which
  all of them agree, and ``equiv_simple`` then proves every matched net equal for any common value
  of the registers. Started in the same state, the two versions therefore agree on every output
  and every register in every cycle. The induction runs first because it finds a difference within
  about three minutes, where ``equiv_simple`` alone took more than seven minutes to fail on
  ``hbc_regs``.
* A row whose fault is invisible only in the block names its miter in the note
  (``mutants/<module>_miter.sv``). The run reads the original and the mutated file under the names
  ``<module>_gold`` and ``<module>_gate``, next to the other files of the build, and SymbiYosys
  proves every assertion of the miter by k-induction at depth 6 (``smtbmc bitwuzla``). The miter
  drives both versions from the same free inputs, states as an assumption what the rest of the
  block guarantees, and asserts that their outputs are equal. Its induction lemmas relate the
  registers of the two versions, so the induction closes. The assumption is not proved by the
  miter, so the row's note names the assertions that check it in simulation.

Both methods model undefined bits. An out-of-range select is read as undefined bits
(``-Wno-range-oob``) instead of failing the read, so the proof passes where the assignment cuts
those bits off again and fails where such a bit reaches a register or an output. A net that has
another width in the mutant is not matched by name, and its logic is proved as part of the nets
around it.

The run used eqy before. eqy cut ``hbc_regs`` into 8,549 partitions, nearly one per register
bit. Partitioning took 7 minutes and eqy did it twice, once to find the nets of another width,
and the 2,920 partitions it proved in the next 7.6 minutes put the rest at about 22 minutes, so
one proof needed about 36 minutes on one core against a limit of 30. The equivalence passes prove
the same module in 64 to 95 s per build.

Drawing the lines
-----------------

The lines of the table were drawn on the RTL of commit f047552. ``mutants/lines.sh`` lists every
line of ``rtl/*.sv`` and ``rtl/prim/*.sv`` that can carry a one-line fault, 2,480 lines on that
RTL. That is every assignment, condition, case item, for header, return and port connection with
an expression. It leaves out comments, declarations, ports, typedef bodies, ``localparam`` and
``parameter`` lines and connections of a bare signal name. The checkers in ``rtl/chk`` are never
drawn.

The 30 drawn rows are shared among the files in proportion to their lines. Every file with ten or more
lines gets one row first, which takes 27 rows. The remaining three go one each to the files with
the largest remainder of their proportional share (30 times the file's lines over 2,480) after the
rows already given, which are ``hbc_regs.sv``, ``hbc_ingress_rd.sv`` and ``hbc_migrate.sv``. The
four files with fewer than ten lines get none.

Within a file, half the rows are control and half datapath. A file with an odd share rounds up
to control or to datapath in turn, in the order of the list below, starting with control. That
gives 15 rows of each class.

.. list-table::
   :header-rows: 1

   * - file
     - lines
     - proportional share
     - rows
     - control
     - other
   * - ``rtl/hbc_addr_map.sv``
     - 122
     - 1.476
     - 1
     - 1
     - 0
   * - ``rtl/hbc_data_buf.sv``
     - 26
     - 0.315
     - 1
     - 0
     - 1
   * - ``rtl/hbc_data_lane.sv``
     - 138
     - 1.669
     - 1
     - 1
     - 0
   * - ``rtl/hbc_drain.sv``
     - 35
     - 0.423
     - 1
     - 0
     - 1
   * - ``rtl/hbc_ingress.sv``
     - 28
     - 0.339
     - 1
     - 1
     - 0
   * - ``rtl/hbc_ingress_dec.sv``
     - 50
     - 0.605
     - 1
     - 0
     - 1
   * - ``rtl/hbc_ingress_pkg.sv``
     - 11
     - 0.133
     - 1
     - 1
     - 0
   * - ``rtl/hbc_ingress_rd.sv``
     - 230
     - 2.782
     - 2
     - 1
     - 1
   * - ``rtl/hbc_ingress_wr.sv``
     - 165
     - 1.996
     - 1
     - 0
     - 1
   * - ``rtl/hbc_migrate.sv``
     - 229
     - 2.770
     - 2
     - 1
     - 1
   * - ``rtl/hbc_pc_sched.sv``
     - 206
     - 2.492
     - 1
     - 1
     - 0
   * - ``rtl/hbc_pc_sched_timing.sv``
     - 131
     - 1.585
     - 1
     - 0
     - 1
   * - ``rtl/hbc_pkg.sv``
     - 13
     - 0.157
     - 1
     - 1
     - 0
   * - ``rtl/hbc_rebalancer.sv``
     - 173
     - 2.093
     - 1
     - 0
     - 1
   * - ``rtl/hbc_refresh.sv``
     - 69
     - 0.835
     - 1
     - 1
     - 0
   * - ``rtl/hbc_refresh_tick.sv``
     - 20
     - 0.242
     - 1
     - 0
     - 1
   * - ``rtl/hbc_regs.sv``
     - 238
     - 2.879
     - 2
     - 1
     - 1
   * - ``rtl/hbc_regs_counters.sv``
     - 61
     - 0.738
     - 1
     - 1
     - 0
   * - ``rtl/hbc_regs_decode.sv``
     - 67
     - 0.810
     - 1
     - 0
     - 1
   * - ``rtl/hbc_regs_errors.sv``
     - 35
     - 0.423
     - 1
     - 1
     - 0
   * - ``rtl/hbc_sched_derive.sv``
     - 56
     - 0.677
     - 1
     - 0
     - 1
   * - ``rtl/hbc_stack_router.sv``
     - 101
     - 1.222
     - 1
     - 1
     - 0
   * - ``rtl/hbc_top.sv``
     - 181
     - 2.190
     - 1
     - 0
     - 1
   * - ``rtl/prim/hbc_age_matrix.sv``
     - 21
     - 0.254
     - 1
     - 1
     - 0
   * - ``rtl/prim/hbc_fifo.sv``
     - 18
     - 0.218
     - 1
     - 0
     - 1
   * - ``rtl/prim/hbc_gated_reg.sv``
     - 13
     - 0.157
     - 1
     - 1
     - 0
   * - ``rtl/prim/hbc_ram_1r1w.sv``
     - 4
     - 0.048
     - 0
     - 0
     - 0
   * - ``rtl/prim/hbc_ram_1r1w_asap7.sv``
     - 23
     - 0.278
     - 1
     - 0
     - 1
   * - ``rtl/prim/hbc_rr_arb.sv``
     - 8
     - 0.097
     - 0
     - 0
     - 0
   * - ``rtl/prim/hbc_rst_sync.sv``
     - 4
     - 0.048
     - 0
     - 0
     - 0
   * - ``rtl/prim/hbc_sync.sv``
     - 4
     - 0.048
     - 0
     - 0
     - 0

``mutants/classes.sh`` puts every line of ``mutants/lines.sh`` in one class before the draw, with
these rules.

* An ``if``, ``else if``, ``case`` or ``for`` line is control, since it holds a condition, a
  selection or a loop counter.
* An assignment or a port connection is classed by the name it drives. The name's meaning is its
  last word, after selects and the stage suffix (``_q``, ``_next``, ``_s2``) are dropped, and a
  struct field is named by its field. It is control when that word is one of the words of state,
  handshakes, enables, selection and counting listed in the script (``valid``, ``ready``, ``req``,
  ``grant``, ``pick``, ``sel``, ``state``, ``phase``, ``count``, ``head``, ``ptr``, ``credit``,
  ``busy``, ``done`` and so on), when it ends in valid, ready or last, or when the name begins with
  valid or ready. A case label in front of an assignment does not change its class.
* A ``return`` is control when it returns a compare or a logic term, and datapath otherwise.
* Every other line is datapath (class ``other`` in the table).

The rule is mechanical, so a few lines land in a class that a reader might not choose, for
example ``pending_any`` (control, by ``any``) and ``write_refused`` (datapath).

Each file's lines of one class were shuffled with a seeded, non-repeating stream, and the first K
lines taken, where K is that file's share of the class:

.. code-block:: sh

   bash mutants/classes.sh | awk -F'\t' -v class=<class> -v file=<file> \
       '$1 == class && index($2, file ":") == 1' |
     shuf -n <K> --random-source=<(openssl enc -aes-128-ctr -pass pass:hbc-mutants-v2 -nosalt </dev/zero 2>/dev/null)

The stream is AES-128 in counter mode over zeros, keyed from the pass phrase ``hbc-mutants-v2``,
and it starts afresh for every list.

The four files of the PC scheduler, its timing and refresh slices and the derived timing block
(``hbc_pc_sched.sv``, ``hbc_pc_sched_timing.sv``, ``hbc_refresh.sv`` and ``hbc_sched_derive.sv``)
were under change at that commit. Their four rows (27 to 30) were drawn afterwards on the changed
RTL of commit 990f4a2, with the same command and the shares above: one control row each for
``hbc_pc_sched.sv`` (89 control lines there) and ``hbc_refresh.sv`` (36), and one datapath row
each for ``hbc_pc_sched_timing.sv`` (71 datapath lines) and ``hbc_sched_derive.sv`` (37). The
shares were not computed again on that RTL.

Writing the faults
------------------

Each fault was written by hand on its drawn line before it was run, as a slip that an engineer
could make on that line: a compare or operator swapped, a term left out, a neighbouring signal,
index or pointer taken for the right one, a copy of the line above or below, a wrong constant or
polarity, or a slice moved by one. Every drawn ``for`` header got the same slip, a bound one short
of the end. The fault was not chosen for being easy or hard to catch.

The bench follows the file, as the smallest bench that builds the line.

* ``dv/sched`` takes the age matrix. Its small build runs the scheduler with the plain gated
  register, and its ICG build (``sched/icg``) takes the branch of ``hbc_gated_reg.sv`` under
  ``HBC_ICG_CELL``.
* ``dv/mig`` takes the migration engine, the address map and the functions of ``hbc_pkg.sv`` that
  it calls (map bench), and the layout view of the RAM wrapper (``ram/layout``).
* ``dv/regs`` takes the register block with all of its sub-blocks.
* ``dv/thermal`` takes the refresh tick and ``dv/rebal`` the table walk of the rebalancer. The
  walk only moves entries between stacks, so it runs in the large build.
* Every other line runs one test of ``dv/top`` in the small build.

The tests of the bench were tried from the shortest up, and the first one that killed the mutant
is named. The register bench, the migration bench and the map bench run their whole list in one
process, so there the first failing case of the list is named.

Results
-------

.. csv-table:: Deliberate RTL faults (test bugs planted for mutation testing on a copy of the RTL, never in the product)
   :file: ../mutants/mutants.tsv
   :delim: tab
   :header-rows: 2

Of the 34 rows, 30 are killed, 3 are proved equivalent and 1 is waived. Of the 30 drawn rows, 29
are killed and 1 is waived, and four of the kills need tests that were added for this draw. ``MUTANT_PARTIAL=1 make mutants JOBS=2`` passed on the first 26 rows with 45 passed and
0 failed (the 19 unmutated named tests and the 26 rows) while row 7 was still waived. Row 7 and
its test were then run alone with ``MUTANTS=7``, and rows 27 to 30 with ``MUTANTS="27 28 29 30"``.
Row 29 was first named with sched_refpb_pacing, which passed with the fault in place because it
counts no REFpb, and then with sched_register_sensitivity, whose unmutated run prints the
assertions that its deliberately skewed inner runs fire, so the runner cannot use it. It is named
with sched_reset_recovery, which waits for a REFpb before its reset and stops at its cycle bound
with the fault in place.

.. list-table::
   :header-rows: 1

   * - new test
     - bench
     - row
     - what it checks
   * - map_high_rows
     - map bench
     - 13
     - region 2 at a random stack base in each of six runs, with the top row bit set in every
       second one, and each request at the location the bench computes from the location formulas
   * - pace_stagger
     - ``dv/thermal``
     - 15
     - the pace pulses of every PC, cold and hot at REF_TREFI 1560 and at periods whose pace
       period is shorter than the stagger: PC 0 once every pace period, PC p exactly 3p cycles
       after each pulse of PC 0 and at no other time
   * - isolation_owner_invalid
     - ``dv/top`` (small)
     - 7
     - an OWNER entry cleared with its port field kept while a write's W beats are held and while a
       read waits for read tracker entries, with DECERR, no line written, CNT_ISO_ERR, the error
       log and the old data read back through the port and through a new owner
   * - ram_deep, ram_shallow and ram_flops
     - ``dv/mig`` (``ram/layout``)
     - 26
     - the layout view of ``hbc_ram_1r1w`` in each of its three forms (128 x 64 macros, 32 x 46
       macros, flops) against a reference array, with random writes and reads in the same cycles
   * - error_turns
     - ``dv/top`` (small)
     - 31
     - the first error held in the log after read and write burst errors of one port on idle
       channels, alone, with their address handshakes at one edge and one edge apart, against the
       round-robin turn of the error log model

The layout view instantiates the ASAP7 register-file macros. The platform's Verilog model of those
macros has other pins than their LEF and library views, so ``dv/mig/fakeregfile_model.sv`` models
them from the pins and timing arcs of the library. The read data is launched by the read clock, a
write takes the bits whose mask bit is set, and a read of the word written in the same cycle is
never made, because the library does not say which data it returns.

Notes on the draw
-----------------

* Every drawn fault built, so no line was replaced.
* Row 7 was waived at first. The exit check of the ingress asks for a valid owner entry that names
  the port, and the decode checks the valid bit on its own. No test cleared an owner entry's valid
  bit while a line of that port waited in the ingress with the port field left as it was, so
  dropping the term passed every test. isolation_owner_invalid now does this, with a write's W
  beats held and with a read waiting for read tracker entries, and kills the row.
* Row 9 is waived. It changes only the reset value of the read tracker's ``id_q``. Every use of
  ``id_q`` is gated by the entry's valid bit, ``valid_q`` clears at reset, and an entry's ID is
  written when it is allocated, so no simulation can see the fault. The eqy proof of
  ``hbc_ingress_rd`` did not finish its ``free_next`` partition in 11 minutes, so the row is not
  claimed as equivalent. The equivalence passes did not get through ``equiv_struct`` on that
  module in 10 minutes either, with ``id_q`` left out of the match. A proof by matched registers
  would also need a lemma that an entry's ID is equal in both versions while the entry is valid,
  because the two reset values differ.
* Row 14 survived every rebalancer test in the small build, whose one stack leaves the walk
  nothing to move. In the large build in_turn kills it.
* Row 25 passed the two shortest scheduler tests of the ICG build. The fault clears the per-bank
  refresh count on every write, which sched_load_hot sees as a pull-in past the limit.
* Row 23 and row 25 run in ``dv/sched`` on top of ``hbc_pc_sched.sv`` and ``hbc_refresh.sv``,
  which were under change at this commit. Every ``make mutants`` run checks them again.
* Row 28 falls on the same line as a row of the previous draw, with another fault.
* Row 31 puts back a fault of the first draw, which was waived there because no bench checked
  the order of one port's error events. With the turn fixed, the log takes a read burst error
  ahead of a write burst error of the same edge even when the turn has passed the read channel,
  and error_turns sees the read's address in ERR_ADDR.
* Rows 2, 3, 4, 10, 22 and 24 are killed by the shortest top-level tests, and row 21, which cuts
  the last lane out of the stack router's pool write data, only by all_ports_all_pcs, because the
  tests on one PC use one lane.
* The register block was split into sub-blocks after the draws, so rows 16, 17, 33 and 34 now name
  the sub-block file that their statement moved to, with the same statement and fault.

Restored rows
-------------

Rows above 30 put back faults of the first draw (commit 1853707). They are not among the 30 drawn
rows, and their note begins with ``restored`` and the row's number in that draw. Rows 32 to 34 are
equivalent. ``MUTANTS="32 33 34" JOBS=2 bash mutants/run.sh`` proved all three in 258 s of wall
time (3 passed, 0 failed), and in 269 s on a second run. The proof times below are those of the
first run.

.. list-table::
   :header-rows: 1

   * - row
     - fault
     - why it is equivalent
     - proof
     - small, large
   * - 32
     - the address map takes the chosen entry's stack when ``NUM_STACKS >= 1`` instead of
       ``> 1``
     - both conditions hold in the large build, and in the one-stack small build every entry
       the register block stores has stack 0
     - in context, ``mutants/hbc_addr_map_miter.sv``
     - 55 s, 47 s
   * - 33
     - the slot of a TABLE or STAGING write is taken from ``apb_pwdata[SLOT_W+1:0]``
     - the slot field has SLOT_W (7) bits, so bits 7 and 8 are cut off again
     - alone
     - 68 s, 95 s
   * - 34
     - REGION_BASE is taken from ``apb_pwdata[DEV_LINE_W+1:0]``
     - the base has DEV_LINE_W bits (27 small, 29 large), so the top two bits are cut off
       again, and the select ends at bit 28 or 30, inside the 32 bits of PWDATA
     - alone
     - 64 s, 90 s

The eqy proof of the address map alone found row 32 not equal, because the map's inputs allow an
entry with stack 1 in the small build. The miter holds an original and a mutated copy of each of
the three kinds of map in the block: the host read pipeline, which carries no line, the host write
pipeline and the migration pipeline. Every input is free in every cycle, the migration state and
the region configuration included, and reset is asserted in the first cycle and free after it.
The one assumption is that every entry of ``cfg_cur_table`` and ``cfg_stage_table`` has a stack
below NUM_STACKS. The miter asserts that ``in_ready``, ``out_valid``, ``err_valid``, ``err_tag``
and ``epoch_busy`` are equal in every cycle, and that ``out_req`` and ``out_line`` are equal while
``out_valid`` is set. Those two have no reset and hold power-up values in both versions until the
first request.

* Proved, unbounded: with such tables, the original and the mutated map give equal outputs in
  every cycle, for each kind of map and in both builds.
* Checked in simulation only: that the tables of the block hold no other entry. They reach every
  map straight from the register block. ``a_table_stack`` and ``a_stage_stack`` in
  ``hbc_regs_chk`` assert in every cycle that each stored entry's stack is below NUM_STACKS, and
  ``a_entry_stack`` in ``hbc_rebalancer_chk`` asserts it of every rebalancer write. They run in
  every test of the register bench and every RTL test of the top-level benches.
* The register block refuses a stack beyond the build with a check made in the setup phase, so
  the rule also rests on the APB requirement that PWDATA holds from the setup to the access
  phase. ``a_access_after_setup`` checks this for PADDR and PWRITE, not for PWDATA.

Without the assumption the miter fails, first on the lemma that a looked-up entry names a stack
of the build (step 3), and with the lemmas taken out on ``out_valid`` and ``epoch_busy`` (step 5).
Both methods were also run on a copy with faults that are not equivalent: row 33 with
``apb_pwdata[SLOT_W:1]``, row 34 with the base ORed with the out-of-range bits
``apb_pwdata[33:32]``, and row 32 with a constant stack of 1. All three failed in the small build
(0 passed, 3 failed). The induction left the shifted PWDATA bits and the two undefined bits
unproven, and the base case of the miter found the stage 4 registers of the two maps apart at
step 4, where the mutated map places a request on stack 1.

Earlier draws
-------------

The table has been drawn three times, and each draw replaced the rows of the one before.

* The first table (commit 1853707) was drawn from the RTL of the first CI merge with
  ``shuf --random-source=<(yes 7331)`` over the lines of every file at once, and walked from the
  top with class rules fixed before the draw. Four of its rows were left open: row 19 (the error
  arbiter's advance inverted) was waived because no bench checked the order of one port's error
  events, row 20 (``NUM_STACKS > 1`` made ``>=`` in the address map) was claimed equivalent but eqy
  found the map alone not equal, and rows 23 and 29 (part-selects of the register block widened)
  were claimed equivalent but their eqy proofs never finished.
* The second table (commit f4b0a31) was drawn again with the same command on the RTL after the
  scheduler redesign (commit 2d55762). It replaced every row, so the four open rows of the first
  table left the table neither killed nor proved. That stream repeats every five bytes, so this
  draw was far from uniform, and no row fell in the scheduler, its refresh slice or the derived
  timing block. The tests it added (sched_max_spacing, map_large_region and region_stacks) stay in
  the suite.
* The present table (commit 1527666) was drawn by file with the AES-CTR stream above on the RTL of
  commit f047552, and its four scheduler rows on the RTL of commit 990f4a2.

No row of the present table was drawn again, and no fault was rewritten after it was run. The
old and new text of row 30 follow its line through the Verible formatting of the RTL, which
changed only the blanks before its ``=``. The four open rows of
the first table are back as rows 31 to 34, each with its original fault. Every one of their lines
still reads as it did, at the same line (rows 31 and 32) or a few lines further down (rows 33
and 34, from lines 286 and 479 of ``hbc_regs.sv``). Row 31 is now killed by a new test, and rows
32 to 34 are proved equivalent.

Cost
----

The 34 rows of the present table took 1,124 s of wall time in the two-core CI run at commit
e126dc7 (``JOBS=2``, after ``make test`` had filled the ccache), with the other six cores of the
machine running a layout and ``make gate``. There the three proofs of rows 32 to 34 took 161, 193
and 176 s each.

The 26 rows of this table took 2,304 s of wall time with ``JOBS=2`` (2,737 s of user CPU time),
on a machine with no ccache installed and a load of about 14 from other work. There a top-level
mutant took 209 to 317 s and a unit-bench mutant 20 to 78 s. The table has 12 top-level rows and
no proof, where the previous one had 7 and 4. The run has not been timed in CI, which installs
ccache. The figures below are those of the previous table.

.. list-table::
   :header-rows: 1

   * - run
     - wall time
     - CPU time
   * - CI run on two cores (``taskset -c 0,1``, ``JOBS=2``), shared with a layout and other builds
     - 402 s
     - not recorded
   * - CI run on eight cores (``JOBS=8``), with the machine to itself
     - 149 s
     - not recorded
   * - ``JOBS=3``, empty ccache, shared 8-core machine
     - 342 s
     - 663 s
   * - ``JOBS=2`` on two cores (``taskset -c 0,1 make mutants JOBS=2``), empty ccache, first run
     - 472 s
     - 631 s
   * - the same, second run
     - 669 s
     - 791 s

The CI runs are the two runs of ``bash .ci/run`` on clean clones at commits e65049b and 09ddaf0,
where ``make mutants`` runs after ``make test`` and shares its ccache. The other three runs were
made on the same table from an empty ccache, while the machine carried a layout run and other
builds (load 9 to 14), so their figures are on the long side. The two cores of the two-core runs
were shared with other work, which explains the spread of the last two. The unmutated top-level
build takes about 90 s on two cores and fills the cache. After it a top-level mutant costs 30 to
41 s at one compile job, a unit-bench mutant 4 to 33 s and a proof 11 to 115 s. Without ccache a
top-level mutant took 170 to 200 s, so the run relies on the ccache that CI installs.
