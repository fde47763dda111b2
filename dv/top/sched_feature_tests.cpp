#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <limits>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "bench.h"
#include "dut_bits.h"

namespace {

const uint32_t kRegCtrl = 0x010;
const uint32_t kRegTiming = 0x100;
const uint32_t kRegTrefi = 0x180;
const uint32_t kRegRefLimits = 0x184;
const uint32_t kRegSchedCtrl = 0x188;
const uint32_t kRegFenceOwner = 0x3000 + 4 * uint32_t(kDevGranules - 1);  // a granule no layout uses
const int kTimingCcdL = 8;                                                // register index of TIM_CCD_L

const int64_t kLongAgo = -1000000;
const int64_t kNever = std::numeric_limits<int64_t>::max() / 4;

// The specification gives no delay from a selection to its command at the pins. The selection has
// two stages and the command is registered, so we allow twice that.
const int kDecisionLag = 6;
// A row hit that has been ready this long has passed both selection stages.
const int kHitWindow = 3;

// A single-line burst on an idle channel leaves the decode register two edges after its address
// handshake. We wait this long before a fence, so the line has left the ingress by then.
const int kIngressMargin = 32;

const int kTargetPc = 5;
const int kBanks = 16;

std::string text(int64_t value) { return std::to_string(value); }

uint32_t sched_value(int high, int low, int age_cap) {
  return uint32_t(high) | (uint32_t(low) << 8) | (uint32_t(age_cap) << 16);
}

int age_half(int age_cap) { return std::max(age_cap / 2, 1); }

int bank_group(int bank) { return bank >> 2; }

AxiBurst one_line(uint64_t addr, uint32_t id) {
  AxiBurst b;
  b.addr = addr;
  b.id = id;
  b.len = 0;
  b.size = 6;
  b.burst = AXI_INCR;
  return b;
}

std::vector<TlmWriteBeat> full_line(uint32_t salt) {
  std::vector<TlmWriteBeat> beats(1);
  for (int byte = 0; byte < 64; byte++) {
    uint32_t x = salt * 0x9E3779B1u ^ uint32_t(byte) * 0x85EBCA77u;
    x ^= x >> 13;
    beats[0].data[byte] = uint8_t(x * 0xC2B2AE3Du >> 24);
  }
  beats[0].strb = ~uint64_t(0);
  return beats;
}

// DRAM TIMING OF ONE PC
// Whether a command would be legal now, from the DRAM timing table and the commands seen so far.
class PcTiming {
 public:
  explicit PcTiming(const HbmTiming* timing) : timing_(timing) {
    for (int g = 0; g < 4; g++) act_group_[g] = column_group_[g] = write_group_[g] = kLongAgo;
  }

  void set_open(int bank, int row) {
    banks_[bank].open = row >= 0;
    banks_[bank].row = row;
  }
  bool open(int bank) const { return banks_[bank].open; }
  int row(int bank) const { return banks_[bank].open ? banks_[bank].row : -1; }
  int64_t closed_at(int bank) const { return banks_[bank].close; }
  int64_t opened_at(int bank) const { return banks_[bank].act; }
  int64_t refreshed_at(int bank) const { return banks_[bank].refpb; }

  // The bank's own rules, and the rules that hold across banks, are kept apart, so that a
  // request's readiness can be counted from its own bank.
  bool act_bank_ok(int bank, int64_t now) const {
    const HbmTiming& t = *timing_;
    const Bank& b = banks_[bank];
    return !b.open && now >= b.close + t.rp && now >= b.act + t.rc && now >= b.refpb + t.rfcpb;
  }

  bool act_pc_ok(int bank, int64_t now) const {
    const HbmTiming& t = *timing_;
    if (now < refab_ + t.rfcab) return false;
    for (int g = 0; g < 4; g++) {
      if (now < act_group_[g] + (g == bank_group(bank) ? t.rrd_l : t.rrd_s)) return false;
    }
    // The four-activate window is held in the scheduler's conservative form, which is exact at
    // the reset values.
    const int window = std::max({t.faw, t.rcd, t.rrd_s, t.rrd_l});
    return acts_.size() < 4 || now >= acts_.front() + window;
  }

  bool pre_bank_ok(int bank, int64_t now) const {
    const HbmTiming& t = *timing_;
    const Bank& b = banks_[bank];
    const int ras = std::max({t.ras, t.rc - t.rp, t.rcd});
    return b.open && now >= b.act + ras && now >= b.rd + t.rtp && now >= b.wr + t.wl + 2 + t.wr;
  }

  bool pre_pc_ok(int64_t now) const { return now >= refab_ + timing_->rfcab; }

  bool column_bank_ok(int bank, int64_t now) const {
    const Bank& b = banks_[bank];
    return b.open && now >= b.act + timing_->rcd;
  }

  bool column_pc_ok(int bank, bool write, int64_t now) const {
    const HbmTiming& t = *timing_;
    if (now < refab_ + t.rfcab) return false;
    for (int g = 0; g < 4; g++) {
      const bool same = g == bank_group(bank);
      if (now < column_group_[g] + (same ? t.ccd_l : t.ccd_s)) return false;
      if (!write && now < write_group_[g] + t.wl + 2 + (same ? t.wtr_l : t.wtr_s)) return false;
    }
    return !write || now >= read_any_ + t.rtw;
  }

  void column(int bank, bool write, int64_t now) {
    column_group_[bank_group(bank)] = now;
    if (write) {
      banks_[bank].wr = now;
      write_group_[bank_group(bank)] = now;
    } else {
      banks_[bank].rd = now;
      read_any_ = now;
    }
  }

  void row_command(int op, int bank, int row, int64_t now) {
    switch (op) {
      case HBM_ROW_ACT:
        banks_[bank].open = true;
        banks_[bank].row = row;
        banks_[bank].act = now;
        act_group_[bank_group(bank)] = now;
        acts_.push_back(now);
        if (acts_.size() > 4) acts_.pop_front();
        break;
      case HBM_ROW_PRE:
        close(bank, now);
        break;
      case HBM_ROW_PREA:
        for (int b = 0; b < kBanks; b++) close(b, now);
        break;
      case HBM_ROW_REFPB:
        banks_[bank].refpb = now;
        break;
      case HBM_ROW_REFAB:
        refab_ = now;
        break;
      default:
        break;
    }
  }

 private:
  struct Bank {
    bool open = false;
    int row = -1;
    int64_t act = kLongAgo, close = kLongAgo, rd = kLongAgo, wr = kLongAgo, refpb = kLongAgo;
  };

  void close(int bank, int64_t now) {
    if (banks_[bank].open) banks_[bank].close = now;
    banks_[bank].open = false;
  }

  const HbmTiming* timing_;
  Bank banks_[kBanks];
  std::deque<int64_t> acts_;
  int64_t act_group_[4], column_group_[4], write_group_[4];
  int64_t read_any_ = kLongAgo, refab_ = kLongAgo;
};

// REQUESTS AND COMMANDS SEEN ON THE TARGET PC
enum NextCommand { NEXT_COLUMN, NEXT_ACT, NEXT_PRE };

struct OrderRequest {
  int id = 0;
  int port = 0;
  bool write = false;
  int seq = 0;  // position in its channel
  int bank = 0, row = 0, col = 0;
  int64_t handshake = kNever;
  int64_t fenced = kNever;       // in its PC queue by then, from a fence
  int64_t enqueued_by = kNever;  // from the fence and the channel order, set by the rule check
  int64_t served = kNever;       // its column command
  int next = NEXT_COLUMN;
  bool own_ready = false;  // its bank and its place in the queue allow its next command
  bool legal = false;      // and so do the rules across banks
  int64_t ready_since = kNever;  // own_ready since then
  int64_t legal_since = kNever;  // legal since then
  std::vector<std::pair<int64_t, int64_t>> miss_spans;  // first and last cycle of each run as a row miss
};

struct Candidate {
  int id;
  int next;
  bool legal;
  int64_t ready_since;
  int64_t legal_since;
  bool pre_blocked;  // a request to an open row waited in the PC during the decision
  int open_row;      // of its bank, -1 if closed
  int64_t opened;    // ACT of that row
};

struct QueueCommand {
  int64_t cycle;
  bool column;
  bool column_busy;  // a column command in the same cycle
  bool phy_settled;  // hbm_phy_ready high for the whole decision
  int op;  // row command, or 0 for a column command
  int bank;
  int request;
  int half;  // H of the age cap in force
  std::vector<Candidate> waiting;
};

struct CommandSeen {
  int64_t cycle;
  bool column;
  int op;  // row op, or 1 for WR and 0 for RD on the column bus
  int bank;
  int row;
  int request;  // -1 if no request of the watch asked for it
};

class SchedWatch {
 public:
  SchedWatch(TopBench& tb, int pc) : tb_(tb), pc_(pc), timing_(&tb.timing) {
    const HbmPcModel& model = *tb.pcs[size_t(pc)];
    for (int b = 0; b < kBanks; b++) {
      timing_.set_open(b, model.open_row(b));
      last_outstanding[b] = kLongAgo;
    }
  }

  int half = age_half(256);  // H of the age cap in force, kept up to date by the test
  // With refresh on, a PRE that no request explains can close an idle bank for its REFpb.
  bool refresh_on = false;
  const PcTiming& timing() const { return timing_; }
  std::vector<OrderRequest> requests;
  std::vector<QueueCommand> queue_commands;
  std::vector<CommandSeen> commands;
  uint64_t refresh_pre = 0, reopen_pre = 0;
  int64_t last_outstanding[kBanks];  // last cycle a request to the bank waited

  // STIMULUS
  int read(uint64_t addr, int port = 0) { return add(addr, port, false, 0); }
  int write(uint64_t addr, uint32_t salt, int port = 0) { return add(addr, port, true, salt); }

  bool handshakes_done() const {
    for (int p = 0; p < kNumPorts; p++) {
      if (!awaiting_[p][0].empty() || !awaiting_[p][1].empty()) return false;
    }
    return true;
  }

  // Every request handshaken before the margin is in its PC queue once the OWNER write completes.
  bool fence() {
    if (!tb_.run_until([this] { return handshakes_done(); }, 4000, "address handshakes before a fence")) return false;
    const int64_t margin_start = int64_t(tb_.cycle);
    tb_.run(kIngressMargin);
    tb_.apb_write(kRegFenceOwner, 0);
    if (!tb_.apb_sync(20000)) return false;
    for (OrderRequest& r : requests) {
      if (r.handshake <= margin_start) r.fenced = std::min(r.fenced, int64_t(tb_.cycle));
    }
    return true;
  }

  bool served(int id) const { return requests[size_t(id)].served != kNever; }
  bool activated(int id) const {
    for (auto it = commands.rbegin(); it != commands.rend(); ++it) {
      if (!it->column && it->op == HBM_ROW_ACT && it->request == id) return true;
    }
    return false;
  }
  bool all_served() const { return outstanding_.empty() && handshakes_done(); }
  bool wait_all(uint64_t limit, const char* what) {
    return tb_.run_until([this] { return all_served(); }, limit, what);
  }
  size_t waiting() const { return outstanding_.size(); }

  // Column order of the listed requests.
  std::vector<int> column_order(const std::vector<int>& ids) const {
    std::set<int> wanted(ids.begin(), ids.end());
    std::vector<int> order;
    for (const CommandSeen& c : commands) {
      if (c.column && wanted.count(c.request)) order.push_back(c.request);
    }
    return order;
  }

