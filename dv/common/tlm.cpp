#include "tlm.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace {

const uint64_t kNone = ~uint64_t(0);

uint64_t field(uint32_t value, int low, int width) { return (value >> low) & ((uint64_t(1) << width) - 1); }

int region_of_addr(uint32_t addr, int& index, int& stack, bool& is_stack_base) {
  // returns register slot within REGION block: 0 base, 1 cfg, 2 stack base, 3 share
  uint32_t offset = addr - 0x1000;
  index = int(offset / 0x20);
  uint32_t inner = offset % 0x20;
  stack = 0;
  is_stack_base = false;
  if (inner == 0) return 0;
  if (inner == 4) return 1;
  stack = int((inner - 8) / 8);
  is_stack_base = ((inner - 8) % 8) == 0;
  return is_stack_base ? 2 : 3;
}

}  // namespace

std::string tlm_hex_line(const uint8_t* data) {
  std::string text;
  char digits[4];
  for (int i = 63; i >= 0; i--) {
    std::snprintf(digits, sizeof digits, "%02x", data[i]);
    text += digits;
    if (i % 8 == 0 && i) text += '_';
  }
  return text;
}

// CONFIG
bool TlmConfig::legal(int port, uint64_t addr) const {
  const TlmExtent& e = extent[port][(addr >> 28) & (kHostGranules - 1)];
  if (!e.valid) return false;
  const TlmOwner& o = owner[e.granule & (kDevGranules - 1)];
  return o.valid && o.port == port;
}

uint64_t TlmConfig::device_line(int port, uint64_t addr) const {
  const TlmExtent& e = extent[port][(addr >> 28) & (kHostGranules - 1)];
  return (uint64_t(e.granule) << kGranLineW) | ((addr >> 6) & ((uint64_t(1) << kGranLineW) - 1));
}

int TlmConfig::region_of(uint64_t line) const {
  for (int r = 0; r < kNumRegions; r++) {
    const TlmRegion& reg = region[r];
    if (!reg.enable) continue;
    uint64_t mask = (uint64_t(1) << reg.size_log2) - 1;
    if ((line & ~mask) == reg.base) return r;
  }
  return -1;
}

bool TlmConfig::in_region(uint64_t line) const { return region_of(line) >= 0; }

// REGISTER MODEL
void RegModel::reset() {
  cfg = TlmConfig();
  prev_cfg = cfg;
  ctrl = 1;
  const uint32_t timing_reset[17] = {6, 6, 14, 20, 2, 3, 8, 2, 3, 2, 4, 6, 7, 3, 64, 140, 4};
  std::memcpy(timing, timing_reset, sizeof timing);
  trefi = 1560;
  ref_limits = 8 | (8 << 8);
  sched_ctrl = uint32_t(kQueueDepth / 2) | (uint32_t(kQueueDepth / 8) << 8) | (256u << 16);
  therm_ctrl = 192 | (16 << 8);
  rebal_ctrl = 4 | (16 << 8);
  rebal_interval = 4096;
  mig_rate = 25 | (4 << 16);
  int_enable = 0;
  mig_busy = 0;
  config_change_cycle = kNone;
  region_changed = false;
}

RegModel::Kind RegModel::kind(uint32_t addr) const {
  if (addr & 3) return REG_NONE;
  if (addr == 0x000 || addr == 0x004) return REG_RO;
  if (addr == 0x010) return REG_RW;
  if (addr >= 0x100 && addr <= 0x140) return REG_RW_STAR;
  if (addr >= 0x180 && addr <= 0x188) return REG_RW_STAR;
  if (addr >= 0x200 && addr <= 0x20C) return REG_RW;
  if (addr == 0x210) return REG_RO;
  if (addr == 0x300) return REG_WO;
  if (addr == 0x304 || addr == 0x308) return REG_RO;
  if (addr == 0x30C) return REG_RW;
  if (addr == 0x400 || addr == 0x414) return REG_W1C;
  if (addr >= 0x404 && addr <= 0x40C) return REG_RO;
  if (addr == 0x410) return REG_RW;
  if (addr >= 0x500 && addr < 0x520) return int((addr - 0x500) / 8) < kNumPorts ? REG_RO : REG_NONE;
  if (addr == 0x520 || addr == 0x524 || addr == 0x538) return REG_RO;
  if (addr >= 0x528 && addr < 0x538) return int((addr - 0x528) / 8) < kNumStacks ? REG_RO : REG_NONE;
  if (addr >= 0x1000 && addr < 0x1000 + 0x20 * kNumRegions) {
    int index, stack;
    bool is_base;
    int slot = region_of_addr(addr, index, stack, is_base);
    if (slot >= 2 && stack >= kNumStacks) return REG_NONE;
    return REG_RW;
  }
  if (addr >= 0x2000 && addr < 0x2000 + 0x100u * kNumPorts) return REG_RW;
  if (addr >= 0x3000 && addr < 0x3000 + 4u * kDevGranules) return REG_RW;
  if (addr >= 0x4000 && addr < 0x4000 + 0x100u * kNumRegions) return REG_RW;
  if (addr >= 0x4800 && addr < 0x4800 + 4u * kTableEntries) return REG_RW;
  return REG_NONE;
}

