// Key manager unit test: loads wrapped by OpenSSL, every refusal, zeroize and reset
#include <openssl/evp.h>

#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vsj_keymgr_tb.h"
#include "sj_aes_ref.h"
#include "verilated.h"

namespace {

using Bytes = std::vector<uint8_t>;

constexpr int kNumSlots = 32;
constexpr int kZeroizeLimit = 96;
constexpr int kDrain = 36;
constexpr int kLoadLimit = 4000;
constexpr uint64_t kCycleLimit = 3000000;

enum LoadResult {
  kLoadNone = 0,
  kLoadOk = 1,
  kLoadIntegrity = 2,
  kLoadSameKeys = 3,
  kLoadSize = 4,
  kLoadOccupied = 5,
  kLoadNoKek = 6,
  kLoadAborted = 7,
  kLoadSlotRange = 8,
  kLoadNotReady = 9
};

const char* result_name(int result) {
  static const char* names[] = {"None",     "Ok",    "Integrity", "SameKeys",  "Size",
                                "Occupied", "NoKek", "Aborted",   "SlotRange", "NotReady"};
  return (result >= 0 && result < 10) ? names[result] : "?";
}

std::string hex(const Bytes& bytes) {
  std::string text;
  char digits[3];
  for (uint8_t byte : bytes) {
    std::snprintf(digits, sizeof digits, "%02x", byte);
    text += digits;
  }
  return text;
}

Bytes from_hex(const char* text) {
  Bytes bytes;
  for (const char* p = text; *p;) {
    if (*p == ' ') {
      ++p;
      continue;
    }
    unsigned value = 0;
    std::sscanf(p, "%2x", &value);
    bytes.push_back(static_cast<uint8_t>(value));
    p += 2;
  }
  return bytes;
}

// AES key expansion from FIPS 197, section 5.2, with the S-box built from
// its definition in section 5.1.1
uint8_t sbox(uint8_t x) {
  static const std::array<uint8_t, 256> table = sj_aes_ref::reference_sbox();
  return table[x];
}

std::vector<Bytes> expand_key(const Bytes& key) {
  const int nk = static_cast<int>(key.size()) / 4;
  const int nr = nk + 6;
  std::vector<Bytes> words;
  for (int i = 0; i < nk; i++) words.push_back(Bytes(key.begin() + 4 * i, key.begin() + 4 * i + 4));
  uint8_t rcon = 1;
  for (int i = nk; i < 4 * (nr + 1); i++) {
    Bytes temp = words[i - 1];
    if (i % nk == 0) {
      temp = {sbox(temp[1]), sbox(temp[2]), sbox(temp[3]), sbox(temp[0])};
      temp[0] ^= rcon;
      rcon = sj_aes_ref::gf_multiply(rcon, 2);
    } else if (nk > 6 && i % nk == 4) {
      for (auto& byte : temp) byte = sbox(byte);
    }
    Bytes word(4);
    for (int b = 0; b < 4; b++) word[b] = words[i - nk][b] ^ temp[b];
    words.push_back(word);
  }
  return words;
}

Bytes round_key(const std::vector<Bytes>& words, int round) {
  Bytes key;
  for (int w = 0; w < 4; w++) key.insert(key.end(), words[4 * round + w].begin(), words[4 * round + w].end());
  return key;
}

// Reverse material as the decrypt lane expects it, 32 bytes
Bytes reverse_material(const Bytes& key) {
  const auto words = expand_key(key);
  Bytes rev(32, 0);
  if (key.size() == 16) {
    Bytes last = round_key(words, 10);
    std::copy(last.begin(), last.end(), rev.begin());
  } else {
    Bytes last = round_key(words, 14);
    Bytes before = round_key(words, 13);
    std::copy(last.begin(), last.end(), rev.begin());
    std::copy(before.begin(), before.end(), rev.begin() + 16);
  }
  return rev;
}

Bytes wrap_key(const Bytes& kek, const Bytes& data) {
  Bytes out(data.size() + 16);
  int length = 0;
  int tail = 0;
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  EVP_CIPHER_CTX_set_flags(ctx, EVP_CIPHER_CTX_FLAG_WRAP_ALLOW);
  bool ok = EVP_EncryptInit_ex(ctx, EVP_aes_256_wrap(), nullptr, kek.data(), nullptr) == 1 &&
            EVP_EncryptUpdate(ctx, out.data(), &length, data.data(), static_cast<int>(data.size())) == 1 &&
            EVP_EncryptFinal_ex(ctx, out.data() + length, &tail) == 1;
  EVP_CIPHER_CTX_free(ctx);
  if (!ok) {
    std::printf("FAIL keymgr: OpenSSL key wrap failed\n");
    std::exit(1);
  }
  out.resize(length + tail);
  return out;
}

Bytes encrypt_block(const Bytes& key, const Bytes& block) {
  Bytes out(32);
  int length = 0;
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  bool ok = EVP_EncryptInit_ex(ctx, key.size() == 16 ? EVP_aes_128_ecb() : EVP_aes_256_ecb(), nullptr, key.data(),
                               nullptr) == 1 &&
            EVP_CIPHER_CTX_set_padding(ctx, 0) == 1 &&
            EVP_EncryptUpdate(ctx, out.data(), &length, block.data(), static_cast<int>(block.size())) == 1;
  EVP_CIPHER_CTX_free(ctx);
  if (!ok || length != 16) {
    std::printf("FAIL keymgr: OpenSSL AES failed\n");
    std::exit(1);
  }
  out.resize(16);
  return out;
}

template <std::size_t N>
void put_bytes(VlWide<N>& wide, const Bytes& bytes) {
  for (std::size_t w = 0; w < N; w++) wide[w] = 0;
  for (std::size_t i = 0; i < bytes.size() && i < 4 * N; i++) wide[i / 4] |= static_cast<uint32_t>(bytes[i]) << (8 * (i % 4));
}

template <std::size_t N>
Bytes get_bytes(const VlWide<N>& wide, std::size_t count) {
  Bytes bytes(count);
  for (std::size_t i = 0; i < count; i++) bytes[i] = static_cast<uint8_t>(wide[i / 4] >> (8 * (i % 4)));
  return bytes;
}

Bytes pad32(const Bytes& key) {
  Bytes padded(key);
  padded.resize(32, 0);
  return padded;
}

struct Rsp {
  Bytes key;
  bool valid;
  bool closing;
  bool key256;
  uint16_t gen;
};

struct Slot {
  bool valid = false;
  bool key256 = false;
  uint16_t gen = 0;
  Bytes k;
  Bytes t;
};

struct Load {
  int slot;
  bool key256;
  int bytes;
  Bytes wrapped;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context), top_(new Vsj_keymgr_tb{context}) {}

