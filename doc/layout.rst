Layout
======

The block is laid out unit by unit with the stock OpenROAD flow on the ASAP7 PDK. The full large
build is about two million cells, far past what the flow routes here in a few hours, so each distinct unit
is placed and routed on its own at the size of the build it comes from. Each unit is timed against
delays at its ports, which do not add up to one period across a boundary, so paths between units
have no sign-off after layout (Constraints).

Every unit is laid out by ``make pnr`` from one flow configuration (``syn/pnr/config.mk``) and one
constraint file (``syn/pnr/constraint.sdc``). The unit, the build and any top-level parameters are
make variables. The synthesis targets have their own files. ``make synth-pc`` uses
``syn/pc_sched/config.mk`` and ``syn/pc_sched/constraint.sdc``, and ``make synth`` times each unit
through ``syn/synth_unit.sh`` with ``syn/top/constraint.sdc``.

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
   * - ``make pnr-clean UNIT=regs_regions``
     - removes one layout's results, logs and reports, so that a run with other settings starts
       from synthesis (the flow otherwise keeps every step whose inputs have not changed)
   * - ``make pnr-all``
     - every layout of ``syn/pnr/units.txt`` one after another from a clean start, then
       ``make pnr-report``
   * - ``make pnr-report``
     - one line per layout of ``syn/pnr/units.txt`` and per other record found, failing on any
       layout or report that is missing and on any layout made from other RTL or constraints
   * - ``make gate``
     - gate-level synthesis of the small build, its reset check in Icarus and one top-level test

A layout writes to ``build/pnr/{logs,reports,results}/asap7/<unit>/<variant>``. When it finishes,
``make pnr`` copies its reports into ``syn/pnr/records/<unit>/<variant>`` (``syn/pnr_record.py``),
and these records are committed, so the figures of a layout outlive the build folder. ``NUM_CORES``
(default 4) sets the threads of every step. ``CORE_UTILIZATION`` (default 40) and
``PLACE_DENSITY`` (default 0.60) can be given per run.

The clock-gate wrapper takes its cell view (``HBC_ICG_CELL``), so a layout of the PC scheduler holds
its 32 integrated clock gates and the clock tree is built through them.