bool RegModel::mapped(uint32_t addr) const { return kind(addr) != REG_NONE; }

bool RegModel::write(uint32_t addr, uint32_t data, bool& known, uint64_t cycle) {
  known = true;
  Kind k = kind(addr);
  if (k == REG_NONE || k == REG_RO) return true;
  if (addr >= 0x1000) {
    prev_cfg = cfg;
    config_change_cycle = cycle;
  }
  if (k == REG_RW_STAR && phy_ready_any) return true;

  if (addr == 0x010) {
    ctrl = data & 3;
  } else if (addr >= 0x100 && addr <= 0x140) {
    int index = int((addr - 0x100) / 4);
    timing[index] = data & ((index == 14 || index == 15) ? 0x3FF : 0xFF);
  } else if (addr == 0x180) {
    trefi = data & 0xFFFF;
  } else if (addr == 0x184) {
    ref_limits = data & 0xF0F;
  } else if (addr == 0x188) {
    sched_ctrl = data & (0x03FF1F1Fu | (kIdleClose ? 0x80000000u : 0u));
  } else if (addr == 0x200) {
    therm_ctrl = data & 0xFFFF;
  } else if (addr == 0x204) {
    rebal_ctrl = data & 0x7F7F;
  } else if (addr == 0x208) {
    rebal_interval = data & 0xFFFFFF;
  } else if (addr == 0x20C) {
    mig_rate = data & 0xF03FF;
  } else if (addr == 0x300) {
    if (data & 1) {
      if (auto_mode()) return true;
      if (mig_busy == 2) known = false;
      if (mig_busy == 1) return true;
    }
  } else if (addr == 0x30C) {
    if (auto_mode()) return true;
    if (mig_busy == 2) known = false;
    if (mig_busy == 1) return true;
    cfg.mig_region = int(data & 7);
  } else if (addr == 0x410) {
    int_enable = data & 0xF;
  } else if (k == REG_W1C) {
    // status clears are applied by the tests, which know what they cleared
  } else if (addr >= 0x1000 && addr < 0x1100) {
    int index, stack;
    bool is_base;
    int slot = region_of_addr(addr, index, stack, is_base);
    TlmRegion& reg = cfg.region[index];
    if (slot == 1) {
      bool enable = data & 1;
      int size = int(field(data, 8, 5));
      if (index == cfg.mig_region && mig_busy != 0) {
        if (mig_busy == 1) return true;
        known = false;
      }
      // Disabling keeps the size, whatever the write's size field holds.
      if (reg.enable) {
        if (enable) return true;
        size = reg.size_log2;
      } else if (enable) {
        if (size < kRegionMinLog2 || size > kDevLineW) return true;
        if (reg.base & ((uint64_t(1) << size) - 1)) return true;
      }
      if (reg.enable != enable) region_changed = true;
      reg.enable = enable;
      reg.size_log2 = size;
    } else {
      if (reg.enable) return true;
      if (slot == 0) {
        reg.base = data & ((uint64_t(1) << kDevLineW) - 1);
      } else if (slot == 2) {
        cfg.region_stack[index][stack].base = data & ((uint64_t(1) << kStackLineW) - 1);
      } else {
        cfg.region_stack[index][stack].budget = int(field(data, 0, 8));
        cfg.region_stack[index][stack].home = int(field(data, 8, 7));
      }
    }
  } else if (addr >= 0x2000 && addr < 0x3000) {
    int port = int((addr - 0x2000) / 0x100);
    int granule = int(((addr - 0x2000) % 0x100) / 4);
    cfg.extent[port][granule].valid = (data >> 31) & 1;
    cfg.extent[port][granule].granule = int(field(data, 0, kDevGranW));
  } else if (addr >= 0x3000 && addr < 0x4000) {
    int granule = int((addr - 0x3000) / 4);
    if (int(field(data, 0, 2)) >= kNumPorts) return true;
    cfg.owner[granule].valid = (data >> 31) & 1;
    cfg.owner[granule].port = int(field(data, 0, kPortW));
  } else if (addr >= 0x4000 && addr < 0x4800) {
    int region = int((addr - 0x4000) / 0x100);
    int index = int(((addr - 0x4000) % 0x100) / 4);
    int stack = int(field(data, 8, 1));
    int slot = int(field(data, 0, 7));
    if (cfg.region[region].enable) return true;
    if (stack >= kNumStacks) return true;
    if (slot >= cfg.region_stack[region][stack].budget) return true;
    cfg.table[region][index].stack = stack;
    cfg.table[region][index].slot = slot;
  } else if (addr >= 0x4800 && addr < 0x4900) {
    int index = int((addr - 0x4800) / 4);
    int stack = int(field(data, 8, 1));
    int slot = int(field(data, 0, 7));
    if (auto_mode()) return true;
    if (stack >= kNumStacks) return true;
    if (slot >= cfg.region_stack[cfg.mig_region][stack].budget) return true;
    if (mig_busy == 1) return true;
    if (mig_busy == 2) known = false;
    cfg.staging[index].stack = stack;
    cfg.staging[index].slot = slot;
  }
  return false;
}

