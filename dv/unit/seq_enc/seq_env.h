// Sequencer testbench shared by the encrypt and decrypt directions
#pragma once

#include <openssl/evp.h>
#include <verilated.h>

#include <algorithm>
#include <array>
#include <climits>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <iterator>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtb_seq.h"
#include "sj_aes_ref.h"
#include "sj_port_bits.h"
#include "sj_unit_clock.h"

namespace seq_tb {

constexpr int kDuts = 2;
constexpr int kLaneLatency = 28;
constexpr int kLatency = 31;  // group leaving its skid to seq_cts_valid
constexpr int kRecombLatency = 29;  // recombined block leaving its register to seq_cts_valid
// A write port bubble asked for in cycle t leaves lane 0 to a tweak encryption
// in cycle t + 9, one cycle in the port's register and 8 from the port to the
// lane
constexpr int kBubbleLead = 9;
constexpr int kEgressDepth = 80;
constexpr int kSlots = 32;
constexpr int kErrUnitRange = 4;
constexpr int kErrScope = 11;
constexpr int kErrEpoch = 12;
constexpr int kErrSlot = 13;
constexpr int kErrUnitWrap = 15;

using Block = std::array<uint8_t, 16>;
using Key = std::array<uint8_t, 32>;

// ---------------------------------------------------------------------------
// Port access by bit position

using sj_port::get_bits;
using sj_port::get_bytes;
using sj_port::set_bits;
using sj_port::set_bytes;

// ---------------------------------------------------------------------------
// Reference cipher. Block and tweak values come from OpenSSL; the key
// schedule below only builds the decrypt lane's key word (FIPS 197, 5.2).

class Cipher {
 public:
  Cipher() : sbox_(sj_aes_ref::reference_sbox()) {}

  static Block ecb(const Key& key, bool key256, const Block& in) {
    EVP_CIPHER_CTX* context = EVP_CIPHER_CTX_new();
    EVP_EncryptInit_ex(context, key256 ? EVP_aes_256_ecb() : EVP_aes_128_ecb(), nullptr, key.data(),
                       nullptr);
    EVP_CIPHER_CTX_set_padding(context, 0);
    Block out{};
    int length = 0;
    EVP_EncryptUpdate(context, out.data(), &length, in.data(), 16);
    EVP_CIPHER_CTX_free(context);
    return out;
  }

  // XTS over a whole data unit of n blocks, data key k1 and tweak key k2
  static std::vector<Block> xts(const Key& k1, const Key& k2, bool key256, uint64_t unit,
                                const std::vector<Block>& in, bool decrypt) {
    std::vector<Block> out(in.size());
    if (!xts_pass(k1, k2, key256, unit, in[0].data(), out[0].data(),
                  static_cast<int>(16 * in.size()), decrypt)) {
      std::printf("FAIL seq: OpenSSL XTS refused a unit\n");
      std::exit(1);
    }
    return out;
  }

  // XTS over a unit of any byte count, with ciphertext stealing for a tail
  static std::vector<uint8_t> xts_bytes(const Key& k1, const Key& k2, bool key256, uint64_t unit,
                                        const std::vector<uint8_t>& in, bool decrypt) {
    std::vector<uint8_t> out(in.size());
    if (!xts_pass(k1, k2, key256, unit, in.data(), out.data(), static_cast<int>(in.size()),
                  decrypt)) {
      std::printf("FAIL seq: OpenSSL XTS refused a unit with a tail\n");
      std::exit(1);
    }
    return out;
  }

  static Block unit_block(uint64_t unit) {
    Block block{};
    for (int i = 0; i < 8; i++) block[i] = static_cast<uint8_t>(unit >> (8 * i));
    return block;
  }

  // Multiplication by alpha, byte 0 least significant (IEEE 1619)
  static Block times_alpha(const Block& value) {
    Block out{};
    int carry = 0;
    for (int i = 0; i < 16; i++) {
      out[i] = static_cast<uint8_t>((value[i] << 1) | carry);
      carry = value[i] >> 7;
    }
    if (carry) out[0] ^= 0x87;
    return out;
  }

  // Key word for the decrypt lane: the final round key in bytes 0 to 15 and,
  // for AES-256, round key 13 in bytes 16 to 31
  Key reverse_material(const Key& key, bool key256) const {
    int nk = key256 ? 8 : 4;
    int rounds = key256 ? 14 : 10;
    int words = 4 * (rounds + 1);
    std::vector<std::array<uint8_t, 4>> w(words);
    for (int i = 0; i < nk; i++)
      for (int b = 0; b < 4; b++) w[i][b] = key[4 * i + b];
    uint8_t rcon = 1;
    for (int i = nk; i < words; i++) {
      std::array<uint8_t, 4> temp = w[i - 1];
      if (i % nk == 0) {
        temp = {static_cast<uint8_t>(sbox_[temp[1]] ^ rcon), sbox_[temp[2]], sbox_[temp[3]],
                sbox_[temp[0]]};
        rcon = static_cast<uint8_t>((rcon << 1) ^ ((rcon & 0x80) ? 0x1b : 0));
      } else if (nk > 6 && i % nk == 4) {
        for (auto& byte : temp) byte = sbox_[byte];
      }
      for (int b = 0; b < 4; b++) w[i][b] = w[i - nk][b] ^ temp[b];
    }
    Key out{};
    for (int b = 0; b < 16; b++) out[b] = w[4 * rounds + b / 4][b % 4];
    if (key256)
      for (int b = 0; b < 16; b++) out[16 + b] = w[4 * (rounds - 1) + b / 4][b % 4];
    return out;
  }

 private:
  static bool xts_pass(const Key& k1, const Key& k2, bool key256, uint64_t unit, const uint8_t* in,
                       uint8_t* out, int count, bool decrypt) {
    int half = key256 ? 32 : 16;
    uint8_t key[64];
    std::memcpy(key, k1.data(), half);
    std::memcpy(key + half, k2.data(), half);
    uint8_t iv[16] = {};
    for (int i = 0; i < 8; i++) iv[i] = static_cast<uint8_t>(unit >> (8 * i));
    EVP_CIPHER_CTX* context = EVP_CIPHER_CTX_new();
    EVP_CipherInit_ex(context, key256 ? EVP_aes_256_xts() : EVP_aes_128_xts(), nullptr, key, iv,
                      decrypt ? 0 : 1);
    int length = 0;
    int ok = EVP_CipherUpdate(context, out, &length, in, count);
    EVP_CIPHER_CTX_free(context);
    return ok && length == count;
  }

