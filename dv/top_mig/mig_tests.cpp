#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <string>
#include <vector>

#include "mig_helpers.h"

namespace {

bool long_run = false;
const uint64_t kNever = ~uint64_t(0);

struct TestResult {
  std::vector<std::string> notes;
};

using TestFunction = std::function<void(TopBench&, TestResult&)>;

// A missed target fails the test as well as printing MISSED.
void report(TopBench& tb, TestResult& result, bool met, const std::string& title, const std::string& figure) {
  const std::string line = std::string(met ? "MET " : "MISSED ") + title + ": " + figure;
  std::printf("  %s\n", line.c_str());
  result.notes.push_back(line);
  if (!met) tb.fail("target missed, " + title);
}

std::string fixed(double value, int digits = 3) {
  char text[32];
  std::snprintf(text, sizeof text, "%.*f", digits, value);
  return text;
}

// Address handshake cycles of port 0, seen by comparing its queues around one step.
struct Handshakes {
  uint64_t ar = kNever;
  uint64_t aw = kNever;
  uint64_t first_aw = kNever;
};

void step_tracked(TopBench& tb, Handshakes& seen) {
  AxiHostAgent& host = *tb.hosts[0];
  const size_t reads = host.queued_reads();
  const size_t writes = host.queued_writes();
  const uint64_t cycle = tb.cycle;
  tb.step();
  if (host.queued_reads() < reads) seen.ar = cycle;
  if (host.queued_writes() < writes) {
    seen.aw = cycle;
    if (seen.first_aw == kNever) seen.first_aw = cycle;
  }
}

AxiKnobs busy_knobs() {
  AxiKnobs knobs;
  knobs.ar_gap = knobs.aw_gap = 0.2;
  knobs.rready = knobs.bready = 0.8;
  knobs.w_lead = 0.3;
  return knobs;
}

std::vector<TlmEntry> current_table(TopBench& tb, int region) {
  return std::vector<TlmEntry>(tb.tlm.regs.cfg.table[region], tb.tlm.regs.cfg.table[region] + kTableEntries);
}

// Moves the listed buckets to free slots in one migration, under the traffic that is running.
MigRun migrate_buckets(TopBench& tb, MigSetup& setup, const std::vector<int>& buckets, uint64_t limit) {
  std::vector<TlmEntry> staging = plan_move(tb, setup, buckets);
  load_staging(tb, 0, staging, true);
  MigRun run;
  start_migration(tb, run);
  wait_migration(tb, run, limit, 32);
  return run;
}

std::vector<int> pick_buckets(TopBench& tb, const MigSetup& setup, int count) {
  std::vector<int> chosen;
  while (int(chosen.size()) < count) {
    const int b = int(tb.rng.range(1, kTableEntries - 1));
    if (setup.dummy.count(b) || std::find(chosen.begin(), chosen.end(), b) != chosen.end()) continue;
    chosen.push_back(b);
  }
  std::sort(chosen.begin(), chosen.end());
  return chosen;
}

// EIGHT OR MORE BUCKETS UNDER RANDOM TRAFFIC
void test_eight_buckets(TopBench& tb, TestResult& result) {
  tb.power_up();
  MigSetup setup = mig_setup(tb, 12, false);
  tb.program(setup.layout);
  prefill_region(tb, setup, 100);

  TrafficMix mix;
  mix.narrow = 0.2;
  mix.long_incr = 0.15;
  mix.max_outstanding = 24;
  for (auto& host : tb.hosts) host->knobs = busy_knobs();
  tb.start_random_traffic(setup.layout, mix);
  tb.pages[0].clear();
  for (uint64_t page = 0; page < setup.lines() / 64; page++) tb.pages[0].push_back(page << 12);
  tb.run(1500);

  const std::vector<int> buckets = pick_buckets(tb, setup, kNumStacks > 1 ? 10 : 4);
  const uint64_t reads_before = tb.tlm.beats.compared;
  MigRun run = migrate_buckets(tb, setup, buckets, 300000);
  if (run.moving < 8) tb.fail("only " + std::to_string(run.moving) + " buckets moved");
  check_migration_done(tb, run, setup);
  const uint64_t reads_during = tb.tlm.beats.compared - reads_before;
  tb.run(1500);
  tb.drain();
  read_back_region(tb, setup);
  tb.check_counters();
  if (reads_during < 200) tb.fail("only " + std::to_string(reads_during) + " read beats compared during the migration");
  result.notes.push_back(std::to_string(run.moving) + " buckets in " + std::to_string(run.done_cycle - run.start_cycle) +
                         " cycles, " + std::to_string(reads_during) + " read beats compared during it, " +
                         std::to_string(tb.tlm.window_reads) + " inside a write window");
}

// READ AND WRITE TO THE LINE AT THE POINTER IN ONE CYCLE
void test_same_cycle_rw(TopBench& tb, TestResult& result) {
  tb.power_up();
  MigSetup setup = mig_setup(tb, 12, false);
  tb.program(setup.layout);
  prefill_region(tb, setup, 200);

  const std::vector<int> buckets = {5, 9};
  load_staging(tb, 0, plan_move(tb, setup, buckets), true);
  MigRun run;
  start_migration(tb, run);
  uint64_t busy_seen = kNever;
  while (busy_seen == kNever && tb.cycle - run.start_cycle < 200) {
    if (raw_read(tb, kRegMigStatus) & 1) busy_seen = tb.cycle - 1;
  }
  if (busy_seen == kNever) tb.fail("MIG_STATUS never showed busy after the start");
  result.notes.push_back("busy read " + std::to_string(busy_seen - run.start_cycle) + " cycles after the start");

  AxiHostAgent& host = *tb.hosts[0];
  int pairs = 0, same_cycle = 0, at_pointer = 0;
  uint32_t salt = 1;
  while (tb.ok()) {
    const uint32_t status = raw_read(tb, kRegMigStatus);
    if (!(status & 1)) break;
    const int bucket = int((status >> 8) & 63);
    const int ptr = int(raw_read(tb, kRegMigPtr));
    const int offset = ptr + pairs % 3;
    if (offset >= setup.bucket_lines() || setup.dummy.count(bucket)) continue;
    const uint64_t addr = line_addr(region_line(bucket, uint64_t(offset)));
    AxiBurst read = line_burst(addr, 1);
    AxiBurst write = line_burst(addr, 2);
    host.queue_read(read);
    host.queue_write(write, salted_beats(write, salt++, (pairs & 1) ? 0x00FF00FF00FF00FFull : ~uint64_t(0)));
    Handshakes seen;
    uint64_t waited = 0;
    while ((seen.ar == kNever || seen.aw == kNever) && tb.ok() && waited++ < 5000) step_tracked(tb, seen);
    pairs++;
    if (seen.ar == seen.aw) same_cycle++;
    if (offset == ptr && seen.ar == seen.aw) at_pointer++;
    while (host.outstanding() > 6 && tb.ok()) tb.step();
  }
  wait_migration(tb, run, 200000);
  check_migration_done(tb, run, setup);
  tb.drain();
  read_back_buckets(tb, setup, buckets);
  if (same_cycle < 20) tb.fail("only " + std::to_string(same_cycle) + " same-cycle AR/AW pairs during the migration");
  if (at_pointer < 5) tb.fail("only " + std::to_string(at_pointer) + " pairs aimed at the pointer line");
  result.notes.push_back(std::to_string(pairs) + " pairs, " + std::to_string(same_cycle) + " in one cycle, " +
                         std::to_string(at_pointer) + " of them at the polled pointer");
}

// HOST WRITE SWEPT ACROSS HOLD RAISE AND RELEASE
// Cycle of the first MIG_PTR read past offset, counted from the start's access phase.
int calibrate_release(TopBench& tb, MigSetup& setup, int bucket, int offset) {
  load_staging(tb, 0, plan_move(tb, setup, {bucket}));
  MigRun run;
  start_migration(tb, run);
  int release = -1;
  bool started = false;
  while (tb.ok() && tb.cycle - run.start_cycle < 20000) {
    const uint32_t ptr = raw_read(tb, kRegMigPtr);
    const uint32_t status = raw_read(tb, kRegMigStatus);
    // the pointer of the previous migration can still show until the walk begins
    if ((status & 1) && int(ptr) <= offset) started = true;
    if ((started && int(ptr) > offset) || (started && !(status & 1))) {
      release = int(tb.cycle - run.start_cycle);
      break;
    }
  }
  wait_migration(tb, run, 50000, 4);
  return release;
}

void sweep_iteration(TopBench& tb, MigSetup& setup, int bucket, int offset, int delay, uint32_t salt, int writes,
                     std::vector<int>& seen_delays) {
  const std::vector<TlmEntry> staging = plan_move(tb, setup, {bucket});
  load_staging(tb, 0, staging);
  tb.apb_write(kRegIntStatus, 0xF);
  tb.apb_sync();
  const uint32_t lines_before = raw_read(tb, kRegMigLines);

  AxiHostAgent& host = *tb.hosts[0];
  const uint64_t addr = line_addr(region_line(bucket, uint64_t(offset)));
  AxiBurst write = line_burst(addr, 2);
  const uint64_t strobes = (salt & 1) ? 0x0F0F0F0FF0F0F0F0ull : ~uint64_t(0);
  const bool with_read = salt % 3 == 0;

  // The APB setup phase is the step with k = 0 and the access phase k = 1, so the AW presented at
  // k = delay + 1 meets the start write at the given distance.
  Handshakes seen;
  uint64_t access = 0;
  int k = std::min(0, delay + 1) - 1;
  while (tb.ok()) {
    if (k == 0) {
      tb.apb_write(kRegMigCtrl, 1);
      access = tb.cycle + 1;
    }
    if (k == delay + 1) {
      for (int w = 0; w < writes; w++) host.queue_write(write, salted_beats(write, salt * 4 + uint32_t(w), strobes));
      if (with_read) host.queue_read(line_burst(addr, 1));
    }
    step_tracked(tb, seen);
    k++;
    if (k > 1 && k > delay + 1 && host.queued_writes() == 0 && (!with_read || seen.ar != kNever)) break;
    if (k > delay + 5000) {
      tb.fail("sweep write never got its address handshake");
      return;
    }
  }
  tb.apb_sync();
  tb.tlm.regs.mig_busy = 1;
  MigRun run;
  run.region = 0;
  run.staging = staging;
  run.moving = 1;
  run.start_cycle = access;
  run.lines_before = lines_before;
  wait_migration(tb, run, 50000, 4);
  tb.drain();
  host.queue_read(line_burst(addr, 3));
  tb.drain();
  const uint32_t lines = raw_read(tb, kRegMigLines) - lines_before;
  if (int(lines) != setup.bucket_lines()) {
    tb.fail("sweep delay " + std::to_string(delay) + ": CNT_MIG_LINES grew by " + std::to_string(lines));
  }
  const uint32_t status = raw_read(tb, kRegMigStatus);
  if (status & 7) tb.fail("sweep delay " + std::to_string(delay) + ": MIG_STATUS " + std::to_string(status));
  seen_delays.push_back(int(int64_t(seen.first_aw) - int64_t(access)));
}

void test_pointer_sweep(TopBench& tb, TestResult& result) {
  tb.power_up();
  MigSetup setup = mig_setup(tb, 10, false);
  tb.program(setup.layout);
  prefill_region(tb, setup, 300);

  const int bucket = 6;
  uint32_t salt = 1000;
  int iterations = 0;
  for (int offset : {0, 5}) {
    const int release = calibrate_release(tb, setup, bucket, offset);
    if (release < 0) {
      tb.fail("MIG_PTR never passed offset " + std::to_string(offset));
      return;
    }
    const int last = std::min(release + 10, long_run ? 400 : 90);
    std::vector<int> seen_delays;
    for (int delay = -6; delay <= last && tb.ok(); delay++) {
      sweep_iteration(tb, setup, bucket, offset, delay, salt++, 1, seen_delays);
      iterations++;
    }
    int exact = 0;
    for (size_t i = 0; i < seen_delays.size(); i++) {
      if (seen_delays[i] == int(i) - 6) exact++;
    }
    result.notes.push_back("offset " + std::to_string(offset) + ": released near +" + std::to_string(release) +
                           ", writes at " + std::to_string(seen_delays.empty() ? 0 : seen_delays.front()) + ".." +
                           std::to_string(seen_delays.empty() ? 0 : seen_delays.back()) + " (" +
                           std::to_string(exact) + " on their cycle)");
    if (exact * 10 < int(seen_delays.size()) * 9) tb.fail("fewer than 90% of sweep writes landed on their cycle");
  }
  read_back_buckets(tb, setup, {bucket});
  read_back_region(tb, setup);
  result.notes.push_back(std::to_string(iterations) + " one-bucket migrations");
}

// WRITES HELD IN STAGE 4 ACROSS THE TABLE SWAP
// The pipeline model found that a write stalled in stage 4 across the swap and its two-cycle tail
// leaves with the old entry unless stage 4 reads both entries again every cycle. Three writes to
// the last line of the only moving bucket are swept across the swap, with the other ports loading
// the routers so the writes also stall behind a full output register.
void test_swap_tail(TopBench& tb, TestResult& result) {
  tb.power_up();
  MigSetup setup = mig_setup(tb, 10, false);
  tb.program(setup.layout);
  prefill_region(tb, setup, 350);
  TrafficMix mix;
  mix.long_incr = 0.5;
  mix.max_outstanding = 32;
  tb.start_random_traffic(setup.layout, mix, ((1 << kNumPorts) - 1) & ~1);

  const int bucket = 6;
  const int offset = setup.bucket_lines() - 1;
  const int release = calibrate_release(tb, setup, bucket, offset);
  if (release < 0) {
    tb.fail("the calibration migration never finished");
    return;
  }
  std::vector<int> seen_delays;
  uint32_t salt = 5000;
  const int first = std::max(-6, release - (long_run ? 120 : 45));
  for (int delay = first; delay <= release + 12 && tb.ok(); delay++) {
    sweep_iteration(tb, setup, bucket, offset, delay, salt++, 3, seen_delays);
  }
  tb.stop_traffic();
  tb.drain();
  read_back_buckets(tb, setup, {bucket});
  result.notes.push_back("swap seen near +" + std::to_string(release) + ", " + std::to_string(seen_delays.size()) +
                         " runs with three writes at " + std::to_string(seen_delays.empty() ? 0 : seen_delays.front()) +
                         ".." + std::to_string(seen_delays.empty() ? 0 : seen_delays.back()));
}

// HOT CROSSING WITH EVERY BANK AT ITS POSTPONEMENT LIMIT
void hot_rounds(TopBench& tb, int postpone, int pullin, const std::vector<int>& delays, TestResult& result) {
  const int trefi = 400;
  tb.power_up([&tb, postpone, pullin, trefi] {
    // the register model keeps its PHY-ready flag across a reset, so a second power-up clears it here
    tb.tlm.regs.phy_ready_any = false;
    tb.apb_write(kRegTrefi, uint32_t(trefi));
    tb.apb_write(kRegRefLimits, uint32_t(postpone) | (uint32_t(pullin) << 8));
  });
  Layout layout = tb.basic_layout(true);
  tb.program(layout);
  TrafficMix mix;
  mix.narrow = 0.1;
  mix.long_incr = 0.4;
  mix.pages_per_granule = 16;
  mix.max_outstanding = 48;
  mix.read_share = 0.6;
  tb.start_random_traffic(layout, mix);
  tb.run(1200);

  const int stack = 0;
  const int banks = kPcsPerStack * HbmPcModel::kBanks;
  int best = 0, full_rounds = 0;
  for (int delay : delays) {
    if (!tb.run_until([&tb, stack] { return tb.tick_now[stack]; }, 4 * uint64_t(trefi), "a refresh tick")) return;
    tb.run(uint64_t(delay));
    int at_limit = 0;
    for (int pc = 0; pc < kPcsPerStack; pc++) {
      for (int b = 0; b < HbmPcModel::kBanks; b++) {
        if (tb.pcs[size_t(stack * kPcsPerStack + pc)]->owed(b) >= postpone) at_limit++;
      }
    }
    best = std::max(best, at_limit);
    if (at_limit == banks) full_rounds++;
    tb.temp[stack].set(230);
    tb.run(uint64_t(trefi) + tb.rng.below(uint64_t(trefi)));

    // back to cool at a spread of offsets from the hot tick
    if (!tb.run_until([&tb, stack] { return tb.tick_now[stack]; }, 4 * uint64_t(trefi), "a hot refresh tick")) return;
    tb.run(uint64_t(delay % (trefi / 2)));
    tb.temp[stack].set(100);
    tb.run(uint64_t(trefi) + tb.rng.below(uint64_t(trefi)));
  }
  tb.apb_read(kRegThermStatus, [&tb](uint32_t v) {
    if (v & 1) tb.fail("stack 0 still hot at code 100");
  });
  tb.drain();
  tb.check_counters();
  uint64_t refab = 0;
  for (int s = 0; s < kNumStacks; s++) refab += tb.refab_total[s];
  result.notes.push_back("limits " + std::to_string(postpone) + "/" + std::to_string(pullin) + ": " +
                         std::to_string(delays.size()) + " crossings, " + std::to_string(full_rounds) +
                         " with all " + std::to_string(banks) + " banks at the limit, best " + std::to_string(best) +
                         ", " + std::to_string(refab) + " REFab");
  if (postpone == 1 && full_rounds == 0) tb.fail("no crossing found every bank of the stack at its limit");
}

void test_hot_at_postpone_limit(TopBench& tb, TestResult& result) {
  // With the postponement limit at 1 and no pull-in, every bank owes its limit from each tick until
  // the forced REFab, so a crossing a few cycles after the tick meets the whole stack at the limit.
  hot_rounds(tb, 1, 0, {0, 1, 2, 3, 4, 6, 9, 60, 139, 140, 141, 197, 198, 199, 200, 201, 202, 290, 397, 398}, result);
  if (!tb.ok()) return;
  tb.final_checks();
  if (!tb.ok()) return;
  hot_rounds(tb, 2, 1, {0, 2, 5, 140, 198, 199, 200, 201, 398}, result);
}

// TABLE SWAP WITH THE REGION FULL
void test_swap_region_full(TopBench& tb, TestResult& result) {
  tb.power_up();
  std::vector<int> budget(kNumStacks, 64);
  if (kNumStacks > 1) budget = {32, 33};
  MigSetup setup = mig_setup(tb, 12, false, budget);
  tb.program(setup.layout);
  tb.apb_write(kRegIntEnable, 4);
  tb.apb_sync();
  prefill_region(tb, setup, 400);

  const int x = 4, y = 11, z = 7;
  make_room(tb, setup, {x});
  const TlmConfig& cfg = tb.tlm.regs.cfg;
  std::vector<TlmEntry> holes;
  for (int s = 0; s < kNumStacks; s++) {
    for (int slot : unused_slots(cfg, 0, s)) holes.push_back({s, slot});
  }
  if (holes.size() != 1) {
    tb.fail("layout leaves " + std::to_string(holes.size()) + " free slots, expected 1");
    return;
  }
  const TlmEntry hole = holes.front();
  const TlmEntry x_home = cfg.table[0][x], y_home = cfg.table[0][y];

  // x to the slot y still uses, y to the hole: refused with code 2
  std::vector<TlmEntry> staging = current_table(tb, 0);
  staging[x] = y_home;
  staging[y] = hole;
  load_staging(tb, 0, staging, true);
  MigRun run;
  start_migration(tb, run, false);
  check_start_refused(tb, run, 2);
  tb.run(4);
  if (!tb.dut->irq) tb.fail("irq low after a refused start with INT_ENABLE[2] set");
  tb.apb_write(kRegIntStatus, 4);
  tb.apb_sync();
  tb.run(4);
  if (tb.dut->irq) tb.fail("irq still high after INT_STATUS[2] was cleared");

  // x and z both to the hole: refused with code 1
  staging = current_table(tb, 0);
  staging[x] = hole;
  staging[z] = hole;
  load_staging(tb, 0, staging);
  start_migration(tb, run, false);
  check_start_refused(tb, run, 1);

  // the region really is full: x to the hole under traffic
  RegionTraffic traffic(tb, setup, dv_seed("swap_full", tb.seed));
  tb.on_cycle = [&traffic] { traffic.cycle(); };
  load_staging(tb, 0, plan_move(tb, setup, {x}, {hole}));
  traffic.on = true;
  start_migration(tb, run);
  wait_migration(tb, run, 100000);
  check_migration_done(tb, run, setup);

  // then y to the slot x left
  traffic.on = false;
  tb.drain();
  load_staging(tb, 0, plan_move(tb, setup, {y}, {x_home}));
  traffic.on = true;
  start_migration(tb, run);
  wait_migration(tb, run, 100000);
  check_migration_done(tb, run, setup);

  if (kNumStacks > 1) {
    // x to the slot y now uses and y back home: code 2 again, with the table full once more
    staging = current_table(tb, 0);
    staging[x] = x_home;
    staging[y] = y_home;
    load_staging(tb, 0, staging);
    start_migration(tb, run, false);
    check_start_refused(tb, run, 2);
  }

  traffic.on = false;
  tb.drain();
  tb.on_cycle = nullptr;
  read_back_region(tb, setup);
  tb.check_counters();
  result.notes.push_back(std::to_string(traffic.issued) + " host bursts across two full-region swaps");
}

// SWAP OF TWO BUCKETS THROUGH A FREE SLOT
void test_two_bucket_swap(TopBench& tb, TestResult& result) {
  tb.power_up();
  MigSetup setup = mig_setup(tb, 12, false);
  tb.program(setup.layout);
  prefill_region(tb, setup, 500);

  const int a = 6, b = 9;
  const TlmEntry a_home = tb.tlm.regs.cfg.table[0][a], b_home = tb.tlm.regs.cfg.table[0][b];
  RegionTraffic traffic(tb, setup, dv_seed("two_swap", tb.seed));
  traffic.restrict_to({a, b});
  traffic.read_share = 0.4;
  tb.on_cycle = [&traffic] { traffic.cycle(); };
  traffic.on = true;

  // in the small build the table writes that make room need the traffic idle
  auto pause = [&tb, &traffic] {
    traffic.on = false;
    if (kNumStacks == 1) tb.drain();
  };
  pause();
  load_staging(tb, 0, plan_move(tb, setup, {a}), true);
  traffic.on = true;
  MigRun run;
  start_migration(tb, run);
  wait_migration(tb, run, 100000);
  check_migration_done(tb, run, setup);

  pause();
  load_staging(tb, 0, plan_move(tb, setup, {b}, {a_home}));
  traffic.on = true;
  start_migration(tb, run);
  wait_migration(tb, run, 100000);
  check_migration_done(tb, run, setup);

  pause();
  load_staging(tb, 0, plan_move(tb, setup, {a}, {b_home}));
  traffic.on = true;
  start_migration(tb, run);
  wait_migration(tb, run, 100000);
  check_migration_done(tb, run, setup);

  traffic.on = false;
  tb.drain();
  tb.on_cycle = nullptr;
  const TlmConfig& cfg = tb.tlm.regs.cfg;
  if (!same_entry(cfg.table[0][a], b_home) || !same_entry(cfg.table[0][b], a_home)) tb.fail("buckets not swapped");
  read_back_region(tb, setup);
  tb.check_counters();
  result.notes.push_back(std::to_string(traffic.issued) + " host bursts to the two buckets over three migrations");
}

// REFUSED REGISTER WRITES DURING A MIGRATION
void test_staging_write_busy(TopBench& tb, TestResult& result) {
  tb.power_up();
  MigSetup setup = mig_setup(tb, 12, false);
  tb.program(setup.layout);
  prefill_region(tb, setup, 600);
  std::vector<TlmEntry> staging = plan_move(tb, setup, {3, 20});
  load_staging(tb, 0, staging, true);
  RegionTraffic traffic(tb, setup, dv_seed("staging_busy", tb.seed));
  tb.on_cycle = [&traffic] { traffic.cycle(); };
  traffic.on = true;
  MigRun run;
  start_migration(tb, run);
  // a second start straight after the first, before busy can be read back, must not start twice
  const uint64_t second_at = tb.cycle + 1;
  const bool second_refused = raw_write(tb, kRegMigCtrl, 1);
  result.notes.push_back("second MIG_CTRL start " + std::to_string(second_at - run.start_cycle) + " cycles after the first " +
                         (second_refused ? "refused" : "accepted without PSLVERR"));
  tb.run(16);
  if (!(raw_read(tb, kRegMigStatus) & 1)) tb.fail("migration not busy 16 cycles after its start");

  // every one of these is refused with PSLVERR, as the register model predicts
  TlmEntry other = staging[3];
  other.slot = (other.slot + 1) % 32;
  tb.apb_write(staging_addr(3), entry_word(other));
  tb.apb_write(staging_addr(40), entry_word(tb.tlm.regs.cfg.table[0][40]));
  tb.apb_write(kRegMigRegion, 1);
  tb.apb_write(kRegMigCtrl, 1);
  tb.apb_write(region_cfg_addr(0), uint32_t(setup.size_log2) << 8);
  tb.apb_write(table_addr(0, 3), entry_word(other));
  tb.apb_sync();
  if (!(raw_read(tb, kRegMigStatus) & 1)) tb.fail("migration ended before the refused writes were all made");
  tb.apb_read(kRegMigRegion);
  tb.apb_read(region_cfg_addr(0));
  for (int i = 0; i < kTableEntries; i++) tb.apb_read(staging_addr(i));
  tb.apb_sync();

  wait_migration(tb, run, 100000);
  check_migration_done(tb, run, setup);
  traffic.on = false;
  tb.drain();
  tb.on_cycle = nullptr;
  read_back_buckets(tb, setup, {3, 20});
  tb.check_counters();
  result.notes.push_back("6 refused writes during a 2-bucket migration");
  if (!second_refused && !(raw_read(tb, kRegMigStatus) & 1)) {
    // the accepted second write must have been a no-op, which the line count above already shows
    result.notes.push_back("no second migration followed");
  }
}

// RESET DURING A MIGRATION
void check_reset_values(TopBench& tb) {
  tb.apb_read(kRegMigStatus, [&tb](uint32_t v) {
    if (v & 7) tb.fail("MIG_STATUS " + std::to_string(v) + " after reset");
  });
  tb.apb_read(kRegMigLines, [&tb](uint32_t v) {
    if (v) tb.fail("CNT_MIG_LINES " + std::to_string(v) + " after reset");
  });
  tb.apb_read(kRegIntStatus, [&tb](uint32_t v) {
    if (v) tb.fail("INT_STATUS " + std::to_string(v) + " after reset");
  });
  tb.apb_read(kRegMigRegion);
  tb.apb_read(region_cfg_addr(0));
  for (int i = 0; i < kTableEntries; i++) tb.apb_read(table_addr(0, i));
  for (int i = 0; i < kTableEntries; i++) tb.apb_read(staging_addr(i));
  tb.apb_sync();
}

void test_reset_during(TopBench& tb, TestResult& result) {
  const std::vector<uint64_t> offsets = {2, 6, 15, 40, 120, 300, 700, uint64_t(tb.rng.range(50, 900))};
  const std::vector<int> buckets = {2, 13, 33, 50};
  int rounds = 0, busy_at_reset = 0;
  for (size_t round = 0; round <= offsets.size() && tb.ok(); round++) {
    tb.power_up();
    MigSetup setup = mig_setup(tb, 10, false);
    tb.program(setup.layout);
    prefill_region(tb, setup, 700 + uint32_t(round));
    load_staging(tb, 0, plan_move(tb, setup, buckets), true);
    RegionTraffic traffic(tb, setup, dv_seed("reset_during", tb.seed + round));
    tb.on_cycle = [&traffic] { traffic.cycle(); };
    traffic.on = true;
    tb.run(200);
    MigRun run;
    start_migration(tb, run);
    if (round == offsets.size()) {
      // the last round runs to the end, so the engine is shown to work after the resets
      wait_migration(tb, run, 100000);
      check_migration_done(tb, run, setup);
      traffic.on = false;
      tb.drain();
      tb.on_cycle = nullptr;
      read_back_region(tb, setup);
      tb.check_counters();
      break;
    }
    tb.run(offsets[round]);
    if (raw_read(tb, kRegMigStatus) & 1) busy_at_reset++;
    tb.on_cycle = nullptr;
    rounds++;

    // the reset comes with traffic and copies in flight, then the hosts reach every line of the
    // moving buckets again
    tb.power_up();
    check_reset_values(tb);
    MigSetup again = mig_setup(tb, 10, false);
    tb.program(again.layout);
    RegionTraffic after(tb, again, dv_seed("after_reset", tb.seed + round));
    after.restrict_to(buckets);
    after.read_share = 0.3;
    tb.on_cycle = [&after] { after.cycle(); };
    after.on = true;
    tb.run(1500);
    after.on = false;
    tb.drain();
    tb.on_cycle = nullptr;
    read_back_buckets(tb, again, buckets);
    if (after.issued < 50) tb.fail("only " + std::to_string(after.issued) + " host bursts after the reset");
  }
  if (busy_at_reset < 5) tb.fail("only " + std::to_string(busy_at_reset) + " resets hit a busy migration");
  result.notes.push_back(std::to_string(rounds) + " resets, " + std::to_string(busy_at_reset) +
                         " with the migration busy");
}

// MIGRATION RATE AND HOST BANDWIDTH
struct RateRun {
  double r_rate[kNumPorts] = {};
  double w_rate[kNumPorts] = {};
  double copy_rate = 0;
  uint64_t copy_cycles = 0;
  uint32_t copy_lines = 0;
};

RateRun rate_run(uint64_t seed, bool migrate, bool host_traffic, std::vector<std::string>& problems) {
  RateRun out;
  TopBench tb("rate_cap", seed);
  tb.power_up();
  MigSetup setup = mig_setup(tb, 12, false);
  tb.program(setup.layout);

  // The small build moves four buckets within its one stack, as many as it has dummies, and frees
  // their target slots before any host traffic, because those table writes disable the region.
  std::vector<int> moving;
  for (int k = 0; k < (kNumStacks > 1 ? 6 : 4); k++) moving.push_back(3 + 9 * k);
  if (kNumStacks == 1) make_room(tb, setup, moving);

  const uint64_t warmup = 1500;
  const uint64_t window = long_run ? 12000 : 4500;
  const uint64_t start = tb.cycle + warmup;
  for (auto& host : tb.hosts) {
    host->window_start = start;
    host->window_end = start + window;
  }

  // two reads for every write on every port, each port over its own lines, port 0 half in region 0
  DvRandom traffic(dv_seed("rate_traffic", seed));
  double read_credit[kNumPorts] = {}, write_credit[kNumPorts] = {};
  auto host_line = [&]() {
    uint64_t line = traffic.below(setup.lines());
    while (setup.dummy.count(bucket_of(line))) line = traffic.below(setup.lines());
    return line;
  };
  auto random_line = [&](int p) {
    if (p == 0 && traffic.chance(0.5)) return line_burst(line_addr(host_line()), uint32_t(traffic.below(8)));
    return line_burst(tb.host_addr(p, 1, traffic.below(uint64_t(1) << kGranLineW)), uint32_t(traffic.below(8)));
  };
  tb.on_cycle = [&]() {
    if (!tb.rst_n || !host_traffic) return;
    for (int p = 0; p < kNumPorts; p++) {
      AxiHostAgent& host = *tb.hosts[size_t(p)];
      read_credit[p] = std::min(read_credit[p] + 1.0, 4.0);
      write_credit[p] = std::min(write_credit[p] + 0.5, 4.0);
      while (read_credit[p] >= 1.0 && host.queued_reads() < 4) {
        host.queue_read(random_line(p));
        read_credit[p] -= 1.0;
      }
      while (write_credit[p] >= 1.0 && host.queued_writes() < 4) {
        AxiBurst w = random_line(p);
        host.queue_write(w, host.random_beats(w, 1.0));
        write_credit[p] -= 1.0;
      }
    }
  };
  tb.run(warmup - 200);

  MigRun run;
  if (migrate) {
    std::vector<TlmEntry> staging = current_table(tb, 0);
    if (kNumStacks > 1) {
      for (size_t k = 0; k < moving.size(); k++) {
        const int b = moving[k];
        staging[size_t(b)] = {(staging[size_t(b)].stack + 1) % kNumStacks, 40 + int(k)};
      }
    } else {
      staging = plan_move(tb, setup, moving);
    }
    load_staging(tb, 0, staging, true);
  }
  while (tb.cycle + 1 < start) tb.step();
  if (migrate) {
    start_migration(tb, run);
    wait_migration(tb, run, 200000, 8);
    out.copy_cycles = run.done_cycle - run.start_cycle;
    out.copy_lines = raw_read(tb, kRegMigLines) - run.lines_before;
    out.copy_rate = double(out.copy_lines) / double(out.copy_cycles);
    if (int(out.copy_lines) != run.moving * setup.bucket_lines()) {
      tb.fail("CNT_MIG_LINES grew by " + std::to_string(out.copy_lines));
    }
  }
  while (tb.cycle < start + window && tb.ok()) tb.step();
  tb.on_cycle = nullptr;
  tb.drain();
  tb.final_checks();
  for (const auto& f : tb.failures) problems.push_back(std::string(migrate ? "with" : "without") + " migration: " + f);
  for (int p = 0; p < kNumPorts; p++) {
    out.r_rate[p] = double(tb.hosts[size_t(p)]->window_r_beats) / double(window);
    out.w_rate[p] = double(tb.hosts[size_t(p)]->window_w_beats) / double(window);
  }
  return out;
}

void test_rate_cap(TopBench& tb, TestResult& result) {
  result.notes.push_back(page_policy());
  std::vector<std::string> problems;
  RateRun idle = rate_run(tb.seed, true, false, problems);
  RateRun plain = rate_run(tb.seed, false, true, problems);
  RateRun loaded = rate_run(tb.seed, true, true, problems);
  for (const auto& p : problems) tb.fail(p);
  if (!tb.ok()) return;

  const bool copy_met = idle.copy_rate > 0 && loaded.copy_rate > 0 && idle.copy_rate <= 0.10 && loaded.copy_rate <= 0.10;
  report(tb, result, copy_met,
         "migration copy traffic no more than 10% of one port (0.10 lines per cycle), reset rate cap",
         fixed(idle.copy_rate, 4) + " lines per cycle idle (" + std::to_string(idle.copy_lines) + " lines in " +
             std::to_string(idle.copy_cycles) + " cycles), " + fixed(loaded.copy_rate, 4) + " under full host load");
  double r_plain = 0, w_plain = 0, r_loaded = 0, w_loaded = 0;
  std::string ports;
  for (int p = 0; p < kNumPorts; p++) {
    r_plain += plain.r_rate[p];
    w_plain += plain.w_rate[p];
    r_loaded += loaded.r_rate[p];
    w_loaded += loaded.w_rate[p];
    ports += " port " + std::to_string(p) + " R " + fixed(plain.r_rate[p]) + "->" + fixed(loaded.r_rate[p]) + " W " +
             fixed(plain.w_rate[p]) + "->" + fixed(loaded.w_rate[p]) + ";";
  }
  const double r_loss = r_plain - r_loaded, w_loss = w_plain - w_loaded;
  // a clear gain with the migration running means the two runs did not see the same load
  const bool comparable = r_loss > -0.05 && w_loss > -0.05;
  report(tb, result, comparable && r_loss <= 0.10 && w_loss <= 0.10,
         "host bandwidth lost to the migration no more than 10% of one port",
         std::string(comparable ? "" : "runs not comparable, ") + "R " + fixed(r_loss) + " and W " + fixed(w_loss) +
             " beats per cycle over all ports (" +
             fixed(100.0 * r_loss / std::max(r_plain, 1e-9), 1) + "% and " +
             fixed(100.0 * w_loss / std::max(w_plain, 1e-9), 1) + "%);" + ports);
}

// AUTOMATIC MODE
// Next table of region 0 under the rebalancer rules: up to step entries from the source stack, the
// lowest-indexed first, each to the lowest slot of the target budget that the region does not use.
std::vector<TlmEntry> rebalance_once(const std::vector<TlmEntry>& table, int source, int target, int moves,
                                     int target_budget) {
  std::vector<TlmEntry> next = table;
  std::vector<bool> used(kSlotsPerStack, false);
  for (const TlmEntry& e : table) {
    if (e.stack == target) used[size_t(e.slot)] = true;
  }
  const int budget = std::min(target_budget, kSlotsPerStack);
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

bool tables_equal(const std::vector<TlmEntry>& a, const std::vector<TlmEntry>& b) {
  if (a.size() != b.size()) return false;
  for (size_t i = 0; i < a.size(); i++) {
    if (!same_entry(a[i], b[i])) return false;
  }
  return true;
}

int stack_count(const std::vector<TlmEntry>& table, int stack) {
  int n = 0;
  for (const TlmEntry& e : table) n += e.stack == stack;
  return n;
}

std::string table_diff(const std::vector<TlmEntry>& seen, const std::vector<TlmEntry>& expected) {
  std::string text;
  for (int i = 0; i < kTableEntries; i++) {
    if (same_entry(seen[size_t(i)], expected[size_t(i)])) continue;
    text += " [" + std::to_string(i) + "] " + std::to_string(seen[size_t(i)].stack) + "/" +
            std::to_string(seen[size_t(i)].slot) + " expected " + std::to_string(expected[size_t(i)].stack) + "/" +
            std::to_string(expected[size_t(i)].slot);
    if (text.size() > 200) break;
  }
  return text;
}

// Follows the rebalancer through an expected sequence of tables. Each table read must be one of
// them, at or after the last one seen, and the run ends once the last one has been reached.
bool follow_rebalancer(TopBench& tb, const std::vector<std::vector<TlmEntry>>& sequence, uint64_t limit,
                       int& migrations) {
  size_t position = 0;
  const uint64_t begin = tb.cycle;
  while (tb.ok() && position + 1 < sequence.size()) {
    if (tb.cycle - begin > limit) {
      tb.fail("rebalancer reached step " + std::to_string(position) + " of " + std::to_string(sequence.size() - 1) +
              " in " + std::to_string(limit) + " cycles");
      return false;
    }
    tb.run(200);
    if (raw_read(tb, kRegMigStatus) & 1) continue;
    std::vector<TlmEntry> seen(kTableEntries);
    for (int i = 0; i < kTableEntries; i++) seen[size_t(i)] = entry_of_word(raw_read(tb, table_addr(0, i)));
    size_t match = position;
    while (match < sequence.size() && !tables_equal(seen, sequence[match])) match++;
    if (match == sequence.size()) {
      tb.fail("TABLE[0] after step " + std::to_string(position) + " matches no expected table:" +
              table_diff(seen, position + 1 < sequence.size() ? sequence[position + 1] : sequence[position]));
      return false;
    }
    migrations += int(match - position);
    position = match;
  }
  return tb.ok();
}

// With wide set, both budgets are 128 and every entry starts in slots 64 to 127 (stack 0 at 96 and
// up, stack 1 at 64 and up). The lowest unused slot of the cool stack is then 0, while a rebalancer
// that dropped slot bit 6 would see slots 0 to 31 of stack 1 in use and pick 32 and up.
void auto_hot_run(TopBench& tb, TestResult& result, bool wide) {
  tb.power_up();
  const int budget = wide ? kSlotsPerStack : 64;
  MigSetup setup = mig_setup(tb, 10, true, {budget, budget});
  if (wide) {
    for (int i = 0; i < kTableEntries; i++) {
      setup.layout.regions[0].table[i] = {i % 2, (i % 2 ? 64 : 96) + i / 2};
    }
  }
  tb.program(setup.layout);
  prefill_region(tb, setup, 800);
  const int step = 4, floor = 16, interval = 512;
  tb.apb_write(kRegRebalCtrl, uint32_t(step) | (uint32_t(floor) << 8));
  tb.apb_write(kRegRebalInterval, uint32_t(interval));
  tb.apb_sync();

  RegionTraffic traffic(tb, setup, dv_seed("auto_hot", tb.seed));
  tb.on_cycle = [&traffic] { traffic.cycle(); };
  traffic.on = true;

  // hot phase: stack 0 loses step entries per visit down to the floor
  std::vector<std::vector<TlmEntry>> hot_sequence = {current_table(tb, 0)};
  while (true) {
    const std::vector<TlmEntry>& last = hot_sequence.back();
    const int moves = std::min(step, stack_count(last, 0) - floor);
    if (moves <= 0) break;
    hot_sequence.push_back(rebalance_once(last, 0, 1, moves, budget));
  }
  tb.temp[0].set(230);
  tb.temp[1].set(100);
  tb.run(20);
  tb.apb_write(kRegCtrl, 3);
  tb.apb_sync();
  int migrations = 0;
  follow_rebalancer(tb, hot_sequence, uint64_t(hot_sequence.size()) * 4000 + 8000, migrations);
  const int hot_migrations = migrations;
  tb.run(3 * uint64_t(interval));
  if (raw_read(tb, kRegMigStatus) & 1) tb.fail("a migration started below the floor share");

  // cool phase: entries return toward the home shares of 32 and 32
  std::vector<std::vector<TlmEntry>> cool_sequence = {hot_sequence.back()};
  while (true) {
    const std::vector<TlmEntry>& last = cool_sequence.back();
    const int over = stack_count(last, 1) - setup.layout.regions[0].home[kNumStacks - 1];
    const int under = setup.layout.regions[0].home[0] - stack_count(last, 0);
    const int moves = std::min(step, std::min(over, under));
    if (moves <= 0) break;
    cool_sequence.push_back(rebalance_once(last, 1, 0, moves, budget));
  }
  tb.temp[0].set(100);
  follow_rebalancer(tb, cool_sequence, uint64_t(cool_sequence.size()) * 4000 + 8000, migrations);
  tb.run(3 * uint64_t(interval));

  traffic.on = false;
  tb.apb_write(kRegCtrl, 1);
  tb.drain();
  tb.on_cycle = nullptr;
  const std::vector<TlmEntry>& final_table = cool_sequence.back();
  for (int i = 0; i < kTableEntries; i++) tb.tlm.regs.cfg.table[0][i] = final_table[size_t(i)];
  for (int i = 0; i < kTableEntries; i++) tb.apb_read(table_addr(0, i));
  tb.apb_sync();
  read_back_region(tb, setup);
  tb.check_counters();
  result.notes.push_back(std::to_string(hot_migrations) + " migrations while hot, " +
                         std::to_string(migrations - hot_migrations) + " back, " + std::to_string(traffic.issued) +
                         " host bursts");
}

void test_auto_hot(TopBench& tb, TestResult& result) { auto_hot_run(tb, result, false); }
void test_auto_hot_wide(TopBench& tb, TestResult& result) { auto_hot_run(tb, result, true); }

// SMALL BUILD SOFTWARE MIGRATION
void test_sw(TopBench& tb, TestResult& result) {
  tb.power_up();
  MigSetup setup = mig_setup(tb, 11, false);
  tb.program(setup.layout);
  prefill_region(tb, setup, 900);
  RegionTraffic traffic(tb, setup, dv_seed("small_sw", tb.seed));
  tb.on_cycle = [&traffic] { traffic.cycle(); };
  int moved = 0;
  for (int round = 0; round < 3 && tb.ok(); round++) {
    load_staging(tb, 0, plan_move(tb, setup, pick_buckets(tb, setup, 4)), true);
    traffic.on = true;
    tb.run(300);
    MigRun run;
    start_migration(tb, run);
    wait_migration(tb, run, 200000, 32);
    check_migration_done(tb, run, setup);
    moved += run.moving;
    traffic.on = false;
    tb.drain();
  }
  tb.on_cycle = nullptr;
  read_back_region(tb, setup);
  tb.check_counters();
  result.notes.push_back(std::to_string(moved) + " buckets moved between slots of the one stack, " +
                         std::to_string(traffic.issued) + " host bursts");
}

// REGISTRY
const int kLarge = 1, kSmall = 2;

struct TestEntry {
  const char* name;
  TestFunction function;
  int builds;
  bool standalone;  // builds its own benches
  uint64_t min_compared = 1;  // read beats to compare against the model, 0 where no read meets written data
};

const std::vector<TestEntry>& registry() {
  static const std::vector<TestEntry> tests = {
      {"eight_buckets", test_eight_buckets, kLarge, false},
      {"same_cycle_rw", test_same_cycle_rw, kLarge | kSmall, false},
      {"pointer_sweep", test_pointer_sweep, kLarge | kSmall, false},
      {"swap_tail", test_swap_tail, kLarge | kSmall, false},
      {"hot_at_postpone_limit", test_hot_at_postpone_limit, kLarge | kSmall, false},
      {"swap_region_full", test_swap_region_full, kLarge | kSmall, false},
      {"two_bucket_swap", test_two_bucket_swap, kLarge | kSmall, false},
      {"staging_write_busy", test_staging_write_busy, kLarge | kSmall, false},
      {"reset_during", test_reset_during, kLarge | kSmall, false},
      {"rate_cap", test_rate_cap, kLarge | kSmall, true},
      {"auto_hot", test_auto_hot, kLarge, false},
      {"auto_hot_wide", test_auto_hot_wide, kLarge, false},
      {"sw", test_sw, kSmall, false},
  };
  return tests;
}

}  // namespace

int main(int argc, char** argv) {
  std::string only;
  uint64_t seed = 1;
  parse_bench_args(argc, argv);
  const int build = kNumStacks > 1 ? kLarge : kSmall;
  const std::string prefix = build == kLarge ? "top_mig_" : "top_mig_small_";
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) only = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
    if (arg == "+long") long_run = true;
    if (arg == "+list") {
      for (const auto& t : registry()) {
        if (t.builds & build) std::printf("%s\n", t.name);
      }
      for (const auto& t : extra_tests()) {
        if (t.builds & build) std::printf("%s\n", t.name);
      }
      return 0;
    }
  }
  std::vector<TestEntry> tests = registry();
  for (const auto& t : extra_tests()) {
    tests.push_back(
        {t.name, [t](TopBench& tb, TestResult& result) { t.function(tb, result.notes); }, t.builds, t.standalone,
         t.min_compared});
  }
  int passed = 0, failed = 0;
  for (const auto& t : tests) {
    if (!(t.builds & build)) continue;
    if (!only.empty() && only != t.name) continue;
    const auto begin = std::chrono::steady_clock::now();
    const TlmBeatCounts beats_before = tlm_process_beats();
    TopBench tb(prefix + t.name, seed);
    TestResult result;
    t.function(tb, result);
    if (!t.standalone) tb.final_checks();
    const TlmBeatCounts beats = tlm_process_beats().since(beats_before);
    if (beats.compared < t.min_compared) {
      tb.fail("only " + std::to_string(beats.compared) + " read beats of the test were compared against the model, "
              "expected at least " + std::to_string(t.min_compared));
    }
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
    std::string notes;
    for (const auto& n : result.notes) notes += "; " + n;
    notes += "; " + beats.text();
    if (tb.ok()) {
      std::printf("PASS %s%s seed=%llu cycles=%llu time=%.1fs%s\n", prefix.c_str(), t.name, (unsigned long long)seed,
                  (unsigned long long)tb.cycle, seconds, notes.c_str());
      passed++;
    } else {
      std::string reason = tb.failures.front();
      if (reason.size() > 160) reason = reason.substr(0, 160) + "...";
      std::printf("FAIL %s%s %s (seed=%llu cycles=%llu time=%.1fs%s)\n", prefix.c_str(), t.name, reason.c_str(),
                  (unsigned long long)seed, (unsigned long long)tb.cycle, seconds, notes.c_str());
      for (const auto& f : tb.failures) std::printf("    %s\n", f.c_str());
      failed++;
    }
    std::fflush(stdout);
  }
  if (!only.empty() && passed + failed == 0) {
    std::printf("FAIL %s%s no such test in this build\n", prefix.c_str(), only.c_str());
    failed++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
