#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vhbc_pc_sched_tb.h"
#include "hbm_model.h"
#include "verilated.h"

namespace {

const int kPoolDepth = 16;
const int kPoolNearFull = 12;
const int kReadIndexes = 128;
const int kWatchdog = 3000;
const int kRecoveryPreaSlack = 64;  // ready cycles after the recovery time by which the PREA must show
// The specification gives no delay from an enqueue to the first command that can take it into
// account. The selection has two stages and the command is registered, so we allow twice that.
const int kDecisionLag = 6;

uint64_t name_hash(const std::string& text) {
  uint64_t h = 1469598103934665603ull;
  for (char c : text) {
    h ^= uint8_t(c);
    h *= 1099511628211ull;
  }
  return h;
}

struct Request {
  uint64_t seq;
  bool write;
  int bank, row, col;
  int tag;
  uint64_t enq_cycle;
  std::array<uint8_t, 64> data;    // write data, or the expected read data
  uint64_t mask;
  bool open_at_enqueue;  // its bank was open at its row when it was queued, and has had no row command since
};

struct SchedConfig {
  int write_high, write_low, age_cap;
  bool ref_enable;
  int postpone_limit, pullin_limit;
  bool idle_close = false;  // SCHED_CTRL bit 31
};

// Pairs of a row command and a queued request that the order rules compared.
struct OrderCounts {
  uint64_t hit_pre = 0;     // PREs outside the age cap
  uint64_t aged_pre = 0;    // PREs of a row that an aged request targets
  uint64_t reopen = 0;      // ACTs of the row that the bank's last PRE closed, with requests to it waiting
  uint64_t hit_kept = 0;    // requests queued while their row was open
  uint64_t hit_served = 0;  // of those, served with no row command to their bank
  uint64_t exempt = 0;      // of those, whose row was closed by the age cap, a refresh or a command in flight
  uint64_t violations = 0;
  std::array<uint64_t, 4> broken{};  // violations of the hit, aged, reopen and kept rules
};

std::string order_text(const OrderCounts& c) {
  return std::to_string(c.hit_pre) + " PREs outside the age cap, " + std::to_string(c.aged_pre) + " of aged rows, " +
         std::to_string(c.reopen) + " reopening ACTs, " + std::to_string(c.hit_served) + " of " +
         std::to_string(c.hit_kept) + " requests queued at an open row served as hits (" + std::to_string(c.exempt) +
         " closed by the age cap, a refresh or a command in flight)";
}

uint64_t line_key(int bank, int row, int col) { return (uint64_t(bank) << 24) | (uint64_t(row) << 4) | uint64_t(col); }

const std::vector<int HbmTiming::*> kTimingFields = {
    &HbmTiming::rcd,   &HbmTiming::rp,    &HbmTiming::ras,   &HbmTiming::rc,  &HbmTiming::rrd_s, &HbmTiming::rrd_l,
    &HbmTiming::faw,   &HbmTiming::ccd_s, &HbmTiming::ccd_l, &HbmTiming::wtr_s, &HbmTiming::wtr_l, &HbmTiming::rtw,
    &HbmTiming::wr,    &HbmTiming::rtp,   &HbmTiming::rfcpb, &HbmTiming::rfcab, &HbmTiming::rrefd};

// A spacing that started before a write may keep the old value, so the bench's own bounds take the
// larger value for this long after it.
const int kWideBoundCycles = 2048;

// Scheduler environment: router, lane, tick generator and HBM model around one DUT
class Env {
 public:
  // KNOBS
  double enq_prob = 0.5;
  double withhold_prob = 0.0;
  int withhold_max_run = 4;
  double near_full_prob = 0.0;
  int foreign_pool_max = 0;
  std::function<bool(Env&, Request&)> traffic;       // fills bank, row, col and write
  std::function<bool(uint64_t)> phy_fn;              // phy_ready of a cycle
  std::function<uint8_t(uint64_t)> temp_fn;          // temperature code of a cycle
  std::function<bool(uint64_t)> direct_tick_fn;      // ticks without the tick model
  std::function<void(Env&)> hook;                    // called every cycle before the router
  std::function<void(HbmTiming&, SchedConfig&)> dut_skew;  // DUT registers that differ from the model's
  bool open_loop = false;  // offer traffic every cycle whatever the router backlog
  bool rd_block = false;
  bool wr_block = false;
  bool rd_oneshot = false;  // one grant at the next chance, then back to the knob
  bool wr_oneshot = false;
  bool progress_checks = true;  // service bound of the oldest request and the watchdog
  bool order_checks = true;     // the row rules of Scheduling parameters

  HbmTiming timing = HbmTiming::defaults();
  SchedConfig sched;
  int trefi = 1560;
  int hot_threshold = 192;
  int hysteresis = 16;

  // OBSERVED THIS CYCLE
  uint64_t cycle = 0;
  bool out_rd_cand = false, out_wr_cand = false;
  bool cur_rd_grant = false, cur_wr_grant = false;
  HbmRowCmd out_row{false, 0, 0, 0};
  HbmColCmd out_col{false, false, 0, 0};
  int out_col_tag = 0;
  std::shared_ptr<const Request> issued;  // request shown on col_cmd this cycle
  int64_t issued_oldest_wait = -1;        // its cycles as the oldest, -1 if it was not the oldest
  bool tick_now = false;
  bool model_tick_now = false;  // the tick of the tick model, whether or not it is driven

  // RESULTS
  bool failed = false;
  std::string why;
  uint64_t enqueued = 0, issued_count = 0, credits_back = 0;
  uint64_t cmd_refpb = 0, cmd_refab = 0, evt_refpb = 0, evt_refab = 0;
  uint64_t max_wait = 0, max_oldest_wait = 0;
  size_t max_backlog = 0;
  int max_idle_run = 0;
  std::vector<uint32_t> read_waits;
  std::string max_wait_what;
  uint64_t ticks = 0, resets = 0;
  uint64_t stall_cycles = 0;
  int64_t gap_wr_pre = INT64_MAX, gap_rd_pre = INT64_MAX, gap_refpb_act = INT64_MAX;
  OrderCounts order;

  int queue_depth = 0, num_dest = 0;

  Env(const std::string& name, const std::vector<std::string>& plusargs) {
    context_.reset(new VerilatedContext);
    std::vector<std::string> args = {"sched_tb", "+verilator+rand+reset+2",
                                     "+verilator+seed+" + std::to_string(1 + name_hash(name) % 1000000)};
    for (const std::string& a : plusargs) args.push_back(a);
    std::vector<const char*> argv;
    for (const std::string& a : args) argv.push_back(a.c_str());
    context_->commandArgs(int(argv.size()), argv.data());
    context_->fatalOnError(false);
    top_.reset(new Vhbc_pc_sched_tb(context_.get(), "top"));
    rng_.seed(name_hash(name));
    trace_ = std::getenv("SCHED_TRACE") != nullptr;
    sched = SchedConfig{0, 0, 256, true, 8, 8};
    model_.reset(new HbmPcModel(name, &timing));
    tick_model_.reset(new HbmTickModel(&trefi, &hot_threshold, &hysteresis));
    phy_fn = [](uint64_t) { return true; };
    temp_fn = [](uint64_t) { return uint8_t(100); };
  }

  ~Env() { top_->final(); }

  HbmPcModel& model() { return *model_; }
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  int pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  size_t outstanding() const { return by_seq_.size(); }
  int credits() const { return credits_; }
  bool hot() const { return tick_model_->hot(); }
  int tick_counter() const { return tick_model_->counter(); }
  size_t backlog() const { return pushed_.size(); }
  bool recovering() const { return recovering_; }
  int age_half() const { return std::max(sched.age_cap / 2, 1); }
  // The queued request with this enqueue order number, or null once it has issued. Numbers are
  // given at enqueue, so the next pushed request takes next_seq() once every earlier push is queued.
  std::shared_ptr<const Request> queued(uint64_t seq) const {
    auto it = by_seq_.find(seq);
    return it == by_seq_.end() ? nullptr : it->second;
  }
  uint64_t next_seq() const { return next_seq_; }

  // Requests that go ahead of the traffic generator, in order.
  void push(bool write, int bank, int row, int col) {
    Request r{};
    r.write = write;
    r.bank = bank;
    r.row = row;
    r.col = col;
    pushed_.push_back(r);
  }

  void fail(const std::string& text) {
    if (failed) return;
    failed = true;
    why = "cycle " + std::to_string(cycle) + ": " + text;
  }

  // Margin after the oldest request passes the age cap, from the timing in force.
  int service_margin() const { return service_margin(sched.ref_enable); }
  int service_margin(bool refresh) const {
    const HbmTiming& t = bound_timing();
    int close = std::max({t.ras, t.wl + 2 + t.wr, t.rtp});
    int turn = std::max(t.rtw, t.wl + 2 + t.wtr_l);
    int grants = 2 * withhold_max_run + 2;
    int margin = close + t.rp + t.rcd + turn + grants + 16;
    if (refresh) margin += t.rfcpb + t.rfcab + t.rp + close;
    return margin;
  }

  void start() {
    apply_config();
    top_->eval();
    queue_depth = top_->build_queue_depth;
    num_dest = top_->build_num_dest;
    if (sched.write_high == 0) sched.write_high = queue_depth / 2;
    if (sched.write_low == 0) sched.write_low = std::max(1, queue_depth / 8);
    apply_config();
    do_reset(6);
  }

  // Timing and configuration registers written with no reset, as a register write that takes
  // effect at the edge before this cycle's. Commands from the cycle after next take the new timing.
  void reprogram() {
    model_->retime(cycle + 1, applied_timing_);
    HbmTiming wide = cycle < wide_until_ ? wide_timing_ : applied_timing_;
    for (int HbmTiming::*field : kTimingFields)
      wide.*field = std::max({wide.*field, applied_timing_.*field, timing.*field});
    wide_timing_ = wide;
    wide_until_ = cycle + kWideBoundCycles;
    apply_config();
  }

  // Timing for the bench's own bounds, field by field the larger of the old and new value for a
  // while after a write.
  const HbmTiming& bound_timing() const { return cycle < wide_until_ ? wide_timing_ : timing; }

  // Asynchronous reset in the middle of a test: every queued request is lost, and the HBM keeps its
  // banks and timing as they were.
  void reset_now(int cycles) {
    do_reset(cycles, true);
    resets++;
  }

  bool step() {
    if (failed) return false;
    const uint64_t n = cycle;

    // OUTPUTS OF THIS CYCLE
    bool credit = top_->credit;
    out_rd_cand = top_->rd_cand;
    out_wr_cand = top_->wr_cand;
    out_row = HbmRowCmd{bool(top_->row_valid), int(top_->row_op), int(top_->row_bank), int(top_->row_addr)};
    out_col = HbmColCmd{bool(top_->col_valid), bool(top_->col_write), int(top_->col_bank), int(top_->col_addr)};
    out_col_tag = int(top_->col_tag);
    bool out_evt_refpb = top_->evt_refpb;
    bool out_evt_refab = top_->evt_refab;
    issued = nullptr;
    issued_oldest_wait = -1;

    bool phy = phy_fn(n);
    if (trace_) {
      std::printf("  %6llu cand %d%d grant %d%d row %d/%s b%d r%d col %d/%c b%d c%d t%d credit %d phy %d\n",
                  (unsigned long long)n, out_rd_cand, out_wr_cand, cur_rd_grant, cur_wr_grant, out_row.valid,
                  out_row.valid ? row_op_text(out_row.op) : "-", out_row.bank, out_row.row, out_col.valid,
                  out_col.valid ? (out_col.write ? 'W' : 'R') : '-', out_col.bank, out_col.col, out_col_tag, credit,
                  phy);
    }
    if ((out_row.valid || out_col.valid) && !phy_prev_) fail("command issued after a cycle with phy_ready low");
    check_recovery(n, phy);
    if (out_col.valid && !out_col.write && !rd_grant_prev_) fail("RD without a read grant in the previous cycle");
    if (out_col.valid && out_col.write && !wr_grant_prev_) fail("WR without a write grant in the previous cycle");

    // TICK
    uint8_t temperature = temp_fn(n);
    model_tick_now = tick_model_->edge(sched.ref_enable, phy, temperature);
    tick_now = direct_tick_fn ? direct_tick_fn(n) : model_tick_now;
    bool pace_now = pace_edge(sched.ref_enable && phy && tick_model_->recovered());

    // HBM MODEL
    std::array<int, 16> row_before;
    for (int b = 0; b < 16; b++) row_before[b] = model_->open_row(b);
    auto beat = beats_.find(n);
    uint64_t violations_before = model_->violations();
    if (beat != beats_.end()) {
      model_->edge(n, out_row, out_col, true, beat->second.words.data(), beat->second.strb);
      beats_.erase(beat);
    } else {
      model_->edge(n, out_row, out_col, false, nullptr, 0);
    }
    if (model_->violations() != violations_before) {
      fail("HBM model: " + (model_->messages().empty() ? std::string("violation") : model_->messages().back()));
    }
    if (tick_now) {
      model_->refresh_tick();
      ticks++;
    }
    check_read_return(n);

    // COLUMN COMMAND
    if (out_col.valid) take_issue(n, out_col.write, out_col.bank, out_col.col, out_col_tag);

    // CLOSEST SAME-BANK SPACINGS
    if (out_col.valid) {
      (out_col.write ? last_wr_ : last_rd_)[out_col.bank] = int64_t(n);
    }
    if (out_row.valid) {
      int b = out_row.bank;
      if (out_row.op == HBM_ROW_PRE || out_row.op == HBM_ROW_PREA) {
        for (int j = 0; j < 16; j++) {
          if (out_row.op == HBM_ROW_PRE && j != b) continue;
          if (last_wr_[j] >= last_close_[j]) gap_wr_pre = std::min(gap_wr_pre, int64_t(n) - last_wr_[j]);
          if (last_rd_[j] >= last_close_[j]) gap_rd_pre = std::min(gap_rd_pre, int64_t(n) - last_rd_[j]);
          last_close_[j] = int64_t(n);
        }
      }
      if (out_row.op == HBM_ROW_REFPB) last_refpb_[b] = int64_t(n);
      if (out_row.op == HBM_ROW_ACT && last_refpb_[b] >= 0 && last_refpb_[b] >= last_act_[b])
        gap_refpb_act = std::min(gap_refpb_act, int64_t(n) - last_refpb_[b]);
      if (out_row.op == HBM_ROW_ACT) last_act_[b] = int64_t(n);
    }

    // REFRESH RULES
    if (out_row.valid && out_row.op == HBM_ROW_REFPB && -model_->owed(out_row.bank) > sched.pullin_limit - 1)
      fail("REFpb pulled bank " + std::to_string(out_row.bank) + " in to " +
           std::to_string(-model_->owed(out_row.bank)) + ", more than one short of the pull-in limit");
    // The model has taken the REFab off every bank already, and this cycle's tick counts from the
    // next cycle, so the owed count before the REFab is one above the model's.
    if (out_row.valid && out_row.op == HBM_ROW_REFAB) {
      bool at_limit = false;
      std::string owed_text;
      for (int b = 0; b < 16; b++) {
        at_limit = at_limit || model_->owed(b) + 1 >= sched.postpone_limit;
        owed_text += " " + std::to_string(model_->owed(b) + 1);
      }
      if (!limit_reached_) {
        fail("REFab with no bank at its postponement limit since the last one (owed before it:" + owed_text + ")");
      } else if (!at_limit) {
        std::string reached_text;
        for (int b = 0; b < 16; b++) {
          if (limit_cycle_[b] < 0) continue;
          reached_text += " bank " + std::to_string(b) + " at cycle " + std::to_string(limit_cycle_[b]) +
                          ", REFpb at cycle " + std::to_string(last_refpb_[b]) + ";";
        }
        fail("REFab with no bank at its postponement limit, after a REFpb to each bank that reached it since "
             "the last REFab (" + reached_text + " owed before it:" + owed_text + ")");
      }
      if (cmd_refab > 0 && ticks_since_refab_ == 0) fail("second REFab with no tick since the first");
      ticks_since_refab_ = 0;
      limit_reached_ = false;
    }
    // A REFab on the bus in the cycle of a tick was registered before the DUT saw that tick.
    if (tick_now) ticks_since_refab_++;
    for (int b = 0; b < 16; b++) {
      if (out_row.valid && out_row.op == HBM_ROW_REFAB) limit_cycle_[b] = -1;
      if (model_->owed(b) >= sched.postpone_limit && limit_cycle_[b] < 0) limit_cycle_[b] = int64_t(n);
      limit_reached_ = limit_reached_ || model_->owed(b) >= sched.postpone_limit;
    }

    // ROW COMMAND AND EVENTS
    if (out_row.valid && out_row.op == HBM_ROW_REFPB) cmd_refpb++;
    if (out_row.valid && out_row.op == HBM_ROW_REFAB) cmd_refab++;
    if (out_evt_refpb) evt_refpb++;
    if (out_evt_refab) evt_refab++;
    if (std::llabs(int64_t(cmd_refpb) - int64_t(evt_refpb)) > 1) fail("evt_refpb count departs from REFpb commands");
    if (std::llabs(int64_t(cmd_refab) - int64_t(evt_refab)) > 1) fail("evt_refab count departs from REFab commands");

    // CREDITS
    if (credit) credits_back++;
    if (credits_back > issued_count) fail("credit returned for an entry that has not issued");

    check_order(n, row_before);

    // AGE AND PROGRESS
    bool stalled = !phy_prev_ || rd_block || wr_block || recovering_;
    if (stalled) stall_cycles++;
    check_age(n, stalled);
    check_idle(n, stalled);

    if (hook) hook(*this);

    // ROUTER
    bool enq = false;
    Request req{};
    if (credits_ > 0) {
      enq = next_request(req);
    } else if (open_loop && traffic && uniform() < enq_prob) {
      Request r{};
      if (traffic(*this, r)) pushed_.push_back(r);
    }
    max_backlog = std::max(max_backlog, pushed_.size());
    if (enq) accept(n, req);
    if (trace_ && enq) {
      std::printf("  %6llu enq seq %llu %c b%d r%d c%d t%d\n", (unsigned long long)n, (unsigned long long)req.seq,
                  req.write ? 'W' : 'R', req.bank, req.row, req.col, req.tag);
    }
    if (credit) credits_++;
    if (credits_ > queue_depth) fail("more credits returned than queue entries");

    // LANE
    release_pool(n);
    bool rd_next = grant_next(out_rd_cand, cur_rd_grant, rd_block, rd_oneshot, rd_withheld_);
    bool wr_next = grant_next(out_wr_cand, cur_wr_grant, wr_block, wr_oneshot, wr_withheld_);
    foreign_walk();
    int pool_used = pool_own_ + foreign_pool_;
    bool near_full = pool_used >= kPoolNearFull || uniform() < near_full_prob;

    // DRIVE AND CLOCK
    top_->phy_ready = phy;
    top_->ref_tick = tick_now;
    top_->ref_pace = pace_now;
    top_->enq_valid = enq;
    top_->enq_is_write = enq && req.write;
    top_->enq_bank = enq ? req.bank : 0;
    top_->enq_row = enq ? req.row : 0;
    top_->enq_col = enq ? req.col : 0;
    top_->enq_tag = enq ? req.tag : 0;
    top_->rd_grant = cur_rd_grant;
    top_->wr_grant = cur_wr_grant;
    top_->pool_near_full = near_full_q_;
    clock();

    if (context_->gotError()) fail("an assertion or $error fired in the RTL (see stderr)");
    if (context_->gotFinish()) fail("the RTL called $finish");

    rd_grant_prev_ = cur_rd_grant;
    wr_grant_prev_ = cur_wr_grant;
    cur_rd_grant = rd_next;
    cur_wr_grant = wr_next;
    near_full_q_ = near_full;
    phy_prev_ = phy;
    cycle++;
    return !failed;
  }

