#ifndef HBM_MODEL_H
#define HBM_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <unordered_map>
#include <vector>

// Controller cycles. The harness may change a field between edges, as a register write would.
struct HbmTiming {
  int rcd, rp, ras, rc, rrd_s, rrd_l, faw, ccd_s, ccd_l, wtr_s, wtr_l, rtw, wr, rtp, rfcpb, rfcab,
      rrefd, rl, wl, postpone_limit, pullin_limit;
  static HbmTiming defaults();
};

enum HbmRowOp { HBM_ROW_NOP = 0, HBM_ROW_ACT = 1, HBM_ROW_PRE = 2, HBM_ROW_PREA = 3, HBM_ROW_REFPB = 4, HBM_ROW_REFAB = 5 };

struct HbmRowCmd {
  bool valid;
  int op;  // hbc_row_op_e
  int bank;
  int row;
};

struct HbmColCmd {
  bool valid;
  bool write;
  int bank;
  int col;
};

class HbmPcModel {
 public:
  static const int kBanks = 16;
  static const int kRows = 1 << 15;
  static const int kCols = 16;
  static const int kBeatWords = 8;
  static const int kLineBytes = 64;

  HbmPcModel(const std::string& name, const HbmTiming* timing);

  // Banks closed, timing history and refresh credits cleared. Contents are kept.
  void reset();

  // A PRE to a closed bank is a no-op for the DRAM. It is flagged unless this is set.
  bool pre_to_closed_legal = false;

  // Second tick stream that the postponement bound is also checked against (rule hot_deadline).
  // It comes from a tick model that meets the hot refresh deadline, so a bank that keeps to the
  // limit against a later tick still shows up.
  bool deadline_check = false;
  void deadline_tick() { pending_deadline_ticks_++; }

  // A block reset that leaves the DRAM running. Bank state and timing history are kept, and the
  // refresh credits, data still due and counters are cleared, with the controller's own state.
  // The DRAM owed counts below are kept.
  void reset_controller();

  // DRAM OWED COUNTS
  // With dram_refresh set, each bank also keeps what the DRAM itself is owed, from ticks that a
  // block reset and its recovery do not hold (dram_tick()), and the count is checked against the
  // DRAM's limits at every edge, reset edges included (rule dram_postpone). A refresh that would
  // take the count below minus the pull-in limit earns nothing, as in the DDR4 rule for refreshes
  // pulled in too far.
  bool dram_refresh = false;
  int dram_postpone_limit = 8;
  int dram_pullin_limit = 8;
  void dram_tick() { pending_dram_ticks_++; }
  // An edge with the block in reset, at which edge() is not called.
  void dram_edge(uint64_t cycle);
  // The block's ticks are the DRAM's from here until dram_split() or a block reset, and rule
  // dram_phase checks that the two counts agree.
  void dram_follow() { dram_follows_ = true; }
  void dram_split() { dram_follows_ = false; }
  int dram_owed(int bank) const { return dram_owed_[size_t(bank)]; }
  int64_t dram_ticks() const { return dram_ticks_total_; }  // since reset()
  // Highest DRAM owed count of any bank since clear_dram_peak().
  int dram_peak() const { return dram_peak_; }
  void clear_dram_peak() { dram_peak_ = INT32_MIN; }

  // One owed refresh for every bank. Call it after edge() of the tick cycle, so it counts from the
  // next edge on.
  void refresh_tick();

  // One clock edge with the DUT outputs as sampled at that edge. The column command is applied
  // before the row command of the same edge. wdata may be null while wdata_valid is low.
  void edge(uint64_t cycle, const HbmRowCmd& row, const HbmColCmd& col, bool wdata_valid,
            const uint32_t* wdata, uint32_t wdata_strb);

  // Read return to drive into the DUT before the next edge.
  bool rdata_valid() const { return rdata_valid_; }
  const uint32_t* rdata() const { return rdata_.data(); }

  // Beats of the reads still due, each with the edge at which the DUT samples it. A harness whose
  // PHY outlives a block reset goes on returning them after reset_controller() has dropped them.
  struct ReadBeat {
    int64_t edge;
    std::array<uint32_t, kBeatWords> words;
  };
  std::vector<ReadBeat> read_beats_after(int64_t cycle) const;

  // False if the line was never written (out is then filled with zeros).
  bool peek_line(int bank, int row, int col, uint8_t out[64]) const;
  void poke_line(int bank, int row, int col, const uint8_t in[64]);
  void clear_contents();

