#include <algorithm>
#include <array>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "bench.h"
#include "dut_bits.h"

namespace {

const uint32_t kRegCtrl = 0x010;
const uint32_t kRegTiming = 0x100;
const uint32_t kRegTrefi = 0x180;
const uint32_t kRegRefLimits = 0x184;
const uint32_t kRegSchedCtrl = 0x188;
const uint32_t kRegThermCtrl = 0x200;
const uint32_t kRegThermStatus = 0x210;
const uint32_t kRegErrStatus = 0x400;
const uint32_t kRegErrInfo = 0x404;
const uint32_t kRegErrAddrLo = 0x408;
const uint32_t kRegErrAddrHi = 0x40C;
const uint32_t kRegIntEnable = 0x410;
const uint32_t kRegIntStatus = 0x414;

uint32_t extent_addr(int port, int host_granule) { return 0x2000 + 0x100 * uint32_t(port) + 4 * uint32_t(host_granule); }
uint32_t owner_addr(int device_granule) { return 0x3000 + 4 * uint32_t(device_granule); }

AxiBurst incr_lines(uint64_t addr, int lines, uint32_t id) {
  AxiBurst b;
  b.addr = addr;
  b.id = id;
  b.len = lines - 1;
  b.size = 6;
  b.burst = AXI_INCR;
  return b;
}

// Data unique to the salt and beat, with the strobes of the lanes each beat may write.
std::vector<TlmWriteBeat> lane_beats(const AxiBurst& burst, uint32_t salt) {
  std::vector<TlmWriteBeat> beats(size_t(burst.beats()));
  for (int i = 0; i < burst.beats(); i++) {
    for (int byte = 0; byte < 64; byte++) {
      uint32_t x = salt * 0x9E3779B1u ^ uint32_t(i) * 0x85EBCA77u ^ uint32_t(byte) * 0xC2B2AE3Du;
      x ^= x >> 15;
      beats[size_t(i)].data[byte] = uint8_t(x * 0x2C1B3C6Du >> 24);
    }
    int low, high;
    axi_beat_lanes(burst, i, low, high);
    high = std::min(high, 63);
    beats[size_t(i)].strb = 0;
    for (int lane = low; lane <= high; lane++) beats[size_t(i)].strb |= uint64_t(1) << lane;
  }
  return beats;
}

std::string text(uint64_t value) { return std::to_string(value); }

bool any_ready(const TopBench& tb) {
  for (int s = 0; s < kNumStacks; s++) {
    if (tb.phy_ready[s]) return true;
  }
  return false;
}

// Commands registered at the last edge, read straight from the outputs after a step.
bool row_valid(TopBench& tb, int g) { return get_bits(tb.dut->hbm_row_valid, g, 1); }
bool col_valid(TopBench& tb, int g) { return get_bits(tb.dut->hbm_col_valid, g, 1); }
int row_op(TopBench& tb, int g) { return int(get_bits(tb.dut->hbm_row_cmd, g * 3, 3)); }

// Host lines of one port and granule that land on global PC g, in line order from start.
std::vector<uint64_t> lines_on_pc(TopBench& tb, int port, int hg, int g, size_t count, uint64_t start) {
  std::vector<uint64_t> found;
  for (uint64_t line = start; line < (uint64_t(1) << kGranLineW) && found.size() < count; line++) {
    const uint64_t addr = tb.host_addr(port, hg, line);
    const SpecLocation loc = spec_locate(tb.tlm.regs.cfg, tb.tlm.regs.cfg.device_line(port, addr));
    if (loc.valid && loc.global_pc() == g) found.push_back(addr);
  }
  return found;
}

// W BEATS AHEAD OF AW AND EXCLUSIVE ACCESS
void test_w_ahead_exclusive(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  AxiHostAgent& host = *tb.hosts[0];
  host.knobs.w_lead = 1.0;

  // four one-beat bursts, then one burst of eight beats, each with its AW held back
  std::vector<AxiBurst> written;
  host.hold_aw = true;
  for (int i = 0; i < 4; i++) {
    AxiBurst b = incr_lines(tb.host_addr(0, 0, 0x200 + uint64_t(i)), 1, uint32_t(i));
    host.queue_write(b, lane_beats(b, 10 + uint32_t(i)));
    written.push_back(b);
  }
  uint64_t before = host.w_beats;
  tb.run(300);
  const uint64_t early_single = host.w_beats - before;
  if (host.queued_writes() != 4) tb.fail("an AW was presented while the agent held it");
  host.hold_aw = false;
  tb.drain();

  AxiBurst eight = incr_lines(tb.host_addr(0, 0, 0x300), 8, 5);
  host.hold_aw = true;
  host.queue_write(eight, lane_beats(eight, 20));
  written.push_back(eight);
  before = host.w_beats;
  tb.run(300);
  const uint64_t early_burst = host.w_beats - before;
  host.hold_aw = false;
  tb.drain();
  if (early_single < 4) {
    tb.fail("the port took " + text(early_single) + " W beats of four one-beat bursts ahead of their AW, at least 4 expected");
  }
  if (early_burst < 4) tb.fail("the port took " + text(early_burst) + " W beats of an 8-beat burst ahead of its AW, at least 4 expected");
  for (const AxiBurst& b : written) host.queue_read(b);
  tb.drain();

  // exclusive read and write of one line, then an exclusive narrow write with no exclusive read
  const uint64_t okay_before = host.resp_count[AXI_OKAY];
  AxiBurst line = incr_lines(tb.host_addr(0, 1, 0x77), 1, 6);
  AxiBurst exclusive = line;
  exclusive.lock = true;
  host.queue_write(line, lane_beats(line, 30));
  tb.drain();
  host.queue_read(exclusive);
  tb.drain();
  host.queue_write(exclusive, lane_beats(exclusive, 31));
  tb.drain();
  host.queue_read(line);
  tb.drain();
  AxiBurst narrow = exclusive;
  narrow.addr += 8;
  narrow.size = 3;
  narrow.len = 3;
  host.queue_write(narrow, lane_beats(narrow, 32));
  tb.drain();
  host.queue_read(line);
  tb.drain();
  const uint64_t okay = host.resp_count[AXI_OKAY] - okay_before;
  if (host.resp_count[AXI_EXOKAY]) tb.fail("EXOKAY returned, exclusive access must be answered OKAY");
  if (okay != 6) tb.fail("exclusive sequence gave " + text(okay) + " OKAY responses, expected 6");
  if (tb.tlm.checked_bytes < 64 * 14) tb.fail("the read-backs were not compared");
  notes.push_back("W beats taken ahead of AW: " + text(early_single) + " of 4 one-beat bursts, " + text(early_burst) +
                  " of 8; exclusive read, write and narrow write answered OKAY and written");
}

// READ TRACKER LIMIT
// The ARs a port takes until it has taken none for quiet cycles.
size_t ars_until_held(TopBench& tb, AxiHostAgent& host, uint64_t quiet, uint64_t limit) {
  const size_t queued = host.queued_reads();
  size_t last = queued;
  uint64_t last_change = tb.cycle;
  const uint64_t begin = tb.cycle;
  while (!tb.stalled && tb.cycle - last_change < quiet && tb.cycle - begin < limit) {
    tb.step();
    if (host.queued_reads() != last) {
      last = host.queued_reads();
      last_change = tb.cycle;
    }
  }
  return queued - host.queued_reads();
}

// The ARs a port must take with RREADY low, from the interface rule: bursts take tracker entries in
// AR order while their lines fit, a line's entry is freed once all its beats are in the R output
// queue, and three more bursts wait in the AR queue. The shapes used here free the same number of
// lines whatever the R pick order.
struct ArShape {
  int lines;
  int beats_per_line;
};

size_t spec_ars_taken(const std::vector<ArShape>& bursts) {
  const int tracker_lines = 128;
  const int r_queue_beats = 4;
  const size_t ar_queue = 3;
  int free = tracker_lines;
  int queued_beats = 0;
  size_t next = 0;
  std::deque<int> beats_left;
  bool progress = true;
  while (progress) {
    progress = false;
    if (next < bursts.size() && bursts[next].lines <= free) {
      free -= bursts[next].lines;
      for (int l = 0; l < bursts[next].lines; l++) beats_left.push_back(bursts[next].beats_per_line);
      next++;
      progress = true;
    }
    while (queued_beats < r_queue_beats && !beats_left.empty()) {
      queued_beats++;
      if (--beats_left.front() == 0) {
        beats_left.pop_front();
        free++;
      }
      progress = true;
    }
  }
  return std::min(bursts.size(), next + ar_queue);
}

void test_read_tracker_limit(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  AxiHostAgent& host = *tb.hosts[0];
  AxiHostAgent& other = *tb.hosts[1];
  const uint64_t base = 0x4000;  // first line of four 4 KB pages
  for (int page = 0; page < 4; page++) {
    AxiBurst b = incr_lines(tb.host_addr(0, 0, base + 64 * uint64_t(page)), 64, uint32_t(page));
    host.queue_write(b, lane_beats(b, 100 + uint32_t(page)));
  }
  tb.drain();

  // 140 one-line reads with RREADY low, while port 1 runs traffic and port 0 writes
  host.knobs.rready = 0.0;
  for (int i = 0; i < 140; i++) host.queue_read(incr_lines(tb.host_addr(0, 0, base + uint64_t(i)), 1, uint32_t(i % 8)));
  TrafficMix mix;
  mix.pages_per_granule = 4;
  tb.start_random_traffic(layout, mix, 2);
  const uint64_t other_before = other.reads_done + other.writes_done;
  const size_t singles = ars_until_held(tb, host, 1500, 12000);
  const uint64_t other_done = other.reads_done + other.writes_done - other_before;
  const uint64_t writes_before = host.writes_done;
  for (int i = 0; i < 8; i++) {
    AxiBurst w = incr_lines(tb.host_addr(0, 1, 0x5000 + uint64_t(i)), 1, uint32_t(i));
    host.queue_write(w, lane_beats(w, 200 + uint32_t(i)));
  }
  tb.run_until([&] { return host.writes_done - writes_before == 8; }, 4000, "port 0 writes while its R channel is held");
  host.knobs.rready = 1.0;
  tb.drain();
  const size_t singles_expected = spec_ars_taken(std::vector<ArShape>(140, ArShape{1, 1}));
  if (singles != singles_expected) {
    tb.fail("RREADY low: the port took " + text(singles) + " one-line ARs, expected " + text(singles_expected));
  }
  if (other_done < 20) tb.fail("port 1 completed only " + text(other_done) + " bursts while port 0's R was held");

  // three 42-line bursts (126 lines), then a 3-line burst that must wait
  host.knobs.rready = 0.0;
  for (int page = 0; page < 3; page++) host.queue_read(incr_lines(tb.host_addr(0, 0, base + 64 * uint64_t(page)), 42, 1));
  host.queue_read(incr_lines(tb.host_addr(0, 0, base + 192), 3, 2));
  host.queue_read(incr_lines(tb.host_addr(0, 0, base + 200), 1, 3));
  const size_t long_bursts = ars_until_held(tb, host, 1500, 12000);
  host.knobs.rready = 1.0;
  tb.drain();
  const size_t long_expected = spec_ars_taken({{42, 1}, {42, 1}, {42, 1}, {3, 1}, {1, 1}});
  if (long_bursts != long_expected) {
    tb.fail("RREADY low: the port took " + text(long_bursts) + " of 42, 42, 42, 3 and 1 lines, expected " + text(long_expected));
  }

  // eight narrow bursts of 16 lines each, then one line
  host.knobs.rready = 0.0;
  for (int k = 0; k < 8; k++) {
    AxiBurst b = incr_lines(tb.host_addr(0, 0, base + 16 * uint64_t(k)), 1, uint32_t(k % 4));
    b.size = 2;
    b.len = 255;
    host.queue_read(b);
  }
  host.queue_read(incr_lines(tb.host_addr(0, 0, base + 130), 1, 5));
  const size_t narrow = ars_until_held(tb, host, 1500, 12000);
  host.knobs.rready = 1.0;
  tb.drain();
  std::vector<ArShape> narrow_shapes(8, ArShape{16, 16});
  narrow_shapes.push_back(ArShape{1, 1});
  const size_t narrow_expected = spec_ars_taken(narrow_shapes);
  if (narrow != narrow_expected) {
    tb.fail("RREADY low: the port took " + text(narrow) + " of eight 16-line narrow bursts and one line, expected " +
            text(narrow_expected));
  }

  // two full-page bursts fill the tracker, and no one-line AR after them may be taken
  host.knobs.rready = 0.0;
  for (int page = 0; page < 2; page++) host.queue_read(incr_lines(tb.host_addr(0, 0, base + 64 * uint64_t(page)), 64, 1));
  for (int i = 0; i < 12; i++) host.queue_read(incr_lines(tb.host_addr(0, 0, base + 128 + uint64_t(i)), 1, uint32_t(i % 4)));
  const size_t beyond = ars_until_held(tb, host, 1500, 12000);
  host.knobs.rready = 1.0;
  tb.drain();
  std::vector<ArShape> page_shapes = {{64, 1}, {64, 1}};
  page_shapes.insert(page_shapes.end(), 12, ArShape{1, 1});
  const size_t beyond_expected = spec_ars_taken(page_shapes);
  if (beyond != beyond_expected) {
    tb.fail("RREADY low: the port took " + text(beyond) + " ARs of two full pages and 12 one-line reads, expected " +
            text(beyond_expected));
  }
  tb.check_counters();
  notes.push_back("ARs taken with RREADY low: " + text(singles) + " one-line, " + text(long_bursts) + " long, " +
                  text(narrow) + " narrow, " + text(beyond) +
                  " behind two full pages; port 1 completed " + text(other_done) + " bursts meanwhile");
}

// FIRST ERROR OF TWO PORTS IN ONE CYCLE
void test_error_first_port(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  std::vector<std::vector<int>> groups = {{0, 1}};
  if (kNumPorts > 2) groups = {{0, 1}, {2, 3}, {1, 2, 3}, {0, 3}};
  int trials = 0;
  for (const auto& group : groups) {
    for (int kind = 0; kind < 3 && !tb.stalled; kind++) {
      // kind 0 isolation reads, 1 isolation writes, 2 a protocol error on the lowest port
      tb.apb_write(kRegErrStatus, 0x107);
      tb.apb_sync();
      tb.tlm.clear_errors();
      std::map<int, uint64_t> address;
      for (int p : group) {
        AxiBurst b = incr_lines(tb.host_addr(p, 9, 0x40 + uint64_t(p) + 8 * uint64_t(kind)), 1, 1);
        if (kind == 2 && p == group.front()) {
          // on a legal granule, because the interface gives no order between the two checks
          b = incr_lines(tb.host_addr(p, 0, 0x40 + uint64_t(p)), 1, 1);
          b.burst = AXI_RESERVED;
        }
        address[p] = b.addr;
        if (kind == 1) {
          tb.hosts[size_t(p)]->queue_write(b, lane_beats(b, uint32_t(p)));
        } else {
          tb.hosts[size_t(p)]->queue_read(b);
        }
      }
      std::map<int, uint64_t> handshake;
      const uint64_t begin = tb.cycle;
      while (handshake.size() < group.size() && tb.cycle - begin < 200) {
        const uint64_t cycle = tb.cycle;
        tb.step();
        for (int p : group) {
          AxiHostAgent& host = *tb.hosts[size_t(p)];
          if (!handshake.count(p) && host.queued_reads() == 0 && host.queued_writes() == 0) handshake[p] = cycle;
        }
      }
      std::set<uint64_t> cycles;
      for (const auto& h : handshake) cycles.insert(h.second);
      if (handshake.size() != group.size() || cycles.size() != 1) {
        tb.fail("address handshakes of the ports of trial " + text(uint64_t(trials)) + " did not fall in one cycle");
      }
      tb.drain();
      const int first = group.front();
      const uint32_t expected_info = uint32_t(first) | (kind == 1 ? 1u << 4 : 0u) | ((kind == 2 ? 3u : 1u) << 8);
      const uint32_t expected_addr = uint32_t(address[first]);
      tb.apb_read(kRegErrInfo, [&tb, expected_info, trials](uint32_t v) {
        if ((v & 0x313) != expected_info) {
          tb.fail("trial " + text(uint64_t(trials)) + ": ERR_INFO " + text(v & 0x313) + ", expected " + text(expected_info) +
                  " (the lowest port first)");
        }
      });
      tb.apb_read(kRegErrAddrLo, [&tb, expected_addr, trials](uint32_t v) {
        if (v != expected_addr) tb.fail("trial " + text(uint64_t(trials)) + ": ERR_ADDR_LO is not the lowest port's AxADDR");
      });
      tb.apb_read(kRegErrStatus, [&tb, trials](uint32_t v) {
        if (!(v & 0x100)) tb.fail("trial " + text(uint64_t(trials)) + ": ERR_STATUS[8] clear after errors of two ports");
      });
      tb.apb_sync();
      trials++;
    }
  }
  tb.check_counters();
  notes.push_back(text(uint64_t(trials)) + " trials of errors from two or three ports in one cycle");
}

// TURNS OF ONE PORT'S ERROR SOURCES
// A shot is one burst error on an idle channel of the port, with its address handshake the given
// number of edges after the first handshake of its step.
struct ErrorShot {
  bool write;
  int delay;
  bool protocol;
};

std::string error_text(uint32_t info, uint64_t addr) {
  static const char* kinds[4] = {"no", "isolation", "region", "protocol"};
  char line[96];
  std::snprintf(line, sizeof line, "port %u %s %s error at 0x%llx", info & 3, (info >> 4) & 1 ? "write" : "read",
                kinds[(info >> 8) & 3], (unsigned long long)addr);
  return line;
}

void test_error_turns(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  tb.apb_sync();
  TlmErrorLog& log = tb.tlm.error_log;

  // The first step of each port runs with the turn as reset left it. A lone error then moves the
  // turn past its own source, so the pair after it starts with the other channel.
  const std::vector<std::vector<ErrorShot>> steps = {
      {{false, 0, false}, {true, 0, false}},
      {{false, 0, false}},
      {{false, 0, false}, {true, 0, true}},
      {{false, 0, true}, {true, 0, false}},
      {{true, 0, false}},
      {{false, 0, false}, {true, 0, false}},
      {{false, 0, true}, {true, 0, true}},
      {{true, 0, false}, {false, 1, false}},
      {{false, 0, false}, {true, 0, false}},
      {{false, 0, false}, {true, 1, false}},
      {{false, 0, false}, {true, 0, false}},
      {{true, 0, false}},
      {{true, 0, true}, {false, 0, false}},
  };

  int pairs_read_first = 0, pairs_write_first = 0, checked = 0;
  for (int port : {0, kNumPorts - 1}) {
    AxiHostAgent& host = *tb.hosts[size_t(port)];
    host.knobs = AxiKnobs();
    for (size_t step = 0; step < steps.size() && !tb.stalled; step++) {
      const std::string where = "port " + text(uint64_t(port)) + " step " + text(step);
      tb.apb_write(kRegErrStatus, 0x107);
      tb.apb_sync();
      log.clear(0x107);
      tb.tlm.clear_errors();

      // bursts of the step, on a granule with no extent or with a reserved burst type
      std::vector<ErrorShot> shots = steps[step];
      std::vector<AxiBurst> bursts;
      for (size_t i = 0; i < shots.size(); i++) {
        const int granule = ((step + i) % 2) ? 41 : 9;
        AxiBurst b = incr_lines(tb.host_addr(port, shots[i].protocol ? 0 : granule, 0x100 + 4 * step + i), 1,
                                shots[i].write ? 2 : 1);
        if (shots[i].protocol) b.burst = AXI_RESERVED;
        bursts.push_back(b);
      }

      // each burst is queued in the cycle its handshake is planned for
      std::vector<uint64_t> handshake(shots.size(), ~uint64_t(0));
      const uint64_t begin = tb.cycle;
      size_t seen = 0;
      while (seen < shots.size() && tb.cycle - begin < 200 && !tb.stalled) {
        for (size_t i = 0; i < shots.size(); i++) {
          if (tb.cycle - begin != uint64_t(shots[i].delay)) continue;
          if (shots[i].write) {
            host.queue_write(bursts[i], lane_beats(bursts[i], uint32_t(step)));
          } else {
            host.queue_read(bursts[i]);
          }
        }
        const uint64_t edge = tb.cycle;
        const size_t reads_before = host.queued_reads(), writes_before = host.queued_writes();
        tb.step();
        for (size_t i = 0; i < shots.size(); i++) {
          if (handshake[i] != ~uint64_t(0) || tb.cycle - 1 - begin < uint64_t(shots[i].delay)) continue;
          const bool taken = shots[i].write ? host.queued_writes() < writes_before : host.queued_reads() < reads_before;
          if (taken) {
            handshake[i] = edge;
            seen++;
          }
        }
      }
      if (seen < shots.size()) {
        tb.fail(where + ": an address handshake did not happen");
        break;
      }
      bool as_planned = true;
      for (size_t i = 0; i < shots.size(); i++) {
        as_planned &= handshake[i] - handshake[0] == uint64_t(shots[i].delay - shots[0].delay);
      }
      if (!as_planned) tb.fail(where + ": the address handshakes did not fall on the planned edges");

      // burst errors of idle channels reach the log four edges after their handshake
      for (size_t i = 0; i < shots.size(); i++) {
        TlmErrorEvent event;
        event.port = port;
        event.source = shots[i].write ? ERR_WRITE_BURST : ERR_READ_BURST;
        event.kind = shots[i].protocol ? 3 : 1;
        event.addr = bursts[i].addr;
        event.edge = handshake[i] + 4;
        log.post(event);
      }
      tb.drain();
      log.run_to(tb.cycle);
      if (!log.held() || log.pending()) {
        tb.fail(where + ": the error log model holds no first error");
        continue;
      }
      if (shots.size() == 2 && shots[0].delay == shots[1].delay) {
        (log.first().write() ? pairs_write_first : pairs_read_first)++;
      }

      const uint32_t expected_info = log.info();
      const uint64_t expected_addr = log.first().addr;
      const uint32_t expected_status = log.status();
      const uint32_t info = tb.apb_read_now(kRegErrInfo);
      const uint32_t addr_lo = tb.apb_read_now(kRegErrAddrLo);
      const uint32_t addr_hi = tb.apb_read_now(kRegErrAddrHi);
      const uint32_t status = tb.apb_read_now(kRegErrStatus);
      const uint64_t addr = uint64_t(addr_lo) | (uint64_t(addr_hi & 3) << 32);
      if ((info & 0x313) != expected_info || addr != expected_addr) {
        tb.fail(where + ": the log holds the " + error_text(info, addr) + ", expected the " +
                error_text(expected_info, expected_addr) + " first");
      }
      if ((status & 0x107) != expected_status) {
        tb.fail(where + ": ERR_STATUS " + text(status & 0x107) + ", expected " + text(expected_status));
      }
      checked++;
    }
  }

  // The steps must show both channels winning a pair, or the check could not see a fixed priority.
  if (pairs_read_first == 0 || pairs_write_first == 0) {
    tb.fail("the model put the read first in " + text(uint64_t(pairs_read_first)) + " pairs and the write in " +
            text(uint64_t(pairs_write_first)));
  }
  tb.check_counters();
  notes.push_back(text(uint64_t(checked)) + " steps checked against the error log model, " +
                  text(uint64_t(pairs_read_first)) + " same-edge pairs with the read first and " +
                  text(uint64_t(pairs_write_first)) + " with the write first");
}

// PHY READY DROPPED UNDER TRAFFIC
// Checks at the start of each step the command registered at the edge before, against the PHY
// ready the block sampled at that edge.
struct ReadyWatch {
  bool armed = false;
  bool ready[kNumStacks] = {};
  uint64_t low_cycles = 0;
  uint64_t violations = 0;
  uint64_t drops = 0;

