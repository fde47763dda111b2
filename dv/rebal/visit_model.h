#ifndef VISIT_MODEL_H
#define VISIT_MODEL_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <utility>
#include <vector>

#include "walk_model.h"

namespace walk {

// Rebalancer outputs of one cycle.
struct Ports {
  bool write = false;
  int region = 0;
  int index = 0;
  Entry entry;
  bool start = false;
  bool report = false;
};

inline bool operator==(const Ports& a, const Ports& b) {
  if (a.write != b.write || a.start != b.start || a.report != b.report) return false;
  return !a.write || (a.region == b.region && a.index == b.index && a.entry == b.entry);
}

inline std::string ports_text(const Ports& p) {
  std::string text;
  if (p.write) {
    text = "staging write " + std::to_string(p.index) + " of region " + std::to_string(p.region) + " (" +
           std::to_string(p.entry.stack) + "/" + std::to_string(p.entry.slot) + ")";
  }
  if (p.start) text += std::string(text.empty() ? "" : " and ") + "start";
  if (p.report) text += std::string(text.empty() ? "" : " and ") + "report";
  return text.empty() ? "nothing" : text;
}

// Inputs of one cycle, as the edge that ends it samples them.
struct CycleInputs {
  bool reset = false;  // rst_n low
  bool busy = false;   // a migration runs
  int interval = 1;
  const State* state = nullptr;
};

// The visit timing of the Rebalancer visits section, cycle by cycle. Cycle c is the one that edge
// c ends, so a visit that begins at edge n reads entries in cycles n + 1 to n + 64, decides in
// n + 65, reports in n + 67 and writes from n + 68. Where the section leaves a choice open, every
// choice is followed as a walker of its own, and a walker is dropped once the ports leave it.
class VisitModel {
 public:
  // The section does not say when a dropped visit ends. The bench lets it end at any edge up to
  // this many cycles after the first cycle of its cut.
  static const int kDropEnd = 64;

  // Returns an empty string while some walker fits the ports. Nothing is checked before the first
  // reset.
  std::string step(int64_t cycle, const CycleInputs& in, const Ports& seen) {
    if (in.reset) {
      restart();
      return "";
    }
    if (walkers_.empty()) return "";

    std::vector<Branch> branches;
    for (const Walker& w : walkers_) advance(w, cycle, in, branches);
    std::vector<Walker> next;
    std::vector<Ports> expected;
    std::set<Walker::Key> known;
    for (const Branch& b : branches) {
      if (std::find(expected.begin(), expected.end(), b.ports) == expected.end()) expected.push_back(b.ports);
      if (b.ports == seen && known.insert(b.walker.key()).second) next.push_back(b.walker);
    }
    if (next.empty()) {
      std::string text = "saw " + ports_text(seen) + ", the visit timing gives ";
      for (size_t i = 0; i < expected.size(); i++) text += (i ? " or " : "") + ports_text(expected[i]);
      if (expected.empty()) text += "no output at all";
      text += " (" + walkers_.front().describe() + ")";
      walkers_.clear();
      decisions_.clear();
      return text;
    }
    walkers_.swap(next);
    prune();
    return "";
  }

 private:
  enum Phase { kIdle, kScan, kCount, kGap, kReport, kWrite, kStart, kDropped };

  struct Walker {
    // The section sets INT_STATUS bit 3 at edge n + 67 and ends the visit, but does not say
    // whether the count takes the cycle of the report. Both readings are followed.
    bool late_end = false;

    Phase phase = kIdle;
    int64_t count = 0;
    int last = -1;  // region visited last, none after reset
    int region = 0;
    int64_t begin = 0;  // edge n, or the end bound of a dropped visit
    int next = 0;       // next staging entry to write
    int pauses = 0;     // pause cycles taken so far

    using Key = std::tuple<bool, int, int64_t, int, int, int64_t, int, int>;
    Key key() const { return std::make_tuple(late_end, int(phase), count, last, region, begin, next, pauses); }

    void go_idle() {
      phase = kIdle;
      region = 0;
      begin = 0;
      next = 0;
      pauses = 0;
    }

    std::string describe() const {
      if (phase == kIdle) return "idle, count " + std::to_string(count) + ", last region " + std::to_string(last);
      if (phase == kDropped) return "dropped visit of region " + std::to_string(region);
      return "visit of region " + std::to_string(region) + " begun at cycle " + std::to_string(begin) +
             (phase == kWrite ? ", next entry " + std::to_string(next) : "");
    }
  };

  // What every walker that began a visit of one region at one edge sees.
  struct Decision {
    bool hot[kMaxStacks] = {false, false};
    bool decided = false;
    bool moves = false;
    bool report = false;
    Table staging;
    std::array<int, kEntries> fewest{};  // pauses before each write, at least and at most
    std::array<int, kEntries> most{};
  };

  struct Branch {
    Ports ports;
    Walker walker;
  };

  void restart() {
    walkers_.assign(2, Walker());
    walkers_[1].late_end = true;
    decisions_.clear();
  }

  void prune() {
    int64_t oldest = INT64_MAX;
    for (const Walker& w : walkers_) {
      if (w.phase != kIdle && w.phase != kDropped) oldest = std::min(oldest, w.begin);
    }
    while (!decisions_.empty() && decisions_.begin()->first.first < oldest) decisions_.erase(decisions_.begin());
  }