  bool run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) {
      if (!step()) return false;
    }
    return true;
  }

  bool run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
    for (uint64_t i = 0; i < limit; i++) {
      if (done()) return true;
      if (!step()) return false;
    }
    if (!done()) fail("timed out waiting for " + what);
    return !failed;
  }

  // Run until the recovery PREA after the last reset has gone out and its tRP has passed.
  bool wait_recovered() { return run_until([&] { return !recovering_; }, 4000, "the reset recovery"); }

  // Stop traffic, let every request issue and every credit come back.
  bool drain(uint64_t limit = 60000) {
    auto saved = traffic;
    traffic = nullptr;
    rd_block = wr_block = false;
    bool ok = run_until([&] { return pushed_.empty() && by_seq_.empty() && !model_->busy() && returns_.empty(); },
                        limit, "the queue to drain");
    ok = ok && run(64);
    traffic = saved;
    if (!ok) return false;
    if (credits_ != queue_depth) fail("router holds " + std::to_string(credits_) + " credits after drain");
    return !failed;
  }

  void finish() {
    model_->finish(cycle);
    if (!failed && model_->violations()) fail("HBM model: " + model_->messages().back());
    if (!failed && cmd_refpb != evt_refpb) fail("evt_refpb total differs from REFpb commands");
    if (!failed && cmd_refab != evt_refab) fail("evt_refab total differs from REFab commands");
  }

 private:
  struct BeatData {
    std::array<uint32_t, 8> words;
    uint32_t strb;
  };
  struct Return {
    uint64_t due;
    uint64_t seq;
    std::array<uint8_t, 64> expect;
  };

  void apply_config() {
    HbmTiming t = timing;
    SchedConfig c = sched;
    if (dut_skew) dut_skew(t, c);
    top_->tim_rcd = t.rcd;
    top_->tim_rp = t.rp;
    top_->tim_ras = t.ras;
    top_->tim_rc = t.rc;
    top_->tim_rrd_s = t.rrd_s;
    top_->tim_rrd_l = t.rrd_l;
    top_->tim_faw = t.faw;
    top_->tim_ccd_s = t.ccd_s;
    top_->tim_ccd_l = t.ccd_l;
    top_->tim_wtr_s = t.wtr_s;
    top_->tim_wtr_l = t.wtr_l;
    top_->tim_rtw = t.rtw;
    top_->tim_wr = t.wr;
    top_->tim_rtp = t.rtp;
    top_->tim_rfcpb = t.rfcpb;
    top_->tim_rfcab = t.rfcab;
    top_->tim_rrefd = t.rrefd;
    top_->sched_write_high = c.write_high;
    top_->sched_write_low = c.write_low;
    top_->sched_age_cap = c.age_cap;
    top_->sched_idle_close = c.idle_close;
    top_->ref_enable = c.ref_enable;
    top_->ref_trefi = trefi;
    top_->ref_postpone_limit = c.postpone_limit;
    top_->ref_pullin_limit = c.pullin_limit;
    timing.postpone_limit = sched.postpone_limit;
    timing.pullin_limit = sched.pullin_limit;
    applied_timing_ = timing;
  }

  void clock() {
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
  }

  void do_reset(int cycles, bool keep_dram = false) {
    top_->enq_valid = 0;
    top_->rd_grant = 0;
    top_->wr_grant = 0;
    top_->ref_tick = 0;
    top_->ref_pace = 0;
    top_->pool_near_full = 0;
    top_->phy_ready = phy_fn(cycle);
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < cycles; i++) clock();
    top_->clk = 0;
    top_->eval();
    top_->rst_n = 1;
    top_->eval();

    by_seq_.clear();
    by_tag_.clear();
    lines_.clear();
    returns_.clear();
    beats_.clear();
    pool_release_.clear();
    pool_free_.clear();
    for (int i = 0; i < kPoolDepth; i++) pool_free_.insert(i);
    pool_own_ = 0;
    read_free_.clear();
    for (int d = 0; d < std::max(1, num_dest); d++) {
      for (int i = 0; i < kReadIndexes; i++) read_free_.push_back((d << 7) | i);
    }
    std::shuffle(read_free_.begin(), read_free_.end(), rng_);
    read_release_.clear();
    memory_.clear();
    credits_ = queue_depth;
    enqueued = issued_count = credits_back = 0;
    cmd_refpb = cmd_refab = evt_refpb = evt_refab = 0;
    rd_grant_prev_ = wr_grant_prev_ = cur_rd_grant = cur_wr_grant = false;
    near_full_q_ = false;
    phy_prev_ = phy_fn(cycle);
    oldest_seq_ = UINT64_MAX;
    last_progress_ = cycle;
    last_refab_seen_ = INT64_MIN / 4;
    idle_run_ = 0;
    ticks_since_refab_ = 0;
    limit_reached_ = false;
    limit_cycle_.fill(-1);
    for (BankClose& close : last_pre_) close = BankClose{};
    for (auto* history : {&last_wr_, &last_rd_, &last_close_, &last_refpb_, &last_act_}) history->fill(-1);
    if (keep_dram) {
      model_->reset_controller();
    } else {
      model_->reset();
    }
    model_->clear_contents();
    tick_model_->reset();
    pace_count_ = 0;
    reset_cycle_ = cycle;
    recovering_ = true;
    prea_cycle_ = -1;
    recovery_ready_cycles_ = 0;
  }

  // Pace counter of PC 0 of the stack, from the refresh rules: a pulse every trefi/16 cycles,
  // trefi/32 while hot, counted like the tick.
  bool pace_edge(bool running) {
    int period = (hot() ? trefi / 2 : trefi) / 16;
    bool fire = running && pace_count_ >= period - 1;
    pace_count_ = (!running || fire) ? 0 : pace_count_ + 1;
    return fire;
  }

  // After a reset nothing but the PREA that closes every bank may issue, and not before the
  // recovery time (1024 cycles with phy_ready high, as the tick model counts them) has passed. The
  // PREA's own tRP counts as recovery as well.
  void check_recovery(uint64_t n, bool phy) {
    if (!recovering_) return;
    const int64_t since = int64_t(n) - int64_t(reset_cycle_);
    if (prea_cycle_ < 0) {
      if (out_col.valid) fail("column command before the recovery PREA");
      if (out_row.valid && out_row.op != HBM_ROW_PREA) fail("row command before the recovery PREA");
      if (out_row.valid && out_row.op == HBM_ROW_PREA) {
        if (!tick_model_->recovered())
          fail("recovery PREA " + std::to_string(since) + " cycles after reset, before the recovery time");
        prea_cycle_ = int64_t(n);
      } else if (tick_model_->recovered() && phy && ++recovery_ready_cycles_ > kRecoveryPreaSlack) {
        fail("no recovery PREA " + std::to_string(since) + " cycles after reset");
      }
    } else if (int64_t(n) >= prea_cycle_ + timing.rp + 4) {
      recovering_ = false;
    }
  }

  bool next_request(Request& req) {
    if ((pushed_.empty() || open_loop) && traffic && uniform() < enq_prob) {
      Request r{};
      if (traffic(*this, r)) pushed_.push_back(r);
    }
    if (pushed_.empty()) return false;
    Request& head = pushed_.front();
    if (head.write) {
      if (pool_free_.empty() || pool_own_ + foreign_pool_ >= kPoolDepth) return false;
    } else if (read_free_.empty()) {
      return false;
    }
    req = head;
    pushed_.pop_front();
    return true;
  }

  void accept(uint64_t n, Request& req) {
    req.seq = next_seq_++;
    req.enq_cycle = n;
    req.open_at_enqueue = model_->open_row(req.bank) == req.row;
    if (req.open_at_enqueue) order.hit_kept++;
    uint64_t key = line_key(req.bank, req.row, req.col);
    std::array<uint8_t, 64>& line = memory_[key];
    if (req.write) {
      auto it = pool_free_.begin();
      std::advance(it, pick(0, int(pool_free_.size()) - 1));
      req.tag = *it;
      pool_free_.erase(it);
      pool_own_++;
      for (int i = 0; i < 64; i++) req.data[i] = uint8_t(rng_());
      req.mask = uniform() < 0.7 ? ~0ull : rng_();
      for (int i = 0; i < 64; i++) {
        if ((req.mask >> i) & 1) line[i] = req.data[i];
      }
    } else {
      req.tag = read_free_.front();
      read_free_.pop_front();
      req.data = line;
      req.mask = 0;
    }
    credits_--;
    enqueued++;
    auto stored = std::make_shared<Request>(req);
    by_seq_[req.seq] = stored;
    by_tag_[tag_key(req.write, req.tag)] = stored;
    lines_[key].push_back(stored);
  }

  static uint64_t tag_key(bool write, int tag) { return (uint64_t(write) << 32) | uint64_t(tag); }

  void take_issue(uint64_t n, bool write, int bank, int col, int tag) {
    auto found = by_tag_.find(tag_key(write, tag));
    if (found == by_tag_.end()) {
      fail(std::string(write ? "WR" : "RD") + " with tag " + std::to_string(tag) + " matches no queued request");
      return;
    }
    std::shared_ptr<Request> req = found->second;
    if (req->bank != bank || req->col != col) {
      fail("tag " + std::to_string(tag) + " issued at bank " + std::to_string(bank) + " col " + std::to_string(col) +
           ", request has bank " + std::to_string(req->bank) + " col " + std::to_string(req->col));
      return;
    }
    if (model_->col_row() != req->row) {
      fail("tag " + std::to_string(tag) + " issued at row " + std::to_string(model_->col_row()) +
           ", request row " + std::to_string(req->row));
      return;
    }

    // same-line order
    uint64_t key = line_key(req->bank, req->row, req->col);
    auto& list = lines_[key];
    for (const auto& other : list) {
      if (other->seq < req->seq && (other->write || req->write)) {
        fail(std::string(req->write ? "WR" : "RD") + " seq " + std::to_string(req->seq) + " passed older " +
             (other->write ? "WR" : "RD") + " seq " + std::to_string(other->seq) + " to the same line");
        return;
      }
    }
    list.erase(std::find(list.begin(), list.end(), req));
    if (list.empty()) lines_.erase(key);

    // data path
    if (write) {
      for (int beat = 0; beat < 2; beat++) {
        BeatData b;
        for (int w = 0; w < 8; w++) {
          uint32_t word = 0;
          for (int k = 0; k < 4; k++) word |= uint32_t(req->data[32 * beat + 4 * w + k]) << (8 * k);
          b.words[w] = word;
        }
        b.strb = uint32_t(req->mask >> (32 * beat));
        beats_[n + timing.wl + beat] = b;
      }
      pool_release_.push_back({n + timing.wl + 2, req->tag});
    } else {
      read_waits.push_back(uint32_t(n - req->enq_cycle));
      returns_.push_back(Return{n + uint64_t(timing.rl), req->seq, req->data});
      read_release_.push_back({n + timing.rl + 2, req->tag});
    }

    uint64_t wait = n - req->enq_cycle;
    if (wait > max_wait) {
      max_wait = wait;
      max_wait_what = std::string(req->write ? "WR" : "RD") + " seq " + std::to_string(req->seq) + " at cycle " +
                      std::to_string(n);
    }
    if (req->open_at_enqueue) order.hit_served++;
    if (req->seq == oldest_seq_) {
      issued_oldest_wait = int64_t(n - oldest_since_);
      max_oldest_wait = std::max(max_oldest_wait, n - oldest_since_);
    }
    issued = req;
    issued_count++;
    last_progress_ = n;
    by_seq_.erase(req->seq);
    by_tag_.erase(found);
  }

  // ORDER RULES
  // The row rules of Scheduling parameters, from the queue as the bench enqueued it. A request
  // counts for a command only once it has been queued for the decision lag, and an entry may be
  // aged from H + 2 cycles after its enqueue and must be by 2H + 1. A forced refresh, from the
  // cycle a bank reaches the postponement limit to its REFab, closes banks whatever is queued.
  void check_order(uint64_t n, const std::array<int, 16>& row_before) {
    if (!out_row.valid) return;
    const int64_t t = int64_t(n);
    const int h = age_half();
    const int b = out_row.bank;
    const int op = out_row.op;
    const bool forced = limit_reached_ || op == HBM_ROW_PREA || op == HBM_ROW_REFAB;
    bool any_aged = false;
    for (const auto& entry : by_seq_) any_aged = any_aged || t >= int64_t(entry.second->enq_cycle) + h + 2;
    // A request counts once the decision lag has passed, or at once when nothing else could
    // explain a PRE to its bank: no refresh, and no queued request to another row of the bank.
    bool other_cause = sched.ref_enable;
    for (const auto& entry : by_seq_) {
      const Request& r = *entry.second;
      other_cause = other_cause || (r.bank == b && row_before[b] >= 0 && r.row != row_before[b]);
    }
    auto known = [t, other_cause](const Request& r) {
      return !other_cause || t >= int64_t(r.enq_cycle) + kDecisionLag;
    };
    auto must_aged = [t, h](const Request& r) { return t - kDecisionLag >= int64_t(r.enq_cycle) + 2 * h + 1; };

    if (op == HBM_ROW_PRE && row_before[b] >= 0 && !forced) {
      const int row = row_before[b];

      // no PRE from the queue of a row that a queued request targets, outside the age cap
      if (!any_aged) {
        order.hit_pre++;
        for (const auto& entry : by_seq_) {
          const Request& r = *entry.second;
          if (r.bank != b || r.row != row || !known(r)) continue;
          order_violation(0, "PRE to bank " + std::to_string(b) + " closed row " + std::to_string(row) + ", which " +
                          describe(r) + " targets, with no queued entry old enough to be aged");
          break;
        }
      }

      // no PRE for a younger request of a row that an older aged request targets
      const Request* aged = nullptr;
      for (const auto& entry : by_seq_) {
        const Request& r = *entry.second;
        if (r.bank == b && r.row == row && must_aged(r)) {
          aged = &r;
          break;
        }
      }
      if (aged) {
        order.aged_pre++;
        bool older_miss = false;
        for (const auto& entry : by_seq_) {
          const Request& r = *entry.second;
          older_miss = older_miss || (r.seq < aged->seq && r.bank == b && r.row != row);
        }
        if (!older_miss) {
          order_violation(1, "PRE to bank " + std::to_string(b) + " closed row " + std::to_string(row) + ", which " +
                          describe(*aged) + " targets, aged, with no older request to another row of the bank");
        }
      }
    }

    // REOPENED ROWS
    if (op == HBM_ROW_PRE && row_before[b] >= 0) {
      BankClose& close = last_pre_[b];
      close = BankClose{};
      close.valid = !forced && !any_aged;
      close.cycle = t;
      close.row = row_before[b];
      for (const auto& entry : by_seq_) {
        const Request& r = *entry.second;
        if (r.bank == b && r.row == row_before[b] && known(r)) close.waiting.push_back(r.seq);
      }
    } else if (op == HBM_ROW_PREA) {
      for (BankClose& close : last_pre_) close = BankClose{};
    } else if (op == HBM_ROW_ACT) {
      BankClose& close = last_pre_[b];
      if (close.valid && close.row == out_row.row && !close.waiting.empty()) {
        order.reopen++;
        for (uint64_t seq : close.waiting) {
          auto it = by_seq_.find(seq);
          if (it == by_seq_.end()) continue;
          order_violation(2, "ACT of bank " + std::to_string(b) + " row " + std::to_string(out_row.row) +
                          " reopened the row that the PRE at cycle " + std::to_string(close.cycle) + " closed while " +
                          describe(*it->second) + " waited for it, with no entry old enough to be aged");
          break;
        }
      }
      close = BankClose{};
    }

    // HITS KEPT
    // A request queued while its row was open issues with no row command to its bank, unless the
    // age cap or a refresh closes the bank, or the command was decided before the request was seen.
    for (const auto& entry : by_seq_) {
      Request& r = *entry.second;
      if (!r.open_at_enqueue || (r.bank != b && op != HBM_ROW_PREA && op != HBM_ROW_REFAB)) continue;
      r.open_at_enqueue = false;
      if (forced || any_aged || !known(r)) {
        order.exempt++;
        continue;
      }
      order_violation(3, describe(r) + " was queued while its row was open, and " + row_op_text(op) + " to its bank came before it issued");
    }
  }

  static std::string describe(const Request& r) {
    return std::string(r.write ? "WR" : "RD") + " seq " + std::to_string(r.seq) + " (bank " + std::to_string(r.bank) +
           " row " + std::to_string(r.row) + ", queued at cycle " + std::to_string(r.enq_cycle) + ")";
  }

  void order_violation(int rule, const std::string& text) {
    order.violations++;
    order.broken[size_t(rule)]++;
    if (order_checks) fail(text);
  }

  void check_read_return(uint64_t n) {
    // beats for the next edge
    while (!returns_.empty() && returns_.front().due + 1 < n + 1) returns_.pop_front();
    bool expect = false;
    int beat = 0;
    const Return* ret = nullptr;
    for (const Return& r : returns_) {
      if (r.due == n + 1 || r.due + 1 == n + 1) {
        expect = true;
        beat = int(n + 1 - r.due);
        ret = &r;
        break;
      }
    }
    if (expect != model_->rdata_valid()) {
      fail("read return from the HBM model out of step with the RDs seen");
      return;
    }
    if (!expect) return;
    const uint32_t* words = model_->rdata();
    for (int i = 0; i < 32; i++) {
      uint8_t got = uint8_t(words[i / 4] >> (8 * (i % 4)));
      if (got != ret->expect[32 * beat + i]) {
        fail("read seq " + std::to_string(ret->seq) + " byte " + std::to_string(32 * beat + i) +
             " does not match the writes enqueued before it");
        return;
      }
    }
  }

  void check_age(uint64_t n, bool stalled) {
    if (by_seq_.empty()) {
      oldest_seq_ = UINT64_MAX;
      last_progress_ = n;
      return;
    }
    const Request& oldest = *by_seq_.begin()->second;
    if (oldest.seq != oldest_seq_) {
      oldest_seq_ = oldest.seq;
      oldest_since_ = std::max<uint64_t>(n, oldest.enq_cycle);
    }
    if (stalled) {
      oldest_since_++;
      last_progress_++;
    }
    uint64_t limit = uint64_t(sched.age_cap + service_margin());
    if (progress_checks && n > oldest_since_ && n - oldest_since_ > limit) {
      fail("oldest request seq " + std::to_string(oldest.seq) + " waited " + std::to_string(n - oldest_since_) +
           " cycles as the oldest, bound " + std::to_string(limit));
    }
    if (progress_checks && n > last_progress_ && n - last_progress_ > kWatchdog)
      fail("watchdog: no RD or WR for too long");
  }

  // With requests queued and no refresh in the way, some command must issue within a few timing windows.
  void check_idle(uint64_t n, bool stalled) {
    if (out_row.valid && out_row.op == HBM_ROW_REFAB) last_refab_seen_ = int64_t(n);
    bool refresh_near = false;
    for (int b = 0; b < 16; b++) refresh_near = refresh_near || model_->owed(b) >= sched.postpone_limit;
    const int64_t t = int64_t(n);
    const HbmTiming& bound = bound_timing();
    refresh_near = refresh_near || t - last_refab_seen_ <= bound.rfcab + bound.rp + 32;
    bool all_refreshing = true;
    for (const auto& entry : by_seq_) {
      int64_t since = last_refpb_[entry.second->bank] < 0 ? INT64_MAX : t - last_refpb_[entry.second->bank];
      all_refreshing = all_refreshing && since <= bound.rfcpb + 16;
    }
    refresh_near = refresh_near || (!by_seq_.empty() && all_refreshing);
    if (by_seq_.empty() || out_row.valid || out_col.valid || stalled || refresh_near) {
      idle_run_ = 0;
      return;
    }
    idle_run_++;
    max_idle_run = std::max(max_idle_run, idle_run_);
    if (idle_run_ > idle_limit()) {
      fail("no command for " + std::to_string(idle_run_) + " cycles with " + std::to_string(by_seq_.size()) +
           " requests queued and no refresh due");
    }
  }

 public:
  int idle_limit() const {
    const HbmTiming& t = bound_timing();
    int close = std::max({t.ras, t.wl + 2 + t.wr, t.rtp});
    int turn = std::max(t.rtw, t.wl + 2 + t.wtr_l);
    return std::max(t.rc, t.faw) + close + t.rp + t.rcd + turn + 2 * withhold_max_run + 2 + 32;
  }

 private:
  void release_pool(uint64_t n) {
    while (!pool_release_.empty() && pool_release_.front().first <= n) {
      pool_free_.insert(pool_release_.front().second);
      pool_own_--;
      pool_release_.pop_front();
    }
    while (!read_release_.empty() && read_release_.front().first <= n) {
      read_free_.push_back(read_release_.front().second);
      read_release_.pop_front();
    }
  }

  // The lane registers its grant on the candidate flag, never in two cycles running.
  bool grant_next(bool cand, bool current, bool block, bool& oneshot, int& withheld) {
    if (!cand || current) return false;
    if (oneshot) {
      oneshot = false;
      withheld = 0;
      return true;
    }
    if (block) return false;
    if (withhold_prob > 0 && withheld < withhold_max_run && uniform() < withhold_prob) {
      withheld++;
      return false;
    }
    withheld = 0;
    return true;
  }

  void foreign_walk() {
    if (foreign_pool_max == 0) {
      foreign_pool_ = 0;
      return;
    }
    if (uniform() < 0.05) foreign_pool_ = std::max(0, std::min(foreign_pool_max, foreign_pool_ + pick(-1, 1)));
  }

  static const char* row_op_text(int op) {
    static const char* names[] = {"NOP", "ACT", "PRE", "PREA", "REFpb", "REFab", "op6", "op7"};
    return names[op & 7];
  }

  struct BankClose {
    bool valid = false;  // a PRE from the queue outside the age cap
    int64_t cycle = 0;
    int row = -1;
    std::vector<uint64_t> waiting;  // requests to the closed row queued through the PRE
  };

  bool trace_ = false;
  HbmTiming applied_timing_ = HbmTiming::defaults();
  HbmTiming wide_timing_ = HbmTiming::defaults();
  uint64_t wide_until_ = 0;
  std::array<BankClose, 16> last_pre_;
  int pace_count_ = 0;
  uint64_t reset_cycle_ = 0;
  bool recovering_ = true;
  int64_t prea_cycle_ = -1;
  int recovery_ready_cycles_ = 0;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vhbc_pc_sched_tb> top_;
  std::unique_ptr<HbmPcModel> model_;
  std::unique_ptr<HbmTickModel> tick_model_;
  std::mt19937_64 rng_;

  std::deque<Request> pushed_;
  std::map<uint64_t, std::shared_ptr<Request>> by_seq_;
  std::map<uint64_t, std::shared_ptr<Request>> by_tag_;
  std::map<uint64_t, std::vector<std::shared_ptr<Request>>> lines_;
  std::map<uint64_t, std::array<uint8_t, 64>> memory_;
  std::map<uint64_t, BeatData> beats_;
  std::deque<Return> returns_;
  std::deque<std::pair<uint64_t, int>> pool_release_;
  std::deque<std::pair<uint64_t, int>> read_release_;
  std::set<int> pool_free_;
  std::deque<int> read_free_;
  int pool_own_ = 0;
  int foreign_pool_ = 0;
  uint64_t next_seq_ = 0;
  int credits_ = 0;

  bool rd_grant_prev_ = false, wr_grant_prev_ = false;
  int rd_withheld_ = 0, wr_withheld_ = 0;
  bool near_full_q_ = false;
  bool phy_prev_ = true;
  uint64_t oldest_seq_ = UINT64_MAX;
  uint64_t oldest_since_ = 0;
  int64_t last_refab_seen_ = INT64_MIN / 4;
  int idle_run_ = 0;
  uint64_t ticks_since_refab_ = 0;
  bool limit_reached_ = false;
  std::array<int64_t, 16> limit_cycle_;  // first cycle at the postponement limit since the last REFab, or -1
  std::array<int64_t, 16> last_wr_, last_rd_, last_close_, last_refpb_, last_act_;
  uint64_t last_progress_ = 0;
};

