#ifndef TLM_H
#define TLM_H

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "axi_burst.h"
#include "hbc_dv_cfg.h"

// CONFIGURATION STATE
struct TlmExtent {
  bool valid = false;
  int granule = 0;
};

struct TlmOwner {
  bool valid = false;
  int port = 0;
};

struct TlmRegion {
  bool enable = false;
  int size_log2 = kRegionMinLog2;
  uint64_t base = 0;
};

struct TlmRegionStack {
  uint64_t base = 0;
  int budget = 0;
  int home = 0;
};

struct TlmEntry {
  int stack = 0;
  int slot = 0;
};

struct TlmConfig {
  TlmExtent extent[kNumPorts][kHostGranules];
  TlmOwner owner[kDevGranules];
  TlmRegion region[kNumRegions];
  TlmRegionStack region_stack[kNumRegions][kNumStacks];
  TlmEntry table[kNumRegions][kTableEntries];
  TlmEntry staging[kTableEntries];
  int mig_region = 0;

  bool legal(int port, uint64_t addr) const;
  uint64_t device_line(int port, uint64_t addr) const;
  bool in_region(uint64_t line) const;
  int region_of(uint64_t line) const;  // -1 outside every enabled region
};

// REGISTER MODEL
// Predicts PSLVERR and read data of the APB block from the register map. Registers whose value
// moves with traffic (counters, status) are predicted by the tests themselves.
class RegModel {
 public:
  RegModel() { reset(); }
  void reset();

  // Outcome of an APB write. slverr_known is false where the model cannot tell (migration busy).
  // An accepted write is applied.
  bool write(uint32_t addr, uint32_t data, bool& slverr_known, uint64_t cycle);
  // Expected read value, with the mask of bits the model predicts. Returns the expected PSLVERR.
  bool read(uint32_t addr, uint32_t& value, uint32_t& mask) const;

  bool mapped(uint32_t addr) const;

  // MIG_STATUS[2:1] of a start from the present tables and budgets, which is the lowest code whose
  // condition holds for any staging entry, or 0 for an accepted start.
  int start_result() const;

  TlmConfig cfg;
  TlmConfig prev_cfg;  // before the last accepted table write, for same-cycle handshakes
  bool phy_ready_any = false;
  int mig_busy = 0;  // 0 idle, 1 busy, 2 unknown
  uint64_t config_change_cycle = ~uint64_t(0);
  bool region_changed = false;  // set by an accepted write that moved a region enable

  // DRAM and refresh settings, read by the harness for the HBM models
  uint32_t ctrl;
  uint32_t timing[17];
  uint32_t trefi;
  uint32_t ref_limits;
  uint32_t sched_ctrl;
  uint32_t therm_ctrl;
  uint32_t rebal_ctrl;
  uint32_t rebal_interval;
  uint32_t mig_rate;
  uint32_t int_enable;

  bool refresh_enable() const { return ctrl & 1; }
  bool auto_mode() const { return (ctrl >> 1) & 1; }

 private:
  enum Kind { REG_NONE, REG_RO, REG_RW, REG_RW_STAR, REG_W1C, REG_WO };
  Kind kind(uint32_t addr) const;
};

// HOST-VISIBLE MEMORY AND BURST PREDICTION
struct TlmWriteBeat {
  uint8_t data[64];
  uint64_t strb;
};

struct TlmRecord {
  uint64_t aw_cycle = 0;
  uint64_t b_cycle = ~uint64_t(0);
  uint8_t data[64];
  uint64_t mask = 0;
  bool uncertain = false;  // may or may not land
};

// Candidate values of every byte of one line. A byte with no candidate is open: either no write has
// reached it since reset, or its value is not known, and a read of it is not compared.
struct TlmLineImage {
  static const int kCandidates = 4;
  uint8_t value[kCandidates][64];
  uint8_t count[64] = {0};
  uint64_t written = 0;  // bytes that some write may have reached

  void apply(const TlmRecord& record);
  bool holds(int byte, uint8_t data) const;
  uint64_t compared() const;
};

// Read beats by how their data was checked.
enum TlmBeatKind { BEAT_COMPARED, BEAT_NEVER_WRITTEN, BEAT_UNCHECKED, BEAT_ERROR };

struct TlmBeatCounts {
  uint64_t compared = 0;       // some byte compared against its candidate values
  uint64_t never_written = 0;  // no write had reached the line since reset
  uint64_t unchecked = 0;      // written, but no byte with a known value
  uint64_t error = 0;          // SLVERR or DECERR, zero data checked
  void add(TlmBeatKind kind);
  TlmBeatCounts since(const TlmBeatCounts& earlier) const;
  std::string text() const;
};
TlmBeatCounts& tlm_process_beats();  // every model of the process, for the result lines

// Burst-level outcomes a response may show.
enum TlmOutcome { OUT_NORMAL = 1, OUT_DECERR = 2, OUT_SLVERR = 4 };

struct TlmBurst {
  int port = 0;
  bool is_write = false;
  AxiBurst ax;
  std::vector<TlmWriteBeat> wbeats;  // writes only, generated with the burst
  uint64_t handshake_cycle = 0;
  uint64_t done_cycle = 0;
  int beats_seen = 0;
  bool done = false;

  // prediction
  int outcomes = 0;               // TlmOutcome bits
  bool lines_ambiguous = false;   // two configs gave different device lines
  std::vector<uint64_t> line;     // device line per beat
  std::vector<uint8_t> region;    // per beat: bit 0 may be inside, bit 1 may be outside
  std::vector<TlmRecord*> records;  // one per beat, null if none
  std::vector<TlmRecord*> alt_records;  // on the other config's lines when ambiguous
  std::vector<uint64_t> alt_line;   // other config's lines when ambiguous
  uint64_t revoke_cycle = ~uint64_t(0);  // a read's OKAY lines left the ingress before this cycle

