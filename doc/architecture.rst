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
     - per-bank refresh credits, paced idle-bank REFpb, forced REFab, reset recovery PREA
   * - hbc_refresh_tick
     - 2
     - refresh tick and per-PC refresh pace per stack, doubled rate while hot
   * - hbc_sched_derive
     - 1
     - spacings derived from the timing registers, age tick and reset recovery time for every PC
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

RAMs, clock gates, synchronizers and the reset synchronizer sit behind the wrappers in ``rtl/prim``. Bound checker
modules in ``rtl/chk`` carry the concurrent assertions and are compiled into every test build. Every
primitive has a checker of its own as well.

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
in arrival order. An entry is ready once its data has landed and its same-ID predecessors have gone,
and each cycle one ready entry can send a beat.

The R pick scans the ready entries upward from the last winner and wraps around. The winner keeps
the pick until its last beat, so a segment's beats leave together, and the scan then starts just
past it. The scan start moves only to a winner, so it never passes a ready entry, and a ready entry
waits for at most one segment of each of the other 127 entries. A burst answered with an error at
decode keeps all of its up to 256 beats in one entry, so the wait is at most 127 x 256 beats plus
the four already picked into the R pipeline and queue. Those four beats can belong to four
segments picked before the entry was ready, so at the R port the entry waits for at most 131
segments, which with the beat bound is the bound of Responses and order in the interface
specification. The tracker checker counts picks, so it asserts 127 segments. A segment of an INCR or WRAP burst that reaches memory has at most 64
beats, and a FIXED burst keeps every beat in one line, so its one segment can have up to 256.
The tracker checker asserts both the segment and the beat bound. The cost is that an entry whose
data lands after the scan has gone by waits for the round, also behind younger entries. With
full-line reads a round is one beat per ready entry, and the p99 figures of the small build moved
by one or two cycles.

B is sent in AW order once every line of the burst has been admitted to a PC queue, because from
there on the PC queue keeps same-line order. A line that the map rejects comes back as an error
completion, so every line completes.

As built, the port accepts four W beats ahead of their AW and keeps 64 write bursts between AW and B.
A line request reaches the map three cycles after its address handshake, and R leaves four cycles
after the line's data lands. Protocol errors are checked before isolation, so SLVERR wins over DECERR.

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
small). Each cycle it admits at most one request into each PC queue and at most one from each
channel, and a write also takes an entry of its lane's write pool and that lane's write port.
Credit counters for every PC queue and the registered free-entry offer of every pool keep ready
signals from crossing the stack combinationally. The router has an input window per channel, an
allocation stage and an output register.

Each channel holds up to three requests in arrival order: the head, the second and a skid
register. Only the head and the second can be admitted. The input ready is the registered
emptiness of the skid, which catches the request that arrives in the cycle the ready falls. When
an entry leaves, the entries behind it move up in the same cycle, so a channel admitted once per
cycle never loses a cycle to its registered ready. The PCs of the head and the second are decoded
one-hot when they are loaded. A write line is stored once, in one of three slots per channel, and
the entry carries its slot index, so the line does not move with its entry.

The head can request when its PC has credit and, for a write, its lane offers a free pool entry.
While it can, the channel presents the head to the arbiters. Otherwise the channel presents the
second entry if it targets another PC and, when the head waits for its lane's pool entry, another
lane. The choice is made from registered state only (credit counters, pool offers and the window
registers), so allocation remains one arbitration round. A head that can request is never passed,
and one that loses arbitration waits only for round robin. Allocation first picks one write
channel per lane, round-robin, then one channel per PC queue, and both arbiters move only on a
transfer. The enqueue, the admission notice and the pool write leave the output register
together, two cycles after the input handshake of a request that is admitted at once.

A line maps to exactly one PC and a request only ever passes a head of another PC, so a channel's
requests to one PC are admitted in arrival order and same-line order holds. Requests of one
channel to different PCs can be admitted out of order, and no consumer of the admission notices
depends on that order. The ingress counts admitted lines per burst tag and lines in flight, the
migration engine marks each copy write done by its own tag, and the fence waits on the epoch
occupancy, which covers every window entry and the output register.

The router checker counts, per channel, the cycles in which the channel holds a request and none
of its requests is admitted (blocked), and those in which its input is offered a request it does
not take (backpressure). It prints both at the end of a run, with the longest wait of a head and,
for a write channel, the number of heads admitted urgent and of those whose wait it could not
check (see Write wait bound). The figures below are from the hot run of perf_full with open page
(seed 101). The figures before the window come from the RTL before it with only the counting
added, in a copy outside the repository.

.. list-table::
   :header-rows: 1

   * - channels
     - small, before
     - small, window
     - large, before
     - large, window
   * - port reads, blocked
     - 0.37
     - 0.31
     - 0.03 to 0.04
     - 0.025 to 0.04
   * - port reads, backpressure
     - 0.34
     - 0.31
     - about 0.02
     - 0.001 to 0.008
   * - port writes, blocked
     - 0.20 to 0.24
     - 0.24 to 0.26
     - about 0.02
     - 0.02 to 0.03
   * - port writes, backpressure
     - 0.14 to 0.18
     - 0.07 to 0.08
     - about 0.005
     - up to 0.004

A small-build read channel must be admitted about 0.9 times per cycle, because both ports' reads go
to the one stack, so the window recovers little there. Its PC queues run near full, and a read
channel has no admissible entry in about a fifth of the cycles. Deeper windows were tried on a
copy (see the known issues) and not kept, because they cost far more area than they returned.

Write wait bound
~~~~~~~~~~~~~~~~

Round robin alone does not bound a write head in cycles. A write head can request only in cycles in
which its PC has a credit, and it can lose the lane in each of them to writers whose PCs have one.
The lane grant then passes on with no allocation, so the lane arbiter never counts the loss. In the
case that showed it, port 0 writes one line to PC 0 of the small build, whose queue a read stream
keeps full, while port 1 and the migration engine stream writes to PC 8, the other PC of lane 0. PC
8 drains one entry every 4 cycles and PC 0 one every 8. The lane grant alternates between port 1 and
the engine, and PC 0's credit always comes in a cycle in which the engine holds the lane, so the
read takes it. The write was not admitted in 100,000 cycles while the other channels were admitted
37,500 times.

