#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <unordered_map>
#include <utility>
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
constexpr int kWaitSegments = kEntries - 1 + 4;  // one segment of every other entry and four picked before ready
constexpr uint64_t kWaitBeats = 32516;  // 127 segments of 256 beats and the four beats past the pick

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
  int fixed_beats = 16;  // FIXED lengths are drawn from 1 to fixed_beats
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

// A run of beats in one line, served by one line request and one tracker entry.
struct Segment {
  uint64_t line = 0;
  int first = 0;
  int beats = 0;
  int tag = -1;
  bool shared = false;  // another segment of this line was in flight with it
  bool landed = false;
  uint64_t landed_cycle = 0;
  bool ready = false;
  uint64_t ready_cycle = 0;
  uint64_t ready_beats = 0;
  uint64_t ready_runs = 0;
  bool ready_inside = false;  // ready while another segment had beats left
};

struct Burst {
  AxiBurst ar;
  std::vector<uint64_t> lines;
  std::vector<Segment> segments;
  int sent = 0;
  size_t next_segment = 0;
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
        b.len = int(rng() % uint64_t(knobs.fixed_beats));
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
    if (ar_fire) accept(ar_queue.front());
    mark_ready();
    tick();
  }

  void accept(const AxiBurst& ar) {
    Burst burst;
    burst.ar = ar;
    burst.lines = axi_beat_lines(ar);
    for (int beat = 0; beat < ar.beats(); beat++) {
      if (beat > 0 && burst.lines[size_t(beat)] == burst.lines[size_t(beat) - 1]) {
        burst.segments.back().beats++;
        continue;
      }
      Segment segment;
      segment.line = burst.lines[size_t(beat)];
      segment.first = beat;
      segment.beats = 1;
      burst.segments.push_back(segment);
    }
    const size_t index = bursts.size();
    for (size_t k = 0; k < burst.segments.size(); k++) {
      std::vector<std::pair<size_t, size_t>>& open = line_segments[burst.segments[k].line];
      if (!open.empty()) {
        burst.segments[k].shared = true;
        for (const auto& other : open) {
          if (other.first == index)
            burst.segments[other.second].shared = true;
          else
            segment_at(other).shared = true;
        }
      }
      open.emplace_back(index, k);
    }
    expected_requests += burst.segments.size();
    open_bursts[ar.id].push_back(index);
    bursts.push_back(burst);
    ar_queue.pop_front();
  }

  Segment& segment_at(const std::pair<size_t, size_t>& where) { return bursts[where.first].segments[where.second]; }

  // A segment is taken as ready four cycles after its data lands, the first cycle its beat can be on
  // R, and after the last R beat of the segment ahead of it on its ID. These are the latest readings
  // of the rule, so the wait counted is never longer than the block's own.
  void mark_ready() {
    for (int id = 0; id < kIds; id++) {
      if (open_bursts[size_t(id)].empty()) continue;
      Burst& burst = bursts[open_bursts[size_t(id)].front()];
      Segment& segment = burst.segments[burst.next_segment];
      if (segment.ready || !segment.landed || cycle < segment.landed_cycle + 3 || burst.sent != segment.first) continue;
      segment.ready = true;
      segment.ready_cycle = cycle + 1;
      segment.ready_beats = beats;
      segment.ready_runs = runs;
      segment.ready_inside = segment_open;
      if (watching && &segment == watch_segment()) rotation_floor(segment);
    }
  }

  void drain(const std::function<uint64_t()>& lat) {
    const uint64_t limit = cycle + 200000;
    while (cycle < limit && (completed < bursts.size() || !ar_queue.empty())) step(true, lat);
    if (completed < bursts.size() || !ar_queue.empty())
      fail(std::to_string(bursts.size() - completed) + " bursts not completed 200,000 cycles after the traffic stopped");
    else if (requests != expected_requests)
      fail(std::to_string(requests) + " line requests for " + std::to_string(expected_requests) + " line segments");
  }

  // MEMORY MODEL
  void take_request(uint64_t lat) {
    const int tag = top->map_rd_tag;
    requests++;
    if (tag_busy[size_t(tag)]) fail("line request with tag " + std::to_string(tag) + " already in flight");
    tag_busy[size_t(tag)] = true;
    pending[size_t(tag)] = {cycle + lat, top->map_rd_line, hold_new};
    auto open = line_segments.find(top->map_rd_line);
    if (open != line_segments.end() && open->second.size() == 1) segment_at(open->second.front()).tag = tag;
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
    auto open = line_segments.find(pending[size_t(best)].line);
    if (open != line_segments.end())
      for (const auto& where : open->second) {
        segment_at(where).landed = true;
        segment_at(where).landed_cycle = cycle;
      }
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
    Segment& segment = burst.segments[burst.next_segment];
    if (beat == segment.first) {
      check_wait(segment);
      runs++;
    }
    last_tag = segment.tag;
    const bool segment_end = beat == segment.first + segment.beats - 1;
    segment_open = !segment_end;
    segment_burst = index;
    if (segment_end) close_segment(index, burst.next_segment++);
    if (watching && line == watch_line && watch_wait < 0) watch_wait = int64_t(beats - 1 - watch_beats);
    burst.sent++;
    if (beat == burst.ar.len) {
      open_bursts[id].pop_front();
      completed++;
    }
  }

  // WAIT CHECKS
  void check_wait(const Segment& segment) {
    if (segment.shared) return;
    if (!segment.landed) fail("segment of line 0x" + hex(segment.line) + " sent before its data came back");
    if (!segment.ready) return;
    const uint64_t other_beats = beats - 1 - segment.ready_beats;
    const uint64_t other_segments = runs - segment.ready_runs + (segment.ready_inside && other_beats > 0 ? 1 : 0);
    waits++;
    longest_beats = std::max(longest_beats, other_beats);
    longest_segments = std::max(longest_segments, other_segments);
    if (other_segments > uint64_t(kWaitSegments))
      fail("segment of line 0x" + hex(segment.line) + " waited behind " + std::to_string(other_segments) +
           " other segments after it was ready, over the bound of " + std::to_string(kWaitSegments));
    if (other_beats > kWaitBeats)
      fail("segment of line 0x" + hex(segment.line) + " waited " + std::to_string(other_beats) +
           " R beats of other segments after it was ready, over the bound of " + std::to_string(kWaitBeats));
    if (watching && &segment == watch_segment()) {
      watch_other_beats = other_beats;
      watch_other_segments = other_segments;
      if (floor_known && (other_beats < floor_beats || other_segments < floor_segments))
        fail("the watched segment was sent after " + std::to_string(other_segments) + " segments and " +
             std::to_string(other_beats) + " beats, before the ready entries ahead of it in the rotation (" +
             std::to_string(floor_segments) + " segments, " + std::to_string(floor_beats) + " beats)");
    }
  }

  void close_segment(size_t index, size_t k) {
    std::vector<std::pair<size_t, size_t>>& open = line_segments[bursts[index].segments[k].line];
    open.erase(std::find(open.begin(), open.end(), std::make_pair(index, k)));
    if (open.empty()) line_segments.erase(bursts[index].segments[k].line);
  }

  // The ready entries from the one on R up to the watched one must all go first, and so must the rest
  // of the segment on R. Only entries ready for 16 cycles count, to leave room for the landing latency.
  void rotation_floor(const Segment& watched) {
    if (watched.tag < 0 || last_tag < 0) return;
    floor_known = true;
    floor_segments = 0;
    floor_beats = 0;
    if (segment_open) {
      const Burst& current = bursts[segment_burst];
      const Segment& on_r = current.segments[current.next_segment];
      floor_segments = 1;
      floor_beats = uint64_t(on_r.first + on_r.beats - current.sent);
    }
    for (const auto& entry : line_segments) {
      for (const auto& where : entry.second) {
        const Burst& burst = bursts[where.first];
        const Segment& other = burst.segments[where.second];
        if (&other == &watched || other.shared || !other.ready || other.tag < 0) continue;
        if (burst.sent > other.first || other.ready_cycle + 16 > watched.ready_cycle) continue;
        const int ahead = (other.tag - last_tag + kEntries) % kEntries;
        const int to_watched = (watched.tag - last_tag + kEntries) % kEntries;
        if (ahead == 0 || ahead >= to_watched) continue;
        floor_segments++;
        floor_beats += uint64_t(other.beats);
      }
    }
  }

  const Segment* watch_segment() {
    auto open = line_segments.find(watch_line);
    if (open == line_segments.end() || open->second.size() != 1) return nullptr;
    return &segment_at(open->second.front());
  }

  static std::string hex(uint64_t value) {
    char text[24];
    std::snprintf(text, sizeof text, "%llx", static_cast<unsigned long long>(value));
    return text;
  }

  std::string wait_note() const {
    return "; longest wait " + std::to_string(longest_beats) + " R beats behind " + std::to_string(longest_segments) +
           " segments over " + std::to_string(waits) + " segments checked";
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
  uint64_t runs = 0;
  uint64_t requests = 0;
  uint64_t expected_requests = 0;
  std::unordered_map<uint64_t, std::vector<std::pair<size_t, size_t>>> line_segments;
  int last_tag = -1;
  uint64_t waits = 0;
  uint64_t longest_beats = 0;
  uint64_t longest_segments = 0;
  bool floor_known = false;
  uint64_t floor_segments = 0;
  uint64_t floor_beats = 0;
  uint64_t watch_other_beats = 0;
  uint64_t watch_other_segments = 0;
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
  report(name, bench, bench.wait_note());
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
  report("late_line", bench,
         "; the late line waited " + std::to_string(bench.watch_wait) + " R beats after its data" + bench.wait_note());
}