int RegModel::start_result() const {
  const TlmEntry* current = cfg.table[cfg.mig_region];
  bool shared = false, in_use = false, past = false;
  for (int i = 0; i < kTableEntries; i++) {
    const TlmEntry& e = cfg.staging[i];
    for (int j = 0; j < i; j++) shared |= e.stack == cfg.staging[j].stack && e.slot == cfg.staging[j].slot;
    if (e.stack == current[i].stack && e.slot == current[i].slot) continue;
    for (int j = 0; j < kTableEntries; j++) in_use |= e.stack == current[j].stack && e.slot == current[j].slot;
    past |= e.slot >= cfg.region_stack[cfg.mig_region][e.stack].budget;
  }
  return shared ? 1 : in_use ? 2 : past ? 3 : 0;
}

bool RegModel::read(uint32_t addr, uint32_t& value, uint32_t& mask) const {
  value = 0;
  mask = 0xFFFFFFFF;
  Kind k = kind(addr);
  if (k == REG_NONE) return true;
  if (addr == 0x000) {
    value = 0x48424331;
  } else if (addr == 0x004) {
    value = uint32_t(kNumPorts) | (uint32_t(kNumStacks) << 4) | (uint32_t(kPcsPerStack) << 8) |
            (uint32_t(kQueueDepth) << 16);
  } else if (addr == 0x010) {
    value = ctrl;
  } else if (addr >= 0x100 && addr <= 0x140) {
    value = timing[(addr - 0x100) / 4];
  } else if (addr == 0x180) {
    value = trefi;
  } else if (addr == 0x184) {
    value = ref_limits;
  } else if (addr == 0x188) {
    value = sched_ctrl;
  } else if (addr == 0x200) {
    value = therm_ctrl;
  } else if (addr == 0x204) {
    value = rebal_ctrl;
  } else if (addr == 0x208) {
    value = rebal_interval;
  } else if (addr == 0x20C) {
    value = mig_rate;
  } else if (addr == 0x300) {
    value = 0;
  } else if (addr == 0x30C) {
    value = uint32_t(cfg.mig_region);
  } else if (addr == 0x410) {
    value = int_enable;
  } else if (addr >= 0x1000 && addr < 0x1100) {
    int index, stack;
    bool is_base;
    int slot = region_of_addr(addr, index, stack, is_base);
    const TlmRegion& reg = cfg.region[index];
    if (slot == 0) value = uint32_t(reg.base);
    if (slot == 1) value = uint32_t(reg.enable) | (uint32_t(reg.size_log2) << 8);
    if (slot == 2) value = uint32_t(cfg.region_stack[index][stack].base);
    if (slot == 3) {
      value = uint32_t(cfg.region_stack[index][stack].budget) | (uint32_t(cfg.region_stack[index][stack].home) << 8);
    }
  } else if (addr >= 0x2000 && addr < 0x3000) {
    const TlmExtent& e = cfg.extent[(addr - 0x2000) / 0x100][((addr - 0x2000) % 0x100) / 4];
    value = (uint32_t(e.valid) << 31) | uint32_t(e.granule);
  } else if (addr >= 0x3000 && addr < 0x4000) {
    const TlmOwner& o = cfg.owner[(addr - 0x3000) / 4];
    value = (uint32_t(o.valid) << 31) | uint32_t(o.port);
  } else if (addr >= 0x4000 && addr < 0x4800) {
    const TlmEntry& e = cfg.table[(addr - 0x4000) / 0x100][((addr - 0x4000) % 0x100) / 4];
    value = uint32_t(e.slot) | (uint32_t(e.stack) << 8);
  } else if (addr >= 0x4800 && addr < 0x4900) {
    const TlmEntry& e = cfg.staging[(addr - 0x4800) / 4];
    value = uint32_t(e.slot) | (uint32_t(e.stack) << 8);
  } else {
    mask = 0;  // status and counters
  }
  return false;
}