We therefore let a write head count the cycles in which its PC has a credit and it is not admitted.
After 32 of them the head is urgent. While a lane has an urgent head, the lane arbiter sees only the
urgent heads, and the one it grants keeps the grant also in cycles in which its PC has no credit.
The lane arbiter's priority moves only when a pool entry is taken, so before the holder is admitted
the grant can pass only to an urgent head above the last winner, and each other write channel
takes it at most once. An urgent head is not passed by its second entry. Nothing else then takes the
lane's pool entries, so the pool offer stays up once it is up, and the head asks its PC in every
cycle with a credit, where round robin lets at most one request of each read channel go first. A PC
with no credit at all makes no head urgent, because the count stops with the credits. A PC whose
queue still has room keeps its credits while its lane's pool is full, though, so in the large build,
where the 16 pool lines of a lane are fewer than its four queues hold, a write head can become
urgent during a PHY stall or the bring-up (known issues). With N_W write channels and N_C channels per router, a write head
is admitted within W cycles as long as no PC of its lane keeps a zero credit count for more than G
cycles and the lane's pool offer is never down for more than P cycles::

    W = 32 (G + 1) + (2 N_W - 1) (P + (N_C / 2 + 1) (G + 1))

The first term is the time to become urgent. An urgent head that holds the lane is admitted within
the last bracket, and before its turn each other writer of the lane can be admitted once and can
take the lane from the holder once, when it becomes urgent itself. The router checker measures both
gaps and checks the bound with G and P at 64 (3,700 cycles in the small build and 6,166 in the
large) for every head whose gaps stayed within them. The router testbench (``dv/router``) checks it
for the gaps it measures.

In the small build's router tests of ``dv/top`` and ``dv/top_mig`` and its perf_full the checker
counted no urgent head, so the rule does not act there, and the small build's perf_full figures
above and in the known issues are unchanged. With ``syn/synth_unit.sh`` the rule maps to 190 more cells in the
small build (44,330) and 417 more in the large (83,851), and the large build's router keeps
+394.3 ps of setup slack at 400 MHz.

Pseudo-channel scheduler
------------------------

The scheduler is replicated 64 times, so it is built for area. The queue holds bank, row, column,
direction and tag per entry and no data. Each entry's payload is written only at enqueue, through a
clock gate. An age matrix orders the entries. A new entry is compared with the queued ones once, at
enqueue. It waits for any older entry to the same line, which keeps read-after-write,
write-after-read and write-after-write order per line. Row hits are a bit per entry. The scheduler
keeps the open row of every bank, and a new entry is a hit when its row is open in its bank. An ACT
sets the hit bit of every queued entry of its bank and row, and a PRE clears the hit bits of its
bank. Bank state is an open bit, a 6-bit down-counter and a tRCD bit per bank, and the bank-group and
PC-wide rules are checked by one shared checker for the command being issued. The spacings it uses
are computed once for every PC (``hbc_sched_derive``) and delivered registered.

Selection takes two stages. Stage 1 registers each entry's eligibility and class. Stage 2 picks the
oldest eligible row hit, else the oldest eligible miss. A miss asks for a PRE only when no queued
hit of its bank remains (only aged hits count while an entry is aged), so a row that a queued
request needs is closed only for the age cap or a forced refresh. Once an entry has waited about
the age cap it is aged, and while any entry is aged only aged entries
are picked. Because stage 1 is a cycle old, stage 2 masks banks commanded in the previous cycle or on
the other bus in this cycle, and entries issued in the previous cycle. The enqueue compare masks
entries that issue in the enqueue cycle. The pick is registered, and the command's row, column and
tag are read from the picked entry after that register.

Reads and writes are batched. The scheduler switches to writes at the write high watermark, when a
write passes the age cap, when no read is eligible, or when its lane's write pool is nearly full, and
back to reads at the low watermark or when a read passes the age cap. A PC enters write mode only
when some write can issue and leaves it after 15 cycles in which none could, so a write that waits
on a same-line read or a refreshing bank never stops the reads behind it. Both terms are taken
from stage 1, as follows.

* A write can issue when it is a row hit, waits for no older entry of its line, and its bank can
  take a column command (open, tRCD met, not commanded in the previous cycle, no REFab running).
  Bus turnaround and the lane grant are not part of it.
* A read is eligible when it waits for no older entry of its line and can take its next command,
  which is a column command as above for a hit, and a PRE or ACT (bank timing met, not refreshing,
  not commanded in the previous cycle, not held by the precharge rule) for a miss.

Row commands do not depend on the mode, so the rows of queued writes are opened during a read
batch and a write batch starts on writes that can issue at once.

With idle row close set (SCHED_CTRL bit 31, clear at reset), the scheduler also precharges open
banks that nothing in the PC needs, so that the next request to such a bank starts with its ACT. It
looks at the bank under the refresh scan, one per cycle, and asks for a PRE when that bank is open
and past its precharge wait, no entry, enqueue register or arriving request targets it, the PHY is
ready and no forced refresh or recovery is under way. The PRE takes the row bus only when neither
refresh nor the queue wants it, and it is decided again in every cycle, so it never waits. It sets
no pick and is not a refresh request, so the refresh slice never sees it and its scan, runs and
pointer go on as before. A request whose handshake falls in the cycle after the decision meets the
PRE on the bus and is queued as a miss. The field passes one register in each PC, so it takes
effect at the same edge as a new TIM value. The build parameter ``IDLE_CLOSE`` (set in both builds)
leaves the logic out, and the bit then reads 0.

As built, stage 2 issues at most one queue command per cycle on each bus, and a refresh row command
can share a cycle with a column command. Some bank-group spacings are checked in a conservative
form that is exact at the reset values and never looser at others. tRC and tRCD are folded into the
precharge wait as max(tRAS, tRC - tRP, tRCD), and an ACT waits until the fourth ACT before it is at
least max(tFAW, tRCD, tRRD_S, tRRD_L) old.

Refresh engine
--------------

