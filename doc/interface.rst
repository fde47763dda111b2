Interface specification
=======================

Harborage-HBMC connects up to four AXI4 host ports to the decoded command interface of HBM3-class
pseudo-channels (PCs). This note gives everything that can be seen at the ports and registers, and
the outcome wherever two requests can meet on one address or resource. The transaction-level model
and the HBM command model of the testbench are written from it.

Everything runs on ``clk`` (400 MHz, 2.5 ns). A cycle number below names the rising edge at which a
signal is sampled.

Builds
------

.. list-table::
   :header-rows: 1

   * - build
     - host ports
     - stacks
     - PCs per stack
     - PC queue depth
     - device size
   * - large
     - 4
     - 2
     - 32
     - 16
     - 32 GB (128 device granules)
   * - small
     - 2
     - 1
     - 16
     - 8
     - 8 GB (32 device granules)

Every PC has 16 banks in 4 bank groups (NUM_BANKS and BG_W of the build package, bank group =
bank[3:2]), 32K rows and 16 lines of 64 bytes per row, so a PC holds 512 MB.

Clock and reset
---------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - width
     - meaning
   * - clk
     - in
     - 1
     - the one clock of the block, 400 MHz
   * - rst_n
     - in
     - 1
     - block reset, asynchronous and active low

``rst_n`` is asynchronous and active low. It is synchronized inside the block, so the block leaves
reset two cycles after ``rst_n`` rises. A reset in mid-operation returns every unit to its reset
state. Outstanding AXI transactions are dropped without a response, every table and register returns
to its reset value, and no migration hold is left. The testbench resets its host agents with the
block. DRAM contents after a reset are undefined, so the reference model forgets every line.

The HBM is not reset with the block, so a bank may still be open, inside a spacing such as tRAS or
tWR, or inside tRFCpb or tRFCab. Every PC therefore recovers as follows:

* After the block leaves reset it issues no command until its stack's ``hbm_phy_ready`` has been
  high at 1,024 edges. This covers the longest programmable tRFCpb and tRFCab (1,023) and every
  other spacing. The stack's tick counter is held at 0 until then.
* Its PREA is registered at the next edge at which ``hbm_phy_ready`` is high, and the PHY samples it
  at the edge after. With ``hbm_phy_ready`` high from the first edge out of reset, the PREA is
  registered at edge 1,025 and seen at edge 1,026. A PREA to a closed bank is legal.
* Its first ACT, REFpb or REFab follows at least tRP after that PREA. An ACT comes at least tRP + 1
  after it, because a queued request passes the two-stage selection first.

Requests are accepted during recovery and wait in the queue. An HBM command model that keeps its
bank state and timing history across the block reset must see no violation. The owed counts of
Refresh restart at 0, because the PC cannot know what the DRAM was owed. Reset with the DRAM kept
gives the procedure that keeps the DRAM's refresh allowance across the reset.

``hbm_phy_ready`` is synchronous to ``clk``. The command outputs are registered, and a command is
registered at edge n only if the stack's ``hbm_phy_ready`` is high at edge n, so the PHY samples it
at edge n + 1. When ``hbm_phy_ready`` is first low at edge f, the PHY can therefore still see the
command registered at edge f - 1, and it sees none from edge f + 1 until ``hbm_phy_ready`` has been
high at an edge again. Data of a WR already issued is still driven at WR + WL and WR + WL + 1, and
read data of an earlier RD is taken at RD + RL as usual, so the PHY must accept both while it is not
ready.

Reset with the DRAM kept
~~~~~~~~~~~~~~~~~~~~~~~~

The DRAM goes on needing refresh while the block is in reset and in its recovery. We call what a
bank owes the DRAM its real owed count. It takes one tick per tick period, counted on from the
last tick before the reset at the period and phase of the block's own ticks, and loses one for
every REFpb and REFab. A refresh that would take it below minus the pull-in limit earns nothing,
which is the rule of the JEDEC standard DDR4 SDRAM (JESD79-4, Refresh Command) for refreshes pulled
in too far. The HBM3 standard was not available to confirm it for HBM.

After the reset the real owed count of a bank is the block's owed count, plus the real count at the
reset, plus the ticks of the DRAM that the block's counter has not seen. Let Q be the number of
cycles from the first edge at which ``rst_n`` is sampled low to the edge at which the stack's
recovery PREA is registered. Q is the number of edges with ``rst_n`` low plus 1,026, and every edge
out of reset with ``hbm_phy_ready`` low before the PREA adds one. With T the hot tick period
(REF_TREFI / 2, rounded down), the DRAM has at most

    K = 2 + floor((Q - 2) / T)

ticks more than the block's counter at any time after the reset. The last tick before the reset
can lie up to T - 1 cycles before it, and the block's first tick fires period - 1 edges after the
edge at which the recovery PREA is registered. The formula for K places that tick one edge later,
which can only add to the difference, so K is an upper bound. The block keeps its own count at or
below the postponement limit L, so the real owed count stays within L when every bank's real count
is -K or less at the reset.

Pull-in gets every bank there, but slowly, because pull-ins take pace credits like every other
unforced REFpb. An idle PC makes at most one REFpb per pace pulse, while each tick adds 16
refreshes. With P the hot pace period (REF_TREFI / 32, rounded down), the highest count of an idle
PC falls by one in every

    S = 16 P T / (T - 16 P)

cycles at the hot rate, because round-robin order refreshes each bank that can be pulled in once in
every 16 pulses, and each bank takes one tick per T. Software that resets the block and keeps the
DRAM must therefore:

1. Stop host traffic, receive every response and keep CTRL bit 0 set. CTRL bit 1 must be clear and
   MIG_STATUS must show no migration, so that no bank is busy.
2. Write 0 to THERM_CTRL and wait until THERM_STATUS shows every stack hot. A threshold of 0 makes
   every code above 0 hot, and the block then refreshes at the hot rate whatever the DRAM's
   temperature.
3. Wait N = (L + K + 1) S cycles, rounded up. L + K steps take a bank from L to -K, and the last step covers the
   phase of the first tick and pulse and the writes still queued after their B.
4. Reset the block with Q at most (K - 1) T + 1, and then write THERM_CTRL and the locked registers
   back to their values before the reset. The locked registers are written while ``hbm_phy_ready``
   is low, which adds to Q.

The rule holds only where T - 16 P is at least 1 (REF_TREFI modulo 32 at least 2), P is at least 32,
tRFCpb is at most 2 P and K is at most the pull-in limit minus 2. A smaller P lets a pulse go unused
before the scan reaches its bank, a larger tRFCpb holds REFpbs on the two refresh timers, and a
larger K asks for more pull-in than the limit allows. At other settings no wait is long enough, and
the DRAM cannot be kept across a reset.

The figures below are computed from these formulas with the reset values of REF_TREFI (1560) and
REF_LIMITS (8 and 8) in Register map, tRFCpb (64) in DRAM timing and the 2.5 ns cycle of Clock and
reset. T is 780, P is 48, T - 16 P is 12 and S is 49,920 cycles. Q is above 1,026, so K is at
least 3, and K stays at 3 for Q up to 1,561, which allows ``rst_n`` low at up to 535 edges with
``hbm_phy_ready`` high throughout. N is then 12 S, or 599,040 cycles (1.5 ms). With the other
registers at their reset values the rule holds for every REF_TREFI of 1,026 or more except those
at 0 or 1 modulo 32. Below 1,026, P is under 32 or, at 1,024 and 1,025, T - 16 P is 0.

Host ports
----------

Each port is an AXI4 slave with 34-bit addresses, 512-bit data and an ID width of ``AXI_ID_W``
(parameter, default 8). Signals are arrays indexed by port (``s_axi_awvalid[p]``).

.. list-table::
   :header-rows: 1

   * - channel
     - signals
   * - AW
     - s_axi_awvalid, s_axi_awready, s_axi_awid, s_axi_awaddr[33:0], s_axi_awlen[7:0], s_axi_awsize[2:0], s_axi_awburst[1:0], s_axi_awlock, s_axi_awcache[3:0], s_axi_awprot[2:0]
   * - W
     - s_axi_wvalid, s_axi_wready, s_axi_wdata[511:0], s_axi_wstrb[63:0], s_axi_wlast
   * - B
     - s_axi_bvalid, s_axi_bready, s_axi_bid, s_axi_bresp[1:0]
   * - AR
     - s_axi_arvalid, s_axi_arready, s_axi_arid, s_axi_araddr[33:0], s_axi_arlen[7:0], s_axi_arsize[2:0], s_axi_arburst[1:0], s_axi_arlock, s_axi_arcache[3:0], s_axi_arprot[2:0]
   * - R
     - s_axi_rvalid, s_axi_rready, s_axi_rid, s_axi_rdata[511:0], s_axi_rresp[1:0], s_axi_rlast

