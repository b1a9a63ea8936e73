// Expected values of the top-level netlist test, from OpenSSL
#include <cstdint>
#include <cstdio>
#include <random>

#include "sj_crypto.h"

namespace {

constexpr size_t kKekBytes = 32;
constexpr size_t kKeyBytes = 32;
constexpr size_t kWrapBytes = kKeyBytes + 8;
constexpr size_t kChunkBytes = 32;
constexpr uint64_t kEncUnit = 0x1234;
constexpr uint64_t kDecUnit = 0x5678;

sj::Bytes random_bytes(std::mt19937_64& rng, size_t n) {
  sj::Bytes bytes(n);
  for (auto& b : bytes) b = static_cast<uint8_t>(rng());
  return bytes;
}

void put(FILE* out, const sj::Bytes& bytes) {
  for (uint8_t b : bytes) std::fprintf(out, "%02x\n", b);
}

void put_unit(FILE* out, uint64_t unit) {
  for (int i = 0; i < 8; i++) std::fprintf(out, "%02x\n", static_cast<unsigned>(unit >> (8 * i)) & 0xFF);
}

}  // namespace

// Writes one byte per line, in the order the testbench reads them
int main(int argc, char** argv) {
  if (argc != 2) {
    std::fprintf(stderr, "usage: %s OUTPUT\n", argv[0]);
    return 2;
  }
  std::mt19937_64 rng(3394);
  sj::Bytes kek = random_bytes(rng, kKekBytes);
  sj::Bytes key = random_bytes(rng, kKeyBytes);
  sj::Bytes wrapped;
  if (!sj::key_wrap(kek.data(), key, wrapped) || wrapped.size() != kWrapBytes) {
    std::fprintf(stderr, "OpenSSL key wrap failed\n");
    return 1;
  }

  // One chunk each way, each a whole I/O of two blocks
  sj::Bytes plain = random_bytes(rng, kChunkBytes);
  sj::Bytes cipher(kChunkBytes);
  sj::Bytes dec_in = random_bytes(rng, kChunkBytes);
  sj::Bytes dec_out(kChunkBytes);
  if (!sj::xts_unit(false, key.data(), kEncUnit, false, plain.data(), cipher.data(), kChunkBytes) ||
      !sj::xts_unit(false, key.data(), kDecUnit, true, dec_in.data(), dec_out.data(),
                    kChunkBytes)) {
    std::fprintf(stderr, "OpenSSL XTS failed\n");
    return 1;
  }

  FILE* out = std::fopen(argv[1], "w");
  if (out == nullptr) {
    std::perror(argv[1]);
    return 1;
  }
  put(out, kek);
  put(out, wrapped);
  put_unit(out, kEncUnit);
  put(out, plain);
  put(out, cipher);
  put_unit(out, kDecUnit);
  put(out, dec_in);
  put(out, dec_out);
  return std::fclose(out) == 0 ? 0 : 1;
}