  std::array<uint8_t, 256> sbox_{};
};

// ---------------------------------------------------------------------------
// Stimulus and expected results

struct Slot {
  Key k1{};
  Key k2{};
  bool key256 = false;
  bool valid = false;
  bool closing = false;
  uint16_t gen = 0;
};

struct ScopeEntry {
  bool enable = false;
  uint16_t epoch = 0;
};

enum class ActionKind { kNone, kSlot, kScope };

// A change of slot or namespace state made when the stream reaches a group,
// once the I/O's earlier pieces have all left
struct Action {
  ActionKind kind = ActionKind::kNone;
  int index = 0;
  Slot slot;
  ScopeEntry scope;
  int wait_outputs = 0;
};

struct Expected {
  Block data{};
  int bytes = 16;
  int ctx = 0;
  bool fail = false;
  bool chunk_last = false;
  bool hold = false;
  bool tail = false;
  bool recomb = false;
  int io = -1;
  long accept_cycle = 0;
  // A tail's recombined block: what the stealing unit offers and what
  // comes back from the lane
  Block offer{};
  bool offer_fail = false;
  Block recomb_data{};
  bool recomb_fail = false;
  bool recomb_report = false;
  bool pair_group = false;
  bool pair_chunks = false;
};

struct Entry {
  Block tweak{};
  int slot = 0;
  uint16_t gen = 0;
  bool key256 = false;
  bool fail = false;
  int code = 0;
  int ctx = 0;
  uint64_t unit = 0;
  long avail = 0;
};

struct Group {
  int ctx = 0;
  bool chunk_first = false;
  bool chunk_last = false;
  bool unit_begin = false;
  bool tq_pop = false;
  uint64_t unit = 0;
  bool fail = false;
  bool idle = false;
  int count = 0;
  Block data[2]{};
  int bytes[2] = {16, 16};
  bool piece_fail[2] = {false, false};
  bool hold[2] = {false, false};
  bool tail[2] = {false, false};
  Expected expect[2];
  bool report = false;
  int report_code = 0;
  int io = -1;
  bool io_first = false;
  Action action;
};

struct Unit {
  uint64_t n = 0;
  int slot = 0;
  uint16_t gen = 0;
  bool key256 = false;
  bool entry_fail = false;
  int code = 0;
  std::vector<Block> out;
  std::vector<Block> in;
  // Units with a tail: the block offered back and the recombined output
  Block offer{};
  Block recomb_out{};
};

struct Io {
  int id = 0;
  int ctx = 0;
  int ns = 0;
  uint16_t epoch = 0;
  int j0 = 0;
  int unit_blocks = 1;
  int blocks = 0;
  int tail = 0;
  int pieces = 0;
  // Units of steal_m full blocks and a tail of steal_b bytes, unit_blocks
  // counting the tail as a piece
  bool steal = false;
  int steal_m = 0;
  int steal_b = 0;
  bool held_fail = false;
  int outputs_needed = 0;
  bool desc_failed = false;
  std::vector<Unit> units;
  int group_fail_from = INT_MAX;
  int piece_fail_at = -1;
  int action_chunk = -1;
  Action action;
  Action first_action;
  int victim_slot = -1;
  int victim_ns = -1;
  // generation
  int next = 0;
  int chunks = 0;
  bool failed = false;
  // driver timeline
  bool init_done = false;
  long init_cycle = -1;
  int generated = 0;
  int outputs = 0;
};

struct Phase {
  const char* name;
  long cycles;
  double bubble;       // chance of a cycle without a group
  int credit_delay;    // largest egress delay before a credit returns
  int credit_hold;     // chance in 1000 of a long egress stall
  int tweak_delay;     // largest delay of a tweak queue entry
  int max_active;      // I/Os open at once
  int ctx_pool;        // contexts in use, 0 for all
  int max_chunk;       // largest chunk in blocks
  int fault_rate;      // chance in 100 of each fault kind per I/O
  int tweak_slot_rate; // chance in 1000 per cycle of a tweak slot request
};

struct TweakRequest {
  long due = 0;
  Block expect{};
};

class Env {
 public:
  Env(int dut, bool decrypt, uint64_t seed, const Cipher& cipher)
      : dut_(dut),
        lanes_(dut + 1),
        num_ctx_(dut == 0 ? 64 : 256),
        num_ns_(dut == 0 ? 8 : 32),
        tweak_slot_(dut == 0 && !decrypt),
        decrypt_(decrypt),
        rng_(seed),
        cipher_(cipher) {
    for (int s = 0; s < kSlots; s++) {
      Slot& slot = model_slot_[s];
      slot.key256 = coin(50);
      fill_keys(slot);
      slot.valid = true;
      slot.gen = static_cast<uint16_t>(rng_());
    }
    // Static bad slots: 16 empty, 17 closing, 18 and 19 checked with a wrong
    // generation or key size. Slots 20 to 27 are victims of live changes.
    model_slot_[16].valid = false;
    model_slot_[17].closing = true;
    real_slot_ = model_slot_;
    for (int n = 0; n < 32; n++) {
      model_scope_[n].enable = n != disabled_ns();
      model_scope_[n].epoch = static_cast<uint16_t>(rng_());
    }
    real_scope_ = model_scope_;
    ctx_busy_.assign(256, false);
    last_close_.fill(-1000);
    slot_busy_.assign(kSlots, false);
    ns_busy_.assign(32, false);
  }

  int dut() const { return dut_; }
  int lanes() const { return lanes_; }
  const std::string& error() const { return error_; }
  uint64_t checks() const { return checks_; }
  bool idle() const {
    return pending_.empty() && inside_.empty() && flight_.empty() && reports_.empty() &&
           tweak_requests_.empty() && inits_.empty() && !offer_.active && !recomb_held_.active;
  }
  void set_phase(const Phase& phase) { phase_ = phase; }
  void stop_generating(bool stop) { stop_ = stop; }

  void print_stats() const {
    std::printf(
        "  dut %d (%d lane%s%s): %ld groups, %ld pieces (%ld failed), %ld I/Os, %ld reports, "
        "%ld tweak slot results, %ld idle chunks\n",
        dut_, lanes_, lanes_ > 1 ? "s" : "", tweak_slot_ ? ", tweak slot" : "", stat_groups_,
        stat_pieces_, stat_failed_, stat_ios_, stat_reports_, stat_tweaks_, stat_idle_);
    std::printf("  dut %d: full-rate window %ld cycles, %ld groups, %ld pieces\n", dut_,
                stat_window_cycles_, stat_window_groups_, stat_window_pieces_);
    std::printf(
        "  dut %d: same context again 1, 2 and 3 cycles after its chunk end: %ld, %ld, %ld; "
        "live slot and namespace changes %ld\n",
        dut_, stat_back_to_back_, stat_one_between_, stat_two_between_, stat_actions_);
    std::printf(
        "  dut %d: stall cycles for credits %ld, for tweaks %ld; pieces held by the tweak slot "
        "%ld; reports ErrEpoch %ld ErrSlot %ld queue codes %ld\n",
        dut_, stat_credit_stalls_, stat_tweak_stalls_, stat_delayed_, stat_codes_[kErrEpoch],
        stat_codes_[kErrSlot],
        stat_codes_[kErrScope] + stat_codes_[kErrUnitRange] + stat_codes_[kErrUnitWrap]);
    std::printf(
        "  dut %d: stealing: %ld held blocks, %ld tails (%ld beside their held block, %ld in a "
        "later chunk), %ld recombined blocks (%ld failed, %ld failed their key check), offers "
        "held back by the tweak slot %ld\n",
        dut_, stat_holds_, stat_tails_, stat_pair_group_, stat_pair_chunks_, stat_recombs_,
        stat_recomb_failed_, stat_recomb_key_fail_, stat_tweak_meets_recomb_);
    if (tweak_slot_) {
      std::printf("  dut %d: write port bubbles %ld, groups held for a bubble's slot alone %ld\n", dut_,
                  stat_bubbles_, stat_slot_holds_);
    }
  }

  // Stealing cases every run must reach
  std::string missing_cases() const {
    if (stat_pair_chunks_ == 0) return "no tail in a later chunk than its held block";
    if (lanes_ > 1 && stat_pair_group_ == 0) return "no tail beside its held block";
    if (stat_recomb_key_fail_ == 0) return "no recombined block failed its key check";
    if (tweak_slot_ && stat_tweak_meets_recomb_ == 0) return "no tweak slot request met a recombined block";
    if (tweak_slot_ && stat_slot_holds_ == 0) return "no group waited for a bubble's slot alone";
    return "";
  }

  // Reset: everything in flight is dropped, the record RAM keeps its words
  void reset() {
    pending_.clear();
    flight_.clear();
    reports_.clear();
    tweak_queue_.clear();
    inits_.clear();
    tweak_requests_.clear();
    credit_due_.clear();
    ios_.clear();
    active_.clear();
    std::fill(ctx_busy_.begin(), ctx_busy_.end(), false);
    std::fill(slot_busy_.begin(), slot_busy_.end(), false);
    std::fill(ns_busy_.begin(), ns_busy_.end(), false);
    model_slot_ = real_slot_;
    model_scope_ = real_scope_;
    presenting_ = false;
    inside_.clear();
    entries_inside_.clear();
    recomb_held_ = Offer{};
    tl_last_ = false;
    slot_due_.clear();
    bubble_tweak_due_.clear();
    slot_now_ = false;
    credit_ = kEgressDepth;
    held_ = 0;
    key_read_ = false;
    offer_ = Offer{};
    steal_waits_ = 0;
    block_until_ = -1;
    last_chunk_io_ = -1;
    xyx_io_ = -1;
    last_progress_ = LONG_MAX / 2;
    last_close_.fill(-1000);
  }

  void set_live_from(long cycle) { live_from_ = cycle; }