A tick per stack adds one owed refresh to every bank, every tREFI or every tREFI/2 while the stack is
hot. Each PC's slice keeps a signed credit per bank between the postponement and pull-in limits. It
refreshes idle banks with REFpb, round-robin, pulling a bank in only to one short of the pull-in
limit, and postpones busy banks. When a bank's credit runs out the slice blocks new commands,
precharges all banks and issues REFab, and it never issues a second REFab before another tick.

Unforced REFpbs are paced. The tick unit of each stack fires a pace pulse every sixteenth of the
current refresh interval and passes it down a delay line, 3 cycles per PC, so every PC of the stack
has its own phase. Each pulse gives the PC one pace credit (two at most), and each REFpb takes one.
Without the pace, every bank of an idle PC owes a refresh just after a tick and gets REFpb back to
back at tRREFD, so that about 15 of 16 banks are refreshing at once in every PC. Banks that owe one
refresh or fewer need both credits, which keeps one in reserve for a postponed bank that turns idle.
tRFCpb is held by two shared refresh timers rather than by the bank counters, and tRFCab by one of
them.

The slice looks at one bank per cycle, and the scan never stops except on a request that did not
go out, so a bank that reaches its postponement limit is seen within 16 cycles. A tick raises the
counts from the next cycle, and the scan compares the new counts, so the REFab it forces always
comes after that tick.

The round-robin order comes from a refresh pointer (bank 0 after reset) beside the scan. The slice
requests a REFpb, or the PRE that closes an idle bank for one, only during a run, which begins in
the cycle the scan reaches the pointer and lasts while the scan steps on one bank per cycle. A
REFpb moves the pointer to the bank after the refreshed one, where the scan already is, so the run
goes on. A PRE puts the pointer on its bank and ends the run, so that the next run starts at that
bank. A run also ends on anything that can make several banks able at once, and at a bank it would
otherwise pass over unfairly:

* a tick, or a pace pulse that adds a credit
* refresh disabled, a forced refresh or reset recovery
* a request that did not go out
* an idle bank that owes a refresh and has the credit for it, but finds ``refpb_ready`` low (tRREFD,
  both refresh timers busy, tRFCab) or, at the pointer, waits for its own timing

A bank passed over in a run was busy, unable or short of credit when the scan saw it at most 16
cycles earlier, which is what the interface specification allows. The scan position when a credit
or a timer arrives no longer decides the order, so an idle PC steps through its banks in ascending
order at every pace period. The cost is latency. After a run ends the next request waits up to 15
cycles for the scan to reach the pointer, against a pace period of 48 cycles or more at the reset
tREFI.

After a block reset the slice blocks the queue until ``hbc_sched_derive`` reports that 1,024 cycles
with the stack's PHY ready have passed, then issues one PREA with the forced path's ready rule. The
stack's tick counter is held over the same cycles. Every bank counts as open from
reset, so that PREA closes whatever the HBM kept open.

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

The HBM is not reset with the block, so the beats of a RD from before a block reset still arrive at
RD + RL and RD + RL + 1. With ``rst_n`` low at one edge they can fall on the first RL - 2 edges after
the block leaves reset (RL - 1 for a pulse that no edge samples), and every further edge in reset
takes one off. They find the landing FIFO empty and are dropped, because the recovery wait holds
back every RD for far longer. The data buffer and lane checkers keep a RD history that the block
reset does not clear. A beat must come RL or RL + 1 cycles after a RD of its PC, and it must find a
landing FIFO head unless only a RD from before the last reset accounts for it, in which case it must
find none.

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
each stack, so it takes about 70 cycles. Each entry that differs from its current entry is also
compared with MIG_REGION's budget on its stack. The engine takes both budgets from
``cfg_region_stack`` in the cycle of the start and holds them through the check, because a disabled
MIG_REGION still takes REGION_SHARE writes while the check runs. An unmoved entry is not compared,
so a table that keeps entries past a budget lowered while its region was disabled does not stall
the rebalancer, whose moved entries always lie below the budget. The three conditions are kept as
flags over the whole table, and the lowest code among those set is reported, so the result does not
depend on the order of the entries. A region has up to 128 slots on each stack. A region that
lives wholly on one stack uses 64 of them, so its budget must exceed 64 for it to migrate within
that stack, which is the only kind of migration the small build has.

A request reads the tables in one cycle and makes its choice in the next, so both events that change
what stage 4 sees need care:

- At the swap the current table changes. The engine stays active, with every bucket marked done, for
  two more cycles, so a request that read the tables before the swap still picks the new entry.
- At a start only the migration state changes. STAGING and MIG_REGION are locked from the accepted
  MIG_CTRL write, and the region's enable from that write or from the cycle of the rebalancer's
  start. The rebalancer checks the enable and automatic mode again in that cycle, because a write
  taken at the edge before it came after its own check. The walk opens with no hold and only the unmoved buckets done, whose two entries
  are equal. A request that read its entries before the start therefore picks the same entry whichever
  state it sees.

The migration engine's own map pipeline has no holds. A request with the engine's staging flag
set whose line is in MIG_REGION takes the staging entry, and every other request the current one.
Copy reads leave on channel 0 of their stack and copy writes on channel 1. This pipeline has no
swap tail, which is safe because the engine has no copy request in the map when it swaps.

The map checker asserts the rule itself. Every request that leaves stage 4 for an enabled region
carries the entry that the tables and the migration state of that cycle give, whenever it read them.
The engine checker asserts the swap tail and the opening state of the walk.

Register block
--------------

``hbc_regs`` holds no logic of its own. It wires together the sub-blocks below, so that each one
can be laid out as a unit of its own.

.. list-table::
   :header-rows: 1

   * - sub-block
     - contents
   * - hbc_regs_decode
     - address decode of the setup phase
   * - hbc_regs_apb
     - APB phases, the decode registered for the access phase, write refusal, PREADY, PSLVERR, the
       read data register and the port check of an OWNER write
   * - hbc_regs_control
     - control, timing, refresh, scheduler, thermal, rebalancer and interrupt registers, migration
       control, and the status and counter reads, with the error log (hbc_regs_errors) and the event
       counters (hbc_regs_counters) inside it
   * - hbc_regs_regions
     - region and region stack registers, with the check of a REGION_CFG write
   * - hbc_regs_isolation
     - extent and owner tables and the isolation hold, which a REGION_CFG write that disables an
       enabled region also raises
   * - hbc_regs_tables
     - current and staging tables, the swap, the rebalancer's staging writes and the stack and
       slot check of a TABLE or STAGING write