  void cycle(TopBench& tb) {
    if (armed && tb.rst_n) {
      for (int g = 0; g < kNumPcs; g++) {
        const int s = g / kPcsPerStack;
        if (ready[s]) continue;
        if (row_valid(tb, g) || col_valid(tb, g)) {
          if (violations < 5) {
            tb.fail("PC " + text(uint64_t(g)) + " registered a " + (row_valid(tb, g) ? "row" : "column") +
                    " command at an edge where stack " + text(uint64_t(s)) + "'s hbm_phy_ready was low");
          }
          violations++;
        }
      }
    }
    for (int s = 0; s < kNumStacks; s++) {
      ready[s] = tb.phy_ready[s];
      if (tb.rst_n && !ready[s]) low_cycles++;
    }
    armed = tb.rst_n;
  }
};

void test_phy_ready_drop(TopBench& tb, std::vector<std::string>& notes) {
  // the tightest limits, so a tick counter that runs while the PHY is down shows up as a bound
  tb.power_up([&tb] {
    tb.tlm.regs.phy_ready_any = false;
    tb.apb_write(kRegTrefi, 400);
    tb.apb_write(kRegRefLimits, 1);
  });
  Layout layout = tb.basic_layout(true);
  tb.program(layout);
  ReadyWatch watch;
  tb.on_cycle = [&tb, &watch] { watch.cycle(tb); };
  TrafficMix mix;
  mix.pages_per_granule = 8;
  AxiKnobs knobs;
  knobs.ar_gap = knobs.aw_gap = 0.1;
  knobs.rready = knobs.bready = 0.9;
  for (auto& host : tb.hosts) host->knobs = knobs;
  tb.start_random_traffic(layout, mix);
  tb.run(1500);

  uint64_t refused = 0, accepted = 0;
  for (int round = 0; round < 4 && !tb.stalled; round++) {
    tb.run(uint64_t(tb.rng.range(600, 1400)));
    std::vector<int> down;
    if (kNumStacks == 1) {
      down = {0};
    } else {
      down = round == 3 ? std::vector<int>{0, 1} : std::vector<int>{round == 1 ? 0 : 1};
    }
    for (int s : down) tb.phy_ready[s] = false;
    tb.tlm.regs.phy_ready_any = any_ready(tb);
    watch.drops++;
    tb.run(4);

    // locked registers written with their own value: accepted only while every PHY is low
    const uint32_t before = tb.tlm.regs.timing[0];
    tb.apb_write(kRegTiming, before);
    tb.apb_write(kRegTrefi, tb.tlm.regs.trefi);
    tb.apb_sync();
    if (tb.tlm.regs.phy_ready_any) {
      refused++;
    } else {
      accepted++;
    }
    tb.run(uint64_t(tb.rng.range(60, 700)));
    for (int s : down) tb.phy_ready[s] = true;
    tb.tlm.regs.phy_ready_any = true;
  }
  tb.run(1500);
  tb.drain();
  tb.on_cycle = nullptr;
  tb.check_counters();
  if (watch.low_cycles == 0) tb.fail("hbm_phy_ready was never low under traffic");
  notes.push_back(text(watch.drops) + " drops, " + text(watch.low_cycles) + " stack-cycles with hbm_phy_ready low, " +
                  text(watch.violations) + " commands registered while low, locked writes refused " + text(refused) +
                  " and accepted " + text(accepted) + " times");
}

// RESET RECOVERY WITH THE DRAM LEFT RUNNING
struct RecoveryWatch {
  bool armed = false;
  uint64_t edge = 0;
  uint64_t ready_count[kNumStacks] = {};
  bool any_command[kNumPcs] = {};
  int64_t prea_edge[kNumPcs] = {};
  bool other_seen[kNumPcs] = {};
  uint64_t ready_at_prea_min = ~uint64_t(0), ready_at_prea_max = 0;
  int64_t first_after_prea_min = 1 << 30;
  int tRP = 6;
  int faults = 0;

