#include "bench.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

#include "dut_bits.h"

namespace {

const int kAddrBits = 34;

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

}  // namespace

BenchOptions& bench_options() {
  static BenchOptions options;
  return options;
}

void parse_bench_args(int argc, char** argv) {
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+idle_close=", 0) == 0) bench_options().idle_close = arg.substr(12) != "0";
  }
}

const char* page_policy() { return bench_options().idle_close ? "page policy idle close" : "page policy open"; }

std::vector<ExtraTest>& extra_tests() {
  static std::vector<ExtraTest> tests;
  return tests;
}

TopBench::TopBench(const std::string& test_name, uint64_t test_seed)
    : name(test_name), seed(test_seed), rng(dv_seed(test_name, test_seed)) {
  context.reset(new VerilatedContext);
  context->randReset(2);
  context->randSeed(int(dv_seed(test_name, test_seed) & 0x7FFFFFFF));
  context->fatalOnError(false);
  context->debug(0);
  dut.reset(new Vhbc_top(context.get(), "top"));

  timing = HbmTiming::defaults();
  for (int g = 0; g < kNumPcs; g++) {
    char label[32];
    std::snprintf(label, sizeof label, "s%d.pc%d", g / kPcsPerStack, g % kPcsPerStack);
    pcs.emplace_back(new HbmPcModel(label, &timing));
  }
  for (int s = 0; s < kNumStacks; s++) {
    tickers.emplace_back(new HbmTickModel(&trefi, &hot_threshold, &hysteresis));
    deadline_tickers.emplace_back(new HbmTickModel(&trefi, &hot_threshold, &hysteresis));
    deadline_tickers.back()->fire_when_past = true;
    dram_tickers_.emplace_back(new HbmTickModel(&dram_trefi_, &dram_threshold_, &dram_hysteresis_, 0));
  }
  for (int p = 0; p < kNumPorts; p++) hosts.emplace_back(new AxiHostAgent(p, &tlm, &rng));
  col_seen.resize(kNumPcs);
  act_count.assign(kNumPcs, 0);
  col_count.assign(kNumPcs, 0);
  std::memset(rdata_words_, 0, sizeof rdata_words_);

  dut->clk = 0;
  dut->rst_n = 1;
  dut->eval();
}

TopBench::~TopBench() { dut->final(); }

// The list stops at 40 messages and then says so once, so that a cut list never reads as a
// complete one of a known failure.
void TopBench::fail(const std::string& text) {
  if (failures.size() < 40) {
    char head[48];
    std::snprintf(head, sizeof head, "cycle %llu: ", (unsigned long long)cycle);
    failures.push_back(head + text);
  } else if (failures.size() == 40) {
    failures.push_back("more failures, not listed");
  }
}

// DRIVE
void TopBench::drive_inputs() {
  Vhbc_top& top = *dut;
  top.rst_n = rst_n;

  for (int p = 0; p < kNumPorts; p++) {
    AxiDrive& pins = axi_pins_[p];
    if (rst_n) {
      hosts[size_t(p)]->drive(pins);
    } else {
      pins = AxiDrive();
    }
    put_bits(top.s_axi_awvalid, p, 1, pins.awvalid);
    put_bits(top.s_axi_awid, p * 8, 8, pins.aw.id);
    put_bits(top.s_axi_awaddr, p * kAddrBits, kAddrBits, pins.aw.addr);
    put_bits(top.s_axi_awlen, p * 8, 8, uint64_t(pins.aw.len));
    put_bits(top.s_axi_awsize, p * 3, 3, uint64_t(pins.aw.size));
    put_bits(top.s_axi_awburst, p * 2, 2, uint64_t(pins.aw.burst));
    put_bits(top.s_axi_awlock, p, 1, pins.aw.lock);
    put_bits(top.s_axi_awcache, p * 4, 4, uint64_t(pins.aw.cache));
    put_bits(top.s_axi_awprot, p * 3, 3, uint64_t(pins.aw.prot));
    put_bits(top.s_axi_wvalid, p, 1, pins.wvalid);
    uint32_t words[16];
    if (pins.wvalid) {
      std::memcpy(words, pins.wdata, 64);
    } else {
      for (auto& w : words) w = rng.word();
    }
    put_words(top.s_axi_wdata, p * 16, 16, words);
    put_bits(top.s_axi_wstrb, p * 64, 64, pins.wstrb);
    put_bits(top.s_axi_wlast, p, 1, pins.wlast);
    put_bits(top.s_axi_bready, p, 1, pins.bready);
    put_bits(top.s_axi_arvalid, p, 1, pins.arvalid);
    put_bits(top.s_axi_arid, p * 8, 8, pins.ar.id);
    put_bits(top.s_axi_araddr, p * kAddrBits, kAddrBits, pins.ar.addr);
    put_bits(top.s_axi_arlen, p * 8, 8, uint64_t(pins.ar.len));
    put_bits(top.s_axi_arsize, p * 3, 3, uint64_t(pins.ar.size));
    put_bits(top.s_axi_arburst, p * 2, 2, uint64_t(pins.ar.burst));
    put_bits(top.s_axi_arlock, p, 1, pins.ar.lock);
    put_bits(top.s_axi_arcache, p * 4, 4, uint64_t(pins.ar.cache));
    put_bits(top.s_axi_arprot, p * 3, 3, uint64_t(pins.ar.prot));
    put_bits(top.s_axi_rready, p, 1, pins.rready);
  }

  if (apb_manual) {
    apb_pins_ = apb_manual_pins;
  } else if (rst_n) {
    apb.drive(apb_pins_);
  } else {
    apb_pins_ = ApbPins();
  }
  top.apb_psel = apb_pins_.psel;
  top.apb_penable = apb_pins_.penable;
  top.apb_pwrite = apb_pins_.pwrite;
  top.apb_paddr = uint16_t(apb_pins_.paddr);
  top.apb_pwdata = apb_pins_.pwdata;

  for (int s = 0; s < kNumStacks; s++) {
    put_bits(top.hbm_temp, s * 8, 8, temp[s].tick());
    put_bits(top.hbm_phy_ready, s, 1, phy_ready[s]);
  }

  // Read data lanes carry noise while their valid is low, so a design that samples them
  // without the valid shows up as a data mismatch.
  for (int g = 0; g < kNumPcs; g++) {
    put_bits(top.hbm_rdata_valid, g, 1, rdata_valid_[g]);
    uint32_t words[8];
    if (rdata_valid_[g]) {
      std::memcpy(words, rdata_words_[g], sizeof words);
    } else {
      for (auto& w : words) w = rng.word();
    }
    put_words(top.hbm_rdata, g * 8, 8, words);
  }
}