  // One counted cycle or not, for a walker that is idle in this cycle.
  void count_cycle(Walker& w, int64_t cycle, const CycleInputs& in) {
    const State& s = *in.state;
    if (!s.auto_on) {
      w.count = 0;
      return;
    }
    if (in.busy) return;
    if (w.count + 1 < std::max(in.interval, 1)) {
      w.count++;
      return;
    }
    w.count = 0;
    int region = -1;
    for (int k = 1; k <= kRegions && region < 0; k++) {
      const int r = (w.last + k + kRegions) % kRegions;
      if (s.region[r].enable) region = r;
    }
    if (region < 0) return;
    w.phase = kScan;
    w.region = region;
    w.last = region;
    w.begin = cycle;
    Decision& d = decisions_[{cycle, region}];
    for (int k = 0; k < kMaxStacks; k++) d.hot[k] = s.hot[k];
  }

  // The decision of edge n + 65, with the slot walk's pause bounds. A moved entry is written once
  // the walk has passed every slot in use below its own slot, and an unmoved one between the
  // moved entries around it.
  static void choose(Decision& d, int region, const State& s) {
    d.decided = true;
    State view = s;
    for (int k = 0; k < kMaxStacks; k++) view.hot[k] = d.hot[k];
    const Outcome o = decide(view, region);
    const Table& table = s.table[region];
    d.report = o.report;
    d.moves = o.moves > 0;
    d.staging = d.moves ? apply_moves(table, s.region[region], o.source, o.target, o.moves) : table;
    if (!d.moves) return;

    std::array<bool, kSlots> used{};
    for (const Entry& e : table) {
      if (e.stack == o.target) used[size_t(e.slot)] = true;
    }
    std::array<int, kSlots + 1> used_below{};
    for (int slot = 0; slot < kSlots; slot++) used_below[size_t(slot + 1)] = used_below[size_t(slot)] + used[size_t(slot)];

    int before = 0;
    for (int i = 0; i < kEntries; i++) {
      if (d.staging[size_t(i)] != table[size_t(i)]) before = used_below[size_t(d.staging[size_t(i)].slot)];
      d.fewest[size_t(i)] = before;
    }
    int after = before;
    for (int i = kEntries - 1; i >= 0; i--) {
      if (d.staging[size_t(i)] != table[size_t(i)]) after = used_below[size_t(d.staging[size_t(i)].slot)];
      d.most[size_t(i)] = after;
    }
  }

  // Outputs and next state of an undropped visit in this cycle.
  void visit_cycle(const Walker& w, int64_t cycle, const CycleInputs& in, std::vector<Branch>& out) {
    Branch b{Ports(), w};
    Walker& n = b.walker;
    Decision& d = decisions_[{w.begin, w.region}];
    switch (w.phase) {
      case kScan:
        if (cycle - w.begin == 65) {
          if (!d.decided) choose(d, w.region, *in.state);
          if (!d.moves && !d.report) {
            n.go_idle();
          } else {
            n.phase = kCount;
          }
        }
        break;
      case kCount:
        n.phase = d.report ? kReport : kGap;
        break;
      case kGap:
        n.phase = kWrite;
        break;
      case kReport:
        b.ports.report = true;
        n.go_idle();
        if (!w.late_end) count_cycle(n, cycle, in);
        break;
      case kWrite: {
        const size_t i = size_t(w.next);
        if (w.pauses < d.most[i]) {
          Branch pause = b;
          pause.walker.pauses++;
          out.push_back(pause);
        }
        if (w.pauses < d.fewest[i]) return;
        b.ports.write = true;
        b.ports.region = w.region;
        b.ports.index = w.next;
        b.ports.entry = d.staging[i];
        n.next++;
        if (n.next == kEntries) n.phase = kStart;
        break;
      }
      case kStart:
        b.ports.start = true;
        n.go_idle();
        break;
      case kIdle:
      case kDropped:
        break;
    }
    out.push_back(b);
  }

  void advance(const Walker& w, int64_t cycle, const CycleInputs& in, std::vector<Branch>& out) {
    Walker ended = w;
    ended.go_idle();
    if (w.phase == kIdle) {
      count_cycle(ended, cycle, in);
      out.push_back({Ports(), ended});
      return;
    }
    if (w.phase == kDropped) {
      out.push_back({Ports(), ended});
      if (cycle < w.begin) out.push_back({Ports(), w});
      return;
    }

    std::vector<Branch> own;
    visit_cycle(w, cycle, in, own);
    const State& s = *in.state;
    const bool cut = !s.auto_on || in.busy || !s.region[w.region].enable;
    if (!cut) {
      out.insert(out.end(), own.begin(), own.end());
      return;
    }

    // A cut visit never starts, and the cycle of the cut may show the visit's output or none. In
    // the reading that ends a reporting visit before its report, the visit is already over.
    Walker dropped = ended;
    dropped.phase = kDropped;
    dropped.region = w.region;
    dropped.begin = cycle + kDropEnd;
    for (const Branch& b : own) {
      std::vector<Ports> shown = {Ports()};
      if (!b.ports.start) shown.push_back(b.ports);
      for (const Ports& p : shown) {
        if (w.phase == kReport && !w.late_end) {
          out.push_back({p, b.walker});
          continue;
        }
        out.push_back({p, ended});
        out.push_back({p, dropped});
      }
    }
  }

  std::vector<Walker> walkers_;
  std::map<std::pair<int64_t, int>, Decision> decisions_;
};

}  // namespace walk

#endif
