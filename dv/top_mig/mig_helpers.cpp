#include "mig_helpers.h"

#include <algorithm>
#include <cstring>

// LAYOUT
MigSetup mig_setup(TopBench& tb, int size_log2, bool only_region0, const std::vector<int>& budget) {
  MigSetup setup;
  setup.size_log2 = size_log2;
  setup.layout = tb.basic_layout(false);
  if (only_region0) setup.layout.regions.resize(1);
  LayoutRegion& region = setup.layout.regions[0];
  region.size_log2 = size_log2;
  int count[kNumStacks] = {};
  for (int s = 0; s < kNumStacks; s++) {
    region.stack_base[s] = 0;
    region.budget[s] = budget.empty() ? 64 : budget[size_t(s)];
  }
  if (kNumStacks > 1) {
    for (int i = 0; i < kTableEntries; i++) region.table[i] = {i % kNumStacks, i / kNumStacks};
  } else {
    for (int i = 0; i < kTableEntries; i++) region.table[i] = {0, i};
    setup.dummy = {60, 61, 62, 63};
  }
  for (int i = 0; i < kTableEntries; i++) count[region.table[i].stack]++;
  for (int s = 0; s < kNumStacks; s++) region.home[s] = count[s];
  return setup;
}

AxiBurst line_burst(uint64_t addr, uint32_t id) {
  AxiBurst b;
  b.addr = addr;
  b.id = id;
  b.len = 0;
  b.size = 6;
  b.burst = AXI_INCR;
  return b;
}

std::vector<TlmWriteBeat> salted_beats(const AxiBurst& burst, uint32_t salt, uint64_t strobe_pattern) {
  std::vector<TlmWriteBeat> beats(size_t(burst.beats()));
  for (int i = 0; i < burst.beats(); i++) {
    TlmWriteBeat& beat = beats[size_t(i)];
    for (int byte = 0; byte < 64; byte++) {
      beat.data[byte] = uint8_t((salt * 0x9Du) ^ (salt >> 8) ^ uint32_t(i * 13) ^ uint32_t(byte * 7));
    }
    int low, high;
    axi_beat_lanes(burst, i, low, high);
    high = std::min(high, 63);
    beat.strb = 0;
    for (int lane = low; lane <= high; lane++) beat.strb |= uint64_t(1) << lane;
    beat.strb &= strobe_pattern;
  }
  return beats;
}

uint32_t raw_read(TopBench& tb, uint32_t addr) {
  uint32_t value = 0;
  ApbOp op;
  op.addr = addr;
  op.done = [&value](uint32_t prdata, bool, uint64_t) { value = prdata; };
  tb.apb.queue(op);
  tb.apb_sync();
  return value;
}

bool raw_write(TopBench& tb, uint32_t addr, uint32_t data) {
  bool slverr = false;
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.done = [&slverr](uint32_t, bool error, uint64_t) { slverr = error; };
  tb.apb.queue(op);
  tb.apb_sync();
  return slverr;
}

// TRAFFIC
RegionTraffic::RegionTraffic(TopBench& tb, const MigSetup& setup, uint64_t seed)
    : tb_(tb), setup_(setup), rng_(seed) {
  std::vector<int> all;
  for (int b = 0; b < kTableEntries; b++) all.push_back(b);
  restrict_to(all);
}

void RegionTraffic::restrict_to(const std::vector<int>& buckets) {
  lines_.clear();
  for (int b : buckets) {
    if (setup_.dummy.count(b)) continue;
    for (int o = 0; o < setup_.bucket_lines(); o++) lines_.push_back(region_line(b, uint64_t(o)));
  }
}

void RegionTraffic::leave_out(const std::function<bool(uint64_t)>& skip) {
  lines_.erase(std::remove_if(lines_.begin(), lines_.end(), skip), lines_.end());
}

