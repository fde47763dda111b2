#ifndef SPEC_MAP_H
#define SPEC_MAP_H

#include <cstdint>

#include "hbc_dv_cfg.h"
#include "tlm.h"

// DRAM location of a device line under the current tables. Tests use it to pick addresses that
// land on chosen PCs; the TLM never uses it.
struct SpecLocation {
  bool valid = false;
  int region = -1;
  int stack = 0;
  int pc = 0;  // within the stack
  int bank = 0;
  int row = 0;
  int col = 0;
  int global_pc() const { return stack * kPcsPerStack + pc; }
};

inline uint64_t spec_fold_offset(uint64_t offset) {
  uint64_t folded = 0;
  for (int i = 0; i < kBoffW; i++) folded ^= ((offset >> i) & 1) << (i % 6);
  return folded;
}

inline int spec_fold_row_pc(int row) {
  int folded = 0;
  for (int i = 0; i < 15; i++) folded ^= ((row >> i) & 1) << (i % kPcW);
  return folded;
}

inline int spec_fold_row_bank(int row) {
  int folded = 0;
  for (int i = 0; i < 15; i++) folded ^= ((row >> ((i + 7) % 15)) & 1) << (i % 4);
  return folded;
}

inline SpecLocation spec_locate(const TlmConfig& cfg, uint64_t line) {
  SpecLocation loc;
  loc.region = cfg.region_of(line);
  if (loc.region < 0) return loc;
  const TlmRegion& reg = cfg.region[loc.region];
  const uint64_t offset_in_region = line - reg.base;
  const uint64_t offset = offset_in_region >> 6;
  const int bucket = int((offset_in_region & 63) ^ spec_fold_offset(offset));
  const TlmEntry& entry = cfg.table[loc.region][bucket];
  const uint64_t stack_mask = (uint64_t(1) << kStackLineW) - 1;
  const uint64_t address =
      (cfg.region_stack[loc.region][entry.stack].base + (uint64_t(entry.slot) << (reg.size_log2 - 6)) + offset) &
      stack_mask;
  loc.valid = true;
  loc.stack = entry.stack;
  loc.col = int(address & 15);
  loc.row = int((address >> (4 + kPcW + 4)) & 0x7FFF);
  loc.pc = int((address >> 4) & ((1 << kPcW) - 1)) ^ spec_fold_row_pc(loc.row);
  loc.bank = int((address >> (4 + kPcW)) & 15) ^ spec_fold_row_bank(loc.row);
  return loc;
}

#endif
