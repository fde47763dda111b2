#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vhbc_rebal_tb.h"
#include "dv_rand.h"
#include "verilated.h"
#include "visit_model.h"
#include "walk_model.h"

#ifndef BUILD_NAME
#define BUILD_NAME "large"
#endif

namespace {

using walk::Entry;
using walk::kEntries;
using walk::kMaxStacks;
using walk::kRegions;
using walk::Table;

const int kThermLatency = 4;    // cycles from a code at the pins to the hot flag
const int kGroupGap = 4;        // cycles that join a report to the writes of the same visit
const int kDecide = 100;        // wait margin for a visit's decision, which comes 65 cycles in
const int kReportVisit = 66;    // cycles of a visit that reports a full target
const int kVisitSlack = 172;    // that, 64 staging writes and the start
const int kAbandonAfter = 200;  // cycles without a write before an unfinished visit counts as dropped
const int kSwapTail = 2;        // engine cycles with busy set after the swap
const int kCheckCycles = 70;    // busy time of a start check
const uint8_t kCold = 100;
const uint8_t kWarm = 184;  // between the low mark and the threshold
const uint8_t kHot = 230;

// THERM_CTRL at its reset values
const int kThreshold = 192;
const int kHysteresis = 16;

bool next_hot(bool hot, int code) {
  if (code > kThreshold) return true;
  if (code < std::max(kThreshold - kHysteresis, 0)) return false;
  return hot;
}

std::string entry_text(const Entry& e) { return std::to_string(e.stack) + "/" + std::to_string(e.slot); }

std::string table_diff(const Table& seen, const Table& expected) {
  std::string text;
  for (int i = 0; i < kEntries && text.size() < 160; i++) {
    if (seen[size_t(i)] == expected[size_t(i)]) continue;
    text += " [" + std::to_string(i) + "] " + entry_text(seen[size_t(i)]) + " expected " +
            entry_text(expected[size_t(i)]);
  }
  return text;
}

// Table with count0 entries on stack 0, the rest on stack 1, at distinct slots below each budget.
// Entries are interleaved at random, and slots are the lowest or scattered.
Table make_table(DvRandom& rng, int count0, const walk::RegionSetup& setup, bool scatter, int stacks) {
  Table table;
  std::vector<int> order(kEntries);
  for (int i = 0; i < kEntries; i++) order[size_t(i)] = i;
  for (int i = kEntries - 1; i > 0; i--) std::swap(order[size_t(i)], order[rng.below(uint64_t(i + 1))]);
  std::vector<int> slots[kMaxStacks];
  for (int s = 0; s < stacks; s++) {
    const int limit = std::min(setup.budget[s], walk::kSlots);
    for (int slot = 0; slot < limit; slot++) slots[s].push_back(slot);
    if (scatter) {
      for (int i = int(slots[s].size()) - 1; i > 0; i--) std::swap(slots[s][size_t(i)], slots[s][rng.below(uint64_t(i + 1))]);
    }
  }
  int used[kMaxStacks] = {0, 0};
  for (int k = 0; k < kEntries; k++) {
    const int stack = (stacks < 2 || k < count0) ? 0 : 1;
    const int i = order[size_t(k)];
    if (used[stack] >= int(slots[stack].size())) {
      std::fprintf(stderr, "make_table: %d slots on stack %d cannot hold its entries\n", int(slots[stack].size()), stack);
      std::abort();
    }
    table[size_t(i)] = {stack, slots[stack][size_t(used[stack]++)]};
  }
  return table;
}

int walk_moves(const Table& table, const Table& staging) {
  int n = 0;
  for (int i = 0; i < kEntries; i++) n += staging[size_t(i)] != table[size_t(i)];
  return n;
}

// THE BENCH
class Bench {
 public:
  std::string name;
  DvRandom rng;
  int stacks = 0;
  int64_t cycle = 0;
  std::vector<std::string> failures;
  std::vector<std::string> notes;

  // INPUTS
  walk::State state;  // auto mode, step, floor, regions and current tables; hot flags are the model's
  int interval = 4096;
  bool rst_n = true;
  uint8_t pins[kMaxStacks] = {kCold, kCold};

  // ENGINE EMULATION
  int busy_min = kCheckCycles + 10;
  int busy_max = 300;
  bool engine_busy = false;
  int64_t busy_start = 0;
  int64_t busy_until = -1;
  int64_t swap_at = -1;
  int swap_region = 0;
  Table swap_table;
  Table staging;
  int mig_region = 0;

  // OBSERVED
  int visits_moved = 0;
  int visits_reported = 0;
  int entries_moved = 0;
  int visits_dropped = 0;
  int writes_seen = 0;
  std::vector<int64_t> report_cycles;
  std::map<int, int> moves_by_region;

  std::function<void()> on_cycle;
  bool trace = std::getenv("REBAL_TRACE") != nullptr;

  Bench(const std::string& test_name, uint64_t seed) : name(test_name), rng(dv_seed(test_name, seed)) {
    context_.reset(new VerilatedContext);
    context_->randReset(2);
    context_->randSeed(int(dv_seed(test_name, seed) & 0x7FFFFFFF));
    context_->fatalOnError(false);
    dut_.reset(new Vhbc_rebal_tb(context_.get(), "top"));
    dut_->clk = 0;
    dut_->rst_n = 1;
    dut_->eval();
    stacks = int(dut_->build_num_stacks);
    if (stacks < 1 || stacks > kMaxStacks) {
      fail("the build reports " + std::to_string(stacks) + " stacks");
      stacks = 1;
    }
    state.stacks = stacks;
    for (int r = 0; r < kRegions; r++) {
      for (int i = 0; i < kEntries; i++) state.table[r][size_t(i)] = {stacks > 1 ? i % 2 : 0, stacks > 1 ? i / 2 : i};
    }
    for (Entry& e : staging) e = {};
    changed();
  }

  ~Bench() { dut_->final(); }

  bool ok() const { return failures.empty() && context_->errorCount() == 0 && !context_->gotFinish(); }

  void fail(const std::string& text) {
    if (failures.size() < 12) failures.push_back("cycle " + std::to_string(cycle) + ": " + text);
  }

  // STIMULUS
  // Every change of an input of the walk goes through these, so the visit check knows which
  // inputs each visit may have seen.
  void changed() { dirty_ = true; }

  void disturb() {
    last_disturb_ = cycle;
    changed();
  }

  void set_auto(bool on) {
    if (on == state.auto_on) return;
    state.auto_on = on;
    if (on) auto_rise_ = cycle;
    disturb();
  }

  void set_walk(int step, int floor) {
    state.step = step;
    state.floor = floor;
    disturb();
  }

  void set_interval(int value) {
    interval = value;
    disturb();
  }

  void set_region(int r, const walk::RegionSetup& setup) {
    state.region[r] = setup;
    disturb();
  }

  // REGION_CFG of the region under migration is refused while the migration runs, so software
  // waits for the engine before it disables that region.
  void enable_region(int r, bool on) {
    if (!on && state.region[r].enable) {
      while (engine_busy && swap_region == r && ok()) step();
    }
    state.region[r].enable = on;
    disturb();
  }

  // Tables of an enabled region cannot be written, so the region is disabled around the write.
  void set_table(int r, const Table& table) {
    if (state.region[r].enable) fail("bench wrote the table of enabled region " + std::to_string(r));
    state.table[r] = table;
    changed();
  }

