#include "hbm_model.h"

#include <algorithm>
#include <climits>
#include <cstdio>
#include <cstring>

namespace {

const int64_t kNever = INT64_MIN / 4;
const size_t kMaxMessages = 200;
const int64_t kLongestSpacing = 2048;  // above every register value plus WL + 2

int bank_group(int bank) { return (bank >> 2) & 3; }

const char* row_op_name(int op) {
  switch (op) {
    case HBM_ROW_ACT: return "ACT";
    case HBM_ROW_PRE: return "PRE";
    case HBM_ROW_PREA: return "PREA";
    case HBM_ROW_REFPB: return "REFpb";
    case HBM_ROW_REFAB: return "REFab";
    default: return "NOP";
  }
}

}  // namespace

HbmTiming HbmTiming::defaults() {
  HbmTiming t;
  t.rcd = 6;
  t.rp = 6;
  t.ras = 14;
  t.rc = 20;
  t.rrd_s = 2;
  t.rrd_l = 3;
  t.faw = 8;
  t.ccd_s = 2;
  t.ccd_l = 3;
  t.wtr_s = 2;
  t.wtr_l = 4;
  t.rtw = 6;
  t.wr = 7;
  t.rtp = 3;
  t.rfcpb = 64;
  t.rfcab = 140;
  t.rrefd = 4;
  t.rl = 12;
  t.wl = 4;
  t.postpone_limit = 8;
  t.pullin_limit = 8;
  return t;
}

HbmPcModel::HbmPcModel(const std::string& name, const HbmTiming* timing)
    : name_(name), timing_(timing), violations_(0) {
  reset();
}

void HbmPcModel::reset() {
  for (Bank& b : banks_) {
    b.open = false;
    b.row = 0;
    b.act = b.close = b.rd = b.wr = b.refpb = kNever;
  }
  act_times_.clear();
  for (int g = 0; g < 4; g++) {
    last_col_[g] = kNever;
    last_wr_bg_[g] = kNever;
  }
  last_rd_any_ = kNever;
  last_pre_any_ = kNever;
  last_refpb_any_ = kNever;
  last_refab_ = kNever;
  reset_controller();

  pending_dram_ticks_ = 0;
  dram_ticks_total_ = 0;
  dram_owed_.fill(0);
  over_dram_.fill(false);
  dram_follows_ = true;
  dram_peak_ = INT32_MIN;
}

void HbmPcModel::reset_controller() {
  col_row_ = -1;
  dram_follows_ = false;

  clear_credits();
  max_refreshing_ = 0;
  refreshing_hist_.fill(0);
  for (auto& starts : refpb_starts_) starts.clear();
  refab_starts_.clear();

  acts_ = reads_ = writes_ = refpb_ = refab_ = precharges_ = 0;
}

void HbmPcModel::clear_credits() {
  ticks_total_ = 0;
  pending_ticks_ = 0;
  refs_total_.fill(0);
  over_postpone_.fill(false);
  over_pullin_.fill(false);
  deadline_ticks_total_ = 0;
  pending_deadline_ticks_ = 0;
  over_deadline_.fill(false);

  pending_reads_.clear();
  pending_writes_.clear();
  rdata_valid_ = false;
  rdata_.fill(0);
}

uint64_t HbmPcModel::refresh_overlap(int bank, uint64_t from, uint64_t to) const {
  uint64_t total = 0;
  auto add = [&](int64_t start, int64_t length) {
    const int64_t low = std::max<int64_t>(start, int64_t(from));
    const int64_t high = std::min<int64_t>(start + length, int64_t(to));
    if (high > low) total += uint64_t(high - low);
  };
  for (int64_t start : refpb_starts_[size_t(bank)]) add(start, timing_->rfcpb);
  for (int64_t start : refab_starts_) add(start, timing_->rfcab);
  return total;
}

void HbmPcModel::refresh_tick() { pending_ticks_++; }

int HbmPcModel::owed(int bank) const { return int(ticks_total_ - refs_total_[bank]); }

uint64_t HbmPcModel::rule_count(const std::string& rule) const {
  auto it = rule_counts_.find(rule);
  return it == rule_counts_.end() ? 0 : it->second;
}