A unit that takes whole configuration tables (the address map, the rebalancer and the migration
engine) has 5,000 to 7,000 ports, more than the edge of a die sized by its cells can hold at the
platform's spacing of two tracks per pin on M4 and M5. Such a unit is run with pins on M4 and M6 and
on M5 and M7 at one track (``IO_PLACER_H="M4 M6" IO_PLACER_V="M5 M7" PLACE_PINS_ARGS="-min_distance 1
-min_distance_in_tracks"``) and, where that is still short, a lower ``CORE_UTILIZATION``. In the block
these ports are wires from the register block, so the pin spacing only concerns the unit layout.

At one-track spacing the clock pin's route can crowd the pins beside it. With
``CLOCK_PIN_KEEPOUT=1`` a hook before pin placement (``syn/pnr/clock_pin.tcl``) places the clock
pin alone at the middle of the bottom edge on M5 and keeps the other pins 2 um from it. The
address map's read pipeline, which left two spacing violations at the clock pin without it, has
none with it.

A hook at the end of the flow (``syn/pnr/final_report.tcl``) writes the worst setup and hold slack
of each corner and the count of unrouted signal nets to ``6_signoff.rpt``, and the five worst
paths of each check and corner to ``6_corner_paths.rpt``. ``make pnr-report`` reads the record's
copies of these with the flow's own metrics (``6_report.json`` and ``5_2_route.json``). A layout passes when both
corners have no negative setup or hold slack, the router reports no DRC violation and no net is
left unrouted. A run that has not reached its final report is listed as failed.

A layout stays valid only while its unit's RTL and the constraints are those it was made from.
``make pnr`` writes the commit it starts from to ``build/pnr/source/<unit>/<variant>.txt``, and the
record keeps it with SHA-256 digests of the design the flow read (its canonicalized RTLIL without
source-line attributes) and of the flow's copy of the constraint file. ``make pnr-report`` runs the
flow's first synthesis step (``do-yosys-canonicalize``) on the RTL as it is, with the arguments of
the unit's line in ``syn/pnr/units.txt``, into a scratch folder. The digest of the design it reads
must equal the recorded one, and so must the digest of ``syn/pnr/constraint.sdc``. Otherwise the
layout is listed as stale and fails. The digest does not depend on the folder of the clone. Packages, parameters and every submodule are part of that
design, so a change anywhere in a unit's hierarchy is caught, and a change elsewhere in the RTL
is not counted against it. A record that is not in ``syn/pnr/units.txt`` is listed and fails, since
its arguments are not known. The step takes a few seconds per layout.

Constraints
-----------

There is one clock (``core_clock`` on ``clk``) with a period of 2,500 ps. The port constraints are
these:

.. list-table::
   :header-rows: 1

   * - ports
     - maximum delay
     - minimum delay
     - other
   * - every input but ``clk`` and the thermal pins
     - 500 ps (20% of the period)
     - 30 ps, the fast-corner clock-to-Q of the smallest flop (DFFHQNx1)
     - driven by BUFx2
   * - every output
     - 500 ps
     - -30 ps, so an output may not change earlier than 30 ps after the edge
     - 3.9 fF load
   * - thermal pins (``temperature`` of the rebalancer, ``hbm_temp`` at the top)
     - 500 ps from the pin to the first synchronizer flop, clock latency ignored
     - not timed for hold
     - driven by BUFx2

The minimum delays make each layout check hold at its own ports against a neighbouring register
that launches at its clock pin. This composes across a boundary only while the top-level clock tree
brings the edge to the receiving unit no later than to the sending unit plus that unit's own clock
latency. No top-level clock tree is built, so this is not checked.

For setup the budgets do not compose. A unit may spend up to 2,000 ps from an input to a register
and from a register to an output, so a path that leaves one unit through its output logic and
reaches a register of the next through that unit's input logic is allowed up to 4,000 ps by the two
layouts. The worst cases are the units with combinational paths from input to output, such as the
register decode into the register tables and the APB read flop, the refresh tick generator between
the rebalancer's hot flag and the schedulers, and the ``sched_timing`` register bank that fans out
to every scheduler. Registering every boundary or giving each port its neighbour's budget would
change most units, so neither was done, and these paths are timed only before placement by
``make sta-top`` (below).

The thermal bound keeps the bits of one change within 1.75 ns of one another at the synchronizers,
as the interface specification (Temperature) requires. It is checked in the rebalancer's layout
from its ports and by ``make sta-top`` from the block's pins before placement. The wires from the
block's pins to the rebalancer are not laid out, so their share of the bound is not checked.

The reset input is timed like any other input. Inside ``hbc_top`` it comes from the reset
synchronizer, so its release is synchronous and the recovery and removal checks of every flop must
hold. The two synthesis constraint files have the same clock and maximum port delays and one
exception, a false path from ``rst_n``. The reset net is asynchronous and unbuffered before
placement, so it is timed only in layout.

Both corners are timed in every step from floorplan on, with the slow libraries (``WC``, SS at
0.63 V and 100 C) and the fast ones (``BC``, FF at 0.77 V and 25 C).

Paths between units are timed only before placement, by ``make sta-top``. We reduce every distinct
unit netlist of the large build to an OpenSTA timing model at each corner, with the unit's own
reset port false as in the synthesis runs. A model keeps the setup and hold time of every input,
the clock-to-output and input-to-output delays as tables of load, and the pin capacitances. The
top level is then linked with every unit instance as a cell of its model and timed against
``syn/top/constraint.sdc``, with the synchronized reset false for the same reason. On the
refresh tick generator the model gives the setup slack of the netlist to within 30 ps. The last
run gave these figures:

.. list-table::
   :header-rows: 1

   * - corner
     - worst setup slack
     - setup TNS
     - worst hold slack
   * - WC
     - -659.3 ps
     - -82,058 ps (320 endpoints)
     - 36.0 ps
   * - BC
     - 483.4 ps
     - 0 ps
     - 5.5 ps

It took about an hour on two cores, about 25 min for the models of each corner and 4 min for
the top-level run of each corner, and no process took more than 0.7 GB. Every failing endpoint is
a PC scheduler input at the end of a wide top-level net, either a ``sched_timing`` bit into 64
schedulers (up to 291 fF) or ``cfg_refresh`` into 66 pins followed by ``tick`` into 32 schedulers.
At the load of a unit run these drivers take 118 to 141 ps, so the failures are load on unbuffered
nets and not logic depth, and a top-level buffer tree is expected to close them.

The run does not cover the following:

- wires, since no net has RC before placement
- clock skew between units, since the clock is ideal, so hold across units after clock tree
  synthesis is not signed off here
- top-level buffering, since every top-level net is one driver into all its sinks, far past the
  load range of the driver's tables
- hold through a model, which is optimistic because the model keeps the longest path of its
  corner for every clock-to-output and input-to-output delay (by up to 345 ps on the refresh
  tick generator)

The worst hold slack at BC (5.5 ps, from ``hbc_drain`` into an ingress unit) is therefore not a
sign-off figure. Hold at the unit boundaries rests instead on the 30 ps minimum port delays of the
unit runs and on the clock-tree condition above.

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

``make gate`` synthesizes ``hbc_top`` of the small build flat with Yosys and its slang frontend,
mapped to the ASAP7 RVT cells (``syn/gate_synth.sh``). The clock-gate wrapper takes its synthesis
view (``HBC_ICG_CELL``), as in layout, so the netlist holds the integrated clock gates. Every RAM
wrapper instance is kept as a black box, and simulation puts the behavioural wrapper behind each
one. The netlist then goes through four checks, and the target fails on a missing output file or
pass line of any of them:

- Cell models. Verilator does not take the UDP tables of the platform's cell models, so
  ``syn/gate_model.py`` writes a model of the netlist in which every cell instance is replaced by
  its Liberty function. Each output becomes one assignment, each flop one process on its clock
  edge and its asynchronous clear or preset, and the clock gate's state table a latch that is open
  while the clock is low. The same script writes a bench that sets each cell, with the pins the
  netlist ties, against the platform's model in Icarus. A combinational cell sees every input
  value, and a flop or clock gate 4,000 single input changes.
- Small netlists. ``hbc_refresh_tick`` and a 4-bit ``hbc_gated_reg`` with reset are synthesized
  by the same script, modelled the same way and run in Verilator against their RTL, with random
  inputs and resets asserted in either clock phase (``dv/gate/hbc_gate_tick_tb.sv`` and
  ``hbc_gate_gated_reg_tb.sv``).
- One top-level test in the C++ testbench (``dv/top`` with ``GATE=1``), built by Verilator from the
  cell model. The block libraries and the bound checkers are left out, since their modules are
  flattened away. The test is ``one_pc_single`` by default, and ``GATE_TEST`` and ``GATE_SEED``
  select another.
- Reset from unknown state, in Icarus with the platform's cell models (``*RVT*.v`` and
  ``empty.v``). The testbench (``dv/gate/hbc_gate_reset_tb.sv``) holds every input idle, asserts
  reset and then releases it. It fails on any unknown value on the valid, ready, command and
  interrupt outputs in reset or in the 200 cycles after it.