// TRAFFIC
struct RandomTraffic {
  std::vector<int> banks;
  int rows_per_bank = 4;
  int cols = 16;
  double write_frac = 1.0 / 3.0;
  double hit_frac = 0.0;  // share that repeats the previous bank and row
  int lines = 0;          // nonzero: draw from this many fixed lines
  uint64_t salt = 0;
  int last_bank = 0, last_row = 0;

  bool operator()(Env& env, Request& r) {
    r.write = env.uniform() < write_frac;
    if (lines > 0) {
      int line = env.pick(0, lines - 1);
      r.bank = banks[size_t(line) % banks.size()];
      r.row = int((salt + 977 * uint64_t(line / int(banks.size())) % 32768) % 32768);
      r.col = line % cols;
      return true;
    }
    if (env.uniform() < hit_frac) {
      r.bank = last_bank;
      r.row = last_row;
    } else {
      r.bank = banks[size_t(env.pick(0, int(banks.size()) - 1))];
      r.row = int((salt + 4099 * uint64_t(r.bank) + 131 * uint64_t(env.pick(0, rows_per_bank - 1))) % 32768);
    }
    r.col = env.pick(0, cols - 1);
    last_bank = r.bank;
    last_row = r.row;
    return true;
  }
};

std::vector<int> all_banks() {
  std::vector<int> b;
  for (int i = 0; i < HbmPcModel::kBanks; i++) b.push_back(i);
  return b;
}

// TESTS
struct Result {
  std::string info;
};

using TestFn = std::function<void(Env&, Result&)>;

void test_twr_pre(Env& env, Result& res) {
  // a row miss to the bank right behind a WR (tWR) or a RD (tRTP), at every gap
  int row = 10;
  int pairs = 0;
  for (int write = 1; write >= 0; write--) {
    for (int gap = 0; gap <= 12; gap++) {
      int bank = gap % 16;
      env.push(write, bank, row, gap);
      if (!env.run(gap)) return;
      env.push(false, bank, row + 1, 0);
      env.push(true, bank, row + 2, 1);
      if (!env.drain()) return;
      row += 3;
      pairs++;
    }
  }
  // the same with WR and RD streams that keep the bank busy
  for (int i = 0; i < 40 && !env.failed; i++) {
    int bank = env.pick(0, 3);
    env.push(true, bank, 500 + i, env.pick(0, 15));
    env.push(env.uniform() < 0.5, bank, 700 + i, env.pick(0, 15));
    env.run(env.pick(0, 6));
  }
  env.drain();
  res.info = std::to_string(pairs) + " gap pairs, closest WR to PRE " + std::to_string(env.gap_wr_pre) +
             ", RD to PRE " + std::to_string(env.gap_rd_pre);
}

void test_refpb_act(Env& env, Result& res) {
  // enqueue to a bank k cycles after its REFpb shows, k swept
  int seen = 0;
  int offset = 0;
  int64_t target_bank = -1;
  uint64_t due = 0;
  env.hook = [&](Env& e) {
    if (e.out_row.valid && e.out_row.op == HBM_ROW_REFPB && target_bank < 0) {
      target_bank = e.out_row.bank;
      due = e.cycle + uint64_t(offset % 6);
      seen++;
    }
    if (target_bank >= 0 && e.cycle == due) {
      e.push(e.uniform() < 0.5, int(target_bank), 300 + seen, seen % 16);
      target_bank = -1;
      offset++;
    }
  };
  env.run_until([&] { return seen >= 60; }, 200000, "60 REFpb commands");
  env.hook = nullptr;
  env.drain();
  res.info = std::to_string(seen) + " REFpb followed up, closest REFpb to ACT " + std::to_string(env.gap_refpb_act);
}

void test_same_line_wrw(Env& env, Result& res) {
  // W1, R and W2 to one line; R enqueued d cycles from W1's grant and W2 d cycles from R's grant
  int aligned_w1 = 0;
  int aligned_r = 0;
  int rounds = 0;
  const uint64_t never = UINT64_MAX;
  for (int d = -1; d <= 2 && !env.failed; d++) {
    for (int repeat = 0; repeat < 6 && !env.failed; repeat++) {
      int bank = (3 * rounds) % 16;
      int row = 40 + rounds;
      int col = rounds % 16;
      rounds++;
      env.rd_block = true;
      env.wr_block = true;
      env.push(true, bank, row, col);
      int phase = 0;
      int cand_seen = 0;
      uint64_t g1 = never, g2 = never, r_at = never, w2_at = never, w1_issue = never;
      uint64_t read_ready = uint64_t(env.timing.wl + 2 + env.timing.wtr_l + 2);
      env.hook = [&](Env& e) {
        uint64_t n = e.cycle;
        if (e.issued && e.issued->write && w1_issue == never) w1_issue = n;
        if (n == r_at) e.push(false, bank, row, col);
        if (n == w2_at) e.push(true, bank, row, col);
        if (e.issued && g1 != never && n == g1 + 1 && e.issued->write) aligned_w1++;
        if (e.issued && g2 != never && n == g2 + 1 && !e.issued->write) aligned_r++;
        if (phase == 0 && e.out_wr_cand && ++cand_seen >= 2) {
          e.wr_oneshot = true;
          g1 = n + 1;
          r_at = g1 + d;
          if (n == r_at) e.push(false, bank, row, col);
          phase = 1;
        } else if (phase == 1 && n > g1 && n >= r_at) {
          e.wr_block = false;
          phase = 2;
        } else if (phase == 2 && e.out_rd_cand && w1_issue != never && n >= w1_issue + read_ready) {
          e.rd_oneshot = true;
          g2 = n + 1;
          w2_at = g2 + d;
          if (n == w2_at) e.push(true, bank, row, col);
          phase = 3;
        } else if (phase == 3 && n > g2 && n >= w2_at) {
          e.rd_block = false;
          phase = 4;
        }
      };
      env.run_until([&] { return phase == 4; }, 5000, "the W1, R, W2 grant sequence");
      env.hook = nullptr;
      if (!env.drain()) return;
    }
  }
  // random same-line traffic with enqueue bursts
  RandomTraffic lines;
  lines.banks = {1, 2};
  lines.lines = 3;
  lines.write_frac = 0.5;
  env.traffic = lines;
  env.enq_prob = 0.9;
  env.withhold_prob = 0.3;
  env.run(6000);
  env.drain();
  res.info = std::to_string(rounds) + " rounds, " + std::to_string(aligned_w1) + " W1 and " +
             std::to_string(aligned_r) + " R issued on the sweep grant";
}

void test_rowhit_refresh_hot(Env& env, Result& res) {
  // a row-hit stream on bank 0 while the others idle, at the hot rate
  env.temp_fn = [](uint64_t) { return uint8_t(255); };
  RandomTraffic hits;
  hits.banks = {0};
  hits.rows_per_bank = 1;
  hits.write_frac = 0.3;
  env.traffic = hits;
  env.enq_prob = 1.0;
  int min_owed = 0, max_owed = 0;
  uint64_t bank0_refresh = 0;
  env.hook = [&](Env& e) {
    for (int b = 0; b < 16; b++) {
      min_owed = std::min(min_owed, e.model().owed(b));
      max_owed = std::max(max_owed, e.model().owed(b));
    }
    if (e.out_row.valid && (e.out_row.op == HBM_ROW_REFAB || (e.out_row.op == HBM_ROW_REFPB && e.out_row.bank == 0)))
      bank0_refresh++;
  };
  env.run_until([&] { return env.ticks >= 40; }, 40 * 790 + 2000, "40 hot ticks");
  env.hook = nullptr;
  env.drain();
  if (!env.failed && !env.hot()) env.fail("stack never became hot");
  if (!env.failed && bank0_refresh == 0) env.fail("bank 0 never refreshed under the row-hit stream");
  res.info = "owed " + std::to_string(min_owed) + ".." + std::to_string(max_owed) + ", bank 0 refreshed " +
             std::to_string(bank0_refresh) + " times";
}

void test_hot_at_postpone_limit(Env& env, Result& res) {
  // Grants held off keep a request queued on every bank the queue can cover, so no bank is idle and
  // every one of them reaches its postponement limit at the same tick. The stack turns hot at an
  // offset from that tick.
  env.trefi = 800;
  int limit = env.sched.postpone_limit;
  std::string reached;
  for (int offset = -2; offset <= 2 && !env.failed; offset++) {
    // queue the requests while the PHY is not ready, so no bank is pulled in first
    bool phy = false;
    env.phy_fn = [&](uint64_t) { return phy; };
    env.start();
    uint64_t hot_from = UINT64_MAX;
    env.temp_fn = [&](uint64_t n) { return uint8_t(n >= hot_from ? 255 : 100); };
    env.traffic = nullptr;
    env.rd_block = true;
    env.wr_block = true;
    int busy_banks = std::min(env.queue_depth, 16);
    for (int b = 0; b < busy_banks; b++) env.push(b % 2 == 1, b, 900 + b, b);
    if (!env.run(uint64_t(busy_banks + 4))) return;
    phy = true;

    uint64_t first = env.ticks;
    // the tick counter is held through the reset recovery first
    if (!env.run_until([&] { return env.ticks >= first + uint64_t(limit - 1); },
                       uint64_t(limit) * 810 + HbmTickModel::kRecoveryCycles, "the ticks before the limit"))
      return;
    uint64_t limit_tick = env.cycle + uint64_t(env.trefi - 1 - env.tick_counter());
    uint64_t hot_cycle = limit_tick + offset;
    hot_from = hot_cycle - 4;
    if (!env.run_until([&] { return env.cycle > limit_tick + 1; }, 2000, "the limit tick")) return;

    int at_limit = 0;
    for (int b = 0; b < busy_banks; b++) at_limit += env.model().owed(b) >= limit - (offset <= 0 ? 1 : 0);
    if (at_limit != busy_banks) {
      env.fail(std::to_string(busy_banks - at_limit) + " busy banks below the limit at the hot start (offset " +
               std::to_string(offset) + ", bank 0 owes " + std::to_string(env.model().owed(0)) + ")");
      return;
    }
    if (!env.run_until([&] { return env.cycle > hot_cycle + 1; }, 100, "the hot flag")) return;
    if (!env.hot()) {
      env.fail("hot flag not set 4 cycles after the temperature step");
      return;
    }
    reached += (reached.empty() ? "" : " ") + std::to_string(offset);

    // traffic at the hot rate
    env.rd_block = false;
    env.wr_block = false;
    RandomTraffic mix;
    mix.banks = all_banks();
    env.traffic = mix;
    env.enq_prob = 0.6;
    uint64_t hot_ticks = env.ticks;
    env.run_until([&] { return env.ticks >= hot_ticks + 12; }, 12 * 410 + 1000, "12 hot ticks");
    env.traffic = nullptr;
    env.drain();
    env.phy_fn = [](uint64_t) { return true; };
  }
  res.info = "hot offsets " + reached + " from the limit tick, " + std::to_string(env.cmd_refab) + " REFab in the last";
}