  void start() {
    armed = true;
    edge = 0;
    for (auto& c : ready_count) c = 0;
    for (int g = 0; g < kNumPcs; g++) {
      any_command[g] = false;
      other_seen[g] = false;
      prea_edge[g] = -1;
    }
  }

  bool done() const {
    for (int g = 0; g < kNumPcs; g++) {
      if (!any_command[g]) return false;
    }
    return true;
  }

  void report(TopBench& tb, const std::string& what) {
    if (faults++ < 6) tb.fail(what);
  }

  void cycle(TopBench& tb) {
    if (!tb.rst_n) armed = false;
    if (!armed) return;
    for (int g = 0; g < kNumPcs && edge > 0; g++) {
      const int s = g / kPcsPerStack;
      const bool row = row_valid(tb, g), col = col_valid(tb, g);
      if (!row && !col) continue;
      const int op = row ? row_op(tb, g) : 0;
      if (!any_command[g]) {
        any_command[g] = true;
        if (!row || op != HBM_ROW_PREA || col) {
          report(tb, "PC " + text(uint64_t(g)) + ": the first command after reset is not a lone PREA (row " +
                         text(uint64_t(row)) + " op " + text(uint64_t(op)) + ", column " + text(uint64_t(col)) + ")");
        }
        if (ready_count[s] < 1024) {
          report(tb, "PC " + text(uint64_t(g)) + ": first command after " + text(ready_count[s]) +
                         " cycles with hbm_phy_ready high, expected at least 1024");
        }
        prea_edge[g] = int64_t(edge);
        ready_at_prea_min = std::min(ready_at_prea_min, ready_count[s]);
        ready_at_prea_max = std::max(ready_at_prea_max, ready_count[s]);
        continue;
      }
      if (row && !other_seen[g] && (op == HBM_ROW_ACT || op == HBM_ROW_REFPB || op == HBM_ROW_REFAB)) {
        other_seen[g] = true;
        const int64_t gap = int64_t(edge) - prea_edge[g];
        first_after_prea_min = std::min(first_after_prea_min, gap);
        if (gap < tRP) report(tb, "PC " + text(uint64_t(g)) + ": first ACT or refresh " + text(uint64_t(gap)) + " cycles after the PREA");
      }
    }
    edge++;
    for (int s = 0; s < kNumStacks; s++) {
      if (tb.phy_ready[s]) ready_count[s]++;
    }
  }
};

void test_reset_recovery(TopBench& tb, std::vector<std::string>& notes) {
  tb.keep_hbm_state = true;
  RecoveryWatch watch;
  tb.on_cycle = [&tb, &watch] { watch.cycle(tb); };
  int rounds = 0;
  for (int variant = 0; variant < 4 && !tb.stalled; variant++) {
    // variant 1 drops the PHY inside the recovery, variant 2 raises it late
    tb.assert_reset();
    tb.run(8);
    tb.release_reset();
    watch.start();
    tb.run(6);
    if (variant == 2) tb.run(200);
    for (int s = 0; s < kNumStacks; s++) {
      tb.run(3);
      tb.phy_ready[s] = true;
    }
    tb.tlm.regs.phy_ready_any = true;
    if (variant == 1) {
      tb.run(500);
      for (int s = 0; s < kNumStacks; s++) tb.phy_ready[s] = false;
      tb.run(300);
      for (int s = 0; s < kNumStacks; s++) tb.phy_ready[s] = true;
    }

    // port 0's two regions only, so the tables are written well inside the recovery
    Layout layout = tb.basic_layout(true);
    layout.regions.resize(2);
    tb.program(layout);

    // requests made during the recovery wait in the queues
    AxiHostAgent& host = *tb.hosts[0];
    for (int i = 0; i < 8; i++) {
      AxiBurst b = incr_lines(tb.host_addr(0, i % 2, 0x900 + 3 * uint64_t(i)), 1, uint32_t(i % 4));
      host.queue_write(b, lane_beats(b, 50 + uint32_t(variant * 8 + i)));
      host.queue_read(b);
    }
    tb.run_until([&] { return watch.done(); }, 4000, "the first command of every PC");
    tb.run_until([&] { return host.idle(); }, 4000, "the requests made during the recovery");
    rounds++;

    // traffic before the next reset leaves banks open and refreshes running
    TrafficMix mix;
    mix.pages_per_granule = 3;
    tb.start_random_traffic(layout, mix, 1);
    tb.run(uint64_t(tb.rng.range(1200, 2500)));
  }
  tb.drain();
  tb.on_cycle = nullptr;
  if (tb.tlm.beats.compared < 30) tb.fail("only " + text(tb.tlm.beats.compared) + " read beats compared");
  notes.push_back(text(uint64_t(rounds)) + " resets; first PREA after " + text(watch.ready_at_prea_min) + " to " +
                  text(watch.ready_at_prea_max) + " cycles with hbm_phy_ready high (counted from rst_n rising); first ACT "
                  "or refresh at least " + text(uint64_t(watch.first_after_prea_min)) + " cycles after it");
}

// SHORT RESET WITH READ DATA DUE
// Each reset is sampled from the edge after a RD on some column bus and lasts 1 to 8 edges. The
// PHY still returns the beats of every RD registered before it, so some land after the block has
// left reset, while the recovery holds every command. They must be dropped.
struct LinePool {
  TopBench& tb;
  std::vector<uint64_t> lines;
  uint32_t salt = 0;