The model is generated in the build folder and is not kept in the repository. It is two-valued
and zero-delay, so X propagation is checked by the Icarus run only. In the Verilator runs every
flop starts from a random value drawn from the seed, as in the RTL runs.

Every Verilator build of a model takes ``--x-initial-edge``. The flop processes are edge
triggered, and a reset that is already low at time zero gives them no edge. A flop behind a clock
gate that stays closed through reset would then keep its random start value. The option fires the
edges that a four-valued simulator sees as its signals leave X, and the gated register bench
fails without it.

A flop whose netlist drives both its clear and its preset is refused by the model generator. Edge
events cannot give the state when one of the two is released while the other is held, and every
asynchronous flop of the small build has one of them tied off.

Icarus spends several kilobytes on each cell instance, and the netlist with the platform's models
as they are took 6.6 GB to compile, more than the machine had free beside a layout. The reset run
therefore takes a copy of the models without their timing sections, which Icarus ignores without
``-gspecify``, and ``syn/gate_flatten.py`` replaces every combinational cell by the gates of its
platform model. The flops and clock gates stay instances. Icarus joins each gate pin to its net by
a walk along the net, so with the flops flattened the compile stalled on the clock net. The cell
check is run on the copy as well, and the tick generator's netlist, flattened the same way, is run
against its RTL in Icarus before the reset run.

