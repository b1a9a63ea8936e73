// Namespace table model: commit checks and per-unit slot resolution
#pragma once

#include <algorithm>
#include <cstdint>
#include <vector>

namespace scope {

using u128 = unsigned __int128;

enum CommitResult {
  kCommitNone = 0,
  kCommitOk = 1,
  kCommitEnabled = 2,
  kCommitUnitSize = 3,
  kCommitSlots = 4,
  kCommitLimit = 5,
  kCommitRange = 6,
  kCommitIndex = 7
};

enum ErrCode { kErrNone = 0, kErrNsDisabled = 1, kErrScope = 11, kErrEpoch = 12, kErrSlot = 13 };

struct Stage {
  bool rotate = false;
  bool limit44 = false;
  uint32_t base = 0;
  uint32_t modulus_m1 = 0;
  uint32_t shift = 0;
  uint32_t unit_bytes = 0;
  uint64_t first = 0;
  uint64_t last = 0;
};

struct Entry {
  bool enable = false;
  Stage stage;
  uint16_t epoch = 0;
};

struct Resolution {
  uint32_t slot = 0;
  bool fail = false;
  int code = kErrNone;
};

// Largest number of units of [first, last] that map to one key
inline u128 units_per_key(const Stage& s) {
  if (s.rotate) {
    u128 count = u128(s.last) - s.first + 1;
    u128 m = s.modulus_m1 + 1;
    return (count + m - 1) / m;
  }
  uint64_t first_key = s.first >> s.shift;
  uint64_t last_key = s.last >> s.shift;
  if (first_key == last_key) return u128(s.last) - s.first + 1;
  u128 head = (u128(first_key + 1) << s.shift) - s.first;
  u128 tail = u128(s.last) - (u128(last_key) << s.shift) + 1;
  u128 most = std::max(head, tail);
  if (last_key - first_key >= 2) most = std::max(most, u128(1) << s.shift);
  return most;
}

inline u128 slot_reach(const Stage& s) {
  if (s.rotate) return u128(s.base) + s.modulus_m1;
  return u128(s.base) + (s.last >> s.shift) - (s.first >> s.shift);
}

class Model {
 public:
  Model(int num_slots, int num_ns) : num_slots_(num_slots), num_ns_(num_ns) { reset(); }

  void reset() { table_.assign(num_ns_, Entry{}); }

  int num_ns() const { return num_ns_; }
  int num_slots() const { return num_slots_; }

  Entry entry(int ns) const { return (ns >= 0 && ns < num_ns_) ? table_[ns] : Entry{}; }

  int check_commit(int ns, const Stage& s) const {
    if (ns >= num_ns_) return kCommitIndex;
    if (table_[ns].enable) return kCommitEnabled;
    if (s.unit_bytes < 16 || s.unit_bytes > (1u << 24)) return kCommitUnitSize;
    if (s.first > s.last) return kCommitRange;
    if (slot_reach(s) >= u128(num_slots_)) return kCommitSlots;
    // A tail counts as a block
    u128 blocks = units_per_key(s) * ((s.unit_bytes + 15) / 16);
    if (blocks > (u128(1) << (s.limit44 ? 44 : 36))) return kCommitLimit;
    return kCommitOk;
  }

  int check_disable(int ns) const { return ns >= num_ns_ ? kCommitIndex : kCommitOk; }

  void commit(int ns, const Stage& s) {
    table_[ns].enable = true;
    table_[ns].stage = s;
    table_[ns].epoch = static_cast<uint16_t>(table_[ns].epoch + 1);
  }

  void disable(int ns) { table_[ns].enable = false; }

  Resolution resolve(int ns, uint16_t epoch, uint64_t unit) const {
    Resolution r;
    if (ns >= num_ns_ || !table_[ns].enable) {
      r.fail = true;
      r.code = kErrNsDisabled;
      return r;
    }
    const Entry& e = table_[ns];
    if (epoch != e.epoch) {
      r.fail = true;
      r.code = kErrEpoch;
      return r;
    }
    if (unit < e.stage.first || unit > e.stage.last) {
      r.fail = true;
      r.code = kErrScope;
      return r;
    }
    if (e.stage.rotate) {
      r.slot = e.stage.base + static_cast<uint32_t>(unit % (e.stage.modulus_m1 + 1));
    } else {
      r.slot = static_cast<uint32_t>(e.stage.base + (unit >> e.stage.shift) - (e.stage.first >> e.stage.shift));
    }
    return r;
  }

 private:
  int num_slots_;
  int num_ns_;
  std::vector<Entry> table_;
};

}  // namespace scope