// TIMING WRITES
void HbmPcModel::retime(uint64_t cycle, const HbmTiming& before) {
  retimes_.push_back(Retime{int64_t(cycle), before, {}});
}

int HbmPcModel::landed(int HbmTiming::*field, bool raised) const {
  int count = 0;
  for (size_t i = 0; i < retimes_.size(); i++) {
    const int after = i + 1 < retimes_.size() ? retimes_[i + 1].before.*field : timing_->*field;
    const Retime& r = retimes_[i];
    if ((after > r.before.*field) != raised) continue;
    count += std::find(r.landed.begin(), r.landed.end(), field) != r.landed.end();
  }
  return count;
}

// Each value is held from the cycle its write names to the cycle the next write names, both
// included, so a command in either of those cycles may take the older or the newer value. The
// bound is the smallest value held anywhere from the start of the spacing to its end.
int HbmPcModel::need(int HbmTiming::*field, int extra, int64_t start, int64_t t) {
  int value = timing_->*field;
  if (retimes_.empty() || t - start >= kLongestSpacing) return extra + value;
  int bound = INT_MAX;
  int64_t end = INT64_MAX;
  for (size_t i = retimes_.size(); i-- > 0;) {
    Retime& r = retimes_[i];
    const int before = r.before.*field;
    if (r.cycle <= t && end >= start) bound = std::min(bound, value);

    // a write that lands inside this spacing
    const bool running = start <= r.cycle && t > r.cycle && start + extra + before > r.cycle + 1;
    const bool ended = t - start <= extra + std::max(before, value) + kLandingSlack;
    if (before != value && running && ended && std::find(r.landed.begin(), r.landed.end(), field) == r.landed.end())
      r.landed.push_back(field);

    value = before;
    end = r.cycle;
    if (end < start) break;
  }
  if (end >= start) bound = std::min(bound, value);
  return extra + bound;
}

void HbmPcModel::flag(int64_t cycle, const char* rule, const std::string& detail) {
  violations_++;
  rule_counts_[rule]++;
  if (messages_.size() < kMaxMessages) {
    char head[160];
    std::snprintf(head, sizeof head, "%s cycle %lld %s: ", name_.c_str(), (long long)cycle, rule);
    messages_.push_back(head + detail);
  }
}

// PEEK AND POKE
bool HbmPcModel::peek_line(int bank, int row, int col, uint8_t out[64]) const {
  auto it = lines_.find(key(bank, row, col));
  if (it == lines_.end()) {
    std::memset(out, 0, kLineBytes);
    return false;
  }
  std::memcpy(out, it->second.data(), kLineBytes);
  return true;
}

void HbmPcModel::poke_line(int bank, int row, int col, const uint8_t in[64]) {
  std::array<uint8_t, 64>& line = lines_[key(bank, row, col)];
  std::memcpy(line.data(), in, kLineBytes);
}

void HbmPcModel::clear_contents() { lines_.clear(); }

// CLOCK EDGE
void HbmPcModel::edge(uint64_t cycle, const HbmRowCmd& row, const HbmColCmd& col, bool wdata_valid,
                      const uint32_t* wdata, uint32_t wdata_strb) {
  const int64_t t = int64_t(cycle);

  ticks_total_ += pending_ticks_;
  pending_ticks_ = 0;
  deadline_ticks_total_ += pending_deadline_ticks_;
  pending_deadline_ticks_ = 0;
  take_dram_ticks();

  col_row_ = -1;
  if (col.valid) apply_col(t, col);
  if (row.valid) apply_row(t, row);
  take_write_beat(t, wdata_valid, wdata, wdata_strb);
  check_bounds(t);
  check_dram(t);

  // read return for the next edge
  while (!pending_reads_.empty() && pending_reads_.front().due + 1 < t + 1) pending_reads_.pop_front();
  rdata_valid_ = false;
  for (const PendingRead& r : pending_reads_) {
    int beat = int(t + 1 - r.due);
    if (beat == 0 || beat == 1) {
      rdata_valid_ = true;
      std::memcpy(rdata_.data(), r.data.data() + 32 * beat, 32);
      break;
    }
  }
}