  // Inputs for this cycle
  void drive(Vtb_seq& top, long cycle, bool in_reset) {
    drive_key(top);
    for (int n = 0; n < 32; n++) {
      set_bits(top.scope_enable, 32 * dut_ + n, 1, real_scope_[n].enable);
      set_bits(top.scope_epoch, 16 * (32 * dut_ + n), 16, real_scope_[n].epoch);
    }
    set_bits(top.credit, 2 * dut_, 2, 0);
    set_bits(top.tl_valid, dut_, 1, 0);
    set_bits(top.bubble, dut_, 1, 0);
    set_bits(top.recomb_valid, dut_, 1, 0);
    set_bits(top.cts_credit, dut_, 1, 0);
    tl_last_ = tl_driven_;
    tl_driven_ = false;
    slot_now_ = !slot_due_.empty() && slot_due_.front() == cycle;
    if (slot_now_) slot_due_.pop_front();
    credit_returned_ = 0;
    offer_driven_ = false;
    if (in_reset) {
      set_bits(top.in_valid, dut_, 1, 0);
      set_bits(top.tq_valid, dut_, 1, 0);
      set_bits(top.init_valid, dut_, 1, 0);
      count_tweak_slot();
      count_steal(cycle);
      return;
    }

    // The stealing unit parks a held block and returns its credit at once
    bool parked = false;
    for (int l = 0; l < lanes_; l++)
      parked = parked || (get_bits(top.eg_valid, 2 * dut_ + l, 1) &&
                          get_bits(top.eg_hold, 2 * dut_ + l, 1));
    set_bits(top.cts_credit, dut_, 1, parked);
    credit_returned_ += parked;

    // Recombined block offer
    if (offer_.active && offer_.from <= cycle) {
      set_bits(top.recomb_valid, dut_, 1, 1);
      set_bytes(top.recomb_block, 128 * dut_, offer_.block.data(), 16);
      set_bits(top.recomb_fail, dut_, 1, offer_.fail);
      offer_driven_ = true;
    }
    count_steal(cycle);

    if (!stop_) {
      while (pending_.size() < 12 && generate_chunk(cycle)) {
      }
    }

    // Group
    if (!presenting_ && !pending_.empty()) {
      Group& group = pending_.front();
      bool ready = true;
      if (group.io >= 0 && group.io_first) {
        auto it = ios_.find(group.io);
        ready = it != ios_.end() && it->second.init_done && it->second.init_cycle < cycle;
      }
      if (ready && group.action.kind != ActionKind::kNone) {
        Io& io = ios_.at(group.io);
        if (io.outputs < group.action.wait_outputs) {
          ready = false;
        } else {
          apply(group.action, real_slot_, real_scope_);
          group.action.kind = ActionKind::kNone;
          stat_actions_++;
        }
      }
      if (ready && uniform() >= phase_.bubble) presenting_ = true;
    }
    drive_group(top);

    // Tweak queue head
    bool tq_valid = !tweak_queue_.empty() && tweak_queue_.front().avail <= cycle;
    set_bits(top.tq_valid, dut_, 1, tq_valid);
    tq_driven_ = tq_valid;
    if (!tweak_queue_.empty()) {
      const Entry& entry = tweak_queue_.front();
      set_bytes(top.tq_tweak, 128 * dut_, entry.tweak.data(), 16);
      set_bits(top.tq_slot, 8 * dut_, 8, entry.slot);
      set_bits(top.tq_gen, 16 * dut_, 16, entry.gen);
      set_bits(top.tq_key256, dut_, 1, entry.key256);
      set_bits(top.tq_fail, dut_, 1, entry.fail);
      set_bits(top.tq_code, 5 * dut_, 5, entry.code);
      set_bits(top.tq_ctx, 8 * dut_, 8, entry.ctx);
      set_bits(top.tq_unit, 64 * dut_, 64, entry.unit);
    }

    // Tweak record initialisation
    bool init_valid = !inits_.empty() && inits_.front().avail <= cycle;
    set_bits(top.init_valid, dut_, 1, init_valid);
    if (!inits_.empty()) {
      const Init& init = inits_.front();
      set_bits(top.init_ctx, 8 * dut_, 8, init.ctx);
      set_bytes(top.init_tweak, 128 * dut_, init.tweak.data(), 16);
      set_bits(top.init_slot, 8 * dut_, 8, init.slot);
      set_bits(top.init_gen, 16 * dut_, 16, init.gen);
      set_bits(top.init_key256, dut_, 1, init.key256);
      set_bits(top.init_failed, dut_, 1, init.failed);
      set_bits(top.init_ns, 5 * dut_, 5, init.ns);
      set_bits(top.init_epoch, 16 * dut_, 16, init.epoch);
    }

    // Credits back from egress, up to one per lane a cycle
    int returned = 0;
    while (!credit_due_.empty() && credit_due_.front() <= cycle && returned < lanes_) {
      credit_due_.pop_front();
      returned++;
    }
    set_bits(top.credit, 2 * dut_, 2, returned);
    credit_returned_ += returned;
    held_ -= returned;

    // Write port bubbles, which only the small encrypt sequencer sees. Most
    // are followed by a tweak encryption in the slot they make room for, the
    // others stand for a tweak job that failed on its scope or slot.
    bool bubble_tweak = !bubble_tweak_due_.empty() && bubble_tweak_due_.front() == cycle;
    if (bubble_tweak) bubble_tweak_due_.pop_front();
    if (tweak_slot_ && !stop_ && static_cast<int>(rng_() % 1000) < phase_.tweak_slot_rate) {
      set_bits(top.bubble, dut_, 1, 1);
      slot_due_.push_back(cycle + kBubbleLead);
      if (coin(80)) bubble_tweak_due_.push_back(cycle + kBubbleLead);
      stat_bubbles_++;
    }

    // Tweak slot requests, which only the small encrypt sequencer takes. Those
    // without a bubble ahead of them check that the sequencer copes with a
    // lane taken at any time.
    int rate = tweak_slot_ ? phase_.tweak_slot_rate : 100;
    if (bubble_tweak || burst_left_ > 0 || static_cast<int>(rng_() % 1000) < rate) {
      if (bubble_tweak) {
      } else if (burst_left_ > 0) {
        burst_left_--;
      } else if (coin(10)) {
        burst_left_ = static_cast<int>(rng_() % 5);
      }
      Block block = random_block();
      Key key = random_key();
      bool key256 = coin(50);
      set_bits(top.tl_valid, dut_, 1, 1);
      set_bytes(top.tl_block, 128 * dut_, block.data(), 16);
      set_bytes(top.tl_key, 256 * dut_, key.data(), 32);
      set_bits(top.tl_key256, dut_, 1, key256);
      tl_driven_ = true;
      if (tweak_slot_) {
        Key used = key;
        if (!key256) std::fill(used.begin() + 16, used.end(), 0);
        tweak_requests_.push_back({cycle + kLaneLatency, Cipher::ecb(used, key256, block)});
      }
    }
    count_tweak_slot();
  }

  void count_tweak_slot() {
    tl_count_.push_back((tl_count_.empty() ? 0 : tl_count_.back()) + (tl_driven_ && tweak_slot_));
    slot_count_.push_back((slot_count_.empty() ? 0 : slot_count_.back()) + (slot_now_ && tweak_slot_));
  }

  // Cycles in which a tail or its recombined block may hold the issue stage
  void count_steal(long cycle) {
    bool blocked = steal_waits_ > 0 || cycle <= block_until_;
    steal_count_.push_back((steal_count_.empty() ? 0 : steal_count_.back()) + blocked);
  }