AxiBurst RegionTraffic::random_line_burst(uint64_t line) {
  AxiBurst b = line_burst(line_addr(line), uint32_t(rng_.below(4)));
  const uint64_t pick = rng_.below(10);
  if (pick < 5) return b;
  if (pick < 7) {
    // narrow INCR inside the line
    b.size = int(rng_.range(0, 5));
    const int bytes = 1 << b.size;
    const int start = int(rng_.below(uint64_t(64 / bytes)));
    b.addr += uint64_t(start * bytes);
    b.len = int(rng_.below(uint64_t(64 / bytes - start)));
    return b;
  }
  if (pick < 9) {
    // WRAP that stays in the line
    b.burst = AXI_WRAP;
    b.size = int(rng_.range(0, 4));
    const int lens[4] = {1, 3, 7, 15};
    b.len = lens[rng_.below(4)];
    while ((b.len + 1) << b.size > 64) b.len = b.len / 2;
    if (b.len < 1) b.len = 1;
    const int bytes = 1 << b.size;
    b.addr += uint64_t(int(rng_.below(uint64_t(64 / bytes))) * bytes);
    return b;
  }
  b.burst = AXI_FIXED;
  b.len = int(rng_.range(1, 3));
  return b;
}

void RegionTraffic::cycle() {
  if (!on || !tb_.rst_n || lines_.empty()) return;
  AxiHostAgent& host = *tb_.hosts[0];
  while (int(host.outstanding() + host.queued_reads() + host.queued_writes()) < max_outstanding &&
         host.queued_reads() + host.queued_writes() < 3) {
    const uint64_t line = lines_[rng_.below(lines_.size())];
    AxiBurst b = random_line_burst(line);
    if (rng_.chance(read_share)) {
      host.queue_read(b);
    } else {
      host.queue_write(b, host.random_beats(b, rng_.chance(0.5) ? 1.0 : 0.6));
    }
    issued++;
  }
}

void prefill_region(TopBench& tb, const MigSetup& setup, uint32_t salt) {
  AxiHostAgent& host = *tb.hosts[0];
  if (setup.dummy.empty()) {
    for (uint64_t page = 0; page < setup.lines() / 64; page++) {
      AxiBurst b = line_burst(line_addr(page * 64), uint32_t(page % 4));
      b.len = 63;
      host.queue_write(b, salted_beats(b, salt + uint32_t(page), ~uint64_t(0)));
    }
  } else {
    for (uint64_t line = 0; line < setup.lines(); line++) {
      if (setup.dummy.count(bucket_of(line))) continue;
      AxiBurst b = line_burst(line_addr(line), uint32_t(line % 4));
      host.queue_write(b, salted_beats(b, salt + uint32_t(line), ~uint64_t(0)));
    }
  }
  tb.drain(400000);
}

void read_back_region(TopBench& tb, const MigSetup& setup) {
  const uint64_t bytes_before = tb.tlm.checked_bytes;
  AxiHostAgent& host = *tb.hosts[0];
  uint64_t lines = 0;
  if (setup.dummy.empty()) {
    for (uint64_t page = 0; page < setup.lines() / 64; page++) {
      AxiBurst b = line_burst(line_addr(page * 64), uint32_t(page % 4));
      b.len = 63;
      host.queue_read(b);
      lines += 64;
    }
  } else {
    for (uint64_t line = 0; line < setup.lines(); line++) {
      if (setup.dummy.count(bucket_of(line))) continue;
      host.queue_read(line_burst(line_addr(line), uint32_t(line % 4)));
      lines++;
    }
  }
  tb.drain(400000);
  const uint64_t checked = tb.tlm.checked_bytes - bytes_before;
  if (checked < lines * 64) {
    tb.fail("region read-back checked " + std::to_string(checked) + " bytes of " + std::to_string(lines * 64));
  }
}

void read_back_buckets(TopBench& tb, const MigSetup& setup, const std::vector<int>& buckets) {
  AxiHostAgent& host = *tb.hosts[0];
  for (int b : buckets) {
    for (int o = 0; o < setup.bucket_lines(); o++) {
      host.queue_read(line_burst(line_addr(region_line(b, uint64_t(o))), uint32_t(o % 4)));
    }
  }
  tb.drain(400000);
}

// MIGRATION CONTROL
int moving_buckets(const TlmConfig& cfg, int region, const std::vector<TlmEntry>& staging) {
  int moving = 0;
  for (int i = 0; i < kTableEntries; i++) {
    if (!same_entry(staging[size_t(i)], cfg.table[region][i])) moving++;
  }
  return moving;
}

void load_staging(TopBench& tb, int region, const std::vector<TlmEntry>& staging, bool every_entry) {
  if (every_entry || tb.tlm.regs.cfg.mig_region != region) tb.apb_write(kRegMigRegion, uint32_t(region));
  for (int i = 0; i < kTableEntries; i++) {
    if (every_entry || !same_entry(staging[size_t(i)], tb.tlm.regs.cfg.staging[i])) {
      tb.apb_write(staging_addr(i), entry_word(staging[size_t(i)]));
    }
  }
  tb.apb_sync();
}

