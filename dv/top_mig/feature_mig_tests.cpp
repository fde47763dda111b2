#include <algorithm>
#include <cstdint>
#include <deque>
#include <set>
#include <string>
#include <vector>

#include "mig_helpers.h"

namespace {

std::string text(uint64_t value) { return std::to_string(value); }

// MIGRATION WALK SEEN IN MIG_STATUS AND MIG_PTR
// The engine copies the moving buckets one at a time, lowest index first, and each from offset 0
// upwards. MIG_STATUS and MIG_PTR are polled in turn, and a pointer counts for a bucket only when
// the status reads on both sides of it name that bucket.
void test_status_walk(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  MigSetup setup = mig_setup(tb, 12, false);
  tb.program(setup.layout);
  prefill_region(tb, setup, 1100);
  const std::vector<int> buckets = {5, 17, 40};
  load_staging(tb, 0, plan_move(tb, setup, buckets), true);
  const uint32_t rate = 8, burst = 2;  // below the engine's own pace, so the cap binds
  tb.apb_write(kRegMigRate, rate | (burst << 16));
  tb.apb_sync();
  RegionTraffic traffic(tb, setup, dv_seed("status_walk", tb.seed));
  tb.on_cycle = [&traffic] { traffic.cycle(); };
  traffic.on = true;
  tb.run(200);

  MigRun run;
  start_migration(tb, run);
  // the register model refuses a second start from the cycle after the first
  tb.apb_write(kRegMigCtrl, 1);
  tb.apb_sync();
  const uint32_t first = raw_read(tb, kRegMigStatus);
  if (!(first & 1)) tb.fail("MIG_STATUS not busy in the read after the accepted MIG_CTRL write and a refused one");

  std::vector<int> order;  // buckets in the order first seen
  std::vector<std::vector<uint32_t>> pointers(buckets.size());
  bool walking = false;
  int out_of_set = 0, backwards = 0;
  uint32_t status = first;
  const uint64_t begin = tb.cycle;
  while ((status & 1) && tb.ok() && tb.cycle - begin < 200000) {
    const uint32_t ptr = raw_read(tb, kRegMigPtr);
    const uint32_t next = raw_read(tb, kRegMigStatus);
    const int bucket = int((status >> 8) & 63);
    const auto it = std::find(buckets.begin(), buckets.end(), bucket);
    if (it != buckets.end()) walking = true;
    if (walking && (next & 1)) {
      if (it == buckets.end()) {
        out_of_set++;
      } else {
        if (order.empty() || order.back() != bucket) {
          if (std::find(order.begin(), order.end(), bucket) != order.end()) backwards++;
          order.push_back(bucket);
        }
        if (int((next >> 8) & 63) == bucket) pointers[size_t(it - buckets.begin())].push_back(ptr);
      }
    }
    status = next;
  }
  wait_migration(tb, run, 200000);
  check_migration_done(tb, run, setup);
  traffic.on = false;
  tb.drain();
  tb.on_cycle = nullptr;
  read_back_buckets(tb, setup, buckets);

  if (order != buckets) {
    std::string seen;
    for (int b : order) seen += " " + text(uint64_t(b));
    tb.fail("MIG_STATUS showed the buckets" + seen + ", expected 5 17 40 in that order");
  }
  if (out_of_set) tb.fail("MIG_STATUS showed a bucket that does not move in " + text(uint64_t(out_of_set)) + " reads");
  if (backwards) tb.fail("MIG_STATUS returned to a bucket already left");
  const uint32_t lines = uint32_t(setup.bucket_lines());
  std::string spans;
  for (size_t k = 0; k < buckets.size(); k++) {
    const std::vector<uint32_t>& p = pointers[k];
    if (p.size() < 10) {
      tb.fail("only " + text(p.size()) + " pointer reads inside bucket " + text(uint64_t(buckets[k])));
      continue;
    }
    for (size_t i = 1; i < p.size(); i++) {
      if (p[i] < p[i - 1]) {
        tb.fail("MIG_PTR fell from " + text(p[i - 1]) + " to " + text(p[i]) + " inside bucket " + text(uint64_t(buckets[k])));
        break;
      }
    }
    if (p.back() > lines) tb.fail("MIG_PTR " + text(p.back()) + " past the bucket's " + text(lines) + " lines");
    if (p.front() > lines / 8 || p.back() < lines - lines / 8) {
      tb.fail("MIG_PTR inside bucket " + text(uint64_t(buckets[k])) + " ran only from " + text(p.front()) + " to " + text(p.back()));
    }
    spans += " " + text(p.front()) + ".." + text(p.back());
  }
  const uint64_t cycles = run.done_cycle - run.start_cycle;
  const double cap = double(cycles) * rate / 256.0 + burst;
  if (double(buckets.size() * lines) > cap) {
    tb.fail(text(buckets.size() * lines) + " lines copied in " + text(cycles) + " cycles, above the MIG_RATE cap of " +
            text(uint64_t(cap)));
  }
  tb.check_counters();
  notes.push_back("buckets in order, pointer" + spans + " of " + text(lines) + " lines, " + text(buckets.size() * lines) +
                  " lines in " + text(cycles) + " cycles at a cap of 8/256 per cycle");
}

// REBALANCER WITH NO FREE SLOT ON THE COOL STACK
// Region 0 has no free slot on stack 1 and region 1 has eight. With stack 0 hot, region 1 loses
// four entries per visit, the lowest-indexed first, each to the lowest unused slot, until its
// slots run out, while region 0 is left as it is. Both are reported in INT_STATUS bit 3.
std::vector<TlmEntry> move_to_free(const std::vector<TlmEntry>& table, int source, int target, int moves, int budget) {
  std::vector<TlmEntry> next = table;
  std::vector<bool> used(kSlotsPerStack, false);
  for (const TlmEntry& e : table) {
    if (e.stack == target) used[size_t(e.slot)] = true;
  }
  for (int i = 0; i < kTableEntries && moves > 0; i++) {
    if (table[size_t(i)].stack != source) continue;
    int slot = 0;
    while (slot < budget && used[size_t(slot)]) slot++;
    if (slot >= budget) break;
    used[size_t(slot)] = true;
    next[size_t(i)] = {target, slot};
    moves--;
  }
  return next;
}

std::vector<TlmEntry> read_table(TopBench& tb, int region) {
  std::vector<TlmEntry> seen(kTableEntries);
  for (int i = 0; i < kTableEntries; i++) seen[size_t(i)] = entry_of_word(raw_read(tb, table_addr(region, i)));
  return seen;
}

bool same_table(const std::vector<TlmEntry>& a, const std::vector<TlmEntry>& b) {
  for (int i = 0; i < kTableEntries; i++) {
    if (!same_entry(a[size_t(i)], b[size_t(i)])) return false;
  }
  return true;
}

void test_auto_no_slot(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  MigSetup setup = mig_setup(tb, 10, true, {64, 32});  // stack 1 holds 32 entries in a budget of 32
  LayoutRegion second;
  second.index = 1;
  second.size_log2 = 10;
  second.base = uint64_t(1) << kGranLineW;  // device granule 1, port 0's host granule 1
  for (int s = 0; s < kNumStacks; s++) {
    second.stack_base[s] = uint64_t(1) << 20;
    second.budget[s] = 40;
    second.home[s] = 32;
  }
  for (int i = 0; i < kTableEntries; i++) second.table[i] = {i % 2, i / 2};
  setup.layout.regions.push_back(second);
  tb.program(setup.layout);
  prefill_region(tb, setup, 1200);
  const int interval = 512, step = 4;
  tb.apb_write(kRegRebalCtrl, uint32_t(step) | (16u << 8));
  tb.apb_write(kRegRebalInterval, uint32_t(interval));
  tb.apb_write(kRegIntEnable, 8);
  tb.apb_write(kRegIntStatus, 0xF);
  tb.apb_sync();
  const uint32_t lines_before = raw_read(tb, kRegMigLines);
  const std::vector<TlmEntry> table0(tb.tlm.regs.cfg.table[0], tb.tlm.regs.cfg.table[0] + kTableEntries);
  std::vector<TlmEntry> expected1(second.table, second.table + kTableEntries);
  expected1 = move_to_free(move_to_free(expected1, 0, 1, step, 40), 0, 1, step, 40);

  RegionTraffic traffic(tb, setup, dv_seed("auto_no_slot", tb.seed));
  tb.on_cycle = [&traffic] { traffic.cycle(); };
  traffic.on = true;
  tb.temp[0].set(230);
  for (int s = 1; s < kNumStacks; s++) tb.temp[s].set(100);
  tb.run(20);
  tb.apb_write(kRegCtrl, 3);
  tb.apb_sync();

  // until region 1 has used its free slots and no migration runs
  bool settled = false;
  const uint64_t begin = tb.cycle;
  while (!settled && tb.ok() && tb.cycle - begin < 40 * uint64_t(interval)) {
    tb.run(uint64_t(interval));
    if (raw_read(tb, kRegMigStatus) & 1) continue;
    settled = same_table(read_table(tb, 1), expected1);
  }
  if (!settled) tb.fail("region 1 did not reach the table of two rebalancer steps into its eight free slots");
  for (int i = 0; i < kTableEntries; i++) tb.tlm.regs.cfg.table[1][i] = expected1[size_t(i)];

  int reported = 0;
  for (int round = 0; round < 2 && tb.ok(); round++) {
    tb.apb_write(kRegIntStatus, 8);
    tb.apb_sync();
    tb.run(3 * uint64_t(interval));
    const uint32_t status = raw_read(tb, kRegIntStatus);
    if (status & 8) reported++;
    if (!(status & 8)) tb.fail("INT_STATUS[3] clear after three region visits with no free slot");
    tb.run(4);
    if (bool(status & 8) != bool(tb.dut->irq)) tb.fail("irq does not follow INT_STATUS[3] with INT_ENABLE[3] set");
  }
  if (raw_read(tb, kRegMigStatus) & 1) tb.fail("a migration is running with no free slot left");
  const uint32_t copied = raw_read(tb, kRegMigLines) - lines_before;
  const uint32_t expected_lines = 2 * uint32_t(step) * 16;
  if (copied != expected_lines) tb.fail(text(copied) + " lines migrated, expected " + text(expected_lines) + " for region 1 alone");
  if (!same_table(read_table(tb, 0), table0)) tb.fail("region 0 was changed with no free slot on the cool stack");
  for (int i = 0; i < kTableEntries; i++) tb.apb_read(table_addr(1, i));
  tb.apb_sync();

  // automatic mode off before the stacks cool, so nothing moves back
  tb.apb_write(kRegCtrl, 1);
  tb.apb_sync();
  tb.temp[0].set(100);
  traffic.on = false;
  tb.drain();
  tb.on_cycle = nullptr;
  read_back_region(tb, setup);
  tb.check_counters();
  notes.push_back("region 1 moved 8 entries in two steps, region 0 untouched, INT_STATUS[3] reported in " +
                  text(uint64_t(reported)) + " of 2 rounds, " + text(traffic.issued) + " host bursts");
}

// EVERY MOVING LINE WRITTEN TWICE ACROSS A MIGRATION
// The first write sets bytes 0 to 39 of a line and the second, made after the first one's B, bytes
// 24 to 63, so a lost first write, a lost second write and a first write applied again after the
// second all leave bytes that the read-back shows. The writes of each pass go out in random order at
// a pace that spreads the two passes over the copy.
void test_write_twice(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  MigSetup setup = mig_setup(tb, 12, false);
  tb.program(setup.layout);
  prefill_region(tb, setup, 1300);
  const std::vector<int> buckets = kNumStacks > 1 ? std::vector<int>{3, 9, 14, 22, 31, 38, 47, 55}
                                                  : std::vector<int>{3, 22, 38, 55};
  load_staging(tb, 0, plan_move(tb, setup, buckets), true);
  std::vector<uint64_t> lines;
  for (int b : buckets) {
    for (int o = 0; o < setup.bucket_lines(); o++) lines.push_back(region_line(b, uint64_t(o)));
  }
  if (kNumPorts > 1) {
    TrafficMix mix;
    mix.pages_per_granule = 4;
    tb.start_random_traffic(setup.layout, mix, ((1 << kNumPorts) - 1) & ~1);
  }

  // copy time at the reset rate cap, from the line count
  const double rate = 25.0 / 256.0;
  const uint64_t copy_cycles = uint64_t(double(lines.size()) / rate);
  const uint64_t gap = std::max<uint64_t>(1, copy_cycles / 2 / lines.size());
  MigRun run;
  start_migration(tb, run);
  AxiHostAgent& host = *tb.hosts[0];
  const uint64_t masks[2] = {0x000000FFFFFFFFFFull, 0xFFFFFFFFFF000000ull};
  uint32_t salt = 20000;
  uint64_t written_during = 0;
  for (int pass = 0; pass < 2 && tb.ok(); pass++) {
    std::vector<uint64_t> order = lines;
    for (size_t i = order.size() - 1; i > 0; i--) std::swap(order[i], order[tb.rng.below(i + 1)]);
    for (uint64_t line : order) {
      AxiBurst b = line_burst(line_addr(line), uint32_t(line % 4));
      host.queue_write(b, salted_beats(b, salt++, masks[pass]));
      if (line % 5 == 0) host.queue_read(line_burst(line_addr(line), 1));
      tb.run(gap);
      if (raw_read(tb, kRegMigStatus) & 1) written_during++;
    }
    // the second pass starts once every B of the first has come back
    tb.run_until([&host] { return host.idle(); }, 50000, "the first pass of writes");
  }
  wait_migration(tb, run, 300000);
  check_migration_done(tb, run, setup);
  tb.drain();
  read_back_region(tb, setup);
  tb.check_counters();
  if (written_during < lines.size()) {
    tb.fail("only " + text(written_during) + " of " + text(2 * lines.size()) + " writes went out while the migration was busy");
  }
  notes.push_back(text(lines.size()) + " lines of " + text(buckets.size()) + " moving buckets written twice, " + text(written_during) +
                  " writes while busy, migration took " + text(run.done_cycle - run.start_cycle) + " cycles");
}

// FIRST COPIED LINE UNDER A HAMMER OF HOST ACCESSES
// The engine copies the lowest moving bucket first, from offset 0, so with bucket 0 moving the
// first line copied is region line 0. Port 0 keeps line 0 busy from before each start, across its
// copy and the swap, until after the migration ends. Many of its bursts also cover lines 1 to 7,
// which sit at offset 0 of buckets 1 to 7, so lines of one tag are in different copy states.
class FirstLineHammer {
 public:
  enum Phase { kBefore, kBusy, kAfter };

