#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vhbc_regs_tb.h"
#include "verilated.h"

extern "C" {
#include "hbc_regs.h"
}

// BUILD FACTS
#ifdef HBC_BUILD_SMALL
static const unsigned kPorts = 2, kStacks = 1, kPcs = 16, kQueueDepth = 8;
static const unsigned kDevGranW = 5, kPortW = 1, kPcW = 4;
static const bool kIdleClose = true;
#else
static const unsigned kPorts = 4, kStacks = 2, kPcs = 32, kQueueDepth = 16;
static const unsigned kDevGranW = 7, kPortW = 2, kPcW = 5;
static const bool kIdleClose = true;
#endif
static const unsigned kRegions = 8, kEntries = 64, kHostGranules = 64, kSlots = 128;
static const unsigned kDevGranules = 1u << kDevGranW;
static const unsigned kDevLineW = kDevGranW + 22;
static const unsigned kStackLineW = kPcW + 4 + 15 + 4;
static const unsigned kBoffW = kDevLineW - 6;

static uint32_t low_mask(unsigned width) { return width >= 32 ? 0xFFFFFFFFu : ((1u << width) - 1u); }

// CHECK COUNTING
static int g_checks = 0;
static int g_failed = 0;

static void check(bool ok, const char *fmt, ...) {
  g_checks++;
  if (ok) return;
  g_failed++;
  if (g_failed <= 60) {
    va_list args;
    va_start(args, fmt);
    std::printf("  check failed: ");
    std::vprintf(fmt, args);
    std::printf("\n");
    va_end(args);
  }
}

// SIMULATION
static VerilatedContext *g_ctx;
static Vhbc_regs_tb *g_top;

static void tick() {
  g_top->clk = 0;
  g_top->eval();
  g_ctx->timeInc(1);
  g_top->clk = 1;
  g_top->eval();
  g_ctx->timeInc(1);
}

static void idle(int cycles) {
  for (int i = 0; i < cycles; i++) tick();
}

static void clear_inputs() {
  g_top->apb_psel = 0;
  g_top->apb_penable = 0;
  g_top->apb_pwrite = 0;
  g_top->apb_paddr = 0;
  g_top->apb_pwdata = 0;
  g_top->phy_ready = 0;
  g_top->rebal_valid = 0;
  g_top->rebal_to_staging = 0;
  g_top->rebal_region = 0;
  g_top->rebal_index = 0;
  g_top->rebal_stack = 0;
  g_top->rebal_slot = 0;
  g_top->auto_start = 0;
  g_top->mig_busy = 0;
  g_top->mig_swap = 0;
  g_top->mig_err_code = 0;
  g_top->mig_bucket = 0;
  g_top->mig_ptr = 0;
  g_top->evt_mig_line = 0;
  g_top->evt_mig_done = 0;
  g_top->evt_mig_refused = 0;
  g_top->evt_rebal_noslot = 0;
  g_top->hot = 0;
  g_top->temp_sync_flat = 0;
  g_top->evt_rd_line = 0;
  g_top->evt_wr_line = 0;
  g_top->evt_iso_err = 0;
  g_top->evt_region_err = 0;
  g_top->err_valid = 0;
  g_top->err_kind_flat = 0;
  g_top->err_is_write = 0;
  g_top->err_addr = 0;
  g_top->evt_refpb_flat = 0;
  g_top->evt_refab_flat = 0;
  g_top->probe_region = 0;
  g_top->probe_index = 0;
  g_top->probe_stack = 0;
  g_top->probe_port = 0;
  g_top->probe_granule = 0;
  g_top->iso_busy = 0;
}

static void reset() {
  clear_inputs();
  g_top->rst_n = 0;
  g_top->eval();
  idle(4);
  g_top->rst_n = 1;
  idle(2);
}

// APB
static uint32_t apb_read(uint32_t addr, bool *err) {
  g_top->apb_psel = 1;
  g_top->apb_penable = 0;
  g_top->apb_pwrite = 0;
  g_top->apb_paddr = addr;
  tick();
  g_top->apb_penable = 1;
  g_top->eval();
  uint32_t data = g_top->apb_prdata;
  bool slverr = g_top->apb_pslverr;
  check(g_top->apb_pready == 1, "PREADY low on read of 0x%04x", addr);
  tick();
  g_top->apb_psel = 0;
  g_top->apb_penable = 0;
  if (err) *err = slverr;
  return data;
}

// Returns PSLVERR.
static bool apb_write(uint32_t addr, uint32_t data) {
  g_top->apb_psel = 1;
  g_top->apb_penable = 0;
  g_top->apb_pwrite = 1;
  g_top->apb_paddr = addr;
  g_top->apb_pwdata = data;
  tick();
  g_top->apb_penable = 1;
  g_top->eval();
  bool slverr = g_top->apb_pslverr;
  check(g_top->apb_pready == 1, "PREADY low on write of 0x%04x", addr);
  tick();
  g_top->apb_psel = 0;
  g_top->apb_penable = 0;
  g_top->apb_pwrite = 0;
  return slverr;
}

static uint32_t read_ok(uint32_t addr) {
  bool err = true;
  uint32_t data = apb_read(addr, &err);
  check(!err, "unexpected PSLVERR reading 0x%04x", addr);
  return data;
}

static void write_ok(uint32_t addr, uint32_t data) {
  check(!apb_write(addr, data), "unexpected PSLVERR writing 0x%08x to 0x%04x", data, addr);
}

static void write_refused(uint32_t addr, uint32_t data, const char *why) {
  uint32_t before = read_ok(addr);
  check(apb_write(addr, data), "write of 0x%08x to 0x%04x not refused (%s)", data, addr, why);
  uint32_t after = read_ok(addr);
  check(after == before, "refused write changed 0x%04x: 0x%08x -> 0x%08x (%s)", addr, before, after, why);
}

// REGISTER MAP
enum Kind { RO, RW, RWL, W1C, WO, TABLE_RW };

struct Reg {
  std::string name;
  uint32_t offset;
  uint32_t header_offset;
  Kind kind;
  uint32_t reset;
  uint32_t header_reset;
  uint32_t mask;  // writable bits
};

static std::vector<Reg> g_map;

static void add(const std::string &name, uint32_t offset, uint32_t header_offset, Kind kind, uint32_t reset,
                uint32_t header_reset, uint32_t mask) {
  g_map.push_back({name, offset, header_offset, kind, reset, header_reset, mask});
}

static const uint32_t kTimReset[17] = {6, 6, 14, 20, 2, 3, 8, 2, 3, 2, 4, 6, 7, 3, 64, 140, 4};
static const char *kTimName[17] = {"RCD",   "RP",    "RAS", "RC", "RRD_S", "RRD_L", "FAW",   "CCD_S", "CCD_L",
                                   "WTR_S", "WTR_L", "RTW", "WR", "RTP",   "RFCPB", "RFCAB", "RREFD"};

static void build_map() {
  const uint32_t build = kPorts | (kStacks << 4) | (kPcs << 8) | (kQueueDepth << 16);
  add("ID", 0x000, HBC_ID, RO, 0x48424331, HBC_ID_RESET, 0);
  add("BUILD", 0x004, HBC_BUILD, RO, build, HBC_BUILD_RESET, 0);
  add("CTRL", 0x010, HBC_CTRL, RW, 0x1, HBC_CTRL_RESET, 0x3);

  const uint32_t header_tim[17] = {HBC_TIM_RCD,   HBC_TIM_RP,    HBC_TIM_RAS,   HBC_TIM_RC,    HBC_TIM_RRD_S,
                                   HBC_TIM_RRD_L, HBC_TIM_FAW,   HBC_TIM_CCD_S, HBC_TIM_CCD_L, HBC_TIM_WTR_S,
                                   HBC_TIM_WTR_L, HBC_TIM_RTW,   HBC_TIM_WR,    HBC_TIM_RTP,   HBC_TIM_RFCPB,
                                   HBC_TIM_RFCAB, HBC_TIM_RREFD};
  const uint32_t header_tim_reset[17] = {
      HBC_TIM_RCD_RESET,   HBC_TIM_RP_RESET,    HBC_TIM_RAS_RESET,   HBC_TIM_RC_RESET,    HBC_TIM_RRD_S_RESET,
      HBC_TIM_RRD_L_RESET, HBC_TIM_FAW_RESET,   HBC_TIM_CCD_S_RESET, HBC_TIM_CCD_L_RESET, HBC_TIM_WTR_S_RESET,
      HBC_TIM_WTR_L_RESET, HBC_TIM_RTW_RESET,   HBC_TIM_WR_RESET,    HBC_TIM_RTP_RESET,   HBC_TIM_RFCPB_RESET,
      HBC_TIM_RFCAB_RESET, HBC_TIM_RREFD_RESET};
  for (unsigned n = 0; n < 17; n++) {
    uint32_t header_mask = (n == 14 || n == 15) ? HBC_TIM_RFC_VALUE_MASK : HBC_TIM_VALUE_MASK;
    uint32_t mask = (n == 14 || n == 15) ? 0x3FF : 0xFF;
    check(header_mask == mask, "header mask of TIM_%s", kTimName[n]);
    check(HBC_TIM(n) == 0x100 + 4 * n, "HBC_TIM(%u)", n);
    add(std::string("TIM_") + kTimName[n], 0x100 + 4 * n, header_tim[n], RWL, kTimReset[n], header_tim_reset[n],
        mask);
  }
  check(HBC_TIM_COUNT == 17, "HBC_TIM_COUNT");

  add("REF_TREFI", 0x180, HBC_REF_TREFI, RWL, 1560, HBC_REF_TREFI_RESET, 0xFFFF);
  add("REF_LIMITS", 0x184, HBC_REF_LIMITS, RWL, 0x808, HBC_REF_LIMITS_RESET, 0x0F0F);
  add("SCHED_CTRL", 0x188, HBC_SCHED_CTRL, RWL, (kQueueDepth / 2) | ((kQueueDepth / 8) << 8) | (256u << 16),
      HBC_SCHED_CTRL_RESET, 0x03FF1F1Fu | (kIdleClose ? 0x80000000u : 0u));
  add("THERM_CTRL", 0x200, HBC_THERM_CTRL, RW, 192 | (16 << 8), HBC_THERM_CTRL_RESET, 0xFFFF);
  add("REBAL_CTRL", 0x204, HBC_REBAL_CTRL, RW, 4 | (16 << 8), HBC_REBAL_CTRL_RESET, 0x7F7F);
  add("REBAL_INTERVAL", 0x208, HBC_REBAL_INTERVAL, RW, 4096, HBC_REBAL_INTERVAL_RESET, 0xFFFFFF);
  add("MIG_RATE", 0x20C, HBC_MIG_RATE, RW, 25 | (4 << 16), HBC_MIG_RATE_RESET, 0x000F03FF);
  add("THERM_STATUS", 0x210, HBC_THERM_STATUS, RO, 0, HBC_THERM_STATUS_RESET, 0);
  add("MIG_CTRL", 0x300, HBC_MIG_CTRL, WO, 0, HBC_MIG_CTRL_RESET, 0);
  add("MIG_STATUS", 0x304, HBC_MIG_STATUS, RO, 0, HBC_MIG_STATUS_RESET, 0);
  add("MIG_PTR", 0x308, HBC_MIG_PTR, RO, 0, HBC_MIG_PTR_RESET, 0);
  add("MIG_REGION", 0x30C, HBC_MIG_REGION, RW, 0, HBC_MIG_REGION_RESET, 0x7);
  add("ERR_STATUS", 0x400, HBC_ERR_STATUS, W1C, 0, HBC_ERR_STATUS_RESET, 0);
  add("ERR_INFO", 0x404, HBC_ERR_INFO, RO, 0, HBC_ERR_INFO_RESET, 0);
  add("ERR_ADDR_LO", 0x408, HBC_ERR_ADDR_LO, RO, 0, HBC_ERR_ADDR_LO_RESET, 0);
  add("ERR_ADDR_HI", 0x40C, HBC_ERR_ADDR_HI, RO, 0, HBC_ERR_ADDR_HI_RESET, 0);
  add("INT_ENABLE", 0x410, HBC_INT_ENABLE, RW, 0, HBC_INT_ENABLE_RESET, 0xF);
  add("INT_STATUS", 0x414, HBC_INT_STATUS, W1C, 0, HBC_INT_STATUS_RESET, 0);
  for (unsigned p = 0; p < kPorts; p++) {
    add("CNT_RD_LINES[" + std::to_string(p) + "]", 0x500 + 8 * p, HBC_CNT_RD_LINES(p), RO, 0, HBC_CNT_RESET, 0);
    add("CNT_WR_LINES[" + std::to_string(p) + "]", 0x504 + 8 * p, HBC_CNT_WR_LINES(p), RO, 0, HBC_CNT_RESET, 0);
  }
  add("CNT_ISO_ERR", 0x520, HBC_CNT_ISO_ERR, RO, 0, HBC_CNT_RESET, 0);
  add("CNT_REGION_ERR", 0x524, HBC_CNT_REGION_ERR, RO, 0, HBC_CNT_RESET, 0);
  for (unsigned s = 0; s < kStacks; s++) {
    add("CNT_REFPB[" + std::to_string(s) + "]", 0x528 + 8 * s, HBC_CNT_REFPB(s), RO, 0, HBC_CNT_RESET, 0);
    add("CNT_REFAB[" + std::to_string(s) + "]", 0x52C + 8 * s, HBC_CNT_REFAB(s), RO, 0, HBC_CNT_RESET, 0);
  }
  add("CNT_MIG_LINES", 0x538, HBC_CNT_MIG_LINES, RO, 0, HBC_CNT_RESET, 0);

  for (unsigned r = 0; r < kRegions; r++) {
    std::string tag = "[" + std::to_string(r) + "]";
    add("REGION_BASE" + tag, 0x1000 + 0x20 * r, HBC_REGION_BASE(r), TABLE_RW, 0, HBC_REGION_BASE_RESET,
        low_mask(kDevLineW));
    add("REGION_CFG" + tag, 0x1004 + 0x20 * r, HBC_REGION_CFG(r), TABLE_RW, 10 << 8, HBC_REGION_CFG_RESET, 0x1F01);
    for (unsigned s = 0; s < kStacks; s++) {
      std::string tag2 = tag + "[" + std::to_string(s) + "]";
      add("REGION_STACK_BASE" + tag2, 0x1008 + 0x20 * r + 8 * s, HBC_REGION_STACK_BASE(r, s), TABLE_RW, 0,
          HBC_REGION_STACK_BASE_RESET, low_mask(kStackLineW));
      add("REGION_SHARE" + tag2, 0x100C + 0x20 * r + 8 * s, HBC_REGION_SHARE(r, s), TABLE_RW, 0,
          HBC_REGION_SHARE_RESET, 0x7FFF);
    }
  }
  for (unsigned p = 0; p < kPorts; p++) {
    for (unsigned g = 0; g < kHostGranules; g++) {
      add("EXTENT[" + std::to_string(p) + "][" + std::to_string(g) + "]", 0x2000 + 0x100 * p + 4 * g,
          HBC_EXTENT(p, g), TABLE_RW, 0, HBC_EXTENT_RESET, 0x80000000u | low_mask(kDevGranW));
    }
  }
  for (unsigned d = 0; d < kDevGranules; d++) {
    add("OWNER[" + std::to_string(d) + "]", 0x3000 + 4 * d, HBC_OWNER(d), TABLE_RW, 0, HBC_OWNER_RESET,
        0x80000000u | low_mask(kPortW));
  }
  for (unsigned r = 0; r < kRegions; r++) {
    for (unsigned i = 0; i < kEntries; i++) {
      add("TABLE[" + std::to_string(r) + "][" + std::to_string(i) + "]", 0x4000 + 0x100 * r + 4 * i,
          HBC_TABLE(r, i), TABLE_RW, 0, HBC_ENTRY_RESET, 0x17F);
    }
  }
  for (unsigned i = 0; i < kEntries; i++) {
    add("STAGING[" + std::to_string(i) + "]", 0x4800 + 4 * i, HBC_STAGING(i), TABLE_RW, 0, HBC_ENTRY_RESET, 0x17F);
  }
}

