// Port access by bit position, for Verilator's integer and wide types
#pragma once

#include <algorithm>
#include <cstdint>
#include <type_traits>

namespace sj_port {

inline uint64_t low_mask(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

template <typename T>
uint64_t get_bits(const T& sig, int lsb, int width) {
  if constexpr (std::is_integral_v<T>) {
    return (static_cast<uint64_t>(sig) >> lsb) & low_mask(width);
  } else {
    uint64_t value = 0;
    for (int done = 0; done < width;) {
      int bit = lsb + done;
      int offset = bit % 32;
      int take = std::min(32 - offset, width - done);
      uint64_t part = (static_cast<uint64_t>(sig[bit / 32]) >> offset) & low_mask(take);
      value |= part << done;
      done += take;
    }
    return value;
  }
}

template <typename T>
void set_bits(T& sig, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral_v<T>) {
    uint64_t field = low_mask(width) << lsb;
    sig = static_cast<T>((static_cast<uint64_t>(sig) & ~field) | ((value << lsb) & field));
  } else {
    for (int done = 0; done < width;) {
      int bit = lsb + done;
      int offset = bit % 32;
      int take = std::min(32 - offset, width - done);
      uint32_t field = static_cast<uint32_t>(low_mask(take) << offset);
      uint32_t part = static_cast<uint32_t>(((value >> done) & low_mask(take)) << offset);
      sig[bit / 32] = (sig[bit / 32] & ~field) | part;
      done += take;
    }
  }
}

// Bytes from a bit position up, byte 0 lowest
template <typename T>
void set_bytes(T& sig, int lsb, const uint8_t* bytes, int count) {
  for (int i = 0; i < count; i += 4) {
    uint64_t word = 0;
    for (int k = 0; k < 4 && i + k < count; k++)
      word |= static_cast<uint64_t>(bytes[i + k]) << (8 * k);
    set_bits(sig, lsb + 8 * i, std::min(32, 8 * (count - i)), word);
  }
}

template <typename T>
void get_bytes(const T& sig, int lsb, uint8_t* bytes, int count) {
  for (int i = 0; i < count; i++) bytes[i] = static_cast<uint8_t>(get_bits(sig, lsb + 8 * i, 8));
}

}  // namespace sj_port
