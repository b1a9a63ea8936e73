// Inverse AES lane against OpenSSL, fed reverse key material from our own key expansion
#include <array>
#include <cstdint>
#include <cstring>
#include <random>
#include <vector>

#include "Vsj_aes_lane_tb.h"
#include "sj_aes_lane_bench.h"
#include "verilated.h"

namespace {

using namespace sj_aes_lane;

// FIPS 197, section 5.2. Words are printed as in the standard, byte 0 first.
std::vector<uint32_t> expand_key(const uint8_t* key, int key_words) {
  static const std::array<uint8_t, 256> sbox = reference_sbox();
  const int rounds = key_words + 6;
  std::vector<uint32_t> w(4 * (rounds + 1));
  for (int i = 0; i < key_words; i++) {
    w[i] = uint32_t(key[4 * i]) << 24 | uint32_t(key[4 * i + 1]) << 16 |
           uint32_t(key[4 * i + 2]) << 8 | uint32_t(key[4 * i + 3]);
  }
  auto sub_word = [&](uint32_t word) {
    return uint32_t(sbox[word >> 24]) << 24 | uint32_t(sbox[(word >> 16) & 0xff]) << 16 |
           uint32_t(sbox[(word >> 8) & 0xff]) << 8 | uint32_t(sbox[word & 0xff]);
  };
  uint8_t rcon = 0x01;
  for (int i = key_words; i < 4 * (rounds + 1); i++) {
    uint32_t temp = w[i - 1];
    if (i % key_words == 0) {
      temp = sub_word(temp << 8 | temp >> 24) ^ uint32_t(rcon) << 24;
      rcon = gf_multiply(rcon, 2);
    } else if (key_words > 6 && i % key_words == 4) {
      temp = sub_word(temp);
    }
    w[i] = w[i - key_words] ^ temp;
  }
  return w;
}

void put_round_key(const std::vector<uint32_t>& w, int round, uint8_t* bytes) {
  for (int i = 0; i < 16; i++) bytes[i] = static_cast<uint8_t>(w[4 * round + i / 4] >> (24 - 8 * (i % 4)));
}

// in_key for the lane: the final round key low, round key 13 above it for AES-256
Key reverse_material(const Key& key, bool key256, std::mt19937_64& rng) {
  Key material{};
  if (key256) {
    std::vector<uint32_t> w = expand_key(key.data(), 8);
    put_round_key(w, 14, material.data());
    put_round_key(w, 13, material.data() + 16);
  } else {
    std::vector<uint32_t> w = expand_key(key.data(), 4);
    put_round_key(w, 10, material.data());
    for (int i = 16; i < 32; i++) material[i] = static_cast<uint8_t>(rng());
  }
  return material;
}

struct Inverse {
  static constexpr const char* kName = "aes_dec";
  static Key lane_key(const Key& key, bool key256, std::mt19937_64& rng) {
    return reverse_material(key, key256, rng);
  }
  static Block expected(const Key& key, bool key256, const Block& cipher) {
    return openssl_ecb(kName, false, key, key256, cipher);
  }
};

using Bench = LaneBench<Vsj_aes_lane_tb, Inverse>;

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);

  // Inverse S-box, every input
  std::array<uint8_t, 256> table = reference_sbox();
  bench.expect(table[0x00] == 0x63 && table[0x53] == 0xed, "reference S-box (FIPS 197, Figure 7)");
  std::array<uint8_t, 256> inverse_table{};
  for (int x = 0; x < 256; x++) inverse_table[table[x]] = static_cast<uint8_t>(x);
  bench.expect(inverse_table[0x00] == 0x52, "reference inverse S-box (FIPS 197, Figure 14)");
  bench.check_sbox(inverse_table, "inverse S-box");

  // Key expansion against FIPS 197, Appendix A.1 and A.3
  const Key a1_key = from_hex<32>("2b7e151628aed2a6abf7158809cf4f3c00000000000000000000000000000000");
  const Key a3_key = from_hex<32>("603deb1015ca71be2b73aef0857d77811f352c073b6108d72d9810a30914dff4");
  std::vector<uint32_t> a1 = expand_key(a1_key.data(), 4);
  std::vector<uint32_t> a3 = expand_key(a3_key.data(), 8);
  bench.expect(a1.size() == 44 && a1[4] == 0xa0fafe17 && a1[40] == 0xd014f9a8 && a1[41] == 0xc9ee2589 &&
                   a1[42] == 0xe13f0cc8 && a1[43] == 0xb6630ca6,
               "AES-128 key expansion (FIPS 197, A.1)");
  bench.expect(a3.size() == 60 && a3[8] == 0x9ba35411 && a3[56] == 0xfe4890d1 && a3[57] == 0xe6188d0b &&
                   a3[58] == 0x046df344 && a3[59] == 0x706c631e,
               "AES-256 key expansion (FIPS 197, A.3)");

  bench.reset(5);

  // FIPS 197, Appendix C.1 and C.3, run backward
  const FipsExample fips;
  const Block fips_c1_last_key = from_hex<16>("13111d7fe3944a17f307a78b4d2b30c5");
  bench.expect(Inverse::expected(fips.key, false, fips.c1) == fips.plain, "OpenSSL disagrees with C.1");
  bench.expect(Inverse::expected(fips.key, true, fips.c3) == fips.plain, "OpenSSL disagrees with C.3");
  Key c1_material = reverse_material(fips.key, false, bench.rng());
  bench.expect(std::memcmp(c1_material.data(), fips_c1_last_key.data(), 16) == 0,
               "C.1 round 10 key from the expansion");
  bench.step(&fips.c1, &fips.key, false, 0xc1);
  bench.step(&fips.c3, &fips.key, true, 0xc3);
  bench.drain();
  bench.expect(bench.outputs() == 2, "FIPS 197 vectors did not both leave");

  bench.random_traffic();
  return bench.finish();
}
