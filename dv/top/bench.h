#ifndef BENCH_H
#define BENCH_H

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vhbc_top.h"
#include "apb_agent.h"
#include "axi_agent.h"
#include "dv_rand.h"
#include "hbc_dv_cfg.h"
#include "hbm_model.h"
#include "spec_map.h"
#include "temp_driver.h"
#include "tlm.h"
#include "verilated.h"

// One region as the tests program it.
struct LayoutRegion {
  int index = 0;
  int size_log2 = 22;
  uint64_t base = 0;
  uint64_t stack_base[kNumStacks] = {};
  int budget[kNumStacks] = {};
  int home[kNumStacks] = {};
  TlmEntry table[kTableEntries];
};

struct LayoutExtent {
  int port, host_granule, device_granule;
  bool valid;
};

struct Layout {
  std::vector<LayoutExtent> extents;
  std::vector<std::pair<int, int>> owners;  // device granule, port; others stay invalid
  std::vector<LayoutRegion> regions;
  std::vector<int> legal_granules[kNumPorts];  // host granules that pass isolation and hit a region
};

// Burst shape mix for the random traffic source.
struct TrafficMix {
  double read_share = 0.5;
  double incr = 0.6, wrap = 0.2;  // the rest is FIXED
  double narrow = 0.3;
  double unaligned = 0.1;
  double long_incr = 0.2;   // INCR up to the 4 KB page
  double lock = 0.05;
  double strobe_density = 0.9;
  double protocol_error = 0.0;
  double other_granule = 0.0;  // chance of a host granule outside legal_granules
  int ids = 4;
  int pages_per_granule = 8;
  int max_queued = 3;
  int max_outstanding = 24;
};

class TopBench;

// Options taken from the command line, the same for every bench a test builds.
struct BenchOptions {
  bool idle_close = false;  // SCHED_CTRL bit 31 set at every bring-up
};
BenchOptions& bench_options();
void parse_bench_args(int argc, char** argv);
const char* page_policy();

// Tests that live outside the bench's own test file register here, so each binary runs them next
// to its own list. builds is a mask (1 large, 2 small).
struct ExtraTest {
  const char* name;
  std::function<void(TopBench&, std::vector<std::string>& notes)> function;
  int builds;
  bool standalone;  // builds its own benches, so the runner skips the final checks
  uint64_t min_compared = 1;  // read beats to compare against the model, 0 where no read meets written data
};
std::vector<ExtraTest>& extra_tests();

struct ExtraTestRegistration {
  ExtraTestRegistration(const ExtraTest& test) { extra_tests().push_back(test); }
};

class TopBench {
 public:
  TopBench(const std::string& name, uint64_t seed);
  ~TopBench();

  // CLOCK
  void step();
  void run(uint64_t cycles);
  // Steps until the condition holds; fails the test and returns false after limit cycles.
  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  bool drain(uint64_t limit = 200000);

  // RESET AND BRING-UP
  void assert_reset();
  void release_reset();
  void power_up(const std::function<void()>& before_phy_ready = nullptr);

  // APB
  void apb_write(uint32_t addr, uint32_t data);
  void apb_read(uint32_t addr, std::function<void(uint32_t)> check = nullptr);
  uint32_t apb_read_now(uint32_t addr);
  bool apb_sync(uint64_t limit = 100000);
  void program(const Layout& layout);

  // LAYOUTS
  Layout basic_layout(bool random_tables);
  uint64_t host_addr(int port, int host_granule, uint64_t line_in_granule) const {
    return (uint64_t(host_granule) << 28) | (line_in_granule << 6);
  }

  // TRAFFIC
  void start_random_traffic(const Layout& layout, const TrafficMix& mix, int ports_mask = -1);
  void stop_traffic() { traffic_on_ = false; }
  AxiBurst random_burst(int port, bool write, const TrafficMix& mix);
  std::vector<uint64_t> pages[kNumPorts];  // 4 KB pages in use per port (host address of page)

  // CHECKS
  void fail(const std::string& text);
  bool ok() const { return failures.empty(); }
  void final_checks();
  void check_counters();

  // STATE
  std::string name;
  uint64_t seed;
  DvRandom rng;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vhbc_top> dut;
  Tlm tlm;
  std::vector<std::unique_ptr<AxiHostAgent>> hosts;
  ApbAgent apb;
  TempDriver temp[kNumStacks];
  bool phy_ready[kNumStacks] = {};
  bool rst_n = false;
  uint64_t cycle = 0;
  uint64_t watchdog_cycles = 20000;
  std::vector<std::string> failures;
  bool stalled = false;  // a watchdog or wait timed out, so the test stops stepping
  std::function<void()> on_cycle;

