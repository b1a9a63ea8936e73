// Key clearing test for the build with every signal public: reads the whole design state through
// the Verilator scope table and looks for the 32-bit words of a slot's keys and round keys
#include <openssl/aes.h>
#include <verilated.h>
#include <verilated_syms.h>

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "../tb_env.h"

// The low-level AES calls are deprecated in OpenSSL 3 but are the only ones that give the key
// schedule
#pragma GCC diagnostic ignored "-Wdeprecated-declarations"

namespace tb {
namespace {

uint32_t fixed(uint32_t size, uint32_t left) { return std::min(size, left); }

// FIPS-197 key expansion, written out here so that the words do not come from OpenSSL alone
uint8_t gf_mul(uint8_t a, uint8_t b) {
  uint8_t p = 0;
  for (int i = 0; i < 8; i++) {
    if (b & 1) p ^= a;
    bool high = a & 0x80;
    a = static_cast<uint8_t>(a << 1);
    if (high) a ^= 0x1B;
    b >>= 1;
  }
  return p;
}

uint8_t sbox(uint8_t x) {
  uint8_t inv = 0;
  if (x != 0) {
    for (int c = 1; c < 256; c++) {
      if (gf_mul(x, static_cast<uint8_t>(c)) == 1) inv = static_cast<uint8_t>(c);
    }
  }
  uint8_t s = inv;
  for (int r = 1; r <= 4; r++) s ^= static_cast<uint8_t>((inv << r) | (inv >> (8 - r)));
  return s ^ 0x63;
}

// Round-key words in the design's order: byte 4w+b of the schedule in bits [8b+7:8b] of word w
std::vector<uint32_t> expand(const uint8_t* key, int key_bytes) {
  int nk = key_bytes / 4;
  int words = 4 * (nk + 7);
  std::vector<std::array<uint8_t, 4>> w(words);
  for (int i = 0; i < nk; i++) {
    for (int b = 0; b < 4; b++) w[i][b] = key[4 * i + b];
  }
  uint8_t rcon = 1;
  for (int i = nk; i < words; i++) {
    std::array<uint8_t, 4> t = w[i - 1];
    if (i % nk == 0) {
      t = {sbox(t[1]), sbox(t[2]), sbox(t[3]), sbox(t[0])};
      t[0] ^= rcon;
      rcon = gf_mul(rcon, 2);
    } else if (nk == 8 && i % nk == 4) {
      for (auto& b : t) b = sbox(b);
    }
    for (int b = 0; b < 4; b++) w[i][b] = w[i - nk][b] ^ t[b];
  }
  std::vector<uint32_t> out;
  for (const auto& word : w) {
    out.push_back(word[0] | (word[1] << 8) | (word[2] << 16) | (static_cast<uint32_t>(word[3]) << 24));
  }
  return out;
}

uint32_t swap32(uint32_t x) { return __builtin_bswap32(x); }

// Every 32-bit word of one XTS key: K and K_T with their encryption and decryption schedules.
// The reverse material is the end of K's schedule, so its words are in the set too.
struct KeyWords {
  std::string name;
  std::unordered_map<uint32_t, std::string> words;
};

KeyWords key_words(Env& env, const std::string& name, const Bytes& key) {
  KeyWords kw;
  kw.name = name;
  int half = static_cast<int>(key.size() / 2);
  int rounds = half == 32 ? 14 : 10;
  for (int part = 0; part < 2; part++) {
    const uint8_t* k = key.data() + part * half;
    std::string label = part == 0 ? "K" : "K_T";
    std::vector<uint32_t> own = expand(k, half);

    // The OpenSSL schedule must agree with our own, in one byte order or the other
    AES_KEY enc;
    AES_KEY dec;
    AES_set_encrypt_key(k, 8 * half, &enc);
    AES_set_decrypt_key(k, 8 * half, &dec);
    bool swapped = enc.rd_key[0] != own[0];
    for (size_t i = 0; i < own.size(); i++) {
      uint32_t theirs = swapped ? swap32(enc.rd_key[i]) : enc.rd_key[i];
      env.check(theirs == own[i], name + " " + label + ": own key expansion differs from OpenSSL");
    }
    for (size_t i = 0; i < own.size(); i++) {
      char text[64];
      std::snprintf(text, sizeof(text), "%s %s round key %zu word %zu", name.c_str(), label.c_str(),
                    i / 4, i % 4);
      kw.words.emplace(own[i], text);
    }
    for (int i = 0; i < 4 * (rounds + 1); i++) {
      uint32_t word = swapped ? swap32(dec.rd_key[i]) : dec.rd_key[i];
      char text[64];
      std::snprintf(text, sizeof(text), "%s %s decrypt key %d word %d", name.c_str(), label.c_str(),
                    i / 4, i % 4);
      kw.words.emplace(word, text);
    }
  }
  kw.words.erase(0);
  return kw;
}

// Round keys 2 to 14 of the key-encryption key, in both schedules. Words of the key itself are
// left out, because rot_kek is an input that the testbench holds.
KeyWords kek_words(const Bytes& kek) {
  KeyWords kw;
  kw.name = "the key-encryption key's round keys";
  std::vector<uint32_t> own = expand(kek.data(), 32);
  std::set<uint32_t> input(own.begin(), own.begin() + 8);
  AES_KEY dec;
  AES_set_decrypt_key(kek.data(), 256, &dec);
  bool swapped = std::memcmp(&dec.rd_key[0], &own[56], 4) != 0;
  for (size_t i = 8; i < own.size(); i++) {
    kw.words.emplace(own[i], "KEK round key " + std::to_string(i / 4) + " word " + std::to_string(i % 4));
  }
  for (int i = 4; i < 56; i++) {
    uint32_t word = swapped ? swap32(dec.rd_key[i]) : dec.rd_key[i];
    kw.words.emplace(word, "KEK decrypt key " + std::to_string(i / 4) + " word " + std::to_string(i % 4));
  }
  for (uint32_t word : input) kw.words.erase(word);
  kw.words.erase(0);
  return kw;
}

struct Hit {
  std::string signal;
  std::string word;
};

// Reads every variable of every scope, unpacked arrays element by element, and compares the
// 32 bits at every bit offset of each element with the key words
class Scanner {
 public:
  explicit Scanner(Env& env) : env_(env) {}