  // Outputs of this cycle, before the clock edge
  bool sample(Vtb_seq& top, long cycle, bool in_reset) {
    bool ready = get_bits(top.in_ready, dut_, 1);
    bool tq_ready = get_bits(top.tq_ready, dut_, 1);
    bool init_ready = get_bits(top.init_ready, dut_, 1);
    bool key_rd = get_bits(top.km_rd, dut_, 1);
    int key_slot = static_cast<int>(get_bits(top.km_slot, 8 * dut_, 8));

    if (in_reset || cycle < live_from_) {
      if (ready || init_ready || tq_ready) return fail(cycle, "a handshake is open in reset");
      if (in_reset && (get_bits(top.eg_valid, 2 * dut_, 2) || get_bits(top.err_valid, dut_, 1) ||
                       get_bits(top.tlo_valid, dut_, 1)))
        return fail(cycle, "an output is valid in reset");
      key_read_ = false;
      if (in_reset) return true;
    }

    // Ready skids. Each holds at most one beat, and its ready is low exactly
    // while it holds one.
    bool live = cycle >= live_from_;
    bool take = get_bits(top.group_take, dut_, 1);
    if (ready != (live && inside_.empty())) return fail(cycle, "group ready does not follow its skid");
    if (tq_ready != (live && entries_inside_.empty()))
      return fail(cycle, "tweak queue ready does not follow its skid");
    if (presenting_ && ready) {
      inside_.push_back(pending_.front());
      pending_.pop_front();
      presenting_ = false;
    }
    if (tq_driven_ && tq_ready) {
      entries_inside_.push_back(tweak_queue_.front());
      tweak_queue_.pop_front();
    }

    // Take against credits, tweaks and the tweak slot. A tweak request can
    // hold the group behind it for one more cycle while its key is read again,
    // and the slot a bubble made room for holds it for that cycle.
    if (!inside_.empty()) {
      const Group& group = inside_.front();
      bool may = credit_ >= group.count && (!group.tq_pop || !entries_inside_.empty());
      bool must = may && !(tweak_slot_ && (tl_driven_ || tl_last_ || slot_now_)) && steal_waits_ == 0 &&
                  cycle > block_until_;
      if (take && !may) return fail(cycle, "group taken without a credit or tweak");
      if (may && !take && slot_now_ && !tl_driven_ && !tl_last_) stat_slot_holds_++;
      if (must && !take) {
        char text[120];
        std::snprintf(text, sizeof text,
                      "group stalled with credits and tweak available (credits %d, pieces %d, "
                      "tq_pop %d)",
                      credit_, group.count, group.tq_pop);
        return fail(cycle, text);
      }
      checks_++;
      if (phase_window_) {
        stat_window_cycles_++;
      }
    } else if (take) {
      return fail(cycle, "group taken from an empty skid");
    }

    if (take) {
      Group group = inside_.front();
      inside_.pop_front();
      stat_groups_++;
      if (phase_window_) {
        stat_window_groups_++;
        stat_window_pieces_ += group.count;
      }
      credit_ -= group.count;
      if (group.tq_pop) {
        const Entry& entry = entries_inside_.front();
        if (entry.ctx != group.ctx || entry.unit != group.unit)
          return fail(cycle, "testbench queue order broken");
        entries_inside_.pop_front();
      }
      for (int l = 0; l < group.count; l++) {
        Expected expect = group.expect[l];
        expect.accept_cycle = cycle;
        flight_.push_back(expect);
        if (expect.tail) steal_waits_++;
      }
      if (group.report) reports_.push_back({group.ctx, group.report_code});
      if (!group.idle && group.chunk_first) {
        long gap = cycle - last_close_[group.ctx];
        if (gap == 1) stat_back_to_back_++;
        if (gap == 2) stat_one_between_++;
        if (gap == 3) stat_two_between_++;
      }
      if (!group.idle && group.chunk_last) last_close_[group.ctx] = cycle;
    } else if (!inside_.empty()) {
      const Group& group = inside_.front();
      if (credit_ < group.count) stat_credit_stalls_++;
      else if (group.tq_pop && entries_inside_.empty()) stat_tweak_stalls_++;
    }

    if (init_ready && !inits_.empty() && inits_.front().avail <= cycle) {
      Io& io = ios_.at(inits_.front().io);
      io.init_done = true;
      io.init_cycle = cycle;
      inits_.pop_front();
    }

    // Key read, answered next cycle
    key_read_ = key_rd;
    key_slot_ = key_slot;
    if (key_rd && key_slot >= kSlots) return fail(cycle, "key read of a slot that was never used");

    // Finished pieces
    for (int l = 0; l < 2; l++) {
      if (!get_bits(top.eg_valid, 2 * dut_ + l, 1)) continue;
      if (l >= lanes_) return fail(cycle, "output on a lane that does not exist");
      if (flight_.empty()) return fail(cycle, "unexpected output piece");
      Expected expect = flight_.front();
      flight_.pop_front();
      int index = 2 * dut_ + l;
      Block data;
      get_bytes(top.eg_data, 128 * index, data.data(), 16);
      int bytes = static_cast<int>(get_bits(top.eg_bytes, 5 * index, 5));
      int ctx = static_cast<int>(get_bits(top.eg_ctx, 8 * index, 8));
      bool failed = get_bits(top.eg_fail, index, 1);
      bool chunk_last = get_bits(top.eg_chunk_last, index, 1);
      bool hold = get_bits(top.eg_hold, index, 1);
      bool tail = get_bits(top.eg_tail, index, 1);
      bool recomb = get_bits(top.eg_recomb, index, 1);
      if (data != expect.data || bytes != expect.bytes || ctx != expect.ctx ||
          failed != expect.fail || chunk_last != expect.chunk_last || hold != expect.hold ||
          tail != expect.tail || recomb != expect.recomb) {
        char text[400];
        std::snprintf(text, sizeof text,
                      "piece of I/O %d lane %d: got ctx %d bytes %d fail %d last %d flags %d%d%d "
                      "data %s, expected ctx %d bytes %d fail %d last %d flags %d%d%d data %s",
                      expect.io, l, ctx, bytes, failed, chunk_last, hold, tail, recomb,
                      hex(data).c_str(), expect.ctx, expect.bytes, expect.fail, expect.chunk_last,
                      expect.hold, expect.tail, expect.recomb, hex(expect.data).c_str());
        return fail(cycle, text);
      }
      long latency = cycle - expect.accept_cycle;
      if (recomb) {
        if (latency != kRecombLatency) {
          char text[120];
          std::snprintf(text, sizeof text, "recombined block latency %ld, expected %d", latency,
                        kRecombLatency);
          return fail(cycle, text);
        }
      } else {
        long slack = tweak_slot_ ? 2 * (tl_count_[cycle] - tl_count_[expect.accept_cycle])
                                       + slot_count_[cycle] - slot_count_[expect.accept_cycle]
                                 : 0;
        slack += steal_count_[cycle] - steal_count_[expect.accept_cycle];
        if (latency > kLatency) stat_delayed_++;
        if (latency < kLatency || latency > kLatency + slack) {
          char text[120];
          std::snprintf(text, sizeof text, "latency %ld, expected %d plus at most %ld", latency,
                        kLatency, slack);
          return fail(cycle, text);
        }
      }
      checks_ += 2;
      stat_pieces_++;
      stat_failed_ += failed;

      // Egress credits: a held block gives its credit back at once, a tail
      // keeps its credit for C_m until the recombined block leaves
      if (hold) {
        stat_holds_++;
      } else {
        held_++;
        if (held_ > kEgressDepth) return fail(cycle, "egress overflow");
      }
      if (tail) {
        if (offer_.active || recomb_held_.active)
          return fail(cycle, "a second tail while a recombined block is out");
        offer_ = Offer{};
        offer_.active = true;
        offer_.from = cycle + 2;
        offer_.block = expect.offer;
        offer_.fail = expect.offer_fail;
        offer_.recomb.data = expect.recomb_data;
        offer_.recomb.bytes = 16;
        offer_.recomb.ctx = expect.ctx;
        offer_.recomb.fail = expect.recomb_fail;
        offer_.recomb.recomb = true;
        offer_.recomb.io = expect.io;
        offer_.report = expect.recomb_report;
        stat_tails_++;
        stat_pair_group_ += expect.pair_group;
        stat_pair_chunks_ += expect.pair_chunks;
      }
      int returns = tail || hold ? 0 : (recomb ? 2 : 1);
      for (int k = 0; k < returns; k++)
        credit_due_.push_back(std::max(credit_due_.empty() ? 0 : credit_due_.back(),
                                       cycle + 1 + credit_delay()));
      if (expect.io >= 0) piece_left(expect.io);
    }

    // Error reports
    if (get_bits(top.err_valid, dut_, 1)) {
      int ctx = static_cast<int>(get_bits(top.err_ctx, 8 * dut_, 8));
      int code = static_cast<int>(get_bits(top.err_code, 5 * dut_, 5));
      if (reports_.empty()) {
        char text[80];
        std::snprintf(text, sizeof text, "unexpected report ctx %d code %d", ctx, code);
        return fail(cycle, text);
      }
      auto [want_ctx, want_code] = reports_.front();
      reports_.pop_front();
      if (ctx != want_ctx || code != want_code) {
        char text[100];
        std::snprintf(text, sizeof text, "report ctx %d code %d, expected ctx %d code %d", ctx,
                      code, want_ctx, want_code);
        return fail(cycle, text);
      }
      checks_++;
      stat_reports_++;
      stat_codes_[code]++;
    }

    // Recombined block, after this cycle's outputs: the sequencer copies the
    // offer and raises ready a cycle later, the block waits in its register
    // until it issues, and everything still in flight issues after it
    bool recomb_ready = get_bits(top.recomb_ready, dut_, 1);
    bool recomb_take = get_bits(top.recomb_take, dut_, 1);
    bool recomb_plan = get_bits(top.recomb_plan, dut_, 1);
    if (recomb_ready) {
      if (!offer_driven_) return fail(cycle, "recombined block ready without an offer");
      if (recomb_held_.active) return fail(cycle, "recombined block taken while one is held");
      recomb_held_ = offer_;
      offer_.active = false;
      checks_++;
    }

    if (recomb_take) {
      if (!recomb_held_.active) return fail(cycle, "recombined block issued without one held");
      if (credit_ < 1) return fail(cycle, "recombined block issued without a credit");
      if (tweak_slot_ && tl_driven_) return fail(cycle, "recombined block issued over a tweak request");
      credit_ -= 1;
      Expected expect = recomb_held_.recomb;
      expect.accept_cycle = cycle;
      flight_.push_front(expect);
      if (recomb_held_.report) {
        reports_.push_front({expect.ctx, kErrSlot});
        stat_recomb_key_fail_++;
      }
      stat_recombs_++;
      stat_recomb_failed_ += expect.fail;
      block_until_ = cycle + ((lanes_ == 1 || recomb_held_.report) ? 1 : 0);
      steal_waits_--;
      recomb_held_.active = false;
      checks_++;
    } else if (recomb_plan && tweak_slot_ && tl_driven_) {
      stat_tweak_meets_recomb_++;
    }
    if (take || get_bits(top.eg_valid, 2 * dut_, 2) || idle()) last_progress_ = cycle;
    if (cycle - last_progress_ > 5000) return fail(cycle, "no progress for 5000 cycles");

    // Tweak slot results
    bool tlo = get_bits(top.tlo_valid, dut_, 1);
    bool due = !tweak_requests_.empty() && tweak_requests_.front().due == cycle;
    if (tlo != due)
      return fail(cycle, tlo ? "unexpected tweak slot result" : "tweak slot result missing");
    if (due) {
      Block block;
      get_bytes(top.tlo_block, 128 * dut_, block.data(), 16);
      if (block != tweak_requests_.front().expect) return fail(cycle, "tweak slot result wrong");
      tweak_requests_.pop_front();
      checks_++;
      stat_tweaks_++;
    }
    return true;
  }

