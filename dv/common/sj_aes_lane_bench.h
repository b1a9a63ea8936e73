// AES lane unit testbench, for the forward and the inverse lane
#pragma once

#include <openssl/evp.h>
#include <verilated.h>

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

#include "sj_aes_ref.h"

namespace sj_aes_lane {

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

inline std::string hex(const uint8_t* bytes, size_t count) {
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

// One block through OpenSSL's AES-ECB in either direction
inline Block openssl_ecb(const char* unit, bool encrypt, const Key& key, bool key256,
                         const Block& input) {
  static EVP_CIPHER_CTX* context = EVP_CIPHER_CTX_new();
  Block output{};
  int length = 0;
  const EVP_CIPHER* type = key256 ? EVP_aes_256_ecb() : EVP_aes_128_ecb();
  if (EVP_CipherInit_ex(context, type, nullptr, key.data(), nullptr, encrypt ? 1 : 0) != 1 ||
      EVP_CIPHER_CTX_set_padding(context, 0) != 1 ||
      EVP_CipherUpdate(context, output.data(), &length, input.data(), 16) != 1 || length != 16) {
    std::printf("FAIL %s: OpenSSL %s failed\n", unit, encrypt ? "encryption" : "decryption");
    std::exit(1);
  }
  return output;
}

using sj_aes_ref::gf_multiply;
using sj_aes_ref::reference_sbox;

// FIPS 197, Appendix C.1 (AES-128) and C.3 (AES-256), which share a key
struct FipsExample {
  Block plain = from_hex<16>("00112233445566778899aabbccddeeff");
  Key key = from_hex<32>("000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f");
  Block c1 = from_hex<16>("69c4e0d86a7b0430d8cdb78070b4c55a");
  Block c3 = from_hex<16>("8ea2b7ca516745bfeafc49904b496089");
};

// +seed=<n> picks another random stream
inline uint64_t seed_from_args(VerilatedContext* context) {
  uint64_t seed = 0x5eed0001;
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  if (seed_arg && *seed_arg) seed = std::strtoull(seed_arg + std::strlen("+seed="), nullptr, 0);
  return seed;
}

inline VerilatedContext* new_context(int argc, char** argv) {
  VerilatedContext* context = new VerilatedContext;
  context->commandArgs(argc, argv);
  return context;
}

// Direction supplies kName, lane_key (the in_key word the lane takes for a
// cipher key) and expected (the reference output for one block).
template <typename Dut, typename Direction>
class LaneBench {
 public:
  LaneBench(int argc, char** argv)
      : context_(new_context(argc, argv)), dut_(context_.get()), rng_(seed_from_args(context_.get())) {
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
  void step(const Block* input, const Key* key, bool key256, uint16_t tag) {
    if (input) {
      Key lane_key = Direction::lane_key(*key, key256, rng_);
      pack(dut_.in_block, input->data(), 16);
      pack(dut_.in_key, lane_key.data(), 32);
      dut_.in_key256 = key256;
      dut_.in_tag = tag;
      dut_.in_valid = 1;
      pending_.push_back({cycle_ + kLatency, Direction::expected(*key, key256, *input), tag, key256});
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

  // Every input of the free-standing S-box against a table
  void check_sbox(const std::array<uint8_t, 256>& table, const char* label) {
    for (int x = 0; x < 256; x++) {
      uint8_t got = sbox(static_cast<uint8_t>(x));
      char what[64];
      std::snprintf(what, sizeof what, "%s(%02x) = %02x, expected %02x", label, x, got, table[x]);
      expect(got == table[x], what);
    }
  }

  void expect(bool good, const std::string& what) {
    checks_++;
    if (!good) {
      std::printf("FAIL %s: %s (cycle %llu)\n", Direction::kName, what.c_str(),
                  static_cast<unsigned long long>(cycle_));
      std::exit(1);
    }
  }

  // Random blocks, keys and key sizes, in bursts and gaps
  void random_traffic() {
    Key key{};
    bool key256 = false;
    uint16_t tag = 0;
    int sent = 0;
    bool mid_reset_done = false;
    int size_switches = 0;
    int longest_burst = 0;
    while (sent < kRandomBlocks) {
      int burst = (rng_() % 4 == 0) ? 1 + rng_() % 400 : 1 + rng_() % 12;
      longest_burst = std::max(longest_burst, burst);
      for (int i = 0; i < burst && sent < kRandomBlocks; i++) {
        bool previous256 = key256;
        // Mostly a fresh key, sometimes the previous one again
        if (rng_() % 4 != 0) {
          for (auto& byte : key) byte = static_cast<uint8_t>(rng_());
          key256 = rng_() & 1;
        }
        Block input{};
        for (auto& byte : input) byte = static_cast<uint8_t>(rng_());
        if (i > 0 && key256 != previous256) size_switches++;
        step(&input, &key, key256, tag++);
        sent++;
      }
      int gap = (rng_() % 3 == 0) ? 0 : rng_() % 40;
      for (int i = 0; i < gap; i++) step(nullptr, nullptr, false, 0);

      // Reset once with blocks in flight: they are dropped and nothing leaves afterwards
      if (!mid_reset_done && sent > kRandomBlocks / 2) {
        for (int i = 0; i < 10; i++) {
          Block input{};
          for (auto& byte : input) byte = static_cast<uint8_t>(rng_());
          step(&input, &key, key256, tag++);
        }
        reset(3);
        for (int i = 0; i < 2 * kLatency; i++) step(nullptr, nullptr, false, 0);
        mid_reset_done = true;
      }
    }
    drain();

    expect(mid_reset_done, "reset with blocks in flight was not exercised");
    expect(size_switches > kRandomBlocks / 4, "too few key size changes between adjacent blocks");
    expect(longest_burst >= 300, "no long run of back-to-back blocks");
  }

  int finish() {
    expect(outputs_ == delivered(), "output count");
    expect(stage_checks_ > kRandomBlocks, "stage key windows not checked");
    expect(outputs_ + kLatency >= 2 + kRandomBlocks, "too few blocks checked");
    std::printf("PASS %s (%llu checks)\n", Direction::kName,
                static_cast<unsigned long long>(checks_));
    return 0;
  }

  std::mt19937_64& rng() { return rng_; }
  uint64_t outputs() const { return outputs_; }

 private:
  uint64_t delivered() const { return accepted_ - dropped_; }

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
      std::printf("FAIL %s: cycle limit reached\n", Direction::kName);
      std::exit(1);
    }
    if (!pending_.empty() && cycle_ > pending_.front().cycle + kStallLimit) {
      std::printf("FAIL %s: watchdog, no output for a pending block\n", Direction::kName);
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

  std::unique_ptr<VerilatedContext> context_;
  Dut dut_;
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

}  // namespace sj_aes_lane
