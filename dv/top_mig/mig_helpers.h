#ifndef MIG_HELPERS_H
#define MIG_HELPERS_H

#include <cstdint>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "bench.h"

// REGISTERS
constexpr uint32_t kRegCtrl = 0x010;
constexpr uint32_t kRegTimWr = 0x130;
constexpr uint32_t kRegTrefi = 0x180;
constexpr uint32_t kRegRefLimits = 0x184;
constexpr uint32_t kRegThermCtrl = 0x200;
constexpr uint32_t kRegRebalCtrl = 0x204;
constexpr uint32_t kRegRebalInterval = 0x208;
constexpr uint32_t kRegMigRate = 0x20C;
constexpr uint32_t kRegThermStatus = 0x210;
constexpr uint32_t kRegMigCtrl = 0x300;
constexpr uint32_t kRegMigStatus = 0x304;
constexpr uint32_t kRegMigPtr = 0x308;
constexpr uint32_t kRegMigRegion = 0x30C;
constexpr uint32_t kRegIntEnable = 0x410;
constexpr uint32_t kRegIntStatus = 0x414;
constexpr uint32_t kRegMigLines = 0x538;

inline uint32_t region_cfg_addr(int region) { return 0x1004 + 0x20 * uint32_t(region); }
inline uint32_t table_addr(int region, int entry) { return 0x4000 + 0x100 * uint32_t(region) + 4 * uint32_t(entry); }
inline uint32_t staging_addr(int entry) { return 0x4800 + 4 * uint32_t(entry); }
inline uint32_t entry_word(const TlmEntry& e) { return uint32_t(e.slot) | (uint32_t(e.stack) << 8); }
inline TlmEntry entry_of_word(uint32_t word) { return {int((word >> 8) & 1), int(word & 127)}; }
inline bool same_entry(const TlmEntry& a, const TlmEntry& b) { return a.stack == b.stack && a.slot == b.slot; }

// REGION UNDER MIGRATION
// Region 0 sits at device granule 0, which port 0 reaches through host granule 0, so a region line
// L has host address L * 64. In the small build the one stack has exactly 64 slots for the 64
// entries, so no slot is ever free. Four dummy buckets that hosts never touch are pointed at the
// slots of the buckets about to move, which frees their own slots.
struct MigSetup {
  Layout layout;
  int size_log2 = 12;
  std::set<int> dummy;

  int bucket_lines() const { return 1 << (size_log2 - 6); }
  uint64_t lines() const { return uint64_t(1) << size_log2; }
};

inline uint64_t region_line(int bucket, uint64_t offset) {
  return (offset << 6) | ((uint64_t(bucket) ^ spec_fold_offset(offset)) & 63);
}
inline int bucket_of(uint64_t line) { return int((line & 63) ^ spec_fold_offset(line >> 6)); }
inline uint64_t line_addr(uint64_t line) { return line << 6; }

MigSetup mig_setup(TopBench& tb, int size_log2, bool only_region0, const std::vector<int>& budget = {});

AxiBurst line_burst(uint64_t addr, uint32_t id = 0);
std::vector<TlmWriteBeat> salted_beats(const AxiBurst& burst, uint32_t salt, uint64_t strobe_pattern);

// APB read that leaves the register model out, for values only the test can predict.
uint32_t raw_read(TopBench& tb, uint32_t addr);
// APB write that leaves the register model out. Returns PSLVERR.
bool raw_write(TopBench& tb, uint32_t addr, uint32_t data);

// HOST TRAFFIC
// Random single-line accesses from port 0 to region 0, in every burst type and size, with partial
// strobes. Lines of dummy buckets are never picked.
class RegionTraffic {
 public:
  RegionTraffic(TopBench& tb, const MigSetup& setup, uint64_t seed);
  void restrict_to(const std::vector<int>& buckets);
  void leave_out(const std::function<bool(uint64_t)>& skip);
  void cycle();
  AxiBurst random_line_burst(uint64_t line);

  bool on = false;
  double read_share = 0.5;
  int max_outstanding = 12;
  uint64_t issued = 0;

 private:
  TopBench& tb_;
  const MigSetup& setup_;
  DvRandom rng_;
  std::vector<uint64_t> lines_;
};

// Writes every line of region 0 outside the dummy buckets with full strobes.
void prefill_region(TopBench& tb, const MigSetup& setup, uint32_t salt);
// Reads every such line back. Every byte must have been checked against the model.
void read_back_region(TopBench& tb, const MigSetup& setup);
// Reads the lines of the given buckets one by one.
void read_back_buckets(TopBench& tb, const MigSetup& setup, const std::vector<int>& buckets);

// MIGRATION CONTROL
struct MigRun {
  int region = 0;
  int moving = 0;
  uint64_t start_cycle = 0;  // access phase of the MIG_CTRL write
  uint64_t done_cycle = 0;   // first MIG_STATUS read with busy clear
  uint32_t lines_before = 0;
  int result = 0;  // start check result the register model gives
  std::vector<TlmEntry> staging;
};

int moving_buckets(const TlmConfig& cfg, int region, const std::vector<TlmEntry>& staging);
// Writes MIG_REGION and the STAGING entries that differ from the register model's copy.
void load_staging(TopBench& tb, int region, const std::vector<TlmEntry>& staging, bool every_entry = false);
// Clears INT_STATUS, writes MIG_CTRL and marks the register model busy when a start is expected.
// The test's expectation must agree with the register model's start check.
void start_migration(TopBench& tb, MigRun& run, bool expect_start = true);
// Polls MIG_STATUS until busy clears, then applies the swap to the register model.
bool wait_migration(TopBench& tb, MigRun& run, uint64_t limit, uint64_t poll_gap = 16);
// Status, interrupt, line count, TABLE and STAGING after an accepted migration.
void check_migration_done(TopBench& tb, const MigRun& run, const MigSetup& setup);
// Status and interrupt after a start that the start check must refuse.
void check_start_refused(TopBench& tb, const MigRun& run, int code);

// Slots of region 0 that no current entry uses, on one stack.
std::vector<int> unused_slots(const TlmConfig& cfg, int region, int stack);
// Small build: points one dummy bucket at the slot of each moving bucket and leaves the others
// alone on a slot, so the moving buckets find free slots and the staging table keeps every slot
// distinct. The region is disabled for the table writes, so host traffic must be idle.
void make_room(TopBench& tb, MigSetup& setup, const std::vector<int>& moving);
// Staging table that moves each bucket to its target, or to the lowest free slot of the other
// stack (the same stack in the small build) where no target is given.
std::vector<TlmEntry> plan_move(TopBench& tb, MigSetup& setup, const std::vector<int>& buckets,
                                const std::vector<TlmEntry>& targets = {});

#endif
