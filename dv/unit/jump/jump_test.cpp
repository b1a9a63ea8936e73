// Tweak jump and GF(2^128) multiplier unit test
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

#include "Vsj_jump_tb.h"
#include "verilated.h"
#include "sj_tweak_ref.h"
#include "sj_unit_fail.h"

namespace {

constexpr int kTagW = 12;
constexpr int kBlockIdxW = 20;
constexpr uint32_t kMaxBlock = (1u << kBlockIdxW) - 1;
constexpr uint64_t kMaxLatency = 200;
constexpr uint64_t kZeroLatency = 2;
constexpr uint64_t kStallLimit = 2000;
constexpr uint64_t kCycleLimit = 5000000;

// Whole units up to this j go through OpenSSL XTS on every request
constexpr uint32_t kXtsSmallJ = 1023;

using Block = std::array<uint8_t, 16>;

using sj_tweak_ref::aes_ecb;
using sj_tweak_ref::xts_zero_block;
using sj_unit::fail;
using sj_unit::ull;


// 128-bit field element, bit n is the coefficient of x^n
struct U128 {
  uint64_t lo = 0;
  uint64_t hi = 0;
  bool operator==(const U128& other) const { return lo == other.lo && hi == other.hi; }
  bool operator!=(const U128& other) const { return !(*this == other); }
  U128 operator^(const U128& other) const { return {lo ^ other.lo, hi ^ other.hi}; }
};

const char* hex(const U128& value) {
  static char text[4][40];
  static int next = 0;
  char* out = text[next];
  next = (next + 1) % 4;
  std::snprintf(out, 40, "%016llx%016llx", ull(value.hi), ull(value.lo));
  return out;
}

// Reference field arithmetic from the definition
U128 xts_double(const U128& value) {
  uint64_t carry = value.hi >> 63;
  return {(value.lo << 1) ^ (carry ? 0x87u : 0u), (value.hi << 1) | (value.lo >> 63)};
}

bool bit_of(const U128& value, int n) { return ((n < 64 ? value.lo >> n : value.hi >> (n - 64)) & 1) != 0; }

U128 gf_mul(U128 a, const U128& b) {
  U128 product;
  for (int n = 0; n < 128; ++n) {
    if (bit_of(b, n)) product = product ^ a;
    a = xts_double(a);
  }
  return product;
}

U128 jump_by_doubling(U128 tweak, uint32_t block) {
  for (uint32_t i = 0; i < block; ++i) tweak = xts_double(tweak);
  return tweak;
}

U128 from_bytes(const uint8_t* bytes) {
  U128 value;
  for (int i = 0; i < 8; ++i) {
    value.lo |= uint64_t(bytes[i]) << (8 * i);
    value.hi |= uint64_t(bytes[8 + i]) << (8 * i);
  }
  return value;
}

Block to_bytes(const U128& value) {
  Block bytes;
  for (int i = 0; i < 8; ++i) {
    bytes[i] = static_cast<uint8_t>(value.lo >> (8 * i));
    bytes[8 + i] = static_cast<uint8_t>(value.hi >> (8 * i));
  }
  return bytes;
}

U128 get_wide(const VlWide<4>& port) {
  return {uint64_t(port[0]) | (uint64_t(port[1]) << 32), uint64_t(port[2]) | (uint64_t(port[3]) << 32)};
}

void set_wide(VlWide<4>& port, const U128& value) {
  port[0] = static_cast<uint32_t>(value.lo);
  port[1] = static_cast<uint32_t>(value.lo >> 32);
  port[2] = static_cast<uint32_t>(value.hi);
  port[3] = static_cast<uint32_t>(value.hi >> 32);
}

struct JumpRequest {
  uint32_t block = 0;
  uint32_t tag = 0;
  bool key256 = false;
  uint8_t keys[64] = {};
  Block iv{};
  U128 first;
  U128 expected;
  bool xts_check = false;
  uint64_t accept_cycle = 0;
  bool seen = false;
  U128 seen_tweak;
  uint32_t seen_tag = 0;
};

struct MulPort {
  CData* start;
  VlWide<4>* a;
  VlWide<4>* b;
  CData* busy;
  CData* done;
  VlWide<4>* product;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vsj_jump_tb(context)), rng_(seed) {
    wide_ = {&top_->wide_start, &top_->wide_a, &top_->wide_b, &top_->wide_busy, &top_->wide_done, &top_->wide_product};
    narrow_ = {&top_->narrow_start, &top_->narrow_a, &top_->narrow_b, &top_->narrow_busy, &top_->narrow_done,
               &top_->narrow_product};
    top_->clk = 0;
    top_->rst_n = 1;
    idle_inputs();
    top_->eval();
  }