std::vector<HbmPcModel::ReadBeat> HbmPcModel::read_beats_after(int64_t cycle) const {
  std::vector<ReadBeat> beats;
  for (const PendingRead& r : pending_reads_) {
    for (int beat = 0; beat < 2; beat++) {
      if (r.due + beat <= cycle) continue;
      ReadBeat b;
      b.edge = r.due + beat;
      std::memcpy(b.words.data(), r.data.data() + 32 * beat, 32);
      beats.push_back(b);
    }
  }
  return beats;
}

void HbmPcModel::apply_col(int64_t t, const HbmColCmd& col) {
  const HbmTiming& tm = *timing_;
  const char* cmd = col.write ? "WR" : "RD";
  char detail[160];
  if (col.bank < 0 || col.bank >= kBanks || col.col < 0 || col.col >= kCols) {
    std::snprintf(detail, sizeof detail, "%s bank %d col %d out of range", cmd, col.bank, col.col);
    flag(t, "address", detail);
    return;
  }
  Bank& b = banks_[col.bank];
  const int bg = bank_group(col.bank);

  if (!b.open) {
    std::snprintf(detail, sizeof detail, "%s to closed bank %d", cmd, col.bank);
    flag(t, "bank_state", detail);
  } else {
    col_row_ = b.row;
  }
  int need_rcd = need(&HbmTiming::rcd, 0, b.act, t);
  if (t - b.act < need_rcd) {
    std::snprintf(detail, sizeof detail, "%s bank %d %lld after ACT, needs %d", cmd, col.bank, (long long)(t - b.act),
                  need_rcd);
    flag(t, "tRCD", detail);
  }
  for (int g = 0; g < 4; g++) {
    int need_ccd = need(g == bg ? &HbmTiming::ccd_l : &HbmTiming::ccd_s, 0, last_col_[g], t);
    if (t - last_col_[g] < need_ccd) {
      std::snprintf(detail, sizeof detail, "%s bank %d %lld after column command to group %d, needs %d", cmd,
                    col.bank, (long long)(t - last_col_[g]), g, need_ccd);
      flag(t, g == bg ? "tCCD_L" : "tCCD_S", detail);
    }
  }
  int need_rfcab = need(&HbmTiming::rfcab, 0, last_refab_, t);
  if (t - last_refab_ < need_rfcab) {
    std::snprintf(detail, sizeof detail, "%s %lld after REFab, needs %d", cmd, (long long)(t - last_refab_),
                  need_rfcab);
    flag(t, "tRFCab", detail);
  }

  if (!col.write) {
    for (int g = 0; g < 4; g++) {
      int need_wtr = need(g == bg ? &HbmTiming::wtr_l : &HbmTiming::wtr_s, tm.wl + 2, last_wr_bg_[g], t);
      if (t - last_wr_bg_[g] < need_wtr) {
        std::snprintf(detail, sizeof detail, "RD bank %d %lld after WR to group %d, needs %d", col.bank,
                      (long long)(t - last_wr_bg_[g]), g, need_wtr);
        flag(t, g == bg ? "tWTR_L" : "tWTR_S", detail);
      }
    }
    PendingRead r;
    r.due = t + tm.rl;
    if (!b.open || !peek_line(col.bank, b.row, col.col, r.data.data())) r.data.fill(0);
    pending_reads_.push_back(r);
    if (b.open) last_read_at_[key(col.bank, b.row, col.col)] = t;
    b.rd = t;
    last_rd_any_ = t;
    reads_++;
  } else {
    int need_rtw = need(&HbmTiming::rtw, 0, last_rd_any_, t);
    if (t - last_rd_any_ < need_rtw) {
      std::snprintf(detail, sizeof detail, "WR bank %d %lld after RD, needs %d", col.bank,
                    (long long)(t - last_rd_any_), need_rtw);
      flag(t, "tRTW", detail);
    }
    PendingWrite w;
    w.due = t + tm.wl;
    w.bank = col.bank;
    w.row = b.open ? b.row : -1;
    w.col = col.col;
    w.beats = 0;
    pending_writes_.push_back(w);
    b.wr = t;
    last_wr_bg_[bg] = t;
    writes_++;
  }
  last_col_[bg] = t;
}

