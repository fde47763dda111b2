#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "mig_helpers.h"

namespace {

const uint64_t kNone = ~uint64_t(0);
const uint64_t kBurstCycles = 12;

// Small build: like make_room, but no dummy is left on the reserved slot, so a later migration can
// move a bucket into it.
void make_room_except(TopBench& tb, MigSetup& setup, int moving, int reserved) {
  if (setup.dummy.empty()) return;
  TlmConfig& cfg = tb.tlm.regs.cfg;
  const std::vector<int> dummies(setup.dummy.begin(), setup.dummy.end());
  const int slots = std::min(cfg.region_stack[0][0].budget, kSlotsPerStack);
  std::vector<bool> taken(kSlotsPerStack, false);
  for (int i = 0; i < kTableEntries; i++) {
    if (!setup.dummy.count(i)) taken[size_t(cfg.table[0][i].slot)] = true;
  }
  taken[size_t(reserved)] = true;
  std::vector<int> desired(dummies.size(), -1);
  desired[0] = cfg.table[0][moving].slot;
  for (size_t j = 1; j < dummies.size(); j++) {
    const int own = cfg.table[0][dummies[j]].slot;
    if (!taken[size_t(own)]) {
      desired[j] = own;
    } else {
      for (int slot = 0; slot < slots && desired[j] < 0; slot++) {
        if (!taken[size_t(slot)]) desired[j] = slot;
      }
    }
    if (desired[j] < 0) {
      tb.fail("no slot left for dummy bucket " + std::to_string(dummies[j]));
      return;
    }
    taken[size_t(desired[j])] = true;
  }
  tb.apb_write(region_cfg_addr(0), uint32_t(setup.size_log2) << 8);
  for (size_t j = 0; j < dummies.size(); j++) {
    tb.apb_write(table_addr(0, dummies[j]), uint32_t(desired[j]));
    tb.apb_write(staging_addr(dummies[j]), uint32_t(desired[j]));
  }
  tb.apb_write(region_cfg_addr(0), 1u | (uint32_t(setup.size_log2) << 8));
  tb.apb_sync();
}

// One migration with port 0 streaming writes and reads in two windows: a fixed one around the
// start, to the upper half of the first moving bucket, and a burst of 12 cycles to the lower half of
// the last moving bucket, placed delay cycles after the engine is seen on the last four lines of
// that bucket. Both halves are copied before their window opens, so no hold slows the stream. A bucket
// of this region is one row of one PC, so the PC queue takes a write per cycle only for about 12
// cycles, and the burst is moved from run to run instead of streaming across the whole swap.
struct StreamResult {
  int64_t swap = -1;  // cycles from the start's access phase to the first MIG_STATUS read with busy clear
  int64_t last_open = -1;  // cycles from the start to the opening of the last bucket's window
  int writes = 0, reads = 0;
  std::vector<int64_t> last_writes;  // AW handshakes to the last bucket, from the busy-clear read
};

StreamResult stream_migration(TopBench& tb, MigSetup& setup, const std::vector<int>& buckets, bool stream,
                              int delay, uint32_t salt) {
  StreamResult out;
  const std::vector<TlmEntry> staging = plan_move(tb, setup, buckets);
  load_staging(tb, 0, staging);
  tb.apb_write(kRegIntStatus, 0xF);
  tb.apb_sync();
  const uint32_t lines_before = raw_read(tb, kRegMigLines);

  AxiHostAgent& host = *tb.hosts[0];
  const int first = buckets.front(), last = buckets.back();
  const int half = setup.bucket_lines() / 2;
  const uint64_t start = tb.cycle + 60;
  bool last_open = false;
  uint64_t burst_begin = kNone;
  uint32_t count = 0;
  auto stream_line = [&](int bucket, int low) {
    const uint64_t write_line = region_line(bucket, uint64_t(low + int(count % uint32_t(half))));
    const uint64_t read_line = region_line(bucket, uint64_t(low + int((count + 3) % uint32_t(half))));
    if (host.queued_writes() < 4) {
      AxiBurst write = line_burst(line_addr(write_line), count % 4);
      host.queue_write(write, salted_beats(write, salt + count, (count & 1) ? 0x00FF00FF00FF00FFull : ~uint64_t(0)));
      out.writes++;
    }
    if (host.queued_reads() < 4) {
      host.queue_read(line_burst(line_addr(read_line), (count + 1) % 4));
      out.reads++;
    }
    count++;
  };
  tb.on_cycle = [&]() {
    if (tb.cycle + 1 == start) tb.apb_write(kRegMigCtrl, 1);
    if (!stream) return;
    const int64_t rel = int64_t(tb.cycle) - int64_t(start);
    if (rel >= -12 && rel <= 40) stream_line(first, half);
    if (last_open && tb.cycle >= burst_begin && tb.cycle < burst_begin + kBurstCycles) stream_line(last, 0);
  };
  std::vector<uint64_t> handshakes;
  host.on_write_resp = [&](const TlmBurst& burst, int, uint64_t) {
    if (bucket_of(burst.ax.addr >> 6) == last && burst.handshake_cycle > start) handshakes.push_back(burst.handshake_cycle);
  };
  tb.run_until([&tb, start] { return tb.cycle >= start + 2; }, 1000, "the start write");
  tb.tlm.regs.mig_busy = 1;

  // MIG_STATUS and MIG_PTR are polled back to back, two cycles per read
  while (tb.ok()) {
    const uint32_t status = raw_read(tb, kRegMigStatus);
    if (!(status & 1)) {
      out.swap = int64_t(tb.cycle) - int64_t(start);
      break;
    }
    if (!last_open && int((status >> 8) & 63) == last) {
      const uint32_t pointer = raw_read(tb, kRegMigPtr);
      if (int(pointer) > setup.bucket_lines() - 5) {
        last_open = true;
        burst_begin = tb.cycle + uint64_t(delay);
        out.last_open = int64_t(tb.cycle) - int64_t(start);
      }
    }
    if (tb.cycle - start > 40000) {
      tb.fail("migration still busy 40000 cycles after its start");
      break;
    }
  }
  tb.run_until([&tb, burst_begin] { return burst_begin == kNone || tb.cycle > burst_begin + kBurstCycles + 2; },
               2000, "the end of the stream");
  tb.on_cycle = nullptr;
  tb.drain();
  host.on_write_resp = nullptr;
  if (out.swap >= 0) {
    for (uint64_t h : handshakes) out.last_writes.push_back(int64_t(h) - int64_t(start) - out.swap);
  }
  tb.tlm.regs.mig_busy = 0;
  for (int i = 0; i < kTableEntries; i++) tb.tlm.regs.cfg.table[0][i] = staging[size_t(i)];
  tb.drain();
  if (stream && !last_open) tb.fail("the engine was never seen on the last lines of bucket " + std::to_string(last));

  MigRun run;
  run.region = 0;
  run.staging = staging;
  run.moving = int(buckets.size());
  run.lines_before = lines_before;
  check_migration_done(tb, run, setup);
  return out;
}

void test_swap_stream(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  MigSetup setup = mig_setup(tb, 10, false);
  tb.program(setup.layout);
  prefill_region(tb, setup, 900);
  const int first = 2, last = 5, reuse = 9;
  const std::vector<int> buckets = {first, last};

  int runs = 0, reuses = 0, writes = 0, reads = 0;
  int64_t window_min = INT64_MAX, window_max = 0;
  std::set<int64_t> covered;
  const int iterations = 28;
  for (int iteration = 0; iteration < iterations && tb.ok(); iteration++) {
    // routers loaded by the other ports in the later runs, so stage 4 also stalls at the swap
    if (iteration == iterations / 2) {
      TrafficMix mix;
      mix.long_incr = 0.5;
      mix.max_outstanding = 32;
      tb.start_random_traffic(setup.layout, mix, ((1 << kNumPorts) - 1) & ~1);
    }
    const TlmEntry vacated = tb.tlm.regs.cfg.table[0][last];
    StreamResult result =
        stream_migration(tb, setup, buckets, true, 3 * iteration, 20000 + 1000 * uint32_t(iteration));
    runs++;
    writes += result.writes;
    reads += result.reads;
    if (result.swap >= 0 && result.last_open >= 0) {
      window_min = std::min(window_min, result.swap - result.last_open);
      window_max = std::max(window_max, result.swap - result.last_open);
    }
    for (int64_t offset : result.last_writes) {
      if (offset >= -40 && offset <= 20) covered.insert(offset);
    }
    if (!tb.ok()) break;
    read_back_buckets(tb, setup, buckets);

    // another bucket moves into the slot the last bucket left
    if (!setup.dummy.empty()) make_room_except(tb, setup, reuse, vacated.slot);
    const std::vector<TlmEntry> staging = plan_move(tb, setup, {reuse}, {vacated});
    load_staging(tb, 0, staging);
    MigRun run;
    start_migration(tb, run);
    wait_migration(tb, run, 40000, 8);
    tb.drain();
    check_migration_done(tb, run, setup);
    reuses++;
    read_back_buckets(tb, setup, {first, last, reuse});
  }
  tb.stop_traffic();
  tb.drain();
  read_back_region(tb, setup);
  notes.push_back(std::to_string(runs) + " streamed migrations with " + std::to_string(writes) + " writes and " +
                  std::to_string(reads) + " reads in the windows, the last bucket's window open " +
                  std::to_string(window_min) + ".." + std::to_string(window_max) +
                  " cycles before busy read clear, AW handshakes to it on " + std::to_string(covered.size()) +
                  " of the 61 cycles from -40 to +20 of that read, " + std::to_string(reuses) +
                  " migrations into the vacated slot");
  if (covered.size() < 50) tb.fail("the stream reached only " + std::to_string(covered.size()) + " of 61 cycle offsets");
}

const ExtraTestRegistration registrations[] = {
    ExtraTest{"swap_stream", test_swap_stream, 3, false},
};

}  // namespace