  // A write of the timing registers. The command of edge(cycle) is the first that may take the new
  // values, and every later command must. A spacing that starts at or before that cycle lasts at
  // least the smaller of the old and new value, as Refused writes in the interface specification
  // gives it. before holds the values up to the write, and the timing passed to the constructor
  // already holds the new ones.
  void retime(uint64_t cycle, const HbmTiming& before);
  // Writes of one register that took effect inside a running spacing of that register, which a
  // later command then ended within the longer of the two values plus kLandingSlack.
  static const int kLandingSlack = 20;
  int landed(int HbmTiming::*field, bool raised) const;
  size_t retimes() const { return retimes_.size(); }

  uint64_t violations() const { return violations_; }
  const std::vector<std::string>& messages() const { return messages_; }

  // Ticks seen minus refreshes received by the bank, as the bounds are defined.
  int owed(int bank) const;

  bool bank_open(int bank) const { return banks_[bank].open; }
  int open_row(int bank) const { return banks_[bank].open ? banks_[bank].row : -1; }
  // Row that the column command of the last edge addressed, -1 if none or the bank was closed.
  int col_row() const { return col_row_; }
  // Reads whose data or writes whose beats are still due.
  bool busy() const { return !pending_reads_.empty() || !pending_writes_.empty(); }
  // Flags every write beat still due, for the end of a test.
  void finish(uint64_t cycle);

  // COUNTERS
  uint64_t acts() const { return acts_; }
  uint64_t reads() const { return reads_; }
  uint64_t writes() const { return writes_; }
  uint64_t refpb() const { return refpb_; }
  uint64_t refab() const { return refab_; }
  uint64_t precharges() const { return precharges_; }  // PRE and PREA commands
  uint64_t ticks() const { return ticks_total_; }

  // Violation count per rule name, for the self-test.
  uint64_t rule_count(const std::string& rule) const;

  // REFRESH SPREAD
  // Most banks inside tRFCpb at once, and the cycles spent with each count (index 0 to 16).
  int max_refreshing() const { return max_refreshing_; }
  uint64_t refreshing_cycles(int count) const { return refreshing_hist_[size_t(count)]; }
  // Cycles in [from, to) in which the bank was inside tRFCpb or the PC inside tRFCab, from the
  // last 16 refreshes of the bank.
  uint64_t refresh_overlap(int bank, uint64_t from, uint64_t to) const;
  // REFpb commands to the bank that started in [from, to).
  int refpb_started(int bank, uint64_t from, uint64_t to) const {
    int count = 0;
    for (int64_t start : refpb_starts_[size_t(bank)]) count += start >= int64_t(from) && start < int64_t(to);
    return count;
  }
  // Cycle of the last RD to the location, -1 if none.
  int64_t last_read(int bank, int row, int col) const {
    auto it = last_read_at_.find(key(bank, row, col));
    return it == last_read_at_.end() ? -1 : it->second;
  }

 private:
  struct Bank {
    bool open;
    int row;
    int64_t act, close, rd, wr, refpb;
  };
  struct Retime {
    int64_t cycle;
    HbmTiming before;
    std::vector<int HbmTiming::*> landed;
  };
  struct PendingRead {
    int64_t due;
    std::array<uint8_t, 64> data;
  };
  struct PendingWrite {
    int64_t due;
    int bank, row, col;
    int beats;
  };

  void flag(int64_t cycle, const char* rule, const std::string& detail);
  int need(int HbmTiming::*field, int extra, int64_t start, int64_t t);
  void clear_credits();
  void apply_col(int64_t t, const HbmColCmd& col);
  void apply_row(int64_t t, const HbmRowCmd& row);
  void close_bank(int64_t t, int bank, const char* cmd);
  void check_bounds(int64_t t);
  void check_dram(int64_t t);
  void take_dram_ticks();
  void dram_refreshed(int bank);
  void take_write_beat(int64_t t, bool valid, const uint32_t* wdata, uint32_t strb);
  static uint64_t key(int bank, int row, int col) {
    return (uint64_t(bank) << 24) | (uint64_t(row) << 4) | uint64_t(col);
  }

  std::string name_;
  const HbmTiming* timing_;
  std::vector<Retime> retimes_;