static const Reg *find(const std::string &name) {
  for (const Reg &reg : g_map)
    if (reg.name == name) return &reg;
  return nullptr;
}

// HEADER AGAINST THE MAP
struct Field {
  const char *name;
  uint32_t header_shift;
  uint32_t header_mask;
  uint32_t shift;
  uint32_t width;
};

static void test_header() {
  for (const Reg &reg : g_map) {
    check(reg.header_offset == reg.offset, "header offset of %s: 0x%x, map 0x%x", reg.name.c_str(),
          reg.header_offset, reg.offset);
    check(reg.header_reset == reg.reset, "header reset of %s: 0x%x, map 0x%x", reg.name.c_str(), reg.header_reset,
          reg.reset);
  }

  const Field fields[] = {
      {"BUILD.ports", HBC_BUILD_PORTS_SHIFT, HBC_BUILD_PORTS_MASK, 0, 4},
      {"BUILD.stacks", HBC_BUILD_STACKS_SHIFT, HBC_BUILD_STACKS_MASK, 4, 4},
      {"BUILD.pcs", HBC_BUILD_PCS_SHIFT, HBC_BUILD_PCS_MASK, 8, 8},
      {"BUILD.queue_depth", HBC_BUILD_QUEUE_DEPTH_SHIFT, HBC_BUILD_QUEUE_DEPTH_MASK, 16, 8},
      {"CTRL.refresh", HBC_CTRL_REFRESH_EN_SHIFT, HBC_CTRL_REFRESH_EN_MASK, 0, 1},
      {"CTRL.auto", HBC_CTRL_AUTO_SHIFT, HBC_CTRL_AUTO_MASK, 1, 1},
      {"TIM.value", HBC_TIM_VALUE_SHIFT, HBC_TIM_VALUE_MASK, 0, 8},
      {"TIM.rfc_value", HBC_TIM_VALUE_SHIFT, HBC_TIM_RFC_VALUE_MASK, 0, 10},
      {"REF_TREFI", HBC_REF_TREFI_SHIFT, HBC_REF_TREFI_MASK, 0, 16},
      {"REF_LIMITS.postpone", HBC_REF_LIMITS_POSTPONE_SHIFT, HBC_REF_LIMITS_POSTPONE_MASK, 0, 4},
      {"REF_LIMITS.pullin", HBC_REF_LIMITS_PULLIN_SHIFT, HBC_REF_LIMITS_PULLIN_MASK, 8, 4},
      {"SCHED_CTRL.write_high", HBC_SCHED_CTRL_WRITE_HIGH_SHIFT, HBC_SCHED_CTRL_WRITE_HIGH_MASK, 0, 5},
      {"SCHED_CTRL.write_low", HBC_SCHED_CTRL_WRITE_LOW_SHIFT, HBC_SCHED_CTRL_WRITE_LOW_MASK, 8, 5},
      {"SCHED_CTRL.age_cap", HBC_SCHED_CTRL_AGE_CAP_SHIFT, HBC_SCHED_CTRL_AGE_CAP_MASK, 16, 10},
      {"SCHED_CTRL.idle_close", HBC_SCHED_CTRL_IDLE_CLOSE_SHIFT, HBC_SCHED_CTRL_IDLE_CLOSE_MASK, 31, 1},
      {"THERM_CTRL.threshold", HBC_THERM_CTRL_THRESHOLD_SHIFT, HBC_THERM_CTRL_THRESHOLD_MASK, 0, 8},
      {"THERM_CTRL.hysteresis", HBC_THERM_CTRL_HYSTERESIS_SHIFT, HBC_THERM_CTRL_HYSTERESIS_MASK, 8, 8},
      {"REBAL_CTRL.step", HBC_REBAL_CTRL_STEP_SHIFT, HBC_REBAL_CTRL_STEP_MASK, 0, 7},
      {"REBAL_CTRL.floor", HBC_REBAL_CTRL_FLOOR_SHIFT, HBC_REBAL_CTRL_FLOOR_MASK, 8, 7},
      {"REBAL_INTERVAL", HBC_REBAL_INTERVAL_SHIFT, HBC_REBAL_INTERVAL_MASK, 0, 24},
      {"MIG_RATE.rate", HBC_MIG_RATE_RATE_SHIFT, HBC_MIG_RATE_RATE_MASK, 0, 10},
      {"MIG_RATE.burst", HBC_MIG_RATE_BURST_SHIFT, HBC_MIG_RATE_BURST_MASK, 16, 4},
      {"THERM_STATUS.hot", HBC_THERM_STATUS_HOT_SHIFT, HBC_THERM_STATUS_HOT_MASK, 0, 2},
      {"THERM_STATUS.code0", HBC_THERM_STATUS_CODE_SHIFT(0), HBC_THERM_STATUS_CODE_MASK(0), 8, 8},
      {"THERM_STATUS.code1", HBC_THERM_STATUS_CODE_SHIFT(1), HBC_THERM_STATUS_CODE_MASK(1), 16, 8},
      {"MIG_CTRL.start", HBC_MIG_CTRL_START_SHIFT, HBC_MIG_CTRL_START_MASK, 0, 1},
      {"MIG_STATUS.busy", HBC_MIG_STATUS_BUSY_SHIFT, HBC_MIG_STATUS_BUSY_MASK, 0, 1},
      {"MIG_STATUS.error", HBC_MIG_STATUS_ERROR_SHIFT, HBC_MIG_STATUS_ERROR_MASK, 1, 2},
      {"MIG_STATUS.bucket", HBC_MIG_STATUS_BUCKET_SHIFT, HBC_MIG_STATUS_BUCKET_MASK, 8, 6},
      {"MIG_PTR", HBC_MIG_PTR_SHIFT, HBC_MIG_PTR_MASK, 0, kBoffW},
      {"MIG_REGION", HBC_MIG_REGION_SHIFT, HBC_MIG_REGION_MASK, 0, 3},
      {"ERR_STATUS.isolation", 0, HBC_ERR_STATUS_ISOLATION_MASK, 0, 1},
      {"ERR_STATUS.region", 1, HBC_ERR_STATUS_REGION_MASK, 1, 1},
      {"ERR_STATUS.protocol", 2, HBC_ERR_STATUS_PROTOCOL_MASK, 2, 1},
      {"ERR_STATUS.overflow", 8, HBC_ERR_STATUS_OVERFLOW_MASK, 8, 1},
      {"ERR_INFO.port", HBC_ERR_INFO_PORT_SHIFT, HBC_ERR_INFO_PORT_MASK, 0, 2},
      {"ERR_INFO.write", HBC_ERR_INFO_WRITE_SHIFT, HBC_ERR_INFO_WRITE_MASK, 4, 1},
      {"ERR_INFO.kind", HBC_ERR_INFO_KIND_SHIFT, HBC_ERR_INFO_KIND_MASK, 8, 2},
      {"ERR_ADDR_HI", 0, HBC_ERR_ADDR_HI_MASK, 0, 2},
      {"INT.error", 0, HBC_INT_ERROR_MASK, 0, 1},
      {"INT.mig_done", 1, HBC_INT_MIG_DONE_MASK, 1, 1},
      {"INT.mig_refused", 2, HBC_INT_MIG_REFUSED_MASK, 2, 1},
      {"INT.noslot", 3, HBC_INT_NOSLOT_MASK, 3, 1},
      {"REGION_BASE", 0, HBC_REGION_BASE_MASK, 0, kDevLineW},
      {"REGION_CFG.enable", HBC_REGION_CFG_ENABLE_SHIFT, HBC_REGION_CFG_ENABLE_MASK, 0, 1},
      {"REGION_CFG.size_log2", HBC_REGION_CFG_SIZE_LOG2_SHIFT, HBC_REGION_CFG_SIZE_LOG2_MASK, 8, 5},
      {"REGION_STACK_BASE", 0, HBC_REGION_STACK_BASE_MASK, 0, kStackLineW},
      {"REGION_SHARE.budget", HBC_REGION_SHARE_BUDGET_SHIFT, HBC_REGION_SHARE_BUDGET_MASK, 0, 8},
      {"REGION_SHARE.home", HBC_REGION_SHARE_HOME_SHIFT, HBC_REGION_SHARE_HOME_MASK, 8, 7},
      {"EXTENT.granule", HBC_EXTENT_GRANULE_SHIFT, HBC_EXTENT_GRANULE_MASK, 0, kDevGranW},
      {"EXTENT.valid", HBC_EXTENT_VALID_SHIFT, HBC_EXTENT_VALID_MASK, 31, 1},
      {"OWNER.port", HBC_OWNER_PORT_SHIFT, HBC_OWNER_PORT_MASK, 0, kPortW},
      {"OWNER.valid", HBC_OWNER_VALID_SHIFT, HBC_OWNER_VALID_MASK, 31, 1},
      {"ENTRY.slot", HBC_ENTRY_SLOT_SHIFT, HBC_ENTRY_SLOT_MASK, 0, 7},
      {"ENTRY.stack", HBC_ENTRY_STACK_SHIFT, HBC_ENTRY_STACK_MASK, 8, 1},
  };
  for (const Field &field : fields) {
    uint32_t mask = low_mask(field.width) << field.shift;
    check(field.header_shift == field.shift, "header shift of %s: %u, map %u", field.name, field.header_shift,
          field.shift);
    check(field.header_mask == mask, "header mask of %s: 0x%x, map 0x%x", field.name, field.header_mask, mask);
  }

  check(HBC_NUM_PORTS == kPorts && HBC_NUM_STACKS == kStacks && HBC_PCS_PER_STACK == kPcs &&
            HBC_QUEUE_DEPTH == kQueueDepth,
        "header build counts");
  check(HBC_DEV_GRANULES == kDevGranules && HBC_DEV_LINE_W == kDevLineW && HBC_STACK_LINE_W == kStackLineW &&
            HBC_BOFF_W == kBoffW,
        "header derived widths");
  check(HBC_NUM_REGIONS == kRegions && HBC_TABLE_ENTRIES == kEntries && HBC_HOST_GRANULES == kHostGranules,
        "header table sizes");
  check(HBC_ERR_KIND_ISOLATION == 1 && HBC_ERR_KIND_REGION == 2 && HBC_ERR_KIND_PROTOCOL == 3, "header error kinds");
  check(HBC_MIG_ERROR_SHARED_SLOT == 1 && HBC_MIG_ERROR_SLOT_IN_USE == 2, "header migration error codes");
  check(hbc_entry(1, 5) == 0x105 && hbc_entry(0, 127) == 0x7F && hbc_entry(0, 128) == 0, "hbc_entry packing");
  check(HBC_SLOTS_PER_STACK == kSlots, "header slots per stack");
}

