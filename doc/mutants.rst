Mutation testing
================

``make mutants`` plants 30 faults in the RTL, one line each, and checks that the testbenches catch
every one of them. The faults are deliberate test bugs. Each one is applied to a copy of ``rtl/``
under ``build/mutants/<id>/rtl`` and never to the product, which has no define or switch for them.

Each mutant is built into the smallest bench that covers its line and run against one named test.
The bench sources and the bound checkers are read from the working tree, so only the one RTL line
differs from a normal build. The table of mutants is ``mutants/mutants.tsv`` and the script is
``mutants/run.sh``.

Running
-------

``make mutants`` runs ``JOBS`` mutants at a time (``nproc`` by default), each with one compile
job. The unmutated top-level build runs first and alone, with all ``JOBS`` slots, and fills the
ccache that the top-level mutants then hit. Before a kill is counted, every test named in the table
is run once on an unmutated copy of its bench and must pass.

* ``MUTANTS="3 17"`` runs only those rows.
* ``MUTANT_BUILD_LIMIT`` and ``MUTANT_TEST_LIMIT`` set the wall-clock limits of one build and one
  test run (1,800 s and 900 s).
* Every mutant leaves ``build.log``, ``test.log`` and a one-line ``result`` in its folder.

The run prints one PASS or FAIL line per unmutated test and per mutant, and closes with
``N passed, N failed``. It exits non-zero when any line fails.

Verdicts
--------

.. list-table::
   :header-rows: 1

   * - verdict
     - meaning
   * - killed (assertion)
     - a bound checker in ``rtl/chk`` fired while the named test ran
   * - killed (watchdog)
     - the testbench's cycle watchdog stopped the test because no progress was made
   * - killed (mismatch)
     - the named test failed on a data or model check
   * - survived
     - the named test passed with the mutant in place
   * - error
     - the copy could not be made, the bench did not build, the run crashed, or the test ran past
       its wall-clock limit

A build error or a time-out is never a kill. A mutant fails the run unless its table row says
killed and the run kills it, says equivalent and eqy proves it equal to the original, or says
waived and it survives. At most two rows may be waived, and each waiver gives its reason below.

For an equivalent row the run does not simulate. It reads the original and the mutated file with
the small build's packages into eqy (``read_slang``, then ``prep``) and proves every partition with
the ``sat`` strategy. The proof is made at the module's default parameters.

Drawing the lines
-----------------

The lines were drawn once, from the RTL of the integrated main branch at the merge of the CI
work (the last RTL change is the merge of the formal proofs), with this command:

.. code-block:: sh

   bash mutants/lines.sh | shuf --random-source=<(yes 7331)