  ~Bench() { top_->final(); }

  uint64_t checks() const { return checks_; }
  uint64_t max_latency() const { return max_latency_; }
  uint64_t products() const { return products_; }
  uint64_t jumps() const { return jumps_; }
  uint64_t xts_units() const { return xts_units_; }

  uint64_t below(uint64_t bound) { return bound ? rng_() % bound : 0; }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  U128 random_u128() { return {rng_(), rng_()}; }

  void check(bool ok, const char* format, ...) {
    ++checks_;
    if (ok) return;
    std::va_list args;
    va_start(args, format);
    std::printf("FAIL jump: ");
    std::vprintf(format, args);
    std::printf(" (cycle %llu)\n", ull(cycle_));
    va_end(args);
    std::exit(1);
  }

  void reset(int cycles) {
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < cycles; ++i) tick();
    top_->rst_n = 1;
    top_->eval();
    progress();
  }

  // Garbage on every input that is not being driven
  void idle_inputs() {
    top_->wide_start = 0;
    top_->narrow_start = 0;
    set_wide(top_->wide_a, random_u128());
    set_wide(top_->wide_b, random_u128());
    set_wide(top_->narrow_a, random_u128());
    set_wide(top_->narrow_b, random_u128());
    top_->in_valid = 0;
    set_wide(top_->in_tweak, random_u128());
    top_->in_block = static_cast<uint32_t>(below(1u << kBlockIdxW));
    top_->in_tag = static_cast<uint32_t>(below(1u << kTagW));
    top_->out_ready = chance(0.5);
  }

  // Multiplier test: both digit widths on their own streams of operands
  void run_multipliers(const std::vector<std::pair<U128, U128>>& operands, double start_rate) {
    MulRun wide{wide_, 128 / 32 + 1, operands};
    MulRun narrow{narrow_, 128 / 16 + 1, operands};
    while (!wide.finished() || !narrow.finished()) {
      idle_inputs();
      drive_mul(wide, start_rate);
      drive_mul(narrow, start_rate);
      top_->eval();
      tick();
    }
  }

  // Jump test: requests in order, with the given input and output rates
  void run_jumps(std::deque<JumpRequest> requests, double in_rate, double ready_rate, bool reset_midway) {
    std::deque<JumpRequest> inflight;
    bool presenting = false;
    size_t total = requests.size();
    size_t done_count = 0;
    bool reset_done = !reset_midway;
    while (done_count < total) {
      idle_inputs();

      // Reset once with a long jump in flight, then resend it
      if (!reset_done && !inflight.empty() && !top_->out_valid &&
          cycle_ - inflight.front().accept_cycle == 20) {
        JumpRequest lost = inflight.front();
        inflight.clear();
        lost.seen = false;
        requests.push_front(lost);
        presenting = false;
        reset(3);
        check(top_->in_ready && !top_->out_valid, "jump not idle after reset");
        reset_done = true;
        continue;
      }

      // Output side
      bool out_valid = top_->out_valid;
      top_->out_ready = chance(ready_rate);
      if (out_valid) {
        check(!inflight.empty(), "result with no request in flight");
        JumpRequest& head = inflight.front();
        U128 tweak = get_wide(top_->out_tweak);
        uint32_t tag = top_->out_tag;
        if (!head.seen) {
          uint64_t latency = cycle_ - head.accept_cycle;
          if (latency > max_latency_) max_latency_ = latency;
          check(latency <= kMaxLatency, "j = %u took %llu cycles", head.block, ull(latency));
          if (head.block == 0) check(latency <= kZeroLatency, "j = 0 took %llu cycles", ull(latency));
          check(tweak == head.expected, "j = %u: tweak %s, expected %s (first tweak %s)", head.block, hex(tweak),
                hex(head.expected), hex(head.first));
          check(tag == head.tag, "j = %u: tag %03x, expected %03x", head.block, tag, head.tag);
          head.seen = true;
          head.seen_tweak = tweak;
          head.seen_tag = tag;
        } else {
          check(tweak == head.seen_tweak && tag == head.seen_tag, "result changed while stalled");
        }
      }

      // Input side: a request once offered is held until it is taken
      if (!presenting && !requests.empty() && chance(in_rate)) presenting = true;
      if (presenting) {
        const JumpRequest& next = requests.front();
        top_->in_valid = 1;
        set_wide(top_->in_tweak, next.first);
        top_->in_block = next.block;
        top_->in_tag = next.tag;
      }

      top_->eval();
      if (out_valid && top_->out_ready) {
        if (inflight.front().xts_check) check_xts(inflight.front());
        inflight.pop_front();
        ++jumps_;
        ++done_count;
        progress();
      }
      if (presenting && top_->in_ready) {
        requests.front().accept_cycle = cycle_;
        inflight.push_back(requests.front());
        requests.pop_front();
        presenting = false;
        progress();
      }
      tick();
    }
    check(!reset_midway || reset_done, "the reset was never applied");
  }

  JumpRequest make_request(uint32_t block, bool xts_check) {
    JumpRequest request;
    request.block = block;
    request.tag = static_cast<uint32_t>(below(1u << kTagW));
    request.key256 = chance(0.5);
    int key_bytes = request.key256 ? 32 : 16;
    for (int i = 0; i < 2 * key_bytes; ++i) request.keys[i] = static_cast<uint8_t>(rng_());
    uint64_t unit = rng_();
    for (int i = 0; i < 8; ++i) request.iv[i] = static_cast<uint8_t>(unit >> (8 * i));
    request.first = from_bytes(aes_ecb(request.keys + key_bytes, request.key256, request.iv).data());
    request.expected = jump_by_doubling(request.first, block);
    request.xts_check = xts_check;
    return request;
  }

 private:
  struct MulRun {
    MulPort port;
    uint64_t latency;
    std::vector<std::pair<U128, U128>> operands;
    size_t next = 0;
    size_t received = 0;
    bool outstanding = false;
    uint64_t start_cycle = 0;
    U128 expected;
    bool holding = false;
    U128 held;
    bool finished() const { return received == operands.size(); }
  };

  void drive_mul(MulRun& run, double start_rate) {
    bool busy = *run.port.busy;
    bool done = *run.port.done;
    U128 product = get_wide(*run.port.product);
    if (done) {
      check(run.outstanding, "multiplier done with nothing started");
      check(cycle_ - run.start_cycle == run.latency, "multiplier done after %llu cycles, expected %llu",
            ull(cycle_ - run.start_cycle), ull(run.latency));
      const auto& ops = run.operands[run.received];
      check(product == run.expected, "%s * %s gave %s, expected %s", hex(ops.first), hex(ops.second), hex(product),
            hex(run.expected));
      run.outstanding = false;
      run.holding = true;
      run.held = product;
      ++run.received;
      ++products_;
      progress();
    } else if (run.outstanding) {
      check(busy, "multiplier not busy while working");
    } else if (run.holding) {
      check(product == run.held, "multiplier product changed while idle");
    }

    if (!busy && !run.outstanding && run.next < run.operands.size() && chance(start_rate)) {
      const auto& ops = run.operands[run.next++];
      *run.port.start = 1;
      set_wide(*run.port.a, ops.first);
      set_wide(*run.port.b, ops.second);
      run.outstanding = true;
      run.holding = false;
      run.start_cycle = cycle_;
      run.expected = gf_mul(ops.first, ops.second);
    }
  }

  // E_K(T) xor T must equal block j of an all-zero unit encrypted by OpenSSL XTS
  void check_xts(const JumpRequest& request) {
    Block cipher = aes_ecb(request.keys, request.key256, to_bytes(request.seen_tweak));
    U128 mine = from_bytes(cipher.data()) ^ request.seen_tweak;
    U128 openssl = from_bytes(xts_zero_block(request.keys, request.key256, request.iv, request.block).data());
    check(mine == openssl, "j = %u: OpenSSL XTS block %s, tweak gives %s", request.block, hex(openssl), hex(mine));
    ++xts_units_;
  }

  void progress() { last_progress_ = cycle_; }

  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++cycle_;
    if (cycle_ - last_progress_ > kStallLimit) fail("no progress for %llu cycles at cycle %llu", ull(kStallLimit), ull(cycle_));
    if (cycle_ > kCycleLimit) fail("cycle limit reached");
  }

  std::unique_ptr<Vsj_jump_tb> top_;
  std::mt19937_64 rng_;
  MulPort wide_{};
  MulPort narrow_{};
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t checks_ = 0;
  uint64_t max_latency_ = 0;
  uint64_t products_ = 0;
  uint64_t jumps_ = 0;
  uint64_t xts_units_ = 0;
};