// OUTPUT PROBES
static uint32_t wide_bits(const uint32_t *words, unsigned lsb, unsigned width) {
  uint32_t value = 0;
  for (unsigned b = 0; b < width; b++) value |= ((words[(lsb + b) / 32] >> ((lsb + b) % 32)) & 1u) << b;
  return value;
}

// Value of a scalar register as seen on the configuration outputs.
static bool probe_scalar(const std::string &name, uint32_t *value) {
  g_top->eval();
  if (name.rfind("TIM_", 0) == 0) {
    for (unsigned n = 0; n < 17; n++) {
      if (name == std::string("TIM_") + kTimName[n]) {
        *value = wide_bits(g_top->probe_timing.data(), 10 * n, 10);
        return true;
      }
    }
  }
  uint32_t refresh = g_top->probe_refresh;
  if (name == "CTRL") {
    *value = (refresh >> 31) | (((g_top->probe_rebal >> 16) & 1u) << 1);
  } else if (name == "REF_TREFI") {
    *value = refresh & 0xFFFF;
  } else if (name == "REF_LIMITS") {
    *value = ((refresh >> 20) & 0xF) | (((refresh >> 24) & 0xF) << 8);
  } else if (name == "SCHED_CTRL") {
    *value = g_top->probe_sched;
  } else if (name == "THERM_CTRL") {
    *value = g_top->probe_therm;
  } else if (name == "REBAL_CTRL") {
    *value = g_top->probe_rebal & 0x7F7F;
  } else if (name == "REBAL_INTERVAL") {
    *value = g_top->probe_interval;
  } else if (name == "MIG_RATE") {
    *value = g_top->probe_rate;
  } else if (name == "MIG_REGION") {
    *value = g_top->probe_mig_region;
  } else {
    return false;
  }
  return true;
}

static void check_probe(const Reg &reg, uint32_t expect) {
  uint32_t value = 0;
  if (probe_scalar(reg.name, &value))
    check(value == expect, "output of %s is 0x%x, register 0x%x", reg.name.c_str(), value, expect);
}

// RESET VALUES
static void test_reset() {
  for (const Reg &reg : g_map) {
    bool err = true;
    uint32_t value = apb_read(reg.offset, &err);
    check(!err, "PSLVERR reading %s", reg.name.c_str());
    check(value == reg.reset, "reset of %s is 0x%x, expected 0x%x", reg.name.c_str(), value, reg.reset);
    check_probe(reg, reg.reset);
  }
  g_top->eval();
  check(g_top->irq == 0 && g_top->sw_mig_start == 0, "irq and sw_mig_start low after reset");
}

// SCALAR READ-WRITE REGISTERS
static void test_scalar_rw(std::mt19937 &rng) {
  for (const Reg &reg : g_map) {
    if (reg.kind != RW && reg.kind != RWL) continue;
    write_ok(reg.offset, 0xFFFFFFFFu);
    check(read_ok(reg.offset) == reg.mask, "%s after all-ones write: 0x%x, mask 0x%x", reg.name.c_str(),
          read_ok(reg.offset), reg.mask);
    check_probe(reg, reg.mask);
    if (reg.name == "CTRL") write_ok(reg.offset, 0);  // leave automatic mode before MIG_REGION
    write_ok(reg.offset, 0);
    check(read_ok(reg.offset) == 0, "%s after zero write", reg.name.c_str());
    check_probe(reg, 0);
    for (int k = 0; k < 3; k++) {
      uint32_t pattern = rng();
      if (reg.name == "CTRL") pattern &= ~0x2u;
      write_ok(reg.offset, pattern);
      check(read_ok(reg.offset) == (pattern & reg.mask), "%s after write of 0x%08x", reg.name.c_str(), pattern);
      check_probe(reg, pattern & reg.mask);
    }
    write_ok(reg.offset, reg.reset);
    check(read_ok(reg.offset) == reg.reset, "%s restored", reg.name.c_str());
  }
}

// LOCKED TIMING REGISTERS
static void test_locked() {
  for (unsigned s = 0; s < kStacks; s++) {
    g_top->phy_ready = 1u << s;
    for (const Reg &reg : g_map) {
      if (reg.kind != RWL) continue;
      write_refused(reg.offset, reg.reset ^ reg.mask, "PHY ready");
      check_probe(reg, reg.reset);
    }
  }
  g_top->phy_ready = (1u << kStacks) - 1;
  write_refused(HBC_TIM_RFCAB, 0x3FF, "all PHYs ready");
  g_top->phy_ready = 0;
  for (const Reg &reg : g_map) {
    if (reg.kind != RWL) continue;
    write_ok(reg.offset, reg.reset ^ reg.mask);
    check(read_ok(reg.offset) == ((reg.reset ^ reg.mask) & reg.mask), "%s writable with PHYs down",
          reg.name.c_str());
    write_ok(reg.offset, reg.reset);
  }
  // CTRL and THERM_CTRL are not locked.
  g_top->phy_ready = 1;
  write_ok(HBC_CTRL, 0);
  check(read_ok(HBC_CTRL) == 0, "CTRL writable with PHY ready");
  write_ok(HBC_CTRL, 1);
  write_ok(HBC_THERM_CTRL, 0x0820);
  check(read_ok(HBC_THERM_CTRL) == 0x0820, "THERM_CTRL writable with PHY ready");
  write_ok(HBC_THERM_CTRL, 0x10C0);
  g_top->phy_ready = 0;
}

// READ-ONLY REGISTERS
static void test_read_only() {
  for (const Reg &reg : g_map) {
    if (reg.kind != RO) continue;
    write_refused(reg.offset, 0xFFFFFFFFu, "read-only");
    write_refused(reg.offset, 0, "read-only");
  }
  bool err = true;
  check(apb_read(HBC_MIG_CTRL, &err) == 0 && !err, "MIG_CTRL reads 0 without error");
}

// SNAPSHOT OF EVERY MAPPED REGISTER
static std::vector<uint32_t> snapshot() {
  std::vector<uint32_t> values;
  for (const Reg &reg : g_map) values.push_back(read_ok(reg.offset));
  return values;
}

static void compare_snapshot(const std::vector<uint32_t> &before, const char *why) {
  std::vector<uint32_t> after = snapshot();
  int diffs = 0;
  for (size_t k = 0; k < g_map.size(); k++) {
    if (after[k] != before[k] && diffs++ < 5)
      check(false, "%s changed %s: 0x%x -> 0x%x", why, g_map[k].name.c_str(), before[k], after[k]);
  }
  check(diffs == 0, "%s changed %d registers", why, diffs);
}

// UNMAPPED ADDRESSES
static void test_unmapped() {
  std::vector<uint32_t> addrs = {0x008,  0x00C,  0x014,  0x0FC,  0x144,  0x17C,  0x18C,  0x1FC,  0x214,
                                 0x2FC,  0x310,  0x3FC,  0x418,  0x4FC,  0x53C,  0x5FC,  0x0FFC, 0x1018,
                                 0x101C, 0x10F8, 0x10FC, 0x1100, 0x1FFC, 0x4900, 0x4FFC, 0x5000, 0x7FFC,
                                 0x8000, 0xFFFC, 0x001,  0x002,  0x003,  0x101,  0x4802, 0x2001, 0x3003};
  for (unsigned p = kPorts; p < 16; p++) {
    if (p < 4) {
      addrs.push_back(0x500 + 8 * p);
      addrs.push_back(0x504 + 8 * p);
    }
    addrs.push_back(0x2000 + 0x100 * p);
    addrs.push_back(0x2000 + 0x100 * p + 0xFC);
  }
  for (unsigned s = kStacks; s < 3; s++) {
    if (s < 2) {
      addrs.push_back(0x528 + 8 * s);
      addrs.push_back(0x52C + 8 * s);
    }
    for (unsigned r = 0; r < kRegions; r++) {
      addrs.push_back(0x1008 + 0x20 * r + 8 * s);
      addrs.push_back(0x100C + 0x20 * r + 8 * s);
    }
  }
  addrs.push_back(0x3000 + 4 * kDevGranules);
  addrs.push_back(0x3FFC);

  std::vector<uint32_t> before = snapshot();
  for (uint32_t addr : addrs) {
    bool err = false;
    uint32_t data = apb_read(addr, &err);
    check(err, "no PSLVERR reading unmapped 0x%04x", addr);
    check(data == 0, "unmapped 0x%04x reads 0x%x", addr, data);
    check(apb_write(addr, 0xFFFFFFFFu), "no PSLVERR writing unmapped 0x%04x", addr);
    check(apb_write(addr, 0), "no PSLVERR writing unmapped 0x%04x", addr);
  }
  compare_snapshot(before, "unmapped writes");
}

// EXTENT AND OWNER FENCE
// An extent or owner write holds the ingress exits from its setup phase and keeps PREADY low while
// lines are in flight. It takes effect only at the edge that ends the access phase.
static uint32_t fence_probe(bool extent) {
  g_top->eval();
  return extent ? g_top->probe_extent : g_top->probe_owner;
}

// Drives a write whose lines in flight clear after busy_cycles access cycles. probe reads the
// configuration output that the write changes, and after is its value once the write is taken.
static void held_write(uint32_t addr, uint32_t data, int busy_cycles, const std::function<uint32_t()> &probe,
                       uint32_t before, uint32_t after, bool refused) {
  g_top->apb_psel = 1;
  g_top->apb_penable = 0;
  g_top->apb_pwrite = 1;
  g_top->apb_paddr = addr;
  g_top->apb_pwdata = data;
  g_top->iso_busy = busy_cycles > 0;
  g_top->eval();
  check(!g_top->iso_hold, "hold raised in the setup phase of 0x%04x", addr);
  tick();
  g_top->apb_penable = 1;
  for (int i = 0; i < busy_cycles; i++) {
    g_top->eval();
    check(g_top->iso_hold, "no hold in access cycle %d of 0x%04x", i, addr);
    check(!g_top->apb_pready, "PREADY high with lines in flight, cycle %d of 0x%04x", i, addr);
    check(probe() == before, "0x%04x changed while lines were in flight", addr);
    tick();
    if (i + 1 == busy_cycles) g_top->iso_busy = 0;
  }
  g_top->eval();
  check(g_top->iso_hold, "no hold in the last access cycle of 0x%04x", addr);
  check(g_top->apb_pready, "PREADY low with no line in flight on 0x%04x", addr);
  check(g_top->apb_pslverr == refused, "PSLVERR %d on 0x%04x, expected %d", g_top->apb_pslverr, addr, refused);
  check(probe() == before, "0x%04x changed before its access phase ended", addr);
  tick();
  g_top->apb_psel = 0;
  g_top->apb_penable = 0;
  g_top->apb_pwrite = 0;
  g_top->eval();
  check(!g_top->iso_hold, "hold kept after 0x%04x completed", addr);
  check(probe() == (refused ? before : after), "0x%04x is 0x%x when its access phase ended, expected 0x%x", addr,
        probe(), refused ? before : after);
}

static void fenced_write(uint32_t addr, bool extent, uint32_t data, uint32_t old_value, int busy_cycles) {
  held_write(addr, data, busy_cycles, [extent] { return fence_probe(extent); }, old_value, data, false);
}

static void test_fence() {
  const uint32_t extent_addr = HBC_EXTENT(kPorts - 1, 5);
  const uint32_t owner_addr = HBC_OWNER(kDevGranules - 2);
  write_ok(extent_addr, 0);
  write_ok(owner_addr, 0);
  for (int busy = 0; busy < 4; busy++) {
    const uint32_t extent_value = 0x80000000u | uint32_t(busy + 1);
    const uint32_t owner_value = 0x80000000u | uint32_t(busy % kPorts);
    g_top->probe_port = kPorts - 1;
    g_top->probe_index = 5;
    g_top->probe_granule = kDevGranules - 2;
    const uint32_t extent_before = read_ok(extent_addr);
    const uint32_t owner_before = read_ok(owner_addr);
    fenced_write(extent_addr, true, extent_value, extent_before, busy);
    check(read_ok(extent_addr) == extent_value, "EXTENT after a write that waited %d cycles", busy);
    fenced_write(owner_addr, false, owner_value, owner_before, busy);
    check(read_ok(owner_addr) == owner_value, "OWNER after a write that waited %d cycles", busy);
  }

  // busy lines never stall other registers
  g_top->iso_busy = 1;
  write_ok(HBC_INT_ENABLE, 0x5);
  check(read_ok(HBC_INT_ENABLE) == 0x5, "INT_ENABLE written while lines are in flight");
  check(!g_top->iso_hold, "hold raised by an INT_ENABLE write");
  read_ok(extent_addr);
  check(!g_top->iso_hold, "hold raised by an EXTENT read");
  g_top->iso_busy = 0;
  write_ok(HBC_INT_ENABLE, 0);
}