  std::vector<Hit> scan(const KeyWords& kw) {
    std::vector<Hit> hits;
    bits_ = 0;
    variables_ = 0;
    const VerilatedScopeNameMap* scopes = env_.top().contextp()->scopeNameMap();
    if (scopes == nullptr) env_.fail("the build has no scope table");
    for (const auto& scope_entry : *scopes) {
      const VerilatedScope* scope = scope_entry.second;
      VerilatedVarNameMap* vars = scope->varsp();
      if (vars == nullptr) continue;
      for (auto& var_entry : *vars) {
        const VerilatedVar& var = var_entry.second;
        if (var.isParam()) continue;
        scan_var(scope->name(), var, kw, hits);
      }
    }
    return hits;
  }

  uint64_t bits() const { return bits_; }
  uint64_t variables() const { return variables_; }

 private:
  void scan_var(const std::string& scope, const VerilatedVar& var, const KeyWords& kw,
                std::vector<Hit>& hits) {
    VerilatedVarType type = var.vltype();
    if (type != VLVT_UINT8 && type != VLVT_UINT16 && type != VLVT_UINT32 && type != VLVT_UINT64 &&
        type != VLVT_WDATA) {
      return;
    }
    variables_++;
    uint32_t ent_bits = var.entBits();
    uint32_t ent_size = var.entSize();
    if (ent_bits < 32 || ent_size == 0) return;
    size_t elements = var.totalSize() / ent_size;
    const uint8_t* base = static_cast<const uint8_t*>(var.datap());
    std::vector<uint32_t> words((ent_bits + 31) / 32 + 1);
    for (size_t e = 0; e < elements; e++) {
      const uint8_t* p = base + e * ent_size;
      std::fill(words.begin(), words.end(), 0);
      // Elements are stored least significant 32-bit word first on this host
      std::memcpy(words.data(), p, std::min<size_t>(ent_size, 4 * (words.size() - 1)));
      uint32_t top = ent_bits % 32;
      if (top != 0) words[ent_bits / 32] &= (1u << top) - 1;
      bits_ += ent_bits;
      for (uint32_t offset = 0; offset + 32 <= ent_bits; offset++) {
        uint32_t index = offset / 32;
        uint32_t shift = offset % 32;
        uint32_t value = words[index] >> shift;
        if (shift != 0) value |= words[index + 1] << (32 - shift);
        auto it = kw.words.find(value);
        if (it == kw.words.end()) continue;
        char where[64];
        std::snprintf(where, sizeof(where), "[%zu] bits [%u:%u]", e, offset + 31, offset);
        hits.push_back({scope + "." + var.name() + where, it->second});
      }
    }
  }

