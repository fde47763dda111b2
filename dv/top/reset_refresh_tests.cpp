#include <algorithm>
#include <climits>
#include <cstdio>
#include <map>
#include <string>
#include <tuple>
#include <vector>

#include "bench.h"

namespace {

const uint32_t kRegThermCtrl = 0x200;
const uint32_t kRegThermStatus = 0x210;
const uint8_t kHotCode = 230;
const uint8_t kNormalCode = 100;

std::string text(int64_t value) { return std::to_string(value); }

// KEEP RULE
struct KeepRule {
  int period = 0;      // hot tick period T
  int pace = 0;        // hot pace period P
  int lost = 0;        // K
  int64_t window = 0;  // longest span from reset to the recovery PREA that K covers
  int64_t wait = 0;    // N
  bool bounded = false;
};

KeepRule keep_rule(int trefi, int postpone_limit, int64_t window) {
  KeepRule rule;
  rule.period = trefi / 2;
  rule.pace = trefi / 32;
  rule.lost = 2 + int((window - 2) / rule.period);
  rule.window = int64_t(rule.lost - 1) * rule.period + 1;
  const int64_t surplus = rule.period - 16 * int64_t(rule.pace);
  rule.bounded = surplus > 0;
  if (!rule.bounded) return rule;
  const int64_t per_step = 16 * int64_t(rule.pace) * rule.period;
  rule.wait = (int64_t(postpone_limit + rule.lost + 1) * per_step + surplus - 1) / surplus;
  return rule;
}

// The bench holds the reset for 8 cycles and raises the PHYs within 30 cycles of its end, which
// keeps the span up to the recovery PREA under 64 + 1,024 cycles.
const int64_t kPlannedWindow = 64 + 1024;

// ROW-HIT STREAM
// Reads and writes to the 16 lines of one row from port 0 keep its bank busy, so the block
// postpones that bank's refreshes up to the limit.
class RowStream {
 public:
  explicit RowStream(TopBench& tb) : tb_(tb) {
    std::map<std::tuple<int, int, int>, std::vector<uint64_t>> rows;
    for (uint64_t line = 0; line < (uint64_t(1) << 16) && lines_.empty(); line++) {
      const uint64_t addr = tb.host_addr(0, 0, line);
      const SpecLocation loc = spec_locate(tb.tlm.regs.cfg, tb.tlm.regs.cfg.device_line(0, addr));
      if (!loc.valid) continue;
      auto& group = rows[std::make_tuple(loc.global_pc(), loc.bank, loc.row)];
      group.push_back(addr);
      if (group.size() == 16) {
        lines_ = group;
        pc = loc.global_pc();
        bank = loc.bank;
      }
    }
  }

  bool found() const { return !lines_.empty(); }
  int pc = 0;
  int bank = 0;

  void write_row() {
    AxiHostAgent& host = *tb_.hosts[0];
    for (size_t i = 0; i < lines_.size(); i++) host.queue_write(burst(i), beats(salt_++));
  }

  // Keeps 8 requests of port 0 in flight. Call it once per cycle.
  void feed() {
    AxiHostAgent& host = *tb_.hosts[0];
    while (host.outstanding() + host.queued_reads() + host.queued_writes() < 8) {
      if (next_ % 3 == 2) {
        host.queue_write(burst(next_), beats(salt_++));
      } else {
        host.queue_read(burst(next_));
      }
      next_++;
    }
  }

 private:
  AxiBurst burst(size_t index) const {
    AxiBurst b;
    b.addr = lines_[index % lines_.size()];
    b.id = uint32_t(index % 4);
    b.len = 0;
    b.size = 6;
    b.burst = AXI_INCR;
    return b;
  }

  static std::vector<TlmWriteBeat> beats(uint32_t salt) {
    std::vector<TlmWriteBeat> out(1);
    for (int byte = 0; byte < 64; byte++) {
      uint32_t x = salt * 0x9E3779B1u ^ uint32_t(byte) * 0xC2B2AE3Du;
      x ^= x >> 15;
      out[0].data[byte] = uint8_t(x * 0x2C1B3C6Du >> 24);
    }
    out[0].strb = ~uint64_t(0);
    return out;
  }