  ~Bench() { top_->final(); }

  void check(bool condition, const char* format, ...) {
    checks_++;
    if (condition) return;
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    std::printf("FAIL keymgr: %s (cycle %llu)\n", text, static_cast<unsigned long long>(cycle_));
    std::exit(1);
  }

  uint64_t checks() const { return checks_; }
  uint64_t cycle() const { return cycle_; }
  Vsj_keymgr_tb* top() { return top_.get(); }
  std::mt19937_64& rng() { return rng_; }
  uint64_t draw() { return rng_(); }

  // One clock. Start pulses last exactly one cycle.
  // Inputs settle with the clock low before the rising edge.
  void tick() {
    top_->eval();
    const bool read[3] = {top_->enc_rd != 0, top_->dec_rd != 0, top_->twk_rd != 0};
    const bool in_reset = top_->rst_n == 0;
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    cycle_++;
    if (context_->gotError()) {
      std::printf("FAIL keymgr: assertion failed (cycle %llu)\n", static_cast<unsigned long long>(cycle_));
      std::exit(1);
    }
    check(cycle_ < kCycleLimit, "cycle watchdog");

    // A port gives key bits only in the cycle after a read. The flops start
    // from random values and are checked from the first edge out of reset.
    const Bytes zero(32, 0);
    check(in_reset || read[0] || get_bytes(top_->enc_key, 32) == zero, "K port shows key bits with no read");
    check(in_reset || read[1] || get_bytes(top_->dec_key, 32) == zero, "reverse-material port shows key bits with no read");
    check(in_reset || read[2] || get_bytes(top_->twk_key, 32) == zero, "K_T port shows key bits with no read");
    top_->load_start = 0;
    top_->zero_start = 0;
    top_->enc_rd = 0;
    top_->dec_rd = 0;
    top_->twk_rd = 0;
    top_->lane_in_valid = 0;
    if (zero_pending_ && top_->zero_done) {
      zero_pending_ = false;
      zero_latency_ = static_cast<int>(cycle_ - zero_start_cycle_);
      check(zero_latency_ <= kZeroizeLimit, "zeroize took %d cycles", zero_latency_);
      if (zero_slot_ < kNumSlots) {
        slots_[zero_slot_].valid = false;
        slots_[zero_slot_].gen++;
        if (top_->sel == zero_slot_) {
          const Rsp reg = state_now();
          check(!reg.valid && !reg.closing && reg.gen == slots_[zero_slot_].gen,
                "register view of slot %d not cleared in the zeroize done cycle", zero_slot_);
        }
      }
    }
    top_->eval();
  }

  void reset() {
    top_->rst_n = 0;
    top_->eval();
    tick();
    tick();
    top_->rst_n = 1;
    top_->eval();
    release_cycle_ = cycle_;
    zero_pending_ = false;
    for (auto& slot : slots_) slot = Slot{};
  }

  void wait_ready() {
    while (!top_->ready) {
      check(cycle_ - release_cycle_ < 4 * kNumSlots, "ready never rose");
      tick();
    }
    check(cycle_ - release_cycle_ >= kNumSlots, "ready after %llu cycles, before every row was cleared",
          static_cast<unsigned long long>(cycle_ - release_cycle_));
  }

  void set_kek(const Bytes& kek, bool valid) {
    put_bytes(top_->rot_kek, kek);
    top_->rot_kek_valid = valid;
    kek_ = kek;
  }

  const Bytes& kek() const { return kek_; }

  // Present a read on all three ports in this cycle
  void present_read(int slot) {
    top_->enc_rd = 1;
    top_->dec_rd = 1;
    top_->twk_rd = 1;
    top_->enc_slot = slot;
    top_->dec_slot = slot;
    top_->twk_slot = slot;
  }