void HbmPcModel::close_bank(int64_t t, int bank, const char* cmd) {
  const HbmTiming& tm = *timing_;
  Bank& b = banks_[bank];
  char detail[160];
  int need_ras = need(&HbmTiming::ras, 0, b.act, t);
  if (t - b.act < need_ras) {
    std::snprintf(detail, sizeof detail, "%s closes bank %d %lld after ACT, needs %d", cmd, bank,
                  (long long)(t - b.act), need_ras);
    flag(t, "tRAS", detail);
  }
  int need_wr = need(&HbmTiming::wr, tm.wl + 2, b.wr, t);
  if (t - b.wr < need_wr) {
    std::snprintf(detail, sizeof detail, "%s closes bank %d %lld after WR, needs %d", cmd, bank,
                  (long long)(t - b.wr), need_wr);
    flag(t, "tWR", detail);
  }
  int need_rtp = need(&HbmTiming::rtp, 0, b.rd, t);
  if (t - b.rd < need_rtp) {
    std::snprintf(detail, sizeof detail, "%s closes bank %d %lld after RD, needs %d", cmd, bank,
                  (long long)(t - b.rd), need_rtp);
    flag(t, "tRTP", detail);
  }
  b.open = false;
  b.close = t;
}

void HbmPcModel::apply_row(int64_t t, const HbmRowCmd& row) {
  const HbmTiming& tm = *timing_;
  char detail[160];
  const char* cmd = row_op_name(row.op);

  if (row.op < HBM_ROW_ACT || row.op > HBM_ROW_REFAB) {
    std::snprintf(detail, sizeof detail, "row bus valid with op %d", row.op);
    flag(t, "row_op", detail);
    return;
  }
  bool banked = row.op == HBM_ROW_ACT || row.op == HBM_ROW_PRE || row.op == HBM_ROW_REFPB;
  if (banked && (row.bank < 0 || row.bank >= kBanks)) {
    std::snprintf(detail, sizeof detail, "%s bank %d out of range", cmd, row.bank);
    flag(t, "address", detail);
    return;
  }
  int need_rfcab = need(&HbmTiming::rfcab, 0, last_refab_, t);
  if (t - last_refab_ < need_rfcab) {
    std::snprintf(detail, sizeof detail, "%s %lld after REFab, needs %d", cmd, (long long)(t - last_refab_),
                  need_rfcab);
    flag(t, "tRFCab", detail);
  }

  switch (row.op) {
    case HBM_ROW_ACT: {
      Bank& b = banks_[row.bank];
      const int bg = bank_group(row.bank);
      if (row.row < 0 || row.row >= kRows) {
        std::snprintf(detail, sizeof detail, "ACT row %d out of range", row.row);
        flag(t, "address", detail);
      }
      if (b.open) {
        std::snprintf(detail, sizeof detail, "ACT to open bank %d (row %d)", row.bank, b.row);
        flag(t, "bank_state", detail);
      }
      int need_rp = need(&HbmTiming::rp, 0, b.close, t);
      if (t - b.close < need_rp) {
        std::snprintf(detail, sizeof detail, "ACT bank %d %lld after precharge, needs %d", row.bank,
                      (long long)(t - b.close), need_rp);
        flag(t, "tRP", detail);
      }
      int need_rc = need(&HbmTiming::rc, 0, b.act, t);
      if (t - b.act < need_rc) {
        std::snprintf(detail, sizeof detail, "ACT bank %d %lld after ACT, needs %d", row.bank, (long long)(t - b.act),
                      need_rc);
        flag(t, "tRC", detail);
      }
      int need_rfcpb = need(&HbmTiming::rfcpb, 0, b.refpb, t);
      if (t - b.refpb < need_rfcpb) {
        std::snprintf(detail, sizeof detail, "ACT bank %d %lld after REFpb, needs %d", row.bank,
                      (long long)(t - b.refpb), need_rfcpb);
        flag(t, "tRFCpb", detail);
      }
      for (int j = 0; j < kBanks; j++) {
        if (j == row.bank) continue;
        bool same = bank_group(j) == bg;
        int need_rrd = need(same ? &HbmTiming::rrd_l : &HbmTiming::rrd_s, 0, banks_[j].act, t);
        if (t - banks_[j].act < need_rrd) {
          std::snprintf(detail, sizeof detail, "ACT bank %d %lld after ACT bank %d, needs %d", row.bank,
                        (long long)(t - banks_[j].act), j, need_rrd);
          flag(t, same ? "tRRD_L" : "tRRD_S", detail);
        }
      }
      int need_faw = act_times_.size() == 4 ? need(&HbmTiming::faw, 0, act_times_.front(), t) : 0;
      if (act_times_.size() == 4 && t - act_times_.front() < need_faw) {
        std::snprintf(detail, sizeof detail, "ACT bank %d is the fifth in %lld cycles, tFAW %d", row.bank,
                      (long long)(t - act_times_.front() + 1), need_faw);
        flag(t, "tFAW", detail);
      }
      act_times_.push_back(t);
      if (act_times_.size() > 4) act_times_.pop_front();
      b.open = true;
      b.row = row.row;
      b.act = t;
      acts_++;
      break;
    }
    case HBM_ROW_PRE: {
      if (!banks_[row.bank].open) {
        if (!pre_to_closed_legal) {
          std::snprintf(detail, sizeof detail, "PRE to closed bank %d", row.bank);
          flag(t, "bank_state", detail);
        }
      } else {
        close_bank(t, row.bank, "PRE");
      }
      last_pre_any_ = t;
      precharges_++;
      break;
    }
    case HBM_ROW_PREA: {
      for (int j = 0; j < kBanks; j++) {
        if (banks_[j].open) close_bank(t, j, "PREA");
      }
      last_pre_any_ = t;
      precharges_++;
      break;
    }
    case HBM_ROW_REFPB: {
      Bank& b = banks_[row.bank];
      if (b.open) {
        std::snprintf(detail, sizeof detail, "REFpb to open bank %d", row.bank);
        flag(t, "bank_state", detail);
      }
      int need_rp = need(&HbmTiming::rp, 0, b.close, t);
      if (t - b.close < need_rp) {
        std::snprintf(detail, sizeof detail, "REFpb bank %d %lld after precharge, needs %d", row.bank,
                      (long long)(t - b.close), need_rp);
        flag(t, "tRP", detail);
      }
      int need_rfcpb = need(&HbmTiming::rfcpb, 0, b.refpb, t);
      if (t - b.refpb < need_rfcpb) {
        std::snprintf(detail, sizeof detail, "REFpb bank %d %lld after REFpb, needs %d", row.bank,
                      (long long)(t - b.refpb), need_rfcpb);
        flag(t, "tRFCpb", detail);
      }
      int need_rrefd = need(&HbmTiming::rrefd, 0, last_refpb_any_, t);
      if (t - last_refpb_any_ < need_rrefd) {
        std::snprintf(detail, sizeof detail, "REFpb bank %d %lld after REFpb, needs %d", row.bank,
                      (long long)(t - last_refpb_any_), need_rrefd);
        flag(t, "tRREFD", detail);
      }
      b.refpb = t;
      last_refpb_any_ = t;
      refpb_starts_[size_t(row.bank)].push_back(t);
      if (refpb_starts_[size_t(row.bank)].size() > 16) refpb_starts_[size_t(row.bank)].pop_front();
      refs_total_[row.bank]++;
      dram_refreshed(row.bank);
      refpb_++;
      break;
    }
    case HBM_ROW_REFAB: {
      for (int j = 0; j < kBanks; j++) {
        if (banks_[j].open) {
          std::snprintf(detail, sizeof detail, "REFab with bank %d open", j);
          flag(t, "bank_state", detail);
        }
      }
      int need_rp = need(&HbmTiming::rp, 0, last_pre_any_, t);
      if (t - last_pre_any_ < need_rp) {
        std::snprintf(detail, sizeof detail, "REFab %lld after precharge, needs %d", (long long)(t - last_pre_any_),
                      need_rp);
        flag(t, "tRP", detail);
      }
      int need_rfcpb = need(&HbmTiming::rfcpb, 0, last_refpb_any_, t);
      if (t - last_refpb_any_ < need_rfcpb) {
        std::snprintf(detail, sizeof detail, "REFab %lld after REFpb, needs %d", (long long)(t - last_refpb_any_),
                      need_rfcpb);
        flag(t, "tRFCpb", detail);
      }
      last_refab_ = t;
      refab_starts_.push_back(t);
      if (refab_starts_.size() > 16) refab_starts_.pop_front();
      for (int j = 0; j < kBanks; j++) {
        refs_total_[j]++;
        dram_refreshed(j);
      }
      refab_++;
      break;
    }
    default:
      break;
  }
}