// SAMPLE
void TopBench::sample_outputs() {
  Vhbc_top& top = *dut;
  apb_seen_ready = top.apb_pready;
  apb_seen_slverr = top.apb_pslverr;
  apb_seen_rdata = top.apb_prdata;

  for (int g = 0; g < kNumPcs; g++) {
    if (!held_driven_[g]) continue;
    held_beats++;
    if (rst_n && edges_out_of_reset_ >= kResetSyncEdges) held_beats_late++;
  }

  if (!rst_n) {
    for (int64_t& edge : recovered_edge_) edge = -1;
    for (bool& checked : recovery_checked_) checked = false;
    if (keep_dram_refresh) {
      dram_clock_edge();
      for (int g = 0; g < kNumPcs; g++) {
        HbmPcModel& model = *pcs[size_t(g)];
        model.dram_refresh = true;
        model.dram_edge(cycle);
        if (dram_now_[g / kPcsPerStack]) model.dram_tick();
      }
    }

    // The first edges in reset let the reset synchronizer settle after a random start.
    if (++reset_cycles_ < 3) return;
    for (int g = 0; g < kNumPcs; g++) {
      if (get_bits(top.hbm_row_valid, g, 1) || get_bits(top.hbm_col_valid, g, 1) ||
          get_bits(top.hbm_wdata_valid, g, 1)) {
        fail("PC " + std::to_string(g) + " drives a command or write data during reset");
      }
    }
    for (int p = 0; p < kNumPorts; p++) {
      if (get_bits(top.s_axi_rvalid, p, 1) || get_bits(top.s_axi_bvalid, p, 1)) {
        fail("port " + std::to_string(p) + " drives RVALID or BVALID during reset");
      }
    }
    for (auto& ticker : tickers) ticker->reset();
    for (auto& ticker : deadline_tickers) ticker->reset();
    edges_out_of_reset_ = 0;
    return;
  }

  // refresh ticks and HBM commands
  // The block leaves reset two edges after rst_n rises, so its tick models start at the third.
  if (edges_out_of_reset_ < kResetSyncEdges) {
    edges_out_of_reset_++;
    for (int s = 0; s < kNumStacks; s++) {
      tickers[size_t(s)]->reset();
      deadline_tickers[size_t(s)]->reset();
      tick_now[s] = deadline_now[s] = false;
    }
  } else {
    for (int s = 0; s < kNumStacks; s++) {
      tick_now[s] = tickers[size_t(s)]->edge(tlm.regs.refresh_enable(), phy_ready[s], temp[s].value());
      if (tick_now[s]) ticks_seen[s]++;
      if (recovered_edge_[s] < 0 && tickers[size_t(s)]->recovered()) recovered_edge_[s] = int64_t(cycle);
      deadline_now[s] = deadline_tickers[size_t(s)]->edge(tlm.regs.refresh_enable(), phy_ready[s], temp[s].value());
    }
  }
  if (keep_dram_refresh) dram_clock_edge();
  for (int g = 0; g < kNumPcs; g++) {
    const int stack = g / kPcsPerStack;
    HbmRowCmd row;
    row.valid = get_bits(top.hbm_row_valid, g, 1);
    row.op = int(get_bits(top.hbm_row_cmd, g * 3, 3));
    row.bank = int(get_bits(top.hbm_row_bank, g * 4, 4));
    row.row = int(get_bits(top.hbm_row_addr, g * 15, 15));
    HbmColCmd col;
    col.valid = get_bits(top.hbm_col_valid, g, 1);
    col.write = get_bits(top.hbm_col_write, g, 1);
    col.bank = int(get_bits(top.hbm_col_bank, g * 4, 4));
    col.col = int(get_bits(top.hbm_col_addr, g * 4, 4));
    const bool wvalid = get_bits(top.hbm_wdata_valid, g, 1);
    uint32_t wdata[8];
    uint32_t strb = 0;
    if (wvalid) {
      get_words(top.hbm_wdata, g * 8, 8, wdata);
      strb = uint32_t(get_bits(top.hbm_wdata_strb, g * 32, 32));
    }
    HbmPcModel& model = *pcs[size_t(g)];
    model.dram_refresh = keep_dram_refresh;

    // The recovery PREA is registered at the edge at which the tick counter stops being held
    // (Clock and reset), so it fixes the tick model's start on the block's own edge.
    if (!recovery_checked_[g] && (row.valid || col.valid)) {
      recovery_checked_[g] = true;
      const int64_t registered = int64_t(cycle) - 1;
      if (!row.valid || row.op != HBM_ROW_PREA || col.valid) {
        fail("PC " + std::to_string(g) + ": the first command after reset is not the recovery PREA");
      } else if (registered != recovered_edge_[stack]) {
        fail("PC " + std::to_string(g) + ": recovery PREA registered at edge " + std::to_string(registered) +
             ", the tick model of stack " + std::to_string(stack) + " left its recovery at edge " +
             std::to_string(recovered_edge_[stack]));
      }
    }

    model.edge(cycle, row, col, wvalid, wvalid ? wdata : nullptr, strb);
    if (tick_now[stack]) model.refresh_tick();
    model.deadline_check = check_hot_deadline;
    model.pre_to_closed_legal = keep_hbm_state;
    if (deadline_now[stack]) model.deadline_tick();
    if (keep_dram_refresh && dram_now_[stack]) model.dram_tick();

    if (row.valid && row.op == HBM_ROW_ACT) act_count[size_t(g)]++;
    if (row.valid && row.op == HBM_ROW_REFPB) refpb_total[stack]++;
    if (row.valid && row.op == HBM_ROW_REFAB) refab_total[stack]++;
    if (col.valid) {
      col_count[size_t(g)]++;
      if (record_commands) col_seen[size_t(g)].push_back({col.bank, model.col_row(), col.col, col.write});
    }
    rdata_valid_[g] = model.rdata_valid();
    if (rdata_valid_[g]) std::memcpy(rdata_words_[g], model.rdata(), sizeof rdata_words_[g]);
  }
  for (int s = 0; s < kNumStacks; s++) {
    refpb_hist[s].push_back(refpb_total[s]);
    refab_hist[s].push_back(refab_total[s]);
    if (refpb_hist[s].size() > 24) {
      refpb_hist[s].erase(refpb_hist[s].begin());
      refab_hist[s].erase(refab_hist[s].begin());
    }
  }

  // register port first, so an address handshake of this cycle sees a table write of this cycle
  // as the same-cycle case
  // Only an EXTENT or OWNER write, or a REGION_CFG write that disables an enabled region, may be
  // extended, while lines already past an ingress drain. The register model still holds the state
  // from before the write.
  if (top.apb_psel && top.apb_penable && !top.apb_pready) {
    const uint32_t addr = apb_pins_.paddr;
    const bool region_cfg = addr >= 0x1000 && addr < 0x1000 + 0x20u * kNumRegions && (addr & 0x1F) == 4;
    const bool disable = region_cfg && !(apb_pins_.pwdata & 1) && tlm.regs.cfg.region[(addr - 0x1000) / 0x20].enable;
    const bool fenced = apb_pins_.pwrite && ((addr >= 0x2000 && addr < 0x2000 + 0x100u * kNumPorts) ||
                                             (addr >= 0x3000 && addr < 0x3000 + 4u * kDevGranules) || disable);
    if (!fenced) fail("PREADY low in the access phase of " + hex(addr));
    apb_wait_now++;
    if (apb_wait_now == watchdog_cycles) fail("PREADY low for " + std::to_string(watchdog_cycles) + " cycles");
  } else if (top.apb_psel && top.apb_penable) {
    apb_wait_max = std::max(apb_wait_max, apb_wait_now);
    apb_wait_now = 0;
  }
  apb.sample(apb_pins_, top.apb_pready, top.apb_prdata, top.apb_pslverr, cycle);

  for (int p = 0; p < kNumPorts; p++) {
    AxiSample sample;
    sample.awready = get_bits(top.s_axi_awready, p, 1);
    sample.wready = get_bits(top.s_axi_wready, p, 1);
    sample.arready = get_bits(top.s_axi_arready, p, 1);
    sample.bvalid = get_bits(top.s_axi_bvalid, p, 1);
    sample.bid = uint32_t(get_bits(top.s_axi_bid, p * 8, 8));
    sample.bresp = int(get_bits(top.s_axi_bresp, p * 2, 2));
    sample.rvalid = get_bits(top.s_axi_rvalid, p, 1);
    sample.rid = uint32_t(get_bits(top.s_axi_rid, p * 8, 8));
    sample.rresp = int(get_bits(top.s_axi_rresp, p * 2, 2));
    sample.rlast = get_bits(top.s_axi_rlast, p, 1);
    if (sample.rvalid) {
      uint32_t words[16];
      get_words(top.s_axi_rdata, p * 16, 16, words);
      std::memcpy(sample.rdata, words, 64);
    }
    hosts[size_t(p)]->sample(axi_pins_[p], sample, cycle);
  }
}

