#include <algorithm>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <tuple>
#include <vector>

#include "bench.h"
#include "dut_bits.h"

namespace {

const uint32_t kRegTiming = 0x100;
const uint32_t kRegTrefi = 0x180;
const uint32_t kRegRefLimits = 0x184;
const int kTimRfcab = 15;

// Every tick forces a REFab on every PC, because with both limits at 1 a bank owes its limit from
// the tick on and is never pulled in. tRFCab stays within REF_TREFI / 2 as Refresh requires.
const int kTrefi = 2400;
const int kRfcab = 900;
const int kFillWrites = 16;
const int kFillLines = 12;  // the last four writes go to the first four lines again
const int kBoundCycles = 8;

std::string text(uint64_t value) { return std::to_string(value); }
std::string text(int64_t value) { return std::to_string(value); }

uint32_t extent_addr(int port, int host_granule) { return 0x2000 + 0x100 * uint32_t(port) + 4 * uint32_t(host_granule); }
uint32_t owner_addr(int device_granule) { return 0x3000 + 4 * uint32_t(device_granule); }

std::vector<TlmWriteBeat> line_data(uint32_t salt) {
  std::vector<TlmWriteBeat> beats(1);
  for (int byte = 0; byte < 64; byte++) {
    uint32_t x = salt * 0x9E3779B1u ^ uint32_t(byte) * 0xC2B2AE3Du ^ 0x5bd1e995u;
    x ^= x >> 15;
    beats[0].data[byte] = uint8_t(x * 0x2C1B3C6Du >> 24);
  }
  beats[0].strb = ~uint64_t(0);
  return beats;
}

AxiBurst one_line(uint64_t addr, uint32_t id) {
  AxiBurst b;
  b.addr = addr;
  b.id = id;
  b.len = 0;
  b.size = 6;
  b.burst = AXI_INCR;
  return b;
}

// BURST TICKETS
// Every burst of the test gets an ID of its own on its port, so its response can be told apart.
struct Outcome {
  bool done = false;
  bool is_write = false;
  int port = 0;
  uint64_t addr = 0;
  int resp = -1;
  uint8_t data[64] = {};
  uint64_t handshake = 0, cycle = 0;
};

class Tickets {
 public:
  explicit Tickets(TopBench& tb) : tb_(tb) {
    for (int p = 0; p < kNumPorts; p++) {
      AxiHostAgent& host = *tb_.hosts[size_t(p)];
      host.on_write_resp = [this](const TlmBurst& burst, int resp, uint64_t cycle) {
        Outcome* o = find(burst, true);
        if (!o) return;
        o->resp = resp;
        o->handshake = burst.handshake_cycle;
        o->cycle = cycle;
        o->done = true;
      };
      host.on_read_beat = [this](const TlmBurst& burst, int, int resp, const uint8_t* data, uint64_t cycle) {
        Outcome* o = find(burst, false);
        if (!o) return;
        o->resp = resp;
        std::memcpy(o->data, data, 64);
        o->handshake = burst.handshake_cycle;
        o->cycle = cycle;
        o->done = true;
      };
    }
  }

  ~Tickets() {
    for (auto& host : tb_.hosts) {
      host->on_write_resp = nullptr;
      host->on_read_beat = nullptr;
    }
  }

  size_t read(int port, uint64_t addr) {
    const size_t t = open(port, addr, false);
    tb_.hosts[size_t(port)]->queue_read(one_line(addr, id_of(t)));
    return t;
  }

  size_t write(int port, uint64_t addr, const std::vector<TlmWriteBeat>& beats) {
    const size_t t = open(port, addr, true);
    tb_.hosts[size_t(port)]->queue_write(one_line(addr, id_of(t)), beats);
    return t;
  }

  const Outcome& operator[](size_t t) const { return outcomes_[t]; }

 private:
  size_t open(int port, uint64_t addr, bool is_write) {
    Outcome o;
    o.port = port;
    o.addr = addr;
    o.is_write = is_write;
    outcomes_.push_back(o);
    const size_t t = outcomes_.size() - 1;
    const uint32_t id = next_id_[port]++ % 256;
    ids_.push_back(id);
    open_[std::make_tuple(port, is_write, id)] = t;
    return t;
  }

  uint32_t id_of(size_t t) const { return ids_[t]; }

