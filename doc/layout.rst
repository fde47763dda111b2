Layout
======

The block is laid out unit by unit with the stock OpenROAD flow on the ASAP7 PDK. The full large
build is about two million cells, far past what the flow routes here in a few hours, so each distinct unit
is placed and routed on its own at the size of the build it comes from. Paths between units are
covered by the input and output delay budget that every unit carries at its ports.

Every unit is built from one flow configuration (``syn/pnr/config.mk``) and one constraint file
(``syn/pnr/constraint.sdc``). The unit, the build and any top-level parameters are make variables.

Running
-------

.. list-table::
   :header-rows: 1

   * - command
     - what it does
   * - ``make pnr UNIT=ingress_rd``
     - synthesis, floorplan, placement, clock tree, routing and final reports for ``hbc_ingress_rd``
       of the large build
   * - ``make pnr UNIT=data_lane BUILD=small``
     - the same for another unit or build
   * - ``make pnr UNIT=addr_map PARAMS="MIGRATION 1 HAS_DATA 1" FLOW_VARIANT=migrate``
     - a parameter variant, kept apart from the default run by its flow variant
   * - ``make pnr-report``
     - one line per finished layout, failing on any missing report
   * - ``make gate``
     - gate-level synthesis of the small build, its reset check in Icarus and one top-level test

A layout writes to ``build/pnr/{logs,reports,results}/asap7/<unit>/<variant>``. ``NUM_CORES``
(default 4) sets the threads of every step. ``CORE_UTILIZATION`` (default 40) and
``PLACE_DENSITY`` (default 0.60) can be given per run.

A hook at the end of the flow (``syn/pnr/final_report.tcl``) writes the worst setup and hold slack
of each corner and the count of unrouted signal nets to ``6_signoff.rpt``, and the five worst
paths of each check and corner to ``6_corner_paths.rpt``. ``make pnr-report`` reads these with
the flow's own metrics (``6_report.json`` and ``5_2_route.json``). A layout passes when both
corners have no negative setup or hold slack, the router reports no DRC violation and no net is
left unrouted. A run that has not reached its final report is listed as failed.

Constraints
-----------

There is one clock (``core_clock`` on ``clk``) with a period of 2,500 ps. Every input and output
other than the clock has a delay of 20% of the period (500 ps) against it, which leaves 60% of the
period to a path that crosses one unit and reaches a register of the next.

The constraint file has no timing exception. The reset input is timed like any other input. Inside
``hbc_top`` it comes from the reset synchronizer, so its release is synchronous and the recovery and
removal checks of every flop must hold.

Both corners are timed in every step from floorplan on, with the slow libraries (``WC``, SS at
0.63 V and 100 C) and the fast ones (``BC``, FF at 0.77 V and 25 C).

RAM macros
----------

The flow refuses an array of more than 4,096 bits, so ``rtl/prim/hbc_ram_1r1w_asap7.sv`` replaces
the RAM wrapper in layout. It is a second view of ``hbc_ram_1r1w`` with the same ports, and builds
a large array from the platform's 1R1W register-file macros placed side by side. Smaller arrays stay
flops. Simulation keeps the behavioural wrapper.

.. list-table::
   :header-rows: 1

   * - array
     - size
     - macros
   * - reorder RAM (``hbc_ingress_rd``)
     - 128 x 512
     - 8 x ``fakeregfile_128x64``
   * - burst address RAM (``hbc_ingress_rd``)
     - 128 x 34
     - 1 x ``fakeregfile_128x64``, 30 bits unused
   * - write pool (``hbc_data_lane``)
     - 16 x 576
     - 13 x ``fakeregfile_32x46``, rows 16 to 31 unused
   * - any other array over 4,096 bits, up to 128 words
     - any
     - one column of 64 or 46 bits per macro

The macros have abstract views only (LEF and Liberty), so their GDS is left empty
(``GDS_ALLOW_EMPTY``). Their write mask is tied high, and a read and a write of one address in
one cycle is taken to return the old data, as the wrapper specifies. The platform's Verilog model
of these macros has other port names, so a layout netlist that contains them cannot be simulated
with it.

