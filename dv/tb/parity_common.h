// =============================================================================
// parity_common.h : node rows and backdoor of the parity scenarios
// =============================================================================

#ifndef PARITY_COMMON_H
#define PARITY_COMMON_H

#include "bench.h"

#if __has_include("node_backdoor.h")
#include "node_backdoor.h"
#define ETN_NODE_BACKDOOR 1
#endif

namespace etna_tb {

// =============================================================================
// Node rows of the image
// =============================================================================
constexpr int kCutPad            = 127;  // cut rows of a feature
constexpr int kSlotsPerCrossing  = 10;
constexpr int kDepth             = ETN_DEPTH;
constexpr int kSteps             = 1 << kDepth;
constexpr int kPass              = 1 << (kDepth - 1);
constexpr int kGroups            = (ETN_ENGINES + 7) / 8;
constexpr int kBeats             = ETN_FEATURES / 8;

// Image word of node j of a level, for a group of eight engines and a slot
inline uint32_t node_row_word(int level, int group, int slot, int index) {
  uint32_t word = static_cast<uint32_t>(3 + kBeats * kCutPad);
  for (int l = 0; l < level; ++l) word += static_cast<uint32_t>(kGroups * kSlotsPerCrossing) << l;
  return word + (static_cast<uint32_t>(group * kSlotsPerCrossing) << level) + (static_cast<uint32_t>(slot) << level) +
         static_cast<uint32_t>(index);
}

}  // namespace etna_tb

#endif  // PARITY_COMMON_H