// DRAM REFRESH CLOCK
// It starts on the edge at which the block's tick counter first counts, so the two tick together
// until a block reset.
void TopBench::dram_clock_edge() {
  for (int s = 0; s < kNumStacks; s++) {
    const bool counting = rst_n && tickers[size_t(s)]->recovered() && tlm.regs.refresh_enable() && phy_ready[s];
    if (!dram_running_[s] && counting) {
      dram_running_[s] = true;
      dram_trefi_ = trefi;
      dram_threshold_ = hot_threshold;
      dram_hysteresis_ = hysteresis;
      for (int pc = 0; pc < kPcsPerStack; pc++) {
        HbmPcModel& model = *pcs[size_t(s * kPcsPerStack + pc)];
        model.dram_postpone_limit = timing.postpone_limit;
        model.dram_pullin_limit = timing.pullin_limit;
        model.dram_follow();
      }
    }

    // A REF_TREFI or THERM_CTRL write moves the block's ticks away from the DRAM's.
    const bool same_rate = trefi == dram_trefi_ && hot_threshold == dram_threshold_ && hysteresis == dram_hysteresis_;
    if (dram_running_[s] && !same_rate) {
      for (int pc = 0; pc < kPcsPerStack; pc++) pcs[size_t(s * kPcsPerStack + pc)]->dram_split();
    }
    dram_now_[s] = dram_tickers_[size_t(s)]->edge(dram_running_[s], dram_running_[s], temp[s].value());
  }
}

