// Tweak generator unit test: unit and first tweaks against OpenSSL, grant order, reservations, failures and their reports
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "../scope/scope_model.h"
#include "Vsj_tweak_tb.h"
#include "verilated.h"
#include "sj_tweak_ref.h"
#include "sj_unit_fail.h"

namespace {

using scope::Model;
using scope::Resolution;
using scope::Stage;
using Block = std::array<uint8_t, 16>;

constexpr int kNumSlots = 32;
constexpr int kNumNs = 8;
constexpr int kNumCtx = 64;
constexpr int kQueueDepth = 8;
constexpr int kFirstDepth = 4;
constexpr int kRequesters = 3;
constexpr int kIntake = 2;

// Cycles after the grant: the write port bubble is asked for, the resolver
// takes the request after the wait for that bubble, the K_T read is presented
// from the registered scope response, the job enters the lane, and the result
// is at the head of an empty queue. The lane issue follows the bubble at the
// port, a cycle after the request, by the 8 cycles of the write port's path
// to the lane.
constexpr uint64_t kBubbleCycle = 1;
constexpr uint64_t kSlotDelay = 2;
constexpr uint64_t kScopeCycle = 1 + kSlotDelay;
constexpr uint64_t kKeyCycle = kScopeCycle + 4 + 1;
constexpr uint64_t kLaneCycle = kKeyCycle + 2;
constexpr uint64_t kVisibleCycle = kLaneCycle + 28 + 1;
static_assert(kLaneCycle == kBubbleCycle + 1 + 8, "the lane issue must meet the write port's bubble");

// The jump returns 3 + 5 * popcount(j) cycles after it takes the queue head,
// and takes the next head in the cycle after the record skid takes its result.
// A record is written at the earliest in the cycle after it enters the skid,
// and setup done follows the write by one cycle.
constexpr uint64_t kRecordCycles = 2;
constexpr uint32_t kMaxBlock = (1u << 20) - 1;
constexpr uint64_t kJumpRequired = 200;
uint64_t jump_cycles(uint32_t block) { return 3 + 5 * uint64_t(__builtin_popcount(block)); }

// Records with a starting block up to this are also checked against OpenSSL XTS
constexpr uint32_t kXtsMaxBlock = 255;

constexpr uint64_t kCycleLimit = 600000;
constexpr uint64_t kStallLimit = 2000;

using sj_tweak_ref::aes_ecb;
using sj_unit::fail;
using sj_unit::ull;


// Bit fields of a wide port, bit 0 of word 0 first
uint64_t get_bits(const EData* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

void set_bits(EData* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    words[bit / 32] = ((value >> i) & 1) ? (words[bit / 32] | mask) : (words[bit / 32] & ~mask);
  }
}

Block get_block(const EData* words, int lsb) {
  Block block;
  for (int i = 0; i < 16; ++i) block[i] = static_cast<uint8_t>(get_bits(words, lsb + 8 * i, 8));
  return block;
}

Block unit_iv(uint64_t unit) {
  Block iv{};
  for (int i = 0; i < 8; ++i) iv[i] = static_cast<uint8_t>(unit >> (8 * i));
  return iv;
}

// E_KT(N): AES-ECB of N as 16 little-endian bytes
Block encrypt_unit(const uint8_t* key, bool key256, uint64_t unit) { return aes_ecb(key, key256, unit_iv(unit)); }

// Multiplication by alpha: the little-endian 128-bit value shifted left by
// one, with 0x87 folded into byte 0 when bit 127 falls out
Block xts_double(const Block& in) {
  Block out;
  uint8_t carry = 0;
  for (int i = 0; i < 16; ++i) {
    out[i] = static_cast<uint8_t>((in[i] << 1) | carry);
    carry = in[i] >> 7;
  }
  if (carry) out[0] ^= 0x87;
  return out;
}

Block jump_by_doubling(Block tweak, uint32_t block) {
  for (uint32_t i = 0; i < block; ++i) tweak = xts_double(tweak);
  return tweak;
}

// Block j of an all-zero unit under XTS with data key K and tweak key K_T,
// computed by OpenSSL over the whole unit up to that block
Block xts_zero_block(const uint8_t* data_key, const uint8_t* tweak_key, bool key256, uint64_t unit, uint32_t block) {
  const int half = key256 ? 32 : 16;
  uint8_t keys[64];
  std::memcpy(keys, data_key, half);
  std::memcpy(keys + half, tweak_key, half);
  return sj_tweak_ref::xts_zero_block(keys, key256, unit_iv(unit), block);
}

struct Slot {
  bool valid = false;
  bool closing = false;
  bool key256 = false;
  uint16_t gen = 0;
  uint8_t key[32] = {};
};

struct Request {
  bool first = false;
  int dir = 0;
  int ctx = 0;
  int ns = 0;
  uint16_t epoch = 0;
  uint64_t unit = 0;
  uint32_t block = 0;
  uint32_t unit_blocks = 0;
  bool fail = false;
};

struct Job {
  Request req;
  int requester = 0;
  uint64_t grant = 0;
  Resolution scope;
};

struct Result {
  Job job;
  uint64_t visible = 0;
  bool fail = false;
  int code = 0;
  Block tweak{};
  uint32_t slot = 0;
  uint16_t gen = 0;
  bool key256 = false;
  uint8_t key[32] = {};
  bool at_head = false;
  // First tweaks: the record's tweak, and when the jump's result is due
  bool jumped = false;
  Block record{};
  uint64_t jump_done = 0;
  mutable bool xts_done = false;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : context_(context), top_(new Vsj_tweak_tb(context)), model_(kNumSlots, kNumNs), rng_(7) {
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
  }

