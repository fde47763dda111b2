#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "Vhbc_ingress_rd_tb.h"
#include "axi_burst.h"
#include "verilated.h"

namespace {

int g_argc = 0;
char** g_argv = nullptr;

#ifdef HBC_BUILD_SMALL
const char* kBuild = "small";
#else
const char* kBuild = "large";
#endif

constexpr int kEntries = 128;
constexpr int kIds = 256;
constexpr uint64_t kPage = 4096;
constexpr uint64_t kHostSpan = 512ull << 20;  // host granules 0 and 1, mapped to device granules 0 and 1

// Data of a line as the memory model returns it, so that every beat names its line.
uint32_t line_word(uint64_t line) {
  uint64_t x = line * 0x9e3779b97f4a7c15ull;
  return uint32_t(x >> 32) ^ uint32_t(line);
}

struct Knobs {
  double ar_rate = 0.9;
  double narrow = 0.0;
  double wrap = 0.1;
  double fixed = 0.05;
  double rready = 1.0;
  int rready_period = 0;  // 0 draws RREADY each cycle, else it is high for rready_high of each period
  int rready_high = 0;
  int lat_min = 20;
  int lat_span = 40;
  double slow = 0.0;  // share of lines returned slow_extra cycles late
  int slow_extra = 0;
  int ids = 16;
  uint64_t cycles = 50000;
};

struct Burst {
  AxiBurst ar;
  std::vector<uint64_t> lines;
  int sent = 0;
};

struct Pending {
  uint64_t due;
  uint64_t line;
  bool held;
};

struct Bench {
  explicit Bench(uint32_t seed) : rng(seed) {
    context.commandArgs(g_argc, g_argv);
    top = new Vhbc_ingress_rd_tb{&context};
    pending.resize(kEntries);
    tag_busy.assign(kEntries, false);
    open_bursts.resize(kIds);
  }

  ~Bench() {
    top->final();
    delete top;
  }

  void reset() {
    top->rst_n = 0;
    top->clk = 0;
    top->axi_arvalid = 0;
    top->axi_rready = 0;
    top->map_rd_ready = 1;
    top->ret_valid = 0;
    top->eval();
    for (int i = 0; i < 4; i++) tick();
    top->rst_n = 1;
  }

  // RANDOM STIMULUS
  AxiBurst random_burst(const Knobs& knobs) {
    for (;;) {
      AxiBurst b;
      b.id = uint32_t(rng() % uint32_t(knobs.ids));
      b.size = chance(knobs.narrow) ? int(rng() % 6) : 6;
      const double kind = uniform();
      const uint64_t page = (rng() % (kHostSpan / kPage)) * kPage;
      const uint64_t beat_bytes = uint64_t(1) << b.size;
      if (kind < knobs.wrap) {
        static const int kWrapLens[] = {1, 3, 7, 15};
        b.burst = AXI_WRAP;
        b.len = kWrapLens[rng() % 4];
        b.addr = page + ((rng() % kPage) & ~(beat_bytes - 1));
      } else if (kind < knobs.wrap + knobs.fixed) {
        b.burst = AXI_FIXED;
        b.len = int(rng() % 16);
        b.addr = page + (rng() % kPage);
      } else {
        b.burst = AXI_INCR;
        b.addr = page + (rng() % kPage);
        const uint64_t room = (kPage - (b.addr % kPage)) / beat_bytes;
        const uint64_t most = std::min<uint64_t>(room, b.size == 6 ? 16 : 256);
        if (most == 0) continue;
        b.len = chance(0.6) ? 0 : int(rng() % most);
      }
      if (!axi_protocol_error(b)) return b;
    }
  }

  bool rready_at(const Knobs& knobs) {
    if (knobs.rready_period > 0) return int(cycle % uint64_t(knobs.rready_period)) < knobs.rready_high;
    return chance(knobs.rready);
  }

  uint64_t latency(const Knobs& knobs) {
    uint64_t lat = uint64_t(knobs.lat_min) + rng() % uint64_t(knobs.lat_span + 1);
    if (chance(knobs.slow)) lat += uint64_t(knobs.slow_extra);
    return lat;
  }

  // Random traffic for knobs.cycles, then RREADY high until every burst has completed.
  void run_random(const Knobs& knobs) {
    while (cycle < knobs.cycles) {
      if (ar_queue.size() < 2 && chance(knobs.ar_rate)) ar_queue.push_back(random_burst(knobs));
      step(rready_at(knobs), [&] { return latency(knobs); });
    }
    drain([&] { return latency(knobs); });
  }