// LINE IMAGES
void TlmLineImage::apply(const TlmRecord& record) {
  for (int i = 0; i < 64; i++) {
    if (!((record.mask >> i) & 1)) continue;
    const uint8_t data = record.data[i];
    if (!record.uncertain) {
      value[0][i] = data;
      count[i] = 1;
    } else if (count[i] && !holds(i, data)) {
      // A byte that runs out of room is opened rather than checked against too few values.
      if (count[i] == kCandidates) {
        count[i] = 0;
      } else {
        value[count[i]++][i] = data;
      }
    }
  }
  written |= record.mask;
}

bool TlmLineImage::holds(int byte, uint8_t data) const {
  for (int k = 0; k < count[byte]; k++) {
    if (value[k][byte] == data) return true;
  }
  return false;
}

uint64_t TlmLineImage::compared() const {
  uint64_t mask = 0;
  for (int i = 0; i < 64; i++) {
    if (count[i]) mask |= uint64_t(1) << i;
  }
  return mask;
}

void TlmBeatCounts::add(TlmBeatKind kind) {
  if (kind == BEAT_COMPARED) compared++;
  if (kind == BEAT_NEVER_WRITTEN) never_written++;
  if (kind == BEAT_UNCHECKED) unchecked++;
  if (kind == BEAT_ERROR) error++;
}

TlmBeatCounts TlmBeatCounts::since(const TlmBeatCounts& earlier) const {
  TlmBeatCounts delta;
  delta.compared = compared - earlier.compared;
  delta.never_written = never_written - earlier.never_written;
  delta.unchecked = unchecked - earlier.unchecked;
  delta.error = error - earlier.error;
  return delta;
}

std::string TlmBeatCounts::text() const {
  return "read beats " + std::to_string(compared) + " compared, " + std::to_string(never_written) +
         " never written, " + std::to_string(unchecked) + " unchecked, " + std::to_string(error) + " with an error";
}

TlmBeatCounts& tlm_process_beats() {
  static TlmBeatCounts counts;
  return counts;
}

void Tlm::count_beat(TlmBeatKind kind) {
  beats.add(kind);
  tlm_process_beats().add(kind);
}

// MEMORY
void Tlm::reset() {
  lines_.clear();
  outstanding_.clear();
  read_ar_cycles_.clear();
  clear_counters();
  clear_errors();
  error_log.reset();
}

void Tlm::clear_counters() {
  for (auto& c : rd_lines) c = TlmCount();
  for (auto& c : wr_lines) c = TlmCount();
  iso_err = TlmCount();
  region_err = TlmCount();
}

void Tlm::fold(LineState& state, uint64_t now) {
  uint64_t oldest_read = read_ar_cycles_.empty() ? kNone : *read_ar_cycles_.begin();
  while (!state.pending.empty()) {
    TlmRecord& rec = *state.pending.front();
    if (rec.b_cycle == kNone || rec.b_cycle >= now || rec.b_cycle >= oldest_read) break;
    state.image.apply(rec);
    state.pending.pop_front();
  }
}

// Records stay in AW order, so one made for a burst after its handshake goes ahead of the records
// of later bursts.
TlmRecord* Tlm::add_record(uint64_t line, const TlmBurst& burst, const TlmWriteBeat& beat, bool uncertain) {
  LineState& state = lines_[line];
  fold(state, now_);
  std::unique_ptr<TlmRecord> rec(new TlmRecord());
  rec->aw_cycle = burst.handshake_cycle;
  std::memcpy(rec->data, beat.data, 64);
  rec->mask = beat.strb;
  rec->uncertain = uncertain;
  TlmRecord* placed = rec.get();
  auto later = std::find_if(state.pending.begin(), state.pending.end(),
                            [&burst](const std::unique_ptr<TlmRecord>& other) {
                              return other->aw_cycle > burst.handshake_cycle;
                            });
  state.pending.insert(later, std::move(rec));
  return placed;
}

