// Forward AES lane against OpenSSL, with the S-box checked against its definition
#include <array>
#include <cstdint>
#include <random>

#include "Vsj_aes_lane_tb.h"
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

using Bench = LaneBench<Vsj_aes_lane_tb, Forward>;

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);

  // S-box, every input
  std::array<uint8_t, 256> table = reference_sbox();
  bench.expect(table[0x00] == 0x63 && table[0x53] == 0xed, "reference S-box (FIPS 197, Figure 7)");
  bench.check_sbox(table, "S-box");

  bench.reset(5);

  // FIPS 197, Appendix C.1 and C.3
  const FipsExample fips;
  bench.expect(Forward::expected(fips.key, false, fips.plain) == fips.c1, "OpenSSL disagrees with C.1");
  bench.expect(Forward::expected(fips.key, true, fips.plain) == fips.c3, "OpenSSL disagrees with C.3");
  bench.step(&fips.plain, &fips.key, false, 0xc1);
  bench.step(&fips.plain, &fips.key, true, 0xc3);
  bench.drain();
  bench.expect(bench.outputs() == 2, "FIPS 197 vectors did not both leave");

  bench.random_traffic();
  return bench.finish();
}
