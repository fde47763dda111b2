#include <algorithm>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "hot_pc.h"
#include "mig_helpers.h"

namespace {

std::string text(uint64_t value) { return std::to_string(value); }

// MIGRATION THROUGH A HOT PC
// The hot PC is the one the first moving bucket is copied from. Port 1 (and port 2 in the large
// build) keeps it full from its second granule while region 0 moves under port 0's random traffic, which meets the
// hot PC through the region's own lines. The copy rate cap is raised, so the engine's read and write channels
// meet the full PC too, and copies to other PCs must pass the ones that wait for it. Each line's
// fence waits for the hot heads in flight, so the region is small to keep the copy short.
void test_router_hot_mig(TopBench& tb, std::vector<std::string>& notes) {
  tb.power_up();
  MigSetup setup = mig_setup(tb, 11, false);
  tb.program(setup.layout);
  prefill_region(tb, setup, 2100);

  std::vector<int> moving;
  for (int k = 0; k < (kNumStacks > 1 ? 3 : 4); k++) moving.push_back(5 + 11 * k);
  std::vector<TlmEntry> staging = plan_move(tb, setup, moving);
  load_staging(tb, 0, staging, true);
  tb.apb_write(kRegMigRate, 128u | (4u << 16));
  tb.apb_sync();

  const SpecLocation first = spec_locate(tb.tlm.regs.cfg, region_line(moving[0], 0));
  HotPcPlan plan;
  plan.stack = first.stack;
  plan.pc = first.pc;
  plan.granules = {1};
  plan.read_load = 0.5;
  plan.write_load = kNumPorts > 2 ? 0.3 : 0.4;
  plan.read_spacing = 40;
  plan.ports_mask = kNumPorts > 2 ? 6 : 2;

  // copies whose old or new line sits on the hot PC
  TlmConfig after = tb.tlm.regs.cfg;
  for (int b : moving) after.table[0][b] = staging[size_t(b)];
  const int hot_pc = plan.stack * kPcsPerStack + plan.pc;
  int copies_hot = 0;
  for (int b : moving) {
    for (int o = 0; o < setup.bucket_lines(); o++) {
      const uint64_t line = region_line(b, uint64_t(o));
      if (spec_locate(tb.tlm.regs.cfg, line).global_pc() == hot_pc) copies_hot++;
      if (spec_locate(after, line).global_pc() == hot_pc) copies_hot++;
    }
  }

  HotPcTraffic hot(tb, plan, dv_seed("router_hot_mig", tb.seed));
  if (!hot.problem.empty()) {
    tb.fail(hot.problem);
    return;
  }
  RegionTraffic region(tb, setup, dv_seed("router_hot_mig_region", tb.seed));
  region.max_outstanding = 40;
  for (auto& host : tb.hosts) host->knobs.rready = host->knobs.bready = 0.9;
  tb.on_cycle = [&hot, &region] {
    hot.cycle();
    region.cycle();
  };
  hot.on = region.on = true;
  tb.run(1500);

  const uint64_t reads_before = tb.tlm.beats.compared;
  const uint64_t hot_before = hot.hot_issued;
  MigRun run;
  start_migration(tb, run);
  wait_migration(tb, run, 200000);
  check_migration_done(tb, run, setup);
  const uint64_t reads_during = tb.tlm.beats.compared - reads_before;
  const uint64_t hot_during = hot.hot_issued - hot_before;
  tb.run(1000);
  hot.on = region.on = false;
  tb.drain();
  tb.on_cycle = nullptr;
  read_back_region(tb, setup);
  tb.check_counters();

  if (copies_hot == 0) tb.fail("no copy of the moving buckets reaches the hot PC");
  if (region.issued < 200) tb.fail("only " + text(region.issued) + " bursts to region 0");
  if (reads_during < 200) tb.fail("only " + text(reads_during) + " read beats compared during the migration");
  if (hot_during < 30) tb.fail("only " + text(hot_during) + " hot lines issued during the migration");
  notes.push_back(text(uint64_t(run.moving)) + " buckets in " + text(run.done_cycle - run.start_cycle) + " cycles, " +
                  text(uint64_t(copies_hot)) + " copies on the hot PC, " + text(hot_during) + " hot host lines and " +
                  text(reads_during) + " read beats compared during the migration, " + text(region.issued) +
                  " bursts to region 0");
}

// COPY READ PAST A FULL PC
// Region 0 starts 15 lines into a 16-line column group on every stack, so offset 0 of a bucket is
// the last column of one PC and offsets 1 to 16 fill the next. The moving buckets are those whose
// offset 0 is the only line on the hot PC. Port 1 holds that PC full with writes to one bank, each
// at a row of its own, and sends a write only once the last one has its B, so at most one hot
// write is in flight and the copy fences seldom find a hot write of their epoch to wait for.
struct CopyLine {
  int bucket = 0;  // index into the moving buckets
  int offset = 0;
  uint64_t read_cycle = 0;  // first RD at its old location, 0 before
  bool passed = false;
};

struct HeadWait {
  uint64_t first_pass = 0;
  uint64_t deadline = 0;  // the offset 0 copy read must be queued by then
  int frees = 0;
  int passes = 0;
};

uint64_t location_key(int pc, int bank, int row, int col) {
  return ((uint64_t(pc) * 16 + uint64_t(bank)) * 32768 + uint64_t(row)) * 16 + uint64_t(col);
}

void test_router_mig_read_pass(TopBench& tb, std::vector<std::string>& notes) {
  const int stack = 0;
  const uint64_t free_lag = 3;   // a queue entry leaves at most this long before its command shows
  const uint64_t admit_lag = 4;  // credit return and router

  // tWR is raised so that the hot bank frees at most one entry in 58 cycles, which leaves time to
  // see a passing copy read issued before the next one. The one-stack build gets a budget of 128
  // slots, so it needs no dummy buckets.
  tb.power_up([&tb] { tb.apb_write(kRegTimWr, 40); });
  MigSetup setup = mig_setup(tb, 12, false, std::vector<int>(kNumStacks, kNumStacks > 1 ? 64 : 128));
  setup.dummy.clear();
  for (int s = 0; s < kNumStacks; s++) setup.layout.regions[0].stack_base[s] = 15;
  tb.program(setup.layout);
  prefill_region(tb, setup, 3300);
  const TlmConfig& cfg = tb.tlm.regs.cfg;
  const int lines = setup.bucket_lines();

  // HOT PC AND MOVING BUCKETS
  std::map<int, std::vector<int>> alone_on;
  for (int b = 0; b < kTableEntries; b++) {
    if (cfg.table[0][b].stack != stack) continue;
    const int first = spec_locate(cfg, region_line(b, 0)).global_pc();
    bool alone = true;
    for (int o = 1; o < lines; o++) {
      alone = alone && spec_locate(cfg, region_line(b, uint64_t(o))).global_pc() != first;
    }
    if (alone) alone_on[first].push_back(b);
  }
  size_t most = 0;
  for (const auto& entry : alone_on) most = std::max(most, entry.second.size());
  std::vector<int> candidates;
  for (const auto& entry : alone_on) {
    if (entry.second.size() == most) candidates.push_back(entry.first);
  }
  if (most < 2) {
    tb.fail("fewer than two buckets have offset 0 alone on one PC");
    return;
  }
  const int hot_pc = candidates[tb.rng.below(candidates.size())];
  const int hot_local = hot_pc - stack * kPcsPerStack;
  const std::vector<int> moving(alone_on[hot_pc].begin(), alone_on[hot_pc].begin() + std::min<size_t>(most, 4));
  std::set<int> copy_banks;
  for (int b : moving) copy_banks.insert(spec_locate(cfg, region_line(b, 0)).bank);
  int hot_bank = 0;
  while (copy_banks.count(hot_bank)) hot_bank++;

  // The one-stack build moves within the stack, to slots whose lines all avoid the hot PC.
  std::vector<TlmEntry> targets;
  if (kNumStacks == 1) {
    TlmConfig trial = cfg;
    for (int slot : unused_slots(cfg, 0, stack)) {
      if (targets.size() == moving.size()) break;
      const int b = moving[targets.size()];
      trial.table[0][b] = {stack, slot};
      bool clear = true;
      for (int o = 0; o < lines; o++) {
        clear = clear && spec_locate(trial, region_line(b, uint64_t(o))).global_pc() != hot_pc;
      }
      if (clear) targets.push_back({stack, slot});
    }
  }
  const std::vector<TlmEntry> staging = plan_move(tb, setup, moving, targets);
  load_staging(tb, 0, staging, true);
  tb.apb_write(kRegMigRate, 128u | (4u << 16));
  tb.apb_sync();

  TlmConfig after = cfg;
  for (int b : moving) after.table[0][b] = staging[size_t(b)];
  std::vector<CopyLine> copies;
  std::map<uint64_t, size_t> old_at;
  std::set<int> quiet;
  for (size_t k = 0; k < moving.size(); k++) {
    for (int o = 0; o < lines; o++) {
      const uint64_t line = region_line(moving[k], uint64_t(o));
      const SpecLocation old_loc = spec_locate(cfg, line);
      old_at[location_key(old_loc.global_pc(), old_loc.bank, old_loc.row, old_loc.col)] = copies.size();
      copies.push_back({int(k), o});
      quiet.insert(old_loc.global_pc());
      if (spec_locate(after, line).global_pc() == hot_pc) tb.fail("a copy write targets the hot PC");
    }
  }

  // TRAFFIC
  std::vector<uint64_t> hot_lines;
  std::set<int> rows;
  for (uint64_t line = 0; line < (uint64_t(1) << 19) && hot_lines.size() < 256; line++) {
    const uint64_t addr = tb.host_addr(1, 1, line);
    const SpecLocation loc = spec_locate(cfg, cfg.device_line(1, addr));
    if (!loc.valid || loc.global_pc() != hot_pc || loc.bank != hot_bank) continue;
    if (rows.insert(loc.row).second) hot_lines.push_back(addr);
  }
  if (hot_lines.size() < 32) {
    tb.fail("only " + text(hot_lines.size()) + " rows of the hot bank for port 1");
    return;
  }

  // Port 0 stays off the moving buckets, so every RD at an old location is a copy read. Host
  // traffic also keeps off the PCs of the copy reads, so that a copy read that passes is issued
  // at once, and off the hot lane, whose write pool the hot writes fill in the large build.
  for (int p = hot_local % 8; p < kPcsPerStack; p += 8) quiet.insert(stack * kPcsPerStack + p);
  const std::set<int> moving_set(moving.begin(), moving.end());
  RegionTraffic region(tb, setup, dv_seed("router_mig_read_pass_region", tb.seed));
  region.leave_out([&](uint64_t line) {
    return moving_set.count(bucket_of(line)) != 0 || quiet.count(spec_locate(cfg, line).global_pc()) != 0;
  });

  // ports 2 and 3 of the large build
  DvRandom other_rng(dv_seed("router_mig_read_pass_other", tb.seed));
  std::vector<uint64_t> other_lines[kNumPorts];
  for (int p = 2; p < kNumPorts; p++) {
    while (other_lines[p].size() < 4096) {
      const uint64_t addr = tb.host_addr(p, int(other_rng.below(2)), other_rng.below(uint64_t(1) << kGranLineW));
      const SpecLocation loc = spec_locate(cfg, cfg.device_line(p, addr));
      if (loc.valid && !quiet.count(loc.global_pc())) other_lines[p].push_back(addr);
    }
  }

  // WATCH
  AxiHostAgent& writer = *tb.hosts[1];
  uint64_t hot_issued = 0, hot_b = 0, hot_wr = 0, stray = 0, full_cycles = 0, watched_cycles = 0;
  uint64_t b_history[8] = {};
  size_t next_hot = 0;
  bool hot_on = false, watching = false, full = false;
  std::string late;
  std::vector<HeadWait> heads(moving.size());
  writer.on_write_resp = [&hot_b](const TlmBurst&, int, uint64_t) { hot_b++; };

  tb.on_cycle = [&] {
    region.cycle();
    if (!tb.rst_n) return;
    for (int p = 2; p < kNumPorts && hot_on; p++) {
      AxiHostAgent& host = *tb.hosts[size_t(p)];
      if (host.outstanding() + host.queued_reads() + host.queued_writes() >= 8 || !other_rng.chance(0.3)) continue;
      AxiBurst b = line_burst(other_lines[p][other_rng.below(other_lines[p].size())], uint32_t(other_rng.below(4)));
      if (other_rng.chance(0.5)) {
        host.queue_read(b);
      } else {
        host.queue_write(b, host.random_beats(b, 0.9));
      }
    }
    if (hot_on && hot_issued == hot_b && writer.queued_writes() == 0) {
      AxiBurst w = line_burst(hot_lines[next_hot++ % hot_lines.size()], 7);
      writer.queue_write(w, writer.random_beats(w, 1.0));
      hot_issued++;
    }

    // commands registered at the last edge
    const uint64_t now = tb.cycle - 1;
    bool hot_free = false;
    for (int g = 0; g < kNumPcs; g++) {
      if (!get_bits(tb.dut->hbm_col_valid, g, 1)) continue;
      const bool write = get_bits(tb.dut->hbm_col_write, g, 1);
      const int bank = int(get_bits(tb.dut->hbm_col_bank, g * 4, 4));
      const int col = int(get_bits(tb.dut->hbm_col_addr, g * 4, 4));
      bool copy = false;
      if (!write && watching) {
        const auto it = old_at.find(location_key(g, bank, tb.pcs[size_t(g)]->open_row(bank), col));
        if (it != old_at.end()) {
          copy = true;
          if (!copies[it->second].read_cycle) copies[it->second].read_cycle = now;
        }
      }
      if (g != hot_pc) continue;
      if (write && bank == hot_bank) {
        hot_wr++;
        hot_free = true;
      } else if (!copy && watching) {
        stray++;
      }
    }

    // The hot PC held its queue depth of hot writes free_lag cycles ago, so no copy read was queued.
    b_history[now % 8] = hot_b;
    full = now >= free_lag && b_history[(now - free_lag) % 8] >= hot_wr + uint64_t(kQueueDepth);
    if (!watching) return;
    watched_cycles++;
    if (full) full_cycles++;

    // A copy read issued on another PC before that cycle was admitted while the offset 0 copy read,
    // ahead of it in the engine's read channel, had not been. From then on only port 1's write
    // channel competes with the waiting head for the hot PC, so round robin queues the head by the
    // second entry the PC frees.
    for (size_t k = 0; k < moving.size(); k++) {
      if (copies[k * size_t(lines)].read_cycle) continue;
      HeadWait& head = heads[k];
      if (full) {
        for (int o = 1; o < lines; o++) {
          CopyLine& c = copies[k * size_t(lines) + size_t(o)];
          if (!c.read_cycle || c.passed || c.read_cycle + free_lag > now) continue;
          c.passed = true;
          head.passes++;
          if (!head.first_pass) head.first_pass = now;
        }
        if (head.deadline && now >= head.deadline + free_lag && late.empty()) {
          late = "the copy read of bucket " + text(uint64_t(moving[k])) + " offset 0 was not queued at cycle " +
                 text(now - free_lag) + ", past its bound at cycle " + text(head.deadline);
        }
      }
      if (head.first_pass && hot_free && now > head.first_pass && ++head.frees == 2) head.deadline = now + admit_lag;
    }
  };

  hot_on = region.on = true;
  tb.run_until([&full] { return full; }, 5000, "the hot PC to fill");
  tb.run(500);

  MigRun run;
  const uint64_t bursts_before = region.issued;
  const uint64_t beats_before = tb.tlm.beats.compared;
  start_migration(tb, run);
  watching = true;
  wait_migration(tb, run, 200000);
  watching = false;
  const uint64_t bursts_during = region.issued - bursts_before;
  const uint64_t beats_during = tb.tlm.beats.compared - beats_before;
  check_migration_done(tb, run, setup);
  tb.run(500);
  hot_on = region.on = false;
  tb.drain();
  tb.on_cycle = nullptr;
  writer.on_write_resp = nullptr;
  read_back_region(tb, setup);
  tb.check_counters();

  // RESULTS
  if (!late.empty()) tb.fail(late);
  if (stray) tb.fail(text(stray) + " column commands on the hot PC that are neither hot writes nor copy reads");
  if (2 * full_cycles < watched_cycles) {
    tb.fail("the hot PC was full in only " + text(full_cycles) + " of " + text(watched_cycles) +
            " cycles of the migration");
  }
  if (bursts_during < 200) tb.fail("only " + text(bursts_during) + " bursts to region 0 during the migration");
  if (beats_during < 100) tb.fail("only " + text(beats_during) + " read beats compared during the migration");

  // Each line starts only once the line four below it is done, so its copy read follows the RD of
  // that line, and at most three copy reads can pass one that waits.
  size_t passed_buckets = 0;
  std::string figure;
  for (size_t k = 0; k < moving.size(); k++) {
    for (int o = 0; o < lines; o++) {
      const CopyLine& c = copies[k * size_t(lines) + size_t(o)];
      if (!c.read_cycle) {
        tb.fail("no copy read seen for bucket " + text(uint64_t(moving[k])) + " offset " + text(uint64_t(o)));
        break;
      }
      if (o >= 4 && c.read_cycle <= copies[k * size_t(lines) + size_t(o - 4)].read_cycle) {
        tb.fail("the copy read of bucket " + text(uint64_t(moving[k])) + " offset " + text(uint64_t(o)) +
                " came before that of offset " + text(uint64_t(o - 4)));
      }
    }
    if (heads[k].passes) passed_buckets++;
    figure += " " + text(uint64_t(heads[k].passes));
  }

  // A refresh of a passing copy read's bank can hold its RD past the next free entry, so not
  // every bucket shows its pass.
  if (2 * passed_buckets < moving.size()) {
    tb.fail("a copy read on another PC was issued while the offset 0 copy read waited at the full PC in only " +
            text(passed_buckets) + " of " + text(moving.size()) + " buckets");
  }
  notes.push_back("hot PC " + text(uint64_t(hot_pc)) + " bank " + text(uint64_t(hot_bank)) + ", " +
                  text(uint64_t(run.moving)) + " buckets in " + text(run.done_cycle - run.start_cycle) +
                  " cycles, copy reads past the waiting one per bucket" + figure + ", hot PC full in " +
                  text(full_cycles) + " of " + text(watched_cycles) + " cycles, " + text(hot_wr) + " hot writes, " +
                  text(bursts_during) + " bursts to region 0 and " + text(beats_during) +
                  " read beats compared during the migration");
}

const ExtraTestRegistration registrations[] = {
    ExtraTest{"router_hot_mig", test_router_hot_mig, 3, false},
    ExtraTest{"router_mig_read_pass", test_router_mig_read_pass, 3, false},
};

}  // namespace