  Rsp enc() { return {get_bytes(top_->enc_key, 32), flag(top_->enc_flags, 2), flag(top_->enc_flags, 1), flag(top_->enc_flags, 0), top_->enc_gen}; }
  Rsp dec() { return {get_bytes(top_->dec_key, 32), flag(top_->dec_flags, 2), flag(top_->dec_flags, 1), flag(top_->dec_flags, 0), top_->dec_gen}; }
  Rsp twk() { return {get_bytes(top_->twk_key, 32), flag(top_->twk_flags, 2), flag(top_->twk_flags, 1), flag(top_->twk_flags, 0), top_->twk_gen}; }

  // The register view is a flop, so a new select needs a clock
  Rsp state(int slot) {
    top_->sel = slot;
    tick();
    return state_now();
  }

  Rsp state_now() {
    return {Bytes(), flag(top_->sel_flags, 2), flag(top_->sel_flags, 1), flag(top_->sel_flags, 0), top_->sel_gen};
  }

  Rsp peek_state(int row) {
    top_->peek_row = row;
    top_->eval();
    return {Bytes(), flag(top_->peek_flags, 2), flag(top_->peek_flags, 1), flag(top_->peek_flags, 0),
            top_->peek_gen};
  }

  Bytes ram_out_k() { return get_bytes(top_->ram_out_k, 32); }
  Bytes ram_out_t() { return get_bytes(top_->ram_out_t, 32); }
  Bytes ram_out_rev() { return get_bytes(top_->ram_out_rev, 32); }

  void peek(int row, Bytes& k, Bytes& t, Bytes& rev) {
    top_->peek_row = row;
    top_->eval();
    k = get_bytes(top_->peek_k, 32);
    t = get_bytes(top_->peek_t, 32);
    rev = get_bytes(top_->peek_rev, 32);
  }

  void check_row_zero(int row, const char* what) {
    Bytes k, t, rev;
    peek(row, k, t, rev);
    const Bytes zero(32, 0);
    check(k == zero && t == zero && rev == zero, "%s: row %d not zero", what, row);
  }

  // Read one slot on all three ports and compare with the model
  void check_slot(int slot, const char* what) {
    present_read(slot);
    tick();
    const Slot& model = slots_[slot];
    const Bytes zero(32, 0);
    for (const Rsp& rsp : {enc(), dec(), twk()}) {
      check(rsp.valid == model.valid && !rsp.closing && rsp.gen == model.gen,
            "%s: slot %d reads valid %d closing %d gen %u, expected valid %d gen %u", what, slot, rsp.valid,
            rsp.closing, rsp.gen, model.valid, model.gen);
      if (model.valid) {
        check(rsp.key256 == model.key256, "%s: slot %d key256 %d", what, slot, rsp.key256);
      } else {
        check(rsp.key == zero, "%s: empty slot %d shows key bits", what, slot);
      }
    }
    if (model.valid) {
      check(enc().key == pad32(model.k), "%s: slot %d K %s, expected %s", what, slot, hex(enc().key).c_str(),
            hex(pad32(model.k)).c_str());
      check(twk().key == pad32(model.t), "%s: slot %d K_T %s, expected %s", what, slot, hex(twk().key).c_str(),
            hex(pad32(model.t)).c_str());
      const Bytes rev = reverse_material(model.k);
      check(dec().key == rev, "%s: slot %d reverse material %s, expected %s", what, slot, hex(dec().key).c_str(),
            hex(rev).c_str());
    }
    Rsp reg = state(slot);
    check(reg.valid == model.valid && !reg.closing && reg.gen == model.gen && (!model.valid || reg.key256 == model.key256),
          "%s: register view of slot %d differs", what, slot);
    if (model.valid) check_lane(slot, what);
  }

  // Decrypt an OpenSSL ciphertext under K with the slot's reverse material
  void check_lane(int slot, const char* what) {
    const Bytes plain = random_block();
    const Bytes cipher = encrypt_block(slots_[slot].k, plain);
    const uint8_t tag = static_cast<uint8_t>(rng_());
    top_->dec_rd = 1;
    top_->dec_slot = slot;
    tick();
    top_->lane_in_valid = 1;
    put_bytes(top_->lane_in_block, cipher);
    top_->lane_in_tag = tag;
    tick();
    int waited = 0;
    while (!top_->lane_out_valid) {
      check(waited++ < 64, "%s: decrypt lane never answered", what);
      tick();
    }
    check(top_->lane_out_tag == tag && get_bytes(top_->lane_out_block, 16) == plain,
          "%s: slot %d decrypts %s to %s, expected %s", what, slot, hex(cipher).c_str(),
          hex(get_bytes(top_->lane_out_block, 16)).c_str(), hex(plain).c_str());
    lane_checks_++;
  }

  uint64_t lane_checks() const { return lane_checks_; }

  void check_all_slots(const char* what) {
    for (int slot = 0; slot < kNumSlots; slot++) check_slot(slot, what);
  }