// WRITE DATA
void HbmPcModel::take_write_beat(int64_t t, bool valid, const uint32_t* wdata, uint32_t strb) {
  char detail[160];
  int expected = 0;
  for (PendingWrite& w : pending_writes_) {
    int beat = int(t - w.due);
    if (beat != 0 && beat != 1) continue;
    expected++;
    if (!valid) {
      std::snprintf(detail, sizeof detail, "write beat %d of WR bank %d col %d missing", beat, w.bank, w.col);
      flag(t, "write_beat", detail);
      continue;
    }
    w.beats++;
    if (w.row < 0 || wdata == nullptr) continue;
    std::array<uint8_t, 64>& line = lines_[key(w.bank, w.row, w.col)];
    for (int i = 0; i < 32; i++) {
      if ((strb >> i) & 1u) line[32 * beat + i] = uint8_t(wdata[i / 4] >> (8 * (i % 4)));
    }
  }
  if (expected > 1) flag(t, "write_beat", "two write bursts overlap");
  if (valid && expected == 0) flag(t, "write_beat", "write beat with no WR due");

  while (!pending_writes_.empty() && pending_writes_.front().due + 1 <= t) pending_writes_.pop_front();
}

void HbmPcModel::finish(uint64_t cycle) {
  for (const PendingWrite& w : pending_writes_) {
    char detail[160];
    std::snprintf(detail, sizeof detail, "WR bank %d col %d still waits for %d beats", w.bank, w.col, 2 - w.beats);
    flag(int64_t(cycle), "write_beat", detail);
  }
  pending_writes_.clear();
}