  Vsj_tweak_tb* top() { return top_.get(); }
  Model& model() { return model_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t checks() const { return checks_; }

  uint64_t below(uint64_t bound) { return bound ? rng_() % bound : 0; }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  // Traffic knobs
  double request_rate[kRequesters] = {0, 0, 0};
  double pop_rate[2] = {0.5, 0.5};
  double init_rate[2] = {0.5, 0.5};
  double data_rate = 0.3;
  double fail_rate = 0.05;
  double stale_rate = 0.05;
  double slot_change_rate = 0.0;
  double command_rate = 0.0;

  // Counters for the summary
  uint64_t entries_checked[2] = {0, 0};
  uint64_t records_checked = 0;
  uint64_t reports_checked = 0;
  uint64_t code_seen[32] = {};
  uint64_t prefail_seen = 0;
  uint64_t grants[kRequesters] = {0, 0, 0};
  uint64_t blocked_cycles[kRequesters] = {0, 0, 0};
  uint64_t skid_waits[kRequesters] = {0, 0, 0};
  uint64_t record_skid_full = 0;
  uint64_t lane_slots = 0;
  uint64_t min_latency = ~uint64_t(0);
  uint64_t max_latency = 0;
  uint64_t jumps = 0;
  uint64_t jumps_top = 0;
  uint64_t jumps_last_block = 0;
  uint64_t xts_checked = 0;
  uint64_t direct_after_jump = 0;
  uint64_t failed_with_block = 0;
  uint64_t longest_jump_wait = 0;
  // Intake grant to setup done for j = 2^20 - 1 while the sequencers take
  // every record at once
  uint64_t setup_top_max = 0;
  uint64_t setup_top_min = ~uint64_t(0);
  uint64_t setup_top_count = 0;

  // Intake requests that replace the random ones while any are left
  std::deque<Request> forced_intake;

  void reset(int cycles) {
    top_->rst_n = 0;
    for (int i = 0; i < kRequesters; ++i) valid_[i] = false;
    write_inputs();
    top_->eval();
    for (int i = 0; i < cycles; ++i) {
      top_->clk = 0;
      top_->eval();
      if (top_->tq_valid || top_->init_valid || top_->km_rd || top_->busy || top_->done || top_->setup_done ||
          top_->lane_tweak || top_->bubble || top_->err_valid) {
        fail("outputs active in reset");
      }
      // The request skids are empty in reset, so every ready is high
      if (top_->req_ready != 7) fail("request skids not empty in reset");
      top_->clk = 1;
      top_->eval();
      ++cycle_;
    }
    top_->clk = 0;
    top_->rst_n = 1;
    jobs_.clear();
    bubbles_ = 0;
    for (auto& queue : queues_) queue.clear();
    firsts_.clear();
    records_.clear();
    forced_intake.clear();
    for (int i = 0; i < kRequesters; ++i) held_[i] = false;
    written_last_ = false;
    report_last_ = false;
    jump_busy_ = false;
    jump_idle_ = 0;
    for (int i = 0; i < kRequesters; ++i) reserved_[i] = 0;
    priority_ = 0;
    command_pending_ = false;
    command_strobe_ = false;
    model_.reset();
    last_progress_ = cycle_;
    top_->eval();
  }

  void tick() {
    if (cycle_ >= kCycleLimit) {
      fail("cycle limit reached with %zu jobs, %zu/%zu/%zu results, requests %d%d%d, command %d", jobs_.size(),
           queues_[0].size(), queues_[1].size(), firsts_.size(), valid_[0], valid_[1], valid_[2], command_pending_);
    }
    if (cycle_ - last_progress_ > kStallLimit && work_left()) fail("no progress for %llu cycles", ull(kStallLimit));
    drive();
    write_inputs();
    top_->clk = 0;
    top_->eval();
    sample();
    top_->clk = 1;
    top_->eval();
    if (context_->gotError()) fail("assertion failed (cycle %llu)", ull(cycle_));
    ++cycle_;
  }

  bool work_left() const {
    bool queued = !queues_[0].empty() || !queues_[1].empty() || !firsts_.empty() || jump_busy_ || !records_.empty();
    bool popping = (pop_rate[0] > 0 || queues_[0].empty()) && (pop_rate[1] > 0 || queues_[1].empty()) &&
                   (init_rate[0] > 0 || init_rate[1] > 0 || (firsts_.empty() && !jump_busy_ && records_.empty()));
    return (queued || !jobs_.empty()) && popping;
  }

  bool idle() const {
    return jobs_.empty() && queues_[0].empty() && queues_[1].empty() && firsts_.empty() && !jump_busy_ &&
           records_.empty() && !written_last_ && !command_pending_ && !valid_[0] && !valid_[1] && !valid_[2] &&
           !held_[0] && !held_[1] && !held_[2] && forced_intake.empty();
  }

  void stop_requests() {
    for (double& rate : request_rate) rate = 0.0;
  }

  void drain() {
    stop_requests();
    command_rate = 0.0;
    pop_rate[0] = pop_rate[1] = 0.6;
    init_rate[0] = init_rate[1] = 0.6;
    while (!idle()) tick();
  }

  // Slots
  void fill_slots() {
    for (int s = 0; s < kNumSlots; ++s) load_slot(s);
  }

  void make_usable(int s) {
    load_slot(s);
    slots_[s].valid = true;
    slots_[s].closing = false;
  }

  // A healthy first request of namespace ns starting at block j
  Request first_request(int ns, uint32_t block) {
    Request r;
    r.first = true;
    r.dir = static_cast<int>(below(2));
    r.ctx = static_cast<int>(below(kNumCtx));
    r.ns = ns;
    scope::Entry e = model_.entry(ns);
    r.epoch = e.epoch;
    r.unit = e.stage.first + below(e.stage.last - e.stage.first + 1);
    r.unit_blocks = e.stage.unit_bytes / 16;
    r.block = block;
    return r;
  }

  uint64_t records() const { return records_checked; }

  void load_slot(int s) {
    Slot& slot = slots_[s];
    slot.valid = chance(0.9);
    slot.closing = chance(0.1);
    slot.key256 = chance(0.5);
    slot.gen = static_cast<uint16_t>(rng_());
    for (uint8_t& byte : slot.key) byte = static_cast<uint8_t>(rng_());
  }

  // Blocking namespace command while nothing else runs a command
  int command(bool disable, int ns, const Stage& s) {
    while (command_pending_ || top_->busy) tick();
    start_command(disable, ns, s);
    while (command_pending_) tick();
    return last_result_;
  }

  Stage random_valid_stage() {
    for (;;) {
      Stage s;
      s.rotate = chance(0.5);
      s.limit44 = chance(0.5);
      s.unit_bytes = 16 * static_cast<uint32_t>(1 + below(chance(0.5) ? 256 : 4096));
      // The largest unit, whose blocks take every value of j
      if (chance(0.2)) s.unit_bytes = 1u << 24;
      s.base = static_cast<uint32_t>(below(kNumSlots));
      s.modulus_m1 = static_cast<uint32_t>(below(16));
      s.shift = static_cast<uint32_t>(below(40));
      switch (below(3)) {
        case 0: s.first = below(100000); break;
        case 1: s.first = ~uint64_t(0) - below(uint64_t(1) << 30); break;
        default: s.first = rng_() >> below(64); break;
      }
      s.last = s.first + (rng_() >> (16 + below(48)));
      if (s.last < s.first) s.last = ~uint64_t(0);
      Model blank(kNumSlots, kNumNs);
      if (blank.check_commit(0, s) == scope::kCommitOk) return s;
    }
  }

 private:
  // The command is presented for one cycle by the next drive()
  void start_command(bool disable, int ns, const Stage& s) {
    command_strobe_ = true;
    top_->cmd_ns = ns;
    top_->stage_rotate = s.rotate;
    top_->stage_limit44 = s.limit44;
    top_->stage_base = s.base;
    top_->stage_modulus_m1 = s.modulus_m1;
    top_->stage_shift = s.shift;
    top_->stage_unit_bytes = s.unit_bytes;
    top_->stage_first = s.first;
    top_->stage_last = s.last;
    pending_disable_ = disable;
    pending_ns_ = ns;
    pending_stage_ = s;
    pending_expected_ = disable ? model_.check_disable(ns) : model_.check_commit(ns, s);
    command_pending_ = true;
  }

  Request random_request(int requester) {
    Request r;
    r.first = requester == kIntake;
    r.dir = requester == kIntake ? static_cast<int>(below(2)) : requester;
    r.ctx = static_cast<int>(below(kNumCtx));
    r.ns = chance(0.9) ? static_cast<int>(below(kNumNs)) : static_cast<int>(below(32));
    scope::Entry e = model_.entry(r.ns);
    r.epoch = e.epoch;
    if (chance(stale_rate)) r.epoch = static_cast<uint16_t>(r.epoch + (chance(0.5) ? 1 : -1));
    const Stage& s = e.stage;
    switch (below(10)) {
      case 0: r.unit = s.first; break;
      case 1: r.unit = s.last; break;
      case 2: r.unit = chance(stale_rate * 4) ? s.first - 1 : s.first; break;
      case 3: r.unit = chance(stale_rate * 4) ? s.last + 1 : s.last; break;
      case 4: r.unit = chance(stale_rate) ? rng_() : s.first; break;
      default: {
        scope::u128 span = scope::u128(s.last) - s.first + 1;
        r.unit = static_cast<uint64_t>(s.first + (((scope::u128(rng_()) << 64) | rng_()) % span));
        break;
      }
    }
    r.fail = chance(fail_rate);
    r.unit_blocks = s.unit_bytes / 16;
    if (r.first && !r.fail) {
      r.block = random_block(r.unit_blocks);
    } else if (chance(0.3)) {
      // A block on a failed first request or a unit request is ignored
      r.block = static_cast<uint32_t>(1 + below(kMaxBlock));
    }
    return r;
  }

  // Starting block inside a unit of the given number of blocks
  uint32_t random_block(uint32_t blocks) {
    if (blocks <= 1 || chance(0.3)) return 0;
    const uint32_t last = blocks - 1;
    switch (below(4)) {
      case 0: return static_cast<uint32_t>(1 + below(std::min<uint32_t>(last, 64)));
      case 1: return last - static_cast<uint32_t>(below(std::min<uint32_t>(last, 2)));
      default: return static_cast<uint32_t>(1 + below(last));
    }
  }

  void drive() {
    // Requesters hold a request until it is taken
    for (int i = 0; i < kRequesters; ++i) {
      if (!valid_[i] && i == kIntake && !forced_intake.empty()) {
        pending_req_[i] = forced_intake.front();
        forced_intake.pop_front();
        valid_[i] = true;
      } else if (!valid_[i] && chance(request_rate[i])) {
        pending_req_[i] = random_request(i);
        valid_[i] = true;
      }
    }

    if (command_rate > 0.0 && !command_pending_ && !top_->busy && chance(command_rate)) {
      int ns = static_cast<int>(below(kNumNs));
      if (model_.entry(ns).enable) {
        start_command(true, ns, Stage{});
      } else {
        start_command(false, ns, random_valid_stage());
      }
    }
    top_->commit = command_strobe_ && !pending_disable_;
    top_->cmd_disable = command_strobe_ && pending_disable_;
    command_strobe_ = false;

    if (slot_change_rate > 0.0 && chance(slot_change_rate)) {
      int s = static_cast<int>(below(kNumSlots));
      if (chance(0.3)) {
        slots_[s].closing = true;
      } else if (chance(0.3)) {
        slots_[s].valid = false;
        slots_[s].closing = false;
      } else {
        load_slot(s);
      }
    }

    for (int d = 0; d < 2; ++d) {
      tq_ready_[d] = chance(pop_rate[d]);
      init_ready_[d] = chance(init_rate[d]);
    }
    data_valid_ = chance(data_rate);
  }

  void write_inputs() {
    Vsj_tweak_tb* t = top_.get();
    uint32_t valid = 0, first = 0, dir = 0, fail_bits = 0, ctx = 0, ns = 0;
    uint64_t epoch = 0, block = 0;
    for (int i = 0; i < kRequesters; ++i) {
      const Request& r = pending_req_[i];
      valid |= uint32_t(valid_[i]) << i;
      first |= uint32_t(r.first) << i;
      dir |= uint32_t(r.dir) << i;
      fail_bits |= uint32_t(r.fail) << i;
      ctx |= uint32_t(r.ctx) << (8 * i);
      ns |= uint32_t(r.ns & 31) << (5 * i);
      epoch |= uint64_t(r.epoch) << (16 * i);
      block |= uint64_t(r.block) << (20 * i);
      set_bits(t->req_unit.data(), 64 * i, 64, r.unit);
    }
    t->req_valid = valid;
    t->req_first = first;
    t->req_dir = dir;
    t->req_fail = fail_bits;
    t->req_ctx = ctx;
    t->req_ns = ns;
    t->req_epoch = epoch;
    t->req_block = block;

    t->tq_ready = tq_ready_[0] | (tq_ready_[1] << 1);
    t->init_ready = init_ready_[0] | (init_ready_[1] << 1);
    t->data_valid = data_valid_;
    for (int w = 0; w < 4; ++w) t->data_block[w] = static_cast<uint32_t>(rng_());

    // K_T answer for last cycle's read, noise otherwise
    t->key_valid = key_next_.valid;
    t->key_closing = key_next_.closing;
    t->key_key256 = key_next_.key256;
    t->key_gen = key_next_.gen;
    for (int w = 0; w < 8; ++w) {
      uint32_t word = 0;
      for (int b = 0; b < 4; ++b) word |= uint32_t(key_next_.key[4 * w + b]) << (8 * b);
      t->key_value[w] = word;
    }
  }

  void sample() {
    Vsj_tweak_tb* t = top_.get();
    const uint64_t cycle = cycle_;
    ++checks_;
    if (t->mismatch) fail("the large-build generator disagrees (cycle %llu)", ull(cycle));

    // Namespace command end
    if (t->done) {
      if (!command_pending_) fail("namespace command done without a command");
      if (t->result != pending_expected_) {
        fail("namespace %s of ns %d gave %d, expected %d", pending_disable_ ? "disable" : "commit", pending_ns_,
             t->result, pending_expected_);
      }
      if (pending_expected_ == scope::kCommitOk) {
        if (pending_disable_) {
          model_.disable(pending_ns_);
        } else {
          model_.commit(pending_ns_, pending_stage_);
        }
      }
      last_result_ = t->result;
      command_pending_ = false;
    }

    // Each requester's ready is the empty flag of its skid. The grant goes
    // round robin over the skid entries and the requests that pass an empty
    // skid, among those whose queue has an unreserved entry. A request taken
    // and not granted waits in its skid.
    uint32_t ready_want = 0;
    bool offered[kRequesters];
    Request offer[kRequesters];
    for (int i = 0; i < kRequesters; ++i) {
      ready_want |= uint32_t(!held_[i]) << i;
      offered[i] = held_[i] || valid_[i];
      offer[i] = held_[i] ? held_req_[i] : pending_req_[i];
    }
    if (t->req_ready != ready_want) {
      fail("request ready %x, expected %x (valid %x, cycle %llu)", t->req_ready, ready_want, t->req_valid,
           ull(cycle));
    }
    int expected_grant = -1;
    for (int offset = 0; offset < kRequesters; ++offset) {
      int i = (priority_ + offset) % kRequesters;
      int depth = i == kIntake ? kFirstDepth : kQueueDepth;
      if (offered[i] && reserved_[i] < depth) {
        expected_grant = i;
        break;
      }
    }
    for (int i = 0; i < kRequesters; ++i) {
      int depth = i == kIntake ? kFirstDepth : kQueueDepth;
      if (offered[i] && reserved_[i] >= depth) ++blocked_cycles[i];
    }
    if (expected_grant >= 0) {
      Job job;
      job.req = offer[expected_grant];
      job.requester = expected_grant;
      job.grant = cycle;
      jobs_.push_back(job);
      ++reserved_[expected_grant];
      ++grants[expected_grant];
      priority_ = (expected_grant + 1) % kRequesters;
    }
    for (int i = 0; i < kRequesters; ++i) {
      if (held_[i]) {
        held_[i] = i != expected_grant;
      } else if (valid_[i]) {
        held_[i] = i != expected_grant;
        held_req_[i] = pending_req_[i];
        valid_[i] = false;
        skid_waits[i] += held_[i];
      }
    }

    // Resolution uses the namespace table of the cycle the resolver takes the
    // request
    for (Job& job : jobs_) {
      if (job.grant + kScopeCycle == cycle && !job.req.fail) {
        job.scope = model_.resolve(job.req.ns, job.req.epoch, job.req.unit);
      }
    }

    // A bubble for every job that is not failed on arrival, and a tweak
    // encryption in the write lane only where a bubble was asked for
    bool bubble_expected = false;
    for (const Job& job : jobs_) {
      if (job.grant + kBubbleCycle == cycle && !job.req.fail) bubble_expected = true;
    }
    if (t->bubble != bubble_expected) {
      fail("write port bubble %d, expected %d (cycle %llu)", t->bubble, bubble_expected, ull(cycle));
    }
    bubbles_ = (bubbles_ << 1) | uint64_t(t->bubble);
    if (t->lane_tweak && !((bubbles_ >> (kLaneCycle - kBubbleCycle)) & 1)) {
      fail("tweak encryption in the write lane without its bubble (cycle %llu)", ull(cycle));
    }

    // K_T read
    bool read_expected = false;
    key_next_ = noise_key();
    if (!jobs_.empty() && jobs_.front().grant + kKeyCycle == cycle) {
      Job job = jobs_.front();
      jobs_.pop_front();
      Result result;
      result.job = job;
      result.visible = job.grant + kVisibleCycle;
      if (job.req.fail) {
        result.fail = true;
        result.code = scope::kErrNone;
        ++prefail_seen;
      } else if (job.scope.fail) {
        result.fail = true;
        result.code = job.scope.code;
      } else {
        read_expected = true;
        if (!t->km_rd || t->km_slot != job.scope.slot) {
          fail("K_T read %d of slot %u, expected slot %u (cycle %llu)", t->km_rd, t->km_slot, job.scope.slot,
               ull(cycle));
        }
        const Slot& slot = slots_[job.scope.slot];
        key_next_ = slot;
        result.slot = job.scope.slot;
        result.gen = slot.gen;
        result.key256 = slot.key256;
        std::memcpy(result.key, slot.key, sizeof result.key);
        if (!slot.valid || slot.closing) {
          result.fail = true;
          result.code = scope::kErrSlot;
        } else {
          result.tweak = encrypt_unit(slot.key, slot.key256, job.req.unit);
          ++lane_slots;
        }
      }
      if (!result.fail || !job.req.fail) ++code_seen[result.code];
      if (job.requester == kIntake) {
        result.jumped = !result.fail && job.req.block != 0;
        result.record = result.jumped ? jump_by_doubling(result.tweak, job.req.block) : result.tweak;
        if (result.fail && job.req.block != 0) ++failed_with_block;
        firsts_.push_back(result);
      } else {
        queues_[job.requester].push_back(result);
      }
    }
    for (const Job& job : jobs_) {
      if (job.grant + kKeyCycle < cycle) fail("job lost in the model");
    }
    if (t->km_rd && !read_expected) fail("K_T read without a request (cycle %llu)", ull(cycle));

    // Tweak queues
    for (int d = 0; d < 2; ++d) {
      bool due = !queues_[d].empty() && queues_[d].front().visible <= cycle;
      bool valid = (t->tq_valid >> d) & 1;
      if (valid != due) fail("tweak queue %d valid %d, expected %d (cycle %llu)", d, valid, due, ull(cycle));
      if (!due) continue;
      Result& r = queues_[d].front();
      at_head(r);
      check_entry(d, r);
      if (tq_ready_[d]) {
        latency(r);
        --reserved_[d];
        ++entries_checked[d];
        queues_[d].pop_front();
        last_progress_ = cycle;
      }
    }

    // Setup done and the error report of last cycle's write
    if (t->setup_done != written_last_) {
      fail("setup done %d, expected %d (cycle %llu)", t->setup_done, written_last_, ull(cycle));
    }
    if (written_last_ && t->setup_ctx != uint32_t(setup_ctx_last_)) {
      fail("setup done for ctx %u, expected %d", t->setup_ctx, setup_ctx_last_);
    }
    // A first tweak that failed on its scope or slot reports in the cycle
    // after its record is written. A request that arrived failed was
    // reported by intake and reports nothing here.
    if (t->err_valid != report_last_) {
      fail("error report valid %d, expected %d (cycle %llu)", t->err_valid, report_last_, ull(cycle));
    }
    if (report_last_) {
      ++checks_;
      ++reports_checked;
      if (t->err_ctx != uint32_t(report_.job.req.ctx) || t->err_code != uint32_t(report_.code)) {
        fail("error report for ctx %u code %u, expected ctx %d code %d (cycle %llu)", t->err_ctx, t->err_code,
             report_.job.req.ctx, report_.code, ull(cycle));
      }
    }

    // First tweaks into the record skid, from the jump when it has a result,
    // else from the queue head while the jump is idle. A head with j above 0
    // that finds the jump idle enters it. The skid takes a record while it
    // holds fewer than two.
    const bool skid_ready = records_.size() < 2;
    const Result* offered_record = nullptr;
    bool from_jump = false;
    if (!firsts_.empty() && firsts_.front().visible <= cycle) at_head(firsts_.front());
    if (jump_busy_) {
      if (jump_.jump_done <= cycle) {
        offered_record = &jump_;
        from_jump = true;
      }
    } else if (!firsts_.empty() && firsts_.front().visible <= cycle && cycle >= jump_idle_) {
      Result& head = firsts_.front();
      if (head.jumped) {
        jump_ = head;
        jump_.jump_done = cycle + jump_cycles(head.job.req.block);
        jump_busy_ = true;
        firsts_.pop_front();
        last_progress_ = cycle;
      } else if (skid_ready) {
        offered_record = &head;
      }
    }

    // Record write from the skid head
    const Result* record = records_.empty() ? nullptr : &records_.front();
    uint32_t init_want = record ? 1u << record->job.req.dir : 0;
    if (t->init_valid != init_want) {
      fail("record write valid %x, expected %x (cycle %llu)", t->init_valid, init_want, ull(cycle));
    }
    bool written = record && init_ready_[record->job.req.dir];
    written_last_ = written;
    report_last_ = written && record->fail && !record->job.req.fail;
    if (record) {
      check_record(*record);
      if (written) {
        setup_ctx_last_ = record->job.req.ctx;
        report_ = *record;
        latency(*record);
        record_written(*record, record->jumped);
        --reserved_[kIntake];
        ++records_checked;
        records_.pop_front();
        last_progress_ = cycle;
      }
    }

    if (jump_busy_ && jump_.jump_done <= cycle && !skid_ready) ++record_skid_full;
    if (offered_record && skid_ready) {
      records_.push_back(*offered_record);
      if (from_jump) {
        jump_busy_ = false;
        jump_idle_ = cycle + 1;
        last_jump_taken_ = cycle;
      } else {
        if (last_jump_taken_ + 1 == cycle) ++direct_after_jump;
        firsts_.pop_front();
      }
      last_progress_ = cycle;
    }

    if (t->lane_tweak) last_progress_ = cycle;
  }

  Slot noise_key() {
    Slot slot;
    slot.valid = chance(0.5);
    slot.closing = chance(0.5);
    slot.key256 = chance(0.5);
    slot.gen = static_cast<uint16_t>(rng_());
    for (uint8_t& byte : slot.key) byte = static_cast<uint8_t>(rng_());
    return slot;
  }

  // Grant to the first cycle at the head of the queue, and grant to the pop
  void at_head(Result& r) {
    if (r.at_head) return;
    r.at_head = true;
    min_latency = std::min(min_latency, cycle_ - r.job.grant);
  }

  void latency(const Result& r) { max_latency = std::max(max_latency, cycle_ - r.job.grant); }

  void record_written(const Result& r, bool from_jump) {
    const uint32_t block = r.job.req.block;
    if (from_jump) {
      ++jumps;
      jumps_top += block == kMaxBlock;
      jumps_last_block += r.job.req.unit_blocks == block + 1;
      longest_jump_wait = std::max(longest_jump_wait, cycle_ - r.jump_done + jump_cycles(block));
    }
    if (from_jump && block == kMaxBlock && init_rate[0] >= 1.0 && init_rate[1] >= 1.0) {
      // Setup done follows the write by one cycle
      uint64_t setup = cycle_ + 1 - r.job.grant;
      setup_top_max = std::max(setup_top_max, setup);
      setup_top_min = std::min(setup_top_min, setup);
      ++setup_top_count;
    }
  }

  void check_entry(int d, const Result& r) {
    Vsj_tweak_tb* t = top_.get();
    ++checks_;
    Block tweak = get_block(t->tq_tweak.data(), 128 * d);
    uint32_t slot = (t->tq_slot >> (8 * d)) & 0xff;
    uint32_t gen = (t->tq_gen >> (16 * d)) & 0xffff;
    bool key256 = (t->tq_key256 >> d) & 1;
    bool failed = (t->tq_fail >> d) & 1;
    uint32_t code = (t->tq_code >> (5 * d)) & 31;
    uint32_t ctx = (t->tq_ctx >> (8 * d)) & 0xff;
    uint64_t unit = get_bits(t->tq_unit.data(), 64 * d, 64);
    Block zero{};
    bool ok = failed == r.fail && code == uint32_t(r.code) && ctx == uint32_t(r.job.req.ctx) &&
              unit == r.job.req.unit && tweak == (r.fail ? zero : r.tweak);
    if (!r.fail) ok = ok && slot == r.slot && gen == r.gen && key256 == r.key256;
    if (!ok) {
      fail("queue %d entry ctx %u N %llx fail %d code %u slot %u gen %u key256 %d tweak %02x%02x.., expected ctx %d "
           "N %llx fail %d code %d slot %u gen %u key256 %d tweak %02x%02x..",
           d, ctx, ull(unit), failed, code, slot, gen, key256, tweak[0], tweak[1], r.job.req.ctx, ull(r.job.req.unit),
           r.fail, r.code, r.slot, r.gen, r.key256, r.tweak[0], r.tweak[1]);
    }
  }

  void check_record(const Result& r) {
    Vsj_tweak_tb* t = top_.get();
    ++checks_;
    Block tweak = get_block(t->init_tweak.data(), 0);
    Block zero{};
    bool ok = t->init_ctx == uint32_t(r.job.req.ctx) && t->init_failed == r.fail &&
              t->init_ns == uint32_t(r.job.req.ns & 31) && t->init_epoch == r.job.req.epoch &&
              tweak == (r.fail ? zero : r.record);
    if (ok && !r.fail && r.job.req.block <= kXtsMaxBlock && !r.xts_done) {
      // C_j = E_K(T_j) xor T_j for a zero block, with T_j the record's tweak
      uint8_t data_key[32];
      for (int i = 0; i < 32; ++i) data_key[i] = static_cast<uint8_t>(r.key[i] ^ 0xa5 ^ i);
      Block expected = xts_zero_block(data_key, r.key, r.key256, r.job.req.unit, r.job.req.block);
      Block got = aes_ecb(data_key, r.key256, tweak);
      for (int i = 0; i < 16; ++i) got[i] ^= tweak[i];
      if (got != expected) {
        fail("record for ctx %d N %llx j %u disagrees with OpenSSL XTS", r.job.req.ctx, ull(r.job.req.unit),
             r.job.req.block);
      }
      r.xts_done = true;
      ++xts_checked;
    }
    if (!r.fail) ok = ok && t->init_slot == r.slot && t->init_gen == r.gen && t->init_key256 == r.key256;
    if (!ok) {
      Block want = r.fail ? zero : r.record;
      fail("record for ctx %u failed %d slot %u gen %u ns %u epoch %u tweak %02x%02x.., expected ctx %d failed %d "
           "slot %u gen %u ns %d epoch %u tweak %02x%02x.. (j %u)",
           t->init_ctx, t->init_failed, t->init_slot, t->init_gen, t->init_ns, t->init_epoch, tweak[0], tweak[1],
           r.job.req.ctx, r.fail, r.slot, r.gen, r.job.req.ns, r.job.req.epoch, want[0], want[1], r.job.req.block);
    }
  }

  VerilatedContext* context_;
  std::unique_ptr<Vsj_tweak_tb> top_;
  Model model_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t last_progress_ = 0;

  Slot slots_[kNumSlots];
  Slot key_next_;
  bool valid_[kRequesters] = {false, false, false};
  Request pending_req_[kRequesters];
  bool held_[kRequesters] = {false, false, false};
  Request held_req_[kRequesters];
  int reserved_[kRequesters] = {0, 0, 0};
  int priority_ = 0;
  std::deque<Job> jobs_;
  std::deque<Result> queues_[2];
  std::deque<Result> firsts_;
  bool jump_busy_ = false;
  Result jump_;
  uint64_t jump_idle_ = 0;
  uint64_t last_jump_taken_ = ~uint64_t(0) - 1;
  std::deque<Result> records_;
  bool written_last_ = false;
  int setup_ctx_last_ = 0;
  bool report_last_ = false;
  Result report_;
  uint32_t tq_ready_[2] = {0, 0};
  uint32_t init_ready_[2] = {0, 0};
  bool data_valid_ = false;
  uint64_t bubbles_ = 0;

  bool command_pending_ = false;
  bool command_strobe_ = false;
  bool pending_disable_ = false;
  int pending_ns_ = 0;
  Stage pending_stage_;
  int pending_expected_ = 0;
  int last_result_ = 0;
};

void setup_namespaces(Bench& b) {
  for (int ns = 0; ns < kNumNs - 1; ++ns) {
    int got = b.command(false, ns, b.random_valid_stage());
    if (got != scope::kCommitOk) fail("setup commit of ns %d gave %d", ns, got);
  }
}

void run(Bench& b, int cycles) {
  for (int i = 0; i < cycles; ++i) b.tick();
}

// One request on an idle pipeline from each requester
void test_single(Bench& b) {
  for (int requester = 0; requester < kRequesters; ++requester) {
    b.request_rate[requester] = 1.0;
    b.tick();
    b.stop_requests();
    b.drain();
  }
  if (b.min_latency != kVisibleCycle) fail("single request took %llu cycles", ull(b.min_latency));
}

void test_random_traffic(Bench& b, int cycles) {
  for (double& rate : b.request_rate) rate = 0.5;
  b.pop_rate[0] = b.pop_rate[1] = 0.7;
  b.init_rate[0] = b.init_rate[1] = 0.7;
  b.fail_rate = 0.05;
  b.stale_rate = 0.03;
  run(b, cycles);
  b.drain();
}

// Every requester always asks while pops are slow or stop
void test_full_queues(Bench& b, int cycles) {
  for (double& rate : b.request_rate) rate = 1.0;
  b.pop_rate[0] = 0.05;
  b.pop_rate[1] = 0.02;
  b.init_rate[0] = 0.03;
  b.init_rate[1] = 0.03;
  run(b, cycles);
  b.pop_rate[0] = b.pop_rate[1] = 0.0;
  b.init_rate[0] = b.init_rate[1] = 0.0;
  run(b, 200);
  b.pop_rate[0] = 1.0;
  b.init_rate[1] = 1.0;
  run(b, 300);
  b.pop_rate[1] = 0.1;
  b.init_rate[0] = 0.1;
  run(b, cycles);
  b.drain();
}

// Failed requests, stale epochs, slots changing and namespaces recommitted under traffic
void test_failures(Bench& b, int cycles) {
  for (double& rate : b.request_rate) rate = 0.6;
  b.pop_rate[0] = b.pop_rate[1] = 0.5;
  b.init_rate[0] = b.init_rate[1] = 0.5;
  b.fail_rate = 0.3;
  b.stale_rate = 0.2;
  b.slot_change_rate = 0.02;
  b.command_rate = 0.01;
  run(b, cycles);
  b.slot_change_rate = 0.0;
  b.drain();
}

// A namespace of 16 MiB units, so j takes every value up to 2^20 - 1, with a
// usable slot behind all of its units
int setup_large_units(Bench& b) {
  const int ns = kNumNs - 1;
  Stage s;
  s.base = 3;
  s.shift = 8;
  s.unit_bytes = 1u << 24;
  s.first = 0xfffffffffffff00ull;
  s.last = s.first + 0xff;
  if (b.model().entry(ns).enable) b.command(true, ns, Stage{});
  int got = b.command(false, ns, s);
  if (got != scope::kCommitOk) fail("commit of the large-unit namespace gave %d", got);
  b.make_usable(static_cast<int>(s.base));
  return ns;
}

void run_until_records(Bench& b, uint64_t records) {
  while (b.records() < records) b.tick();
}

// One start at j = 2^20 - 1 on an idle generator
void test_jump_alone(Bench& b, int ns) {
  b.stop_requests();
  b.pop_rate[0] = b.pop_rate[1] = 1.0;
  b.init_rate[0] = b.init_rate[1] = 1.0;
  b.forced_intake.push_back(b.first_request(ns, kMaxBlock));
  run_until_records(b, b.records() + 1);
  const uint64_t expected = kVisibleCycle + jump_cycles(kMaxBlock) + kRecordCycles;
  if (b.setup_top_min != expected) {
    fail("setup after a start at j = 2^20 - 1 took %llu cycles, expected %llu", ull(b.setup_top_min), ull(expected));
  }
  if (b.setup_top_min - kVisibleCycle - kRecordCycles > kJumpRequired) fail("the jump took more than %llu cycles", ull(kJumpRequired));
  b.drain();
}

// Eight descriptors back to back with mid-unit starts while both planners ask
// for a unit tweak every cycle and the sequencers pop at full rate
void test_jump_burst(Bench& b, int ns, bool top_only) {
  b.request_rate[0] = b.request_rate[1] = 1.0;
  b.request_rate[kIntake] = 0.0;
  b.pop_rate[0] = b.pop_rate[1] = 1.0;
  b.init_rate[0] = b.init_rate[1] = 1.0;
  b.fail_rate = 0.0;
  b.stale_rate = 0.0;
  for (int i = 0; i < 8; ++i) {
    uint32_t block = kMaxBlock;
    if (!top_only) {
      switch (b.below(4)) {
        case 0: block = kMaxBlock - static_cast<uint32_t>(b.below(4)); break;
        case 1: block = 0; break;
        default: block = (1u << 19) + static_cast<uint32_t>(b.below(1u << 19)); break;
      }
    }
    b.forced_intake.push_back(b.first_request(ns, block));
  }
  run_until_records(b, b.records() + 8);
  b.drain();

  // Four first tweaks are outstanding at most, so a start waits for three
  // jumps ahead of its own
  const uint64_t bound = kVisibleCycle + 4 * (jump_cycles(kMaxBlock) + 1) - 1 + kRecordCycles;
  if (b.setup_top_max > bound) {
    fail("setup after a start at j = 2^20 - 1 took %llu cycles in a burst, more than %llu", ull(b.setup_top_max),
         ull(bound));
  }
}

void test_reset_in_traffic(Bench& b) {
  for (double& rate : b.request_rate) rate = 0.7;
  b.pop_rate[0] = b.pop_rate[1] = 0.3;
  b.command_rate = 0.0;
  run(b, 500);
  b.reset(3);
  setup_namespaces(b);
  b.fill_slots();
  // Requests from the first cycle after the namespaces are back
  b.fail_rate = 0.05;
  b.stale_rate = 0.03;
  run(b, 2000);
  b.drain();
}

}  // namespace

int main(int argc, char** argv) {
  sj_unit::unit_name = "tweak";
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Bench b(context.get());

  b.reset(4);
  // A request in the first cycle after reset resolves against a disabled namespace
  b.request_rate[0] = 1.0;
  b.tick();
  b.stop_requests();
  b.drain();

  setup_namespaces(b);
  b.fill_slots();
  test_single(b);
  test_random_traffic(b, 40000);
  test_full_queues(b, 20000);
  test_failures(b, 40000);
  int large = setup_large_units(b);
  test_jump_alone(b, large);
  test_jump_burst(b, large, true);
  for (int burst = 0; burst < 4; ++burst) test_jump_burst(b, large, false);
  test_reset_in_traffic(b);

  std::printf("grant to queue head: %llu cycles (longest grant to pop %llu)\n", ull(b.min_latency),
              ull(b.max_latency));
  std::printf("jumps %llu (j = 2^20 - 1: %llu, last block of the unit: %llu, longest %llu cycles), XTS checked %llu, "
              "failed with j > 0 %llu, straight after a jump %llu\n",
              ull(b.jumps), ull(b.jumps_top), ull(b.jumps_last_block), ull(b.longest_jump_wait), ull(b.xts_checked),
              ull(b.failed_with_block), ull(b.direct_after_jump));
  std::printf("intake grant to setup done for j = 2^20 - 1: %llu cycles alone, at most %llu in a burst "
              "(%llu measured)\n",
              ull(b.setup_top_min), ull(b.setup_top_max), ull(b.setup_top_count));
  if (b.setup_top_count < 9) fail("too few starts at j = 2^20 - 1 were measured");
  std::printf("entries: encrypt %llu, decrypt %llu, first tweaks %llu, lane slots %llu\n", ull(b.entries_checked[0]),
              ull(b.entries_checked[1]), ull(b.records_checked), ull(b.lane_slots));
  std::printf("error reports of failed first tweaks: %llu\n", ull(b.reports_checked));
  std::printf("grants %llu/%llu/%llu, cycles held back by a full queue %llu/%llu/%llu\n", ull(b.grants[0]),
              ull(b.grants[1]), ull(b.grants[2]), ull(b.blocked_cycles[0]), ull(b.blocked_cycles[1]),
              ull(b.blocked_cycles[2]));
  std::printf("requests that waited in their skid %llu/%llu/%llu, jump results held by a full record skid %llu\n",
              ull(b.skid_waits[0]), ull(b.skid_waits[1]), ull(b.skid_waits[2]), ull(b.record_skid_full));
  std::printf("results: ok %llu, arrived failed %llu, disabled %llu, scope %llu, epoch %llu, slot %llu\n",
              ull(b.code_seen[0]), ull(b.prefail_seen), ull(b.code_seen[1]), ull(b.code_seen[11]),
              ull(b.code_seen[12]), ull(b.code_seen[13]));
  const uint64_t minimums[] = {b.code_seen[0],      b.prefail_seen,      b.code_seen[1],
                               b.code_seen[11],     b.code_seen[12],     b.code_seen[13],
                               b.blocked_cycles[0], b.blocked_cycles[1], b.blocked_cycles[2],
                               b.jumps,             b.jumps_last_block,  b.xts_checked,
                               b.failed_with_block, b.direct_after_jump, b.reports_checked,
                               b.skid_waits[0],     b.skid_waits[1],     b.skid_waits[2],
                               b.record_skid_full};
  for (uint64_t count : minimums) {
    if (count < 100) fail("a result or stall case was seen fewer than 100 times");
  }
  std::printf("PASS tweak (%llu checks)\n", ull(b.checks()));
  return 0;
}
