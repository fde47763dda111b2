Architecture
============

Harborage-HBMC sits between the CXL transaction layer, which delivers each host as one AXI4 port, and
the HBM PHY, which takes decoded commands per pseudo-channel (PC). One clock of 400 MHz drives the
whole block, and the reset is asynchronous and active low. A host line is 64 bytes, one beat of a
512-bit port, so every internal request is one line.

.. code-block:: text

   AXI4 port x N --> ingress --> map pipelines --> stack router --> PC scheduler + refresh --> HBM row/col cmd
        ^           (isolation,   (region, table,   (credits,        (x PCs per stack)              |
        |            tracker,      hold, hash)       write pool)                                    v
        +--- R/B <-- reorder RAM <-- drain <-- data lanes (write pool, return FIFO) <----> HBM wdata/rdata
                     rebalancer + migration engine: one more requester on the routers
                     registers (APB): configuration, tables, errors, counters

One RTL serves two builds, which differ only in the configuration package that is compiled
(``rtl/cfg_large`` or ``rtl/cfg_small``).

.. list-table::
   :header-rows: 1

   * - unit
     - instances (large)
     - job
   * - hbc_ingress
     - 4
     - AXI4 slave, burst split, isolation check, read tracker and reorder RAM, write merge and B order
   * - hbc_addr_map
     - 9
     - region match, bucket split, table lookup, hold and old/new choice, location and XOR hash
   * - hbc_stack_router
     - 2
     - admits requests from every requester channel into the stack's PC queues and write pools
   * - hbc_pc_sched
     - 64
     - 16-entry queue, age matrix, two-stage selection, bank timing, read/write batching
   * - hbc_refresh
     - 64
     - per-bank refresh credits, idle-bank REFpb, forced REFab
   * - hbc_refresh_tick
     - 2
     - refresh tick per stack, doubled rate while hot
   * - hbc_data_buf
     - 2 (8 lanes each)
     - write pools, return FIFOs, data-slot arbitration
   * - hbc_drain
     - 1
     - read data from every lane to every port and the migration engine
   * - hbc_rebalancer
     - 1
     - temperature thresholds and automatic reweighting
   * - hbc_migrate
     - 1
     - background line migration with holds, fence and rate cap
   * - hbc_regs
     - 1
     - APB registers, tables, error status, counters, interrupt

RAMs, synchronizers and the reset synchronizer sit behind the wrappers in ``rtl/prim``. Bound checker
modules in ``rtl/chk`` carry the concurrent assertions and are compiled into every test build.

Host ingress
------------

Each port takes one AR, one AW and one W beat per cycle. Bursts are split into one request per line
that they touch, so a narrow burst of 256 beats inside 4 KB takes at most 64 tracker entries. Narrow
reads read the whole line and return it on every byte lane. Narrow and partial writes are merged per
line and carry their strobes as a 64-bit mask to the PHY, so there is never a read-modify-write.

The isolation check uses the port's extent table and the global owner table and is made once per
burst, because a legal burst never leaves its 4 KB page. Illegal bursts are answered in the ingress
without touching memory.

The read tracker has 128 entries, one per outstanding line. Its index is the tag that travels with
the line and the slot address in a 128 x 512 reorder RAM. Every outstanding read owns its slot, so
returning data is always accepted and R backpressure stays inside the port. Same-ID reads are linked
in arrival order, and each cycle the oldest entry whose data has landed and whose same-ID
predecessors have gone is sent.

B is sent in AW order once every line of the burst has been admitted to a PC queue, because from
there on the PC queue keeps same-line order. A line that the map rejects comes back as an error
completion, so every line completes.

As built, the port accepts four W beats ahead of their AW and keeps 64 write bursts between AW and B.
A line request reaches the map three cycles after its address handshake, and R leaves four cycles
after the line's data lands. The R pick rotates from just past the youngest entry, which is close
to oldest first but not exact (an old entry that the allocator skipped can lose to a younger one).
Protocol errors are checked before isolation, so SLVERR wins over DECERR.

Address map
-----------

Each port has a read and a write map pipeline, so a port can issue a read and a write line in the
same cycle, and the migration engine has a ninth. The stages are:

1. Extent lookup, made in the ingress.
2. Region match by parallel mask compare over 8 regions, and the split of the region offset into a
   bucket and a bucket offset.
3. Table lookup of both the current and the staging entry.
4. Hold check and choice between the two entries against the migration state of this cycle. The
   request's epoch bit is stamped here.
5. Location (region base on the stack plus slot times bucket size plus offset) and the XOR hash to
   PC and bank.

Making the choice in stage 4, in the same cycle as the hold check, means that no request leaves with
a choice made before a copy or a release. Both the split and the hash are bijections.

A request that waits in stage 4 because the router is not ready reads both table entries again every
cycle. Without that, a request parked across the table swap would leave with the old current entry.
The Murphi pipeline model found this case. A line reaches the router four cycles after its input
handshake, and the pipeline carries one line per cycle with no bubbles.

Stack router
------------

Each stack has one router with an input per requester channel (10 in the large build, 6 in the
small). Each cycle it admits at most one request into each PC queue, and a write also takes an entry
of its lane's write pool and that lane's write port. Credit counters for every PC queue and the
registered free-entry offer of every pool keep ready signals from crossing the stack
combinationally. Each channel is served in order, so per-source order to any one PC is kept. The
router has an input register, an allocation stage and an output register.

Each channel has a head register and a spare, with the head's PC decoded one-hot when it is loaded.
Allocation first picks one write channel per lane, round-robin, then one channel per PC queue. The
enqueue, the admission notice and the pool write leave the output register together, two cycles
after the input handshake.

Pseudo-channel scheduler
------------------------

The scheduler is replicated 64 times, so it is built for area. The queue holds bank, row, column,
direction and tag per entry and no data. An age matrix orders the entries. A new entry is compared
with the queued ones once, at enqueue, and waits for any older entry to the same line, which keeps
read-after-write, write-after-read and write-after-write order per line. Row hits are a bit per entry,
set and cleared when the entry's bank is activated or precharged. Bank state is an open bit and a few
down-counters per bank, and the bank-group and PC-wide rules are checked by one shared checker for
the command being issued.

Selection takes two stages. Stage 1 registers each entry's eligibility and class. Stage 2 picks the
oldest eligible row hit, else the oldest eligible entry, or the oldest entry of all once it has waited
the age cap. Because stage 1 is a cycle old, stage 2 masks banks commanded in the previous cycle or on
the other bus in this cycle, and entries issued in the previous cycle. The enqueue compare masks
entries that issue in the enqueue cycle.

Reads and writes are batched. The scheduler switches to writes at the write high watermark, when a
write passes the age cap, when no read is eligible, or when its lane's write pool is nearly full, and
back to reads at the low watermark or when a read passes the age cap. A PC enters write mode only
when some write can issue and leaves it after 15 cycles in which none could, so a write that waits
on a same-line read or a refreshing bank never stops the reads behind it.

While requests are queued, a bank that owes no refresh is pulled in only half a tRFCpb after the
last REFpb, which spreads the refreshes that follow a tick. An idle PC pulls in at full speed.

As built, stage 2 issues at most one queue command per cycle on each bus, and a refresh row command
can share a cycle with a column command. Some bank-group spacings are checked in a conservative
form that is exact at the reset values and never looser at others. tRC is folded into the
precharge wait as max(tRAS, tRC - tRP), and an ACT waits until the fourth ACT before it is at least
max(tFAW, tRCD, tRRD_S, tRRD_L) old.

Refresh engine
--------------

A tick per stack adds one owed refresh to every bank, every tREFI or every tREFI/2 while the stack is
hot. Each PC's slice keeps a signed credit per bank between the postponement and pull-in limits. It
refreshes idle banks with REFpb, round-robin, pulling a bank in only to one short of the pull-in
limit, and postpones busy banks. When a bank's credit runs out the slice blocks new commands,
precharges all banks and issues REFab, and it never issues a second REFab before another tick.

The slice looks at one bank per cycle, so a bank that reaches its postponement limit is seen within
16 cycles. A REFab is held until three cycles after the tick that armed it, because the testbench's
tick model may differ from ours by two cycles.

Data buffer lanes
-----------------

Data never passes through the PC queues. Each stack's data buffer has 8 lanes, and PC p is served by
lane p mod 8. A lane holds a 16-line write pool (1R1W RAM), an 8-line return FIFO and a data-slot
arbiter. A line takes 2 cycles on a lane's landing port or pool read port, so a lane grants at most
one RD and one WR per 2 cycles, on registered candidate flags, with registered grants that the
scheduler's stage 2 only ANDs in. The return FIFO keeps its lines per destination, and the drain lets
every destination take one line per cycle from any lane, round-robin, so a line for an idle port never
waits behind one for a busy port.

The write data register is shared by the PCs of a lane, so ``hbm_wdata`` is the same on every PC of
a lane and only the valid and strobes are per PC. The pool is read two cycles after the WR so both
beats come from the RAM's output register. Landing beats are matched to their RDs in issue order,
and a line can drain from four cycles after its last beat. The drain is one round of iSLIP. Each
destination grants a lane round-robin, each lane accepts one destination round-robin, and a
destination's pointer moves only when its grant is accepted.

Rebalancer and migration
------------------------

Temperature codes enter through a synchronizer. A stack is hot above the hot threshold and cools below
the threshold minus the hysteresis, and the hot flag doubles its refresh rate. In automatic mode the
rebalancer writes staging tables that move entries from a hot stack to the coolest one and starts
migrations. Software can do the same by hand.

The migration engine walks the moving buckets one at a time and each bucket by offset. Up to 4 lines
are in flight and retire in order. For each line the engine raises the hold over it and flips the
epoch in one update, waits until no request of the old epoch is left between stage 4 and the PC
queues (the fence), reads the old location, and writes the full line to the new one. The line is done
when the router admits the copy write, and the pointer then moves past every finished line, which
releases the holds on them. When the last bucket is done the staging table becomes the current table
in one cycle. A token bucket caps the copy rate.

The start check reads the 64 staging entries one per cycle against bitmaps of the slots in use on
each stack, so it takes about 70 cycles. A region has up to 128 slots on each stack. A region that
lives wholly on one stack uses 64 of them, so its budget must exceed 64 for it to migrate within
that stack, which is the only kind of migration the small build has. After the swap the engine
stays active, with every bucket marked done, for two more cycles, so a request that read the tables
before the swap still picks the new entry in stage 4.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - point
     - load at target (large build)
     - capacity
   * - ingress and map pipelines per port
     - 0.9 read and 0.45 write lines per cycle
     - 1 and 1
   * - router per stack, balanced
     - 2.7 lines per cycle
     - 1 per PC per cycle
   * - lane RD slots per stack
     - 2.7 per cycle at a 75% share
     - 4
   * - PC data bus
     - 0.08 to 0.13 lines per cycle
     - 0.5
   * - reorder RAM per port
     - 0.9 writes and 0.9 reads per cycle
     - 1 and 1
   * - outstanding reads per port
     - 0.9 lines per cycle times mean latency
     - 128, so mean read latency must stay under 140 cycles

The scheduler with its refresh slice has a budget of 6,000 cells in the large build, which is why it
keeps no open-row register per bank and only one age counter.

Scheduler area budget
---------------------

The requirement is a large-build PC scheduler with its refresh slice under 6,000 cells after
synthesis, and ``make synth-pc`` reports 11,641 for the present RTL. We plan the redesign against an
allocation of 5,400 cells so that there is margin. Every feature stays: the 16-entry queue, the age
matrix, row-hit-first two-stage selection with an age cap, shared bank and bank-group checks,
read/write batching and the whole refresh slice, with REFpb pacing and reset recovery added.

Our calibrated estimate for the structure below is 7,804 cells with the cuts we adopted, so the
structure meets neither the allocation nor the requirement. The reasons are at the end of this
section. The "measured" column is filled from ``make synth-pc`` and from the parts synthesized alone
once the redesign is written.

Where the cells are today
~~~~~~~~~~~~~~~~~~~~~~~~~

Each unit was mapped alone with the mapping steps of ``syn/synth_unit.sh`` and one tie cell, as the
flow uses. The same mapping gives 11,759 cells for the whole present scheduler, within 1% of
``make synth-pc``, so we take prototype figures from it as flow figures.

.. list-table::
   :header-rows: 1

   * - part
     - flops
     - cells
   * - hbc_pc_sched_timing
     - 288
     - 3,374
   * - hbc_age_matrix, two request vectors
     - 120
     - 787
   * - hbc_refresh
     - 93
     - 723
   * - queue, compares, stage 1 and 2, batching, command registers
     - 792
     - 6,875

Budget
~~~~~~

Flop counts are exact for the structure described below. Cells are estimates built from the
calibration figures further down, checked line by line by a second mapping of the same prototypes,
and the basis column says which ones. Where the two mappings differed we carry the higher figure.
Two prototypes were also mapped whole. The queue and selection prototype (every line from queue
storage to command registers, with the timing and refresh units as black boxes, and the scan-bank
compare) maps to 5,470 cells, which is 632 more than its lines add up to. That difference is fan-out
buffering and glue between the parts, and it is carried as its own line. The timing prototype maps
to 2,232 cells.

We adopted five cuts that keep every feature:

* The bank is stored as a 4-bit one-hot group and a 4-bit one-hot bank within the group, so a
  bank-ready select is an AND of a group term and a bank term (138 fewer cells, measured).
* tRCD is a pending bit per bank, set by ACT and cleared when an activate history age equals
  max(tRCD - 1, 2). ACTs are at least one cycle apart, so at most one bank clears per cycle (53 fewer,
  measured).
* Every shared spacing is limited to 6 bits, so the history ages shrink to 6 bits (150 fewer,
  estimated).
* The one-hot pick is registered, and column, tag and row are read from the picked entry after that
  register. Only bank and direction stay on the late pick vector (100 fewer, estimated from the
  range of 80 to 120).
* One pace counter per stack sits in the tick unit, and each PC takes a credit pulse at its own
  phase (60 fewer, estimated).

Two further cuts (age-matrix pair bits and entry state without reset, about 190 together) are not
used, because control state is reset. Per-bank wait counters in units of 4 cycles (142 fewer,
measured) cost up to 7 cycles on every tRP, tRAS or tWR wait, so they are adopted only if the
bandwidth and latency targets still hold once the rest is built.

.. list-table::
   :header-rows: 1

   * - part
     - flops
     - estimate (cells)
     - basis
     - measured
   * - queue storage
     - 800
     - 852
     - 50 gated bits per entry without reset at the measured 1.06 cells per bit, one ICG per entry, with the 8-bit bank code
     -
   * - entry state
     - 80
     - 390
     - valid, hit, wait, tail and link_valid, 2 cells per reset flop (measured) and about 3 for the next state (estimated)
     -
   * - enqueue compare and hit inheritance
     - 0
     - 720
     - 16 compares of 19 + 4 bits (571, measured), hit and wait reductions, root select, bank decoder (estimated)
     -
   * - ACT sibling update and line release
     - 4
     - 260
     - two sets of 16 compares of 4 bits (88 each, measured), issue index encoder and update gating (estimated)
     -
   * - stage-1 candidates
     - 40
     - 570
     - two bank-ready selects (176 each, measured), 40 reset flops, per-entry terms (estimated)
     -
   * - stage-2 eligibility
     - 0
     - 370
     - row and column bank masks (88 each, measured), group selects, aged scope and pick request (estimated)
     -
   * - stage-2 pick and command registers
     - 33
     - 505
     - 5-bit late multiplexer and 29-bit multiplexer after the 16-bit pick register, 17 reset flops, row command multiplexer (605 before the cut, less 100 estimated)
     -
   * - age matrix, one request vector
     - 120
     - 576
     - hbc_age_matrix with NUM_REQ = 1 (559 and 576 in the two mappings)
     -
   * - age cap
     - 32
     - 150
     - seen and aged bits per entry, three 16-input reductions (estimated)
     -
   * - per-bank state
     - 128
     - 1,167
     - 16 counters of 6 bits with open bits and their loads (934, measured), tRCD pending bits (142, measured as the 195 check less 53), readiness (60 to 90, estimated)
     -
   * - shared timing and refresh timers
     - 103
     - 862
     - timing prototype (2,232, measured) less the per-bank share before the tRCD cut (1,220), less 150 for 6-bit ages
     -
   * - batching
     - 10
     - 120
     - present logic, watermark compares and write counter (estimated)
     -
   * - refresh slice
     - 93
     - 595
     - hbc_refresh with the per-bank refresh counters gated (527, measured), scan-bank compare moved in (88, measured), spacing rule removed
     -
   * - refresh pacing
     - 2
     - 20
     - 2-bit credit and the phase pulse from the tick unit (estimated)
     -
   * - reset recovery
     - 1
     - 15
     - one flop and the gating of the issue and refresh requests (estimated)
     -
   * - fan-out and glue in the queue and selection
     - 0
     - 632
     - queue and selection prototype (5,470, measured) less the sum of its lines
     -
   * - total
     - 1,446
     - 7,804
     -
     -

Entry fields
~~~~~~~~~~~~

Each entry holds the fields below. The whole group is written only at enqueue, through one clock gate
per entry whose enable is ``enq_fire && alloc_onehot[i]``, so no flop in it needs an enable
multiplexer. None of these flops is reset. The two index fields are read only while their reset
qualifier (wait, link_valid) is set, so they are treated as payload.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - use
   * - is_write
     - 1
     - direction
   * - bank
     - 4
     - compares, command
   * - bank_onehot
     - 16
     - bank-ready selects in stage 1
   * - row
     - 15
     - enqueue compare, ACT
   * - col
     - 4
     - line compare, command
   * - tag
     - 10
     - QTAG_W, column command
   * - wait_idx
     - 4
     - older entry of the same line
   * - link_idx
     - 4
     - root entry of the same row

The one-hot bank costs 16 flops per entry and turns each stage-1 select from 28 cells into 11. The
binary bank stays because a 4-bit compare is cheaper than a one-hot one.

Every entry also has seven reset flops that are updated often and are not gated: valid, hit, wait,
tail (youngest of its line), link_valid, seen and aged.

The refresh slice's 16 per-bank refresh counters (``paid_q``, 5 bits each) change only on a REFpb to
their bank, so each bank gets a clock gate as well, with the enable ``issue_refpb && (scan_q == b)``.
These flops stay reset.

The clock gate is a wrapper in ``rtl/prim`` around ICGx1_ASAP7_75t_R, with a behavioural latch and
AND model for simulation. The platform lists ICG* as DONT_USE, so the mapper never picks the cell and
the wrapper instantiates it. The layout must build the clock tree through the 32 gates and meet hold
at the fast corner. The entry state, per-bank state and everything else stay on the ungated clock.

Row links
~~~~~~~~~

One (bank, row) comparator per entry remains, against the enqueueing request. The entries that an
ACT turns into hits are found through row links recorded at enqueue instead of a second compare
against the row command.

* A group is the set of queued entries with one bank and row. Its root has link_valid clear and
  every other member has link_valid set and link_idx naming the root. The root is older than its
  members.
* At enqueue, the matching entries whose link_valid is clear are the candidate roots. If there are
  any, the new entry links to the lowest-numbered one. If there are none, it becomes a root.
* Only a root can be a stage-1 row candidate, so a member never asks for PRE or ACT.
* The issuing entry's index is registered (``cmd_idx_q``, 4 bits). In the cycle the ACT is in the
  row command register, every entry with link_valid set and link_idx equal to ``cmd_idx_q`` sets its
  hit bit. This is the cycle in which the present RTL sets hits from the row compare, and the bank's
  wait counter keeps stage 1 off that bank meanwhile. The entry that caused the ACT sets its own hit
  at the decision, as now.
* In the cycle after a root's column command, every entry linked to it clears link_valid and becomes
  a root. No link to a freed slot survives the cycle in which the slot can be written again.
* Hit inheritance at enqueue and the line wait are unchanged (``enq_hit``, ``wait_idx``).

A root can leave while its members are hits. If a PRE later closes their bank, the former members are
separate roots of one row, and after the first of them reopens the row the others precharge it and
open it again. Only bandwidth is lost, and only on same-row entries that outlive their root across a
PRE. A hit bit is never set wrongly, which is the property the checker must hold: every entry with
hit set addresses the open row of its bank.

Age cap
~~~~~~~

The register block sends ``age_tick``, one cycle in every max(age_cap, 1) cycles, to every PC. An
enqueue clears an entry's seen and aged bits. A tick sets aged on every entry whose seen bit is set,
and then sets seen. An entry is therefore aged from between age_cap + 2 and 2 x age_cap + 1 cycles
after its enqueue cycle. The interface specification states this range in place of the present
single age counter.

* While any entry is aged (``s1_any_aged_q``), stage 2 considers only aged entries, and the one age
  vector picks the oldest eligible one. An aged hit is eligible in either mode.
* The precharge block (``s1_pre_block_q``) is off while any entry is aged.
* Batching switches to writes on an aged write when no read is aged, and to reads on an aged read when
  no write is aged. With both, the mode holds.

The age matrix keeps only the pick vector. The present valid vector, ``s1_oldest_q`` and the 10-bit
age counter go.

Stage 1 then registers 40 flops: ``s1_col_cand_q`` and ``s1_row_cand_q`` (16 each),
``s1_rd_live_q``, ``s1_wr_live_q``, ``s1_pre_block_q``, ``s1_any_aged_q``, ``s1_aged_read_q``,
``s1_aged_write_q``, and the ``rd_cand`` and ``wr_cand`` outputs.

Per-bank state
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - register
     - bits per bank
     - reset
     - loads
   * - bank_open_q
     - 1
     - 1
     - ACT sets, PRE and PREA clear
   * - bank_wait_q
     - 6
     - 0
     - act_pre on ACT, rp on PRE or PREA, and on RD or WR the larger of the count less one and rtp or wr_pre

Every per-bank spacing must fit in 6 bits. TIM_RP, TIM_RAS, TIM_RC and TIM_RTP become 6-bit fields,
and TIM_WR holds at most 57 (WL + 2 + 57 = 63). A larger write is stored as the largest legal value,
and the interface specification states the ranges. The test values are at most 20 cycles. REFpb does
not load the bank counter, because tRFCpb is held by a refresh timer.

Shared timing
~~~~~~~~~~~~~

The activate history (four ages of 8 bits and banks of 4), the column, write and read ages, and their
checks are kept as they are, with the derived spacings taken from the register block. The REFpb age
counter and the tRFCab counter go. Two shared refresh timers replace them, each a 10-bit down-counter
and a 4-bit bank, plus one bit that marks timer 0 as holding a REFab.

* REFpb loads a free timer with refpb_hold and the bank. A bank named by a busy timer is not
  row-ready.
* REFpb needs a free timer and every busy timer at or below refpb_gap, which keeps tRREFD. The
  timers use the present counter convention, in which a wait is done at two.
* REFab needs both timers free. It loads timer 0 with tRFCab and sets the REFab bit, which blocks
  both buses until the timer is done.

Two timers cap the REFpbs in flight at two. Pacing keeps the slice below that at the test values
(tRFCpb of 64 against a pace of 48 cycles while hot). If registers are set so that pacing asks for
more, REFpb waits for a timer and the forced REFab keeps every bank inside its postponement limit.

Values from the register block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These values are the same for every PC. The register block computes them once from the locked
timing registers and sends them registered.

.. list-table::
   :header-rows: 1

   * - value
     - bits
     - definition
   * - act_pre
     - 6
     - max(tRAS, tRC - tRP), 0 if tRC is below tRP
   * - wr_pre
     - 6
     - WL + 2 + tWR
   * - rp, rtp
     - 6 each
     - tRP, tRTP
   * - act_window
     - 8
     - max(tFAW, tRCD, tRRD_S, tRRD_L)
   * - rcd_less1
     - 8
     - tRCD - 1, at least 0
   * - ccd_any
     - 8
     - max(tCCD_S, tCCD_L)
   * - wtr_s, wtr_l
     - 9 each
     - WL + 2 + tWTR_S, WL + 2 + tWTR_L
   * - wtr_any
     - 9
     - max(wtr_s, wtr_l)
   * - wtr_s_soon, wtr_l_soon, wtr_any_soon
     - 9 each
     - the three above less 2, at least 0
   * - rtw_soon
     - 8
     - tRTW - 2, at least 0
   * - refpb_hold
     - 10
     - max(tRFCpb, tRREFD)
   * - refpb_gap
     - 10
     - refpb_hold - tRREFD
   * - age_tick
     - 1
     - see Age cap
   * - recovered
     - 1
     - see Reset recovery

The PCs still take tCCD_S, tCCD_L, tRRD_S, tRRD_L, tRTW and tRFCab as they are. The "soon" values
remove the adders of the two-cycles-ahead turnaround check. The values are static while any PHY is
ready, because the timing registers are locked then. The logic that computes them, the age-cap
counter and the recovery counter sit once in the register block, outside this budget. Each stack's
tick unit also sends ``pace_last``, 12 bits, equal to REF_TREFI / 16 - 1, or REF_TREFI / 32 - 1 while
the stack is hot (shifts only).

Refresh pacing
~~~~~~~~~~~~~~

The common tick still adds one owed refresh to every bank. What changes is when the slice may spend
it. With the present slice every bank owes one just after a tick, so banks with no queued request get
REFpb back to back at tRREFD, and about 60 cycles later 15 of 16 banks are refreshing in every PC. The present
``refpb_spaced`` rule spaces only pull-ins, and only while requests are queued, so it does not cover
this case. It is removed with the REFpb age counter.

* Each slice has a pace counter (``pace_q``, 12 bits) that counts down to 0, reloads ``pace_last``
  and adds one pace credit (2 bits, at most 2).
* Every unforced REFpb, pull-ins included, takes a credit, whether or not requests are queued. The
  slice's own PRE of an idle bank also waits for a credit, so it never closes a bank it cannot
  refresh. PREA and REFab on the forced path ignore pacing.
* ``pace_q`` resets to 3 x the PC's index in the block (a parameter of the instance), so the PCs of a
  stack start in different phases. The counters all reload the same period, so the offsets hold.

REF_TREFI / 16 rounds down, so a slice gets at least 16 credits per refresh interval (97 cycles at the
reset value, 48 hot). A bank that is postponed because it is busy catches up from credits that other
banks do not need, and the forced REFab still bounds every bank.

Reset recovery
~~~~~~~~~~~~~~

A block reset does not reset the HBM, so a bank may still be open, inside tRAS or tWR, or inside
tRFCpb or tRFCab. The timing registers are back at their reset values, so the values in force before
the reset are unknown.

* The register block counts 1,024 cycles after reset and then raises ``recovered``. That covers the
  largest programmable tRFCab and tRFCpb (1,023) and every 8-bit spacing.
* Each PC resets ``bank_open_q`` to all ones, ``bank_wait_q`` to zero and ``recover_q`` to one.
  While ``recover_q`` is set, the refresh slice blocks the queue (``ref_block``) and requests nothing.
* Once ``recovered`` is high, the slice requests PREA with the forced path's ready rule. The PREA
  closes every bank, loads tRP and clears ``recover_q``. The first ACT or refresh follows it.
* Enqueues are accepted during recovery. Refresh credits start at zero.

The interface specification must change with this. Its reset rule has the testbench reset its HBM
models with the block, and the HBM command model must instead keep its state across a block reset.
The slice cannot know the DRAM's refresh debt across a reset, and the specification must say how much
postponement a reset may add.

Calibration
~~~~~~~~~~~

Every figure was measured on a prototype with the mapping steps of ``syn/synth_unit.sh`` (speed
script, 2,500 ps, one tie cell). The prototypes are not kept in the repository. The timing and the
queue and selection prototypes were written for their cell counts and were not simulated.

.. list-table::
   :header-rows: 1

   * - prototype
     - cells
     - per unit
   * - 16 x 34 storage, enable multiplexer, no reset
     - 1,856
     - 3.41 per bit
   * - 16 x 34 storage, ICG per entry, no reset
     - 578
     - 1.06 per bit
   * - 16 x 8 storage, reset, enable multiplexer
     - 569
     - 4.45 per bit
   * - 16 x 8 storage, reset, ICG per entry
     - 291
     - 2.27 per bit
   * - 16 compares of 19 bits
     - 422
     - 26 per entry
   * - 16 compares of 19 bits with a 4-bit column compare
     - 571
     - 36 per entry
   * - 16 compares of 4 bits
     - 88
     - 5.5 per entry
   * - 16 selects of one bank bit, binary bank
     - 448
     - 28 per entry
   * - the same for two vectors
     - 922
     - 58 per entry
   * - 16 selects of one bank bit, stored one-hot bank
     - 176
     - 11 per entry
   * - 34-bit one-hot multiplexer of 16
     - 388
     - 11.4 per bit
   * - hbc_age_matrix, N = 16, NUM_REQ = 2
     - 787
     -
   * - hbc_age_matrix, N = 16, NUM_REQ = 1
     - 559
     -
   * - timing with derived inputs, 6-bit bank counters, two refresh timers
     - 2,480
     -
   * - the same with 3-bit bank counters
     - 2,105
     - 7.8 per bank and counter bit
   * - the same as the first, with the "soon" values
     - 2,232
     -
   * - the "soon" prototype with 3-bit bank counters
     - 1,973
     - 5.4 per bank and counter bit
   * - the "soon" prototype without the per-bank tRCD check
     - 2,037
     -
   * - the "soon" prototype without the column history checks
     - 1,921
     -
   * - the "soon" prototype with a due time per bank against a free-running count, gated
     - 2,439
     - rejected
   * - hbc_refresh with a clock gate per bank counter
     - 527
     -
   * - present hbc_pc_sched, timing and refresh as black boxes
     - 7,507
     -
   * - queue and selection prototype of this structure, same black boxes
     - 5,470
     - 928 plain and 331 reset flops

Two facts drive most of the budget. ASAP7 has only DFFASRHQNx1 for an asynchronous reset, and its QN
output costs an inverter, so a reset flop is 2 cells before any logic. A flop with an enable costs a
multiplexer as well, which a clock gate removes for a whole entry.

Gap and open decisions
~~~~~~~~~~~~~~~~~~~~~~

The estimate is 2,404 cells over the allocation and 1,804 over the requirement. Against the present
11,759 (same mapping), the queue and selection drop from 7,507 to about 5,300, the timing unit from
3,374 to about 2,030 and the refresh slice from 723 to about 630.

The 6,000-cell requirement cannot be met with this structure while every feature and the house rules
are kept. Even with the two cuts that drop resets, the estimate is about 7,600. The largest lines are
the per-bank and shared timing, queue storage, the enqueue compare and the glue between the queue
parts. They are the cost of 16 fully associative entries with per-entry bank readiness, so closing
the gap needs a decision on structure or features rather than on mapping. We measured and rejected
the following, because each cost more or dropped a feature:

* a shared pool of 6 or 8 timers in place of the per-bank counters (1,083 and 1,325 against 934)
* the larger of each short and long spacing pair, which removes the bank-group checks
* one counter per bank group
* a partial 10-bit row compare with an exact confirm
* dropping the line wait index
* tag and row in a register-file macro, which meets the count but not the intent of the area target

The riskiest line is the per-bank and shared timing. It is the largest and was measured only as a
prototype that was not simulated. The row links carry the largest functional risk, because a wrong
link sets a hit on the wrong row, and the checker property above must be in place before the queue is
rebuilt.