  LinePool(TopBench& bench, size_t count) : tb(bench) {
    while (lines.size() < count) lines.push_back(tb.host_addr(0, 0, tb.rng.below(uint64_t(1) << kGranLineW)));
  }

  void write(uint64_t addr) {
    AxiBurst b = incr_lines(addr, 1, uint32_t(tb.rng.below(4)));
    tb.hosts[0]->queue_write(b, lane_beats(b, 7000 + salt++));
  }

  void read(uint64_t addr) { tb.hosts[0]->queue_read(incr_lines(addr, 1, uint32_t(tb.rng.below(4)))); }

  // Up to 12 requests of port 0 in flight. Call it once per cycle.
  void feed() {
    AxiHostAgent& host = *tb.hosts[0];
    if (host.queued_reads() + host.queued_writes() >= 2 || host.outstanding() >= 12) return;
    const uint64_t addr = lines[tb.rng.below(lines.size())];
    if (tb.rng.chance(0.9)) {
      read(addr);
    } else {
      write(addr);
    }
  }
};

uint64_t reads_issued(const TopBench& tb) {
  uint64_t total = 0;
  for (const auto& pc : tb.pcs) total += pc->reads();
  return total;
}

void test_short_reset_rd_landing(TopBench& tb, std::vector<std::string>& notes) {
  tb.keep_hbm_state = true;
  tb.phy_keeps_reads = true;
  tb.power_up();
  LinePool pool(tb, 64);
  AxiKnobs knobs;
  knobs.ar_gap = knobs.aw_gap = 0.1;
  knobs.rready = knobs.bready = 0.9;

  // port 0's regions and every pool line written inside the recovery, then traffic
  auto traffic_round = [&](uint64_t cycles) {
    Layout layout = tb.basic_layout(true);
    layout.regions.resize(2);
    tb.program(layout);
    tb.hosts[0]->knobs = knobs;
    for (uint64_t addr : pool.lines) pool.write(addr);
    tb.run_until([&tb] { return tb.recovery_edge(kNumStacks - 1) >= 0; }, 4000, "the end of the recovery");
    for (uint64_t i = 0; i < cycles && !tb.stalled; i++) {
      pool.feed();
      tb.step();
    }
  };

  int resets = 0;
  uint64_t late_least = ~uint64_t(0);
  for (int length = 1; length <= 8 && !tb.stalled; length++) {
    traffic_round(uint64_t(tb.rng.range(400, 900)));
    const uint64_t before = reads_issued(tb);
    const uint64_t give_up = tb.cycle + 2000;
    while (reads_issued(tb) == before) {
      if (tb.stalled) return;
      if (tb.cycle == give_up) {
        tb.fail("no RD on any column bus for 2000 cycles");
        return;
      }
      pool.feed();
      tb.step();
    }

    // rst_n low from the edge after the RD, with the PHYs left ready
    const uint64_t late_before = tb.held_beats_late;
    tb.assert_reset();
    for (int s = 0; s < kNumStacks; s++) tb.phy_ready[s] = true;
    tb.tlm.regs.phy_ready_any = true;
    tb.run(uint64_t(length));
    tb.release_reset();
    tb.run(uint64_t(tb.timing.rl) + 8);
    const uint64_t late = tb.held_beats_late - late_before;
    late_least = std::min(late_least, late);
    if (late == 0) {
      tb.fail("no held read beat came after the block left a reset of " + text(uint64_t(length)) + " edges");
    }
    resets++;
  }

  // the last round runs to completion and reads back every pool line
  traffic_round(4000);
  tb.drain();
  for (uint64_t addr : pool.lines) pool.read(addr);
  tb.drain();
  if (tb.tlm.beats.compared < 1000) tb.fail("only " + text(tb.tlm.beats.compared) + " read beats compared");
  notes.push_back(text(uint64_t(resets)) + " resets of 1 to 8 edges, " + text(tb.held_beats) +
                  " read beats returned across them, " + text(tb.held_beats_late) +
                  " after the block left reset (at least " + text(resets ? late_least : 0) + " per reset)");
}

// NON-DEFAULT DRAM TIMING
struct TimingSet {
  uint32_t value[17];
  uint32_t sched;
};

void timing_round(TopBench& tb, const TimingSet& set, uint64_t cycles, std::vector<std::string>& notes) {
  tb.power_up([&tb, &set] {
    tb.tlm.regs.phy_ready_any = false;
    for (int i = 0; i < 17; i++) tb.apb_write(kRegTiming + 4 * uint32_t(i), set.value[i]);
    tb.apb_write(kRegSchedCtrl, set.sched);
    for (int i = 0; i < 17; i++) tb.apb_read(kRegTiming + 4 * uint32_t(i));
    tb.apb_read(kRegSchedCtrl);
  });
  // a bank is never precharged before the longest of tRAS, tRC - tRP and tRCD after its ACT
  const int ras = std::max({tb.timing.ras, tb.timing.rc - tb.timing.rp, tb.timing.rcd});
  tb.timing.ras = ras;
  Layout layout = tb.basic_layout(true);
  tb.program(layout);
  AxiKnobs knobs;
  knobs.ar_gap = knobs.aw_gap = 0.1;
  knobs.rready = knobs.bready = 0.8;
  knobs.w_lead = 0.3;
  for (auto& host : tb.hosts) host->knobs = knobs;
  TrafficMix mix;
  mix.pages_per_granule = 6;
  tb.start_random_traffic(layout, mix);
  tb.run(cycles);
  tb.drain();
  tb.check_counters();
  uint64_t refpb = 0;
  for (int s = 0; s < kNumStacks; s++) refpb += tb.refpb_total[s];
  notes.push_back("tRCD " + text(set.value[0]) + " tRAS " + text(set.value[2]) + " tRC " + text(set.value[3]) +
                  " (PRE checked at " + text(uint64_t(ras)) + " after ACT), tRFCpb " + text(set.value[14]) + ": " +
                  text(refpb) + " REFpb");
}

void test_timing_registers(TopBench& tb, std::vector<std::string>& notes) {
  const uint32_t depth = uint32_t(kQueueDepth);
  // every value differs from its reset value, and the second set has tRCD above tRC - tRP and tRAS
  const TimingSet first = {{9, 8, 20, 30, 3, 5, 16, 3, 5, 3, 6, 8, 10, 5, 90, 200, 6},
                           3u | (1u << 8) | (64u << 16)};
  const TimingSet second = {{12, 7, 4, 16, 4, 4, 20, 2, 4, 5, 5, 10, 15, 8, 40, 100, 2},
                            (depth - 1) | (0u << 8) | (16u << 16)};
  timing_round(tb, first, 9000, notes);
  timing_round(tb, second, 9000, notes);
  if (tb.tlm.beats.compared < 400) tb.fail("only " + text(tb.tlm.beats.compared) + " read beats compared");
}

// OVERLAPPING REGIONS AND STACK ADDRESS WRAP
void test_region_overlap_wrap(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  const uint64_t stack_lines = uint64_t(1) << kStackLineW;
  const uint64_t span = uint64_t(64 / kNumStacks) << 16;  // lines a 2^22-line region uses on a stack
  struct Shape {
    uint64_t base;
    int size;
    uint64_t stack_base;
  };
  // region 0 lies inside region 1, and region 3 inside region 2; region 1 wraps past the stack's end
  const Shape shapes[4] = {{0, 12, uint64_t(1) << 21},
                           {0, 22, stack_lines - span / 2},
                           {uint64_t(1) << 22, 22, uint64_t(1) << 23},
                           {(uint64_t(1) << 22) + 8192, 13, uint64_t(1) << 25}};
  for (int r = 0; r < 4; r++) {
    LayoutRegion& region = layout.regions[size_t(r)];
    region.base = shapes[r].base;
    region.size_log2 = shapes[r].size;
    for (int s = 0; s < kNumStacks; s++) region.stack_base[s] = shapes[r].stack_base;
  }
  tb.program(layout);
  tb.record_commands = true;

  const TlmConfig& cfg = tb.tlm.regs.cfg;
  TlmConfig without_low = cfg;  // each overlap read with its lower region disabled
  without_low.region[0].enable = false;
  without_low.region[2].enable = false;
  struct Pick {
    int granule;
    uint64_t low, high;
    int region;
  };
  const Pick picks[4] = {{0, 0, 4096, 0},
                         {0, 4096, uint64_t(1) << kGranLineW, 1},
                         {1, 8192, 16384, 2},
                         {1, 16384, uint64_t(1) << kGranLineW, 2}};
  std::map<int, std::set<std::tuple<int, int, int>>> expected;
  std::vector<AxiBurst> written;
  int differ = 0, wrapped = 0, wrong_region = 0;
  AxiHostAgent& host = *tb.hosts[0];
  for (const Pick& pick : picks) {
    for (int k = 0; k < 40; k++) {
      const uint64_t line = pick.low + tb.rng.below(pick.high - pick.low);
      const uint64_t addr = tb.host_addr(0, pick.granule, line);
      const uint64_t device = cfg.device_line(0, addr);
      const SpecLocation loc = spec_locate(cfg, device);
      if (!loc.valid || loc.region != pick.region) wrong_region++;
      const SpecLocation other = spec_locate(without_low, device);
      if (pick.low < 16384 && other.valid &&
          (other.global_pc() != loc.global_pc() || other.bank != loc.bank || other.row != loc.row || other.col != loc.col)) {
        differ++;
      }
      if (loc.region == 1) {
        const uint64_t offset = (device - cfg.region[1].base) >> 6;
        const int bucket = int(((device - cfg.region[1].base) & 63) ^ spec_fold_offset(offset));
        const TlmEntry& entry = cfg.table[1][bucket];
        if (cfg.region_stack[1][entry.stack].base + (uint64_t(entry.slot) << 16) + offset >= stack_lines) wrapped++;
      }
      expected[loc.global_pc()].insert(std::make_tuple(loc.bank, loc.row, loc.col));
      AxiBurst b = incr_lines(addr, 1, uint32_t(k % 4));
      host.queue_write(b, lane_beats(b, 300 + uint32_t(written.size())));
      written.push_back(b);
    }
  }
  tb.drain();
  for (const AxiBurst& b : written) host.queue_read(b);
  tb.drain();
  tb.record_commands = false;
  if (wrong_region) tb.fail(text(uint64_t(wrong_region)) + " picked lines are not in the intended region");
  if (differ < 40) tb.fail("only " + text(uint64_t(differ)) + " overlapped lines would land elsewhere in the higher region");
  if (wrapped < 5) tb.fail("only " + text(uint64_t(wrapped)) + " lines wrap past the end of the stack");

  // every column command at a location the lowest matching region gives
  for (int g = 0; g < kNumPcs; g++) {
    auto it = expected.find(g);
    if (it == expected.end()) {
      if (tb.col_count[size_t(g)]) tb.fail("PC " + text(uint64_t(g)) + " saw column commands but no access maps there");
      continue;
    }
    for (const auto& seen : tb.col_seen[size_t(g)]) {
      if (!it->second.count(std::make_tuple(seen.bank, seen.row, seen.col))) {
        tb.fail("PC " + text(uint64_t(g)) + " column command at bank " + text(uint64_t(seen.bank)) + " row " +
                text(uint64_t(seen.row)) + " col " + text(uint64_t(seen.col)) + " matches no expected location");
        break;
      }
    }
  }
  if (tb.tlm.checked_bytes < 64 * written.size()) tb.fail("the read-backs were not all compared");
  notes.push_back(text(written.size()) + " lines, " + text(uint64_t(differ)) + " of them placed differently by the shadowed region, " +
                  text(uint64_t(wrapped)) + " past the stack's end");
}

// ERROR WRITES LEAVE MEMORY ALONE
void test_error_writes_drop(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  AxiHostAgent& host = *tb.hosts[0];
  const uint64_t page = tb.host_addr(0, 0, 0x800);
  for (int k = 0; k < 2; k++) {
    AxiBurst b = incr_lines(page + 4096 * uint64_t(k), 64, uint32_t(k));
    host.queue_write(b, lane_beats(b, 400 + uint32_t(k)));
  }
  tb.drain();

  // every protocol error lies over prefilled lines
  std::vector<AxiBurst> bad;
  AxiBurst b = incr_lines(page + 0xFC0, 2, 1);  // crosses 4 KB
  bad.push_back(b);
  b = incr_lines(page + 0x100, 4, 1);
  b.burst = AXI_RESERVED;
  bad.push_back(b);
  b = incr_lines(page + 0x200, 3, 1);
  b.burst = AXI_WRAP;  // three beats
  bad.push_back(b);
  b = incr_lines(page + 0x304, 4, 1);
  b.burst = AXI_WRAP;
  b.size = 3;  // not aligned to its size
  bad.push_back(b);
  b = incr_lines(page + 0x400, 1, 1);
  b.size = 7;
  bad.push_back(b);
  b = incr_lines(page + 0xC04, 256, 1);
  b.size = 2;  // narrow INCR past the page
  bad.push_back(b);
  for (const AxiBurst& burst : bad) {
    if (!axi_protocol_error(burst)) tb.fail("a burst meant as a protocol error is legal");
    host.queue_write(burst, lane_beats(burst, 500));
    tb.drain();
  }

  // port 1 reaches port 0's device granule through an extent whose owner is port 0
  tb.apb_write(extent_addr(1, 5), 0x80000000u | uint32_t(layout.extents[0].device_granule));
  tb.apb_sync();
  AxiHostAgent& intruder = *tb.hosts[1];
  AxiBurst foreign = incr_lines(tb.host_addr(1, 5, 0x800), 64, 2);
  intruder.queue_write(foreign, lane_beats(foreign, 600));
  tb.drain();
  intruder.queue_read(foreign);
  tb.drain();

  const uint64_t bytes_before = tb.tlm.checked_bytes;
  for (int k = 0; k < 2; k++) host.queue_read(incr_lines(page + 4096 * uint64_t(k), 64, uint32_t(k)));
  tb.drain();
  if (tb.tlm.checked_bytes - bytes_before < 128 * 64) tb.fail("the read-back of the two pages was not fully compared");
  if (host.resp_count[AXI_SLVERR] != bad.size()) {
    tb.fail(text(host.resp_count[AXI_SLVERR]) + " SLVERR responses to " + text(bad.size()) + " bad writes");
  }
  if (intruder.resp_count[AXI_DECERR] != 65) tb.fail(text(intruder.resp_count[AXI_DECERR]) + " DECERR on port 1, expected 65");
  tb.check_counters();
  notes.push_back(text(bad.size()) + " protocol-error writes and one foreign write over 128 prefilled lines, which read back unchanged");
}

// TEMPERATURE CODES WITH SPLIT BITS
bool next_hot(bool hot, int code, int threshold, int hysteresis) {
  const int clear = std::max(0, threshold - hysteresis);
  if (code > threshold) return true;
  if (code < clear) return false;
  return hot;
}

void test_temperature_split(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  const int threshold = 192, hysteresis = 16;
  const std::vector<std::pair<int, int>> pairs = {{127, 128}, {128, 127}, {15, 240},  {240, 15},  {191, 193},
                                                  {193, 176}, {176, 175}, {0, 255},   {255, 0},   {85, 170},
                                                  {170, 85},  {63, 64},   {200, 185}, {185, 160}, {160, 200}};
  bool hot[kNumStacks] = {};
  int code[kNumStacks];
  int from_now[kNumStacks], to_now[kNumStacks];
  for (int s = 0; s < kNumStacks; s++) from_now[s] = to_now[s] = tb.temp[s].value();
  for (int s = 0; s < kNumStacks; s++) code[s] = tb.temp[s].value();
  uint64_t reads = 0, new_seen = 0, mixed = 0, mixed_at_pins = 0;
  // the stimulus check: a code that is neither end of a change must reach the pins
  bool was_mixed[kNumStacks] = {};
  tb.on_cycle = [&tb, &mixed_at_pins, &from_now, &to_now, &was_mixed] {
    for (int s = 0; s < kNumStacks; s++) {
      const int pins = tb.temp[s].value();
      const bool mixed_now = pins != from_now[s] && pins != to_now[s];
      if (mixed_now && !was_mixed[s]) mixed_at_pins++;
      was_mixed[s] = mixed_now;
    }
  };
  for (int rep = 0; rep < 60 && !tb.stalled; rep++) {
    int from[kNumStacks], to[kNumStacks];
    for (int s = 0; s < kNumStacks; s++) {
      const auto& pair = pairs[size_t(rep + 7 * s) % pairs.size()];
      from[s] = pair.first;
      to[s] = pair.second;
      from_now[s] = code[s];
      to_now[s] = from[s];
      tb.temp[s].set(uint8_t(from[s]));
      hot[s] = next_hot(hot[s], from[s], threshold, hysteresis);
    }
    tb.run(16);
    for (int s = 0; s < kNumStacks; s++) {
      from_now[s] = from[s];
      to_now[s] = to[s];
    }

    // THERM_STATUS read back to back across the change
    std::vector<uint32_t> seen;
    for (int i = 0; i < 14; i++) tb.apb_read(kRegThermStatus, [&seen](uint32_t v) { seen.push_back(v); });
    tb.run(3 + tb.rng.below(4));
    for (int s = 0; s < kNumStacks; s++) {
      const uint8_t changed = uint8_t(from[s] ^ to[s]);
      uint8_t early = uint8_t(tb.rng.below(256)) & changed;
      if (early == 0 || early == changed) early = uint8_t(changed & (changed - 1));  // drop the lowest changed bit
      if (early == 0) early = changed;
      tb.temp[s].set_split(uint8_t(to[s]), early);
    }
    tb.apb_sync();
    for (int s = 0; s < kNumStacks; s++) {
      const bool hot_after = next_hot(hot[s], to[s], threshold, hysteresis);
      for (uint32_t v : seen) {
        const int shown = int((v >> (8 + 8 * s)) & 0xFF);
        const bool flag = (v >> s) & 1;
        reads++;
        if (shown != from[s] && shown != to[s]) {
          if (mixed++ < 4) {
            tb.fail("stack " + text(uint64_t(s)) + " " + text(uint64_t(from[s])) + " to " + text(uint64_t(to[s])) +
                    ": THERM_STATUS shows code " + text(uint64_t(shown)));
          }
          continue;
        }
        if (shown == to[s]) new_seen++;
        const bool expected = shown == from[s] ? hot[s] : hot_after;
        if (flag != expected) {
          tb.fail("stack " + text(uint64_t(s)) + " code " + text(uint64_t(shown)) + ": hot flag " + text(uint64_t(flag)) +
                  ", expected " + text(uint64_t(expected)));
        }
      }
      hot[s] = hot_after;
      code[s] = to[s];
    }
    tb.run(8);
    tb.apb_read(kRegThermStatus, [&tb, code](uint32_t v) {
      for (int s = 0; s < kNumStacks; s++) {
        if (int((v >> (8 + 8 * s)) & 0xFF) != code[s]) tb.fail("THERM_STATUS does not settle on the new code");
      }
    });
    tb.apb_sync();
  }
  tb.on_cycle = nullptr;
  if (new_seen == 0) tb.fail("no read caught a new code during the polling");
  if (mixed_at_pins < 60 * uint64_t(kNumStacks)) {
    tb.fail("a mixed code reached the pins in only " + text(mixed_at_pins) + " of the split changes");
  }

  // a THERM_CTRL write moves the hot flag of the code in force
  for (int s = 0; s < kNumStacks; s++) tb.temp[s].set(150);
  tb.run(16);
  const uint32_t expect_hot = kNumStacks > 1 ? 3u : 1u;
  const std::pair<uint32_t, uint32_t> steps[3] = {{140u | (16u << 8), expect_hot}, {200u | (16u << 8), 0u}, {192u | (16u << 8), 0u}};
  for (const auto& step : steps) {
    tb.apb_write(kRegThermCtrl, step.first);
    tb.apb_sync();
    tb.run(2);
    const uint32_t want = step.second;
    const uint32_t written = step.first;
    tb.apb_read(kRegThermStatus, [&tb, want, written](uint32_t v) {
      if ((v & 3) != want) {
        tb.fail("hot flags " + text(v & 3) + " three cycles after THERM_CTRL " + text(written) + " at code 150, expected " + text(want));
      }
    });
    tb.apb_sync();
  }
  notes.push_back(text(reads) + " stack readings across split changes, " + text(new_seen) + " of them already on the new code, " +
                  text(mixed_at_pins) + " mixed codes at the pins");
}

// REGISTER RESET VALUES AFTER A RESET UNDER TRAFFIC
void read_every_register(TopBench& tb, bool refresh_counters) {
  for (uint32_t a : {0x000u, 0x004u, 0x010u, 0x180u, 0x184u, 0x188u, 0x200u, 0x204u, 0x208u, 0x20Cu, 0x300u, 0x30Cu,
                     0x410u}) {
    tb.apb_read(a);
  }
  for (uint32_t a = 0x100; a <= 0x140; a += 4) tb.apb_read(a);
  for (int r = 0; r < kNumRegions; r++) {
    const uint32_t block = 0x1000 + 0x20 * uint32_t(r);
    tb.apb_read(block);
    tb.apb_read(block + 4);
    for (int s = 0; s < kNumStacks; s++) {
      tb.apb_read(block + 8 + 8 * uint32_t(s));
      tb.apb_read(block + 12 + 8 * uint32_t(s));
    }
    for (int i = 0; i < kTableEntries; i++) tb.apb_read(0x4000 + 0x100 * uint32_t(r) + 4 * uint32_t(i));
  }
  for (int p = 0; p < kNumPorts; p++) {
    for (int g = 0; g < kHostGranules; g++) tb.apb_read(extent_addr(p, g));
  }
  for (int d = 0; d < kDevGranules; d++) tb.apb_read(owner_addr(d));
  for (int i = 0; i < kTableEntries; i++) tb.apb_read(0x4800 + 4 * uint32_t(i));

  // status and counters read zero
  std::vector<uint32_t> zero = {0x400, 0x414, 0x520, 0x524, 0x538};
  for (int p = 0; p < kNumPorts; p++) {
    zero.push_back(0x500 + 8 * uint32_t(p));
    zero.push_back(0x504 + 8 * uint32_t(p));
  }
  for (int s = 0; s < kNumStacks && refresh_counters; s++) {
    zero.push_back(0x528 + 8 * uint32_t(s));
    zero.push_back(0x52C + 8 * uint32_t(s));
  }
  for (uint32_t a : zero) {
    tb.apb_read(a, [&tb, a](uint32_t v) {
      if (v) tb.fail("register " + text(a) + " reads " + text(v) + " after reset, expected 0");
    });
  }
  tb.apb_read(0x304, [&tb](uint32_t v) {
    if (v & 7) tb.fail("MIG_STATUS busy or result " + text(v & 7) + " after reset");
  });
}

void test_reset_values(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up([&tb] {
    tb.tlm.regs.phy_ready_any = false;
    for (int i = 0; i < 17; i++) tb.apb_write(kRegTiming + 4 * uint32_t(i), tb.tlm.regs.timing[i] + 1);
    tb.apb_write(kRegTrefi, 1200);
    tb.apb_write(kRegRefLimits, 0x304);
    tb.apb_write(kRegSchedCtrl, 3u | (1u << 8) | (100u << 16));
  });
  Layout layout = tb.basic_layout(true);
  tb.program(layout);
  tb.apb_write(kRegThermCtrl, 0x0A80);
  tb.apb_write(0x204, 0x0A05);
  tb.apb_write(0x208, 777);
  tb.apb_write(0x20C, 0x30040);
  tb.apb_write(kRegIntEnable, 0xF);
  tb.apb_write(0x30C, 2);
  for (int i = 0; i < 8; i++) tb.apb_write(0x4800 + 4 * uint32_t(i), 7);
  tb.apb_write(extent_addr(0, 30), 0x80000005u);
  tb.apb_write(owner_addr(kDevGranules - 1), 0x80000000u | uint32_t(kNumPorts - 1));
  tb.apb_write(kRegCtrl, 0);
  tb.apb_sync();
  AxiBurst iso = incr_lines(tb.host_addr(0, 9, 0x10), 1, 1);
  tb.hosts[0]->queue_read(iso);
  tb.drain();
  tb.run(4);
  if (!tb.dut->irq) tb.fail("irq low after an error with INT_ENABLE set");
  TrafficMix mix;
  mix.pages_per_granule = 3;
  tb.start_random_traffic(layout, mix);
  tb.run(2000);

  // reset under traffic, then every register is read before and after the PHYs are ready
  tb.power_up([&tb] {
    tb.tlm.regs.phy_ready_any = false;
    read_every_register(tb, true);
  });
  tb.run(2);
  if (tb.dut->irq) tb.fail("irq high after reset");
  // refresh restarts once the recovery is over, so the refresh counters are left to check_counters
  read_every_register(tb, false);
  tb.apb_sync();
  tb.check_counters();
  notes.push_back(text(tb.apb.transfers) + " APB transfers");
}

// ROW-HIT STREAM AGAINST A BANK WITH REFRESH DUE
void test_row_hit_refresh_due(TopBench& tb, std::vector<std::string>& notes) {
  const int postpone = 2;
  tb.power_up([&tb, postpone] {
    tb.tlm.regs.phy_ready_any = false;
    tb.apb_write(kRegTrefi, 400);
    tb.apb_write(kRegRefLimits, uint32_t(postpone));
  });
  Layout layout = tb.basic_layout(false);
  tb.program(layout);

  // the 16 lines of one row
  std::map<std::tuple<int, int, int>, std::vector<uint64_t>> rows;
  std::vector<uint64_t> lines;
  SpecLocation target;
  for (uint64_t line = 0; line < (uint64_t(1) << 16) && lines.empty(); line++) {
    const uint64_t addr = tb.host_addr(0, 0, line);
    const SpecLocation loc = spec_locate(tb.tlm.regs.cfg, tb.tlm.regs.cfg.device_line(0, addr));
    if (!loc.valid) continue;
    auto& group = rows[std::make_tuple(loc.global_pc(), loc.bank, loc.row)];
    group.push_back(addr);
    if (group.size() == 16) {
      lines = group;
      target = loc;
    }
  }
  if (lines.empty()) {
    tb.fail("no full row found");
    return;
  }
  AxiHostAgent& host = *tb.hosts[0];
  for (size_t i = 0; i < lines.size(); i++) {
    AxiBurst b = incr_lines(lines[i], 1, uint32_t(i % 4));
    host.queue_write(b, lane_beats(b, 700 + uint32_t(i)));
  }
  tb.drain();

  HbmPcModel& pc = *tb.pcs[size_t(target.global_pc())];
  const int64_t ticks_before = int64_t(pc.ticks());
  const int64_t refs_before = ticks_before - pc.owed(target.bank);
  const uint64_t cols_before = pc.reads() + pc.writes(), acts_before = pc.acts(), refab_before = pc.refab();
  size_t next = 0;
  uint32_t salt = 800;
  tb.on_cycle = [&] {
    while (host.outstanding() + host.queued_reads() + host.queued_writes() < 8) {
      AxiBurst b = incr_lines(lines[next % lines.size()], 1, uint32_t(next % 4));
      if (next % 3 == 2) {
        host.queue_write(b, lane_beats(b, salt++));
      } else {
        host.queue_read(b);
      }
      next++;
    }
  };
  tb.run(4400);
  tb.on_cycle = nullptr;
  tb.drain();
  const int64_t ticks = int64_t(pc.ticks()) - ticks_before;
  const int64_t refs = int64_t(pc.ticks()) - pc.owed(target.bank) - refs_before;
  const uint64_t cols = pc.reads() + pc.writes() - cols_before, acts = pc.acts() - acts_before;
  const uint64_t refab = pc.refab() - refab_before;
  if (ticks < 8) tb.fail("only " + text(uint64_t(ticks)) + " ticks during the stream");
  if (refs < ticks - postpone) tb.fail("the streamed bank got " + text(uint64_t(refs)) + " refreshes for " + text(uint64_t(ticks)) + " ticks");
  if (cols < 300) tb.fail("only " + text(cols) + " column commands on the streamed PC");
  if (acts * 4 > cols) tb.fail(text(acts) + " ACTs for " + text(cols) + " column commands, so the stream was not row hits");
  tb.check_counters();
  notes.push_back(text(next) + " accesses to one row, " + text(cols) + " column commands, " + text(acts) + " ACTs, " +
                  text(uint64_t(refs)) + " refreshes of the bank (" + text(refab) + " REFab) for " + text(uint64_t(ticks)) + " ticks");
}

// EXTENT AND OWNER FENCE UNDER LOAD
void test_fence_loaded(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);

