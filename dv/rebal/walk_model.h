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

// One visit of a region: entries to move from source to target, and whether it reports a full
// target. A visit with no move and no report is quiet.
struct Outcome {
  int source = -1;
  int target = -1;
  int moves = 0;
  bool report = false;

  bool quiet() const { return moves == 0 && !report; }
};

// The rules of the Rebalancer visits section for one visit of region r, with the hot flags of the
// visit's first edge and REBAL_CTRL of its decision in state.
inline Outcome decide(const State& state, int r) {
  Outcome o;
  const Table& table = state.table[r];
  const RegionSetup& setup = state.region[r];
  if (!state.auto_on || !setup.enable || state.stacks < 2) return o;
  if (state.hot[0] && state.hot[1]) return o;

  const int counts[kMaxStacks] = {count_on(table, 0), count_on(table, 1)};
  int source = -1;
  int target = -1;
  int want = 0;
  if (state.hot[0] != state.hot[1]) {
    source = state.hot[0] ? 0 : 1;
    target = 1 - source;
    want = std::min(state.step, counts[source] - state.floor);
  } else {
    // no floor share while both are cold
    for (int s = 0; s < kMaxStacks; s++) {
      if (source < 0 && counts[s] > setup.home[s]) source = s;
      if (target < 0 && counts[s] < setup.home[s]) target = s;
    }
    if (source < 0 || target < 0) return o;
    want = std::min({state.step, counts[source] - setup.home[source], setup.home[target] - counts[target]});
  }
  if (want <= 0) return o;

  const int free = int(free_slots(table, setup, target).size());
  o.source = source;
  o.target = target;
  o.moves = std::min(want, free);
  o.report = free == 0;
  return o;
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

// Empty when the visit matches the outcome.
inline std::string judge(const Outcome& o, const Table& table, const RegionSetup& setup, const Seen& seen) {
  int source = -1, target = -1, moves = 0;
  if (seen.wrote) {
    const std::string shape = move_shape(table, seen.staging, setup, source, target, moves);
    if (!shape.empty()) return shape;
    if (moves == 0) return "staging written and a migration started that moves nothing";
  }
  if (o.moves == moves && (moves == 0 || (o.source == source && o.target == target)) && o.report == (seen.reports > 0)) {
    return "";
  }
  std::string text = "moved " + std::to_string(moves);
  if (moves > 0) text += " from stack " + std::to_string(source) + " to " + std::to_string(target);
  text += seen.reports ? " with a report" : " without a report";
  text += ", expected " + std::to_string(o.moves);
  if (o.moves > 0) text += " from " + std::to_string(o.source) + " to " + std::to_string(o.target);
  text += o.report ? " with a report" : " without a report";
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