// READ DATA HELD ACROSS A RESET
void TopBench::load_held_beats(uint64_t edge) {
  for (int g = 0; g < kNumPcs; g++) {
    std::deque<HbmPcModel::ReadBeat>& beats = held_[g];
    while (!beats.empty() && beats.front().edge < int64_t(edge)) beats.pop_front();
    held_driven_[g] = !beats.empty() && beats.front().edge == int64_t(edge);
    if (!held_driven_[g]) {
      if (!rst_n) rdata_valid_[g] = false;
      continue;
    }
    if (rst_n && rdata_valid_[g]) {
      fail("PC " + std::to_string(g) + ": a new RD returns data on a beat held across the reset");
    }
    rdata_valid_[g] = true;
    std::memcpy(rdata_words_[g], beats.front().words.data(), sizeof rdata_words_[g]);
    beats.pop_front();
  }
}

// CLOCK
void TopBench::step() {
  traffic_cycle();
  if (on_cycle) on_cycle();
  drive_inputs();
  dut->clk = 0;
  dut->eval();
  context->timeInc(1);
  sample_outputs();
  if (phy_keeps_reads) load_held_beats(cycle + 1);
  dut->clk = 1;
  dut->eval();
  context->timeInc(1);
  cycle++;

  for (int p = 0; p < kNumPorts && rst_n; p++) {
    AxiHostAgent& host = *hosts[size_t(p)];
    const bool waiting = host.outstanding() > 0 && cycle - host.last_response > watchdog_cycles &&
                         cycle - host.last_activity > watchdog_cycles;
    const bool stuck = (host.queued_reads() || host.queued_writes()) && cycle - host.last_activity > watchdog_cycles;
    if (waiting || stuck) {
      fail("watchdog: port " + std::to_string(p) + " made no progress for " + std::to_string(watchdog_cycles) +
           " cycles with " + std::to_string(host.outstanding()) + " outstanding and " +
           std::to_string(host.queued_reads() + host.queued_writes()) + " queued");
      host.last_response = host.last_activity = cycle;
      stalled = true;
    }
  }
}