  FirstLineHammer(TopBench& tb, RegionTraffic& others, uint64_t seed) : tb_(tb), others_(others), rng_(seed) {}

  void cycle() {
    AxiHostAgent& host = *tb_.hosts[0];
    // address handshakes since the last cycle, oldest first
    while (pending_.size() > host.queued_writes()) {
      if (pending_.front()) written[phase_]++;
      pending_.pop_front();
    }
    phase_ = tb_.tlm.regs.mig_busy ? kBusy : (started ? kAfter : kBefore);
    if (!on || (gap > 0 && tb_.cycle % gap != 0)) return;
    while (int(host.outstanding() + host.queued_reads() + host.queued_writes()) < max_outstanding &&
           host.queued_reads() + host.queued_writes() < 3) {
      const bool watched = rng_.chance(0.8);
      AxiBurst b = watched ? first_line_burst() : others_.random_line_burst(others_line());
      if (rng_.chance(0.3)) {
        host.queue_read(b);
      } else {
        host.queue_write(b, host.random_beats(b, rng_.chance(0.5) ? 1.0 : 0.6));
        pending_.push_back(watched);
      }
    }
  }

  void restart() {
    started = false;
    phase_ = kBefore;
  }

  bool on = false;
  bool started = false;  // a migration was started in this round
  int max_outstanding = 16;
  uint64_t gap = 0;
  uint64_t written[3] = {};  // write bursts to line 0 by the phase of their AW handshake
  std::vector<uint64_t> lines;

