#ifndef WALK_MODEL_H
#define WALK_MODEL_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace walk {

const int kEntries = 64;
const int kRegions = 8;
const int kSlots = 128;
const int kMaxStacks = 2;

struct Entry {
  int stack = 0;
  int slot = 0;
};

inline bool operator==(const Entry& a, const Entry& b) { return a.stack == b.stack && a.slot == b.slot; }
inline bool operator!=(const Entry& a, const Entry& b) { return !(a == b); }

using Table = std::array<Entry, kEntries>;

struct RegionSetup {
  bool enable = false;
  int budget[kMaxStacks] = {0, 0};  // REGION_SHARE slot budget
  int home[kMaxStacks] = {0, 0};    // REGION_SHARE home share
};

// Everything the walk depends on in one cycle.
struct State {
  int stacks = 2;
  bool auto_on = false;
  int step = 4;
  int floor = 16;
  bool hot[kMaxStacks] = {false, false};
  RegionSetup region[kRegions];
  Table table[kRegions];
};

inline int count_on(const Table& table, int stack) {
  int n = 0;
  for (const Entry& e : table) n += e.stack == stack;
  return n;
}

// Slots of the stack's budget that no entry of the table uses, lowest first. A budget above 128
// acts as 128.
inline std::vector<int> free_slots(const Table& table, const RegionSetup& setup, int stack) {
  std::vector<bool> used(kSlots, false);
  for (const Entry& e : table) {
    if (e.stack == stack) used[size_t(e.slot)] = true;
  }
  std::vector<int> result;
  const int limit = std::min(setup.budget[stack], kSlots);
  for (int slot = 0; slot < limit; slot++) {
    if (!used[size_t(slot)]) result.push_back(slot);
  }
  return result;
}

// The table after moving the lowest-indexed moves entries of source, each to the next lowest free
// slot of target.
inline Table apply_moves(const Table& table, const RegionSetup& setup, int source, int target, int moves) {
  Table next = table;
  const std::vector<int> slots = free_slots(table, setup, target);
  int done = 0;
  for (int i = 0; i < kEntries && done < moves && done < int(slots.size()); i++) {
    if (table[size_t(i)].stack != source) continue;
    next[size_t(i)] = {target, slots[size_t(done)]};
    done++;
  }
  return next;
}

// REPORTS
enum Report { kReportNever, kReportAlways, kReportEither };

struct Outcome {
  int source = -1;
  int target = -1;
  int moves = 0;
  Report report = kReportNever;
};

// What one visit of a region may do. Where the documents fix the result, outcomes holds it. Where
// they fix only the shape of a move, open is set and any shaped move of up to open_limit entries
// is allowed, with or without a report.
struct Prediction {
  std::vector<Outcome> outcomes;
  bool open = false;
  int open_limit = 0;
  std::string gap;

  // The visit must act: exactly one outcome, and it moves or reports.
  bool must_act() const {
    return !open && outcomes.size() == 1 && (outcomes[0].moves > 0 || outcomes[0].report == kReportAlways);
  }
  bool must_move() const { return !open && outcomes.size() == 1 && outcomes[0].moves > 0; }
  bool quiet() const { return !open && outcomes.size() == 1 && outcomes[0].moves == 0 && outcomes[0].report == kReportNever; }
};

// The rules of the Migration section for one visit of region r.
inline Prediction predict(const State& state, int r) {
  Prediction p;
  const Table& table = state.table[r];
  const RegionSetup& setup = state.region[r];
  if (!state.auto_on || !setup.enable) {
    p.outcomes.push_back({});
    return p;
  }
  if (state.stacks < 2) {
    p.outcomes.push_back({-1, -1, 0, kReportEither});
    p.gap = "one stack, no target";
    return p;
  }

  int counts[kMaxStacks] = {count_on(table, 0), count_on(table, 1)};
  int source = -1;
  int want = 0;
  if (state.hot[0] && state.hot[1]) {
    p.outcomes.push_back({});
    return p;
  }
  if (state.hot[0] != state.hot[1]) {
    source = state.hot[0] ? 0 : 1;
    want = std::max(0, std::min(state.step, counts[source] - state.floor));
  } else {
    const int home0 = setup.home[0];
    const int home1 = setup.home[1];
    if (home0 + home1 != kEntries) {
      p.open = true;
      p.open_limit = state.step;
      p.gap = "home shares that do not add up to 64";
      return p;
    }
    if (counts[0] == home0) {
      p.outcomes.push_back({});
      return p;
    }
    source = counts[0] > home0 ? 0 : 1;
    const int over = counts[source] - setup.home[source];
    want = std::min(state.step, over);
    if (counts[source] - want < state.floor) {
      p.open = true;
      p.open_limit = want;
      p.gap = "floor share on the way back to a home share below it";
      return p;
    }
  }

  const int target = 1 - source;
  const std::vector<int> slots = free_slots(table, setup, target);
  if (want == 0) {
    p.outcomes.push_back({-1, -1, 0, slots.empty() ? kReportEither : kReportNever});
    if (slots.empty()) p.gap = "nothing to move and no free slot";
  } else if (slots.empty()) {
    p.outcomes.push_back({source, target, 0, kReportAlways});
  } else if (int(slots.size()) < want) {
    p.outcomes.push_back({source, target, int(slots.size()), kReportEither});
    p.outcomes.push_back({source, target, 0, kReportAlways});
    p.gap = "fewer free slots than entries to move";
  } else {
    p.outcomes.push_back({source, target, want, kReportNever});
  }
  return p;
}