  Outcome* find(const TlmBurst& burst, bool is_write) {
    auto it = open_.find(std::make_tuple(burst.port, is_write, burst.ax.id));
    if (it == open_.end() || outcomes_[it->second].addr != burst.ax.addr) return nullptr;
    Outcome* o = &outcomes_[it->second];
    open_.erase(it);
    return o;
  }

  TopBench& tb_;
  std::deque<Outcome> outcomes_;
  std::vector<uint32_t> ids_;
  std::map<std::tuple<int, bool, uint32_t>, size_t> open_;
  uint32_t next_id_[kNumPorts] = {};
};

// LANE WATCH
// Commands are read from the outputs registered at the last edge. A lane is the PCs of one stack
// with the same index mod 8, which share one write pool.
struct LaneWatch {
  int stack = 0, lane = 0, busy = 0;  // busy is a global PC
  int64_t refab = -1;                 // edge of the busy PC's last REFab
  bool armed = false;
  int64_t first_wr = -1, first_data_end = -1;  // first lane WR after arming, and the edge its last beat is sampled
  int first_wr_pc = -1, beats_after = 0;
  bool fence_pending = false;
  int64_t completion = -1;
  std::function<void()> at_completion;

  bool in_lane(int global_pc) const {
    return global_pc / kPcsPerStack == stack && (global_pc % kPcsPerStack) % 8 == lane;
  }

  void arm() {
    armed = true;
    first_wr = first_data_end = -1;
    first_wr_pc = -1;
    beats_after = 0;
  }

  void cycle(TopBench& tb) {
    if (!tb.rst_n || tb.cycle == 0) return;
    const int64_t edge = int64_t(tb.cycle) - 1;
    const Vhbc_top& top = *tb.dut;
    for (int pc = lane; pc < kPcsPerStack; pc += 8) {
      const int g = stack * kPcsPerStack + pc;
      if (armed && first_wr < 0 && get_bits(top.hbm_col_valid, g, 1) && get_bits(top.hbm_col_write, g, 1)) {
        first_wr = edge;
        first_wr_pc = g;
      }
    }
    if (first_wr >= 0 && first_data_end < 0 && edge > first_wr && get_bits(top.hbm_wdata_valid, first_wr_pc, 1)) {
      if (++beats_after == 2) first_data_end = edge + 1;
    }
    if (get_bits(top.hbm_row_valid, busy, 1) && get_bits(top.hbm_row_cmd, busy * 3, 3) == HBM_ROW_REFAB) refab = edge;
    if (fence_pending && tb.apb.idle()) {
      fence_pending = false;
      completion = edge;
      if (at_completion) at_completion();
    }
  }
};

// A fenced write of one round. The write line goes through the revoked path, which the write makes
// illegal, and the after path reaches the same device line once the write has completed. The kept
// path is a granule of the old port that the write leaves legal.
struct FenceRound {
  bool owner = false;  // OWNER write, else EXTENT
  int old_port = 0, revoked_hg = 0;
  int after_port = 0, after_hg = 0;
  int kept_hg = 0;
  int fill_port = 0, fill_hg = 0;
  uint32_t reg = 0, value = 0;
};

class FencePoolTest {
 public:
  FencePoolTest(TopBench& tb, std::vector<std::string>& notes) : tb_(tb), notes_(notes), tickets_(tb) {}

  void run();

 private:
  bool round(const FenceRound& r, int index);
  bool settle(const char* when);
  uint64_t find_line(int port, int hg, const std::function<bool(const SpecLocation&)>& where);
  uint64_t device_line(int port, uint64_t addr) const { return tb_.tlm.regs.cfg.device_line(port, addr); }
  void expect(int port, uint64_t addr, const std::vector<TlmWriteBeat>& beats) { expected_[device_line(port, addr)] = beats; }
  bool reader(uint64_t device_line, int& port, uint64_t& addr) const;
  bool same_data(const Outcome& o, const std::vector<TlmWriteBeat>& beats) const {
    return std::memcmp(o.data, beats[0].data, 64) == 0;
  }
  void check_read(size_t t, const std::vector<TlmWriteBeat>* beats, const std::string& what);

