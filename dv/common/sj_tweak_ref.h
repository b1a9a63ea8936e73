// OpenSSL references for the tweak unit tests
#pragma once

#include <openssl/evp.h>

#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

#include "sj_unit_fail.h"

namespace sj_tweak_ref {

using Block = std::array<uint8_t, 16>;

inline Block aes_ecb(const uint8_t* key, bool key256, const Block& in) {
  Block out{};
  int length = 0;
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  bool ok = EVP_EncryptInit_ex(ctx, key256 ? EVP_aes_256_ecb() : EVP_aes_128_ecb(), nullptr, key, nullptr) == 1 &&
            EVP_CIPHER_CTX_set_padding(ctx, 0) == 1 &&
            EVP_EncryptUpdate(ctx, out.data(), &length, in.data(), 16) == 1;
  EVP_CIPHER_CTX_free(ctx);
  if (!ok || length != 16) sj_unit::fail("OpenSSL AES-ECB failed");
  return out;
}

// Block j of an all-zero unit under the keys K || K_T, from OpenSSL XTS over the unit up to
// that block. The buffers are kept, because the jump test asks for j up to 2^20 - 1.
inline Block xts_zero_block(const uint8_t* keys, bool key256, const Block& iv, uint32_t block) {
  static std::vector<uint8_t> zeros;
  static std::vector<uint8_t> cipher;
  const size_t bytes = (size_t(block) + 1) * 16;
  if (zeros.size() < bytes) {
    zeros.assign(bytes, 0);
    cipher.assign(bytes, 0);
  }
  int length = 0;
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  bool ok = EVP_EncryptInit_ex(ctx, key256 ? EVP_aes_256_xts() : EVP_aes_128_xts(), nullptr, keys, iv.data()) == 1 &&
            EVP_EncryptUpdate(ctx, cipher.data(), &length, zeros.data(), static_cast<int>(bytes)) == 1;
  EVP_CIPHER_CTX_free(ctx);
  if (!ok || size_t(length) != bytes) sj_unit::fail("OpenSSL AES-XTS failed for j = %u", block);
  Block out;
  for (int i = 0; i < 16; ++i) out[i] = cipher[size_t(block) * 16 + i];
  return out;
}

}  // namespace sj_tweak_ref