  // After the clock edge: a credit returned this cycle counts from the next
  void commit() { credit_ += credit_returned_; }

  void set_window(bool on) { phase_window_ = on; }

 private:
  struct Offer {
    bool active = false;
    long from = 0;
    Block block{};
    bool fail = false;
    Expected recomb;
    bool report = false;
  };

  struct Init {
    int io = 0;
    int ctx = 0;
    Block tweak{};
    int slot = 0;
    uint16_t gen = 0;
    bool key256 = false;
    bool failed = false;
    int ns = 0;
    uint16_t epoch = 0;
    long avail = 0;
  };

  int disabled_ns() const { return num_ns_ - 1; }
  bool coin(int percent) { return static_cast<int>(rng_() % 100) < percent; }
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  int pick(int count) { return static_cast<int>(rng_() % static_cast<uint64_t>(count)); }

  Block random_block() {
    Block block;
    for (auto& byte : block) byte = static_cast<uint8_t>(rng_());
    return block;
  }
  Key random_key() {
    Key key;
    for (auto& byte : key) byte = static_cast<uint8_t>(rng_());
    return key;
  }
  void fill_keys(Slot& slot) {
    slot.k1 = random_key();
    do {
      slot.k2 = random_key();
    } while (std::equal(slot.k1.begin(), slot.k1.begin() + 16, slot.k2.begin()));
    if (!slot.key256) {
      std::fill(slot.k1.begin() + 16, slot.k1.end(), 0);
      std::fill(slot.k2.begin() + 16, slot.k2.end(), 0);
    }
  }

  static std::string hex(const Block& block) {
    std::string text;
    char byte[3];
    for (int i = 15; i >= 0; i--) {
      std::snprintf(byte, sizeof byte, "%02x", block[i]);
      text += byte;
    }
    return text;
  }

  bool fail(long cycle, const std::string& what) {
    char text[64];
    std::snprintf(text, sizeof text, "dut %d cycle %ld: ", dut_, cycle);
    error_ = text + what;
    return false;
  }

  int credit_delay() {
    if (static_cast<int>(rng_() % 1000) < phase_.credit_hold) return 100 + pick(200);
    return pick(phase_.credit_delay + 1);
  }

  static void apply(const Action& action, std::array<Slot, kSlots>& slots,
                    std::array<ScopeEntry, 32>& scope) {
    if (action.kind == ActionKind::kSlot) slots[action.index] = action.slot;
    if (action.kind == ActionKind::kScope) scope[action.index] = action.scope;
  }

  void drive_key(Vtb_seq& top) {
    Key word{};
    Slot slot;
    if (key_read_) {
      slot = real_slot_[key_slot_];
      word = decrypt_ ? cipher_.reverse_material(slot.k1, slot.key256) : slot.k1;
    } else {
      // Nothing was read: whatever the key port holds must not be used
      slot.valid = coin(50);
      slot.closing = false;
      slot.key256 = coin(50);
      slot.gen = static_cast<uint16_t>(rng_());
      word = random_key();
    }
    set_bytes(top.key_data, 256 * dut_, word.data(), 32);
    set_bits(top.key_valid, dut_, 1, slot.valid);
    set_bits(top.key_closing, dut_, 1, slot.closing);
    set_bits(top.key_key256, dut_, 1, slot.key256);
    set_bits(top.key_gen, 16 * dut_, 16, slot.gen);
  }

  void drive_group(Vtb_seq& top) {
    set_bits(top.in_valid, dut_, 1, presenting_);
    Group empty;
    const Group& group = presenting_ ? pending_.front() : empty;
    set_bits(top.grp_ctx, 8 * dut_, 8, group.ctx);
    set_bits(top.grp_chunk_first, dut_, 1, group.chunk_first);
    set_bits(top.grp_chunk_last, dut_, 1, group.chunk_last);
    set_bits(top.grp_unit_begin, dut_, 1, group.unit_begin);
    set_bits(top.grp_tq_pop, dut_, 1, group.tq_pop);
    set_bits(top.grp_unit, 64 * dut_, 64, group.unit);
    set_bits(top.grp_fail, dut_, 1, group.fail);
    set_bits(top.grp_idle, dut_, 1, group.idle);
    for (int l = 0; l < 2; l++) {
      int index = 2 * dut_ + l;
      set_bits(top.lane_valid, index, 1, l < group.count);
      set_bytes(top.piece_data, 128 * index, group.data[l].data(), 16);
      set_bits(top.piece_bytes, 5 * index, 5, group.bytes[l]);
      set_bits(top.piece_fail, index, 1, group.piece_fail[l]);
      set_bits(top.piece_hold, index, 1, l < group.count && group.hold[l]);
      set_bits(top.piece_tail, index, 1, l < group.count && group.tail[l]);
      set_bits(top.piece_out_last, index, 1, l < group.count && group.expect[l].chunk_last);
    }
  }

  void piece_left(int id) {
    auto it = ios_.find(id);
    if (it == ios_.end()) return;
    Io& io = it->second;
    io.outputs++;
    if (io.outputs == io.outputs_needed) {
      ctx_busy_[io.ctx] = false;
      if (io.victim_slot >= 0) slot_busy_[io.victim_slot] = false;
      if (io.victim_ns >= 0) ns_busy_[io.victim_ns] = false;
      ios_.erase(it);
    }
  }

  bool scope_ok(int ns, uint16_t epoch) const {
    return ns < num_ns_ && model_scope_[ns].enable && model_scope_[ns].epoch == epoch;
  }

  bool slot_bad(const Unit& unit) const {
    const Slot& slot = model_slot_[unit.slot];
    return !slot.valid || slot.closing || slot.gen != unit.gen || slot.key256 != unit.key256;
  }

  // Expected outputs of a unit with m full blocks and a b-byte tail, built one
  // block at a time with OpenSSL's XTS and compared with OpenSSL's own
  // ciphertext stealing over the whole unit. Encrypt: the held block gives
  // CC with T_{m-1}, and P_m joined with CC's last 16 - b bytes gives C_{m-1}
  // with T_m. Decrypt: the held block gives PP with T_m, and C_m joined with
  // PP's last 16 - b bytes gives P_{m-1} with T_{m-1}.
  bool steal_unit(const Slot& slot, int m, int b, Unit& unit) {
    const std::vector<Block>& in = unit.in;
    std::vector<Block> held_in(in.begin(), in.begin() + m);
    if (decrypt_) held_in.push_back(in[static_cast<size_t>(m - 1)]);
    std::vector<Block> first = Cipher::xts(slot.k1, slot.k2, slot.key256, unit.n, held_in, decrypt_);
    Block held = first[decrypt_ ? static_cast<size_t>(m) : static_cast<size_t>(m - 1)];
    unit.out.assign(first.begin(), first.begin() + m);
    unit.out[static_cast<size_t>(m - 1)] = held;
    unit.out.push_back(in[static_cast<size_t>(m)]);
    Block joined = held;
    for (int i = 0; i < b; i++) joined[static_cast<size_t>(i)] = in[static_cast<size_t>(m)][static_cast<size_t>(i)];
    unit.offer = joined;
    std::vector<Block> second(in.begin(), in.begin() + (decrypt_ ? m - 1 : m));
    second.push_back(joined);
    std::vector<Block> last = Cipher::xts(slot.k1, slot.k2, slot.key256, unit.n, second, decrypt_);
    unit.recomb_out = last.back();

    std::vector<uint8_t> bytes;
    for (int j = 0; j < m; j++) bytes.insert(bytes.end(), in[static_cast<size_t>(j)].begin(), in[static_cast<size_t>(j)].end());
    bytes.insert(bytes.end(), in[static_cast<size_t>(m)].begin(), in[static_cast<size_t>(m)].begin() + b);
    std::vector<uint8_t> whole = Cipher::xts_bytes(slot.k1, slot.k2, slot.key256, unit.n, bytes, decrypt_);
    bool same = std::equal(unit.recomb_out.begin(), unit.recomb_out.end(), whole.begin() + 16 * (m - 1)) &&
                std::equal(held.begin(), held.begin() + b, whole.begin() + 16 * m);
    for (int j = 0; j + 1 < m; j++)
      same = same && std::equal(unit.out[static_cast<size_t>(j)].begin(), unit.out[static_cast<size_t>(j)].end(),
                                whole.begin() + 16 * j);
    if (!same) {
      error_ = "stealing model disagrees with OpenSSL";
      std::printf("FAIL seq: %s\n", error_.c_str());
      std::exit(1);
    }
    return true;
  }

