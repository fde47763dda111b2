#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"
#include "hot_pc.h"

namespace {

const int kHostChannels = 2 * kNumPorts;

std::string fixed(double value, int digits = 3) {
  char text[32];
  std::snprintf(text, sizeof text, "%.*f", digits, value);
  return text;
}

uint32_t extent_addr(int port, int granule) { return 0x2000 + 0x100 * uint32_t(port) + 4 * uint32_t(granule); }
uint32_t owner_addr(int granule) { return 0x3000 + 4 * uint32_t(granule); }

HotPcPlan hot_plan() {
  HotPcPlan plan;
  plan.read_load = kNumPorts > 2 ? 0.8 : 0.7;
  plan.write_load = plan.read_load / 2;
  plan.read_spacing = int(50.0 * kHostChannels * plan.read_load);
  plan.write_spacing = 4;
  return plan;
}

void report(TopBench& tb, std::vector<std::string>& notes, bool met, const std::string& title,
            const std::string& figure) {
  const std::string line = std::string(met ? "MET " : "MISSED ") + title + ": " + figure;
  std::printf("  %s\n", line.c_str());
  notes.push_back(line);
  if (!met) tb.fail("target missed, " + title);
}

// ONE PC HELD FULL
// The hot run spaces its hot reads at twice the mean wait bound of a head (one credit of the hot
// PC per host channel), from the second half of the warmup, so the window hides most waits and a
// single head loses each one. The reference run repeats the other lines with the hot
// slots left empty and the writes offered at the rate the hot run reached, so the other PCs carry
// the same load and any loss outside the router shows in both.
struct HotRun {
  HotPcPlan plan;
  double r_other[kNumPorts] = {}, w_other[kNumPorts] = {}, r_hot[kNumPorts] = {}, w_hot[kNumPorts] = {};
  double hot_rate = 0, read_group = 0, write_group = 0;
};

HotRun hot_pc_run(uint64_t seed, const HotPcPlan* reference, std::vector<std::string>& problems) {
  HotRun out;
  TopBench tb("router_hot_pc", seed);
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  HotPcTraffic traffic(tb, reference ? *reference : hot_plan(), dv_seed("router_hot_pc", seed));
  if (!traffic.problem.empty()) tb.fail(traffic.problem);
  traffic.skip_hot = reference != nullptr;
  traffic.attach();
  tb.on_cycle = [&traffic] { traffic.cycle(); };

  const uint64_t warmup = 2500, window = 10000;
  traffic.window_start = tb.cycle + warmup;
  traffic.window_end = traffic.window_start + window;
  traffic.on = tb.ok();
  tb.run(warmup / 2);
  const uint64_t before = traffic.columns_seen;
  tb.run(warmup - warmup / 2);
  const double warm_rate = double(traffic.columns_seen - before) / double(warmup - warmup / 2);
  if (!reference && warm_rate > 0) {
    traffic.set_read_spacing(int(2.0 * traffic.plan().read_load * kHostChannels / warm_rate));
  }
  tb.run(window);
  traffic.on = false;
  tb.drain();
  tb.on_cycle = nullptr;
  traffic.detach();
  tb.check_counters();
  tb.final_checks();
  for (const auto& f : tb.failures) problems.push_back(std::string(reference ? "reference" : "hot") + " run: " + f);

  out.plan = traffic.plan();
  for (int p = 0; p < kNumPorts; p++) {
    out.r_other[p] = double(traffic.other_r_beats[p]) / double(window);
    out.w_other[p] = double(traffic.other_w_lines[p]) / double(window);
    out.r_hot[p] = double(traffic.hot_r_beats[p]) / double(window);
    out.w_hot[p] = double(traffic.hot_w_lines[p]) / double(window);
  }
  out.hot_rate = double(traffic.hot_columns.size()) / double(window);
  out.read_group = traffic.mean_group_cycles(kHostChannels, out.plan.read_spacing, out.plan.read_load);
  out.write_group = traffic.mean_group_cycles(kHostChannels, out.plan.write_spacing, out.plan.write_load);
  return out;
}

void test_router_hot_pc(TopBench& tb, std::vector<std::string>& notes) {
  std::vector<std::string> problems;
  const HotRun hot = hot_pc_run(tb.seed, nullptr, problems);
  HotPcPlan same = hot.plan;
  double w_reached = 0;
  for (int p = 0; p < kNumPorts; p++) w_reached += (hot.w_other[p] + hot.w_hot[p]) / kNumPorts;
  same.write_load = w_reached * same.write_spacing / (same.write_spacing - 1);
  const HotRun ref = hot_pc_run(tb.seed, &same, problems);
  for (const auto& p : problems) tb.fail(p);
  if (!tb.ok()) return;

  const double hot_offer = kNumPorts * hot.plan.write_load / hot.plan.write_spacing;
  if (hot_offer <= 2 * hot.hot_rate) {
    tb.fail("hot writes offered at " + fixed(hot_offer) + " lines per cycle, not twice the hot PC's " +
            fixed(hot.hot_rate));
  }
  if (hot.read_group <= 0 || hot.write_group <= 0) {
    tb.fail("too few column commands on the hot PC to bound a wait");
    return;
  }
  const double read_share = (hot.plan.read_spacing / hot.plan.read_load) / hot.read_group;
  const double write_bound = (hot.plan.write_spacing - 1) / hot.write_group;

  bool read_met = true, write_met = true;
  std::string figure;
  for (int p = 0; p < kNumPorts; p++) {
    read_met = read_met && hot.r_other[p] >= read_share * ref.r_other[p];
    write_met = write_met && hot.w_other[p] >= write_bound;
    figure += "port " + std::to_string(p) + " R " + fixed(hot.r_other[p]) + " against " + fixed(ref.r_other[p]) +
              " W " + fixed(hot.w_other[p]) + " (hot R " + fixed(hot.r_hot[p], 4) + " W " + fixed(hot.w_hot[p], 4) +
              "); ";
  }
  figure += "hot PC " + std::to_string(hot.plan.stack * kPcsPerStack + hot.plan.pc) + " " + fixed(hot.hot_rate, 4) + " column commands per cycle";
  report(tb, notes, read_met,
         "other-PC reads past a hot head, at least " + fixed(read_share) + " of the reference run on every port",
         figure);
  report(tb, notes, write_met,
         "other-PC writes under round-robin admission, at least " + fixed(write_bound) + " lines per cycle on every port",
         "one read in " + std::to_string(hot.plan.read_spacing) + " and one write in " +
             std::to_string(hot.plan.write_spacing) + " hot, mean group of lines " + fixed(hot.read_group, 1) +
             " and " + fixed(hot.write_group, 1) + " cycles");
}

// EXTENT AND OWNER WRITES WITH A HOT PC
// READ-BACK
// The reads of the hot PC traffic almost never reach a line that it wrote, so the tests read back
// the first line of every write answered OKAY.
void keep_written(TopBench& tb, std::vector<std::pair<int, uint64_t>>& written,
                  std::function<void(int, const TlmBurst&, uint64_t)> count) {
  for (int p = 0; p < kNumPorts; p++) {
    tb.hosts[size_t(p)]->on_write_resp = [&written, count, p](const TlmBurst& burst, int resp, uint64_t cycle) {
      if (count) count(p, burst, cycle);
      if (resp == AXI_OKAY) written.push_back({p, burst.ax.addr});
    };
  }
}

uint64_t read_back(TopBench& tb, const std::vector<std::pair<int, uint64_t>>& written) {
  for (auto& host : tb.hosts) host->on_write_resp = nullptr;
  const uint64_t before = tb.tlm.beats.compared;
  for (const auto& line : written) {
    AxiBurst read;
    read.addr = line.second;
    tb.hosts[size_t(line.first)]->queue_read(read);
  }
  tb.drain();
  return tb.tlm.beats.compared - before;
}

// A fenced write waits for every line in flight, and here some of them are hot heads waiting for
// their turn at the full PC while younger lines of their channels pass them.
void test_router_hot_fence(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  tb.lenient_isolation = true;
  HotPcPlan plan = hot_plan();
  plan.read_load *= 0.6;
  plan.write_load *= 0.6;
  HotPcTraffic traffic(tb, plan, dv_seed("router_hot_fence", tb.seed));
  if (!traffic.problem.empty()) {
    tb.fail(traffic.problem);
    return;
  }
  std::vector<std::pair<int, uint64_t>> written;
  keep_written(tb, written, nullptr);
  tb.on_cycle = [&traffic] { traffic.cycle(); };
  traffic.on = true;
  tb.run(1500);

  uint64_t longest = 0, waited = 0, revoked = 0;
  int writes = 0;
  for (int k = 0; k < 16 && !tb.stalled; k++) {
    tb.apb_wait_max = 0;
    switch (k % 4) {
      case 0:
        tb.apb_write(owner_addr(kDevGranules - 1 - (k / 4) % 2), k % 8 ? 0x80000000u : 0u);
        break;
      case 1:
        tb.apb_write(extent_addr(k % kNumPorts, 40 + k), 0x80000000u | uint32_t(kDevGranules - 1));
        break;
      case 2:
        // port 1's second granule is revoked under its own traffic
        tb.apb_write(extent_addr(1, 1), 3u);
        revoked++;
        break;
      default:
        // The model takes a burst accepted before a grant completes as decoded with the old value,
        // while the specification allows either, so port 1 is idle when its granule comes back.
        traffic.pause_port(1, true);
        tb.run_until([&tb] { return tb.hosts[1]->idle(); }, 20000, "port 1 to go idle");
        tb.apb_write(extent_addr(1, 1), 0x80000000u | 3u);
        break;
    }
    if (!tb.apb_sync(20000)) break;
    traffic.pause_port(1, false);
    longest = std::max(longest, tb.apb_wait_max);
    if (tb.apb_wait_max) waited++;
    writes++;
    tb.run(uint64_t(tb.rng.range(100, 400)));
  }
  traffic.on = false;
  tb.drain();
  tb.on_cycle = nullptr;
  const uint64_t compared = read_back(tb, written);
  tb.check_counters();
  if (written.size() < 100) tb.fail("only " + std::to_string(written.size()) + " lines written");
  // Writes in flight at a revoke may or may not land, so a few of their lines stay open.
  if (10 * compared < 9 * written.size()) {
    tb.fail("only " + std::to_string(compared) + " of " + std::to_string(written.size()) +
            " read-back beats compared");
  }
  if (waited < uint64_t(writes) / 2) {
    tb.fail("only " + std::to_string(waited) + " of " + std::to_string(writes) + " fenced writes waited for a line");
  }
  if (traffic.hot_issued < 100) tb.fail("only " + std::to_string(traffic.hot_issued) + " hot lines issued");
  notes.push_back(std::to_string(writes) + " extent and owner writes with a hot PC (" + std::to_string(revoked) +
                  " revoking a granule in use), " + std::to_string(waited) + " waited, longest " +
                  std::to_string(longest) + " cycles; " + std::to_string(traffic.hot_issued) + " hot and " +
                  std::to_string(traffic.other_issued) + " other lines, " + std::to_string(compared) + " of " +
                  std::to_string(written.size()) + " written lines compared on read-back");
}

// RESET WITH A HOT PC
void test_router_hot_reset(TopBench& tb, std::vector<std::string>& notes) {
  int resets = 0;
  int64_t fewest_queued = kQueueDepth;
  std::vector<std::pair<int, uint64_t>> written;
  for (int round = 0; round < 4 && !tb.stalled; round++) {
    tb.power_up();
    Layout layout = tb.basic_layout(false);
    tb.program(layout);
    HotPcTraffic traffic(tb, hot_plan(), dv_seed("router_hot_reset", tb.seed + uint64_t(round)));
    if (!traffic.problem.empty()) {
      tb.fail(traffic.problem);
      return;
    }
    traffic.attach();
    if (round == 3) {
      keep_written(tb, written, [&traffic](int port, const TlmBurst& burst, uint64_t cycle) {
        traffic.count_write_resp(port, burst, cycle);
      });
    }
    tb.on_cycle = [&traffic] { traffic.cycle(); };
    traffic.on = true;
    tb.run(uint64_t(tb.rng.range(1500, 3500)));
    if (round == 3) {
      traffic.on = false;
      tb.drain();
      tb.on_cycle = nullptr;
      traffic.detach();
      break;
    }
    fewest_queued = std::min(fewest_queued, traffic.hot_writes_queued());
    tb.on_cycle = nullptr;
    traffic.detach();
    resets++;
  }

  const uint64_t compared = read_back(tb, written);
  tb.check_counters();
  if (2 * fewest_queued < kQueueDepth) {
    tb.fail("a reset found only " + std::to_string(fewest_queued) + " hot writes in the hot PC's queue of " +
            std::to_string(kQueueDepth));
  }
  if (written.size() < 100) tb.fail("only " + std::to_string(written.size()) + " lines written in the full round");
  if (compared < written.size()) {
    tb.fail("only " + std::to_string(compared) + " of " + std::to_string(written.size()) +
            " read-back beats compared");
  }
  notes.push_back(std::to_string(resets) + " resets with at least " + std::to_string(fewest_queued) +
                  " hot writes queued in the hot PC, then a full round, " + std::to_string(compared) + " of its " +
                  std::to_string(written.size()) + " written lines compared on read-back");
}

const ExtraTestRegistration registrations[] = {
    ExtraTest{"router_hot_pc", test_router_hot_pc, 3, true},
    ExtraTest{"router_hot_fence", test_router_hot_fence, 3, false},
    ExtraTest{"router_hot_reset", test_router_hot_reset, 3, false},
};

}  // namespace