  // Start a load and clock until its done pulse. The hook runs in every cycle
  // of the load before the clock, with the cycle's offset from the start.
  int run_load(const Load& load, int& cycles, const std::function<void(int)>& hook = nullptr) {
    top_->load_slot = load.slot;
    top_->load_key256 = load.key256;
    top_->load_bytes = load.bytes;
    put_bytes(top_->load_wrapped, load.wrapped);
    top_->load_start = 1;
    check(!top_->load_busy, "load started while busy");
    if (hook) hook(0);
    tick();
    int offset = 1;
    while (true) {
      check(top_->load_busy, "load busy low before done");
      if (top_->load_done) break;
      check(offset < kLoadLimit, "load watchdog");
      if (hook) hook(offset);
      tick();
      offset++;
    }
    const int result = top_->load_result;
    cycles = offset;
    if (result == kLoadOk && top_->sel == load.slot) {
      const Rsp reg = state_now();
      check(reg.valid && !reg.closing && reg.key256 == load.key256,
            "register view of slot %d not loaded in the load done cycle", load.slot);
    }
    tick();
    check(!top_->load_busy && !top_->load_done, "load busy or done after the done pulse");
    check(top_->load_result == result, "load result not held after done");
    check(top_->engine_empty, "unwrap engine holds key material after the load");
    return result;
  }

  int run_load(const Load& load) {
    int cycles = 0;
    return run_load(load, cycles);
  }

  void expect_load(const Load& load, int expected, const char* what) {
    Slot before;
    if (load.slot < kNumSlots) before = slots_[load.slot];
    const int result = run_load(load);
    check(result == expected, "%s: load of slot %d gave %s, expected %s", what, load.slot, result_name(result),
          result_name(expected));
    if (load.slot < kNumSlots) {
      Rsp reg = state(load.slot);
      check(reg.valid == before.valid && reg.gen == before.gen, "%s: refused load changed slot %d", what, load.slot);
    }
  }

  void note_loaded(const Load& load, const Bytes& k, const Bytes& t) {
    Slot& slot = slots_[load.slot];
    slot.valid = true;
    slot.key256 = load.key256;
    slot.gen++;
    slot.k = k;
    slot.t = t;
  }

  void start_zeroize(int slot) {
    check(top_->ready && !top_->zero_busy && !zero_pending_, "zeroize started while busy");
    top_->zero_start = 1;
    top_->zero_slot = slot;
    zero_pending_ = true;
    zero_slot_ = slot;
    zero_start_cycle_ = cycle_;
  }

  bool zero_pending() const { return zero_pending_; }
  int zero_latency() const { return zero_latency_; }

  void finish_zeroize() {
    int waited = 0;
    while (zero_pending_) {
      check(waited++ <= kZeroizeLimit, "zeroize watchdog");
      tick();
    }
    tick();
    check(!top_->zero_busy && !top_->zero_done, "zeroize busy or done after its done pulse");
  }

  Slot& model(int slot) { return slots_[slot]; }

 private:
  static bool flag(uint8_t flags, int bit) { return (flags >> bit) & 1; }

  Bytes random_block() {
    Bytes block(16);
    for (auto& byte : block) byte = static_cast<uint8_t>(rng_());
    return block;
  }

  VerilatedContext* context_;
  std::unique_ptr<Vsj_keymgr_tb> top_;
  std::mt19937_64 rng_{0x6b65796d67720001ull};
  uint64_t cycle_ = 0;
  uint64_t release_cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t lane_checks_ = 0;
  Slot slots_[kNumSlots];
  Bytes kek_;
  bool zero_pending_ = false;
  int zero_slot_ = 0;
  uint64_t zero_start_cycle_ = 0;
  int zero_latency_ = 0;
};

Bytes random_bytes(std::mt19937_64& rng, std::size_t count) {
  Bytes bytes(count);
  for (auto& byte : bytes) byte = static_cast<uint8_t>(rng());
  return bytes;
}

// A fresh XTS key pair, wrapped under the bench's KEK
Load make_load(Bench& bench, int slot, bool key256, Bytes& k, Bytes& t) {
  const std::size_t half = key256 ? 32 : 16;
  k = random_bytes(bench.rng(), half);
  do {
    t = random_bytes(bench.rng(), half);
  } while (t == k);
  Bytes data(k);
  data.insert(data.end(), t.begin(), t.end());
  return {slot, key256, key256 ? 72 : 40, wrap_key(bench.kek(), data)};
}

void load_ok(Bench& bench, int slot, bool key256, const char* what) {
  Bytes k, t;
  const Load load = make_load(bench, slot, key256, k, t);
  const int result = bench.run_load(load);
  bench.check(result == kLoadOk, "%s: load of slot %d gave %s", what, slot, result_name(result));
  bench.note_loaded(load, k, t);
}

// An empty slot, zeroizing a random one when every slot holds a key
int random_empty_slot(Bench& bench) {
  for (int tries = 0; tries < 200; tries++) {
    const int slot = static_cast<int>(bench.draw() % kNumSlots);
    if (!bench.model(slot).valid) return slot;
  }
  const int slot = static_cast<int>(bench.draw() % kNumSlots);
  bench.start_zeroize(slot);
  bench.finish_zeroize();
  return slot;
}

// FIPS 197 appendix A.1 and A.3 expansion results for the model itself
void test_key_model(Bench& bench) {
  const auto words128 = expand_key(from_hex("2b7e151628aed2a6abf7158809cf4f3c"));
  bench.check(words128[4] == from_hex("a0fafe17") && words128[43] == from_hex("b6630ca6"),
              "key expansion model disagrees with FIPS 197 A.1");
  const auto words256 = expand_key(from_hex("603deb1015ca71be2b73aef0857d77811f352c073b6108d72d9810a30914dff4"));
  bench.check(words256[8] == from_hex("9ba35411") && words256[59] == from_hex("706c631e"),
              "key expansion model disagrees with FIPS 197 A.3");
}