void test_queue_full(Env& env, Result& res) {
  // fill the queue with grants held off, then release and refill at full rate
  env.rd_block = true;
  env.wr_block = true;
  for (int i = 0; i < 3 * env.queue_depth; i++) env.push(i % 3 == 0, i % 16, 60 + i % 5, i % 16);
  env.run(400);
  if (env.failed) return;
  if (env.credits() != 0) env.fail("router still holds credits with the queue full");
  if (env.outstanding() != size_t(env.queue_depth)) env.fail("queue holds " + std::to_string(env.outstanding()));
  if (env.credits_back != 0) env.fail("credit returned while nothing could issue");
  if (env.failed) return;
  env.rd_block = false;
  env.wr_block = false;
  env.drain();
  RandomTraffic mix;
  mix.banks = all_banks();
  mix.hit_frac = 0.5;
  env.traffic = mix;
  env.enq_prob = 1.0;
  env.run(8000);
  env.drain();
  res.info = std::to_string(env.enqueued) + " requests";
}

void test_age_cap_rowhit(Env& env, Result& res) {
  // a row miss behind an endless row-hit stream to the same bank
  env.sched.age_cap = 64;
  env.direct_tick_fn = [](uint64_t) { return false; };
  env.start();
  env.push(false, 0, 100, 0);
  env.push(false, 0, 200, 1);
  RandomTraffic hits;
  hits.banks = {0};
  hits.rows_per_bank = 1;
  hits.salt = 100;
  hits.write_frac = 0.0;
  env.traffic = [&](Env& e, Request& r) {
    hits(e, r);
    r.row = 100;
    return true;
  };
  env.enq_prob = 1.0;
  uint64_t victim_cycle = 0;
  uint64_t hits_before = 0;
  int64_t victim_wait = -1;
  env.hook = [&](Env& e) {
    if (!e.issued || victim_cycle) return;
    if (e.issued->row == 200) {
      victim_cycle = e.cycle;
      victim_wait = e.issued_oldest_wait;
    } else {
      hits_before++;
    }
  };
  env.run_until([&] { return victim_cycle != 0; }, 4000, "the row miss to issue");
  env.hook = nullptr;
  int bound = env.sched.age_cap + env.service_margin(false);
  if (!env.failed && (victim_wait < 0 || victim_wait > bound))
    env.fail("row miss waited " + std::to_string(victim_wait) + " cycles as the oldest, bound " + std::to_string(bound));
  env.drain();
  res.info = "row miss issued after " + std::to_string(victim_wait) + " cycles as the oldest and " +
             std::to_string(hits_before) + " row hits";
}

void test_phy_gate(Env& env, Result& res) {
  // requests queued while the PHY is not ready, then drops under traffic
  bool phy = false;
  env.phy_fn = [&](uint64_t) { return phy; };
  env.start();
  for (int i = 0; i < 12; i++) env.push(i % 2 == 0, i, 20, i);
  env.run(600);
  phy = true;
  RandomTraffic mix;
  mix.banks = all_banks();
  env.traffic = mix;
  env.enq_prob = 0.6;
  for (int i = 0; i < 30 && !env.failed; i++) {
    env.run(uint64_t(env.pick(20, 400)));
    phy = false;
    env.run(uint64_t(env.pick(1, 50)));
    phy = true;
  }
  env.drain();
  res.info = std::to_string(env.stall_cycles) + " cycles with phy_ready low";
}

void random_test(Env& env, Result& res, uint64_t cycles) {
  env.run(cycles);
  env.drain();
  res.info = std::to_string(env.enqueued) + " requests, max wait " + std::to_string(env.max_wait) + " (" +
             env.max_wait_what + "), max as oldest " + std::to_string(env.max_oldest_wait) + ", longest idle " +
             std::to_string(env.max_idle_run) + ", " +
             std::to_string(env.cmd_refpb) + " REFpb, " + std::to_string(env.cmd_refab) + " REFab; " +
             order_text(env.order);
}

void test_rand_mix(Env& env, Result& res) {
  RandomTraffic mix;
  mix.banks = all_banks();
  mix.hit_frac = 0.3;
  env.traffic = mix;
  env.enq_prob = 0.5;
  env.withhold_prob = 0.2;
  random_test(env, res, 30000);
}

void test_rand_hits(Env& env, Result& res) {
  env.temp_fn = [](uint64_t) { return uint8_t(250); };
  RandomTraffic hits;
  hits.banks = {2, 3, 9};
  hits.rows_per_bank = 2;
  hits.hit_frac = 0.6;
  env.traffic = hits;
  env.enq_prob = 0.8;
  env.withhold_prob = 0.1;
  random_test(env, res, 40000);
}

void test_rand_lines(Env& env, Result& res) {
  RandomTraffic lines;
  lines.banks = {0, 4, 5, 12};
  lines.lines = 10;
  lines.write_frac = 0.5;
  env.traffic = lines;
  env.enq_prob = 0.7;
  env.withhold_prob = 0.3;
  random_test(env, res, 30000);
}

void test_rand_backpressure(Env& env, Result& res) {
  bool phy = true;
  env.phy_fn = [&](uint64_t) { return phy; };
  env.trefi = 400;
  env.start();
  RandomTraffic mix;
  mix.banks = all_banks();
  mix.hit_frac = 0.4;
  env.traffic = mix;
  env.enq_prob = 0.6;
  env.withhold_prob = 0.45;
  env.withhold_max_run = 6;
  env.near_full_prob = 0.1;
  env.foreign_pool_max = 10;
  env.hook = [&](Env& e) {
    if (phy && e.uniform() < 0.002) phy = false;
    else if (!phy && e.uniform() < 0.02) phy = true;
  };
  random_test(env, res, 30000);
}

void test_rand_writes(Env& env, Result& res) {
  RandomTraffic writes;
  writes.banks = all_banks();
  writes.hit_frac = 0.3;
  writes.write_frac = 0.75;
  env.traffic = writes;
  env.enq_prob = 0.7;
  env.foreign_pool_max = 12;
  env.withhold_prob = 0.2;
  random_test(env, res, 30000);
}

void test_near_full_reads(Env& env, Result& res) {
  RandomTraffic reads;
  reads.banks = all_banks();
  reads.write_frac = 0.0;
  env.traffic = reads;
  env.enq_prob = 0.3;
  env.near_full_prob = 1.0;
  random_test(env, res, 10000);
}

void test_near_full_war(Env& env, Result& res) {
  // pool_near_full held high while the only queued writes wait on older same-line reads
  env.near_full_prob = 1.0;
  int rounds = 0;
  for (int i = 0; i < 20 && !env.failed; i++) {
    int bank = i % 16;
    int row = 2000 + i;
    env.push(false, bank, row, 3);
    env.push(true, bank, row, 3);
    env.push(false, (bank + 5) % 16, row, 4);
    env.push(false, (bank + 9) % 16, row, 5);
    if (!env.drain()) return;
    rounds++;
  }
  res.info = std::to_string(rounds) + " rounds, longest idle " + std::to_string(env.max_idle_run);
}

void test_load_hot(Env& env, Result& res) {
  // the per-PC load of the bandwidth target, uniformly random lines, refresh at the hot rate
  env.temp_fn = [](uint64_t) { return uint8_t(255); };
  RandomTraffic uniform_lines;
  uniform_lines.banks = all_banks();
  uniform_lines.rows_per_bank = 32768;
  if (!env.wait_recovered()) return;
  env.traffic = uniform_lines;
  env.open_loop = true;
  env.enq_prob = 0.13;
  env.withhold_prob = 0.2;
  env.run(40000);
  size_t backlog = env.max_backlog;
  size_t end_backlog = env.backlog();
  env.open_loop = false;
  env.drain();
  std::vector<uint32_t> waits = env.read_waits;
  std::sort(waits.begin(), waits.end());
  uint64_t sum = 0;
  for (uint32_t w : waits) sum += w;
  // One forced refresh stops the PC for about tRFCpb + tRFCab + tRP + tRAS, so that many arrivals may queue up.
  const HbmTiming& t = env.timing;
  size_t allowed = size_t(0.13 * (t.rfcpb + t.rfcab + t.rp + t.ras + 16)) + size_t(2 * env.queue_depth);
  if (!env.failed && end_backlog > size_t(2 * env.queue_depth))
    env.fail("router backlog still " + std::to_string(end_backlog) + " after 40000 cycles at 0.13 lines per cycle");
  if (!env.failed && backlog > allowed)
    env.fail("router backlog reached " + std::to_string(backlog) + ", bound " + std::to_string(allowed));
  char text[160];
  std::snprintf(text, sizeof text, "%llu requests, max backlog %zu, read wait mean %.1f p99 %u cycles",
                (unsigned long long)env.enqueued, backlog, waits.empty() ? 0.0 : double(sum) / waits.size(),
                waits.empty() ? 0u : waits[waits.size() * 99 / 100]);
  res.info = text;
}

void test_rand_bursts(Env& env, Result& res) {
  // bursts at full rate with idle gaps in which idle banks can be refreshed
  env.trefi = 500;
  env.start();
  RandomTraffic mix;
  mix.banks = all_banks();
  mix.hit_frac = 0.4;
  env.traffic = mix;
  uint64_t phase_end = 0;
  bool busy = false;
  env.hook = [&](Env& e) {
    if (e.cycle < phase_end) return;
    busy = !busy;
    phase_end = e.cycle + uint64_t(busy ? e.pick(50, 400) : e.pick(100, 1500));
    e.enq_prob = busy ? 1.0 : 0.0;
  };
  random_test(env, res, 40000);
}

void test_rand_timing(Env& env, Result& res) {
  HbmTiming& t = env.timing;
  t.rcd = env.pick(2, 16);
  t.rp = env.pick(2, 16);
  t.ras = env.pick(4, 30);
  t.rc = env.pick(t.ras + t.rp, t.ras + t.rp + 10);
  t.rrd_s = env.pick(1, 4);
  t.rrd_l = env.pick(t.rrd_s, 6);
  t.faw = env.pick(4 * t.rrd_s, 30);
  t.ccd_s = env.pick(2, 3);
  t.ccd_l = env.pick(t.ccd_s, 6);
  t.wtr_s = env.pick(1, 6);
  t.wtr_l = env.pick(t.wtr_s, 10);
  t.rtw = env.pick(3, 12);
  t.wr = env.pick(3, 16);
  t.rtp = env.pick(2, 8);
  t.rfcpb = env.pick(20, 120);
  t.rfcab = env.pick(t.rfcpb, 300);
  t.rrefd = env.pick(2, 10);
  env.trefi = env.pick(std::max(600, 2 * (t.rfcab + 60)), 2000);
  env.sched.postpone_limit = env.pick(2, 8);
  env.sched.pullin_limit = env.pick(2, 8);
  env.sched.age_cap = env.pick(32, 1000);
  env.start();
  env.sched.write_high = env.pick(2, env.queue_depth);
  env.sched.write_low = env.pick(0, env.sched.write_high - 1);
  env.start();
  RandomTraffic mix;
  mix.banks = all_banks();
  mix.hit_frac = 0.3;
  env.traffic = mix;
  env.enq_prob = 0.5;
  env.withhold_prob = 0.2;
  random_test(env, res, 30000);
  res.info += ", trefi " + std::to_string(env.trefi) + ", limits " + std::to_string(env.sched.postpone_limit) + "/" +
              std::to_string(env.sched.pullin_limit);
}

void test_rand_thermal(Env& env, Result& res) {
  env.trefi = 600;
  env.start();
  int temperature = 180;
  env.temp_fn = [&](uint64_t) { return uint8_t(temperature); };
  env.hook = [&](Env& e) {
    if (e.uniform() < 0.01) temperature = std::max(150, std::min(230, temperature + e.pick(-3, 3)));
  };
  RandomTraffic mix;
  mix.banks = all_banks();
  mix.hit_frac = 0.5;
  env.traffic = mix;
  env.enq_prob = 0.5;
  random_test(env, res, 40000);
}

void test_rand_reset(Env& env, Result& res) {
  RandomTraffic mix;
  mix.banks = all_banks();
  mix.hit_frac = 0.3;
  env.traffic = mix;
  env.enq_prob = 0.6;
  env.withhold_prob = 0.2;
  for (int i = 0; i < 4 && !env.failed; i++) {
    env.run(uint64_t(env.pick(2000, 6000)));
    if (env.failed) break;
    env.reset_now(env.pick(1, 4));
  }
  random_test(env, res, 5000);
  res.info += ", " + std::to_string(env.resets) + " resets";
}

void test_refpb_pacing(Env& env, Result& res) {
  // Light traffic leaves most banks idle, so every tick makes most of them owe a refresh at once.
  // Refreshes are paced at one per trefi/16 cycles (trefi/32 hot) with at most two saved up, so no
  // more than 2 + ceil(tRFCpb / pace) banks of the PC can be inside tRFCpb together.
  RandomTraffic light;
  light.banks = all_banks();
  light.rows_per_bank = 64;
  env.traffic = light;
  env.enq_prob = 0.03;
  std::array<int64_t, 16> refreshed;
  refreshed.fill(INT64_MIN / 4);
  int worst[2] = {0, 0};
  bool hot_phase = false;
  env.temp_fn = [&](uint64_t) { return uint8_t(hot_phase ? 255 : 100); };
  env.hook = [&](Env& e) {
    const int64_t t = int64_t(e.cycle);
    if (e.out_row.valid && e.out_row.op == HBM_ROW_REFPB) refreshed[e.out_row.bank] = t;
    int busy = 0;
    for (int b = 0; b < 16; b++) busy += t - refreshed[b] < e.timing.rfcpb;
    int& w = worst[e.hot() ? 1 : 0];
    w = std::max(w, busy);
  };
  if (!env.run(12 * uint64_t(env.trefi))) return;
  hot_phase = true;
  if (!env.run(24 * uint64_t(env.trefi / 2))) return;
  env.hook = nullptr;
  env.drain();
  int bound[2];
  for (int hot = 0; hot < 2; hot++) {
    int pace = (hot ? env.trefi / 2 : env.trefi) / 16;
    bound[hot] = 2 + (env.timing.rfcpb + pace - 1) / pace;
    if (!env.failed && worst[hot] > bound[hot])
      env.fail(std::to_string(worst[hot]) + " banks inside tRFCpb at once" + (hot ? " while hot" : "") + ", bound " +
               std::to_string(bound[hot]));
  }
  res.info = "at most " + std::to_string(worst[0]) + " banks refreshing at once (bound " + std::to_string(bound[0]) +
             "), " + std::to_string(worst[1]) + " while hot (bound " + std::to_string(bound[1]) + "), " +
             std::to_string(env.cmd_refpb) + " REFpb, " + std::to_string(env.cmd_refab) + " REFab";
}

void test_reset_recovery(Env& env, Result& res) {
  // A block reset with banks open or a REFpb under way, then requests to those banks at once. The
  // HBM keeps its state across the reset, so the first ACT must wait for the recovery PREA.
  RandomTraffic mix;
  mix.banks = all_banks();
  mix.hit_frac = 0.5;
  env.traffic = mix;
  env.enq_prob = 0.6;
  int open_at_reset = 0, refreshing_at_reset = 0;
  for (int round = 0; round < 8 && !env.failed; round++) {
    env.run(uint64_t(env.pick(300, 1500)));
    int target = -1;
    if (round % 2 == 1) {
      // reset a few cycles after a REFpb
      int64_t refpb_bank = -1;
      uint64_t due = 0;
      env.hook = [&](Env& e) {
        if (refpb_bank < 0 && e.out_row.valid && e.out_row.op == HBM_ROW_REFPB) {
          refpb_bank = e.out_row.bank;
          due = e.cycle + uint64_t(e.pick(1, 6));
        }
      };
      env.run_until([&] { return refpb_bank >= 0 && env.cycle >= due; }, 20000, "a REFpb before the reset");
      env.hook = nullptr;
      target = int(refpb_bank);
      refreshing_at_reset++;
    }
    if (env.failed) break;
    std::vector<int> open_banks;
    for (int b = 0; b < 16; b++) {
      if (env.model().bank_open(b)) open_banks.push_back(b);
    }
    open_at_reset += int(open_banks.size());
    env.reset_now(env.pick(1, 4));
    if (target >= 0) env.push(false, target, 7000 + round, round % 16);
    for (int b : open_banks) env.push(env.uniform() < 0.3, b, 5000 + round, (b + round) % 16);
  }
  env.traffic = nullptr;
  env.drain();
  res.info = std::to_string(env.resets) + " resets with " + std::to_string(open_at_reset) + " banks open and " +
             std::to_string(refreshing_at_reset) + " inside tRFCpb";
}

// ROW RULES
// Commands seen by a directed test, with the request of every column command.
struct CommandLog {
  struct Entry {
    uint64_t cycle;
    bool column;
    int op;  // row op, or 1 for WR and 0 for RD
    int bank, row;
    uint64_t seq;
  };
  std::vector<Entry> entries;

  void take(const Env& e) {
    if (e.out_row.valid) entries.push_back({e.cycle, false, e.out_row.op, e.out_row.bank, e.out_row.row, 0});
    if (e.issued) entries.push_back({e.cycle, true, int(e.issued->write), e.issued->bank, e.issued->row, e.issued->seq});
  }

  bool seen(int op, int bank, int row, uint64_t from) const {
    for (const Entry& x : entries) {
      if (x.column || x.cycle < from || x.op != op) continue;
      if (op == HBM_ROW_PREA || op == HBM_ROW_REFAB || (x.bank == bank && (op != HBM_ROW_ACT || x.row == row))) return true;
    }
    return false;
  }

  uint64_t served(uint64_t seq) const {
    for (const Entry& x : entries) {
      if (x.column && x.seq == seq) return x.cycle;
    }
    return UINT64_MAX;
  }

  // Row commands to the bank within [from, to], as A (ACT), P (PRE), p (PREA), R (REFpb) and F (REFab).
  std::string rows(int bank, uint64_t from, uint64_t to) const {
    std::string text;
    for (const Entry& x : entries) {
      if (x.column || x.cycle < from || x.cycle > to) continue;
      if (x.op == HBM_ROW_PREA || x.op == HBM_ROW_REFAB || x.bank == bank) text += "?APpRF"[x.op < 6 ? x.op : 0];
    }
    return text;
  }

  // Column order of the listed requests.
  std::vector<uint64_t> order(const std::vector<uint64_t>& seqs) const {
    std::vector<uint64_t> out;
    for (const Entry& x : entries) {
      if (x.column && std::find(seqs.begin(), seqs.end(), x.seq) != seqs.end()) out.push_back(x.seq);
    }
    return out;
  }
};

std::string seq_list(const std::vector<uint64_t>& seqs) {
  std::string text;
  for (uint64_t s : seqs) text += (text.empty() ? "" : " ") + std::to_string(s);
  return text;
}