  // one line to each of four idle PCs, from the read and write channels of two ports
  const int pcs[4] = {1, 6, kNumPcs - 5, kNumPcs - 2};
  const int port_of[4] = {0, 0, 1, 1};
  std::vector<AxiBurst> bursts;
  for (int k = 0; k < 4; k++) {
    std::vector<uint64_t> found = lines_on_pc(tb, port_of[k], k % 2, pcs[k], 1, 0x1000 + 0x100 * uint64_t(k));
    if (found.empty()) {
      tb.fail("no line on PC " + text(uint64_t(pcs[k])));
      return;
    }
    bursts.push_back(incr_lines(found[0], 1, uint32_t(k)));
  }
  uint64_t idle_longest = 0, idle_waited = 0;
  for (int delay = 0; delay < 14 && !tb.stalled; delay++) {
    for (int k = 0; k < 4; k++) {
      AxiHostAgent& host = *tb.hosts[size_t(port_of[k])];
      if (k % 2 == 0) {
        host.queue_write(bursts[size_t(k)], lane_beats(bursts[size_t(k)], 900 + uint32_t(delay)));
      } else {
        host.queue_read(bursts[size_t(k)]);
      }
    }
    tb.run(uint64_t(delay));
    tb.apb_wait_max = 0;
    tb.apb_write(owner_addr(kDevGranules - 1), delay % 2 ? 0u : 0x80000000u);
    tb.apb_sync();
    idle_longest = std::max(idle_longest, tb.apb_wait_max);
    if (tb.apb_wait_max) idle_waited++;
    tb.drain();
    tb.run(300);
  }
  if (idle_waited == 0) tb.fail("no OWNER write waited for a line in flight");
  if (idle_longest > 7) tb.fail("an OWNER write behind four lines to idle PCs waited " + text(idle_longest) + " cycles, limit 7");