We first verilated the netlist flattened over the Liberty cells by Yosys. That breaks every cell
into two-input gates with long hierarchical names, and took 21 minutes and 7.6 GB before the C++
compile. Verilator reading the cell instances directly spends about 20 kB per instance in its
inliner (1.6 GB for ``hbc_ingress`` of the small build, which ``syn/gate_synth.sh`` maps to 74,028
cells), so the small build would need over 11 GB. The 98,994 cells given for ``hbc_ingress``
elsewhere are the large build through ``syn/synth_unit.sh``. Both counts are for the ingress RTL
with the exit check (commit 0c9d1f4). The expanded model takes about 4 GB.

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
   * - ``hbc_ingress_wr``
     - large
     - whole, at 30% utilization with the pin settings above
     - the write path of one port
   * - ``hbc_pc_sched``
     - large
     - whole, 16-entry queue, 16 banks, refresh slice, 32 clock gates
     - the unit replicated 64 times, laid out with its clock gates
   * - ``hbc_rebalancer``
     - large
     - whole, 8 regions of 64 entries, 2 stacks, at 30% utilization with the pin settings above
     - 5,191 ports
   * - ``hbc_data_lane``
     - large
     - whole, write pool of 16 x 576 in 13 macros, with the pin settings above
     - one lane of the 8 per stack, 2,635 ports
   * - ``hbc_addr_map`` (read pipeline, ``PARAMS="HAS_DATA 0" FLOW_VARIANT=read``)
     - large
     - whole, at 25% utilization with the pin settings above and ``CLOCK_PIN_KEEPOUT=1``
     - 6,946 ports
   * - ``hbc_migrate``
     - large
     - whole, copy buffer of 4 x 512 in flops, at 30% utilization with the pin settings above and
       ``CLOCK_PIN_KEEPOUT=1``
     - about 7,000 ports

These are the figures of the finished layouts. Slack is in ps, area in um². A row whose record
column gives a commit is kept in ``syn/pnr/records`` and is given by ``make pnr-report``. A row
marked none was laid out before records were kept. Its reports stayed in the build folder of the
machine that made it, which was not kept, so its figures were copied from those reports when the
layout finished, and ``make pnr-report`` lists the unit as missing until it is laid out again.

Rows whose record is 1b0a769 or 5e3a63d were laid out under the current constraint file. Every other
row was laid out when each port's minimum delay equalled its maximum (500 ps) and ports had no
driving cell or load, so its hold figures at the ports say nothing, and ``make pnr-report`` lists
its record as stale.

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
     - record
   * - ``hbc_ingress_rd``
     - 51,641
     - 9
     - 9,138
     - +381.3
     - +82.4
     - +1,140.5
     - +14.2
     - 0
     - 0
     - none
   * - ``hbc_ingress_wr``
     - 55,165
     - 0
     - 7,271
     - +484.3
     - +81.0
     - +1,118.9
     - +36.5
     - 0
     - 0
     - none
   * - ``hbc_refresh_tick``
     - 877
     - 0
     - 104
     - +736.4
     - +6.9
     - +1,154.9
     - +17.7
     - 0
     - 0
     - 1b0a769
   * - ``hbc_pc_sched``
     - 12,076
     - 0
     - 1,719
     - +271.6
     - +56.3
     - +1,230.7
     - +26.5
     - 0
     - 0
     - 8e84ac0
   * - ``hbc_rebalancer``
     - 18,636
     - 0
     - 1,701
     - +439.2
     - +23.1
     - +472.0
     - +14.9
     - 0
     - 0
     - 1b0a769
   * - ``hbc_data_lane``
     - 29,547
     - 13
     - 5,512
     - +1,099.0
     - +55.1
     - +1,554.3
     - +5.8
     - 0
     - 0
     - none
   * - ``hbc_addr_map`` (read)
     - 19,063
     - 0
     - 1,679
     - +777.3
     - +96.5
     - +1,407.4
     - +45.0
     - 0
     - 0
     - none
   * - ``hbc_migrate``
     - 35,766
     - 0
     - 4,085
     - +924.9
     - +84.0
     - +1,654.7
     - +30.4
     - 0
     - 0
     - none
   * - ``hbc_regs_decode``
     - 246
     - 0
     - 20
     - +1,093.6
     - +86.4
     - +1,315.0
     - +39.4
     - 0
     - 0
     - 1b0a769
   * - ``hbc_regs_apb``
     - 752
     - 0
     - 72
     - +1,192.1
     - +11.8
     - +1,361.4
     - +21.3
     - 0
     - 0
     - 5e3a63d
   * - ``hbc_regs_control``
     - 7,414
     - 0
     - 944
     - +685.6
     - +83.9
     - +1,142.3
     - +37.5
     - 0
     - 0
     - 9fd714a
   * - ``hbc_regs_regions``
     - 8,347
     - 0
     - 931
     - +689.3
     - +103.8
     - +1,085.9
     - +47.2
     - 0
     - 0
     - 9fd714a
   * - ``hbc_regs_isolation``
     - 20,255
     - 0
     - 2,279
     - +497.9
     - +106.1
     - +998.3
     - +49.0
     - 0
     - 0
     - 8e84ac0
   * - ``hbc_regs_tables``
     - 43,554
     - 0
     - 5,053
     - +317.2
     - +111.1
     - +906.1
     - +50.5
     - 0
     - 0
     - 2944346