Every sub-block that holds registers also holds their slice of the read mux and returns zero for
any other select. The APB block ORs the four slices into the read data register in the setup phase.
A check on the write data is made in the setup phase and registered, so that the access phase
decides from flops. The check is made by the sub-block that holds the register, with one exception.
The port of an OWNER write is checked against the build's port count in hbc_regs_apb, which takes
PWDATA for it alone. That check needs only PWDATA[1:0] and a build constant, and nothing that
hbc_regs_isolation holds. Placed in the APB block and registered in the setup phase, it keeps the
timing of the rule and leaves hbc_regs_isolation unchanged, whose last layout took 48 minutes
against 5 for the APB block (``doc/layout.rst``). The APB block combines every registered check
with the state of the access phase when it decides whether to refuse the write.

A refused OWNER write is fenced like one that is taken. hbc_regs_isolation raises the hold for
every OWNER write in its setup phase, PREADY stays low while lines are in flight, and the write then
completes with PSLVERR. Only the write enable of the owner table, which requires an accepted write,
tells the two apart.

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

The scheduler with its refresh slice has a budget of 6,000 cells in the large build.

Scheduler area budget
---------------------

The requirement is a large-build PC scheduler with its refresh slice under 6,000 cells after
synthesis. The previous structure (the scheduler RTL of commit a6d9857) measured 11,641 cells in
``make synth-pc``, and the structure described below was designed against an allocation of 5,400
cells so that there is margin. Every feature was kept: the 16-entry queue, the age matrix,
row-hit-first two-stage selection with an age cap, shared bank and bank-group checks, read/write
batching and the whole refresh slice, with REFpb pacing and reset recovery added.

Our calibrated estimate for the structure below is 7,804 cells with the cuts we adopted, and the
built design measures 8,937 (``make synth-pc``), so the structure meets neither the allocation nor
the requirement. The reasons are at the end of this section. The "measured" column comes from
``make synth-pc``, from the units synthesized alone with the same flow settings
(``syn/synth_pc.sh <dir> <unit>``), and from two ablations of the scheduler mapped the same way
(enqueue compares tied off, age tick ignored). Units mapped alone lose the optimization across their
boundary, and ablations also remove logic that the tied-off signal fed, so the split is approximate
and the ablation of the age cap (38 cells) is within the noise of the mapping.

Previous structure
~~~~~~~~~~~~~~~~~~

Each unit of the previous structure was mapped alone with the mapping steps of
``syn/synth_unit.sh`` and one tie cell, as the flow uses. The same mapping gave 11,759 cells for the
whole scheduler, within 1% of ``make synth-pc``, so we take prototype figures from it as flow
figures.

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

Flop counts are exact for the structure described below. The cell estimates are built from the
calibration figures further down, most of which come from prototypes that are not kept in the
repository. The figures marked measured in the basis column and in the cuts below were measured on
those prototypes, so they too are estimates that cannot be rerun from the repository. Two prototypes
were also mapped whole. The queue and selection prototype (every line from queue storage to command
registers, with the timing and refresh units as black boxes, and the scan-bank compare) maps to
5,470 cells, which is 632 more than its lines add up to. That difference is fan-out buffering and
glue between the parts, and it is carried as its own line. The timing prototype maps to 2,232 cells.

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
     - 816 (the 800 plain flops and 16 ICGs of the netlist)
   * - entry state
     - 80
     - 390
     - valid, hit, wait, tail and link_valid, 2 cells per reset flop (measured) and about 3 for the next state (estimated)
     - in the remainder
   * - enqueue compare and hit inheritance
     - 0
     - 720
     - 16 compares of 19 + 4 bits (571, measured), hit and wait reductions, root select, bank decoder (estimated)
     - 1,255 with the line below, by ablation (1,383 less the 128 index flops it also removes)
   * - ACT sibling update and line release
     - 4
     - 260
     - two sets of 16 compares of 4 bits (88 each, measured), issue index encoder and update gating (estimated)
     - with the line above
   * - stage-1 candidates
     - 40
     - 570
     - two bank-ready selects (176 each, measured), 40 reset flops, per-entry terms (estimated)
     - in the remainder
   * - stage-2 eligibility
     - 0
     - 370
     - row and column bank masks (88 each, measured), group selects, aged scope and pick request (estimated)
     - in the remainder
   * - stage-2 pick and command registers
     - 33
     - 505
     - 5-bit late multiplexer and 29-bit multiplexer after the 16-bit pick register, 17 reset flops, row command multiplexer (605 before the cut, less 100 estimated)
     - in the remainder
   * - age matrix, one request vector
     - 120
     - 576
     - hbc_age_matrix with NUM_REQ = 1 (559 to 576, the higher carried)
     - 581, alone
   * - age cap
     - 32
     - 150
     - seen and aged bits per entry, three 16-input reductions (estimated)
     - 38, by ablation
   * - per-bank state
     - 128
     - 1,167
     - 16 counters of 6 bits with open bits and their loads (934, measured), tRCD pending bits (142, measured as the 195 check less 53), readiness (60 to 90, estimated)
     - 2,101 with the line below, hbc_pc_sched_timing alone
   * - shared timing and refresh timers
     - 103
     - 862
     - timing prototype (2,232, measured) less the per-bank share before the tRCD cut (1,220), less 150 for 6-bit ages
     - with the line above
   * - batching
     - 10
     - 120
     - present logic, watermark compares and write counter (estimated)
     - in the remainder
   * - refresh slice
     - 93
     - 595
     - hbc_refresh with the per-bank refresh counters gated (527, measured), scan-bank compare moved in (88, measured), spacing rule removed
     - 672 with the next two lines, hbc_refresh alone
   * - refresh pacing
     - 2
     - 20
     - 2-bit credit and the phase pulse from the tick unit (estimated)
     - with the refresh slice
   * - reset recovery
     - 1
     - 15
     - one flop and the gating of the issue and refresh requests (estimated)
     - with the refresh slice
   * - fan-out and glue in the queue and selection
     - 0
     - 632
     - queue and selection prototype (5,470, measured) less the sum of its lines
     - 3,474 remainder, with entry state, stages 1 and 2, pick, command registers and batching (estimated 2,587)
   * - total
     - 1,446
     - 7,804
     -
     - 8,937 (``make synth-pc``), 1,441 flops and 32 ICGs, worst setup slack +742.9 ps at WC

