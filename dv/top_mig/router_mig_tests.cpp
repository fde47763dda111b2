#include <algorithm>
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

  const uint64_t reads_before = tb.tlm.checked_beats;
  const uint64_t hot_before = hot.hot_issued;
  MigRun run;
  start_migration(tb, run);
  wait_migration(tb, run, 200000);
  check_migration_done(tb, run, setup);
  const uint64_t reads_during = tb.tlm.checked_beats - reads_before;
  const uint64_t hot_during = hot.hot_issued - hot_before;
  tb.run(1000);
  hot.on = region.on = false;
  tb.drain();
  tb.on_cycle = nullptr;
  read_back_region(tb, setup);
  tb.check_counters();

  if (copies_hot == 0) tb.fail("no copy of the moving buckets reaches the hot PC");
  if (region.issued < 200) tb.fail("only " + text(region.issued) + " bursts to region 0");
  if (reads_during < 200) tb.fail("only " + text(reads_during) + " read beats checked during the migration");
  if (hot_during < 30) tb.fail("only " + text(hot_during) + " hot lines issued during the migration");
  notes.push_back(text(uint64_t(run.moving)) + " buckets in " + text(run.done_cycle - run.start_cycle) + " cycles, " +
                  text(uint64_t(copies_hot)) + " copies on the hot PC, " + text(hot_during) + " hot host lines and " +
                  text(reads_during) + " read beats checked during the migration, " + text(region.issued) +
                  " bursts to region 0");
}

const ExtraTestRegistration registrations[] = {
    ExtraTest{"router_hot_mig", test_router_hot_mig, 3, false},
};

}  // namespace
