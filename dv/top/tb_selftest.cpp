// Self-test of the reference model against published vectors and a second XTS built from AES-ECB
#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstring>

#include "tb_env.h"

namespace tb {
namespace {

using sj::Bytes;
using sj::Model;

Bytes from_hex(const std::string& text) {
  Bytes bytes;
  for (size_t i = 0; i + 1 < text.size(); i += 2) {
    bytes.push_back(static_cast<uint8_t>(std::stoul(text.substr(i, 2), nullptr, 16)));
  }
  return bytes;
}

void xts_double(uint8_t* t) {
  uint8_t carry = t[15] >> 7;
  for (int i = 15; i > 0; i--) t[i] = static_cast<uint8_t>(t[i] << 1 | t[i - 1] >> 7);
  t[0] = static_cast<uint8_t>(t[0] << 1 ^ (carry ? 0x87 : 0));
}

// XTS from its definition, C = E_K(P xor T) xor T with T = E_KT(N) * alpha^j
Bytes xts_reference(bool key256, const Bytes& key, uint64_t unit, uint32_t first_block,
                    bool decrypt, const Bytes& in) {
  size_t half = key.size() / 2;
  uint8_t tweak[16] = {};
  for (int i = 0; i < 8; i++) tweak[i] = static_cast<uint8_t>(unit >> (8 * i));
  sj::aes_block(key256, key.data() + half, false, tweak, tweak);
  for (uint32_t j = 0; j < first_block; j++) xts_double(tweak);
  Bytes out(in.size());
  for (size_t b = 0; b + 16 <= in.size(); b += 16) {
    uint8_t x[16];
    for (int i = 0; i < 16; i++) x[i] = in[b + i] ^ tweak[i];
    sj::aes_block(key256, key.data(), decrypt, x, x);
    for (int i = 0; i < 16; i++) out[b + i] = x[i] ^ tweak[i];
    xts_double(tweak);
  }
  return out;
}

void xts_block(bool key256, const Bytes& key, bool decrypt, const uint8_t* tweak,
               const uint8_t* in, uint8_t* out) {
  uint8_t x[16];
  for (int i = 0; i < 16; i++) x[i] = in[i] ^ tweak[i];
  sj::aes_block(key256, key.data(), decrypt, x, x);
  for (int i = 0; i < 16; i++) out[i] = x[i] ^ tweak[i];
}

// One whole unit of any length, with ciphertext stealing as IEEE 1619 defines it
Bytes xts_stealing_reference(bool key256, const Bytes& key, uint64_t unit, bool decrypt,
                             const Bytes& in) {
  const size_t full = in.size() / 16;
  const size_t tail = in.size() % 16;
  const size_t half = key.size() / 2;
  std::vector<std::array<uint8_t, 16>> tweaks(full + 1);
  uint8_t t[16] = {};
  for (int i = 0; i < 8; i++) t[i] = static_cast<uint8_t>(unit >> (8 * i));
  sj::aes_block(key256, key.data() + half, false, t, t);
  for (size_t j = 0; j <= full; j++) {
    std::memcpy(tweaks[j].data(), t, 16);
    xts_double(t);
  }
  Bytes out(in.size());
  const size_t plain = tail != 0 ? full - 1 : full;
  for (size_t j = 0; j < plain; j++) {
    xts_block(key256, key, decrypt, tweaks[j].data(), &in[16 * j], &out[16 * j]);
  }
  if (tail != 0) {
    const uint8_t* held = &in[16 * (full - 1)];
    const uint8_t* last = &in[16 * full];
    uint8_t first[16];
    uint8_t joined[16];
    // Decryption takes the two tweaks in the other order
    const uint8_t* tweak_held = decrypt ? tweaks[full].data() : tweaks[full - 1].data();
    const uint8_t* tweak_joined = decrypt ? tweaks[full - 1].data() : tweaks[full].data();
    xts_block(key256, key, decrypt, tweak_held, held, first);
    std::memcpy(joined, last, tail);
    std::memcpy(joined + tail, first + tail, 16 - tail);
    xts_block(key256, key, decrypt, tweak_joined, joined, &out[16 * (full - 1)]);
    std::memcpy(&out[16 * full], first, tail);
  }
  return out;
}

class ModelBench {
 public:
  explicit ModelBench(Env& env) : model_(env.build()) {
    kek_ = env.random_bytes(32);
    model_.set_kek(kek_.data(), true);
    model_.set_km_ready();
    model_.write(sj::reg::kIrqEnable, 0x1F, 0xF);
  }