void test_reset_and_ready(Bench& bench) {
  Vsj_keymgr_tb* top = bench.top();
  bench.reset();
  bench.check(!top->ready, "ready high right after reset");

  // Commands while the rows are being cleared
  Bytes k, t;
  bench.set_kek(random_bytes(bench.rng(), 32), true);
  Load load = make_load(bench, 1, false, k, t);
  bench.expect_load(load, kLoadNotReady, "load before ready");
  top->zero_start = 1;
  top->zero_slot = 2;
  bench.tick();
  for (int i = 0; i < 4; i++) {
    bench.check(!top->zero_busy && !top->zero_done, "zeroize ran before ready");
    bench.tick();
  }
  bench.wait_ready();
  for (int i = 0; i < 8; i++) {
    bench.check(top->ready, "ready fell");
    bench.tick();
  }
  for (int row = 0; row < kNumSlots; row++) bench.check_row_zero(row, "post-reset clear");
  bench.check_all_slots("after reset");
}

void test_rfc3394_vector(Bench& bench) {
  // RFC 3394, section 4.6, "Wrap 256 bits of Key Data with a 256-bit KEK"
  const Bytes kek = from_hex("000102030405060708090A0B0C0D0E0F101112131415161718191A1B1C1D1E1F");
  const Bytes data = from_hex("00112233445566778899AABBCCDDEEFF000102030405060708090A0B0C0D0E0F");
  const Bytes wrapped = from_hex("28C9F404C4B810F4 CBCCB35CFB87F826 3F5786E2D80ED326 CBC7F0E71A99F43B FB988B9B7A02DD21");
  bench.check(wrap_key(kek, data) == wrapped, "OpenSSL disagrees with RFC 3394 section 4.6");

  bench.set_kek(kek, true);
  const Load load{3, false, 40, wrapped};
  const int result = bench.run_load(load);
  bench.check(result == kLoadOk, "RFC 3394 4.6 load gave %s", result_name(result));
  bench.note_loaded(load, Bytes(data.begin(), data.begin() + 16), Bytes(data.begin() + 16, data.end()));
  bench.check_slot(3, "RFC 3394 4.6");
}

// Random keys in random slots, with reads of the slot in every cycle of the load
void test_random_loads(Bench& bench, int& cycles128, int& cycles256) {
  Vsj_keymgr_tb* top = bench.top();
  for (int n = 0; n < 40; n++) {
    bench.set_kek(random_bytes(bench.rng(), 32), true);
    const bool key256 = (n % 2) == 1;
    int slot = random_empty_slot(bench);
    if (bench.draw() % 4 == 0) {
      slot = static_cast<int>(bench.draw() % kNumSlots);
      if (bench.model(slot).valid) {
        bench.start_zeroize(slot);
        bench.finish_zeroize();
      }
    }
    Bytes k, t;
    const Load load = make_load(bench, slot, key256, k, t);
    const Bytes rev = reverse_material(k);
    const uint16_t gen = bench.model(slot).gen;
    bool seen_valid = false;
    int cycles = 0;
    top->sel = slot;
    const int result = bench.run_load(load, cycles, [&](int offset) {
      if (offset > 0) {
        bench.check(!bench.state_now().valid, "register view of slot %d valid before the done pulse", slot);
      }
      if (offset > 1) {
        // Response to the read presented in the previous cycle
        if (bench.enc().valid) {
          seen_valid = true;
          bench.check(bench.enc().key == pad32(k) && bench.twk().key == pad32(t) && bench.dec().key == rev,
                      "slot %d valid before its rows were written", slot);
          bench.check(bench.enc().gen == static_cast<uint16_t>(gen + 1), "slot %d valid with an old generation",
                      slot);
        } else {
          bench.check(bench.enc().gen == gen && bench.dec().key == Bytes(32, 0),
                      "slot %d changed in the middle of its load", slot);
        }
      }
      bench.present_read(slot);
    });
    bench.check(result == kLoadOk, "random load %d into slot %d gave %s", n, slot, result_name(result));
    bench.check(!seen_valid, "slot %d read valid before the done pulse", slot);
    (key256 ? cycles256 : cycles128) = cycles;
    bench.note_loaded(load, k, t);
    bench.check_slot(slot, "random load");
    bench.check(top->ready, "ready fell during loads");
  }
  bench.check_all_slots("after random loads");
}

