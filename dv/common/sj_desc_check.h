// Descriptor checks against an enabled namespace entry, shared by the models and the scoreboard
#pragma once

#include <cstdint>

namespace sj_desc {

// Context error codes of checks 2 to 5
enum : uint32_t { kPass = 0, kBlockRange = 2, kSplitPair = 3, kUnitRange = 4, kUnaligned = 5 };

// Checks 2 to 5 in the specification's order
inline uint32_t entry_code(uint64_t unit, uint32_t block, uint32_t bytes, uint32_t unit_bytes,
                           uint64_t first, uint64_t last) {
  const uint32_t full = unit_bytes / 16;
  const bool has_tail = unit_bytes % 16 != 0;
  if (block > full || (block == full && !has_tail)) return kBlockRange;

  // End of the I/O measured from the start of the unit it ends in
  const uint64_t end = (uint64_t(block) * 16 + bytes - 1) % unit_bytes + 1;
  if (block == full || (end >= uint64_t(full) * 16 && end < unit_bytes)) return kSplitPair;
  if (unit < first || unit > last) return kUnitRange;
  if (end % 16 != 0 && end != unit_bytes) return kUnaligned;
  return kPass;
}

}  // namespace sj_desc