  // EVERY CYCLE
  void cycle() {
    const int64_t now = int64_t(tb_.cycle);
    for (int p = 0; p < kNumPorts; p++) {
      AxiHostAgent& host = *tb_.hosts[size_t(p)];
      for (int d = 0; d < 2; d++) {
        std::deque<int>& list = awaiting_[p][d];
        const size_t queued = d ? host.queued_writes() : host.queued_reads();
        while (list.size() > queued) {
          OrderRequest& r = requests[size_t(list.front())];
          r.handshake = now - 1;
          outstanding_.push_back(r.id);
          list.pop_front();
        }
      }
    }
    if (!tb_.rst_n) return;
    if (!tb_.phy_ready[pc_ / kPcsPerStack]) phy_since_ = now;

    Vhbc_top& top = *tb_.dut;
    const int g = pc_;
    const bool col_valid = get_bits(top.hbm_col_valid, g, 1);
    const bool col_write = get_bits(top.hbm_col_write, g, 1);
    const int col_bank = int(get_bits(top.hbm_col_bank, g * 4, 4));
    const int col_addr = int(get_bits(top.hbm_col_addr, g * 4, 4));
    const bool row_valid = get_bits(top.hbm_row_valid, g, 1);
    const int row_op = int(get_bits(top.hbm_row_cmd, g * 3, 3));
    const int row_bank = int(get_bits(top.hbm_row_bank, g * 4, 4));
    const int row_addr = int(get_bits(top.hbm_row_addr, g * 15, 15));

    // column readiness, before this cycle's column command
    for (int id : outstanding_) {
      OrderRequest& r = requests[size_t(id)];
      const int previous = r.next;
      r.next = timing_.row(r.bank) == r.row ? NEXT_COLUMN : timing_.open(r.bank) ? NEXT_PRE : NEXT_ACT;
      if (r.next != previous) r.ready_since = r.legal_since = kNever;
      if (r.next != NEXT_COLUMN) {
        if (r.miss_spans.empty() || r.miss_spans.back().second != now - 1) {
          r.miss_spans.push_back({now, now});
        } else {
          r.miss_spans.back().second = now;
        }
      }
      if (r.next == NEXT_COLUMN) {
        r.own_ready = timing_.column_bank_ok(r.bank, now) && !line_blocked(r);
        r.legal = r.own_ready && timing_.column_pc_ok(r.bank, r.write, now);
      }
      if (r.next == NEXT_COLUMN) last_hit_waiting_ = now;
    }

    int column_request = -1;
    if (col_valid) {
      const int row = timing_.row(col_bank);
      for (int id : outstanding_) {
        const OrderRequest& r = requests[size_t(id)];
        if (r.bank == col_bank && r.row == row && r.col == col_addr && r.write == col_write) {
          column_request = id;
          break;
        }
      }
      if (column_request < 0 && unmatched_++ < 4) {
        tb_.fail("PC " + text(g) + ": " + (col_write ? "WR" : "RD") + " to bank " + text(col_bank) + " row " + text(row) +
                 " col " + text(col_addr) + " matches no waiting request");
      }
      timing_.column(col_bank, col_write, now);
      commands.push_back({now, true, col_write ? 1 : 0, col_bank, row, column_request});
    }

    // row readiness, after the column command of this cycle
    for (int id : outstanding_) {
      OrderRequest& r = requests[size_t(id)];
      if (r.next == NEXT_ACT) {
        r.own_ready = timing_.act_bank_ok(r.bank, now) && first_of_row(r) && !line_blocked(r);
        r.legal = r.own_ready && timing_.act_pc_ok(r.bank, now);
      } else if (r.next == NEXT_PRE) {
        r.own_ready = timing_.pre_bank_ok(r.bank, now) && first_conflict(r) && !line_blocked(r);
        r.legal = r.own_ready && timing_.pre_pc_ok(now);
      }
      if (!r.own_ready) {
        r.ready_since = kNever;
      } else if (r.ready_since == kNever) {
        r.ready_since = now;
      }
      if (!r.legal) {
        r.legal_since = kNever;
      } else if (r.legal_since == kNever) {
        r.legal_since = now;
      }
      last_outstanding[r.bank] = now;
    }

    int row_request = -1;
    if (row_valid && (row_op == HBM_ROW_ACT || row_op == HBM_ROW_PRE)) {
      row_request = attribute_row(row_op, row_bank, row_addr, column_request);
    }
    if (row_valid) commands.push_back({now, false, row_op, row_bank, row_addr, row_request});

    if (column_request >= 0) snapshot(now, true, true, 0, col_bank, column_request);
    if (row_request >= 0) snapshot(now, false, col_valid, row_op, row_bank, row_request);

    if (row_valid) timing_.row_command(row_op, row_bank, row_addr, now);
    if (column_request >= 0) {
      requests[size_t(column_request)].served = now;
      outstanding_.erase(std::find(outstanding_.begin(), outstanding_.end(), column_request));
    }
  }

  // RULE CHECK
  // Runs over every queue command after the traffic is done, when the channel order gives an upper
  // bound on the enqueue cycle of every request.
  struct RuleCounts {
    uint64_t commands = 0, unmodeled = 0;
    uint64_t aged_first = 0, aged_oldest = 0, oldest_ready = 0, hit_first = 0, aged_row = 0, hit_before_miss = 0;
    uint64_t oldest_bank = 0, oldest_turn = 0;  // column commands checked against the oldest aged request
    uint64_t violations = 0;
    std::map<std::string, uint64_t> broken;  // violations by rule
  };

  RuleCounts check_rules() {
    derive_enqueue_bounds();
    RuleCounts counts;
    std::vector<int> by_served;
    for (const OrderRequest& r : requests) {
      if (r.served != kNever) by_served.push_back(r.id);
    }
    std::sort(by_served.begin(), by_served.end(),
              [this](int a, int b) { return requests[size_t(a)].served < requests[size_t(b)].served; });

    // no PRE that no request asks for while a queued request hits the row
    for (const LonePre& p : lone_pres_) {
      for (const OrderRequest& z : requests) {
        if (z.bank != p.bank || z.row != p.row || z.handshake >= p.cycle || z.served <= p.cycle) continue;
        counts.hit_first++;
        if (std::max(z.enqueued_by, p.opened) <= p.cycle - kDecisionLag) {
          report(counts, "hit-first",
                 "cycle " + text(p.cycle) + ": PRE to bank " + text(p.bank) + " for no waiting request, but " + describe(z) +
                     " hits the open row and is queued");
        }
      }
    }

    for (const QueueCommand& q : queue_commands) {
      const OrderRequest& y = requests[size_t(q.request)];
      const Candidate* self = nullptr;
      for (const Candidate& c : q.waiting) {
        if (c.id == q.request) self = &c;
      }
      counts.commands++;
      if (!self || !self->legal) {
        counts.unmodeled++;
        continue;
      }
      const int64_t t = q.cycle;
      const int h = q.half;
      bool any_possibly_aged = false, any_write = false;
      for (const Candidate& c : q.waiting) {
        if (t >= requests[size_t(c.id)].handshake + h + 2) any_possibly_aged = true;
        any_write = any_write || requests[size_t(c.id)].write;
      }
      const bool y_young = t < y.handshake + h + 2;
      const int64_t y_ready = std::max(self->ready_since, y.handshake);

      // Requests that were queued in some cycle of the selection: those still waiting, and those
      // served in it.
      std::vector<int> present;
      for (const Candidate& c : q.waiting) present.push_back(c.id);
      auto first_served = std::lower_bound(by_served.begin(), by_served.end(), t - kDecisionLag,
                                           [this](int id, int64_t cycle) { return requests[size_t(id)].served < cycle; });
      for (auto it = first_served; it != by_served.end() && requests[size_t(*it)].served < t; ++it) present.push_back(*it);

      // While the oldest queued request is an aged miss no other request of its bank takes a column
      // command, and while it is an aged hit no request of the other direction does. Checked only
      // when one request was certainly the oldest queued one at the selection, aged, and a miss or
      // a hit in every cycle of it. Every column command is taken to reach the pins as long after
      // its selection as any other, so a request served kHitWindow or more cycles earlier had left.
      std::vector<int> queued;
      for (int id : present) {
        if (requests[size_t(id)].served > t - kHitWindow) queued.push_back(id);
      }
      const OrderRequest* oldest = q.column ? certain_oldest(queued, t) : nullptr;
      if (oldest && oldest->id != y.id && t >= oldest->enqueued_by + 2 * h + 1 + kDecisionLag) {
        if (miss_over(*oldest, t - kDecisionLag, t)) {
          counts.oldest_bank++;
          if (oldest->bank == y.bank) {
            violation(counts, "oldest-bank", q, *oldest, "was the oldest queued request, aged and a row miss of the bank");
          }
        } else if (!miss_in(*oldest, t - kDecisionLag, t)) {
          counts.oldest_turn++;
          if (oldest->write != y.write) {
            violation(counts, "oldest-turn", q, *oldest, "was the oldest queued request, aged and a row hit of the other direction");
          }
        }
      }
      for (const Candidate& z_state : q.waiting) {
        if (z_state.id == q.request) continue;
        const OrderRequest& z = requests[size_t(z_state.id)];
        const bool z_aged = z.enqueued_by != kNever && t >= z.enqueued_by + 2 * h + 1 + kDecisionLag;
        const bool older = certainly_older(z, y);
        const bool same_bus = (z_state.next == NEXT_COLUMN) == q.column;
        // A request to the open row is a hit from its enqueue or the row's ACT, whichever is later.
        const int64_t hit_since = z_state.next == NEXT_COLUMN ? std::max(z.enqueued_by, z_state.opened) : kNever;
        const bool hit = hit_since <= t - kDecisionLag;

        // no PRE of a row that a queued request hits, outside the age cap
        const bool closes_row = !q.column && q.op == HBM_ROW_PRE && z.bank == q.bank && z_state.next == NEXT_COLUMN && z.served != t;
        if (closes_row && y_young) {
          counts.hit_first++;
          if (hit) violation(counts, "hit-first", q, z, "hits the open row, is queued, and a PRE outside the age cap closed it");
        }
        // nor one that an older aged request hits
        if (closes_row && !y_young && z_aged && older) {
          counts.aged_row++;
          if (hit) {
            violation(counts, "aged-row", q, z, "was aged and older, hits the open row, and the PRE of a younger aged request closed it");
          }
        }

        // A PRE may wait for a request to the open row, so it counts as ready only when none of those
        // it may wait for was queued during the decision.
        const bool known = z_state.next == NEXT_COLUMN ? hit : z_state.next == NEXT_PRE ? !pre_may_wait(z, z_state, t, h) : true;
        const int64_t z_ready = z_state.next == NEXT_COLUMN ? std::max(z_state.ready_since, hit_since) : z_state.ready_since;
        const bool ready_first = known && z_state.legal && z_ready <= y_ready;

        // only aged requests issue while one is aged
        if (z_aged) {
          counts.aged_first++;
          if (y_young) violation(counts, "aged-first", q, z, "was aged, and a request that could not be aged issued");
        }
        // Oldest ready first among aged requests, row hits or not, in either direction. With reads and
        // writes aged the mode holds, so on the column bus only a pair of one direction is checked.
        // A hit of the bank of an aged miss that may have been the oldest queued request is held.
        if (z_aged && older && same_bus && known && (!q.column || z.write == y.write) &&
            !(q.column && oldest_miss_may_hold(present, z, t))) {
          counts.aged_oldest++;
          if (ready_first) violation(counts, "aged-oldest", q, z, "was aged, older and ready no later, and was passed over");
        }
        // oldest ready first among equals when nothing is aged
        if (!any_possibly_aged && older && same_bus && known && z.write == y.write) {
          counts.oldest_ready++;
          if (ready_first && !(z_state.next == NEXT_PRE && z_state.pre_blocked)) {
            violation(counts, "oldest-ready", q, z, "was older, of the same kind and ready no later, and was passed over");
          }
        }
        // With only reads waiting the PC is in read mode, and a ready row hit goes before any miss.
        // The first column command after hbm_phy_ready rises can come a cycle after a row command.
        if (!any_possibly_aged && !any_write && !q.column && !q.column_busy && q.phy_settled && z_state.next == NEXT_COLUMN &&
            known) {
          counts.hit_before_miss++;
          if (z_state.legal && std::max(z_state.legal_since, hit_since) <= t - kHitWindow) {
            violation(counts, "hit-before-miss", q, z, "was a row hit ready for the whole selection, with the column bus idle");
          }
        }
      }
    }
    return counts;
  }

  // Enqueued before b in every order the bounds leave open.
  bool certainly_older(const OrderRequest& a, const OrderRequest& b) const {
    return (a.port == b.port && a.write == b.write && a.seq < b.seq) || a.enqueued_by < b.handshake;
  }

  // Whether r was a row miss in some cycle of a range (miss_in) or in every one (miss_over).
  static bool miss_in(const OrderRequest& r, int64_t from, int64_t to) {
    for (const auto& span : r.miss_spans) {
      if (span.first <= to && span.second >= from) return true;
    }
    return false;
  }
  static bool miss_over(const OrderRequest& r, int64_t from, int64_t to) {
    for (const auto& span : r.miss_spans) {
      if (span.first <= from && span.second >= to) return true;
    }
    return false;
  }

  // The request that was certainly queued and the oldest of the listed ones for a command at cycle
  // t, or null when the bounds leave that open.
  const OrderRequest* certain_oldest(const std::vector<int>& present, int64_t t) const {
    for (int id : present) {
      const OrderRequest& x = requests[size_t(id)];
      if (x.enqueued_by > t - kDecisionLag || x.served <= t) continue;
      bool first = true;
      for (int other : present) {
        if (other != id && !certainly_older(x, requests[size_t(other)])) first = false;
      }
      if (first) return &x;
    }
    return nullptr;
  }

  // Whether a row miss of z's bank other than z may have been the oldest queued request in some
  // cycle of the selection, which holds the column commands of that bank.
  bool oldest_miss_may_hold(const std::vector<int>& present, const OrderRequest& z, int64_t t) const {
    for (int id : present) {
      const OrderRequest& x = requests[size_t(id)];
      if (id == z.id || x.bank != z.bank || !miss_in(x, t - kDecisionLag, t)) continue;
      bool passed = false;  // an older request was queued in the whole selection
      for (int other : present) {
        const OrderRequest& w = requests[size_t(other)];
        if (other != id && w.served > t && certainly_older(w, x)) passed = true;
      }
      if (!passed) return true;
    }
    return false;
  }

  // Whether the PRE of z may have waited for a request to its bank's open row. Outside the age cap
  // every queued request to that row holds it, and for an aged z every other aged one does.
  bool pre_may_wait(const OrderRequest& z, const Candidate& z_state, int64_t t, int h) const {
    const bool z_may_be_young = z.enqueued_by == kNever || t < z.enqueued_by + 2 * h + 1 + kDecisionLag;
    for (const OrderRequest& w : requests) {
      if (w.id == z.id || w.bank != z.bank || w.row != z_state.open_row) continue;
      if (w.handshake >= t || w.served < t - kDecisionLag) continue;
      if (z_may_be_young || t >= w.handshake + h + 2) return true;
    }
    return false;
  }