  // loaded queues, with port 0 taking no R and no B at all
  TrafficMix mix;
  mix.pages_per_granule = 4;
  mix.long_incr = 0.3;
  mix.max_outstanding = 40;
  tb.hosts[0]->knobs.rready = 0.0;
  tb.hosts[0]->knobs.bready = 0.0;
  tb.start_random_traffic(layout, mix);
  tb.run(1500);
  uint64_t loaded_longest = 0;
  int writes = 0;
  for (int k = 0; k < 12 && !tb.stalled; k++) {
    tb.apb_wait_max = 0;
    if (k % 2) {
      tb.apb_write(owner_addr(kDevGranules - 1 - (k % 4) / 2), k % 3 ? 0x80000000u : 0u);
    } else {
      tb.apb_write(extent_addr(k % kNumPorts, 40 + k), 0x80000000u | uint32_t(kDevGranules - 1));
    }
    if (!tb.apb_sync(5000)) {
      tb.on_cycle = nullptr;
      break;
    }
    loaded_longest = std::max(loaded_longest, tb.apb_wait_max);
    writes++;
    tb.run(uint64_t(tb.rng.range(40, 300)));
  }
  const uint64_t port0_outstanding = tb.hosts[0]->outstanding();
  tb.hosts[0]->knobs = AxiKnobs();
  tb.drain();
  tb.check_counters();
  if (port0_outstanding == 0) tb.fail("port 0 had nothing outstanding while its R and B were held");
  notes.push_back("fence wait behind lines to idle PCs up to " + text(idle_longest) + " cycles; " + text(uint64_t(writes)) +
                  " extent and owner writes under load with port 0's R and B held (" + text(port0_outstanding) +
                  " bursts outstanding there) waited up to " + text(loaded_longest) + " cycles");
}