  // ---- I/O creation ----
  bool create_io(long cycle) {
    std::vector<int> free_ctx;
    int pool = phase_.ctx_pool ? phase_.ctx_pool : num_ctx_;
    for (int c = 0; c < pool; c++)
      if (!ctx_busy_[c]) free_ctx.push_back(c);
    if (free_ctx.empty()) return false;

    Io io;
    io.id = next_io_++;
    io.ctx = free_ctx[pick(static_cast<int>(free_ctx.size()))];
    static const int kUnitBlocks[] = {1, 2, 3, 4, 8, 17, 32, 256};
    io.unit_blocks = kUnitBlocks[pick(8)];
    io.j0 = coin(60) ? 0 : pick(io.unit_blocks);
    int length = coin(70) ? 1 + pick(64) : 1 + pick(600);
    io.blocks = length;
    io.tail = coin(phase_.fault_rate) ? 1 + pick(15) : 0;
    io.desc_failed = coin(phase_.fault_rate);

    // Units with a tail run whole units from a start at or before the held
    // block. A failed descriptor's I/O never steals.
    if (phase_.fault_rate > 0 && coin(30) && !io.desc_failed) {
      static const int kStealBlocks[] = {1, 2, 3, 8, 31};
      io.steal = true;
      io.steal_m = kStealBlocks[pick(5)];
      io.steal_b = 1 + pick(15);
      io.unit_blocks = io.steal_m + 1;
      io.j0 = coin(60) ? 0 : pick(io.steal_m);
      io.blocks = (1 + (coin(60) ? 0 : pick(4))) * io.unit_blocks - io.j0;
      io.tail = 0;
    }
    io.pieces = io.blocks + (io.tail ? 1 : 0);

    // Namespace: a normal one, or a broken or changing one
    io.ns = pick(4);
    io.epoch = model_scope_[io.ns].epoch;
    int ns_case = pick(100);
    if (ns_case < phase_.fault_rate) {
      io.ns = disabled_ns();
    } else if (ns_case < 2 * phase_.fault_rate) {
      io.epoch = static_cast<uint16_t>(io.epoch + 1);
    } else if (ns_case < 3 * phase_.fault_rate && num_ns_ < 32) {
      io.ns = num_ns_ + pick(32 - num_ns_);
    } else if (ns_case < 5 * phase_.fault_rate) {
      for (int n = 4; n < 6; n++) {
        if (!ns_busy_[n]) {
          io.ns = n;
          io.victim_ns = n;
          ns_busy_[n] = true;
          ScopeEntry entry = model_scope_[n];
          entry.enable = true;
          io.first_action = {ActionKind::kScope, n, Slot{}, entry, 0};
          model_scope_[n] = entry;
          io.epoch = entry.epoch;
          break;
        }
      }
    }
    if (io.ns >= num_ns_) io.epoch = static_cast<uint16_t>(rng_());

    // Slots: one for every unit, a rotation over a few, or a victim
    int units = (io.j0 + io.blocks - 1) / io.unit_blocks + 1;
    std::vector<int> rotation;
    int slot_count = coin(70) ? 1 : 2 + pick(3);
    for (int i = 0; i < slot_count; i++) rotation.push_back(pick(16));
    if (coin(phase_.fault_rate)) rotation.push_back(16 + pick(4));
    if (io.victim_ns < 0 && coin(io.steal ? 25 : 2 * phase_.fault_rate)) {
      for (int s = 20; s < 28; s++) {
        if (!slot_busy_[s]) {
          io.victim_slot = s;
          slot_busy_[s] = true;
          Slot slot;
          slot.key256 = coin(50);
          fill_keys(slot);
          slot.valid = true;
          slot.gen = static_cast<uint16_t>(model_slot_[s].gen + 1);
          model_slot_[s] = slot;
          io.first_action = {ActionKind::kSlot, s, slot, ScopeEntry{}, 0};
          rotation = {s};
          break;
        }
      }
    }
    uint64_t first_unit = coin(20) ? ~0ull - static_cast<uint64_t>(units) - pick(4)
                                   : (static_cast<uint64_t>(rng_()) >> pick(64));
    if (first_unit > ~0ull - static_cast<uint64_t>(units)) first_unit = ~0ull - units;
    int entry_fail_unit = coin(phase_.fault_rate) && units > 1 ? 1 + pick(units - 1) : -1;
    for (int u = 0; u < units; u++) {
      Unit unit;
      unit.n = first_unit + static_cast<uint64_t>(u);
      unit.slot = rotation[static_cast<size_t>(u) % rotation.size()];
      const Slot& slot = model_slot_[unit.slot];
      unit.gen = slot.gen;
      unit.key256 = slot.key256;
      if (unit.slot == 18) unit.gen = static_cast<uint16_t>(unit.gen + 1);
      if (unit.slot == 19) unit.key256 = !unit.key256;
      if (u == entry_fail_unit) {
        static const int kCodes[] = {kErrScope, kErrUnitRange, kErrUnitWrap};
        unit.entry_fail = true;
        unit.code = kCodes[pick(3)];
      }
      unit.in.resize(static_cast<size_t>(io.unit_blocks));
      for (auto& block : unit.in) block = random_block();
      if (io.steal) {
        if (!steal_unit(slot, io.steal_m, io.steal_b, unit)) return false;
      } else {
        unit.out = Cipher::xts(slot.k1, slot.k2, slot.key256, unit.n, unit.in, decrypt_);
      }
      io.units.push_back(std::move(unit));
    }
    io.outputs_needed = io.pieces;
    if (io.steal) {
      for (int p = 0; p < io.pieces; p++)
        io.outputs_needed += (io.j0 + p) % io.unit_blocks == io.steal_m;
    }

    // Planner and framing failures part way through
    if (coin(phase_.fault_rate)) io.group_fail_from = pick(io.pieces);
    if (coin(phase_.fault_rate)) io.piece_fail_at = pick(io.pieces);

    // A live change of the victim slot or namespace before a later chunk
    if ((io.victim_slot >= 0 || io.victim_ns >= 0) && io.pieces > 1) {
      io.action_chunk = 1 + pick(4);
      if (io.victim_slot >= 0) {
        Slot slot;  // filled when the chunk is made
        io.action = {ActionKind::kSlot, io.victim_slot, slot, ScopeEntry{}, 0};
      } else {
        io.action = {ActionKind::kScope, io.victim_ns, Slot{}, ScopeEntry{}, 0};
      }
    }

    // Initial record with E_KT(N) times alpha^j
    const Unit& unit0 = io.units[0];
    const Slot& slot0 = model_slot_[unit0.slot];
    Block tweak = Cipher::ecb(slot0.k2, slot0.key256, Cipher::unit_block(unit0.n));
    for (int j = 0; j < io.j0; j++) tweak = Cipher::times_alpha(tweak);
    Init init;
    init.io = io.id;
    init.ctx = io.ctx;
    init.tweak = tweak;
    init.slot = unit0.slot;
    init.gen = unit0.gen;
    init.key256 = unit0.key256;
    init.failed = io.desc_failed;
    init.ns = io.ns;
    init.epoch = io.epoch;
    init.avail = cycle + (coin(50) ? 0 : pick(20));
    inits_.push_back(init);

    io.failed = io.desc_failed;
    ctx_busy_[io.ctx] = true;
    active_.push_back(io.id);
    ios_[io.id] = std::move(io);
    stat_ios_++;
    return true;
  }

  // ---- chunk generation ----
  bool generate_chunk(long cycle) {
    // X, Y, X: a one-block chunk of another I/O between two chunks of one
    if (xyx_io_ >= 0) {
      int id = xyx_io_;
      xyx_io_ = -1;
      if (ios_.count(id) && ios_[id].next < ios_[id].pieces) {
        make_chunk(ios_[id], cycle, 0);
        return true;
      }
    }
    if (coin(phase_.fault_rate + 2)) {
      make_idle_chunk();
      return true;
    }
    prune_active();
    if (static_cast<int>(active_.size()) < phase_.max_active && coin(30)) create_io(cycle);
    prune_active();
    if (active_.empty()) {
      if (!create_io(cycle)) return false;
    }
    int id = active_[static_cast<size_t>(pick(static_cast<int>(active_.size())))];
    Io& io = ios_.at(id);
    // One-block middle chunk now and then
    if (last_chunk_io_ >= 0 && last_chunk_io_ != id && coin(25) && ios_.count(last_chunk_io_) &&
        ios_[last_chunk_io_].next < ios_[last_chunk_io_].pieces) {
      xyx_io_ = last_chunk_io_;
      make_chunk(io, cycle, 1);
      return true;
    }
    make_chunk(io, cycle, 0);
    return true;
  }