// Requests in the queue, for a wait on the router.
bool wait_queued(Env& env, size_t count) {
  return env.run_until([&] { return env.outstanding() >= count && env.backlog() == 0; }, 200, "the requests to be queued");
}

void test_open_row_lone(Env& env, Result& res) {
  // A lone read to a row left open, and then reads to the open row behind an older miss to the
  // bank, queued while the PHY is down. Refresh is off, so only the queue closes a bank.
  bool phy = true;
  env.phy_fn = [&](uint64_t) { return phy; };
  env.sched.age_cap = 1023;
  env.sched.ref_enable = false;
  env.start();
  CommandLog log;
  env.hook = [&](Env& e) { log.take(e); };
  if (!env.wait_recovered()) return;

  int reopened = 0;
  for (int round = 0; round < 4 && !env.failed; round++) {
    const int bank = (3 + 5 * round) % 16;
    const int row = 400 + round;
    env.push(false, bank, row, 15);
    if (!env.drain()) return;
    if (env.model().open_row(bank) != row) {
      env.fail("bank " + std::to_string(bank) + " did not stay open at row " + std::to_string(row) + " after its read");
      return;
    }
    const uint64_t from = env.cycle;
    env.push(round % 2 == 1, bank, row, round);
    if (!env.drain()) return;
    if (!log.rows(bank, from, env.cycle).empty()) reopened++;
  }
  if (!env.failed && reopened)
    env.fail(std::to_string(reopened) + " of 4 lone requests to the open row had a row command to their bank");

  const int bank = 9, open = 500, other = 501;
  env.push(false, bank, open, 15);
  if (!env.drain()) return;
  phy = false;
  env.run(4);
  const uint64_t miss = env.next_seq();
  env.push(false, bank, other, 0);
  std::vector<uint64_t> hits;
  for (int i = 0; i < env.queue_depth - 1; i++) {
    hits.push_back(env.next_seq() + 1 + uint64_t(i));
    env.push(false, bank, open, i);
  }
  if (!wait_queued(env, size_t(env.queue_depth))) return;
  env.run(20);
  const uint64_t from = env.cycle;
  phy = true;
  if (!env.drain()) return;
  std::vector<uint64_t> expected = hits;
  expected.push_back(miss);
  const std::vector<uint64_t> seen = log.order(expected);
  if (!env.failed && seen != expected)
    env.fail("hits behind an older miss: column order " + seq_list(seen) + ", expected " + seq_list(expected));
  const std::string rows = log.rows(bank, from, log.served(miss));
  if (!env.failed && rows != "PA") env.fail("row commands to the bank until the miss issued " + rows + ", expected PA");
  res.info = std::to_string(reopened) + " of 4 lone requests reopened their row; " + order_text(env.order);
}

void test_rcd_lowered(Env& env, Result& res) {
  // TIM_RCD lowered while the PHY is down and a bank is within tRCD of its ACT. Each round writes
  // it one cycle later after the ACT, past the cycle the old value ends. Refresh is off, so no PREA
  // closes a bank that never leaves tRCD, and its read must still issue.
  bool phy = true;
  env.phy_fn = [&](uint64_t) { return phy; };
  env.sched.ref_enable = false;
  const int high = 40;
  const int low = HbmTiming::defaults().rcd;
  env.timing.rcd = high;
  env.start();
  if (!env.wait_recovered()) return;

  int bank = 0;
  uint64_t seq = 0;
  int64_t act_cycle = -1;
  int64_t rd_cycle = -1;
  env.hook = [&](Env& e) {
    if (e.out_row.valid && e.out_row.op == HBM_ROW_ACT && e.out_row.bank == bank && act_cycle < 0) {
      act_cycle = int64_t(e.cycle);
      phy = false;
    }
    if (e.issued && e.issued->seq == seq) rd_cycle = int64_t(e.cycle);
  };

  int shortest = INT32_MAX;
  int longest = 0;
  int rounds = 0;
  for (int delay = 0; delay <= high && !env.failed; delay++) {
    bank = (5 * delay) % 16;
    seq = env.next_seq();
    act_cycle = rd_cycle = -1;
    env.push(false, bank, 700 + delay, delay % 16);
    if (!env.run_until([&] { return act_cycle >= 0; }, 500, "the ACT of round " + std::to_string(delay))) return;

    // WRITE WHILE THE PHY IS DOWN
    env.run(uint64_t(delay));
    env.timing.rcd = low;
    env.reprogram();
    env.run(3);
    phy = true;
    if (!env.run_until([&] { return rd_cycle >= 0; }, 2000,
                       "the read of round " + std::to_string(delay) + " after TIM_RCD was lowered"))
      return;
    const int spacing = int(rd_cycle - act_cycle);
    if (spacing < low) {
      env.fail("round " + std::to_string(delay) + ": RD " + std::to_string(spacing) + " cycles after its ACT, below " +
               std::to_string(low));
      return;
    }
    shortest = std::min(shortest, spacing);
    longest = std::max(longest, spacing);
    rounds++;

    // RAISE AGAIN WITH NOTHING IN FLIGHT
    if (!env.drain()) return;
    phy = false;
    env.run(2);
    env.timing.rcd = high;
    env.reprogram();
    env.run(3);
    phy = true;
  }
  env.hook = nullptr;
  if (!env.drain()) return;
  res.info = std::to_string(rounds) + " rounds, ACT to RD " + std::to_string(shortest) + " to " +
             std::to_string(longest) + " cycles";
}

void test_rcd_raised(Env& env, Result& res) {
  // TIM_RCD raised while the PHY is down and a bank is within the old tRCD of its ACT. A tick then
  // forces a refresh, whose PREA closes the bank before the new tRCD ends, and the read reopens it.
  // The new ACT must wait the new tRCD in full, whatever the earlier ACT of the bank still holds.
  bool phy = true;
  bool tick = false;
  env.phy_fn = [&](uint64_t) { return phy; };
  env.direct_tick_fn = [&](uint64_t) {
    const bool now = tick;
    tick = false;
    return now;
  };
  HbmTiming& t = env.timing;
  const int low = 6;
  const int high = 60;
  t.rcd = low;
  t.rp = 2;
  t.ras = 6;
  t.rc = 8;
  t.rfcpb = 4;
  t.rfcab = 4;
  env.trefi = 60000;
  env.sched.postpone_limit = 1;
  env.sched.pullin_limit = 1;
  env.start();
  if (!env.wait_recovered()) return;

  int bank = 0;
  uint64_t seq = 0;
  std::vector<int64_t> acts;
  int64_t rd_cycle = -1;
  env.hook = [&](Env& e) {
    if (e.out_row.valid && e.out_row.op == HBM_ROW_ACT && e.out_row.bank == bank) {
      if (acts.empty()) phy = false;
      acts.push_back(int64_t(e.cycle));
    }
    if (e.issued && e.issued->seq == seq) rd_cycle = int64_t(e.cycle);
  };

  int shortest = INT32_MAX;
  int rounds = 0;
  for (int round = 0; round < 4 && !env.failed; round++) {
    bank = (7 * round + 3) % 16;
    seq = env.next_seq();
    acts.clear();
    rd_cycle = -1;
    env.push(false, bank, 900 + round, round);
    if (!env.run_until([&] { return !acts.empty(); }, 500, "the first ACT of round " + std::to_string(round))) return;

    // RAISE AND FORCE A REFRESH
    env.timing.rcd = high;
    env.reprogram();
    env.run(2);
    phy = true;
    tick = true;
    if (!env.run_until([&] { return rd_cycle >= 0; }, 2000, "the read of round " + std::to_string(round))) return;
    if (acts.size() != 2) {
      env.fail("round " + std::to_string(round) + ": " + std::to_string(acts.size()) +
               " ACTs to the bank before its read, expected the first and one after the forced refresh");
      return;
    }
    const int spacing = int(rd_cycle - acts.back());
    if (spacing < high) {
      env.fail("round " + std::to_string(round) + ": RD " + std::to_string(spacing) +
               " cycles after the ACT that followed the raise, below " + std::to_string(high));
      return;
    }
    shortest = std::min(shortest, spacing);
    rounds++;

    // LOWER AGAIN WITH NOTHING IN FLIGHT
    if (!env.drain()) return;
    phy = false;
    env.run(2);
    env.timing.rcd = low;
    env.reprogram();
    env.run(3);
    phy = true;
  }
  env.hook = nullptr;
  if (!env.drain()) return;
  res.info = std::to_string(rounds) + " rounds, " + std::to_string(env.cmd_refab) + " REFab, shortest ACT to RD " +
             std::to_string(shortest) + " cycles";
}

// TIMING WRITES UNDER TRAFFIC
enum RetimeStart { kStartAct, kStartPre, kStartRd, kStartWr, kStartRefpb, kStartRefab };

struct RetimeKind {
  const char* reg;
  int HbmTiming::*field;
  int low, high;  // range of the values written
  int extra;      // cycles the spacing adds to the register value
  std::vector<RetimeStart> starts;
  bool follow;  // queue a miss to the bank of the start command
  std::function<void(Env&, RandomTraffic&)> setup;
  bool lone_write = false;  // traffic of one direction, and one request of the other at each write
};

const int kRetimeWrites = 64;
const int kRetimeLanded = 12;  // per direction
const int kRetimeMixWrites = 300;
const int kRetimeMixLanded = 60;  // of all writes

// Bank of a command on the bus this cycle that starts a spacing of the kind, 16 for PREA and
// REFab, or -1.
int retime_start(const Env& e, const std::vector<RetimeStart>& starts) {
  const bool row = e.out_row.valid;
  const bool col = e.out_col.valid;
  for (RetimeStart start : starts) {
    if (start == kStartAct && row && e.out_row.op == HBM_ROW_ACT) return e.out_row.bank;
    if (start == kStartPre && row && e.out_row.op == HBM_ROW_PRE) return e.out_row.bank;
    if (start == kStartPre && row && e.out_row.op == HBM_ROW_PREA) return 16;
    if (start == kStartRd && col && !e.out_col.write) return e.out_col.bank;
    if (start == kStartWr && col && e.out_col.write) return e.out_col.bank;
    if (start == kStartRefpb && row && e.out_row.op == HBM_ROW_REFPB) return e.out_row.bank;
    if (start == kStartRefab && row && e.out_row.op == HBM_ROW_REFAB) return 16;
  }
  return -1;
}

std::vector<RetimeKind> retime_kinds() {
  const std::vector<int> one_per_group = {0, 4, 8, 12};
  const std::vector<int> one_group = {0, 1, 2, 3};
  const int write_extra = HbmTiming::defaults().wl + 2;
  // Misses only, so the ACTs run back to back.
  auto misses = [](const std::vector<int>& banks) {
    return [banks](Env& e, RandomTraffic& mix) {
      mix.banks = banks;
      mix.rows_per_bank = 8;
      e.enq_prob = 0.8;
    };
  };
  // Open rows only, so the column commands run back to back.
  auto open_rows = [](const std::vector<int>& banks, double writes) {
    return [banks, writes](Env& e, RandomTraffic& mix) {
      mix.banks = banks;
      mix.rows_per_bank = 1;
      mix.write_frac = writes;
      e.enq_prob = 0.8;
    };
  };
  return {
      {"rcd", &HbmTiming::rcd, 8, 40, 0, {kStartAct}, false, [](Env&, RandomTraffic& mix) { mix.hit_frac = 0.2; }},
      {"rp", &HbmTiming::rp, 8, 40, 0, {kStartPre}, false, nullptr},
      // tRC - tRP stays below tRAS, so tRAS alone holds the PRE
      {"ras", &HbmTiming::ras, 10, 50, 0, {kStartAct}, true, [](Env& e, RandomTraffic&) { e.timing.rc = 8; }},
      {"rc", &HbmTiming::rc, 14, 60, 0, {kStartAct}, true,
       [](Env& e, RandomTraffic&) {
         e.timing.ras = 6;
         e.timing.rp = 4;
       }},
      {"rrd_s", &HbmTiming::rrd_s, 6, 40, 0, {kStartAct}, false, misses(one_per_group)},
      {"rrd_l", &HbmTiming::rrd_l, 6, 40, 0, {kStartAct}, false, misses(one_group)},
      {"faw", &HbmTiming::faw, 12, 60, 0, {kStartAct}, false, misses(all_banks())},
      // The long tCCD_L sends the next column command to another group.
      {"ccd_s", &HbmTiming::ccd_s, 6, 40, 0, {kStartRd, kStartWr}, false,
       [open_rows, one_per_group](Env& e, RandomTraffic& mix) {
         open_rows(one_per_group, 1.0 / 3.0)(e, mix);
         e.timing.ccd_l = 40;
       }},
      {"ccd_l", &HbmTiming::ccd_l, 6, 40, 0, {kStartRd, kStartWr}, false, open_rows(one_group, 1.0 / 3.0)},
      // Reads only, and one write at each register write, which a short age cap sends soon.
      {"wtr_s", &HbmTiming::wtr_s, 4, 50, write_extra, {kStartWr}, false,
       [open_rows, one_per_group](Env& e, RandomTraffic& mix) {
         open_rows(one_per_group, 0.0)(e, mix);
         e.timing.wtr_l = 57;
         e.sched.age_cap = 32;
       },
       true},
      {"wtr_l", &HbmTiming::wtr_l, 4, 50, write_extra, {kStartWr}, false,
       [open_rows, one_group](Env& e, RandomTraffic& mix) {
         open_rows(one_group, 0.0)(e, mix);
         e.sched.age_cap = 32;
       },
       true},
      // Writes only, and one read at each register write, which a short age cap sends soon.
      {"rtw", &HbmTiming::rtw, 8, 50, 0, {kStartRd}, false,
       [open_rows](Env& e, RandomTraffic& mix) {
         open_rows(all_banks(), 1.0)(e, mix);
         e.sched.age_cap = 32;
       },
       true},
      {"wr", &HbmTiming::wr, 4, 50, write_extra, {kStartWr}, true,
       [](Env&, RandomTraffic& mix) {
         mix.hit_frac = 0.3;
         mix.write_frac = 0.5;
       }},
      // tRAS and tRC - tRP end before the RD can come, so tRTP holds the PRE
      {"rtp", &HbmTiming::rtp, 6, 50, 0, {kStartRd}, true,
       [](Env& e, RandomTraffic& mix) {
         mix.rows_per_bank = 64;
         e.timing.ras = 6;
         e.timing.rc = 8;
         e.timing.rp = 2;
       }},
      // tRREFD inside the range, so writes take tRFCpb both above and below it
      {"rfcpb", &HbmTiming::rfcpb, 20, 200, 0, {kStartRefpb}, true,
       [](Env& e, RandomTraffic&) {
         e.trefi = 640;
         e.timing.rrefd = 60;
         e.enq_prob = 0.2;
       }},
      // With both limits at 1 every tick forces a refresh.
      {"rfcab", &HbmTiming::rfcab, 20, 250, 0, {kStartRefab}, false,
       [](Env& e, RandomTraffic&) {
         e.trefi = 800;
         e.sched.postpone_limit = 1;
         e.sched.pullin_limit = 1;
       }},
      // A pace pulse every 20 cycles keeps the REFpbs close together. The short tRFCpb keeps the two
      // refresh timers from spacing them first.
      {"rrefd", &HbmTiming::rrefd, 8, 50, 0, {kStartRefpb}, true,
       [](Env& e, RandomTraffic&) {
         e.trefi = 320;
         e.timing.rfcpb = 20;
         e.enq_prob = 0.1;
       }},
  };
}

// Writes of the listed registers under traffic. Each write picks one of them, waits for a command
// that starts a spacing of that register, takes the PHY down from that cycle to the write and
// sometimes one cycle past it. The HBM model holds every spacing to the rule of Refused writes and
// counts the writes that landed inside a running spacing of their register. Each register must
// reach landed_min each way, and all of them together landed_total.
void retime_test(Env& env, Result& res, const std::vector<RetimeKind>& kinds, int writes_wanted, int landed_min,
                 int landed_total) {
  const size_t count = kinds.size();
  RandomTraffic mix;
  mix.banks = all_banks();
  env.enq_prob = 0.5;
  if (count == 1 && kinds[0].setup) kinds[0].setup(env, mix);
  for (const RetimeKind& kind : kinds) env.timing.*kind.field = env.pick(kind.low, kind.high);

  enum class Phase { gap, armed, down };
  Phase phase = Phase::gap;
  uint64_t phase_end = UINT64_MAX;
  int low_after = 0;
  bool phy = true;
  size_t chosen = 0;
  int writes = 0;
  std::vector<bool> raise(count);
  std::vector<int> raised(count), lowered(count);
  for (size_t i = 0; i < count; i++) raise[i] = env.uniform() < 0.5;

  // PHY DOWN AROUND THE WRITE
  env.phy_fn = [&](uint64_t n) {
    const RetimeKind& kind = kinds[chosen];
    if (phase == Phase::armed) {
      const int bank = retime_start(env, kind.starts);
      if (bank >= 0) {
        // Most writes take effect while the spacing still runs, the rest up to a few cycles after
        // it has ended.
        const int spacing = kind.extra + env.timing.*kind.field;
        phase = Phase::down;
        const int delay = env.uniform() < 0.75 ? env.pick(0, std::max(0, spacing - 4)) : env.pick(0, spacing + 2);
        phase_end = n + 1 + uint64_t(delay);
        if (kind.follow && bank < 16) env.push(env.uniform() < 0.3, bank, 30000 + writes % 2000, writes % 16);
      }
    }
    if (phase == Phase::down) {
      phy = n == phase_end && env.uniform() < 0.5;
    } else if (low_after > 0) {
      low_after--;
      phy = false;
    } else {
      phy = true;
    }
    return phy;
  };

  // The tick model restarts its count at every PHY drop, and the drops here come more often than
  // a tick period, so ticks are counted over the cycles with phy_ready high instead.
  int tick_count = 0;
  env.direct_tick_fn = [&](uint64_t) {
    if (!phy || env.recovering() || ++tick_count < env.trefi) return false;
    tick_count = 0;
    return true;
  };

  env.hook = [&](Env& e) {
    if (phase == Phase::gap && e.cycle >= phase_end && writes < writes_wanted) {
      phase = Phase::armed;
      chosen = size_t(e.pick(0, int(count) - 1));
      if (count == 1 && kinds[0].lone_write) {
        Request r{};
        mix(e, r);
        e.push(mix.write_frac < 0.5, r.bank, r.row, r.col);
      }
    }
    if (phase != Phase::down || e.cycle != phase_end) return;

    // WRITE
    const RetimeKind& kind = kinds[chosen];
    int& value = e.timing.*kind.field;
    const int old = value;
    if (old == kind.high) raise[chosen] = false;
    if (old == kind.low) raise[chosen] = true;
    value = raise[chosen] ? e.pick(old + 1, kind.high) : e.pick(kind.low, old - 1);
    e.reprogram();
    (raise[chosen] ? raised : lowered)[chosen]++;
    raise[chosen] = !raise[chosen];
    writes++;
    low_after = phy ? 0 : e.pick(0, 3);
    phase = Phase::gap;
    phase_end = e.cycle + uint64_t(e.pick(30, 150));
  };

  env.start();
  if (!env.wait_recovered()) return;
  env.traffic = mix;
  phase_end = env.cycle + 100;
  if (!env.run_until([&] { return writes >= writes_wanted; }, 1000000,
                     std::to_string(writes_wanted) + " timing writes"))
    return;
  if (!env.drain()) return;

  // LANDING COUNTS
  std::string text;
  std::string short_text;
  int landed = 0;
  for (size_t i = 0; i < count; i++) {
    const int up = env.model().landed(kinds[i].field, true);
    const int down = env.model().landed(kinds[i].field, false);
    landed += up + down;
    const std::string counts = std::to_string(up) + " of " + std::to_string(raised[i]) + " raised, " +
                               std::to_string(down) + " of " + std::to_string(lowered[i]) + " lowered";
    text += (text.empty() ? "" : "; ") + std::string("t") + kinds[i].reg + " " + counts;
    if (up < landed_min || down < landed_min)
      short_text += (short_text.empty() ? "" : "; ") + std::string("t") + kinds[i].reg + " " + counts;
  }
  if (env.model().retimes() != size_t(writes)) {
    env.fail("the HBM model saw " + std::to_string(env.model().retimes()) + " timing writes, the test made " +
             std::to_string(writes));
  } else if (!short_text.empty()) {
    env.fail("fewer than " + std::to_string(landed_min) + " writes each way landed inside a running spacing: " +
             short_text);
  } else if (landed < landed_total) {
    env.fail(std::to_string(landed) + " of " + std::to_string(writes) +
             " writes landed inside a running spacing, fewer than " + std::to_string(landed_total));
  }
  res.info = std::to_string(writes) + " writes, " + std::to_string(landed) + " landed inside a running spacing (" +
             text + "); " +
             std::to_string(env.enqueued) + " requests, " + std::to_string(env.cmd_refpb) + " REFpb, " +
             std::to_string(env.cmd_refab) + " REFab";
}

