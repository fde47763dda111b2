#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vhbc_router_tb.h"
#include "dv_rand.h"
#include "verilated.h"

#ifndef BUILD_NAME
#define BUILD_NAME "large"
#endif

namespace {

// BUILD CONSTANTS
// These follow the build rules of the interface specification. The bench reads the port and PC
// counts from the wrapper and derives the rest.
const int kLanes = 8;
const int kPoolDepth = 16;
const int kTagW = 7;
const int kUrgentMisses = 32;  // credits of its PC a write head lets go before it is urgent

template <typename T>
uint64_t get_bits(const T& value, int lsb, int width) {
  return (uint64_t(value) >> lsb) & ((width >= 64) ? ~0ull : ((1ull << width) - 1));
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& value, int lsb, int width) {
  uint64_t result = 0;
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    if ((value[size_t(bit / 32)] >> (bit % 32)) & 1u) result |= 1ull << i;
  }
  return result;
}

template <typename T>
void set_bits(T& value, int lsb, int width, uint64_t field) {
  const uint64_t mask = ((width >= 64) ? ~0ull : ((1ull << width) - 1)) << lsb;
  value = T((uint64_t(value) & ~mask) | ((field << lsb) & mask));
}

template <std::size_t N>
void set_bits(VlWide<N>& value, int lsb, int width, uint64_t field) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    const uint32_t one = 1u << (bit % 32);
    if ((field >> i) & 1) {
      value[size_t(bit / 32)] |= one;
    } else {
      value[size_t(bit / 32)] &= ~one;
    }
  }
}