void test_refusals(Bench& bench) {
  Vsj_keymgr_tb* top = bench.top();
  Bytes k, t;
  bench.set_kek(random_bytes(bench.rng(), 32), true);

  for (const bool key256 : {false, true}) {
    // One flipped bit anywhere in the wrapped key
    for (int n = 0; n < 6; n++) {
      const int slot = random_empty_slot(bench);
      Load load = make_load(bench, slot, key256, k, t);
      const int bit = static_cast<int>(bench.draw() % (8 * load.wrapped.size()));
      load.wrapped[bit / 8] ^= static_cast<uint8_t>(1 << (bit % 8));
      bench.expect_load(load, kLoadIntegrity, "flipped bit");
      bench.check_row_zero(slot, "flipped bit");
    }

    // K equal to K_T
    {
      const int slot = random_empty_slot(bench);
      const Bytes half = random_bytes(bench.rng(), key256 ? 32 : 16);
      Bytes data(half);
      data.insert(data.end(), half.begin(), half.end());
      const Load load{slot, key256, key256 ? 72 : 40, wrap_key(bench.kek(), data)};
      bench.expect_load(load, kLoadSameKeys, "K equal to K_T");
      bench.check_row_zero(slot, "K equal to K_T");
    }

    // Declared size against the wrapped length
    for (const int bytes : {0, 32, 39, 41, 48, 64, 71, 73, 127}) {
      Load load = make_load(bench, random_empty_slot(bench), key256, k, t);
      load.bytes = bytes;
      bench.expect_load(load, kLoadSize, "size mismatch");
    }
    {
      Load load = make_load(bench, random_empty_slot(bench), key256, k, t);
      load.bytes = key256 ? 40 : 72;
      bench.expect_load(load, kLoadSize, "size of the other key length");
    }
  }

  // Slot out of range
  for (const int slot : {kNumSlots, kNumSlots + 1, 200, 255}) {
    const Load load = make_load(bench, slot, false, k, t);
    bench.expect_load(load, kLoadSlotRange, "slot out of range");
  }

  // Valid slot, keeping its key
  int valid_slot = -1;
  for (int slot = 0; slot < kNumSlots && valid_slot < 0; slot++) {
    if (bench.model(slot).valid) valid_slot = slot;
  }
  bench.check(valid_slot >= 0, "no valid slot left for the occupied case");
  bench.expect_load(make_load(bench, valid_slot, true, k, t), kLoadOccupied, "valid slot");
  bench.check_slot(valid_slot, "valid slot after a refused load");

  // No KEK, ahead of every other cause
  bench.set_kek(bench.kek(), false);
  bench.expect_load(make_load(bench, random_empty_slot(bench), false, k, t), kLoadNoKek, "no KEK");
  {
    Load load = make_load(bench, 250, true, k, t);
    load.bytes = 40;
    bench.expect_load(load, kLoadNoKek, "no KEK with other causes");
  }
  bench.set_kek(bench.kek(), true);

  // Order of the remaining causes
  {
    Load load = make_load(bench, kNumSlots + 3, false, k, t);
    load.bytes = 72;
    bench.expect_load(load, kLoadSlotRange, "range ahead of size");
    load = make_load(bench, valid_slot, false, k, t);
    load.bytes = 72;
    bench.expect_load(load, kLoadOccupied, "occupied ahead of size");
  }

  // Closing slots, both a valid one and an empty one
  for (const bool was_valid : {true, false}) {
    int slot = valid_slot;
    if (!was_valid) slot = random_empty_slot(bench);
    const uint16_t gen = bench.model(slot).gen;
    top->sel = slot;
    bench.tick();
    bench.start_zeroize(slot);
    bench.tick();
    bench.check(bench.state_now().closing, "register view of slot %d not closing a cycle after the zeroize", slot);
    bench.expect_load(make_load(bench, slot, false, k, t), kLoadOccupied, "closing slot");
    bench.check(bench.zero_pending() && top->zero_busy, "zeroize finished during the closing test");
    bench.finish_zeroize();
    bench.check(bench.state(slot).gen == static_cast<uint16_t>(gen + 1), "zeroize of slot %d kept its generation",
                slot);
    bench.check_slot(slot, "after the closing test");
    bench.check_row_zero(slot, "after the closing test");
  }

  // Zeroize taken in the same cycle as the load start
  {
    const int slot = random_empty_slot(bench);
    const Load load = make_load(bench, slot, false, k, t);
    int unused_cycles = 0;
    const int result = bench.run_load(load, unused_cycles, [&](int offset) {
      if (offset == 0) bench.start_zeroize(slot);
    });
    bench.check(result == kLoadOccupied, "load beside a zeroize start gave %s", result_name(result));
    bench.finish_zeroize();
    bench.check_slot(slot, "load beside a zeroize start");
  }
  bench.check_all_slots("after refusals");
}