  TopBench& tb_;
  std::vector<std::string>& notes_;
  Tickets tickets_;
  LaneWatch watch_;
  std::map<uint64_t, std::vector<TlmWriteBeat>> expected_;  // by device line, the last write
  uint32_t salt_ = 1;
};

uint64_t FencePoolTest::find_line(int port, int hg, const std::function<bool(const SpecLocation&)>& where) {
  const uint64_t start = tb_.rng.below(uint64_t(1) << (kGranLineW - 1));
  for (uint64_t k = 0; k < (uint64_t(1) << 16); k++) {
    const uint64_t addr = tb_.host_addr(port, hg, start + k);
    const SpecLocation loc = spec_locate(tb_.tlm.regs.cfg, device_line(port, addr));
    if (loc.valid && where(loc)) return addr;
  }
  return ~uint64_t(0);
}

void FencePoolTest::check_read(size_t t, const std::vector<TlmWriteBeat>* beats, const std::string& what) {
  const Outcome& o = tickets_[t];
  if (!o.done) {
    tb_.fail(what + ": no response");
    return;
  }
  if (!beats) {
    bool zero = true;
    for (uint8_t byte : o.data) zero = zero && byte == 0;
    if (o.resp != AXI_DECERR || !zero) {
      tb_.fail(what + ": response " + text(int64_t(o.resp)) + (zero ? "" : " with data") + ", expected DECERR with zero data");
    }
    return;
  }
  if (o.resp != AXI_OKAY) {
    tb_.fail(what + ": response " + text(int64_t(o.resp)) + ", expected OKAY");
  } else if (!same_data(o, *beats)) {
    tb_.fail(what + ": data differs from the write that must be seen\n    seen     " + tlm_hex_line(o.data) +
             "\n    expected " + tlm_hex_line(beats->at(0).data));
  }
}

// A host address that is legal for the device line under the current tables.
bool FencePoolTest::reader(uint64_t device_line, int& port, uint64_t& addr) const {
  const TlmConfig& cfg = tb_.tlm.regs.cfg;
  const int granule = int(device_line >> kGranLineW);
  for (port = 0; port < kNumPorts; port++) {
    for (int hg = 0; hg < kHostGranules; hg++) {
      const TlmExtent& e = cfg.extent[port][hg];
      if (!e.valid || e.granule != granule) continue;
      addr = tb_.host_addr(port, hg, device_line & ((uint64_t(1) << kGranLineW) - 1));
      if (cfg.legal(port, addr)) return true;
    }
  }
  return false;
}

// Reads back every line written so far. A read after a write's B is queued behind that write in its
// PC, so once every read has returned, every write has had its WR and its pool line is free.
bool FencePoolTest::settle(const char* when) {
  std::vector<std::pair<size_t, uint64_t>> reads;
  for (const auto& entry : expected_) {
    int port = 0;
    uint64_t addr = 0;
    if (!reader(entry.first, port, addr)) {
      tb_.fail(std::string(when) + ": no legal path to device line " + text(entry.first));
      return false;
    }
    reads.push_back({tickets_.read(port, addr), entry.first});
  }
  if (!tb_.drain()) return false;
  for (const auto& read : reads) {
    const Outcome& o = tickets_[read.first];
    char where[160];
    std::snprintf(where, sizeof where, "%s: read-back of device line 0x%llx through port %d addr 0x%llx", when,
                  (unsigned long long)read.second, o.port, (unsigned long long)o.addr);
    check_read(read.first, &expected_[read.second], where);
  }
  return tb_.ok();
}

bool FencePoolTest::round(const FenceRound& r, int index) {
  const std::string name = std::string("round ") + text(int64_t(index)) + (r.owner ? " (OWNER)" : " (EXTENT)");

  // LANE AND LINES
  watch_.stack = int(tb_.rng.below(kNumStacks));
  watch_.lane = int(tb_.rng.below(8));
  const int members = kPcsPerStack / 8;
  const int busy_pc = watch_.lane + 8 * int(tb_.rng.below(uint64_t(members)));
  int empty_pc = busy_pc;
  while (empty_pc == busy_pc) empty_pc = watch_.lane + 8 * int(tb_.rng.below(uint64_t(members)));
  watch_.busy = watch_.stack * kPcsPerStack + busy_pc;
  const int empty = watch_.stack * kPcsPerStack + empty_pc;
  auto on_pc = [](int g) { return [g](const SpecLocation& loc) { return loc.global_pc() == g; }; };
  auto off_lane = [this](const SpecLocation& loc) { return !watch_.in_lane(loc.global_pc()); };

  const uint64_t line = find_line(r.old_port, r.revoked_hg, on_pc(empty));
  const uint64_t other = find_line(r.old_port, r.revoked_hg, off_lane);
  const uint64_t kept = r.owner ? find_line(r.old_port, r.kept_hg, off_lane) : 0;
  const uint64_t kept_new = find_line(r.old_port, r.kept_hg, off_lane);
  std::vector<uint64_t> fill;
  std::map<uint64_t, bool> taken;
  while (fill.size() < size_t(kFillLines)) {
    const uint64_t addr = find_line(r.fill_port, r.fill_hg, on_pc(watch_.busy));
    if (addr == ~uint64_t(0)) break;
    if (!taken[addr]) fill.push_back(addr);
    taken[addr] = true;
  }
  if (line == ~uint64_t(0) || other == ~uint64_t(0) || kept == ~uint64_t(0) || kept_new == ~uint64_t(0) ||
      fill.size() < size_t(kFillLines)) {
    tb_.fail(name + ": no host lines on the chosen PCs");
    return false;
  }
  const uint64_t in_granule = (line >> 6) & ((uint64_t(1) << kGranLineW) - 1);
  const uint64_t after_line = tb_.host_addr(r.after_port, r.after_hg, in_granule);
  const uint64_t other_after = tb_.host_addr(r.after_port, r.after_hg, (other >> 6) & ((uint64_t(1) << kGranLineW) - 1));
  const uint64_t kept_line = r.owner ? kept : tb_.host_addr(r.old_port, r.kept_hg, in_granule);

  // BEFORE THE WRITE
  const std::vector<TlmWriteBeat> old_value = line_data(salt_++), other_value = line_data(salt_++);
  const std::vector<TlmWriteBeat> kept_value = line_data(salt_++);
  tickets_.write(r.old_port, line, old_value);
  tickets_.write(r.old_port, other, other_value);
  if (r.owner) tickets_.write(r.old_port, kept, kept_value);
  if (!tb_.drain()) return false;
  const size_t before = tickets_.read(r.after_port, after_line);
  if (!tb_.drain()) return false;
  check_read(before, r.owner ? nullptr : &old_value, name + ": after-path read before the write");
  expect(r.old_port, line, old_value);
  expect(r.old_port, other, other_value);
  if (r.owner) expect(r.old_port, kept, kept_value);
  if (!settle((name + ", before the fill").c_str())) return false;

  // FILL DURING A FORCED REFRESH
  const int64_t quiet_from = int64_t(tb_.cycle);
  if (!tb_.run_until([this, quiet_from] { return watch_.refab >= quiet_from; }, 3 * kTrefi, "a forced REFab of the busy PC")) {
    return false;
  }
  const int64_t refab = watch_.refab;
  watch_.arm();
  std::vector<size_t> fill_tickets;
  std::vector<std::vector<TlmWriteBeat>> fill_values;
  for (int k = 0; k < kFillWrites; k++) {
    fill_values.push_back(line_data(salt_++));
    fill_tickets.push_back(tickets_.write(r.fill_port, fill[size_t(k % kFillLines)], fill_values.back()));
  }
  if (!tb_.run_until([&] { return tickets_[fill_tickets.back()].done; }, 2000, "the B of the 16th fill write")) return false;
  for (size_t t : fill_tickets) {
    if (tickets_[t].resp != AXI_OKAY) tb_.fail(name + ": a fill write was answered " + text(int64_t(tickets_[t].resp)));
  }

  // the write line to the empty PC
  AxiHostAgent& old_host = *tb_.hosts[size_t(r.old_port)];
  const std::vector<TlmWriteBeat> line_value = line_data(salt_++);
  const uint64_t w_before = old_host.w_beats;
  const size_t in_flight = tickets_.write(r.old_port, line, line_value);
  if (!tb_.run_until([&] { return old_host.queued_writes() == 0 && old_host.w_beats > w_before; }, 500,
                     "the handshakes of the write line")) {
    return false;
  }
  tb_.run(uint64_t(tb_.rng.range(8, 48)));

  // The case needs the pool full at the setup phase and the write line as the only line in flight.
  tb_.apb_sync();
  const int64_t setup = int64_t(tb_.cycle);
  if (tickets_[in_flight].done) {
    tb_.fail(name + ": the write line was answered before the fenced write, with the pool full");
    return false;
  }
  for (int p = 0; p < kNumPorts; p++) {
    const size_t left = tb_.hosts[size_t(p)]->outstanding() + tb_.hosts[size_t(p)]->queued_reads() +
                        tb_.hosts[size_t(p)]->queued_writes();
    if (left != (p == r.old_port ? 1u : 0u)) {
      tb_.fail(name + ": port " + text(int64_t(p)) + " has other bursts open at the setup phase");
      return false;
    }
  }

  // FENCED WRITE
  size_t after_read = 0, after_write = 0, after_reread = 0;
  const std::vector<TlmWriteBeat> after_value = line_data(salt_++);
  watch_.completion = -1;
  watch_.at_completion = [&] { after_read = tickets_.read(r.after_port, after_line); };
  tb_.apb_wait_max = 0;
  tb_.apb_write(r.reg, r.value);
  watch_.fence_pending = true;
  tb_.step();
  tb_.step();

  // bursts of the old port whose handshakes fall in the access phase
  const std::vector<TlmWriteBeat> late_value = line_data(salt_++), kept_new_value = line_data(salt_++);
  const size_t late_read = tickets_.read(r.old_port, line);
  const size_t late_write = tickets_.write(r.old_port, other, late_value);
  const size_t late_kept_read = tickets_.read(r.old_port, kept_line);
  const size_t late_kept_write = tickets_.write(r.old_port, kept_new, kept_new_value);
  if (!tb_.run_until([this] { return watch_.completion >= 0; }, 5000, "the fenced write")) return false;
  const int64_t done = watch_.completion;
  const int64_t first_access = done - int64_t(tb_.apb_wait_max);
  watch_.at_completion = nullptr;
  if (!tb_.drain()) return false;

  // The new path's own write goes after its read has returned, so that the read can only show the
  // write line or an older value.
  after_write = tickets_.write(r.after_port, after_line, after_value);
  if (!tb_.drain()) return false;
  after_reread = tickets_.read(r.after_port, after_line);
  const size_t revoked_read = tickets_.read(r.old_port, line);
  if (!tb_.drain()) return false;

  // COMPLETION AGAINST THE POOL
  if (first_access != setup + 1) {
    tb_.fail(name + ": the access phase began at edge " + text(first_access) + ", expected " + text(setup + 1));
  }
  if (watch_.first_wr < 0 || watch_.first_data_end < 0) {
    tb_.fail(name + ": no WR of the lane after the fill");
    return false;
  }
  if (watch_.first_wr <= setup) {
    tb_.fail(name + ": a WR of the lane came at edge " + text(watch_.first_wr) + ", by the setup phase at " +
             text(setup) + ", so the pool was not full");
    return false;
  }
  if (done <= watch_.first_wr) {
    tb_.fail(name + ": the fenced write completed at edge " + text(done) + ", not after the lane's first WR at edge " +
             text(watch_.first_wr) + ", while its write line had no pool line");
  }
  if (done > watch_.first_data_end + kBoundCycles) {
    tb_.fail(name + ": the fenced write completed at edge " + text(done) + ", more than " + text(int64_t(kBoundCycles)) +
             " cycles after the pool line was freed at edge " + text(watch_.first_data_end));
  }
  const Outcome& line_b = tickets_[in_flight];
  if (!line_b.done || line_b.resp != AXI_OKAY) {
    tb_.fail(name + ": the write line in flight was answered " + text(int64_t(line_b.resp)) + ", expected OKAY");
  } else if (int64_t(line_b.cycle) <= watch_.first_wr) {
    tb_.fail(name + ": the B of the write line came at edge " + text(line_b.cycle) + ", before a pool line was free");
  }

  // ISOLATION AROUND THE WRITE
  const std::pair<size_t, const char*> late[4] = {{late_read, "revoked-path read"},
                                                  {late_write, "revoked-path write"},
                                                  {late_kept_read, "kept-path read"},
                                                  {late_kept_write, "kept-path write"}};
  for (const auto& burst : late) {
    const Outcome& o = tickets_[burst.first];
    if (o.done && int64_t(o.handshake) < first_access) {
      tb_.fail(name + ": the late " + burst.second + " had its handshake at edge " + text(o.handshake) +
               ", before the access phase at " + text(first_access));
    }
  }
  check_read(late_read, nullptr, name + ": revoked-path read in the access phase");
  const Outcome& late_w = tickets_[late_write];
  if (!late_w.done || late_w.resp != AXI_DECERR) {
    tb_.fail(name + ": revoked-path write in the access phase answered " + text(int64_t(late_w.resp)) + ", expected DECERR");
  }
  check_read(late_kept_read, r.owner ? &kept_value : &line_value, name + ": kept-path read in the access phase");
  const Outcome& kept_w = tickets_[late_kept_write];
  if (!kept_w.done || kept_w.resp != AXI_OKAY) {
    tb_.fail(name + ": kept-path write in the access phase answered " + text(int64_t(kept_w.resp)) + ", expected OKAY");
  }
  if (tickets_[after_read].done && int64_t(tickets_[after_read].handshake) <= done) {
    tb_.fail(name + ": the after-path read had its handshake at edge " + text(tickets_[after_read].handshake) +
             ", not after the completion at " + text(done));
  }
  check_read(after_read, &line_value, name + ": after-path read at the completion");
  const Outcome& after_w = tickets_[after_write];
  if (!after_w.done || after_w.resp != AXI_OKAY) {
    tb_.fail(name + ": after-path write answered " + text(int64_t(after_w.resp)) + ", expected OKAY");
  }
  check_read(after_reread, &after_value, name + ": after-path read of its own write");
  check_read(revoked_read, nullptr, name + ": revoked-path read after the write");

  // what stays written
  for (int k = 0; k < kFillWrites; k++) expect(r.fill_port, fill[size_t(k % kFillLines)], fill_values[size_t(k)]);
  expect(r.after_port, after_line, after_value);
  expect(r.after_port, other_after, other_value);
  expect(r.old_port, kept_new, kept_new_value);
  watch_.armed = false;

  notes_.push_back(name + " stack " + text(int64_t(watch_.stack)) + " lane " + text(int64_t(watch_.lane)) + ", fill PC " +
                   text(int64_t(watch_.busy)) + ", write line to PC " + text(int64_t(empty)) + ": made " +
                   text(int64_t(first_access - refab)) + " cycles after the REFab, waited " + text(tb_.apb_wait_max) +
                   " cycles, completed " + text(int64_t(done - watch_.first_wr)) + " after the lane's WR and " +
                   text(int64_t(done - watch_.first_data_end)) + " after its data");
  return tb_.ok();
}

void FencePoolTest::run() {
  // A lane's 16 pool lines fit in one PC queue only in the large build, and the rounds use four ports.
  if (kQueueDepth < 16 || kNumPorts < 4) {
    tb_.fail("the full-pool case needs the large build");
    return;
  }
  tb_.power_up([this] {
    tb_.tlm.regs.phy_ready_any = false;
    tb_.apb_write(kRegTrefi, uint32_t(kTrefi));
    tb_.apb_write(kRegRefLimits, 1u | (1u << 8));
    tb_.apb_write(kRegTiming + 4 * kTimRfcab, uint32_t(kRfcab));
  });

  // ports in an order of the seed, with two paths to each granule that a round revokes
  int order[4] = {0, 1, 2, 3};
  for (int p = 3; p > 0; p--) std::swap(order[p], order[tb_.rng.below(uint64_t(p + 1))]);
  const int a = order[0], b = order[1], c = order[2], d = order[3];
  Layout layout = tb_.basic_layout(false);
  layout.extents.push_back({b, 5, 2 * a, true});
  layout.extents.push_back({a, 2, 2 * a + 1, true});
  layout.extents.push_back({b, 2, 2 * b + 1, true});
  tb_.program(layout);
  tb_.apb_sync();
  tb_.lenient_isolation = true;
  tb_.on_cycle = [this] { watch_.cycle(tb_); };

  std::vector<FenceRound> rounds(4);
  rounds[0] = {true, a, 0, b, 5, 1, c, 0, owner_addr(2 * a), 0x80000000u | uint32_t(b)};
  rounds[1] = {false, a, 1, a, 2, 2, d, 0, extent_addr(a, 1), 0};
  rounds[2] = {true, b, 5, a, 0, 1, d, 1, owner_addr(2 * a), 0x80000000u | uint32_t(a)};
  rounds[3] = {false, b, 1, b, 2, 2, c, 1, extent_addr(b, 1), 0};
  for (size_t i = 0; i < rounds.size() && !tb_.stalled; i++) {
    if (!round(rounds[i], int(i) + 1)) break;
  }
  tb_.on_cycle = nullptr;
  if (tb_.ok()) settle("after the last round");
  tb_.check_counters();
}

// EXTENT AND OWNER FENCE WITH A FULL WRITE POOL
void test_fence_full_pool(TopBench& tb, std::vector<std::string>& notes) {
  FencePoolTest test(tb, notes);
  test.run();
}

const ExtraTestRegistration registrations[] = {
    ExtraTest{"fence_full_pool", test_fence_full_pool, 1, false},
};

}  // namespace