Gate-level simulation
---------------------

``make gate`` synthesizes ``hbc_top`` of the small build with Yosys and its slang frontend, mapped to
the ASAP7 RVT cells. Every RAM wrapper instance is kept as a black box, and simulation puts the
behavioural wrapper behind each one. The netlist is then run twice:

- In Icarus with the platform's cell models (``*RVT*.v`` and ``empty.v``), from unknown state.
  The testbench (``dv/gate/hbc_gate_reset_tb.sv``) holds every input idle, asserts reset and then
  releases it. It fails on any unknown value on the valid, ready, command and interrupt outputs
  in reset or in the 200 cycles after it.
- In the top-level C++ testbench (``dv/top``), built by Verilator from the netlist flattened over
  the Liberty functions of its cells, because Verilator does not take the UDP tables of the cell
  models. It runs one test (``one_pc_single`` by default, ``GATE_TEST`` and ``GATE_SEED`` select
  another) with the bound checkers left out, since the modules they bind to are flattened away.

Results
-------

Each unit is laid out at the size of the build named in the table.

.. list-table::
   :header-rows: 1

   * - unit
     - build
     - size laid out
     - reason
   * - ``hbc_ingress_rd``
     - large
     - whole, 128-entry tracker, reorder RAM of 128 x 512
     - the tracker's selection loop is the path in question, and it only has its full depth at
       128 entries
   * - ``hbc_refresh_tick``
     - large
     - whole
     - small, and a check of the flow itself

``make pnr-report`` gives these figures for the finished layouts. Slack is in ps, area in um².

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - macros
     - area
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - unrouted
   * - ``hbc_refresh_tick``
     - 334
     - 0
     - 33
     - +1,001.2
     - +107.8
     - +1,274.3
     - +49.1
     - 0
     - 0

The layout of ``hbc_ingress_rd`` had not finished detailed routing when these figures were taken.
Its stage reports give the following, with the worst slack taken over both corners.

.. list-table::
   :header-rows: 1

   * - stage
     - standard cells
     - worst setup slack
     - worst hold slack
   * - synthesis
     - 40,520 and 9 macros, 8,231 um²
     - not timed
     - not timed
   * - floorplan
     - 45,671
     - +1,125 ps
     - +2.4 ps
   * - global placement
     - 48,314
     - +661 ps
     - +5.0 ps
   * - clock tree
     - 49,102
     - +664 ps
     - +5.8 ps
   * - global route
     - 49,108, 8,864 um² with the macros
     - +582 ps
     - +26.1 ps

Global routing cleared its overflow and left no antenna violation. Detailed routing, the DRC
count and the final extraction are still to come for this unit.

The worst setup path after the clock tree is the tracker's R selection loop at the slow corner.
It starts at ``succ_q[2]`` and ends at ``succ_q[4]``, through the successor decode, the ready
vector, the rotating first-ready pick and the 128-way merge of ``next_q``. It has 20 logic cells
and 7 placement buffers, and 664 ps of slack. After global routing the worst setup slack over
both corners is still +582 ps, so the loop is not expected to need another pipeline stage. This
holds only once detailed routing and the final extraction confirm it.

The gate-level figures of ``make gate`` are these.

.. list-table::
   :header-rows: 1

   * - step
     - result
   * - synthesis of ``hbc_top``, small build
     - 536,126 cells (82,952 um²), RAM wrappers excluded, 58 minutes wall and 4.8 GB peak
   * - Icarus compile of the netlist and cell models
     - 16 minutes, then 15 minutes to run 208 cycles
   * - reset from unknown state
     - pass, every checked output known in reset and for 200 idle cycles after it
   * - Verilator on the flattened netlist
     - 21 minutes and 7.6 GB to verilate (262 MB of C++ in 223 files), compile and
       ``one_pc_single`` not finished