  // Holds each code at least three cycles, as the source rules require, and returns once the code
  // has reached the hot flag.
  void set_temp(int stack, uint8_t code) {
    set_pins(stack, code);
    run(kThermLatency + 1);
  }

  void set_temps(uint8_t code0, uint8_t code1) {
    set_pins(0, code0);
    set_pins(1, code1);
    run(kThermLatency + 1);
  }

  void set_pins(int stack, uint8_t code) {
    if (stack >= stacks || pins[stack] == code) return;
    while (cycle - pin_change_[stack] < 3 && ok()) step();
    pins[stack] = code;
    pin_change_[stack] = cycle;
  }

  // A software migration, started while automatic mode was off, that may swap one table at its end.
  void software_migration(int length, int region, const Table* table) {
    if (engine_busy) return;
    engine_busy = true;
    busy_start = cycle;
    busy_until = cycle + length - 1;
    swap_at = table ? busy_until - kSwapTail + 1 : -1;
    swap_region = region;
    if (table) swap_table = *table;
    external_busy_ = true;
    disturb();
  }

  // The codes at the pins count as changed at the first edge out of reset, so they are held until
  // they have reached the hot flags.
  void reset(int length) {
    rst_n = false;
    run(length);
    rst_n = true;
    disturb();
    pin_change_[0] = pin_change_[1] = cycle;
    run(kThermLatency + 2);
  }

  // Powers up with every stack cold and automatic mode off, then waits until the codes are taken.
  void power_up() {
    pins[0] = pins[1] = kCold;
    reset(3);
  }

  // RUN
  void step() {
    Vhbc_rebal_tb& top = *dut_;

    // ENGINE
    if (engine_busy && cycle == swap_at) {
      state.table[swap_region] = swap_table;
      changed();
    }
    if (engine_busy && cycle > busy_until) {
      engine_busy = false;
      busy_fall_ = cycle;
      if (external_busy_) disturb();
      external_busy_ = false;
    }
    if (!rst_n) {
      engine_busy = false;
      external_busy_ = false;
      for (Entry& e : staging) e = {};
      mig_region = 0;
    }

    // HOT FLAG MODEL
    // A code at the pins in cycle c is seen in the flag and the code from cycle c + 4.
    pin_history_.push_back({pins[0], pins[1]});
    if (pin_history_.size() > kThermLatency + 1) pin_history_.pop_front();
    if (!rst_n) {
      since_reset_ = 0;
      for (int s = 0; s < kMaxStacks; s++) {
        model_code_[s] = 0;
        model_hot_[s] = false;
      }
    } else {
      since_reset_++;
      if (since_reset_ > kThermLatency) {
        for (int s = 0; s < stacks; s++) {
          model_code_[s] = pin_history_.front()[size_t(s)];
          model_hot_[s] = next_hot(model_hot_[s], model_code_[s]);
        }
      }
    }
    for (int s = 0; s < kMaxStacks; s++) {
      if (state.hot[s] != model_hot_[s]) {
        state.hot[s] = model_hot_[s];
        disturb();
      }
    }
    if (dirty_) {
      history_.push_back({cycle, state});
      dirty_ = false;
    }

    // DRIVE
    top.rst_n = rst_n;
    top.temperature = uint16_t(pins[0] | (uint16_t(stacks > 1 ? pins[1] : 0) << 8));
    top.hot_threshold = kThreshold;
    top.hysteresis = kHysteresis;
    top.auto_enable = state.auto_on;
    top.step = uint8_t(state.step);
    top.floor_share = uint8_t(state.floor);
    top.interval = uint32_t(interval);
    uint32_t enable = 0;
    for (int r = 0; r < kRegions; r++) enable |= uint32_t(state.region[r].enable) << r;
    top.region_enable = uint8_t(enable);
    for (int w = 0; w < 4; w++) {
      uint32_t budget = 0, home = 0;
      for (int k = 0; k < 4; k++) {
        const int r = (4 * w + k) / 2, s = k % 2;
        const bool present = s < stacks;
        budget |= uint32_t(present ? state.region[r].budget[s] & 0xFF : 0) << (8 * k);
        home |= uint32_t(present ? state.region[r].home[s] & 0x7F : 0) << (8 * k);
      }
      top.stack_budget[w] = budget;
      top.stack_home[w] = home;
    }
    for (int r = 0; r < kRegions; r++) {
      for (int i = 0; i < kEntries; i += 4) {
        uint32_t word = 0;
        for (int k = 0; k < 4; k++) {
          const Entry& e = state.table[r][size_t(i + k)];
          word |= uint32_t((e.stack << 7) | (e.slot & 0x7F)) << (8 * k);
        }
        top.cur_table[size_t((r * kEntries + i) / 4)] = word;
      }
    }
    top.mig_busy = engine_busy;
    driven_auto_ = state.auto_on;
    driven_busy_ = engine_busy;
    top.clk = 0;
    top.eval();
    context_->timeInc(1);

    // SAMPLE
    const bool write = top.table_wr_valid;
    const bool start = top.auto_start;
    const bool report = top.evt_noslot;
    walk::Ports seen;
    seen.write = write;
    seen.region = top.table_wr_region;
    seen.index = top.table_wr_index;
    seen.entry = {int(top.table_wr_stack), int(top.table_wr_slot)};
    seen.start = start;
    seen.report = report;
    const std::string timing = visits_.step(cycle, {!rst_n, driven_busy_, interval, &state}, seen);
    if (!timing.empty()) fail("visit timing: " + timing);
    for (int s = 0; s < stacks; s++) {
      const bool hot = (top.hot >> s) & 1;
      const int code = (top.temp_code >> (8 * s)) & 0xFF;
      if (rst_n && (hot != model_hot_[s] || code != model_code_[s]) && hot_errors_++ < 3) {
        fail("stack " + std::to_string(s) + " hot " + std::to_string(hot) + " code " + std::to_string(code) +
             ", expected hot " + std::to_string(model_hot_[s]) + " code " + std::to_string(model_code_[s]));
      }
    }
    if (rst_n) {
      monitor(write, start, report, top);
    } else {
      visit_.open = false;
      last_end_ = cycle;
    }
    if (on_cycle) on_cycle();

    // EDGE
    if (rst_n && write && top.table_wr_to_staging) {
      staging[top.table_wr_index] = {int(top.table_wr_stack), int(top.table_wr_slot)};
      mig_region = top.table_wr_region;
    }
    if (rst_n && start && !engine_busy) begin_migration();
    if (!rst_n) reset_release_ = cycle + 1;
    prev_auto_ = driven_auto_;
    prev_busy_ = driven_busy_;
    prev_rst_n_ = rst_n;
    top.clk = 1;
    top.eval();
    context_->timeInc(1);
    cycle++;
    prune_history();
  }

  void run(int64_t cycles) {
    for (int64_t i = 0; i < cycles && ok(); i++) step();
  }

  bool run_until(const std::function<bool()>& done, int64_t limit, const std::string& what) {
    for (int64_t i = 0; i < limit && ok(); i++) {
      step();
      if (done()) return true;
    }
    if (ok()) fail("timed out after " + std::to_string(limit) + " cycles waiting for " + what);
    return false;
  }

  // Runs until the engine is idle and no visit is open.
  void settle(int64_t limit) {
    run_until([this] { return !engine_busy && !visit_.open; }, limit, "the walk to go idle");
  }

