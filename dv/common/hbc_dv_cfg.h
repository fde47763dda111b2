#ifndef HBC_DV_CFG_H
#define HBC_DV_CFG_H

#include <cstdint>

// BUILD SIZES
// These mirror the two cfg packages, and the harness checks them against the BUILD register.
#if defined(HBC_BUILD_SMALL)
constexpr int kNumPorts = 2;
constexpr int kNumStacks = 1;
constexpr int kPcsPerStack = 16;
constexpr int kQueueDepth = 8;
constexpr int kDevGranW = 5;
constexpr bool kIdleClose = true;
constexpr const char* kBuildName = "small";
#else
constexpr int kNumPorts = 4;
constexpr int kNumStacks = 2;
constexpr int kPcsPerStack = 32;
constexpr int kQueueDepth = 16;
constexpr int kDevGranW = 7;
constexpr bool kIdleClose = true;
constexpr const char* kBuildName = "large";
#endif

constexpr int kNumPcs = kNumStacks * kPcsPerStack;
constexpr int kPcW = kPcsPerStack == 32 ? 5 : 4;
constexpr int kPortW = kNumPorts > 2 ? 2 : 1;
constexpr int kAddrW = 34;
constexpr int kLineBytes = 64;
constexpr int kGranLineW = 22;
constexpr int kHostGranules = 64;
constexpr int kDevGranules = 1 << kDevGranW;
constexpr int kDevLineW = kDevGranW + kGranLineW;
constexpr int kStackLineW = kPcW + 4 + 15 + 4;
constexpr int kNumRegions = 8;
constexpr int kTableEntries = 64;
constexpr int kSlotsPerStack = 128;
constexpr int kBoffW = kDevLineW - 6;
constexpr int kRegionMinLog2 = 10;
constexpr int kReadLatency = 12;
constexpr int kWriteLatency = 4;

constexpr uint64_t kAddrMask = (uint64_t(1) << kAddrW) - 1;

#endif