Open-row and batch parts
~~~~~~~~~~~~~~~~~~~~~~~~

A row hit is now defined by the open row of the bank, so the scheduler keeps that row per bank,
sets the hit bit of every queued entry of a row when its ACT issues, and guards each PRE by bank.
The row links go, because the ACT compare finds every entry of the row. The figures below were
budgeted before these parts were built, from the calibration figures of this section. They add
about 850 cells to the 8,937 measured, so the structure stays over the requirement, and the
levers listed after the table cannot close the gap.

.. list-table::
   :header-rows: 1

   * - part
     - flops
     - estimate (cells)
     - basis
   * - open-row store
     - 240
     - 270
     - 15 gated bits per bank without reset at 1.06 cells per bit, one ICG per bank, loaded by ACT
       from the row command
   * - rows-known flag
     - 1
     - 5
     - one reset flop, set by the first PREA, so the store is not read before the recovery PREA
   * - enqueue open-row check
     - 0
     - 250
     - 15-bit one-hot multiplexer of 16 (171 at 11.4 per bit), bank decoder (20), 15-bit compare
       (21), 19-bit compare against an ACT in the row command register (26), PRE and PREA mask (12)
   * - ACT row compare
     - 0
     - 370
     - 16 compares of 15 bits (336, scaled from the 19-bit figure), hit-set gating (34)
   * - row links removed
     - -80
     - -300
     - link bits and next state (80), link indices (68), link index compares (88), root select
       and encoder (64)
   * - per-bank PRE guard
     - 0
     - 270
     - per bank, any valid hit (only aged ones while an entry is aged) of that bank, 256 AND
       terms and 16 reductions (260), folded into the row-ready select of stage 1 (10)
   * - global precharge block removed
     - -1
     - -30
     - s1_pre_block_q and its reduction
   * - batching
     - 0
     - 15
     - write column-candidate reduction (20), less the early return to reads (5)
   * - total of the new parts
     - 160
     - 850
     -

The levers are budgeted as follows. Each is measured with ``make synth-pc`` once the parts above
are in.

* Bank matches against the row, column and scan banks as 4-bit compares of the binary bank
  rather than one-hot selects: 264 fewer (three times 176 less 88). The one-hot copies stay for
  the two stage-1 selects, where a binary select costs 448 against 176.
* The enqueue registered one cycle later, so that its compares and the payload load have a whole
  cycle: 52 cells of flops for the request, against the BUFx2 cells on the request, of which the
  netlist has most of its 659.
* The pick vector is driven from a duplicate register for the payload multiplexers, to cut the
  buffers on pick_q (estimated within 50 either way).

The budget was recomputed independently, from prototypes of each part mapped in the same flow, by
a reviewer who had no part in it. The recompute came to about 1,310 cells for the new parts. The
enqueue open-row check (about 455) and the ACT row compare (630 to 690, because the compare against
the row command collapses into the pick multiplexer) cost 1.5 to 1.8 times their calibration sums
in context. It found the PRE rule's enqueue window missing from the budget (about 20), agreed with
the binary bank compares (-234), and found the enqueue register and the duplicate pick register to
be timing levers that add cells (+40 and +32), because the buffering follows the fan-out, which
they do not change. It put the structure at about 10,100 cells with the levers, far from 6,000.

Measured with the new parts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every figure below is ``make synth-pc`` (large build, worst corner, 2,500 ps). The new parts and
the progress fix together cost 1,580 cells against the 850 budgeted. Beyond the budgeted parts
the build carries a second request vector in the age matrix for the oldest entry (211 cells on
the calibration above), the bank of the oldest entry, the PRE hold for a hit enqueued in the last
two cycles, and the tRFCpb release of the refresh timers. The remainder of the overshoot is fan-out
buffering, as before (857 BUFx2 cells against 659).

.. list-table::
   :header-rows: 1

   * - step
     - cells
     - change
     - flops
     - BUFx2
     - worst setup slack (ps)
   * - before the new parts (8,937 in the budget above)
     - 8,937
     -
     - 1,441
     - 659
     - +742.9
   * - open rows, ACT compare, per-bank PRE rule, oldest exemption, batch rule
     - 10,517
     - +1,580
     - 1,606
     - 857
     - +807.0
   * - bank matches by binary compare (lever 1)
     - 10,393
     - -124
     - 1,606
     - 722
     - +824.7
   * - enqueue registered one cycle before the queue (lever 2)
     - 9,958
     - -435
     - 1,641
     - 728
     - +774.0
   * - enqueue compares taken off the pick (tried, not kept)
     - 10,070
     - +112
     - 1,641
     - 765
     - +885.8
   * - group and bank decoded from the binary bank, one-hot copies dropped (tried, not kept)
     - 10,455
     - +497
     - 1,513
     - 773
     - +825.9
   * - with the round-robin refresh slice
     - 9,777
     - -181
     - 1,644
     - 710
     - +759.9
   * - oldest-request column drops, REFab only at the limit, spacings above 63 taken as 63
     - 10,211
     - +434
     - not read
     - not read
     - +816.3
   * - an aged PRE free of the bank-group ACT spacings while an entry is aged
     - 10,271
     - +60
     - 1,644
     - 730
     - +855.5
   * - tRCD ended at or past its age by the newest ACT of each bank
     - 10,074
     - -197
     - 1,648
     - 720
     - +774.5
   * - idle row close in the RTL, built with IDLE_CLOSE 0
     - 10,363
     - +289
     - 1,648
     - 780
     - +814.7
   * - idle row close built in (IDLE_CLOSE 1, both builds)
     - 10,583
     - +220
     - 1,649
     - 774
     - +847.9
   * - refresh timers as ages compared with the spacings in force
     - 10,631
     - +48
     - 1,650
     - 843
     - +693.6