  HbmTiming timing;
  int trefi = 1560, hot_threshold = 192, hysteresis = 16;
  std::vector<std::unique_ptr<HbmPcModel>> pcs;
  std::vector<std::unique_ptr<HbmTickModel>> tickers;
  bool tick_now[kNumStacks] = {};

  // The PHY and DRAM are not reset with the block, so the HBM models keep their bank state and
  // command history across a reset and accept a PRE to a closed bank.
  bool keep_hbm_state = false;
  // The PHY goes on returning the data of every RD registered before a block reset at RD + RL and
  // RD + RL + 1, in reset and after it. It needs keep_hbm_state.
  bool phy_keeps_reads = false;
  uint64_t held_beats = 0;       // beats of such reads driven
  uint64_t held_beats_late = 0;  // of them, sampled after the block had left reset
  // A second tick per stack that fires at once when the period halves past its count, and the
  // postponement bound is also checked against it.
  bool check_hot_deadline = false;
  std::vector<std::unique_ptr<HbmTickModel>> deadline_tickers;
  // The DRAM's own refresh clock, one tick model per stack. It starts at the first edge at which
  // the block's tick counter counts and is never held after that, so its ticks go on through a
  // block reset and its recovery. It keeps the REF_TREFI, THERM_CTRL and REF_LIMITS values of its
  // start, and the HBM models check their DRAM owed counts against it (HbmPcModel::dram_refresh).
  bool keep_dram_refresh = false;
  bool dram_tick_now(int stack) const { return dram_now_[stack]; }
  const HbmTickModel& dram_clock(int stack) const { return *dram_tickers_[size_t(stack)]; }
  // Edge at which the tick counter of the stack left its reset recovery, -1 before.
  int64_t recovery_edge(int stack) const { return recovered_edge_[stack]; }
  // HBM model rules that the test expects to see broken. final_checks leaves them to the test.
  std::vector<std::string> expected_rules;
  // Bursts in flight across an extent or owner write that revokes them may be answered DECERR and
  // their writes may or may not land.
  bool lenient_isolation = false;
  uint64_t ticks_seen[kNumStacks] = {};

  // command record per global PC, for the directed address checks
  struct ColSeen {
    int bank, row, col;
    bool write;
  };
  // access cycles with PREADY low, in the current transfer and the most in any one
  uint64_t apb_wait_now = 0, apb_wait_max = 0;

  bool record_commands = false;
  std::vector<std::vector<ColSeen>> col_seen;
  std::vector<uint64_t> act_count, col_count;

  // A test can drive the register port itself, in reset too, and read the port's outputs as they
  // stood before the last edge.
  bool apb_manual = false;
  ApbPins apb_manual_pins;
  bool apb_seen_ready = false, apb_seen_slverr = false;
  uint32_t apb_seen_rdata = 0;

  // refresh command counts per stack, with a short history for counter reads
  uint64_t refpb_total[kNumStacks] = {}, refab_total[kNumStacks] = {};
  std::vector<uint64_t> refpb_hist[kNumStacks], refab_hist[kNumStacks];

 private:
  void drive_inputs();
  void sample_outputs();
  void apply_register_side_effects(uint32_t addr);
  void traffic_cycle();
  void dram_clock_edge();
  void load_held_beats(uint64_t edge);

  AxiDrive axi_pins_[kNumPorts];
  ApbPins apb_pins_;
  bool traffic_on_ = false;
  int reset_cycles_ = 0;
  Layout traffic_layout_;
  TrafficMix traffic_mix_;
  int traffic_ports_ = 0;
  uint32_t rdata_words_[kNumPcs][8];
  bool rdata_valid_[kNumPcs] = {};
  std::deque<HbmPcModel::ReadBeat> held_[kNumPcs];
  bool held_driven_[kNumPcs] = {};
  bool deadline_now[kNumStacks] = {};
  std::vector<std::unique_ptr<HbmTickModel>> dram_tickers_;
  bool dram_running_[kNumStacks] = {};
  bool dram_now_[kNumStacks] = {};
  int dram_trefi_ = 1560, dram_threshold_ = 192, dram_hysteresis_ = 16;
  static const int kResetSyncEdges = 2;
  int edges_out_of_reset_ = 0;
  // Edge at which each tick model left its reset recovery, -1 before, and the PCs whose recovery
  // PREA has been checked against it.
  int64_t recovered_edge_[kNumStacks] = {};
  bool recovery_checked_[kNumPcs] = {};
};

#endif