void test_retime_mix(Env& env, Result& res) {
  // Every register, in turn at random, under mixed traffic. A postponement limit of 2 leaves
  // REFpbs to the idle banks after each tick, which the TIM_RFCPB and TIM_RREFD writes wait for,
  // and forces a REFab for the banks still owing at the next tick, which the TIM_RFCAB writes
  // wait for.
  env.trefi = 640;
  env.sched.postpone_limit = 2;
  env.sched.pullin_limit = 1;
  retime_test(env, res, retime_kinds(), kRetimeMixWrites, 0, kRetimeMixLanded);
}

void test_retime_refpb_timer(Env& env, Result& res) {
  // TIM_RFCPB raised while two REFpbs hold the two refresh timers and the older one has just
  // passed its old tRFCpb. The PHY is down from before that point to the write and comes back with
  // it, so the next REFpb is decided with the old value and goes out as the new value takes effect.
  // A miss queued to the bank of the younger REFpb must still wait the old tRFCpb after it. Six
  // ticks at the start make every bank owe several refreshes, so each REFpb needs one pace credit.
  bool phy = true;
  int ticks_left = 6;
  env.phy_fn = [&](uint64_t) { return phy; };
  env.direct_tick_fn = [&](uint64_t n) {
    if (ticks_left == 0 || !phy || env.recovering() || n % 100 != 0) return false;
    ticks_left--;
    return true;
  };
  HbmTiming& t = env.timing;
  const int low = 60;
  const int high = 90;
  t.rfcpb = low;
  t.rrefd = 4;
  t.rfcab = 40;
  env.trefi = 64;
  env.sched.postpone_limit = 8;
  env.sched.pullin_limit = 1;
  env.start();
  if (!env.wait_recovered()) return;
  if (!env.run_until([&] { return ticks_left == 0; }, 2000, "the ticks")) return;

  std::vector<std::pair<int64_t, int>> refpbs;  // cycle and bank
  int64_t act_cycle = -1;
  int watch_bank = -1;
  env.hook = [&](Env& e) {
    if (e.out_row.valid && e.out_row.op == HBM_ROW_REFPB) refpbs.push_back({int64_t(e.cycle), e.out_row.bank});
    if (e.out_row.valid && e.out_row.op == HBM_ROW_ACT && e.out_row.bank == watch_bank && act_cycle < 0)
      act_cycle = int64_t(e.cycle);
  };
  auto reach = [&](int64_t when, const std::string& what) {
    return env.run_until([&] { return int64_t(env.cycle) >= when; }, 1000, what);
  };

  int rounds = 0;
  int aimed = 0;
  int shortest = INT32_MAX;
  for (int round = 0; round < 12 && !env.failed; round++) {
    const std::string name = " of round " + std::to_string(round);

    // OLDER REFPB, THEN THE YOUNGER ONE AFTER A PHY DROP
    refpbs.clear();
    if (!env.run_until([&] { return !refpbs.empty(); }, 2000, "the older REFpb" + name)) return;
    const int64_t older = refpbs[0].first;
    phy = false;
    if (!reach(older + 25, "the end of the first drop" + name)) return;
    phy = true;
    if (!env.run_until([&] { return refpbs.size() >= 2; }, 500, "the younger REFpb" + name)) return;
    const int64_t younger = refpbs[1].first;
    watch_bank = refpbs[1].second;
    act_cycle = -1;
    env.push(false, watch_bank, 700 + round, round);

    // PHY DOWN ACROSS THE END OF THE OLDER TRFCPB, UP WITH THE RAISE
    if (!reach(younger + 10, "the second drop" + name)) return;
    phy = false;
    const int64_t write = older + low + 17 + round % 3;
    if (!reach(write, "the write" + name)) return;
    t.rfcpb = high;
    env.reprogram();
    phy = true;
    if (!env.run_until([&] { return act_cycle >= 0; }, 2000, "the ACT" + name)) return;
    const int spacing = int(act_cycle - younger);
    if (spacing < low) {
      env.fail("round " + std::to_string(round) + ": ACT to bank " + std::to_string(watch_bank) + " " +
               std::to_string(spacing) + " cycles after its REFpb, below the old tRFCpb of " + std::to_string(low));
      return;
    }
    shortest = std::min(shortest, spacing);
    if (refpbs.size() >= 3 && refpbs[2].first == write + 1 && write + 1 < younger + low) aimed++;
    rounds++;

    // LOWER AGAIN WITH NOTHING IN FLIGHT
    watch_bank = -1;
    if (!env.drain()) return;
    phy = false;
    env.run(2);
    t.rfcpb = low;
    env.reprogram();
    env.run(3);
    phy = true;
  }
  env.hook = nullptr;
  if (!env.drain()) return;
  if (aimed < rounds / 2)
    env.fail("only " + std::to_string(aimed) + " of " + std::to_string(rounds) +
             " rounds had the next REFpb in the first cycle after the write");
  res.info = std::to_string(rounds) + " rounds, " + std::to_string(aimed) +
             " with the next REFpb in the first cycle after the write, shortest REFpb to ACT " +
             std::to_string(shortest) + " cycles";
}

// A root and members of one row of a bank. The root issues, a later close of the bank comes from
// the age cap or a forced refresh, and then the members must take one ACT of their row. From the
// root's column command to the last member's, the bank must see exactly the expected row commands.
bool check_group(Env& env, const CommandLog& log, int bank, int row, const std::vector<uint64_t>& members,
                 uint64_t from, const std::string& expected, const std::string& label) {
  uint64_t last = 0;
  for (uint64_t seq : members) {
    const uint64_t at = log.served(seq);
    if (at == UINT64_MAX) {
      env.fail(label + ": member seq " + std::to_string(seq) + " never issued");
      return false;
    }
    last = std::max(last, at);
  }
  std::string rows = log.rows(bank, from, last);
  int acts = 0;
  for (const CommandLog::Entry& x : log.entries) {
    if (!x.column && x.cycle >= from && x.cycle <= last && x.bank == bank && x.op == HBM_ROW_ACT && x.row == row) acts++;
  }
  if (acts != 1 || rows != expected) {
    env.fail(label + ": the members took " + std::to_string(acts) + " ACTs of their row, with row commands " + rows +
             " to the bank from the root to the last member (expected " + expected + ")");
    return false;
  }
  return true;
}

void test_row_group_refresh(Env& env, Result& res) {
  // A tick with a postponement limit of 1 starts a forced refresh while the members wait.
  env.sched.age_cap = 1023;
  env.sched.postpone_limit = 1;
  env.sched.pullin_limit = 1;
  uint64_t tick_at = UINT64_MAX;
  env.direct_tick_fn = [&](uint64_t n) { return n == tick_at; };
  env.start();
  CommandLog log;
  env.hook = [&](Env& e) { log.take(e); };
  if (!env.wait_recovered()) return;

  int rounds = 0;
  for (int round = 0; round < 3 && !env.failed; round++) {
    const int bank = (2 + 7 * round) % 16;
    const int row = 600 + round;
    const int count = std::min(5, env.queue_depth - 1);
    env.rd_block = true;
    env.wr_block = true;
    const uint64_t root = env.next_seq();
    env.push(false, bank, row, 0);
    const uint64_t opened = env.cycle;
    if (!env.run_until([&] { return log.seen(HBM_ROW_ACT, bank, row, opened); }, 400, "the root's ACT")) return;
    // sequence numbers are given at enqueue, in push order
    std::vector<uint64_t> members;
    for (int i = 1; i < count; i++) {
      members.push_back(env.next_seq() + uint64_t(i - 1));
      env.push(round == 2 && i % 2 == 0, bank, row, i);
    }
    if (!wait_queued(env, size_t(count))) return;
    env.run(8);
    env.rd_oneshot = true;
    const uint64_t before = env.issued_count;
    if (!env.run_until([&] { return env.issued_count > before; }, 200, "the root to issue")) return;
    if (log.served(root) == UINT64_MAX) {
      env.fail("round " + std::to_string(round) + ": a member issued before its root");
      return;
    }
    tick_at = env.cycle + 2;
    const uint64_t ticked = env.cycle;
    if (!env.run_until([&] { return log.seen(HBM_ROW_REFAB, 0, 0, ticked); }, 600, "the forced refresh")) return;
    env.rd_block = false;
    env.wr_block = false;
    if (!env.drain()) return;
    // PREA, REFab and one ACT
    if (!check_group(env, log, bank, row, members, log.served(root), "pFA", "round " + std::to_string(round))) return;
    rounds++;
  }
  res.info = std::to_string(rounds) + " groups after a forced refresh; " + order_text(env.order);
}

void test_row_group_aged(Env& env, Result& res) {
  // An aged miss of another row closes the bank after the root. The members are queued more than
  // H cycles after the miss, so they cannot be aged when it must be, and are aged before the grants
  // come back.
  env.sched.age_cap = 64;
  env.sched.ref_enable = false;
  env.start();
  CommandLog log;
  env.hook = [&](Env& e) { log.take(e); };
  if (!env.wait_recovered()) return;
  const int h = env.age_half();

  int rounds = 0;
  for (int round = 0; round < 3 && !env.failed; round++) {
    const int bank = (5 + 3 * round) % 16;
    const int row = 700 + round, other = 800 + round;
    const int count = std::min(4, env.queue_depth - 2);
    env.rd_block = true;
    env.wr_block = true;
    const uint64_t root = env.next_seq();
    const uint64_t miss = root + 1;
    const uint64_t start = env.cycle;
    env.push(false, bank, row, 0);
    env.push(false, bank, other, 0);
    if (!wait_queued(env, 2)) return;
    const uint64_t miss_enq = env.queued(miss)->enq_cycle;
    if (!env.run_until([&] { return log.seen(HBM_ROW_ACT, bank, row, start); }, 400, "the root's ACT")) return;
    if (!env.run_until([&] { return env.cycle >= miss_enq + uint64_t(h + kDecisionLag + 2); }, 400, "the member time"))
      return;
    std::vector<uint64_t> members;
    for (int i = 1; i <= count; i++) {
      members.push_back(env.next_seq() + uint64_t(i - 1));
      env.push(false, bank, row, i);
    }
    if (!wait_queued(env, size_t(count + 2))) return;
    const uint64_t last_enq = env.queued(members.back())->enq_cycle;
    env.rd_oneshot = true;
    uint64_t before = env.issued_count;
    if (!env.run_until([&] { return env.issued_count > before; }, 200, "the root to issue")) return;
    if (log.served(root) == UINT64_MAX) {
      env.fail("round " + std::to_string(round) + ": the root was not the first to issue");
      return;
    }
    const uint64_t root_done = env.cycle;
    if (!env.run_until([&] { return log.seen(HBM_ROW_ACT, bank, other, root_done); }, 400, "the aged miss's ACT"))
      return;
    env.rd_oneshot = true;
    before = env.issued_count;
    if (!env.run_until([&] { return env.issued_count > before; }, 200, "the aged miss to issue")) return;
    const uint64_t miss_done = log.served(miss);
    if (miss_done == UINT64_MAX) {
      env.fail("round " + std::to_string(round) + ": a member issued before the aged miss");
      return;
    }
    // every member must be aged when the grants come back
    if (!env.run_until([&] { return env.cycle >= last_enq + uint64_t(2 * h + 1 + 2 * kDecisionLag); }, 400,
                       "the members to be aged"))
      return;
    env.rd_block = false;
    env.wr_block = false;
    if (!env.drain()) return;
    // the miss's PRE and ACT, then the members' PRE and ACT
    if (!check_group(env, log, bank, row, members, log.served(root), "PAPA", "round " + std::to_string(round))) return;
    rounds++;
  }
  res.info = std::to_string(rounds) + " groups after an aged miss; " + order_text(env.order);
}

void test_aged_older_row(Env& env, Result& res) {
  // An older write to the row it opened waits for its grant while a younger read to another row of
  // the bank ages. The read may not close the row before the write has issued.
  env.sched.age_cap = 64;
  env.sched.ref_enable = false;
  env.start();
  CommandLog log;
  env.hook = [&](Env& e) { log.take(e); };
  if (!env.wait_recovered()) return;
  const int h = env.age_half();

  int rounds = 0;
  for (int round = 0; round < 4 && !env.failed; round++) {
    const int bank = (1 + 5 * round) % 16;
    const int row = 900 + round, other = 950 + round;
    env.wr_block = true;
    const uint64_t write = env.next_seq();
    const uint64_t read = write + 1;
    env.push(true, bank, row, round);
    env.push(false, bank, other, round);
    if (!wait_queued(env, 2)) return;
    const uint64_t read_enq = env.queued(read)->enq_cycle;
    const uint64_t hold = uint64_t(2 * h + 1 + 2 * kDecisionLag + 10 * round);
    if (!env.run_until([&] { return env.cycle >= read_enq + hold; }, 1000, "the hold")) return;
    env.wr_block = false;
    if (!env.drain()) return;
    const std::vector<uint64_t> seen = log.order({write, read});
    if (seen != std::vector<uint64_t>{write, read}) {
      env.fail("round " + std::to_string(round) + ": column order " + seq_list(seen) + ", expected the older write first");
      return;
    }
    rounds++;
  }
  res.info = std::to_string(rounds) + " rounds; " + order_text(env.order);
}

// OLDEST REQUEST BEHIND AGED TRAFFIC
// One request (the victim) waits behind a stream that keeps it from its command unless the queue
// serves its aged entries oldest first. Each case runs on an Env of its own, with the age cap and
// the tick source of the case. The service bound is held against every request and against the
// victim, which must also issue at all within the case's cycle limit. The bench's own bound check
// stops at its first miss, so it is off here and the same bound is checked from the waits.
struct VictimCase {
  int age_cap;
  bool ticks;
};

struct VictimStimulus {
  std::string label, tag;  // for the messages, and for the name that seeds the case
  std::function<void(Env&)> start;            // traffic and requests before the victim
  std::function<void(Env&)> push_victim;      // queues the victim
  std::function<bool(const Request&)> is_victim;
  uint64_t warmup;                            // cycles of the stream before the victim
};

std::string case_name(const VictimCase& c) {
  return "cap " + std::to_string(c.age_cap) + (c.ticks ? " ticks on" : " ticks off");
}

// Empty on a pass, else why the case failed. The wait of the victim as the oldest goes to wait.
std::string victim_run(const std::string& name, const std::vector<std::string>& plusargs, const VictimCase& c,
                       const VictimStimulus& stim, int64_t& wait) {
  Env inner(name, plusargs);
  inner.sched.age_cap = c.age_cap;
  if (c.ticks) {
    // A short tick period and a postponement limit of 2 bring a forced refresh of the busy banks
    // every 800 cycles, so a victim that only a forced refresh serves still issues within the run.
    inner.trefi = 400;
    inner.sched.postpone_limit = 2;
  } else {
    inner.direct_tick_fn = [](uint64_t) { return false; };
  }
  inner.progress_checks = false;
  inner.start();
  const uint64_t limit = 3000;
  const int victim_bound = c.age_cap + inner.service_margin(c.ticks);
  const uint64_t all_bound = uint64_t(c.age_cap + inner.service_margin());

  bool issued = false;
  wait = -1;
  inner.hook = [&](Env& e) {
    if (!issued && e.issued && stim.is_victim(*e.issued)) {
      issued = true;
      wait = e.issued_oldest_wait;
    }
  };
  stim.start(inner);
  inner.run(stim.warmup);
  if (!inner.failed) stim.push_victim(inner);
  const uint64_t pushed = inner.cycle;
  for (uint64_t i = 0; i < limit && !issued && inner.step(); i++) {
  }
  if (inner.failed) return inner.why;
  if (!issued)
    return "victim did not issue in the " + std::to_string(limit) + " cycles from cycle " + std::to_string(pushed);
  // A wait of -1 means the victim went before an older request, which the age order allows.
  if (wait > victim_bound)
    return "victim issued at cycle " + std::to_string(inner.cycle) + " after " + std::to_string(wait) +
           " cycles as the oldest, bound " + std::to_string(victim_bound);
  inner.run(1000);
  inner.drain();
  inner.finish();
  if (inner.failed) return inner.why;
  if (inner.max_oldest_wait > all_bound)
    return "a request waited " + std::to_string(inner.max_oldest_wait) + " cycles as the oldest, bound " +
           std::to_string(all_bound);
  return "";
}