  std::array<Bank, kBanks> banks_;
  std::deque<int64_t> act_times_;  // last four ACTs, for tFAW
  int64_t last_col_[4];            // per bank group
  int64_t last_wr_bg_[4];
  int64_t last_rd_any_;
  int64_t last_pre_any_;
  int64_t last_refpb_any_;
  int64_t last_refab_;
  int col_row_;

  // refresh credits
  int64_t ticks_total_;
  int pending_ticks_;
  std::array<int64_t, kBanks> refs_total_;
  std::array<bool, kBanks> over_postpone_;
  std::array<bool, kBanks> over_pullin_;
  int64_t deadline_ticks_total_;
  int pending_deadline_ticks_;
  std::array<bool, kBanks> over_deadline_;
  int pending_dram_ticks_;
  int64_t dram_ticks_total_;
  std::array<int, kBanks> dram_owed_;
  std::array<bool, kBanks> over_dram_;
  bool dram_follows_;  // no block reset since the DRAM counts started
  int dram_peak_;

  int max_refreshing_;
  std::array<uint64_t, kBanks + 1> refreshing_hist_;
  std::array<std::deque<int64_t>, kBanks> refpb_starts_;
  std::deque<int64_t> refab_starts_;

  std::deque<PendingRead> pending_reads_;
  std::deque<PendingWrite> pending_writes_;
  bool rdata_valid_;
  std::array<uint32_t, kBeatWords> rdata_;

  std::unordered_map<uint64_t, std::array<uint8_t, 64>> lines_;
  std::unordered_map<uint64_t, int64_t> last_read_at_;

  uint64_t violations_;
  std::vector<std::string> messages_;
  std::unordered_map<std::string, uint64_t> rule_counts_;

  uint64_t acts_, reads_, writes_, refpb_, refab_, precharges_;
};

// Tick counter, pace counter, hot flag and accepted code of one stack, computed from the inputs of
// every edge as the Refresh and Temperature sections give them.
class HbmTickModel {
 public:
  // The counters are also held until the PHY has been ready at recovery_cycles edges since reset,
  // as the block holds them during its reset recovery.
  static const int kRecoveryCycles = 1024;
  HbmTickModel(const int* trefi, const int* hot_threshold, const int* hysteresis,
               int recovery_cycles = kRecoveryCycles);
  void reset();
  // A counter already past the halved period fires a tick at once instead of returning to 0
  // without one.
  bool fire_when_past = true;
  // Inputs as sampled at this edge. Returns true if a tick fires at it.
  bool edge(bool refresh_enable, bool phy_ready, uint8_t temperature);
  // State after the last edge. hot() is the flag that decides the next edge's periods.
  bool hot() const { return hot_; }
  uint8_t code() const { return code_; }
  int counter() const { return counter_; }
  bool recovered() const { return ready_seen_ > recovery_cycles_; }
  // A pace pulse fired at the last edge.
  bool pace() const { return pace_; }
  int pace_counter() const { return pace_counter_; }

 private:
  const int* trefi_;
  const int* hot_threshold_;
  const int* hysteresis_;
  int recovery_cycles_;
  uint8_t sync1_, sync2_, last_, code_;
  bool hot_;
  int counter_;
  int pace_counter_;
  bool pace_;
  int ready_seen_;
};

// The tick rule of the Refresh section restated on cycle numbers: with the counter running, a tick
// is due at the first edge at which a full period of that edge (REF_TREFI, or half of it while
// the flag of that edge is hot) has passed since the last tick, or since the edge before the
// counter started. A tick that is missing then, or that comes before, is flagged.
class HbmTickDeadline {
 public:
  void reset();
  // counting: the counter is not held at this edge. hot: the flag after this edge, as the tick
  // model holds it, which decides the next edge. Returns false at an edge where a due tick is
  // missing for the first time or a tick comes early.
  bool edge(uint64_t cycle, bool counting, bool hot, bool tick, int trefi);
  int64_t worst_gap() const { return worst_gap_; }    // longest cycles between ticks seen
  int64_t worst_late() const { return worst_late_; }  // most cycles a tick came after it was due
  uint64_t early() const { return early_; }

 private:
  bool running_ = false;
  bool hot_now_ = false;
  bool flagged_ = false;
  int64_t last_tick_ = 0;
  int64_t due_since_ = -1;
  int64_t worst_gap_ = 0;
  int64_t worst_late_ = 0;
  uint64_t early_ = 0;
};

#endif