void TopBench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !stalled; i++) step();
}

bool TopBench::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  uint64_t start = cycle;
  while (!done()) {
    if (stalled) return false;
    if (cycle - start >= limit) {
      fail(std::string("timed out waiting for ") + what);
      stalled = true;
      return false;
    }
    step();
  }
  return true;
}

bool TopBench::drain(uint64_t limit) {
  stop_traffic();
  return run_until(
      [this] {
        for (auto& host : hosts) {
          if (!host->idle()) return false;
        }
        return apb.idle();
      },
      limit, "traffic to drain");
}

// RESET
void TopBench::assert_reset() {
  rst_n = false;
  reset_cycles_ = 0;
  traffic_on_ = false;
  for (auto& host : hosts) host->reset();
  apb.reset();
  tlm.reset();
  tlm.regs.reset();
  for (bool& ready : phy_ready) ready = false;
  tlm.regs.phy_ready_any = false;
  timing = HbmTiming::defaults();
  trefi = 1560;
  hot_threshold = 192;
  hysteresis = 16;
  if (phy_keeps_reads && keep_hbm_state) {
    for (int g = 0; g < kNumPcs; g++) {
      for (const auto& beat : pcs[size_t(g)]->read_beats_after(int64_t(cycle) - 1)) held_[g].push_back(beat);
    }
  }
  for (auto& pc : pcs) {
    if (keep_hbm_state) {
      pc->reset_controller();
    } else {
      pc->reset();
    }
  }
  if (!keep_hbm_state) {
    for (int s = 0; s < kNumStacks; s++) {
      dram_tickers_[size_t(s)]->reset();
      dram_running_[s] = dram_now_[s] = false;
    }
  }
  for (auto& ticker : tickers) ticker->reset();
  for (auto& ticker : deadline_tickers) ticker->reset();
  edges_out_of_reset_ = 0;
  for (int s = 0; s < kNumStacks; s++) {
    refpb_total[s] = refab_total[s] = 0;
    refpb_hist[s].clear();
    refab_hist[s].clear();
  }
  std::memset(rdata_valid_, 0, sizeof rdata_valid_);
  if (phy_keeps_reads) load_held_beats(cycle);
}

void TopBench::release_reset() {
  rst_n = true;
  for (auto& host : hosts) host->last_response = host->last_activity = cycle;
}

void TopBench::power_up(const std::function<void()>& before_phy_ready) {
  assert_reset();
  run(8);
  release_reset();
  run(6);

  // SCHED_CTRL is locked, so the page policy goes in while every PHY is low.
  if (bench_options().idle_close) {
    apb_write(0x188, tlm.regs.sched_ctrl | 0x80000000u);
    apb_read(0x188);
    apb_sync();
  }
  if (before_phy_ready) {
    before_phy_ready();
    apb_sync();
    run(4);
  }
  for (int s = 0; s < kNumStacks; s++) {
    run(5 + 4 * uint64_t(s));
    phy_ready[s] = true;
    tlm.regs.phy_ready_any = true;
  }
  run(6);
}

// APB
void TopBench::apply_register_side_effects(uint32_t addr) {
  const RegModel& regs = tlm.regs;
  if (addr >= 0x100 && addr <= 0x140) {
    int* fields[17] = {&timing.rcd,   &timing.rp,    &timing.ras,   &timing.rc,    &timing.rrd_s, &timing.rrd_l,
                       &timing.faw,   &timing.ccd_s, &timing.ccd_l, &timing.wtr_s, &timing.wtr_l, &timing.rtw,
                       &timing.wr,    &timing.rtp,   &timing.rfcpb, &timing.rfcab, &timing.rrefd};
    int index = int((addr - 0x100) / 4);
    *fields[index] = int(regs.timing[index]);
  } else if (addr == 0x180) {
    trefi = int(regs.trefi);
  } else if (addr == 0x184) {
    timing.postpone_limit = int(regs.ref_limits & 0xF);
    timing.pullin_limit = int((regs.ref_limits >> 8) & 0xF);
  } else if (addr == 0x200) {
    hot_threshold = int(regs.therm_ctrl & 0xFF);
    hysteresis = int((regs.therm_ctrl >> 8) & 0xFF);
  }
}

