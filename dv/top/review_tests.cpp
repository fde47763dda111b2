#include <algorithm>
#include <cstdio>
#include <cstring>
#include <map>
#include <string>
#include <vector>

#include "bench.h"

namespace {

const uint32_t kRegCtrl = 0x010;
const uint32_t kRegTrefi = 0x180;
const uint32_t kRegRefLimits = 0x184;

uint32_t extent_addr(int port, int host_granule) { return 0x2000 + 0x100 * uint32_t(port) + 4 * uint32_t(host_granule); }
uint32_t owner_addr(int device_granule) { return 0x3000 + 4 * uint32_t(device_granule); }

AxiBurst incr_burst(uint64_t addr, int lines, uint32_t id) {
  AxiBurst b;
  b.addr = addr;
  b.id = id;
  b.len = lines - 1;
  b.size = 6;
  b.burst = AXI_INCR;
  return b;
}

void pattern_line(uint32_t salt, uint64_t line, uint8_t out[64]) {
  for (int i = 0; i < 64; i++) {
    uint32_t x = salt * 0x9E3779B1u ^ uint32_t(line) * 0x85EBCA77u ^ uint32_t(i) * 0xC2B2AE3Du;
    x ^= x >> 15;
    x *= 0x2C1B3C6Du;
    x ^= x >> 12;
    out[i] = uint8_t(x);
  }
}

std::vector<TlmWriteBeat> pattern_beats(const AxiBurst& burst, uint32_t salt) {
  std::vector<TlmWriteBeat> beats(size_t(burst.beats()));
  for (int i = 0; i < burst.beats(); i++) {
    pattern_line(salt, axi_beat_addr(burst, i) >> 6, beats[size_t(i)].data);
    beats[size_t(i)].strb = ~uint64_t(0);
  }
  return beats;
}

// Messages of every PC model that contain the text. Each model keeps its first 200.
uint64_t message_count(TopBench& tb, const std::string& text) {
  uint64_t count = 0;
  for (auto& pc : tb.pcs) {
    for (const std::string& m : pc->messages()) count += m.find(text) != std::string::npos;
  }
  return count;
}

std::string rule_summary(TopBench& tb, const std::vector<std::string>& rules) {
  std::string text;
  for (const std::string& rule : rules) {
    uint64_t count = 0;
    for (auto& pc : tb.pcs) count += pc->rule_count(rule);
    if (!text.empty()) text += ", ";
    text += rule + " " + std::to_string(count);
  }
  return text;
}

// ISOLATION AGAINST AN OWNER CHANGE
// Device granule 7 starts with port 0 through its host granule 2. Port 0 has a 64-line write with
// its W beats held and a 64-line read in flight when software hands the granule to port 1 (port 0's
// extent cleared, the owner set to 1, port 1's extent set). Port 1 then writes the read page line
// by line from the top, so its last lines land ahead of port 0's slower read lines, and then the
// write page as one burst. Port 0's W beats are released after port 1's B.
const int kSharedGranule = 7;
const int kHostGranule = 2;

Layout handover_layout(TopBench& tb) {
  Layout layout = tb.basic_layout(false);
  auto& extents = layout.extents;
  extents.erase(std::remove_if(extents.begin(), extents.end(),
                               [](const LayoutExtent& e) { return e.device_granule == kSharedGranule; }),
                extents.end());
  auto& owners = layout.owners;
  owners.erase(std::remove_if(owners.begin(), owners.end(),
                              [](const std::pair<int, int>& o) { return o.first == kSharedGranule; }),
               owners.end());
  layout.owners.push_back({kSharedGranule, 0});
  layout.extents.push_back({0, kHostGranule, kSharedGranule, true});
  layout.extents.push_back({1, kHostGranule, kSharedGranule, false});

  bool covered = false;
  for (const LayoutRegion& r : layout.regions) covered = covered || r.base == (uint64_t(kSharedGranule) << kGranLineW);
  if (!covered) {
    LayoutRegion region;
    region.index = int(layout.regions.size());
    region.size_log2 = kGranLineW;
    region.base = uint64_t(kSharedGranule) << kGranLineW;
    for (int s = 0; s < kNumStacks; s++) {
      region.stack_base[s] = uint64_t(region.index) << kGranLineW;
      region.budget[s] = std::min(64, 64 / kNumStacks + 8);
      region.home[s] = 64 / kNumStacks;
    }
    for (int i = 0; i < kTableEntries; i++) region.table[i] = {i % kNumStacks, i / kNumStacks};
    layout.regions.push_back(region);
  }
  return layout;
}

struct SeenLine {
  int resp = -1;
  uint8_t data[64];
};

void test_isolation_revoke(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  tb.program(handover_layout(tb));
  tb.lenient_isolation = true;

  // captured read beats per port and host line
  std::map<uint64_t, SeenLine> seen[2];
  for (int p = 0; p < 2; p++) {
    tb.hosts[size_t(p)]->on_read_beat = [&seen, p](const TlmBurst& burst, int beat, int resp, const uint8_t* data,
                                                   uint64_t) {
      SeenLine& line = seen[p][axi_beat_addr(burst.ax, beat) >> 6];
      line.resp = resp;
      std::memcpy(line.data, data, 64);
    };
  }
  int port0_bresp = -1;
  tb.hosts[0]->on_write_resp = [&port0_bresp](const TlmBurst&, int resp, uint64_t) { port0_bresp = resp; };

  const std::vector<int> offsets = {0, 1, 2, 3, 4, 5, 6, 8, 10, 12, 16, 20, 24, 32, 40, 48, 56, 64, 80};
  int foreign_reads = 0, overwritten = 0, revoked_okay = 0, revoked_decerr = 0, runs = 0;
  AxiHostAgent& port0 = *tb.hosts[0];
  AxiHostAgent& port1 = *tb.hosts[1];
  for (size_t iteration = 0; iteration < 2 * offsets.size() && !tb.stalled; iteration++) {
    const int offset = offsets[iteration % offsets.size()];
    const bool partial = iteration >= offsets.size();  // half the W beats go before the handover
    const uint64_t granule_base = uint64_t(kHostGranule) << 28;
    const uint64_t write_page = granule_base | (uint64_t(2 * iteration + 10) << 12);
    const uint64_t read_page = granule_base | (uint64_t(2 * iteration + 11) << 12);
    const uint32_t salt0 = 1000 + uint32_t(iteration), salt1 = 5000 + uint32_t(iteration);

    // granule back to port 0, read page filled by port 0
    tb.apb_write(extent_addr(1, kHostGranule), uint32_t(kSharedGranule));
    tb.apb_write(owner_addr(kSharedGranule), 0x80000000u);
    tb.apb_write(extent_addr(0, kHostGranule), 0x80000000u | uint32_t(kSharedGranule));
    tb.apb_sync();
    AxiBurst fill = incr_burst(read_page, 64, 1);
    port0.queue_write(fill, pattern_beats(fill, salt0 + 100));
    tb.drain();
    seen[0].clear();
    seen[1].clear();
    port0_bresp = -1;

    // port 0 bursts in flight
    AxiBurst write0 = incr_burst(write_page, 64, 2);
    AxiBurst read0 = incr_burst(read_page, 64, 3);
    port0.hold_w = true;
    port0.queue_write(write0, pattern_beats(write0, salt0));
    port0.queue_read(read0);
    const uint64_t beats_before = port0.w_beats;
    if (partial) port0.hold_w = false;
    if (!tb.run_until([&port0] { return port0.queued_reads() == 0 && port0.queued_writes() == 0; }, 2000,
                      "port 0 address handshakes")) {
      return;
    }
    for (int k = 0; k < offset; k++) {
      if (partial && port0.w_beats - beats_before >= 32) port0.hold_w = true;
      tb.step();
    }
    if (partial) {
      tb.run_until([&] { return port0.w_beats - beats_before >= 32; }, 2000, "half of port 0's W beats");
      port0.hold_w = true;
    }

    // handover to port 1
    tb.apb_write(extent_addr(0, kHostGranule), uint32_t(kSharedGranule));
    tb.apb_write(owner_addr(kSharedGranule), 0x80000000u | 1u);
    tb.apb_write(extent_addr(1, kHostGranule), 0x80000000u | uint32_t(kSharedGranule));
    tb.apb_sync();
    for (int line = 63; line >= 0; line--) {
      AxiBurst single = incr_burst(read_page + 64 * uint64_t(line), 1, 5);
      port1.queue_write(single, pattern_beats(single, salt1 + 100));
    }
    AxiBurst write1 = incr_burst(write_page, 64, 4);
    port1.queue_write(write1, pattern_beats(write1, salt1));
    if (!tb.run_until([&port1] { return port1.idle(); }, 20000, "port 1's writes")) return;

    // port 0 finishes, then port 1 reads both pages back
    port0.hold_w = false;
    if (!tb.drain()) return;
    port1.queue_read(incr_burst(write_page, 64, 6));
    port1.queue_read(incr_burst(read_page, 64, 7));
    if (!tb.drain()) return;
    runs++;

    int lost = 0, foreign = 0;
    for (int line = 0; line < 64; line++) {
      const uint64_t write_line = (write_page >> 6) + uint64_t(line);
      const uint64_t read_line = (read_page >> 6) + uint64_t(line);
      uint8_t own_write[64], own_read[64];
      pattern_line(salt1, write_line, own_write);
      pattern_line(salt1 + 100, read_line, own_read);
      const SeenLine& back_write = seen[1][write_line];
      const SeenLine& back_read = seen[1][read_line];
      if (back_write.resp != AXI_OKAY || std::memcmp(back_write.data, own_write, 64) != 0) lost++;
      if (back_read.resp != AXI_OKAY || std::memcmp(back_read.data, own_read, 64) != 0) lost++;
      const SeenLine& port0_read = seen[0][read_line];
      if (port0_read.resp == AXI_OKAY && std::memcmp(port0_read.data, own_read, 64) == 0) foreign++;
    }
    if (port0_bresp == AXI_OKAY) revoked_okay++;
    if (port0_bresp == AXI_DECERR) revoked_decerr++;
    if (lost) {
      overwritten++;
      tb.fail("handover " + std::to_string(offset) + " cycles after port 0's address handshakes" +
              (partial ? " (half the W beats sent before)" : "") + ": port 1 reads back " + std::to_string(lost) +
              " of its 128 lines with data other than its own, port 0's write got BRESP " +
              std::to_string(port0_bresp));
    }
    if (foreign) {
      foreign_reads++;
      tb.fail("handover " + std::to_string(offset) + " cycles after port 0's address handshakes: port 0's read returns " +
              std::to_string(foreign) + " lines that port 1 wrote after the handover");
    }
  }
  notes.push_back(std::to_string(runs) + " handovers, " + std::to_string(overwritten) + " with port 1's lines overwritten, " +
                  std::to_string(foreign_reads) + " with port 0 reading port 1's data, port 0's revoked write answered OKAY " +
                  std::to_string(revoked_okay) + " and DECERR " + std::to_string(revoked_decerr) + " times");
}

// OWNER ENTRY CLEARED UNDER WAITING LINES
// Port 1 has a read waiting for read tracker entries behind two 64-line reads with RREADY low, and
// later a write with its W beats held, when the owner entry of the burst's device granule is
// cleared with its port field kept. The write passed decode well before the owner write, so only
// the valid bit tells the check at the ingress exit that its lines are revoked.
const uint32_t kRegErrStatus = 0x400;
const uint32_t kRegErrInfo = 0x404;
const uint32_t kRegErrAddrLo = 0x408;
const uint32_t kRegErrAddrHi = 0x40C;
const uint32_t kRegIsoErr = 0x520;

uint32_t rd_lines_addr(int port) { return 0x500 + 8 * uint32_t(port); }
uint32_t wr_lines_addr(int port) { return 0x504 + 8 * uint32_t(port); }

void test_isolation_owner_invalid(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  tb.program(tb.basic_layout(false));
  const int port = 1;
  const int read_granule = 1, write_granule = 0;  // host granules of port 1
  const int read_device = 2 * port + read_granule, write_device = 2 * port + write_granule;
  AxiHostAgent& host = *tb.hosts[size_t(port)];

  std::map<uint64_t, SeenLine> seen[kNumPorts];
  for (int p = 0; p < kNumPorts; p++) {
    tb.hosts[size_t(p)]->on_read_beat = [&seen, p](const TlmBurst& burst, int beat, int resp, const uint8_t* data,
                                                   uint64_t) {
      SeenLine& line = seen[p][axi_beat_addr(burst.ax, beat) >> 6];
      line.resp = resp;
      std::memcpy(line.data, data, 64);
    };
  }
  int bresp = -1;
  host.on_write_resp = [&bresp](const TlmBurst&, int resp, uint64_t) { bresp = resp; };

  // Each line of the burst must come back with the fill pattern, or with DECERR and zero data.
  auto expect_lines = [&tb, &seen](int p, const AxiBurst& burst, int resp, uint32_t salt, const std::string& what) {
    int wrong = 0;
    for (int i = 0; i < burst.beats(); i++) {
      const uint64_t line = axi_beat_addr(burst, i) >> 6;
      uint8_t expected[64] = {};
      if (resp == AXI_OKAY) pattern_line(salt, line, expected);
      auto it = seen[p].find(line);
      if (it == seen[p].end() || it->second.resp != resp || std::memcmp(it->second.data, expected, 64) != 0) wrong++;
    }
    if (wrong) {
      tb.fail(what + ": " + std::to_string(wrong) + " of " + std::to_string(burst.beats()) + " lines not answered " +
              (resp == AXI_OKAY ? "OKAY with the old data" : "DECERR with zero data"));
    }
  };
  auto clear_errors = [&tb] {
    tb.apb_write(kRegErrStatus, 0x107);
    tb.apb_sync();
    tb.tlm.clear_errors();
  };

  // READ WAITING FOR TRACKER ENTRIES
  const uint32_t read_salt = 31;
  AxiBurst target = incr_burst(tb.host_addr(port, read_granule, 0x200), 16, 2);
  host.queue_write(target, pattern_beats(target, read_salt));
  if (!tb.drain()) return;
  clear_errors();
  const uint32_t iso_before_read = tb.apb_read_now(kRegIsoErr);
  const uint32_t rd_before = tb.apb_read_now(rd_lines_addr(port));

  // The two fillers take all 128 entries and at most four are freed into the R output queue, so
  // the 16-segment target waits at the head of the AR queue after its handshake.
  host.knobs.rready = 0.0;
  AxiBurst filler0 = incr_burst(tb.host_addr(port, write_granule, 0), 64, 1);
  AxiBurst filler1 = incr_burst(tb.host_addr(port, write_granule, 64), 64, 1);
  host.queue_read(filler0);
  host.queue_read(filler1);
  host.queue_read(target);
  if (!tb.run_until([&host] { return host.queued_reads() == 0; }, 2000, "the target read's address handshake")) return;
  tb.run(300);
  if (host.r_beats != 0) tb.fail("R beats taken with RREADY held low");
  seen[port].clear();
  tb.apb_write(owner_addr(read_device), uint32_t(port));
  tb.apb_sync();

  // The interface leaves open whether a burst waiting at the head of the AR queue had its decode
  // check before the write, so CNT_ISO_ERR may count it once or per line, and ERR_STATUS[8] is
  // left to the model's range.
  if (!tb.tlm.revoke_waiting(port, false, target.addr, true, tb.cycle)) {
    tb.fail("the model holds no single waiting read at the target address");
    return;
  }
  host.knobs.rready = 1.0;
  if (!tb.drain()) return;
  expect_lines(port, target, AXI_DECERR, 0, "read revoked while waiting for tracker entries");
  tb.run(100);
  const uint32_t iso_after_read = tb.apb_read_now(kRegIsoErr) - iso_before_read;
  if (iso_after_read != 1 && iso_after_read != uint32_t(target.beats())) {
    tb.fail("CNT_ISO_ERR rose by " + std::to_string(iso_after_read) + " for the revoked read, expected 1 or " +
            std::to_string(target.beats()));
  }
  const uint32_t rd_delta = tb.apb_read_now(rd_lines_addr(port)) - rd_before;
  if (rd_delta != uint32_t(filler0.beats() + filler1.beats())) {
    tb.fail("CNT_RD_LINES[1] rose by " + std::to_string(rd_delta) + ", expected the fillers' " +
            std::to_string(filler0.beats() + filler1.beats()) + " lines only");
  }
  const uint32_t read_status = tb.apb_read_now(kRegErrStatus);
  if ((read_status & 0x7) != 0x1) tb.fail("ERR_STATUS " + std::to_string(read_status) + " after the revoked read");
  const uint32_t read_info = tb.apb_read_now(kRegErrInfo);
  if ((read_info & 0x313) != 0x100 + uint32_t(port)) {
    tb.fail("ERR_INFO " + std::to_string(read_info) + ", expected a port 1 read isolation error");
  }
  if (tb.apb_read_now(kRegErrAddrLo) != uint32_t(target.addr)) tb.fail("ERR_ADDR_LO is not the revoked read's AxADDR");
  tb.check_counters();

  tb.apb_write(owner_addr(read_device), 0x80000000u | uint32_t(port));
  tb.apb_sync();
  seen[port].clear();
  host.queue_read(target);
  if (!tb.drain()) return;
  expect_lines(port, target, AXI_OKAY, read_salt, "read after the owner entry is valid again");

  // WRITE WITH ITS W BEATS HELD
  const uint32_t old_salt = 41, new_salt = 42;
  AxiBurst write = incr_burst(tb.host_addr(port, write_granule, 0x100), 8, 3);
  host.queue_write(write, pattern_beats(write, old_salt));
  if (!tb.drain()) return;
  clear_errors();
  const uint32_t iso_before_write = tb.apb_read_now(kRegIsoErr);
  const uint32_t wr_before = tb.apb_read_now(wr_lines_addr(port));

  host.hold_w = true;
  const uint64_t w_before = host.w_beats;
  host.queue_write(write, pattern_beats(write, new_salt));
  if (!tb.run_until([&host] { return host.queued_writes() == 0; }, 2000, "the held write's address handshake")) return;
  tb.run(32);
  if (host.w_beats != w_before) tb.fail("W beats taken while held");
  tb.apb_wait_max = 0;
  tb.apb_write(owner_addr(write_device), uint32_t(port));
  tb.apb_sync();
  if (tb.apb_wait_max != 0) {
    tb.fail("owner write with no line in flight waited " + std::to_string(tb.apb_wait_max) + " cycles for PREADY");
  }
  if (tb.apb_read_now(kRegErrStatus) != 0) tb.fail("ERR_STATUS set before the held W beats were sent");
  if (!tb.tlm.revoke_waiting(port, true, write.addr, false, tb.cycle)) {
    tb.fail("the model holds no single waiting write at the held burst's address");
    return;
  }
  bresp = -1;
  host.hold_w = false;
  if (!tb.drain()) return;
  if (bresp != AXI_DECERR) tb.fail("the revoked write got BRESP " + std::to_string(bresp) + ", expected DECERR");
  tb.run(100);
  const uint32_t iso_after_write = tb.apb_read_now(kRegIsoErr) - iso_before_write;
  if (iso_after_write != uint32_t(write.beats())) {
    tb.fail("CNT_ISO_ERR rose by " + std::to_string(iso_after_write) + " for the revoked write, expected one per line (" +
            std::to_string(write.beats()) + ")");
  }
  if (tb.apb_read_now(wr_lines_addr(port)) != wr_before) tb.fail("CNT_WR_LINES[1] counts revoked lines");
  const uint32_t write_status = tb.apb_read_now(kRegErrStatus);
  if ((write_status & 0x107) != 0x101) {
    tb.fail("ERR_STATUS " + std::to_string(write_status) + " after " + std::to_string(write.beats()) + " revoked lines");
  }
  const uint32_t write_info = tb.apb_read_now(kRegErrInfo);
  if ((write_info & 0x313) != 0x110 + uint32_t(port)) {
    tb.fail("ERR_INFO " + std::to_string(write_info) + ", expected a port 1 write isolation error");
  }
  if (tb.apb_read_now(kRegErrAddrLo) != uint32_t(write.addr)) tb.fail("ERR_ADDR_LO is not the revoked write's AxADDR");
  if ((tb.apb_read_now(kRegErrAddrHi) & 0x3) != uint32_t(write.addr >> 32)) tb.fail("ERR_ADDR_HI is not the revoked write's");
  tb.check_counters();

  // old data, through the same port and through a new owner
  seen[port].clear();
  host.queue_read(write);
  if (!tb.drain()) return;
  expect_lines(port, write, AXI_DECERR, 0, "read while the owner entry is clear");
  tb.apb_write(owner_addr(write_device), 0x80000000u | uint32_t(port));
  tb.apb_sync();
  seen[port].clear();
  host.queue_read(write);
  if (!tb.drain()) return;
  expect_lines(port, write, AXI_OKAY, old_salt, "read after the owner entry is valid again");

  const int new_owner = 0, new_granule = 2;
  tb.apb_write(owner_addr(write_device), 0x80000000u | uint32_t(new_owner));
  tb.apb_write(extent_addr(new_owner, new_granule), 0x80000000u | uint32_t(write_device));
  tb.apb_sync();
  AxiBurst moved = write;
  moved.addr = tb.host_addr(new_owner, new_granule, 0x100);
  tb.hosts[new_owner]->queue_read(moved);
  if (!tb.drain()) return;
  int wrong = 0;
  for (int i = 0; i < write.beats(); i++) {
    uint8_t expected[64];
    pattern_line(old_salt, (write.addr >> 6) + uint64_t(i), expected);
    const SeenLine& line = seen[new_owner][(moved.addr >> 6) + uint64_t(i)];
    if (line.resp != AXI_OKAY || std::memcmp(line.data, expected, 64) != 0) wrong++;
  }
  if (wrong) tb.fail("the new owner reads " + std::to_string(wrong) + " lines other than the old data");
  tb.check_counters();
  notes.push_back("read revoked with CNT_ISO_ERR +" + std::to_string(iso_after_read) + ", write revoked with +" +
                  std::to_string(iso_after_write));
}

// REFRESH SPREAD AT THE HOT RATE
struct SpreadRun {
  LatencyStats latency;
  int max_refreshing = 0;
  double mean_max_refreshing = 0;
  double share_half_refreshing = 0;  // PC-cycles with 8 or more banks inside tRFCpb
  uint64_t longest_refresh_wait = 0;
  LatencyStats refresh_wait;
  uint64_t refreshed_while_waiting = 0;  // reads whose bank got a REFpb 20 or more cycles after their AR
  uint64_t reads = 0;
  double r_rate = 0;
  int run_max_refreshing = 0;  // from power-up to the end of the drain
  int refreshing_bound = 0;
};

// Banks of a PC that may be inside tRFCpb at once. Two refresh timers allow two, and the pace
// credits allow 2 + ceil(tRFCpb / P), with the hot pace P giving the larger count.
int refreshing_bound(const TopBench& tb) {
  const int pace = std::max(tb.trefi / 32, 1);
  const int credit_bound = 2 + (tb.timing.rfcpb + pace - 1) / pace;
  return std::min(2, credit_bound);
}

SpreadRun spread_run(const std::string& name, uint64_t seed, bool refresh_on, double load,
                     std::vector<std::string>& problems) {
  SpreadRun out;
  TopBench tb(name, seed);
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  for (int s = 0; s < kNumStacks; s++) tb.temp[s].set(230);
  if (!refresh_on) tb.apb_write(kRegCtrl, 0);
  tb.apb_sync();
  tb.run(10);

  const uint64_t warmup = 2500, window = 12000;
  const uint64_t start = tb.cycle + warmup;
  for (auto& host : tb.hosts) {
    host->window_start = start;
    host->window_end = start + window;
  }

  for (auto& host : tb.hosts) {
    host->on_read_beat = [&tb, &out, start, window](const TlmBurst& burst, int, int, const uint8_t*, uint64_t cycle) {
      if (!burst.done || burst.line.empty()) return;
      if (burst.handshake_cycle < start || burst.handshake_cycle >= start + window) return;
      const SpecLocation loc = spec_locate(tb.tlm.regs.cfg, burst.line[0]);
      if (!loc.valid) return;
      // the wait runs from the AR handshake to the RD that served the line
      const HbmPcModel& pc = *tb.pcs[size_t(loc.global_pc())];
      const int64_t read_at = pc.last_read(loc.bank, loc.row, loc.col);
      if (read_at < int64_t(burst.handshake_cycle) || read_at > int64_t(cycle)) return;
      const uint64_t wait = pc.refresh_overlap(loc.bank, burst.handshake_cycle, uint64_t(read_at));
      out.refresh_wait.add(wait);
      out.reads++;
      if (pc.refpb_started(loc.bank, burst.handshake_cycle + 20, uint64_t(read_at))) out.refreshed_while_waiting++;
      out.longest_refresh_wait = std::max(out.longest_refresh_wait, wait);
    };
  }

  // uniformly random single-line reads and writes, two reads for every write, from every port
  DvRandom traffic(dv_seed("refresh_spread_traffic", seed));
  double read_credit[kNumPorts] = {}, write_credit[kNumPorts] = {};
  auto random_line = [&](int p) {
    AxiBurst b = incr_burst(tb.host_addr(p, int(traffic.below(2)), traffic.below(uint64_t(1) << kGranLineW)), 1,
                            uint32_t(traffic.below(8)));
    return b;
  };
  tb.on_cycle = [&]() {
    if (!tb.rst_n) return;
    for (int p = 0; p < kNumPorts; p++) {
      AxiHostAgent& host = *tb.hosts[size_t(p)];
      read_credit[p] = std::min(read_credit[p] + load, 4.0);
      write_credit[p] = std::min(write_credit[p] + load * 0.5, 4.0);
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
  tb.run(warmup);
  std::vector<std::array<uint64_t, HbmPcModel::kBanks + 1>> before(tb.pcs.size());
  for (size_t g = 0; g < tb.pcs.size(); g++) {
    for (int k = 0; k <= HbmPcModel::kBanks; k++) before[g][size_t(k)] = tb.pcs[g]->refreshing_cycles(k);
  }
  tb.run(window);
  tb.on_cycle = nullptr;

  // window figures, the bound itself is checked over the whole run
  uint64_t half = 0, total = 0;
  for (size_t g = 0; g < tb.pcs.size(); g++) {
    int peak = 0;
    for (int k = 0; k <= HbmPcModel::kBanks; k++) {
      const uint64_t cycles = tb.pcs[g]->refreshing_cycles(k) - before[g][size_t(k)];
      total += cycles;
      if (k >= HbmPcModel::kBanks / 2) half += cycles;
      if (cycles) peak = k;
    }
    out.max_refreshing = std::max(out.max_refreshing, peak);
    out.mean_max_refreshing += double(peak) / double(tb.pcs.size());
  }
  out.share_half_refreshing = total ? double(half) / double(total) : 0.0;
  tb.drain();
  tb.final_checks();
  out.refreshing_bound = refreshing_bound(tb);
  for (const auto& pc : tb.pcs) out.run_max_refreshing = std::max(out.run_max_refreshing, pc->max_refreshing());
  for (const auto& f : tb.failures) problems.push_back(name + ": " + f);
  uint64_t r_beats = 0;
  for (auto& host : tb.hosts) {
    out.latency.merge(host->latency);
    r_beats += host->window_r_beats;
  }
  out.r_rate = double(r_beats) / double(window) / double(kNumPorts);
  return out;
}

void spread_pair(TopBench& tb, double load, bool p99_checked, std::vector<std::string>& notes) {
  std::vector<std::string> problems;
  SpreadRun hot = spread_run("refresh_spread", tb.seed, true, load, problems);
  SpreadRun off = spread_run("refresh_spread", tb.seed, false, load, problems);
  for (const auto& p : problems) tb.fail(p);

  char text[600];
  std::snprintf(text, sizeof text,
                "hot refresh at %.2f reads and %.2f writes per port per cycle: most banks inside tRFCpb at once %d of 16 "
                "in the window and %d over the run, bound %d (mean over PCs of the per-PC peak %.1f), %.1f%% of "
                "PC-cycles with 8 or more refreshing, longest read wait on a refreshing bank %llu cycles (p99 %llu), "
                "%llu of %llu reads saw their bank get a REFpb 20 or more cycles after their AR",
                load, load / 2, hot.max_refreshing, hot.run_max_refreshing, hot.refreshing_bound,
                hot.mean_max_refreshing, 100.0 * hot.share_half_refreshing,
                (unsigned long long)hot.longest_refresh_wait, (unsigned long long)hot.refresh_wait.percentile(99),
                (unsigned long long)hot.refreshed_while_waiting, (unsigned long long)hot.reads);
  std::printf("  %s\n", text);
  notes.push_back(text);
  for (const SpreadRun* run : {&hot, &off}) {
    if (run->run_max_refreshing <= run->refreshing_bound) continue;
    std::snprintf(text, sizeof text, "%d banks of one PC inside tRFCpb at once at %.2f load with refresh %s, at most %d",
                  run->run_max_refreshing, load, run == &hot ? "hot" : "off", run->refreshing_bound);
    tb.fail(text);
  }

  hot.latency.print_histogram("read latency, refresh at the hot rate");
  off.latency.print_histogram("read latency, refresh off");
  const double p99_hot = double(hot.latency.percentile(99));
  const double p99_off = double(off.latency.percentile(99));
  const bool met = p99_hot <= 1.15 * p99_off;
  std::snprintf(text, sizeof text,
                "%s p99 read latency at %.2f load, no more than 15%% above refresh off: %.0f cycles hot against %.0f off "
                "(%+.1f%%), mean %.1f against %.1f, R %.3f against %.3f beats per port per cycle",
                met ? "MET" : "MISSED", load, p99_hot, p99_off, p99_off > 0 ? 100.0 * (p99_hot / p99_off - 1.0) : 0.0,
                hot.latency.mean(), off.latency.mean(), hot.r_rate, off.r_rate);
  std::printf("  %s\n", text);
  notes.push_back(text);
  if (hot.latency.count() < 1000 || off.latency.count() < 1000) tb.fail("fewer than 1000 reads measured in a run");
  if (p99_checked && !met) {
    char figure[120];
    std::snprintf(figure, sizeof figure, "p99 read latency at %.2f load more than 15%% above refresh off", load);
    tb.fail(figure);
  }
}

// refresh_spread_p99 runs the same pairs with the p99 figure checked. Its miss at 0.4 load is
// listed as a known issue, and refresh_spread still fails on any other fault.
void test_refresh_spread(TopBench& tb, std::vector<std::string>& notes) {
  notes.push_back(page_policy());
  spread_pair(tb, 0.4, false, notes);
  spread_pair(tb, 0.7, false, notes);
}

void test_refresh_spread_p99(TopBench& tb, std::vector<std::string>& notes) {
  notes.push_back(page_policy());
  spread_pair(tb, 0.4, true, notes);
  spread_pair(tb, 0.7, true, notes);
}

// RESET WITH THE DRAM LEFT RUNNING
// The block is reset at a spread of offsets after a refresh tick, so banks are open or inside
// tRFCpb at the reset, and the HBM models keep that state. The DRAM owed counts are kept as well.
// These resets come under traffic without the keep rule, so a DRAM count over its limit is
// reported here and not failed. The counts must still agree with the block's up to the first reset.
void test_reset_keeps_dram(TopBench& tb, std::vector<std::string>& notes) {
  tb.keep_hbm_state = true;
  tb.keep_dram_refresh = true;
  tb.expected_rules = {"dram_postpone"};
  const std::vector<uint64_t> offsets = {8, 20, 35, 50, 70, 120, 400, uint64_t(tb.rng.range(1, 1500))};
  int resets = 0;
  uint64_t open_at_reset = 0;
  tb.power_up();
  for (size_t round = 0; round <= offsets.size() && !tb.stalled; round++) {
    Layout layout = tb.basic_layout(true);
    tb.program(layout);
    AxiKnobs knobs;
    knobs.ar_gap = knobs.aw_gap = 0.1;
    knobs.rready = knobs.bready = 0.8;
    for (auto& host : tb.hosts) host->knobs = knobs;
    TrafficMix mix;
    mix.pages_per_granule = 3;
    mix.max_outstanding = 32;
    tb.start_random_traffic(layout, mix);
    tb.run(1800);
    if (round == offsets.size()) break;
    if (!tb.run_until([&tb] { return tb.tick_now[0]; }, 4000, "a refresh tick")) return;
    tb.run(offsets[round]);
    for (auto& pc : tb.pcs) {
      for (int b = 0; b < HbmPcModel::kBanks; b++) {
        if (pc->bank_open(b)) open_at_reset++;
      }
    }
    tb.power_up();
    resets++;
  }
  tb.drain();
  if (tb.tlm.beats.compared < 50) tb.fail("only " + std::to_string(tb.tlm.beats.compared) + " read beats compared");
  notes.push_back(std::to_string(resets) + " resets, " + std::to_string(open_at_reset) +
                  " banks open at the resets; HBM rules broken: " +
                  rule_summary(tb, {"bank_state", "tRFCpb", "tRP", "tRAS", "tRC", "tRCD", "tWR", "tRTP", "tFAW",
                                    "tRRD_S", "tRRD_L", "tRREFD", "tRFCab"}) +
                  "; among the messages kept: ACT to an open bank " + std::to_string(message_count(tb, "ACT to open")) +
                  ", REFpb to an open bank " + std::to_string(message_count(tb, "REFpb to open")) +
                  ", ACT inside tRFCpb " + std::to_string(message_count(tb, "tRFCpb: ACT")) +
                  ", REFpb inside tRFCpb " + std::to_string(message_count(tb, "tRFCpb: REFpb")));
  int dram_peak = INT32_MIN;
  for (const auto& pc : tb.pcs) dram_peak = std::max(dram_peak, pc->dram_peak());
  notes.push_back("highest DRAM owed count " + std::to_string(dram_peak) + " against a limit of " +
                  std::to_string(tb.timing.postpone_limit) + ", " + rule_summary(tb, {"dram_postpone"}) +
                  " without the keep rule");
}

// STACK TURNING HOT LATE IN A REFRESH PERIOD
// Model rule first: the tick of a stack that turns hot with its count already past the halved
// period must still come within the hot deadline. Then the block, with every bank held at a
// postponement limit of 1, is checked against a tick that meets the deadline.
struct TickSweep {
  int overdue = 0;
  int64_t worst_gap = 0;
  int64_t worst_late = 0;
};

TickSweep sweep_tick_rule(bool fire_when_past, int trefi_value, const std::vector<int>& heat_counts) {
  TickSweep out;
  int trefi = trefi_value, threshold = 192, hysteresis = 16;
  for (int heat : heat_counts) {
    HbmTickModel tick(&trefi, &threshold, &hysteresis, 0);
    tick.fire_when_past = fire_when_past;
    HbmTickDeadline deadline;
    // the temperature is set four cycles ahead so the hot flag rises with the count at heat
    uint64_t cycle = 0;
    for (int c = 0; c < 4 * trefi; c++, cycle++) {
      const uint8_t temperature = c + 4 >= trefi + heat ? 230 : 100;
      const bool fired = tick.edge(true, true, temperature);
      if (!deadline.edge(cycle, true, tick.hot(), fired, trefi)) out.overdue++;
    }
    out.worst_gap = std::max(out.worst_gap, deadline.worst_gap());
    out.worst_late = std::max(out.worst_late, deadline.worst_late());
  }
  return out;
}

void test_tick_hot_late(TopBench& tb, std::vector<std::string>& notes) {
  const std::vector<int> heats = {100, 500, 778, 779, 780, 781, 782, 1000, 1300, 1500, 1558, 1559};
  const TickSweep harness = sweep_tick_rule(tb.tickers[0]->fire_when_past, 1560, heats);
  const TickSweep at_once = sweep_tick_rule(true, 1560, heats);
  notes.push_back("model tick: " + std::to_string(harness.overdue) + " of " + std::to_string(heats.size()) +
                  " crossings overdue, longest gap " + std::to_string(harness.worst_gap) +
                  " cycles; firing at once: " + std::to_string(at_once.overdue) + " overdue, longest gap " +
                  std::to_string(at_once.worst_gap));
  if (at_once.overdue) tb.fail("a tick that fires at once past the halved period still misses the hot deadline");
  if (harness.overdue) {
    tb.fail("the harness tick, which follows the Refresh section, misses the hot deadline at " +
            std::to_string(harness.overdue) + " of " + std::to_string(heats.size()) +
            " crossings (a count past the halved period returns to 0 with no tick, longest gap " +
            std::to_string(harness.worst_gap) + " cycles, " + std::to_string(harness.worst_late) + " late)");
  }

  const int trefi = 400;
  tb.check_hot_deadline = true;
  tb.power_up([&tb, trefi] {
    tb.apb_write(kRegTrefi, uint32_t(trefi));
    tb.apb_write(kRegRefLimits, 1u);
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
  int crossings = 0;
  for (int late : {230, 290, 350, 396}) {
    if (!tb.run_until([&tb] { return tb.tick_now[0]; }, 4 * uint64_t(trefi), "a refresh tick")) return;
    tb.run(uint64_t(late - 3));
    tb.temp[0].set(230);
    tb.run(3 * uint64_t(trefi));
    tb.temp[0].set(100);
    tb.run(2 * uint64_t(trefi));
    crossings++;
  }
  tb.drain();
  notes.push_back(std::to_string(crossings) + " late crossings at REF_TREFI " + std::to_string(trefi) +
                  ", HBM rules broken: " + rule_summary(tb, {"hot_deadline", "postpone", "pullin"}));
}

const ExtraTestRegistration registrations[] = {
    ExtraTest{"isolation_revoke", test_isolation_revoke, 3, false},
    ExtraTest{"isolation_owner_invalid", test_isolation_owner_invalid, 3, false},
    ExtraTest{"refresh_spread", test_refresh_spread, 3, true},
    ExtraTest{"refresh_spread_p99", test_refresh_spread_p99, 3, true},
    ExtraTest{"reset_keeps_dram", test_reset_keeps_dram, 3, false},
    ExtraTest{"tick_hot_late", test_tick_hot_late, 3, false},
};

}  // namespace