// REGION DISABLE AHEAD OF A REWRITE
// Region 0 (port 0) is disabled with port 0's lines in flight toward it and is at once pointed at
// region 2, where port 1 keeps its data. While port 1 is idle no column command may reach region
// 2's stack lines, and port 1 must read its data back as written.
uint32_t region_reg(int region, int word) { return 0x1000 + 0x20 * uint32_t(region) + 4 * uint32_t(word); }
uint32_t table_reg(int region, int entry) { return 0x4000 + 0x100 * uint32_t(region) + 4 * uint32_t(entry); }

// Stack line address of a column command, the inverse of the location hash.
uint64_t stack_line_of(int pc, int bank, int row, int col) {
  const uint64_t pc_bits = uint64_t(pc ^ spec_fold_row_pc(row));
  const uint64_t bank_bits = uint64_t(bank ^ spec_fold_row_bank(row));
  return uint64_t(col) | (pc_bits << 4) | (bank_bits << (4 + kPcW)) | (uint64_t(row) << (8 + kPcW));
}

bool in_region_slots(const LayoutRegion& region, int stack, uint64_t stack_line) {
  const uint64_t base = region.stack_base[stack];
  return stack_line >= base && stack_line < base + (uint64_t(1) << region.size_log2);
}

void point_region_at(TopBench& tb, const LayoutRegion& from, const LayoutRegion& to) {
  tb.apb_write(region_reg(from.index, 1), uint32_t(from.size_log2) << 8);
  for (int s = 0; s < kNumStacks; s++) tb.apb_write(region_reg(from.index, 2 + 2 * s), uint32_t(to.stack_base[s]));
  for (int i = 0; i < kTableEntries; i++) {
    tb.apb_write(table_reg(from.index, i), uint32_t(to.table[i].slot) | (uint32_t(to.table[i].stack) << 8));
  }
  tb.apb_write(region_reg(from.index, 1), uint32_t(to.size_log2) << 8);
  tb.apb_write(region_reg(from.index, 0), uint32_t(to.base));
}

void restore_region(TopBench& tb, const LayoutRegion& region) {
  tb.apb_write(region_reg(region.index, 0), uint32_t(region.base));
  for (int s = 0; s < kNumStacks; s++) tb.apb_write(region_reg(region.index, 2 + 2 * s), uint32_t(region.stack_base[s]));
  for (int i = 0; i < kTableEntries; i++) {
    tb.apb_write(table_reg(region.index, i), uint32_t(region.table[i].slot) | (uint32_t(region.table[i].stack) << 8));
  }
  tb.apb_write(region_reg(region.index, 1), 1u | (uint32_t(region.size_log2) << 8));
  tb.apb_sync();
}

// Runs until no column command has been issued for 300 cycles, so no write is left in a queue.
bool settle_columns(TopBench& tb) {
  uint64_t last = 0, quiet = 0;
  return tb.run_until(
      [&] {
        uint64_t total = 0;
        for (uint64_t c : tb.col_count) total += c;
        quiet = total == last ? quiet + 1 : 0;
        last = total;
        return quiet >= 300;
      },
      20000, "column commands to stop");
}

void test_region_disable_rewrite(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  Layout layout = tb.basic_layout(true);
  tb.program(layout);
  const LayoutRegion own = layout.regions[0];
  const LayoutRegion victim = layout.regions[2];
  AxiHostAgent& host = *tb.hosts[0];
  AxiHostAgent& other = *tb.hosts[1];
  uint32_t salt = 5000;
  uint64_t commands = 0, stray = 0, stray_reads = 0;
  const uint64_t checked_before = tb.tlm.checked_bytes;
  uint64_t victim_bytes = 0;

  // Port 1 fills the given pages of its granule 0 (region 2) and its writes reach the DRAM.
  auto fill_victim = [&](const std::set<uint64_t>& pages) {
    for (uint64_t page : pages) {
      AxiBurst b = incr_lines(tb.host_addr(1, 0, page * 64), 64, uint32_t(page % 8));
      other.queue_write(b, lane_beats(b, salt++));
    }
    tb.drain();
    settle_columns(tb);
    for (auto& seen : tb.col_seen) seen.clear();
    tb.record_commands = true;
  };
  // Every column command since the fill is port 0's, so none may be in region 2's slots.
  auto check_window = [&](const std::set<uint64_t>& pages) {
    tb.record_commands = false;
    for (int g = 0; g < kNumPcs; g++) {
      for (const auto& seen : tb.col_seen[size_t(g)]) {
        commands++;
        const uint64_t line = stack_line_of(g % kPcsPerStack, seen.bank, seen.row, seen.col);
        if (!in_region_slots(victim, g / kPcsPerStack, line)) continue;
        if (stray++ < 4) {
          tb.fail(std::string(seen.write ? "WR" : "RD") + " to stack line " + text(line) + " on PC " + text(uint64_t(g)) +
                  ", in region 2's slots, while port 1 was idle");
        }
        if (!seen.write) stray_reads++;
      }
      tb.col_seen[size_t(g)].clear();
    }
    const uint64_t before = tb.tlm.checked_bytes;
    for (uint64_t page : pages) other.queue_read(incr_lines(tb.host_addr(1, 0, page * 64), 64, uint32_t(page % 8)));
    tb.drain();
    victim_bytes += tb.tlm.checked_bytes - before;
    if (tb.tlm.checked_bytes - before < 64 * 64 * pages.size()) {
      tb.fail("port 1 read back only " + text(tb.tlm.checked_bytes - before) + " checked bytes of " + text(uint64_t(pages.size())) +
              " pages");
    }
  };

  // The inverse hash must put port 1's own lines in region 2's slots, or the window check is blind.
  for (uint64_t line = 0; line < 64; line++) {
    const SpecLocation loc = spec_locate(tb.tlm.regs.cfg, tb.tlm.regs.cfg.device_line(1, tb.host_addr(1, 0, line)));
    if (!loc.valid || loc.region != victim.index ||
        !in_region_slots(victim, loc.stack, stack_line_of(loc.pc, loc.bank, loc.row, loc.col))) {
      tb.fail("line " + text(line) + " of port 1 is not placed in region 2's slots by the inverse hash");
      return;
    }
  }

  // no line in flight
  tb.apb_wait_max = 0;
  tb.apb_write(region_reg(own.index, 1), uint32_t(own.size_log2) << 8);
  tb.apb_sync();
  const uint64_t idle_wait = tb.apb_wait_max;
  if (idle_wait != 0) tb.fail("a disable with no line in flight waited " + text(idle_wait) + " cycles, limit 0");
  restore_region(tb, own);

  // one read and one write line to two idle PCs, then the disable and the rewrite
  uint64_t idle_longest = 0, idle_waited = 0;
  for (int delay = 0; delay < 14 && !tb.stalled; delay++) {
    const uint64_t page = 0x40 + uint64_t(delay);
    fill_victim({page});
    uint64_t lines[2] = {page * 64, page * 64};
    int first_pc = -1;
    for (uint64_t k = 0; k < 64; k++) {
      const uint64_t addr = tb.host_addr(0, 0, page * 64 + k);
      const int pc = spec_locate(tb.tlm.regs.cfg, tb.tlm.regs.cfg.device_line(0, addr)).global_pc();
      if (first_pc < 0) {
        first_pc = pc;
        lines[0] = page * 64 + k;
      } else if (pc != first_pc) {
        lines[1] = page * 64 + k;
        break;
      }
    }
    AxiBurst write = incr_lines(tb.host_addr(0, 0, lines[0]), 1, 1);
    host.queue_write(write, lane_beats(write, salt++));
    host.queue_read(incr_lines(tb.host_addr(0, 0, lines[1]), 1, 2));
    tb.run(uint64_t(delay));
    tb.apb_wait_max = 0;
    point_region_at(tb, own, victim);
    tb.apb_sync();
    idle_longest = std::max(idle_longest, tb.apb_wait_max);
    if (tb.apb_wait_max) idle_waited++;
    tb.drain();
    settle_columns(tb);
    check_window({page});
    restore_region(tb, own);
  }
  if (idle_waited == 0) tb.fail("no disable waited for a line in flight");
  if (idle_longest > 7) tb.fail("a disable behind two lines to idle PCs waited " + text(idle_longest) + " cycles, limit 7");

  // port 0 keeps one PC's queue full with lines of region 0 when the disable comes
  uint64_t loaded_longest = 0, loaded_waited = 0;
  const int rounds = 3;
  for (int round = 0; round < rounds && !tb.stalled; round++) {
    const int pc = (7 + 13 * round) % kNumPcs;
    const std::vector<uint64_t> targets = lines_on_pc(tb, 0, 0, pc, 40, 0x200000 + 0x10000 * uint64_t(round));
    if (targets.size() < 40) {
      tb.fail("only " + text(uint64_t(targets.size())) + " lines of port 0 on PC " + text(uint64_t(pc)));
      return;
    }
    std::set<uint64_t> pages;
    for (uint64_t addr : targets) pages.insert(((addr >> 6) & ((uint64_t(1) << kGranLineW) - 1)) / 64);
    fill_victim(pages);
    size_t next = 0;
    tb.on_cycle = [&] {
      while (host.outstanding() + host.queued_reads() + host.queued_writes() < 32) {
        AxiBurst b = incr_lines(targets[next % targets.size()], 1, uint32_t(next % 4));
        if (next % 3 == 2) {
          host.queue_read(b);
        } else {
          host.queue_write(b, lane_beats(b, salt++));
        }
        next++;
      }
    };
    tb.run(uint64_t(tb.rng.range(300, 600)));
    tb.apb_wait_max = 0;
    point_region_at(tb, own, victim);
    if (!tb.apb_sync(5000)) {
      tb.on_cycle = nullptr;
      break;
    }
    loaded_longest = std::max(loaded_longest, tb.apb_wait_max);
    if (tb.apb_wait_max) loaded_waited++;
    tb.on_cycle = nullptr;
    tb.drain();
    settle_columns(tb);
    check_window(pages);
    restore_region(tb, own);
  }
  tb.drain();
  tb.check_counters();
  if (loaded_waited == 0) tb.fail("no disable waited behind a full queue");
  if (tb.tlm.checked_bytes == checked_before) tb.fail("no read was checked");
  notes.push_back("disable with nothing in flight waited " + text(idle_wait) + " cycles; behind two lines to idle PCs up to " +
                  text(idle_longest) + " cycles (" + text(idle_waited) + " of 14 waited); behind a full queue up to " +
                  text(loaded_longest) + " cycles (" + text(loaded_waited) + " of " + text(uint64_t(rounds)) + " waited); " +
                  text(commands) + " column commands of port 0 with " + text(stray) + " in region 2's slots (" +
                  text(stray_reads) + " reads); " + text(victim_bytes) + " bytes of port 1 read back and checked");
}