  // CYCLE
  // Inputs are set after the falling edge and outputs sampled before the rising edge.
  void step(bool rready, const std::function<uint64_t()>& lat) {
    top->axi_rready = rready;
    top->axi_arvalid = !ar_queue.empty();
    if (!ar_queue.empty()) {
      const AxiBurst& b = ar_queue.front();
      top->axi_arid = uint8_t(b.id);
      top->axi_araddr = b.addr;
      top->axi_arlen = uint8_t(b.len);
      top->axi_arsize = uint8_t(b.size);
      top->axi_arburst = uint8_t(b.burst);
    }
    drive_return();
    top->eval();

    const bool ar_fire = top->axi_arvalid && top->axi_arready;
    const bool r_fire = top->axi_rvalid && top->axi_rready;
    if (top->map_rd_valid && top->map_rd_ready) take_request(lat());
    if (r_fire) check_beat();
    if (ar_fire) {
      Burst burst;
      burst.ar = ar_queue.front();
      burst.lines = axi_beat_lines(burst.ar);
      open_bursts[burst.ar.id].push_back(bursts.size());
      bursts.push_back(burst);
      ar_queue.pop_front();
    }
    tick();
  }

  void drain(const std::function<uint64_t()>& lat) {
    const uint64_t limit = cycle + 200000;
    while (cycle < limit && (completed < bursts.size() || !ar_queue.empty())) step(true, lat);
    if (completed < bursts.size() || !ar_queue.empty())
      fail(std::to_string(bursts.size() - completed) + " bursts not completed 200,000 cycles after the traffic stopped");
  }

  // MEMORY MODEL
  void take_request(uint64_t lat) {
    const int tag = top->map_rd_tag;
    requests++;
    if (tag_busy[size_t(tag)]) fail("line request with tag " + std::to_string(tag) + " already in flight");
    tag_busy[size_t(tag)] = true;
    pending[size_t(tag)] = {cycle + lat, top->map_rd_line, hold_new};
  }

  // One line per cycle, the earliest due first.
  void drive_return() {
    top->ret_valid = 0;
    int best = -1;
    for (int tag = 0; tag < kEntries; tag++) {
      const Pending& p = pending[size_t(tag)];
      if (!tag_busy[size_t(tag)] || p.held || p.due > cycle) continue;
      if (best < 0 || p.due < pending[size_t(best)].due) best = tag;
    }
    if (best < 0) return;
    top->ret_valid = 1;
    top->ret_tag = uint8_t(best);
    top->ret_data_low = line_word(pending[size_t(best)].line);
    tag_busy[size_t(best)] = false;
    if (watching && pending[size_t(best)].line == watch_line) {
      watch_returned = true;
      watch_beats = beats;
    }
  }

  // R CHECKS
  void check_beat() {
    const uint32_t id = top->axi_rid;
    beats++;
    if (open_bursts[id].empty()) {
      fail("R beat with ID " + std::to_string(id) + " and no burst open");
      return;
    }
    const size_t index = open_bursts[id].front();
    Burst& burst = bursts[index];
    const int beat = burst.sent;
    const uint64_t line = burst.lines[size_t(beat)];
    if (segment_open && segment_burst != index)
      fail("beat of ID " + std::to_string(id) + " inside an unfinished line segment of ID " +
           std::to_string(bursts[segment_burst].ar.id));
    if (top->axi_rdata_low != line_word(line))
      fail("ID " + std::to_string(id) + " beat " + std::to_string(beat) + " carries the data of another line");
    if (top->axi_rresp != AXI_OKAY) fail("ID " + std::to_string(id) + " beat answered " + std::to_string(top->axi_rresp));
    if (bool(top->axi_rlast) != (beat == burst.ar.len))
      fail("RLAST " + std::to_string(top->axi_rlast) + " on beat " + std::to_string(beat) + " of " +
           std::to_string(burst.ar.len + 1));
    const bool segment_end = beat == burst.ar.len || burst.lines[size_t(beat) + 1] != line;
    segment_open = !segment_end;
    segment_burst = index;
    if (watching && line == watch_line && watch_wait < 0) watch_wait = int64_t(beats - 1 - watch_beats);
    burst.sent++;
    if (beat == burst.ar.len) {
      open_bursts[id].pop_front();
      completed++;
    }
  }

  // DIRECTED STIMULUS
  void queue(const AxiBurst& b) { ar_queue.push_back(b); }

  void run_until(const std::function<bool()>& finished, uint64_t limit, const std::function<uint64_t()>& lat) {
    const uint64_t end = cycle + limit;
    while (cycle < end && !finished()) step(true, lat);
    if (!finished()) fail("directed step did not finish in " + std::to_string(limit) + " cycles");
  }

  void release(uint64_t line, uint64_t when) {
    for (int tag = 0; tag < kEntries; tag++) {
      Pending& p = pending[size_t(tag)];
      if (tag_busy[size_t(tag)] && p.held && p.line == line) {
        p.held = false;
        p.due = when;
      }
    }
  }

  void fail(const std::string& message) {
    failures++;
    if (messages.size() < 20) messages.push_back(message);
  }

  bool chance(double p) { return uniform() < p; }
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }

  VerilatedContext context;
  Vhbc_ingress_rd_tb* top;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  std::deque<AxiBurst> ar_queue;
  std::vector<Burst> bursts;
  std::vector<std::deque<size_t>> open_bursts;
  std::vector<Pending> pending;
  std::vector<bool> tag_busy;
  bool hold_new = false;
  bool segment_open = false;
  size_t segment_burst = 0;
  size_t completed = 0;
  uint64_t beats = 0;
  uint64_t requests = 0;
  bool watching = false;
  uint64_t watch_line = 0;
  bool watch_returned = false;
  uint64_t watch_beats = 0;
  int64_t watch_wait = -1;
  int failures = 0;
  std::vector<std::string> messages;

  void tick() {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
    context.timeInc(1);
    cycle++;
  }
};

int g_passed = 0;
int g_failed = 0;

void report(const char* name, Bench& bench, const std::string& note) {
  if (bench.failures == 0 && bench.beats > 0) {
    std::printf("PASS ingress_rd.%s.%s cycles=%llu bursts=%zu beats=%llu%s\n", kBuild, name,
                static_cast<unsigned long long>(bench.cycle), bench.bursts.size(),
                static_cast<unsigned long long>(bench.beats), note.c_str());
    g_passed++;
  } else {
    std::printf("FAIL ingress_rd.%s.%s %d failed checks, %llu beats\n", kBuild, name, bench.failures,
                static_cast<unsigned long long>(bench.beats));
    for (const std::string& m : bench.messages) std::printf("    %s\n", m.c_str());
    g_failed++;
  }
  std::fflush(stdout);
}

void random_test(const char* name, uint32_t seed, const Knobs& knobs) {
  Bench bench(seed);
  bench.reset();
  bench.run_random(knobs);
  report(name, bench, "");
}

// One full-line read whose data comes back last, behind 127 narrow reads of 64 beats each, so that
// it lands after the pick has passed its slot and waits behind younger segments.
void test_late_line() {
  Bench bench(7);
  bench.reset();
  auto lat = [] { return uint64_t(4); };
  const uint64_t base = 0x100000;
  AxiBurst late;
  late.id = 0;
  late.addr = base;
  late.size = 6;
  late.len = 0;
  bench.hold_new = true;
  bench.queue(late);
  for (int i = 1; i < kEntries; i++) {
    AxiBurst b;
    b.id = uint32_t(i);
    b.addr = base + uint64_t(i) * kPage;
    b.size = 0;
    b.len = 63;
    bench.queue(b);
  }
  bench.run_until([&] { return bench.requests == uint64_t(kEntries); }, 5000, lat);
  const uint64_t late_line = base >> 6;
  for (int i = 1; i < kEntries; i++) bench.release((base + uint64_t(i) * kPage) >> 6, bench.cycle + uint64_t(i));
  bench.release(late_line, bench.cycle + uint64_t(kEntries) + 8);
  bench.watching = true;
  bench.watch_line = late_line;
  bench.drain(lat);
  if (!bench.watch_returned || bench.watch_wait < 0) bench.fail("the late line was never sent");
  report("late_line", bench, "; the late line waited " + std::to_string(bench.watch_wait) + " R beats after its data");
}

}  // namespace

int main(int argc, char** argv) {
  g_argc = argc;
  g_argv = argv;

  Knobs full;
  full.lat_span = 60;
  full.slow = 0.08;
  full.slow_extra = 150;
  random_test("full_lines", 1, full);

  Knobs narrow;
  narrow.ar_rate = 0.8;
  narrow.narrow = 0.3;
  narrow.rready = 0.8;
  narrow.lat_min = 10;
  narrow.lat_span = 100;
  narrow.ids = 32;
  random_test("narrow_mix", 2, narrow);

  Knobs periodic;
  periodic.narrow = 0.15;
  periodic.rready_period = 40;
  periodic.rready_high = 24;
  periodic.lat_min = 15;
  periodic.lat_span = 60;
  periodic.slow = 0.08;
  periodic.slow_extra = 200;
  periodic.ids = 64;
  random_test("rready_periodic", 3, periodic);

  Knobs few;
  few.narrow = 0.2;
  few.rready = 0.9;
  few.lat_min = 10;
  few.lat_span = 200;
  few.ids = 2;
  random_test("few_ids", 4, few);

  Knobs late;
  late.ar_rate = 1.0;
  late.narrow = 0.1;
  late.lat_min = 10;
  late.lat_span = 30;
  late.slow = 0.2;
  late.slow_extra = 400;
  late.ids = 48;
  random_test("late_lines", 5, late);

  Knobs low_rready;
  low_rready.narrow = 0.25;
  low_rready.rready = 0.3;
  low_rready.lat_span = 80;
  low_rready.ids = 24;
  random_test("rready_low", 6, low_rready);

  test_late_line();

  std::printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