  TopBench& tb_;
  std::vector<uint64_t> lines_;
  size_t next_ = 0;
  uint32_t salt_ = 0x5000;
};

// Figures taken once per cycle of traffic after the reset.
struct ResetWatch {
  uint64_t reset_edge = 0;
  int64_t dram_ticks_at_reset[kNumStacks] = {};
  int64_t most_unseen[kNumStacks] = {};  // DRAM ticks since the reset less the block's own
  int streamed_peak = INT_MIN;           // the block's count of the streamed bank
};

int highest_dram_owed(const TopBench& tb) {
  int top = INT_MIN;
  for (const auto& pc : tb.pcs) {
    for (int b = 0; b < HbmPcModel::kBanks; b++) top = std::max(top, pc->dram_owed(b));
  }
  return top;
}

void start_traffic(TopBench& tb, const Layout& layout, RowStream& stream, ResetWatch* watch) {
  TrafficMix mix;
  mix.pages_per_granule = 3;
  tb.start_random_traffic(layout, mix, ((1 << kNumPorts) - 1) & ~1);
  stream.write_row();
  tb.on_cycle = [&tb, &stream, watch] {
    if (!tb.rst_n) return;
    stream.feed();
    if (!watch) return;
    for (int s = 0; s < kNumStacks; s++) {
      const HbmPcModel& first = *tb.pcs[size_t(s * kPcsPerStack)];
      const int64_t unseen = first.dram_ticks() - watch->dram_ticks_at_reset[s] - int64_t(first.ticks());
      watch->most_unseen[s] = std::max(watch->most_unseen[s], unseen);
    }
    watch->streamed_peak = std::max(watch->streamed_peak, tb.pcs[size_t(stream.pc)]->owed(stream.bank));
  };
}

// Runs the traffic until the streamed bank's DRAM count is at the postponement limit.
bool traffic_to_limit(TopBench& tb, const Layout& layout, RowStream& stream, int periods) {
  start_traffic(tb, layout, stream, nullptr);
  const HbmPcModel& pc = *tb.pcs[size_t(stream.pc)];
  return tb.run_until([&] { return pc.dram_owed(stream.bank) >= tb.timing.postpone_limit; },
                      uint64_t(periods) * uint64_t(tb.trefi), "the streamed bank to reach its postponement limit");
}

bool wait_recovery(TopBench& tb) {
  return tb.run_until(
      [&tb] {
        for (int s = 0; s < kNumStacks; s++) {
          if (tb.recovery_edge(s) < 0) return false;
        }
        return true;
      },
      4000, "the reset recovery");
}

// Reset after the last DRAM tick by one period less a cycle, the latest phase, so the block's
// first tick comes as late after the DRAM's as it can.
bool reset_at_late_phase(TopBench& tb, ResetWatch& watch) {
  if (!tb.run_until([&tb] { return tb.dram_tick_now(0); }, uint64_t(tb.trefi) + 1, "a DRAM tick")) return false;
  const bool dram_hot = tb.dram_clock(0).hot();
  tb.run(uint64_t(dram_hot ? tb.trefi / 2 : tb.trefi) - 1);
  watch.reset_edge = tb.cycle;
  for (int s = 0; s < kNumStacks; s++) watch.dram_ticks_at_reset[s] = tb.pcs[size_t(s * kPcsPerStack)]->dram_ticks();
  return true;
}

// RESET WITH THE KEEP RULE
// Traffic puts one bank at its limit, software follows the keep rule (hosts idle, the hot rate
// forced through THERM_CTRL for N cycles), and the block is reset at the latest tick phase.
// After it the same bank is streamed again, so the block postpones it to the limit once more.
void keep_rule_run(TopBench& tb, bool hot, std::vector<std::string>& notes) {
  tb.keep_hbm_state = true;
  tb.keep_dram_refresh = true;
  for (int s = 0; s < kNumStacks; s++) tb.temp[s].set(hot ? kHotCode : kNormalCode);
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  RowStream stream(tb);
  if (!stream.found()) {
    tb.fail("no full row found");
    return;
  }
  const int limit = tb.timing.postpone_limit;
  const KeepRule rule = keep_rule(tb.trefi, limit, kPlannedWindow);
  if (!rule.bounded) {
    tb.fail("the keep rule gives no wait at REF_TREFI " + text(tb.trefi));
    return;
  }
  if (!traffic_to_limit(tb, layout, stream, 40)) return;
  const int owed_at_stop = highest_dram_owed(tb);

  // KEEP RULE
  tb.on_cycle = nullptr;
  tb.drain();
  tb.apb_write(kRegThermCtrl, 0);
  tb.apb_sync();
  const uint32_t all_hot = (1u << kNumStacks) - 1;
  bool forced = false;
  for (int read = 0; read < 8 && !forced; read++) forced = (tb.apb_read_now(kRegThermStatus) & all_hot) == all_hot;
  if (!forced) {
    tb.fail("THERM_STATUS does not show every stack hot with a threshold of 0");
    return;
  }
  tb.run(uint64_t(rule.wait));

  ResetWatch watch;
  if (!reset_at_late_phase(tb, watch)) return;
  const int owed_at_reset = highest_dram_owed(tb);
  if (owed_at_reset > -rule.lost) {
    tb.fail("a bank owes the DRAM " + text(owed_at_reset) + " at the reset, the keep rule leaves at most " +
            text(-rule.lost));
  }
  tb.power_up();
  if (!wait_recovery(tb)) return;
  for (int s = 0; s < kNumStacks; s++) {
    const int64_t span = tb.recovery_edge(s) - int64_t(watch.reset_edge);
    if (span > rule.window) {
      tb.fail("stack " + text(s) + " took " + text(span) + " cycles from reset to its recovery PREA, the rule allows " +
              text(rule.window));
    }
  }

  // TRAFFIC AFTER THE RESET
  tb.program(layout);
  for (auto& pc : tb.pcs) pc->clear_dram_peak();
  start_traffic(tb, layout, stream, &watch);
  const int dram_period = tb.dram_clock(0).hot() ? tb.trefi / 2 : tb.trefi;
  tb.run(uint64_t(limit + 6) * uint64_t(dram_period));
  tb.on_cycle = nullptr;
  tb.drain();

  int64_t unseen = 0;
  for (int64_t u : watch.most_unseen) unseen = std::max(unseen, u);
  int peak = INT_MIN;
  for (const auto& pc : tb.pcs) peak = std::max(peak, pc->dram_peak());
  if (unseen > rule.lost) {
    tb.fail("the DRAM ticked " + text(unseen) + " times more than the block after the reset, the rule takes " +
            text(rule.lost));
  }
  if (watch.streamed_peak < limit) {
    tb.fail("the streamed bank reached only " + text(watch.streamed_peak) + " in the block's count after the reset");
  }
  notes.push_back(std::string(hot ? "hot" : "normal") + " DRAM, N " + text(rule.wait) + " cycles, K " +
                  text(rule.lost) + "; highest DRAM owed count " + text(owed_at_stop) + " when traffic stopped, " +
                  text(owed_at_reset) + " at the reset and " + text(peak) + " after it (limit " + text(limit) +
                  "); DRAM ticks unseen by the block at most " + text(unseen) + "; streamed bank at " +
                  text(watch.streamed_peak) + " in the block's count");
}

void test_reset_keep_rule_hot(TopBench& tb, std::vector<std::string>& notes) { keep_rule_run(tb, true, notes); }
void test_reset_keep_rule_normal(TopBench& tb, std::vector<std::string>& notes) { keep_rule_run(tb, false, notes); }

// RESET WITHOUT THE KEEP RULE
// The block is reset under traffic while the streamed bank owes the DRAM the postponement limit.
// The recovery alone is longer than a hot tick period, so the DRAM must count a breach.
void test_reset_keep_rule_skipped(TopBench& tb, std::vector<std::string>& notes) {
  tb.keep_hbm_state = true;
  tb.keep_dram_refresh = true;
  tb.expected_rules = {"dram_postpone"};
  for (int s = 0; s < kNumStacks; s++) tb.temp[s].set(kHotCode);
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  RowStream stream(tb);
  if (!stream.found()) {
    tb.fail("no full row found");
    return;
  }
  if (!traffic_to_limit(tb, layout, stream, 40)) return;
  HbmPcModel& pc = *tb.pcs[size_t(stream.pc)];
  const int owed_at_reset = pc.dram_owed(stream.bank);
  const uint64_t reset_edge = tb.cycle;
  tb.on_cycle = nullptr;
  tb.power_up();
  if (!wait_recovery(tb)) return;
  const uint64_t recovered = uint64_t(tb.recovery_edge(stream.pc / kPcsPerStack));
  const uint64_t breaches_in_reset = pc.rule_count("dram_postpone");
  if (breaches_in_reset == 0) {
    tb.fail("the streamed bank owed the DRAM " + text(owed_at_reset) + " at the reset and its PC flagged no breach in " +
            "the " + text(int64_t(recovered - reset_edge)) + " cycles up to its recovery PREA");
  }
  tb.program(layout);
  start_traffic(tb, layout, stream, nullptr);
  tb.run(uint64_t(tb.timing.postpone_limit + 6) * uint64_t(tb.trefi / 2));
  tb.on_cycle = nullptr;
  tb.drain();

  uint64_t breaches = 0;
  for (const auto& model : tb.pcs) breaches += model->rule_count("dram_postpone");
  notes.push_back("streamed bank owed " + text(owed_at_reset) + " at the reset; " + text(int64_t(breaches_in_reset)) +
                  " breach flagged on its PC before the recovery PREA (" + text(int64_t(recovered - reset_edge)) +
                  " cycles after the reset), " + text(int64_t(breaches)) + " on all PCs by the end, DRAM peak " +
                  text(pc.dram_peak()));
}

const ExtraTestRegistration registrations[] = {
    ExtraTest{"reset_keep_rule_hot", test_reset_keep_rule_hot, 3, false},
    ExtraTest{"reset_keep_rule_normal", test_reset_keep_rule_normal, 3, false},
    ExtraTest{"reset_keep_rule_skipped", test_reset_keep_rule_skipped, 3, false},
};

}  // namespace
