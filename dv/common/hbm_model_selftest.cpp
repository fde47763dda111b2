#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "hbm_model.h"

namespace {

struct Beat {
  uint32_t words[8];
  uint32_t strb;
};

// Scripted command streams for one PC
class Script {
 public:
  explicit Script(const HbmTiming& timing) : timing_(timing), model_("pc", &timing_) {}

  HbmTiming& timing() { return timing_; }
  HbmPcModel& model() { return model_; }

  void row(int64_t t, int op, int bank, int row_addr = 0) { rows_[t] = HbmRowCmd{true, op, bank, row_addr}; }
  void act(int64_t t, int bank, int row_addr = 0) { row(t, HBM_ROW_ACT, bank, row_addr); }
  void pre(int64_t t, int bank) { row(t, HBM_ROW_PRE, bank); }
  void rd(int64_t t, int bank, int col = 0) { cols_[t] = HbmColCmd{true, false, bank, col}; }

  // WR with its two beats, each a pattern of seed and all strobes set unless given
  void wr(int64_t t, int bank, int col = 0, uint8_t seed = 0, uint64_t strb = ~0ull, bool beats = true) {
    cols_[t] = HbmColCmd{true, true, bank, col};
    if (!beats) return;
    for (int beat = 0; beat < 2; beat++) {
      Beat b;
      for (int i = 0; i < 8; i++) {
        uint32_t word = 0;
        for (int k = 0; k < 4; k++) word |= uint32_t(uint8_t(seed + 32 * beat + 4 * i + k)) << (8 * k);
        b.words[i] = word;
      }
      b.strb = uint32_t(strb >> (32 * beat));
      beats_[t + timing_.wl + beat] = b;
    }
  }
  void beat(int64_t t) {
    Beat b;
    std::memset(&b, 0, sizeof b);
    beats_[t] = b;
  }
  void drop_beat(int64_t t) { beats_.erase(t); }
  void tick(int64_t t) { ticks_.insert(t); }
  // Register write driven in cycle t, so the command of t + 1 is the first that may take it.
  void write(int64_t t, int HbmTiming::*field, int value) { writes_[t].push_back({field, value}); }
  void dram_tick(int64_t t) { dram_ticks_.insert(t); }
  // Both clocks tick, as before the first block reset.
  void both_tick(int64_t t) {
    tick(t);
    dram_tick(t);
  }

  void run(int64_t until) {
    for (; now_ <= until; now_++) {
      auto w = writes_.find(now_);
      if (w != writes_.end()) {
        const HbmTiming before = timing_;
        for (const auto& field_value : w->second) timing_.*field_value.first = field_value.second;
        model_.retime(uint64_t(now_ + 1), before);
      }
      HbmRowCmd r{false, 0, 0, 0};
      HbmColCmd c{false, false, 0, 0};
      if (rows_.count(now_)) r = rows_[now_];
      if (cols_.count(now_)) c = cols_[now_];
      auto b = beats_.find(now_);
      if (b != beats_.end()) {
        model_.edge(uint64_t(now_), r, c, true, b->second.words, b->second.strb);
      } else {
        model_.edge(uint64_t(now_), r, c, false, nullptr, 0);
      }
      if (ticks_.count(now_)) model_.refresh_tick();
      if (dram_ticks_.count(now_)) model_.dram_tick();
      if (model_.rdata_valid()) {
        Beat got;
        std::memcpy(got.words, model_.rdata(), sizeof got.words);
        got.strb = 0;
        rdata_[now_ + 1] = got;
      }
    }
  }

  // Edges with the block in reset, at which only the DRAM count moves.
  void edge_in_reset(int64_t from, int64_t until) {
    for (now_ = from; now_ <= until; now_++) {
      model_.dram_edge(uint64_t(now_));
      if (dram_ticks_.count(now_)) model_.dram_tick();
    }
  }

  const std::map<int64_t, Beat>& rdata() const { return rdata_; }