 private:
  // Every burst writes or reads bytes of line 0.
  AxiBurst first_line_burst() {
    AxiBurst b = line_burst(0, uint32_t(rng_.below(4)));
    const uint64_t pick = rng_.below(20);
    if (pick < 6) return b;
    if (pick < 8) {
      b.size = int(rng_.range(0, 5));
      const int bytes = 1 << b.size;
      const int start = int(rng_.below(uint64_t(64 / bytes)));
      b.addr = uint64_t(start * bytes);
      b.len = int(rng_.below(uint64_t(64 / bytes - start)));
      return b;
    }
    if (pick < 10) {
      b.burst = AXI_WRAP;
      b.size = int(rng_.range(0, 4));
      const int lens[4] = {1, 3, 7, 15};
      b.len = lens[rng_.below(4)];
      while ((b.len + 1) << b.size > 64) b.len = b.len / 2;
      if (b.len < 1) b.len = 1;
      const int bytes = 1 << b.size;
      b.addr = uint64_t(int(rng_.below(uint64_t(64 / bytes))) * bytes);
      return b;
    }
    if (pick < 14) {
      // lines 0 up to 7 in one INCR
      b.len = int(rng_.range(1, 7));
      return b;
    }
    if (pick < 18) {
      // line 0 wrapped in after its neighbours
      b.burst = AXI_WRAP;
      b.len = rng_.chance(0.5) ? 3 : 7;
      b.addr = line_addr(uint64_t(rng_.range(1, b.len)));
      return b;
    }
    b.burst = AXI_FIXED;
    b.len = int(rng_.range(1, 3));
    return b;
  }