// The outcome set and per-beat lines of one config.
void Tlm::predict(TlmBurst& burst, const TlmConfig& cfg, bool first) {
  const int beats = burst.ax.beats();
  const bool protocol = axi_protocol_error(burst.ax);
  const bool legal = cfg.legal(burst.port, burst.ax.addr);
  int outcomes = 0;
  if (protocol) outcomes |= OUT_SLVERR;
  if (!legal) outcomes |= OUT_DECERR;
  if (!protocol && legal) outcomes |= OUT_NORMAL;
  burst.outcomes |= outcomes;
  if (!(outcomes & OUT_NORMAL)) return;

  std::vector<uint64_t> lines(static_cast<size_t>(beats), 0);
  for (int i = 0; i < beats; i++) lines[size_t(i)] = cfg.device_line(burst.port, axi_beat_addr(burst.ax, i));
  if (burst.line.empty()) {
    burst.line = lines;
    burst.region.assign(size_t(beats), 0);
  } else if (burst.line != lines) {
    burst.lines_ambiguous = true;
    burst.alt_line = lines;
  }
  for (int i = 0; i < beats; i++) {
    burst.region[size_t(i)] |= cfg.in_region(lines[size_t(i)]) ? 1 : 2;
  }
  (void)first;
}

void Tlm::on_address(TlmBurst& burst, uint64_t cycle) {
  now_ = cycle;
  burst.handshake_cycle = cycle;
  burst.outcomes = 0;
  burst.lines_ambiguous = false;
  burst.line.clear();
  burst.region.clear();
  burst.alt_line.clear();
  burst.records.assign(size_t(burst.ax.beats()), nullptr);
  burst.alt_records.clear();
  burst.revoke_cycle = kNone;
  burst.beats_seen = 0;
  burst.done = false;

  predict(burst, regs.cfg, true);
  if (regs.config_change_cycle == cycle) predict(burst, regs.prev_cfg, false);
  outstanding_.insert(&burst);

  // COUNTERS AND ERROR EVENTS
  int unique_lines = 0, runs = 0;
  axi_line_counts(burst.ax, unique_lines, runs);
  const bool normal_only = burst.outcomes == OUT_NORMAL;
  const bool normal_maybe = burst.outcomes & OUT_NORMAL;
  TlmCount& lines = burst.is_write ? wr_lines[burst.port] : rd_lines[burst.port];
  lines.add(normal_only ? uint64_t(unique_lines) : 0, normal_maybe ? uint64_t(runs) : 0);
  const bool iso_only = burst.outcomes == OUT_DECERR;
  const bool iso_maybe = burst.outcomes & OUT_DECERR;
  iso_err.add(iso_only ? 1 : 0, iso_maybe ? 1 : 0);
  err_events[1].add(iso_only ? 1 : 0, iso_maybe ? 1 : 0);
  const bool proto_only = burst.outcomes == OUT_SLVERR;
  const bool proto_maybe = burst.outcomes & OUT_SLVERR;
  err_events[3].add(proto_only ? 1 : 0, proto_maybe ? 1 : 0);
  if (normal_maybe) {
    std::set<uint64_t> out_surely, out_maybe;
    int runs_out_max = 0;
    for (int i = 0; i < burst.ax.beats(); i++) {
      uint8_t r = burst.region[size_t(i)];
      if (r & 2) {
        out_maybe.insert(burst.line[size_t(i)]);
        if (i == 0 || burst.line[size_t(i)] != burst.line[size_t(i - 1)]) runs_out_max++;
      }
      if (r == 2 && normal_only) out_surely.insert(burst.line[size_t(i)]);
    }
    region_err.add(out_surely.size(), uint64_t(runs_out_max));
    err_events[2].add(out_surely.size(), uint64_t(runs_out_max));
  }

  if (!burst.is_write) {
    read_ar_cycles_.insert(cycle);
    return;
  }

  // WRITE RECORDS
  // A write that may or may not land adds its bytes as candidates beside the values they held.
  const bool uncertain = burst.outcomes != OUT_NORMAL || burst.lines_ambiguous;
  if (!normal_maybe) return;
  for (int i = 0; i < burst.ax.beats(); i++) {
    const TlmWriteBeat& beat = burst.wbeats[size_t(i)];
    if (!beat.strb) continue;
    const uint8_t region = burst.region[size_t(i)];
    if (burst.lines_ambiguous) burst.alt_records.push_back(add_record(burst.alt_line[size_t(i)], burst, beat, true));
    if (region == 2) continue;
    burst.records[size_t(i)] = add_record(burst.line[size_t(i)], burst, beat, uncertain || region != 1);
  }
}