void victim_test(Env& env, Result& res, const std::string& name, const std::vector<std::string>& plusargs,
                 const std::vector<VictimCase>& cases, const std::vector<VictimStimulus>& stimuli) {
  std::string failures, waits;
  for (const VictimStimulus& stim : stimuli) {
    for (const VictimCase& c : cases) {
      int64_t wait = -1;
      const std::string label = (stim.label.empty() ? "" : stim.label + ", ") + case_name(c);
      const std::string why = victim_run(name + stim.tag + "_" + std::to_string(c.age_cap) + (c.ticks ? "_ticks" : ""),
                                         plusargs, c, stim, wait);
      if (!why.empty()) failures += (failures.empty() ? "" : "; ") + label + ": " + why;
      waits += (waits.empty() ? "" : ", ") + label + " " + std::to_string(wait);
    }
  }
  if (!failures.empty()) env.fail(failures);
  res.info = "victim cycles as the oldest: " + waits;
}

std::vector<VictimCase> victim_cases(const std::vector<int>& caps) {
  std::vector<VictimCase> cases;
  for (bool ticks : {false, true}) {
    for (int cap : caps) cases.push_back({cap, ticks});
  }
  return cases;
}

// A row miss of bank 0 behind a stream of row hits to the same bank, as in sched_age_cap_rowhit.
// The first request and the miss are queued in the reset recovery or after it, which gives two
// phases of the stream against the age cap.
VictimStimulus rowhit_stimulus(bool in_recovery) {
  VictimStimulus stim;
  stim.label = in_recovery ? "queued in recovery" : "queued after recovery";
  stim.tag = in_recovery ? "_recovery" : "_live";
  stim.start = [in_recovery](Env& e) {
    if (!in_recovery) e.wait_recovered();
    e.push(false, 0, 100, 0);
    e.push(false, 0, 200, 1);
    e.traffic = [](Env& x, Request& r) {
      r.write = false;
      r.bank = 0;
      r.row = 100;
      r.col = x.pick(0, 15);
      return true;
    };
    e.enq_prob = 1.0;
    if (in_recovery) e.wait_recovered();
  };
  stim.push_victim = [](Env&) {};
  stim.is_victim = [](const Request& r) { return r.bank == 0 && r.row == 200; };
  stim.warmup = 0;
  return stim;
}

void test_age_cap_rowhit_low(Env& env, Result& res, const std::string& name, const std::vector<std::string>& plusargs) {
  // At these age caps the hits are aged as well. The miss is the oldest, so it must get its PRE
  // before the younger aged hits take the bank's column commands.
  victim_test(env, res, name, plusargs, victim_cases({8, 16, 32, 48}), {rowhit_stimulus(true), rowhit_stimulus(false)});
}

// A stream to banks 0, 4, 8 and 12 (one row each, one per bank group) in one direction, so a column
// command can go every tCCD_S, and one request of the other direction to bank 5 after it. The
// turnaround to the victim's direction never opens unless the queue holds the stream for it.
VictimStimulus turnaround_stimulus(bool victim_write) {
  VictimStimulus stim;
  stim.start = [victim_write](Env& e) {
    e.wait_recovered();
    e.traffic = [victim_write](Env& x, Request& r) {
      r.write = !victim_write;
      r.bank = 4 * x.pick(0, 3);
      r.row = 300 + r.bank;
      r.col = x.pick(0, 15);
      return true;
    };
    e.enq_prob = 1.0;
  };
  stim.push_victim = [victim_write](Env& e) { e.push(victim_write, 5, 77, 3); };
  stim.is_victim = [victim_write](const Request& r) { return r.write == victim_write && r.bank == 5; };
  stim.warmup = 400;
  return stim;
}

void test_aged_write_behind_reads(Env& env, Result& res, const std::string& name,
                                  const std::vector<std::string>& plusargs) {
  victim_test(env, res, name, plusargs, victim_cases({8, 16, 24}), {turnaround_stimulus(true)});
}

void test_aged_read_behind_writes(Env& env, Result& res, const std::string& name,
                                  const std::vector<std::string>& plusargs) {
  victim_test(env, res, name, plusargs, victim_cases({8, 16, 24}), {turnaround_stimulus(false)});
}

// IDLE ROW CLOSE
// First cycle at which the bank's own timing lets a PRE onto the row bus, from its last ACT and the
// column commands since.
int64_t first_pre_cycle(const CommandLog& log, const HbmTiming& t, int bank) {
  int64_t act = -1, rd = -1, wr = -1;
  for (const CommandLog::Entry& x : log.entries) {
    if (x.bank != bank) continue;
    if (!x.column && x.op == HBM_ROW_ACT) {
      act = int64_t(x.cycle);
      rd = wr = -1;
    } else if (x.column) {
      (x.op ? wr : rd) = int64_t(x.cycle);
    }
  }
  if (act < 0) return -1;
  int64_t at = act + std::max({t.ras, t.rc - t.rp, t.rcd});
  if (rd >= 0) at = std::max(at, rd + t.rtp);
  if (wr >= 0) at = std::max(at, wr + t.wl + 2 + t.wr);
  return at;
}

int64_t last_act(const CommandLog& log, int bank) {
  int64_t act = -1;
  for (const CommandLog::Entry& x : log.entries) {
    if (!x.column && x.op == HBM_ROW_ACT && x.bank == bank) act = int64_t(x.cycle);
  }
  return act;
}

// Cycle of the first PRE to the bank at or after from, -1 if none.
int64_t pre_seen(const CommandLog& log, int bank, uint64_t from) {
  for (const CommandLog::Entry& x : log.entries) {
    if (!x.column && x.op == HBM_ROW_PRE && x.bank == bank && x.cycle >= from) return int64_t(x.cycle);
  }
  return -1;
}

const int kQuietPreBound = 20;

struct RaceCase {
  int bank, row;
  bool write;  // the request that opens the bank
};

struct RaceRun {
  std::string why;  // empty when the run went through
  int64_t opened_col = -1;  // column command of the request that opened the bank
  int64_t pre = -1;         // first PRE to the bank after it
  int64_t first_pre = -1;   // first cycle its timing allowed one
  int64_t served = -1;      // column command of the hit
  std::string rows;         // row commands to the bank from the hit's enqueue to its column command
};

// Refresh is off and idle close on. A request opens the bank and issues, and a read to the same row
// is queued at cycle at, or never when at is negative. Every run of a case starts from the same
// seed, so it is the same as the others up to the cycle of its hit.
RaceRun race_run(const std::string& name, const std::vector<std::string>& plusargs, const RaceCase& c, int64_t at) {
  RaceRun out;
  Env env(name, plusargs);
  env.sched.ref_enable = false;
  env.sched.idle_close = true;
  env.start();
  CommandLog log;
  env.hook = [&](Env& e) { log.take(e); };
  const uint64_t opener = env.next_seq();
  const uint64_t hit = opener + 1;
  bool ok = env.wait_recovered();
  if (ok) env.push(c.write, c.bank, c.row, 0);
  ok = ok && env.run_until([&] { return log.served(opener) != UINT64_MAX; }, 400, "the request that opens the bank");
  if (ok) out.opened_col = int64_t(log.served(opener));
  if (ok && at >= 0) {
    if (at <= out.opened_col) {
      env.fail("hit cycle " + std::to_string(at) + " is not after the opening column command");
      ok = false;
    }
    ok = ok && env.run_until([&] { return int64_t(env.cycle) >= at; }, 400, "the hit's cycle");
    if (ok) env.push(false, c.bank, c.row, 5);
    ok = ok && env.run_until([&] { return log.served(hit) != UINT64_MAX; }, 400, "the hit to issue");
    if (ok) {
      out.served = int64_t(log.served(hit));
      out.rows = log.rows(c.bank, uint64_t(at), uint64_t(out.served));
    }
  }
  ok = ok && env.run_until([&] { return pre_seen(log, c.bank, uint64_t(out.opened_col)) >= 0; }, 400, "a PRE to the idle bank");
  if (ok) {
    out.pre = pre_seen(log, c.bank, uint64_t(out.opened_col));
    out.first_pre = first_pre_cycle(log, env.timing, c.bank);
    env.drain();
  }
  env.finish();
  if (env.failed) out.why = env.why;
  return out;
}

void test_idle_close_race(Env& env, Result& res, const std::string& name, const std::vector<std::string>& plusargs) {
  const std::vector<RaceCase> cases = {{0, 120, false}, {6, 121, true}, {11, 122, false}, {15, 123, true}};
  std::string failures, summary;
  int replays = 0;
  for (size_t i = 0; i < cases.size(); i++) {
    const RaceCase& c = cases[i];
    const std::string case_name = name + "_" + std::to_string(i);
    const std::string label = "bank " + std::to_string(c.bank) + (c.write ? " after a WR" : " after a RD");
    auto note = [&](const std::string& text) { failures += (failures.empty() ? "" : "; ") + label + ": " + text; };

    // the decision cycle from a run without the hit
    const RaceRun ref = race_run(case_name, plusargs, c, -1);
    if (!ref.why.empty()) {
      note("run without the hit: " + ref.why);
      continue;
    }
    const int64_t decision = ref.pre - 1;
    if (ref.pre > ref.first_pre + kQuietPreBound)
      note("idle PRE at cycle " + std::to_string(ref.pre) + ", more than " + std::to_string(kQuietPreBound) +
           " cycles after its timing allowed one at " + std::to_string(ref.first_pre));

    // the hit from the cycle after the opening column command to the cycle after the decision, and
    // one cycle later as a check that the runs agree
    for (int64_t at = ref.opened_col + 1; at <= ref.pre + 1; at++) {
      const RaceRun run = race_run(case_name, plusargs, c, at);
      replays++;
      const std::string where = "hit queued at cycle " + std::to_string(at) + ", idle PRE decided at " +
                                std::to_string(decision);
      if (!run.why.empty()) {
        note(where + ": " + run.why);
        continue;
      }
      const std::string expected = at <= decision ? "" : at == ref.pre ? "PA" : "A";
      const bool same_pre = at <= decision || run.pre == ref.pre;
      if (run.rows != expected || !same_pre)
        note(where + ": row commands to the bank until the hit issued '" + run.rows + "' with the PRE at cycle " +
             std::to_string(run.pre) + ", expected '" + expected + "' with the PRE at " + std::to_string(ref.pre));
    }
    summary += (summary.empty() ? "" : ", ") + label + " PRE " + std::to_string(ref.pre - ref.opened_col) +
               " cycles after the column command (" + std::to_string(ref.pre - ref.first_pre) + " after its timing allowed)";
  }
  if (!failures.empty()) env.fail(failures);
  res.info = std::to_string(replays) + " replays; " + summary;
}

// With refresh off, every bank that a lone request opened must be precharged within the bound of a
// quiet PC once the queue is empty, and with idle close off it must stay open.
void test_idle_close_quiet(Env& env, Result& res) {
  env.sched.ref_enable = false;
  env.sched.idle_close = true;
  env.start();
  CommandLog log;
  env.hook = [&](Env& e) { log.take(e); };
  if (!env.wait_recovered()) return;

  int64_t latest = INT64_MIN;  // latest PRE against its bound start
  int closed = 0;
  // Waits for the PRE of every listed bank. The bound counts from the later of the cycle its timing
  // first allows a PRE and the cycle after the last column command of the group.
  auto check_closed = [&](const std::vector<int>& banks, uint64_t quiet) {
    for (int bank : banks) {
      const int64_t first = first_pre_cycle(log, env.timing, bank);
      const int64_t start = std::max(first, int64_t(quiet));
      if (!env.run_until([&] { return !env.model().bank_open(bank) || int64_t(env.cycle) > start + kQuietPreBound; },
                         400, "the idle PRE"))
        return false;
      const int64_t pre = pre_seen(log, bank, uint64_t(last_act(log, bank)));
      if (pre < 0 || pre > start + kQuietPreBound) {
        env.fail("bank " + std::to_string(bank) + " still open " + std::to_string(kQuietPreBound) +
                 " cycles after cycle " + std::to_string(start) + ", its first PRE cycle with the queue empty");
        return false;
      }
      latest = std::max(latest, pre - start);
      closed++;
    }
    return true;
  };

  // one bank at a time
  for (int bank = 0; bank < 16 && !env.failed; bank++) {
    const uint64_t seq = env.next_seq();
    env.push(bank % 2 == 1, bank, 300 + bank, bank);
    if (!env.run_until([&] { return log.served(seq) != UINT64_MAX; }, 400, "a lone request")) return;
    if (!check_closed({bank}, log.served(seq) + 1)) return;
    env.run(uint64_t(env.pick(5, 40)));
  }

  // groups of banks opened together
  for (int size : {4, 8, 16}) {
    std::vector<int> banks = all_banks();
    for (int i = 15; i > 0; i--) std::swap(banks[size_t(i)], banks[size_t(env.pick(0, i))]);
    banks.resize(size_t(size));
    const uint64_t first = env.next_seq();
    for (int bank : banks) env.push(env.uniform() < 0.4, bank, 400 + size + bank, env.pick(0, 15));
    uint64_t last = 0;
    if (!env.run_until(
            [&] {
              for (uint64_t s = first; s < first + banks.size(); s++) {
                if (log.served(s) == UINT64_MAX) return false;
                last = std::max(last, log.served(s));
              }
              return true;
            },
            2000, "a group of lone requests"))
      return;
    if (!check_closed(banks, last + 1)) return;
    env.run(uint64_t(env.pick(20, 60)));
  }
  const uint64_t pres_on = env.model().precharges();

  // the same with idle close off, where nothing may close a bank
  env.sched.idle_close = false;
  env.start();
  log.entries.clear();
  if (!env.wait_recovered()) return;
  const size_t after_recovery = log.entries.size();
  for (int bank = 0; bank < 16 && !env.failed; bank++) {
    env.push(bank % 2 == 0, bank, 500 + bank, bank);
    if (!env.drain()) return;
    env.run(uint64_t(env.pick(20, 80)));
  }
  env.run(1000);
  int stayed = 0;
  for (int bank = 0; bank < 16; bank++) stayed += env.model().open_row(bank) == 500 + bank;
  int pres_off = 0;
  for (size_t i = after_recovery; i < log.entries.size(); i++) {
    const CommandLog::Entry& x = log.entries[i];
    pres_off += !x.column && (x.op == HBM_ROW_PRE || x.op == HBM_ROW_PREA);
  }
  if (!env.failed && (stayed != 16 || pres_off != 0))
    env.fail("idle close off: " + std::to_string(stayed) + " of 16 banks still open at their row, " +
             std::to_string(pres_off) + " PREs after the recovery");
  res.info = std::to_string(closed) + " idle banks closed, the latest " + std::to_string(latest) +
             " cycles after its bound start (bound " + std::to_string(kQuietPreBound) + "), " + std::to_string(pres_on) +
             " PREs with idle close on; with it off " + std::to_string(stayed) + " of 16 banks stayed open and " +
             std::to_string(pres_off) + " PREs";
}

struct TestCase {
  std::string name;
  TestFn fn;
};

// The DUT is programmed looser than the model on one rule at a time, so the model or the bench must flag it.
struct Skew {
  const char* rule;
  std::function<void(HbmTiming&, SchedConfig&)> apply;
  std::function<void(HbmTiming&)> model;
  const char* bench_text;  // a bench check that may see it before the model does
  std::function<void(Env&)> stimulus;  // traffic of its own, in place of the busy and idle phases
};

std::vector<Skew> skews() {
  auto shorter = [](int HbmTiming::*field, int by) {
    return [field, by](HbmTiming& t, SchedConfig&) { t.*field = std::max(1, t.*field - by); };
  };
  // Bank 0 always has a request queued, so it is never refreshed by a REFpb and its owed count
  // rises by one a tick until a forced refresh, whatever order the idle banks are taken in.
  auto bank0_busy = [](Env& e) {
    RandomTraffic stream;
    stream.banks = {0};
    stream.rows_per_bank = 1;
    stream.write_frac = 0.3;
    e.traffic = stream;
    e.enq_prob = 1.0;
    e.hook = nullptr;
  };
  return {
      {"tRCD", shorter(&HbmTiming::rcd, 3), nullptr, nullptr},
      {"tRP", shorter(&HbmTiming::rp, 3), nullptr, nullptr},
      {"tRAS", shorter(&HbmTiming::ras, 6), [](HbmTiming& t) { t.ras = 24; t.rc = 26; }, nullptr},
      {"tRC", shorter(&HbmTiming::rc, 10), [](HbmTiming& t) { t.rc = 34; }, nullptr},
      {"tRRD_S", shorter(&HbmTiming::rrd_s, 3), [](HbmTiming& t) { t.rrd_s = 4; t.rrd_l = 6; t.faw = 16; }, nullptr},
      {"tRRD_L", shorter(&HbmTiming::rrd_l, 4), [](HbmTiming& t) { t.rrd_l = 6; }, nullptr},
      {"tFAW", shorter(&HbmTiming::faw, 12), [](HbmTiming& t) { t.faw = 20; }, nullptr},
      {"tCCD_S", shorter(&HbmTiming::ccd_s, 2), [](HbmTiming& t) { t.ccd_s = 4; t.ccd_l = 5; }, nullptr},
      {"tCCD_L", shorter(&HbmTiming::ccd_l, 3), [](HbmTiming& t) { t.ccd_l = 6; }, nullptr},
      {"tWTR_S", shorter(&HbmTiming::wtr_s, 4), [](HbmTiming& t) { t.wtr_s = 6; t.wtr_l = 8; }, nullptr},
      {"tWTR_L", shorter(&HbmTiming::wtr_l, 4), [](HbmTiming& t) { t.wtr_l = 8; }, nullptr},
      {"tRTW", shorter(&HbmTiming::rtw, 4), [](HbmTiming& t) { t.rtw = 10; }, nullptr},
      {"tWR", shorter(&HbmTiming::wr, 4), nullptr, nullptr},
      {"tRTP", shorter(&HbmTiming::rtp, 3), [](HbmTiming& t) { t.rtp = 8; }, nullptr},
      {"tRFCpb", shorter(&HbmTiming::rfcpb, 20), nullptr, nullptr},
      // Forced refreshes come from a bank that is never idle, as for the postponement limit below.
      // A long tRREFD cannot keep the REFpbs out, because a value above 63 is used as 63.
      {"tRFCab", shorter(&HbmTiming::rfcab, 40), nullptr, nullptr, bank0_busy},
      // The REFpb after another goes to the next bank in pointer order, which the scan may reach up
      // to 16 cycles after tRREFD allows it, so the DUT is 20 cycles short. The short tRFCpb keeps
      // the two refresh timers from spacing the REFpbs first.
      {"tRREFD", shorter(&HbmTiming::rrefd, 20), [](HbmTiming& t) { t.rrefd = 40; t.rfcpb = 20; }, nullptr},
      {"postpone", [](HbmTiming&, SchedConfig& c) { c.postpone_limit += 3; }, nullptr, nullptr, bank0_busy},
      // Only every fourth tick reaches the PC while the pace runs at the tick model's rate, so the
      // pace gives about four times the REFpbs that the ticks ask for. Every idle bank is then pulled
      // in up to the limit, whatever the refresh order.
      {"pullin", [](HbmTiming&, SchedConfig& c) { c.pullin_limit += 3; }, nullptr, "one short of the pull-in limit",
       [](Env& e) {
         e.direct_tick_fn = [&e, count = 0](uint64_t) mutable { return e.model_tick_now && count++ % 4 == 0; };
       }},
  };
}