int log2_ceil(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

struct Request {
  int pc = 0;
  int tag = 0;
  int64_t offered = -1;
  int64_t accepted = -1;
  int64_t head_from = -1;  // first cycle as the oldest entry of its channel in the router
  int credit_cycles = 0;   // cycles as the oldest entry with a credit at its PC
  int64_t admitted = -1;
};

struct QueueEntry {
  bool is_write = false;
  int pool_idx = 0;
};

class Bench {
 public:
  std::string name;
  DvRandom rng;
  int ports = 0, channels = 0, writers = 0, pcs = 0, queue_depth = 0, pc_w = 0, dest_w = 0;
  int64_t cycle = 0;
  std::vector<std::string> failures;
  std::vector<std::string> notes;

  // ENVIRONMENT
  // A PC returns a credit in each cycle in which drain() says so and its queue holds an entry.
  // A write keeps its pool entry until release_delay cycles after its dequeue.
  std::function<bool(int pc)> drain;
  int release_delay = 2;
  std::vector<std::deque<Request>> source;  // per channel, not yet accepted
  std::vector<std::deque<Request>> window;  // per channel, accepted and not yet admitted
  std::vector<int> next_tag;
  std::vector<std::deque<QueueEntry>> queue;
  std::vector<int> credit_mirror;
  std::vector<bool> offer_valid;
  std::vector<int> offer_idx;
  std::vector<std::vector<int>> pool_free;
  std::vector<std::pair<int64_t, std::pair<int, int>>> releases;  // cycle, lane, index

  // MEASURED
  std::vector<int64_t> admitted_count;
  std::vector<int> zero_run;
  std::vector<int> empty_run;
  int credit_gap = 0;   // longest run of cycles with a PC credit counter at zero
  int pool_gap = 0;     // longest run of cycles with no pool offer on a lane
  int64_t write_wait_max = 0;
  int write_wait_channel = -1;
  int64_t urgent_writes = 0;  // write heads that let kUrgentMisses credits go
  std::function<void(int channel, const Request& request, bool was_head)> on_admit;
  bool trace = std::getenv("ROUTER_TRACE") != nullptr;

  Bench(const std::string& test_name, uint64_t seed) : name(test_name), rng(dv_seed(test_name, seed)) {
    context_.reset(new VerilatedContext);
    context_->randReset(2);
    context_->randSeed(int(dv_seed(test_name, seed) & 0x7FFFFFFF));
    context_->fatalOnError(false);
    dut_.reset(new Vhbc_router_tb(context_.get(), "top"));
    dut_->clk = 0;
    dut_->rst_n = 1;
    dut_->eval();
    ports = int(dut_->build_num_ports);
    pcs = int(dut_->build_pcs_per_stack);
    channels = 2 * ports + 2;
    writers = channels / 2;
    queue_depth = int(dut_->build_queue_depth);
    pc_w = log2_ceil(pcs);
    dest_w = log2_ceil(ports + 1);
    drain = [](int) { return true; };
    reset();
  }

  ~Bench() { dut_->final(); }

  void fail(const std::string& text) {
    if (failures.size() < 20) failures.push_back(text);
  }
  bool ok() const { return failures.empty() && context_->errorCount() == 0 && !context_->gotFinish(); }

  int lane_of(int pc) const { return pc % kLanes; }

  // The wait bound of a write head in the Stack router section of the architecture, for the
  // measured credit and pool gaps.
  int64_t write_bound(int credit, int pool) const {
    return int64_t(kUrgentMisses) * (credit + 1) +
           int64_t(2 * writers - 1) * (pool + int64_t(channels / 2 + 1) * (credit + 1));
  }

  void reset() {
    source.assign(size_t(channels), {});
    window.assign(size_t(channels), {});
    next_tag.assign(size_t(channels), 0);
    queue.assign(size_t(pcs), {});
    credit_mirror.assign(size_t(pcs), queue_depth);
    offer_valid.assign(kLanes, false);
    offer_idx.assign(kLanes, 0);
    pool_free.assign(kLanes, {});
    for (auto& lane : pool_free) {
      for (int i = 0; i < kPoolDepth; i++) lane.push_back(i);
    }
    releases.clear();
    admitted_count.assign(size_t(channels), 0);
    zero_run.assign(size_t(pcs), 0);
    empty_run.assign(kLanes, 0);
    credit_gap = pool_gap = 0;
    write_wait_max = 0;
    write_wait_channel = -1;
    urgent_writes = 0;
    on_admit = nullptr;
    dut_->rst_n = 0;
    dut_->in_valid = 0;
    dut_->pc_credit = 0;
    dut_->pool_free_valid = 0;
    // The wrapper's synchronizer keeps the router in reset for two edges after rst_n rises, so rst_n
    // is low for two edges only. The router then leaves reset on the same cycle as the tests'
    // drain phases were written for.
    for (int i = 0; i < 2; i++) tick();
    dut_->rst_n = 1;
    for (int i = 0; i < 3; i++) tick();
  }

  // A head can be passed more than 128 times, so a tag that is still outstanding is skipped.
  void push(int channel, int pc) {
    Request r;
    r.pc = pc;
    auto held = [this, channel](int tag) {
      for (const auto* list : {&source[size_t(channel)], &window[size_t(channel)]}) {
        for (const Request& e : *list) {
          if (e.tag == tag) return true;
        }
      }
      return false;
    };
    while (held(next_tag[size_t(channel)])) next_tag[size_t(channel)] = (next_tag[size_t(channel)] + 1) % (1 << kTagW);
    r.tag = next_tag[size_t(channel)];
    next_tag[size_t(channel)] = (r.tag + 1) % (1 << kTagW);
    r.offered = cycle;
    source[size_t(channel)].push_back(r);
  }

  size_t outstanding() const {
    size_t count = 0;
    for (int c = 0; c < channels; c++) count += source[size_t(c)].size() + window[size_t(c)].size();
    for (const auto& q : queue) count += q.size();
    return count;
  }

  void run(int64_t cycles) {
    for (int64_t i = 0; i < cycles; i++) step();
  }

  bool run_until(const std::function<bool()>& done, int64_t limit) {
    for (int64_t i = 0; i < limit; i++) {
      if (done()) return true;
      step();
    }
    return done();
  }

  void step() {
    for (int c = 0; c < channels; c++) {
      auto& w = window[size_t(c)];
      if (!w.empty() && w.front().head_from <= cycle && credit_mirror[size_t(w.front().pc)] > 0) {
        w.front().credit_cycles++;
      }
    }

    // INPUTS
    dut_->in_valid = 0;
    for (int c = 0; c < channels; c++) {
      if (source[size_t(c)].empty()) continue;
      const Request& r = source[size_t(c)].front();
      set_bits(dut_->in_valid, c, 1, 1);
      set_bits(dut_->in_pc, c * pc_w, pc_w, uint64_t(r.pc));
      set_bits(dut_->in_tag, c * kTagW, kTagW, uint64_t(r.tag));
    }
    std::vector<bool> dequeue(size_t(pcs), false);
    dut_->pc_credit = 0;
    for (int p = 0; p < pcs; p++) {
      dequeue[size_t(p)] = !queue[size_t(p)].empty() && drain(p);
      if (dequeue[size_t(p)]) set_bits(dut_->pc_credit, p, 1, 1);
    }
    dut_->pool_free_valid = 0;
    for (int l = 0; l < kLanes; l++) {
      if (offer_valid[size_t(l)]) set_bits(dut_->pool_free_valid, l, 1, 1);
      set_bits(dut_->pool_free_idx, l * 4, 4, uint64_t(offer_idx[size_t(l)]));
    }
    dut_->clk = 0;
    dut_->eval();

    // HANDSHAKES AND ALLOCATIONS
    for (int c = 0; c < channels; c++) {
      if (source[size_t(c)].empty() || !get_bits(dut_->in_ready, c, 1)) continue;
      Request r = source[size_t(c)].front();
      source[size_t(c)].pop_front();
      r.accepted = cycle;
      if (window[size_t(c)].empty()) r.head_from = cycle + 1;
      window[size_t(c)].push_back(r);
    }
    std::vector<bool> taken(kLanes, false);
    for (int l = 0; l < kLanes; l++) {
      if (!get_bits(dut_->pool_alloc, l, 1)) continue;
      if (!offer_valid[size_t(l)]) fail("pool allocation on lane " + std::to_string(l) + " without an offer");
      taken[size_t(l)] = true;
    }
    tick_high();

    // ADMISSIONS
    for (int c = 0; c < channels; c++) {
      if (!get_bits(dut_->adm_valid, c, 1)) continue;
      const int tag = int(get_bits(dut_->adm_tag, c * kTagW, kTagW));
      auto& w = window[size_t(c)];
      auto it = std::find_if(w.begin(), w.end(), [tag](const Request& r) { return r.tag == tag; });
      if (it == w.end()) {
        fail("channel " + std::to_string(c) + " admitted tag " + std::to_string(tag) + ", which it does not hold");
        continue;
      }
      for (auto older = w.begin(); older != it; ++older) {
        if (older->pc == it->pc) fail("channel " + std::to_string(c) + " passed an older request to its PC");
      }
      const bool was_head = it == w.begin();
      if (was_head && (c % 2 == 1)) {
        const int64_t waited = cycle - 1 - it->head_from;
        if (it->credit_cycles > kUrgentMisses) urgent_writes++;
        if (waited > write_wait_max) {
          write_wait_max = waited;
          write_wait_channel = c;
        }
      }
      it->admitted = cycle - 1;
      if (on_admit) on_admit(c, *it, was_head);
      w.erase(it);
      if (was_head && !w.empty()) w.front().head_from = cycle;
      admitted_count[size_t(c)]++;
    }

    if (trace) {
      std::string line = "cycle " + std::to_string(cycle - 1) + " credits";
      for (int p = 0; p < pcs; p += kLanes) line += " " + std::to_string(p) + ":" + std::to_string(credit_mirror[size_t(p)]);
      line += " admitted";
      for (int c = 0; c < channels; c++) {
        if (get_bits(dut_->adm_valid, c, 1)) line += " ch" + std::to_string(c);
      }
      std::printf("%s\n", line.c_str());
    }

    // PC QUEUES
    for (int p = 0; p < pcs; p++) {
      auto& q = queue[size_t(p)];
      const bool enq = get_bits(dut_->pc_enq_valid, p, 1);
      if (dequeue[size_t(p)]) {
        const QueueEntry e = q.front();
        q.pop_front();
        if (e.is_write) releases.push_back({cycle + release_delay, {lane_of(p), e.pool_idx}});
      }
      if (enq) {
        QueueEntry e;
        e.is_write = get_bits(dut_->pc_enq_write, p, 1);
        e.pool_idx = int(get_bits(dut_->pc_enq_tag, p * (dest_w + kTagW), 4));
        q.push_back(e);
        if (int(q.size()) > queue_depth) fail("PC " + std::to_string(p) + " queue overflow");
      }
      credit_mirror[size_t(p)] += (dequeue[size_t(p)] ? 1 : 0) - (enq ? 1 : 0);
    }

    // POOLS
    // The offer register reloads when it is taken or empty, as the data lane's free list does.
    for (int l = 0; l < kLanes; l++) {
      auto& free = pool_free[size_t(l)];
      if (taken[size_t(l)] || !offer_valid[size_t(l)]) {
        offer_valid[size_t(l)] = !free.empty();
        if (!free.empty()) {
          auto low = std::min_element(free.begin(), free.end());
          offer_idx[size_t(l)] = *low;
          free.erase(low);
        }
      }
    }
    for (auto it = releases.begin(); it != releases.end();) {
      if (it->first <= cycle) {
        pool_free[size_t(it->second.first)].push_back(it->second.second);
        it = releases.erase(it);
      } else {
        ++it;
      }
    }

    // GAPS
    for (int p = 0; p < pcs; p++) {
      zero_run[size_t(p)] = credit_mirror[size_t(p)] == 0 ? zero_run[size_t(p)] + 1 : 0;
      credit_gap = std::max(credit_gap, zero_run[size_t(p)]);
    }
    for (int l = 0; l < kLanes; l++) {
      empty_run[size_t(l)] = offer_valid[size_t(l)] ? 0 : empty_run[size_t(l)] + 1;
      pool_gap = std::max(pool_gap, empty_run[size_t(l)]);
    }
  }

  // Every request leaves the router once the sources stop and the queues drain.
  void drain_all(int64_t limit) {
    drain = [](int) { return true; };
    if (!run_until([this] { return outstanding() == 0; }, limit)) {
      fail(std::to_string(outstanding()) + " requests still outstanding " + std::to_string(limit) +
           " cycles after the sources stopped");
    }
  }

 private:
  void tick_high() {
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    cycle++;
  }
  void tick() {
    dut_->clk = 0;
    dut_->eval();
    tick_high();
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vhbc_router_tb> dut_;
};

// ONE WRITE AGAINST TWO LANE STREAMS
// Port 0's write channel holds one write to PC 0, whose queue a read stream keeps full. Every
// other write channel streams writes to the other PC of lane 0, which drains one entry every 4
// cycles, while PC 0 drains one every 4 * (writers - 1) cycles. For some phases of the two drains,
// PC 0 has its credit only in cycles in which the lane arbiter prefers another writer. Each phase
// is run, and the write must be admitted within the bound for the measured gaps.
void test_write_starve(Bench& tb) {
  const int hot = 0, other = kLanes;
  const int fast = 4, slow = fast * (tb.writers - 1);
  int worst_phase = -1;
  int64_t worst_wait = -1;
  for (int phase = 0; phase < slow && tb.ok(); phase++) {
    tb.reset();
    tb.drain = [&tb, phase, fast, slow, hot](int pc) {
      return pc == hot ? (tb.cycle % slow) == phase : (tb.cycle % fast) == 0;
    };
    auto refill = [&tb, hot, other] {
      while (tb.source[0].size() < 4) tb.push(0, hot);
      for (int c = 3; c < tb.channels; c += 2) {
        while (tb.source[size_t(c)].size() < 4) tb.push(c, other);
      }
    };
    for (int i = 0; i < 400; i++) {
      refill();
      tb.step();
    }
    const int64_t start = tb.cycle;
    std::vector<int64_t> before = tb.admitted_count;
    tb.push(1, hot);
    const int64_t limit = tb.write_bound(slow, 0) + 200;
    bool done = tb.run_until(
        [&] {
          refill();
          return tb.admitted_count[1] == 1;
        },
        limit);
    const int64_t waited = tb.cycle - start;
    int64_t others = 0;
    for (int c = 0; c < tb.channels; c++) {
      if (c != 1) others += tb.admitted_count[size_t(c)] - before[size_t(c)];
    }
    if (!done) {
      tb.fail("phase " + std::to_string(phase) + ": the write to PC 0 was not admitted in " + std::to_string(waited) +
              " cycles while the other channels were admitted " + std::to_string(others) + " times");
      break;
    }
    const int64_t bound = tb.write_bound(tb.credit_gap, tb.pool_gap);
    if (tb.write_wait_max > bound) {
      tb.fail("phase " + std::to_string(phase) + ": a write head waited " + std::to_string(tb.write_wait_max) +
              " cycles, over the bound of " + std::to_string(bound) + " for credit gap " +
              std::to_string(tb.credit_gap) + " and pool gap " + std::to_string(tb.pool_gap));
    }
    if (waited > worst_wait) {
      worst_wait = waited;
      worst_phase = phase;
    }
    tb.source.assign(size_t(tb.channels), {});
    tb.drain_all(4000);
  }
  tb.notes.push_back(std::to_string(slow) + " phases, longest wait " + std::to_string(worst_wait) +
                     " cycles at phase " + std::to_string(worst_phase));
}

// RANDOM DRAINS
// Every channel offers requests at random, most of them to a few hot PCs, and each PC drains at
// random with gaps of up to 30 cycles. A PHY stall of 600 cycles in the middle breaks the premise
// of the bound for a while.
void test_random_drain(Bench& tb) {
  std::vector<int> hot_pcs;
  for (int i = 0; i < 3; i++) hot_pcs.push_back(int(tb.rng.below(uint64_t(tb.pcs))));
  std::vector<int> gap(size_t(tb.pcs));
  std::vector<int64_t> next(size_t(tb.pcs), 0);
  for (int p = 0; p < tb.pcs; p++) gap[size_t(p)] = int(tb.rng.range(1, 30));
  int64_t stall_from = 8000, stall_to = 8600;
  tb.drain = [&](int pc) {
    if (tb.cycle >= stall_from && tb.cycle < stall_to) return false;
    if (tb.cycle < next[size_t(pc)]) return false;
    next[size_t(pc)] = tb.cycle + tb.rng.range(1, gap[size_t(pc)]);
    return true;
  };
  tb.release_delay = 4;
  const int64_t cycles = 20000;
  int64_t offered = 0;
  for (int64_t i = 0; i < cycles; i++) {
    for (int c = 0; c < tb.channels; c++) {
      if (tb.source[size_t(c)].size() >= 2 || !tb.rng.chance(0.3)) continue;
      const int pc = tb.rng.chance(0.6) ? hot_pcs[tb.rng.below(hot_pcs.size())] : int(tb.rng.below(uint64_t(tb.pcs)));
      tb.push(c, pc);
      offered++;
    }
    tb.step();
  }
  const int credit_gap = tb.credit_gap, pool_gap = tb.pool_gap;
  tb.source.assign(size_t(tb.channels), {});
  tb.drain_all(20000);
  int64_t admitted = 0;
  for (int64_t n : tb.admitted_count) admitted += n;
  if (admitted < offered / 2) tb.fail("only " + std::to_string(admitted) + " of " + std::to_string(offered) + " requests admitted");
  tb.notes.push_back(std::to_string(admitted) + " admitted, longest write head wait " + std::to_string(tb.write_wait_max) +
                     " cycles, longest credit gap " + std::to_string(credit_gap) + " with the stall, pool gap " +
                     std::to_string(pool_gap));
}

// RANDOM TRAFFIC AROUND THE STARVED WRITE
// The traffic of write_starve with noise. Most reads of channel 0 and half the writes of channel 1
// go to PC 0, most other writes go to the other PCs of lane 0, and the rest go anywhere. The PCs
// of lane 0 drain at the periods of write_starve from a random phase and slip by a cycle now and
// then, and the other PCs drain at random. Some write heads become urgent, and the measured bound
// applies to every write head.
void test_random_bound(Bench& tb) {
  const int fast = 4, slow = fast * (tb.writers - 1);
  const int64_t phase = int64_t(tb.rng.below(uint64_t(slow)));
  std::vector<int64_t> next(size_t(tb.pcs), 0);
  next[0] = phase;
  tb.drain = [&](int pc) {
    if (tb.cycle < next[size_t(pc)]) return false;
    const int slip = tb.rng.chance(0.002) ? 1 : 0;
    if (pc == 0) {
      next[0] = tb.cycle + slow + slip;
    } else if (tb.lane_of(pc) == 0) {
      next[size_t(pc)] = tb.cycle + fast + slip;
    } else {
      next[size_t(pc)] = tb.cycle + tb.rng.range(1, 8);
    }
    return true;
  };
  auto lane_pc = [&tb] { return kLanes * int(tb.rng.range(1, tb.pcs / kLanes - 1)); };
  auto any_pc = [&tb] { return int(tb.rng.below(uint64_t(tb.pcs))); };
  for (int64_t i = 0; i < 40000; i++) {
    for (int c = 0; c < tb.channels; c++) {
      if (tb.source[size_t(c)].size() >= 2) continue;
      if (c == 0) {
        tb.push(c, tb.rng.chance(0.9) ? 0 : any_pc());
      } else if (c == 1) {
        if (tb.rng.chance(0.05)) tb.push(c, tb.rng.chance(0.5) ? 0 : any_pc());
      } else if (c % 2 == 1) {
        tb.push(c, tb.rng.chance(0.8) ? lane_pc() : any_pc());
      } else if (tb.rng.chance(0.2)) {
        tb.push(c, any_pc());
      }
    }
    tb.step();
  }
  if (tb.urgent_writes == 0) tb.fail("no write head became urgent");
  const int64_t bound = tb.write_bound(tb.credit_gap, tb.pool_gap);
  if (tb.write_wait_max > bound) {
    tb.fail("write head on channel " + std::to_string(tb.write_wait_channel) + " waited " +
            std::to_string(tb.write_wait_max) + " cycles, over the bound of " + std::to_string(bound));
  }
  tb.notes.push_back(std::to_string(tb.urgent_writes) + " write heads urgent, longest wait " +
                     std::to_string(tb.write_wait_max) + " cycles against " + std::to_string(bound) +
                     ", credit gap " + std::to_string(tb.credit_gap) + ", pool gap " + std::to_string(tb.pool_gap));
  tb.source.assign(size_t(tb.channels), {});
  tb.drain_all(20000);
}

// LANE GAPS
// The longest runs since start() of a PC of one lane at a zero credit count and of the lane's pool
// offer down, the gaps of the write wait bound for the heads of that lane.
struct LaneGaps {
  int lane = 0;
  std::vector<int> zero_run;
  int down_run = 0;
  int credit_gap = 0;
  int pool_gap = 0;

  void start(const Bench& tb, int watched) {
    lane = watched;
    zero_run.assign(size_t(tb.pcs / kLanes), 0);
    down_run = credit_gap = pool_gap = 0;
  }

  void update(const Bench& tb) {
    for (int k = 0; k < tb.pcs / kLanes; k++) {
      int& run = zero_run[size_t(k)];
      run = tb.credit_mirror[size_t(k * kLanes + lane)] == 0 ? run + 1 : 0;
      credit_gap = std::max(credit_gap, run);
    }
    down_run = tb.offer_valid[size_t(lane)] ? 0 : down_run + 1;
    pool_gap = std::max(pool_gap, down_run);
  }
};

// URGENT HEAD WITH ITS LANE'S POOL FULL
// A lane of the large build has four PCs of 16 entries and 16 pool lines. While no PC drains, port
// 1 takes lane 0's pool with 8 writes each to PCs 8 and 24, port 0's write to PC 0 counts the
// credits of PC 0 until it is urgent, and port 0's reads then fill PC 0 while a migration write to
// PC 1 must pass on lane 1. When the PCs drain again, port 1 writes to the empty PC 16, ports 2 and
// 3 write to PCs 8 and 24, and PC 0 frees its first entry 12 cycles later in one run and 300 in the
// other. In the first run no other head can count to urgent before PC 0 frees an entry. In the
// second every one of them does, and each may take the lane from the holder once. Port 1 took the
// last pool line, so it ranks last in the lane's round robin and ports 2 and 3 may rank above the
// holder, but no check depends on that order.
void test_urgent_full_pool(Bench& tb) {
  const int own = 0, fill_a = kLanes, empty = 2 * kLanes, fill_b = 3 * kLanes, lane_one_pc = 1;
  const int reader = 0, holder = 1, filler = 3, empty_writer = 3, lane_one_writer = tb.channels - 1;
  const std::vector<std::pair<int, int>> late_writes = {{empty_writer, empty}, {5, fill_a}, {7, fill_b}};
  const int late_count = 4;
  const int read_channels = 1;  // read channels with requests to PC 0
  const int64_t bracket_factor = 2 * tb.writers - 1;

  // The bench counts credit cycles on its own credit mirror, which can differ from the router's
  // count by a cycle or two, so a head counts as urgent or not only this far from the limit.
  const int margin = 4;
  const int sure_urgent = kUrgentMisses + margin, sure_plain = kUrgentMisses - margin;

  struct Admission {
    int channel;
    Request request;
    bool was_head;
  };

  for (const int first_free : {12, 300}) {
    const std::string run = "PC 0 free at +" + std::to_string(first_free) + ": ";
    tb.reset();

    bool stalled = true;
    bool reading = false;
    int64_t back = -1;
    int own_frees = 0;
    tb.drain = [&](int pc) {
      if (stalled) return false;
      const int64_t since = tb.cycle - back;
      bool go = true;
      if (pc == own) {
        go = since >= first_free && (since - first_free) % 4 == 0;
        if (go) own_frees++;
      } else if (pc == fill_a) {
        go = since % 4 == 0;
      } else if (pc == fill_b) {
        go = since % 4 == 2;
      } else if (pc == empty) {
        go = since % 4 == 1;
      }
      return go;
    };

    std::vector<Admission> admissions;
    tb.on_admit = [&admissions](int channel, const Request& request, bool was_head) {
      admissions.push_back({channel, request, was_head});
    };

    LaneGaps lane_zero, lane_one;
    lane_zero.start(tb, 0);
    lane_one.start(tb, 1);
    int64_t holder_admitted = -1, empty_admitted = -1, lane_one_admitted = -1;
    int takes_after_free = 0;
    int empty_ready_cycles = 0;
    bool late_holder_reported = false;
    std::vector<int> taken(size_t(tb.channels), 0), ahead(size_t(tb.channels), 0);
    std::string takers;

    // Every admission is judged after the gaps of its cycle are counted.
    auto judge = [&](const Admission& a) {
      const Request& r = a.request;
      if (a.channel == lane_one_writer && r.pc == lane_one_pc) {
        lane_one_admitted = r.admitted;
        const int64_t bound = tb.write_bound(lane_one.credit_gap, lane_one.pool_gap);
        if (r.admitted - r.head_from > bound) {
          tb.fail(run + "the write to PC 1 waited " + std::to_string(r.admitted - r.head_from) +
                  " cycles while lane 0 had an urgent head, over the bound of " + std::to_string(bound) + " for lane 1");
        }
        return;
      }
      if (back < 0 || a.channel % 2 == 0 || tb.lane_of(r.pc) != 0) return;

      if (a.channel == holder) {
        holder_admitted = r.admitted;
        const int64_t bracket = lane_zero.pool_gap + int64_t(tb.channels / 2 + 1) * (lane_zero.credit_gap + 1);
        if (r.admitted - back > bracket_factor * bracket) {
          tb.fail(run + "the urgent write to PC 0 was admitted " + std::to_string(r.admitted - back) +
                  " cycles after the return, over the bound of " + std::to_string(bracket_factor * bracket) +
                  " for lane 0's credit gap " + std::to_string(lane_zero.credit_gap) + " and pool gap " +
                  std::to_string(lane_zero.pool_gap));
        }
        return;
      }

      if (a.was_head && r.head_from >= back) {
        const int64_t bound = tb.write_bound(lane_zero.credit_gap, lane_zero.pool_gap);
        if (r.admitted - r.head_from > bound) {
          tb.fail(run + "channel " + std::to_string(a.channel) + "'s write to PC " + std::to_string(r.pc) + " waited " +
                  std::to_string(r.admitted - r.head_from) + " cycles, over the bound of " + std::to_string(bound));
        }
      }

      if (holder_admitted < 0) {
        const int count = ++taken[size_t(a.channel)];
        takers += (takers.empty() ? "" : ",") + std::to_string(a.channel);
        if (own_frees > 0) takes_after_free++;
        if (r.credit_cycles <= sure_plain) {
          tb.fail(run + "channel " + std::to_string(a.channel) + "'s write to PC " + std::to_string(r.pc) +
                  " was admitted after " + std::to_string(r.credit_cycles) +
                  " credit cycles, not urgent, while the urgent write to PC 0 waited");
        }
        if (count == 2) {
          tb.fail(run + "channel " + std::to_string(a.channel) + " took lane 0 from the urgent write to PC 0 twice");
        }
      } else if (empty_admitted < 0 && a.channel != empty_writer) {
        if (++ahead[size_t(a.channel)] == 2) {
          tb.fail(run + "channel " + std::to_string(a.channel) +
                  " was admitted twice on lane 0 ahead of the write to PC 16 after the urgent write");
        }
      }
      if (a.channel == empty_writer && empty_admitted < 0) empty_admitted = r.admitted;
    };

    auto advance = [&] {
      if (reading) {
        while (tb.source[size_t(reader)].size() < 2) tb.push(reader, own);
      }
      const auto& empty_window = tb.window[size_t(empty_writer)];
      if (back >= 0 && empty_admitted < 0 && !empty_window.empty() && empty_window.front().head_from <= tb.cycle &&
          tb.offer_valid[0] && tb.credit_mirror[size_t(empty)] > 0) {
        empty_ready_cycles++;
      }
      admissions.clear();
      tb.step();
      lane_one.update(tb);
      if (back >= 0) lane_zero.update(tb);
      for (const Admission& a : admissions) judge(a);
      if (back >= 0 && holder_admitted < 0 && own_frees > read_channels + 1 + takes_after_free &&
          !late_holder_reported) {
        late_holder_reported = true;
        tb.fail(run + "the urgent write to PC 0 was not admitted by PC 0's free entry " + std::to_string(own_frees) +
                " after the return, with " + std::to_string(read_channels) + " read channel at PC 0");
      }
    };

    auto finish = [&] {
      tb.on_admit = nullptr;
      tb.drain = [](int) { return true; };
    };

    // STALL, POOL TAKEN
    for (int i = 0; i < kPoolDepth / 2; i++) {
      tb.push(filler, fill_a);
      tb.push(filler, fill_b);
    }
    for (int i = 0; i < 200 && tb.admitted_count[size_t(filler)] < kPoolDepth; i++) advance();
    for (int i = 0; i < 4; i++) advance();
    if (tb.admitted_count[size_t(filler)] != kPoolDepth || tb.offer_valid[0]) {
      tb.fail(run + "lane 0's 16 pool lines were not all taken by the writes to PCs 8 and 24 (" +
              std::to_string(tb.admitted_count[size_t(filler)]) + " admitted)");
      finish();
      break;
    }

    // URGENT COUNT
    tb.push(holder, own);
    for (int i = 0; i < 2 * kUrgentMisses; i++) advance();
    const auto& holder_window = tb.window[size_t(holder)];
    if (holder_window.empty() || holder_window.front().credit_cycles < sure_urgent) {
      tb.fail(run + "the write to PC 0 did not stay in its window for " + std::to_string(sure_urgent) +
              " credit cycles of PC 0 while lane 0 had no pool line");
      finish();
      break;
    }

    // READS FILL PC 0, LANE 1 UNTOUCHED
    lane_one.start(tb, 1);
    tb.push(lane_one_writer, lane_one_pc);
    reading = true;
    for (int i = 0; i < 400 && (tb.credit_mirror[size_t(own)] > 0 || lane_one_admitted < 0); i++) advance();
    if (tb.credit_mirror[size_t(own)] > 0) {
      tb.fail(run + "the reads did not fill PC 0 while its urgent write had no pool line (" +
              std::to_string(tb.credit_mirror[size_t(own)]) + " credits left)");
      finish();
      break;
    }
    if (lane_one_admitted < 0) {
      tb.fail(run + "the write to PC 1 was not admitted while lane 0 had an urgent head");
      finish();
      break;
    }
    for (int i = 0; i < 40; i++) advance();

    // PHY BACK
    stalled = false;
    back = tb.cycle;
    lane_zero.start(tb, 0);
    std::vector<int64_t> target(size_t(tb.channels));
    for (const auto& [channel, pc] : late_writes) {
      for (int k = 0; k < late_count; k++) tb.push(channel, pc);
      target[size_t(channel)] = tb.admitted_count[size_t(channel)] + late_count;
    }
    auto late_done = [&] {
      for (const auto& write : late_writes) {
        if (tb.admitted_count[size_t(write.first)] < target[size_t(write.first)]) return false;
      }
      return holder_admitted >= 0;
    };
    const int64_t limit = first_free + 4000;
    for (int64_t i = 0; i < limit && !late_done(); i++) advance();
    if (!late_done()) {
      tb.fail(run + (holder_admitted < 0 ? "the urgent write to PC 0 was" : "the writes after the return were") +
              " not admitted within " + std::to_string(limit) + " cycles of the return");
      finish();
      break;
    }

    tb.notes.push_back(run + "urgent write admitted at +" + std::to_string(holder_admitted - back) +
                       ", write to PC 16 at +" + std::to_string(empty_admitted - back) + " after " +
                       std::to_string(empty_ready_cycles) + " cycles with a pool line and a credit, lane taken by " +
                       (takers.empty() ? std::string("none") : "channels " + takers));

    reading = false;
    tb.source.assign(size_t(tb.channels), {});
    tb.drain_all(4000);
    finish();
  }
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string only;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "--seed=", 7) == 0) seed = std::strtoull(argv[i] + 7, nullptr, 0);
    if (std::strncmp(argv[i], "--test=", 7) == 0) only = argv[i] + 7;
  }

  // A case runs only in a build with at least lane_pcs PCs per lane.
  struct Case {
    const char* name;
    void (*fn)(Bench&);
    int lane_pcs;
  } cases[] = {
      {"write_starve", test_write_starve, 1},
      {"random_drain", test_random_drain, 1},
      {"random_bound", test_random_bound, 1},
      {"urgent_full_pool", test_urgent_full_pool, 4},
  };

  int passed = 0;
  int failed = 0;
  for (const Case& c : cases) {
    if (!only.empty() && only != c.name) continue;
    Bench tb(c.name, seed);
    if (tb.pcs / kLanes < c.lane_pcs) continue;
    c.fn(tb);
    const bool ok = tb.ok();
    std::string notes;
    for (const std::string& n : tb.notes) notes += (notes.empty() ? "" : "; ") + n;
    std::printf("%s router_%s_%s (seed %llu, %lld cycles%s%s)\n", ok ? "PASS" : "FAIL", BUILD_NAME, c.name,
                (unsigned long long)seed, (long long)tb.cycle, notes.empty() ? "" : ", ", notes.c_str());
    for (const std::string& f : tb.failures) std::printf("    %s\n", f.c_str());
    std::fflush(stdout);
    if (ok) {
      passed++;
    } else {
      failed++;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
