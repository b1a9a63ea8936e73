// Inverse AES lane against OpenSSL, fed reverse key material from our own key expansion
#include <openssl/evp.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vsj_aes_dec_tb.h"
#include "verilated.h"

namespace {

constexpr int kLatency = 28;
constexpr int kRandomBlocks = 24000;
constexpr uint64_t kCycleLimit = 400000;
constexpr int kStallLimit = kLatency + 8;
constexpr uint32_t kStageMask = (1u << kLatency) - 1;

using Block = std::array<uint8_t, 16>;
using Key = std::array<uint8_t, 32>;

struct Expected {
  uint64_t cycle;
  Block block;
  uint16_t tag;
  bool key256;
};

std::string hex(const uint8_t* bytes, size_t count) {
  std::string text;
  char digits[3];
  for (size_t i = 0; i < count; i++) {
    std::snprintf(digits, sizeof digits, "%02x", bytes[i]);
    text += digits;
  }
  return text;
}

template <size_t N>
std::array<uint8_t, N> from_hex(const char* text) {
  std::array<uint8_t, N> bytes{};
  for (size_t i = 0; i < N; i++) {
    unsigned value = 0;
    std::sscanf(text + 2 * i, "%2x", &value);
    bytes[i] = static_cast<uint8_t>(value);
  }
  return bytes;
}

// Byte i of a vector sits in bits [8i+7:8i]
template <typename Wide>
void pack(Wide& wide, const uint8_t* bytes, size_t count) {
  for (size_t word = 0; word < count / 4; word++) {
    wide[word] = uint32_t(bytes[4 * word]) | uint32_t(bytes[4 * word + 1]) << 8 |
                 uint32_t(bytes[4 * word + 2]) << 16 | uint32_t(bytes[4 * word + 3]) << 24;
  }
}

template <typename Wide>
Block unpack_block(const Wide& wide) {
  Block bytes{};
  for (size_t i = 0; i < bytes.size(); i++) {
    bytes[i] = static_cast<uint8_t>(wide[i / 4] >> (8 * (i % 4)));
  }
  return bytes;
}

Block openssl_decrypt(const Key& key, bool key256, const Block& input) {
  static EVP_CIPHER_CTX* context = EVP_CIPHER_CTX_new();
  Block output{};
  int length = 0;
  const EVP_CIPHER* type = key256 ? EVP_aes_256_ecb() : EVP_aes_128_ecb();
  if (EVP_DecryptInit_ex(context, type, nullptr, key.data(), nullptr) != 1 ||
      EVP_CIPHER_CTX_set_padding(context, 0) != 1 ||
      EVP_DecryptUpdate(context, output.data(), &length, input.data(), 16) != 1 || length != 16) {
    std::printf("FAIL aes_dec: OpenSSL decryption failed\n");
    std::exit(1);
  }
  return output;
}

// FIPS 197, section 5.1.1: inverse in GF(2^8), then the affine transform
uint8_t gf_multiply(uint8_t a, uint8_t b) {
  uint8_t product = 0;
  while (b) {
    if (b & 1) product ^= a;
    a = static_cast<uint8_t>((a << 1) ^ ((a & 0x80) ? 0x1b : 0));
    b >>= 1;
  }
  return product;
}

std::array<uint8_t, 256> reference_sbox() {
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

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : dut_(context), rng_(seed) {
    dut_.clk = 0;
    dut_.rst_n = 1;
    drive_idle();
    dut_.eval();
  }

  void reset(int cycles) {
    dropped_ += pending_.size();
    pending_.clear();
    dut_.rst_n = 0;
    dut_.eval();
    for (int i = 0; i < cycles; i++) {
      // Inputs offered during reset must be dropped
      drive_idle();
      dut_.in_valid = rng_() & 1;
      tick();
      expect(dut_.out_valid == 0, "out_valid during reset");
    }
    dut_.clk = 0;
    dut_.rst_n = 1;
    dut_.eval();
  }

  // One cycle, with a block on the input or none
  // One cycle, with a block on the input or none. The lane gets the reverse
  // material of the cipher key.
  void step(const Block* cipher, const Key* key, bool key256, uint16_t tag) {
    if (cipher) {
      Key material = reverse_material(*key, key256, rng_);
      pack(dut_.in_block, cipher->data(), 16);
      pack(dut_.in_key, material.data(), 32);
      dut_.in_key256 = key256;
      dut_.in_tag = tag;
      dut_.in_valid = 1;
      pending_.push_back({cycle_ + kLatency, openssl_decrypt(*key, key256, *cipher), tag, key256});
      accepted_++;
    } else {
      drive_idle();
    }
    tick();
    check_output();
  }

  void drain() {
    while (!pending_.empty()) step(nullptr, nullptr, false, 0);
    for (int i = 0; i < kLatency + 4; i++) step(nullptr, nullptr, false, 0);
  }

  uint8_t sbox(uint8_t value) {
    dut_.sbox_in = value;
    dut_.eval();
    return dut_.sbox_out;
  }

  void expect(bool good, const std::string& what) {
    checks_++;
    if (!good) {
      std::printf("FAIL aes_dec: %s (cycle %llu)\n", what.c_str(),
                  static_cast<unsigned long long>(cycle_));
      std::exit(1);
    }
  }

  std::mt19937_64& rng() { return rng_; }
  uint64_t checks() const { return checks_; }
  uint64_t outputs() const { return outputs_; }
  uint64_t delivered() const { return accepted_ - dropped_; }
  uint64_t stage_checks() const { return stage_checks_; }

 private:
  void drive_idle() {
    // Idle inputs carry noise so that nothing can depend on them
    dut_.in_valid = 0;
    for (int i = 0; i < 4; i++) dut_.in_block[i] = static_cast<uint32_t>(rng_());
    for (int i = 0; i < 8; i++) dut_.in_key[i] = static_cast<uint32_t>(rng_());
    dut_.in_key256 = rng_() & 1;
    dut_.in_tag = static_cast<uint16_t>(rng_());
  }

  void tick() {
    // Settle the new inputs before the edge so that assertions sample them
    dut_.eval();
    bool entering = dut_.in_valid != 0;
    bool in_reset = dut_.rst_n == 0;
    dut_.clk = 1;
    dut_.eval();
    dut_.clk = 0;
    dut_.eval();
    cycle_++;
    check_stage_keys(entering, in_reset);
    if (cycle_ > kCycleLimit) {
      std::printf("FAIL aes_dec: cycle limit reached\n");
      std::exit(1);
    }
    if (!pending_.empty() && cycle_ > pending_.front().cycle + kStallLimit) {
      std::printf("FAIL aes_dec: watchdog, no output for a pending block\n");
      std::exit(1);
    }
  }

  // Register i loads a block when register i-1 held one (the input for register 0), and a
  // register that loaded none must hold a zero key window. Reset empties the valid chain at
  // once, but register 0 still loads from the input.
  void check_stage_keys(bool entering, bool in_reset) {
    uint32_t held = in_reset ? 0 : occupied_;
    uint32_t loaded = ((held << 1) | (entering ? 1u : 0u)) & kStageMask;
    occupied_ = in_reset ? 0 : loaded;
    for (int i = 0; i < kLatency; i++) {
      bool zero = (dut_.stage_key_zero >> i) & 1;
      bool busy = (loaded >> i) & 1;
      if (busy) {
        expect(!zero, "stage " + std::to_string(i) + " holds a block but a zero key window");
      } else {
        expect(zero, "stage " + std::to_string(i) + " holds no block but a key window");
      }
    }
    stage_checks_++;
  }

  void check_output() {
    bool due = !pending_.empty() && pending_.front().cycle == cycle_;
    if (!due) {
      expect(dut_.out_valid == 0, "out_valid with no block due");
      return;
    }
    Expected want = pending_.front();
    pending_.pop_front();
    expect(dut_.out_valid == 1, "block missing at its exit cycle");
    Block got = unpack_block(dut_.out_block);
    expect(got == want.block, std::string(want.key256 ? "AES-256" : "AES-128") + " block " +
                                  hex(got.data(), 16) + " expected " + hex(want.block.data(), 16));
    expect(dut_.out_tag == want.tag, "tag mismatch");
    outputs_++;
  }

  Vsj_aes_dec_tb dut_;
  std::mt19937_64 rng_;
  std::deque<Expected> pending_;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t outputs_ = 0;
  uint64_t accepted_ = 0;
  uint64_t dropped_ = 0;
  uint32_t occupied_ = 0;
  uint64_t stage_checks_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  // +seed=<n> picks another random stream
  uint64_t seed = 0x5eed0001;
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  if (seed_arg && *seed_arg) seed = std::strtoull(seed_arg + std::strlen("+seed="), nullptr, 0);
  Bench bench(context.get(), seed);

  // Inverse S-box, every input
  std::array<uint8_t, 256> table = reference_sbox();
  bench.expect(table[0x00] == 0x63 && table[0x53] == 0xed, "reference S-box (FIPS 197, Figure 7)");
  std::array<uint8_t, 256> inverse_table{};
  for (int x = 0; x < 256; x++) inverse_table[table[x]] = static_cast<uint8_t>(x);
  bench.expect(inverse_table[0x00] == 0x52, "reference inverse S-box (FIPS 197, Figure 14)");
  for (int x = 0; x < 256; x++) {
    uint8_t got = bench.sbox(static_cast<uint8_t>(x));
    char what[64];
    std::snprintf(what, sizeof what, "inverse S-box(%02x) = %02x, expected %02x", x, got, inverse_table[x]);
    bench.expect(got == inverse_table[x], what);
  }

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

  // FIPS 197, Appendix C.1 (AES-128) and C.3 (AES-256), run backward
  const Block fips_plain = from_hex<16>("00112233445566778899aabbccddeeff");
  const Key fips_key = from_hex<32>("000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f");
  const Block fips_c1 = from_hex<16>("69c4e0d86a7b0430d8cdb78070b4c55a");
  const Block fips_c3 = from_hex<16>("8ea2b7ca516745bfeafc49904b496089");
  const Block fips_c1_last_key = from_hex<16>("13111d7fe3944a17f307a78b4d2b30c5");
  bench.expect(openssl_decrypt(fips_key, false, fips_c1) == fips_plain, "OpenSSL disagrees with C.1");
  bench.expect(openssl_decrypt(fips_key, true, fips_c3) == fips_plain, "OpenSSL disagrees with C.3");
  Key c1_material = reverse_material(fips_key, false, bench.rng());
  bench.expect(std::memcmp(c1_material.data(), fips_c1_last_key.data(), 16) == 0,
               "C.1 round 10 key from the expansion");
  bench.step(&fips_c1, &fips_key, false, 0xc1);
  bench.step(&fips_c3, &fips_key, true, 0xc3);
  bench.drain();
  bench.expect(bench.outputs() == 2, "FIPS 197 vectors did not both leave");

  // Random blocks, keys and key sizes, in bursts and gaps
  auto& rng = bench.rng();
  Key key{};
  bool key256 = false;
  uint16_t tag = 0;
  int sent = 0;
  bool mid_reset_done = false;
  int size_switches = 0;
  int longest_burst = 0;
  while (sent < kRandomBlocks) {
    int burst = (rng() % 4 == 0) ? 1 + rng() % 400 : 1 + rng() % 12;
    longest_burst = std::max(longest_burst, burst);
    for (int i = 0; i < burst && sent < kRandomBlocks; i++) {
      bool previous256 = key256;
      // Mostly a fresh key, sometimes the previous one again
      if (rng() % 4 != 0) {
        for (auto& byte : key) byte = static_cast<uint8_t>(rng());
        key256 = rng() & 1;
      }
      Block cipher{};
      for (auto& byte : cipher) byte = static_cast<uint8_t>(rng());
      if (i > 0 && key256 != previous256) size_switches++;
      bench.step(&cipher, &key, key256, tag++);
      sent++;
    }
    int gap = (rng() % 3 == 0) ? 0 : rng() % 40;
    for (int i = 0; i < gap; i++) bench.step(nullptr, nullptr, false, 0);

    // Reset once with blocks in flight: they are dropped and nothing leaves afterwards
    if (!mid_reset_done && sent > kRandomBlocks / 2) {
      for (int i = 0; i < 10; i++) {
        Block cipher{};
        for (auto& byte : cipher) byte = static_cast<uint8_t>(rng());
        bench.step(&cipher, &key, key256, tag++);
      }
      bench.reset(3);
      for (int i = 0; i < 2 * kLatency; i++) bench.step(nullptr, nullptr, false, 0);
      mid_reset_done = true;
    }
  }
  bench.drain();

  bench.expect(mid_reset_done, "reset with blocks in flight was not exercised");
  bench.expect(size_switches > kRandomBlocks / 4, "too few key size changes between adjacent blocks");
  bench.expect(longest_burst >= 300, "no long run of back-to-back blocks");
  bench.expect(bench.outputs() == bench.delivered(), "output count");
  bench.expect(bench.stage_checks() > kRandomBlocks, "stage key windows not checked");
  bench.expect(bench.outputs() + kLatency >= 2 + kRandomBlocks, "too few blocks checked");
  std::printf("PASS aes_dec (%llu checks)\n", static_cast<unsigned long long>(bench.checks()));
  return 0;
}