// REFRESH PACING
// The two pace credits of every PC, from the pulses of the tick models and the commands on the row
// bus. It runs at the start of each step, so it sees the row command registered at the last edge
// together with the credits and owed counts of the cycle that edge ended.
struct PaceCheck {
  struct Closing {
    bool pending = false;
    uint64_t cycle = 0;
    int credit = 0, owed = 0;
  };
  int credit[kNumPcs];
  std::deque<uint64_t> delivery[kNumPcs];
  Closing closing[kNumPcs][16];
  uint64_t pulses = 0, refpbs = 0, reserve_refpbs = 0, closing_pres = 0, same_cycle = 0, forced_refpbs = 0;
  int faults = 0;

  PaceCheck() { clear(); }

  void clear() {
    for (int g = 0; g < kNumPcs; g++) {
      credit[g] = 0;  // no pace credit after reset
      delivery[g].clear();
      for (Closing& c : closing[g]) c = Closing();
    }
  }

  void report(TopBench& tb, const std::string& what) {
    if (faults++ < 6) tb.fail(what);
  }

  // A REFpb, or the PRE that closes an idle bank for one, needs a credit, and both credits when the
  // bank owes one refresh or fewer.
  bool allowed(int held, int owed) const { return owed <= 1 ? held == 2 : held >= 1; }

  void cycle(TopBench& tb) {
    if (!tb.rst_n || tb.cycle == 0) {
      clear();
      return;
    }
    const uint64_t now = tb.cycle - 1;  // the cycle the last edge ended

    for (int s = 0; s < kNumStacks; s++) {
      if (!tb.tickers[size_t(s)]->pace()) continue;
      pulses++;
      for (int p = 0; p < kPcsPerStack; p++) delivery[s * kPcsPerStack + p].push_back(now + 3 * uint64_t(p));
    }

    for (int g = 0; g < kNumPcs; g++) {
      const HbmPcModel& model = *tb.pcs[size_t(g)];
      bool pulse = false;
      while (!delivery[g].empty() && delivery[g].front() <= now) {
        pulse = true;
        delivery[g].pop_front();
      }

      bool forced = false;
      for (int b = 0; b < 16; b++) forced = forced || model.owed(b) >= tb.timing.postpone_limit;

      bool refpb = false;
      if (row_valid(tb, g)) {
        const int op = row_op(tb, g);
        const int bank = int(get_bits(tb.dut->hbm_row_bank, g * 4, 4));
        const std::string where = "PC " + text(uint64_t(g)) + " bank " + text(uint64_t(bank));
        if (op == HBM_ROW_PRE && !model.bank_open(bank)) {
          // a PRE to a closed bank is a fault the HBM model reports
        } else if (op == HBM_ROW_PRE) {
          closing[g][bank] = Closing{true, now, credit[g], model.owed(bank)};
        } else if (op == HBM_ROW_ACT) {
          closing[g][bank].pending = false;
        } else if (op == HBM_ROW_PREA || op == HBM_ROW_REFAB) {
          for (Closing& c : closing[g]) c.pending = false;
        } else if (op == HBM_ROW_REFPB && forced) {
          forced_refpbs++;
          refpb = true;
        } else if (op == HBM_ROW_REFPB) {
          refpb = true;
        }
        if (op == HBM_ROW_REFPB) {
          refpbs++;
          const int owed = model.owed(bank);
          if (owed <= 1) reserve_refpbs++;
          if (!allowed(credit[g], owed)) {
            report(tb, where + ": REFpb with " + text(uint64_t(credit[g])) + " pace credits while the bank owes " +
                           std::to_string(owed));
          }
          Closing& c = closing[g][bank];
          if (c.pending) {
            closing_pres++;
            if (!allowed(c.credit, c.owed)) {
              report(tb, where + ": PRE at cycle " + text(c.cycle) + " that closed the bank for its REFpb, with " +
                             text(uint64_t(c.credit)) + " pace credits while the bank owed " + std::to_string(c.owed));
            }
          }
          c.pending = false;
        }
      }

      if (pulse && refpb) {
        same_cycle++;
      } else if (pulse) {
        credit[g] = std::min(2, credit[g] + 1);
      } else if (refpb) {
        credit[g] = std::max(0, credit[g] - 1);
      }
    }
  }
};

void test_refresh_pace(TopBench& tb, std::vector<std::string>& notes) {
  PaceCheck pace;
  tb.on_cycle = [&tb, &pace] { pace.cycle(tb); };
  int most = 0;
  auto traffic = [&tb] {
    Layout layout = tb.basic_layout(true);
    tb.program(layout);
    TrafficMix mix;
    mix.pages_per_granule = 8;
    AxiKnobs knobs;
    knobs.ar_gap = knobs.aw_gap = 0.3;
    for (auto& host : tb.hosts) host->knobs = knobs;
    tb.start_random_traffic(layout, mix);
  };
  auto finish = [&tb, &most] {
    tb.drain();
    for (auto& pc : tb.pcs) most = std::max(most, pc->max_refreshing());
    tb.check_counters();
  };

  // cold, hot and with refresh disabled, at the reset limits
  tb.power_up();
  traffic();
  tb.run(5000);
  for (int s = 0; s < kNumStacks; s++) tb.temp[s].set(230);
  tb.run(5000);
  for (int s = 0; s < kNumStacks; s++) tb.temp[s].set(100);
  tb.apb_write(kRegCtrl, 0);
  tb.apb_sync();
  const uint64_t refpb_before_off = pace.refpbs;
  tb.run(3000);
  const uint64_t refpb_off = pace.refpbs - refpb_before_off;
  tb.apb_write(kRegCtrl, 1);
  tb.apb_sync();
  tb.run(2500);
  finish();

  // Pull-in limits of 1 and 0 leave every bank owing too little to be refreshed for a whole period,
  // so both credits fill and the pulses after them are lost.
  const uint64_t before_low = pace.refpbs;
  for (uint32_t pullin : {1u, 0u}) {
    tb.power_up([&tb, pullin] {
      tb.tlm.regs.phy_ready_any = false;
      tb.apb_write(kRegRefLimits, 8u | (pullin << 8));
    });
    traffic();
    tb.run(pullin ? 3500 : 5500);
    finish();
  }
  const uint64_t refpb_low = pace.refpbs - before_low;
  tb.on_cycle = nullptr;

  if (most > 2) tb.fail(text(uint64_t(most)) + " banks of one PC inside tRFCpb at once, at most 2 allowed");
  if (refpb_off > 2 * uint64_t(kNumPcs)) tb.fail(text(refpb_off) + " REFpb with refresh disabled");
  if (pace.reserve_refpbs == 0) tb.fail("no REFpb to a bank that owed one refresh or fewer");
  if (pace.closing_pres == 0) tb.fail("no PRE closed an idle bank for its REFpb");
  if (refpb_low < 2 * uint64_t(kNumPcs)) tb.fail("only " + text(refpb_low) + " REFpb at the low pull-in limits");
  notes.push_back(text(pace.pulses) + " pace pulses over the stacks, " + text(pace.refpbs) + " REFpb (" +
                  text(pace.reserve_refpbs) + " to banks owing one or fewer, " + text(pace.same_cycle) +
                  " in the cycle of a pulse, " + text(pace.forced_refpbs) + " while a bank was at the postponement limit, " +
                  text(refpb_off) + " with CTRL[0] clear, " + text(refpb_low) + " at pull-in limits 1 and 0); " +
                  text(pace.closing_pres) + " PREs that closed a bank for its REFpb; at most " + text(uint64_t(most)) +
                  " banks of a PC inside tRFCpb at once");
}

const ExtraTestRegistration registrations[] = {
    ExtraTest{"w_ahead_exclusive", test_w_ahead_exclusive, 3, false},
    ExtraTest{"read_tracker_limit", test_read_tracker_limit, 3, false},
    ExtraTest{"error_first_port", test_error_first_port, 3, false, 0},
    ExtraTest{"error_turns", test_error_turns, 3, false, 0},
    ExtraTest{"phy_ready_drop", test_phy_ready_drop, 3, false},
    ExtraTest{"reset_recovery", test_reset_recovery, 3, false},
    ExtraTest{"short_reset_rd_landing", test_short_reset_rd_landing, 3, false},
    ExtraTest{"timing_registers", test_timing_registers, 3, false},
    ExtraTest{"region_overlap_wrap", test_region_overlap_wrap, 3, false},
    ExtraTest{"error_writes_drop", test_error_writes_drop, 3, false},
    ExtraTest{"temperature_split", test_temperature_split, 3, false, 0},
    ExtraTest{"reset_values", test_reset_values, 3, false},
    ExtraTest{"row_hit_refresh_due", test_row_hit_refresh_due, 3, false},
    ExtraTest{"fence_loaded", test_fence_loaded, 3, false},
    ExtraTest{"region_disable_rewrite", test_region_disable_rewrite, 3, false},
    ExtraTest{"refresh_pace", test_refresh_pace, 3, false},
};

}  // namespace