  Model& model() { return model_; }

  void set_kek(const Bytes& kek) {
    kek_ = kek;
    model_.set_kek(kek_.data(), true);
  }

  uint32_t load_wrapped(uint32_t slot, bool key256, const Bytes& wrapped, uint32_t key_len) {
    for (uint32_t w = 0; w < sj::reg::kKeyWrapWords; w++) {
      uint32_t word = 0;
      for (uint32_t b = 0; b < 4; b++) {
        if (4 * w + b < wrapped.size()) word |= static_cast<uint32_t>(wrapped[4 * w + b]) << (8 * b);
      }
      model_.write(sj::reg::kKeyWrap0 + 4 * w, word, 0xF);
    }
    model_.write(sj::reg::kKeyLen, key_len, 0xF);
    model_.write(sj::reg::kSlotCmd, slot | (key256 ? 0x100u : 0u) | 0x1000u, 0xF);
    model_.load_finished();
    return (model_.read(sj::reg::kLoadStatus).data >> 4) & 0xF;
  }

  uint32_t load(uint32_t slot, bool key256, const Bytes& key) {
    Bytes wrapped;
    sj::key_wrap(kek_.data(), key, wrapped);
    return load_wrapped(slot, key256, wrapped, static_cast<uint32_t>(wrapped.size()));
  }

  uint32_t commit(uint32_t ns, const sj::NsConfig& cfg) {
    model_.write(sj::reg::kNsSel, ns, 0xF);
    model_.write(sj::reg::kNsCfg, cfg.cfg_word(), 0xF);
    model_.write(sj::reg::kNsUnit, cfg.unit_bytes, 0xF);
    model_.write(sj::reg::kNsFirstLo, static_cast<uint32_t>(cfg.first), 0xF);
    model_.write(sj::reg::kNsFirstHi, static_cast<uint32_t>(cfg.first >> 32), 0xF);
    model_.write(sj::reg::kNsLastLo, static_cast<uint32_t>(cfg.last), 0xF);
    model_.write(sj::reg::kNsLastHi, static_cast<uint32_t>(cfg.last >> 32), 0xF);
    model_.write(sj::reg::kNsCmd, 1, 0xF);
    model_.ns_command_finished();
    return (model_.read(sj::reg::kNsCmd).data >> 4) & 7;
  }

  void zeroize(uint32_t slot) {
    model_.write(sj::reg::kSlotCmd, slot | 0x2000u, 0xF);
    model_.zeroize_finished();
  }

  void disable(uint32_t ns) {
    model_.write(sj::reg::kNsSel, ns, 0xF);
    model_.write(sj::reg::kNsCmd, 2, 0xF);
    model_.ns_command_finished();
  }

  // Runs one I/O through the model and returns the egress chunks
  std::vector<sj::ExpectedChunk> io(uint32_t ctx, int dir, uint32_t ns, uint64_t unit,
                                    uint32_t block, const Bytes& payload,
                                    const std::vector<uint32_t>& chunks) {
    sj::Descriptor d;
    d.ctx = ctx;
    d.ns = ns;
    d.dir = dir;
    d.unit = unit;
    d.block = block;
    d.bytes = static_cast<uint32_t>(payload.size());
    model_.descriptor(d);
    std::vector<sj::ExpectedChunk> out;
    size_t offset = 0;
    for (uint32_t size : chunks) {
      sj::ChunkIn in;
      in.dir = dir;
      in.ctx = ctx;
      in.bytes = size;
      in.data.assign(payload.begin() + static_cast<long>(offset),
                     payload.begin() + static_cast<long>(offset + size));
      offset += size;
      out.push_back(model_.chunk(in));
      if (out.back().io_end) model_.io_end_accepted(ctx);
    }
    return out;
  }