  void prune_active() {
    active_.erase(std::remove_if(active_.begin(), active_.end(),
                                 [&](int id) {
                                   auto it = ios_.find(id);
                                   return it == ios_.end() || it->second.next >= it->second.pieces;
                                 }),
                  active_.end());
  }

  void make_idle_chunk() {
    int ctx = -1;
    if (num_ctx_ < 256 && coin(30)) {
      ctx = num_ctx_ + pick(256 - num_ctx_);
    } else {
      for (int attempt = 0; attempt < 5 && ctx < 0; attempt++) {
        int candidate = pick(num_ctx_);
        if (!ctx_busy_[candidate]) ctx = candidate;
      }
    }
    if (ctx < 0) return;
    int count = 1 + pick(5);
    bool fail = coin(70);
    int done = 0;
    while (done < count) {
      Group group;
      group.ctx = ctx;
      group.idle = true;
      group.fail = fail;
      group.chunk_first = done == 0;
      group.count = std::min(lanes_ - (lanes_ > 1 && coin(20) ? 1 : 0), count - done);
      group.chunk_last = done + group.count == count;
      for (int l = 0; l < group.count; l++) {
        group.data[l] = random_block();
        group.bytes[l] = coin(90) ? 16 : 1 + pick(15);
        group.piece_fail[l] = coin(10);
        Expected& expect = group.expect[l];
        expect.bytes = group.bytes[l];
        expect.ctx = ctx;
        expect.fail = true;
        expect.chunk_last = group.chunk_last && l == group.count - 1;
      }
      done += group.count;
      pending_.push_back(group);
    }
    stat_idle_++;
    last_chunk_io_ = -1;
  }

  void make_chunk(Io& io, long cycle, int force_count) {
    int left = io.pieces - io.next;
    int count;
    if (force_count) {
      count = force_count;
    } else {
      int kind = pick(100);
      if (kind < 15) count = 1;
      else if (kind < 50) count = 2 + pick(7);
      else if (kind < 85) count = 9 + pick(32);
      else count = 41 + pick(std::max(1, phase_.max_chunk - 40));
    }
    count = std::min(count, left);
    // A victim slot changes between a held block and its tail now and then
    bool split_pair = io.victim_slot >= 0 && io.chunks + 1 == io.action_chunk;
    if (io.steal && !force_count && (split_pair || coin(30))) {
      for (int p = io.next; p < io.pieces; p++) {
        if ((io.j0 + p) % io.unit_blocks == io.steal_m - 1) {
          count = p - io.next + 1;
          break;
        }
      }
    }
    int chunk = io.chunks++;
    size_t chunk_start = pending_.size();
    last_chunk_io_ = io.id;

    Action action;
    if (chunk == 0) {
      action = io.first_action;
    } else if (chunk == io.action_chunk) {
      action = io.action;
      action.wait_outputs = io.generated;
      if (action.kind == ActionKind::kSlot) {
        Slot slot = model_slot_[action.index];
        switch (pick(3)) {
          case 0: slot.closing = true; break;
          case 1: slot.valid = false; slot.closing = false; slot.gen++; break;
          default: slot.gen++; break;
        }
        action.slot = slot;
      } else {
        ScopeEntry entry = model_scope_[action.index];
        if (coin(50)) entry.enable = false;
        else entry.epoch++;
        action.scope = entry;
      }
      apply(action, model_slot_, model_scope_);
    }

    // A chunk that only adds to the carry sends one empty group
    if (chunk > 0 && io.next > 0 && coin(2)) {
      Group group;
      group.ctx = io.ctx;
      group.chunk_first = true;
      group.chunk_last = true;
      group.io = io.id;
      group.unit = io.units[static_cast<size_t>((io.j0 + io.next) / io.unit_blocks)].n;
      group.action = action;
      pending_.push_back(group);
      return;
    }

    int end = io.next + count;
    bool first_group = true;
    while (io.next < end) {
      // One segment runs to the next unit start; a short tail joins the last unit
      int u;
      int seg_end = end;
      if (io.next < io.blocks) {
        u = (io.j0 + io.next) / io.unit_blocks;
        int boundary = (u + 1) * io.unit_blocks - io.j0;
        if (boundary < io.blocks) seg_end = std::min(end, boundary);
      } else {
        u = (io.j0 + io.blocks - 1) / io.unit_blocks;
      }
      Unit& unit = io.units[static_cast<size_t>(u)];
      bool starts_unit = io.next < io.blocks && (io.j0 + io.next) % io.unit_blocks == 0;
      bool segment_fail = io.next >= io.group_fail_from;
      bool first_of_segment = true;
      while (io.next < seg_end) {
        Group group;
        group.ctx = io.ctx;
        group.io = io.id;
        group.unit = unit.n;
        group.fail = segment_fail;
        group.chunk_first = first_group;
        group.io_first = io.next == 0;
        if (first_group) group.action = action;
        if (first_of_segment && starts_unit) {
          group.tq_pop = io.next > 0;
          group.unit_begin = io.next > 0 || coin(50);
        }
        int room = seg_end - io.next;
        group.count = std::min(room, lanes_ > 1 && coin(15) ? 1 : lanes_);
        group.chunk_last = io.next + group.count == end;
        if (group.tq_pop) {
          const Slot& slot = model_slot_[unit.slot];
          Entry entry;
          entry.tweak = Cipher::ecb(slot.k2, slot.key256, Cipher::unit_block(unit.n));
          entry.slot = unit.slot;
          entry.gen = unit.gen;
          entry.key256 = unit.key256;
          entry.fail = unit.entry_fail;
          entry.code = unit.code;
          entry.ctx = io.ctx;
          entry.unit = unit.n;
          entry.avail = cycle + pick(phase_.tweak_delay + 1);
          if (!tweak_queue_.empty()) entry.avail = std::max(entry.avail, tweak_queue_.back().avail);
          tweak_queue_.push_back(entry);
        }
        model_group(io, unit, group);
        io.next += group.count;
        io.generated += group.count;
        for (int l = 0; l < group.count; l++) io.generated += group.tail[l];
        first_group = false;
        first_of_segment = false;
        pending_.push_back(group);
      }
    }

    // The chunk's last piece that reaches egress: a held block at the end
    // passes it to the piece before
    for (size_t g = pending_.size(); g > chunk_start; g--) {
      Group& group = pending_[g - 1];
      int lane = group.count - 1;
      while (lane >= 0 && group.hold[lane]) lane--;
      if (lane >= 0) {
        group.expect[lane].chunk_last = true;
        break;
      }
    }
  }

  // Expected outcome of one group, in stream order
  void model_group(Io& io, const Unit& unit, Group& group) {
    bool pre = io.failed || group.fail;
    bool entry_fail = group.tq_pop && unit.entry_fail;
    bool scope_fail = group.unit_begin && !scope_ok(io.ns, io.epoch);
    bool unit_fail = pre || entry_fail || scope_fail;
    bool running = unit_fail;
    bool sticky = unit_fail;
    bool lane_fail[2] = {false, false};
    bool need_key = false;
    for (int l = 0; l < group.count; l++) {
      int p = io.next + l;
      int position = (io.j0 + p) % io.unit_blocks;
      group.hold[l] = io.steal && position == io.steal_m - 1;
      group.tail[l] = io.steal && position == io.steal_m;
      group.data[l] = random_block();
      group.bytes[l] = 16;
      if (p >= io.blocks) group.bytes[l] = io.tail;
      if (group.tail[l]) group.bytes[l] = io.steal_b;
      group.piece_fail[l] = p == io.piece_fail_at;
      if (group.piece_fail[l]) running = sticky = true;
      lane_fail[l] = running || (group.bytes[l] != 16 && !group.tail[l]);
      need_key = need_key || (!lane_fail[l] && !group.tail[l]);
    }
    bool key_fail = need_key && slot_bad(unit);
    if (key_fail) sticky = true;
    if (!pre && (entry_fail || scope_fail)) {
      group.report = true;
      group.report_code = entry_fail ? unit.code : kErrEpoch;
    } else if (key_fail) {
      group.report = true;
      group.report_code = kErrSlot;
    }
    io.failed = sticky;
    for (int l = 0; l < group.count; l++) {
      int p = io.next + l;
      Expected& expect = group.expect[l];
      expect.io = io.id;
      expect.ctx = io.ctx;
      expect.bytes = group.bytes[l];
      expect.fail = lane_fail[l] || key_fail;
      expect.chunk_last = false;
      expect.hold = group.hold[l];
      expect.tail = group.tail[l];
      if (!expect.fail) {
        int b = (io.j0 + p) % io.unit_blocks;
        group.data[l] = unit.in[static_cast<size_t>(b)];
        expect.data = unit.out[static_cast<size_t>(b)];
      }
      if (expect.hold) io.held_fail = expect.fail;

      // The pair fails as a whole, and its recombined block checks the key
      // again, which fails the rest of the I/O with one report
      if (expect.tail) {
        bool pair_fail = io.held_fail || expect.fail;
        bool key_bad = slot_bad(unit);
        expect.offer_fail = pair_fail;
        expect.offer = pair_fail ? Block{} : unit.offer;
        expect.recomb_fail = pair_fail || key_bad;
        expect.recomb_report = !pair_fail && key_bad;
        expect.recomb_data = expect.recomb_fail ? Block{} : unit.recomb_out;
        expect.pair_group = l > 0;
        expect.pair_chunks = l == 0 && group.chunk_first;
        io.failed = io.failed || expect.recomb_fail;
      }
    }
  }