  uint64_t others_line() { return lines[rng_.below(lines.size())]; }

  TopBench& tb_;
  RegionTraffic& others_;
  DvRandom rng_;
  Phase phase_ = kBefore;
  std::deque<bool> pending_;  // queued write bursts, true for those to line 0
};

void test_first_line_hammer(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  MigSetup setup = mig_setup(tb, 12, false);
  tb.program(setup.layout);
  prefill_region(tb, setup, 1400);
  TrafficMix mix;
  mix.pages_per_granule = 4;

  RegionTraffic others(tb, setup, dv_seed("first_line_others", tb.seed));
  FirstLineHammer hammer(tb, others, dv_seed("first_line_hammer", tb.seed));
  tb.on_cycle = [&hammer] { hammer.cycle(); };
  const int rounds = 3;
  const uint64_t gaps[rounds] = {0, 2, 0};
  uint64_t total[3] = {};
  std::string spans;
  for (int round = 0; round < rounds && tb.ok(); round++) {
    // bucket 0 and its neighbours 1 and 2 move in every round, with one more picked at random
    std::vector<int> buckets = {0, 1, 2};
    if (kNumStacks > 1) buckets.push_back(3);
    int extra = 0;
    while (extra < 4 || setup.dummy.count(extra)) extra = int(tb.rng.range(4, kTableEntries - 1));
    buckets.push_back(extra);
    load_staging(tb, 0, plan_move(tb, setup, buckets), true);
    if (kNumPorts > 1) tb.start_random_traffic(setup.layout, mix, ((1 << kNumPorts) - 1) & ~1);
    hammer.lines.clear();
    for (int b : buckets) {
      for (int o = 1; o < setup.bucket_lines(); o++) hammer.lines.push_back(region_line(b, uint64_t(o)));
    }
    const uint64_t before[3] = {hammer.written[0], hammer.written[1], hammer.written[2]};

    hammer.restart();
    hammer.gap = gaps[round];
    hammer.on = true;
    tb.run(uint64_t(tb.rng.range(300, 800)));
    MigRun run;
    start_migration(tb, run);
    hammer.started = true;
    wait_migration(tb, run, 300000, 8);
    check_migration_done(tb, run, setup);
    tb.run(uint64_t(tb.rng.range(300, 600)));
    hammer.on = false;
    tb.stop_traffic();
    tb.drain();

    uint64_t seen[3];
    for (int p = 0; p < 3; p++) seen[p] = hammer.written[p] - before[p];
    for (int p = 0; p < 3; p++) total[p] += seen[p];
    const char* names[3] = {"before the start", "while busy", "after the end"};
    for (int p = 0; p < 3; p++) {
      if (seen[p] < 10) {
        tb.fail("round " + text(uint64_t(round)) + ": only " + text(seen[p]) + " writes to line 0 " + names[p]);
      }
    }
    spans += " " + text(run.done_cycle - run.start_cycle);

    // line 0, its neighbours and the moving buckets against the model
    const uint64_t bytes_before = tb.tlm.checked_bytes;
    AxiHostAgent& host = *tb.hosts[0];
    AxiBurst eight = line_burst(0, 3);
    eight.len = 7;
    host.queue_read(eight);
    tb.drain();
    read_back_buckets(tb, setup, buckets);
    const uint64_t checked = tb.tlm.checked_bytes - bytes_before;
    const uint64_t expected = 64 * (8 + buckets.size() * uint64_t(setup.bucket_lines()));
    if (checked < expected) tb.fail("round read-back checked " + text(checked) + " bytes of " + text(expected));
  }
  tb.on_cycle = nullptr;
  read_back_region(tb, setup);
  tb.check_counters();
  notes.push_back("writes to line 0 before, during and after the migrations: " + text(total[0]) + ", " + text(total[1]) +
                  ", " + text(total[2]) + ", migrations of" + spans + " cycles");
}

// START CHECK AGAINST THE BUDGET
// Software writes STAGING while MIG_REGION names region 1, whose budget is 128, and then sets
// MIG_REGION to region 0, whose budget is 96. The entry at slot 110 is past region 0's budget, so
// the start is refused with code 3 and no line moves. With the entry below the budget the start is
// taken. In the large build region 0 then keeps entries past a budget lowered while it was
// disabled, and a rebalancer start that leaves them where they are is taken.
void test_start_past_budget(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  const int budget = 96;
  MigSetup setup = mig_setup(tb, 10, true, std::vector<int>(kNumStacks, budget));
  tb.program(setup.layout);
  prefill_region(tb, setup, 1300);
  for (int s = 0; s < kNumStacks; s++) tb.apb_write(0x100C + 0x20 + 8 * uint32_t(s), uint32_t(kSlotsPerStack));

  std::vector<TlmEntry> staging(tb.tlm.regs.cfg.table[0], tb.tlm.regs.cfg.table[0] + kTableEntries);
  staging[5] = {0, 110};
  load_staging(tb, 1, staging, true);
  tb.apb_write(kRegMigRegion, 0);
  tb.apb_sync();
  MigRun refused;
  start_migration(tb, refused, false);
  check_start_refused(tb, refused, 3);
  read_back_region(tb, setup);

  tb.apb_write(staging_addr(5), entry_word({0, budget - 1}));
  tb.apb_sync();
  MigRun run;
  start_migration(tb, run);
  wait_migration(tb, run, 100000);
  check_migration_done(tb, run, setup);
  read_back_region(tb, setup);

  if (kNumStacks > 1 && tb.ok()) {
    // stack 0 keeps slots 0 to 31 under a budget of 16
    tb.apb_write(region_cfg_addr(0), uint32_t(setup.size_log2) << 8);
    tb.apb_write(0x100C, 16u | (uint32_t(setup.layout.regions[0].home[0]) << 8));
    tb.apb_write(region_cfg_addr(0), 1u | (uint32_t(setup.size_log2) << 8));
    const int step = 4, interval = 512;
    tb.apb_write(kRegRebalCtrl, uint32_t(step) | (16u << 8));
    tb.apb_write(kRegRebalInterval, uint32_t(interval));
    tb.apb_write(kRegIntStatus, 0xF);
    tb.apb_sync();
    const std::vector<TlmEntry> before(tb.tlm.regs.cfg.table[0], tb.tlm.regs.cfg.table[0] + kTableEntries);
    const std::vector<TlmEntry> expected = move_to_free(before, 0, 1, step, budget);
    tb.temp[0].set(230);
    tb.temp[1].set(100);
    tb.run(20);
    tb.apb_write(kRegCtrl, 3);
    tb.apb_sync();

    // one visit moves four entries of stack 0 to stack 1 and leaves slots 16 to 31 of stack 0
    bool moved = false;
    const uint64_t begin = tb.cycle;
    while (!moved && tb.ok() && tb.cycle - begin < 20 * uint64_t(interval)) {
      tb.run(uint64_t(interval) / 2);
      if (raw_read(tb, kRegMigStatus) & 1) continue;
      moved = same_table(read_table(tb, 0), expected);
    }
    tb.apb_write(kRegCtrl, 1);
    tb.apb_sync();
    tb.temp[0].set(100);
    if (!moved) tb.fail("the rebalancer's start with unmoved entries past the budget did not move the table");
    const uint32_t status = raw_read(tb, kRegIntStatus);
    if (status & 4) tb.fail("INT_STATUS[2] set, so a rebalancer start was refused");
    const uint32_t result = (raw_read(tb, kRegMigStatus) >> 1) & 3;
    if (result != 0) tb.fail("MIG_STATUS[2:1] = " + text(result) + " after the rebalancer's visit");
    tb.run(2 * uint64_t(interval));
    if (moved && !same_table(read_table(tb, 0), expected)) tb.fail("the table moved again with automatic mode off");
    for (int i = 0; i < kTableEntries; i++) tb.tlm.regs.cfg.table[0][i] = expected[size_t(i)];
    read_back_region(tb, setup);
  }
  tb.check_counters();
  notes.push_back("code 3 after MIG_REGION moved, then a start below the budget" +
                  std::string(kNumStacks > 1 ? ", then a rebalancer start with 16 entries past the budget" : ""));
}

const ExtraTestRegistration registrations[] = {
    ExtraTest{"status_walk", test_status_walk, 3, false},
    ExtraTest{"auto_no_slot", test_auto_no_slot, 1, false},
    ExtraTest{"write_twice", test_write_twice, 3, false},
    ExtraTest{"first_line_hammer", test_first_line_hammer, 3, false},
    ExtraTest{"start_past_budget", test_start_past_budget, 3, false},
};

}  // namespace
