# Migration protocol models

We model the live migration protocol in Murphi at the smallest size at which requests collide: two moving buckets, two offsets per bucket and a window of two lines. Both models are checked with rumur by `model/run.sh` (or `make model`), which needs the Debian package `rumur` and exits non-zero on any error.

## Messages model

`hbc_mig_messages.m` follows one host, the map choice, the routers, the PC queues and the engine as messages. Stage 4 makes the choice atomically against the migration state. Each location of a line has its own PC queue, so the model keeps same-line order and nothing else. A copy datum or admission notice that reaches a slot in the wrong state is an error.

It checks the following:

- no host request is admitted at the old location after that line's copy read,
- a copied line has exactly one home (no host request to its old location in flight),
- a read returns a write no older than the latest one whose B came before it and no newer than the latest one issued,
- no write is lost once everything is quiet,
- the engine holds nothing while idle,
- everything drains from every reachable state.

The host is limited to two requests in flight, two writes and one read per run, with at most one reset. With three writes and two reads the run does not finish in five minutes. The start check and the rate cap are left out, because the staging table is legal by construction and tokens only delay a start.

## Pipeline model

`hbc_mig_pipeline.m` fires one rule per clock cycle. The host write pipeline has stage 3 (table read), stage 4 (hold and choice against the registered migration state, epoch stamped on exit), the output register and the router input. The migration pipeline has the engine request register, the same stages and the two router channels. Router admission, copy data return and rate tokens are free inputs every cycle.

Stage 4 reads both table entries again every cycle it holds a request. Without that, a write stalled in stage 4 across the swap and its two-cycle tail leaves with the old current entry. At most three host writes are in flight, which is the smallest number that can stall stage 4 behind a full output register and router input. Host reads are left out because stage 4 treats them exactly like writes.

It checks that no write lands at the old location after its line's copy read, that a request never chooses the old location once its line has started or the new one before its copy write is admitted, that the epoch never flips while a request of the other epoch is in flight, and that the migration can always finish.

## Results

| model | states | time (2 threads) |
|---|---|---|
| messages | 3,056,060 | 141 s |
| pipeline | 58,236 | 241 s |

The pipeline model spends most of its time in the liveness pass, which runs on one thread.