void Tlm::on_region_change(const TlmConfig& before, uint64_t cycle) {
  now_ = cycle;
  for (TlmBurst* burst : outstanding_) {
    if (!(burst->outcomes & OUT_NORMAL)) continue;
    for (int i = burst->is_write ? 0 : burst->beats_seen; i < burst->ax.beats(); i++) {
      uint64_t line = burst->line[size_t(i)];
      uint8_t old_state = before.in_region(line) ? 1 : 2;
      uint8_t new_state = regs.cfg.in_region(line) ? 1 : 2;
      uint8_t& state = burst->region[size_t(i)];
      uint8_t grown = uint8_t((state | old_state | new_state) & ~state);
      state |= old_state | new_state;
      if (!grown) continue;
      if (grown & 2) {
        region_err.max += 1;
        err_events[2].max += 1;
      }
      if ((grown & 1) && state == 3) {
        // a line counted as surely outside may now be matched after the enable
        if (region_err.min) region_err.min--;
        if (err_events[2].min) err_events[2].min--;
      }
      if (!burst->is_write) continue;
      const TlmWriteBeat& beat = burst->wbeats[size_t(i)];
      TlmRecord*& rec = burst->records[size_t(i)];
      if (rec) {
        rec->uncertain = true;
      } else if (beat.strb) {
        rec = add_record(line, *burst, beat, true);
      }
    }
  }
}

void Tlm::on_isolation_change(const TlmConfig& before, uint64_t cycle) {
  now_ = cycle;
  for (TlmBurst* burst : outstanding_) {
    if (!(burst->outcomes & OUT_NORMAL)) continue;
    const bool was_legal = before.legal(burst->port, burst->ax.addr);
    const bool is_legal = regs.cfg.legal(burst->port, burst->ax.addr);

    // Lines that wait through a grant leave the ingress after it and may see any later write.
    if (!was_legal && is_legal) burst->revoke_cycle = kNone;
    if (!was_legal || is_legal || (burst->outcomes & OUT_DECERR)) continue;
    burst->outcomes |= OUT_DECERR;
    iso_err.max += 1;
    err_events[1].max += 1;
    TlmCount& lines = burst->is_write ? wr_lines[burst->port] : rd_lines[burst->port];
    lines.min = lines.min > uint64_t(burst->ax.beats()) ? lines.min - uint64_t(burst->ax.beats()) : 0;

    // A read line answered OKAY left the ingress before the write, so it sees no later write.
    if (!burst->is_write) {
      burst->revoke_cycle = cycle;
      continue;
    }
    for (TlmRecord* rec : burst->records) {
      if (rec) rec->uncertain = true;
    }
  }
}

bool Tlm::revoke_waiting(int port, bool is_write, uint64_t addr, bool decode_open, uint64_t cycle) {
  now_ = cycle;
  TlmBurst* found = nullptr;
  for (TlmBurst* burst : outstanding_) {
    if (burst->port != port || burst->is_write != is_write || burst->ax.addr != addr) continue;
    if (found) return false;
    found = burst;
  }
  if (!found || found->outcomes != OUT_NORMAL || found->beats_seen != 0) return false;
  for (uint8_t r : found->region) {
    if (r != 1) return false;
  }

  // none of its lines reaches the address map, and each one is an isolation error
  found->outcomes = OUT_DECERR;
  int unique_lines = 0, runs = 0;
  axi_line_counts(found->ax, unique_lines, runs);
  TlmCount& lines = is_write ? wr_lines[port] : rd_lines[port];
  lines.min -= uint64_t(unique_lines);
  lines.max -= uint64_t(runs);
  const uint64_t least = decode_open ? 1 : uint64_t(unique_lines);
  iso_err.add(least, uint64_t(runs));
  err_events[1].add(least, uint64_t(runs));

  // its write records stay in line order but write nothing
  for (TlmRecord* rec : found->records) {
    if (rec) rec->mask = 0;
  }
  return true;
}

void Tlm::drop(TlmBurst& burst) {
  outstanding_.erase(&burst);
  if (!burst.is_write && !burst.done) {
    auto it = read_ar_cycles_.find(burst.handshake_cycle);
    if (it != read_ar_cycles_.end()) read_ar_cycles_.erase(it);
  }
}