void start_migration(TopBench& tb, MigRun& run, bool expect_start) {
  const TlmConfig& cfg = tb.tlm.regs.cfg;
  run.region = cfg.mig_region;
  run.staging.assign(cfg.staging, cfg.staging + kTableEntries);
  run.moving = moving_buckets(cfg, run.region, run.staging);
  run.result = tb.tlm.regs.start_result();
  if (expect_start != (run.result == 0)) {
    tb.fail("the register model gives start result " + std::to_string(run.result) + " where the test expects " +
            (expect_start ? "an accepted start" : "a refusal"));
  }
  tb.apb_write(kRegIntStatus, 0xF);
  tb.apb_sync();
  run.lines_before = raw_read(tb, kRegMigLines);
  tb.apb_write(kRegMigCtrl, 1);
  run.start_cycle = tb.cycle + 1;
  tb.apb_sync();
  if (expect_start) tb.tlm.regs.mig_busy = 1;
}

bool wait_migration(TopBench& tb, MigRun& run, uint64_t limit, uint64_t poll_gap) {
  tb.run(8);
  while (tb.ok()) {
    const uint32_t status = raw_read(tb, kRegMigStatus);
    if (!(status & 1)) break;
    if (tb.cycle - run.start_cycle > limit) {
      tb.fail("migration still busy " + std::to_string(tb.cycle - run.start_cycle) + " cycles after its start");
      return false;
    }
    tb.run(poll_gap);
  }
  run.done_cycle = tb.cycle;
  tb.tlm.regs.mig_busy = 0;
  for (int i = 0; i < kTableEntries; i++) tb.tlm.regs.cfg.table[run.region][i] = run.staging[size_t(i)];
  return tb.ok();
}

void check_migration_done(TopBench& tb, const MigRun& run, const MigSetup& setup) {
  tb.apb_read(kRegMigStatus, [&tb](uint32_t v) {
    if (v & 7) tb.fail("MIG_STATUS " + std::to_string(v) + " after an accepted migration finished");
  });
  tb.apb_read(kRegIntStatus, [&tb](uint32_t v) {
    if (!(v & 2)) tb.fail("INT_STATUS[1] clear after the migration finished");
    if (v & 4) tb.fail("INT_STATUS[2] set after an accepted start");
  });
  const uint32_t expected = run.lines_before + uint32_t(run.moving * setup.bucket_lines());
  tb.apb_read(kRegMigLines, [&tb, expected, run](uint32_t v) {
    if (v != expected) {
      tb.fail("CNT_MIG_LINES grew by " + std::to_string(v - run.lines_before) + ", expected " +
              std::to_string(expected - run.lines_before));
    }
  });
  for (int i = 0; i < kTableEntries; i++) tb.apb_read(table_addr(run.region, i));
  for (int i = 0; i < kTableEntries; i++) tb.apb_read(staging_addr(i));
  tb.apb_sync();
}

void check_start_refused(TopBench& tb, const MigRun& run, int code) {
  if (code != run.result) {
    tb.fail("the test expects result " + std::to_string(code) + " where the register model gives " +
            std::to_string(run.result));
  }
  // The start check reads the staging table one entry per cycle, so busy stays set while it runs
  // even for a start that is refused. The result is read once busy has cleared.
  const uint64_t start = tb.cycle;
  tb.run(8);
  while (tb.ok() && (raw_read(tb, kRegMigStatus) & 1)) {
    if (tb.cycle - start > 200) {
      tb.fail("MIG_STATUS busy 200 cycles after a start that must be refused");
      break;
    }
    tb.run(4);
  }
  tb.apb_read(kRegMigStatus, [&tb, code](uint32_t v) {
    if (v & 1) tb.fail("MIG_STATUS busy after a start that must be refused");
    if (int((v >> 1) & 3) != code) {
      tb.fail("MIG_STATUS[2:1] = " + std::to_string((v >> 1) & 3) + " after a refused start, expected " +
              std::to_string(code));
    }
  });
  tb.apb_read(kRegIntStatus, [&tb](uint32_t v) {
    if (!(v & 4)) tb.fail("INT_STATUS[2] clear after a refused start");
    if (v & 2) tb.fail("INT_STATUS[1] set after a refused start");
  });
  const uint32_t before = run.lines_before;
  tb.apb_read(kRegMigLines, [&tb, before](uint32_t v) {
    if (v != before) tb.fail("CNT_MIG_LINES moved after a refused start");
  });
  for (int i = 0; i < kTableEntries; i++) tb.apb_read(table_addr(run.region, i));
  tb.apb_sync();
}

