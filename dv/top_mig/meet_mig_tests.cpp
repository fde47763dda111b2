#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

#include "mig_helpers.h"

namespace {

std::string text(uint64_t value) { return std::to_string(value); }

std::string around(uint64_t edge, uint64_t w) {
  const int64_t d = int64_t(edge) - int64_t(w);
  return "w " + std::string(d < 0 ? "- " : "+ ") + std::to_string(d < 0 ? -d : d);
}

// EDGES AT THE END OF A MIGRATION
// Edge w, the swap, is not seen at the ports, so every run below starts from the same seed with
// the same stimulus and differs only in its register accesses near the end, which change nothing
// before busy clears. TABLE reads back to back, with both parities, give w: a read whose setup phase
// ends at edge w + 1 is the first to return the new entry. MIG_STATUS and INT_STATUS reads give the
// busy clear and bit 1 the same way. Each write kind then runs twice with accesses ending at every
// other edge, so together they end at every edge from w - 1 to w + 4. The column commands of every
// run must fall on the same edges as those of the first, or the runs did not replay.
const int kBucket = 5;

enum EndKind { PROBE_NONE, PROBE_STAGING, PROBE_MIG_REGION, PROBE_MIG_CTRL, PROBE_REGION_CFG, PROBE_TABLE };
const char* kKindName[] = {"none", "STAGING", "MIG_REGION", "MIG_CTRL", "REGION_CFG", "TABLE"};

struct EndPlan {
  bool disabled = false;  // MIG_REGION disabled through the migration
  uint32_t poll = 0;      // register read back to back, 0 for a write run
  int parity = 0;
  EndKind kind = PROBE_NONE;
  uint64_t w = 0;
};

struct EndResult {
  uint64_t first_seen = 0;  // setup edge of the first read with the new value
  bool odd_value = false;
  uint64_t column_sum = 0;  // sum of the edges of every column command
  uint64_t columns = 0;
  std::vector<std::pair<uint64_t, bool>> probes;  // access end edge and PSLVERR
  uint32_t after = 0, expected_after = 0, status_after = 0;
};

EndResult end_run(TopBench& parent, const EndPlan& plan) {
  EndResult result;
  TopBench tb(parent.name, parent.seed);
  tb.power_up();
  MigSetup setup = mig_setup(tb, 10, true);
  tb.program(setup.layout);
  tb.apb_write(kRegMigRate, 1023u | (15u << 16));
  const std::vector<TlmEntry> staging = plan_move(tb, setup, {kBucket});
  load_staging(tb, 0, staging, true);
  if (plan.disabled) tb.apb_write(region_cfg_addr(0), uint32_t(setup.size_log2) << 8);
  tb.apb_sync();
  const uint32_t old_word = entry_word(tb.tlm.regs.cfg.table[0][kBucket]);
  const uint32_t new_word = entry_word(staging[kBucket]);
  MigRun run;
  start_migration(tb, run);

  // write of the kind, and the value it leaves once taken
  uint32_t addr = 0, data = 0, readback = 0;
  switch (plan.kind) {
    case PROBE_STAGING:
      addr = staging_addr(9);
      data = readback = 63;
      break;
    case PROBE_MIG_REGION:
      addr = kRegMigRegion;
      data = readback = 1;
      break;
    case PROBE_MIG_CTRL:
      addr = kRegMigCtrl;
      data = 1;
      break;
    case PROBE_REGION_CFG:
      addr = region_cfg_addr(0);
      data = readback = (uint32_t(setup.size_log2) << 8) | (plan.disabled ? 1u : 0u);
      break;
    case PROBE_TABLE:
      addr = table_addr(0, 9);
      data = readback = 62;
      break;
    default:
      break;
  }
  result.expected_after = readback;

  const uint64_t poll_from = tb.cycle + uint64_t(plan.parity);
  const uint64_t limit = tb.cycle + 20000;
  uint64_t found_at = 0;
  uint64_t columns_before = 0;
  while (tb.cycle < limit && !tb.stalled) {
    if (plan.poll && tb.apb.idle() && tb.cycle >= poll_from && !found_at) {
      ApbOp op;
      op.addr = plan.poll;
      op.done = [&result, &plan, old_word, new_word](uint32_t value, bool, uint64_t at) {
        if (result.first_seen) return;
        bool seen = false;
        if (plan.poll == kRegMigStatus) {
          seen = !(value & 1);
        } else if (plan.poll == kRegIntStatus) {
          seen = (value & 2) != 0;
        } else {
          seen = value == new_word;
          if (!seen && value != old_word) result.odd_value = true;
        }
        if (seen) result.first_seen = at - 1;
      };
      tb.apb.queue(op);
    }
    if (plan.kind != PROBE_NONE && tb.cycle == plan.w - 2 + uint64_t(plan.parity)) {
      for (int k = 0; k < 3; k++) {
        ApbOp op;
        op.write = true;
        op.addr = addr;
        op.data = data;
        op.done = [&result](uint32_t, bool slverr, uint64_t at) { result.probes.push_back({at, slverr}); };
        tb.apb.queue(op);
      }
    }
    tb.step();
    uint64_t columns = 0;
    for (uint64_t c : tb.col_count) columns += c;
    if (columns != columns_before) {
      result.column_sum += (tb.cycle - 1) * (columns - columns_before);
      result.columns += columns - columns_before;
      columns_before = columns;
    }
    if (result.first_seen && !found_at) found_at = tb.cycle;
    if (found_at && tb.cycle > found_at + 8) break;
    if (plan.kind != PROBE_NONE && tb.cycle > plan.w + 12) break;
  }
  tb.apb_sync();
  if (plan.kind != PROBE_NONE) {
    result.status_after = raw_read(tb, kRegMigStatus);
    if (plan.kind != PROBE_MIG_CTRL) result.after = raw_read(tb, addr);
  }
  tb.run(400);
  tb.drain();
  tb.final_checks();
  for (const std::string& f : tb.failures) parent.fail(std::string("replay: ") + f);
  return result;
}

void test_end_edges(TopBench& tb, std::vector<std::string>& notes) {
  int probes = 0;
  for (bool disabled : {false, true}) {
    const char* scenario = disabled ? "disabled MIG_REGION" : "enabled MIG_REGION";
    uint64_t first[3] = {~uint64_t(0), ~uint64_t(0), ~uint64_t(0)};
    const uint32_t polls[3] = {table_addr(0, kBucket), kRegMigStatus, kRegIntStatus};
    uint64_t column_sum = 0, columns = 0;
    bool have_columns = false, replayed = true;
    for (int which = 0; which < (disabled ? 1 : 3); which++) {
      for (int parity = 0; parity < 2; parity++) {
        EndPlan plan;
        plan.disabled = disabled;
        plan.poll = polls[which];
        plan.parity = parity;
        const EndResult result = end_run(tb, plan);
        if (result.odd_value) tb.fail(std::string(scenario) + ": a TABLE read returned neither the old nor the new entry");
        if (result.first_seen) first[which] = std::min(first[which], result.first_seen);
        if (!have_columns) {
          column_sum = result.column_sum;
          columns = result.columns;
          have_columns = true;
        }
        replayed &= result.column_sum == column_sum && result.columns == columns;
      }
    }
    if (first[0] == ~uint64_t(0)) {
      tb.fail(std::string(scenario) + ": no TABLE read returned the new entry");
      continue;
    }
    const uint64_t w = first[0] - 1;
    if (!disabled) {
      if (first[1] != w + 3) {
        tb.fail(std::string(scenario) + ": MIG_STATUS first read idle with its setup phase ending at edge " + text(first[1]) +
                ", expected w + 3 = " + text(w + 3) + " (busy clear at w + 2, w from the TABLE reads)");
      }
      if (first[2] != w + 4) {
        tb.fail(std::string(scenario) + ": INT_STATUS[1] first read set with its setup phase ending at edge " +
                text(first[2]) + ", expected w + 4 = " + text(w + 4) + " (set at w + 3)");
      }
    }

    std::vector<EndKind> kinds = {PROBE_STAGING, PROBE_MIG_REGION, PROBE_MIG_CTRL, PROBE_REGION_CFG};
    if (disabled) kinds = {PROBE_TABLE, PROBE_REGION_CFG};
    for (EndKind kind : kinds) {
      for (int parity = 0; parity < 2; parity++) {
        EndPlan plan;
        plan.disabled = disabled;
        plan.kind = kind;
        plan.parity = parity;
        plan.w = w;
        const EndResult result = end_run(tb, plan);
        replayed &= result.column_sum == column_sum && result.columns == columns;
        const std::string where = std::string(scenario) + ", " + kKindName[kind] + " write";
        if (result.probes.size() != 3) {
          tb.fail(where + ": " + text(result.probes.size()) + " of 3 accesses completed");
          continue;
        }
        for (size_t k = 0; k < 3; k++) {
          const uint64_t end = result.probes[k].first;
          const uint64_t planned = w - 1 + uint64_t(parity) + 2 * k;
          if (end != planned) {
            tb.fail(where + ": access ended at " + around(end, w) + ", planned " + around(planned, w));
            continue;
          }
          const bool refuse = end <= w + 2;
          if (result.probes[k].second != refuse) {
            tb.fail(where + " with its access phase ending at " + around(end, w) + ": PSLVERR " +
                    text(result.probes[k].second) + ", expected " + text(refuse) + " (busy clears at w + 2)");
          }
          probes++;
        }
        if (kind == PROBE_MIG_CTRL) {
          if (!(result.status_after & 1)) tb.fail(where + ": no migration started by the accepted MIG_CTRL write");
        } else if (result.after != result.expected_after) {
          tb.fail(where + ": reads " + text(result.after) + " after the accepted write, expected " +
                  text(result.expected_after));
        }
      }
    }
    if (!replayed) tb.fail(std::string(scenario) + ": the column commands of the runs differ, so the runs did not replay");
    notes.push_back(std::string(scenario) + ": w = " + text(w) + ", " + text(columns) + " column commands per run");
  }
  notes.push_back(text(uint64_t(probes)) + " writes checked against the busy clear");
}

const ExtraTestRegistration registrations[] = {
    ExtraTest{"end_edges", test_end_edges, 3, true, 0},
};

}  // namespace
