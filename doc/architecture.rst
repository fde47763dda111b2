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
that stack, which is the only kind of migration the small build has.

A request reads the tables in one cycle and makes its choice in the next, so both events that change
what stage 4 sees need care:

- At the swap the current table changes. The engine stays active, with every bucket marked done, for
  two more cycles, so a request that read the tables before the swap still picks the new entry.
- At a start only the migration state changes. STAGING and MIG_REGION are locked from the accepted
  MIG_CTRL write, and the walk opens with no hold and only the unmoved buckets done, whose two entries
  are equal. A request that read its entries before the start therefore picks the same entry whichever
  state it sees.

The map checker asserts the rule itself. Every request that leaves stage 4 for an enabled region
carries the entry that the tables and the migration state of that cycle give, whenever it read them.
The engine checker asserts the swap tail and the opening state of the walk.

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