std::vector<int> unused_slots(const TlmConfig& cfg, int region, int stack) {
  std::vector<bool> used(kSlotsPerStack, false);
  for (int i = 0; i < kTableEntries; i++) {
    if (cfg.table[region][i].stack == stack) used[size_t(cfg.table[region][i].slot)] = true;
  }
  std::vector<int> free;
  for (int s = 0; s < cfg.region_stack[region][stack].budget && s < kSlotsPerStack; s++) {
    if (!used[size_t(s)]) free.push_back(s);
  }
  return free;
}

void make_room(TopBench& tb, MigSetup& setup, const std::vector<int>& moving) {
  if (setup.dummy.empty()) return;
  TlmConfig& cfg = tb.tlm.regs.cfg;
  const std::vector<int> dummies(setup.dummy.begin(), setup.dummy.end());
  if (moving.size() > dummies.size()) {
    tb.fail("more moving buckets than dummy buckets");
    return;
  }

  // paired dummies sit on the slot of their moving bucket, the others each alone on a slot no
  // real bucket uses
  const int slots = std::min(cfg.region_stack[0][0].budget, kSlotsPerStack);
  std::vector<bool> real(kSlotsPerStack, false), taken(kSlotsPerStack, false);
  for (int i = 0; i < kTableEntries; i++) {
    if (!setup.dummy.count(i)) real[size_t(cfg.table[0][i].slot)] = true;
  }
  std::vector<int> desired(dummies.size(), -1);
  for (size_t j = 0; j < moving.size(); j++) desired[j] = cfg.table[0][moving[j]].slot;
  for (size_t j = moving.size(); j < dummies.size(); j++) {
    const int own = cfg.table[0][dummies[j]].slot;
    if (!real[size_t(own)] && !taken[size_t(own)]) {
      desired[j] = own;
    } else {
      for (int slot = 0; slot < slots && desired[j] < 0; slot++) {
        if (!real[size_t(slot)] && !taken[size_t(slot)]) desired[j] = slot;
      }
    }
    taken[size_t(desired[j])] = true;
  }

  bool disabled = false;
  for (size_t j = 0; j < dummies.size(); j++) {
    if (cfg.table[0][dummies[j]].slot == desired[j]) continue;
    if (!disabled) tb.apb_write(region_cfg_addr(0), uint32_t(setup.size_log2) << 8);
    disabled = true;
    tb.apb_write(table_addr(0, dummies[j]), uint32_t(desired[j]));
    tb.apb_write(staging_addr(dummies[j]), uint32_t(desired[j]));
  }
  if (disabled) tb.apb_write(region_cfg_addr(0), 1u | (uint32_t(setup.size_log2) << 8));
  tb.apb_sync();
}

std::vector<TlmEntry> plan_move(TopBench& tb, MigSetup& setup, const std::vector<int>& buckets,
                                const std::vector<TlmEntry>& targets) {
  make_room(tb, setup, buckets);
  const TlmConfig& cfg = tb.tlm.regs.cfg;
  std::vector<TlmEntry> staging(cfg.table[0], cfg.table[0] + kTableEntries);
  std::vector<TlmEntry> used;
  for (size_t k = 0; k < buckets.size(); k++) {
    const int b = buckets[k];
    TlmEntry target = {-1, -1};
    if (k < targets.size()) {
      target = targets[k];
    } else {
      const int stack = (cfg.table[0][b].stack + 1) % kNumStacks;
      for (int slot : unused_slots(cfg, 0, stack)) {
        bool clash = false;
        for (const TlmEntry& e : used) clash = clash || same_entry(e, {stack, slot});
        if (!clash) {
          target = {stack, slot};
          break;
        }
      }
    }
    if (target.slot < 0) {
      tb.fail("no free slot for bucket " + std::to_string(b));
      return staging;
    }
    used.push_back(target);
    staging[size_t(b)] = target;
  }
  return staging;
}