void test_max_spacing(Env& env, Result& res) {
  // Every spacing at the largest value the schedulers use (63, and 57 for tWR and tWTR, so that
  // WL + 2 + tWR fits). The command ages saturate at 63, so a rule that needs an age above its
  // spacing never clears and the PC stops.
  HbmTiming& t = env.timing;
  const int top = 63;
  const int write_top = top - t.wl - 2;
  t.rcd = t.rp = t.ras = t.rrd_s = t.rrd_l = t.faw = top;
  t.ccd_s = t.ccd_l = t.rtw = t.rtp = t.rrefd = top;
  t.rc = t.ras + t.rp;
  t.wtr_s = t.wtr_l = t.wr = write_top;
  env.start();
  RandomTraffic mix;
  mix.banks = all_banks();
  mix.hit_frac = 0.5;
  mix.write_frac = 0.5;
  env.traffic = mix;
  env.enq_prob = 0.3;
  random_test(env, res, 30000);
  if (!env.failed && (env.model().reads() < 100 || env.model().writes() < 100))
    env.fail("too few column commands at the largest spacings");
}

void test_register_sensitivity(Env& env, Result& res, const std::vector<std::string>& plusargs) {
  std::string silent;
  int caught = 0;
  std::vector<Skew> list = skews();
  for (const Skew& skew : list) {
    Env inner(std::string("sched_register_sensitivity_") + skew.rule, plusargs);
    if (skew.model) skew.model(inner.timing);
    inner.dut_skew = skew.apply;
    inner.trefi = 600;
    inner.start();
    inner.temp_fn = [](uint64_t) { return uint8_t(255); };
    RandomTraffic mix;
    mix.banks = all_banks();
    mix.hit_frac = 0.4;
    mix.rows_per_bank = 3;
    uint64_t phase_end = 0;
    bool busy = false;
    inner.hook = [&](Env& e) {
      if (e.cycle < phase_end) return;
      busy = !busy;
      phase_end = e.cycle + uint64_t(busy ? e.pick(200, 2000) : e.pick(100, 1500));
      e.enq_prob = busy ? 0.8 : 0.0;
    };
    inner.traffic = mix;
    // The DUT breaks a timing rule on purpose here, so the row rules are not held against it.
    inner.order_checks = false;
    if (skew.stimulus) skew.stimulus(inner);
    inner.run(30000);
    inner.finish();
    bool hit = inner.model().rule_count(skew.rule) > 0 ||
               (skew.bench_text && inner.why.find(skew.bench_text) != std::string::npos);
    if (hit) {
      caught++;
    } else {
      silent += std::string(silent.empty() ? "" : ", ") + skew.rule;
    }
  }
  if (!silent.empty()) env.fail("DUT programmed past the model on " + silent + " and nothing was flagged");
  res.info = std::to_string(caught) + " of " + std::to_string(list.size()) + " skewed rules flagged";
}

// Longest time from a tick to the REFab of the forced refresh that it starts, from the Refresh
// section of the interface specification. A tRP below 2 counts as 2.
int forced_refresh_time(const HbmTiming& t) {
  const int close = std::max({t.ras, t.rcd, t.wl + 2 + t.wr, t.rtp});
  return HbmPcModel::kBanks + 1 + std::max({t.rfcpb, t.rrefd, t.rc, std::max(t.rp, 2) + close});
}

struct ForcedProfile {
  const char* name;
  std::function<void(HbmTiming&)> set;
  std::vector<int HbmTiming::*> longer;  // each one cycle longer in a run of its own, past the bound
  double write_frac;
  double hit_frac;
  double other_frac;  // requests to the other banks, each to a new row
};

struct ForcedRun {
  bool broken = false;  // a bank owed more than its postponement limit
  std::string why;
  int longest = 0;  // cycles from a tick to the REFab that it armed
  int at_bound = 0;
  uint64_t refabs = 0;
  uint64_t ticks = 0;
};

// Bank 0 takes most requests and is never idle, so it alone reaches the postponement limit of 1 at
// every tick. The other banks are pulled in while idle and keep that lead, because every tick brings
// a forced REFab. Ticks come exactly one period apart, and the period is a multiple of 16, so that
// the scan of one bank per cycle reaches bank 0 last after every tick. The scan phase is taken from
// the bank of each REFpb.
ForcedRun forced_refresh_run(const std::string& name, const std::vector<std::string>& plusargs,
                             const ForcedProfile& profile, const HbmTiming& timing, int period,
                             uint64_t cycles) {
  const int banks = HbmPcModel::kBanks;
  Env inner(name, plusargs);
  inner.timing = timing;
  inner.trefi = 2 * period;
  inner.sched.postpone_limit = 1;
  inner.sched.pullin_limit = 4;
  inner.temp_fn = [](uint64_t) { return uint8_t(255); };
  // A forced refresh follows every tick, and near the bound it leaves little or no time for column
  // commands, so neither the service bound nor the watchdog applies.
  inner.progress_checks = false;
  // A run stops at its first failure, and these runs measure F, so the row rules are left to the
  // other tests.
  inner.order_checks = false;

  ForcedRun run;
  int64_t scan_zero = -1;  // a cycle in which the scan is at bank 0
  int64_t last_tick = -1;
  int64_t next_tick = -1;
  inner.direct_tick_fn = [&](uint64_t cycle) {
    const int64_t n = int64_t(cycle);
    if (next_tick < 0 && scan_zero >= 0) next_tick = n + period;
    if (next_tick < 0 || n < next_tick || (n - scan_zero) % banks != 0) return false;
    next_tick = n + period;
    return true;
  };
  inner.start();

  RandomTraffic stream;
  stream.banks = {0};
  stream.rows_per_bank = 2;
  stream.write_frac = profile.write_frac;
  stream.hit_frac = profile.hit_frac;
  int fresh_row = 0;
  inner.traffic = [&](Env& e, Request& r) {
    if (e.ticks >= 4 && e.uniform() < profile.other_frac) {
      r.write = e.uniform() < profile.write_frac;
      r.bank = e.pick(1, banks - 1);
      r.row = 1000 + fresh_row++ % 20000;
      r.col = e.pick(0, 15);
      return true;
    }
    return stream(e, r);
  };
  inner.enq_prob = 1.0;
  inner.withhold_prob = 0.1;
  inner.withhold_max_run = 2;

  const int bound = forced_refresh_time(timing);
  const int limit = inner.sched.postpone_limit;
  inner.hook = [&](Env& e) {
    const int64_t n = int64_t(e.cycle);
    if (e.out_row.valid && e.out_row.op == HBM_ROW_REFPB) scan_zero = n - 1 - e.out_row.bank;
    if (e.out_row.valid && e.out_row.op == HBM_ROW_REFAB && last_tick >= 0) {
      const int delay = int(n - last_tick);
      run.longest = std::max(run.longest, delay);
      run.at_bound += delay == bound;
      run.refabs++;
    }
    if (e.tick_now) last_tick = n;

    // OWED COUNT OF THE NEXT CYCLE
    // The tick of this cycle counts from the next cycle on, and so does a refresh on the bus now.
    // The HBM model counts the refresh from this cycle and allows two cycles of tick skew, so it
    // would pass a REFab up to three cycles late.
    for (int b = 0; b < banks && !run.broken; b++) {
      const int owed = e.model().owed(b) + (e.tick_now ? 1 : 0);
      if (owed > limit) {
        run.broken = true;
        e.fail("bank " + std::to_string(b) + " owes " + std::to_string(owed) + " refreshes from cycle " +
               std::to_string(n + 1) + ", limit " + std::to_string(limit));
      }
    }
  };

  // The queue may never drain here, so grants stop and the last data beats come in.
  inner.run(cycles);
  inner.traffic = nullptr;
  inner.rd_block = true;
  inner.wr_block = true;
  inner.run(32);
  inner.finish();
  run.why = inner.why;
  run.ticks = inner.ticks;
  return run;
}

void test_forced_refresh_time(Env& env, Result& res, const std::vector<std::string>& plusargs) {
  // Each profile but the last puts one term of the bound at 31 cycles, so the bound is 48 cycles, one
  // tick period. The last puts tRFCab at the period.
  std::vector<ForcedProfile> profiles = {
      {"twr", [](HbmTiming& t) { t.wr = 19; t.rfcpb = 12; t.rfcab = 16; }, {&HbmTiming::wr, &HbmTiming::rp}, 1.0, 0.95,
       0.0},
      {"rtp", [](HbmTiming& t) { t.rtp = 25; t.rfcpb = 12; t.rfcab = 16; }, {&HbmTiming::rtp}, 0.0, 0.95, 0.0},
      {"ras", [](HbmTiming& t) { t.ras = 25; t.rc = 31; t.rfcpb = 12; t.rfcab = 16; }, {&HbmTiming::ras}, 0.3, 0.9,
       0.5},
      {"rc", [](HbmTiming& t) { t.rc = 31; t.rfcpb = 12; t.rfcab = 16; }, {&HbmTiming::rc}, 0.3, 0.9, 0.5},
      {"rcd", [](HbmTiming& t) { t.rcd = 25; t.ras = 20; t.rc = 26; t.rfcpb = 12; t.rfcab = 16; }, {&HbmTiming::rcd},
       0.3, 0.9, 0.5},
      // Only a REFpb to bank 0 itself, in the cycle the scan finds it at the limit, takes the bound,
      // so no run past the bound is expected to fail.
      {"rfcpb", [](HbmTiming& t) { t.rfcpb = 31; t.rfcab = 20; }, {}, 0.3, 0.9, 0.2},
      // A tRFCab of one period still holds the limit, and leaves no cycle for column commands.
      {"rfcab", [](HbmTiming& t) { t.rfcpb = 12; t.rfcab = 48; }, {&HbmTiming::rfcab}, 0.3, 0.9, 0.2},
  };
  const int period = 48;
  const uint64_t cycles = 20000;
  std::string text;
  for (const ForcedProfile& p : profiles) {
    if (env.failed) break;
    HbmTiming inside = HbmTiming::defaults();
    p.set(inside);
    const int bound = forced_refresh_time(inside);
    if (std::max(bound, inside.rfcab) != period) {
      env.fail(std::string(p.name) + " profile has a bound of " + std::to_string(bound) + ", not the period");
      break;
    }
    const std::string base = std::string("sched_forced_refresh_time_") + p.name;
    ForcedRun in = forced_refresh_run(base, plusargs, p, inside, period, cycles);
    if (!in.why.empty()) {
      env.fail(std::string(p.name) + " at the bound: " + in.why);
      break;
    }
    if (in.refabs < in.ticks / 2) {
      env.fail(std::string(p.name) + " at the bound: " + std::to_string(in.refabs) + " REFab in " +
               std::to_string(in.ticks) + " ticks");
      break;
    }
    if (in.longest > bound) {
      env.fail(std::string(p.name) + " at the bound: a REFab came " + std::to_string(in.longest) +
               " cycles after its tick, bound " + std::to_string(bound));
      break;
    }
    text += std::string(text.empty() ? "" : ", ") + p.name + " " + std::to_string(in.longest) + " of " +
            std::to_string(bound) + " (" + std::to_string(in.at_bound) + " of " + std::to_string(in.refabs) +
            " REFab at the bound)";

    int broken = 0;
    for (size_t i = 0; i < p.longer.size() && !env.failed; i++) {
      HbmTiming outside = inside;
      outside.*p.longer[i] += 1;
      ForcedRun out = forced_refresh_run(base + "_past_" + std::to_string(i), plusargs, p, outside, period, cycles);
      if (out.broken) {
        broken++;
      } else {
        env.fail(std::string(p.name) + " one cycle past the bound: " +
                 (out.why.empty() ? "limit held, longest REFab " + std::to_string(out.longest) + " cycles after its tick"
                                  : out.why));
      }
    }
    if (!p.longer.empty())
      text += ", broken " + std::to_string(broken) + " of " + std::to_string(p.longer.size()) + " past it";
  }
  res.info = "cycles from tick to REFab: " + text;
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<TestCase> tests = {
      {"sched_twr_pre", test_twr_pre},
      {"sched_refpb_act", test_refpb_act},
      {"sched_same_line_wrw", test_same_line_wrw},
      {"sched_rowhit_refresh_hot", test_rowhit_refresh_hot},
      {"sched_hot_at_postpone_limit", test_hot_at_postpone_limit},
      {"sched_queue_full", test_queue_full},
      {"sched_age_cap_rowhit", test_age_cap_rowhit},
      {"sched_phy_gate", test_phy_gate},
      {"sched_rand_mix_a", test_rand_mix},
      {"sched_rand_hits_b", test_rand_hits},
      {"sched_rand_lines_c", test_rand_lines},
      {"sched_rand_backpressure_d", test_rand_backpressure},
      {"sched_rand_timing_e", test_rand_timing},
      {"sched_rand_thermal_f", test_rand_thermal},
      {"sched_rand_reset_g", test_rand_reset},
      {"sched_rand_writes_h", test_rand_writes},
      {"sched_rand_bursts_i", test_rand_bursts},
      {"sched_near_full_reads", test_near_full_reads},
      {"sched_load_hot", test_load_hot},
      {"sched_near_full_war", test_near_full_war},
      {"sched_refpb_pacing", test_refpb_pacing},
      {"sched_reset_recovery", test_reset_recovery},
      {"sched_max_spacing", test_max_spacing},
      {"sched_max_spacing#1", test_max_spacing},
      {"sched_max_spacing#2", test_max_spacing},
      {"sched_max_spacing#3", test_max_spacing},
      {"sched_max_spacing#4", test_max_spacing},
      {"sched_max_spacing#5", test_max_spacing},
      {"sched_max_spacing#6", test_max_spacing},
      {"sched_max_spacing#7", test_max_spacing},
      {"sched_max_spacing#8", test_max_spacing},
      {"sched_open_row_lone", test_open_row_lone},
      {"sched_row_group_refresh", test_row_group_refresh},
      {"sched_row_group_aged", test_row_group_aged},
      {"sched_aged_older_row", test_aged_older_row},
      {"sched_rcd_lowered", test_rcd_lowered},
      {"sched_rcd_raised", test_rcd_raised},
      {"sched_idle_close_quiet", test_idle_close_quiet},
  };

  std::string only;
  std::string build = "sched";
  std::string seed_suffix;  // a soak seed on top of the named one
  std::vector<std::string> plusargs;

  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("--test=", 0) == 0) {
      only = a.substr(7);
    } else if (a.rfind("--seed=", 0) == 0) {
      seed_suffix = "#" + a.substr(7);
    } else if (a.rfind("--build=", 0) == 0) {
      build = a.substr(8);
    } else if (a.rfind("+", 0) == 0) {
      plusargs.push_back(a);
    }
  }

  tests.push_back({"sched_register_sensitivity",
                   [&plusargs](Env& env, Result& res) { test_register_sensitivity(env, res, plusargs); }});
  tests.push_back({"sched_forced_refresh_time",
                   [&plusargs](Env& env, Result& res) { test_forced_refresh_time(env, res, plusargs); }});
  tests.push_back({"sched_age_cap_rowhit_low", [&](Env& env, Result& res) {
                     test_age_cap_rowhit_low(env, res, "sched_age_cap_rowhit_low" + seed_suffix, plusargs);
                   }});
  tests.push_back({"sched_aged_write_behind_reads", [&](Env& env, Result& res) {
                     test_aged_write_behind_reads(env, res, "sched_aged_write_behind_reads" + seed_suffix, plusargs);
                   }});
  tests.push_back({"sched_aged_read_behind_writes", [&](Env& env, Result& res) {
                     test_aged_read_behind_writes(env, res, "sched_aged_read_behind_writes" + seed_suffix, plusargs);
                   }});
  tests.push_back({"sched_idle_close_race", [&](Env& env, Result& res) {
                     test_idle_close_race(env, res, "sched_idle_close_race" + seed_suffix, plusargs);
                   }});
  for (const RetimeKind& kind : retime_kinds()) {
    tests.push_back({std::string("sched_retime_") + kind.reg, [kind](Env& env, Result& res) {
                       retime_test(env, res, {kind}, kRetimeWrites, kRetimeLanded, 0);
                     }});
  }
  tests.push_back({"sched_retime_mix", test_retime_mix});
  tests.push_back({"sched_retime_refpb_timer", test_retime_refpb_timer});

  int passed = 0;
  int failed = 0;
  for (const TestCase& test : tests) {
    if (!only.empty() && only != test.name) continue;
    Env env(test.name + seed_suffix, plusargs);
    env.start();
    Result res;
    test.fn(env, res);
    env.finish();
    if (env.failed) {
      std::printf("FAIL %s %s: %s\n", build.c_str(), test.name.c_str(), env.why.c_str());
      failed++;
    } else {
      std::printf("PASS %s %s: %llu cycles, %s\n", build.c_str(), test.name.c_str(), (unsigned long long)env.cycle,
                  res.info.c_str());
      passed++;
    }
    std::fflush(stdout);
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