  Env& env_;
  uint64_t bits_ = 0;
  uint64_t variables_ = 0;
};

void report(Env& env, const std::string& when, const KeyWords& kw, const std::vector<Hit>& hits) {
  std::set<std::string> signals;
  for (const auto& hit : hits) signals.insert(hit.signal.substr(0, hit.signal.find('[')));
  env.note(when + ": " + std::to_string(hits.size()) + " words of " + kw.name + " in " +
           std::to_string(signals.size()) + " signals");
}

// The slot's words must be gone after its zeroize
void expect_gone(Env& env, Scanner& scanner, const std::string& when, const KeyWords& kw) {
  std::vector<Hit> hits = scanner.scan(kw);
  report(env, when, kw, hits);
  for (size_t i = 0; i < hits.size() && i < 20; i++) {
    env.mismatch(when + ": " + hits[i].word + " found in " + hits[i].signal);
  }
  env.count_check();
}

// The words must be found, which shows that the scan reaches the state that holds them
void expect_found(Env& env, Scanner& scanner, const std::string& when, const KeyWords& kw,
                  const std::vector<std::string>& needed) {
  std::vector<Hit> hits = scanner.scan(kw);
  report(env, when, kw, hits);
  for (const auto& what : needed) {
    bool found = std::any_of(hits.begin(), hits.end(),
                             [&](const Hit& hit) { return hit.word.find(what) != std::string::npos; });
    env.check(found, when + ": no word of " + what + " found");
  }
}

IoSpec unit_io(Env& env, uint32_t ctx, int dir, uint32_t ns, uint32_t bytes) {
  return env.make_io(ctx, dir, ns, env.rand_range(0, 100000), bytes,
                     [](uint32_t left) { return fixed(512, left); });
}

// Keys loaded through the key-wrap path, traffic on them in both directions, then a zeroize with
// no traffic after it, a zeroize while another slot's traffic runs, a refused load and an aborted
// load. After each, no word of the slot's keys may be left anywhere in the design.
void key_clear(Env& env) {
  env.start();
  env.set_gap(0);
  env.set_ready(Ready::Always);
  Scanner scanner(env);

  const uint32_t slot_a = 3;
  const uint32_t slot_b = 9;
  const uint32_t slot_c = 12;
  Bytes key_a = env.random_key(true);
  Bytes key_b = env.random_key(false);
  Bytes key_c = env.random_key(true);
  KeyWords words_a = key_words(env, "slot 3 key", key_a);
  KeyWords words_b = key_words(env, "slot 9 key", key_b);
  KeyWords words_c = key_words(env, "slot 12 key", key_c);

  // Slot 3 is loaded last, so the unwrap engine held its key most recently
  env.load_key(slot_b, false, key_b);
  env.load_key(slot_c, true, key_c);
  env.load_key(slot_a, true, key_a);
  env.commit_ns(0, linear_ns(slot_a, 512));
  env.commit_ns(1, linear_ns(slot_b, 512));
  env.commit_ns(2, linear_ns(slot_c, 512));

  // Mixed traffic on the three slots in both directions, scanned while it runs
  std::vector<IoSpec> ios;
  for (uint32_t i = 0; i < 48; i++) {
    ios.push_back(unit_io(env, i % 16, (i / 3) % 2 == 0 ? kEnc : kDec, i % 3, 2048));
  }
  env.post_interleaved(ios, 16);
  env.run(600);
  std::vector<Hit> running;
  for (int sample = 0; sample < 60; sample++) {
    env.run(7);
    std::vector<Hit> hits = scanner.scan(words_a);
    running.insert(running.end(), hits.begin(), hits.end());
  }
  report(env, "during traffic", words_a, running);
  char text[160];
  std::snprintf(text, sizeof(text), "scan reads %" PRIu64 " variables, %" PRIu64 " bits",
                scanner.variables(), scanner.bits());
  env.note(text);
  for (const char* what : {"K round key 0 ", "K round key 7 ", "K round key 14 ", "K_T round key 0 "}) {
    bool found = std::any_of(running.begin(), running.end(),
                             [&](const Hit& hit) { return hit.word.find(what) != std::string::npos; });
    env.check(found, std::string("during traffic: no word of ") + what + "found");
  }

  // K_T round keys past the key itself exist only in a lane that encrypts a tweak
  bool tweak_round_key = std::any_of(running.begin(), running.end(), [](const Hit& hit) {
    for (int round = 2; round <= 14; round++) {
      if (hit.word.find("K_T round key " + std::to_string(round) + " ") != std::string::npos) return true;
    }
    return false;
  });
  env.check(tweak_round_key, "during traffic: no K_T round key past round 1 found");
  bool in_lane = std::any_of(running.begin(), running.end(), [](const Hit& hit) {
    return hit.signal.find("u_round") != std::string::npos;
  });
  env.check(in_lane, "during traffic: no word of slot 3's keys found in a lane stage");
  env.drain(2000000);

  // Slot 3 carries the last blocks in both directions, then stops
  env.post_io(unit_io(env, 20, kEnc, 0, 1024));
  env.post_io(unit_io(env, 21, kDec, 0, 1024));
  env.drain();
  expect_found(env, scanner, "before the zeroize of slot 3", words_a, {"K round key 0 ",
               "K round key 13 ", "K round key 14 ", "K_T round key 0 "});

  env.zeroize(slot_a);
  env.run(50);
  expect_gone(env, scanner, "after the zeroize of slot 3", words_a);
  expect_found(env, scanner, "after the zeroize of slot 3", words_b,
               {"K round key 0 ", "K round key 10 ", "K_T round key 0 "});

  // Slot 9 carries the last blocks, then is zeroized while slot 12 traffic runs on
  env.post_io(unit_io(env, 22, kEnc, 1, 1024));
  env.post_io(unit_io(env, 23, kDec, 1, 1024));
  env.drain();
  std::vector<IoSpec> others;
  for (uint32_t i = 0; i < 16; i++) others.push_back(unit_io(env, 24 + i, i % 2 ? kDec : kEnc, 2, 4096));
  env.post_interleaved(others, 8);
  env.run(300);
  uint64_t cycles = 0;
  env.zeroize(slot_b, &cycles);
  std::snprintf(text, sizeof(text), "zeroize of slot 9 under traffic took %" PRIu64 " cycles", cycles);
  env.note(text);
  env.drain(2000000);
  expect_gone(env, scanner, "after the zeroize of slot 9", words_b);
  expect_found(env, scanner, "after the zeroize of slot 9", words_c,
               {"K round key 0 ", "K round key 14 ", "K_T round key 0 "});

  // A load that unwraps but is refused because K equals K_T
  Bytes same = env.random_bytes(32);
  std::copy(same.begin(), same.begin() + 16, same.begin() + 16);
  KeyWords words_same = key_words(env, "refused key", same);
  env.load_key(20, false, same, sj::kLoadSameKeys);
  env.run(20);
  KeyWords words_kek = kek_words(env.kek());
  expect_gone(env, scanner, "after the refused load", words_same);
  expect_gone(env, scanner, "after the refused load", words_kek);

  // A load aborted by a zeroize of its slot
  Bytes aborted = env.random_key(true);
  KeyWords words_aborted = key_words(env, "aborted key", aborted);
  Bytes wrapped;
  if (!sj::key_wrap(env.kek().data(), aborted, wrapped)) env.fail("OpenSSL key wrap failed");
  for (uint32_t w = 0; w < sj::reg::kKeyWrapWords; w++) {
    uint32_t word = 0;
    for (uint32_t b = 0; b < 4; b++) {
      size_t i = 4 * w + b;
      if (i < wrapped.size()) word |= static_cast<uint32_t>(wrapped[i]) << (8 * b);
    }
    env.wr(sj::reg::kKeyWrap0 + 4 * w, word);
  }
  env.wr(sj::reg::kKeyLen, static_cast<uint32_t>(wrapped.size()));
  env.wr(sj::reg::kSlotCmd, 21u | (1u << 8) | (1u << 12));
  env.run(900);
  expect_found(env, scanner, "during a load", words_kek, {"KEK round key 13 ", "KEK round key 14 "});
  env.zeroize(21);
  env.poll(sj::reg::kLoadStatus, 1, 0, 20000, "the aborted load");
  env.model().load_finished();
  uint32_t status = env.rd(sj::reg::kLoadStatus);
  env.check(((status >> 4) & 0xF) == sj::kLoadAborted,
            "the load into slot 21 was not aborted by its zeroize");
  env.run(20);
  expect_gone(env, scanner, "after the aborted load", words_aborted);
  expect_gone(env, scanner, "after the aborted load", words_kek);
  env.check_status_regs();
}

const int registered = register_test("key_clear", 210, key_clear);

}  // namespace
}  // namespace tb
