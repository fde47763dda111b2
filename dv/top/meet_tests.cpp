#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "dut_bits.h"

namespace {

const uint32_t kRegId = 0x000;
const uint32_t kIdValue = 0x48424331;
const uint32_t kRegTiming = 0x100;
const uint32_t kRegTrefi = 0x180;
const uint32_t kRegSchedCtrl = 0x188;
const uint32_t kRegErrStatus = 0x400;
const uint32_t kRegIntEnable = 0x410;
const uint32_t kRegIsoErr = 0x520;
const uint32_t kRegRegionErr = 0x524;

std::string text(uint64_t value) { return std::to_string(value); }

uint32_t extent_addr(int port, int host_granule) { return 0x2000 + 0x100 * uint32_t(port) + 4 * uint32_t(host_granule); }

AxiBurst one_line(uint64_t addr, uint32_t id) {
  AxiBurst b;
  b.addr = addr;
  b.id = id;
  b.len = 0;
  b.size = 6;
  b.burst = AXI_INCR;
  return b;
}

std::vector<TlmWriteBeat> full_beats(const AxiBurst& burst, uint32_t salt) {
  std::vector<TlmWriteBeat> beats(size_t(burst.beats()));
  for (int i = 0; i < burst.beats(); i++) {
    for (int byte = 0; byte < 64; byte++) {
      uint32_t x = salt * 0x9E3779B1u ^ uint32_t(i) * 0x85EBCA77u ^ uint32_t(byte) * 0xC2B2AE3Du;
      beats[size_t(i)].data[byte] = uint8_t((x ^ (x >> 13)) * 0x2C1B3C6Du >> 24);
    }
    beats[size_t(i)].strb = ~uint64_t(0);
  }
  return beats;
}

// APB access outside the register model, for values only the test predicts.
uint32_t raw_read(TopBench& tb, uint32_t addr, bool* slverr = nullptr) {
  uint32_t value = 0;
  bool error = false;
  ApbOp op;
  op.addr = addr;
  op.done = [&value, &error](uint32_t prdata, bool e, uint64_t) {
    value = prdata;
    error = e;
  };
  tb.apb.queue(op);
  tb.apb_sync();
  if (slverr) *slverr = error;
  return value;
}

// One region on device granule 0, reached by port 0 through host granule 0.
Layout small_layout() {
  Layout layout;
  layout.extents.push_back({0, 0, 0, true});
  layout.owners.push_back({0, 0});
  layout.legal_granules[0].push_back(0);
  LayoutRegion region;
  region.index = 0;
  region.size_log2 = kGranLineW;
  for (int s = 0; s < kNumStacks; s++) region.budget[s] = 64;
  for (int i = 0; i < kTableEntries; i++) region.table[i] = {i % kNumStacks, i / kNumStacks};
  layout.regions.push_back(region);
  return layout;
}

// REFRESH COUNTERS AT EDGE N + 3
// CNT_REFPB is read back to back from power-up through several ticks. A REFpb registered at edge n
// is counted at edge n + 3, so a read whose setup phase ends at edge s counts exactly the REFpbs
// registered up to edge s - 4. The bench's history holds, after each step, the REFpbs seen on the
// command outputs up to the edge before, so that count is four entries back.
void test_counter_refresh_edge(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up([&tb] { tb.apb_write(kRegTrefi, 400); });
  const uint64_t end = tb.cycle + 1100 + 3 * 400;
  uint64_t reads = 0, multi_edges[kNumStacks] = {}, multi_reads = 0, wrong = 0, max_edge = 0;
  uint64_t last_read[kNumStacks] = {};
  int stack = 0;
  uint64_t before[kNumStacks] = {};
  while (tb.cycle < end && !tb.stalled) {
    if (tb.apb.idle()) {
      const int s = stack;
      stack = (stack + 1) % kNumStacks;
      ApbOp op;
      op.addr = 0x528 + 8 * uint32_t(s);
      op.done = [&, s](uint32_t value, bool slverr, uint64_t at) {
        const std::vector<uint64_t>& hist = tb.refpb_hist[s];
        if (slverr || hist.size() < 5) {
          tb.fail("CNT_REFPB[" + text(uint64_t(s)) + "] read failed or came too early");
          return;
        }
        const uint64_t expected = hist[hist.size() - 5];
        reads++;
        if (value != expected && wrong++ < 5) {
          tb.fail("CNT_REFPB[" + text(uint64_t(s)) + "] read with setup at edge " + text(at - 1) + " is " +
                  text(value) + ", expected " + text(expected) + " (REFpbs up to edge " + text(at - 5) + ")");
        }
        if (expected >= last_read[s] + 2) multi_reads++;
        last_read[s] = expected;
      };
      tb.apb.queue(op);
    }
    for (int s = 0; s < kNumStacks; s++) before[s] = tb.refpb_total[s];
    tb.step();
    for (int s = 0; s < kNumStacks; s++) {
      const uint64_t now = tb.refpb_total[s] - before[s];
      if (now >= 2) multi_edges[s]++;
      max_edge = std::max(max_edge, now);
    }
  }
  tb.apb_sync();
  for (int s = 0; s < kNumStacks; s++) {
    if (multi_edges[s] == 0) tb.fail("no edge with REFpbs of several PCs of stack " + text(uint64_t(s)));
    if (tb.refpb_total[s] < uint64_t(2 * kPcsPerStack))
      tb.fail("only " + text(tb.refpb_total[s]) + " REFpbs on stack " + text(uint64_t(s)));
  }
  if (wrong) tb.fail(text(wrong) + " of " + text(reads) + " CNT_REFPB reads off the n + 3 count");
  tb.check_counters();
  std::string multi;
  for (int s = 0; s < kNumStacks; s++) multi += (s ? ", " : "") + text(multi_edges[s]);
  notes.push_back(text(reads) + " CNT_REFPB reads checked exactly; edges with several REFpbs per stack " + multi +
                  ", up to " + text(max_edge) + " in one edge; " + text(multi_reads) +
                  " reads whose window took such an edge");
}

// ERROR COUNTERS TWO EDGES AFTER THE LOG
// The log edge is not fixed for a line error, so each case runs several times from the same seed
// with the same traffic, and only the register read back to back and the parity of the first read
// differ. The first read that sees the change, over both parities, gives its edge exactly: a change at
// edge e is first seen by the read whose setup phase ends at edge e + 1.
struct ErrorRun {
  uint64_t handshake = 0;
  uint64_t first_seen = 0;  // setup edge of the first read that saw the change, 0 if none
};

ErrorRun error_run(TopBench& parent, bool region_error, uint32_t reg, int parity) {
  ErrorRun result;
  TopBench tb(parent.name, parent.seed);
  tb.power_up();
  Layout layout = small_layout();
  // host granule 3 of port 0 names device granule 20, which it owns and no region covers
  layout.extents.push_back({0, 3, 20, true});
  layout.owners.push_back({20, 0});
  tb.program(layout);
  tb.run(20);

  AxiHostAgent& host = *tb.hosts[0];
  host.knobs = AxiKnobs();
  const uint32_t before = raw_read(tb, reg);
  const uint32_t mask = reg == kRegErrStatus ? (region_error ? 2u : 1u) : ~0u;
  AxiBurst b = one_line(tb.host_addr(0, region_error ? 3 : 9, 0x40), 1);
  host.queue_read(b);
  uint64_t handshake = 0;
  const uint64_t poll_from = tb.cycle + uint64_t(parity);
  while (!tb.stalled && tb.cycle < 100000) {
    const uint64_t edge = tb.cycle;
    const size_t queued = host.queued_reads();
    if (tb.apb.idle() && tb.cycle >= poll_from) {
      ApbOp op;
      op.addr = reg;
      op.done = [&result, before, mask](uint32_t value, bool, uint64_t at) {
        if (!result.first_seen && (value & mask) != (before & mask)) result.first_seen = at - 1;
      };
      tb.apb.queue(op);
    }
    tb.step();
    if (!handshake && host.queued_reads() < queued) handshake = edge;
    if (handshake && tb.cycle > handshake + 80) break;
  }
  tb.drain();
  tb.final_checks();
  result.handshake = handshake;
  for (const std::string& f : tb.failures) parent.fail("replay: " + f);
  return result;
}

void test_counter_error_edge(TopBench& tb, std::vector<std::string>& notes) {
  for (bool region_error : {false, true}) {
    const char* kind = region_error ? "region" : "isolation";
    const uint32_t counter = region_error ? kRegRegionErr : kRegIsoErr;
    uint64_t seen[2] = {~uint64_t(0), ~uint64_t(0)};
    std::vector<uint64_t> handshakes;
    for (int which = 0; which < 2; which++) {
      for (int parity = 0; parity < 2; parity++) {
        const ErrorRun run = error_run(tb, region_error, which ? counter : kRegErrStatus, parity);
        handshakes.push_back(run.handshake);
        if (run.first_seen) seen[which] = std::min(seen[which], run.first_seen);
      }
    }
    if (std::count(handshakes.begin(), handshakes.end(), handshakes[0]) != 4) {
      tb.fail(std::string(kind) + " error: the replays did not take the burst at one edge");
      continue;
    }
    if (seen[0] == ~uint64_t(0) || seen[1] == ~uint64_t(0)) {
      tb.fail(std::string(kind) + " error: ERR_STATUS or the counter never changed");
      continue;
    }
    const uint64_t log_edge = seen[0] - 1, count_edge = seen[1] - 1;
    if (count_edge != log_edge + 2) {
      tb.fail(std::string(kind) + " error reached the log at edge " + text(log_edge) + " and was counted at edge " +
              text(count_edge) + ", expected " + text(log_edge + 2));
    }
    if (!region_error && log_edge != handshakes[0] + 4) {
      tb.fail("isolation error of an idle channel reached the log at edge " + text(log_edge) +
              ", expected handshake + 4 = " + text(handshakes[0] + 4));
    }
    notes.push_back(std::string(kind) + " error: handshake " + text(handshakes[0]) + ", log " + text(log_edge) +
                    ", counted " + text(count_edge));
  }
}

// APB ACCESS AT A BLOCK RESET
// r is the first edge at which rst_n is sampled high. An access whose setup phase ends at or before
// edge r + 1 completes with PSLVERR and PRDATA 0 and changes nothing, and a later one is served.
struct ManualAccess {
  bool ready = false, slverr = false;
  uint32_t rdata = 0;
  uint64_t end = 0;
};

void drive_setup(TopBench& tb, bool write, uint32_t addr, uint32_t data) {
  tb.apb_manual_pins = ApbPins();
  tb.apb_manual_pins.psel = true;
  tb.apb_manual_pins.pwrite = write;
  tb.apb_manual_pins.paddr = addr;
  tb.apb_manual_pins.pwdata = data;
}

// Steps the access phase until PREADY is seen, at most limit cycles.
ManualAccess finish_access(TopBench& tb, uint64_t limit, const std::function<void(uint64_t)>& each = nullptr) {
  ManualAccess access;
  tb.apb_manual_pins.penable = true;
  for (uint64_t i = 0; i < limit; i++) {
    if (each) each(i);
    tb.step();
    if (tb.apb_seen_ready) {
      access.ready = true;
      access.slverr = tb.apb_seen_slverr;
      access.rdata = tb.apb_seen_rdata;
      access.end = tb.cycle - 1;
      break;
    }
  }
  tb.apb_manual_pins = ApbPins();
  return access;
}

void set_all_phy(TopBench& tb, bool ready) {
  for (bool& r : tb.phy_ready) r = ready;
  tb.tlm.regs.phy_ready_any = ready;
}

// A line written and read back through a host granule. Returns the DECERR responses of the two.
uint64_t host_probe(TopBench& tb, int port, int host_granule, uint64_t line, uint32_t salt) {
  AxiHostAgent& host = *tb.hosts[size_t(port)];
  host.knobs = AxiKnobs();
  const uint64_t before = host.resp_count[AXI_DECERR];
  AxiBurst b = one_line(tb.host_addr(port, host_granule, line), salt % 4);
  host.queue_write(b, full_beats(b, salt));
  tb.drain();
  host.queue_read(b);
  tb.drain();
  return host.resp_count[AXI_DECERR] - before;
}

void test_reset_apb_edges(TopBench& tb, std::vector<std::string>& notes) {
  int checked = 0, probes = 0;

  // setup phase ending from edge r - 2 to r + 3, for a read of ID and writes of INT_ENABLE and
  // EXTENT[0][0], whose entry then decides whether host traffic through it passes
  const char* const kinds[3] = {"ID read", "INT_ENABLE write", "EXTENT write"};
  const uint32_t extent = extent_addr(0, 0), extent_value = 0x80000000u;
  for (int offset = -2; offset <= 3 && !tb.stalled; offset++) {
    for (int kind = 0; kind < 3; kind++) {
      const bool write = kind > 0;
      const uint32_t addr = kind == 0 ? kRegId : kind == 1 ? kRegIntEnable : extent;
      const uint32_t data = kind == 2 ? extent_value : 0xF;
      tb.assert_reset();
      tb.apb_manual = true;
      tb.run(8);
      const uint64_t r = tb.cycle + 3;
      const uint64_t setup_end = uint64_t(int64_t(r) + offset);
      ManualAccess access;
      while (tb.cycle < r + 12) {
        if (tb.cycle == r) tb.release_reset();
        if (tb.cycle == setup_end) drive_setup(tb, write, addr, data);
        if (tb.cycle == setup_end + 1) tb.apb_manual_pins.penable = true;
        tb.step();
        if (tb.cycle - 1 > setup_end && tb.apb_seen_ready) {
          access.ready = true;
          access.slverr = tb.apb_seen_slverr;
          access.rdata = tb.apb_seen_rdata;
          access.end = tb.cycle - 1;
          tb.apb_manual_pins = ApbPins();
          break;
        }
      }
      while (tb.cycle <= r) {
        if (tb.cycle == r) tb.release_reset();
        tb.step();
      }
      tb.apb_manual = false;
      tb.run(4);
      const bool served = offset >= 2;
      const std::string where = std::string(kinds[kind]) + " with its setup phase ending at r " +
                                (offset < 0 ? "- " : "+ ") + text(uint64_t(std::abs(offset)));
      if (!access.ready || access.end != setup_end + 1) {
        tb.fail(where + ": the access did not end at the edge after its setup phase");
        continue;
      }
      if (access.slverr == served) tb.fail(where + ": PSLVERR " + text(access.slverr) + ", expected " + text(!served));
      const uint32_t rdata = write ? 0 : (served ? kIdValue : 0);
      if (!write && access.rdata != rdata) tb.fail(where + ": PRDATA " + text(access.rdata) + ", expected " + text(rdata));
      const uint32_t target = kind == 2 ? extent : kRegIntEnable;
      const uint32_t now = raw_read(tb, target);
      const uint32_t expected = write && served ? data : 0;
      if (now != expected) {
        tb.fail(where + ": " + (kind == 2 ? "EXTENT" : "INT_ENABLE") + " reads " + text(now) + ", expected " + text(expected));
      }
      checked++;
      if (kind != 2) continue;

      // the rest of the layout, with the entry as the write left it
      if (served) {
        bool known = true;
        tb.tlm.regs.write(extent, extent_value, known, access.end);
      }
      Layout layout = small_layout();
      layout.extents.clear();
      tb.program(layout);
      set_all_phy(tb, true);
      const uint64_t decerr = host_probe(tb, 0, 0, 0x40 + uint64_t(offset + 2), uint32_t(500 + offset));
      const uint64_t expected_decerr = served ? 0 : 2;
      if (decerr != expected_decerr) {
        tb.fail(where + ": a write and a read through the entry got " + text(decerr) + " DECERR, expected " +
                text(expected_decerr));
      }
      probes++;
    }
  }

  // reset falling in the access phase of a read and of a write
  for (bool write : {false, true}) {
    tb.power_up();
    tb.apb_manual = true;
    drive_setup(tb, write, write ? kRegIntEnable : kRegId, 0xF);
    tb.step();
    const ManualAccess access = finish_access(tb, 1, [&tb](uint64_t) {
      tb.assert_reset();
      tb.apb_manual_pins.psel = true;
      tb.apb_manual_pins.penable = true;
    });
    tb.apb_manual = false;
    const std::string where = std::string(write ? "INT_ENABLE write" : "ID read") + " with rst_n falling in its access phase";
    if (!access.ready) tb.fail(where + ": PREADY low at the first edge after rst_n fell");
    if (!access.slverr) tb.fail(where + ": no PSLVERR");
    if (access.rdata != 0) tb.fail(where + ": PRDATA " + text(access.rdata) + ", expected 0");
    tb.run(8);
    tb.release_reset();
    tb.run(6);
    const uint32_t enable = raw_read(tb, kRegIntEnable);
    if (enable != 0) tb.fail(where + ": INT_ENABLE reads " + text(enable) + " after the reset");
    checked++;
  }

  // reset while an EXTENT write holds PREADY low: the PCs are still in their recovery, so the lines
  // sent to one PC fill its queue and wait in flight
  tb.keep_hbm_state = true;
  tb.power_up();
  Layout layout = small_layout();
  tb.program(layout);
  AxiHostAgent& host = *tb.hosts[0];
  host.knobs = AxiKnobs();
  std::vector<uint64_t> lines;
  for (uint64_t line = 0; line < 4096 && lines.size() < 48; line++) {
    const uint64_t addr = tb.host_addr(0, 0, line);
    const SpecLocation loc = spec_locate(tb.tlm.regs.cfg, tb.tlm.regs.cfg.device_line(0, addr));
    if (loc.valid && loc.global_pc() == 0) lines.push_back(addr);
  }
  for (size_t i = 0; i < lines.size(); i++) {
    AxiBurst b = one_line(lines[i], uint32_t(i % 4));
    host.queue_write(b, full_beats(b, uint32_t(i)));
  }
  tb.run(300);
  const uint32_t target = extent_addr(kNumPorts - 1, 7);
  tb.apb_manual = true;
  drive_setup(tb, true, target, 0x80000001u);
  tb.step();
  uint64_t low_cycles = 0;
  tb.apb_manual_pins.penable = true;
  for (int i = 0; i < 12; i++) {
    tb.step();
    if (!tb.apb_seen_ready) low_cycles++;
  }
  const ManualAccess access = finish_access(tb, 1, [&tb](uint64_t) {
    tb.assert_reset();
    tb.apb_manual_pins.psel = true;
    tb.apb_manual_pins.penable = true;
  });
  tb.apb_manual = false;
  const std::string where = "EXTENT write holding PREADY low with rst_n falling";
  if (low_cycles < 12) tb.fail(where + ": PREADY was low in only " + text(low_cycles) + " of 12 access cycles before the reset");
  if (!access.ready) tb.fail(where + ": PREADY low at the first edge after rst_n fell");
  if (!access.slverr) tb.fail(where + ": no PSLVERR");
  if (access.rdata != 0) tb.fail(where + ": PRDATA " + text(access.rdata) + ", expected 0");
  tb.run(8);
  tb.release_reset();
  tb.run(6);
  const uint32_t extent_after = raw_read(tb, target);
  if (extent_after != 0) tb.fail(where + ": EXTENT reads " + text(extent_after) + " after the reset");

  // The reset clears every register, so the entry reads 0 whether the write was dropped or taken
  // and then cleared. Traffic through it after the reset, with the granule it named owned by its
  // port and covered by a region, must still be refused, also once the fenced writes of the new
  // layout have completed.
  Layout after = small_layout();
  after.extents = {{kNumPorts - 1, 6, 1, true}};
  after.owners = {{1, kNumPorts - 1}};
  after.regions[0].base = uint64_t(1) << kGranLineW;
  tb.program(after);
  set_all_phy(tb, true);
  uint64_t refused = 0, passed = 0;
  for (int i = 0; i < 4; i++) {
    refused += host_probe(tb, kNumPorts - 1, 7, 0x100 + uint64_t(i), uint32_t(600 + i));
    passed += host_probe(tb, kNumPorts - 1, 6, 0x100 + uint64_t(i), uint32_t(700 + i));
  }
  if (refused != 8) tb.fail(where + ": " + text(refused) + " of 8 accesses through the entry after the reset got DECERR");
  if (passed != 0) tb.fail(where + ": " + text(passed) + " accesses through a valid entry to the same granule got DECERR");
  const uint32_t extent_end = raw_read(tb, target);
  if (extent_end != 0) tb.fail(where + ": EXTENT reads " + text(extent_end) + " after the traffic");
  checked++;
  tb.power_up();
  notes.push_back(text(uint64_t(checked)) + " accesses around a reset, " + text(uint64_t(probes)) +
                  " EXTENT writes at the release followed by host traffic, the EXTENT write held for " + text(low_cycles) +
                  " access cycles before rst_n fell");
}

// ALIASED DEVICE LINES
// Host granules 0 and 5 of port 0 both name device granule 0, which port 0 owns. Port 1's extent
// entry 6 names it too, so every burst of port 1 there is answered DECERR.
void test_alias_lines(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  Layout layout = small_layout();
  layout.extents.push_back({0, 5, 0, true});
  layout.extents.push_back({1, 6, 0, true});
  layout.legal_granules[0].push_back(5);
  tb.program(layout);
  AxiHostAgent& host = *tb.hosts[0];
  AxiHostAgent& other = *tb.hosts[1];
  host.knobs = AxiKnobs();
  const uint64_t bytes_before = tb.tlm.checked_bytes;

  // write through one alias, read through the other
  const int lines = 24;
  for (int i = 0; i < lines; i++) {
    const uint64_t line = 0x300 + 37 * uint64_t(i);
    const int write_granule = i % 2 ? 5 : 0, read_granule = i % 2 ? 0 : 5;
    AxiBurst w = one_line(tb.host_addr(0, write_granule, line), uint32_t(i % 4));
    host.queue_write(w, full_beats(w, 100 + uint32_t(i)));
    tb.drain();
    host.queue_read(one_line(tb.host_addr(0, read_granule, line), uint32_t(i % 4)));
    tb.drain();
  }

  // two writes to one line through both aliases, back to back, then reads through both
  for (int i = 0; i < lines; i++) {
    const uint64_t line = 0x900 + 11 * uint64_t(i);
    AxiBurst first = one_line(tb.host_addr(0, i % 2 ? 0 : 5, line), uint32_t(i % 4));
    AxiBurst second = one_line(tb.host_addr(0, i % 2 ? 5 : 0, line), uint32_t((i + 1) % 4));
    host.queue_write(first, full_beats(first, 200 + uint32_t(i)));
    host.queue_write(second, full_beats(second, 300 + uint32_t(i)));
    tb.drain();
    host.queue_read(one_line(tb.host_addr(0, 0, line), 0));
    host.queue_read(one_line(tb.host_addr(0, 5, line), 1));
    tb.drain();
  }
  const uint64_t directed_bytes = tb.tlm.checked_bytes - bytes_before;

  // the non-owner's entry names the same granule
  const uint64_t decerr_before = other.resp_count[AXI_DECERR];
  for (int i = 0; i < 4; i++) {
    AxiBurst b = one_line(tb.host_addr(1, 6, 0x300 + 37 * uint64_t(i)), 0);
    other.queue_read(b);
    other.queue_write(b, full_beats(b, 400 + uint32_t(i)));
  }
  tb.drain();
  const uint64_t decerr = other.resp_count[AXI_DECERR] - decerr_before;

  // random traffic over both aliases
  TrafficMix mix;
  mix.pages_per_granule = 2;
  tb.start_random_traffic(layout, mix, 1);
  tb.run(3000);
  tb.drain();
  tb.check_counters();

  if (directed_bytes < uint64_t(lines) * 3 * 64) {
    tb.fail("only " + text(directed_bytes) + " bytes of the aliased reads checked against the model");
  }
  if (decerr != 8) tb.fail("the non-owner got " + text(decerr) + " DECERR responses of 8");
  notes.push_back(text(directed_bytes) + " bytes read through the other alias checked; " + text(decerr) +
                  " DECERR to the non-owner");
}

// LOCKED WRITES AGAINST HBM_PHY_READY
int HbmTiming::*const kTimingFields[17] = {&HbmTiming::rcd,   &HbmTiming::rp,    &HbmTiming::ras,   &HbmTiming::rc,
                                           &HbmTiming::rrd_s, &HbmTiming::rrd_l, &HbmTiming::faw,   &HbmTiming::ccd_s,
                                           &HbmTiming::ccd_l, &HbmTiming::wtr_s, &HbmTiming::wtr_l, &HbmTiming::rtw,
                                           &HbmTiming::wr,    &HbmTiming::rtp,   &HbmTiming::rfcpb, &HbmTiming::rfcab,
                                           &HbmTiming::rrefd};

// Takes an accepted locked write that ended at edge end into the register model and, for a TIM
// register, into the HBM models. Those count a command registered at edge e as seen at edge e + 1,
// so a retime at end + 2 gives the new value to spacings that start from edge end + 2.
void accept_locked(TopBench& tb, uint32_t addr, uint32_t value, uint64_t end) {
  bool known = true;
  tb.tlm.regs.phy_ready_any = false;
  tb.tlm.regs.write(addr, value, known, end);
  if (addr < kRegTiming || addr > kRegTiming + 4 * 16) return;
  const HbmTiming before = tb.timing;
  for (auto& pc : tb.pcs) pc->retime(end + 2, before);
  tb.timing.*kTimingFields[(addr - kRegTiming) / 4] = int(tb.tlm.regs.timing[(addr - kRegTiming) / 4]);
}

// NEW TIM VALUES FROM EDGE N + 2
// Requests wait in one PC's queue with every PHY down, a TIM write ends at edge n, and the PHYs
// come back at edge n + 1 or n + 2. The first command then starts a spacing of the written
// register, and the next one ends it. A spacing that starts from edge n + 2 must last the new
// value, and one that starts at n + 1 at least the smaller of the two. Idle row close empties the
// banks between trials, and refresh is off, so nothing else takes the buses.
const int kEdgePc = 3;

enum EdgeKind { EDGE_RCD, EDGE_RRD_S, EDGE_CCD_S };
const int kEdgeRegister[3] = {0, 4, 7};  // TIM index of each kind
const char* const kEdgeName[3] = {"tRCD", "tRRD_S", "tCCD_S"};

struct EdgeCommand {
  uint64_t edge;  // registered at
  bool row;
  int op;  // row op, or 1 for a WR
  int bank;
};

struct EdgeTally {
  int held_at_n2 = 0, started_at_n1 = 0, old_at_n1 = 0;
  std::string trials;
};

std::vector<EdgeCommand> commands_after_step(TopBench& tb) {
  std::vector<EdgeCommand> seen;
  const Vhbc_top& top = *tb.dut;
  const uint64_t edge = tb.cycle - 1;
  if (get_bits(top.hbm_row_valid, kEdgePc, 1)) {
    seen.push_back({edge, true, int(get_bits(top.hbm_row_cmd, kEdgePc * 3, 3)), int(get_bits(top.hbm_row_bank, kEdgePc * 4, 4))});
  }
  if (get_bits(top.hbm_col_valid, kEdgePc, 1)) {
    seen.push_back({edge, false, int(get_bits(top.hbm_col_write, kEdgePc, 1)), int(get_bits(top.hbm_col_bank, kEdgePc * 4, 4))});
  }
  return seen;
}

// Host address of one line per row, for the first rows of each bank of the PC.
std::vector<std::vector<uint64_t>> edge_rows(TopBench& tb) {
  std::vector<std::vector<uint64_t>> rows(16);
  std::vector<std::vector<int>> row_ids(16);
  const TlmConfig& cfg = tb.tlm.regs.cfg;
  for (uint64_t line = 0; line < (uint64_t(1) << 18); line++) {
    const uint64_t addr = tb.host_addr(0, 0, line);
    const SpecLocation loc = spec_locate(cfg, cfg.device_line(0, addr));
    if (!loc.valid || loc.global_pc() != kEdgePc || rows[size_t(loc.bank)].size() >= 4) continue;
    std::vector<int>& ids = row_ids[size_t(loc.bank)];
    if (std::find(ids.begin(), ids.end(), loc.row) != ids.end()) continue;
    ids.push_back(loc.row);
    rows[size_t(loc.bank)].push_back(addr);
  }
  return rows;
}

void edge_trial(TopBench& tb, const std::vector<std::vector<uint64_t>>& rows, EdgeKind kind, uint32_t value,
                int phy_edge, int round, EdgeTally& tally) {
  const uint32_t addr = kRegTiming + 4 * uint32_t(kEdgeRegister[kind]);
  int HbmTiming::*const field = kTimingFields[kEdgeRegister[kind]];
  const int old_value = tb.timing.*field, new_value = int(value);
  const std::string where = std::string(kEdgeName[kind]) + " " + text(uint64_t(old_value)) + " to " + text(value) +
                            " with the PHYs back at n + " + text(uint64_t(phy_edge));
  HbmPcModel& model = *tb.pcs[size_t(kEdgePc)];
  AxiHostAgent& host = *tb.hosts[0];

  // bank 0 of group 0 and bank 4 of group 1, on rows that change every round
  const int banks[2] = {0, 4};
  uint64_t lines[2];
  for (int i = 0; i < 2; i++) {
    const std::vector<uint64_t>& list = rows[size_t(banks[i])];
    if (list.empty()) {
      tb.fail(where + ": no line of the host granule maps to bank " + text(uint64_t(banks[i])));
      return;
    }
    lines[i] = list[size_t(round) % list.size()];
  }
  const int requests = kind == EDGE_RCD ? 1 : 2;

  set_all_phy(tb, true);
  if (!tb.run_until(
          [&model] {
            for (int b = 0; b < 16; b++) {
              if (model.bank_open(b)) return false;
            }
            return true;
          },
          2000, "idle row close of every bank of the PC")) {
    return;
  }

  // requests queued with every PHY down, the row hits with their rows opened first
  std::vector<EdgeCommand> seen;
  uint64_t drop = 0;
  if (kind == EDGE_CCD_S) {
    for (int i = 0; i < 2; i++) host.queue_read(one_line(lines[i], uint32_t(i)));
    while (!tb.stalled && tb.cycle < 100000 && !(model.bank_open(banks[0]) && model.bank_open(banks[1]))) {
      tb.step();
      for (const EdgeCommand& c : commands_after_step(tb)) {
        if (!c.row) tb.fail(where + ": a read issued its RD before the PHYs went down");
      }
    }
    set_all_phy(tb, false);
    drop = tb.cycle;
  } else {
    set_all_phy(tb, false);
    drop = tb.cycle;
    for (int i = 0; i < requests; i++) host.queue_read(one_line(lines[i], uint32_t(i)));
  }
  for (int i = 0; i < 100 && !tb.stalled; i++) {
    tb.step();
    for (const EdgeCommand& c : commands_after_step(tb)) seen.push_back(c);
  }

  // the write, ending at edge n, and the PHYs back at n + 1 or n + 2
  tb.apb_sync();
  bool slverr = true;
  uint64_t end = 0;
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = value;
  op.done = [&slverr, &end](uint32_t, bool error, uint64_t at) {
    slverr = error;
    end = at;
  };
  tb.apb.queue(op);
  const uint64_t n = tb.cycle + 1;
  for (int k = 0; k < 2; k++) {
    tb.step();
    for (const EdgeCommand& c : commands_after_step(tb)) seen.push_back(c);
  }
  if (end != n || slverr) {
    tb.fail(where + ": the write ended at edge " + text(end) + " with PSLVERR " + text(slverr) + ", expected edge " +
            text(n) + " with none");
    set_all_phy(tb, true);
    tb.drain();
    return;
  }
  accept_locked(tb, addr, value, end);
  const uint64_t violations = model.violations();
  const uint64_t ready_from = n + uint64_t(phy_edge);
  for (uint64_t edge = n + 1; !tb.stalled && edge < n + 400; edge++) {
    if (edge == ready_from) set_all_phy(tb, true);
    tb.step();
    for (const EdgeCommand& c : commands_after_step(tb)) seen.push_back(c);
  }
  tb.drain();

  // nothing while the PHYs were down, then the pair that starts and ends the spacing
  for (const EdgeCommand& c : seen) {
    if (c.edge >= drop && c.edge < ready_from) {
      tb.fail(where + ": a command registered at edge " + text(c.edge) + " with every PHY down");
      return;
    }
  }
  const EdgeCommand* first = nullptr;
  const EdgeCommand* next = nullptr;
  for (const EdgeCommand& c : seen) {
    const bool act = c.row && c.op == HBM_ROW_ACT;
    if (!first) {
      if ((kind == EDGE_CCD_S) ? !c.row : act) first = &c;
      continue;
    }
    const bool match = kind == EDGE_RCD ? (!c.row && c.bank == first->bank)
                       : kind == EDGE_RRD_S ? (act && c.bank != first->bank)
                                            : (!c.row && c.bank != first->bank);
    if (match) {
      next = &c;
      break;
    }
  }
  if (!first || !next) {
    tb.fail(where + ": the commands that start and end the spacing were not seen");
    return;
  }
  const uint64_t start = first->edge - n, gap = next->edge - first->edge;
  const int bound = start >= 2 ? new_value : std::min(old_value, new_value);
  if (gap < uint64_t(bound)) {
    tb.fail(where + ": a spacing that started at edge n + " + text(start) + " lasted " + text(gap) +
            " cycles, expected at least " + text(uint64_t(bound)));
  }
  if (model.violations() != violations) {
    tb.fail(where + ": the HBM model reports " + text(model.violations() - violations) + " violations");
  }

  // A raise whose spacing started at n + 2 shows the edge only if the new value held the command
  // back, so that the old value would have let it through.
  if (start == 2 && new_value > old_value && int(gap) - new_value < new_value - old_value) tally.held_at_n2++;
  if (start == 1) {
    tally.started_at_n1++;
    if (new_value > old_value && int(gap) < new_value) tally.old_at_n1++;
  }
  tally.trials += (tally.trials.empty() ? "" : ", ") + text(uint64_t(old_value)) + ">" + text(value) + " n+" +
                  text(start) + " +" + text(gap);
}

void test_locked_phy_edge(TopBench& tb, std::vector<std::string>& notes) {
  // hbm_phy_ready rising at the access end of a locked write, which refuses it, or one edge later,
  // which lets it through
  tb.assert_reset();
  tb.run(8);
  tb.release_reset();
  tb.run(8);
  const uint32_t regs[3] = {kRegTiming + 4 * 6, kRegTiming + 4 * 11, kRegSchedCtrl};  // TIM_FAW, TIM_RTW, SCHED_CTRL
  int refused = 0, taken = 0;
  uint32_t bump = 1;
  for (int s = 0; s < kNumStacks && !tb.stalled; s++) {
    for (uint32_t addr : regs) {
      for (int late = 0; late < 2; late++) {
        set_all_phy(tb, false);
        tb.run(4);
        const uint32_t old_value = raw_read(tb, addr);
        const uint32_t value = addr == kRegSchedCtrl ? (old_value & ~0x1Fu) | ((old_value + bump) & 0x1F)
                                                     : (old_value + bump) & 0x3F;
        bump++;
        bool slverr = false;
        uint64_t end = 0;
        ApbOp op;
        op.write = true;
        op.addr = addr;
        op.data = value;
        op.done = [&slverr, &end](uint32_t, bool error, uint64_t at) {
          slverr = error;
          end = at;
        };
        tb.apb.queue(op);
        const uint64_t access_end = tb.cycle + 1;
        tb.step();
        if (!late) tb.phy_ready[s] = true;
        tb.step();
        if (late) tb.phy_ready[s] = true;
        tb.step();
        const std::string where = "stack " + text(uint64_t(s)) + " ready " + (late ? "one edge after" : "at") +
                                  " the access end of a write to " + text(addr);
        if (end != access_end) {
          tb.fail(where + ": the access ended at edge " + text(end) + ", expected " + text(access_end));
          continue;
        }
        if (slverr != !late) tb.fail(where + ": PSLVERR " + text(slverr) + ", expected " + text(!late));
        const uint32_t now = raw_read(tb, addr);
        const uint32_t expected = late ? value : old_value;
        if (now != expected) tb.fail(where + ": reads " + text(now) + ", expected " + text(expected));
        if (late) {
          accept_locked(tb, addr, value, end);
          taken++;
        } else {
          refused++;
        }
        tb.tlm.regs.phy_ready_any = true;
      }
    }
  }
  set_all_phy(tb, false);
  tb.run(4);
  notes.push_back(text(uint64_t(refused)) + " writes refused with the PHY ready at their access end, " +
                  text(uint64_t(taken)) + " taken with it ready one edge later");

  // spacings of new TIM values
  tb.power_up([&tb] {
    tb.tlm.regs.phy_ready_any = false;
    tb.apb_write(kRegSchedCtrl, tb.tlm.regs.sched_ctrl | 0x80000000u);
    tb.apb_write(0x010, 0);
  });
  tb.program(small_layout());
  for (int s = 0; s < kNumStacks; s++) {
    if (!tb.run_until([&tb, s] { return tb.recovery_edge(s) >= 0; }, 4000, "the reset recovery")) return;
  }
  tb.run(64);
  const std::vector<std::vector<uint64_t>> rows = edge_rows(tb);
  const EdgeKind kinds[3] = {EDGE_RCD, EDGE_RRD_S, EDGE_CCD_S};
  const uint32_t raised[3] = {14, 10, 10};
  int started_at_n1 = 0;
  for (int k = 0; k < 3 && !tb.stalled; k++) {
    EdgeTally tally;
    const std::string name = kEdgeName[kinds[k]];
    const uint32_t reset_value = uint32_t(tb.timing.*kTimingFields[kEdgeRegister[kinds[k]]]);
    int round = 0;
    for (int phy_edge = 1; phy_edge <= 2; phy_edge++) {
      edge_trial(tb, rows, kinds[k], raised[k], phy_edge, round++, tally);
      edge_trial(tb, rows, kinds[k], reset_value, phy_edge, round++, tally);
    }
    if (!tally.held_at_n2) tb.fail(name + ": no raise started a spacing at edge n + 2 that the new value held");
    started_at_n1 += tally.started_at_n1;
    notes.push_back(name + " (old>new, start, gap): " + tally.trials + "; " + text(uint64_t(tally.old_at_n1)) +
                    " raises at n + 1 kept the old value");
  }
  if (!started_at_n1) tb.fail("no spacing started at edge n + 1");
}

const ExtraTestRegistration registrations[] = {
    ExtraTest{"counter_refresh_edge", test_counter_refresh_edge, 3, false, 0},
    ExtraTest{"counter_error_edge", test_counter_error_edge, 3, true, 0},
    ExtraTest{"reset_apb_edges", test_reset_apb_edges, 3, false, 6},
    ExtraTest{"alias_lines", test_alias_lines, 3, false},
    ExtraTest{"locked_phy_edge", test_locked_phy_edge, 3, false, 0},
};

}  // namespace