// REFRESH BOUNDS
void HbmPcModel::check_bounds(int64_t t) {
  const HbmTiming& tm = *timing_;
  int refreshing = 0;
  for (int j = 0; j < kBanks; j++) {
    if (t - banks_[j].refpb < tm.rfcpb) refreshing++;
  }
  refreshing_hist_[size_t(refreshing)]++;
  max_refreshing_ = std::max(max_refreshing_, refreshing);

  for (int j = 0; j < kBanks; j++) {
    char detail[160];
    if (deadline_check) {
      const int64_t late_owed = deadline_ticks_total_ - refs_total_[j];
      const bool late = late_owed > tm.postpone_limit;
      if (late && !over_deadline_[j]) {
        std::snprintf(detail, sizeof detail, "bank %d owes %lld refreshes against the hot deadline, limit %d", j,
                      (long long)late_owed, tm.postpone_limit);
        flag(t, "hot_deadline", detail);
      }
      over_deadline_[j] = late;
    }

    const int64_t owed = ticks_total_ - refs_total_[j];
    bool over = owed > tm.postpone_limit;
    if (over && !over_postpone_[j]) {
      std::snprintf(detail, sizeof detail, "bank %d owes %lld refreshes, limit %d", j, (long long)owed,
                    tm.postpone_limit);
      flag(t, "postpone", detail);
    }
    over_postpone_[j] = over;

    over = -owed > tm.pullin_limit;
    if (over && !over_pullin_[j]) {
      std::snprintf(detail, sizeof detail, "bank %d is %lld refreshes ahead, limit %d", j, (long long)-owed,
                    tm.pullin_limit);
      flag(t, "pullin", detail);
    }
    over_pullin_[j] = over;
  }
}

// DRAM OWED COUNTS
void HbmPcModel::dram_edge(uint64_t cycle) {
  take_dram_ticks();
  check_dram(int64_t(cycle));
}

void HbmPcModel::take_dram_ticks() {
  for (int& owed : dram_owed_) owed += pending_dram_ticks_;
  dram_ticks_total_ += pending_dram_ticks_;
  pending_dram_ticks_ = 0;
}

void HbmPcModel::dram_refreshed(int bank) {
  dram_owed_[size_t(bank)] = std::max(dram_owed_[size_t(bank)] - 1, -dram_pullin_limit);
}