void test_zeroize(Bench& bench) {
  Vsj_keymgr_tb* top = bench.top();
  bench.set_kek(random_bytes(bench.rng(), 32), true);

  for (const bool key256 : {false, true}) {
    const int slot = random_empty_slot(bench);
    load_ok(bench, slot, key256, "zeroize setup");
    const Slot before = bench.model(slot);

    // A read in the cycle before the start still sees the key
    bench.present_read(slot);
    bench.tick();
    bench.check(bench.enc().valid && !bench.enc().closing && bench.enc().key == pad32(before.k),
                "slot %d not readable before its zeroize", slot);

    // A read in the start cycle already sees it closing
    bench.present_read(slot);
    bench.start_zeroize(slot);
    const uint64_t start = bench.cycle();
    bench.tick();
    for (const Rsp& rsp : {bench.enc(), bench.dec(), bench.twk()}) {
      bench.check(rsp.closing && rsp.key == Bytes(32, 0), "read in the zeroize start cycle not closing");
    }
    bench.check(top->zero_busy, "zeroize not busy after its start");

    // Closing on every read until the rows are cleared
    top->sel = slot;
    bool cleared = false;
    while (!cleared) {
      bench.present_read(slot);
      bench.tick();
      for (const Rsp& rsp : {bench.enc(), bench.dec(), bench.twk()}) {
        if (rsp.valid) {
          bench.check(rsp.closing && rsp.key == Bytes(32, 0) && !cleared, "slot %d readable during zeroize", slot);
        } else {
          cleared = true;
          bench.check(!rsp.closing && rsp.gen == static_cast<uint16_t>(before.gen + 1),
                      "slot %d after zeroize: closing %d gen %u", slot, rsp.closing, rsp.gen);
        }
      }
      Rsp reg = bench.state_now();
      bench.check(reg.closing || !reg.valid, "register view of slot %d valid and not closing", slot);
      bench.check(bench.cycle() - start <= kZeroizeLimit, "zeroize watchdog");
    }
    bench.check(!bench.zero_pending(), "slot %d cleared before its zeroize was done", slot);
    bench.check(bench.cycle() - start >= kDrain + 2, "slot %d cleared %llu cycles after the zeroize start", slot,
                static_cast<unsigned long long>(bench.cycle() - start));
    bench.check(bench.zero_latency() <= kZeroizeLimit, "zeroize took %d cycles", bench.zero_latency());
    bench.finish_zeroize();
    bench.check_row_zero(slot, "zeroize");
    bench.check_slot(slot, "zeroize");
  }

  // One read and then none: the RAM outputs keep the last rows read until the
  // zeroize reads the cleared row
  for (const bool key256 : {false, true}) {
    const int slot = random_empty_slot(bench);
    load_ok(bench, slot, key256, "RAM output setup");
    const Slot before = bench.model(slot);
    bench.present_read(slot);
    bench.tick();
    bench.tick();
    bench.check(bench.ram_out_k() == pad32(before.k) && bench.ram_out_t() == pad32(before.t) &&
                    bench.ram_out_rev() == reverse_material(before.k),
                "RAM outputs do not hold slot %d after its read", slot);
    bench.check(bench.enc().key == Bytes(32, 0) && bench.twk().key == Bytes(32, 0) &&
                    bench.dec().key == Bytes(32, 0),
                "ports show slot %d a cycle after its read", slot);
    bench.start_zeroize(slot);
    while (bench.zero_pending()) bench.tick();
    bench.check(bench.ram_out_k() == Bytes(32, 0) && bench.ram_out_t() == Bytes(32, 0) &&
                    bench.ram_out_rev() == Bytes(32, 0),
                "RAM outputs still hold words when the zeroize of slot %d is done", slot);
    bench.finish_zeroize();
  }

  // Empty slot, still a new generation
  {
    const int slot = random_empty_slot(bench);
    const uint16_t gen = bench.model(slot).gen;
    bench.start_zeroize(slot);
    bench.finish_zeroize();
    bench.check(bench.state(slot).gen == static_cast<uint16_t>(gen + 1), "zeroize of empty slot %d kept gen", slot);
    bench.check_slot(slot, "zeroize of an empty slot");
  }

  // Out of range slot, nothing changes
  bench.start_zeroize(kNumSlots + 5);
  bench.finish_zeroize();
  bench.check_all_slots("zeroize out of range");
}

// Zeroize of the slot being loaded, at offsets across the whole load
void test_abort(Bench& bench, int cycles128, int cycles256) {
  bench.set_kek(random_bytes(bench.rng(), 32), true);
  for (const bool key256 : {false, true}) {
    const int length = key256 ? cycles256 : cycles128;
    for (const int offset : {1, 2, 3, 20, 40, 300, length / 2, length - 40, length - 3, length - 2, length - 1}) {
      const int slot = random_empty_slot(bench);
      Bytes k, t;
      const Load load = make_load(bench, slot, key256, k, t);
      const uint16_t gen = bench.model(slot).gen;
      int cycles = 0;
      const int result = bench.run_load(load, cycles, [&](int now) {
        if (now == offset) bench.start_zeroize(slot);
      });
      bench.check(result == kLoadAborted, "zeroize at offset %d of %d gave %s", offset, length, result_name(result));
      bench.check(cycles == offset + 1, "aborted load ended after %d cycles", cycles);
      bench.finish_zeroize();
      bench.check(bench.state(slot).gen == static_cast<uint16_t>(gen + 1), "aborted load left gen wrong");
      bench.check_row_zero(slot, "aborted load");
      bench.check_slot(slot, "aborted load");
    }

    // A zeroize in the done cycle meets a valid slot
    {
      const int slot = random_empty_slot(bench);
      Bytes k, t;
      const Load load = make_load(bench, slot, key256, k, t);
      int unused_cycles = 0;
      const int result = bench.run_load(load, unused_cycles, [&](int now) {
        if (now == length) bench.start_zeroize(slot);
      });
      bench.check(result == kLoadOk, "load with a zeroize in its done cycle gave %s", result_name(result));
      bench.note_loaded(load, k, t);
      bench.finish_zeroize();
      bench.check_slot(slot, "zeroize in the done cycle");
    }

    // The aborted slot loads again
    const int slot = random_empty_slot(bench);
    load_ok(bench, slot, key256, "load after abort");
    bench.check_slot(slot, "load after abort");
  }
}