  // A line is admitted only after every earlier line of its channel, so a request is in its
  // queue before any later request of its channel issues.
  void derive_enqueue_bounds() {
    std::map<std::pair<int, int>, std::vector<int>> channels;
    for (const OrderRequest& r : requests) channels[{r.port, int(r.write)}].push_back(r.id);
    for (auto& entry : channels) {
      std::vector<int>& ids = entry.second;
      std::sort(ids.begin(), ids.end(), [this](int a, int b) { return requests[size_t(a)].seq < requests[size_t(b)].seq; });
      int64_t later = kNever;
      for (auto it = ids.rbegin(); it != ids.rend(); ++it) {
        OrderRequest& r = requests[size_t(*it)];
        r.enqueued_by = std::min({r.fenced, r.served, later});
        later = std::min(later, r.served);
      }
    }
  }

  // Command trace of the target PC, printed when SCHED_TRACE is set.
  void dump() const {
    if (!std::getenv("SCHED_TRACE")) return;
    const char* names[] = {"-", "ACT", "PRE", "PREA", "REFpb", "REFab"};
    for (const OrderRequest& r : requests) {
      std::printf("  request %s enqueued by %lld served %lld\n", describe(r).c_str(), (long long)r.enqueued_by,
                  (long long)r.served);
    }
    for (const CommandSeen& c : commands) {
      std::printf("  %lld %s bank %d row %d request %d\n", (long long)c.cycle,
                  c.column ? (c.op ? "WR" : "RD") : names[c.op < 6 ? c.op : 0], c.bank, c.row, c.request);
    }
  }

  std::string describe(const OrderRequest& r) const {
    return std::string(r.write ? "WR" : "RD") + " #" + text(r.id) + " (bank " + text(r.bank) + " row " + text(r.row) +
           " col " + text(r.col) + ", handshake " + text(r.handshake) + ")";
  }

 private:
  int add(uint64_t addr, int port, bool write, uint32_t salt) {
    OrderRequest r;
    r.id = int(requests.size());
    r.port = port;
    r.write = write;
    r.seq = channel_count_[port][write]++;
    const SpecLocation loc = spec_locate(tb_.tlm.regs.cfg, tb_.tlm.regs.cfg.device_line(port, addr));
    if (!loc.valid || loc.global_pc() != pc_) tb_.fail("test address " + text(int64_t(addr)) + " is not on the target PC");
    r.bank = loc.bank;
    r.row = loc.row;
    r.col = loc.col;
    requests.push_back(r);
    AxiBurst b = one_line(addr, uint32_t(r.id % 4));
    if (write) {
      tb_.hosts[size_t(port)]->queue_write(b, full_line(salt));
    } else {
      tb_.hosts[size_t(port)]->queue_read(b);
    }
    awaiting_[port][write].push_back(r.id);
    return r.id;
  }

  // Waits for an older request to the same line, except a read behind a read.
  bool line_blocked(const OrderRequest& r) const {
    for (int id : outstanding_) {
      const OrderRequest& o = requests[size_t(id)];
      if (id == r.id || o.handshake > r.handshake) continue;
      if (o.bank == r.bank && o.row == r.row && o.col == r.col && (o.write || r.write)) return true;
    }
    return false;
  }

  bool first_of_row(const OrderRequest& r) const {
    for (int id : outstanding_) {
      const OrderRequest& o = requests[size_t(id)];
      if (id != r.id && o.bank == r.bank && o.row == r.row && o.handshake < r.handshake) return false;
    }
    return true;
  }

  bool first_conflict(const OrderRequest& r) const {
    for (int id : outstanding_) {
      const OrderRequest& o = requests[size_t(id)];
      if (id != r.id && o.bank == r.bank && o.row != timing_.row(r.bank) && o.handshake < r.handshake) return false;
    }
    return true;
  }

  int attribute_row(int op, int bank, int row, int column_request) {
    int found = -1;
    bool any = false;
    for (int id : outstanding_) {
      const OrderRequest& r = requests[size_t(id)];
      if (id == column_request || r.bank != bank) continue;
      any = true;
      const bool match = op == HBM_ROW_ACT ? r.row == row : r.row != timing_.row(bank);
      if (match && (found < 0 || r.handshake < requests[size_t(found)].handshake)) found = id;
    }
    if (found >= 0) return found;
    if (op == HBM_ROW_PRE && (!any || refresh_on)) {
      refresh_pre++;
    } else if (op == HBM_ROW_PRE) {
      // every waiting request of the bank is to the open row
      reopen_pre++;
      lone_pres_.push_back({int64_t(tb_.cycle), bank, timing_.row(bank), timing_.opened_at(bank)});
    } else if (unmatched_++ < 4) {
      tb_.fail("PC " + text(pc_) + ": " + (op == HBM_ROW_ACT ? "ACT" : "PRE") + " to bank " + text(bank) +
               (op == HBM_ROW_ACT ? " row " + text(row) : std::string()) + " serves no waiting request");
    }
    return -1;
  }

  void snapshot(int64_t now, bool column, bool column_busy, int op, int bank, int request) {
    QueueCommand q{now, column, column_busy, now - phy_since_ > kDecisionLag, op, bank, request, half, {}};
    for (int id : outstanding_) {
      const OrderRequest& r = requests[size_t(id)];
      // The interface gives no rule for a PRE while row hits wait. The order seen fits a hold on
      // every PRE of the PC while any row hit waits, decided a cycle or two ahead, so such a PRE
      // is left unchecked.
      const bool blocked = r.next == NEXT_PRE && last_hit_waiting_ >= now - kDecisionLag;
      q.waiting.push_back({id, r.next, r.legal, r.ready_since, r.legal_since, blocked, timing_.row(r.bank), timing_.opened_at(r.bank)});
    }
    queue_commands.push_back(q);
  }

  void violation(RuleCounts& counts, const char* rule, const QueueCommand& q, const OrderRequest& z, const char* why) {
    const OrderRequest& y = requests[size_t(q.request)];
    const char* names[] = {"", "ACT", "PRE", "PREA", "REFpb", "REFab"};
    report(counts, rule, "cycle " + text(q.cycle) + ": " + (q.column ? (y.write ? "WR" : "RD") : names[q.op]) + " for " + describe(y) +
                       ", but " + describe(z) + " " + why);
  }

  void report(RuleCounts& counts, const char* rule, const std::string& message) {
    counts.violations++;
    counts.broken[rule]++;
    if (reported_++ < 8) tb_.fail(message);
  }

  TopBench& tb_;
  int pc_;
  PcTiming timing_;
  std::deque<int> awaiting_[kNumPorts][2];
  std::vector<int> outstanding_;
  int channel_count_[kNumPorts][2] = {};
  int unmatched_ = 0;
  int reported_ = 0;
  int64_t phy_since_ = 0;
  int64_t last_hit_waiting_ = kLongAgo;  // last cycle a request to an open row waited

  struct LonePre {
    int64_t cycle;
    int bank, row;
    int64_t opened;  // ACT of the row it closed
  };
  std::vector<LonePre> lone_pres_;  // PREs with refresh off that no waiting request needed
};

// ADDRESSES ON THE TARGET PC
// Host addresses of port 0, granule 0, by bank and row, with one address per column.
class RowMap {
 public:
  RowMap(TopBench& tb, int pc) {
    const TlmConfig& cfg = tb.tlm.regs.cfg;
    for (uint64_t line = 0; line < (uint64_t(1) << 20); line++) {
      const uint64_t addr = tb.host_addr(0, 0, line);
      const SpecLocation loc = spec_locate(cfg, cfg.device_line(0, addr));
      if (!loc.valid || loc.global_pc() != pc) continue;
      std::vector<uint64_t>& cols = rows_[loc.bank][loc.row];
      if (cols.empty()) cols.assign(16, 0);
      cols[size_t(loc.col)] = addr;
    }
  }

  // The index-th full row of a bank.
  int row(int bank, int index) const {
    int seen = 0;
    for (const auto& entry : rows_[bank]) {
      if (std::count(entry.second.begin(), entry.second.end(), 0u) == 0 && seen++ == index) return entry.first;
    }
    return -1;
  }

  uint64_t addr(int bank, int row, int col) const {
    auto it = rows_[bank].find(row);
    return it == rows_[bank].end() ? 0 : it->second[size_t(col)];
  }

