#include "axi_burst.h"

#include <cstddef>
#include <set>

uint64_t axi_beat_addr(const AxiBurst& burst, int beat) {
  const uint64_t bytes = burst.bytes_per_beat();
  const uint64_t aligned = burst.addr & ~(bytes - 1);
  switch (burst.burst) {
    case AXI_FIXED:
      return burst.addr;
    case AXI_WRAP: {
      const uint64_t total = bytes * uint64_t(burst.beats());
      const uint64_t lower = (burst.addr / total) * total;
      uint64_t addr = aligned + uint64_t(beat) * bytes;
      if (addr >= lower + total) addr -= total;
      return addr;
    }
    default:
      return beat == 0 ? burst.addr : aligned + uint64_t(beat) * bytes;
  }
}

void axi_beat_lanes(const AxiBurst& burst, int beat, int& low, int& high) {
  const uint64_t bytes = burst.bytes_per_beat();
  const uint64_t addr = axi_beat_addr(burst, beat);
  const uint64_t aligned = addr & ~(bytes - 1);
  low = int(addr & 63);
  high = int((aligned & 63) + bytes - 1);
}

bool axi_crosses_4k(const AxiBurst& burst) {
  if (burst.burst != AXI_INCR) return false;
  const uint64_t bytes = burst.bytes_per_beat();
  const uint64_t aligned = burst.addr & ~(bytes - 1);
  const uint64_t last = aligned + bytes * uint64_t(burst.beats()) - 1;
  return (burst.addr >> 12) != (last >> 12);
}

bool axi_protocol_error(const AxiBurst& burst) {
  if (burst.size > 6) return true;
  if (burst.burst == AXI_RESERVED) return true;
  if (burst.burst == AXI_WRAP) {
    const int beats = burst.beats();
    if (beats != 2 && beats != 4 && beats != 8 && beats != 16) return true;
    if (burst.addr & (burst.bytes_per_beat() - 1)) return true;
  }
  return axi_crosses_4k(burst);
}

std::vector<uint64_t> axi_beat_lines(const AxiBurst& burst) {
  std::vector<uint64_t> lines;
  lines.reserve(size_t(burst.beats()));
  for (int i = 0; i < burst.beats(); i++) lines.push_back(axi_beat_addr(burst, i) >> 6);
  return lines;
}

void axi_line_counts(const AxiBurst& burst, int& unique_lines, int& line_runs) {
  std::vector<uint64_t> lines = axi_beat_lines(burst);
  std::set<uint64_t> seen(lines.begin(), lines.end());
  unique_lines = int(seen.size());
  line_runs = 0;
  for (size_t i = 0; i < lines.size(); i++) {
    if (i == 0 || lines[i] != lines[i - 1]) line_runs++;
  }
}