void TopBench::apb_write(uint32_t addr, uint32_t data) {
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.done = [this, addr, data](uint32_t, bool slverr, uint64_t at) {
    bool known = true;
    const bool expected = tlm.regs.write(addr, data, known, at);
    if (known && expected != slverr) {
      fail("APB write " + hex(addr) + " = " + hex(data) + ": PSLVERR " + std::to_string(slverr) + ", expected " +
           std::to_string(expected));
    }
    if (!expected) apply_register_side_effects(addr);
    if (!expected && lenient_isolation && addr >= 0x2000 && addr < 0x3000 + 4 * uint32_t(kDevGranules)) {
      tlm.on_isolation_change(tlm.regs.prev_cfg, at);
    }
    if (tlm.regs.region_changed) {
      tlm.on_region_change(tlm.regs.prev_cfg, at);
      tlm.regs.region_changed = false;
    }
  };
  apb.queue(op);
}

void TopBench::apb_read(uint32_t addr, std::function<void(uint32_t)> check) {
  ApbOp op;
  op.write = false;
  op.addr = addr;
  op.done = [this, addr, check](uint32_t prdata, bool slverr, uint64_t) {
    uint32_t value = 0, mask = 0;
    const bool expected = tlm.regs.read(addr, value, mask);
    if (expected != slverr) {
      fail("APB read " + hex(addr) + ": PSLVERR " + std::to_string(slverr) + ", expected " + std::to_string(expected));
    }
    if (expected && prdata != 0) fail("APB read " + hex(addr) + " refused but PRDATA " + hex(prdata));
    if ((prdata & mask) != (value & mask)) {
      fail("APB read " + hex(addr) + " = " + hex(prdata) + ", expected " + hex(value) + " under mask " + hex(mask));
    }
    if (check) check(prdata);
  };
  apb.queue(op);
}

uint32_t TopBench::apb_read_now(uint32_t addr) {
  uint32_t result = 0;
  apb_read(addr, [&result](uint32_t value) { result = value; });
  apb_sync();
  return result;
}

bool TopBench::apb_sync(uint64_t limit) {
  return run_until([this] { return apb.idle(); }, limit, "APB transfers");
}

void TopBench::program(const Layout& layout) {
  for (const auto& owner : layout.owners) apb_write(0x3000 + 4 * uint32_t(owner.first), 0x80000000u | uint32_t(owner.second));
  for (const auto& e : layout.extents) {
    apb_write(0x2000 + 0x100 * uint32_t(e.port) + 4 * uint32_t(e.host_granule),
              (e.valid ? 0x80000000u : 0) | uint32_t(e.device_granule));
  }
  for (const LayoutRegion& r : layout.regions) {
    const uint32_t block = 0x1000 + 0x20 * uint32_t(r.index);
    apb_write(block, uint32_t(r.base));
    for (int s = 0; s < kNumStacks; s++) {
      apb_write(block + 8 + 8 * uint32_t(s), uint32_t(r.stack_base[s]));
      apb_write(block + 12 + 8 * uint32_t(s), uint32_t(r.budget[s]) | (uint32_t(r.home[s]) << 8));
    }
    for (int i = 0; i < kTableEntries; i++) {
      apb_write(0x4000 + 0x100 * uint32_t(r.index) + 4 * uint32_t(i),
                uint32_t(r.table[i].slot) | (uint32_t(r.table[i].stack) << 8));
    }
    apb_write(block + 4, 1u | (uint32_t(r.size_log2) << 8));
  }
  apb_sync();
}

// LAYOUTS
Layout TopBench::basic_layout(bool random_tables) {
  Layout layout;
  for (int p = 0; p < kNumPorts; p++) {
    for (int hg = 0; hg < 2; hg++) {
      const int dev = 2 * p + hg;
      layout.extents.push_back({p, hg, dev, true});
      layout.owners.push_back({dev, p});
      layout.legal_granules[p].push_back(hg);
    }
  }
  const int regions = std::min(2 * kNumPorts, kNumRegions);
  for (int r = 0; r < regions; r++) {
    LayoutRegion region;
    region.index = r;
    region.size_log2 = kGranLineW;
    region.base = uint64_t(r) << kGranLineW;
    int count[kNumStacks] = {};
    if (random_tables) {
      std::vector<int> slots[kNumStacks];
      for (int s = 0; s < kNumStacks; s++) {
        region.stack_base[s] = uint64_t(r) << kGranLineW;
        region.budget[s] = 64;
        for (int i = 0; i < 64; i++) slots[s].push_back(i);
        for (int i = 63; i > 0; i--) std::swap(slots[s][size_t(i)], slots[s][rng.below(uint64_t(i + 1))]);
      }
      const int on_stack0 = kNumStacks == 1 ? 64 : int(rng.range(16, 48));
      std::vector<int> order(64);
      for (int i = 0; i < 64; i++) order[size_t(i)] = i;
      for (int i = 63; i > 0; i--) std::swap(order[size_t(i)], order[rng.below(uint64_t(i + 1))]);
      for (int k = 0; k < 64; k++) {
        const int stack = k < on_stack0 ? 0 : 1;
        region.table[order[size_t(k)]] = {stack, slots[stack][size_t(count[stack])]};
        count[stack]++;
      }
    } else {
      for (int s = 0; s < kNumStacks; s++) {
        region.stack_base[s] = uint64_t(r) << kGranLineW;
        region.budget[s] = std::min(64, 64 / kNumStacks + 8);
      }
      for (int i = 0; i < 64; i++) {
        region.table[i] = {i % kNumStacks, i / kNumStacks};
        count[i % kNumStacks]++;
      }
    }
    for (int s = 0; s < kNumStacks; s++) region.home[s] = count[s];
    layout.regions.push_back(region);
  }
  return layout;
}

