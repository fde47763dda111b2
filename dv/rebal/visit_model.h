#ifndef VISIT_MODEL_H
#define VISIT_MODEL_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <string>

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

// Cycles of a visit in which it can be dropped.
enum class DropPoint { kNone, kScan, kChoice, kSlotCount, kGap, kWrite, kPause, kLastWrite, kStart };

// Drops as counted, with the outcome of the visit at its choice and slot count.
enum DropKind {
  kDropScan,
  kDropChoiceMoving,
  kDropChoiceReporting,
  kDropChoiceQuiet,
  kDropCountMoving,
  kDropCountReporting,
  kDropGap,
  kDropWrite,
  kDropPause,
  kDropLastWrite,
  kDropStart,
  kDropKinds
};

inline const char* drop_name(int kind) {
  static const char* const names[kDropKinds] = {"scan", "choice to move", "choice to report", "choice of no move",
                                                "slot count to move", "slot count to report", "gap", "write",
                                                "pause", "64th write", "start"};
  return kind >= 0 && kind < kDropKinds ? names[kind] : "none";
}

inline DropPoint drop_point(int kind) {
  static const DropPoint points[kDropKinds] = {
      DropPoint::kScan,      DropPoint::kChoice, DropPoint::kChoice, DropPoint::kChoice,
      DropPoint::kSlotCount, DropPoint::kSlotCount, DropPoint::kGap, DropPoint::kWrite,
      DropPoint::kPause,     DropPoint::kLastWrite, DropPoint::kStart};
  return kind >= 0 && kind < kDropKinds ? points[kind] : DropPoint::kNone;
}