// REGION DISABLE FENCE
// A REGION_CFG write that disables an enabled region is held like an extent or owner write, and the
// region stays enabled until the edge that ends its access phase. Every other region write, and a
// REGION_CFG write that enables or only resizes a disabled region, completes at once.
static void test_region_fence() {
  const unsigned r = 2, other = 6;
  const uint32_t enabled = 1 | (10 << 8), disabled = 10 << 8;
  auto region_probe = [](unsigned region) {
    return [region] {
      g_top->probe_region = region;
      g_top->eval();
      return uint32_t(g_top->probe_region_cfg);
    };
  };
  // the table entry is put back before the budget it was checked against
  const std::vector<uint32_t> saved_addr = {HBC_REGION_BASE(r), HBC_REGION_STACK_BASE(r, 0), HBC_TABLE(r, 7),
                                            HBC_REGION_SHARE(r, 0), HBC_REGION_BASE(other), HBC_REGION_CFG(r),
                                            HBC_REGION_CFG(other), HBC_MIG_REGION};
  std::vector<uint32_t> saved;
  for (uint32_t addr : saved_addr) saved.push_back(read_ok(addr));
  check((saved[5] & 1) == 0 && (saved[6] & 1) == 0, "regions %u and %u enabled before the test", r, other);
  write_ok(HBC_REGION_BASE(r), r << 10);
  for (int busy = 0; busy < 4; busy++) {
    write_ok(HBC_REGION_CFG(r), enabled);
    held_write(HBC_REGION_CFG(r), 0x1F00, busy, region_probe(r), enabled, disabled, false);
    check(read_ok(HBC_REGION_CFG(r)) == disabled, "REGION_CFG after a disable that waited %d cycles", busy);
  }

  // a disabled region is rewritten and enabled with lines in flight
  g_top->iso_busy = 1;
  write_ok(HBC_REGION_CFG(r), 12 << 8);
  write_ok(HBC_REGION_BASE(r), r << 12);
  write_ok(HBC_REGION_STACK_BASE(r, 0), 0x4000);
  write_ok(HBC_REGION_SHARE(r, 0), 64);
  write_ok(HBC_TABLE(r, 7), 0x005);
  write_ok(HBC_REGION_CFG(r), 1 | (12 << 8));
  check(!g_top->iso_hold, "hold raised by a write to a disabled region");
  check(read_ok(HBC_REGION_CFG(r)) == (1 | (12 << 8)), "region enabled while lines were in flight");
  g_top->iso_busy = 0;

  // a disable of MIG_REGION during a migration waits, then is refused
  write_ok(HBC_REGION_BASE(other), other << 10);
  write_ok(HBC_REGION_CFG(other), enabled);
  write_ok(HBC_MIG_REGION, other);
  g_top->mig_busy = 1;
  held_write(HBC_REGION_CFG(other), disabled, 2, region_probe(other), enabled, disabled, true);
  g_top->mig_busy = 0;
  held_write(HBC_REGION_CFG(other), disabled, 1, region_probe(other), enabled, disabled, false);
  held_write(HBC_REGION_CFG(r), disabled, 0, region_probe(r), 1 | (12 << 8), 12 << 8, false);
  for (size_t i = 0; i < saved_addr.size(); i++) write_ok(saved_addr[i], saved[i]);
  g_top->probe_region = 0;
}

// TABLES, EXTENTS AND OWNERS
static void test_tables(std::mt19937 &rng) {
  for (unsigned r = 0; r < kRegions; r++)
    for (unsigned s = 0; s < kStacks; s++) write_ok(HBC_REGION_SHARE(r, s), 128 | (10 << 8));

  std::vector<uint32_t> extent(kPorts * kHostGranules);
  for (unsigned p = 0; p < kPorts; p++) {
    for (unsigned g = 0; g < kHostGranules; g++) {
      uint32_t value = rng() & (0x80000000u | low_mask(kDevGranW));
      extent[p * kHostGranules + g] = value;
      write_ok(HBC_EXTENT(p, g), value | 0x7F000000u);
    }
  }
  std::vector<uint32_t> owner(kDevGranules);
  for (unsigned d = 0; d < kDevGranules; d++) {
    owner[d] = rng() & (0x80000000u | low_mask(kPortW));
    write_ok(HBC_OWNER(d), owner[d] | 0x0000FF00u);
  }
  std::vector<uint32_t> table(kRegions * kEntries);
  for (unsigned r = 0; r < kRegions; r++) {
    for (unsigned i = 0; i < kEntries; i++) {
      uint32_t value = (((r + i) % kStacks) << 8) | ((r * 7 + i * 5) % kSlots);
      table[r * kEntries + i] = value;
      write_ok(HBC_TABLE(r, i), value);
    }
  }
  std::vector<uint32_t> staging(kEntries);
  for (unsigned i = 0; i < kEntries; i++) {
    staging[i] = ((i % kStacks) << 8) | (127 - 2 * i);
    write_ok(HBC_STAGING(i), staging[i]);
  }

  for (unsigned p = 0; p < kPorts; p++) {
    for (unsigned g = 0; g < kHostGranules; g++) {
      uint32_t expect = extent[p * kHostGranules + g];
      check(read_ok(HBC_EXTENT(p, g)) == expect, "EXTENT[%u][%u] readback", p, g);
      g_top->probe_port = p;
      g_top->probe_index = g;
      g_top->eval();
      check(g_top->probe_extent == expect, "cfg_extent[%u][%u] output", p, g);
    }
  }
  for (unsigned d = 0; d < kDevGranules; d++) {
    check(read_ok(HBC_OWNER(d)) == owner[d], "OWNER[%u] readback", d);
    g_top->probe_granule = d;
    g_top->eval();
    check(g_top->probe_owner == owner[d], "cfg_owner[%u] output", d);
  }
  for (unsigned r = 0; r < kRegions; r++) {
    for (unsigned i = 0; i < kEntries; i++) {
      check(read_ok(HBC_TABLE(r, i)) == table[r * kEntries + i], "TABLE[%u][%u] readback", r, i);
      g_top->probe_region = r;
      g_top->probe_index = i;
      g_top->eval();
      check(g_top->probe_cur_entry == table[r * kEntries + i], "cfg_cur_table[%u][%u] output", r, i);
    }
  }
  for (unsigned i = 0; i < kEntries; i++) {
    check(read_ok(HBC_STAGING(i)) == staging[i], "STAGING[%u] readback", i);
    g_top->probe_index = i;
    g_top->eval();
    check(g_top->probe_stage_entry == staging[i], "cfg_stage_table[%u] output", i);
  }

  // FIELD MASKS
  // An all-ones write sets budget 255 and slot 127. The stack bit is kept
  // only where the build has a second stack.
  const uint32_t stack_bit = (kStacks > 1) ? 0x100u : 0u;
  for (unsigned s = 0; s < kStacks; s++) {
    const Reg *share = find("REGION_SHARE[0][" + std::to_string(s) + "]");
    write_ok(HBC_REGION_SHARE(0, s), 0xFFFFFFFFu);
    check(read_ok(HBC_REGION_SHARE(0, s)) == share->mask, "REGION_SHARE[0][%u] all ones", s);
  }
  const Reg *entry = find("TABLE[0][0]");
  write_ok(HBC_TABLE(0, 0), 0xFFFFFEFFu | stack_bit);
  check(read_ok(HBC_TABLE(0, 0)) == (entry->mask & (0xFFu | stack_bit)), "TABLE[0][0] all ones");
  write_ok(HBC_TABLE(0, 0), table[0]);
  write_ok(HBC_MIG_REGION, 0);
  write_ok(HBC_STAGING(0), 0xFFFFFEFFu | stack_bit);
  check(read_ok(HBC_STAGING(0)) == (entry->mask & (0xFFu | stack_bit)), "STAGING[0] all ones");
  write_ok(HBC_STAGING(0), staging[0]);
  for (unsigned s = 0; s < kStacks; s++) write_ok(HBC_REGION_SHARE(0, s), 128 | (10 << 8));
}

// REGION RULES
static void test_regions() {
  const unsigned r = 3;
  write_ok(HBC_REGION_BASE(r), 0x200);
  write_ok(HBC_REGION_STACK_BASE(r, 0), 0x12345);
  write_ok(HBC_REGION_SHARE(r, 0), 40 | (32 << 8));
  check(read_ok(HBC_REGION_SHARE(r, 0)) == (40 | (32 << 8)), "REGION_SHARE readback");
  g_top->probe_region = r;
  g_top->probe_stack = 0;
  g_top->eval();
  check(g_top->probe_region_base == 0x200, "cfg_region base output");
  check(g_top->probe_stack_base == 0x12345, "cfg_region_stack base output");
  check(g_top->probe_share == (40 | (32 << 8)), "cfg_region_stack share output");

  write_refused(HBC_REGION_CFG(r), 1 | (10 << 8), "base not aligned to 2^10");
  write_refused(HBC_REGION_CFG(r), 1 | (9 << 8), "size_log2 below 10");
  write_refused(HBC_REGION_CFG(r), 1 | ((kDevLineW + 1) << 8), "size_log2 above DEV_LINE_W");
  write_ok(HBC_REGION_CFG(r), 0 | (31 << 8));
  check(read_ok(HBC_REGION_CFG(r)) == (31u << 8), "disabled REGION_CFG keeps any size");
  write_ok(HBC_REGION_BASE(r), 0x400);
  write_ok(HBC_REGION_CFG(r), 1 | (10 << 8));
  check(read_ok(HBC_REGION_CFG(r)) == (1 | (10 << 8)), "REGION_CFG enabled");
  g_top->eval();
  check(g_top->probe_region_cfg == (1 | (10 << 8)), "cfg_region enable output");

  write_refused(HBC_REGION_BASE(r), 0x800, "region enabled");
  write_refused(HBC_REGION_STACK_BASE(r, 0), 0x1, "region enabled");
  write_refused(HBC_REGION_SHARE(r, 0), 0x0101, "region enabled");
  if (kStacks > 1) write_refused(HBC_REGION_STACK_BASE(r, 1), 0x1, "region enabled");
  write_refused(HBC_REGION_CFG(r), 1 | (10 << 8), "enabled region re-enabled");
  write_refused(HBC_REGION_CFG(r), 1 | (12 << 8), "enabled region resized");
  write_refused(HBC_TABLE(r, 0), 0x001, "TABLE of enabled region");

  // Another region is unaffected.
  write_ok(HBC_REGION_BASE(r + 1), 0x800);
  write_ok(HBC_TABLE(r + 1, 0), 0x001);

  // Disable: enable clears and size_log2 is kept whatever the write carries.
  write_ok(HBC_REGION_CFG(r), 0);
  check(read_ok(HBC_REGION_CFG(r)) == (10u << 8), "REGION_CFG disabled keeps size 10");
  write_ok(HBC_REGION_BASE(r), 0);
  write_ok(HBC_REGION_CFG(r), 1 | (kDevLineW << 8));
  check(read_ok(HBC_REGION_CFG(r)) == (1 | (kDevLineW << 8)), "region of the whole device space");
  write_ok(HBC_REGION_CFG(r), 0x1F00);
  check(read_ok(HBC_REGION_CFG(r)) == (kDevLineW << 8), "disable ignores the size field");
  write_ok(HBC_REGION_CFG(r), 10 << 8);

  // REGION_CFG of MIG_REGION is refused while a migration runs.
  write_ok(HBC_REGION_BASE(5), 0x400);
  write_ok(HBC_REGION_CFG(5), 1 | (10 << 8));
  write_ok(HBC_MIG_REGION, 5);
  g_top->mig_busy = 1;
  write_refused(HBC_REGION_CFG(5), 0, "MIG_REGION during migration");
  write_refused(HBC_REGION_CFG(5), 1 | (10 << 8), "MIG_REGION during migration");
  write_ok(HBC_REGION_CFG(r), 1 | (10 << 8));
  write_ok(HBC_REGION_CFG(r), 10 << 8);
  g_top->mig_busy = 0;
  write_ok(HBC_REGION_CFG(5), 10 << 8);
  check(read_ok(HBC_REGION_CFG(5)) == (10u << 8), "MIG_REGION disabled after migration");
  write_ok(HBC_MIG_REGION, 0);
}