 private:
  std::map<int, std::vector<uint64_t>> rows_[kBanks];
};

// BRING-UP
// Refresh is off from reset, so no REFpb or REFab falls between the queue commands.
Layout bring_up(TopBench& tb, uint32_t sched, bool refresh, int trefi = 1560,
                const std::vector<std::pair<int, uint32_t>>& timing = {}, int ref_limits = -1) {
  tb.power_up([&] {
    tb.tlm.regs.phy_ready_any = false;
    tb.apb_write(kRegSchedCtrl, sched);
    if (!refresh) tb.apb_write(kRegCtrl, 0);
    if (trefi != 1560) tb.apb_write(kRegTrefi, uint32_t(trefi));
    if (ref_limits >= 0) tb.apb_write(kRegRefLimits, uint32_t(ref_limits));
    for (const auto& entry : timing) tb.apb_write(kRegTiming + 4 * uint32_t(entry.first), entry.second);
  });
  Layout layout = tb.basic_layout(false);
  tb.program(layout);
  return layout;
}

void set_phy(TopBench& tb, bool ready) {
  for (int s = 0; s < kNumStacks; s++) tb.phy_ready[s] = ready;
  tb.tlm.regs.phy_ready_any = ready;
}

// SCHED_CTRL is locked, so it is written with every PHY down.
void write_sched(TopBench& tb, SchedWatch& watch, uint32_t value) {
  set_phy(tb, false);
  tb.run(4);
  tb.apb_write(kRegSchedCtrl, value);
  tb.apb_sync();
  watch.half = age_half(int(value >> 16) & 0x3FF);
}

bool open_row(TopBench& tb, SchedWatch& watch, const RowMap& map, int bank, int row, int col) {
  watch.read(map.addr(bank, row, col));
  if (!watch.wait_all(4000, "the read that opens a row")) return false;
  if (tb.pcs[size_t(kTargetPc)]->open_row(bank) != row) {
    tb.fail("bank " + text(bank) + " is not open at row " + text(row) + " after a read to it");
    return false;
  }
  return true;
}

std::string id_list(const std::vector<int>& ids) {
  std::string s;
  for (int id : ids) s += (s.empty() ? "" : " ") + text(id);
  return s;
}

void expect_order(TopBench& tb, const SchedWatch& watch, const std::vector<int>& expected, const std::string& what) {
  const std::vector<int> seen = watch.column_order(expected);
  if (seen != expected) tb.fail(what + ": column order " + id_list(seen) + ", expected " + id_list(expected));
}

void report_rules(TopBench& tb, SchedWatch& watch, std::vector<std::string>& notes, uint64_t least_pairs) {
  const SchedWatch::RuleCounts c = watch.check_rules();
  watch.dump();
  std::string broken;
  for (const auto& entry : c.broken) broken += (broken.empty() ? ": " : ", ") + entry.first + " " + text(int64_t(entry.second));
  const uint64_t pairs = c.aged_first + c.aged_oldest + c.oldest_ready + c.hit_first + c.aged_row + c.hit_before_miss;
  if (pairs < least_pairs) tb.fail("the order rules compared only " + text(int64_t(pairs)) + " request pairs");
  if (c.unmodeled * 10 > c.commands) {
    tb.fail(text(int64_t(c.unmodeled)) + " of " + text(int64_t(c.commands)) + " queue commands were not legal in the order checker's timing");
  }
  notes.push_back(text(int64_t(c.commands)) + " queue commands checked, " + text(int64_t(c.unmodeled)) + " not modeled (" + text(int64_t(c.aged_first)) + " aged-first, " +
                  text(int64_t(c.aged_oldest)) + " aged-oldest, " + text(int64_t(c.oldest_ready)) + " oldest-ready, " +
                  text(int64_t(c.hit_first)) + " hit-first, " + text(int64_t(c.aged_row)) + " aged-row, " +
                  text(int64_t(c.hit_before_miss)) + " hit-before-miss pairs, " + text(int64_t(c.oldest_bank)) +
                  " oldest-bank and " + text(int64_t(c.oldest_turn)) + " oldest-turn column commands, " +
                  text(int64_t(c.violations)) + " violations" + broken + ")");
}

// Queues reads to the rows and drops every PHY once their ACTs are out, so that the reads wait in
// the queue with their rows open and later requests to those rows are hits in the scheduler's own
// sense. Reads to rows that are open already are queued after the drop. Returns the ids of the
// reads, or an empty list.
std::vector<int> open_and_hold(TopBench& tb, SchedWatch& watch, const RowMap& map,
                               const std::vector<std::array<int, 3>>& rows) {
  // A read to a row that is already open is a row hit and takes no ACT, so it is queued once the
  // PHY is down.
  const HbmPcModel& model = *tb.pcs[size_t(kTargetPc)];
  std::vector<int> ids(rows.size(), -1);
  std::vector<int> opening;
  for (size_t i = 0; i < rows.size(); i++) {
    if (model.open_row(rows[i][0]) == rows[i][1]) continue;
    ids[i] = watch.read(map.addr(rows[i][0], rows[i][1], rows[i][2]));
    opening.push_back(ids[i]);
  }
  const bool seen = tb.run_until(
      [&] {
        for (int id : opening) {
          if (!watch.activated(id)) return false;
        }
        return true;
      },
      4000, "the ACTs of the opening reads");
  set_phy(tb, false);
  if (!seen) return {};
  for (int id : opening) {
    if (watch.served(id)) {
      tb.fail("an opening read issued before the PHY went down");
      return {};
    }
  }
  for (size_t i = 0; i < rows.size(); i++) {
    if (ids[i] < 0) ids[i] = watch.read(map.addr(rows[i][0], rows[i][1], rows[i][2]));
  }
  return ids;
}

int open_and_hold(TopBench& tb, SchedWatch& watch, const RowMap& map, int bank, int row, int col) {
  const std::vector<int> ids = open_and_hold(tb, watch, map, {{bank, row, col}});
  return ids.empty() ? -1 : ids[0];
}

// ROW HITS FIRST
// A read opens row R0 of bank b and stays queued. A read to another row of b and then reads to R0
// are queued behind it while the PHY is down. The hits must go first, in age order, then the miss.
void test_sched_row_hit_first(TopBench& tb, std::vector<std::string>& notes) {
  bring_up(tb, sched_value(kQueueDepth / 2, 1, 1023), false);
  SchedWatch watch(tb, kTargetPc);
  tb.on_cycle = [&watch] { watch.cycle(); };
  watch.half = age_half(1023);
  const RowMap map(tb, kTargetPc);

  const int first_bank = int(tb.rng.below(16));
  int rounds = 0;
  for (int round = 0; round < 3 && !tb.stalled; round++) {
    const int bank = (first_bank + 7 * round) % 16;
    const int r0 = map.row(bank, 0), r1 = map.row(bank, 1), r2 = map.row(bank, 2);
    if (r0 < 0 || r2 < 0) {
      tb.fail("no three full rows on bank " + text(bank));
      return;
    }
    const int opener = open_and_hold(tb, watch, map, bank, r0, 15);
    if (opener < 0) return;
    const size_t first_command = watch.commands.size();

    // the miss first, then the hits, and in round 1 a second miss among them
    std::vector<int> hits = {opener}, misses;
    misses.push_back(watch.read(map.addr(bank, r1, 0)));
    for (int i = 0; i < kQueueDepth - 2; i++) {
      if (round == 1 && i == kQueueDepth / 2) {
        misses.push_back(watch.read(map.addr(bank, r2, 1)));
        continue;
      }
      hits.push_back(watch.read(map.addr(bank, r0, i)));
    }
    if (!watch.fence()) return;
    tb.run(20);
    set_phy(tb, true);
    if (!watch.wait_all(8000, "the queued reads")) return;

    // every hit in age order, then the misses in age order
    std::vector<int> expected = hits;
    expected.insert(expected.end(), misses.begin(), misses.end());
    expect_order(tb, watch, expected, "round " + text(round));

    // the bank's row commands: none before the last hit, then a PRE and an ACT for each miss
    std::string rows_seen;
    int64_t last_hit = 0;
    for (int id : hits) last_hit = std::max(last_hit, watch.requests[size_t(id)].served);
    for (size_t i = first_command; i < watch.commands.size(); i++) {
      const CommandSeen& c = watch.commands[i];
      if (c.column || c.bank != bank) continue;
      if (c.cycle < last_hit) {
        tb.fail("round " + text(round) + ": row command " + text(c.op) + " to the bank at cycle " + text(c.cycle) +
                ", before the last hit at " + text(last_hit));
      }
      rows_seen += c.op == HBM_ROW_PRE ? "P" : c.op == HBM_ROW_ACT ? "A" : "?";
    }
    const std::string rows_expected = round == 1 ? "PAPA" : "PA";
    if (rows_seen != rows_expected) {
      tb.fail("round " + text(round) + ": row commands to the bank " + rows_seen + ", expected " + rows_expected);
    }
    rounds++;
  }

  // hits held open on one bank and misses to five closed banks of the other groups
  const int hit_bank = (first_bank + 1) % 16;
  std::vector<int> closed_banks;
  for (int b = 0; b < kBanks && closed_banks.size() < 5; b++) {
    const int bank = (hit_bank + 1 + 3 * b) % kBanks;
    if (bank_group(bank) != bank_group(hit_bank) && !tb.pcs[size_t(kTargetPc)]->bank_open(bank) &&
        std::find(closed_banks.begin(), closed_banks.end(), bank) == closed_banks.end()) {
      closed_banks.push_back(bank);
    }
  }
  const int hit_row = map.row(hit_bank, 0);
  if (closed_banks.size() == 5 && open_and_hold(tb, watch, map, hit_bank, hit_row, 15) >= 0) {
    for (int i = 0; i < kQueueDepth - 6; i++) watch.read(map.addr(hit_bank, hit_row, i));
    for (int bank : closed_banks) watch.read(map.addr(bank, map.row(bank, 0), 7));
    if (!watch.fence()) return;
    set_phy(tb, true);
    if (!watch.wait_all(8000, "hits and misses to closed banks")) return;
  } else if (closed_banks.size() != 5) {
    tb.fail("no five closed banks outside the hit bank's group");
  }
  tb.drain();
  tb.on_cycle = nullptr;
  report_rules(tb, watch, notes, 3);
  notes.push_back(text(rounds) + " rounds of " + text(kQueueDepth - 2) + " queued hits behind an older row miss");
}

// ROW LEFT OPEN
// The requirement's row-hit-first read plainly: a request to the row that is open in its bank is a
// row hit, whether or not another queued request has that row.
void test_sched_open_row_hit(TopBench& tb, std::vector<std::string>& notes) {
  bring_up(tb, sched_value(kQueueDepth / 2, 1, 1023), false);
  SchedWatch watch(tb, kTargetPc);
  tb.on_cycle = [&watch] { watch.cycle(); };
  watch.half = age_half(1023);
  const RowMap map(tb, kTargetPc);

  // a lone read to the open row needs no PRE or ACT
  const int first_bank = int(tb.rng.below(16));
  int reopened = 0;
  for (int round = 0; round < 4 && !tb.stalled; round++) {
    const int bank = (first_bank + 5 * round) % 16;
    const int r0 = map.row(bank, 0);
    if (!open_row(tb, watch, map, bank, r0, 15)) return;
    tb.run(40);
    const size_t before = watch.commands.size();
    watch.read(map.addr(bank, r0, round));
    if (!watch.wait_all(4000, "the lone read")) return;
    int row_commands = 0;
    for (size_t i = before; i < watch.commands.size(); i++) {
      if (!watch.commands[i].column && watch.commands[i].bank == bank) row_commands++;
    }
    if (row_commands) reopened++;
  }
  if (reopened) tb.fail(text(reopened) + " of 4 lone reads to the open row were served with a PRE and ACT of that row");

  // an older miss and younger hits, with nothing of the open row queued
  const int bank = (first_bank + 3) % 16;
  const int r0 = map.row(bank, 1), r1 = map.row(bank, 2);
  if (!open_row(tb, watch, map, bank, r0, 15)) return;
  set_phy(tb, false);
  std::vector<int> expected;
  const int miss = watch.read(map.addr(bank, r1, 0));
  for (int i = 0; i < kQueueDepth - 1; i++) expected.push_back(watch.read(map.addr(bank, r0, i)));
  expected.push_back(miss);
  if (!watch.fence()) return;
  set_phy(tb, true);
  if (!watch.wait_all(8000, "the queued reads")) return;
  expect_order(tb, watch, expected, "hits to a row left open behind an older miss");
  tb.drain();
  tb.on_cycle = nullptr;
  report_rules(tb, watch, notes, 0);
  notes.push_back(text(reopened) + " of 4 lone reads to an open row reopened it; " + text(int64_t(watch.reopen_pre)) +
                  " PREs closed a row that every waiting request of the bank hit");
}

// AGE CAP
// A queue as in the row-hit test, with tCCD_L at 40 so that the hits outlast the age cap. The miss
// may not be served before it can be aged, and no hit may go before it once it must be aged. With
// the fill taking about 45 cycles, a cap of 200 makes the miss wait for at least one hit and go
// before at least one, the cap of 64 checks the upper bound and that of 500 the lower. Every cap
// runs on two banks, so that a queue of 8 also gives the order rules enough pairs.
void test_sched_age_cap(TopBench& tb, std::vector<std::string>& notes) {
  const int ccd_l = 40;
  bring_up(tb, sched_value(kQueueDepth / 2, 1, 1023), false, 1560, {{kTimingCcdL, uint32_t(ccd_l)}});
  SchedWatch watch(tb, kTargetPc);
  tb.on_cycle = [&watch] { watch.cycle(); };
  const RowMap map(tb, kTargetPc);

  const int caps[3] = {64, 200, 500};
  int bank = int(tb.rng.below(16));
  int waited_for_hit = 0, went_before_hit = 0;
  for (int phase = 0; phase < 6 && !tb.stalled; phase++) {
    const int cap = caps[phase % 3];
    const int half = age_half(cap);
    write_sched(tb, watch, sched_value(kQueueDepth / 2, 1, cap));
    set_phy(tb, true);
    tb.run(4);
    bank = (bank + 5) % 16;
    const int r0 = map.row(bank, 0), r1 = map.row(bank, 1);
    const int opener = open_and_hold(tb, watch, map, bank, r0, 15);
    if (opener < 0) return;
    const int miss = watch.read(map.addr(bank, r1, 3));
    std::vector<int> hits = {opener};
    for (int i = 0; i < kQueueDepth - 2; i++) hits.push_back(watch.read(map.addr(bank, r0, i)));
    if (!watch.fence()) return;
    set_phy(tb, true);
    if (!watch.wait_all(20000, "the queued reads")) return;

    const OrderRequest& x = watch.requests[size_t(miss)];
    int64_t pre = kNever;
    for (const CommandSeen& c : watch.commands) {
      if (!c.column && c.op == HBM_ROW_PRE && c.bank == bank && c.cycle > x.handshake && pre == kNever) pre = c.cycle;
    }
    const int64_t earliest = x.handshake + half + 2;
    const int64_t must_aged = x.fenced + 2 * half + 1 + kDecisionLag;
    int hits_before = 0, hits_late = 0;
    for (int id : hits) {
      const int64_t served = watch.requests[size_t(id)].served;
      if (served < x.served) hits_before++;
      if (served < x.served && served >= must_aged) hits_late++;
    }
    const std::string label = "age cap " + text(cap) + " (aged " + text(half + 2) + " to " + text(2 * half + 1) +
                              " cycles after enqueue)";
    if (pre == kNever) {
      tb.fail(label + ": no PRE for the row miss");
    } else if (pre < earliest && hits_before < int(hits.size())) {
      tb.fail(label + ": the row miss's PRE came " + text(pre - x.handshake) +
              " cycles after its handshake, before it could be aged, with hits queued");
    }
    if (hits_late > 0) tb.fail(label + ": " + text(hits_late) + " hits issued after the row miss had to be aged");
    if (pre != kNever && pre > must_aged + tb.timing.rtp) {
      tb.fail(label + ": the row miss's PRE came " + text(pre - x.fenced) + " cycles after its fence, limit " +
              text(must_aged + tb.timing.rtp - x.fenced));
    }
    waited_for_hit += hits_before > 1;
    went_before_hit += hits_before < int(hits.size());
    notes.push_back(label + ": PRE " + text(pre - x.handshake) + " cycles after the handshake (fence at " +
                    text(x.fenced - x.handshake) + "), " + text(hits_before) + " of " + text(int64_t(hits.size())) +
                    " hits first");
  }
  if (!waited_for_hit || !went_before_hit) {
    tb.fail("no cap made the row miss both wait for a queued hit and go before one");
  }
  tb.drain();
  tb.on_cycle = nullptr;
  report_rules(tb, watch, notes, 20);
}

// AGE ORDER
// Reads to closed banks, then to other rows of the banks they opened, queued with the PHY down and
// released in short bursts, so that the queue slots no longer follow age. Then a mixed queue of
// reads and writes, each fenced on its own, released only once every entry is aged.
void test_sched_age_order(TopBench& tb, std::vector<std::string>& notes) {
  bring_up(tb, sched_value(kQueueDepth, 1, 1023), false);
  SchedWatch watch(tb, kTargetPc);
  tb.on_cycle = [&watch] { watch.cycle(); };
  watch.half = age_half(1023);
  const RowMap map(tb, kTargetPc);

  // distinct banks, bank groups in turn, so that every miss is ready as soon as any younger one
  std::vector<int> order;
  int group_bank[4][4];
  for (int g = 0; g < 4; g++) {
    for (int k = 0; k < 4; k++) group_bank[g][k] = 4 * g + k;
    for (int k = 3; k > 0; k--) std::swap(group_bank[g][k], group_bank[g][tb.rng.below(uint64_t(k + 1))]);
  }
  for (int k = 0; k < 4; k++) {
    for (int g = 0; g < 4; g++) order.push_back(group_bank[g][k]);
  }
  order.resize(size_t(kQueueDepth));

  set_phy(tb, false);
  std::vector<int> first;
  for (int bank : order) first.push_back(watch.read(map.addr(bank, map.row(bank, 0), int(tb.rng.below(16)))));
  if (!watch.fence()) return;
  set_phy(tb, true);
  if (!watch.wait_all(8000, "reads to closed banks")) return;
  expect_order(tb, watch, first, "reads to closed banks");
  std::vector<int> act_order;
  for (const CommandSeen& c : watch.commands) {
    if (!c.column && c.op == HBM_ROW_ACT && c.request >= 0) act_order.push_back(c.request);
  }
  if (act_order != first) tb.fail("ACT order " + id_list(act_order) + ", expected " + id_list(first));

  // waves of conflicts and hits, released a few cycles at a time
  int waves = 0;
  for (int wave = 0; wave < 6 && !tb.stalled; wave++) {
    set_phy(tb, false);
    tb.run(4);
    while (watch.waiting() < size_t(kQueueDepth)) {
      const int bank = int(tb.rng.below(16));
      const int row = map.row(bank, int(tb.rng.below(3)));
      const int col = int(tb.rng.below(16));
      bool clash = false;
      for (const OrderRequest& r : watch.requests) {
        if (r.served == kNever && r.bank == bank && r.row == row && r.col == col) clash = true;
      }
      if (clash) continue;
      watch.read(map.addr(bank, row, col));
      if (!tb.run_until([&watch] { return watch.handshakes_done(); }, 2000, "a read handshake")) return;
    }
    if (!watch.fence()) return;
    set_phy(tb, true);
    tb.run(uint64_t(tb.rng.range(6, 30)));
    waves++;
  }
  set_phy(tb, true);
  if (!watch.wait_all(8000, "the waves")) return;

  // every entry but two aged, reads and writes mixed, then two young reads
  write_sched(tb, watch, sched_value(kQueueDepth, 1, 200));
  const int half = watch.half;
  set_phy(tb, true);
  const int held_bank = int(tb.rng.below(16)), held_row = map.row(held_bank, 1);
  const int held = open_and_hold(tb, watch, map, held_bank, held_row, 15);
  if (held < 0) return;
  std::vector<int> aged = {held};
  for (int i = 0; i < kQueueDepth - 3 && !tb.stalled; i++) {
    int bank, row, col;
    bool clash;
    do {
      bank = int(tb.rng.below(16));
      row = map.row(bank, int(tb.rng.below(3)));
      col = int(tb.rng.below(16));
      clash = bank == held_bank;
      for (int id : aged) {
        const OrderRequest& r = watch.requests[size_t(id)];
        if (r.bank == bank && r.row == row && r.col == col) clash = true;
      }
    } while (clash);
    const uint64_t addr = map.addr(bank, row, col);
    aged.push_back(tb.rng.chance(0.4) ? watch.write(addr, 900 + uint32_t(i)) : watch.read(addr));
    if (!watch.fence()) return;
  }
  tb.run(uint64_t(2 * half + 1 + 2 * kDecisionLag));
  // reads to the held row are row hits at once, and must still wait for every aged request
  std::vector<int> young;
  for (int i = 0; i < 2; i++) young.push_back(watch.read(map.addr(held_bank, held_row, i)));
  if (!watch.fence()) return;
  set_phy(tb, true);
  if (!watch.wait_all(8000, "the aged queue")) return;
  const std::vector<int> aged_seen = watch.column_order(aged);
  int64_t last_aged = 0, first_young = kNever;
  for (int id : aged) last_aged = std::max(last_aged, watch.requests[size_t(id)].served);
  for (int id : young) first_young = std::min(first_young, watch.requests[size_t(id)].served);
  int64_t young_until = kNever;  // no young read can be aged before this
  for (int id : young) young_until = std::min(young_until, watch.requests[size_t(id)].handshake + half + 2);
  if (first_young < last_aged && first_young < young_until) {
    tb.fail("a young read issued at cycle " + text(first_young) + ", before the last aged request at " + text(last_aged));
  }
  int inversions = 0;
  for (size_t i = 1; i < aged_seen.size(); i++) inversions += aged_seen[i] < aged_seen[i - 1];

  tb.drain();
  tb.on_cycle = nullptr;
  report_rules(tb, watch, notes, 50);
  notes.push_back(text(waves) + " waves; aged queue served as " + id_list(aged_seen) + " (" + text(inversions) +
                  " places where a younger aged request went first), then the young reads " + id_list(watch.column_order(young)));
}

// READ AND WRITE BATCHING
// No batch may end above the low watermark within 15 cycles of its last WR, and a queue above the
// high watermark must give one batch down to the low watermark. The interface does not define an
// eligible read, and every RD leaves a cycle in which no read can issue, so the start of a batch
// below the high watermark cannot be checked at the pins and is only reported.
struct BatchCounts {
  int64_t switches_to_write = 0, switches_to_read = 0, early_ends = 0;
  int64_t reads = 0, writes = 0;
};

BatchCounts check_batches(TopBench& tb, SchedWatch& watch, size_t first_command, int low) {
  watch.check_rules();
  BatchCounts counts;
  const int half = watch.half;
  const std::vector<CommandSeen>& commands = watch.commands;
  int64_t last_write = kLongAgo;
  int last = -1;
  for (size_t i = first_command; i < commands.size(); i++) {
    const CommandSeen& c = commands[i];
    if (!c.column) continue;
    const int64_t t = c.cycle;
    c.op ? counts.writes++ : counts.reads++;
    bool aged = false;
    int queued_writes = 0;
    for (const OrderRequest& r : watch.requests) {
      if (r.handshake == kNever || r.handshake > t || r.served < t) continue;
      aged = aged || t >= r.handshake + half + 2;
      if (r.write && r.enqueued_by < t - kDecisionLag && r.served > t) queued_writes++;
    }
    if (last == 0 && c.op == 1) counts.switches_to_write++;
    // a batch that ends within 15 cycles of its last WR must be at the low watermark
    if (last == 1 && c.op == 0) {
      counts.switches_to_read++;
      if (!aged && t - last_write <= 15 && queued_writes > low && counts.early_ends++ < 4) {
        tb.fail("RD at cycle " + text(t) + " ended a batch " + text(t - last_write) + " cycles after its last WR with " +
                text(queued_writes) + " writes queued, above the low watermark of " + text(low));
      }
    }
    if (c.op == 1) last_write = t;
    last = c.op;
  }
  return counts;
}

void test_sched_batching(TopBench& tb, std::vector<std::string>& notes) {
  const int high = kQueueDepth == 16 ? 7 : 3;
  const int low = kQueueDepth == 16 ? 3 : 1;
  bring_up(tb, sched_value(high, low, 1023), false);
  SchedWatch watch(tb, kTargetPc);
  tb.on_cycle = [&watch] { watch.cycle(); };
  watch.half = age_half(1023);
  const RowMap map(tb, kTargetPc);

  const int read_bank = int(tb.rng.below(16));
  const int write_bank = (read_bank + 6) % 16;
  const int read_row = map.row(read_bank, 0), write_row = map.row(write_bank, 0);
  auto is_write = [&watch](int id) { return watch.requests[size_t(id)].write; };

  // below the high watermark: every read, then the writes
  std::vector<int> reads = open_and_hold(tb, watch, map, {{read_bank, read_row, 15}, {write_bank, write_row, 15}});
  if (reads.empty()) return;
  std::vector<int> writes;
  for (int i = 0; i < kQueueDepth - 2 - (high - 1); i++) reads.push_back(watch.read(map.addr(read_bank, read_row, i)));
  if (!watch.fence()) return;
  for (int i = 0; i < high - 1; i++) writes.push_back(watch.write(map.addr(write_bank, write_row, i), 100 + uint32_t(i)));
  if (!watch.fence()) return;
  set_phy(tb, true);
  if (!watch.wait_all(8000, "the queue below the high watermark")) return;
  std::vector<int> all = reads;
  all.insert(all.end(), writes.begin(), writes.end());
  std::vector<int> seen = watch.column_order(all);
  size_t last_read = 0, first_write = seen.size();
  for (size_t i = 0; i < seen.size(); i++) {
    if (!is_write(seen[i])) last_read = i;
    if (is_write(seen[i]) && first_write == seen.size()) first_write = i;
  }
  // The interface does not define an eligible read, so writes below the high watermark may go
  // in a cycle in which no read can issue. That is reported, and check_batches holds the rest.
  const bool writes_waited = first_write > last_read;

  // above it: a batch down to the low watermark, the reads, then the rest of the writes
  reads = open_and_hold(tb, watch, map, {{read_bank, read_row, 14}, {write_bank, write_row, 14}});
  if (reads.empty()) return;
  writes.clear();
  for (int i = 0; i < kQueueDepth - 2 - (high + 1); i++) reads.push_back(watch.read(map.addr(read_bank, read_row, i)));
  if (!watch.fence()) return;
  for (int i = 0; i < high + 1; i++) writes.push_back(watch.write(map.addr(write_bank, write_row, i), 200 + uint32_t(i)));
  if (!watch.fence()) return;
  set_phy(tb, true);
  if (!watch.wait_all(8000, "the queue above the high watermark")) return;
  all = reads;
  all.insert(all.end(), writes.begin(), writes.end());
  seen = watch.column_order(all);
  // The specification does not say whether a write can issue while hbm_phy_ready is low, so the
  // switch to writes may follow one read.
  size_t at = 0;
  while (at < seen.size() && at < 1 && !is_write(seen[at])) at++;
  size_t batch = 0;
  while (at < seen.size() && is_write(seen[at])) {
    at++;
    batch++;
  }
  if (batch != size_t(high + 1 - low)) {
    tb.fail(text(high + 1) + " writes above the high watermark: first batch of " + text(int64_t(batch)) + " writes, expected " +
            text(high + 1 - low) + " (column order " + id_list(seen) + ", writes are " + id_list(writes) + ")");
  }

  // steady mix, two reads to a write, on one row of each of four banks
  std::vector<std::array<int, 3>> read_lines, write_lines;
  for (int k = 0; k < 4; k++) {
    const int bank = (read_bank + 4 * k + 1) % 16;
    for (int c = 0; c < 16; c++) (c % 3 == 0 ? write_lines : read_lines).push_back({bank, map.row(bank, 1), c});
  }
  const uint64_t stream_cycles = 3000;
  const uint64_t stream_end = tb.cycle + stream_cycles;
  uint32_t salt = 1000;
  int64_t reads_made = 0, writes_made = 0;
  tb.on_cycle = [&] {
    watch.cycle();
    if (tb.cycle >= stream_end) return;
    AxiHostAgent& host = *tb.hosts[0];
    while (host.queued_reads() + host.outstanding() < size_t(3 * kQueueDepth)) {
      const auto& line = read_lines[tb.rng.below(read_lines.size())];
      watch.read(map.addr(line[0], line[1], line[2]));
      reads_made++;
    }
    while (2 * writes_made < reads_made && host.queued_writes() < 2) {
      const auto& line = write_lines[tb.rng.below(write_lines.size())];
      watch.write(map.addr(line[0], line[1], line[2]), salt++);
      writes_made++;
    }
  };
  tb.run(stream_cycles);
  tb.on_cycle = [&watch] { watch.cycle(); };
  if (!watch.wait_all(20000, "the steady mix")) return;
  const BatchCounts counts = check_batches(tb, watch, 0, low);
  if (counts.reads < 300 || counts.writes < 100) {
    tb.fail("only " + text(counts.reads) + " reads and " + text(counts.writes) + " writes");
  }
  if (counts.switches_to_write < 10) tb.fail("only " + text(counts.switches_to_write) + " batches");
  tb.drain();
  tb.on_cycle = nullptr;
  tb.check_counters();
  report_rules(tb, watch, notes, 0);
  notes.push_back("watermarks " + text(high) + "/" + text(low) + ": writes below the high watermark " +
                  (writes_waited ? "waited for every read" : "went among the reads") + ", first batch " + text(int64_t(batch)) +
                  " writes; all phases " +
                  text(counts.reads) + " reads, " + text(counts.writes) + " writes in " + text(counts.switches_to_write) +
                  " batches (" + text(counts.writes / std::max<int64_t>(1, counts.switches_to_write)) + " writes each on average), " +
                  text(counts.early_ends) + " ended above the low watermark");
}

// REFRESH ROUND-ROBIN OVER IDLE BANKS
// Every REFpb and every PRE for one is checked against a model of its PC's refresh pointer, from
// reset on: at the reset tick period with every PC idle, under reads to four banks of the target PC
// at a time, hot, and at a period of 800. No REFpb may go to a bank with a queued request.
struct RefreshPointer {
  int pointer = 0;  // bank 0 after reset
  int closing = -1;  // bank closed by a PRE for its REFpb
  int64_t closing_at = kLongAgo;
  int credit = 0;  // pace credits, none after reset
  int64_t one_since = kNever, two_since = kNever;
  std::deque<int64_t> delivery;
  std::array<bool, kBanks> open{};
  std::array<int64_t, kBanks> closed, refreshed, active;
  int64_t forced = kLongAgo;  // last PREA or REFab
  std::vector<int> banks;     // every REFpb in order
  std::vector<int64_t> cycles;
  uint64_t refab = 0, to_pointer = 0, past_pointer = 0;
  std::vector<int> maybe;  // banks where a PRE for refresh may have left the pointer, with idle close on