// The reference arithmetic itself, against identities of the field
void check_reference(Bench& bench) {
  const U128 one{1, 0};
  const U128 x{2, 0};
  const U128 x127{0, uint64_t(1) << 63};
  if (xts_double(x127) != U128{0x87, 0}) fail("reference: x^128 is not x^7 + x^2 + x + 1");
  if (gf_mul(x127, x) != U128{0x87, 0}) fail("reference: x^127 * x");
  for (int i = 0; i < 200; ++i) {
    U128 a = bench.random_u128();
    U128 b = bench.random_u128();
    U128 c = bench.random_u128();
    if (gf_mul(a, one) != a || gf_mul(a, x) != xts_double(a)) fail("reference: multiply by 1 or x");
    if (gf_mul(a, b) != gf_mul(b, a)) fail("reference: multiply does not commute");
    if (gf_mul(a, b ^ c) != (gf_mul(a, b) ^ gf_mul(a, c))) fail("reference: multiply does not distribute");
    if (gf_mul(gf_mul(a, b), c) != gf_mul(a, gf_mul(b, c))) fail("reference: multiply does not associate");
  }
}

std::vector<std::pair<U128, U128>> multiplier_operands(Bench& bench) {
  std::vector<U128> edges = {
      {0, 0},
      {1, 0},
      {2, 0},
      {0x87, 0},
      {0, uint64_t(1) << 63},
      {uint64_t(1) << 63, 0},
      {0, 1},
      {~uint64_t(0), ~uint64_t(0)},
      {0x8000000000000001ull, 0x8000000000000001ull},
  };
  std::vector<std::pair<U128, U128>> operands;
  for (const U128& a : edges) {
    for (const U128& b : edges) operands.push_back({a, b});
  }
  for (int i = 0; i < 40; ++i) {
    operands.push_back({bench.random_u128(), edges[bench.below(edges.size())]});
    operands.push_back({edges[bench.below(edges.size())], bench.random_u128()});
  }
  for (int i = 0; i < 3000; ++i) operands.push_back({bench.random_u128(), bench.random_u128()});
  return operands;
}