// A visit as seen at the ports: the staging table it wrote (all 64 entries) or none, and its reports.
struct Seen {
  bool wrote = false;
  Table staging;
  int reports = 0;
};

// Shape of a move that every rule of the walk requires, whatever the count: one source and one
// other target, the lowest-indexed entries of the source, each to the next lowest free slot.
inline std::string move_shape(const Table& table, const Table& staging, const RegionSetup& setup, int& source,
                              int& target, int& moves) {
  source = target = -1;
  moves = 0;
  std::vector<int> moved;
  for (int i = 0; i < kEntries; i++) {
    if (staging[size_t(i)] != table[size_t(i)]) moved.push_back(i);
  }
  if (moved.empty()) return "";
  source = table[size_t(moved[0])].stack;
  target = staging[size_t(moved[0])].stack;
  moves = int(moved.size());
  if (source == target) return "entry " + std::to_string(moved[0]) + " moved within stack " + std::to_string(source);
  const std::vector<int> slots = free_slots(table, setup, target);
  int k = 0;
  for (int i = 0; i < kEntries && k < moves; i++) {
    if (table[size_t(i)].stack != source) continue;
    if (moved[size_t(k)] != i) {
      return "entry " + std::to_string(moved[size_t(k)]) + " moved while lower entry " + std::to_string(i) +
             " of stack " + std::to_string(source) + " stayed";
    }
    const Entry& e = staging[size_t(i)];
    if (e.stack != target) {
      return "entry " + std::to_string(i) + " moved to stack " + std::to_string(e.stack) + " while entry " +
             std::to_string(moved[0]) + " moved to stack " + std::to_string(target);
    }
    if (k >= int(slots.size())) return "entry " + std::to_string(i) + " moved with no free slot left";
    if (e.slot != slots[size_t(k)]) {
      return "entry " + std::to_string(i) + " to slot " + std::to_string(e.slot) + ", the lowest free slot was " +
             std::to_string(slots[size_t(k)]);
    }
    k++;
  }
  if (k != moves) return "an entry not on stack " + std::to_string(source) + " moved";
  return "";
}

// Empty when the visit matches the prediction.
inline std::string judge(const Prediction& p, const Table& table, const RegionSetup& setup, const Seen& seen) {
  int source = -1, target = -1, moves = 0;
  if (seen.wrote) {
    const std::string shape = move_shape(table, seen.staging, setup, source, target, moves);
    if (!shape.empty()) return shape;
    if (moves == 0) return "staging written and a migration started that moves nothing";
  }
  if (p.open && moves <= p.open_limit) return "";
  for (const Outcome& o : p.outcomes) {
    if (o.moves != moves) continue;
    if (moves > 0 && (o.source != source || o.target != target)) continue;
    if (o.report == kReportNever && seen.reports > 0) continue;
    if (o.report == kReportAlways && seen.reports == 0) continue;
    return "";
  }
  std::string text = "moved " + std::to_string(moves);
  if (moves > 0) text += " from stack " + std::to_string(source) + " to " + std::to_string(target);
  text += seen.reports ? " with a report" : " without a report";
  text += ", expected";
  for (size_t i = 0; i < p.outcomes.size(); i++) {
    const Outcome& o = p.outcomes[i];
    text += (i ? " or " : " ") + std::to_string(o.moves);
    if (o.moves > 0) text += " from " + std::to_string(o.source) + " to " + std::to_string(o.target);
    text += o.report == kReportNever ? " without a report" : o.report == kReportAlways ? " with a report" : "";
  }
  if (p.open) text += " or up to " + std::to_string(p.open_limit);
  return text;
}

// The start check of the migration engine: no two staging entries on one slot of a stack, and no
// moving bucket aimed at a slot that an entry of the current table uses.
inline std::string start_check(const Table& table, const Table& staging) {
  for (int i = 0; i < kEntries; i++) {
    for (int j = i + 1; j < kEntries; j++) {
      if (staging[size_t(i)] == staging[size_t(j)]) {
        return "staging entries " + std::to_string(i) + " and " + std::to_string(j) + " share slot " +
               std::to_string(staging[size_t(i)].slot) + " of stack " + std::to_string(staging[size_t(i)].stack);
      }
    }
    if (staging[size_t(i)] == table[size_t(i)]) continue;
    for (int j = 0; j < kEntries; j++) {
      if (table[size_t(j)] == staging[size_t(i)]) {
        return "moving entry " + std::to_string(i) + " targets slot " + std::to_string(staging[size_t(i)].slot) +
               " of stack " + std::to_string(staging[size_t(i)].stack) + ", used by current entry " +
               std::to_string(j);
      }
    }
  }
  return "";
}

}  // namespace walk

#endif