AxiBurst fixed_burst(uint32_t id, uint64_t addr, int size, int beats) {
  AxiBurst b;
  b.id = id;
  b.addr = addr;
  b.size = size;
  b.len = beats - 1;
  b.burst = AXI_FIXED;
  return b;
}

// Every FIXED length from 16 to 256 beats, one burst at a time, at every size and an unaligned
// address, each served by exactly one line request.
void test_fixed_alone() {
  Bench bench(11);
  bench.reset();
  auto lat = [&] { return uint64_t(5) + bench.rng() % 30; };
  int lengths = 0;
  for (int beats = 16; beats <= 256; beats++) {
    const int size = beats % 7;
    const uint64_t addr = uint64_t(beats) * kPage + ((uint64_t(beats) * 37) & 0xFFF);
    const uint64_t before = bench.requests;
    const size_t done = bench.completed + 1;
    bench.queue(fixed_burst(uint32_t(beats % 8), addr, size, beats));
    const uint64_t end = bench.cycle + 2000;
    while (bench.cycle < end && bench.completed < done) bench.step(bench.chance(0.7), lat);
    if (bench.completed < done) bench.fail("FIXED burst of " + std::to_string(beats) + " beats did not complete");
    if (bench.requests != before + 1)
      bench.fail("FIXED burst of " + std::to_string(beats) + " beats took " + std::to_string(bench.requests - before) +
                 " line requests");
    lengths++;
  }
  bench.drain(lat);
  report("fixed_alone", bench, "; " + std::to_string(lengths) + " lengths" + bench.wait_note());
}