  RefreshPointer() {
    closed.fill(kLongAgo);
    refreshed.fill(kLongAgo);
    active.fill(kLongAgo);
  }
};

class RoundRobinModel {
 public:
  // A bank passed over is a fault only when it could take a REFpb for this many cycles, the 16 of
  // one scan lap and a margin for the selection.
  static constexpr int kLap = 20;

  RoundRobinModel(TopBench& tb, const SchedWatch& watch) : tb_(tb), watch_(watch) { last_tick_.fill(kLongAgo); }

  const RefreshPointer& pc(int g) const { return pcs_[size_t(g)]; }
  uint64_t refresh_pres = 0, faults = 0;
  // With idle close on, a PRE that no queued request asked for may be an idle PRE, which leaves the
  // pointer where it is, or may close the bank for its REFpb. Both readings are kept until the next
  // REFpb, which must fit one of them.
  bool idle_close = false;

  // Runs after the watch has seen the cycle. target_refresh_pre tells whether the watch took the
  // target PC's PRE of this cycle for one that closes an idle bank for its REFpb.
  void cycle(bool target_refresh_pre) {
    if (!tb_.rst_n) {
      for (auto& p : pcs_) p = RefreshPointer();
      last_tick_.fill(kLongAgo);
      return;
    }
    const int64_t now = int64_t(tb_.cycle);
    for (int s = 0; s < kNumStacks; s++) {
      if (tb_.tick_now[s]) last_tick_[size_t(s)] = now;
      if (!tb_.tickers[size_t(s)]->pace()) continue;
      for (int p = 0; p < kPcsPerStack; p++) pcs_[size_t(s * kPcsPerStack + p)].delivery.push_back(now + 3 * p);
    }

    for (int g = 0; g < kNumPcs; g++) {
      RefreshPointer& p = pcs_[size_t(g)];
      bool pulse = false;
      while (!p.delivery.empty() && p.delivery.front() <= now) {
        pulse = true;
        p.delivery.pop_front();
      }

      bool refpb = false;
      if (get_bits(tb_.dut->hbm_row_valid, g, 1)) {
        const int op = int(get_bits(tb_.dut->hbm_row_cmd, g * 3, 3));
        const int bank = int(get_bits(tb_.dut->hbm_row_bank, g * 4, 4));
        switch (op) {
          case HBM_ROW_ACT:
            p.open[size_t(bank)] = true;
            p.active[size_t(bank)] = now;
            break;
          case HBM_ROW_PRE:
            // only the target PC takes requests, so a PRE elsewhere can only be for a REFpb
            if (g != kTargetPc || target_refresh_pre) {
              refresh_pres++;
              if (idle_close) {
                maybe_refresh_pre(g, bank, now);
              } else {
                pointer_event(g, bank, now, false);
              }
            }
            if (p.open[size_t(bank)]) p.closed[size_t(bank)] = now;
            p.open[size_t(bank)] = false;
            break;
          case HBM_ROW_PREA:
            for (int k = 0; k < kBanks; k++) {
              if (p.open[size_t(k)]) p.closed[size_t(k)] = now;
              p.open[size_t(k)] = false;
            }
            p.forced = now;
            p.closing = -1;
            break;
          case HBM_ROW_REFAB:
            p.forced = now;
            p.closing = -1;
            p.refab++;
            break;
          case HBM_ROW_REFPB:
            if (idle_close) {
              either_refpb(g, bank, now);
            } else {
              pointer_event(g, bank, now, true);
            }
            p.refreshed[size_t(bank)] = now;
            p.banks.push_back(bank);
            p.cycles.push_back(now);
            refpb = true;
            break;
          default:
            break;
        }
      }
      if (get_bits(tb_.dut->hbm_col_valid, g, 1)) p.active[get_bits(tb_.dut->hbm_col_bank, g * 4, 4)] = now;

      // a pulse and a REFpb in one cycle leave the credits as they were
      if (pulse && !refpb) p.credit = std::min(2, p.credit + 1);
      if (refpb && !pulse) p.credit = std::max(0, p.credit - 1);
      p.one_since = p.credit >= 1 ? std::min(p.one_since, now) : kNever;
      p.two_since = p.credit == 2 ? std::min(p.two_since, now) : kNever;
    }
  }