// TRAFFIC
void TopBench::start_random_traffic(const Layout& layout, const TrafficMix& mix, int ports_mask) {
  traffic_layout_ = layout;
  traffic_mix_ = mix;
  traffic_ports_ = ports_mask;
  traffic_on_ = true;
  for (int p = 0; p < kNumPorts; p++) {
    pages[p].clear();
    for (int hg : layout.legal_granules[p]) {
      for (int k = 0; k < mix.pages_per_granule; k++) {
        pages[p].push_back((uint64_t(hg) << 28) | (rng.below(uint64_t(1) << 16) << 12));
      }
    }
  }
}

AxiBurst TopBench::random_burst(int port, bool write, const TrafficMix& mix) {
  (void)write;
  AxiBurst b;
  uint64_t page;
  if (pages[port].empty() || rng.chance(mix.other_granule)) {
    page = (rng.below(kHostGranules) << 28) | (rng.below(uint64_t(1) << 16) << 12);
  } else {
    page = pages[port][rng.below(pages[port].size())];
  }
  const double pick = double(rng.below(1000)) / 1000.0;
  b.burst = pick < mix.incr ? AXI_INCR : pick < mix.incr + mix.wrap ? AXI_WRAP : AXI_FIXED;
  b.size = rng.chance(mix.narrow) ? int(rng.range(0, 5)) : 6;
  const uint64_t bytes = uint64_t(1) << b.size;
  uint64_t start = rng.below(4096);
  const bool unaligned = rng.chance(mix.unaligned);
  if (!unaligned || b.burst == AXI_WRAP) start &= ~(bytes - 1);
  if (b.burst == AXI_INCR) {
    const uint64_t room = (4096 - (start & ~(bytes - 1))) / bytes;
    const uint64_t cap = rng.chance(mix.long_incr) ? std::min<uint64_t>(256, room) : std::min<uint64_t>(4, room);
    b.len = int(rng.range(1, int64_t(cap))) - 1;
  } else if (b.burst == AXI_WRAP) {
    b.len = (2 << rng.below(4)) - 1;
  } else {
    b.len = int(rng.range(0, 15));
  }
  b.addr = page | start;

  if (rng.chance(mix.protocol_error)) {
    switch (rng.below(5)) {
      case 0:
        b.burst = AXI_RESERVED;
        break;
      case 1:
        b.burst = AXI_WRAP;
        b.len = int(rng.range(0, 3)) * 4 + 2;  // 3, 7, 11 or 15 beats
        b.addr &= ~(bytes - 1);
        break;
      case 2:
        b.burst = AXI_WRAP;
        b.len = 3;
        b.size = 6;
        b.addr = page | (rng.below(4096) | 1);
        break;
      case 3:
        b.size = 7;
        b.len = 0;
        break;
      default:
        b.burst = AXI_INCR;
        b.size = 6;
        b.len = int(rng.range(1, 15));
        b.addr = page | (4096 - 64 * uint64_t(rng.range(1, b.len)));
        break;
    }
  }
  b.id = uint32_t(rng.below(uint64_t(mix.ids)));
  b.lock = rng.chance(mix.lock);
  b.cache = int(rng.below(16));
  b.prot = int(rng.below(8));
  return b;
}

void TopBench::traffic_cycle() {
  if (!traffic_on_ || !rst_n) return;
  for (int p = 0; p < kNumPorts; p++) {
    if (!((traffic_ports_ >> p) & 1)) continue;
    AxiHostAgent& host = *hosts[size_t(p)];
    while (int(host.queued_reads() + host.queued_writes()) < traffic_mix_.max_queued &&
           int(host.outstanding()) < traffic_mix_.max_outstanding) {
      const bool read = rng.chance(traffic_mix_.read_share);
      AxiBurst burst = random_burst(p, !read, traffic_mix_);
      if (read) {
        host.queue_read(burst);
      } else {
        host.queue_write(burst, host.random_beats(burst, traffic_mix_.strobe_density));
      }
    }
  }
}