  int enabled_count() const {
    int n = 0;
    for (int r = 0; r < kRegions; r++) n += state.region[r].enable;
    return n;
  }

  // Lets the walk run until every region given rests, with the hot flags as they are, and checks
  // that each rests at the table the model reaches by repeating its visit, in as many visits.
  // Returns the number of visits that moved.
  int walk_to_rest(const std::vector<int>& regions, int64_t limit_per_visit) {
    if (!ok()) return 0;
    struct Final {
      Table table;
      int visits = 0;
    };
    std::map<int, Final> finals;
    std::map<int, int> before;
    int total = 0;
    for (int r : regions) {
      walk::State model = state;
      Final f{state.table[r], 0};
      for (;;) {
        model.table[r] = f.table;
        const walk::Outcome o = walk::decide(model, r);
        if (o.moves == 0) break;
        f.table = walk::apply_moves(f.table, model.region[r], o.source, o.target, o.moves);
        f.visits++;
      }
      finals[r] = f;
      before[r] = moves_by_region[r];
      total += f.visits;
    }
    auto rested = [&] {
      if (engine_busy) return false;
      for (int r : regions) {
        if (state.table[r] != finals[r].table) return false;
      }
      return true;
    };
    const int64_t limit = limit_per_visit * (total + 1) * std::max(enabled_count(), 1);
    const size_t failures_before = failures.size();
    const std::string what = std::to_string(regions.size()) + " regions to rest after " + std::to_string(total) + " visits";
    const bool done = run_until(rested, limit, what);

    // A walk stopped by another failed check is short of rest for that reason alone
    if (!done && (failures.size() == failures_before || failures.back().find("timed out after") == std::string::npos)) {
      return total;
    }
    for (int r : regions) {
      const Final& f = finals[r];
      if (state.table[r] != f.table) {
        const walk::RegionSetup& rs = state.region[r];
        fail("region " + std::to_string(r) + " (budgets " + std::to_string(rs.budget[0]) + " and " +
             std::to_string(rs.budget[1]) + ", home shares " + std::to_string(rs.home[0]) + " and " +
             std::to_string(rs.home[1]) + ") after " + std::to_string(moves_by_region[r] - before[r]) +
             " visits:" + table_diff(state.table[r], f.table));
        if (trace) {
          std::printf("  region %d step %d floor %d hot %d %d table:", r, state.step, state.floor, state.hot[0], state.hot[1]);
          for (const Entry& e : state.table[r]) std::printf(" %s", entry_text(e).c_str());
          std::printf("\n");
        }
      } else if (moves_by_region[r] - before[r] != f.visits) {
        fail("region " + std::to_string(r) + " took " + std::to_string(moves_by_region[r] - before[r]) +
             " visits to a table the model reaches in " + std::to_string(f.visits));
      }
    }
    return total;
  }

  int walk_to_rest(int r, int64_t limit_per_visit) { return walk_to_rest(std::vector<int>{r}, limit_per_visit); }

  // Checks that nothing at all happens for the given number of intervals.
  void expect_quiet(int intervals, const std::string& what) {
    const int before = visits_moved + visits_reported;
    run(int64_t(intervals) * interval + kVisitSlack);
    if (ok() && visits_moved + visits_reported != before) {
      fail(what + ": " + std::to_string(visits_moved + visits_reported - before) + " visits acted");
    }
  }

  bool quiet_now() const { return !engine_busy && !visit_.open; }
  bool visit_open() const { return visit_.open; }

  // DROPS
  walk::DropPoint drop_point() const { return visits_.point(cycle); }
  int visit_region() const { return visits_.region(); }
  int drops(int kind) const { return visits_.drops(kind); }

  int drops_at(walk::DropPoint point) const {
    int n = 0;
    for (int k = 0; k < walk::kDropKinds; k++) n += walk::drop_point(k) == point ? visits_.drops(k) : 0;
    return n;
  }

  std::string drop_note() const {
    std::string text;
    for (int k = 0; k < walk::kDropKinds; k++) {
      if (visits_.drops(k) == 0) continue;
      text += std::string(text.empty() ? "drops at " : ", ") + walk::drop_name(k) + " " +
              std::to_string(visits_.drops(k));
    }
    return text;
  }

  // Steps until the coming cycle is the given point of a visit, passing over skip such cycles
  // first. The caller can then drop the visit in that cycle.
  bool reach(walk::DropPoint point, int skip, int64_t limit) {
    for (int64_t i = 0; i < limit && ok(); i++) {
      if (drop_point() == point && skip-- == 0) return true;
      step();
    }
    return false;
  }

 private:
  struct Visit {
    bool open = false;
    int64_t first = 0;
    int64_t last = 0;
    int64_t window_from = 0;
    int region = -1;
    bool wrote = false;
    std::array<bool, kEntries> written{};
    int writes = 0;
    Table entries;
    int reports = 0;
    bool started = false;
    int64_t start_cycle = 0;
    Table start_table;
  };

  struct Snapshot {
    int64_t from;
    walk::State state;
  };

  // MONITOR
  void monitor(bool write, bool start, bool report, Vhbc_rebal_tb& top) {
    const bool any = write || start || report;
    if (any && !prev_auto_) fail("rebalancer output with automatic mode off in the cycle before");
    if (any && prev_busy_) fail("rebalancer output while a migration runs");
    if (any && !prev_rst_n_) fail("rebalancer output in the first cycle out of reset");
    if (start && !driven_auto_) fail("migration started with automatic mode off in its own cycle");
    if (start && visit_.open && visit_.wrote && !state.region[visit_.region].enable) {
      fail("migration of region " + std::to_string(visit_.region) + " started in a cycle with the region disabled");
    }

    // close a visit whose last event is behind it
    if (visit_.open && !write && !start && !report) {
      if (visit_.started && cycle - visit_.start_cycle > kGroupGap) close_visit();
      else if (!visit_.wrote && cycle - visit_.last > kGroupGap) close_visit();
      else if (visit_.wrote && !visit_.started && cycle - visit_.last > kAbandonAfter) {
        if (last_disturb_ >= visit_.first - 1 || busy_fall_ > visit_.first) {
          visits_dropped++;
          visit_.open = false;
          last_end_ = cycle;
        } else {
          fail("visit of region " + std::to_string(visit_.region) + " stopped after " +
               std::to_string(visit_.writes) + " of 64 staging writes");
          visit_.open = false;
        }
      }
    }

    if (write) {
      writes_seen++;
      const int region = top.table_wr_region;
      const int index = top.table_wr_index;
      if (!top.table_wr_to_staging) fail("table write to the current table of region " + std::to_string(region));
      if (int(top.table_wr_stack) >= stacks) fail("staging entry on stack " + std::to_string(int(top.table_wr_stack)));
      if (visit_.open && (visit_.started || !visit_.wrote)) {
        if (visit_.started || cycle - visit_.last > kGroupGap) close_visit();
      }
      if (visit_.open && visit_.wrote && (region != visit_.region || visit_.written[size_t(index)])) {
        if (last_disturb_ >= visit_.first - 1) {
          visits_dropped++;
          visit_.open = false;
        } else {
          fail(region != visit_.region ? "staging write for region " + std::to_string(region) +
                                             " inside a visit of region " + std::to_string(visit_.region)
                                       : "staging entry " + std::to_string(index) + " written twice in one visit");
          visit_.open = false;
        }
      }
      if (!visit_.open) open_visit();
      visit_.wrote = true;
      visit_.region = region;
      visit_.written[size_t(index)] = true;
      visit_.writes++;
      visit_.entries[size_t(index)] = {int(top.table_wr_stack), int(top.table_wr_slot)};
      visit_.last = cycle;
    }

    if (start) {
      if (!visit_.open || !visit_.wrote || visit_.started) {
        fail("migration started with no staging written since the last start");
      } else if (write) {
        fail("migration started in the cycle of a staging write");
      } else if (visit_.writes != kEntries) {
        fail("migration started after " + std::to_string(visit_.writes) + " of 64 staging writes");
      } else {
        visit_.started = true;
        visit_.start_cycle = cycle;
        visit_.start_table = state.table[visit_.region];
        visit_.last = cycle;
      }
      if (engine_busy) fail("migration started while the engine was busy");
    }

    if (report) {
      report_cycles.push_back(cycle);
      if (visit_.open && !visit_.started && !visit_.wrote && cycle - visit_.last > kGroupGap) close_visit();
      if (visit_.open && visit_.started && cycle - visit_.start_cycle > kGroupGap) close_visit();
      if (!visit_.open) open_visit();
      visit_.reports++;
      visit_.last = cycle;
    }
  }