 private:
  HbmTiming timing_;
  HbmPcModel model_;
  int64_t now_ = 0;
  std::map<int64_t, HbmRowCmd> rows_;
  std::map<int64_t, HbmColCmd> cols_;
  std::map<int64_t, Beat> beats_;
  std::set<int64_t> ticks_;
  std::map<int64_t, std::vector<std::pair<int HbmTiming::*, int>>> writes_;
  std::set<int64_t> dram_ticks_;
  std::map<int64_t, Beat> rdata_;
};

int passed = 0;
int failed = 0;

void report(const std::string& name, bool ok, const std::string& why) {
  std::printf("%-34s %s%s%s\n", name.c_str(), ok ? "PASS" : "FAIL", ok ? "" : "  ", ok ? "" : why.c_str());
  if (ok) {
    passed++;
  } else {
    failed++;
  }
}

std::string first_message(const HbmPcModel& m) { return m.messages().empty() ? "" : m.messages()[0]; }

// A legal stream must give no violation and the illegal variant must hit the named rule.
void rule_pair(const std::string& rule, const std::function<void(Script&, bool)>& build,
               HbmTiming timing = HbmTiming::defaults(), int64_t length = 400) {
  static std::map<std::string, int> cases;
  int number = ++cases[rule];
  std::string name = number > 1 ? rule + " " + std::to_string(number) : rule;

  Script legal(timing);
  build(legal, false);
  legal.run(length);
  report(name + " legal", legal.model().violations() == 0, first_message(legal.model()));

  Script illegal(timing);
  build(illegal, true);
  illegal.run(length);
  report(name + " flagged", illegal.model().rule_count(rule) > 0,
         "no " + rule + " seen (" + std::to_string(illegal.model().violations()) + " others) " +
             first_message(illegal.model()));
}

bool beat_bytes(const Beat& b, uint8_t seed, int beat) {
  for (int i = 0; i < 32; i++) {
    uint8_t want = uint8_t(seed + 32 * beat + i);
    if (uint8_t(b.words[i / 4] >> (8 * (i % 4))) != want) return false;
  }
  return true;
}

// TIMING RULES
void timing_rules() {
  rule_pair("tRCD", [](Script& s, bool bad) {
    s.act(0, 0);
    s.rd(bad ? 5 : 6, 0);
  });
  rule_pair("tRP", [](Script& s, bool bad) {
    s.act(0, 0);
    s.pre(16, 0);
    s.act(bad ? 21 : 22, 0);
  });
  rule_pair("tRP", [](Script& s, bool bad) {
    s.act(0, 3);
    s.pre(14, 3);
    s.row(bad ? 19 : 20, HBM_ROW_REFPB, 3);
  });
  rule_pair("tRP", [](Script& s, bool bad) {
    s.act(0, 3);
    s.row(14, HBM_ROW_PREA, 0);
    s.row(bad ? 19 : 20, HBM_ROW_REFAB, 0);
  });
  rule_pair("tRAS", [](Script& s, bool bad) {
    s.act(0, 0);
    s.pre(bad ? 13 : 14, 0);
  });
  rule_pair("tRAS", [](Script& s, bool bad) {
    s.act(0, 0);
    s.act(3, 5);
    s.row(bad ? 16 : 17, HBM_ROW_PREA, 0);
  });

  HbmTiming long_rc = HbmTiming::defaults();
  long_rc.rc = 24;
  rule_pair("tRC", [](Script& s, bool bad) {
    s.act(0, 0);
    s.pre(14, 0);
    s.act(bad ? 22 : 24, 0);
  }, long_rc);

  rule_pair("tRRD_S", [](Script& s, bool bad) {
    s.act(0, 0);
    s.act(bad ? 1 : 2, 4);
  });
  rule_pair("tRRD_L", [](Script& s, bool bad) {
    s.act(0, 0);
    s.act(bad ? 2 : 3, 1);
  });

  // the default tFAW never binds at tRRD_S spacing
  Script faw_default(HbmTiming::defaults());
  faw_default.act(0, 0);
  faw_default.act(2, 4);
  faw_default.act(4, 8);
  faw_default.act(6, 12);
  faw_default.act(8, 1);
  faw_default.run(40);
  report("tFAW default legal", faw_default.model().violations() == 0, first_message(faw_default.model()));

  HbmTiming wide_faw = HbmTiming::defaults();
  wide_faw.faw = 12;
  rule_pair("tFAW", [](Script& s, bool bad) {
    s.act(0, 0);
    s.act(2, 4);
    s.act(4, 8);
    s.act(6, 12);
    s.act(bad ? 11 : 12, 1);
  }, wide_faw);

  rule_pair("tCCD_S", [](Script& s, bool bad) {
    s.act(0, 0);
    s.act(2, 4);
    s.rd(8, 0);
    s.rd(bad ? 9 : 10, 4);
  });
  rule_pair("tCCD_L", [](Script& s, bool bad) {
    s.act(0, 0);
    s.act(3, 1);
    s.rd(9, 0);
    s.rd(bad ? 11 : 12, 1);
  });
  rule_pair("tCCD_L", [](Script& s, bool bad) {
    s.act(0, 0);
    s.wr(6, 0, 0);
    s.wr(bad ? 8 : 9, 0, 1);
  });
  rule_pair("tWTR_S", [](Script& s, bool bad) {
    s.act(0, 0);
    s.act(2, 4);
    s.wr(8, 0);
    s.rd(bad ? 15 : 16, 4);
  });
  rule_pair("tWTR_L", [](Script& s, bool bad) {
    s.act(0, 0);
    s.act(3, 1);
    s.wr(9, 0);
    s.rd(bad ? 18 : 19, 1);
  });
  rule_pair("tRTW", [](Script& s, bool bad) {
    s.act(0, 0);
    s.act(2, 4);
    s.rd(6, 0);
    s.wr(bad ? 11 : 12, 4);
  });
  rule_pair("tWR", [](Script& s, bool bad) {
    s.act(0, 0);
    s.wr(6, 0);
    s.pre(bad ? 18 : 19, 0);
  });
  rule_pair("tWR", [](Script& s, bool bad) {
    s.act(0, 0);
    s.wr(6, 0);
    s.row(bad ? 18 : 19, HBM_ROW_PREA, 0);
  });
  rule_pair("tRTP", [](Script& s, bool bad) {
    s.act(0, 0);
    s.rd(12, 0);
    s.pre(bad ? 14 : 15, 0);
  });
  rule_pair("tRFCpb", [](Script& s, bool bad) {
    s.row(0, HBM_ROW_REFPB, 2);
    s.act(bad ? 63 : 64, 2);
  });
  rule_pair("tRFCpb", [](Script& s, bool bad) {
    s.row(0, HBM_ROW_REFPB, 2);
    s.row(bad ? 63 : 64, HBM_ROW_REFPB, 2);
  });
  rule_pair("tRFCpb", [](Script& s, bool bad) {
    s.row(0, HBM_ROW_REFPB, 2);
    s.row(bad ? 63 : 64, HBM_ROW_REFAB, 0);
  });
  rule_pair("tRFCab", [](Script& s, bool bad) {
    s.row(0, HBM_ROW_REFAB, 0);
    s.act(bad ? 139 : 140, 0);
    s.rd(bad ? 145 : 146, 0);
  });
  rule_pair("tRFCab", [](Script& s, bool bad) {
    s.act(0, 0);
    s.rd(6, 0);
    s.row(20, HBM_ROW_PREA, 0);
    s.row(26, HBM_ROW_REFAB, 0);
    s.row(bad ? 165 : 166, HBM_ROW_REFAB, 0);
  });
  rule_pair("tRREFD", [](Script& s, bool bad) {
    s.row(0, HBM_ROW_REFPB, 0);
    s.row(bad ? 3 : 4, HBM_ROW_REFPB, 9);
  });

  // column command inside tRFCab, with an ACT that is itself flagged
  Script refab_col(HbmTiming::defaults());
  refab_col.row(0, HBM_ROW_REFAB, 0);
  refab_col.act(1, 0);
  refab_col.rd(7, 0);
  refab_col.run(40);
  report("tRFCab column flagged", refab_col.model().rule_count("tRFCab") == 2, first_message(refab_col.model()));
}

// TIMING WRITES
// A spacing that starts before the write takes effect lasts at least the smaller value, and one
// that starts later takes the new value. A write is driven in cycle k here, so commands of k + 1
// may take either value and those from k + 2 on must take the new one.
void retime_rules() {
  HbmTiming slow_rcd = HbmTiming::defaults();
  slow_rcd.rcd = 40;
  rule_pair("tRCD", [](Script& s, bool bad) {
    s.act(0, 0);
    s.write(10, &HbmTiming::rcd, 6);
    s.rd(bad ? 10 : 11, 0);
  }, slow_rcd);
  rule_pair("tRCD", [](Script& s, bool bad) {
    s.write(3, &HbmTiming::rcd, 40);
    s.act(bad ? 5 : 4, 0);
    s.rd(10, 0);
  });
  rule_pair("tRCD", [](Script& s, bool bad) {
    s.act(0, 0);
    s.write(3, &HbmTiming::rcd, 40);
    s.rd(bad ? 5 : 6, 0);
  });
  HbmTiming slow_rp = HbmTiming::defaults();
  slow_rp.rp = 30;
  rule_pair("tRP", [](Script& s, bool bad) {
    s.act(0, 0);
    s.pre(16, 0);
    s.write(17, &HbmTiming::rp, 4);
    s.write(18, &HbmTiming::rp, 20);
    s.act(bad ? 19 : 20, 0);
  }, slow_rp);
  rule_pair("tWR", [](Script& s, bool bad) {
    s.act(0, 0);
    s.wr(6, 0);
    s.write(8, &HbmTiming::wr, 30);
    s.pre(bad ? 18 : 19, 0);
  });
  rule_pair("tWR", [](Script& s, bool bad) {
    s.act(0, 0);
    s.write(4, &HbmTiming::wr, 30);
    s.wr(6, 0);
    s.pre(bad ? 41 : 42, 0);
  });
  rule_pair("tFAW", [](Script& s, bool bad) {
    s.act(0, 0);
    s.act(2, 4);
    s.act(4, 8);
    s.act(6, 12);
    s.write(7, &HbmTiming::faw, 12);
    s.act(bad ? 7 : 8, 1);
  });
  rule_pair("tFAW", [](Script& s, bool bad) {
    s.write(2, &HbmTiming::faw, 12);
    s.act(4, 0);
    s.act(6, 4);
    s.act(8, 8);
    s.act(10, 12);
    s.act(bad ? 15 : 16, 1);
  });

  // landing counts
  Script inside(slow_rcd);
  inside.act(0, 0);
  inside.write(20, &HbmTiming::rcd, 6);
  inside.rd(22, 0);
  inside.run(60);
  Script late(slow_rcd);
  late.act(0, 0);
  late.write(39, &HbmTiming::rcd, 6);
  late.rd(45, 0);
  late.act(50, 4);
  late.write(52, &HbmTiming::rcd, 40);
  late.rd(111, 4);
  late.run(200);
  report("tRCD write landed", inside.model().landed(&HbmTiming::rcd, false) == 1 &&
                                  inside.model().landed(&HbmTiming::rcd, true) == 0 && inside.model().violations() == 0,
         "landed " + std::to_string(inside.model().landed(&HbmTiming::rcd, false)) + " " + first_message(inside.model()));
  report("tRCD write not landed", late.model().landed(&HbmTiming::rcd, false) == 0 &&
                                      late.model().landed(&HbmTiming::rcd, true) == 0 && late.model().violations() == 0,
         "landed " + std::to_string(late.model().landed(&HbmTiming::rcd, false)) + " lowered and " +
             std::to_string(late.model().landed(&HbmTiming::rcd, true)) + " raised " + first_message(late.model()));
}

// BANK STATE RULES
void bank_state_rules() {
  rule_pair("bank_state", [](Script& s, bool bad) {
    s.act(0, 0, 7);
    if (bad) s.act(20, 0, 8);
  });
  rule_pair("bank_state", [](Script& s, bool bad) {
    s.act(0, 0);
    s.rd(6, bad ? 1 : 0);
  });
  rule_pair("bank_state", [](Script& s, bool bad) {
    s.act(0, 0);
    s.wr(6, bad ? 1 : 0);
  });
  rule_pair("bank_state", [](Script& s, bool bad) {
    s.act(0, 0);
    s.pre(14, bad ? 1 : 0);
  });
  rule_pair("bank_state", [](Script& s, bool bad) {
    s.act(0, 0);
    s.row(20, HBM_ROW_REFPB, bad ? 0 : 1);
  });
  rule_pair("bank_state", [](Script& s, bool bad) {
    s.act(0, 0);
    if (!bad) s.pre(14, 0);
    s.row(30, HBM_ROW_REFAB, 0);
  });
  rule_pair("row_op", [](Script& s, bool bad) {
    s.row(0, bad ? 6 : HBM_ROW_PREA, 0);
  });
  rule_pair("row_op", [](Script& s, bool bad) {
    s.row(0, bad ? HBM_ROW_NOP : HBM_ROW_PREA, 0);
  });

  rule_pair("address", [](Script& s, bool bad) {
    s.act(0, bad ? 16 : 15);
  });
  rule_pair("address", [](Script& s, bool bad) {
    s.act(0, 0, bad ? HbmPcModel::kRows : HbmPcModel::kRows - 1);
  });

  Script prea(HbmTiming::defaults());
  prea.row(0, HBM_ROW_PREA, 0);
  prea.act(6, 0);
  prea.act(8, 4);
  prea.row(22, HBM_ROW_PREA, 0);
  prea.row(28, HBM_ROW_REFAB, 0);
  prea.run(60);
  report("PREA any state legal", prea.model().violations() == 0 && !prea.model().bank_open(0) &&
                                     !prea.model().bank_open(4),
         first_message(prea.model()));

  Script rowtrack(HbmTiming::defaults());
  rowtrack.act(0, 5, 1234);
  rowtrack.run(5);
  bool ok = rowtrack.model().open_row(5) == 1234 && rowtrack.model().open_row(4) == -1;
  rowtrack.rd(6, 5);
  rowtrack.run(6);
  ok = ok && rowtrack.model().col_row() == 1234;
  report("open row tracked", ok, "open row or column row wrong");
}

// DATA PATH
void data_rules() {
  // write row 5, read it back and read row 6 of the same bank
  Script s(HbmTiming::defaults());
  s.act(0, 2, 5);
  s.wr(6, 2, 3, 0x40);
  s.rd(16, 2, 3);
  s.pre(30, 2);
  s.act(36, 2, 6);
  s.rd(42, 2, 3);
  s.run(80);
  const auto& rd = s.rdata();
  bool ok = s.model().violations() == 0;
  ok = ok && rd.count(16 + 12) && rd.count(16 + 13) && !rd.count(16 + 11) && !rd.count(16 + 14);
  ok = ok && beat_bytes(rd.at(28), 0x40, 0) && beat_bytes(rd.at(29), 0x40, 1);
  bool zero = rd.count(54) && rd.count(55);
  for (int i = 0; zero && i < 8; i++) zero = rd.at(54).words[i] == 0 && rd.at(55).words[i] == 0;
  uint8_t line[64];
  bool known = s.model().peek_line(2, 5, 3, line);
  bool unknown = !s.model().peek_line(2, 6, 3, line);
  report("data write read back", ok, first_message(s.model()));
  report("data other row zero", zero && known && unknown, "row 6 not zero or peek wrong");

  // strobes keep the old bytes where clear
  Script m(HbmTiming::defaults());
  m.act(0, 1, 9);
  m.wr(6, 1, 0, 0x00);
  m.wr(20, 1, 0, 0x80, 0x00000000000000F0ull);
  m.run(60);
  m.model().peek_line(1, 9, 0, line);
  bool masked = m.model().violations() == 0;
  for (int i = 0; i < 64; i++) {
    uint8_t want = (i >= 4 && i < 8) ? uint8_t(0x80 + i) : uint8_t(i);
    masked = masked && line[i] == want;
  }
  report("data strobe", masked, "masked write merged wrongly");

  // reads capture the array at RD, before a later write lands
  Script order(HbmTiming::defaults());
  order.act(0, 0, 1);
  order.wr(6, 0, 0, 0x10);
  order.rd(20, 0, 0);
  order.wr(26, 0, 0, 0x90);
  order.run(60);
  bool old_data = order.rdata().count(32) && beat_bytes(order.rdata().at(32), 0x10, 0);
  report("data read before later write", old_data && order.model().violations() == 0,
         first_message(order.model()));

  rule_pair("write_beat", [](Script& w, bool bad) {
    w.act(0, 0);
    w.wr(6, 0);
    if (bad) w.drop_beat(10);
  });
  rule_pair("write_beat", [](Script& w, bool bad) {
    w.act(0, 0);
    w.wr(6, 0);
    if (bad) w.drop_beat(11);
  });
  rule_pair("write_beat", [](Script& w, bool bad) {
    w.act(0, 0);
    w.wr(6, 0);
    if (bad) w.beat(12);
  });
  rule_pair("write_beat", [](Script& w, bool bad) {
    w.act(0, 0);
    w.wr(6, 0, 0, 0, ~0ull, !bad);
  });

  Script unfinished(HbmTiming::defaults());
  unfinished.act(0, 0);
  unfinished.wr(6, 0);
  unfinished.run(8);
  bool busy = unfinished.model().busy();
  unfinished.model().finish(8);
  report("write_beat at finish", busy && unfinished.model().rule_count("write_beat") == 1,
         first_message(unfinished.model()));
}

// REFRESH BOUNDS
void refresh_rules() {
  rule_pair("postpone", [](Script& s, bool bad) {
    int ticks = bad ? 9 : 8;
    for (int i = 0; i < ticks; i++) s.tick(10 + 10 * i);
  });
  // the ninth tick, fed after edge 90, counts from edge 91, so the REFab must be seen by then
  rule_pair("postpone", [](Script& s, bool bad) {
    for (int i = 0; i < 9; i++) s.tick(10 + 10 * i);
    s.row(bad ? 92 : 91, HBM_ROW_REFAB, 0);
  });
  rule_pair("pullin", [](Script& s, bool bad) {
    int refs = bad ? 9 : 8;
    for (int i = 0; i < refs; i++) s.row(64 * i, HBM_ROW_REFPB, 7);
  }, HbmTiming::defaults(), 700);
  // the ninth REFpb counts at edge 512, so a tick must already count there
  rule_pair("pullin", [](Script& s, bool bad) {
    for (int i = 0; i < 9; i++) s.row(64 * i, HBM_ROW_REFPB, 7);
    s.tick(bad ? 512 : 511);
  }, HbmTiming::defaults(), 700);
  rule_pair("pullin", [](Script& s, bool bad) {
    s.timing().pullin_limit = 0;
    s.tick(40);
    s.row(bad ? 40 : 41, HBM_ROW_REFAB, 0);
  });
  rule_pair("postpone", [](Script& s, bool bad) {
    s.timing().postpone_limit = 1;
    s.tick(40);
    s.tick(41);
    s.row(bad ? 43 : 42, HBM_ROW_REFAB, 0);
  });

  Script credit(HbmTiming::defaults());
  credit.tick(3);
  credit.tick(5);
  credit.row(10, HBM_ROW_REFPB, 4);
  credit.row(80, HBM_ROW_REFAB, 0);
  credit.run(3);
  bool ok = credit.model().owed(0) == 0;
  credit.run(4);
  ok = ok && credit.model().owed(0) == 1;
  credit.run(100);
  ok = ok && credit.model().owed(4) == 0 && credit.model().owed(0) == 1 && credit.model().refpb() == 1 &&
       credit.model().refab() == 1 && credit.model().ticks() == 2;
  report("refresh owed count", ok && credit.model().violations() == 0, first_message(credit.model()));

  Script again(HbmTiming::defaults());
  again.act(0, 0);
  again.run(2);
  again.model().reset();
  again.act(3, 0, 1);
  again.rd(9, 0);
  again.run(30);
  report("reset clears history", again.model().violations() == 0 && again.model().open_row(0) == 1,
         first_message(again.model()));
}

// TICK AND HOT FLAG
void tick_rules() {
  int trefi = 1560;
  int threshold = 192;
  int hysteresis = 16;
  HbmTickModel tick(&trefi, &threshold, &hysteresis, 0);

  std::vector<int> fired;
  for (int c = 0; c < 4000; c++) {
    if (tick.edge(true, true, 100)) fired.push_back(c);
  }
  report("tick cool period", fired.size() == 2 && fired[0] == 1559 && fired[1] == 3119, "cool ticks misplaced");

  tick.reset();
  bool ok = true;
  for (int c = 0; c < 10; c++) {
    tick.edge(c >= 5, c >= 3, 100);
    if (c < 5) ok = ok && tick.counter() == 0;
  }
  ok = ok && tick.counter() == 5;
  tick.edge(true, false, 100);
  ok = ok && tick.counter() == 0;
  report("tick held by enable and phy", ok, "counter not held");

  // temperature step reaches the hot flag of the fourth cycle after the one it is sampled in
  tick.reset();
  ok = true;
  for (int c = 0; c < 3; c++) {
    tick.edge(false, true, 193);
    ok = ok && !tick.hot();
  }
  tick.edge(false, true, 193);
  ok = ok && tick.hot() && tick.code() == 193;
  for (int c = 0; c < 4; c++) tick.edge(false, true, 176);
  ok = ok && tick.hot();
  for (int c = 0; c < 3; c++) tick.edge(false, true, 175);
  ok = ok && tick.hot();
  tick.edge(false, true, 175);
  ok = ok && !tick.hot();
  for (int c = 0; c < 8; c++) tick.edge(false, true, 192);
  ok = ok && !tick.hot();
  report("hot flag threshold and hysteresis", ok, "hot flag wrong");

  // a code that lasts one cycle is never taken
  tick.reset();
  for (int c = 0; c < 6; c++) tick.edge(false, true, 100);
  ok = tick.code() == 100;
  tick.edge(false, true, 255);
  for (int c = 0; c < 8; c++) {
    tick.edge(false, true, 100);
    ok = ok && !tick.hot() && tick.code() == 100;
  }
  report("one-cycle code ignored", ok, "a code seen for one cycle was taken");

  // hot period, and a counter past the halved period ticks at once
  tick.reset();
  fired.clear();
  for (int c = 0; c < 1000; c++) {
    if (tick.edge(true, true, 100)) fired.push_back(c);
  }
  ok = fired.empty() && tick.counter() == 1000;
  int heat_cycle = 1000;
  int counter_zero = -1;
  for (int c = heat_cycle; c < heat_cycle + 1600; c++) {
    if (tick.edge(true, true, 255)) fired.push_back(c);
    if (counter_zero < 0 && tick.counter() == 0) counter_zero = c;
  }
  ok = ok && counter_zero == heat_cycle + 4 && fired.size() >= 2 && fired[0] == heat_cycle + 4 &&
       fired[1] == heat_cycle + 4 + 780;
  report("tick hot period", ok, "hot ticks misplaced");

  // bits of one change split over two edges: the code is taken at the fourth edge after the
  // late bits are sampled, or at the third when the early bits already make the new code
  struct Split {
    uint8_t mixed;
    int taken;
  };
  ok = true;
  for (const Split& split : {Split{0x80 | 100, 4}, Split{100 & 0x7F, 4}, Split{230, 3}}) {
    tick.reset();
    for (int c = 0; c < 6; c++) tick.edge(false, true, 100);
    tick.edge(false, true, split.mixed);
    int taken = -1;
    for (int c = 1; c < 10; c++) {
      tick.edge(false, true, 230);
      if (taken < 0 && tick.code() == 230) taken = c;
      ok = ok && (tick.code() == 100 || tick.code() == 230) && tick.hot() == (tick.code() == 230);
    }
    ok = ok && taken == split.taken;
  }
  report("split code taken", ok, "a split change taken at the wrong edge or as a mixed code");

  // recovery counts edges with the PHY ready, and the counter starts at the next one
  HbmTickModel recovering(&trefi, &threshold, &hysteresis);
  fired.clear();
  int first_count = -1;
  for (int c = 0; c < 4000; c++) {
    const bool ready = c < 500 || c >= 800;
    if (recovering.edge(true, ready, 100)) fired.push_back(c);
    if (first_count < 0 && recovering.counter() > 0) first_count = c;
  }
  ok = first_count == 800 + 524 && fired.size() == 1 && fired[0] == 800 + 524 + 1559;
  report("tick after reset recovery", ok, "counter started at " + std::to_string(first_count));

  // pace pulses every REF_TREFI / 16 edges, or / 32 while hot, held with the tick counter
  tick.reset();
  std::vector<int> paced;
  for (int c = 0; c < 400; c++) {
    tick.edge(c >= 10, true, c >= 250 ? 230 : 100);
    if (tick.pace()) paced.push_back(c);
  }
  // hot from edge 254 with a count of 50, already past 48 - 1, so a pulse there
  ok = paced == std::vector<int>{10 + 96, 10 + 96 + 97, 254, 254 + 48, 254 + 96, 254 + 144};
  report("pace pulse period", ok, "pace pulses misplaced");

  threshold = 8;
  hysteresis = 16;
  tick.reset();
  for (int c = 0; c < 4; c++) tick.edge(false, true, 9);
  ok = tick.hot();
  for (int c = 0; c < 8; c++) tick.edge(false, true, 0);
  report("hot clear level saturates", ok && tick.hot(), "hot flag cleared below a zero clear level");
}


// CONTROLLER RESET WITH THE DRAM RUNNING
void restart_rules() {
  Script open_row(HbmTiming::defaults());
  open_row.act(0, 3, 5);
  open_row.run(30);
  open_row.model().reset_controller();
  open_row.act(31, 3, 7);
  open_row.run(60);
  report("restart keeps the open row", open_row.model().rule_count("bank_state") == 1,
         "ACT to the open bank not flagged after the restart");

  Script refresh(HbmTiming::defaults());
  refresh.row(10, HBM_ROW_REFPB, 4);
  refresh.run(30);
  refresh.model().reset_controller();
  refresh.act(40, 4, 0);
  refresh.run(80);
  report("restart keeps tRFCpb", refresh.model().rule_count("tRFCpb") == 1, "ACT inside tRFCpb not flagged");

  Script credits(HbmTiming::defaults());
  for (int i = 0; i < 8; i++) credits.tick(10 + 10 * i);
  credits.run(100);
  credits.model().reset_controller();
  credits.tick(101);
  credits.run(120);
  report("restart clears credits", credits.model().owed(0) == 1 && credits.model().violations() == 0,
         "owed count kept across the restart");

  rule_pair("bank_state", [](Script& s, bool bad) {
    s.model().pre_to_closed_legal = !bad;
    s.pre(10, 2);
  });

  // The DRAM count keeps the 8 ticks owed before the restart, so one more tick before a refresh
  // breaks its limit while the block's own count is 1.
  rule_pair("dram_postpone", [](Script& s, bool bad) {
    s.model().dram_refresh = true;
    for (int i = 0; i < 8; i++) s.both_tick(10 + 10 * i);
    s.run(100);
    s.model().reset_controller();
    s.dram_tick(120);
    s.tick(130);
    if (!bad) s.row(119, HBM_ROW_REFAB, 0);
  });

  // A DRAM tick in reset counts, and the block's restart leaves the DRAM count as it was.
  Script dram(HbmTiming::defaults());
  dram.model().dram_refresh = true;
  for (int i = 0; i < 3; i++) dram.both_tick(10 + 10 * i);
  dram.run(40);
  dram.model().reset_controller();
  dram.dram_tick(50);
  dram.edge_in_reset(41, 60);
  dram.run(70);
  report("restart keeps the DRAM count", dram.model().dram_owed(5) == 4 && dram.model().owed(5) == 0 &&
                                               dram.model().dram_ticks() == 4 && dram.model().violations() == 0,
         "DRAM owed " + std::to_string(dram.model().dram_owed(5)) + ", block " + std::to_string(dram.model().owed(5)));

  // REFpbs past the pull-in limit earn the DRAM nothing. The block's own pull-in limit is raised
  // so that only the DRAM count is under test.
  HbmTiming deep = HbmTiming::defaults();
  deep.pullin_limit = 15;
  Script pulled(deep);
  pulled.model().dram_refresh = true;
  for (int i = 0; i < 10; i++) pulled.row(64 * i, HBM_ROW_REFPB, 7);
  pulled.run(700);
  report("DRAM pull-in stops at the limit", pulled.model().dram_owed(7) == -8 && pulled.model().owed(7) == -10 &&
                                                pulled.model().violations() == 0,
         "DRAM owed " + std::to_string(pulled.model().dram_owed(7)));

  // Until the first block reset a DRAM tick without the block's own is a harness fault.
  rule_pair("dram_phase", [](Script& s, bool bad) {
    s.model().dram_refresh = true;
    s.tick(20);
    s.dram_tick(bad ? 21 : 20);
  });
}

// HOT DEADLINE
void deadline_rules() {
  rule_pair("hot_deadline", [](Script& s, bool bad) {
    s.model().deadline_check = true;
    s.timing().postpone_limit = 1;
    s.run(10);
    s.model().deadline_tick();
    if (!bad) return;
    s.run(20);
    s.model().deadline_tick();
  });

  rule_pair("hot_deadline", [](Script& s, bool bad) {
    s.model().deadline_check = true;
    s.timing().postpone_limit = 1;
    s.run(10);
    s.model().deadline_tick();
    s.run(20);
    s.model().deadline_tick();
    s.row(bad ? 22 : 21, HBM_ROW_REFAB, 0);
  });

  // the rule on cycle numbers, with ticks placed by hand at, one before and one after the due edge
  auto stream = [](int trefi, int hot_from, const std::vector<int>& ticks, int length, uint64_t& early) {
    HbmTickDeadline deadline;
    int flagged = 0;
    for (int c = 0; c < length; c++) {
      const bool tick = std::find(ticks.begin(), ticks.end(), c) != ticks.end();
      if (!deadline.edge(uint64_t(c), c >= 5, hot_from >= 0 && c + 1 >= hot_from, tick, trefi)) flagged++;
    }
    early = deadline.early();
    return flagged;
  };
  uint64_t early = 0;
  // counting from edge 5, so the first cold tick is due at 5 + 1559
  bool ok = stream(1560, -1, {1564, 3124}, 3200, early) == 0;
  ok = ok && stream(1560, -1, {1565, 3125}, 3200, early) == 1 && early == 0;
  ok = ok && stream(1560, -1, {1563, 3123}, 3200, early) == 1 && early == 1;
  report("deadline cold tick exact", ok, "a cold tick one cycle off not flagged, or the due one flagged");
  // hot from edge 1000, past the halved period, so due there, and a hot period later
  ok = stream(1560, 1000, {1564, 1564 + 780}, 2400, early) >= 1;
  ok = ok && stream(1560, 1000, {1000, 1780}, 2400, early) == 0;
  ok = ok && stream(1560, 1000, {1001, 1781}, 2400, early) == 1 && early == 0;
  ok = ok && stream(1560, 1000, {999, 1779}, 2400, early) == 1 && early == 1;
  // hot from edge 200, inside the halved period, so due a hot period after the last tick
  ok = ok && stream(1560, 200, {784, 1564}, 1600, early) == 0;
  ok = ok && stream(1560, 200, {785, 1565}, 1600, early) == 1;
  ok = ok && stream(1560, 200, {783, 1563}, 1600, early) == 1 && early == 1;
  report("deadline hot tick exact", ok, "a hot tick one cycle off not flagged, or the due one flagged");

  int trefi = 1560, threshold = 192, hysteresis = 16;
  for (bool at_once : {false, true}) {
    HbmTickModel tick(&trefi, &threshold, &hysteresis, 0);
    tick.fire_when_past = at_once;
    HbmTickDeadline deadline;
    bool overdue = false;
    int fired = -1;
    for (int c = 0; c < 4000; c++) {
      const bool now = tick.edge(true, true, c >= 1560 + 1000 ? 230 : 100);
      if (now && c > 1560 && fired < 0) fired = c;
      overdue = overdue || !deadline.edge(uint64_t(c), true, tick.hot(), now, trefi);
    }
    if (at_once) {
      report("tick at once past the halved period", fired == 1560 + 1000 + 4 && !overdue,
             "first hot tick at " + std::to_string(fired));
    } else {
      report("deadline flags a skipped tick", overdue, "a 1783-cycle gap not flagged");
    }
  }
}

}  // namespace

int main() {
  timing_rules();
  retime_rules();
  bank_state_rules();
  data_rules();
  refresh_rules();
  tick_rules();
  restart_rules();
  deadline_rules();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