 private:
  Model model_;
  Bytes kek_;
};

bool failed_byte(uint8_t f) { return f != 0; }

Bytes join(const std::vector<sj::ExpectedChunk>& chunks, bool* any_fail = nullptr) {
  Bytes all;
  bool failed = false;
  for (const auto& c : chunks) {
    all.insert(all.end(), c.data.begin(), c.data.end());
    for (uint8_t f : c.fail) failed = failed || f != 0;
  }
  if (any_fail != nullptr) *any_fail = failed;
  return all;
}

void model_selftest(Env& env) {
  // IEEE 1619, Annex B, XTS-AES-128 vector 2 (two-block data unit)
  {
    ModelBench bench(env);
    Bytes key(32, 0x11);
    std::memset(key.data() + 16, 0x22, 16);
    env.check(bench.load(0, false, key) == sj::kLoadOk, "vector 2 key load");
    sj::NsConfig cfg = linear_ns(0, 32, 0x3333333333ull, 0x3333333333ull);
    env.check(bench.commit(0, cfg) == sj::kCommitOk, "vector 2 commit");
    auto out = bench.io(0, kEnc, 0, 0x3333333333ull, 0, Bytes(32, 0x44), {32});
    Bytes want = from_hex("c454185e6a16936e39334038acef838bfb186fff7480adc4289382ecd6d394f0");
    env.check(out.size() == 1 && out[0].data == want && out[0].io_end,
              "IEEE 1619 vector 2: " + hex(out[0].data.data(), out[0].data.size()));
  }

  // RFC 3394, section 4.6: 256 bits of key data wrapped with a 256-bit KEK
  {
    Bytes kek = from_hex("000102030405060708090A0B0C0D0E0F101112131415161718191A1B1C1D1E1F");
    Bytes data = from_hex("00112233445566778899AABBCCDDEEFF000102030405060708090A0B0C0D0E0F");
    Bytes want = from_hex("28C9F404C4B810F4CBCCB35CFB87F8263F5786E2D80ED326CBC7F0E71A99F43BFB988B9B7A02DD21");
    Bytes wrapped;
    env.check(sj::key_wrap(kek.data(), data, wrapped) && wrapped == want, "RFC 3394 4.6 wrap");
    ModelBench bench(env);
    bench.set_kek(kek);
    env.check(bench.load_wrapped(3, false, want, 40) == sj::kLoadOk, "RFC 3394 4.6 load");
    env.check(bench.model().slot_key(3) == data, "RFC 3394 4.6 unwrapped key");
    Bytes broken = want;
    broken[17] ^= 0x40;
    env.check(bench.load_wrapped(4, false, broken, 40) == sj::kLoadIntegrity, "integrity failure");
  }

  // Model slicing against the reference XTS, random chunking, both key sizes and directions
  {
    ModelBench bench(env);
    Bytes key128 = env.random_key(false);
    Bytes key256 = env.random_key(true);
    bench.load(1, false, key128);
    bench.load(2, true, key256);
    bench.commit(0, linear_ns(1, 512));
    bench.commit(1, linear_ns(2, 4096));
    for (int round = 0; round < 40; round++) {
      int dir = round & 1;
      uint32_t ns = (round >> 1) & 1;
      uint32_t unit_bytes = ns == 0 ? 512 : 4096;
      uint32_t units = static_cast<uint32_t>(env.rand_range(1, 5));
      uint64_t unit = env.rand_range(0, (1u << 20) - 8);
      Bytes payload = env.random_bytes(units * unit_bytes);
      std::vector<uint32_t> chunks;
      for (uint32_t left = static_cast<uint32_t>(payload.size()); left > 0;) {
        uint32_t size = env.random_chunk_size(left);
        chunks.push_back(size);
        left -= size;
      }
      bool failed = false;
      Bytes got = join(bench.io(5, dir, ns, unit, 0, payload, chunks), &failed);
      Bytes want;
      for (uint32_t u = 0; u < units; u++) {
        Bytes part(payload.begin() + u * unit_bytes, payload.begin() + (u + 1) * unit_bytes);
        Bytes out = xts_reference(ns == 1, ns == 0 ? key128 : key256, unit + u, 0, dir == kDec, part);
        want.insert(want.end(), out.begin(), out.end());
      }
      env.check(!failed && got == want, "model XTS against the reference, round " +
                                            std::to_string(round));
      // Decrypting the model's encryption gives the plaintext back
      if (dir == kEnc) {
        Bytes back = join(bench.io(6, kDec, ns, unit, 0, got, chunks));
        env.check(back == payload, "model round trip, round " + std::to_string(round));
      }
    }
  }

  // Egress byte count rule: chunks of 100, 3000 and 996 bytes of a 4096-byte I/O leave as
  // 96, 2992 and 1008 bytes (floor((open + c) / 16) * 16, then open + c for the last chunk)
  {
    ModelBench bench(env);
    bench.load(0, false, env.random_key(false));
    bench.commit(0, linear_ns(0, 4096));
    auto out = bench.io(1, kEnc, 0, 7, 0, env.random_bytes(4096), {100, 3000, 996});
    env.check(out.size() == 3 && out[0].bytes == 96 && out[1].bytes == 2992 &&
                  out[2].bytes == 1008 && !out[0].io_end && !out[1].io_end && out[2].io_end,
              "egress byte count example");
  }

  // Linear boundary and rotation near N = 2^64 - 1 pick the slot of each unit
  {
    ModelBench bench(env);
    std::vector<Bytes> keys;
    for (uint32_t slot = 0; slot < 12; slot++) {
      keys.push_back(env.random_key(slot % 2 == 1));
      bench.load(slot, slot % 2 == 1, keys.back());
    }
    sj::NsConfig linear = linear_ns(2, 512, 5, 40);
    linear.shift = 3;
    linear.limit44 = false;
    env.check(bench.commit(0, linear) == sj::kCommitOk, "linear commit");
    const sj::NsConfig rotation = rotation_ns(8, 3, 512, UINT64_MAX - 15, UINT64_MAX);
    env.check(bench.commit(1, rotation) == sj::kCommitOk, "rotation commit");
    struct Case {
      uint32_t ns;
      uint64_t unit;
      uint32_t units;
    };
    for (const Case& c : {Case{0, 6, 12}, Case{1, UINT64_MAX - 7, 8}}) {
      Bytes payload = env.random_bytes(c.units * 512);
      Bytes got = join(bench.io(9, kEnc, c.ns, c.unit, 0, payload, {1000, 3000, c.units * 512 - 4000}));
      for (uint32_t u = 0; u < c.units; u++) {
        uint64_t n = c.unit + u;
        uint32_t slot = c.ns == 0 ? static_cast<uint32_t>(2 + (n >> 3) - (5 >> 3))
                                  : static_cast<uint32_t>(8 + n % 3);
        Bytes part(payload.begin() + u * 512, payload.begin() + (u + 1) * 512);
        Bytes want = xts_reference(slot % 2 == 1, keys[slot], n, 0, false, part);
        env.check(std::equal(want.begin(), want.end(), got.begin() + u * 512),
                  "unit " + std::to_string(n) + " uses slot " + std::to_string(slot));
      }
    }
  }

  // Namespace commit checks in their order
  {
    ModelBench bench(env);
    sj::NsConfig good = linear_ns(0, 4096);
    struct Case {
      const char* name;
      uint32_t ns;
      sj::NsConfig cfg;
      uint32_t result;
    };
    std::vector<Case> cases;
    sj::NsConfig c = good;
    if (env.build().num_ns < 32) cases.push_back({"index", env.build().num_ns, c, sj::kCommitIndex});
    c.unit_bytes = 8;
    cases.push_back({"unit 8", 0, c, sj::kCommitUnitSize});
    c.unit_bytes = (1u << 24) + 16;
    cases.push_back({"unit 2^24 + 16", 0, c, sj::kCommitUnitSize});
    c = good;
    c.first = 10;
    c.last = 9;
    cases.push_back({"first above last", 0, c, sj::kCommitRange});
    c = good;
    c.shift = 0;
    c.last = env.build().num_slots;
    cases.push_back({"linear reach", 0, c, sj::kCommitSlots});
    c = good;
    c.rotate = true;
    c.modulus = 16;
    c.base = env.build().num_slots - 15;
    cases.push_back({"rotation reach", 0, c, sj::kCommitSlots});
    c = good;
    c.limit44 = false;
    c.shift = 28;
    c.last = 1ull << 28;
    cases.push_back({"limit 2^36 exact", 0, c, sj::kCommitOk});
    cases.push_back({"enabled", 0, c, sj::kCommitEnabled});
    c.shift = 29;
    c.last = 1ull << 29;
    cases.push_back({"limit 2^36 exceeded", 1, c, sj::kCommitLimit});
    c.last = (1ull << 20) - 1;
    cases.push_back({"2^s above the range", 4, c, sj::kCommitOk});
    c = good;
    c.rotate = true;
    c.modulus = 3;
    c.first = 0;
    c.last = (3ull << 36) - 1;
    c.unit_bytes = 16;
    c.limit44 = false;
    cases.push_back({"rotation limit exact", 2, c, sj::kCommitOk});
    c.last += 1;
    cases.push_back({"rotation limit exceeded", 3, c, sj::kCommitLimit});
    for (const Case& k : cases) {
      uint32_t result = bench.commit(k.ns, k.cfg);
      env.check(result == k.result, std::string("commit case ") + k.name + ": " +
                                        std::to_string(result));
    }
  }

  // Error accounting
  {
    ModelBench bench(env);
    bench.load(0, false, env.random_key(false));
    bench.commit(0, linear_ns(0, 512));
    Bytes payload = env.random_bytes(512);
    // Overrun: 7 bytes held, then 600 bytes against 505 left
    auto out = bench.io(2, kEnc, 0, 0, 0, payload, {7});
    sj::ChunkIn in;
    in.dir = kEnc;
    in.ctx = 2;
    in.bytes = 600;
    in.data = env.random_bytes(600);
    sj::ExpectedChunk over = bench.model().chunk(in);
    env.check(out[0].bytes == 0 && over.bytes == 607 && over.io_end && over.fail[0] &&
                  bench.model().ctx_error(2) == sj::kErrOverrun,
              "overrun accounting");
    bench.model().io_end_accepted(2);
    // Idle and wrong-direction chunks
    in.ctx = 3;
    in.bytes = 33;
    sj::ExpectedChunk idle = bench.model().chunk(in);
    env.check(idle.bytes == 33 && !idle.io_end && bench.model().ctx_error(3) == sj::kErrIdleChunk,
              "idle chunk");
    // A chunk after the last chunk of an I/O, before its io_end beat has left
    for (uint32_t k = 0; k < 4; k++) {
      const int dir = static_cast<int>(k % 2);
      const bool other_port = k >= 2;
      const uint32_t ctx = 5 + k;
      sj::Descriptor d;
      d.ctx = ctx;
      d.dir = dir;
      d.unit = 20 + k;
      d.bytes = 512;
      bench.model().descriptor(d);
      in.dir = dir;
      in.ctx = ctx;
      in.bytes = 512;
      in.data = env.random_bytes(512);
      sj::ExpectedChunk last = bench.model().chunk(in);
      in.dir = other_port ? 1 - dir : dir;
      in.bytes = 48;
      in.data = env.random_bytes(48);
      sj::ExpectedChunk late = bench.model().chunk(in);
      const bool all_failed = std::all_of(late.fail.begin(), late.fail.end(), failed_byte);
      const uint32_t code = other_port ? sj::kErrWrongDir : sj::kErrIdleChunk;
      env.check(last.io_end && last.bytes == 512 && late.bytes == 48 && !late.io_end &&
                    all_failed && bench.model().ctx_error(ctx) == code &&
                    bench.model().ctx_busy(ctx),
                format("chunk after the last chunk, %s I/O, %s port", dir_name(dir),
                       other_port ? "other" : "same"));
      bench.model().io_end_accepted(ctx);
      env.check(!bench.model().ctx_busy(ctx), "context free after its io_end beat");
    }
    // Failed descriptor with a length that is not a multiple of 16
    auto odd = bench.io(4, kDec, 0, 0, 0, env.random_bytes(100), {7, 93});
    bool failed = false;
    join(odd, &failed);
    env.check(odd[0].bytes == 0 && odd[1].bytes == 100 && odd[1].io_end && failed &&
                  bench.model().ctx_error(4) == sj::kErrUnaligned,
              "unaligned I/O");
  }
}

// Units with a tail: published vectors, the model against the stealing reference, byte
// accounting of stealing pairs and the descriptor checks of codes 2, 3 and 5
void model_selftest_stealing(Env& env) {
  // IEEE 1619, Annex B, XTS-AES-128 vectors 15 and 18 (17-byte and 20-byte data units)
  {
    Bytes key = from_hex("fffefdfcfbfaf9f8f7f6f5f4f3f2f1f0bfbebdbcbbbab9b8b7b6b5b4b3b2b1b0");
    const char* want[] = {"6c1625db4671522d3d7599601de7ca09ed",
                          "9d84c813f719aa2c7be3f66171c7c5c2edbf9dac"};
    const uint32_t sizes[] = {17, 20};
    for (int v = 0; v < 2; v++) {
      ModelBench bench(env);
      bench.load(0, false, key);
      const uint64_t n = 0x123456789aull;
      bench.commit(0, linear_ns(0, sizes[v], n, n));
      Bytes payload(sizes[v]);
      for (uint32_t i = 0; i < sizes[v]; i++) payload[i] = static_cast<uint8_t>(i);
      bool failed = false;
      Bytes got = join(bench.io(0, kEnc, 0, n, 0, payload, {sizes[v]}), &failed);
      env.check(!failed && got == from_hex(want[v]),
                "IEEE 1619 vector " + std::string(v == 0 ? "15" : "18") + ": " +
                    hex(got.data(), got.size()));
      env.check(xts_stealing_reference(false, key, n, false, payload) == from_hex(want[v]),
                "stealing reference against the IEEE 1619 vector");
      got = join(bench.io(1, kDec, 0, n, 0, from_hex(want[v]), {1, sizes[v] - 1}));
      env.check(got == payload, "IEEE 1619 stealing vector decrypts");
    }
  }

  // Random unit sizes, chunking and starting blocks against the reference
  {
    ModelBench bench(env);
    Bytes key128 = env.random_key(false);
    Bytes key256 = env.random_key(true);
    bench.load(1, false, key128);
    bench.load(2, true, key256);
    const uint32_t fixed_sizes[] = {17, 31, 520, 4095, 4097, 16, 33, 47};
    for (int round = 0; round < 120; round++) {
      const int dir = round & 1;
      const bool key256_used = (round >> 1) & 1;
      uint32_t unit_bytes = static_cast<uint32_t>(env.chance(70) ? env.rand_range(16, 700)
                                                                 : env.rand_range(700, 9000));
      if (round < 32) unit_bytes = fixed_sizes[round / 4];
      const uint32_t full = unit_bytes / 16;
      bench.disable(0);
      bench.commit(0, linear_ns(key256_used ? 2 : 1, unit_bytes));
      const uint32_t units = static_cast<uint32_t>(env.rand_range(1, 4));
      uint32_t block = 0;
      if (env.chance(40)) block = static_cast<uint32_t>(env.rand_range(0, full - 1));
      const uint32_t bytes = random_io_bytes(env, unit_bytes, block, units, 30);
      const uint64_t n = env.rand_range(0, (1u << 20) - 8);
      Bytes payload = env.random_bytes(bytes);
      std::vector<uint32_t> chunks;
      for (uint32_t left = bytes; left > 0;) {
        uint32_t size = env.chance(20) ? static_cast<uint32_t>(env.rand_range(1, 20))
                                       : env.random_chunk_size(left);
        size = std::min(size, left);
        chunks.push_back(size);
        left -= size;
      }
      bool failed = false;
      auto out = bench.io(5, dir, 0, n, block, payload, chunks);
      Bytes got = join(out, &failed);
      // The whole I/O placed in its units, with random bytes before the start
      Bytes want;
      Bytes units_in = env.random_bytes(16 * block);
      units_in.insert(units_in.end(), payload.begin(), payload.end());
      units_in.resize(static_cast<size_t>(units) * unit_bytes, 0);
      for (uint32_t u = 0; u < units; u++) {
        Bytes part(units_in.begin() + u * unit_bytes, units_in.begin() + (u + 1) * unit_bytes);
        Bytes cipher = xts_stealing_reference(key256_used, key256_used ? key256 : key128, n + u,
                                              dir == kDec, part);
        want.insert(want.end(), cipher.begin(), cipher.end());
      }
      want = Bytes(want.begin() + 16 * block, want.begin() + 16 * block + bytes);
      char text[160];
      std::snprintf(text, sizeof(text), "stealing round %d: unit %u, %u units, block %u, %u bytes",
                    round, unit_bytes, units, block, bytes);
      env.check(!failed && got == want, text);
      env.check(bench.model().ctx_error(5) == sj::kErrNone, std::string(text) + ": no error");
      // Egress never runs ahead of ingress and the I/O's bytes all leave by its end
      uint64_t in_total = 0;
      uint64_t out_total = 0;
      bool order = true;
      for (size_t k = 0; k < out.size(); k++) {
        in_total += chunks[k];
        out_total += out[k].bytes;
        order = order && out_total <= in_total && (out[k].io_end == (k + 1 == out.size()));
      }
      env.check(order && out_total == bytes, std::string(text) + ": byte accounting");
    }
  }

  // Egress byte count examples of a 520-byte unit
  {
    ModelBench bench(env);
    bench.load(0, false, env.random_key(false));
    bench.commit(0, linear_ns(0, 520));
    struct Case {
      std::vector<uint32_t> chunks;
      std::vector<uint32_t> egress;
    };
    const Case cases[] = {{{512, 8}, {496, 24}},
                          {{500, 20}, {496, 24}},
                          {{496, 16, 8}, {496, 0, 24}},
                          {{1, 519}, {0, 520}},
                          {{512, 16, 500, 6, 526}, {496, 24, 496, 0, 544}},
                          {{530, 510}, {520, 520}}};
    for (const Case& c : cases) {
      uint32_t bytes = 0;
      for (uint32_t size : c.chunks) bytes += size;
      auto out = bench.io(1, kEnc, 0, 3, 0, env.random_bytes(bytes), c.chunks);
      std::string seen;
      bool match = out.size() == c.egress.size();
      for (size_t k = 0; k < out.size(); k++) {
        seen += " " + std::to_string(out[k].bytes);
        match = match && out[k].bytes == c.egress[k];
      }
      env.check(match && out.back().io_end, "520-byte unit egress counts:" + seen);
    }
  }

  // Descriptor checks of a 520-byte namespace, and failed I/Os that hold no block
  {
    ModelBench bench(env);
    bench.load(0, false, env.random_key(false));
    bench.commit(0, linear_ns(0, 520, 10, 20));
    struct Case {
      uint64_t unit;
      uint32_t block;
      uint32_t bytes;
      uint32_t code;
    };
    const Case cases[] = {{10, 0, 520, sj::kErrNone},       {10, 31, 24, sj::kErrNone},
                          {10, 5, 2 * 520 - 80, sj::kErrNone}, {10, 0, 496, sj::kErrNone},
                          {10, 33, 16, sj::kErrBlockRange}, {10, 32, 8, sj::kErrSplitPair},
                          {10, 0, 512, sj::kErrSplitPair},  {10, 0, 515, sj::kErrSplitPair},
                          {10, 3, 988, sj::kErrSplitPair}, {30, 0, 512, sj::kErrSplitPair},
                          {30, 0, 520, sj::kErrUnitRange},  {10, 0, 100, sj::kErrUnaligned},
                          {10, 0, 520 + 100, sj::kErrUnaligned}};
    uint32_t ctx = 10;
    for (const Case& c : cases) {
      Bytes payload = env.random_bytes(c.bytes);
      auto out = bench.io(ctx, kEnc, 0, c.unit, c.block, payload, {7, c.bytes - 7});
      bool failed = false;
      join(out, &failed);
      char text[120];
      std::snprintf(text, sizeof(text), "520-byte descriptor N %" PRIu64 " j %u, %u bytes: code %u",
                    c.unit, c.block, c.bytes, bench.model().ctx_error(ctx));
      env.check(bench.model().ctx_error(ctx) == c.code && failed == (c.code != sj::kErrNone), text);
      if (c.code != sj::kErrNone) {
        // A failed descriptor counts 16-byte pieces of the stream and holds nothing
        env.check(out[0].bytes == 0 && out[1].bytes == c.bytes && out[1].io_end,
                  std::string(text) + ": byte accounting without stealing");
      }
      ctx++;
    }
  }

  // Overrun with a held block, a slot zeroized between the held block and its tail, and a
  // framing fault inside a tail
  {
    ModelBench bench(env);
    bench.load(0, false, env.random_key(false));
    bench.load(1, false, env.random_key(false));
    bench.commit(0, linear_ns(0, 520));
    bench.commit(1, linear_ns(1, 520));
    auto out = bench.io(2, kDec, 0, 4, 0, env.random_bytes(520), {515});
    sj::ChunkIn in;
    in.dir = kDec;
    in.ctx = 2;
    in.bytes = 20;
    in.data = env.random_bytes(20);
    sj::ExpectedChunk over = bench.model().chunk(in);
    bool all_failed = std::all_of(over.fail.begin(), over.fail.end(), failed_byte);
    env.check(out[0].bytes == 496 && over.bytes == 3 + 20 + 16 && over.io_end && all_failed &&
                  bench.model().ctx_error(2) == sj::kErrOverrun,
              "overrun with a held block: " + std::to_string(over.bytes) + " bytes");
    bench.model().io_end_accepted(2);

    for (int dir = 0; dir < 2; dir++) {
      const uint32_t ctx = 3 + static_cast<uint32_t>(dir);
      sj::Descriptor d;
      d.ctx = ctx;
      d.ns = 1;
      d.dir = dir;
      d.unit = 50;
      d.bytes = 1040;
      bench.model().descriptor(d);
      in.dir = dir;
      in.ctx = ctx;
      in.bytes = 512;
      in.data = env.random_bytes(512);
      sj::ExpectedChunk first = bench.model().chunk(in);
      bench.zeroize(1);
      in.bytes = 528;
      in.data = env.random_bytes(528);
      sj::ExpectedChunk second = bench.model().chunk(in);
      bool first_clean = std::none_of(first.fail.begin(), first.fail.end(), failed_byte);
      bool second_failed = std::all_of(second.fail.begin(), second.fail.end(), failed_byte);
      env.check(first.bytes == 496 && first_clean && second.bytes == 544 && second_failed &&
                    bench.model().ctx_error(ctx) == sj::kErrSlot,
                "slot zeroized between a held block and its tail fails the pair with code 13");
      bench.model().io_end_accepted(ctx);
      bench.load(1, false, env.random_key(false));
    }

    sj::Descriptor d;
    d.ctx = 6;
    d.ns = 0;
    d.dir = kEnc;
    d.unit = 60;
    d.bytes = 520;
    bench.model().descriptor(d);
    in.dir = kEnc;
    in.ctx = 6;
    in.bytes = 520;
    in.data = env.random_bytes(520);
    in.fault_beat = static_cast<int>(512 / env.build().beat_bytes);
    sj::ExpectedChunk framed = bench.model().chunk(in);
    bool pair_failed = std::all_of(framed.fail.begin() + 496, framed.fail.end(),
                                   failed_byte);
    bool before_clean = std::none_of(framed.fail.begin(), framed.fail.begin() + 496,
                                     failed_byte);
    env.check(framed.bytes == 520 && pair_failed && before_clean &&
                  bench.model().ctx_error(6) == sj::kErrFraming,
              "framing fault in a tail fails the whole stealing pair");
  }

  // Commit of tailed unit sizes, a tail counting as a block against the limit
  {
    ModelBench bench(env);
    sj::NsConfig c = linear_ns(0, 520);
    for (uint32_t unit : {16u, 17u, 24u, 520u, 4095u, 4097u, (1u << 24) - 1, 1u << 24}) {
      c.unit_bytes = unit;
      env.check(bench.commit(0, c) == sj::kCommitOk, "commit of unit size " + std::to_string(unit));
      bench.disable(0);
    }
    for (uint32_t unit : {0u, 1u, 15u, (1u << 24) + 1}) {
      c.unit_bytes = unit;
      env.check(bench.commit(0, c) == sj::kCommitUnitSize,
                "commit of unit size " + std::to_string(unit) + " refused");
    }
    c = linear_ns(0, 17);
    c.rotate = true;
    c.modulus = 1;
    c.limit44 = false;
    c.first = 0;
    c.last = (1ull << 35) - 1;
    env.check(bench.commit(1, c) == sj::kCommitOk, "17-byte units, limit exactly met");
    c.last += 1;
    env.check(bench.commit(2, c) == sj::kCommitLimit, "17-byte units count two blocks");
  }
}

const int registered[] = {
    register_test("model_selftest", 1, model_selftest),
    register_test("model_selftest_stealing", 2, model_selftest_stealing),
};

}  // namespace
}  // namespace tb