// A one-beat read whose data comes back last, behind 127 FIXED reads of 256 beats, so that its wait
// reaches close to the bound.
void test_fixed_late_line() {
  Bench bench(12);
  bench.reset();
  auto lat = [] { return uint64_t(4); };
  const uint64_t base = 0x200000;
  AxiBurst late;
  late.id = 0;
  late.addr = base + 0x40;
  late.size = 6;
  late.len = 0;
  bench.hold_new = true;
  bench.queue(late);
  for (int i = 1; i < kEntries; i++) bench.queue(fixed_burst(uint32_t(i), base + uint64_t(i) * kPage + 0x80, 6, 256));
  bench.run_until([&] { return bench.requests == uint64_t(kEntries); }, 5000, lat);
  for (int i = 1; i < kEntries; i++) bench.release((base + uint64_t(i) * kPage + 0x80) >> 6, bench.cycle + uint64_t(i));
  bench.release((base + 0x40) >> 6, bench.cycle + uint64_t(kEntries) + 8);
  bench.watching = true;
  bench.watch_line = (base + 0x40) >> 6;
  bench.drain(lat);
  if (!bench.floor_known || bench.floor_segments < 100)
    bench.fail("the late line did not land behind 100 ready FIXED segments (" + std::to_string(bench.floor_segments) +
               ")");
  report("fixed_late_line", bench,
         "; the late line waited " + std::to_string(bench.watch_other_beats) + " R beats of " +
             std::to_string(bench.watch_other_segments) + " segments, at least " + std::to_string(bench.floor_beats) +
             " beats of " + std::to_string(bench.floor_segments) + " by the rotation");
}