// REGION FIELDS PER REGION AND STACK
// Each region and stack gets its own values, so a read or an output that takes another region's or
// stack's field shows up. Every region is disabled here, and the old values are put back.
static void test_region_stacks() {
  std::vector<uint32_t> old_base(kRegions), old_stack(kRegions * kStacks), old_share(kRegions * kStacks);
  for (unsigned r = 0; r < kRegions; r++) {
    old_base[r] = read_ok(HBC_REGION_BASE(r));
    for (unsigned s = 0; s < kStacks; s++) {
      old_stack[r * kStacks + s] = read_ok(HBC_REGION_STACK_BASE(r, s));
      old_share[r * kStacks + s] = read_ok(HBC_REGION_SHARE(r, s));
    }
  }

  auto base_of = [](unsigned r) { return ((r + 1) * 0x5A5u << 10) & low_mask(kDevLineW); };
  auto stack_of = [](unsigned r, unsigned s) { return (0x13579Bu * (r * kStacks + s + 1)) & low_mask(kStackLineW); };
  auto share_of = [](unsigned r, unsigned s) { return (11 + 17 * (r * kStacks + s)) % 256 | ((3 + 5 * r + s) % 128) << 8; };
  for (unsigned r = 0; r < kRegions; r++) {
    write_ok(HBC_REGION_BASE(r), base_of(r));
    for (unsigned s = 0; s < kStacks; s++) {
      write_ok(HBC_REGION_STACK_BASE(r, s), stack_of(r, s));
      write_ok(HBC_REGION_SHARE(r, s), share_of(r, s));
    }
  }
  for (unsigned r = 0; r < kRegions; r++) {
    check(read_ok(HBC_REGION_BASE(r)) == base_of(r), "REGION_BASE[%u] readback", r);
    g_top->probe_region = r;
    for (unsigned s = 0; s < kStacks; s++) {
      check(read_ok(HBC_REGION_STACK_BASE(r, s)) == stack_of(r, s), "REGION_STACK_BASE[%u][%u] readback", r, s);
      check(read_ok(HBC_REGION_SHARE(r, s)) == share_of(r, s), "REGION_SHARE[%u][%u] readback", r, s);
      g_top->probe_stack = s;
      g_top->eval();
      check(g_top->probe_region_base == base_of(r), "cfg_region[%u] base output", r);
      check(g_top->probe_stack_base == stack_of(r, s), "cfg_region_stack[%u][%u] base output", r, s);
      check(g_top->probe_share == share_of(r, s), "cfg_region_stack[%u][%u] share output", r, s);
    }
  }

  for (unsigned r = 0; r < kRegions; r++) {
    write_ok(HBC_REGION_BASE(r), old_base[r]);
    for (unsigned s = 0; s < kStacks; s++) {
      write_ok(HBC_REGION_STACK_BASE(r, s), old_stack[r * kStacks + s]);
      write_ok(HBC_REGION_SHARE(r, s), old_share[r * kStacks + s]);
    }
  }
}

// BITS OUTSIDE THE FIELDS
// Writes ignore the bits outside a field and reads return 0 there, so an all-ones write reads back
// as the field mask. The build-dependent fields keep the low bits of the write, so in the small
// build an OWNER write naming port 2 or 3 stores port 0 or 1.
static void test_field_bits() {
  const unsigned r = 4, p = kPorts - 1, g = 17, d = kDevGranules - 3;
  const uint32_t saved_base = read_ok(HBC_REGION_BASE(r));
  const uint32_t saved_cfg = read_ok(HBC_REGION_CFG(r));
  check((saved_cfg & 1) == 0, "region %u enabled before the test", r);
  g_top->probe_region = r;

  write_ok(HBC_REGION_BASE(r), 0xFFFFFFFFu);
  check(read_ok(HBC_REGION_BASE(r)) == low_mask(kDevLineW), "REGION_BASE[%u] all ones reads 0x%x", r,
        read_ok(HBC_REGION_BASE(r)));
  g_top->eval();
  check(g_top->probe_region_base == low_mask(kDevLineW), "cfg_region base after an all-ones write");
  for (unsigned s = 0; s < kStacks; s++) {
    const uint32_t saved = read_ok(HBC_REGION_STACK_BASE(r, s));
    write_ok(HBC_REGION_STACK_BASE(r, s), 0xFFFFFFFFu);
    check(read_ok(HBC_REGION_STACK_BASE(r, s)) == low_mask(kStackLineW), "REGION_STACK_BASE[%u][%u] all ones reads 0x%x",
          r, s, read_ok(HBC_REGION_STACK_BASE(r, s)));
    g_top->probe_stack = s;
    g_top->eval();
    check(g_top->probe_stack_base == low_mask(kStackLineW), "cfg_region_stack base after an all-ones write");
    write_ok(HBC_REGION_STACK_BASE(r, s), saved);
  }
  write_ok(HBC_REGION_BASE(r), saved_base);

  // a disabled region keeps any size, 0 and 31 included
  write_ok(HBC_REGION_CFG(r), 0xFFFFFFFEu);
  check(read_ok(HBC_REGION_CFG(r)) == 0x1F00u, "REGION_CFG[%u] after 0xFFFFFFFE reads 0x%x", r, read_ok(HBC_REGION_CFG(r)));
  write_ok(HBC_REGION_CFG(r), 0xFFFF00FEu);
  check(read_ok(HBC_REGION_CFG(r)) == 0u, "REGION_CFG[%u] size 0 reads 0x%x", r, read_ok(HBC_REGION_CFG(r)));
  write_refused(HBC_REGION_CFG(r), 0xFFFFFFFFu, "enable with size 31");
  write_ok(HBC_REGION_CFG(r), saved_cfg);

  const uint32_t saved_extent = read_ok(HBC_EXTENT(p, g));
  write_ok(HBC_EXTENT(p, g), 0xFFFFFFFFu);
  check(read_ok(HBC_EXTENT(p, g)) == (0x80000000u | low_mask(kDevGranW)), "EXTENT[%u][%u] all ones reads 0x%x", p, g,
        read_ok(HBC_EXTENT(p, g)));
  write_ok(HBC_EXTENT(p, g), saved_extent);

  const uint32_t saved_owner = read_ok(HBC_OWNER(d));
  g_top->probe_granule = d;
  for (uint32_t port = 0; port < 4; port++) {
    write_ok(HBC_OWNER(d), 0x80000000u | 0x7FFFFFFCu | port);
    const uint32_t kept = port & low_mask(kPortW);
    check(read_ok(HBC_OWNER(d)) == (0x80000000u | kept), "OWNER[%u] naming port %u reads 0x%x", d, port,
          read_ok(HBC_OWNER(d)));
    g_top->eval();
    check(g_top->probe_owner == (0x80000000u | kept), "cfg_owner[%u] naming port %u is 0x%x, expected 0x%x", d, port,
          g_top->probe_owner, 0x80000000u | kept);
  }
  write_ok(HBC_OWNER(d), saved_owner);

  // MIG_CTRL is refused in automatic mode whatever bit 0 holds
  write_ok(HBC_CTRL, 0x3);
  check(apb_write(HBC_MIG_CTRL, 0), "MIG_CTRL write of 0 not refused in automatic mode");
  g_top->eval();
  check(g_top->sw_mig_start == 0, "sw_mig_start after a MIG_CTRL write of 0");
  write_ok(HBC_CTRL, 0x1);
  write_ok(HBC_MIG_CTRL, 0xFFFFFFFEu);
  g_top->eval();
  check(g_top->sw_mig_start == 0, "sw_mig_start after a MIG_CTRL write with bit 0 clear");
  g_top->probe_region = 0;
  g_top->probe_stack = 0;
  g_top->probe_granule = 0;
}

// BUDGET CHECKED AT THE WRITE ONLY
// A STAGING or TABLE entry is checked against its region's budget only when it is written. A later
// MIG_REGION write or a lower budget leaves it in place, and a MIG_CTRL start still goes out. A
// migration of a disabled region leaves that region's bases and shares writable.
static void test_budget_at_write() {
  const unsigned wide = 6, narrow = 7, entry = 9;
  const uint32_t saved_region = read_ok(HBC_MIG_REGION);
  const uint32_t saved_staging = read_ok(HBC_STAGING(entry));
  const uint32_t saved_table = read_ok(HBC_TABLE(narrow, entry));
  std::vector<uint32_t> saved_share;
  for (unsigned r : {wide, narrow})
    for (unsigned s = 0; s < kStacks; s++) saved_share.push_back(read_ok(HBC_REGION_SHARE(r, s)));
  check((read_ok(HBC_REGION_CFG(wide)) & 1) == 0 && (read_ok(HBC_REGION_CFG(narrow)) & 1) == 0,
        "regions %u and %u enabled before the test", wide, narrow);

  write_ok(HBC_REGION_SHARE(wide, 0), 128);
  write_ok(HBC_REGION_SHARE(narrow, 0), 100);
  write_ok(HBC_MIG_REGION, wide);
  write_ok(HBC_STAGING(entry), 120);
  write_ok(HBC_TABLE(narrow, entry), 90);
  write_ok(HBC_MIG_REGION, narrow);
  check(read_ok(HBC_STAGING(entry)) == 120, "STAGING[%u] changed by a MIG_REGION write", entry);
  write_refused(HBC_STAGING(entry + 1), 120, "slot at or above the new MIG_REGION's budget");
  write_ok(HBC_REGION_SHARE(narrow, 0), 64);
  check(read_ok(HBC_STAGING(entry)) == 120, "STAGING[%u] changed by a lower budget", entry);
  check(read_ok(HBC_TABLE(narrow, entry)) == 90, "TABLE[%u][%u] changed by a lower budget", narrow, entry);
  g_top->probe_region = narrow;
  g_top->probe_index = entry;
  g_top->eval();
  check(g_top->probe_stage_entry == 120, "cfg_stage_table[%u] is %u after MIG_REGION moved", entry,
        unsigned(g_top->probe_stage_entry));
  check(g_top->probe_cur_entry == 90, "cfg_cur_table[%u][%u] is %u after its budget fell", narrow, entry,
        unsigned(g_top->probe_cur_entry));

  write_ok(HBC_REGION_BASE(narrow), narrow << 10);
  write_ok(HBC_REGION_CFG(narrow), 1 | (10 << 8));
  check(read_ok(HBC_REGION_CFG(narrow)) == (1 | (10 << 8)), "region %u with an entry past its budget not enabled", narrow);
  write_ok(HBC_MIG_CTRL, 1);
  g_top->eval();
  check(g_top->sw_mig_start == 1, "no sw_mig_start with a staging entry past the budget");
  g_top->mig_busy = 1;
  tick();
  g_top->mig_busy = 0;
  idle(2);
  write_ok(HBC_REGION_CFG(narrow), 10 << 8);

  // a migration of a disabled MIG_REGION leaves its geometry writable
  const uint32_t saved_stack_base = read_ok(HBC_REGION_STACK_BASE(narrow, 0));
  write_ok(HBC_MIG_REGION, narrow);
  g_top->mig_busy = 1;
  write_ok(HBC_REGION_BASE(narrow), narrow << 12);
  write_ok(HBC_REGION_STACK_BASE(narrow, 0), 0x3000);
  write_ok(HBC_REGION_SHARE(narrow, 0), 96);
  write_refused(HBC_REGION_CFG(narrow), 1 | (12 << 8), "enable of MIG_REGION during its migration");
  write_refused(HBC_TABLE(narrow, entry), 1, "TABLE of MIG_REGION during its migration");
  g_top->mig_busy = 0;
  idle(2);
  write_ok(HBC_REGION_STACK_BASE(narrow, 0), saved_stack_base);

  for (unsigned s = 0; s < kStacks; s++) {
    write_ok(HBC_REGION_SHARE(narrow, s), 128);
    write_ok(HBC_REGION_SHARE(wide, s), 128);
  }
  write_ok(HBC_TABLE(narrow, entry), saved_table);
  write_ok(HBC_MIG_REGION, wide);
  write_ok(HBC_STAGING(entry), saved_staging);
  write_ok(HBC_MIG_REGION, saved_region);
  size_t k = 0;
  for (unsigned r : {wide, narrow})
    for (unsigned s = 0; s < kStacks; s++) write_ok(HBC_REGION_SHARE(r, s), saved_share[k++]);
  write_ok(HBC_REGION_BASE(narrow), 0);
  g_top->probe_region = 0;
  g_top->probe_index = 0;
}