AxCACHE and AxPROT are accepted and ignored. An exclusive access (AxLOCK = 1) is carried out as a
normal access and answered OKAY, which tells the master that exclusive access is not supported.

Bursts
~~~~~~

INCR, FIXED and WRAP bursts of every size from 1 to 64 bytes are supported. Beat addresses follow the
AXI4 rules. A narrow beat's bytes sit on the byte lanes of its address within the 64-byte line.
Every run of consecutive beats that falls in one line is served by one line access, which we call a
line segment. A burst touches at most 64 lines. A WRAP burst whose wrap container is larger than a
line and whose address is not line aligned has one segment more than lines, because its first line
is served twice (for its first beats, and for its last beats after the wrap), and another access to
that line can fall between them. Register map gives how such a line counts.

* A narrow read beat carries the whole 64-byte line on all 64 byte lanes.
* Write beats of one segment are merged, and the later beat wins on a byte that two beats write.
  Only bytes with their strobe set are written. FIXED write bursts therefore behave as their beats
  written in order.
* W beats may arrive before their AW. The port accepts at least four such beats.

The following bursts break the AXI4 rules and are answered SLVERR on every read beat (with zero data)
or on B (with the write data consumed and dropped). No line is read or written.

* A burst that crosses a 4 KB boundary.
* AxBURST = 3.
* A WRAP burst whose length is not 2, 4, 8 or 16, or whose address is not aligned to its size.
* AxSIZE larger than 64 bytes (never true of a 512-bit port, listed for completeness).

A burst that breaks these rules and also fails the isolation check is answered SLVERR as well. It is
logged as a protocol error (ERR_STATUS bit 2, kind 3) and does not count in CNT_ISO_ERR.

Address decode and isolation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host address space of each port is split into 64 granules of 256 MB (addr[33:28]). Each port has
an extent table with one entry per host granule, holding a valid bit and a device granule. A global
owner table gives the owning port of every device granule. A burst is legal only if its extent entry
is valid, the owner entry of its device granule is valid, and that owner is this port. The burst is
checked when it is decoded, at or after its address handshake, against the tables of that cycle.

* An illegal read burst returns DECERR with zero data on every beat.
* An illegal write burst has its W beats consumed and dropped and returns DECERR. Nothing is written.
* Each illegal burst sets ERR_STATUS bit 0, counts in CNT_ISO_ERR and is logged as the first error if
  none is held.

Extent entries of one port or of several ports may name the same device granule. Only the owner's
bursts pass, and two host granules of the owner that name one device granule reach the same lines.

A legal line has the device line address {device granule, addr[27:6]}. The line must also fall in an
enabled region (see Address mapping). A line outside every enabled region is not read or written.
Its read beats return DECERR with zero data, and a write burst with such a line returns DECERR while
its other lines are written. Each such line counts in CNT_REGION_ERR and sets ERR_STATUS bit 1.

Line check at the ingress exit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every line of a legal burst is checked again when it leaves the ingress. A line leaves the ingress in
the cycle it is placed in the port's request register towards the address map (one register for reads
and one for writes). A write line is placed there once its last W beat in that line has been taken, so
W beats that come late are checked late. The line is checked against the tables of that cycle, and it
passes only if all of the following hold:

* the extent entry of the burst's host granule is valid,
* that entry still names the device granule the burst was decoded with,
* the owner entry of that device granule is valid and names this port.

A line that fails is revoked. It is not read or written, and it never reaches the address map.

* Each beat of a revoked read line returns DECERR with zero data. The burst's other lines return
  their data with their own response.
* A write burst with a revoked line returns DECERR on B once all its lines are done. Its W beats are
  consumed, and its other lines are written or revoked by their own check.