``mutants/lines.sh`` lists every line of ``rtl/*.sv`` and ``rtl/prim/*.sv`` that can carry a
one-line fault. That is every assignment, condition, case item, for header, return and port
connection with an expression. It leaves out comments, declarations, ports, typedef bodies,
``localparam`` and ``parameter`` lines and connections of a bare signal name. The checkers in
``rtl/chk`` are never drawn.

That RTL predates the scheduler redesign for area, which was merged afterwards. Rows 5, 14 and 21
name lines of the earlier ``hbc_refresh.sv``, ``hbc_pc_sched_timing.sv`` and ``hbc_pc_sched.sv``,
and their results were obtained on that RTL. The current files no longer hold those lines, so the
table needs a new draw on the current RTL, with the same command and rules, before ``make mutants``
can pass. Until then ``make mutants`` is not part of CI.

The shuffled stream was walked from the top with these rules, which were fixed before the draw:

* A line is control when it is a condition or drives a state register, an enable, a valid, ready,
  request or grant, a busy or done flag, a counter or a pointer. Every other line is datapath
  (data, addresses, tags, masks, field selects, table entries, configuration values and their
  multiplexers). A port connection is classed by the signal it carries.
* A line whose class already holds 15 mutants is passed over.
* The fault is the first of these that applies, at its first place in the right-hand side or the
  condition: a compare swapped (``==`` and ``!=``, ``<`` and ``<=``, ``>`` and ``>=``), ``&&`` and
  ``||`` swapped, ``&`` and ``|`` swapped or ``^`` made ``|``, ``+`` and ``-`` swapped, a ``!`` or
  ``~`` removed, the arms of a ``?:`` swapped, a constant changed (``0`` and ``1``, ``'0`` and
  ``'1``, any other number plus one), an index or select moved by one. A line with none of these
  has its condition negated or its right-hand side replaced by ``'0``.
* A mutant that does not build is not a valid draw. It is dropped and the next line of the same
  class in the stream is taken.
* The bench follows the file. ``dv/sched`` takes the PC scheduler, its refresh slice and the age
  matrix, ``dv/mig`` the migration engine, the address map and the RAM wrapper, ``dv/regs`` the
  register block, and ``dv/thermal`` the temperature path of the rebalancer, the refresh tick and
  the synchronizer. Every other line runs one test of ``dv/top`` in the small build. A unit bench
  is also built small unless the line only exists in the large build.
* The test is picked from the bench's own list before the run, as the shortest one that drives the
  line. A mutant that survives it is run against the rest of that bench's list, and the first test
  that kills it is named. A mutant that survives them all gets a new test, an eqy proof or a
  waiver.

Results
-------

.. csv-table:: Deliberate RTL faults (test bugs planted for mutation testing, never in the product)
   :file: ../mutants/mutants.tsv
   :delim: tab
   :header-rows: 1

Notes on the draw
-----------------

* All 30 drawn mutants built, so no line was replaced.
* Row 24 changes ``>`` to ``>=`` where both arms give 0 at equality, and eqy proves it equal to
  the original.
* Rows 23 and 29 widen a part-select past the width of the field it is assigned to, so the extra
  bits are cut off again. They are claimed equivalent, but the eqy proof of ``hbc_regs`` did not
  finish within 300 s in our run, so they are not proved yet.
* Row 7 also widens a part-select, but past the end of its source. Verilator accepts that with a
  warning and slang rejects it, so eqy cannot read the mutant. Row 20 changes the stack select of
  the address map, and eqy found it not equal at module level. Both survive their bench.
* Row 4 changes ``hbc_region_line`` in ``hbc_pkg``, which only the migration engine calls. It
  survived every test of the small top-level list, because none of them moves a bucket, so it was
  run in ``dv/mig``, the bench of the one unit that calls it. This departs from the bench rule.
* Rows 1, 12, 13, 16 and 22 survived the test first picked and are named with the first test of
  the same bench list that kills them.
* Row 14 is waived. It makes the scheduler wait one cycle more than tWTR_L before a read after a
  write. That breaks no HBM rule and only costs a cycle per turnaround, and no scheduler test
  measures the closest write-to-read spacing.
* Row 19 is waived. It stops the round-robin pointer of the error-response arbiter in the ingress,
  which then serves the error channels in a fixed order. Every response still returns with the
  right code, and no bench checks the order of error responses between channels.
* Rows 17 and 28 survive every test of their bench and are not resolved either. Row 17 stops the address
  map from choosing the staging table, and the map bench never looks up a line through it. Row 28
  makes a read of REGION_STACK return the next region's base, and the register bench does not
  catch it. Both need a new test. Until rows 7, 17, 20, 23, 28 and 29 are resolved,
  ``make mutants`` fails.

Cost
----

We measured ``make mutants`` with ``JOBS=3`` on a shared 8-core machine that carried other builds
at the time (load about 12), with an empty cache. It took 833 s of wall time and 1,458 s of CPU
time (1,299 s user, 159 s system). The top-level mutants cost the most, 70 to 310 s each at one
compile job, and a unit-bench mutant costs 7 to 40 s.