  void open_visit() {
    visit_ = Visit();
    visit_.open = true;
    visit_.first = cycle;
    visit_.last = cycle;
    visit_.window_from = std::max({last_end_, busy_fall_, auto_rise_, reset_release_});
  }

  // States that held at some cycle from the window's start to now.
  std::vector<const walk::State*> window(int64_t from) const {
    std::vector<const walk::State*> result;
    for (size_t i = 0; i < history_.size(); i++) {
      const bool last = i + 1 == history_.size();
      if (!last && history_[i + 1].from <= from) continue;
      result.push_back(&history_[i].state);
    }
    return result;
  }

  void prune_history() {
    const int64_t keep = std::min(visit_.open ? visit_.window_from : cycle,
                                  std::max({last_end_, busy_fall_, auto_rise_, reset_release_}));
    while (history_.size() > 1 && history_[1].from <= keep) history_.pop_front();
  }

  void close_visit() {
    Visit v = visit_;
    if (trace) {
      std::printf("  visit %lld..%lld region %d writes %d start %lld reports %d busy fall %lld\n", (long long)v.first,
                  (long long)v.last, v.region, v.writes, v.started ? (long long)v.start_cycle : -1LL, v.reports,
                  (long long)busy_fall_);
    }
    visit_.open = false;
    last_end_ = cycle;
    const std::vector<const walk::State*> states = window(v.window_from);
    walk::Seen seen;
    seen.wrote = v.started;
    seen.staging = v.entries;
    seen.reports = v.reports;
    if (v.wrote && !v.started) {
      fail("staging writes of region " + std::to_string(v.region) + " with no start");
      return;
    }

    std::string reason;
    bool matched = false;
    int moved = 0;
    if (seen.wrote) {
      for (const walk::State* s : states) {
        const std::string why = walk::judge(walk::decide(*s, v.region), s->table[v.region], s->region[v.region], seen);
        if (why.empty()) {
          matched = true;
          break;
        }
        if (reason.empty()) reason = why;
      }
      for (int i = 0; i < kEntries; i++) moved += v.entries[size_t(i)] != states.back()->table[v.region][size_t(i)];
      if (!matched) {
        fail("visit of region " + std::to_string(v.region) + ": " + reason);
        if (trace) {
          for (const walk::State* st : states) {
            const walk::RegionSetup& rs = st->region[v.region];
            std::printf("    state: hot %d %d step %d floor %d budget %d %d home %d %d counts %d %d enable %d: %s\n",
                        st->hot[0], st->hot[1], st->step, st->floor, rs.budget[0], rs.budget[1], rs.home[0], rs.home[1],
                        walk::count_on(st->table[v.region], 0), walk::count_on(st->table[v.region], 1), rs.enable,
                        walk::judge(walk::decide(*st, v.region), st->table[v.region], rs, seen).c_str());
          }
          for (int i = 0; i < kEntries; i++) {
            if (v.entries[size_t(i)] != states.back()->table[v.region][size_t(i)]) {
              std::printf("    [%d] %s -> %s\n", i, entry_text(states.back()->table[v.region][size_t(i)]).c_str(),
                          entry_text(v.entries[size_t(i)]).c_str());
            }
          }
        }
        return;
      }
      const std::string refused = walk::start_check(v.start_table, v.entries);
      if (!refused.empty()) fail("the engine would refuse the start: " + refused);
      if (trace) std::printf("    moved %d, %zu states in window from %lld\n", moved, states.size(), (long long)v.window_from);
      visits_moved++;
      entries_moved += moved;
      moves_by_region[v.region]++;
    } else {
      for (const walk::State* s : states) {
        for (int r = 0; r < kRegions && !matched; r++) {
          if (!s->region[r].enable) continue;
          matched = walk::judge(walk::decide(*s, r), s->table[r], s->region[r], seen).empty();
        }
      }
      if (!matched) {
        fail("no-free-slot report with no enabled region that has a full target and entries to move");
        return;
      }
      visits_reported++;
    }
  }