// Tries every state the read may see, oldest first. With narrow set, a byte that no write in
// flight can reach keeps only the value read, because the writes behind its candidates have all
// been admitted or rejected by the time of their B.
bool Tlm::match_line(uint64_t line, const TlmBurst& burst, int beat, const uint8_t* data, uint64_t cycle,
                     bool narrow, TlmLineImage& seen, std::string& error) {
  auto it = lines_.find(line);
  if (it == lines_.end()) {
    seen = TlmLineImage();
    return true;
  }
  LineState& state = it->second;
  fold(state, cycle);

  // WINDOW
  const uint64_t ar = burst.handshake_cycle;
  size_t low = 0, high = 0;
  for (size_t k = 0; k < state.pending.size(); k++) {
    const TlmRecord& rec = *state.pending[k];
    if (rec.b_cycle != kNone && rec.b_cycle < ar) low = k + 1;
    if (rec.aw_cycle <= cycle && rec.aw_cycle < burst.revoke_cycle) high = k + 1;
  }
  high = std::max(high, low);

  // STATES
  TlmLineImage image = state.image;
  for (size_t k = 0; k < low; k++) image.apply(*state.pending[k]);
  uint64_t mismatch_first = 0;
  for (size_t k = low; k <= high; k++) {
    if (k > low) image.apply(*state.pending[k - 1]);
    uint64_t mismatch = 0;
    for (int i = 0; i < 64; i++) {
      if (image.count[i] && !image.holds(i, data[i])) mismatch |= uint64_t(1) << i;
    }
    if (k == low) mismatch_first = mismatch;
    if (mismatch) continue;
    if (k != high) window_reads++;
    seen = image;

    // NARROWING
    if (narrow) {
      uint64_t reached = 0;
      for (size_t j = 0; j < high; j++) reached |= state.pending[j]->mask;
      for (int i = 0; i < 64; i++) {
        if (((reached >> i) & 1) || state.image.count[i] < 2) continue;
        state.image.value[0][i] = data[i];
        state.image.count[i] = 1;
      }
    }
    return true;
  }

  // report against the oldest allowed state
  image = state.image;
  for (size_t k = 0; k < low; k++) image.apply(*state.pending[k]);
  uint8_t expected[64];
  uint64_t several = 0;
  for (int i = 0; i < 64; i++) {
    expected[i] = image.count[i] ? image.value[0][i] : 0;
    if (image.count[i] > 1) several |= uint64_t(1) << i;
  }
  char head[320];
  std::snprintf(head, sizeof head,
                "port %d read id %u addr 0x%llx beat %d device line 0x%llx: data matches none of the %zu allowed "
                "states (AR cycle %llu, beat cycle %llu, %zu writes pending), byte mask of mismatch %016llx, of bytes "
                "with several candidates %016llx, of open bytes %016llx",
                burst.port, burst.ax.id, (unsigned long long)burst.ax.addr, beat, (unsigned long long)line,
                high - low + 1, (unsigned long long)ar, (unsigned long long)cycle, state.pending.size(),
                (unsigned long long)mismatch_first, (unsigned long long)several, (unsigned long long)~image.compared());
  error = std::string(head) + "\n    seen     " + tlm_hex_line(data) + "\n    expected " + tlm_hex_line(expected);
  return false;
}

// A burst decoded with two extent values reads one of two lines. Its reads narrow neither.
bool Tlm::check_data(const TlmBurst& burst, int beat, const uint8_t* data, uint64_t cycle, std::string& error) {
  TlmLineImage seen;
  const bool ambiguous = burst.lines_ambiguous;
  bool found = match_line(burst.line[size_t(beat)], burst, beat, data, cycle, !ambiguous, seen, error);
  if (!found && ambiguous) {
    std::string other;
    found = match_line(burst.alt_line[size_t(beat)], burst, beat, data, cycle, false, seen, other);
  }
  if (!found) {
    count_beat(BEAT_COMPARED);
    return false;
  }
  const uint64_t compared = seen.compared();
  checked_bytes += uint64_t(__builtin_popcountll(compared));
  if (compared) {
    count_beat(BEAT_COMPARED);
  } else if (!seen.written) {
    count_beat(BEAT_NEVER_WRITTEN);
  } else {
    count_beat(BEAT_UNCHECKED);
  }
  return true;
}

bool Tlm::on_read_beat(TlmBurst& burst, int resp, const uint8_t* data, uint64_t cycle, std::string& error) {
  now_ = cycle;
  const int beat = burst.beats_seen;
  if (beat == 0) burst.first_beat_cycle = cycle;
  bool ok = check_beat(burst, beat, resp, data, cycle, error);

  // the burst leaves the outstanding set only after its last beat was checked, so the fold
  // above still honours its AR cycle
  burst.beats_seen++;
  if (burst.beats_seen == burst.ax.beats()) {
    drop(burst);
    burst.done = true;
    burst.done_cycle = cycle;
  }
  return ok;
}