With IDLE_CLOSE 0 every idle-close term is a constant and the flop count is that of the row
before, yet the scheduler maps 289 cells larger. We read those cells as mapping variation of the
kind noted above, so idle close costs between 220 and 509 cells.

The refresh timer row adds the flop of the late free test, and the three derived refresh values
become the register values. Its worst path starts at tRFCpb (``sched_timing`` bit 21, with the 20%
input delay), which now reaches the bank readiness through the age compares, and ends at a row
command register. Mapped alone the timing unit is 2,112 cells against 2,125 before, so the 48 more
cells of the whole scheduler come from the mapping, mostly as fan-out buffers.

The second lever also moves the enqueue a cycle later, so a request enters its queue one cycle
after its enqueue handshake. The enqueue register counts as queued for the refresh slice and is
charged to the router's credits, so the router and the credit count are unchanged.

Taking the enqueue compares off the pick (an ACT decided in the enqueue cycle sets the new entry's
hit from the command register a cycle later, and an issuing entry stays a wait target) removes
logic but mapped 112 cells larger, so it was not kept. Decoding the group and the bank within the
group from the binary bank of each entry, in place of the 8 stored one-hot bits, saves 128 gated
flops but mapped 497 cells larger than the row before it, because every per-entry select then
starts from a decoder, so the copies stay. The last row is the same scheduler with the
refresh slice's round-robin pointer, whose change is the refresh slice's own.

The tRCD row adds a mark flop and a bank compare to each history entry. The timing unit alone maps
64 cells larger than before (2,125 against 2,061), so the 197 fewer cells of the whole scheduler
come from the mapping and not from the change, and so does the lower slack, whose worst path
starts at ccd_l and ends at an entry's hit bit without passing the new logic. Two other forms of the
same rule, a loop in which the newer entries override the older and a compare of every pair of
history banks, mapped to 10,474 and 10,848 cells, so the marks were kept.

The built scheduler is 9,777 cells, 3,777 over the requirement and 840 over the 8,937 of the
structure before the new parts. Mapped alone with the same flow (``syn/synth_pc.sh <dir> <unit>``),
the timing unit is 2,061 cells (2,101 before) and the refresh slice 730 (672 before), which leaves
about 6,990 for the queue, the age matrix, selection, batching and their glue (about 6,160
before). That part alone is over the requirement, and it holds up the figure. The per-bank
counters are already as wide as the widest spacing they load (6 bits, and 10 for the refresh
timers), so that lever has nothing to take.

Entry fields
~~~~~~~~~~~~

Each entry holds the fields below (``hbc_sched_entry_t``, 46 bits in the large build). The whole
group is written only at enqueue, through one gated register per entry whose enable is
``enq_fire && alloc_onehot[i]``, so no flop in it needs an enable multiplexer. None of these flops
is reset. The index field is read only while its reset qualifier (wait) is set, so it is treated as
payload.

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
     - enqueue compare, command
   * - group_onehot, member_onehot
     - 4 + 4
     - bank selects in stage 1 and stage 2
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

The binary bank stays because a 4-bit compare is cheaper than a one-hot one. Every entry also has
six reset flops that are updated often and are not gated: valid, hit, wait, tail (youngest of its
line), seen and aged.

The refresh slice's 16 per-bank refresh counters (``paid_q``, 5 bits each) change only on a REFpb to
their bank, so each is a gated register as well, with the enable ``issue_refpb && (scan_q == b)``.
These flops stay reset.

The gated register is ``hbc_gated_reg`` in ``rtl/prim``. Its synthesis view (``HBC_ICG_CELL``, set
by ``syn/pc_sched/config.mk`` and ``syn/synth_unit.sh``) instantiates ICGx1_ASAP7_75t_R and clocks
plain flops from it. The platform lists ICG* as DONT_USE, so the mapper never picks the cell and the
wrapper instantiates it. Its default simulation and elaboration view is an enable flop on the
ungated clock, because a behavioural gate needs a latch, which the elaboration check forbids. A gate
built from a falling-edge register instead missed the first enable after reset and the asynchronous
reset of gated flops that see no reset edge. The scheduler testbench also builds the large scheduler
with the synthesis view and a latch-and-AND model of the cell (``dv/sched/icg_model.sv``), and every
unit test passes there too, so Verilator simulates the gated clock without a race against the
ungated flops. The layout must build the clock tree through the 32 gates and meet hold at the fast
corner.

Open rows and hits
~~~~~~~~~~~~~~~~~~

The scheduler keeps the row of every bank in a 15-bit register per bank (``bank_row_q``), loaded by
each ACT from the row command register through a clock gate and never reset. The rows are not
known until the recovery PREA, because the HBM keeps its banks across a block reset, so a flag
set by the first PREA gates every read of the store.

* At enqueue, the request is a hit when its bank is open at its row and no PRE or PREA to it is in
  the command register, when an ACT of its bank and row is in the command register, or when an
  ACT is decided in the same cycle for a queued entry of its bank and row.
* In the cycle an ACT is in the command register, every queued entry of its bank with its row sets
  its hit bit. One 15-bit compare per entry against the row command does this, beside the bank
  compare that PRE already uses. The entry that caused the ACT sets its hit at the decision.
* A PRE or PREA clears the hit bits of its banks from the command register.

Hit bits are therefore exact. An entry is a hit exactly when its bank is open at its row, give or
take the cycle of the command register. ``a_hit_row_open`` and ``a_open_row_hit`` in
``rtl/chk/hbc_pc_sched_chk.sv`` check both directions, and ``a_open_row_stored`` checks the store
against the rows rebuilt from the row commands.