* Each revoked line counts in CNT_ISO_ERR, sets ERR_STATUS bit 0 and is logged as the first error
  (kind 1, the burst's AxADDR) if none is held. It does not count in CNT_RD_LINES or CNT_WR_LINES.

Extent and owner writes are fenced (see Extent and owner writes), so the tables cannot change while
a line waits in a request register. Every line that reaches the address map is therefore legal in
the cycle it is handed over. Lines of a burst that left the ingress before a table write are read or
written normally, whatever the tables say later.

Responses and order
~~~~~~~~~~~~~~~~~~~

* B responses are returned in AW order, across all IDs. A write burst's B is sent once every line of
  the burst has been admitted to its PC queue or has been rejected.
* R bursts of one ID are returned in AR order. Beats of one burst are returned in order.
* Bursts of different IDs need not be returned in AR order, and they interleave only between
  line segments. Once the first beat of a segment has been sent, every R beat up to its last beat
  belongs to that segment. A burst answered SLVERR or DECERR at decode is one segment for this rule.
* A segment is ready once its data has arrived and every segment ahead of it on its ID has been
  sent. Ready segments are sent in a rotation over the read tracker's entries that starts after the
  segment sent last. The order is therefore not oldest first, and a segment whose data arrives late
  can follow younger segments of other IDs. At most 131 other segments and 32,516 R beats of other
  segments are sent between the cycle a segment becomes ready and its first beat. The bounds count
  one segment of each of the other 127 tracker entries, of up to 256 beats each, and the up to four
  beats already picked into the R output path, which can belong to four more segments.
* Each port keeps up to 128 line segments of read data outstanding in its read tracker, one entry
  per segment. A burst answered SLVERR or DECERR at decode takes one entry for all of its beats. R
  backpressure never stalls the memory side.
* AR is taken into a queue of three bursts (a two-entry AR FIFO and the decode register) whenever
  that queue has room, whatever the tracker holds. The burst at the head of the queue leaves it once
  the tracker has a free entry for every one of its segments and the burst ahead of it sends its
  last segment, and it takes those entries then. A burst answered with an error at decode also waits
  until the error of the previous such burst of the channel has been passed to the error log. An
  entry is released when its last R beat enters the port's R output queue of four beats.
* So with RREADY held low a port takes bursts in AR order until the next burst's segments no longer
  fit in the 128 entries, counting the entries of segments whose every beat has moved into the R
  output queue as free, and then three more bursts of any length. ARREADY is then low until R
  beats are taken.
* The R output queue takes the first four beats that the rotation picks among the ready segments,
  and neither the order in which data arrives nor the rotation can be seen at the ports. The
  count of the rule above is therefore exact only where every such choice frees the same number of
  entries, as when every segment is one beat or every segment is longer than four beats. Otherwise
  it lies between the counts for the fewest and for the most entries that four beats can free.
* AW is taken into a two-entry AW FIFO whenever it has room. The burst at its head moves to the
  decode register when that is free, and leaves it once the burst ahead of it has taken its last W
  beat and one of the port's 64 write records is free. A burst answered with an error at decode also
  waits until the error of the previous such burst of the channel has been passed to the error log.
  A record is freed when the burst's B is loaded into the B output register, so at most 64 write
  bursts wait between the decode register and that register. With BREADY held low and every W beat
  offered, a port therefore takes 68 write bursts (one B waiting, 64 records, the decode register
  and the AW FIFO), and AWREADY is then low until a B is taken.
* W beats are taken into a queue of four beats whenever it has room, also ahead of their AW. The
  queue is drained only by the burst that has left the decode register, one beat per cycle, and
  the last beat of each line segment only while the port's write request register is free and no
  fence holds the ingress exit. WREADY is therefore low while four beats wait. B backpressure stops
  W only once every record is taken, because the burst in the decode register then cannot leave it.

Register port
-------------

The register port is a 32-bit APB slave without PPROT and PSTRB. The table lists the interrupt
output with it.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - width
     - meaning
   * - apb_psel, apb_penable, apb_pwrite
     - in
     - 1 each
     - APB select, enable and write
   * - apb_paddr
     - in
     - 16
     - byte address of the register
   * - apb_pwdata
     - in
     - 32
     - write data, every write is a full word
   * - apb_prdata
     - out
     - 32
     - read data
   * - apb_pready, apb_pslverr
     - out
     - 1 each
     - APB ready and error
   * - irq
     - out
     - 1
     - interrupt, registered, high while INT_STATUS and INT_ENABLE share a set bit (Error log and interrupt)

PREADY is high in every access phase except those of an EXTENT or OWNER write and of a REGION_CFG
write that disables an enabled region, which can be extended as described in Extent and owner
writes. A write takes effect at the edge that ends its access phase. PRDATA is captured at the edge
that ends the setup phase, from the register's value in the setup cycle, and is held through the
access phase. A status that changes at edge n is therefore returned by a read whose setup phase ends
at edge n + 1 or later, and a read right after a write returns the written value. An access to an
unmapped address, a write to a read-only register and a refused write complete with PSLVERR, and a
refused write changes nothing. Unmapped reads return 0. An address with ``apb_paddr[1:0]`` not 0 is
unmapped.

PREADY is high while the block is in reset. With r the first edge at which ``rst_n`` is sampled high
after a reset, the register block changes first at edge r + 2. An access whose setup phase ends at
or before edge r + 1, or which is in its access phase when ``rst_n`` falls, completes with PSLVERR
and PRDATA 0 and changes nothing. This includes a fenced write that is holding PREADY low, which
completes at the first edge after ``rst_n`` falls without its new value.

Register map
~~~~~~~~~~~~

Offsets are bytes. Reset values are in parentheses. ``p`` is a port, ``s`` a stack, ``r`` a region,
``g`` a host granule, ``d`` a device granule and ``i`` a table entry. Registers of ports, stacks and
device granules that the build lacks are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 14 22 8 56

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ID
     - RO
     - 0x48424331
   * - 0x004
     - BUILD
     - RO
     - [3:0] ports, [7:4] stacks, [15:8] PCs per stack, [23:16] PC queue depth
   * - 0x010
     - CTRL
     - RW
     - [0] refresh enable (1), [1] rebalancer automatic mode (0)
   * - 0x100 to 0x140
     - TIM_RCD, TIM_RP, TIM_RAS, TIM_RC, TIM_RRD_S, TIM_RRD_L, TIM_FAW, TIM_CCD_S, TIM_CCD_L, TIM_WTR_S, TIM_WTR_L, TIM_RTW, TIM_WR, TIM_RTP, TIM_RFCPB, TIM_RFCAB, TIM_RREFD
     - RW, locked
     - one register per 4 bytes in this order, value in [7:0] ([9:0] for TIM_RFCPB and TIM_RFCAB), reset values in the DRAM timing table
   * - 0x180
     - REF_TREFI
     - RW, locked
     - [15:0] tick period in cycles (1560)
   * - 0x184
     - REF_LIMITS
     - RW, locked
     - [3:0] postponement limit (8), [11:8] pull-in limit (8)
   * - 0x188
     - SCHED_CTRL
     - RW, locked
     - [4:0] write high watermark (8 large, 4 small), [12:8] write low watermark (2 large, 1 small), [25:16] age cap in cycles (256), [31] idle row close (0), a build option (IDLE_CLOSE, built in both builds) that reads 0 and ignores writes in a build without it
   * - 0x200
     - THERM_CTRL
     - RW
     - [7:0] hot threshold (192), [15:8] hysteresis (16)
   * - 0x204
     - REBAL_CTRL
     - RW
     - [6:0] step in table entries (4), [14:8] floor share in entries (16)
   * - 0x208
     - REBAL_INTERVAL
     - RW
     - [23:0] idle cycles before each region visit (4096)
   * - 0x20C
     - MIG_RATE
     - RW
     - [9:0] rate in 1/256 line per cycle (25), [19:16] burst in lines (4)
   * - 0x210
     - THERM_STATUS
     - RO
     - [1:0] hot flag per stack (0), [15:8] stack 0 code (0), [23:16] stack 1 code (0). The code is the one last taken, as in Temperature
   * - 0x300
     - MIG_CTRL
     - WO
     - [0] write 1 to start a migration of MIG_REGION. Refused while a migration runs or in automatic mode, whatever bit 0 holds. A write of 0 that is not refused does nothing. Reads 0
   * - 0x304
     - MIG_STATUS
     - RO
     - [0] busy (0), [2:1] result of the last start check (0 accepted, 1 two staging entries share a slot, 2 a target slot is in use in the current table, 3 a target slot is not below MIG_REGION's budget on its stack) (0), [13:8] current bucket (0), as in Migration
   * - 0x308
     - MIG_PTR
     - RO
     - [22:0] in the large build and [20:0] in the small, lowest unfinished bucket offset of the current bucket (0), as in Migration
   * - 0x30C
     - MIG_REGION
     - RW
     - [2:0] region of the staging table (0). Refused while a migration runs or in automatic mode
   * - 0x400
     - ERR_STATUS
     - W1C
     - [0] isolation error, [1] line outside every region, [2] protocol error, [8] more than one error since the register was last zero (all 0)
   * - 0x404
     - ERR_INFO
     - RO
     - first error: [1:0] port, [4] write, [9:8] kind (1 isolation, 2 region, 3 protocol) (all 0)
   * - 0x408
     - ERR_ADDR_LO
     - RO
     - first error's AxADDR[31:0] (0)
   * - 0x40C
     - ERR_ADDR_HI
     - RO
     - first error's AxADDR[33:32] in [1:0] (0)
   * - 0x410
     - INT_ENABLE
     - RW
     - [3:0] (0)
   * - 0x414
     - INT_STATUS
     - W1C
     - [0] error, [1] migration done, [2] migration start refused, [3] rebalancer found no free slot (all 0)
   * - 0x500 + 8p
     - CNT_RD_LINES[p]
     - RO
     - read lines sent to the address map by port p
   * - 0x504 + 8p
     - CNT_WR_LINES[p]
     - RO
     - write lines sent to the address map by port p
   * - 0x520
     - CNT_ISO_ERR
     - RO
     - bursts failing the isolation check and lines revoked at the ingress exit, all ports
   * - 0x524
     - CNT_REGION_ERR
     - RO
     - lines outside every enabled region, all ports
   * - 0x528 + 8s
     - CNT_REFPB[s]
     - RO
     - REFpb commands issued on stack s
   * - 0x52C + 8s
     - CNT_REFAB[s]
     - RO
     - forced REFab commands issued on stack s
   * - 0x538
     - CNT_MIG_LINES
     - RO
     - lines migrated
   * - 0x1000 + 0x20r
     - REGION_BASE[r]
     - RW
     - [28:0] in the large build and [26:0] in the small, device line address of the region's first line (0)
   * - 0x1004 + 0x20r
     - REGION_CFG[r]
     - RW
     - [0] enable (0), [12:8] size as log2 of lines (10). A write that disables an enabled region is fenced (see Extent and owner writes)
   * - 0x1008 + 0x20r + 8s
     - REGION_STACK_BASE[r][s]
     - RW
     - [27:0] in the large build and [26:0] in the small, stack line address of the region's slot 0 on stack s (0)
   * - 0x100C + 0x20r + 8s
     - REGION_SHARE[r][s]
     - RW
     - [7:0] slot budget on stack s (0), [14:8] home share in entries (0)
   * - 0x2000 + 0x100p + 4g
     - EXTENT[p][g]
     - RW
     - [6:0] in the large build and [4:0] in the small, device granule, [31] valid (0)
   * - 0x3000 + 4d
     - OWNER[d]
     - RW
     - [1:0] in the large build and [0] in the small, owning port, [31] valid (0). A write whose bits [1:0] name a port the build lacks is refused
   * - 0x4000 + 0x100r + 4i
     - TABLE[r][i]
     - RW
     - [6:0] slot, [8] stack (0)
   * - 0x4800 + 4i
     - STAGING[i]
     - RW
     - [6:0] slot, [8] stack (0)

Bits outside the fields of this table read 0, and writes ignore them, so no write is refused for
what it holds there, with one exception. An OWNER write is refused when its bits [1:0] are not below
the build's port count, so in the small build a write that names port 2 or 3 is refused although bit
1 lies outside the field there. A field that is narrower in one build takes the low bits of the
write data at its position there. In the small build THERM_STATUS bit 1 and [23:16] read 0, and a
TABLE or STAGING write with bit 8 set is refused, because stack 1 does not exist. REGION_CFG of a
disabled region takes and reads back any size from 0 to 31, because the size range is checked only
by a write that enables the region.

Counters are 32 bits wide, reset to 0 and wrap. Every event is counted, and the events of several
ports or PCs in one cycle are added together. A REFpb or REFab registered at edge n is counted at
edge n + 3. An error counts in CNT_ISO_ERR or CNT_REGION_ERR two edges after it reaches the error
log. The C header ``sw/include/hbc_regs.h`` gives every offset, field and reset value.

CNT_RD_LINES and CNT_WR_LINES count a line two edges after the edge at which its port hands it to
the address map. Lines that the map then finds outside every region are counted, and revoked lines
are not. Every line of a write burst is thus counted by the first edge at which its BVALID is
high, and every read line by the first edge at which RVALID is high for its segment, so a counter
read whose setup phase ends at or after that edge includes the line. CNT_MIG_LINES counts a copy two
edges after the engine hands its copy write to the address map, which is before the swap (edge w),
so a read made after MIG_STATUS busy is seen clear returns the final count. The line counters and
the line errors count line segments. The first line of a WRAP burst that is served twice (Bursts)
counts twice in CNT_RD_LINES or CNT_WR_LINES, and twice in CNT_REGION_ERR or CNT_ISO_ERR where both
of its segments fail, because each segment is mapped and checked at the ingress exit on its own.

Refused writes
~~~~~~~~~~~~~~

* Locked registers (0x100 to 0x188) are refused while any ``hbm_phy_ready`` input is high, so DRAM
  timing never changes under traffic. The ``hbm_phy_ready`` inputs at the edge that ends the access
  phase decide, which is the edge at which an accepted write takes effect (edge n). The PC schedulers
  use a new TIM value for commands registered from edge n + 2, and a spacing that starts before that
  lasts at least the smaller of the old and new values. For the new value to hold for every command,
  ``hbm_phy_ready`` must therefore also be low at edge n + 1.
* REGION_BASE, REGION_STACK_BASE and REGION_SHARE of an enabled region are refused. A REGION_CFG write
  with enable clear to an enabled region disables it and leaves its size as it was, whatever the
  write's size field holds, and one with enable set is refused. REGION_CFG of MIG_REGION is refused
  while a migration runs. In automatic mode a migration runs from the cycle of the rebalancer's
  start, so a REGION_CFG write to MIG_REGION whose access phase ends in that cycle is refused. A write
  that enables a region is refused if the size is below 10 or above the device line address width,
  or if REGION_BASE is not aligned to the size.
* A write whose access phase is extended is checked in its last access cycle, the one with PREADY
  high.
* OWNER writes are refused if bits [1:0] name a port at or above the port count (port 2 or 3 in the
  small build), whether bit 31 is set or clear. The entry keeps its value, so a refused write that
  clears bit 31 leaves the granule with its owner. Such a write is fenced like an accepted one (see
  Extent and owner writes).
* TABLE writes are refused while the region is enabled, while it is MIG_REGION and a migration runs
  (its table is replaced at the swap), if the stack does not exist, or if the slot is not below the
  region's slot budget on that stack.
* STAGING writes are refused while a migration runs, in automatic mode, if the stack does not exist,
  or if the slot is not below MIG_REGION's budget on that stack. A later MIG_REGION write, or a
  REGION_SHARE write that lowers the budget of a disabled MIG_REGION, leaves the entries as they
  are, and the start check compares every entry that moves with the budget again (see Migration).
* A TABLE entry is checked against the budget only by its own write. A REGION_SHARE write that
  lowers the budget of its disabled region leaves the entry as it is, and a REGION_CFG write that
  enables the region does not check it. Software must keep every TABLE entry below its region's
  budget, because an entry past it places the bucket in slots that another region may use. This is
  listed in ``doc/known_issues.rst``.
* MIG_CTRL and MIG_REGION writes are refused while a migration runs or in automatic mode.

Extent and owner writes
~~~~~~~~~~~~~~~~~~~~~~~

An EXTENT or OWNER write is a fence between the lines checked against the old value and those checked
against the new one. We call a line in flight from the cycle it leaves an ingress until it is admitted
to its PC queue or completes in the address map as a line outside every region.

* From the first cycle of the write's access phase until the edge that ends it, no line leaves any
  port's ingress. The host channels keep their handshakes as far as the ingress queues allow.
* PREADY is low in every access cycle in which a line of any port is in flight. Lines that leave an
  ingress in the setup phase are in flight in the first access cycle, so they are waited for.
* The new value takes effect at the edge that ends the access phase, when PREADY is high. Every line
  that leaves an ingress after that edge is checked against it.

An OWNER write that is refused for its port (see Refused writes) is fenced in the same way. PREADY
is low in every access cycle in which a line is in flight, and the write then completes with
PSLVERR and leaves the entry as it was.

A REGION_CFG write with enable clear to a region that is enabled in the write's setup cycle is a
fence of the same kind, with the same hold and the same PREADY rule. The region stays enabled until
the edge that ends the access phase. Every line that left an ingress before the access phase is
therefore mapped with the region enabled and its configuration unchanged, and every line that leaves
after it finds the region disabled. The write is fenced even when it is then refused because the
region is MIG_REGION and a migration runs. A REGION_CFG write that enables a region or sets the size
of a disabled one, and every other region or TABLE write, completes in its first access cycle.

The fence waits only for lines already past an ingress exit. It never waits for a host: AW, W or AR
that has not arrived, and R or B backpressure, do not hold PREADY. A line in flight needs only room
in its PC queue, for a write line a free line in the write pool of its lane, and, if its line is
being copied by a migration, the end of that copy.

* A write made while no line is in flight completes in its first access cycle.
* A write made while every line in flight goes to a different PC with an empty queue, every write
  line among them finds a free line in the write pool of its lane, and no migration runs, completes
  by its 8th access cycle.

Under load there is no bound in cycles, and PREADY can be held well past the 8th access cycle. A
line in flight is admitted to its PC queue only when all of the following hold:

* the queue has a free entry, and an entry is freed only by a column command of that PC,
* for a write line, the write pool of its lane has a free line, which is freed when the data of a
  WR has been sent,
* it has won the round-robin admission of that PC, which takes one line per cycle from the ports'
  read and write channels and the migration engine,
* for a write line, it holds the write port of its lane. The write channels take the port in
  round-robin order, except that a write that has seen room in its PC queue in 32 cycles without
  being admitted is served ahead of every write that has not,
* every earlier line of its own channel has been admitted, because each channel's lines pass the
  address map and stack router in order.

So the fence waits out the column commands of every PC that a line in flight targets. A PC whose
queue is full issues none for the whole of a forced refresh, which includes tRFCab, and none while
its stack's ``hbm_phy_ready`` is low, so a fenced write can then hold PREADY until the PHY is ready
again. Software must not make a fenced write while it holds a PHY down with host lines queued to
its stack, and a bus timeout must allow for a forced refresh when queues are loaded.

When the write completes, every line checked against the old value is in its PC queue, where
same-line order is kept, or has completed as a line outside every region. A port that becomes the owner can therefore use the granule as soon as the
write completes, and none of its accesses can be overtaken by a line of the previous owner. Lines
of the previous owner that leave its ingress while another port owns the granule fail the owner
check and are revoked, so one OWNER write is enough to move a granule between ports.

When a disable completes, every line that the map took under the region has been placed and is in
its PC queue. A line reads the configuration only of the region it matched, and no line matches a
disabled region, so no line in flight reads the disabled region's REGION_BASE, size,
REGION_STACK_BASE or TABLE entries. The migration engine is not waited for. Its copies belong to
MIG_REGION, whose REGION_CFG is refused while a migration runs, and the engine has no copy in flight
once MIG_STATUS busy reads 0.

Error log and interrupt
~~~~~~~~~~~~~~~~~~~~~~~

The first error after ERR_STATUS was last zero is held in ERR_INFO and ERR_ADDR (the burst's AxADDR).
Later errors set their ERR_STATUS bit and bit 8. Clearing ERR_STATUS leaves ERR_INFO and ERR_ADDR as
they are until the next first error is taken.

Each port passes its errors to the log one per cycle. Its four sources (burst errors of the read and
write channels, revoked or region lines of each) take turns in round-robin order. After reset the
turn is at the read channel's burst errors, and once a source is taken the turn passes to the source
after it in this order. Errors of different ports that reach the log at the same edge are taken
together, and the lowest port is the first. ERR_STATUS, ERR_INFO, ERR_ADDR and INT_STATUS bit 0
change at that edge.

* A burst error (protocol or isolation) reaches the log two edges after its burst leaves the decode
  register, unless another source of the port is ahead of it.
* On an idle channel (empty AR or AW FIFO and decode register, nothing in its splitter and no
  burst error waiting) a burst
  with its address handshake at edge h leaves the decode register at edge h + 2, so its error
  reaches the log at edge h + 4. Both channels of every port have this same latency, so error
  bursts taken at the same edge on idle channels of different ports are logged together.
* A line error reaches the log at least four edges after the edge at which its line is revoked at
  the ingress exit, and at least four (write) or five (read) edges after the edge at which the
  address map takes a line that lies outside every region. For the first line of a burst with its
  address handshake at edge h, on an idle channel and map and with its W beats already taken, that
  is edge h + 7 for a revoked line and h + 8 (write) or h + 9 (read) for a line outside every
  region. A line error never reaches the log earlier than these edges.
* A line error has no upper bound in cycles from its handshake, because its line waits for the
  request register and the map, and its report waits for the port's other sources and for the line
  errors of its channel already waiting. A read channel passes at most one line error to the turns
  every two edges, lowest read tracker entry first, and a write channel one per edge, lowest write
  record first, which need not be the order in which they occurred.
* The responses bound it. No beat of a read segment is sent before the segment's error has been
  passed to the turns, so that error reaches the log by the edge after the first edge at which
  RVALID is high for the segment. A write burst's B waits in the same way, so each of its line
  errors reaches the log by the third edge after the first edge at which its BVALID is high.
* So where a line error and another error, or a W1C write of ERR_STATUS, fall inside the window
  that these rules leave, either can come first. ERR_INFO and ERR_ADDR may then hold either error,
  ERR_STATUS bit 8 is set once both have reached the log, and the clear may or may not take the
  line error's bit. CNT_ISO_ERR, CNT_REGION_ERR and INT_STATUS bit 0 follow the log edge of each
  error as given above.

INT_STATUS bit 0 is set by every error, bit 1 when a migration completes, bit 2 when a start is
refused, and bit 3 when the rebalancer leaves a region for lack of a free slot. ``irq`` is high while
any bit of INT_STATUS and INT_ENABLE is set in both. It is registered, so a change of either at edge
n changes ``irq`` at edge n + 1.

A W1C write and new events can meet at the edge that ends the write's access phase. The write's
clear is applied first and the new events are then added, so a set wins over a clear and no error or
interrupt is lost:

* An INT_STATUS bit whose event comes at that edge stays set, even if the write clears it.
* ERR_STATUS bits of the new errors are set. If ERR_STATUS is zero after the clear, the new error of
  the lowest port is taken as the first error, and bit 8 is set only if more than one error reaches
  the log at that edge. Otherwise the new errors also set bit 8, and ERR_INFO and ERR_ADDR keep the
  error they hold.

Address mapping
---------------

The device address space is covered by up to 8 regions. Region r has a size of 2^size lines
(10 <= size <= 29 in the large build, 27 in the small) and a base aligned to that size. A line is in
region r if the region is enabled and the line's upper bits equal the base. The lowest-indexed
matching region wins.

Within the region the line offset L splits into a bucket offset o = L >> 6 and a bucket
b = L[5:0] XOR fold(o), where fold XORs o in 6-bit pieces (bit i of o goes to bit i mod 6). Each
region has a 64-entry table whose entry b names a stack and one of its 128 slots. The line's stack
line address is

    REGION_STACK_BASE[r][stack] + slot x 2^(size-6) + o

taken modulo the stack size. From the stack line address A, with PC_W = 5 in the large build and 4 in
the small, col = A[3:0], row = A[PC_W+22:PC_W+8], PC = A[PC_W+3:4] XOR foldpc(row) and
bank = A[PC_W+7:PC_W+4] XOR foldbank(row). foldpc(row) sends bit i of the row to bit i mod PC_W.
foldbank(row) sends bit (i + 7) mod 15 of the row to bit i mod 4. Both steps are bijections, so no two
lines share a location. The global PC index at the ports is stack x PCS_PER_STACK + PC.

Software must write a region's tables, stack bases and shares while the region is disabled, then
enable it. The slot budget is the capacity reserved for the region on a stack, in slots of
2^(size-6) lines. Slots run from 0 to 127, so a budget above 128 acts as 128. Slots of different
regions must not overlap, and two entries of one region's table must not name the same slot on one
stack either. The block checks neither for TABLE writes. The lines of such slots share DRAM
locations, so the results are undefined. A migration's start check refuses a staging table whose
entries share a slot or whose moving entries lie past the budget (see Migration).

A REGION_CFG write that disables a region is fenced (see Extent and owner writes), so software can
write the disabled region's REGION_BASE, size, REGION_STACK_BASE, REGION_SHARE and TABLE entries as
soon as the disable completes, with no other write in between.

Migration
---------

A migration moves one region's buckets from the current table to the staging table while hosts keep
using the region. Software writes MIG_REGION, then the 64 STAGING entries, then MIG_CTRL. In
automatic mode the rebalancer does the same on its own. A bucket moves when its staging entry
differs from its current entry. The start is refused, with MIG_STATUS[2:1] set and INT_STATUS bit 2,
if two staging entries share a slot on one stack (code 1), if a bucket that moves targets a slot
that any entry of the current table uses (code 2), or if a bucket that moves targets a slot that is
not below MIG_REGION's budget on the target's stack (code 3). Where several of these hold, on one
entry or on different ones, MIG_STATUS[2:1] gives the lowest of their codes. A swap of two buckets
therefore takes two migrations through a free slot. The 64 entries of a region that lives wholly on
one stack fill 64 slots there, so its budget on that stack must be above 64 for any bucket to move.
In the small build, which has one stack, every migration moves buckets between slots of that stack
in this way.

MIG_STATUS busy reads 1 from the cycle after an accepted MIG_CTRL write, and STAGING, MIG_REGION and
MIG_CTRL writes are refused from then on. In automatic mode the migration runs, and MIG_STATUS busy
reads 1, from the cycle of the rebalancer's start, which is the cycle after its 64th staging write.
A REGION_CFG write to MIG_REGION whose access phase ends in that cycle is refused, like every later
one until the migration ends.

The start check reads the 64 entries one per cycle. With e the edge that ends the access phase of
the accepted MIG_CTRL write, the check ends at edge e + 67, and at edge s + 66 for the rebalancer's
start in cycle s. MIG_STATUS[2:1] holds the result of the previous check (0 after reset) up to that
edge and the new result from it. A refused start clears busy at the same edge, and INT_STATUS bit 2
is set at the edge after it (e + 68 or s + 67), so ``irq`` changes at e + 69 or s + 68 when bit 2 is
enabled. A STAGING, MIG_REGION or MIG_CTRL write after a refused software start is therefore refused
if its access phase ends at edge e + 67 or earlier, and taken if it ends later. An accepted start
keeps busy set. Where no bucket moves, because the staging table equals the current one or
MIG_REGION is disabled, the swap follows at edge e + 69 (s + 68), so busy clears at e + 71
(s + 70).

The check compares the staging table with the current table and the budgets of MIG_REGION only,
and it is made for a disabled region as well. It takes the budgets as they stand after edge e
(after edge s - 1 for the rebalancer's start). Entries that the staging table keeps from the
current table are not compared with the budget, so a current table with entries past a budget
lowered while the region was disabled can still be the base of a migration. No bucket of a disabled
region moves and no line is copied, and the swap still makes the staging table the region's current
table. The region's REGION_BASE, REGION_STACK_BASE and REGION_SHARE stay writable during such a
migration, and no copy reads them. A REGION_SHARE write in that time does not change the result of
the check, and the swap can then install entries past the new budget.

The refusals end with busy. A STAGING, MIG_REGION or MIG_CTRL write, and a TABLE or REGION_CFG write
to MIG_REGION, is refused for the migration if its access phase ends at or before the edge at which
busy clears. A write whose access phase ends at a later edge is subject only to its other rules
(see Refused writes).

The engine copies the moving buckets one at a time, lowest index first, and each bucket line by line
from offset 0 upwards, at a rate set by MIG_RATE. It holds host requests to the lines being copied.

MIG_STATUS[13:8] and MIG_PTR show the walk. After an accepted start MIG_PTR returns to 0 at edge
e + 67, and [13:8] takes the lowest moving bucket at edge e + 68. Within a bucket MIG_PTR is the
lowest offset whose copy has not finished. When a bucket is done MIG_PTR reads its line count,
2^(size - 6), for one cycle (0 for a region of the whole device, where the count wraps), and then
[13:8] names the next moving bucket and MIG_PTR returns to 0. After the last bucket both keep the
last bucket and its line count until the next accepted start. A start that moves no bucket sets
MIG_PTR to 0 and leaves [13:8] as it was. The start check and a refused start change neither field,
and both read 0 after reset.

When the last bucket is done, the staging table becomes the region's current table at one edge
(edge w), and the staging table keeps the same contents. MIG_STATUS busy clears at edge w + 2 and
INT_STATUS bit 1 is set at edge w + 3. A TABLE write to MIG_REGION cannot meet the swap, because it
is refused until busy clears. A TABLE read whose setup phase ends at edge w + 1 or later returns the
new entry, which covers every read made after busy is seen clear. The move is invisible to hosts. No write is lost or duplicated, and a read
returns what it would have returned without the migration. CNT_MIG_LINES counts lines copied.

The rate is kept as tokens of 1/256 line. A copy starts only in a cycle that begins with 256 tokens
or more, and takes 256. At every edge the cycle's MIG_RATE.rate is added, and the count is then
capped at 256 times MIG_RATE.burst (256 for a burst of 0). Over any c consecutive cycles the engine
therefore starts at most c x rate / 256 + max(burst, 1) lines. Tokens also gather while no
migration runs, up to the cap, and they are cleared only by a block reset.

MIG_RATE can be written at any time, and is not refused while a migration runs. A write that ends
its access phase at edge n is used from cycle n + 1, so a lower burst clips the count held to the
new cap at edge n + 1, and a start in cycle n + 1 still draws on the count held before. Where
MIG_RATE changes, the bound above reads as max(burst, 1) plus the rate / 256 of each of the c
cycles, with burst as it stood in the cycle before the first of them. A rate of 0 stops the copy
once the count falls below 256, which takes at most max(burst, 1) more starts, with burst as it
stood before the write. A started migration then stays busy, with its refusals, until a nonzero
rate is written.

In automatic mode the rebalancer visits the enabled regions in turn. While one stack is hot and
another is not, it moves up to REBAL_CTRL.step entries of the region from the hot stack to the
coolest stack, lowest-indexed entries first, each to the lowest slot of the target's budget that the
region does not use, and never takes the hot stack below the floor share. When no stack is hot it
moves entries back toward each region's home shares in the same way. A region whose target has no
free slot is left as it is and reported in INT_STATUS bit 3. The moved entries lie below the
target's budget, which cannot change while the region is enabled, so a rebalancer start is never
refused with code 3.

Rebalancer visits
~~~~~~~~~~~~~~~~~

The rebalancer counts the cycles in which it is idle, automatic mode is on and no migration runs.
The count holds while a migration runs, and it returns to 0 when automatic mode is cleared and when
a visit begins. A visit begins at the edge at which the count, that cycle included, reaches
REBAL_INTERVAL (edge n below). The count is compared with the REBAL_INTERVAL of the same cycle, so
REBAL_INTERVAL 0 acts as 1, and a lower value written during the count begins a visit at the next
counted cycle. If no region is enabled at edge n, no visit begins and the count starts again.

Regions are taken in index order, wrapping. The first visit after reset goes to the lowest enabled
region, and every later one to the next enabled region after the one visited last, which is the same
region when it is the only one enabled. Clearing automatic mode does not restart the order.

A visit uses the hot flags and codes sampled at edge n. It reads the region's 64 current entries one
per cycle from edge n + 1, chooses its move at edge n + 65 with REBAL_CTRL as sampled there, and
counts the target's free slots at edge n + 66. The move is chosen as follows:

* With no stack hot, the lowest stack above its home share gives entries to the lowest stack below
  its home share, up to the step, its excess and the other's shortfall. The floor share applies only
  while a stack is hot.
* With every stack hot, or with one stack (the small build), nothing is moved or reported, so the
  small build migrates only on software starts.
* Where the target has fewer free slots than entries to move, as many entries as fit are moved and
  nothing is reported.

A visit with nothing to move ends at edge n + 65 without a write or report. Otherwise a target with
no free slot ends the visit at edge n + 66, so the count takes the cycle after it, and INT_STATUS
bit 3 is set at edge n + 67. A visit that moves writes STAGING entries 0 to 63 in index order, one
per cycle from edge n + 68. The moved entries take the target's free slots in ascending order, and
the walk pauses one cycle for every slot in use that it passes over. The pauses come just before the
write of the moved entry that takes the next free slot. Each write sets MIG_REGION to the region.
An unmoved entry is written as it stands in the current table. The start follows in the cycle after
the 64th write (cycle s). Whether the start is made or dropped, the count begins again in cycle
s + 4 at the earliest. After a start that was made it begins in the first cycle after the edge at
which MIG_STATUS busy clears, which is cycle w + 3 for a migration that swaps at edge w and cycle
s + 67 for a start that the check refuses. Edge n of the next visit then follows at
w + 2 + REBAL_INTERVAL or s + 66 + REBAL_INTERVAL, with REBAL_INTERVAL 0 taken as 1.

A visit is dropped without a start if automatic mode is clear, a migration runs or its region is
disabled in any cycle from edge n + 1 to the cycle of the start. A CTRL write that clears automatic
mode, or a REGION_CFG write that disables the region, whose access phase ends in the cycle of the
64th staging write therefore drops the start. A CTRL write that clears automatic mode in the cycle
of the start leaves the migration running. The staging entries already written stay as written. A
register write changes the condition from the cycle after its access phase. A visit dropped in a
cycle c before the cycle of its 64th write ends at edge c. It makes the staging write due in cycle c,
if one is, and none after it, it makes no report if c is n + 66 or earlier, and the count takes
cycle c + 1. A visit dropped in the cycle of its 64th write or of its start drops
only the start, and the count then begins again in cycle s + 4.

Temperature
~~~~~~~~~~~

``hbm_temp[s]`` is an 8-bit code per stack, asynchronous to ``clk``. Each bit passes its own
two-flop synchronizer, so the bits of one change can be taken in different cycles, and a code in
transition can come out for a cycle as a mix of old and new bits (127 to 128 as 0 or 255). The block
therefore takes a synchronized code only when it equals the one of the cycle before. The source must
meet two rules:

- The bits of one change reach the pins within half a cycle (1.25 ns) of one another. Inside the
  block each pin reaches its first synchronizer flop within 0.5 ns, so the bits arrive there within
  1.75 ns of one another and the synchronizers take them at most one cycle apart.
- A change starts no sooner than three cycles after the previous change started.

Under these rules a mixed code is never taken and every code is taken. The taken code is shown in
THERM_STATUS, and the stack's hot flag is updated from it in the same cycle. The flag sets when the
code is above THERM_CTRL's threshold and clears when it is below the threshold minus the hysteresis
(taken as 0 if negative). A code first sampled at edge n, with every bit changing together, is seen
in the hot flag and THERM_STATUS from edge n + 4. Seen from edge X means that the flag and
THERM_STATUS change at edge X - 1, so a read whose setup phase ends at edge X or later returns the
new value. Where the bits of a change are sampled at edges n and n + 1, the new values are seen from
edge n + 4 or n + 5, and the old ones hold until then. The hot flag halves the stack's refresh tick
period.

A THERM_CTRL write takes effect at the edge that ends its access phase (edge w), and a THERM_CTRL
read from then on returns the new value. The hot flag is evaluated with the new threshold and
hysteresis at the next edge at which a code is taken. With a steady code that is edge w + 1, so the
result is seen in the flag and in THERM_STATUS from edge w + 2. If a change of the code is on its
way through the synchronizers at w, the new code is the first one evaluated with the new values, and
the result is seen together with that code, at the latest from edge w + 4. The flag holds its old
value until then.

HBM command interface
---------------------

Every PC has a row command bus, a column command bus and a data path. Signals are arrays indexed by
the global PC index. Commands are registered outputs.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - hbm_row_valid, hbm_row_cmd[2:0], hbm_row_bank[3:0], hbm_row_addr[14:0]
     - out
     - row command: 1 ACT (bank, row), 2 PRE (bank), 3 PREA, 4 REFpb (bank), 5 REFab. The row address is meaningful only with ACT
   * - hbm_col_valid, hbm_col_write, hbm_col_bank[3:0], hbm_col_addr[3:0]
     - out
     - column command: RD (write = 0) or WR (write = 1) of one 64-byte line at a column of the open row
   * - hbm_wdata_valid, hbm_wdata[255:0], hbm_wdata_strb[31:0]
     - out
     - write data, beat 0 at WR + WL and beat 1 at WR + WL + 1. Strobe bit i set writes byte i of the beat
   * - hbm_rdata_valid, hbm_rdata[255:0]
     - in
     - read data, beat 0 at RD + RL and beat 1 at RD + RL + 1
   * - hbm_phy_ready[s]
     - in
     - the stack's PHY is ready for commands
   * - hbm_temp[s][7:0]
     - in
     - temperature code of the stack

Beat 0 carries bytes 0 to 31 of the line and beat 1 bytes 32 to 63. ``hbm_wdata_valid`` is high in
exactly the two beat cycles of each WR.

DRAM timing
~~~~~~~~~~~

The test values are HBM3-class figures rounded up to whole cycles of our 2.5 ns clock. They follow the
magnitudes of the AC timing tables of the JEDEC standard High Bandwidth Memory DRAM (HBM3). The
standard itself was not available here, so the values were not checked against it line by line and
must be replaced by the device's figures in a product. RL and WL are parameters of the build
(READ_LATENCY, WRITE_LATENCY) and the rest are registers.

.. list-table::
   :header-rows: 1

   * - name
     - cycles
     - rule, per PC
   * - tRCD
     - 6
     - RD or WR to bank b at least tRCD after ACT to b
   * - tRP
     - 6
     - ACT or REFpb to b at least tRP after the PRE or PREA that closed b. REFab at least tRP after the last PRE or PREA
   * - tRAS
     - 14
     - PRE of b (or PREA while b is open) at least tRAS after ACT to b
   * - tRC
     - 20
     - ACT to b at least tRC after the previous ACT to b
   * - tRRD_S
     - 2
     - ACT at least tRRD_S after an ACT to another bank group
   * - tRRD_L
     - 3
     - ACT at least tRRD_L after an ACT to another bank of the same bank group
   * - tFAW
     - 8
     - an ACT at t needs the fourth ACT before it at or before t - tFAW
   * - tCCD_S
     - 2
     - RD or WR at least tCCD_S after a RD or WR to another bank group
   * - tCCD_L
     - 3
     - RD or WR at least tCCD_L after a RD or WR to the same bank group
   * - tWTR_S
     - 2
     - RD at least WL + 2 + tWTR_S after a WR to another bank group
   * - tWTR_L
     - 4
     - RD at least WL + 2 + tWTR_L after a WR to the same bank group
   * - tRTW
     - 6
     - WR at least tRTW after a RD
   * - tWR
     - 7
     - PRE of b (or PREA while b is open) at least WL + 2 + tWR after a WR to b
   * - tRTP
     - 3
     - PRE of b (or PREA while b is open) at least tRTP after a RD to b
   * - tRFCpb
     - 64
     - ACT or REFpb to b at least tRFCpb after REFpb to b. REFab at least tRFCpb after any REFpb
   * - tRFCab
     - 140
     - no command on either bus within tRFCab after REFab
   * - tRREFD
     - 4
     - REFpb at least tRREFD after any REFpb
   * - RL
     - 12
     - read latency at this interface
   * - WL
     - 4
     - write latency at this interface
   * - tREFI
     - 1560
     - refresh tick period (3.9 us), 780 while the stack is hot

The registers hold 8 bits (10 for TIM_RFCPB and TIM_RFCAB), but the schedulers use at most 63 cycles
of every spacing other than tRFCpb and tRFCab. WL + 2 + tWR and WL + 2 + tWTR_S or tWTR_L must
also fit, so tWR, tWTR_S and tWTR_L are at most 57. A larger value is used as 63, which is shorter
than programmed, so software must not write one. tRC - tRP is used when it exceeds tRAS, and tRCD
when it exceeds both, so a bank is never precharged within tRCD of its ACT.

Bank states are checked as well. ACT goes only to a closed bank and PRE only to an open one. PREA is
legal with any banks open. RD and WR go only to an open bank and address its open row. REFpb goes
only to a closed bank and REFab only when every bank is closed. Each bus carries at most one command
per cycle. A PC never sends a row command and a column command to one bank in the same cycle, nor a
column command in the cycle of a PREA or REFab, so their order within the cycle does not matter.

Refresh
~~~~~~~

Each stack has a tick counter. It is held at 0 while CTRL bit 0 is clear, while the stack's
``hbm_phy_ready`` is low, and during the stack's reset recovery (see Clock and reset). Otherwise it counts one per cycle, and in a cycle in which it is at or past
period - 1 a tick fires and the counter returns to 0. The period is REF_TREFI, or REF_TREFI / 2
(rounded down) while the stack is hot, and the hot flag of the same cycle decides.

The counter is past period - 1 only in the cycle the period halves. A stack that turns hot a hot
period or more after its last tick therefore ticks in its first hot cycle, and once every hot period
after that. With REF_TREFI at 1560, a stack that turns hot 1404 cycles after its last tick (0.9 of the
cold period) ticks in that cycle and again 780 cycles later. A stack that cools keeps its count, so
its next tick comes a cold period after the last one. Ticks are never less than a hot period apart.

Every bank has an owed count, 0 at reset. A tick adds one to every bank of every PC of its stack,
from the next cycle on. REFpb to a bank subtracts one from it, and REFab subtracts one from every bank
of the PC. The HBM command model checks, for every bank at every cycle, that the owed count never
exceeds the postponement limit and that its negative never exceeds the pull-in limit. The cycle of
every tick follows from the rules above and from the timing of CTRL, ``hbm_phy_ready``, the reset
recovery and the hot flag given in this specification, so the model computes the same ticks as the
block and applies both bounds exactly, with no tolerance.

The block refreshes idle banks (no queued request) with REFpb in round-robin order. Each PC keeps a
refresh pointer, bank 0 after reset. An unforced REFpb goes to the first bank at or after the
pointer, in ascending order modulo 16, that is idle and may take one, and the pointer then moves to
the bank after it. The PRE that closes an idle bank for its REFpb leaves the pointer on that bank,
so its REFpb comes next. A bank may take one when its owed count and the pace rules below allow it and its
timing allows the REFpb, or the PRE that closes it first. A busy bank is postponed. It keeps its
owed count and is taken when the pointer next reaches it idle, so no bank is refreshed twice while
another idle bank that may take a refresh is passed over. The PC examines the banks one per cycle
from the pointer, so a bank that turned idle or became able to take a refresh within the last 16
cycles may be passed over on that lap. A bank is pulled in only while its owed count is above one
more than minus the pull-in limit. When any bank's owed count reaches the postponement limit, the PC
stops issuing new ACT, RD and WR, precharges every bank and issues one REFab, and it never issues a
second REFab before another tick. A REFpb that reaches a bank at the limit in the cycle the PC first
sees it there pays that refresh instead, and the forced refresh is not started, so every REFab comes
while some bank of its PC owes the postponement limit. CNT_REFPB and CNT_REFAB count these commands.

Unforced REFpbs, pull-ins included, are paced so that the banks that owe a refresh after a tick are
not all refreshed together:

* Each stack has a pace counter that is held at 0 like the tick counter. It counts one per cycle,
  and in the cycle it reaches P - 1 (or exceeds it) a pace pulse fires and the counter returns
  to 0. P is REF_TREFI / 16, or REF_TREFI / 32 while the stack is hot, rounded down. REF_TREFI
  must be at least 32.
* PC p of a stack (p counted within the stack) receives that pulse 3p cycles later.
* A PC holds up to two pace credits and has none after reset. A pulse adds one, every REFpb
  outside a forced refresh takes one, and a pulse and such a REFpb in the same cycle leave the count
  as it was. A bank that owes one refresh or fewer is refreshed only while the PC holds two at the
  start of the cycle in which the REFpb is registered (a pulse in that cycle does not count), which
  keeps one in reserve for a bank that was postponed. The PRE that closes an idle bank for its
  REFpb obeys the same rule, with the count held at the start of the cycle in which the PRE is
  registered.
* A PC has two refresh timers, so at most two of its banks are inside tRFCpb at once. With the
  credits, no more than 2 + ceil(tRFCpb / P) are, whichever bound is lower.

Pull-ins are paced with the rest. An idle PC therefore pulls its banks in only as fast as its pace
pulses outrun the ticks, by T / P - 16 refreshes per tick period T, which is 0.25 at the hot rate and
0.08 at the normal rate with the reset values. Reset with the DRAM kept depends on this rate.

The postponement limit holds only if the REFab of a forced refresh is on the command bus by the
cycle of the next tick, and the block does not check this. The PC checks one bank per cycle against
the limit, and the REFab waits for the commands already issued, so it is registered at most F - 1
edges after the edge that ends the cycle of its tick and reaches the PHY at most F edges after
that edge, with

    F = NUM_BANKS + 1 + max(tRFCpb, tRREFD, tRC, tRP + max(tRAS, tRCD, WL + 2 + tWR, tRTP))

where NUM_BANKS + 1 is 17 in both builds and a tRP below 2 counts as 2. Forced REFabs that follow
one another also need tRFCab between them.

A bank with a queued request is refreshed only by a forced REFab, so once such a bank has reached
the postponement limit and stays busy, a forced refresh follows every tick. The PC's first ACT after
the REFab reaches the PHY tRFCab + 1 cycles after it, or tRFCab + 2 when a REFpb of an idle bank
takes the row bus first, and its column command comes max(tRCD, 3) + 1 cycles after the ACT. That
column command must be registered no later than the edge at which the next forced refresh stops the
queue, which can be the first edge after the next tick. Software must therefore keep
F + tRFCab + max(tRCD, 3) + 1 at or below REF_TREFI / 2 (rounded down). At the reset values the sum
is 228 cycles (F is 81, set by tRFCpb, and tRFCab is 140), against a hot period of 780. Values that
only just meet it leave one ACT and one column command per hot period to a PC whose banks stay busy,
while its lane grants that column command without delay.

An idle PRE (Scheduling parameters) is not a refresh command. It leaves the refresh pointer where
it is and changes none of the rules above, and a bank that it closed takes its REFpb later with no
PRE of its own.

PREA and REFab of a forced refresh ignore the pace. Where the tick period is below 8 x tRFCpb, two
timers cannot serve 16 REFpbs per tick, and the forced REFab keeps every bank inside its
postponement limit.

Scheduling parameters
~~~~~~~~~~~~~~~~~~~~~

The PC scheduler stays in read mode until the queued write count reaches the high watermark, a write
passes the age cap, no read is eligible, or the lane's write pool holds 12 or more of its 16 lines.
It enters write mode only when some write can issue, and returns to reads at the low watermark,
when a read passes the age cap, or after 15 consecutive cycles of write mode in which no write could
issue. A write can issue when it is a row hit, no older request to its line is queued, and its bank
can take a column command (open, tRCD met, not commanded in the cycle before and no REFab under
way). Bus turnaround and lane grants are not part of this. A read is eligible when no older request
to its line is queued and it can take its next command, a column command for a hit as above, or the
PRE or ACT of a miss with its bank's timing met, the bank not refreshing, not commanded in the
cycle before and not held by the precharge rule below.

A queued request is a row hit while its bank is open at its row, whatever the order of its arrival
and of the ACT that opened the row. Each PC keeps the open row of every bank for this. Row hits go
before misses. Outside the age cap, a PRE from the queue closes a bank only when no queued request
targets its open row, so such a PRE is never followed by an ACT of the row it closed while a request
to that row waited. A request counts from its handshake at the PC queue, so only a PRE that is
already decided in the cycle of that handshake, and seen on the row command bus in the next cycle,
can still close its row. While any entry is aged, a PRE never closes a row that another aged
request targets, except the PRE of the oldest queued request, which no younger request holds back.
Refresh closes idle banks only, and a forced refresh closes every bank.

An entry passes the age cap (is aged) between H + 2 and 2H + 1 cycles after the cycle in which it
was enqueued, with H = max(age cap / 2, 1) rounded down. While the oldest queued request is an aged
row miss, no other request of its bank takes a column command. While it is an aged row hit, no
request of the other direction takes a column command. While any entry of a queue is aged, the
queue issues only aged entries, row hits or not, oldest first among those whose next command the
rules above allow, and in either direction. The switch to writes on an aged write applies only
while no read is aged, and the switch to reads on an aged read only while no write is aged. With
both aged the mode holds.

Outside the age cap (no entry of the queue aged) the PC issues at most one command from its queue
per cycle. It is a column command of the mode's direction when a row hit may take one, and
otherwise the PRE or ACT of a miss of either direction. Among the requests that may take that
command in the cycle, the one enqueued first is chosen. Whether a request may is decided partly from
the queue state of the cycle before, so a request whose row has just opened or whose bank has just
become ready can be passed over for a cycle. Beyond same-line order, the preference for column
commands and the precharge rule, the order is free, including that of an older miss and a younger
hit of another bank.

Idle row close is set by SCHED_CTRL bit 31. With the bit clear (the reset value), a PC leaves a
row open until a request of its own or a refresh needs the bank closed. With the bit set, the PC also precharges a bank that it has no
use for, so that the next request to that bank does not wait for a PRE of its own. A bank is idle
for this when no request to it is queued in the PC and none is in its handshake at the PC queue.
The PC examines one bank per cycle and issues a PRE to it when it is open and idle, its timing
allows a PRE, and no other row command takes the row bus in that cycle. Refresh commands and the
queue's own PRE and ACT go first. An idle PRE is decided again in every cycle and is dropped when
it loses the row bus or its bank stops being idle, so it never waits. No idle PRE is issued during
a forced refresh or the reset recovery of the PC, or while the stack's ``hbm_phy_ready`` is low.
The bit acts whatever the value of CTRL bit 0, so a run with refresh off keeps the page policy of
the run with refresh on. The row bus and refresh go first, so the wait from the moment a bank turns
idle to its PRE has no bound in general. With CTRL bit 0 clear, ``hbm_phy_ready`` high and no
request queued in the PC, an open bank is precharged no later than 20 cycles after the later of two
cycles: the first from which no request is queued, and the first in which its timing would allow a
PRE on the row command bus (the PRE wait after an ACT being the largest of tRAS, tRC - tRP and
tRCD, as DRAM timing gives it). Where the refresh also closes an idle bank for its REFpb, the PRE on
the bus is the refresh's own, which leaves the pointer on that bank.

An idle PRE is never decided in the cycle of the handshake of a request to its bank, or while such
a request is queued, so it never closes a row that a queued request targets. A request whose
handshake comes in the cycle after the decision meets the PRE on the row command bus in that cycle
and takes an ACT. A request whose handshake comes in the cycle of the decision or earlier stops
the PRE and finds its row as the queue left it. SCHED_CTRL is a locked register, so the bit
changes only while every ``hbm_phy_ready`` is low, and the PCs use it from edge n + 2 like a new TIM value.

The age cap is internal. The cycle in which a request enters its PC queue is not seen at the ports,
and we give no bound in cycles on the wait of a queued request, because an aged request still waits
for older aged requests, its bank's timing, forced refreshes and ``hbm_phy_ready``. At the ports the
age cap shows only in the command order, so a verifier must accept every order that the DRAM timing
rules and Where requests meet allow.

Where requests meet
-------------------

Same host, same line
  A line here is a device line. Two host addresses of one port whose extent entries name the same
  device granule reach the same device lines, so they meet as one line. Writes take effect in AW
  order. A read whose AR handshake is at or after the edge of a write's B handshake sees that
  write, also when the two handshakes share an edge. A read and a write that are in flight together
  may see either order. The read returns the line as it stood after some prefix of that line's
  writes in AW order, containing at least every write whose B handshake was at or before the edge
  of the read's AR handshake and at most the writes whose AW handshake was at an edge before the
  read's beat. The same holds per line segment within a burst.

Different hosts
  A granule has one owner at a time. When a granule changes owner, every line of the previous owner
  that reached the address map is in its PC queue before the owner write completes. Each line is
  checked in the cycle it leaves its ingress, so a line of the previous owner is revoked while the
  granule belongs to another port, and passes if the granule is its port's again by then, landing
  after the writes made meanwhile.

Host access against a line being migrated
  Invisible. A read returns the same data as without the migration, and a write is kept exactly once.
  The host access may be held for some cycles while its line is copied.

Host access in flight at a migration start or a table swap
  Invisible as well, with no window around either event. Whatever the cycle of a line's address
  handshake relative to the accepted MIG_CTRL write or to the swap, and however long the line waits
  inside the block, a write lands where every later read of that line looks, and the rules of Same
  host, same line hold across both events. This also holds when the next migration gives a slot
  that the swap freed to another bucket. Neither event holds or delays a host access.

Two requesters on one PC queue, lane or reorder slot
  Order between different requesters, and between a port's read and write channels, is free. Inside
  a PC queue, same-line order is kept (read after write, write after read, write after write) and
  everything else is free. A lane's data slots and a port's reorder slots are reserved per request, so
  they never change data or responses, only timing.

Table and register writes during traffic
  A burst whose address handshake is at or after the edge that ends the access phase of an extent,
  owner or region-enable write is decoded with the new value, also when the two share an edge, and
  a burst whose handshake is at an earlier edge may be decoded with either value. For a
  region-enable write the choice is made for each line of such a burst on its own, so its lines that
  reach the address map up to the cycle of the write can see either value. After an
  extent or owner write, the lines of such a burst are checked one by one at the ingress exit against
  the tables of that cycle, and the write itself waits for every line already past an exit (see
  Extent and owner writes). A REGION_CFG write that disables a region waits in the same way, so a
  line that left an ingress before it is placed with the region enabled. Tables and region geometry
  of an enabled region cannot be written, and locked registers cannot be written while a PHY is
  ready, so neither can change under traffic.

Reset in mid-operation
  See Clock and reset. The testbench checks that every response after reset matches the model with
  memory forgotten, that the HBM models see only legal commands across it, and that no hold or
  migration survives it.