inline const char* point_name(DropPoint point) {
  switch (point) {
    case DropPoint::kScan:
      return "scan";
    case DropPoint::kChoice:
      return "choice";
    case DropPoint::kSlotCount:
      return "slot count";
    case DropPoint::kGap:
      return "gap";
    case DropPoint::kWrite:
      return "write";
    case DropPoint::kPause:
      return "pause";
    case DropPoint::kLastWrite:
      return "64th write";
    case DropPoint::kStart:
      return "start";
    default:
      return "none";
  }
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
// n + 65, reports in n + 67 and writes from n + 68.
class VisitModel {
 public:
  static const int kStartWait = 3;  // cycles after the start cycle s, made or dropped, before the count

  // Returns an empty string while the ports follow the model. Nothing is checked before the first
  // reset, or after the first mismatch until the next reset.
  std::string step(int64_t cycle, const CycleInputs& in, const Ports& seen) {
    if (in.reset) {
      walker_ = Walker();
      decision_ = Decision();
      running_ = true;
      return "";
    }
    if (!running_) return "";

    Ports expected;
    int drop = -1;
    const Walker next = advance(cycle, in, expected, drop);
    if (!(seen == expected)) {
      std::string text = "saw " + ports_text(seen) + ", the visit timing gives " + ports_text(expected);
      text += " (" + walker_.describe() + (drop >= 0 ? ", dropped at its " + std::string(drop_name(drop)) : "") + ")";
      running_ = false;
      return text;
    }
    if (drop >= 0) drops_[drop]++;
    walker_ = next;
    return "";
  }

  // The point that the given cycle is in the visit open now, if the visit is dropped in it.
  DropPoint point(int64_t cycle) const {
    if (!running_) return DropPoint::kNone;
    switch (walker_.phase) {
      case kScan:
        return cycle - walker_.begin == 65 ? DropPoint::kChoice : DropPoint::kScan;
      case kCount:
        return DropPoint::kSlotCount;
      case kGap:
        return DropPoint::kGap;
      case kWrite:
        if (walker_.pauses < decision_.pauses[size_t(walker_.next)]) return DropPoint::kPause;
        return walker_.next == kEntries - 1 ? DropPoint::kLastWrite : DropPoint::kWrite;
      case kStart:
        return DropPoint::kStart;
      default:
        return DropPoint::kNone;
    }
  }

  int region() const { return walker_.region; }
  int drops(int kind) const { return drops_[kind]; }

 private:
  enum Phase { kIdle, kScan, kCount, kGap, kReport, kWrite, kStart, kStartDropped, kWait };

  struct Walker {
    Phase phase = kIdle;
    int64_t count = 0;
    int last = -1;  // region visited last, none after reset
    int region = 0;
    int64_t begin = 0;  // edge n
    int next = 0;       // next staging entry to write
    int pauses = 0;     // pause cycles taken so far
    int wait = 0;       // cycles left after the start

    void go_idle() {
      phase = kIdle;
      region = 0;
      begin = 0;
      next = 0;
      pauses = 0;
      wait = 0;
    }

    void go_wait() {
      go_idle();
      phase = kWait;
      wait = kStartWait;
    }

    std::string describe() const {
      std::string text;
      if (phase == kIdle) {
        text = "idle, count " + std::to_string(count) + ", last region " + std::to_string(last);
      } else if (phase == kWait) {
        text = "after the start cycle, " + std::to_string(wait) + " cycles to wait";
      } else {
        text = "visit of region " + std::to_string(region) + " begun at cycle " + std::to_string(begin);
        if (phase == kWrite) {
          text += ", next entry " + std::to_string(next) + " after " + std::to_string(pauses) + " pauses";
        }
      }
      return text;
    }
  };

  // What the visit saw at edge n and chose at edge n + 65.
  struct Decision {
    bool hot[kMaxStacks] = {false, false};
    bool moves = false;
    bool report = false;
    Table staging;
    std::array<int, kEntries> pauses{};  // pause cycles before each write, counted from the first
  };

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
    decision_ = Decision();
    for (int k = 0; k < kMaxStacks; k++) decision_.hot[k] = s.hot[k];
  }

  // The decision of edge n + 65 and the pauses of the slot walk. The walk passes every slot in use
  // below the free slot that a moved entry takes just before that entry is written, so an unmoved
  // entry carries the pauses of the moved entry before it.
  void choose(int region, const State& s) {
    Decision& d = decision_;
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
      d.pauses[size_t(i)] = before;
    }
  }

  // Outputs and next state of a visit in this cycle, as if it were not dropped.
  Walker visit_cycle(int64_t cycle, const CycleInputs& in, Ports& out) {
    Walker n = walker_;
    const Decision& d = decision_;
    switch (walker_.phase) {
      case kScan:
        if (cycle - walker_.begin == 65) {
          choose(walker_.region, *in.state);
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
      case kWrite: {
        const size_t i = size_t(walker_.next);
        if (walker_.pauses < d.pauses[i]) {
          n.pauses++;
          break;
        }
        out.write = true;
        out.region = walker_.region;
        out.index = walker_.next;
        out.entry = d.staging[i];
        n.next++;
        if (n.next == kEntries) n.phase = kStart;
        break;
      }
      case kStart:
        out.start = true;
        n.go_wait();
        break;
      case kStartDropped:
      case kReport:
      case kIdle:
      case kWait:
        break;
    }
    return n;
  }

  // A drop at the choice is counted by the move that the visit would have chosen, so automatic
  // mode and the region are taken as on for it.
  int drop_kind(DropPoint at, const State& s) const {
    const Decision& d = decision_;
    switch (at) {
      case DropPoint::kScan:
        return kDropScan;
      case DropPoint::kChoice: {
        State view = s;
        view.auto_on = true;
        view.region[walker_.region].enable = true;
        for (int k = 0; k < kMaxStacks; k++) view.hot[k] = d.hot[k];
        const Outcome o = decide(view, walker_.region);
        return o.moves > 0 ? kDropChoiceMoving : o.report ? kDropChoiceReporting : kDropChoiceQuiet;
      }
      case DropPoint::kSlotCount:
        return d.moves ? kDropCountMoving : kDropCountReporting;
      case DropPoint::kGap:
        return kDropGap;
      case DropPoint::kWrite:
        return kDropWrite;
      case DropPoint::kPause:
        return kDropPause;
      case DropPoint::kLastWrite:
        return kDropLastWrite;
      case DropPoint::kStart:
        return kDropStart;
      default:
        return -1;
    }
  }

  Walker advance(int64_t cycle, const CycleInputs& in, Ports& own, int& drop) {
    Walker n = walker_;
    switch (walker_.phase) {
      case kIdle:
        count_cycle(n, cycle, in);
        return n;

      // The visit has ended at edge n + 66, so the report cycle is counted and no cut applies.
      case kReport:
        own.report = true;
        n.go_idle();
        count_cycle(n, cycle, in);
        return n;

      // The start of this visit was dropped with its 64th write.
      case kStartDropped:
        n.go_wait();
        return n;

      case kWait:
        if (--n.wait == 0) n.go_idle();
        return n;

      default:
        break;
    }

    const DropPoint at = point(cycle);
    n = visit_cycle(cycle, in, own);
    const State& s = *in.state;
    const bool cut = !s.auto_on || in.busy || !s.region[walker_.region].enable;
    if (!cut) return n;
    drop = drop_kind(at, s);

    // DROPPED VISIT
    // A drop in the cycle of the 64th write or of the start drops only the start, so the 64th
    // write is made and the start cycle waits like a made start.
    if (walker_.phase == kStart) {
      own = Ports();
      n.go_wait();
      return n;
    }
    if (own.write && own.index == kEntries - 1) {
      n.phase = kStartDropped;
      return n;
    }

    // An earlier drop ends the visit at this edge. The staging write due in this cycle is still
    // made, and a report due later is not.
    n = walker_;
    n.go_idle();
    return n;
  }

  bool running_ = false;
  Walker walker_;
  Decision decision_;
  int drops_[kDropKinds] = {};
};

}  // namespace walk

#endif
