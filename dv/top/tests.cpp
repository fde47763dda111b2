#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "bench.h"
#include "dut_bits.h"

namespace {

bool long_run = false;

struct TestResult {
  std::vector<std::string> notes;
};

using TestFunction = std::function<void(TopBench&, TestResult&)>;

AxiBurst line_burst(uint64_t addr, uint32_t id = 0) {
  AxiBurst b;
  b.addr = addr;
  b.id = id;
  b.len = 0;
  b.size = 6;
  b.burst = AXI_INCR;
  return b;
}

std::vector<TlmWriteBeat> pattern_beats(const AxiBurst& burst, uint32_t salt) {
  std::vector<TlmWriteBeat> beats(static_cast<size_t>(burst.beats()));
  for (int i = 0; i < burst.beats(); i++) {
    for (int byte = 0; byte < 64; byte++) beats[size_t(i)].data[byte] = uint8_t(salt * 31 + uint32_t(i) * 7 + uint32_t(byte));
    int low, high;
    axi_beat_lanes(burst, i, low, high);
    high = std::min(high, 63);
    beats[size_t(i)].strb = 0;
    for (int lane = low; lane <= high; lane++) beats[size_t(i)].strb |= uint64_t(1) << lane;
  }
  return beats;
}

bool wait_idle(TopBench& tb, uint64_t limit = 100000) { return tb.drain(limit); }

// Device line of a host address under the current extents.
uint64_t device_line(TopBench& tb, int port, uint64_t addr) { return tb.tlm.regs.cfg.device_line(port, addr); }

// Lines of host granule hg of a port that land on global PC g.
std::vector<uint64_t> lines_on_pc(TopBench& tb, int port, int hg, int g, size_t count, uint64_t start) {
  std::vector<uint64_t> found;
  for (uint64_t line = start; line < (uint64_t(1) << kGranLineW) && found.size() < count; line++) {
    uint64_t addr = tb.host_addr(port, hg, line);
    SpecLocation loc = spec_locate(tb.tlm.regs.cfg, device_line(tb, port, addr));
    if (loc.valid && loc.global_pc() == g) found.push_back(addr);
  }
  return found;
}

// Every column command seen on a PC other than the listed ones is a mapping fault, as is a
// command on a listed PC at a location no access used.
void check_locations(TopBench& tb, const std::map<int, std::set<std::tuple<int, int, int>>>& expected) {
  for (int g = 0; g < kNumPcs; g++) {
    auto it = expected.find(g);
    if (it == expected.end()) {
      if (tb.col_count[size_t(g)] || tb.act_count[size_t(g)]) {
        tb.fail("PC " + std::to_string(g) + " saw " + std::to_string(tb.col_count[size_t(g)]) +
                " column commands and " + std::to_string(tb.act_count[size_t(g)]) + " ACTs but no access maps there");
      }
      continue;
    }
    if (tb.col_count[size_t(g)] == 0) tb.fail("PC " + std::to_string(g) + " saw no column command");
    for (const auto& seen : tb.col_seen[size_t(g)]) {
      if (!it->second.count(std::make_tuple(seen.bank, seen.row, seen.col))) {
        tb.fail("PC " + std::to_string(g) + " column command at bank " + std::to_string(seen.bank) + " row " +
                std::to_string(seen.row) + " col " + std::to_string(seen.col) + " matches no expected location");
        return;
      }
    }
  }
}

void require_checked(TopBench& tb, uint64_t beats) {
  if (tb.tlm.beats.compared < beats) {
    tb.fail("only " + std::to_string(tb.tlm.beats.compared) +
            " read beats were compared against the model, expected at least " + std::to_string(beats));
  }
}

// TESTS
void test_one_pc_single(TopBench& tb, TestResult&) {
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  tb.record_commands = true;

  const uint64_t addr = tb.host_addr(0, 0, 0x1234);
  const SpecLocation loc = spec_locate(tb.tlm.regs.cfg, device_line(tb, 0, addr));
  AxiBurst b = line_burst(addr, 3);
  tb.hosts[0]->queue_write(b, pattern_beats(b, 1));
  wait_idle(tb);
  tb.hosts[0]->queue_read(b);
  wait_idle(tb);
  require_checked(tb, 1);
  if (tb.tlm.checked_bytes < 64) tb.fail("the read was not compared against the written line");
  check_locations(tb, {{loc.global_pc(), {std::make_tuple(loc.bank, loc.row, loc.col)}}});
  tb.check_counters();
}

void test_one_pc_stream(TopBench& tb, TestResult& result) {
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  tb.record_commands = true;

  const int target = kPcsPerStack + 3 < kNumPcs ? kPcsPerStack + 3 : 3;
  std::vector<uint64_t> addrs = lines_on_pc(tb, 0, 0, target, 48, 0);
  if (addrs.size() < 48) tb.fail("could not find 48 lines on the target PC");
  std::set<std::tuple<int, int, int>> locations;
  for (uint64_t a : addrs) {
    SpecLocation loc = spec_locate(tb.tlm.regs.cfg, device_line(tb, 0, a));
    locations.insert(std::make_tuple(loc.bank, loc.row, loc.col));
  }
  for (size_t i = 0; i < addrs.size(); i++) {
    AxiBurst b = line_burst(addrs[i], uint32_t(i % 4));
    tb.hosts[0]->queue_write(b, pattern_beats(b, uint32_t(i)));
  }
  wait_idle(tb);
  for (int round = 0; round < 2; round++) {
    for (size_t i = 0; i < addrs.size(); i++) tb.hosts[0]->queue_read(line_burst(addrs[i], uint32_t(i % 4)));
  }
  wait_idle(tb);
  require_checked(tb, 96);
  check_locations(tb, {{target, locations}});
  tb.check_counters();
  result.notes.push_back("48 lines on global PC " + std::to_string(target));
}

void test_all_ports_all_pcs(TopBench& tb, TestResult&) {
  tb.power_up();
  Layout layout = tb.basic_layout(true);
  tb.program(layout);
  tb.record_commands = true;

  std::map<int, std::set<std::tuple<int, int, int>>> expected;
  std::vector<std::pair<int, AxiBurst>> written;
  uint32_t salt = 0;
  for (int p = 0; p < kNumPorts; p++) {
    for (int g = 0; g < kNumPcs; g++) {
      std::vector<uint64_t> addrs = lines_on_pc(tb, p, g % 2, g, 2, tb.rng.below(1 << 20));
      if (addrs.size() < 2) tb.fail("no line of port " + std::to_string(p) + " maps to PC " + std::to_string(g));
      for (uint64_t a : addrs) {
        SpecLocation loc = spec_locate(tb.tlm.regs.cfg, device_line(tb, p, a));
        expected[g].insert(std::make_tuple(loc.bank, loc.row, loc.col));
        AxiBurst b = line_burst(a, uint32_t(g % 8));
        tb.hosts[size_t(p)]->queue_write(b, pattern_beats(b, salt++));
        written.push_back({p, b});
      }
    }
  }
  wait_idle(tb);
  for (const auto& w : written) tb.hosts[size_t(w.first)]->queue_read(w.second);
  wait_idle(tb);
  require_checked(tb, written.size());
  if (tb.tlm.checked_bytes < 64 * written.size()) tb.fail("some read-back lines were not fully compared");
  tb.record_commands = false;
  check_locations(tb, expected);
}

void test_bursts_directed(TopBench& tb, TestResult& result) {
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  int count = 0;
  uint32_t salt = 7;
  for (int port = 0; port < std::min(2, kNumPorts); port++) {
    AxiHostAgent& host = *tb.hosts[size_t(port)];
    uint64_t page = tb.host_addr(port, 1, 0x3000ull * uint64_t(port + 1));
    for (int type : {AXI_INCR, AXI_WRAP, AXI_FIXED}) {
      for (int size = 0; size <= 6; size++) {
        std::vector<int> lengths;
        if (type == AXI_INCR) lengths = {0, 1, 3, 15, 63, 255};
        if (type == AXI_WRAP) lengths = {1, 3, 7, 15};
        if (type == AXI_FIXED) lengths = {0, 3, 15};
        for (int len : lengths) {
          AxiBurst b;
          b.burst = type;
          b.size = size;
          b.len = len;
          b.id = uint32_t(count % 5);
          const uint64_t total = (uint64_t(len) + 1) << size;
          if (type == AXI_INCR && total > 4096) continue;
          uint64_t offset = 0;
          if (type == AXI_INCR) offset = (4096 - total) & ~((uint64_t(1) << size) - 1) & 0x7C0;
          if (type == AXI_WRAP) offset = (total * 3 / 2) & ~((uint64_t(1) << size) - 1) & 0xFFF;
          if (type == AXI_FIXED) offset = 0x140 + (size < 6 ? 3u << size : 0);
          b.addr = page + offset;
          if (axi_protocol_error(b)) continue;
          for (int pass = 0; pass < 2; pass++) {
            std::vector<TlmWriteBeat> beats = pass ? host.random_beats(b, 0.5) : pattern_beats(b, salt++);
            host.queue_write(b, beats);
            tb.drain();
            host.queue_read(b);
            AxiBurst cover = b;
            cover.burst = AXI_INCR;
            cover.size = 6;
            cover.addr = (b.addr & ~uint64_t(0xFFF));
            cover.len = 63;
            host.queue_read(cover);
            tb.drain();
            count++;
          }
          page += 4096;
        }
      }
    }
    // unaligned INCR starts
    for (int size = 1; size <= 6; size++) {
      AxiBurst b;
      b.burst = AXI_INCR;
      b.size = size;
      b.len = 5;
      b.addr = page + 0x81 + uint64_t(size);
      host.queue_write(b, pattern_beats(b, salt++));
      tb.drain();
      host.queue_read(b);
      tb.drain();
      count++;
      page += 4096;
    }
  }
  require_checked(tb, 1000);
  tb.check_counters();
  result.notes.push_back(std::to_string(count) + " burst shapes written and read back");
}

// FIXED reads of 17 to 256 beats at every size, each from a written line, mixed with one-line
// reads of other IDs and with RREADY low in some cycles.
void test_fixed_long_read(TopBench& tb, TestResult& result) {
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  static const int kLengths[] = {17, 31, 64, 100, 128, 200, 255, 256};
  uint32_t salt = 11;
  uint64_t fixed_beats = 0;
  int bursts = 0;
  for (int port = 0; port < std::min(2, kNumPorts); port++) {
    AxiHostAgent& host = *tb.hosts[size_t(port)];
    host.knobs.rready = 0.7;
    std::vector<uint64_t> lines;
    for (int k = 0; k < 16; k++) {
      lines.push_back(tb.host_addr(port, 1, 0x7000ull * uint64_t(port + 1) + 64ull * uint64_t(k)));
      AxiBurst b = line_burst(lines.back());
      host.queue_write(b, pattern_beats(b, salt++));
    }
    tb.drain();
    for (int size = 0; size <= 6; size++) {
      for (int k = 0; k < 8; k++) {
        AxiBurst b;
        b.burst = AXI_FIXED;
        b.size = size;
        b.len = kLengths[(k + size) % 8] - 1;
        b.id = uint32_t(k % 4);
        b.addr = lines[size_t(k)] + ((uint64_t(k) * 13 + uint64_t(size) * 5) & 63);
        host.queue_read(b);
        host.queue_read(line_burst(lines[size_t(8 + k)], uint32_t(4 + k % 3)));
        fixed_beats += uint64_t(b.beats());
        bursts++;
      }
      tb.drain();
    }
  }
  require_checked(tb, fixed_beats + uint64_t(bursts));
  tb.check_counters();
  result.notes.push_back(std::to_string(bursts) + " FIXED reads of " + std::to_string(fixed_beats) + " beats");
}

TrafficMix default_mix() {
  TrafficMix mix;
  return mix;
}

void random_run(TopBench& tb, TestResult& result, const TrafficMix& mix, const AxiKnobs& knobs, uint64_t cycles,
                bool random_tables) {
  tb.power_up();
  Layout layout = tb.basic_layout(random_tables);
  tb.program(layout);
  for (auto& host : tb.hosts) host->knobs = knobs;
  tb.start_random_traffic(layout, mix);
  tb.run(cycles);
  tb.drain();
  tb.check_counters();
  uint64_t reads = 0, writes = 0;
  for (auto& host : tb.hosts) {
    reads += host->reads_done;
    writes += host->writes_done;
  }
  require_checked(tb, 200);
  result.notes.push_back(std::to_string(reads) + " reads, " + std::to_string(writes) + " writes, " +
                         std::to_string(tb.tlm.window_reads) + " read beats inside a write window");
}

void test_random_traffic(TopBench& tb, TestResult& result) {
  AxiKnobs knobs;
  knobs.ar_gap = knobs.aw_gap = knobs.w_gap = 0.3;
  knobs.rready = knobs.bready = 0.8;
  knobs.w_lead = 0.5;
  TrafficMix mix = default_mix();
  mix.pages_per_granule = 4;
  random_run(tb, result, mix, knobs, long_run ? 200000 : 20000, true);
}

void test_backpressure(TopBench& tb, TestResult& result) {
  AxiKnobs knobs;
  knobs.rready = 0.15;
  knobs.bready = 0.15;
  knobs.w_lead = 0.3;
  TrafficMix mix = default_mix();
  mix.max_outstanding = 48;
  mix.pages_per_granule = 2;
  random_run(tb, result, mix, knobs, long_run ? 100000 : 12000, false);
}

void test_isolation_random(TopBench& tb, TestResult& result) {
  tb.power_up();
  Layout base = tb.basic_layout(true);
  tb.program(base);
  const int dev_used = 2 * kNumPorts + 2;
  for (int round = 0; round < 3 && !tb.stalled; round++) {
    // random extents and owners over device granules that all lie in regions or just beyond
    for (int d = 0; d < dev_used; d++) {
      const bool valid = tb.rng.chance(0.8);
      tb.apb_write(0x3000 + 4 * uint32_t(d), (valid ? 0x80000000u : 0) | uint32_t(tb.rng.below(kNumPorts)));
    }
    Layout layout = base;
    for (int p = 0; p < kNumPorts; p++) {
      layout.legal_granules[p].clear();
      for (int hg = 0; hg < 6; hg++) {
        const bool valid = tb.rng.chance(0.85);
        tb.apb_write(0x2000 + 0x100 * uint32_t(p) + 4 * uint32_t(hg),
                     (valid ? 0x80000000u : 0) | uint32_t(tb.rng.below(uint64_t(dev_used))));
        layout.legal_granules[p].push_back(hg);
      }
    }
    tb.apb_sync();
    TrafficMix mix = default_mix();
    mix.pages_per_granule = 3;
    AxiKnobs knobs;
    knobs.ar_gap = knobs.aw_gap = 0.2;
    knobs.rready = 0.9;
    for (auto& host : tb.hosts) host->knobs = knobs;
    tb.start_random_traffic(layout, mix);
    tb.run(long_run ? 40000 : 6000);
    tb.drain();
  }
  tb.check_counters();
  require_checked(tb, 200);
  uint64_t decerr = 0;
  for (auto& host : tb.hosts) decerr += host->resp_count[AXI_DECERR];
  if (decerr == 0) tb.fail("no DECERR was seen, so isolation was not exercised");
  result.notes.push_back(std::to_string(decerr) + " DECERR responses, " + std::to_string(tb.tlm.iso_err.min) +
                         " isolation failures");
}

// Port 0 owns device granule 1 and holds the W beats of a checked write while software moves the
// granule to port 1. Port 0's agent runs on a model that sees no extent, so its write is expected
// to be revoked with DECERR, and port 1 must read back its own data.
void test_isolation_reassign(TopBench& tb, TestResult& result) {
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  const int dev = 1;
  const uint64_t line = 0x155;
  const uint64_t old_addr = tb.host_addr(0, 1, line);
  const uint64_t new_addr = tb.host_addr(1, 3, line);

  Tlm revoked_model;
  std::unique_ptr<AxiHostAgent> port0(new AxiHostAgent(0, &revoked_model, &tb.rng));
  std::swap(port0, tb.hosts[0]);
  AxiKnobs hold;
  hold.w_gap = 1.0;
  tb.hosts[0]->knobs = hold;
  AxiBurst old_write = line_burst(old_addr, 5);
  tb.hosts[0]->queue_write(old_write, pattern_beats(old_write, 17));
  tb.run(40);

  // reassign
  tb.apb_wait_max = 0;
  tb.apb_write(0x2000 + 4 * 1, 0);
  tb.apb_write(0x3000 + 4 * uint32_t(dev), 0x80000000u | 1u);
  tb.apb_write(0x2000 + 0x100 + 4 * 3, 0x80000000u | uint32_t(dev));
  tb.apb_sync();
  if (tb.apb_wait_max != 0) {
    tb.fail("reassign with no line in flight waited " + std::to_string(tb.apb_wait_max) + " cycles for PREADY");
  }

  AxiBurst new_write = line_burst(new_addr, 6);
  tb.hosts[1]->queue_write(new_write, pattern_beats(new_write, 23));
  tb.run_until([&tb] { return tb.hosts[1]->idle(); }, 5000, "port 1 write");

  tb.hosts[0]->knobs = AxiKnobs();
  tb.run_until([&tb] { return tb.hosts[0]->idle(); }, 5000, "port 0 held write");
  tb.run(100);
  tb.hosts[1]->queue_read(new_write);
  tb.run_until([&tb] { return tb.hosts[1]->idle(); }, 5000, "port 1 read");
  require_checked(tb, 1);
  if (tb.hosts[0]->resp_count[AXI_DECERR] != 1) tb.fail("the held write of port 0 was not answered DECERR");

  // error log
  tb.apb_read(0x520, [&tb](uint32_t v) {
    if (v != 1) tb.fail("CNT_ISO_ERR " + std::to_string(v) + " after one revoked line, expected 1");
  });
  tb.apb_read(0x400, [&tb](uint32_t v) {
    if ((v & 0x107) != 0x1) tb.fail("ERR_STATUS " + std::to_string(v) + " after one revoked line");
  });
  tb.apb_read(0x404, [&tb](uint32_t v) {
    if ((v & 0x313) != 0x110) tb.fail("ERR_INFO " + std::to_string(v) + ", expected port 0 write isolation");
  });
  tb.apb_read(0x408, [&tb, old_addr](uint32_t v) {
    if (v != uint32_t(old_addr)) tb.fail("ERR_ADDR_LO " + std::to_string(v) + ", expected the held burst");
  });
  tb.apb_sync();
  for (const std::string& e : tb.hosts[0]->errors) tb.fail("port 0: " + e);
  std::swap(port0, tb.hosts[0]);

  // fence wait for one line in flight to an idle PC, offered at every distance from the write
  uint64_t longest = 0;
  for (int delay = 0; delay < 12 && !tb.stalled; delay++) {
    AxiBurst b = line_burst(tb.host_addr(1, 0, 0x300 + uint64_t(delay)), 2);
    tb.hosts[1]->queue_write(b, pattern_beats(b, uint32_t(delay)));
    tb.run(uint64_t(delay));
    tb.apb_wait_max = 0;
    tb.apb_write(0x3000 + 4 * (kDevGranules - 1), 0);
    tb.apb_sync();
    longest = std::max(longest, tb.apb_wait_max);
    tb.drain();
  }
  if (longest == 0) tb.fail("no OWNER write waited for a line in flight");
  if (longest > 7) tb.fail("an OWNER write behind one line waited " + std::to_string(longest) + " cycles, limit 7");
  result.notes.push_back("longest fence wait " + std::to_string(longest) + " cycles");
}

void add_miss_granule(TopBench& tb, Layout& layout) {
  for (int p = 0; p < kNumPorts; p++) {
    const int dev = 2 * kNumPorts + p;
    tb.apb_write(0x3000 + 4 * uint32_t(dev), 0x80000000u | uint32_t(p));
    tb.apb_write(0x2000 + 0x100 * uint32_t(p) + 4 * 2, 0x80000000u | uint32_t(dev));
    layout.legal_granules[p].push_back(2);
  }
  tb.apb_sync();
}

void test_region_miss(TopBench& tb, TestResult& result) {
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  add_miss_granule(tb, layout);

  // directed: one read and one write burst outside every region
  AxiBurst b = line_burst(tb.host_addr(0, 2, 0x40), 1);
  b.len = 3;
  tb.hosts[0]->queue_write(b, pattern_beats(b, 3));
  tb.drain();
  tb.hosts[0]->queue_read(b);
  tb.drain();
  if (tb.hosts[0]->resp_count[AXI_DECERR] != 5) {
    tb.fail("expected 4 DECERR read beats and one DECERR B, saw " + std::to_string(tb.hosts[0]->resp_count[AXI_DECERR]));
  }
  tb.check_counters();

  AxiKnobs knobs;
  knobs.rready = knobs.bready = 0.7;
  for (auto& host : tb.hosts) host->knobs = knobs;
  TrafficMix mix = default_mix();
  mix.pages_per_granule = 3;
  tb.start_random_traffic(layout, mix);
  tb.run(long_run ? 50000 : 8000);
  tb.drain();
  tb.check_counters();
  require_checked(tb, 100);
  result.notes.push_back(std::to_string(tb.tlm.region_err.min) + " lines outside every region");
}

void test_region_disable_live(TopBench& tb, TestResult& result) {
  tb.power_up();
  Layout layout = tb.basic_layout(true);
  tb.program(layout);
  TrafficMix mix = default_mix();
  mix.pages_per_granule = 3;
  AxiKnobs knobs;
  knobs.ar_gap = knobs.aw_gap = 0.1;
  knobs.rready = knobs.bready = 0.8;
  for (auto& host : tb.hosts) host->knobs = knobs;
  tb.start_random_traffic(layout, mix);
  uint64_t decerr_before = 0;
  for (int round = 0; round < (long_run ? 6 : 2) && !tb.stalled; round++) {
    tb.run(3000);
    // region 0 is device granule 0, host granule 0 of port 0
    const int region = int(tb.rng.below(uint64_t(std::min(2 * kNumPorts, kNumRegions))));
    tb.apb_write(0x1004 + 0x20 * uint32_t(region), uint32_t(kGranLineW) << 8);
    tb.apb_sync();
    tb.run(3000);
    for (auto& host : tb.hosts) decerr_before += host->resp_count[AXI_DECERR];
    tb.apb_write(0x1004 + 0x20 * uint32_t(region), 1u | (uint32_t(kGranLineW) << 8));
    tb.apb_sync();
  }
  tb.run(2000);
  tb.drain();
  tb.check_counters();
  require_checked(tb, 200);
  if (decerr_before == 0) tb.fail("no DECERR while a region was disabled");
  result.notes.push_back(std::to_string(tb.tlm.region_err.min) + ".." + std::to_string(tb.tlm.region_err.max) +
                         " lines outside every region");
}

void test_protocol_errors(TopBench& tb, TestResult& result) {
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  AxiHostAgent& host = *tb.hosts[kNumPorts - 1];
  const int port = kNumPorts - 1;
  const uint64_t page = tb.host_addr(port, 0, 0x5000);
  std::vector<AxiBurst> bad;
  AxiBurst b = line_burst(page + 0xFC0, 2);
  b.len = 1;  // crosses 4 KB
  bad.push_back(b);
  b = line_burst(page, 2);
  b.burst = AXI_RESERVED;
  bad.push_back(b);
  b = line_burst(page, 2);
  b.burst = AXI_WRAP;
  b.len = 2;  // three beats
  bad.push_back(b);
  b = line_burst(page + 4, 2);
  b.burst = AXI_WRAP;
  b.size = 3;
  b.len = 3;  // unaligned wrap
  bad.push_back(b);
  b = line_burst(page, 2);
  b.size = 7;  // 128 bytes
  bad.push_back(b);
  b = line_burst(page + 0x800, 2);
  b.size = 2;
  b.len = 255;
  b.addr = page + 0xC04;  // narrow INCR that runs past the page
  bad.push_back(b);

  int index = 0;
  for (const AxiBurst& burst : bad) {
    for (int write = 0; write < 2 && !tb.stalled; write++) {
      if (write) {
        host.queue_write(burst, pattern_beats(burst, 9));
      } else {
        host.queue_read(burst);
      }
      tb.drain();
      tb.apb_read(0x400, [&tb](uint32_t v) {
        if ((v & 0x107) != 0x4) tb.fail("ERR_STATUS " + std::to_string(v) + " after one protocol error");
      });
      tb.apb_read(0x404, [&tb, port, write](uint32_t v) {
        const uint32_t expected = uint32_t(port) | (uint32_t(write) << 4) | (3u << 8);
        if ((v & 0x313) != expected) tb.fail("ERR_INFO " + std::to_string(v) + ", expected " + std::to_string(expected));
      });
      const uint64_t addr = burst.addr;
      tb.apb_read(0x408, [&tb, addr](uint32_t v) {
        if (v != uint32_t(addr)) tb.fail("ERR_ADDR_LO " + std::to_string(v) + " is not the burst address");
      });
      tb.apb_read(0x40C, [&tb, addr](uint32_t v) {
        if ((v & 3) != uint32_t(addr >> 32)) tb.fail("ERR_ADDR_HI does not hold AxADDR[33:32]");
      });
      tb.apb_write(0x400, 0x107);
      tb.apb_read(0x400, [&tb](uint32_t v) {
        if (v & 0x107) tb.fail("ERR_STATUS did not clear on write-one");
      });
      tb.apb_sync();
      tb.tlm.clear_errors();
      index++;
    }
  }
  if (host.resp_count[AXI_SLVERR] == 0) tb.fail("no SLVERR was returned");
  // the port still works afterwards
  AxiBurst good = line_burst(page + 0x100, 1);
  host.queue_write(good, pattern_beats(good, 4));
  tb.drain();
  host.queue_read(good);
  tb.drain();
  require_checked(tb, 1);
  tb.check_counters();
  result.notes.push_back(std::to_string(index) + " erroneous bursts, " + std::to_string(host.resp_count[AXI_SLVERR]) +
                         " SLVERR responses");
}

void test_random_errors(TopBench& tb, TestResult& result) {
  tb.power_up();
  Layout layout = tb.basic_layout(true);
  tb.program(layout);
  add_miss_granule(tb, layout);
  TrafficMix mix = default_mix();
  mix.protocol_error = 0.08;
  mix.other_granule = 0.08;
  mix.pages_per_granule = 3;
  AxiKnobs knobs;
  knobs.ar_gap = knobs.aw_gap = knobs.w_gap = 0.2;
  knobs.rready = knobs.bready = 0.7;
  knobs.w_lead = 0.4;
  for (auto& host : tb.hosts) host->knobs = knobs;
  tb.start_random_traffic(layout, mix);
  tb.run(long_run ? 100000 : 12000);
  tb.drain();
  tb.check_counters();
  require_checked(tb, 200);
  uint64_t slverr = 0, decerr = 0;
  for (auto& host : tb.hosts) {
    slverr += host->resp_count[AXI_SLVERR];
    decerr += host->resp_count[AXI_DECERR];
  }
  result.notes.push_back(std::to_string(slverr) + " SLVERR, " + std::to_string(decerr) + " DECERR responses");
}

void test_reset_under_traffic(TopBench& tb, TestResult& result) {
  int resets = 0;
  for (int round = 0; round < (long_run ? 8 : 3) && !tb.stalled; round++) {
    tb.power_up();
    Layout layout = tb.basic_layout(true);
    tb.program(layout);
    AxiKnobs knobs;
    knobs.ar_gap = knobs.aw_gap = 0.1;
    knobs.rready = knobs.bready = 0.8;
    knobs.w_lead = 0.4;
    for (auto& host : tb.hosts) host->knobs = knobs;
    TrafficMix mix = default_mix();
    mix.pages_per_granule = 3;
    tb.start_random_traffic(layout, mix);
    tb.run(uint64_t(tb.rng.range(1500, 5000)));
    if (round % 2 == 1) {
      // reset while the register port is busy as well
      for (int i = 0; i < 8; i++) tb.apb_read(0x500);
      tb.run(3);
    }
    resets++;
  }
  // the last round runs to completion and checks everything
  tb.drain();
  tb.check_counters();
  require_checked(tb, 50);
  result.notes.push_back(std::to_string(resets) + " resets under traffic");
}

void test_registers(TopBench& tb, TestResult& result) {
  RegModel& regs = tb.tlm.regs;
  tb.power_up([&tb] {
    // reset values of every predictable register
    for (uint32_t a : {0x000u, 0x004u, 0x010u, 0x180u, 0x184u, 0x188u, 0x200u, 0x204u, 0x208u, 0x20Cu, 0x300u, 0x30Cu,
                       0x410u}) {
      tb.apb_read(a);
    }
    for (uint32_t a = 0x100; a <= 0x140; a += 4) tb.apb_read(a);
    // RW* registers take writes while every PHY-ready is low
    tb.apb_write(0x100, 9);
    tb.apb_read(0x100);
    tb.apb_write(0x100, 6);
    tb.apb_write(0x13C, 150);
    tb.apb_read(0x13C);
    tb.apb_write(0x13C, 140);
    tb.apb_write(0x188, tb.tlm.regs.sched_ctrl);
    tb.apb_read(0x188);
  });
  // and are refused once one is high
  tb.apb_write(0x100, 9);
  tb.apb_read(0x100);
  tb.apb_write(0x180, 1000);
  tb.apb_read(0x180);
  tb.apb_write(0x184, 0x404);

  // unmapped and read-only
  for (uint32_t a : {0x008u, 0x014u, 0x144u, 0x18Cu, 0x214u, 0x310u, 0x418u, 0x53Cu, 0x0FFCu, 0x4900u, 0x5000u,
                     0x1002u}) {
    tb.apb_read(a);
    tb.apb_write(a, 0x12345678);
  }
  for (uint32_t a : {0x000u, 0x004u, 0x210u, 0x304u, 0x308u, 0x404u, 0x408u, 0x40Cu, 0x500u, 0x520u, 0x538u}) {
    tb.apb_write(a, 0xFFFFFFFF);
  }
  tb.apb_read(0x000);
  if (kNumPorts < 4) {
    tb.apb_read(0x510);
    tb.apb_read(0x2000 + 0x100 * kNumPorts);
    tb.apb_write(0x2000 + 0x100 * kNumPorts, 0x80000001);
  }
  if (kNumStacks < 2) {
    tb.apb_read(0x530);
    tb.apb_read(0x1010);
    tb.apb_write(0x1010, 0);
  }

  // plain RW
  tb.apb_write(0x200, 180 | (20 << 8));
  tb.apb_read(0x200);
  tb.apb_write(0x200, 192 | (16 << 8));
  tb.apb_write(0x204, 8 | (20 << 8));
  tb.apb_write(0x208, 0x123456);
  tb.apb_write(0x20C, 100 | (6 << 16));
  tb.apb_write(0x410, 0xF);
  for (uint32_t a : {0x204u, 0x208u, 0x20Cu, 0x410u}) tb.apb_read(a);
  tb.apb_write(0x410, 0);

  // extents and owners
  for (int p = 0; p < kNumPorts; p++) {
    tb.apb_write(0x2000 + 0x100 * uint32_t(p) + 4 * uint32_t(p + 9), 0x80000000u | uint32_t(p + 3));
    tb.apb_read(0x2000 + 0x100 * uint32_t(p) + 4 * uint32_t(p + 9));
    tb.apb_read(0x2000 + 0x100 * uint32_t(p) + 4 * 63);
  }
  tb.apb_write(0x3000 + 4 * (kDevGranules - 1), 0x80000000u | uint32_t(kNumPorts - 1));
  tb.apb_read(0x3000 + 4 * (kDevGranules - 1));
  tb.apb_read(0x3000);

  // region rules, on region 6
  const uint32_t block = 0x1000 + 0x20 * 6;
  tb.apb_write(0x4000 + 0x600, 0);             // budget 0: refused
  tb.apb_write(block + 12, 10 | (10 << 8));    // budget 10 on stack 0
  tb.apb_read(block + 12);
  tb.apb_write(0x4000 + 0x600 + 4, 9);          // slot 9: accepted
  tb.apb_write(0x4000 + 0x600 + 8, 10);         // slot 10: refused
  tb.apb_write(0x4000 + 0x600 + 12, 1u << 8 | 0);  // stack 1: refused on one stack, budget 0 on two
  tb.apb_read(0x4000 + 0x600 + 4);
  tb.apb_read(0x4000 + 0x600 + 8);
  tb.apb_write(block, 0x401);                   // base not aligned to 1024 lines
  tb.apb_write(block + 4, 1 | (10 << 8));       // enable refused
  tb.apb_read(block + 4);
  tb.apb_write(block, 0x800);
  tb.apb_write(block + 4, 1 | (9 << 8));        // size below range
  tb.apb_write(block + 4, 1 | (uint32_t(kDevLineW + 1) << 8));  // size above range
  tb.apb_write(block + 4, 1 | (12 << 8));       // base 0x800 not aligned to 4096 lines
  tb.apb_write(block + 4, 1 | (11 << 8));       // accepted
  tb.apb_read(block + 4);
  tb.apb_write(block, 0x1000);                  // refused while enabled
  tb.apb_write(block + 8, 0x100);
  tb.apb_write(block + 12, 20);
  tb.apb_write(0x4000 + 0x600 + 16, 3);
  tb.apb_write(block + 4, 1 | (12 << 8));       // size change while enabled
  tb.apb_write(block + 4, 0 | (12 << 8));       // disables, size field ignored
  tb.apb_write(block + 4, 0 | (11 << 8));       // size written while disabled
  for (uint32_t a = block; a < block + 8 + 8 * kNumStacks; a += 4) tb.apb_read(a);
  tb.apb_write(block + 8, 0x40000);
  tb.apb_read(block + 8);

  // staging and migration control in auto mode
  tb.apb_write(0x30C, 6);
  tb.apb_read(0x30C);
  tb.apb_write(0x4800 + 4 * 5, 7);             // slot 7 < budget 10: accepted
  tb.apb_write(0x4800 + 4 * 6, 12);            // refused
  tb.apb_read(0x4800 + 4 * 5);
  tb.apb_read(0x4800 + 4 * 6);
  tb.apb_write(0x010, 3);
  tb.apb_read(0x010);
  tb.apb_write(0x4800 + 4 * 7, 1);
  tb.apb_write(0x30C, 2);
  tb.apb_write(0x300, 1);
  tb.apb_write(0x010, 1);
  tb.apb_read(0x30C);
  tb.apb_read(0x300);

  // status clears are accepted
  tb.apb_write(0x400, 0x107);
  tb.apb_write(0x414, 0xF);
  tb.apb_read(0x400, [&tb](uint32_t v) {
    if (v) tb.fail("ERR_STATUS not zero after reset");
  });
  tb.apb_read(0x414, [&tb](uint32_t v) {
    if (v) tb.fail("INT_STATUS not zero after reset");
  });

  // temperature status
  tb.apb_sync();
  tb.temp[0].set(150);
  if (kNumStacks > 1) tb.temp[1].set(201);
  tb.run(12);
  tb.apb_read(0x210, [&tb](uint32_t v) {
    uint32_t expected = (150u << 8) | (kNumStacks > 1 ? (201u << 16) | 2u : 0u);
    if (v != expected) tb.fail("THERM_STATUS " + std::to_string(v) + ", expected " + std::to_string(expected));
  });
  tb.apb_sync();
  tb.temp[0].set(193);
  tb.run(12);
  tb.apb_read(0x210, [&tb](uint32_t v) {
    if (!(v & 1)) tb.fail("THERM_STATUS hot flag of stack 0 clear at code 193");
  });
  tb.apb_sync();
  tb.temp[0].set(177);  // inside the hysteresis band: stays hot
  tb.run(12);
  tb.apb_read(0x210, [&tb](uint32_t v) {
    if (!(v & 1)) tb.fail("hot flag of stack 0 cleared at 177, inside the hysteresis band");
  });
  tb.apb_sync();
  tb.temp[0].set(175);
  tb.run(12);
  tb.apb_read(0x210, [&tb](uint32_t v) {
    if (v & 1) tb.fail("hot flag of stack 0 still set at 175");
  });
  tb.apb_sync();
  tb.temp[0].set(100);
  if (kNumStacks > 1) tb.temp[1].set(100);
  tb.run(20);
  (void)regs;
  result.notes.push_back(std::to_string(tb.apb.transfers) + " APB transfers");
}

void test_counters(TopBench& tb, TestResult& result) {
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  add_miss_granule(tb, layout);
  int lines = 0;
  for (int p = 0; p < kNumPorts; p++) {
    AxiHostAgent& host = *tb.hosts[size_t(p)];
    for (int i = 0; i < 10; i++) {
      AxiBurst b = line_burst(tb.host_addr(p, i % 2, 0x800 + 64 * uint64_t(i)), uint32_t(i % 3));
      b.len = i;
      host.queue_write(b, pattern_beats(b, uint32_t(i)));
      host.queue_read(b);
      lines += i + 1;
    }
    AxiBurst narrow = line_burst(tb.host_addr(p, 0, 0x2000), 1);
    narrow.size = 2;
    narrow.len = 255;
    host.queue_read(narrow);
    host.queue_write(narrow, pattern_beats(narrow, 5));
    AxiBurst iso = line_burst(tb.host_addr(p, 7, 0x10), 2);
    host.queue_read(iso);
    host.queue_write(iso, pattern_beats(iso, 6));
    AxiBurst miss = line_burst(tb.host_addr(p, 2, 0x10), 2);
    miss.len = 2;
    host.queue_read(miss);
    host.queue_write(miss, pattern_beats(miss, 7));
  }
  tb.drain();
  tb.check_counters();
  for (int p = 0; p < kNumPorts; p++) {
    if (tb.tlm.rd_lines[p].min != tb.tlm.rd_lines[p].max) tb.fail("counter expectation is not exact");
  }
  tb.run(uint64_t(tb.trefi) * 2);
  tb.check_counters();
  uint64_t refpb = 0;
  for (int s = 0; s < kNumStacks; s++) refpb += tb.refpb_total[s];
  if (refpb == 0) tb.fail("no REFpb was issued in two refresh intervals");
  result.notes.push_back(std::to_string(lines) + " lines per port plus narrow, isolation and region-miss bursts");
}

void test_errors_irq(TopBench& tb, TestResult&) {
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  add_miss_granule(tb, layout);
  tb.apb_write(0x410, 1);
  tb.apb_sync();
  tb.run(4);
  if (tb.dut->irq) tb.fail("irq high with no error");
  const int port = kNumPorts - 1;
  AxiBurst iso = line_burst(tb.host_addr(port, 9, 0x123), 4);
  tb.hosts[size_t(port)]->queue_write(iso, pattern_beats(iso, 1));
  tb.drain();
  tb.run(4);
  if (!tb.dut->irq) tb.fail("irq low after an isolation error with INT_ENABLE[0] set");
  tb.apb_read(0x400, [&tb](uint32_t v) {
    if ((v & 0x107) != 1) tb.fail("ERR_STATUS " + std::to_string(v) + " after one isolation error");
  });
  tb.apb_read(0x404, [&tb, port](uint32_t v) {
    if ((v & 0x313) != (uint32_t(port) | (1u << 4) | (1u << 8))) tb.fail("ERR_INFO " + std::to_string(v));
  });
  tb.apb_read(0x408, [&tb, iso](uint32_t v) {
    if (v != uint32_t(iso.addr)) tb.fail("ERR_ADDR_LO does not hold the burst address");
  });
  tb.apb_read(0x40C, [&tb, iso](uint32_t v) {
    if ((v & 3) != uint32_t(iso.addr >> 32)) tb.fail("ERR_ADDR_HI does not hold AxADDR[33:32]");
  });
  tb.apb_read(0x414, [&tb](uint32_t v) {
    if (!(v & 1)) tb.fail("INT_STATUS[0] clear after an error");
  });
  // a region miss read next: the first error is kept and [8] is set
  AxiBurst miss = line_burst(tb.host_addr(0, 2, 0x40), 1);
  tb.hosts[0]->queue_read(miss);
  tb.drain();
  tb.apb_read(0x400, [&tb](uint32_t v) {
    if ((v & 0x107) != 0x103) tb.fail("ERR_STATUS " + std::to_string(v) + " after isolation then region errors");
  });
  tb.apb_read(0x404, [&tb, port](uint32_t v) {
    if ((v & 0x313) != (uint32_t(port) | (1u << 4) | (1u << 8))) tb.fail("ERR_INFO changed by a second error");
  });
  tb.apb_write(0x400, 0x107);
  tb.apb_write(0x414, 0xF);
  tb.apb_sync();
  tb.run(4);
  if (tb.dut->irq) tb.fail("irq still high after both status registers were cleared");
  tb.apb_read(0x400, [&tb](uint32_t v) {
    if (v & 0x107) tb.fail("ERR_STATUS not clear");
  });
  // with the enable off, an error sets status but leaves irq low
  tb.apb_write(0x410, 0);
  tb.hosts[0]->queue_read(miss);
  tb.drain();
  tb.run(4);
  if (tb.dut->irq) tb.fail("irq high with INT_ENABLE clear");
  tb.apb_read(0x404, [&tb](uint32_t v) {
    if ((v & 0x313) != (0u | (0u << 4) | (2u << 8))) tb.fail("ERR_INFO " + std::to_string(v) + " after a region miss read");
  });
  tb.apb_sync();
}

void test_refresh_hot(TopBench& tb, TestResult& result) {
  tb.power_up();
  Layout layout = tb.basic_layout(true);
  tb.program(layout);
  TrafficMix mix = default_mix();
  mix.pages_per_granule = 16;
  mix.narrow = 0.1;
  AxiKnobs knobs;
  for (auto& host : tb.hosts) host->knobs = knobs;
  tb.start_random_traffic(layout, mix);
  tb.run(4000);
  for (int s = 0; s < kNumStacks; s++) tb.temp[s].ramp_to(230, 8);
  tb.run(long_run ? 40000 : 8000);
  tb.apb_read(0x210, [&tb](uint32_t v) {
    if ((v & 3) != (kNumStacks > 1 ? 3u : 1u)) tb.fail("THERM_STATUS hot flags " + std::to_string(v & 3) + " at 230");
  });
  for (int s = 0; s < kNumStacks; s++) tb.temp[s].ramp_to(90, 8);
  tb.run(long_run ? 20000 : 6000);
  tb.drain();
  tb.check_counters();
  uint64_t ticks = 0, refpb = 0, refab = 0;
  for (int s = 0; s < kNumStacks; s++) {
    ticks += tb.ticks_seen[s];
    refpb += tb.refpb_total[s];
    refab += tb.refab_total[s];
  }
  if (ticks == 0) tb.fail("no refresh tick in the run");
  result.notes.push_back(std::to_string(ticks) + " ticks, " + std::to_string(refpb) + " REFpb, " +
                         std::to_string(refab) + " REFab");
}

// Region 1 is shrunk to 4096 lines (64-line buckets) so a migration finishes in a short run.
Layout migration_layout(TopBench& tb) {
  Layout layout = tb.basic_layout(false);
  for (LayoutRegion& r : layout.regions) {
    if (r.index != 1) continue;
    r.size_log2 = 12;
    for (int s = 0; s < kNumStacks; s++) r.budget[s] = 64;
  }
  return layout;
}

// Writes MIG_REGION, STAGING and MIG_CTRL. An accepted start must be busy a few cycles later, so a
// STAGING write is then refused.
void start_migration(TopBench& tb, int region, const std::vector<TlmEntry>& staging, int& moving, bool accepted) {
  const TlmConfig& cfg = tb.tlm.regs.cfg;
  tb.apb_write(0x30C, uint32_t(region));
  moving = 0;
  for (int i = 0; i < kTableEntries; i++) {
    tb.apb_write(0x4800 + 4 * uint32_t(i), uint32_t(staging[size_t(i)].slot) | (uint32_t(staging[size_t(i)].stack) << 8));
    if (staging[size_t(i)].slot != cfg.table[region][i].slot || staging[size_t(i)].stack != cfg.table[region][i].stack) {
      moving++;
    }
  }
  tb.apb_write(0x20C, 256 | (4 << 16));
  tb.apb_write(0x300, 1);
  tb.apb_sync();
  if (!accepted) {
    tb.run(8);
    return;
  }
  tb.tlm.regs.mig_busy = 1;
  tb.run(4);
  tb.apb_write(0x4800, 0);
  tb.apb_write(0x30C, 0);
  tb.apb_sync();
  tb.tlm.regs.mig_busy = 2;
}

// A start the block must refuse with MIG_STATUS[2:1] = code, leaving the tables alone.
void refused_migration(TopBench& tb, int region, const std::vector<TlmEntry>& staging, uint32_t code) {
  int moving = 0;
  tb.apb_write(0x414, 0xF);
  start_migration(tb, region, staging, moving, false);
  // the start check may take some cycles, with busy set, before it refuses
  uint32_t status = 1;
  for (int polls = 0; (status & 1) && polls < 100 && !tb.stalled; polls++) {
    status = tb.apb_read_now(0x304);
    if (status & 1) tb.run(20);
  }
  if ((status & 7) != (code << 1)) {
    tb.fail("MIG_STATUS " + std::to_string(status) + " after a start that must be refused with code " + std::to_string(code));
  }
  tb.apb_read(0x414, [&tb](uint32_t v) {
    if ((v & 6) != 4) tb.fail("INT_STATUS " + std::to_string(v) + " after a refused migration start");
  });
  for (int i = 0; i < kTableEntries; i++) tb.apb_read(0x4000 + 0x100 * uint32_t(region) + 4 * uint32_t(i));
  tb.apb_read(0x538);
  tb.apb_sync();
}

// Moves 8 buckets of region 1 to free slots on the other stack, or on the same stack in the small build.
std::vector<TlmEntry> migration_targets(TopBench& tb, int region) {
  std::vector<TlmEntry> staging(kTableEntries);
  for (int i = 0; i < kTableEntries; i++) staging[size_t(i)] = tb.tlm.regs.cfg.table[region][i];
  for (int k = 0; k < 8; k++) {
    const int bucket = int(k * 7 + 3) % kTableEntries;
    TlmEntry& e = staging[size_t(bucket)];
    e.stack = (e.stack + 1) % kNumStacks;
    e.slot = 48 + k;
  }
  return staging;
}

void test_migration_live(TopBench& tb, TestResult& result) {
  tb.power_up();
  Layout layout = migration_layout(tb);
  tb.program(layout);
  TrafficMix mix = default_mix();
  mix.narrow = 0.2;
  mix.long_incr = 0.1;
  AxiKnobs knobs;
  knobs.ar_gap = knobs.aw_gap = 0.2;
  knobs.rready = knobs.bready = 0.8;
  knobs.w_lead = 0.3;
  for (auto& host : tb.hosts) host->knobs = knobs;
  auto traffic = [&]() {
    tb.start_random_traffic(layout, mix, 1);
    // port 0 hits the migrated region (host granule 1, its first 64 pages) and a few other pages
    tb.pages[0].clear();
    for (int k = 0; k < 64; k++) tb.pages[0].push_back(tb.host_addr(0, 1, uint64_t(k) * 64));
    for (int k = 0; k < 4; k++) tb.pages[0].push_back(tb.host_addr(0, 0, uint64_t(k) * 6400));
  };
  traffic();
  tb.run(3000);

  // a swap of buckets 2 and 5 targets slots in use, and two entries on one slot are refused too
  std::vector<TlmEntry> swap(kTableEntries), shared(kTableEntries);
  for (int i = 0; i < kTableEntries; i++) swap[size_t(i)] = shared[size_t(i)] = tb.tlm.regs.cfg.table[1][i];
  std::swap(swap[2], swap[5]);
  shared[2] = shared[5];
  refused_migration(tb, 1, swap, 2);
  refused_migration(tb, 1, shared, 1);

  int moving = 0;
  if (kNumStacks > 1) {
    std::vector<TlmEntry> staging = migration_targets(tb, 1);
    start_migration(tb, 1, staging, moving, true);
    bool busy = true;
    int polls = 0;
    while (busy && !tb.stalled && polls < 400) {
      tb.run(200);
      busy = tb.apb_read_now(0x304) & 1;
      polls++;
    }
    if (busy) tb.fail("migration still busy after " + std::to_string(polls * 200) + " cycles");
    tb.tlm.regs.mig_busy = 0;
    for (int i = 0; i < kTableEntries; i++) tb.tlm.regs.cfg.table[1][i] = staging[size_t(i)];
    tb.apb_read(0x304, [&tb](uint32_t v) {
      if (v & 7) tb.fail("MIG_STATUS " + std::to_string(v) + " after an accepted migration");
    });
    tb.apb_read(0x414, [&tb](uint32_t v) {
      if (!(v & 2)) tb.fail("INT_STATUS[1] clear after the migration finished");
    });
    const uint64_t lines_expected = uint64_t(moving) * 64;
    tb.apb_read(0x538, [&tb, lines_expected](uint32_t v) {
      if (v != lines_expected) {
        tb.fail("CNT_MIG_LINES " + std::to_string(v) + ", expected " + std::to_string(lines_expected));
      }
    });
    for (int i = 0; i < kTableEntries; i++) tb.apb_read(0x4100 + 4 * uint32_t(i));
    for (int i = 0; i < kTableEntries; i++) tb.apb_read(0x4800 + 4 * uint32_t(i));
    tb.apb_sync();
    tb.run(3000);
    tb.drain();
    tb.check_counters();

    // moving them back is cut short by a reset, which must leave no hold or busy flag behind
    std::vector<TlmEntry> back(kTableEntries);
    for (int i = 0; i < kTableEntries; i++) back[size_t(i)] = layout.regions[1].table[i];
    traffic();
    start_migration(tb, 1, back, moving, true);
    tb.run(300);
    tb.power_up();
    tb.apb_read(0x304, [&tb](uint32_t v) {
      if (v & 1) tb.fail("MIG_STATUS busy after reset");
    });
    tb.apb_read(0x538);
    tb.program(layout);
    traffic();
    tb.run(3000);
  } else {
    // With one stack there is no migration, so the traffic runs on to reach as many compared beats.
    tb.run(3000);
  }
  tb.drain();
  tb.check_counters();
  require_checked(tb, 300);
  result.notes.push_back(std::to_string(moving) + " buckets moved under traffic");
}

// MEASUREMENTS
struct PerfRun {
  double r_rate[kNumPorts] = {};
  double w_rate[kNumPorts] = {};
  LatencyStats latency;
  bool measured = false;
  // WRs and write batches per PC in the window, a batch being a run of WRs on the column bus
  // between RDs
  uint64_t batch_writes[kNumPcs] = {};
  uint64_t batches[kNumPcs] = {};
};

PerfRun perf_run(const std::string& name, uint64_t seed, bool refresh_on, double load, std::vector<std::string>& problems) {
  PerfRun out;
  TopBench tb(name, seed);
  tb.watchdog_cycles = 20000;
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  for (int s = 0; s < kNumStacks; s++) tb.temp[s].set(230);
  if (!refresh_on) tb.apb_write(0x010, 0);
  tb.apb_sync();
  tb.run(10);
  tb.apb_read(0x210, [&tb](uint32_t v) {
    if ((v & 3) != (kNumStacks > 1 ? 3u : 1u)) tb.fail("stacks are not hot at 230");
  });
  tb.apb_sync();

  const uint64_t warmup = long_run ? 5000 : 2500;
  const uint64_t window = long_run ? 60000 : 10000;
  const uint64_t start = tb.cycle + warmup;
  for (auto& host : tb.hosts) {
    host->window_start = start;
    host->window_end = start + window;
  }

  // Requests are offered at the target rates, from a generator of their own so both runs of a pair
  // see the same address stream. Reads and writes pick uniformly random lines of the port's two
  // granules, and at full load two reads are offered for every write.
  DvRandom traffic(dv_seed("perf_traffic", seed));
  uint64_t reads_made[kNumPorts] = {}, writes_made[kNumPorts] = {};
  double read_credit[kNumPorts] = {}, write_credit[kNumPorts] = {};
  bool in_batch[kNumPcs] = {};
  auto count_batches = [&]() {
    const bool inside = tb.cycle > start && tb.cycle <= start + window;
    for (int g = 0; g < kNumPcs; g++) {
      if (!get_bits(tb.dut->hbm_col_valid, g, 1)) continue;
      const bool write = get_bits(tb.dut->hbm_col_write, g, 1);
      if (write && inside) {
        if (!in_batch[g]) out.batches[g]++;
        out.batch_writes[g]++;
      }
      in_batch[g] = write;
    }
  };
  auto random_line = [&](int p) {
    return line_burst(tb.host_addr(p, int(traffic.below(2)), traffic.below(uint64_t(1) << kGranLineW)),
                      uint32_t(traffic.below(8)));
  };
  tb.on_cycle = [&]() {
    if (!tb.rst_n) return;
    count_batches();
    for (int p = 0; p < kNumPorts; p++) {
      AxiHostAgent& host = *tb.hosts[size_t(p)];
      read_credit[p] = std::min(read_credit[p] + load, 4.0);
      write_credit[p] = std::min(write_credit[p] + load * 0.5, 4.0);
      while (read_credit[p] >= 1.0 && host.queued_reads() < 4) {
        host.queue_read(random_line(p));
        reads_made[p]++;
        read_credit[p] -= 1.0;
      }
      while (write_credit[p] >= 1.0 && host.queued_writes() < 4 && 2 * writes_made[p] < reads_made[p] + 2) {
        AxiBurst w = random_line(p);
        host.queue_write(w, host.random_beats(w, 1.0));
        writes_made[p]++;
        write_credit[p] -= 1.0;
      }
    }
  };
  tb.run(warmup + window);
  tb.on_cycle = nullptr;
  tb.drain();
  tb.final_checks();
  for (const auto& f : tb.failures) problems.push_back(name + ": " + f);
  for (int p = 0; p < kNumPorts; p++) {
    out.r_rate[p] = double(tb.hosts[size_t(p)]->window_r_beats) / double(window);
    out.w_rate[p] = double(tb.hosts[size_t(p)]->window_w_beats) / double(window);
    out.latency.merge(tb.hosts[size_t(p)]->latency);
  }
  out.measured = tb.cycle >= start + window;
  return out;
}

// A checked figure fails the test when it is missed, and a reported one is printed only.
void report_perf(TopBench& tb, const char* title, bool met, bool checked, const std::string& figure,
                 TestResult& result) {
  char line[600];
  std::snprintf(line, sizeof line, "%s %s: %s", met ? "MET" : "MISSED", title, figure.c_str());
  std::printf("  %s\n", line);
  result.notes.push_back(line);
  if (checked && !met) tb.fail(std::string("target missed, ") + title);
}

void test_perf(TopBench& tb, TestResult& result, double load, bool p99_checked) {
  result.notes.push_back(page_policy());
  std::vector<std::string> problems;
  const std::string label = load >= 1.0 ? "full" : "half";
  PerfRun hot = perf_run("perf_" + label, tb.seed, true, load, problems);
  PerfRun off = perf_run("perf_" + label, tb.seed, false, load, problems);
  for (const auto& p : problems) tb.fail(p);
  if (!hot.measured || !off.measured) {
    tb.fail("a measurement run did not complete");
    return;
  }

  if (load >= 1.0) {
    double r_min = 1e9, w_min = 1e9;
    std::string figure;
    for (int p = 0; p < kNumPorts; p++) {
      char text[64];
      std::snprintf(text, sizeof text, "port %d R %.3f W %.3f; ", p, hot.r_rate[p], hot.w_rate[p]);
      figure += text;
      r_min = std::min(r_min, hot.r_rate[p]);
      w_min = std::min(w_min, hot.w_rate[p]);
    }
    uint64_t writes = 0, batches = 0;
    double batch_low = 1e9, batch_high = 0;
    for (int g = 0; g < kNumPcs; g++) {
      writes += hot.batch_writes[g];
      batches += hot.batches[g];
      if (hot.batches[g] == 0) continue;
      const double mean = double(hot.batch_writes[g]) / double(hot.batches[g]);
      batch_low = std::min(batch_low, mean);
      batch_high = std::max(batch_high, mean);
    }
    if (batches == 0) {
      tb.fail("no write batch on any PC in the window");
    } else {
      char text[160];
      std::snprintf(text, sizeof text, "mean WRs per write batch %.2f over %llu batches (per PC %.2f to %.2f)",
                    double(writes) / double(batches), (unsigned long long)batches, batch_low, batch_high);
      figure += text;
    }
    report_perf(tb, "bandwidth, R >= 0.9 and W >= 0.45 beats per cycle on every port, hot refresh",
                r_min >= 0.9 && w_min >= 0.45, true, figure, result);
  }
  hot.latency.print_histogram("read latency, refresh at the hot rate (" + label + " load)");
  off.latency.print_histogram("read latency, refresh off (" + label + " load)");
  const double p99_hot = double(hot.latency.percentile(99));
  const double p99_off = double(off.latency.percentile(99));
  char figure[160];
  std::snprintf(figure, sizeof figure, "p99 %.0f cycles hot against %.0f off (%+.1f%%), mean %.1f against %.1f",
                p99_hot, p99_off, p99_off > 0 ? 100.0 * (p99_hot / p99_off - 1.0) : 0.0, hot.latency.mean(),
                off.latency.mean());
  const bool p99_met = hot.latency.count() > 0 && off.latency.count() > 0 && p99_hot <= 1.15 * p99_off;
  report_perf(tb, ("p99 read latency at " + label + " load, no more than 15% above refresh off").c_str(), p99_met,
              p99_checked, figure, result);
}

// perf_half_p99 runs perf_half again with the p99 figure checked. Its miss is listed as a known
// issue, and perf_half still fails on any other fault.
void test_perf_full(TopBench& tb, TestResult& result) { test_perf(tb, result, 1.0, true); }
void test_perf_half(TopBench& tb, TestResult& result) { test_perf(tb, result, 0.5, false); }
void test_perf_half_p99(TopBench& tb, TestResult& result) { test_perf(tb, result, 0.5, true); }

struct TestEntry {
  const char* name;
  TestFunction function;
  bool standalone;  // builds its own benches
  uint64_t min_compared = 1;  // read beats to compare against the model, 0 where no read meets written data
};

const std::vector<TestEntry>& registry() {
  static const std::vector<TestEntry> tests = {
      {"one_pc_single", test_one_pc_single, false},
      {"one_pc_stream", test_one_pc_stream, false},
      {"all_ports_all_pcs", test_all_ports_all_pcs, false},
      {"bursts_directed", test_bursts_directed, false},
      {"fixed_long_read", test_fixed_long_read, false},
      {"random_traffic", test_random_traffic, false},
      {"backpressure", test_backpressure, false},
      {"isolation_random", test_isolation_random, false},
      {"isolation_reassign", test_isolation_reassign, false},
      {"region_miss", test_region_miss, false},
      {"region_disable_live", test_region_disable_live, false},
      {"protocol_errors", test_protocol_errors, false},
      {"random_errors", test_random_errors, false},
      {"reset_under_traffic", test_reset_under_traffic, false},
      {"registers", test_registers, false, 0},
      {"counters", test_counters, false, 0},
      {"errors_irq", test_errors_irq, false, 0},
      {"refresh_hot", test_refresh_hot, false},
      {"migration_live", test_migration_live, false},
      {"perf_full", test_perf_full, true},
      {"perf_half", test_perf_half, true},
      {"perf_half_p99", test_perf_half_p99, true},
  };
  return tests;
}

}  // namespace