 private:
  void fault(const std::string& what) {
    if (faults++ < 6) tb_.fail(what);
  }

  bool busy(int g, int bank, int64_t since) const {
    const RefreshPointer& p = pcs_[size_t(g)];
    return p.active[size_t(bank)] >= since || (g == kTargetPc && watch_.last_outstanding[bank] >= since);
  }

  // Whether bank k, at or after the pointer and ahead of bank b, certainly could have taken a REFpb
  // through the last lap.
  bool certain(int g, int k, int b, int64_t now) const {
    const RefreshPointer& p = pcs_[size_t(g)];
    const HbmTiming& t = tb_.timing;
    const HbmPcModel& model = *tb_.pcs[size_t(g)];
    const int64_t from = now - kLap;
    if (busy(g, k, from)) return false;
    if (p.open[size_t(k)] || p.closed[size_t(k)] >= from - t.rp) return false;
    if (p.refreshed[size_t(k)] >= from - t.rfcpb) return false;
    if (p.forced >= from - t.rfcab) return false;
    for (int j = 0; j < kBanks; j++) {
      if (model.owed(j) >= t.postpone_limit) return false;
    }

    // A tick in the lap, or just before it, counts one refresh less, as a margin on the cycle in
    // which the tick is counted.
    const int owed = model.owed(k);
    const int owed_low = owed - (last_tick_[size_t(g / kPcsPerStack)] >= from - 2 ? 1 : 0);
    if (owed_low <= 1 - t.pullin_limit) return false;

    // Owing at least as much as b, k is let through by every rule that let b through, and the pace
    // credits, the two refresh timers and tRREFD hold for the whole PC.
    if (owed >= model.owed(b)) return true;

    // otherwise k must have been able to take one on its own for the whole lap
    int recent = 0;
    for (auto it = p.cycles.rbegin(); it != p.cycles.rend() && *it > from - t.rfcpb; ++it) {
      if (*it >= from - t.rrefd) return false;
      recent++;
    }
    if (recent >= 2) return false;
    const int64_t held = owed_low >= 2 ? p.one_since : p.two_since;
    return held <= from;
  }

  // First bank from the pointer q up to b that certainly could have taken a REFpb, or -1.
  int passed_over(int g, int q, int b, int64_t now) const {
    for (int k = q; k != b; k = (k + 1) % kBanks) {
      if (certain(g, k, b, now)) return k;
    }
    return -1;
  }

  void maybe_refresh_pre(int g, int b, int64_t now) {
    RefreshPointer& p = pcs_[size_t(g)];
    std::vector<int> from = p.maybe;
    from.push_back(p.pointer);
    for (int q : from) {
      if (passed_over(g, q, b, now) < 0) {
        p.maybe.push_back(b);
        return;
      }
    }
  }

  void either_refpb(int g, int b, int64_t now) {
    RefreshPointer& p = pcs_[size_t(g)];
    const HbmPcModel& model = *tb_.pcs[size_t(g)];
    std::vector<int> from = p.maybe;
    from.push_back(p.pointer);
    int skipped = -1;
    bool fits = false;
    for (int q : from) {
      const int k = passed_over(g, q, b, now);
      fits = fits || k < 0;
      if (k >= 0 && skipped < 0) skipped = k;
    }
    if (!fits) {
      fault("PC " + text(g) + ": REFpb to bank " + text(b) + " at cycle " + text(now) + " with the pointer at bank " +
            text(p.pointer) + " passed over idle bank " + text(skipped) + ", which owes " + text(model.owed(skipped)) +
            " against " + text(model.owed(b)) + ", and no PRE since the last REFpb can have moved the pointer past it");
    }
    if (p.pointer == b || std::find(p.maybe.begin(), p.maybe.end(), b) != p.maybe.end()) {
      p.to_pointer++;
    } else {
      p.past_pointer++;
    }
    p.pointer = (b + 1) % kBanks;
    p.maybe.clear();
    p.closing = -1;
  }

  // A REFpb, or a PRE that closes an idle bank for one, at bank b. The banks from the pointer up to
  // b are passed over.
  void pointer_event(int g, int b, int64_t now, bool is_refpb) {
    RefreshPointer& p = pcs_[size_t(g)];
    const HbmPcModel& model = *tb_.pcs[size_t(g)];
    const std::string what = "PC " + text(g) + ": " + (is_refpb ? "REFpb" : "PRE for refresh") + " to bank " + text(b) +
                             " at cycle " + text(now);
    if (is_refpb && p.closing >= 0 && p.closing != b && !busy(g, p.closing, p.closing_at)) {
      fault(what + ", but the PRE at cycle " + text(p.closing_at) + " closed idle bank " + text(p.closing) +
            " for its REFpb, which must come next");
    }
    for (int k = p.pointer; k != b; k = (k + 1) % kBanks) {
      if (!certain(g, k, b, now)) continue;
      fault(what + " with the pointer at bank " + text(p.pointer) + " passed over idle bank " + text(k) + ", which owes " +
            text(model.owed(k)) + " against " + text(model.owed(b)) + " (round-robin from bank 0 after reset, ascending)");
      break;
    }
    if (!is_refpb) {
      p.pointer = b;
      p.closing = b;
      p.closing_at = now;
      return;
    }
    if (p.pointer == b) {
      p.to_pointer++;
    } else {
      p.past_pointer++;
    }
    p.pointer = (b + 1) % kBanks;
    p.closing = -1;
  }