// Zeroize of another slot during a load, with its row write swept across the commit
void test_unrelated_zeroize(Bench& bench, int cycles128, int cycles256) {
  bench.set_kek(random_bytes(bench.rng(), 32), true);
  for (const bool key256 : {false, true}) {
    const int length = key256 ? cycles256 : cycles128;
    for (int shift = -3; shift <= 3; shift++) {
      const int slot = random_empty_slot(bench);
      int victim = random_empty_slot(bench);
      while (victim == slot) victim = random_empty_slot(bench);
      load_ok(bench, victim, !key256, "victim");
      Bytes k, t;
      const Load load = make_load(bench, slot, key256, k, t);
      // The zeroize writes its rows one drain after its start, and the load
      // commits in the cycle before its done pulse
      const int start = length - 1 - kDrain + shift;
      int cycles = 0;
      const int result = bench.run_load(load, cycles, [&](int now) {
        if (now == start) bench.start_zeroize(victim);
      });
      bench.check(result == kLoadOk, "load beside zeroize (shift %d) gave %s", shift, result_name(result));
      bench.check(cycles == length + (shift == 0 ? 1 : 0), "load beside zeroize (shift %d) took %d cycles", shift,
                  cycles);
      bench.note_loaded(load, k, t);
      bench.finish_zeroize();
      bench.check_slot(slot, "load beside zeroize");
      bench.check_slot(victim, "zeroize beside load");
      bench.check_row_zero(victim, "zeroize beside load");
    }
    // Zeroize early in a load
    {
      const int slot = random_empty_slot(bench);
      int victim = random_empty_slot(bench);
      while (victim == slot) victim = random_empty_slot(bench);
      load_ok(bench, victim, key256, "victim");
      Bytes k, t;
      const Load load = make_load(bench, slot, key256, k, t);
      int unused_cycles = 0;
      const int result = bench.run_load(load, unused_cycles, [&](int now) {
        if (now == 5) bench.start_zeroize(victim);
        if (now > 5 && bench.zero_pending()) bench.check(now - 5 <= kZeroizeLimit, "zeroize waited for a load");
      });
      bench.check(result == kLoadOk, "load with an early zeroize gave %s", result_name(result));
      bench.check(bench.zero_latency() <= kZeroizeLimit, "zeroize beside a load took %d", bench.zero_latency());
      bench.note_loaded(load, k, t);
      bench.check_slot(slot, "load with an early zeroize");
      bench.check_slot(victim, "early zeroize");
    }
  }
}

void test_reset_in_unwrap(Bench& bench) {
  Vsj_keymgr_tb* top = bench.top();
  bench.set_kek(random_bytes(bench.rng(), 32), true);
  for (const int stop : {2, 100, 700}) {
    const int slot = random_empty_slot(bench);
    Bytes k, t;
    const Load load = make_load(bench, slot, true, k, t);
    top->load_slot = load.slot;
    top->load_key256 = load.key256;
    top->load_bytes = load.bytes;
    put_bytes(top->load_wrapped, load.wrapped);
    top->load_start = 1;
    bench.tick();
    for (int i = 1; i < stop; i++) {
      if (i == stop / 2) bench.start_zeroize(static_cast<int>((slot + 1) % kNumSlots));
      bench.tick();
    }
    bench.check(top->load_busy && !top->engine_empty, "load not running before the reset");

    // Asynchronous reset clears the engine and the slot state at once
    top->rst_n = 0;
    top->eval();
    bench.check(top->engine_empty, "engine not cleared by reset");
    bench.check(!top->load_busy && !top->zero_busy && !top->ready, "busy or ready during reset");
    Rsp reg = bench.state_now();
    bench.check(!reg.valid && !reg.closing && reg.gen == 0, "register view survived reset");
    for (int s = 0; s < kNumSlots; s++) {
      reg = bench.peek_state(s);
      bench.check(!reg.valid && !reg.closing && reg.gen == 0, "slot %d state survived reset", s);
    }
    bench.reset();
    bench.wait_ready();
    for (int row = 0; row < kNumSlots; row++) bench.check_row_zero(row, "clear after reset in unwrap");
    bench.check_all_slots("after reset in unwrap");
    load_ok(bench, slot, true, "load after reset");
    load_ok(bench, static_cast<int>((slot + 7) % kNumSlots), false, "load after reset");
    bench.check_all_slots("loads after reset");
  }
}

void test_range_reads(Bench& bench) {
  for (const int slot : {kNumSlots, kNumSlots + 1, 100, 255}) {
    bench.present_read(slot);
    bench.tick();
    for (const Rsp& rsp : {bench.enc(), bench.dec(), bench.twk()}) {
      bench.check(!rsp.valid && rsp.key == Bytes(32, 0), "slot %d out of range reads valid", slot);
    }
    Rsp reg = bench.state(slot);
    bench.check(!reg.valid && !reg.closing, "register view of slot %d out of range", slot);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Bench bench(context.get());

  test_key_model(bench);
  test_reset_and_ready(bench);
  test_rfc3394_vector(bench);
  int cycles128 = 0;
  int cycles256 = 0;
  test_random_loads(bench, cycles128, cycles256);
  test_refusals(bench);
  test_zeroize(bench);
  test_abort(bench, cycles128, cycles256);
  test_unrelated_zeroize(bench, cycles128, cycles256);
  test_range_reads(bench);
  test_reset_in_unwrap(bench);
  test_reset_and_ready(bench);

  std::printf("load cycles: XTS-AES-128 %d, XTS-AES-256 %d; %llu blocks decrypted through the lane\n", cycles128,
              cycles256, static_cast<unsigned long long>(bench.lane_checks()));
  std::printf("PASS keymgr (%llu checks)\n", static_cast<unsigned long long>(bench.checks()));
  return 0;
}