// CHECKS
void TopBench::check_counters() {
  for (int p = 0; p < kNumPorts; p++) {
    apb_read(0x500 + 8 * uint32_t(p), [this, p](uint32_t v) {
      if (!tlm.rd_lines[p].contains(v)) {
        fail("CNT_RD_LINES[" + std::to_string(p) + "] = " + std::to_string(v) + ", expected " +
             std::to_string(tlm.rd_lines[p].min) + ".." + std::to_string(tlm.rd_lines[p].max));
      }
    });
    apb_read(0x504 + 8 * uint32_t(p), [this, p](uint32_t v) {
      if (!tlm.wr_lines[p].contains(v)) {
        fail("CNT_WR_LINES[" + std::to_string(p) + "] = " + std::to_string(v) + ", expected " +
             std::to_string(tlm.wr_lines[p].min) + ".." + std::to_string(tlm.wr_lines[p].max));
      }
    });
  }
  apb_read(0x520, [this](uint32_t v) {
    if (!tlm.iso_err.contains(v)) {
      fail("CNT_ISO_ERR = " + std::to_string(v) + ", expected " + std::to_string(tlm.iso_err.min) + ".." +
           std::to_string(tlm.iso_err.max));
    }
  });
  apb_read(0x524, [this](uint32_t v) {
    if (!tlm.region_err.contains(v)) {
      fail("CNT_REGION_ERR = " + std::to_string(v) + ", expected " + std::to_string(tlm.region_err.min) + ".." +
           std::to_string(tlm.region_err.max));
    }
  });
  for (int s = 0; s < kNumStacks; s++) {
    apb_read(0x528 + 8 * uint32_t(s), [this, s](uint32_t v) {
      if (std::find(refpb_hist[s].begin(), refpb_hist[s].end(), uint64_t(v)) == refpb_hist[s].end()) {
        fail("CNT_REFPB[" + std::to_string(s) + "] = " + std::to_string(v) + ", command bus shows " +
             std::to_string(refpb_total[s]));
      }
    });
    apb_read(0x52C + 8 * uint32_t(s), [this, s](uint32_t v) {
      if (std::find(refab_hist[s].begin(), refab_hist[s].end(), uint64_t(v)) == refab_hist[s].end()) {
        fail("CNT_REFAB[" + std::to_string(s) + "] = " + std::to_string(v) + ", command bus shows " +
             std::to_string(refab_total[s]));
      }
    });
  }
  apb_read(0x400, [this](uint32_t v) {
    uint64_t total_min = 0, total_max = 0;
    for (int kind = 1; kind <= 3; kind++) {
      const TlmCount& c = tlm.err_events[kind];
      const bool bit = (v >> (kind - 1)) & 1;
      total_min += c.min;
      total_max += c.max;
      if (c.min > 0 && !bit) fail("ERR_STATUS bit " + std::to_string(kind - 1) + " clear after an error of that kind");
      if (c.max == 0 && bit) fail("ERR_STATUS bit " + std::to_string(kind - 1) + " set with no error of that kind");
    }
    const bool more = (v >> 8) & 1;
    if (total_min >= 2 && !more) fail("ERR_STATUS[8] clear after " + std::to_string(total_min) + " errors");
    if (total_max <= 1 && more) fail("ERR_STATUS[8] set after at most one error");
  });
  apb_sync();
}

void TopBench::final_checks() {
  // B is sent at PC-queue admission, so DRAM writes can still be due after the hosts are idle.
  if (rst_n) {
    stop_traffic();
    auto models_busy = [this] {
      for (auto& pc : pcs) {
        if (pc->busy()) return true;
      }
      return false;
    };
    uint64_t settle = 0;
    while (settle < 200 || (models_busy() && settle < 20000)) {
      step();
      settle++;
    }
    if (models_busy()) fail("the HBM models still expect data beats 20000 cycles after the end");
  }
  uint64_t violations = 0;
  int models = 0;
  std::vector<std::string> first;
  for (auto& pc : pcs) {
    pc->finish(cycle);
    uint64_t count = pc->violations();
    for (const std::string& rule : expected_rules) count -= pc->rule_count(rule);
    if (!count) continue;
    violations += count;
    models++;
    for (const std::string& m : pc->messages()) {
      bool expected = false;
      for (const std::string& rule : expected_rules) {
        expected = expected || m.find(" " + rule + ": ") != std::string::npos;
      }
      if (!expected && first.size() < 6) first.push_back(m);
    }
  }
  if (violations) {
    fail("HBM models report " + std::to_string(violations) + " violations on " + std::to_string(models) + " PCs");
    for (const std::string& m : first) fail("  " + m);
  }
  for (auto& host : hosts) {
    for (const std::string& e : host->errors) fail(e);
  }
  if (context->gotError()) fail("an assertion or $error fired in the design");
}