// TABLE AND STAGING RULES
static void test_table_rules() {
  const unsigned r = 2;
  write_ok(HBC_REGION_SHARE(r, 0), 10);
  write_ok(HBC_TABLE(r, 5), 9);
  check(read_ok(HBC_TABLE(r, 5)) == 9, "TABLE slot below budget");
  write_refused(HBC_TABLE(r, 5), 10, "slot at budget");
  write_refused(HBC_TABLE(r, 5), 63, "slot above budget");
  if (kStacks > 1) {
    write_ok(HBC_REGION_SHARE(r, 1), 3);
    write_ok(HBC_TABLE(r, 6), 0x102);
    write_refused(HBC_TABLE(r, 6), 0x103, "stack 1 slot at budget");
  } else {
    write_refused(HBC_TABLE(r, 6), 0x100, "stack beyond the build");
  }
  write_ok(HBC_REGION_SHARE(r, 0), 100);
  write_ok(HBC_TABLE(r, 5), 99);
  check(read_ok(HBC_TABLE(r, 5)) == 99, "TABLE slot above 64 below budget");
  write_refused(HBC_TABLE(r, 5), 100, "slot at budget above 64");
  write_refused(HBC_TABLE(r, 5), 127, "slot 127 above budget");
  write_ok(HBC_REGION_SHARE(r, 0), 128);
  write_ok(HBC_TABLE(r, 5), 127);
  check(read_ok(HBC_TABLE(r, 5)) == 127, "slot 127 with budget 128");
  write_ok(HBC_TABLE(r, 5), 0x80 | 3);
  check(read_ok(HBC_TABLE(r, 5)) == 3, "TABLE bit 7 is not part of the slot");
  write_ok(HBC_REGION_SHARE(r, 0), 0xFF);
  check(read_ok(HBC_REGION_SHARE(r, 0)) == 0xFF, "budget field holds 8 bits");
  write_ok(HBC_TABLE(r, 5), 127);
  write_ok(HBC_REGION_SHARE(r, 0), 0);
  write_refused(HBC_TABLE(r, 5), 0, "zero budget");

  // STAGING uses the budget of MIG_REGION.
  write_ok(HBC_REGION_SHARE(6, 0), 20);
  write_ok(HBC_MIG_REGION, 6);
  write_ok(HBC_STAGING(1), 19);
  write_refused(HBC_STAGING(1), 20, "staging slot at MIG_REGION budget");
  write_ok(HBC_REGION_SHARE(6, 0), 65);
  write_ok(HBC_STAGING(1), 64);
  check(read_ok(HBC_STAGING(1)) == 64, "staging slot 64 below budget 65");
  write_refused(HBC_STAGING(1), 65, "staging slot at MIG_REGION budget 65");
  write_ok(HBC_REGION_SHARE(6, 0), 20);
  write_ok(HBC_STAGING(1), 19);
  if (kStacks > 1) {
    write_ok(HBC_REGION_SHARE(6, 1), 5);
    write_ok(HBC_STAGING(2), 0x104);
    write_refused(HBC_STAGING(2), 0x105, "staging stack 1 slot at budget");
  } else {
    write_refused(HBC_STAGING(2), 0x100, "staging stack beyond the build");
  }
  write_ok(HBC_MIG_REGION, 2);
  write_refused(HBC_STAGING(1), 0, "staging with MIG_REGION budget zero");
  write_ok(HBC_MIG_REGION, 6);

  g_top->mig_busy = 1;
  write_refused(HBC_STAGING(1), 3, "staging during migration");
  write_refused(HBC_MIG_REGION, 1, "MIG_REGION during migration");
  write_ok(HBC_TABLE(r + 5, 0), 0x000);
  g_top->mig_busy = 0;

  write_ok(HBC_CTRL, 0x3);
  write_refused(HBC_STAGING(1), 3, "staging in automatic mode");
  write_refused(HBC_MIG_REGION, 1, "MIG_REGION in automatic mode");
  write_refused(HBC_MIG_CTRL, 1, "MIG_CTRL in automatic mode");
  check(read_ok(HBC_MIG_REGION) == 6, "MIG_REGION unchanged");
  write_ok(HBC_CTRL, 0x1);
  write_ok(HBC_STAGING(1), 3);
  check(read_ok(HBC_STAGING(1)) == 3, "staging writable again");
}

// MIGRATION START
static void test_mig_ctrl() {
  write_ok(HBC_MIG_CTRL, 1);
  g_top->eval();
  check(g_top->sw_mig_start == 1, "sw_mig_start after accepted start");
  tick();
  check(g_top->sw_mig_start == 0, "sw_mig_start is one cycle");
  check((read_ok(HBC_MIG_STATUS) & 1) == 1, "MIG_STATUS busy before the engine raises busy");
  check(apb_write(HBC_STAGING(0), 0), "STAGING refused before the engine raises busy");
  g_top->mig_busy = 1;
  tick();
  g_top->mig_busy = 0;
  tick();
  check((read_ok(HBC_MIG_STATUS) & 1) == 0, "MIG_STATUS idle once the engine is idle");
  write_ok(HBC_MIG_CTRL, 0);
  g_top->eval();
  check(g_top->sw_mig_start == 0, "no sw_mig_start for a zero write");
  g_top->mig_busy = 1;
  check(apb_write(HBC_MIG_CTRL, 1), "MIG_CTRL refused while busy");
  g_top->eval();
  check(g_top->sw_mig_start == 0, "no sw_mig_start for a refused write");
  g_top->mig_busy = 0;
}

// START AGAINST REGION WRITES
// One APB access has its access phase in a chosen cycle around a migration start in cycle 0. The
// rebalancer's start follows its 64 staging writes, and a software start is a MIG_CTRL write whose
// access phase is cycle 0. The engine model raises busy in cycle busy_from. Returns PSLVERR of the
// access and, for a read, its data.
struct Probe {
  bool write;
  uint32_t addr;
  uint32_t data;
  int access;
};

static bool run_start(bool automatic, unsigned region, const Probe &probe, int busy_from, uint32_t *read_data) {
  const int first = automatic ? -int(kEntries) : -1;
  const int last = std::max(busy_from, probe.access) + 2;
  bool slverr = false;
  for (int c = first; c <= last; c++) {
    const bool staging = automatic && c < 0;
    g_top->rebal_valid = staging;
    g_top->rebal_to_staging = staging;
    g_top->rebal_region = region;
    g_top->rebal_index = staging ? unsigned(c + int(kEntries)) : 0;
    g_top->rebal_stack = 0;
    g_top->rebal_slot = staging ? unsigned(c + int(kEntries)) : 0;
    g_top->auto_start = automatic && c == 0;
    g_top->mig_busy = c >= busy_from;

    const bool start_write = !automatic && (c == -1 || c == 0);
    const bool probe_phase = c == probe.access - 1 || c == probe.access;
    g_top->apb_psel = start_write || probe_phase;
    g_top->apb_penable = (!automatic && c == 0) || c == probe.access;
    g_top->apb_pwrite = start_write || (probe_phase && probe.write);
    g_top->apb_paddr = start_write ? HBC_MIG_CTRL : probe_phase ? probe.addr : 0;
    g_top->apb_pwdata = start_write ? 1 : probe_phase ? probe.data : 0;
    g_top->eval();
    if (start_write && c == 0) check(!g_top->apb_pslverr, "MIG_CTRL start refused");
    if (c == probe.access) {
      check(g_top->apb_pready == 1, "PREADY low on access to 0x%04x", probe.addr);
      slverr = g_top->apb_pslverr;
      if (read_data) *read_data = g_top->apb_prdata;
    }
    tick();
  }
  g_top->rebal_valid = 0;
  g_top->rebal_to_staging = 0;
  g_top->auto_start = 0;
  g_top->apb_psel = 0;
  g_top->apb_penable = 0;
  g_top->apb_pwrite = 0;
  return slverr;
}

// Ends the migration of the last run_start, checks that MIG_STATUS reads idle again, and puts both
// regions back to enabled.
static void end_start(unsigned region, unsigned other) {
  g_top->mig_busy = 0;
  idle(2);
  check((read_ok(HBC_MIG_STATUS) & 1) == 0, "MIG_STATUS idle once the engine is idle");
  for (unsigned r : {region, other}) {
    if ((read_ok(HBC_REGION_CFG(r)) & 1) == 0) write_ok(HBC_REGION_CFG(r), 1 | (10 << 8));
  }
}

// A migration runs from the cycle of its start, so REGION_CFG of MIG_REGION is refused in that cycle
// and every cycle after it, whether the engine's busy comes one, two or three cycles later. The region
// stays enabled and its TABLE stays locked. REGION_CFG of another region is taken, and MIG_STATUS
// reads busy from the start on.
static void test_start_region(bool automatic) {
  const unsigned region = 5, other = 6;
  const char *how = automatic ? "automatic" : "software";
  write_ok(HBC_CTRL, 0x1);
  for (unsigned r : {region, other}) {
    write_ok(HBC_REGION_CFG(r), 10 << 8);
    write_ok(HBC_REGION_BASE(r), r << 10);
    for (unsigned s = 0; s < kStacks; s++) write_ok(HBC_REGION_SHARE(r, s), 64);
    write_ok(HBC_REGION_CFG(r), 1 | (10 << 8));
  }
  write_ok(HBC_MIG_REGION, automatic ? other : region);
  if (automatic) write_ok(HBC_CTRL, 0x3);

  // The MIG_CTRL write of a software start has its access phase in cycle 0, so the next setup phase
  // is cycle 1 at the earliest.
  const int first_access = automatic ? 0 : 2;
  const int first_setup = automatic ? 0 : 1;
  for (int delay = 1; delay <= 3; delay++) {
    const int busy_from = automatic ? delay : delay + 1;
    for (int access = first_access; access <= busy_from; access++) {
      bool slverr = run_start(automatic, region, {true, HBC_REGION_CFG(region), 10 << 8, access}, busy_from, nullptr);
      check(slverr, "%s start, busy in cycle %d: REGION_CFG disable of MIG_REGION in cycle %d not refused", how,
            busy_from, access);
      check(read_ok(HBC_MIG_REGION) == region, "%s start: MIG_REGION is %u", how, region);
      check(read_ok(HBC_REGION_CFG(region)) == (1 | (10 << 8)),
            "%s start, busy in cycle %d: MIG_REGION disabled by a write in cycle %d", how, busy_from, access);
      check(apb_write(HBC_TABLE(region, 0), 0), "%s start: TABLE of MIG_REGION taken during the migration", how);
      end_start(region, other);

      slverr = run_start(automatic, region, {true, HBC_REGION_CFG(other), 10 << 8, access}, busy_from, nullptr);
      check(!slverr, "%s start, busy in cycle %d: REGION_CFG disable of another region in cycle %d refused", how,
            busy_from, access);
      check(read_ok(HBC_REGION_CFG(other)) == (10u << 8),
            "%s start, busy in cycle %d: other region not disabled by a write in cycle %d", how, busy_from, access);
      check(read_ok(HBC_REGION_CFG(region)) == (1 | (10 << 8)), "%s start: MIG_REGION left enabled", how);
      end_start(region, other);
    }
    for (int setup = first_setup; setup <= busy_from; setup++) {
      uint32_t status = 0;
      run_start(automatic, region, {false, HBC_MIG_STATUS, 0, setup + 1}, busy_from, &status);
      check((status & 1) == 1, "%s start, busy in cycle %d: MIG_STATUS read with setup in cycle %d reads idle", how,
            busy_from, setup);
      end_start(region, other);
    }
  }

  write_ok(HBC_CTRL, 0x1);
  for (unsigned r : {region, other}) write_ok(HBC_REGION_CFG(r), 10 << 8);
  write_ok(HBC_MIG_REGION, 0);
}

// A software migration of a disabled MIG_REGION swaps its table at the end, so TABLE writes to it
// are refused from the cycle after the start, while TABLE writes to another disabled region are
// taken.
static void test_table_of_disabled_mig_region() {
  const unsigned region = 5, other = 6;
  write_ok(HBC_CTRL, 0x1);
  for (unsigned r : {region, other}) {
    write_ok(HBC_REGION_CFG(r), 10 << 8);
    write_ok(HBC_REGION_BASE(r), r << 10);
    for (unsigned s = 0; s < kStacks; s++) write_ok(HBC_REGION_SHARE(r, s), 64);
  }
  write_ok(HBC_MIG_REGION, region);
  for (int busy_from = 2; busy_from <= 4; busy_from++) {
    for (int access = 2; access <= busy_from + 1; access++) {
      bool slverr = run_start(false, region, {true, HBC_TABLE(region, 3), 1, access}, busy_from, nullptr);
      check(slverr, "TABLE of a disabled MIG_REGION taken in cycle %d, busy from %d", access, busy_from);
      check(read_ok(HBC_TABLE(region, 3)) != 1, "TABLE[%u][3] written during the migration", region);
      g_top->mig_busy = 0;
      idle(2);

      const uint32_t value = uint32_t(access + busy_from) % kSlots;
      slverr = run_start(false, region, {true, HBC_TABLE(other, 3), value, access}, busy_from, nullptr);
      check(!slverr, "TABLE of another disabled region refused in cycle %d, busy from %d", access, busy_from);
      check(read_ok(HBC_TABLE(other, 3)) == value, "TABLE[%u][3] not written", other);
      g_top->mig_busy = 0;
      idle(2);
    }
  }
  check((read_ok(HBC_MIG_STATUS) & 1) == 0, "MIG_STATUS idle once the engine is idle");
  write_ok(HBC_MIG_REGION, 0);
}

// REBALANCER WRITES AND SWAP
static void test_rebal_and_swap() {
  for (unsigned s = 0; s < kStacks; s++) write_ok(HBC_REGION_SHARE(4, s), 64);
  write_ok(HBC_MIG_REGION, 0);
  for (unsigned i = 0; i < kEntries; i++) {
    g_top->rebal_valid = 1;
    g_top->rebal_to_staging = 1;
    g_top->rebal_region = 4;
    g_top->rebal_index = i;
    g_top->rebal_stack = (i / 3) % kStacks;
    g_top->rebal_slot = (i * 11) % kSlots;
    tick();
  }
  g_top->rebal_valid = 0;
  check(read_ok(HBC_MIG_REGION) == 4, "rebalancer write sets MIG_REGION");
  for (unsigned i = 0; i < kEntries; i++) {
    uint32_t expect = (((i / 3) % kStacks) << 8) | ((i * 11) % kSlots);
    check(read_ok(HBC_STAGING(i)) == expect, "STAGING[%u] from the rebalancer", i);
  }

  std::vector<uint32_t> before = snapshot();
  write_ok(HBC_REGION_BASE(4), 0x400);
  write_ok(HBC_REGION_CFG(4), 1 | (10 << 8));
  g_top->mig_swap = 1;
  tick();
  g_top->mig_swap = 0;
  for (unsigned i = 0; i < kEntries; i++) {
    uint32_t expect = (((i / 3) % kStacks) << 8) | ((i * 11) % kSlots);
    check(read_ok(HBC_TABLE(4, i)) == expect, "TABLE[4][%u] after swap", i);
  }
  for (unsigned r = 0; r < kRegions; r++) {
    if (r == 4) continue;
    for (unsigned i = 0; i < kEntries; i += 9) {
      const Reg *reg = find("TABLE[" + std::to_string(r) + "][" + std::to_string(i) + "]");
      check(read_ok(HBC_TABLE(r, i)) == before[reg - &g_map[0]], "TABLE[%u][%u] untouched by swap", r, i);
    }
  }
  for (unsigned i = 0; i < kEntries; i++) {
    uint32_t expect = (((i / 3) % kStacks) << 8) | ((i * 11) % kSlots);
    check(read_ok(HBC_STAGING(i)) == expect, "STAGING[%u] kept after swap", i);
  }
  write_ok(HBC_REGION_CFG(4), 10 << 8);
}