void HbmPcModel::check_dram(int64_t t) {
  if (!dram_refresh) return;
  for (int j = 0; j < kBanks; j++) {
    char detail[160];
    const int owed = dram_owed_[size_t(j)];
    dram_peak_ = std::max(dram_peak_, owed);
    const bool over = owed > dram_postpone_limit;
    if (over && !over_dram_[size_t(j)]) {
      std::snprintf(detail, sizeof detail, "bank %d of the DRAM owes %d refreshes, limit %d", j, owed,
                    dram_postpone_limit);
      flag(t, "dram_postpone", detail);
    }
    over_dram_[size_t(j)] = over;

    // Until the first block reset the DRAM ticks are the block's own, so the counts must agree.
    const int64_t controller = ticks_total_ - refs_total_[j];
    if (dram_follows_ && controller >= -dram_pullin_limit && controller != owed) {
      std::snprintf(detail, sizeof detail, "bank %d: the DRAM owes %d and the block's count is %lld before any reset",
                    j, owed, (long long)controller);
      flag(t, "dram_phase", detail);
      dram_follows_ = false;
    }
  }
}

// TICK AND HOT FLAG
HbmTickModel::HbmTickModel(const int* trefi, const int* hot_threshold, const int* hysteresis,
                           int recovery_cycles)
    : trefi_(trefi), hot_threshold_(hot_threshold), hysteresis_(hysteresis), recovery_cycles_(recovery_cycles) {
  reset();
}

void HbmTickModel::reset() {
  sync1_ = sync2_ = last_ = code_ = 0;
  hot_ = false;
  counter_ = 0;
  pace_counter_ = 0;
  pace_ = false;
  ready_seen_ = 0;
}

bool HbmTickModel::edge(bool refresh_enable, bool phy_ready, uint8_t temperature) {
  bool tick = false;
  pace_ = false;
  const int period = hot_ ? (*trefi_ >> 1) : *trefi_;
  const int pace_period = *trefi_ / (hot_ ? 32 : 16);
  if (phy_ready && ready_seen_ <= recovery_cycles_) ready_seen_++;
  if (!refresh_enable || !phy_ready || !recovered()) {
    counter_ = 0;
    pace_counter_ = 0;
  } else {
    if (counter_ == period - 1) {
      tick = true;
      counter_ = 0;
    } else if (counter_ > period - 1) {
      // a count left past the end when the period halves
      tick = fire_when_past;
      counter_ = 0;
    } else {
      counter_++;
    }
    if (pace_counter_ >= pace_period - 1) {
      pace_ = true;
      pace_counter_ = 0;
    } else {
      pace_counter_++;
    }
  }

  // a synchronized code counts only when it equals the one before
  int clear_level = *hot_threshold_ - *hysteresis_;
  if (clear_level < 0) clear_level = 0;
  if (sync2_ == last_) {
    code_ = sync2_;
    if (sync2_ > *hot_threshold_) {
      hot_ = true;
    } else if (sync2_ < clear_level) {
      hot_ = false;
    }
  }
  last_ = sync2_;
  sync2_ = sync1_;
  sync1_ = temperature;
  return tick;
}

// TICK DEADLINE
void HbmTickDeadline::reset() { *this = HbmTickDeadline(); }

bool HbmTickDeadline::edge(uint64_t cycle, bool counting, bool hot, bool tick, int trefi) {
  const int64_t t = int64_t(cycle);
  const bool hot_now = hot_now_;
  hot_now_ = hot;
  if (!counting) {
    running_ = false;
    return true;
  }
  if (!running_) {
    running_ = true;
    flagged_ = false;
    due_since_ = -1;
    last_tick_ = t - 1;
  }

  const int64_t period = hot_now ? trefi / 2 : trefi;
  const bool due = t - last_tick_ >= period;
  if (due && due_since_ < 0) due_since_ = t;
  if (tick) {
    worst_gap_ = std::max(worst_gap_, t - last_tick_);
    if (due) worst_late_ = std::max(worst_late_, t - due_since_);
    last_tick_ = t;
    flagged_ = false;
    due_since_ = -1;
    if (!due) {
      early_++;
      return false;
    }
    return true;
  }
  if (due && !flagged_) {
    flagged_ = true;
    return false;
  }
  return true;
}