  TopBench& tb_;
  const SchedWatch& watch_;
  std::array<RefreshPointer, kNumPcs> pcs_;
  std::array<int64_t, kNumStacks> last_tick_;
};

// REFpbs of every PC in a phase, from index from[g] on. Every PC must issue more than one lap of
// them, and the count of PCs whose every REFpb went to the bank at its pointer is returned.
int check_idle_phase(TopBench& tb, const RoundRobinModel& pointers, const std::vector<size_t>& from, const std::string& label,
                     int& reported) {
  int in_turn = 0;
  for (int g = 0; g < kNumPcs; g++) {
    const std::vector<int>& banks = pointers.pc(g).banks;
    const size_t count = banks.size() - from[size_t(g)];
    if (count < size_t(kBanks + 1)) {
      if (reported++ < 6) tb.fail(label + ": PC " + text(g) + " issued only " + text(int64_t(count)) + " REFpb while idle");
      continue;
    }
    bool ascending = true;
    for (size_t i = std::max<size_t>(from[size_t(g)], 1); i < banks.size(); i++) {
      ascending = ascending && banks[i] == (banks[i - 1] + 1) % kBanks;
    }
    if (from[size_t(g)] == 0) ascending = ascending && banks[0] == 0;
    in_turn += ascending;
  }
  return in_turn;
}

void test_refresh_round_robin(TopBench& tb, std::vector<std::string>& notes) {
  const int trefi = 1560;
  bring_up(tb, sched_value(kQueueDepth / 2, 1, 256), true, trefi);
  SchedWatch watch(tb, kTargetPc);
  watch.refresh_on = true;
  const RowMap map(tb, kTargetPc);
  RoundRobinModel pointers(tb, watch);
  int reported = 0;

  // the model starts from the pointer after reset, so it must see the first REFpb of every PC
  uint64_t early = 0;
  for (int g = 0; g < kNumPcs; g++) early += tb.pcs[size_t(g)]->refpb();
  if (early) {
    tb.fail(text(int64_t(early)) + " REFpbs came before the test watched the command buses");
    return;
  }

  tb.on_cycle = [&] {
    const uint64_t refresh_pre = watch.refresh_pre;
    watch.cycle();
    pointers.cycle(watch.refresh_pre != refresh_pre);
  };

  auto mark = [&pointers] {
    std::vector<size_t> from(kNumPcs);
    for (int g = 0; g < kNumPcs; g++) from[size_t(g)] = pointers.pc(g).banks.size();
    return from;
  };

  // every PC idle at the reset period, from the first REFpb after reset
  // The pace counter is held through the 1,024 cycles of reset recovery, so the first REFpbs come
  // late and this phase runs longer than the later ones.
  std::vector<size_t> from = mark();
  tb.run(3000);
  const int in_turn_cold = check_idle_phase(tb, pointers, from, "tREFI 1560", reported);

  // reads on four banks at a time
  const RefreshPointer& target = pointers.pc(kTargetPc);
  const size_t busy_from = target.banks.size();
  const uint64_t to_pointer_before = target.to_pointer, past_pointer_before = target.past_pointer;
  const int first_busy = int(tb.rng.below(16));
  for (int phase = 0; phase < 2 && !tb.stalled; phase++) {
    std::vector<int> busy;
    for (int k = 0; k < 4; k++) busy.push_back((first_busy + 3 * k + 8 * phase) % kBanks);
    const uint64_t end = tb.cycle + uint64_t(trefi / 2);
    while (tb.cycle < end && !tb.stalled) {
      AxiHostAgent& host = *tb.hosts[0];
      while (host.queued_reads() + host.outstanding() < size_t(2 * kQueueDepth)) {
        const int bank = busy[tb.rng.below(busy.size())];
        watch.read(map.addr(bank, map.row(bank, int(tb.rng.below(2))), int(tb.rng.below(16))));
      }
      tb.step();
    }
  }
  if (!watch.wait_all(20000, "the reads to the busy banks")) return;
  tb.run(100);
  const size_t busy_to = target.banks.size();
  const uint64_t busy_to_pointer = target.to_pointer - to_pointer_before;
  const uint64_t busy_past_pointer = target.past_pointer - past_pointer_before;

  // every PC idle and every stack hot
  for (int s = 0; s < kNumStacks; s++) tb.temp[s].set(230);
  tb.run(200);
  uint64_t refab_before = 0;
  for (int g = 0; g < kNumPcs; g++) refab_before += pointers.pc(g).refab;
  from = mark();
  tb.run(uint64_t(trefi / 2 + 600));
  const int in_turn_hot = check_idle_phase(tb, pointers, from, "hot", reported);
  uint64_t refab_hot = 0;
  for (int g = 0; g < kNumPcs; g++) refab_hot += pointers.pc(g).refab;
  refab_hot -= refab_before;
  for (int s = 0; s < kNumStacks; s++) tb.temp[s].set(100);

  // every PC idle at a period of 800, written with every PHY down
  set_phy(tb, false);
  tb.run(4);
  tb.apb_write(kRegTrefi, 800);
  tb.apb_sync();
  set_phy(tb, true);
  tb.run(200);
  from = mark();
  tb.run(800 + 500);
  const int in_turn_800 = check_idle_phase(tb, pointers, from, "tREFI 800", reported);

  // no REFpb to a bank with a queued request, from the channel order after the run
  watch.derive_enqueue_bounds();
  uint64_t busy_refpb = 0, waiting_refpb = 0;
  const std::vector<int>& banks = target.banks;
  const std::vector<int64_t>& cycles = target.cycles;
  for (size_t i = busy_from; i < busy_to; i++) {
    const int64_t t = cycles[i];
    for (const OrderRequest& r : watch.requests) {
      if (r.bank == banks[i] && r.handshake < t && r.served > t) {
        waiting_refpb++;
        break;
      }
    }
    for (const OrderRequest& r : watch.requests) {
      if (r.bank == banks[i] && r.enqueued_by < t - kDecisionLag && r.served > t) {
        if (busy_refpb++ < 4) tb.fail("REFpb to bank " + text(banks[i]) + " at cycle " + text(t) + " while " + watch.describe(r) + " was queued");
        break;
      }
    }
  }
  tb.on_cycle = nullptr;
  tb.drain();
  const uint64_t busy_refpbs = busy_to - busy_from;
  if (busy_refpbs < 10) tb.fail("only " + text(int64_t(busy_refpbs)) + " REFpbs on the target PC under traffic");
  if (busy_past_pointer == 0) tb.fail("no REFpb under traffic passed over a bank, so no busy bank was postponed");
  notes.push_back("PCs whose every REFpb went to the bank at the pointer, from bank 0 ascending: " + text(in_turn_cold) +
                  " of " + text(kNumPcs) + " at tREFI 1560 from reset, " + text(in_turn_hot) + " hot, " +
                  text(in_turn_800) + " at tREFI 800; " + text(int64_t(refab_hot)) + " REFab on idle hot PCs; " +
                  text(int64_t(pointers.refresh_pres)) + " PREs for refresh; under traffic on the target PC " +
                  text(int64_t(busy_refpbs)) + " REFpbs, " + text(int64_t(busy_to_pointer)) + " to the pointer and " +
                  text(int64_t(busy_past_pointer)) + " past it, " + text(int64_t(pointers.faults)) +
                  " passed over a bank that could take one, " + text(int64_t(busy_refpb)) +
                  " went to a bank with a queued request (" + text(int64_t(waiting_refpb)) +
                  " to one with a request past its handshake)");
}

// ROW GROUP ACROSS A FORCED REFRESH
// A root read opens a row and issues first, and the reads to the same row queued with it wait,
// because tCCD_L at 40 spaces them. With postponement and pull-in limits of 1 every tick starts
// a forced refresh, which closes the bank while most of them wait. The members still waiting must
// take exactly one ACT of their row, with no other row command to the bank until the last issues.
void test_sched_row_group(TopBench& tb, std::vector<std::string>& notes) {
  const int ccd_l = 40;
  bring_up(tb, sched_value(kQueueDepth / 2, 1, 1023), true, 1560, {{kTimingCcdL, uint32_t(ccd_l)}}, 1 | (1 << 8));
  SchedWatch watch(tb, kTargetPc);
  watch.refresh_on = true;
  watch.half = age_half(1023);
  const RowMap map(tb, kTargetPc);
  const int stack = kTargetPc / kPcsPerStack;
  int64_t last_tick = kLongAgo;
  tb.on_cycle = [&] {
    watch.cycle();
    if (tb.tick_now[stack]) last_tick = int64_t(tb.cycle);
  };

  // the tick period from two ticks
  if (!tb.run_until([&] { return last_tick != kLongAgo; }, 6000, "a refresh tick")) return;
  const int64_t first_tick = last_tick;
  if (!tb.run_until([&] { return last_tick != first_tick; }, 4000, "a second refresh tick")) return;
  const int64_t period = last_tick - first_tick;

  const int first_bank = int(tb.rng.below(16));
  const int members = std::min(6, kQueueDepth - 2);
  int rounds = 0, waited = 0;
  for (int round = 0; round < 3 && !tb.stalled; round++) {
    const int bank = (first_bank + 5 * round) % kBanks;
    const int row = map.row(bank, round);
    if (row < 0) {
      tb.fail("no full row " + text(round) + " on bank " + text(bank));
      return;
    }

    // queue the group so that the root and a member or two issue before the next tick
    const int64_t tick = last_tick;
    const int64_t start = tick + period - 100;
    if (!tb.run_until([&] { return int64_t(tb.cycle) >= start; }, uint64_t(period), "the time to queue the group")) return;
    const size_t first_command = watch.commands.size();
    const std::string expected = std::string(tb.pcs[size_t(kTargetPc)]->bank_open(bank) ? "P" : "") + "ApFA";
    const int root = watch.read(map.addr(bank, row, 0));
    std::vector<int> group = {root};
    for (int i = 1; i <= members; i++) group.push_back(watch.read(map.addr(bank, row, i)));
    if (!watch.wait_all(8000, "the row group")) return;

    const std::vector<int> seen = watch.column_order(group);
    if (seen.empty() || seen[0] != root) {
      tb.fail("round " + text(round) + ": column order " + id_list(seen) + ", the root " + text(root) + " should go first");
      return;
    }
    int64_t last_served = 0;
    for (int id : group) last_served = std::max(last_served, watch.requests[size_t(id)].served);

    // the forced refresh and the members it found waiting
    int64_t refab = kNever;
    std::string rows;
    int acts = 0;
    for (size_t i = first_command; i < watch.commands.size(); i++) {
      const CommandSeen& c = watch.commands[i];
      if (c.column || c.cycle > last_served) continue;
      if (c.op == HBM_ROW_REFAB && refab == kNever) refab = c.cycle;
      if (c.op != HBM_ROW_PREA && c.op != HBM_ROW_REFAB && c.bank != bank) continue;
      rows += c.op == HBM_ROW_ACT ? "A" : c.op == HBM_ROW_PRE ? "P" : c.op == HBM_ROW_PREA ? "p" : c.op == HBM_ROW_REFAB ? "F" : "R";
      if (c.op == HBM_ROW_ACT && c.row == row) acts++;
    }
    int waiting = 0;
    for (int id : group) waiting += refab != kNever && watch.requests[size_t(id)].served > refab;
    if (refab == kNever || waiting < 2) {
      tb.fail("round " + text(round) + ": " + text(waiting) + " members waited through a forced refresh, the test needs two or more");
      return;
    }
    if (rows != expected || acts != 2) {
      tb.fail("round " + text(round) + ": row commands " + rows + " to bank " + text(bank) + " (A ACT, P PRE, p PREA, F REFab) with " +
              text(acts) + " ACTs of the group's row, expected " + expected + ": " + text(waiting) +
              " members waiting through the refresh must take one ACT");
      return;
    }
    waited += waiting;
    rounds++;
  }
  tb.on_cycle = nullptr;
  tb.drain();
  notes.push_back(text(rounds) + " groups of " + text(members + 1) + " reads across a forced refresh, " + text(waited) +
                  " members waited through it and took one ACT per group");
}

// IDLE ROW CLOSE
const uint32_t kIdleClose = 1u << 31;  // SCHED_CTRL
const int kQuietPreBound = 20;

uint32_t sched_reset_value() { return sched_value(kQueueDepth / 2, std::max(1, kQueueDepth / 8), 256); }

// Every REFab must come while some bank of its PC owes the postponement limit, and no PC issues a
// second REFab before another tick. It runs before the HBM models take the cycle's commands, so the
// owed counts are those before the REFab.
class ForcedRefreshCheck {
 public:
  explicit ForcedRefreshCheck(TopBench& tb) : tb_(tb) { ticks_since_.fill(1); }
  uint64_t refab = 0, faults = 0;

  void cycle() {
    if (!tb_.rst_n) {
      ticks_since_.fill(1);
      return;
    }
    for (int g = 0; g < kNumPcs; g++) {
      if (tb_.tick_now[g / kPcsPerStack]) ticks_since_[size_t(g)]++;
      if (!get_bits(tb_.dut->hbm_row_valid, g, 1) || int(get_bits(tb_.dut->hbm_row_cmd, g * 3, 3)) != HBM_ROW_REFAB) continue;
      refab++;
      const HbmPcModel& model = *tb_.pcs[size_t(g)];
      int most = INT32_MIN;
      for (int b = 0; b < kBanks; b++) most = std::max(most, model.owed(b));
      if (most < tb_.timing.postpone_limit && faults++ < 4)
        tb_.fail("PC " + text(g) + ": REFab while its banks owe at most " + text(most) + ", below the postponement limit " +
                 text(tb_.timing.postpone_limit));
      if (ticks_since_[size_t(g)] == 0 && faults++ < 4) tb_.fail("PC " + text(g) + ": second REFab with no tick since the first");
      ticks_since_[size_t(g)] = 0;
    }
  }

 private:
  TopBench& tb_;
  std::array<uint64_t, kNumPcs> ticks_since_;
};

// With refresh off and nothing waiting, every open bank of the target PC must be precharged within
// the bound, counted from the later of the first cycle its timing allows a PRE and the first cycle
// with no request outstanding. It runs after the watch has taken the cycle's commands.
class QuietCloseCheck {
 public:
  QuietCloseCheck(TopBench& tb, const SchedWatch& watch) : tb_(tb), watch_(watch) {
    allowed_.fill(kNever);
    start_.fill(kNever);
    flagged_.fill(false);
  }
  bool report = true;
  uint64_t closed = 0, late = 0;
  int64_t latest = kLongAgo;  // latest PRE against its bound start

  void cycle() {
    const int64_t now = int64_t(tb_.cycle);
    const PcTiming& timing = watch_.timing();
    if (!watch_.all_served()) {
      quiet_since_ = kNever;
    } else if (quiet_since_ == kNever) {
      quiet_since_ = now;
    }
    for (int b = 0; b < kBanks; b++) {
      if (!timing.open(b)) {
        if (start_[size_t(b)] != kNever) {
          closed++;
          latest = std::max(latest, timing.closed_at(b) - start_[size_t(b)]);
        }
        allowed_[size_t(b)] = start_[size_t(b)] = kNever;
        flagged_[size_t(b)] = false;
        continue;
      }
      if (!timing.pre_bank_ok(b, now)) {
        allowed_[size_t(b)] = kNever;
      } else if (allowed_[size_t(b)] == kNever) {
        allowed_[size_t(b)] = now;
      }
      start_[size_t(b)] = quiet_since_ == kNever || allowed_[size_t(b)] == kNever ? kNever
                                                                                 : std::max(allowed_[size_t(b)], quiet_since_);
      if (start_[size_t(b)] == kNever || now <= start_[size_t(b)] + kQuietPreBound || flagged_[size_t(b)]) continue;
      flagged_[size_t(b)] = true;
      late++;
      if (report && late <= 4)
        tb_.fail("PC " + text(kTargetPc) + ": bank " + text(b) + " still open " + text(kQuietPreBound) + " cycles after cycle " +
                 text(start_[size_t(b)]) + ", from which its timing allowed a PRE with no request outstanding");
    }
  }

