#ifndef HOT_PC_H
#define HOT_PC_H

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "bench.h"
#include "dut_bits.h"

// One PC held full by every port at once. Each read of a port goes to one bank of the hot PC with
// chance 1 / read_spacing and each write with chance 1 / write_spacing, every one at a row of its
// own. The rest goes uniformly to PCs outside the hot PC's lane, so only the hot PC's queue credit
// and the hot lane's write pool are short.
struct HotPcPlan {
  int stack = 0;
  int pc = 5;
  int bank = 3;
  int read_spacing = 100;   // mean lines per hot read
  int write_spacing = 4;
  double read_load = 0.7;   // lines offered per port per cycle
  double write_load = 0.35;
  std::vector<int> granules = {0, 1};  // host granules of every port
  int ports_mask = -1;
};

class HotPcTraffic {
 public:
  static const uint32_t kHotId = 7;  // other lines use IDs 0 to 6, so a hot read holds up no R
  static constexpr double kRouterCycles = 4.0;

  // The hot slots come from a generator of their own, so a reference run sees the same slots.
  HotPcTraffic(TopBench& tb, const HotPcPlan& plan, uint64_t seed)
      : tb_(tb), plan_(plan), rng_(seed), slots_(seed ^ 0x5107) {
    hot_pc_ = plan.stack * kPcsPerStack + plan.pc;
    for (int p = 0; p < kNumPorts; p++) collect_hot_lines(p);
  }

  bool on = false;
  bool skip_hot = false;  // a hot slot issues nothing, for a reference run with the same other lines

  // MEASUREMENT WINDOW
  uint64_t window_start = 0, window_end = 0;
  std::vector<uint64_t> hot_columns;  // cycles of column commands on the hot PC in the window
  uint64_t other_r_beats[kNumPorts] = {}, hot_r_beats[kNumPorts] = {};
  uint64_t other_w_lines[kNumPorts] = {}, hot_w_lines[kNumPorts] = {};
  uint64_t hot_issued = 0, other_issued = 0;
  uint64_t columns_seen = 0;  // on the hot PC, from the start

  bool is_hot(int port, uint64_t addr) const { return hot_set_[port].count(addr >> 6) != 0; }
  int hot_pc() const { return hot_pc_; }
  const HotPcPlan& plan() const { return plan_; }
  void set_read_spacing(int spacing) { plan_.read_spacing = std::max(spacing, 2); }
  // B comes once a write is in its PC queue, so B minus WR commands counts hot writes queued there.
  int64_t hot_writes_queued() const { return int64_t(hot_b_total_) - int64_t(hot_wr_total_); }
  void pause_port(int port, bool paused) {
    if (paused) {
      plan_.ports_mask &= ~(1 << port);
    } else {
      plan_.ports_mask |= 1 << port;
    }
  }
  std::string problem;

  // Hooks the hosts' observers, so tests that need them for their own checks call count_* instead.
  void attach() {
    for (int p = 0; p < kNumPorts; p++) {
      tb_.hosts[size_t(p)]->on_read_beat = [this, p](const TlmBurst& burst, int beat, int, const uint8_t*,
                                                     uint64_t cycle) { count_read_beat(p, burst, beat, cycle); };
      tb_.hosts[size_t(p)]->on_write_resp = [this, p](const TlmBurst& burst, int, uint64_t cycle) {
        count_write_resp(p, burst, cycle);
      };
    }
  }

  void detach() {
    for (auto& host : tb_.hosts) {
      host->on_read_beat = nullptr;
      host->on_write_resp = nullptr;
    }
  }

  void count_read_beat(int port, const TlmBurst& burst, int beat, uint64_t cycle) {
    const bool hot = burst.ax.id == kHotId && is_hot(port, burst.ax.addr);
    if (cycle < window_start || cycle >= window_end) return;
    (void)beat;
    (hot ? hot_r_beats : other_r_beats)[port]++;
  }

  void count_write_resp(int port, const TlmBurst& burst, uint64_t cycle) {
    const bool hot = burst.ax.id == kHotId && is_hot(port, burst.ax.addr);
    if (hot) hot_b_total_++;
    if (cycle < window_start || cycle >= window_end) return;
    (hot ? hot_w_lines : other_w_lines)[port]++;
  }

  // Called once per cycle from the bench's on_cycle.
  void cycle() {
    if (!tb_.rst_n) return;
    if (get_bits(tb_.dut->hbm_col_valid, hot_pc_, 1)) {
      columns_seen++;
      if (get_bits(tb_.dut->hbm_col_write, hot_pc_, 1)) hot_wr_total_++;
      if (tb_.cycle > window_start && tb_.cycle <= window_end) hot_columns.push_back(tb_.cycle - 1);
    }
    if (!on) return;
    for (int p = 0; p < kNumPorts; p++) {
      if (!((plan_.ports_mask >> p) & 1) || hot_lines_[p].empty()) continue;
      AxiHostAgent& host = *tb_.hosts[size_t(p)];
      read_credit_[p] = std::min(read_credit_[p] + plan_.read_load, 4.0);
      write_credit_[p] = std::min(write_credit_[p] + plan_.write_load, 4.0);
      while (read_credit_[p] >= 1.0 && host.queued_reads() < 4) {
        const bool hot = slots_.below(uint64_t(plan_.read_spacing)) == 0;
        read_credit_[p] -= 1.0;
        if (hot && skip_hot) continue;
        host.queue_read(hot ? next_hot(p) : other_line(p));
      }
      while (write_credit_[p] >= 1.0 && host.queued_writes() < 4) {
        const bool hot = slots_.below(uint64_t(plan_.write_spacing)) == 0;
        write_credit_[p] -= 1.0;
        if (hot && skip_hot) continue;
        AxiBurst w = hot ? next_hot(p) : other_line(p);
        host.queue_write(w, host.random_beats(w, 1.0));
      }
    }
  }