  void begin_migration() {
    const std::string refused = walk::start_check(state.table[mig_region], staging);
    const int length = refused.empty() ? int(rng.range(busy_min, busy_max)) : kCheckCycles;
    engine_busy = true;
    busy_start = cycle + 1;
    busy_until = cycle + length;
    swap_at = refused.empty() ? busy_until - kSwapTail + 1 : -1;
    swap_region = mig_region;
    swap_table = staging;
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vhbc_rebal_tb> dut_;
  std::deque<std::array<uint8_t, kMaxStacks>> pin_history_;
  int64_t pin_change_[kMaxStacks] = {-10, -10};
  int64_t since_reset_ = 0;
  int model_code_[kMaxStacks] = {0, 0};
  bool model_hot_[kMaxStacks] = {false, false};
  int hot_errors_ = 0;
  bool dirty_ = true;
  bool external_busy_ = false;
  bool driven_auto_ = false;
  bool driven_busy_ = false;
  bool prev_auto_ = false;
  bool prev_busy_ = false;
  bool prev_rst_n_ = true;
  int64_t last_disturb_ = 0;
  int64_t last_end_ = 0;
  int64_t busy_fall_ = 0;
  int64_t auto_rise_ = 0;
  int64_t reset_release_ = 0;
  std::deque<Snapshot> history_;
  Visit visit_;
  walk::VisitModel visits_;
};

// SETUPS
walk::RegionSetup region_setup(int budget0, int budget1, int home0, int home1) {
  walk::RegionSetup setup;
  setup.enable = false;
  setup.budget[0] = budget0;
  setup.budget[1] = budget1;
  setup.home[0] = home0;
  setup.home[1] = home1;
  return setup;
}

// Loads a region while it is disabled and enables it, as software must. Over APB the region stays
// disabled for well over the few cycles held here.
void load_region(Bench& tb, int r, const walk::RegionSetup& setup, const Table& table) {
  tb.enable_region(r, false);
  tb.run(3);
  walk::RegionSetup disabled = setup;
  disabled.enable = false;
  tb.set_region(r, disabled);
  tb.set_table(r, table);
  tb.run(3);
  tb.enable_region(r, true);
}

Table alternating() {
  Table table;
  for (int i = 0; i < kEntries; i++) table[size_t(i)] = {i % 2, i / 2};
  return table;
}

// Counts reports from now over the given number of turns and checks their period. One region
// reports and the others are quiet, so a turn is every region's interval, 65 cycles for each quiet
// visit and 66 for the reporting one, whose report cycle is counted. The period is returned.
int64_t expect_reports(Bench& tb, int turns, int regions, const std::string& what) {
  const int64_t expected = int64_t(regions) * std::max(tb.interval, 1) + 65 * int64_t(regions - 1) + kReportVisit;
  const size_t first = tb.report_cycles.size();
  tb.run(int64_t(turns) * expected + kDecide);
  const size_t seen = tb.report_cycles.size() - first;
  if (tb.ok() && int(seen) < turns) {
    tb.fail(what + ": " + std::to_string(seen) + " no-free-slot reports in " + std::to_string(turns) + " periods");
  }
  int64_t period = 0;
  for (size_t i = first + 1; i < tb.report_cycles.size() && tb.ok(); i++) {
    const int64_t gap = tb.report_cycles[i] - tb.report_cycles[i - 1];
    if (period == 0) period = gap;
    if (gap != expected) {
      tb.fail(what + ": reports " + std::to_string(gap) + " cycles apart, expected " + std::to_string(expected));
    }
  }
  return period;
}

// HOT STACK DOWN TO THE FLOOR AND BACK
// One region at a time, with step and floor shares that do not divide the distance, so the last
// visit of each phase moves fewer entries than the step.
void test_hot_to_floor(Bench& tb) {
  tb.power_up();
  tb.set_interval(500);
  tb.busy_min = 80;
  tb.busy_max = 240;
  struct Round {
    int step, floor, home0, budget0, budget1;
  };
  const Round rounds[] = {{3, 16, 32, 64, 64}, {4, 10, 28, 64, 100}, {7, 0, 40, 128, 200}, {1, 29, 32, 48, 48},
                          {64, 5, 20, 255, 90}, {0, 16, 32, 64, 64}, {5, 70, 32, 64, 64}};
  int moved = 0;
  for (const Round& round : rounds) {
    if (!tb.ok()) break;
    const int r = int(tb.rng.below(kRegions));
    tb.set_auto(false);
    tb.set_temps(kCold, kCold);
    tb.settle(4000);
    const walk::RegionSetup setup = region_setup(round.budget0, round.budget1, round.home0, kEntries - round.home0);
    load_region(tb, r, setup, make_table(tb.rng, round.home0, setup, tb.rng.chance(0.5), tb.stacks));
    tb.set_walk(round.step, round.floor);
    tb.set_auto(true);
    tb.expect_quiet(3, "both stacks cold at the home shares");
    tb.run(int64_t(tb.rng.below(uint64_t(tb.interval))));

    tb.set_temps(kHot, kCold);
    moved += tb.walk_to_rest(r, tb.interval + tb.busy_max + 2 * kVisitSlack);
    tb.expect_quiet(3, "stack 0 hot at the floor share");

    // a warm code keeps the flag set inside the hysteresis
    tb.set_temps(kWarm, kCold);
    tb.expect_quiet(2, "stack 0 warm at the floor share");

    tb.set_temps(kCold, kCold);
    moved += tb.walk_to_rest(r, tb.interval + tb.busy_max + 2 * kVisitSlack);
    tb.expect_quiet(2, "both stacks cold back at the home shares");

    tb.set_temps(kCold, kHot);
    moved += tb.walk_to_rest(r, tb.interval + tb.busy_max + 2 * kVisitSlack);
    tb.set_temps(kHot, kHot);
    tb.expect_quiet(3, "both stacks hot");
    tb.set_temps(kCold, kCold);
    moved += tb.walk_to_rest(r, tb.interval + tb.busy_max + 2 * kVisitSlack);
    tb.enable_region(r, false);
  }
  if (tb.ok() && moved < 40) tb.fail("only " + std::to_string(moved) + " visits moved entries");
  tb.notes.push_back(std::to_string(tb.visits_moved) + " visits moved " + std::to_string(tb.entries_moved) + " entries");
}

// FREE SLOTS OF THE TARGET
// Scattered slots on the target, a budget under slots already in use, a budget above 128, a target
// that fills up and one with no slot at all.
void test_target_slots(Bench& tb) {
  tb.power_up();
  tb.set_interval(400);
  tb.busy_min = 80;
  tb.busy_max = 200;
  struct Round {
    int budget1, home0, step, floor, lower_budget;  // lower_budget > 0 cuts the budget after loading
  };
  const Round rounds[] = {{40, 32, 4, 8, 0},  {64, 40, 6, 0, 0},   {200, 30, 7, 0, 0},  {128, 20, 5, 4, 30},
                          {34, 32, 4, 8, 0},  {0, 64, 4, 8, 0},    {32, 32, 4, 8, 0},   {96, 48, 16, 2, 70},
                          {130, 10, 100, 0, 0}, {129, 10, 9, 3, 0}, {255, 20, 127, 0, 0}, {128, 4, 12, 0, 0}};
  int reported = 0;
  for (const Round& round : rounds) {
    if (!tb.ok()) break;
    const int r = int(tb.rng.below(kRegions));
    tb.set_auto(false);
    tb.set_temps(kCold, kCold);
    tb.settle(4000);
    walk::RegionSetup setup = region_setup(128, round.budget1, round.home0, kEntries - round.home0);
    Table table = make_table(tb.rng, round.home0, setup, true, tb.stacks);
    if (round.lower_budget) setup.budget[1] = round.lower_budget;
    load_region(tb, r, setup, table);
    tb.set_walk(round.step, round.floor);
    tb.set_temps(kHot, kCold);
    tb.run(10);
    tb.set_auto(true);
    tb.walk_to_rest(r, tb.interval + tb.busy_max + 2 * kVisitSlack);

    // once the target is full every visit reports and leaves the region as it is
    if (walk::decide(tb.state, r).report) {
      const Table before = tb.state.table[r];
      const int count = tb.visits_reported;
      tb.run(int64_t(tb.interval) * 4 + kVisitSlack);
      if (tb.ok() && tb.visits_reported - count < 3) {
        tb.fail("target of region " + std::to_string(r) + " full: " + std::to_string(tb.visits_reported - count) +
                " reports in four intervals");
      }
      if (tb.state.table[r] != before) tb.fail("region " + std::to_string(r) + " changed with a full target");
      reported++;
    }
    tb.enable_region(r, false);
  }
  if (tb.ok() && reported < 4) tb.fail("only " + std::to_string(reported) + " rounds ended with a full target");
  tb.notes.push_back(std::to_string(tb.visits_moved) + " visits moved " + std::to_string(tb.entries_moved) +
                     " entries, " + std::to_string(tb.visits_reported) + " reports");
}

// ONE VISIT PER INTERVAL
// A region with a full target reports at every visit and starts no migration, so the reports show
// the visit times exactly. Quiet regions beside it still take their turns.
void test_interval(Bench& tb) {
  tb.power_up();
  const walk::RegionSetup full = region_setup(128, 32, 32, 32);
  const walk::RegionSetup quiet = region_setup(128, 64, 16, 48);
  Table table = alternating();
  tb.set_walk(4, 16);
  const int r = int(tb.rng.below(kRegions));
  load_region(tb, r, full, table);
  tb.set_temps(kHot, kCold);
  for (int value : {150, 257, 1000, 2048, 3}) {
    if (!tb.ok()) break;
    tb.set_auto(false);
    tb.set_interval(value);
    tb.run(int64_t(tb.rng.range(1, 50)));
    tb.set_auto(true);
    tb.run_until([&tb, before = tb.report_cycles.size()] { return tb.report_cycles.size() > before; },
                 2 * int64_t(value) + kVisitSlack, "the first report");
    const int64_t period = expect_reports(tb, 8, 1, "REBAL_INTERVAL " + std::to_string(value));
    tb.notes.push_back(std::to_string(value) + " at " + std::to_string(period));
  }

  // three regions in turn, two of them at their floor
  std::vector<int> others;
  for (int q = 0; q < kRegions && others.size() < 2; q++) {
    if (q != r && tb.rng.chance(0.5)) others.push_back(q);
  }
  for (int q = 0; q < kRegions && others.size() < 2; q++) {
    if (q != r && std::find(others.begin(), others.end(), q) == others.end()) others.push_back(q);
  }
  Table at_floor;
  for (int i = 0; i < kEntries; i++) at_floor[size_t(i)] = {i < 16 ? 0 : 1, i < 16 ? i : i - 16};
  for (int value : {400, 1111}) {
    if (!tb.ok()) break;
    tb.set_auto(false);
    tb.set_interval(value);
    for (int q : others) load_region(tb, q, quiet, at_floor);
    tb.set_auto(true);
    tb.run_until([&tb, before = tb.report_cycles.size()] { return tb.report_cycles.size() > before; },
                 4 * int64_t(value) + kVisitSlack, "the first report");
    const int64_t period = expect_reports(tb, 5, 3, "three regions, REBAL_INTERVAL " + std::to_string(value));
    tb.notes.push_back("3 x " + std::to_string(value) + " at " + std::to_string(period));
    for (int q : others) tb.enable_region(q, false);
  }
  if (tb.ok() && tb.visits_moved != 0) tb.fail(std::to_string(tb.visits_moved) + " visits moved entries");
  tb.notes.push_back(std::to_string(tb.report_cycles.size()) + " reports");
}

// REGIONS IN TURN
// Several regions walk at once, each with its own table, budgets and home shares. Each must reach
// the table of its own visits, and the visits must keep one turn per region.
void test_in_turn(Bench& tb) {
  tb.power_up();
  tb.set_interval(1500);
  tb.busy_min = 80;
  tb.busy_max = 300;
  int moved = 0;
  for (int round = 0; round < 2 && tb.ok(); round++) {
    tb.set_auto(false);
    tb.set_temps(kCold, kCold);
    tb.settle(8000);
    for (int q = 0; q < kRegions; q++) tb.enable_region(q, false);
    std::vector<int> regions;
    for (int q = 0; q < kRegions; q++) {
      if (tb.rng.chance(0.6)) regions.push_back(q);
    }
    while (regions.size() < 3) {
      const int q = int(tb.rng.below(kRegions));
      if (std::find(regions.begin(), regions.end(), q) == regions.end()) regions.push_back(q);
    }
    std::sort(regions.begin(), regions.end());
    tb.set_walk(int(tb.rng.range(2, 6)), int(tb.rng.range(4, 14)));
    for (int q : regions) {
      const int home0 = int(tb.rng.range(20, 44));
      const walk::RegionSetup setup =
          region_setup(int(tb.rng.range(64, 130)), int(tb.rng.range(kEntries - home0 + 4, 140)), home0, kEntries - home0);
      load_region(tb, q, setup, make_table(tb.rng, home0, setup, tb.rng.chance(0.5), tb.stacks));
    }
    tb.set_temps(round ? kCold : kHot, round ? kHot : kCold);
    tb.run(10);
    tb.set_auto(true);
    moved += tb.walk_to_rest(regions, tb.interval + tb.busy_max + 2 * kVisitSlack);
    tb.set_temps(kCold, kCold);
    moved += tb.walk_to_rest(regions, tb.interval + tb.busy_max + 2 * kVisitSlack);
  }
  if (tb.ok() && moved < 20) tb.fail("only " + std::to_string(moved) + " visits moved entries");
  tb.notes.push_back(std::to_string(tb.visits_moved) + " visits moved " + std::to_string(tb.entries_moved) + " entries");
}

// MIGRATIONS THAT RUN LONG
// The engine stays busy for up to three intervals after each start, and a software migration runs
// across several intervals and swaps the table of another region at its end.
void test_busy(Bench& tb) {
  tb.power_up();
  tb.set_interval(600);
  tb.busy_min = 500;
  tb.busy_max = 1800;
  tb.set_walk(4, 12);
  const int r = int(tb.rng.below(kRegions));
  const int q = (r + 1 + int(tb.rng.below(kRegions - 1))) % kRegions;
  const walk::RegionSetup setup = region_setup(96, 96, 32, 32);
  load_region(tb, r, setup, make_table(tb.rng, 32, setup, true, tb.stacks));
  tb.set_temps(kHot, kCold);
  tb.set_auto(true);
  int moved = tb.walk_to_rest(r, tb.interval + tb.busy_max + 2 * kVisitSlack);

  tb.busy_min = 80;
  tb.busy_max = 200;
  for (int round = 0; round < 4 && tb.ok(); round++) {
    tb.set_auto(false);
    tb.set_temps(kCold, kCold);
    tb.settle(4000);
    load_region(tb, q, setup, make_table(tb.rng, 32, setup, false, tb.stacks));
    const Table swapped = make_table(tb.rng, 40 + 4 * round, setup, true, tb.stacks);
    tb.software_migration(int(tb.rng.range(3, 8)) * tb.interval + int(tb.rng.below(100)), q, &swapped);
    tb.run(int64_t(tb.rng.range(1, 200)));
    tb.set_auto(true);
    tb.run_until([&tb] { return !tb.engine_busy; }, 10 * int64_t(tb.interval), "the software migration to end");
    if (tb.state.table[q] != swapped) tb.fail("the software migration did not swap region " + std::to_string(q));
    moved += tb.walk_to_rest(std::vector<int>{r, q}, tb.interval + tb.busy_max + 2 * kVisitSlack);
  }
  if (tb.ok() && moved < 12) tb.fail("only " + std::to_string(moved) + " visits moved entries");
  tb.notes.push_back(std::to_string(tb.visits_moved) + " visits moved " + std::to_string(tb.entries_moved) + " entries");
}

// VISITS CUT SHORT
// Automatic mode is cleared, the block reset, or the region disabled and loaded again, at a cycle of
// a visit chosen from the table scan before the first staging write, the first write, a random
// write, the last write but one, the last write, and the start. The walk must then carry on from
// the tables as they stand, and no start may follow a cut.
void test_visit_cut(Bench& tb) {
  tb.power_up();
  tb.set_interval(300);
  tb.busy_min = 80;
  tb.busy_max = 160;
  tb.set_walk(2, 4);
  const int r = int(tb.rng.below(kRegions));
  const walk::RegionSetup setup = region_setup(128, 128, 32, 32);
  load_region(tb, r, setup, make_table(tb.rng, 32, setup, true, tb.stacks));
  int cuts = 0;
  for (int round = 0; round < 18 && tb.ok(); round++) {
    tb.set_temps(round % 2 ? kCold : kHot, round % 2 ? kHot : kCold);
    tb.set_auto(true);
    tb.settle(4 * int64_t(tb.interval));
    const int point = round % 6;
    const int writes = tb.writes_seen;
    if (point == 0) {
      tb.run(int64_t(tb.interval) + int64_t(tb.rng.below(kDecide)));
    } else {
      const int k = point == 1 ? 1 : point == 2 ? int(tb.rng.range(2, 62)) : point == 3 ? 63 : 64;
      const int limit = 3 * (tb.interval + kVisitSlack);
      if (!tb.run_until([&tb, writes, k] { return tb.writes_seen >= writes + k; }, limit, "a visit")) break;
      if (point == 5) tb.run(1);
    }
    const int kind = (round / 6 + round) % 3;
    if (tb.trace) std::printf("  cut %d at %lld, point %d kind %d\n", round, (long long)tb.cycle, point, kind);
    if (kind == 0) {
      tb.set_auto(false);
      tb.run(int64_t(tb.rng.range(1, 3)) * tb.interval);
    } else if (kind == 1) {
      tb.reset(int(tb.rng.range(1, 4)));
    } else {
      load_region(tb, r, setup, make_table(tb.rng, walk::count_on(tb.state.table[r], 0), setup, true, tb.stacks));
    }
    cuts++;
    tb.set_auto(true);
    tb.walk_to_rest(r, tb.interval + tb.busy_max + 2 * kVisitSlack);
    tb.set_temps(kCold, kCold);
    tb.walk_to_rest(r, tb.interval + tb.busy_max + 2 * kVisitSlack);
  }
  tb.notes.push_back(std::to_string(cuts) + " visits cut, " + std::to_string(tb.visits_moved) + " visits moved, " +
                     std::to_string(tb.visits_dropped) + " dropped");
}

// DROPS AT EVERY POINT OF A VISIT
// One region is set up to move, to report a full target or to rest, and its visit is dropped in
// the cycle that the round aims at, by automatic mode off, the region disabled or a migration. The
// target of the moving setup uses slots 0 to 15, so the walk pauses 16 cycles before entry 0 moves.
void test_visit_drop(Bench& tb) {
  using walk::DropPoint;
  enum Outcome { kMoves, kReports, kRests };
  struct Aim {
    DropPoint point;
    int kind;
    Outcome outcome;
    int skip;  // matching cycles passed over, at most
  };
  const Aim aims[] = {{DropPoint::kScan, walk::kDropScan, kMoves, 63},
                      {DropPoint::kChoice, walk::kDropChoiceMoving, kMoves, 0},
                      {DropPoint::kChoice, walk::kDropChoiceReporting, kReports, 0},
                      {DropPoint::kChoice, walk::kDropChoiceQuiet, kRests, 0},
                      {DropPoint::kSlotCount, walk::kDropCountMoving, kMoves, 0},
                      {DropPoint::kSlotCount, walk::kDropCountReporting, kReports, 0},
                      {DropPoint::kGap, walk::kDropGap, kMoves, 0},
                      {DropPoint::kWrite, walk::kDropWrite, kMoves, 62},
                      {DropPoint::kPause, walk::kDropPause, kMoves, 15},
                      {DropPoint::kLastWrite, walk::kDropLastWrite, kMoves, 0},
                      {DropPoint::kStart, walk::kDropStart, kMoves, 0}};
  const int kAims = int(sizeof(aims) / sizeof(aims[0]));
  const char* const causes[] = {"automatic mode off", "region disabled", "migration"};

  tb.power_up();
  tb.set_interval(300);
  tb.busy_min = 80;
  tb.busy_max = 160;
  tb.set_walk(4, 8);
  const int r = int(tb.rng.below(kRegions));
  const walk::RegionSetup open_target = region_setup(128, 128, 32, 32);
  const walk::RegionSetup full_target = region_setup(128, 16, 32, 32);
  for (int round = 0; round < 3 * kAims && tb.ok(); round++) {
    const Aim& aim = aims[round % kAims];
    const int cause = (round / kAims + round) % 3;
    tb.set_auto(false);
    tb.set_temps(kCold, kCold);
    tb.settle(4000);
    const walk::RegionSetup& setup = aim.outcome == kReports ? full_target : open_target;
    load_region(tb, r, setup, make_table(tb.rng, aim.outcome == kRests ? 32 : 48, setup, false, tb.stacks));
    if (aim.outcome != kRests) tb.set_temps(kHot, kCold);
    tb.set_auto(true);

    const int skip = int(tb.rng.below(uint64_t(aim.skip + 1)));
    if (!tb.reach(aim.point, skip, 2 * (int64_t(tb.interval) + kVisitSlack))) {
      if (tb.ok()) tb.fail(std::string("no visit reached its ") + walk::point_name(aim.point));
      break;
    }
    if (tb.trace) {
      std::printf("  drop at %lld, %s, %s\n", (long long)tb.cycle, walk::drop_name(aim.kind), causes[cause]);
    }
    const int before = tb.drops(aim.kind);
    const int hold = int(tb.rng.range(1, 20));
    if (cause == 0) {
      tb.set_auto(false);
      tb.run(hold);
      tb.set_auto(true);
    } else if (cause == 1) {
      tb.enable_region(r, false);
      tb.run(hold);
      tb.enable_region(r, true);
    } else {
      tb.software_migration(int(tb.rng.range(80, 300)), r, nullptr);
      tb.run_until([&tb] { return !tb.engine_busy; }, 400, "the migration to end");
    }
    if (tb.ok() && tb.drops(aim.kind) != before + 1) {
      tb.fail(std::string("the drop aimed at the ") + walk::drop_name(aim.kind) + " by " + causes[cause] +
              " fell elsewhere");
    }

    // the next visit runs in full
    tb.run(2 * (int64_t(tb.interval) + kVisitSlack));
  }
  for (const Aim& aim : aims) {
    if (tb.ok() && tb.drops(aim.kind) == 0) {
      tb.fail(std::string("no visit dropped at its ") + walk::drop_name(aim.kind));
    }
  }
  tb.notes.push_back(std::to_string(tb.visits_moved) + " visits moved, " + std::to_string(tb.visits_reported) +
                     " reports, " + std::to_string(tb.visits_dropped) + " dropped after a write");
}

// RANDOM
// Temperatures, region setups and tables, the step and floor, automatic mode, software migrations,
// the interval and resets change at random. Each visit is checked against every state its inputs
// passed through since the walk last had to decide.
void test_random(Bench& tb) {
  const double kAimShare = 0.2;
  tb.power_up();
  tb.set_interval(400);
  tb.busy_min = 80;
  tb.busy_max = 500;
  tb.set_walk(4, 12);
  const uint8_t codes[] = {kCold, kWarm, kHot};
  auto new_setup = [&tb](int r) {
    walk::RegionSetup setup;
    const bool sums = tb.rng.chance(0.7);
    const int home0 = int(tb.rng.range(0, 64));
    setup.home[0] = home0;
    setup.home[1] = sums ? kEntries - home0 : int(tb.rng.range(0, 64));
    const int count0 = tb.stacks < 2 ? kEntries : int(tb.rng.range(0, 64));
    setup.budget[0] = tb.stacks < 2 ? int(tb.rng.range(64, 255)) : int(tb.rng.range(count0, 255));
    setup.budget[1] = tb.stacks < 2 ? 0 : int(tb.rng.range(kEntries - count0, 255));
    for (int stack = 0; stack < tb.stacks; stack++) {
      if (tb.rng.chance(0.3)) setup.budget[stack] = stack ? kEntries - count0 : count0;
    }
    if (tb.stacks < 2) setup.home[0] = int(tb.rng.range(0, 64));
    load_region(tb, r, setup, make_table(tb.rng, count0, setup, tb.rng.chance(0.5), tb.stacks));
  };
  for (int r = 0; r < kRegions; r++) {
    if (tb.rng.chance(0.5)) new_setup(r);
  }

  // The points are aimed at in turn. With one stack every visit ends at its choice.
  using walk::DropPoint;
  std::vector<DropPoint> aims = {DropPoint::kScan, DropPoint::kChoice};
  if (tb.stacks > 1) {
    aims.insert(aims.end(), {DropPoint::kSlotCount, DropPoint::kGap, DropPoint::kWrite, DropPoint::kPause,
                             DropPoint::kLastWrite, DropPoint::kStart});
  }
  size_t aim = 0;
  auto drop_visit = [&] {
    const DropPoint point = aims[aim % aims.size()];
    int skip = 0;
    if (point == DropPoint::kScan) skip = int(tb.rng.below(64));
    if (point == DropPoint::kWrite) skip = int(tb.rng.below(63));
    tb.set_auto(true);
    if (!tb.reach(point, skip, 6 * int64_t(tb.interval) + kVisitSlack)) return;
    const int r = tb.visit_region();
    const int hold = int(tb.rng.range(1, 20));
    if (tb.rng.chance(0.5)) {
      tb.set_auto(false);
      tb.run(hold);
    } else {
      tb.enable_region(r, false);
      tb.run(hold);
      tb.enable_region(r, true);
    }
    aim++;
  };

  tb.set_auto(true);
  const int64_t end = tb.cycle + 360000;
  while (tb.cycle < end && tb.ok()) {
    tb.run(int64_t(tb.rng.range(50, 1500)));
    const int event = int(tb.rng.below(100));
    if (event < 40) {
      tb.set_temp(int(tb.rng.below(uint64_t(tb.stacks))), codes[tb.rng.below(3)]);
    } else if (event < 55) {
      new_setup(int(tb.rng.below(kRegions)));
    } else if (event < 62) {
      tb.enable_region(int(tb.rng.below(kRegions)), false);
    } else if (event < 70) {
      tb.set_walk(int(tb.rng.range(0, 9)), int(tb.rng.range(0, 40)));
    } else if (event < 78) {
      tb.set_auto(!tb.state.auto_on);
    } else if (event < 84) {
      tb.set_interval(int(tb.rng.range(100, 1200)));
    } else if (event < 90 && !tb.engine_busy) {
      const bool was = tb.state.auto_on;
      tb.set_auto(false);
      tb.run(2);
      tb.software_migration(int(tb.rng.range(80, 2000)), 0, nullptr);
      tb.set_auto(was);
    } else if (event < 92) {
      tb.reset(int(tb.rng.range(1, 4)));
    }
    if (!tb.state.auto_on && tb.rng.chance(0.5)) tb.set_auto(true);
    if (tb.rng.chance(kAimShare)) drop_visit();
  }
  for (DropPoint point : aims) {
    if (tb.ok() && tb.drops_at(point) == 0) tb.fail(std::string("no visit dropped at its ") + walk::point_name(point));
  }
  if (tb.ok() && tb.stacks > 1 && (tb.visits_moved < 20 || tb.visits_reported < 3)) {
    tb.fail(std::to_string(tb.visits_moved) + " visits moved and " + std::to_string(tb.visits_reported) +
            " reported, too few to count");
  }
  tb.notes.push_back(std::to_string(tb.visits_moved) + " visits moved " + std::to_string(tb.entries_moved) +
                     " entries, " + std::to_string(tb.visits_reported) + " reports, " +
                     std::to_string(tb.visits_dropped) + " visits dropped after a write, " + std::to_string(aim) +
                     " drops aimed");
}

// ONE STACK
// The small build has no second stack, so no visit can move an entry, hot or cold, whatever the
// home share.
void test_one_stack(Bench& tb) {
  tb.power_up();
  tb.set_interval(300);
  tb.set_walk(4, 8);
  for (int round = 0; round < 6 && tb.ok(); round++) {
    tb.set_auto(false);
    for (int r = 0; r < kRegions; r++) {
      walk::RegionSetup setup;
      setup.budget[0] = int(tb.rng.range(64, 255));
      setup.home[0] = round == 0 ? 64 : int(tb.rng.range(0, 64));
      load_region(tb, r, setup, make_table(tb.rng, kEntries, setup, tb.rng.chance(0.5), tb.stacks));
      if (tb.rng.chance(0.3)) tb.enable_region(r, false);
    }
    tb.set_auto(true);
    for (int phase = 0; phase < 4 && tb.ok(); phase++) {
      tb.set_temp(0, phase % 2 ? kHot : kCold);
      tb.run(10 * int64_t(tb.interval));
    }
  }
  if (tb.ok() && tb.writes_seen) tb.fail(std::to_string(tb.writes_seen) + " staging writes with one stack");
  tb.notes.push_back(std::to_string(tb.report_cycles.size()) + " no-free-slot reports");
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string only;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "--seed=", 7) == 0) seed = std::strtoull(argv[i] + 7, nullptr, 0);
    if (std::strncmp(argv[i], "--test=", 7) == 0) only = argv[i] + 7;
  }

  const int kLarge = 1, kSmall = 2;
  struct Case {
    const char* name;
    void (*fn)(Bench&);
    int builds;
  } cases[] = {
      {"hot_to_floor", test_hot_to_floor, kLarge},
      {"target_slots", test_target_slots, kLarge},
      {"interval", test_interval, kLarge},
      {"in_turn", test_in_turn, kLarge},
      {"busy", test_busy, kLarge},
      {"visit_cut", test_visit_cut, kLarge},
      {"visit_drop", test_visit_drop, kLarge},
      {"random", test_random, kLarge | kSmall},
      {"one_stack", test_one_stack, kSmall},
  };

  const int build = std::strcmp(BUILD_NAME, "small") == 0 ? kSmall : kLarge;
  int passed = 0;
  int failed = 0;
  for (const Case& c : cases) {
    if (!(c.builds & build)) continue;
    if (!only.empty() && only != c.name) continue;
    Bench tb(c.name, seed);
    c.fn(tb);
    const std::string drops = tb.drop_note();
    if (!drops.empty()) tb.notes.push_back(drops);
    bool ok = tb.ok();
    std::string notes;
    for (const std::string& n : tb.notes) notes += (notes.empty() ? "" : "; ") + n;
    std::printf("%s rebal_%s_%s (seed %llu, %lld cycles%s%s)\n", ok ? "PASS" : "FAIL", BUILD_NAME, c.name,
                (unsigned long long)seed, (long long)tb.cycle, notes.empty() ? "" : ", ", notes.c_str());
    for (const std::string& f : tb.failures) std::printf("    %s\n", f.c_str());
    std::fflush(stdout);
    if (ok) {
      passed++;
    } else {
      failed++;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