bool Tlm::check_beat(TlmBurst& burst, int beat, int resp, const uint8_t* data, uint64_t cycle, std::string& error) {
  char head[200];
  std::snprintf(head, sizeof head, "port %d read id %u addr 0x%llx len %d size %d burst %d beat %d: ", burst.port,
                burst.ax.id, (unsigned long long)burst.ax.addr, burst.ax.len, burst.ax.size, burst.ax.burst, beat);
  const bool normal = burst.outcomes & OUT_NORMAL;
  const uint8_t region = normal ? burst.region[size_t(beat)] : 0;
  const bool may_decerr = (burst.outcomes & OUT_DECERR) || (region & 2);
  const bool may_okay = region & 1;
  bool ok = false;
  if (resp == AXI_SLVERR) ok = burst.outcomes & OUT_SLVERR;
  if (resp == AXI_DECERR) ok = may_decerr;
  if (resp == AXI_OKAY) ok = may_okay;
  if (resp != AXI_OKAY) count_beat(BEAT_ERROR);
  if (!ok) {
    if (resp == AXI_OKAY) count_beat(BEAT_COMPARED);
    char text[120];
    std::snprintf(text, sizeof text, "RRESP %d not allowed (outcomes %d, region state %d)", resp, burst.outcomes,
                  region);
    error = head + std::string(text);
    return false;
  }
  if (resp != AXI_OKAY) {
    for (int i = 0; i < 64; i++) {
      if (data[i]) {
        error = head + std::string("error beat carries nonzero data ") + tlm_hex_line(data);
        return false;
      }
    }
    return true;
  }
  return check_data(burst, beat, data, cycle, error);
}

bool Tlm::on_write_resp(TlmBurst& burst, int resp, uint64_t cycle, std::string& error) {
  now_ = cycle;
  burst.done = true;
  burst.done_cycle = cycle;
  outstanding_.erase(&burst);
  for (TlmRecord* rec : burst.records) {
    if (rec) rec->b_cycle = cycle;
  }
  for (TlmRecord* rec : burst.alt_records) rec->b_cycle = cycle;
  bool any_out = false, all_in = true;
  if (burst.outcomes & OUT_NORMAL) {
    for (uint8_t r : burst.region) {
      if (r & 2) any_out = true;
      if (!(r & 1)) all_in = false;
    }
  }
  bool ok = false;
  if (resp == AXI_SLVERR) ok = burst.outcomes & OUT_SLVERR;
  if (resp == AXI_DECERR) ok = (burst.outcomes & OUT_DECERR) || ((burst.outcomes & OUT_NORMAL) && any_out);
  if (resp == AXI_OKAY) ok = (burst.outcomes & OUT_NORMAL) && all_in;
  if (!ok) {
    char text[200];
    std::snprintf(text, sizeof text, "port %d write id %u addr 0x%llx len %d: BRESP %d not allowed (outcomes %d)",
                  burst.port, burst.ax.id, (unsigned long long)burst.ax.addr, burst.ax.len, resp, burst.outcomes);
    error = text;
    return false;
  }
  return true;
}

// ERROR LOG
// The turn starts at the read channel's burst errors after reset.
void TlmErrorLog::reset() {
  for (auto& port : queue_) {
    for (auto& source : port) source.clear();
  }
  for (int& t : turn_) t = ERR_READ_BURST;
  next_edge_ = 0;
  status_ = 0;
  held_ = false;
  first_ = TlmErrorEvent();
  logged.clear();
}

void TlmErrorLog::post(const TlmErrorEvent& event) { queue_[event.port][event.source].push_back(event); }

bool TlmErrorLog::pending() const {
  for (const auto& port : queue_) {
    for (const auto& source : port) {
      if (!source.empty()) return true;
    }
  }
  return false;
}

void TlmErrorLog::run_to(uint64_t edge) {
  while (true) {
    // next edge with an error that has arrived
    uint64_t at = ~uint64_t(0);
    for (const auto& port : queue_) {
      for (const auto& source : port) {
        if (!source.empty()) at = std::min(at, source.front().edge);
      }
    }
    if (at == ~uint64_t(0)) break;
    at = std::max(at, next_edge_);
    if (at > edge) break;

    for (int p = 0; p < kNumPorts; p++) {
      for (int k = 0; k < kErrorSources; k++) {
        const int s = (turn_[p] + k) % kErrorSources;
        auto& source = queue_[p][s];
        if (source.empty() || source.front().edge > at) continue;
        TlmErrorEvent event = source.front();
        source.pop_front();
        event.edge = at;
        turn_[p] = (s + 1) % kErrorSources;
        if (held_) {
          status_ |= 0x100;
        } else {
          held_ = true;
          first_ = event;
        }
        status_ |= 1u << (event.kind - 1);
        logged.push_back(event);
        break;
      }
    }
    next_edge_ = at + 1;
  }
  next_edge_ = std::max(next_edge_, edge + 1);
}

void TlmErrorLog::clear(uint32_t mask) {
  status_ &= ~(mask & 0x107u);
  if (status_ == 0) held_ = false;
}

uint32_t TlmErrorLog::info() const {
  return uint32_t(first_.port) | (first_.write() ? 1u << 4 : 0u) | (uint32_t(first_.kind) << 8);
}