  // WAIT BOUND
  // A hot line at the head of its channel's window is admitted by the channels-th credit of the
  // hot PC after it arrives, because the PC's admission is round-robin over the channels. A credit
  // returns with each column command of the hot PC. A head that arrives just after a column command
  // waits longest, so for an arrival between two column commands we take the time w from the
  // earlier one to the channels-th after it, plus the credit return and the router's own cycles.
  // The hot line and the n - 1 lines up to the next hot one form a group, n geometric with mean k.
  // Fed at load lines per cycle, the next hot line reaches the second entry n / load cycles after
  // the head, and only then can the channel stop, so a group takes at most max(w, n / load) cycles.
  // With q = 1 - 1 / k, c = w * load and m = floor(c), E[max(w, n / load)] is
  // w + q^m (k + m - c) / load. The mean over arrival cycles is returned.
  double mean_group_cycles(int channels, int spacing, double load) const {
    if (hot_columns.size() < size_t(channels) + 2) return -1.0;
    const double q = 1.0 - 1.0 / spacing;
    double sum = 0;
    uint64_t count = 0;
    size_t next = 1;
    const uint64_t last = hot_columns[hot_columns.size() - size_t(channels)];
    for (uint64_t a = hot_columns[0] + 1; a <= last; a++) {
      while (hot_columns[next] < a) next++;
      const double wait = double(hot_columns[next + size_t(channels) - 1] - hot_columns[next - 1]) + kRouterCycles;
      const double c = wait * load;
      const double m = std::floor(c);
      sum += wait + std::pow(q, m) * (spacing + m - c) / load;
      count++;
    }
    return count ? sum / double(count) : -1.0;
  }

 private:
  // A row of a granule holds one line of every PC and bank per column, so the first 2^19 lines give
  // a row of the hot bank for every bucket on the hot stack.
  void collect_hot_lines(int port) {
    const TlmConfig& cfg = tb_.tlm.regs.cfg;
    for (int hg : plan_.granules) {
      std::set<int> rows;
      for (uint64_t line = 0; line < (uint64_t(1) << 19); line++) {
        const uint64_t addr = tb_.host_addr(port, hg, line);
        const SpecLocation loc = spec_locate(cfg, cfg.device_line(port, addr));
        if (!loc.valid || loc.global_pc() != hot_pc_ || loc.bank != plan_.bank) continue;
        if (!rows.insert(loc.row).second) continue;
        hot_lines_[port].push_back(addr);
        hot_set_[port].insert(addr >> 6);
      }
    }
    if (hot_lines_[port].size() < 16) problem = "fewer than 16 rows of the hot bank for port " + std::to_string(port);
  }

  AxiBurst line(uint64_t addr, uint32_t id) const {
    AxiBurst b;
    b.addr = addr;
    b.id = id;
    b.len = 0;
    b.size = 6;
    b.burst = AXI_INCR;
    return b;
  }

  AxiBurst next_hot(int port) {
    const std::vector<uint64_t>& lines = hot_lines_[port];
    hot_issued++;
    return line(lines[hot_next_[port]++ % lines.size()], kHotId);
  }

  // Lines of the hot lane (PCs of the hot stack with the hot PC's index mod 8) are skipped.
  AxiBurst other_line(int port) {
    const TlmConfig& cfg = tb_.tlm.regs.cfg;
    other_issued++;
    while (true) {
      const int hg = plan_.granules[rng_.below(plan_.granules.size())];
      const uint64_t addr = tb_.host_addr(port, hg, rng_.below(uint64_t(1) << kGranLineW));
      const SpecLocation loc = spec_locate(cfg, cfg.device_line(port, addr));
      if (!loc.valid || hot_set_[port].count(addr >> 6)) continue;
      if (loc.stack == plan_.stack && loc.pc % 8 == plan_.pc % 8) continue;
      return line(addr, uint32_t(rng_.below(kHotId)));
    }
  }

  TopBench& tb_;
  HotPcPlan plan_;
  DvRandom rng_, slots_;
  int hot_pc_ = 0;
  std::vector<uint64_t> hot_lines_[kNumPorts];
  std::set<uint64_t> hot_set_[kNumPorts];
  size_t hot_next_[kNumPorts] = {};
  uint64_t hot_b_total_ = 0, hot_wr_total_ = 0;
  double read_credit_[kNumPorts] = {}, write_credit_[kNumPorts] = {};
};

#endif
