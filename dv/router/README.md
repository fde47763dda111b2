# Stack router testbench

The testbench drives one `hbc_stack_router` through the flat-port wrapper `hbc_router_tb.sv`, with
the bound checkers of the router and of its round-robin arbiters compiled in. The router takes its
reset through the reset synchronizer, as in the top level. The C++ side plays
every requester channel, the PC queues and the write pools of the stack. A PC queue returns a credit
in each cycle in which its drain rule says so and it holds an entry. A write keeps its pool entry
until a few cycles after its dequeue, and each lane offers its lowest free entry in a register that
reloads when it is taken or empty, as the data lane does.

Run it with `make run` (both builds) or `make run-small ARGS=--test=write_starve`. Setting
`ROUTER_TRACE=1` prints, for every cycle, the credit count of every PC of lane 0 and the channels
admitted. Both builds take about 70 s to build with two jobs, and the seven tests run in 4 s.

Expected values come from the Stack router section of `doc/architecture.rst`. The bench keeps its
own count of the credits of every PC, measures the longest run of cycles with a count at zero
(credit gap) and with no pool offer (pool gap), and checks every write head against the wait bound
of that section for the measured gaps. It also checks that every request is admitted exactly once,
that no request passes an older one of its channel to the same PC, and that no PC queue overflows.

## Tests

| test | stimulus | checked |
|---|---|---|
| write_starve | port 0's write channel holds one write to PC 0, whose queue a read stream keeps full, while every other write channel streams writes to PC 8. PC 8 drains one entry every 4 cycles and PC 0 one every 4 x (writers - 1) cycles, and every phase of PC 0's drain is run | the write to PC 0 is admitted within the bound, and every request drains afterwards |
| random_drain | random requests on every channel, 60% of them to three PCs, random drain gaps of up to 30 cycles per PC and a stall of 600 cycles with no drain at all | every request admitted once, in order per PC and channel, after the sources stop |
| random_bound | the traffic of write_starve with noise, the drains of lane 0 at the periods of write_starve from a random phase with a slip of one cycle now and then, random drains elsewhere | every write head within the bound for the measured gaps, and at least one head urgent |
| urgent_full_pool (large build only) | with no PC draining, port 1 takes lane 0's 16 pool lines with writes to PCs 8 and 24, port 0's write to PC 0 counts to urgent, port 0's reads fill PC 0 and the migration write channel writes to PC 1 of lane 1. When the PCs drain again, port 1 writes to the empty PC 16 and ports 2 and 3 to PCs 8 and 24, and PC 0 frees its first entry 12 cycles later in one run and 300 in the other | no lane 0 write admitted ahead of the urgent one unless it is urgent too, no channel taking the lane from it twice, the urgent write admitted by PC 0's second free entry, no channel admitted twice ahead of the write to PC 16 after it, lane 0's heads within the bound for the gaps after the stall, the write to PC 1 within the bound, and every request drained |

Before the urgent rule, write_starve found phase 0 in both builds, where PC 0 has its credit only in
cycles in which the lane arbiter prefers another writer. With the test's wait limit raised to
100,000 cycles, the write was not admitted in that time while the other channels were admitted
37,500 times (small build).