The register control and regions sub-blocks were laid out on the RTL of commit 9fd714a, after the
region disable fence, with the settings of ``syn/pnr/units.txt``, in 25 and 42 minutes with 4
threads, peaking at 3.4 and 4.3 GB. The decode and APB sub-blocks were laid out again under the
current constraints, the APB sub-block with the port check of an OWNER write, in 4 and 6 minutes
with 5 and 3 threads. The first APB run under these constraints, at the pin settings above without
the clock-pin keep-out, kept one M4 spacing violation between the ``clk`` and ``rst_n`` pins at the
die edge through its routing iterations and was stopped, so the unit now takes
``CLOCK_PIN_KEEPOUT=1``. The regions sub-block's detailed routing came down from 1,774 violations to none in six
iterations. Its first run, on an earlier RTL at the pin settings above without the clock-pin keep-out,
had left two metal spacing violations on M5 between the clock pin and the ``decode_q`` pins beside
it. The decode is combinational, so its hold figures come from its ports alone. Under the
constraints of the earlier layouts, whose minimum port delays were 500 ps, they were +1,067.6 ps at
the slow corner, and with the 30 ps minimum delays they are +86.4 ps.

The register isolation sub-block was laid out again on the RTL of commit 8e84ac0, with the region
disable fence, at 30% utilization with the pin settings above and ``CLOCK_PIN_KEEPOUT=1``, in 48
minutes with 4 threads, peaking at 6.9 GB. The tables sub-block was laid out with the same settings
on the RTL of commit 2944346 in 104 minutes with 4 threads beside a CI run and test builds, peaking
at 14.4 GB, with the same cell count and slacks as its first layout (commit ef6693f, 71 minutes,
before records were kept). The refresh tick generator was laid out again on commit 1b0a769, under the
current constraints, in 8 minutes with 5 threads. Its tightest hold is now +6.9 ps at the slow
corner, from the ``cfg_refresh`` input to a pace delay register, against +59.4 ps under the
earlier constraints. Its first
layout, of 334 cells, was made on an earlier RTL of the unit.

