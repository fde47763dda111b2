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
  // region disabled while a write is in flight: either B, and the bytes are no longer checked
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
  test_register_rules();
  test_error_log_turns();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
