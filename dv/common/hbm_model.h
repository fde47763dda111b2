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

  // A block reset that leaves the DRAM running. Bank state and timing history are kept, and the
  // refresh credits, data still due and counters are cleared.
  void reset_controller();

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

  // False if the line was never written (out is then filled with zeros).
  bool peek_line(int bank, int row, int col, uint8_t out[64]) const;
  void poke_line(int bank, int row, int col, const uint8_t in[64]);
  void clear_contents();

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

 private:
  struct Bank {
    bool open;
    int row;
    int64_t act, close, rd, wr, refpb;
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
  void apply_col(int64_t t, const HbmColCmd& col);
  void apply_row(int64_t t, const HbmRowCmd& row);
  void close_bank(int64_t t, int bank, const char* cmd);
  void check_bounds(int64_t t);
  void take_write_beat(int64_t t, bool valid, const uint32_t* wdata, uint32_t strb);
  static uint64_t key(int bank, int row, int col) {
    return (uint64_t(bank) << 24) | (uint64_t(row) << 4) | uint64_t(col);
  }

  std::string name_;
  const HbmTiming* timing_;

  std::array<Bank, kBanks> banks_;
  std::deque<int64_t> act_times_;  // last four ACTs, for tFAW
  int64_t last_col_[4];            // per bank group
  int64_t last_wr_bg_[4];
  int64_t last_rd_any_;
  int64_t last_pre_any_;
  int64_t last_refpb_any_;
  int64_t last_refab_;
  int col_row_;

  // refresh credit history, three edges deep for the tick tolerance
  int64_t ticks_total_;
  int pending_ticks_;
  std::array<int64_t, kBanks> refs_total_;
  std::array<std::array<int64_t, kBanks>, 3> refs_hist_;
  std::array<int64_t, 3> ticks_hist_;
  std::array<bool, kBanks> over_postpone_;
  std::array<bool, kBanks> over_pullin_;

  std::deque<PendingRead> pending_reads_;
  std::deque<PendingWrite> pending_writes_;
  bool rdata_valid_;
  std::array<uint32_t, kBeatWords> rdata_;

  std::unordered_map<uint64_t, std::array<uint8_t, 64>> lines_;

  uint64_t violations_;
  std::vector<std::string> messages_;
  std::unordered_map<std::string, uint64_t> rule_counts_;

  uint64_t acts_, reads_, writes_, refpb_, refab_, precharges_;
};

// Tick counter and hot flag of one stack, computed from the temperature input as the RTL must.
class HbmTickModel {
 public:
  // The counter is also held until recovery_cycles cycles with the PHY ready have passed since
  // reset, as the block holds it during its reset recovery.
  static const int kRecoveryCycles = 1024;
  HbmTickModel(const int* trefi, const int* hot_threshold, const int* hysteresis,
               int recovery_cycles = kRecoveryCycles);
  void reset();
  // Inputs of this cycle. Returns true in the cycle a tick fires.
  bool edge(bool refresh_enable, bool phy_ready, uint8_t temperature);
  bool hot() const { return hot_; }
  int counter() const { return counter_; }
  bool recovered() const { return ready_seen_ > recovery_cycles_; }

 private:
  const int* trefi_;
  const int* hot_threshold_;
  const int* hysteresis_;
  int recovery_cycles_;
  uint8_t sync1_, sync2_;
  bool hot_;
  int counter_;
  int ready_seen_;
};

#endif