  // statistics
  uint64_t first_beat_cycle = 0;
};

struct TlmCount {
  uint64_t min = 0;
  uint64_t max = 0;
  void add(uint64_t low, uint64_t high) {
    min += low;
    max += high;
  }
  bool contains(uint64_t value) const { return value >= min && value <= max; }
};

// ERROR LOG MODEL
// The sources of one port, in the order of their turns.
enum TlmErrorSource { ERR_READ_BURST, ERR_WRITE_BURST, ERR_READ_LINE, ERR_WRITE_LINE, kErrorSources };

struct TlmErrorEvent {
  int port = 0;
  int source = ERR_READ_BURST;
  int kind = 0;        // 1 isolation, 2 region, 3 protocol
  uint64_t addr = 0;   // the burst's AxADDR
  uint64_t edge = 0;   // earliest edge at the log; once logged, the edge it was taken
  bool write() const { return source == ERR_WRITE_BURST || source == ERR_WRITE_LINE; }
};

// Each port hands the log one error per edge, taking its sources in turn from the one after the
// source it took last. Ports that reach the log at one edge are taken lowest first.
class TlmErrorLog {
 public:
  TlmErrorLog() { reset(); }
  void reset();

  // An error that can reach the log from this edge on. Events of one source keep their order.
  void post(const TlmErrorEvent& event);
  // Takes every error that reaches the log at or before this edge.
  void run_to(uint64_t edge);
  // ERR_STATUS write of one to clear. Once it reads zero the next error is held.
  void clear(uint32_t mask);

  uint32_t status() const { return status_; }
  bool held() const { return held_; }
  const TlmErrorEvent& first() const { return first_; }  // ERR_INFO and ERR_ADDR
  uint32_t info() const;  // ERR_INFO, kept after a clear until the next error
  int turn(int port) const { return turn_[port]; }
  bool pending() const;

  std::vector<TlmErrorEvent> logged;  // every error taken since reset, in log order

 private:
  std::deque<TlmErrorEvent> queue_[kNumPorts][kErrorSources];
  int turn_[kNumPorts];
  uint64_t next_edge_ = 0;
  uint32_t status_ = 0;
  bool held_ = false;
  TlmErrorEvent first_;
};

class Tlm {
 public:
  Tlm() = default;

  RegModel regs;

  // Forgets every line and outstanding burst (DRAM contents are undefined after reset).
  void reset();

  // Called in the handshake cycle, after any APB write of the same cycle was applied.
  void on_address(TlmBurst& burst, uint64_t cycle);
  // R beat and B checks. Return false with a message on a mismatch.
  bool on_read_beat(TlmBurst& burst, int resp, const uint8_t* data, uint64_t cycle, std::string& error);
  bool on_write_resp(TlmBurst& burst, int resp, uint64_t cycle, std::string& error);
  // A region enable moved at this cycle: bursts in flight may see either value.
  void on_region_change(const TlmConfig& before, uint64_t cycle);
  // An extent or owner write changed the legality of some address. A burst in flight that it
  // revokes may be answered DECERR from then on, and its writes may or may not land.
  void on_isolation_change(const TlmConfig& before, uint64_t cycle);
  // Every line of the outstanding burst of this port, direction and AxADDR was revoked at the
  // ingress exit, because none had left it when an extent or owner write made the burst illegal.
  // With decode_open the check at decode may also have seen the new tables, so CNT_ISO_ERR may
  // count the burst once instead of once per line. False unless exactly one normal burst with
  // every line in a region matches.
  bool revoke_waiting(int port, bool is_write, uint64_t addr, bool decode_open, uint64_t cycle);
  // A burst dropped by reset.
  void drop(TlmBurst& burst);

  // COUNTERS, as ranges
  TlmCount rd_lines[kNumPorts];
  TlmCount wr_lines[kNumPorts];
  TlmCount iso_err;
  TlmCount region_err;
  // error status since the last clear, per kind (1 isolation, 2 region, 3 protocol)
  TlmCount err_events[4];
  // order of the errors at the log, fed by the tests that know when their errors arrive
  TlmErrorLog error_log;
  void clear_errors() {
    for (auto& count : err_events) count = TlmCount();
  }
  void clear_counters();

  TlmBeatCounts beats;
  uint64_t checked_bytes = 0;
  uint64_t window_reads = 0;  // beats that matched a state other than the newest

 private:
  struct LineState {
    TlmLineImage image;  // every write whose B came before the oldest read in flight
    std::deque<std::unique_ptr<TlmRecord>> pending;
  };

  void fold(LineState& state, uint64_t now);
  TlmRecord* add_record(uint64_t line, const TlmBurst& burst, const TlmWriteBeat& beat, bool uncertain);
  void predict(TlmBurst& burst, const TlmConfig& cfg, bool first);
  bool check_beat(TlmBurst& burst, int beat, int resp, const uint8_t* data, uint64_t cycle, std::string& error);
  bool check_data(const TlmBurst& burst, int beat, const uint8_t* data, uint64_t cycle, std::string& error);
  bool match_line(uint64_t line, const TlmBurst& burst, int beat, const uint8_t* data, uint64_t cycle, bool narrow,
                  TlmLineImage& seen, std::string& error);
  void count_beat(TlmBeatKind kind);

  std::unordered_map<uint64_t, LineState> lines_;
  std::set<TlmBurst*> outstanding_;
  std::multiset<uint64_t> read_ar_cycles_;
  uint64_t now_ = 0;
};

std::string tlm_hex_line(const uint8_t* data);

#endif