// ERROR STATUS
static void error_event(unsigned mask, unsigned kind, unsigned is_write, uint64_t addr) {
  g_top->err_valid = mask;
  uint32_t kinds = 0;
  for (unsigned p = 0; p < kPorts; p++) kinds |= kind << (2 * p);
  g_top->err_kind_flat = kinds;
  g_top->err_is_write = is_write ? mask : 0;
  g_top->err_addr = addr;
  tick();
  g_top->err_valid = 0;
}

static uint64_t error_addr() { return read_ok(HBC_ERR_ADDR_LO) | (uint64_t(read_ok(HBC_ERR_ADDR_HI)) << 32); }

static void test_errors() {
  write_ok(HBC_INT_STATUS, 0xF);
  write_ok(HBC_ERR_STATUS, 0x107);
  const unsigned last = kPorts - 1;
  const uint64_t addr = 0x2ABCDE040ull;
  error_event(1u << last, 1, 1, addr);
  check(read_ok(HBC_ERR_STATUS) == 0x1, "isolation error sets ERR_STATUS[0]");
  check(read_ok(HBC_ERR_INFO) == (last | (1 << 4) | (1 << 8)), "ERR_INFO of the first error: 0x%x",
        read_ok(HBC_ERR_INFO));
  check(error_addr() == addr + last, "ERR_ADDR of the first error");
  check((read_ok(HBC_INT_STATUS) & 1) == 1, "INT_STATUS[0] set by an error");

  error_event(1u, 3, 0, 0x1000);
  check(read_ok(HBC_ERR_STATUS) == 0x105, "second error sets its kind and the overflow bit");
  check(read_ok(HBC_ERR_INFO) == (last | (1 << 4) | (1 << 8)), "ERR_INFO holds the first error");
  check(error_addr() == addr + last, "ERR_ADDR holds the first error");

  write_ok(HBC_ERR_STATUS, 0x1);
  check(read_ok(HBC_ERR_STATUS) == 0x104, "W1C clears only the written bit");
  error_event(1u, 2, 0, 0x2000);
  check(read_ok(HBC_ERR_STATUS) == 0x106, "status not cleared, error is not first");
  check(error_addr() == addr + last, "ERR_ADDR kept while status is nonzero");
  write_ok(HBC_ERR_STATUS, 0x106);
  check(read_ok(HBC_ERR_STATUS) == 0, "ERR_STATUS cleared");

  // Two ports in one cycle: the lowest port is the first error.
  const unsigned two = kPorts > 2 ? 0x6u : 0x3u;
  const unsigned low = kPorts > 2 ? 1u : 0u;
  error_event(two, 2, 0, 0x3000000C0ull);
  check(read_ok(HBC_ERR_STATUS) == 0x102, "two errors in one cycle set overflow");
  check(read_ok(HBC_ERR_INFO) == (low | (2 << 8)), "lowest port is first: 0x%x", read_ok(HBC_ERR_INFO));
  check(error_addr() == 0x3000000C0ull + low, "address of the lowest port");

  // A clear and a new error in the same cycle: the new error is the first one.
  g_top->apb_psel = 1;
  g_top->apb_pwrite = 1;
  g_top->apb_paddr = HBC_ERR_STATUS;
  g_top->apb_pwdata = 0x107;
  tick();
  g_top->apb_penable = 1;
  g_top->err_valid = 1;
  g_top->err_kind_flat = 3;
  g_top->err_is_write = 1;
  g_top->err_addr = 0x44;
  tick();
  clear_inputs();
  check(read_ok(HBC_ERR_STATUS) == 0x4, "error in the clearing cycle is kept alone");
  check(read_ok(HBC_ERR_INFO) == ((1 << 4) | (3 << 8)), "error in the clearing cycle is first");
  check(error_addr() == 0x44, "address of the error in the clearing cycle");

  // An event with kind ERR_NONE is not an error.
  write_ok(HBC_ERR_STATUS, 0x107);
  error_event(1u, 0, 0, 0x55);
  check(read_ok(HBC_ERR_STATUS) == 0, "kind NONE ignored");

  // ERR_STATUS writes never fail, and zeros clear nothing.
  error_event(1u, 1, 0, 0x66);
  write_ok(HBC_ERR_STATUS, 0);
  check(read_ok(HBC_ERR_STATUS) == 1, "zero W1C write clears nothing");
  write_ok(HBC_ERR_STATUS, 0xFFFFFFFFu);
  check(read_ok(HBC_ERR_STATUS) == 0, "all-ones W1C write clears everything");
  write_ok(HBC_INT_STATUS, 0xF);
}

// INTERRUPTS
static void pulse_int_source(unsigned bit) {
  if (bit == 0) {
    error_event(1u, 1, 0, 0x80);
    return;
  }
  if (bit == 1) g_top->evt_mig_done = 1;
  if (bit == 2) g_top->evt_mig_refused = 1;
  if (bit == 3) g_top->evt_rebal_noslot = 1;
  tick();
  g_top->evt_mig_done = 0;
  g_top->evt_mig_refused = 0;
  g_top->evt_rebal_noslot = 0;
}

static void test_interrupts() {
  write_ok(HBC_INT_ENABLE, 0);
  write_ok(HBC_INT_STATUS, 0xF);
  write_ok(HBC_ERR_STATUS, 0x107);
  for (unsigned bit = 0; bit < 4; bit++) {
    pulse_int_source(bit);
    check(read_ok(HBC_INT_STATUS) == (1u << bit), "INT_STATUS bit %u set by its event", bit);
    idle(2);
    check(g_top->irq == 0, "irq low while INT_ENABLE is zero (bit %u)", bit);
    write_ok(HBC_INT_ENABLE, 0xF & ~(1u << bit));
    idle(2);
    check(g_top->irq == 0, "irq low while bit %u is disabled", bit);
    write_ok(HBC_INT_ENABLE, 1u << bit);
    g_top->eval();
    check(g_top->irq == 0, "irq is registered (bit %u)", bit);
    tick();
    check(g_top->irq == 1, "irq one cycle after enable (bit %u)", bit);
    write_ok(HBC_INT_STATUS, 0xF & ~(1u << bit));
    check(read_ok(HBC_INT_STATUS) == (1u << bit), "W1C of other bits keeps bit %u", bit);
    write_ok(HBC_INT_STATUS, 1u << bit);
    check(read_ok(HBC_INT_STATUS) == 0, "W1C clears bit %u", bit);
    check(g_top->irq == 0, "irq drops after clear (bit %u)", bit);
    write_ok(HBC_INT_ENABLE, 0);
    write_ok(HBC_ERR_STATUS, 0x107);
  }
  write_ok(HBC_INT_STATUS, 0xF);
}

// W1C AGAINST NEW EVENTS
// A W1C write whose access phase ends at the edge where new events arrive. The clear goes first and
// the events are then added, so a set is never lost.
struct ErrorShot {
  unsigned port;
  unsigned kind;
  bool write;
};

static void set_error_inputs(const std::vector<ErrorShot> &shots, uint64_t addr) {
  unsigned valid = 0, kinds = 0, writes = 0;
  for (const ErrorShot &shot : shots) {
    valid |= 1u << shot.port;
    kinds |= shot.kind << (2 * shot.port);
    writes |= unsigned(shot.write) << shot.port;
  }
  g_top->err_valid = valid;
  g_top->err_kind_flat = kinds;
  g_top->err_is_write = writes;
  g_top->err_addr = addr;
}

static void clear_event_inputs() {
  g_top->err_valid = 0;
  g_top->err_kind_flat = 0;
  g_top->err_is_write = 0;
  g_top->err_addr = 0;
  g_top->evt_mig_done = 0;
  g_top->evt_mig_refused = 0;
  g_top->evt_rebal_noslot = 0;
}

static void set_int_event(unsigned bit) {
  if (bit == 0) set_error_inputs({{0, 1, false}}, 0x80);
  if (bit == 1) g_top->evt_mig_done = 1;
  if (bit == 2) g_top->evt_mig_refused = 1;
  if (bit == 3) g_top->evt_rebal_noslot = 1;
}

// Runs the W1C write and leaves the bench just past the edge that ends its access phase (edge n).
static void w1c_meeting(uint32_t addr, uint32_t mask, const std::function<void()> &events) {
  g_top->apb_psel = 1;
  g_top->apb_penable = 0;
  g_top->apb_pwrite = 1;
  g_top->apb_paddr = addr;
  g_top->apb_pwdata = mask;
  tick();
  g_top->apb_penable = 1;
  events();
  g_top->eval();
  check(g_top->apb_pready && !g_top->apb_pslverr, "W1C write of 0x%x to 0x%04x not taken", mask, addr);
  tick();
  g_top->apb_psel = 0;
  g_top->apb_penable = 0;
  g_top->apb_pwrite = 0;
  clear_event_inputs();
  g_top->eval();
}

// Model of the log as the interface gives it, for one edge.
struct ErrorLogModel {
  uint32_t status = 0, info = 0;
  uint64_t addr = 0;

  void edge(uint32_t clear, const std::vector<ErrorShot> &shots, uint64_t base) {
    status &= ~clear;
    if (shots.empty()) return;
    const bool first = status == 0;
    unsigned low = 99;
    for (const ErrorShot &shot : shots) {
      status |= 1u << (shot.kind - 1);
      low = std::min(low, shot.port);
    }
    if (!first || shots.size() > 1) status |= 0x100;
    if (!first) return;
    for (const ErrorShot &shot : shots) {
      if (shot.port != low) continue;
      info = shot.port | (unsigned(shot.write) << 4) | (shot.kind << 8);
      addr = base + shot.port;
    }
  }
};

static void check_log(const ErrorLogModel &model, const char *what) {
  const uint32_t status = read_ok(HBC_ERR_STATUS);
  const uint32_t info = read_ok(HBC_ERR_INFO);
  const uint64_t addr = error_addr();
  check(status == model.status, "%s: ERR_STATUS 0x%x, expected 0x%x", what, status, model.status);
  check(info == model.info, "%s: ERR_INFO 0x%x, expected 0x%x", what, info, model.info);
  check(addr == model.addr, "%s: ERR_ADDR 0x%llx, expected 0x%llx", what, (unsigned long long)addr,
        (unsigned long long)model.addr);
}

static void log_errors(ErrorLogModel &model, const std::vector<ErrorShot> &shots, uint64_t base) {
  set_error_inputs(shots, base);
  tick();
  clear_event_inputs();
  model.edge(0, shots, base);
}