Every miss can ask for a row command. Outside the age cap, stage 2 holds the PRE of a miss as well
as its ACT until its bank group may take an ACT (tRRD_S, tRRD_L and tFAW). While an entry is aged,
the PRE of an aged miss waits only for its own bank's timing, because aged requests go oldest first
and the ACT spacings do not apply to a PRE. Otherwise an aged PRE would wait out tRRD_L after an ACT
of its group while a younger aged request of another group went first. A miss asks for a PRE of an
open bank only when no valid hit of that bank is queued (``bank_kept``), with every valid hit
counted outside the age cap and only the aged hits (and those that age at this tick) while an entry
is aged. A hit enqueued in the cycle of a PRE decision or the cycle before was not seen by stage 1,
so stage 2 holds such a PRE back. While an entry is aged, the bank of the oldest queued entry is
exempt from the rule when that entry is a miss. Stage 2 prefers the oldest entry to every other
miss of its bank, so that PRE is its own, and the oldest request is never held behind younger aged
hits. The oldest entry comes from a second request vector of the age matrix. ``a_pre_spares_hits``
checks that a queue PRE leaves every queued hit of its bank alone outside the age cap, and every
older aged hit inside it.

Age cap
~~~~~~~

``hbc_sched_derive`` sends ``age_tick`` to every PC, one cycle in every H = max(age_cap / 2, 1). An
enqueue clears an entry's seen and aged bits. A tick sets aged on every entry whose seen bit is set,
and then sets seen. An entry is therefore aged between H + 2 and 2H + 1 cycles after its enqueue
cycle, so never later than age_cap + 1. The interface specification states this range.

* While any entry is aged (``s1_any_aged_q``), stage 2 considers only aged entries, and the one age
  vector picks the oldest eligible one. An aged hit is eligible in either mode.
* While any entry is aged, only aged hits keep their bank from a queue PRE.
* While the oldest entry is an aged miss, its bank is exempt from that rule and takes no column
  command, through its bank readiness. Stage 2 prefers column commands, so younger aged hits would
  otherwise keep reloading tRTP or tWR and take every cycle in which the PRE could go. The cycle
  after each column command has no column pick, so the oldest entry's row command wins it.
* While the oldest entry is an aged hit, stage 1 drops the column candidates of the other
  direction until it issues. A steady run of younger aged commands of one direction would never
  let the turnaround to the other open.
* Batching switches to writes on an aged write when no read is aged, and to reads on an aged read when
  no write is aged. With both, the mode holds.

The age matrix keeps the pick vector and the vector of valid entries, whose oldest one the
precharge rule exempts.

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
   * - bank_rcd_q
     - 1
     - 0
     - ACT sets it when tRCD is above 3, and it clears once the bank's newest ACT in the history is tRCD - 2 old or older

The open bits reset to ones, so the recovery PREA closes every bank. REFpb does not load the bank
counter, because tRFCpb is held by a refresh timer.

The tRCD bit clears at an age at or past tRCD - 2 rather than equal to it, because TIM_RCD may be
lowered while a bank is within tRCD, and the bank then leaves tRCD in the next cycle. Each entry of
the activate history is marked while no later ACT of its bank is in the history, and only a marked
entry clears its bank's bit. An older ACT therefore never clears the bit of a later one, which
act_pre alone does not ensure once TIM_RCD has been raised. act_window includes tRCD, so an ACT stays
in the history until its bit is clear. ``a_rcd_clears`` checks that a set bit always has its
clearing ACT in the history, below the clearing age of this cycle or the one before, and
``a_rcd_newest_marked`` and ``a_rcd_newest`` check the marks.

Shared timing
~~~~~~~~~~~~~

The activate history (four ages of 6 bits, banks of 4 and the marks), the column, write and read
ages and their checks work as before, with the derived spacings. Two shared refresh timers hold
tRFCpb and tRFCab, each a 10-bit age and a 4-bit bank, plus one bit that marks timer 0 as holding a
REFab. An age starts at two, like the other ages, counts up and saturates at 1,023. A timer is free
once its age is at least tRFCpb and tRREFD, or tRFCab while it holds a REFab.

* REFpb starts a free timer and loads its bank. The bank is not row-ready while the age is below
  tRFCpb, so it is held for tRFCpb only, even when tRREFD is longer.
* REFpb needs a free timer and every timer at least tRREFD old, which keeps tRREFD.
* REFab needs both timers free. It starts timer 0 and sets the REFab bit, which blocks both buses
  until the age reaches tRFCab.

The ages are compared with the spacings in force rather than loaded with them, so a timing write
moves the end of a running spacing to the new value. After a lowering the spacing ends once the age
reaches the new value, at once if it is already past, and after a raise it runs on to the new value.
No spacing is therefore shorter than the smaller of the two, as the interface specification requires
(Refused writes). The saturation at the largest tRFCpb and tRFCab keeps a timer that has stood idle
free whatever is written, and a raise can bring back only a timer whose command lies within the new
value.

The free test is also made one cycle late, in one flop. A REFpb takes timer 0 if timer 0 was free
in the cycle the REFpb was decided, and timer 1 otherwise. Testing timer 0 in the cycle of the
REFpb would let a raise that lands in between make both timers look busy and send the REFpb to
timer 1 while its bank is still inside tRFCpb. ``sched_retime_refpb_timer`` aims at this case.

Two timers cap the REFpbs in flight at two. Pacing keeps the slice below that at the test values
(tRFCpb of 64 against a pace of 48 cycles while hot). If registers are set so that pacing asks for
more, REFpb waits for a timer and the forced REFab keeps every bank inside its postponement limit.
``sched_rand_thermal_f`` in ``dv/sched`` (REF_TREFI of 600, run by ``make test``) is such a case.
It issues 12 REFabs in about 40,000 cycles in the large build and 69 in the small build, where the
previous design needed none.

Derived values
~~~~~~~~~~~~~~

These values are the same for every PC. ``hbc_sched_derive`` computes them once from the timing
registers, which are locked while any PHY is ready, and sends them registered
(``hbc_sched_timing_t``). Every spacing other than tRFCpb and tRFCab is clamped to 6 bits.