 private:
  TopBench& tb_;
  const SchedWatch& watch_;
  int64_t quiet_since_ = kNever;
  std::array<int64_t, kBanks> allowed_, start_;
  std::array<bool, kBanks> flagged_;
};

// Bursts of single-line reads and writes to random banks and rows of the target PC, each followed
// by a quiet gap once it has been served. The requests come from a generator of their own, so two
// runs on one seed offer the same stream.
struct BurstPlan {
  int bursts, most_lines, gap_low, gap_high;
};

bool offer_bursts(TopBench& tb, SchedWatch& watch, const RowMap& map, DvRandom& traffic, const BurstPlan& plan,
                  const std::function<void()>& at_gap_end = nullptr) {
  for (int i = 0; i < plan.bursts && !tb.stalled; i++) {
    const int lines = int(traffic.range(1, plan.most_lines));
    for (int k = 0; k < lines; k++) {
      const int bank = int(traffic.below(kBanks));
      const int row = map.row(bank, int(traffic.below(3)));
      const int col = int(traffic.below(16));
      if (row < 0) {
        tb.fail("no full row on bank " + text(bank));
        return false;
      }
      if (traffic.chance(0.3)) {
        watch.write(map.addr(bank, row, col), uint32_t(traffic.word()));
      } else {
        watch.read(map.addr(bank, row, col));
      }
    }
    if (!watch.wait_all(8000, "a burst")) return false;
    tb.run(uint64_t(traffic.range(plan.gap_low, plan.gap_high)));
    if (at_gap_end) at_gap_end();
  }
  return !tb.stalled;
}

// PREs of the target PC that no queued request asked for, and of those the ones that no refresh
// rule explains either. With refresh on, a PRE for refresh is followed by the REFpb of its bank
// before any other REFpb, unless a request to the bank arrives or a forced refresh comes first.
struct PreCounts {
  uint64_t pres = 0, unexplained = 0, idle = 0, closed_queued = 0;
};

PreCounts count_pres(TopBench& tb, SchedWatch& watch, bool refresh) {
  PreCounts counts;
  watch.derive_enqueue_bounds();
  const std::vector<CommandSeen>& commands = watch.commands;
  for (size_t i = 0; i < commands.size(); i++) {
    const CommandSeen& c = commands[i];
    if (c.column || c.op != HBM_ROW_PRE) continue;
    counts.pres++;
    if (c.request >= 0) continue;
    counts.unexplained++;

    // neither refresh nor an idle PRE may close a bank with a request queued
    for (const OrderRequest& r : watch.requests) {
      if (r.bank != c.bank || r.enqueued_by > c.cycle - kDecisionLag || r.served <= c.cycle) continue;
      if (counts.closed_queued++ < 4)
        tb.fail("cycle " + text(c.cycle) + ": PRE to bank " + text(c.bank) + " that no request asked for, while " +
                watch.describe(r) + " was queued");
      break;
    }

    if (!refresh) {
      counts.idle++;
      continue;
    }
    int64_t next = kNever;
    for (size_t j = i + 1; j < commands.size() && next == kNever; j++) {
      const CommandSeen& d = commands[j];
      if (d.column) continue;
      if (d.op == HBM_ROW_PREA || d.op == HBM_ROW_REFAB || (d.bank == c.bank && d.op != HBM_ROW_REFPB)) break;
      if (d.op == HBM_ROW_REFPB && d.bank == c.bank) break;
      if (d.op == HBM_ROW_REFPB) next = d.cycle;
    }
    if (next == kNever) continue;
    bool wanted = false;
    for (const OrderRequest& r : watch.requests) {
      wanted = wanted || (r.bank == c.bank && r.handshake <= next && r.served >= c.cycle - kDecisionLag);
    }
    if (!wanted) counts.idle++;
  }
  return counts;
}

std::string pre_text(const PreCounts& c) {
  return text(int64_t(c.pres)) + " PREs, " + text(int64_t(c.unexplained)) + " for no queued request, " +
         text(int64_t(c.idle)) + " of them explained by no refresh rule";
}

void copy_failures(TopBench& from, TopBench& to, const std::string& label) {
  for (const std::string& f : from.failures) to.fail(label + ": " + f);
}

// REFRESH AT THE HOT RATE WITH IDLE CLOSE
// Bursts with quiet gaps to the target PC, then reads on four banks that keep them busy for four hot
// periods. The postponement limit is 2 and the pull-in limit 1, so forced refreshes follow. REFpb order is checked
// against the refresh pointer of every PC, every REFab against the postponement limit, and the HBM
// models check both refresh bounds and the hot deadline. The same seed runs again with idle close off.
struct HotRun {
  PreCounts pres;
  uint64_t refpb = 0, refab = 0, ticks = 0, requests = 0, pointer_faults = 0;
};

HotRun idle_close_hot_run(TopBench& parent, bool idle_close) {
  HotRun out;
  TopBench tb(parent.name, parent.seed);
  tb.check_hot_deadline = true;
  const int hot_period = 780;
  bring_up(tb, sched_reset_value() | (idle_close ? kIdleClose : 0u), true, 1560, {}, 2 | (1 << 8));
  tb.apb_read(kRegSchedCtrl);
  for (int s = 0; s < kNumStacks; s++) tb.temp[s].set(230);
  SchedWatch watch(tb, kTargetPc);
  watch.refresh_on = true;
  const RowMap map(tb, kTargetPc);
  RoundRobinModel pointers(tb, watch);
  pointers.idle_close = idle_close;
  ForcedRefreshCheck forced(tb);
  const std::string label = idle_close ? "idle close on" : "idle close off";

  uint64_t early = 0;
  for (int g = 0; g < kNumPcs; g++) early += tb.pcs[size_t(g)]->refpb();
  if (early) tb.fail(text(int64_t(early)) + " REFpbs came before the test watched the command buses");

  tb.on_cycle = [&] {
    const uint64_t refresh_pre = watch.refresh_pre;
    forced.cycle();
    watch.cycle();
    pointers.cycle(watch.refresh_pre != refresh_pre);
  };

  DvRandom traffic(dv_seed("idle_close_traffic", tb.seed));
  bool ok = !early && offer_bursts(tb, watch, map, traffic, {40, 6, 20, 200});

  // reads on four banks, one per bank group
  const int first_busy = int(traffic.below(4));
  const uint64_t end = tb.cycle + uint64_t(4 * hot_period);
  while (ok && tb.cycle < end && !tb.stalled) {
    AxiHostAgent& host = *tb.hosts[0];
    while (host.queued_reads() + host.outstanding() < size_t(2 * kQueueDepth)) {
      const int bank = first_busy + 4 * int(traffic.below(4));
      watch.read(map.addr(bank, map.row(bank, int(traffic.below(2))), int(traffic.below(16))));
    }
    tb.step();
  }
  ok = ok && watch.wait_all(20000, "the reads to the busy banks");
  ok = ok && offer_bursts(tb, watch, map, traffic, {15, 6, 20, 200});
  if (ok) tb.run(200);

  // no REFpb to a bank with a queued request
  out.pres = count_pres(tb, watch, true);
  uint64_t busy_refpb = 0;
  const RefreshPointer& target = pointers.pc(kTargetPc);
  for (size_t i = 0; i < target.banks.size(); i++) {
    for (const OrderRequest& r : watch.requests) {
      if (r.bank != target.banks[i] || r.enqueued_by >= target.cycles[i] - kDecisionLag || r.served <= target.cycles[i]) continue;
      if (busy_refpb++ < 4)
        tb.fail("REFpb to bank " + text(r.bank) + " at cycle " + text(target.cycles[i]) + " while " + watch.describe(r) + " was queued");
      break;
    }
  }
  tb.on_cycle = nullptr;
  tb.drain();
  tb.check_counters();
  tb.final_checks();

  for (int s = 0; s < kNumStacks; s++) {
    out.ticks += tb.ticks_seen[s];
    out.refpb += tb.refpb_total[s];
    out.refab += tb.refab_total[s];
  }
  out.requests = watch.requests.size();
  out.pointer_faults = pointers.faults;
  if (out.ticks < 8) tb.fail("only " + text(int64_t(out.ticks)) + " ticks");
  if (forced.refab == 0) tb.fail("no forced refresh under the busy banks");
  copy_failures(tb, parent, label);
  return out;
}

void test_idle_close_refresh_hot(TopBench& tb, std::vector<std::string>& notes) {
  const HotRun on = idle_close_hot_run(tb, true);
  const HotRun off = idle_close_hot_run(tb, false);
  if (on.pres.idle == 0) tb.fail("idle close on: no PRE that only idle close explains");
  if (off.pres.idle != 0) tb.fail("idle close off: " + text(int64_t(off.pres.idle)) + " PREs that neither a request nor refresh explains");
  if (on.pres.pres <= off.pres.pres)
    tb.fail(text(int64_t(on.pres.pres)) + " PREs on the target PC with idle close on, no more than the " +
            text(int64_t(off.pres.pres)) + " with it off");
  for (const HotRun* run : {&on, &off}) {
    notes.push_back(std::string(run == &on ? "idle close on: " : "idle close off: ") + text(int64_t(run->requests)) +
                    " requests, target PC " + pre_text(run->pres) + "; " + text(int64_t(run->ticks)) + " ticks, " +
                    text(int64_t(run->refpb)) + " REFpb, " + text(int64_t(run->refab)) + " REFab");
  }
}

// REFRESH OFF WITH IDLE CLOSE
// CTRL bit 0 clear and light traffic with quiet gaps on the target PC. With idle close on every bank
// left open is precharged within the bound while the PC is quiet, and with it off on the same seed
// no PRE comes that no request asked for, so the banks stay open.
struct QuietRun {
  PreCounts pres;
  uint64_t closed = 0, late = 0, requests = 0, gaps = 0, open_at_gap_end = 0;
  int64_t latest = kLongAgo;
};

QuietRun idle_close_quiet_run(TopBench& parent, bool idle_close) {
  QuietRun out;
  TopBench tb(parent.name, parent.seed);
  bring_up(tb, sched_reset_value() | (idle_close ? kIdleClose : 0u), false);
  tb.apb_read(kRegSchedCtrl);
  SchedWatch watch(tb, kTargetPc);
  const RowMap map(tb, kTargetPc);
  QuietCloseCheck quiet(tb, watch);
  quiet.report = idle_close;
  tb.on_cycle = [&] {
    watch.cycle();
    quiet.cycle();
  };

  DvRandom traffic(dv_seed("idle_close_traffic", tb.seed));
  const HbmPcModel& model = *tb.pcs[size_t(kTargetPc)];
  offer_bursts(tb, watch, map, traffic, {30, 4, 60, 300}, [&] {
    out.gaps++;
    for (int b = 0; b < kBanks; b++) out.open_at_gap_end += model.bank_open(b);
  });
  out.pres = count_pres(tb, watch, false);
  const SchedWatch::RuleCounts rules = watch.check_rules();
  tb.on_cycle = nullptr;
  tb.drain();
  tb.check_counters();
  tb.final_checks();

  out.closed = quiet.closed;
  out.late = quiet.late;
  out.latest = quiet.latest;
  out.requests = watch.requests.size();
  const std::string label = idle_close ? "idle close on" : "idle close off";
  if (rules.violations) tb.fail(text(int64_t(rules.violations)) + " order rule violations");
  if (idle_close && out.open_at_gap_end) tb.fail(text(int64_t(out.open_at_gap_end)) + " banks open at the ends of the quiet gaps");
  if (!idle_close && out.pres.unexplained)
    tb.fail(text(int64_t(out.pres.unexplained)) + " PREs that no request asked for, with refresh and idle close off");
  copy_failures(tb, parent, label);
  return out;
}

void test_idle_close_refresh_off(TopBench& tb, std::vector<std::string>& notes) {
  const QuietRun on = idle_close_quiet_run(tb, true);
  const QuietRun off = idle_close_quiet_run(tb, false);
  if (on.closed == 0) tb.fail("idle close on: no bank was closed while the PC was quiet");
  if (off.open_at_gap_end == 0) tb.fail("idle close off: no bank stayed open through a quiet gap");
  notes.push_back("idle close on: " + text(int64_t(on.requests)) + " requests, " + text(int64_t(on.closed)) +
                  " banks closed while quiet, the latest " + text(on.latest) + " cycles after its bound start (bound " +
                  text(kQuietPreBound) + "), " + text(int64_t(on.open_at_gap_end)) + " banks open at " +
                  text(int64_t(on.gaps)) + " gap ends, " + pre_text(on.pres));
  notes.push_back("idle close off: " + text(int64_t(off.open_at_gap_end)) + " banks open at " + text(int64_t(off.gaps)) +
                  " gap ends, " + pre_text(off.pres));
}

// A test that returns early leaves its cycle hook pointing at its own watch, and the final checks
// still step the bench, so the hook is cleared after every test.
template <void (*test)(TopBench&, std::vector<std::string>&)>
void unhooked(TopBench& tb, std::vector<std::string>& notes) {
  test(tb, notes);
  tb.on_cycle = nullptr;
}

// The order tests and idle_close_refresh_off read only lines that they never wrote, so they compare
// no read data and set no minimum.
const ExtraTestRegistration registrations[] = {
    ExtraTest{"sched_row_hit_first", unhooked<test_sched_row_hit_first>, 3, false, 0},
    ExtraTest{"sched_open_row_hit", unhooked<test_sched_open_row_hit>, 3, false, 0},
    ExtraTest{"sched_age_cap", unhooked<test_sched_age_cap>, 3, false, 0},
    ExtraTest{"sched_age_order", unhooked<test_sched_age_order>, 3, false, 0},
    ExtraTest{"sched_batching", unhooked<test_sched_batching>, 3, false, 0},
    ExtraTest{"refresh_round_robin", unhooked<test_refresh_round_robin>, 3, false, 0},
    ExtraTest{"sched_row_group", unhooked<test_sched_row_group>, 3, false, 0},
    ExtraTest{"idle_close_refresh_hot", test_idle_close_refresh_hot, 3, true},
    ExtraTest{"idle_close_refresh_off", test_idle_close_refresh_off, 3, true, 0},
};

}  // namespace