// A narrow FIXED read of 256 beats lands last, behind 126 single-line segments of every kind and
// FIXED lengths above 16, with a second read of its ID queued behind it.
void test_fixed_late_segment() {
  Bench bench(13);
  bench.reset();
  auto lat = [] { return uint64_t(4); };
  const uint64_t base = 0x300000;
  const uint64_t late_addr = base + 0x7C5;
  bench.hold_new = true;
  bench.queue(fixed_burst(0, late_addr, 2, 256));
  std::vector<uint64_t> lines;
  for (int i = 1; i < kEntries - 1; i++) {
    const uint64_t page = base + uint64_t(i) * kPage;
    AxiBurst b;
    b.id = uint32_t(i);
    switch (i % 4) {
      case 0:
        b = fixed_burst(b.id, page + 0x100 + uint64_t(i % 64), int(i % 7), 17 + int(bench.rng() % 240));
        break;
      case 1:
        b.addr = page + 0x200;
        b.size = 0;
        b.len = 63;
        break;
      case 2:
        b.addr = page + 0x300;
        b.size = 2;
        b.len = 15;
        b.burst = AXI_WRAP;
        break;
      default:
        b.addr = page + 0x400;
        b.size = 6;
        b.len = 0;
        break;
    }
    lines.push_back(b.addr >> 6);
    bench.queue(b);
  }
  AxiBurst follower;
  follower.id = 0;
  follower.addr = base + 0x40;
  follower.size = 6;
  follower.len = 0;
  bench.queue(follower);
  bench.run_until([&] { return bench.requests == uint64_t(kEntries); }, 5000, lat);
  const uint64_t start = bench.cycle;
  for (size_t i = 0; i < lines.size(); i++) bench.release(lines[i], start + 1 + i);
  bench.release(follower.addr >> 6, start + 1);
  bench.release(late_addr >> 6, start + uint64_t(kEntries) + 8);
  bench.watching = true;
  bench.watch_line = late_addr >> 6;

  // RREADY is held low while the rest land, so that they are still waiting when the late one does.
  while (bench.cycle < start + 10) bench.step(true, lat);
  while (bench.cycle < start + uint64_t(kEntries) + 40) bench.step(false, lat);
  bench.drain(lat);
  if (!bench.floor_known || bench.floor_segments < 100)
    bench.fail("the late segment did not land behind 100 ready segments (" + std::to_string(bench.floor_segments) +
               ")");
  report("fixed_late_segment", bench,
         "; the late segment waited " + std::to_string(bench.watch_other_beats) + " R beats of " +
             std::to_string(bench.watch_other_segments) + " segments, at least " + std::to_string(bench.floor_beats) +
             " beats of " + std::to_string(bench.floor_segments) + " by the rotation" + bench.wait_note());
}

// With RREADY low, 126 FIXED reads take one entry each, so a burst of four lines finds two free
// entries and waits, and the AR queue takes it and two more bursts.
void test_fixed_tracker_fill() {
  Bench bench(14);
  bench.reset();
  auto lat = [] { return uint64_t(6); };
  const uint64_t base = 0x400000;
  for (int i = 0; i < kEntries - 2; i++)
    bench.queue(fixed_burst(uint32_t(i % 64), base + uint64_t(i) * kPage + uint64_t(i % 61),
                            int(bench.rng() % 7), 17 + int(bench.rng() % 240)));
  AxiBurst four;
  four.id = 100;
  four.addr = base + 200 * kPage;
  four.size = 6;
  four.len = 3;
  bench.queue(four);
  for (int i = 0; i < 10; i++) bench.queue(fixed_burst(uint32_t(101 + i), base + uint64_t(201 + i) * kPage, 6, 256));
  for (int i = 0; i < 3000; i++) bench.step(false, lat);
  const size_t taken = bench.bursts.size();
  const size_t expected = size_t(kEntries - 2) + 3;
  if (taken != expected)
    bench.fail(std::to_string(taken) + " bursts taken with RREADY low, where the tracker rule gives " +
               std::to_string(expected));
  if (bench.top->axi_arready) bench.fail("ARREADY high with the tracker and the AR queue full");
  bench.drain(lat);
  report("fixed_tracker_fill", bench, "; " + std::to_string(taken) + " bursts taken with RREADY low" + bench.wait_note());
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

  Knobs fixed_mix;
  fixed_mix.ar_rate = 0.8;
  fixed_mix.narrow = 0.3;
  fixed_mix.fixed = 0.35;
  fixed_mix.fixed_beats = 256;
  fixed_mix.rready = 0.85;
  fixed_mix.lat_min = 10;
  fixed_mix.lat_span = 100;
  fixed_mix.slow = 0.1;
  fixed_mix.slow_extra = 400;
  fixed_mix.ids = 32;
  fixed_mix.cycles = 60000;
  random_test("fixed_long_mix", 21, fixed_mix);

  Knobs fixed_late;
  fixed_late.ar_rate = 1.0;
  fixed_late.narrow = 0.2;
  fixed_late.fixed = 0.6;
  fixed_late.fixed_beats = 256;
  fixed_late.rready_period = 50;
  fixed_late.rready_high = 30;
  fixed_late.lat_min = 10;
  fixed_late.lat_span = 30;
  fixed_late.slow = 0.2;
  fixed_late.slow_extra = 2000;
  fixed_late.ids = 128;
  fixed_late.cycles = 80000;
  random_test("fixed_long_late", 22, fixed_late);

  test_fixed_alone();
  test_fixed_late_line();
  test_fixed_late_segment();
  test_fixed_tracker_fill();

  std::printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