static void test_w1c_meets_set() {
  clear_event_inputs();
  write_ok(HBC_INT_STATUS, 0xF);
  write_ok(HBC_ERR_STATUS, 0x107);

  // INT_STATUS, one bit at a time
  for (unsigned bit = 0; bit < 4; bit++) {
    const uint32_t mask = 1u << bit;
    write_ok(HBC_INT_ENABLE, 0xF);
    for (unsigned b = 0; b < 4; b++) {
      set_int_event(b);
      tick();
      clear_event_inputs();
    }
    idle(1);
    check(g_top->irq == 1, "irq low with every INT_STATUS bit set (bit %u)", bit);

    // every bit cleared while bit's own event comes
    w1c_meeting(HBC_INT_STATUS, 0xF, [bit] { set_int_event(bit); });
    check(g_top->irq == 1, "irq dropped at the clearing edge (bit %u)", bit);
    tick();
    check(g_top->irq == 1, "irq dropped one edge after a clear that met bit %u's event", bit);
    check(read_ok(HBC_INT_STATUS) == mask, "INT_STATUS 0x%x after a full clear met bit %u's event, expected 0x%x",
          read_ok(HBC_INT_STATUS), bit, mask);

    // the same bit cleared and set again, with only that bit enabled
    write_ok(HBC_INT_STATUS, mask);
    write_ok(HBC_INT_ENABLE, mask);
    idle(1);
    check(g_top->irq == 0, "irq high with INT_STATUS clear (bit %u)", bit);
    w1c_meeting(HBC_INT_STATUS, mask, [bit] { set_int_event(bit); });
    check(g_top->irq == 0, "irq rose at the edge of the event instead of one later (bit %u)", bit);
    tick();
    check(g_top->irq == 1, "irq low one edge after bit %u was set under its own clear", bit);
    check(read_ok(HBC_INT_STATUS) == mask, "INT_STATUS bit %u lost to a clear of its event's edge", bit);

    // another bit's event under this bit's clear
    const unsigned other = (bit + 1) % 4;
    w1c_meeting(HBC_INT_STATUS, mask, [other] { set_int_event(other); });
    check(g_top->irq == 1, "irq dropped at the clearing edge of bit %u", bit);
    tick();
    check(g_top->irq == 0, "irq high one edge after bit %u was cleared", bit);
    check(read_ok(HBC_INT_STATUS) == (1u << other), "INT_STATUS 0x%x after bit %u cleared and bit %u set",
          read_ok(HBC_INT_STATUS), bit, other);
    write_ok(HBC_INT_STATUS, 0xF);
    write_ok(HBC_ERR_STATUS, 0x107);
  }
  write_ok(HBC_INT_ENABLE, 0);

  // ERR_STATUS: a held first error, then a W1C write that meets new errors
  struct Case {
    const char *what;
    std::vector<ErrorShot> held;    // logged before, one edge each
    uint32_t clear;
    std::vector<ErrorShot> meet;    // at the edge of the clear
  };
  const unsigned top = kPorts - 1;
  const std::vector<Case> cases = {
      {"full clear, one new error", {{top, 1, false}}, 0x107, {{0, 2, true}}},
      {"full clear of two kinds, one new error", {{0, 1, false}, {top, 3, true}}, 0x107, {{top, 1, true}}},
      {"full clear, two ports", {{0, 3, false}}, 0x107, {{top, 1, true}, {top - 1, 2, false}}},
      {"full clear, every port", {{1, 2, true}}, 0x107,
       kPorts > 2 ? std::vector<ErrorShot>{{3, 1, false}, {2, 2, true}, {1, 3, false}, {0, 1, true}}
                  : std::vector<ErrorShot>{{1, 1, false}, {0, 3, true}}},
      {"partial clear, one new error", {{top, 1, false}, {0, 3, false}}, 0x004, {{0, 2, true}}},
      {"partial clear, two ports", {{0, 1, true}, {top, 2, false}}, 0x002, {{top, 3, false}, {0, 3, false}}},
      {"clear leaving bit 8 alone", {{top, 1, false}, {0, 3, false}}, 0x005, {{0, 2, false}}},
      {"clear of bit 8 only", {{top, 1, false}, {0, 3, false}}, 0x100, {{0, 1, true}}},
      {"full clear, no new error", {{top, 2, true}, {0, 1, false}}, 0x107, {}},
  };
  uint64_t base = 0x1F0000040ull;
  for (const Case &c : cases) {
    write_ok(HBC_ERR_STATUS, 0x107);
    write_ok(HBC_INT_STATUS, 0xF);
    write_ok(HBC_INT_ENABLE, 0x1);
    ErrorLogModel model;
    for (const ErrorShot &shot : c.held) {
      log_errors(model, {shot}, base);
      base += 0x1000;
    }
    check_log(model, c.what);
    write_ok(HBC_INT_STATUS, 0x1);
    idle(1);
    check(g_top->irq == 0, "%s: irq high with INT_STATUS clear", c.what);

    const uint64_t meet_addr = base;
    base += 0x1000;
    w1c_meeting(HBC_ERR_STATUS, c.clear, [&c, meet_addr] {
      if (!c.meet.empty()) set_error_inputs(c.meet, meet_addr);
    });
    model.edge(c.clear, c.meet, meet_addr);
    check(g_top->irq == 0, "%s: irq rose at the edge of the errors instead of one later", c.what);
    tick();
    check(g_top->irq == (c.meet.empty() ? 0 : 1), "%s: irq %u one edge after the errors", c.what, g_top->irq);
    check_log(model, c.what);
    check((read_ok(HBC_INT_STATUS) & 1) == (c.meet.empty() ? 0u : 1u), "%s: INT_STATUS bit 0", c.what);
  }
  write_ok(HBC_INT_ENABLE, 0);
  write_ok(HBC_ERR_STATUS, 0x107);
  write_ok(HBC_INT_STATUS, 0xF);
}

// COUNTERS
static void test_counters(std::mt19937 &rng) {
  std::vector<uint32_t> start = snapshot();
  uint32_t rd[4] = {0}, wr[4] = {0}, refpb[2] = {0}, refab[2] = {0};
  for (unsigned p = 0; p < kPorts; p++) {
    rd[p] = read_ok(HBC_CNT_RD_LINES(p));
    wr[p] = read_ok(HBC_CNT_WR_LINES(p));
  }
  for (unsigned s = 0; s < kStacks; s++) {
    refpb[s] = read_ok(HBC_CNT_REFPB(s));
    refab[s] = read_ok(HBC_CNT_REFAB(s));
  }
  uint32_t iso = read_ok(HBC_CNT_ISO_ERR);
  uint32_t region = read_ok(HBC_CNT_REGION_ERR);
  uint32_t mig = read_ok(HBC_CNT_MIG_LINES);
  const uint64_t pc_mask = (kStacks * kPcs >= 64) ? ~0ull : ((1ull << (kStacks * kPcs)) - 1);
  for (int cycle = 0; cycle < 3000; cycle++) {
    uint32_t bits = rng();
    uint64_t pb = (uint64_t(rng()) << 32 | rng()) & pc_mask;
    uint64_t ab = (uint64_t(rng()) << 32 | rng()) & pc_mask;
    if (cycle % 7 == 0) pb = pc_mask;
    if (cycle % 5 != 0) ab &= uint64_t(rng()) & (uint64_t(rng()) << 32 | rng());
    unsigned port_mask = (1u << kPorts) - 1;
    g_top->evt_rd_line = bits & port_mask;
    g_top->evt_wr_line = (bits >> 4) & port_mask;
    g_top->evt_iso_err = (bits >> 8) & port_mask;
    g_top->evt_region_err = (bits >> 12) & port_mask;
    g_top->evt_mig_line = (bits >> 16) & 1;
    g_top->evt_refpb_flat = pb;
    g_top->evt_refab_flat = ab;
    for (unsigned p = 0; p < kPorts; p++) {
      rd[p] += (bits >> p) & 1;
      wr[p] += (bits >> (4 + p)) & 1;
      iso += (bits >> (8 + p)) & 1;
      region += (bits >> (12 + p)) & 1;
    }
    mig += (bits >> 16) & 1;
    for (unsigned s = 0; s < kStacks; s++) {
      for (unsigned pc = 0; pc < kPcs; pc++) {
        refpb[s] += (pb >> (s * kPcs + pc)) & 1;
        refab[s] += (ab >> (s * kPcs + pc)) & 1;
      }
    }
    tick();
    if (cycle == 1500) {
      // Reads in the middle of traffic must not disturb the counts.
      g_top->evt_rd_line = 0;
      g_top->evt_wr_line = 0;
      g_top->evt_iso_err = 0;
      g_top->evt_region_err = 0;
      g_top->evt_mig_line = 0;
      g_top->evt_refpb_flat = 0;
      g_top->evt_refab_flat = 0;
      read_ok(HBC_CNT_REFPB(0));
      read_ok(HBC_CNT_RD_LINES(0));
    }
  }
  g_top->evt_rd_line = 0;
  g_top->evt_wr_line = 0;
  g_top->evt_iso_err = 0;
  g_top->evt_region_err = 0;
  g_top->evt_mig_line = 0;
  g_top->evt_refpb_flat = 0;
  g_top->evt_refab_flat = 0;
  idle(4);
  for (unsigned p = 0; p < kPorts; p++) {
    check(read_ok(HBC_CNT_RD_LINES(p)) == rd[p], "CNT_RD_LINES[%u]: %u, expected %u", p,
          read_ok(HBC_CNT_RD_LINES(p)), rd[p]);
    check(read_ok(HBC_CNT_WR_LINES(p)) == wr[p], "CNT_WR_LINES[%u]", p);
  }
  check(read_ok(HBC_CNT_ISO_ERR) == iso, "CNT_ISO_ERR: %u, expected %u", read_ok(HBC_CNT_ISO_ERR), iso);
  check(read_ok(HBC_CNT_REGION_ERR) == region, "CNT_REGION_ERR");
  check(read_ok(HBC_CNT_MIG_LINES) == mig, "CNT_MIG_LINES");
  for (unsigned s = 0; s < kStacks; s++) {
    check(read_ok(HBC_CNT_REFPB(s)) == refpb[s], "CNT_REFPB[%u]: %u, expected %u", s, read_ok(HBC_CNT_REFPB(s)),
          refpb[s]);
    check(read_ok(HBC_CNT_REFAB(s)) == refab[s], "CNT_REFAB[%u]", s);
  }
  // Counter events touch no other register.
  std::vector<uint32_t> end = snapshot();
  for (size_t k = 0; k < g_map.size(); k++) {
    if (g_map[k].name.rfind("CNT_", 0) == 0) continue;
    check(end[k] == start[k], "%s changed by counter events", g_map[k].name.c_str());
  }
  // Counter events do not raise errors or interrupts.
  check(read_ok(HBC_ERR_STATUS) == 0 && read_ok(HBC_INT_STATUS) == 0, "counter events leave status clear");
}

// STATUS INPUTS
static void test_status_inputs(std::mt19937 &rng) {
  for (int k = 0; k < 20; k++) {
    uint32_t value = rng();
    g_top->hot = value & ((1u << kStacks) - 1);
    uint32_t temps = (value >> 8) & low_mask(8 * kStacks);
    g_top->temp_sync_flat = temps;
    uint32_t expect = (value & ((1u << kStacks) - 1)) | (temps << 8);
    check(read_ok(HBC_THERM_STATUS) == expect, "THERM_STATUS 0x%x, expected 0x%x", read_ok(HBC_THERM_STATUS),
          expect);

    g_top->mig_busy = value & 1;
    g_top->mig_err_code = (value >> 1) & 3;
    g_top->mig_bucket = (value >> 3) & 63;
    uint32_t ptr = rng() & low_mask(kBoffW);
    g_top->mig_ptr = ptr;
    uint32_t status = (value & 1) | (((value >> 1) & 3) << 1) | (((value >> 3) & 63) << 8);
    check(read_ok(HBC_MIG_STATUS) == status, "MIG_STATUS 0x%x, expected 0x%x", read_ok(HBC_MIG_STATUS), status);
    check(read_ok(HBC_MIG_PTR) == ptr, "MIG_PTR");
  }
  g_top->hot = 0;
  g_top->temp_sync_flat = 0;
  g_top->mig_busy = 0;
  g_top->mig_err_code = 0;
  g_top->mig_bucket = 0;
  g_top->mig_ptr = 0;
}

// RESET IN THE MIDDLE
static void test_reset_again() {
  write_ok(HBC_TIM_FAW, 0x55);
  write_ok(HBC_EXTENT(0, 1), 0x80000003u);
  write_ok(HBC_INT_ENABLE, 0xF);
  g_top->evt_mig_done = 1;
  tick();
  g_top->evt_mig_done = 0;
  reset();
  for (const Reg &reg : g_map) {
    uint32_t value = read_ok(reg.offset);
    check(value == reg.reset, "%s after second reset: 0x%x", reg.name.c_str(), value);
  }
  check(g_top->irq == 0, "irq low after reset");
}

// TEST LIST
#ifdef HBC_BUILD_SMALL
static const char *kBuild = "small";
#else
static const char *kBuild = "large";
#endif

static int g_tests_passed = 0;
static int g_tests_failed = 0;

template <typename Body>
static void run_test(const char *name, Body body) {
  int checks_before = g_checks;
  int failed_before = g_failed;
  body();
  int checks = g_checks - checks_before;
  int failed = g_failed - failed_before;
  if (failed == 0 && checks > 0) {
    std::printf("PASS regs.%s.%s %d checks\n", kBuild, name, checks);
    g_tests_passed++;
  } else {
    std::printf("FAIL regs.%s.%s %d of %d checks failed\n", kBuild, name, failed, checks);
    g_tests_failed++;
  }
  std::fflush(stdout);
}

int main(int argc, char **argv) {
  g_ctx = new VerilatedContext;
  g_ctx->commandArgs(argc, argv);
  g_top = new Vhbc_regs_tb{g_ctx};
  std::mt19937 rng(20261219u);

  build_map();
  reset();
  run_test("header", test_header);
  run_test("reset_values", test_reset);
  run_test("read_write", [&] { test_scalar_rw(rng); });
  run_test("phy_lock", test_locked);
  run_test("read_only", test_read_only);
  run_test("unmapped", test_unmapped);
  run_test("tables", [&] { test_tables(rng); });
  run_test("extent_fence", test_fence);
  run_test("region_fence", test_region_fence);
  run_test("regions", test_regions);
  run_test("region_stacks", test_region_stacks);
  run_test("field_bits", test_field_bits);
  run_test("table_rules", test_table_rules);
  run_test("budget_at_write", test_budget_at_write);
  run_test("mig_ctrl", test_mig_ctrl);
  run_test("sw_start_region", [] { test_start_region(false); });
  run_test("table_of_migrating_region", test_table_of_disabled_mig_region);
  run_test("auto_start_region", [] { test_start_region(true); });
  run_test("rebal_and_swap", test_rebal_and_swap);
  run_test("errors", test_errors);
  run_test("interrupts", test_interrupts);
  run_test("w1c_meets_set", test_w1c_meets_set);
  run_test("counters", [&] { test_counters(rng); });
  run_test("status_inputs", [&] { test_status_inputs(rng); });
  run_test("second_reset", test_reset_again);

  g_top->final();
  std::printf("%d passed, %d failed\n", g_tests_passed, g_tests_failed);
  delete g_top;
  delete g_ctx;
  return g_tests_failed == 0 ? 0 : 1;
}