  const int dut_;
  const int lanes_;
  const int num_ctx_;
  const int num_ns_;
  const bool tweak_slot_;
  const bool decrypt_;
  std::mt19937_64 rng_;
  const Cipher& cipher_;
  Phase phase_{"", 0, 0.0, 0, 0, 0, 8, 0, 64, 3, 30};
  bool stop_ = false;
  std::string error_;
  uint64_t checks_ = 0;

  std::array<Slot, kSlots> model_slot_{};
  std::array<Slot, kSlots> real_slot_{};
  std::array<ScopeEntry, 32> model_scope_{};
  std::array<ScopeEntry, 32> real_scope_{};
  std::vector<bool> ctx_busy_;
  std::vector<bool> slot_busy_;
  std::vector<bool> ns_busy_;

  std::map<int, Io> ios_;
  std::vector<int> active_;
  int next_io_ = 0;
  int last_chunk_io_ = -1;
  int xyx_io_ = -1;

  std::deque<Group> pending_;
  std::deque<Expected> flight_;
  std::deque<std::pair<int, int>> reports_;
  std::deque<Entry> tweak_queue_;
  std::deque<Init> inits_;
  std::deque<TweakRequest> tweak_requests_;
  std::deque<long> credit_due_;
  std::vector<long> tl_count_;
  std::vector<long> slot_count_;
  std::deque<long> slot_due_;
  std::deque<long> bubble_tweak_due_;
  bool slot_now_ = false;
  long stat_bubbles_ = 0;
  long stat_slot_holds_ = 0;

  bool presenting_ = false;
  bool tq_driven_ = false;
  bool tl_driven_ = false;
  bool offer_driven_ = false;
  Offer offer_;
  Offer recomb_held_;
  std::deque<Group> inside_;
  std::deque<Entry> entries_inside_;
  bool tl_last_ = false;
  int steal_waits_ = 0;
  long block_until_ = -1;
  std::vector<long> steal_count_;
  int burst_left_ = 0;
  int credit_ = kEgressDepth;
  int credit_returned_ = 0;
  int held_ = 0;
  bool key_read_ = false;
  int key_slot_ = 0;
  long live_from_ = 0;
  long last_progress_ = 0;
  bool phase_window_ = false;

  long stat_groups_ = 0;
  long stat_pieces_ = 0;
  long stat_failed_ = 0;
  long stat_ios_ = 0;
  long stat_reports_ = 0;
  long stat_tweaks_ = 0;
  long stat_idle_ = 0;
  long stat_window_cycles_ = 0;
  long stat_window_groups_ = 0;
  long stat_window_pieces_ = 0;
  long stat_back_to_back_ = 0;
  long stat_one_between_ = 0;
  long stat_two_between_ = 0;
  long stat_actions_ = 0;
  long stat_credit_stalls_ = 0;
  long stat_tweak_stalls_ = 0;
  long stat_delayed_ = 0;
  long stat_holds_ = 0;
  long stat_tails_ = 0;
  long stat_pair_group_ = 0;
  long stat_pair_chunks_ = 0;
  long stat_recombs_ = 0;
  long stat_recomb_failed_ = 0;
  long stat_recomb_key_fail_ = 0;
  long stat_tweak_meets_recomb_ = 0;
  std::array<long, 32> stat_codes_{};
  std::array<long, 256> last_close_{};
};

// ---------------------------------------------------------------------------
// Run: phases of traffic with two resets in the middle, then a drain

inline int run(int argc, char** argv, bool decrypt, const char* name) {
  Verilated::commandArgs(argc, argv);
  sj_unit::report_assertions();
  uint64_t seed = 1;
  const char* match = Verilated::commandArgsPlusMatch("seq_seed=");
  if (match && *match) seed = std::strtoull(match + std::strlen("+seq_seed="), nullptr, 10);

  Cipher cipher;
  Vtb_seq top;
  std::vector<Env> envs;
  for (int d = 0; d < kDuts; d++)
    envs.emplace_back(d, decrypt, seed * 7919 + 17 * d + decrypt, cipher);

  // name, cycles, bubble, credit delay, hold, tweak delay, active, contexts,
  // largest chunk, fault rate, tweak slot rate
  const Phase phases[] = {
      {"full rate", 6000, 0.0, 0, 0, 0, 6, 0, 256, 0, 0},
      {"random", 50000, 0.1, 12, 2, 30, 8, 0, 256, 3, 30},
      {"few contexts", 30000, 0.05, 4, 1, 10, 3, 3, 12, 3, 30},
      {"tweak starved", 15000, 0.0, 2, 0, 120, 6, 0, 64, 2, 30},
      {"backpressure", 20000, 0.2, 60, 10, 30, 8, 0, 128, 4, 60},
      {"tweak slot bursts", 15000, 0.0, 3, 0, 10, 6, 8, 40, 2, 200},
  };
  const long reset_at[] = {33000, 95000};
  const int reset_length[] = {3, 1};

  sj_unit::power_up(top);

  long cycle = 0;
  long reset_until = 4;
  for (auto& env : envs) env.set_live_from(reset_until + 1);
  auto step = [&](bool in_reset) -> bool {
    top.rst_n = in_reset ? 0 : 1;
    for (auto& env : envs) env.drive(top, cycle, in_reset);
    sj_unit::clock_low(top);
    for (auto& env : envs) {
      if (!env.sample(top, cycle, in_reset)) {
        std::printf("FAIL %s: %s\n", name, env.error().c_str());
        return false;
      }
    }
    if (!sj_unit::clock_high(top)) {
      std::printf("FAIL %s: assertion failed in cycle %ld\n", name, cycle);
      return false;
    }
    for (auto& env : envs) env.commit();
    cycle++;
    return true;
  };

  long phase_end = 0;
  size_t reset_index = 0;
  for (const Phase& phase : phases) {
    for (auto& env : envs) {
      env.set_phase(phase);
      env.set_window(phase.bubble == 0.0 && phase.credit_delay == 0);
    }
    phase_end += phase.cycles;
    while (cycle < phase_end) {
      if (reset_index < std::size(reset_at) && cycle == reset_at[reset_index]) {
        reset_until = cycle + reset_length[reset_index];
        reset_index++;
        for (auto& env : envs) {
          env.reset();
          env.set_live_from(reset_until + 1);
        }
      }
      if (!step(cycle < reset_until)) return 1;
    }
  }

  // Drain
  for (auto& env : envs) {
    env.stop_generating(true);
    env.set_window(false);
  }
  long drain_start = cycle;
  while (true) {
    bool all_idle = true;
    for (auto& env : envs) all_idle = all_idle && env.idle();
    if (all_idle) break;
    if (cycle - drain_start > 20000) {
      std::printf("FAIL %s: no progress while draining\n", name);
      return 1;
    }
    if (!step(false)) return 1;
  }
  for (int i = 0; i < 200; i++)
    if (!step(false)) return 1;

  uint64_t checks = 0;
  for (auto& env : envs) {
    env.print_stats();
    checks += env.checks();
  }
  for (auto& env : envs) {
    std::string missing = env.missing_cases();
    if (!missing.empty()) {
      std::printf("FAIL %s: dut %d: %s\n", name, env.dut(), missing.c_str());
      return 1;
    }
  }
  std::printf("PASS %s (%llu checks, %ld cycles)\n", name, static_cast<unsigned long long>(checks),
              cycle);
  return 0;
}

}  // namespace seq_tb
