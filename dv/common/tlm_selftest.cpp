#include <cstdio>
#include <cstring>
#include <functional>
#include <string>
#include <vector>

#include "axi_burst.h"
#include "tlm.h"

namespace {

int passed = 0, failed = 0;

void report(const std::string& name, bool ok, const std::string& detail = "") {
  std::printf("%s tlm.%s%s%s\n", ok ? "PASS" : "FAIL", name.c_str(), detail.empty() ? "" : ": ", detail.c_str());
  (ok ? passed : failed)++;
}

AxiBurst burst(uint64_t addr, int len, int size, int type) {
  AxiBurst b;
  b.addr = addr;
  b.len = len;
  b.size = size;
  b.burst = type;
  return b;
}

// BURST ADDRESSES
void test_burst_addresses() {
  bool ok = true;
  std::string detail;
  // WRAP of 4 x 16 bytes starting at 0x38 wraps at 0x40 back to 0x00
  AxiBurst w = burst(0x1038 - 0x8, 3, 4, AXI_WRAP);  // 0x1030
  uint64_t expect_wrap[4] = {0x1030, 0x1000, 0x1010, 0x1020};
  for (int i = 0; i < 4; i++) ok &= axi_beat_addr(w, i) == expect_wrap[i];
  // unaligned INCR: beat 0 at the given address, then aligned steps
  AxiBurst u = burst(0x2003, 3, 2, AXI_INCR);
  uint64_t expect_incr[4] = {0x2003, 0x2004, 0x2008, 0x200C};
  for (int i = 0; i < 4; i++) ok &= axi_beat_addr(u, i) == expect_incr[i];
  int low, high;
  axi_beat_lanes(u, 0, low, high);
  ok &= low == 3 && high == 3;
  axi_beat_lanes(u, 1, low, high);
  ok &= low == 4 && high == 7;
  // FIXED stays put
  AxiBurst f = burst(0x3044, 7, 2, AXI_FIXED);
  for (int i = 0; i < 8; i++) ok &= axi_beat_addr(f, i) == 0x3044;
  // ARLEN 255 at 16 bytes fills exactly one 4 KB page and touches 64 lines
  AxiBurst n = burst(0x4000, 255, 4, AXI_INCR);
  int unique_lines, runs;
  axi_line_counts(n, unique_lines, runs);
  ok &= !axi_protocol_error(n) && unique_lines == 64 && runs == 64;
  AxiBurst n2 = burst(0x4010, 255, 4, AXI_INCR);
  ok &= axi_protocol_error(n2);
  // narrow WRAP that revisits its first line
  AxiBurst r = burst(0x5020, 3, 5, AXI_WRAP);
  axi_line_counts(r, unique_lines, runs);
  ok &= unique_lines == 2 && runs == 3;
  if (!ok) detail = "address or lane rule mismatch";
  report("burst_addresses", ok, detail);
}

void test_protocol_rules() {
  bool ok = true;
  ok &= axi_protocol_error(burst(0xFC0, 1, 6, AXI_INCR));
  ok &= !axi_protocol_error(burst(0xF80, 1, 6, AXI_INCR));
  ok &= axi_protocol_error(burst(0x0, 0, 6, AXI_RESERVED));
  ok &= axi_protocol_error(burst(0x0, 2, 6, AXI_WRAP));
  ok &= axi_protocol_error(burst(0x4, 3, 3, AXI_WRAP));
  ok &= !axi_protocol_error(burst(0x8, 3, 3, AXI_WRAP));
  ok &= axi_protocol_error(burst(0x0, 0, 7, AXI_INCR));
  ok &= !axi_protocol_error(burst(0xFFC, 15, 2, AXI_FIXED));
  report("protocol_rules", ok);
}

// MEMORY AND ORDER WINDOW
struct Fixture {
  Tlm tlm;
  Fixture() {
    tlm.regs.reset();
    TlmConfig& cfg = tlm.regs.cfg;
    cfg.extent[0][0] = {true, 3};
    cfg.owner[3] = {true, 0};
    cfg.extent[1][0] = {true, 3};  // port 1 points at port 0's granule
    cfg.region[0].enable = true;
    cfg.region[0].size_log2 = kGranLineW;
    cfg.region[0].base = uint64_t(3) << kGranLineW;
  }
  TlmBurst write(uint64_t addr, uint8_t fill, uint64_t strb = ~uint64_t(0)) {
    TlmBurst b;
    b.port = 0;
    b.is_write = true;
    b.ax = burst(addr, 0, 6, AXI_INCR);
    TlmWriteBeat beat;
    std::memset(beat.data, fill, 64);
    beat.strb = strb;
    b.wbeats.push_back(beat);
    return b;
  }
  TlmBurst read(uint64_t addr, int port = 0) {
    TlmBurst b;
    b.port = port;
    b.ax = burst(addr, 0, 6, AXI_INCR);
    return b;
  }
  bool beat(TlmBurst& b, uint8_t fill, uint64_t cycle, int resp = AXI_OKAY) {
    uint8_t data[64];
    std::memset(data, fill, 64);
    std::string error;
    return tlm.on_read_beat(b, resp, data, cycle, error);
  }
};

void test_write_then_read() {
  Fixture f;
  std::string error;
  TlmBurst w = f.write(0x1000, 0xAA);
  f.tlm.on_address(w, 10);
  bool ok = f.tlm.on_write_resp(w, AXI_OKAY, 20, error);
  TlmBurst r = f.read(0x1000);
  f.tlm.on_address(r, 21);
  ok &= f.beat(r, 0xAA, 40);
  TlmBurst r2 = f.read(0x1000);
  f.tlm.on_address(r2, 41);
  ok &= !f.beat(r2, 0xAB, 60);  // wrong data must be caught
  report("write_then_read", ok);
}

void test_either_order_window() {
  Fixture f;
  std::string error;
  bool ok = true;
  TlmBurst w1 = f.write(0x2000, 0x11);
  f.tlm.on_address(w1, 10);
  ok &= f.tlm.on_write_resp(w1, AXI_OKAY, 15, error);
  // read in flight together with a second write: old or new value allowed
  TlmBurst w2 = f.write(0x2000, 0x22);
  f.tlm.on_address(w2, 20);
  TlmBurst r = f.read(0x2000);
  f.tlm.on_address(r, 21);
  TlmBurst r_new = f.read(0x2000);
  f.tlm.on_address(r_new, 22);
  ok &= f.beat(r, 0x11, 30);
  ok &= f.beat(r_new, 0x22, 31);
  // a value that never existed is refused
  TlmBurst r_bad = f.read(0x2000);
  f.tlm.on_address(r_bad, 23);
  ok &= !f.beat(r_bad, 0x33, 32);
  ok &= f.tlm.on_write_resp(w2, AXI_OKAY, 40, error);
  // after B, a read issued later must see the second write, never the first
  TlmBurst late = f.read(0x2000);
  f.tlm.on_address(late, 41);
  ok &= !f.beat(late, 0x11, 60);
  TlmBurst late2 = f.read(0x2000);
  f.tlm.on_address(late2, 61);
  ok &= f.beat(late2, 0x22, 80);
  // a read whose AR is in the same cycle as the B may still see the older value
  TlmBurst w3 = f.write(0x2000, 0x44);
  f.tlm.on_address(w3, 90);
  TlmBurst same = f.read(0x2000);
  ok &= f.tlm.on_write_resp(w3, AXI_OKAY, 100, error);
  f.tlm.on_address(same, 100);
  ok &= f.beat(same, 0x22, 110);
  // upper bound: a write whose AW comes after the beat cannot be seen
  TlmBurst r4 = f.read(0x2000);
  f.tlm.on_address(r4, 120);
  TlmBurst w4 = f.write(0x2000, 0x55);
  ok &= !f.beat(r4, 0x55, 125);
  f.tlm.on_address(w4, 126);
  report("either_order_window", ok);
}

void test_prefix_only() {
  Fixture f;
  std::string error;
  bool ok = true;
  // three partial writes to one line in flight: each prefix is allowed, a subset that skips one is not
  TlmBurst a = f.write(0x3000, 0x01, 0x00000000000000FFull);
  TlmBurst b = f.write(0x3000, 0x02, 0x000000000000FF00ull);
  TlmBurst base = f.write(0x3000, 0x00);
  f.tlm.on_address(base, 1);
  ok &= f.tlm.on_write_resp(base, AXI_OKAY, 2, error);
  f.tlm.on_address(a, 10);
  f.tlm.on_address(b, 11);
  TlmBurst r = f.read(0x3000);
  f.tlm.on_address(r, 12);
  uint8_t data[64] = {0};
  for (int i = 8; i < 16; i++) data[i] = 0x02;  // b without a
  ok &= !f.tlm.on_read_beat(r, AXI_OKAY, data, 20, error);
  TlmBurst r2 = f.read(0x3000);
  f.tlm.on_address(r2, 13);
  for (int i = 0; i < 8; i++) data[i] = 0x01;  // a then b
  ok &= f.tlm.on_read_beat(r2, AXI_OKAY, data, 21, error);
  report("prefix_only", ok);
}

void test_isolation_and_regions() {
  Fixture f;
  std::string error;
  bool ok = true;
  TlmBurst r = f.read(0x1000, 1);  // port 1 does not own granule 3
  f.tlm.on_address(r, 5);
  ok &= !f.beat(r, 0x00, 6, AXI_OKAY);
  TlmBurst r2 = f.read(0x1000, 1);
  f.tlm.on_address(r2, 7);
  ok &= f.beat(r2, 0x00, 8, AXI_DECERR);
  TlmBurst r3 = f.read(0x1000, 1);
  f.tlm.on_address(r3, 9);
  ok &= !f.beat(r3, 0x5A, 10, AXI_DECERR);  // error beats carry zero data
  // region disabled while a write is in flight: either B
  TlmBurst w = f.write(0x4000, 0x77);
  f.tlm.on_address(w, 20);
  TlmConfig before = f.tlm.regs.cfg;
  f.tlm.regs.cfg.region[0].enable = false;
  f.tlm.on_region_change(before, 21);
  ok &= f.tlm.on_write_resp(w, AXI_DECERR, 30, error);
  TlmBurst r4 = f.read(0x4000);
  f.tlm.on_address(r4, 31);
  ok &= f.beat(r4, 0x00, 32, AXI_DECERR);
  TlmBurst r5 = f.read(0x4000);
  f.tlm.on_address(r5, 33);
  ok &= !f.beat(r5, 0x00, 34, AXI_OKAY);
  report("isolation_and_regions", ok);
}

// CANDIDATE VALUES
// A region toggled under a write in flight leaves old and new value as candidates. A read narrows
// them, and a later write of the port makes the line known again.
void test_candidates() {
  Fixture f;
  std::string error;
  bool ok = true;
  TlmBurst base = f.write(0x5000, 0x10);
  f.tlm.on_address(base, 1);
  ok &= f.tlm.on_write_resp(base, AXI_OKAY, 2, error);
  TlmBurst w = f.write(0x5000, 0x20);
  f.tlm.on_address(w, 10);
  TlmConfig before = f.tlm.regs.cfg;
  f.tlm.regs.cfg.region[0].enable = false;
  f.tlm.on_region_change(before, 11);
  before = f.tlm.regs.cfg;
  f.tlm.regs.cfg.region[0].enable = true;
  f.tlm.on_region_change(before, 12);
  ok &= f.tlm.on_write_resp(w, AXI_OKAY, 20, error);
  TlmBurst third = f.read(0x5000);
  f.tlm.on_address(third, 21);
  ok &= !f.beat(third, 0x30, 22);
  TlmBurst old_value = f.read(0x5000);
  f.tlm.on_address(old_value, 23);
  ok &= f.beat(old_value, 0x10, 24);
  TlmBurst narrowed = f.read(0x5000);
  f.tlm.on_address(narrowed, 25);
  ok &= !f.beat(narrowed, 0x20, 26);

  // the same on a second line, and a later write of the port replaces both candidates
  TlmBurst w2 = f.write(0x5040, 0x21);
  f.tlm.on_address(w2, 30);
  before = f.tlm.regs.cfg;
  f.tlm.regs.cfg.region[0].enable = false;
  f.tlm.on_region_change(before, 31);
  ok &= f.tlm.on_write_resp(w2, AXI_DECERR, 32, error);
  before = f.tlm.regs.cfg;
  f.tlm.regs.cfg.region[0].enable = true;
  f.tlm.on_region_change(before, 33);
  TlmBurst later = f.write(0x5040, 0x41);
  f.tlm.on_address(later, 40);
  ok &= f.tlm.on_write_resp(later, AXI_OKAY, 41, error);
  TlmBurst stale = f.read(0x5040);
  f.tlm.on_address(stale, 42);
  ok &= !f.beat(stale, 0x21, 43);
  TlmBurst fresh = f.read(0x5040);
  f.tlm.on_address(fresh, 44);
  ok &= f.beat(fresh, 0x41, 45);
  ok &= f.tlm.beats.compared == 5 && f.tlm.beats.unchecked == 0;
  report("candidates", ok);
}

// A byte keeps up to four candidates. One more opens it, and a read of it is then counted as
// unchecked until a write of the port makes it known.
void test_candidate_bound() {
  Fixture f;
  std::string error;
  bool ok = true;
  uint64_t at = 1;
  auto toggled = [&](uint8_t fill) {
    TlmBurst w = f.write(0x5080, fill);
    f.tlm.on_address(w, at);
    TlmConfig before = f.tlm.regs.cfg;
    f.tlm.regs.cfg.region[0].enable = false;
    f.tlm.on_region_change(before, at + 1);
    before = f.tlm.regs.cfg;
    f.tlm.regs.cfg.region[0].enable = true;
    f.tlm.on_region_change(before, at + 2);
    ok &= f.tlm.on_write_resp(w, AXI_OKAY, at + 3, error);
    at += 10;
  };
  auto read = [&](uint8_t fill) {
    TlmBurst r = f.read(0x5080);
    f.tlm.on_address(r, at);
    const bool matched = f.beat(r, fill, at + 1);
    at += 10;
    return matched;
  };
  TlmBurst base = f.write(0x5080, 0x10);
  f.tlm.on_address(base, at);
  ok &= f.tlm.on_write_resp(base, AXI_OKAY, at + 1, error);
  at += 10;

  // four candidates are all kept
  toggled(0x20);
  toggled(0x21);
  toggled(0x22);
  ok &= !read(0x55);
  ok &= read(0x21);
  ok &= !read(0x10);
  ok &= f.tlm.beats.compared == 3 && f.tlm.beats.unchecked == 0;

  // a fifth opens the byte
  toggled(0x30);
  toggled(0x31);
  toggled(0x32);
  toggled(0x33);
  ok &= read(0x99);
  ok &= f.tlm.beats.compared == 3 && f.tlm.beats.unchecked == 1;

  TlmBurst known = f.write(0x5080, 0x44);
  f.tlm.on_address(known, at);
  ok &= f.tlm.on_write_resp(known, AXI_OKAY, at + 1, error);
  at += 10;
  ok &= !read(0x99);
  ok &= read(0x44);
  ok &= f.tlm.beats.compared == 5 && f.tlm.beats.unchecked == 1;
  report("candidate_bound", ok);
}

// A read in flight when an owner write revokes it returns the old data or DECERR, never a write
// that the new owner made after the owner write.
void test_revoked_read_window() {
  Fixture f;
  std::string error;
  bool ok = true;
  TlmBurst base = f.write(0x6000, 0x10);
  f.tlm.on_address(base, 1);
  ok &= f.tlm.on_write_resp(base, AXI_OKAY, 2, error);
  TlmBurst read_new = f.read(0x6000);
  TlmBurst read_old = f.read(0x6000);
  TlmBurst read_error = f.read(0x6000);
  f.tlm.on_address(read_new, 10);
  f.tlm.on_address(read_old, 10);
  f.tlm.on_address(read_error, 10);
  TlmConfig before = f.tlm.regs.cfg;
  f.tlm.regs.cfg.owner[3] = {true, 1};
  f.tlm.on_isolation_change(before, 12);
  TlmBurst w = f.write(0x6000, 0x50);
  w.port = 1;
  f.tlm.on_address(w, 13);
  ok &= f.tlm.on_write_resp(w, AXI_OKAY, 14, error);
  ok &= !f.beat(read_new, 0x50, 20);
  ok &= f.beat(read_old, 0x10, 21);
  ok &= f.beat(read_error, 0x00, 22, AXI_DECERR);
  TlmBurst owner_read = f.read(0x6000, 1);
  f.tlm.on_address(owner_read, 23);
  ok &= f.beat(owner_read, 0x50, 24);
  report("revoked_read_window", ok);
}

// A line no write has reached is counted apart and not compared. A burst decoded with two extent
// values reads one of its two lines, and its write may land on either.
void test_never_written_and_two_lines() {
  Fixture f;
  std::string error;
  bool ok = true;
  TlmConfig& cfg = f.tlm.regs.cfg;
  TlmBurst empty = f.read(0x7000);
  f.tlm.on_address(empty, 1);
  ok &= f.beat(empty, 0x5A, 2);
  ok &= f.tlm.beats.never_written == 1 && f.tlm.beats.compared == 0;

  cfg.owner[4] = {true, 0};
  cfg.region[1].enable = true;
  cfg.region[1].size_log2 = kGranLineW;
  cfg.region[1].base = uint64_t(4) << kGranLineW;
  cfg.extent[0][1] = {true, 4};
  cfg.extent[0][2] = {true, 3};
  const uint64_t granule1 = uint64_t(1) << 28, granule2 = uint64_t(2) << 28;
  TlmBurst fill3 = f.write(0x100, 0x11);
  TlmBurst fill4 = f.write(granule1 | 0x100, 0x22);
  f.tlm.on_address(fill3, 3);
  f.tlm.on_address(fill4, 4);
  ok &= f.tlm.on_write_resp(fill3, AXI_OKAY, 5, error);
  ok &= f.tlm.on_write_resp(fill4, AXI_OKAY, 6, error);

  // host granule 0 moves from device granule 3 to 4 in the handshake cycle
  f.tlm.regs.prev_cfg = cfg;
  cfg.extent[0][0] = {true, 4};
  f.tlm.regs.config_change_cycle = 10;
  TlmBurst read3 = f.read(0x100), read4 = f.read(0x100), read_bad = f.read(0x100);
  TlmBurst both = f.write(0x100, 0x44);
  f.tlm.on_address(read3, 10);
  f.tlm.on_address(read4, 10);
  f.tlm.on_address(read_bad, 10);
  f.tlm.on_address(both, 10);
  ok &= f.beat(read3, 0x11, 11);
  ok &= f.beat(read4, 0x22, 11);
  ok &= !f.beat(read_bad, 0x33, 11);
  ok &= f.tlm.on_write_resp(both, AXI_OKAY, 12, error);
  TlmBurst after3 = f.read(granule2 | 0x100), after4 = f.read(granule1 | 0x100), after_bad = f.read(granule1 | 0x100);
  f.tlm.on_address(after3, 20);
  f.tlm.on_address(after4, 20);
  f.tlm.on_address(after_bad, 20);
  ok &= f.beat(after3, 0x44, 21);
  ok &= f.beat(after4, 0x22, 21);
  ok &= !f.beat(after_bad, 0x11, 21);
  report("never_written_and_two_lines", ok);
}

void test_register_rules() {
  RegModel regs;
  bool ok = true, known;
  ok &= !regs.write(0x100, 7, known, 1);
  regs.phy_ready_any = true;
  ok &= regs.write(0x100, 8, known, 2);
  uint32_t value, mask;
  regs.read(0x100, value, mask);
  ok &= value == 7;
  ok &= regs.write(0x4000, 0, known, 3);  // budget 0
  ok &= !regs.write(0x100C, 4, known, 4);
  ok &= !regs.write(0x4000, 3, known, 5);
  ok &= regs.write(0x4000, 4, known, 6);
  ok &= !regs.write(0x1004, 1 | (10 << 8), known, 7);
  ok &= regs.write(0x1000, 0x400, known, 8);
  ok &= !regs.write(0x1004, 0 | (10 << 8), known, 9);
  ok &= regs.write(0x000, 1, known, 10);
  ok &= regs.read(0x008, value, mask);
  report("register_rules", ok);
}

// ERROR LOG TURNS
void test_error_log_turns() {
  TlmErrorLog log;
  bool ok = true;
  std::string detail;
  auto event = [](int port, int source, uint64_t addr, uint64_t edge) {
    TlmErrorEvent e;
    e.port = port;
    e.source = source;
    e.kind = 1;
    e.addr = addr;
    e.edge = edge;
    return e;
  };
  auto expect = [&](uint64_t addr, uint32_t status, const char* what) {
    if (!log.held() || log.first().addr != addr || log.status() != status) {
      ok = false;
      detail += std::string(detail.empty() ? "" : ", ") + what;
    }
  };

  // out of reset the read burst goes first, and the write follows one edge later
  log.post(event(0, ERR_READ_BURST, 0x100, 10));
  log.post(event(0, ERR_WRITE_BURST, 0x200, 10));
  log.run_to(20);
  expect(0x100, 0x101, "pair out of reset");
  ok &= log.logged.size() == 2 && log.logged[1].edge == 11 && log.turn(0) == ERR_READ_LINE;

  // a lone read moves the turn to the write
  log.clear(0x107);
  log.post(event(0, ERR_READ_BURST, 0x300, 30));
  log.run_to(40);
  expect(0x300, 0x1, "lone read");
  log.clear(0x107);
  log.post(event(0, ERR_READ_BURST, 0x400, 50));
  log.post(event(0, ERR_WRITE_BURST, 0x500, 50));
  log.run_to(60);
  expect(0x500, 0x101, "pair after a lone read");

  // the turn is past the read, so the write wins again; a line error waits its turn
  log.clear(0x107);
  log.post(event(0, ERR_READ_BURST, 0x600, 70));
  log.post(event(0, ERR_WRITE_BURST, 0x700, 70));
  log.post(event(0, ERR_READ_LINE, 0x800, 70));
  log.run_to(80);
  expect(0x700, 0x101, "pair with a line error");
  ok &= log.logged.size() == 8 && log.logged[6].addr == 0x800 && log.logged[7].addr == 0x600 &&
        log.logged[7].edge == 72;

  // ports at one edge are taken together, lowest first, each by its own turn (port 0 is past its read)
  log.clear(0x107);
  log.post(event(1, ERR_WRITE_BURST, 0x900, 90));
  log.post(event(0, ERR_WRITE_BURST, 0xA00, 90));
  log.post(event(0, ERR_READ_BURST, 0xB00, 90));
  log.run_to(100);
  expect(0xA00, 0x101, "two ports");
  ok &= log.logged.size() == 11 && log.logged[9].addr == 0x900 && log.logged[9].edge == 90 &&
        log.logged[10].addr == 0xB00 && log.logged[10].edge == 91;
  report("error_log_turns", ok, detail);
}

}  // namespace

int main() {
  test_burst_addresses();
  test_protocol_rules();
  test_write_then_read();
  test_either_order_window();
  test_prefix_only();
  test_isolation_and_regions();
  test_candidates();
  test_candidate_bound();
  test_revoked_read_window();
  test_never_written_and_two_lines();
  test_register_rules();
  test_error_log_turns();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