uint32_t random_sparse_block(Bench& bench) {
  uint32_t block = 0;
  int bits = 1 + static_cast<int>(bench.below(kBlockIdxW));
  for (int i = 0; i < bits; ++i) block |= 1u << bench.below(kBlockIdxW);
  return block;
}

}  // namespace

int main(int argc, char** argv) {
  sj_unit::unit_name = "jump";
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 0x6a756d70;
  const char* seed_arg = context->commandArgsPlusMatch("jump_seed=");
  if (seed_arg[0]) seed = std::strtoull(seed_arg + std::strlen("+jump_seed="), nullptr, 0);
  Bench bench(context.get(), seed);
  check_reference(bench);
  bench.reset(4);

  // Multipliers, back to back and with gaps
  auto operands = multiplier_operands(bench);
  bench.run_multipliers(operands, 1.0);
  bench.run_multipliers(operands, 0.3);

  // Directed jumps: zero, every power of two, all ones, runs of ones
  std::deque<JumpRequest> directed;
  directed.push_back(bench.make_request(0, true));
  for (int k = 0; k < kBlockIdxW; ++k) directed.push_back(bench.make_request(1u << k, k <= 10));
  for (int k = 1; k <= kBlockIdxW; ++k) directed.push_back(bench.make_request((1u << k) - 1, k <= 10));
  directed.push_back(bench.make_request(0x55555, false));
  directed.push_back(bench.make_request(0xAAAAA, false));
  directed.push_back(bench.make_request(0, true));
  bench.run_jumps(directed, 1.0, 1.0, false);
  bench.run_jumps(directed, 0.4, 0.5, false);

  // Whole units through OpenSSL XTS, including the largest unit
  std::deque<JumpRequest> full_units;
  for (uint32_t block : {kMaxBlock, kMaxBlock - 1, 1u << 19, (1u << 19) + 1}) {
    full_units.push_back(bench.make_request(block, true));
  }
  for (int i = 0; i < 4; ++i) {
    full_units.push_back(bench.make_request(static_cast<uint32_t>(bench.below(kMaxBlock + 1)), true));
  }
  bench.run_jumps(full_units, 0.8, 0.7, false);

  // Small j, every one checked against OpenSSL XTS
  std::deque<JumpRequest> small;
  for (uint32_t block = 0; block <= 64; ++block) small.push_back(bench.make_request(block, true));
  for (int i = 0; i < 400; ++i) {
    small.push_back(bench.make_request(static_cast<uint32_t>(bench.below(kXtsSmallJ + 1)), true));
  }
  bench.run_jumps(small, 0.7, 0.8, false);

  // Random j over the whole range, back to back with a slow consumer
  std::deque<JumpRequest> random_full;
  for (int i = 0; i < 500; ++i) {
    random_full.push_back(bench.make_request(static_cast<uint32_t>(bench.below(kMaxBlock + 1)), false));
  }
  bench.run_jumps(random_full, 1.0, 0.3, false);

  // Sparse j and long output stalls
  std::deque<JumpRequest> sparse;
  for (int i = 0; i < 300; ++i) sparse.push_back(bench.make_request(random_sparse_block(bench), false));
  bench.run_jumps(sparse, 0.5, 0.05, false);

  // Reset with a jump in flight
  std::deque<JumpRequest> around_reset;
  around_reset.push_back(bench.make_request(kMaxBlock, false));
  for (int i = 0; i < 20; ++i) {
    around_reset.push_back(bench.make_request(static_cast<uint32_t>(bench.below(kMaxBlock + 1)), false));
  }
  bench.run_jumps(around_reset, 1.0, 1.0, true);

  std::printf("%llu products, %llu jumps, %llu against OpenSSL XTS, max jump latency %llu cycles\n",
              ull(bench.products()), ull(bench.jumps()), ull(bench.xts_units()), ull(bench.max_latency()));
  std::printf("PASS jump (%llu checks)\n", ull(bench.checks()));
  return 0;
}