int main(int argc, char** argv) {
  std::string only;
  uint64_t seed = 1;
  parse_bench_args(argc, argv);
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) only = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
    if (arg == "+long") long_run = true;
    if (arg == "+list") {
      for (const auto& t : registry()) std::printf("%s\n", t.name);
      for (const auto& t : extra_tests()) std::printf("%s\n", t.name);
      return 0;
    }
  }
  std::vector<TestEntry> tests = registry();
  for (const auto& t : extra_tests()) {
    tests.push_back({t.name, [t](TopBench& tb, TestResult& result) { t.function(tb, result.notes); }, t.standalone,
                     t.min_compared});
  }
  int passed = 0, failed = 0;
  for (const auto& t : tests) {
    if (!only.empty() && only != t.name) continue;
    auto begin = std::chrono::steady_clock::now();
    const TlmBeatCounts beats_before = tlm_process_beats();
    TopBench tb(t.name, seed);
    TestResult result;
    t.function(tb, result);
    if (!t.standalone) tb.final_checks();
    const TlmBeatCounts beats = tlm_process_beats().since(beats_before);
    if (beats.compared < t.min_compared) {
      tb.fail("only " + std::to_string(beats.compared) + " read beats of the test were compared against the model, "
              "expected at least " + std::to_string(t.min_compared));
    }
    double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
    std::string notes;
    for (const auto& n : result.notes) notes += "; " + n;
    notes += "; " + beats.text();
    if (tb.ok()) {
      std::printf("PASS %s.%s seed=%llu cycles=%llu time=%.1fs%s\n", kBuildName, t.name, (unsigned long long)seed,
                  (unsigned long long)tb.cycle, seconds, notes.c_str());
      passed++;
    } else {
      std::printf("FAIL %s.%s seed=%llu cycles=%llu time=%.1fs%s\n", kBuildName, t.name, (unsigned long long)seed,
                  (unsigned long long)tb.cycle, seconds, notes.c_str());
      for (const auto& f : tb.failures) std::printf("    %s\n", f.c_str());
      failed++;
    }
    std::fflush(stdout);
  }
  if (!only.empty() && passed + failed == 0) {
    std::printf("FAIL %s: no such test\n", only.c_str());
    failed++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
