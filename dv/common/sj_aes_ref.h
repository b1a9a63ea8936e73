// AES S-box computed from its definition in FIPS 197
#pragma once

#include <array>
#include <cstdint>

namespace sj_aes_ref {

// FIPS 197, section 5.1.1: inverse in GF(2^8), then the affine transform
inline uint8_t gf_multiply(uint8_t a, uint8_t b) {
  uint8_t product = 0;
  while (b) {
    if (b & 1) product ^= a;
    a = static_cast<uint8_t>((a << 1) ^ ((a & 0x80) ? 0x1b : 0));
    b >>= 1;
  }
  return product;
}

inline std::array<uint8_t, 256> reference_sbox() {
  std::array<uint8_t, 256> table{};
  for (int x = 0; x < 256; x++) {
    uint8_t inverse = 0;
    for (int y = 1; y < 256 && x != 0; y++) {
      if (gf_multiply(static_cast<uint8_t>(x), static_cast<uint8_t>(y)) == 1) inverse = y;
    }
    uint8_t result = 0;
    for (int i = 0; i < 8; i++) {
      int bit = (inverse >> i) ^ (inverse >> ((i + 4) % 8)) ^ (inverse >> ((i + 5) % 8)) ^
                (inverse >> ((i + 6) % 8)) ^ (inverse >> ((i + 7) % 8)) ^ (0x63 >> i);
      result |= static_cast<uint8_t>((bit & 1) << i);
    }
    table[x] = result;
  }
  return table;
}

}  // namespace sj_aes_ref