.. list-table::
   :header-rows: 1

   * - value
     - bits
     - definition
   * - act_pre
     - 6
     - max(tRAS, tRC - tRP, tRCD), with tRC - tRP taken as 0 below tRP
   * - wr_pre
     - 6
     - WL + 2 + tWR
   * - rp, rtp
     - 6 each
     - tRP, tRTP
   * - act_window
     - 6
     - max(tFAW, tRCD, tRRD_S, tRRD_L)
   * - rcd_pending, rcd_clear
     - 1 + 6
     - tRCD above 3, and tRCD - 2
   * - rrd_s, rrd_l, ccd_s, ccd_l, ccd_any
     - 6 each
     - the registers, and max(tCCD_S, tCCD_L)
   * - wtr_s, wtr_l, wtr_any
     - 6 each
     - WL + 2 + tWTR_S, WL + 2 + tWTR_L and the larger
   * - wtr_s_soon, wtr_l_soon, wtr_any_soon, rtw_soon
     - 6 each
     - the same and tRTW, less 2, at least 0
   * - rtw
     - 6
     - tRTW
   * - rrefd
     - 6
     - tRREFD
   * - rfcpb, rfcab
     - 10 each
     - tRFCpb, tRFCab

The module also sends ``age_tick`` and ``recovered``. It sits once in ``hbc_top``, outside this
budget, and its registers reset to all ones, so nothing can issue early in the first cycle after
reset. Each stack's tick unit also sends one ``pace`` bit per PC.

Refresh pacing
~~~~~~~~~~~~~~

The common tick still adds one owed refresh to every bank. What changes is when the slice may spend
it. Without pacing every bank owes one just after a tick, so banks with no queued request get
REFpb back to back at tRREFD, and about 60 cycles later 15 of 16 banks are refreshing in every PC.
``sched_refpb_pacing`` measured 16 banks inside tRFCpb at once on the previous RTL, against a bound
of 3. The previous ``refpb_spaced`` rule spaced only pull-ins, and only while requests were queued,
so it did not cover this case. It is removed with the REFpb age counter.

* The tick unit of each stack has one pace counter (12 bits) that fires every REF_TREFI / 16
  cycles, or REF_TREFI / 32 while hot, and a delay line of 3 cycles per PC that gives each PC its
  own phase. Offsets past the pace period simply wrap, because the pulse train is periodic.
* Each slice keeps a pace credit (2 bits, at most 2). A pulse adds one. Every unforced REFpb,
  pull-ins included, takes one, whether or not requests are queued. A bank that owes one refresh or
  fewer needs both credits. The slice's own PRE of an idle bank obeys the same rule, so it never
  closes a bank it cannot refresh. PREA and REFab on the forced path ignore pacing.

REF_TREFI / 16 rounds down, so a slice gets at least 16 credits per refresh interval (97 cycles apart
at the reset value, 48 hot). A bank that is postponed because it is busy catches up from the reserve
credit, and the forced REFab still bounds every bank.

Reset recovery
~~~~~~~~~~~~~~

A block reset does not reset the HBM, so a bank may still be open, inside tRAS or tWR, or inside
tRFCpb or tRFCab. The timing registers are back at their reset values, so the values in force before
the reset are unknown.

* ``hbc_sched_derive`` counts 1,024 cycles with the stack's PHY ready after reset and then raises
  the stack's ``recovered``. That covers the largest programmable tRFCab and tRFCpb (1,023) and
  every 8-bit spacing. Counting only ready cycles can only lengthen the wait.
* ``recovered`` also holds the stack's tick counter. Otherwise the ticks of the recovery time are
  owed before any refresh can issue, and at a short REF_TREFI with a low postponement limit a bank
  exceeds the limit during recovery (``top_mig_small_hot_at_postpone_limit`` at REF_TREFI 400 and a
  limit of 1 did).
* Each PC resets ``bank_open_q`` to all ones, ``bank_wait_q`` to zero and ``recover_q`` to one.
  While ``recover_q`` is set, the refresh slice blocks the queue (``ref_block``) and requests
  nothing.
* Once ``recovered`` is high, the slice requests PREA with the forced path's ready rule. The PREA
  closes every bank, loads tRP and clears ``recover_q``. The first ACT or refresh follows it.
* Enqueues are accepted during recovery. Refresh credits start at zero.

The unit testbench's HBM model keeps its bank state and timing history across a mid-test reset
(``HbmPcModel::reset_controller``). ``sched_reset_recovery`` resets the block with banks open and
within a few cycles of a REFpb, then queues requests to those banks. On the previous RTL it failed
with an ACT to an open bank, and ``sched_rand_reset_g`` with a REFpb to an open bank.

Calibration
~~~~~~~~~~~

Every figure was measured with the mapping steps of ``syn/synth_unit.sh`` (speed script, 2,500 ps,
one tie cell). The ``hbc_age_matrix`` rows are the module in ``rtl/prim``, and the previous
``hbc_pc_sched`` is the RTL of commit a6d9857. Every other row is a prototype that is not kept in
the repository, so its figure is an estimate from that prototype and cannot be rerun. The timing and
the queue and selection prototypes were written for their cell counts and were not simulated.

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
   * - previous hbc_pc_sched, timing and refresh as black boxes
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

This section gives the figures of the structure before the open-row parts. The current figures
are in Measured with the new parts above.

The estimate was 2,404 cells over the allocation and 1,804 over the requirement, and the built design
is 3,537 and 2,937 over. ``make synth-pc`` went from 11,641 cells to 8,937. The timing unit alone
maps to 2,101 (3,374 before), the refresh slice to 672 (723) and the age matrix to 581 (787). Most of
the overshoot against the estimate is in the queue and selection logic. The enqueue compares with
everything that depends on them measure 1,255 against 980 estimated, and the remainder (entry state,
stage 1 and 2, pick, command registers, batching and glue) 3,474 against 2,587. The netlist has 659
BUFx2 cells, most of them on the enqueue request and the late pick vector, which fan out to all 16
entries.

Per-bank wait counters in units of 4 cycles (the remaining cut, 142 cells measured on the prototype)
were not built. They would not change the verdict below and would cost up to 7 cycles on every
tRP, tRAS or tWR wait.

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

The per-bank and shared timing is the largest line. The hit bits carry the largest functional
risk, because a wrong hit sends a column command to a row that is not open. ``a_hit_row_open``,
``a_open_row_hit`` and ``a_open_row_stored`` check them and the open-row store in the scheduler and
top-level benches, and ``make formal`` checks them to depth 18 (``formal_sched_internal``).
