// Forward AES lane against OpenSSL, with the S-box checked against its definition
#include <array>
#include <cstdint>
#include <memory>
#include <random>

#include "Vsj_aes_enc_tb.h"
#include "sj_aes_lane_bench.h"
#include "verilated.h"

namespace {

using namespace sj_aes_lane;

struct Forward {
  static constexpr const char* kName = "aes_enc";
  static Key lane_key(const Key& key, bool, std::mt19937_64&) { return key; }
  static Block expected(const Key& key, bool key256, const Block& plain) {
    return openssl_ecb(kName, true, key, key256, plain);
  }
};

using Bench = LaneBench<Vsj_aes_enc_tb, Forward>;

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get(), seed_from_args(context.get()));

  // S-box, every input
  std::array<uint8_t, 256> table = reference_sbox();
  bench.expect(table[0x00] == 0x63 && table[0x53] == 0xed, "reference S-box (FIPS 197, Figure 7)");
  bench.check_sbox(table, "S-box");

  bench.reset(5);

  // FIPS 197, Appendix C.1 (AES-128) and C.3 (AES-256)
  const Block fips_plain = from_hex<16>("00112233445566778899aabbccddeeff");
  const Key fips_key = from_hex<32>("000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f");
  const Block fips_c1 = from_hex<16>("69c4e0d86a7b0430d8cdb78070b4c55a");
  const Block fips_c3 = from_hex<16>("8ea2b7ca516745bfeafc49904b496089");
  bench.expect(Forward::expected(fips_key, false, fips_plain) == fips_c1, "OpenSSL disagrees with C.1");
  bench.expect(Forward::expected(fips_key, true, fips_plain) == fips_c3, "OpenSSL disagrees with C.3");
  bench.step(&fips_plain, &fips_key, false, 0xc1);
  bench.step(&fips_plain, &fips_key, true, 0xc3);
  bench.drain();
  bench.expect(bench.outputs() == 2, "FIPS 197 vectors did not both leave");

  bench.random_traffic();
  return bench.finish();
}
