#ifndef AXI_BURST_H
#define AXI_BURST_H

#include <cstddef>
#include <cstdint>
#include <vector>

enum AxiBurstType { AXI_FIXED = 0, AXI_INCR = 1, AXI_WRAP = 2, AXI_RESERVED = 3 };
enum AxiResp { AXI_OKAY = 0, AXI_EXOKAY = 1, AXI_SLVERR = 2, AXI_DECERR = 3 };

struct AxiBurst {
  uint32_t id = 0;
  uint64_t addr = 0;
  int len = 0;    // AxLEN, beats minus one
  int size = 6;   // AxSIZE, log2 bytes per beat
  int burst = AXI_INCR;
  bool lock = false;
  int cache = 0;
  int prot = 0;

  int beats() const { return len + 1; }
  uint64_t bytes_per_beat() const { return uint64_t(1) << size; }
};

// Address of beat i, per the AXI burst address rules.
uint64_t axi_beat_addr(const AxiBurst& burst, int beat);

// Byte lanes [low, high] of a 64-byte bus that beat i may write.
void axi_beat_lanes(const AxiBurst& burst, int beat, int& low, int& high);

// Any of the protocol errors the controller answers with SLVERR.
bool axi_crosses_4k(const AxiBurst& burst);
bool axi_protocol_error(const AxiBurst& burst);

// Host line of each beat (addr >> 6), in beat order.
std::vector<uint64_t> axi_beat_lines(const AxiBurst& burst);

// Lines a burst touches: unique lines, and runs of consecutive beats in one line. The ingress
// sends between these two numbers of line requests.
void axi_line_counts(const AxiBurst& burst, int& unique_lines, int& line_runs);

#endif