The PC scheduler was laid out on the RTL of commit 8e84ac0, with idle row close and with the refresh
timers counting up as ages compared with the spacings in force. It met every check with 12,076 cells
and 1,719 um², setup +271.6 ps WC and +1,230.7 ps BC and hold +56.3 ps WC and +26.5 ps BC. Its worst
setup path at the slow corner runs from the ``sched_timing`` input to the enable of the clock gate of
a refresh credit counter (the gate's setup check), as in the runs before, and its tightest hold is at
the fast corner. CTS built a gated tree under each of the 32 gates. The layout took 85 minutes with 4
threads on six cores shared with ``make gate`` and test runs, while a two-core CI run had the other
two, and peaked at 5.6 GB. Earlier layouts of the scheduler, before records were kept, met as well:
on commit 3ce1233, before idle row close, with 11,536 cells and setup +330.3 ps WC in 41 minutes, and
on commit 014edea with 11,735 cells and setup +404.3 ps WC. A first run without the gate cells met
with 11,937 cells, because the enable flops then carry their own multiplexers.

The rebalancer was laid out under the current constraints on commit 1b0a769, with the start check
of review row 22, in 124 minutes with 5 threads beside test builds and other runs, and detailed
routing peaked at 5.7 GB. Its worst setup path is now the thermal bound, from ``temperature[6]`` to
its first synchronizer flop with 439.2 ps to spare, and its tightest hold is at the fast corner, from
``cfg_rebal`` to the want register (+14.9 ps). The 30 ps minimum input delays added 4,711 hold and
timing buffers. Detailed routing kept one short on M5 between ``cfg_cur_table[1460]`` and
``cfg_cur_table[2611]`` from its 11th to its 60th iteration. The two nets were ripped up and routed
again on the routed design, with the routing commands of ``syn/pnr/eco_route.tcl`` run by hand
before ``make pnr-eco`` existed, in 25 minutes with 2 threads and no violation left, and the flow's
steps from fill on were run again on the result. The record's ``eco.txt`` gives the rerouted nets and
the router's last violation count, which ``make pnr-report`` takes. Its earlier layout, on commit 5218f15 before the
start check and under the earlier constraints, met with 18,685 cells.

The ingress write path took 150 minutes with 4 threads, 105 of them in detailed routing, which
peaked at 17.2 GB. It was laid out on the RTL of commit f047552, and its RTL has not changed since.

The data lane took 66 minutes with 4 threads. Its tightest hold is at the fast corner (+5.8 ps),
from the pool write register to a write-pool macro, and its worst setup path runs from the
``ret_grant`` input to the return data register.

The address map's read pipeline was first laid out without the clock-pin keep-out. It met timing
at both corners but left two M5 spacing violations at the die edge between the clock pin and the
``in_line`` pins beside it, which the one-track pin spacing put too close. With
``CLOCK_PIN_KEEPOUT=1`` it has no violation. That run took 76 minutes with 4 threads, on the RTL of
commit 3ef194a. Its worst setup path at the slow corner runs from the ``out_ready`` input through
the stall enable of the pipeline, which fans out to the stage-3 register.

The migration engine took 113 minutes with 4 threads, 69 of them in detailed routing, which peaked
at 11.7 GB. It was laid out on the RTL of commit 771e570. Its copy buffer of 4 x 512 bits is under
the macro threshold, so the layout view keeps it in flops, which is most of the difference from its
18,160 cells in ``make synth``. The worst setup path at the slow corner runs from the migration
pointer to the copy buffer's read data register.

The ingress decoder (``hbc_ingress_dec``) and the exit check are inside both ingress paths. Each
path instantiates its own decoder, and the exit check is the owner test at the end of each
splitter, so both layouts above hold them on the current ingress RTL. What ``hbc_ingress`` adds
around the two paths is the error-event arbiter and the count of lines in flight, a few hundred
cells that have no layout of their own. ``hbc_ingress`` whole (about 99,000 cells and 9 macros)
was not laid out, because one path alone took 17.7 GB in detailed routing.

The other units have not reached a finished layout:

.. list-table::
   :header-rows: 1

   * - unit
     - runs and outcome
   * - ``hbc_addr_map`` (write pipeline, the default parameters)
     - at the default pin settings, 7,000-odd ports did not fit the die edge. With the settings above
       and 30% utilization it was stopped in placement, to leave memory for the other runs. With the
       clock-pin keep-out and 25% utilization (RTL of commit c2d9c57) detailed routing came down from
       7,968 violations to 1, a short on M6, in 20 iterations and kept it for 26 more, until the run
       was stopped 2 hours 58 minutes after it began (detailed routing peaked at 11.1 GB), because
       each iteration then took 6 minutes. It has not been run at a lower utilization yet.
   * - ``hbc_addr_map`` (migration pipeline, ``PARAMS="MIGRATION 1 HAS_DATA 1"
       FLOW_VARIANT=migrate``)
     - the ports did not fit at the default settings. With the settings above and 30% utilization
       detailed routing reached 10 GB and was ended by the kernel's memory limit in its second pass,
       with 3,356 violations left, while other runs shared the machine.
   * - ``hbc_stack_router``, ``hbc_drain``
     - not started. With its window and the urgent write rule, ``syn/synth_unit.sh`` maps the
       stack router to 83,851 cells in the large build and 44,330 in the small build, so the router
       would be laid out at the small build's 16 PCs. The drain (38,075 cells) takes the 512-bit
       read data of every lane of both stacks, 11,130 ports, so it needs the pin settings above.


The register block maps to 71,048 cells in the large build and 56,797 in the small one, because
its tables have the same size in both. Its sub-blocks are laid out as units of their own
(``make pnr UNIT=regs_tables`` and so on), and ``hbc_regs`` itself only wires them together. The
figures below come from ``bash syn/synth_unit.sh <folder> <build> <module>``, which counts one
tie cell per reset flop, where the layout flow uses one in all. Port bits include the clock and
reset. The APB row is for the RTL with the port check of an OWNER write, which added 5 cells in the
large build, 10 in the small one and 32 port bits to each.

.. list-table::
   :header-rows: 1

   * - unit
     - cells, large
     - cells, small
     - port bits, large
     - port bits, small
   * - ``hbc_regs_tables``
     - 39,401
     - 39,243
     - 4,794
     - 4,772
   * - ``hbc_regs_isolation``
     - 17,582
     - 6,106
     - 2,564
     - 958
   * - ``hbc_regs_regions``
     - 7,189
     - 4,404
     - 1,136
     - 746
   * - ``hbc_regs_control`` (with the error log and counters)
     - 6,025
     - 4,005
     - 757
     - 560
   * - ``hbc_regs_apb``
     - 372
     - 364
     - 275
     - 268
   * - ``hbc_regs_decode``
     - 146
     - 159
     - 46
     - 43

The tables unit is close to the 40,000 cells past which a block is laid out by parts. Its 4,610
flops each map to a flop, an inverter on its inverted output and a tie cell in this count, which
is about 13,800 of its cells. It has 4,794 port bits in the large build, close to the 5,000 to
7,000 ports that did not fit the die edge of the map units at the default pin settings.

The ingress read path took 2 hours 21 minutes with 5 threads on a machine that was running other
builds, 98 minutes of it in detailed routing, which needed 17.7 GB. The router started from 17,664
violations and ended with none, and no antenna violation is left.

The worst setup path at the slow corner runs from the splitter's burst register to the
``line_exit`` output, against its 500 ps output delay. The tracker's R selection paths are next,
from ``succ_q`` to ``s2_id_q`` with +512.9 ps and from ``succ_q`` back to ``succ_q`` with +530.4 ps,
after detailed routing and extraction. The selection loop therefore meets 400 MHz at the full 128
entries as it is, and the tracker is not pipelined further. Hold is tightest at the fast corner
(+14.2 ps).

These figures are those of the RTL before the R pick change of design review row 39, and the unit
has not been laid out again since. The pick now starts its scan from ``s2_idx_q`` through a compare
that sits beside the ``succ_q`` compare, ahead of the same scan. With ``syn/synth_unit.sh`` (large
build, before placement) the unit maps to 48,004 cells against 47,516 before the change, with worst
setup slack +960.3 ps against +890.8 ps, both on the ``line_exit`` output path, and its worst
register-to-register slack is +1,261.1 ps against +931.6 ps.

The gate-level figures of ``make gate`` are these, from a run on the RTL of commit b8eb283. They
were taken with three compile jobs on six cores that were also running a layout, while a two-core
CI run had the other two.

.. list-table::
   :header-rows: 1

   * - step
     - result
   * - synthesis of ``hbc_top``, small build
     - 551,960 cells (87,051 um²) with 640 clock gates, RAM wrappers excluded, 22.2 minutes wall
       and 2.4 GB peak
   * - cell models against the platform's models
     - pass, 24,721 compared outputs, with and without the timing sections
   * - ``hbc_refresh_tick`` netlist against its RTL
     - pass, 200,000 cycles with 214 resets and 2,279 ticks
   * - ``hbc_gated_reg`` netlist against its RTL
     - pass, 100,000 cycles with 223 resets and 23,600 writes, and fails without
       ``--x-initial-edge``
   * - Icarus compile of the flattened netlist, then the reset run
     - 2.4 minutes and 4.5 GB, then 1.6 minutes and 1.4 GB to run 208 cycles
   * - reset from unknown state
     - pass, every checked output known in reset and for 200 idle cycles after it
   * - Verilator build of the top-level testbench on the cell model
     - 22.0 minutes wall and 4.2 GB peak
   * - ``one_pc_single`` on the netlist
     - pass, 1,307 cycles in 4.8 s
   * - the 22 other small-build runs of the top-level test list as it stood then, on the netlist
       of an earlier RTL (527,007 cells), each started by hand with ``GATE_TEST`` and not by
       ``make gate``, and not repeated on this netlist
     - 22 of 22 pass, the longest (``bursts_directed``, 72,381 cycles) in 4 minutes
