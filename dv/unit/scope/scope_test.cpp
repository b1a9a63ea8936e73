// Scope resolver unit test: commit checks, table lookups and per-unit resolution
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vsj_scope_tb.h"
#include "scope_model.h"
#include "verilated.h"
#include "sj_unit_fail.h"

namespace {

using scope::Entry;
using scope::Model;
using scope::Resolution;
using scope::Stage;
using scope::u128;

constexpr int kScopeLatency = 4;
constexpr uint64_t kCommandLimit = 200;
constexpr uint64_t kCycleLimit = 4000000;
constexpr uint64_t kTop = ~uint64_t(0);

const char* commit_name(int result) {
  static const char* names[] = {"None", "Ok", "Enabled", "UnitSize", "Slots", "Limit", "Range", "Index"};
  return (result >= 0 && result < 8) ? names[result] : "?";
}

using sj_unit::fail;
using sj_unit::ull;

// Pointers to one instance's flattened ports
struct Port {
  CData* commit;
  CData* cmd_disable;
  CData* cmd_ns;
  CData* stage_rotate;
  CData* stage_limit44;
  CData* stage_base;
  CData* stage_modulus_m1;
  CData* stage_shift;
  IData* stage_unit_bytes;
  QData* stage_first;
  QData* stage_last;
  CData* busy;
  CData* done;
  CData* result;
  IData* reg_flags;
  IData* reg_unit_bytes;
  QData* reg_first;
  QData* reg_last;
  SData* reg_epoch;
  CData* ctx_ns;
  IData* ctx_flags;
  IData* ctx_unit_bytes;
  QData* ctx_first;
  QData* ctx_last;
  SData* ctx_epoch;
  std::function<uint32_t()> seq_enable;
  const EData* seq_epoch;
  CData* req_valid;
  CData* req_ns;
  SData* req_epoch;
  QData* req_unit;
  CData* rsp_valid;
  CData* rsp_slot;
  CData* rsp_fail;
  CData* rsp_code;
};

#define SJ_BIND_PORT(port, top, p)                                   \
  do {                                                               \
    port.commit = &top->p##_commit;                                  \
    port.cmd_disable = &top->p##_cmd_disable;                        \
    port.cmd_ns = &top->p##_cmd_ns;                                  \
    port.stage_rotate = &top->p##_stage_rotate;                      \
    port.stage_limit44 = &top->p##_stage_limit44;                    \
    port.stage_base = &top->p##_stage_base;                          \
    port.stage_modulus_m1 = &top->p##_stage_modulus_m1;              \
    port.stage_shift = &top->p##_stage_shift;                        \
    port.stage_unit_bytes = &top->p##_stage_unit_bytes;              \
    port.stage_first = &top->p##_stage_first;                        \
    port.stage_last = &top->p##_stage_last;                          \
    port.busy = &top->p##_busy;                                      \
    port.done = &top->p##_done;                                      \
    port.result = &top->p##_result;                                  \
    port.reg_flags = &top->p##_reg_flags;                            \
    port.reg_unit_bytes = &top->p##_reg_unit_bytes;                  \
    port.reg_first = &top->p##_reg_first;                            \
    port.reg_last = &top->p##_reg_last;                              \
    port.reg_epoch = &top->p##_reg_epoch;                            \
    port.ctx_ns = &top->p##_ctx_ns;                                  \
    port.ctx_flags = &top->p##_ctx_flags;                            \
    port.ctx_unit_bytes = &top->p##_ctx_unit_bytes;                  \
    port.ctx_first = &top->p##_ctx_first;                            \
    port.ctx_last = &top->p##_ctx_last;                              \
    port.ctx_epoch = &top->p##_ctx_epoch;                            \
    port.seq_enable = [top] { return uint32_t(top->p##_seq_enable); }; \
    port.seq_epoch = top->p##_seq_epoch.data();                      \
    port.req_valid = &top->p##_req_valid;                            \
    port.req_ns = &top->p##_req_ns;                                  \
    port.req_epoch = &top->p##_req_epoch;                            \
    port.req_unit = &top->p##_req_unit;                              \
    port.rsp_valid = &top->p##_rsp_valid;                            \
    port.rsp_slot = &top->p##_rsp_slot;                              \
    port.rsp_fail = &top->p##_rsp_fail;                              \
    port.rsp_code = &top->p##_rsp_code;                              \
  } while (0)

struct Expected {
  uint64_t due;
  int ns;
  uint64_t unit;
  Resolution resolution;
};

struct Command {
  bool disable;
  int ns;
  Stage stage;
  int expected;
  uint64_t issued;
};

class Bench;

class Sim {
 public:
  explicit Sim(VerilatedContext* context) : context_(context), top_(new Vsj_scope_tb(context)) {}

  Vsj_scope_tb* top() { return top_.get(); }
  uint64_t cycle() const { return cycle_; }
  uint64_t& checks() { return checks_; }
  void add(Bench* bench) { benches_.push_back(bench); }

  void tick();
  void reset_pulse(int cycles);

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vsj_scope_tb> top_;
  std::vector<Bench*> benches_;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
};

class Bench {
 public:
  Bench(Sim& sim, const char* name, const Port& port, int num_slots, int num_ns, uint64_t seed)
      : sim_(sim), name_(name), port_(port), model_(num_slots, num_ns), rng_(seed) {
    idle_inputs();
  }

  Model& model() { return model_; }
  const char* name() const { return name_; }
  std::mt19937_64& rng() { return rng_; }
  int results(int code) const { return result_count_[code]; }
  int codes(int code) const { return code_count_[code]; }
  uint64_t max_latency() const { return max_latency_; }
  uint64_t min_latency() const { return min_latency_; }

  // Traffic the bench makes on its own every cycle
  double request_rate = 0.0;
  double command_rate = 0.0;
  double busy_poke_rate = 0.0;

  uint64_t below(uint64_t bound) { return bound ? rng_() % bound : 0; }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  void idle_inputs() {
    *port_.commit = 0;
    *port_.cmd_disable = 0;
    *port_.req_valid = 0;
  }

  void on_reset() {
    model_.reset();
    expected_.clear();
    pending_valid_ = false;
    last_result_ = scope::kCommitNone;
    reg_lookup_ = Entry{};
    ctx_lookup_ = Entry{};
    idle_inputs();
  }

  void check_in_reset() {
    if (*port_.busy || *port_.done || *port_.rsp_valid || *port_.result != scope::kCommitNone) {
      fail("%s: outputs active in reset", name_);
    }
    check_entry("register lookup in reset", Entry{}, *port_.cmd_ns, *port_.reg_flags, *port_.reg_unit_bytes,
                *port_.reg_first, *port_.reg_last, *port_.reg_epoch);
    check_entry("intake lookup in reset", Entry{}, *port_.ctx_ns, *port_.ctx_flags, *port_.ctx_unit_bytes,
                *port_.ctx_first, *port_.ctx_last, *port_.ctx_epoch);
    if (port_.seq_enable() != 0) fail("%s: namespace enabled in reset", name_);
  }

  bool autonomous() const { return request_rate > 0.0 || command_rate > 0.0; }

  // Drive this cycle's inputs when the bench runs on its own
  void drive() {
    if (!autonomous()) return;
    *port_.commit = 0;
    *port_.cmd_disable = 0;
    if (command_rate > 0.0 && !pending_valid_ && !*port_.busy && chance(command_rate)) {
      if (chance(0.4)) {
        start_command(true, random_ns(), Stage{});
      } else {
        start_command(false, random_ns(), random_stage());
      }
    } else if (busy_poke_rate > 0.0 && *port_.busy && chance(busy_poke_rate)) {
      // A command while busy must be ignored
      bool disable = chance(0.5);
      *port_.commit = !disable;
      *port_.cmd_disable = disable;
      *port_.cmd_ns = random_ns();
      write_stage(random_stage());
      ++ignored_;
    } else if (!pending_valid_) {
      *port_.cmd_ns = random_ns();
    }
    *port_.ctx_ns = random_ns();

    *port_.req_valid = 0;
    if (request_rate > 0.0 && chance(request_rate)) {
      int ns = random_ns();
      send_request(ns, random_epoch(ns), random_unit(ns));
    }
  }

  void send_request(int ns, uint16_t epoch, uint64_t unit) {
    *port_.req_valid = 1;
    *port_.req_ns = ns;
    *port_.req_epoch = epoch;
    *port_.req_unit = unit;
  }

  void start_command(bool disable, int ns, const Stage& s) {
    *port_.commit = !disable;
    *port_.cmd_disable = disable;
    *port_.cmd_ns = ns;
    write_stage(s);
    pending_ = Command{disable, ns, s, disable ? model_.check_disable(ns) : model_.check_commit(ns, s),
                       sim_.cycle()};
    pending_valid_ = true;
  }

  // Check outputs before the clock edge
  void sample() {
    uint64_t cycle = sim_.cycle();
    ++sim_.checks();

    // A command ends in the cycle its table write becomes visible
    if (*port_.done) {
      if (!pending_valid_) fail("%s: done without a command (cycle %llu)", name_, ull(cycle));
      int got = *port_.result;
      if (got != pending_.expected) {
        fail("%s: %s ns %d gave %s, expected %s (first %llx last %llx shift %u m %u base %u unit %u)", name_,
             pending_.disable ? "disable" : "commit", pending_.ns, commit_name(got), commit_name(pending_.expected),
             ull(pending_.stage.first), ull(pending_.stage.last), pending_.stage.shift, pending_.stage.modulus_m1 + 1,
             pending_.stage.base, pending_.stage.unit_bytes);
      }
      if (pending_.expected == scope::kCommitOk) {
        if (pending_.disable) {
          model_.disable(pending_.ns);
        } else {
          model_.commit(pending_.ns, pending_.stage);
        }
      }
      if (!pending_.disable) {
        uint64_t latency = cycle - pending_.issued;
        max_latency_ = std::max(max_latency_, latency);
        min_latency_ = std::min(min_latency_, latency);
      }
      ++result_count_[got];
      last_result_ = got;
      pending_valid_ = false;
    }
    if (*port_.result != last_result_) {
      fail("%s: result %s changed without done (cycle %llu)", name_, commit_name(*port_.result), ull(cycle));
    }
    if (pending_valid_) {
      if (cycle > pending_.issued && !*port_.busy) fail("%s: busy low during a command", name_);
      if (cycle - pending_.issued > kCommandLimit) fail("%s: command never finished", name_);
    } else if (*port_.busy) {
      fail("%s: busy without a command (cycle %llu)", name_, ull(cycle));
    }

    // Lookups answer a cycle late, with the table as it was in the cycle
    // the namespace was presented
    check_entry("register lookup", reg_lookup_, reg_lookup_ns_, *port_.reg_flags, *port_.reg_unit_bytes,
                *port_.reg_first, *port_.reg_last, *port_.reg_epoch);
    check_entry("intake lookup", ctx_lookup_, ctx_lookup_ns_, *port_.ctx_flags, *port_.ctx_unit_bytes,
                *port_.ctx_first, *port_.ctx_last, *port_.ctx_epoch);
    if (*port_.done && pending_.expected == scope::kCommitOk && pending_.ns == ctx_lookup_ns_) {
      ++lookups_at_write_;
    }
    reg_lookup_ns_ = *port_.cmd_ns;
    ctx_lookup_ns_ = *port_.ctx_ns;
    reg_lookup_ = model_.entry(reg_lookup_ns_);
    ctx_lookup_ = model_.entry(ctx_lookup_ns_);
    uint32_t enables = port_.seq_enable();
    for (int ns = 0; ns < model_.num_ns(); ++ns) {
      Entry e = model_.entry(ns);
      uint32_t epoch = (port_.seq_epoch[ns / 2] >> (16 * (ns % 2))) & 0xffff;
      if (((enables >> ns) & 1) != e.enable || epoch != e.epoch) {
        fail("%s: unit-start view of ns %d is %u/%u, expected %u/%u", name_, ns, (enables >> ns) & 1, epoch,
             e.enable, e.epoch);
      }
    }

    // Responses
    bool due = !expected_.empty() && expected_.front().due == cycle;
    if (*port_.rsp_valid != due) {
      fail("%s: response valid %d, expected %d (cycle %llu)", name_, *port_.rsp_valid, due, ull(cycle));
    }
    if (due) {
      Expected e = expected_.front();
      expected_.pop_front();
      bool ok = *port_.rsp_fail == e.resolution.fail && *port_.rsp_code == e.resolution.code &&
                (e.resolution.fail || *port_.rsp_slot == e.resolution.slot);
      if (!ok) {
        fail("%s: ns %d N %llx gave slot %u fail %u code %u, expected slot %u fail %u code %u", name_, e.ns,
             ull(e.unit), *port_.rsp_slot, *port_.rsp_fail, *port_.rsp_code, e.resolution.slot,
             e.resolution.fail, e.resolution.code);
      }
      ++code_count_[e.resolution.code];
      ++sim_.checks();
    }

    // Requests take the entry as it is in this cycle
    if (*port_.req_valid) {
      Expected e{cycle + kScopeLatency, *port_.req_ns, *port_.req_unit,
                 model_.resolve(*port_.req_ns, *port_.req_epoch, *port_.req_unit)};
      expected_.push_back(e);
    }
  }

  bool command_pending() const { return pending_valid_; }
  bool requests_pending() const { return !expected_.empty(); }
  uint64_t ignored() const { return ignored_; }
  uint64_t lookups_at_write() const { return lookups_at_write_; }

  // Run one command to its end and return the result
  int command(bool disable, int ns, const Stage& s) {
    while (pending_valid_ || *port_.busy) sim_.tick();
    start_command(disable, ns, s);
    sim_.tick();
    *port_.commit = 0;
    *port_.cmd_disable = 0;
    while (pending_valid_) sim_.tick();
    return last_result_;
  }

  void expect_commit(int ns, const Stage& s, int expected) {
    int got = command(false, ns, s);
    if (got != expected) {
      fail("%s: directed commit to ns %d gave %s, expected %s", name_, ns, commit_name(got),
           commit_name(expected));
    }
    if (got == scope::kCommitOk) {
      int off = command(true, ns, Stage{});
      if (off != scope::kCommitOk) fail("%s: disable after a directed commit gave %s", name_, commit_name(off));
    }
  }

  int random_ns() {
    if (chance(0.1)) return static_cast<int>(below(32));
    return static_cast<int>(below(model_.num_ns()));
  }

  uint16_t random_epoch(int ns) {
    uint16_t epoch = model_.entry(ns).epoch;
    if (chance(0.85)) return epoch;
    if (chance(0.5)) return static_cast<uint16_t>(epoch + (chance(0.5) ? 1 : -1));
    return static_cast<uint16_t>(rng_());
  }

  uint64_t random_unit(int ns) {
    const Stage& s = model_.entry(ns).stage;
    switch (below(12)) {
      case 0: return s.first;
      case 1: return s.last;
      case 2: return s.first - 1;
      case 3: return s.last + 1;
      case 4: return kTop - below(4);
      case 5: return rng_();
      case 6: {
        // Near a key boundary inside the range
        uint64_t key = (s.first >> s.shift) + below(4);
        uint64_t boundary = s.shift < 64 ? key << s.shift : 0;
        return boundary - 2 + below(4);
      }
      default: {
        u128 span = u128(s.last) - s.first + 1;
        u128 pick = ((u128(rng_()) << 64) | rng_()) % span;
        return static_cast<uint64_t>(s.first + pick);
      }
    }
  }

  Stage random_stage() {
    Stage s;
    s.rotate = chance(0.5);
    s.limit44 = chance(0.5);
    switch (below(10)) {
      case 0: s.unit_bytes = static_cast<uint32_t>(below(1u << 25)); break;
      case 1: s.unit_bytes = static_cast<uint32_t>(16 * below(2) + 8 * below(2) + below(16)); break;
      case 2: s.unit_bytes = (1u << 24) + 16 * static_cast<uint32_t>(1 + below(4)); break;
      case 3: s.unit_bytes = 1u << 24; break;
      case 4: s.unit_bytes = 16; break;
      default:
        s.unit_bytes = 16 * static_cast<uint32_t>(1 + below(chance(0.5) ? 64 : (1u << 20)));
        if (chance(0.4)) s.unit_bytes -= static_cast<uint32_t>(below(16));
        break;
    }
    s.base = static_cast<uint32_t>(below(chance(0.8) ? model_.num_slots() : 256));
    s.modulus_m1 = static_cast<uint32_t>(below(16));
    s.shift = static_cast<uint32_t>(chance(0.5) ? below(64) : 20 + below(30));
    switch (below(5)) {
      case 0: s.first = below(1000); break;
      case 1: s.first = kTop - below(1u << 20); break;
      case 2: s.first = uint64_t(1) << below(64); break;
      default: s.first = rng_() >> below(64); break;
    }
    uint64_t length;
    switch (below(5)) {
      case 0: length = below(100); break;
      case 1: {
        int k = static_cast<int>(below(64));
        length = (uint64_t(1) << k) + below(5) - 2;
        break;
      }
      case 2: length = rng_(); break;
      default: length = rng_() >> (20 + below(44)); break;
    }
    s.last = s.first + length;
    if (s.last < s.first) s.last = kTop;
    if (chance(0.08) && s.first > 0) s.last = s.first - 1 - below(std::min<uint64_t>(s.first, 5));
    return s;
  }

  Stage random_valid_stage() {
    for (;;) {
      Stage s = random_stage();
      Model blank(model_.num_slots(), model_.num_ns());
      if (blank.check_commit(0, s) == scope::kCommitOk) return s;
    }
  }

 private:
  void write_stage(const Stage& s) {
    *port_.stage_rotate = s.rotate;
    *port_.stage_limit44 = s.limit44;
    *port_.stage_base = s.base;
    *port_.stage_modulus_m1 = s.modulus_m1;
    *port_.stage_shift = s.shift;
    *port_.stage_unit_bytes = s.unit_bytes;
    *port_.stage_first = s.first;
    *port_.stage_last = s.last;
  }

  void check_entry(const char* what, const Entry& e, int ns, uint32_t flags, uint32_t unit_bytes, uint64_t first,
                   uint64_t last, uint32_t epoch) {
    uint32_t want = (uint32_t(e.enable) << 31) | (e.stage.shift << 24) | (e.stage.modulus_m1 << 16) |
                    (e.stage.base << 8) | (uint32_t(e.stage.limit44) << 1) | uint32_t(e.stage.rotate);
    if (flags != want || unit_bytes != e.stage.unit_bytes || first != e.stage.first || last != e.stage.last ||
        epoch != e.epoch) {
      fail("%s: %s of ns %d is %08x/%u/%llx/%llx/%u, expected %08x/%u/%llx/%llx/%u", name_, what, ns, flags,
           unit_bytes, ull(first), ull(last), epoch, want, e.stage.unit_bytes, ull(e.stage.first),
           ull(e.stage.last), e.epoch);
    }
  }

  Sim& sim_;
  const char* name_;
  Port port_;
  Model model_;
  std::mt19937_64 rng_;
  std::deque<Expected> expected_;
  Command pending_{};
  bool pending_valid_ = false;
  int last_result_ = scope::kCommitNone;
  int result_count_[8] = {};
  int code_count_[32] = {};
  uint64_t max_latency_ = 0;
  uint64_t min_latency_ = ~uint64_t(0);
  uint64_t ignored_ = 0;
  Entry reg_lookup_{};
  Entry ctx_lookup_{};
  int reg_lookup_ns_ = 0;
  int ctx_lookup_ns_ = 0;
  uint64_t lookups_at_write_ = 0;
};

void Sim::tick() {
  if (cycle_ >= kCycleLimit) fail("cycle limit reached");
  for (Bench* bench : benches_) bench->drive();
  top_->clk = 0;
  top_->eval();
  for (Bench* bench : benches_) bench->sample();
  top_->clk = 1;
  top_->eval();
  if (context_->gotError()) fail("assertion failed (cycle %llu)", static_cast<unsigned long long>(cycle_));
  ++cycle_;
}

// Reset in the middle of whatever is running
void Sim::reset_pulse(int cycles) {
  top_->rst_n = 0;
  for (Bench* bench : benches_) bench->on_reset();
  for (int i = 0; i < cycles; ++i) {
    top_->clk = 0;
    top_->eval();
    for (Bench* bench : benches_) bench->check_in_reset();
    top_->clk = 1;
    top_->eval();
    ++cycle_;
  }
  top_->clk = 0;
  top_->rst_n = 1;
  top_->eval();
}

Stage linear(uint32_t base, uint32_t shift, uint32_t unit_bytes, uint64_t first, uint64_t last, bool limit44) {
  Stage s;
  s.base = base;
  s.shift = shift;
  s.unit_bytes = unit_bytes;
  s.first = first;
  s.last = last;
  s.limit44 = limit44;
  return s;
}

Stage rotation(uint32_t base, uint32_t m, uint32_t unit_bytes, uint64_t first, uint64_t last, bool limit44) {
  Stage s;
  s.rotate = true;
  s.base = base;
  s.modulus_m1 = m - 1;
  s.unit_bytes = unit_bytes;
  s.first = first;
  s.last = last;
  s.limit44 = limit44;
  return s;
}

void idle(Sim& sim, int cycles) {
  for (int i = 0; i < cycles; ++i) sim.tick();
}

// Index, enable, unit size, range and slot checks at their edges
void test_commit_checks(Bench& b) {
  const int slots = b.model().num_slots();
  const int nss = b.model().num_ns();
  const uint64_t t = kTop;
  Stage good = linear(0, 10, 512, 0, 1000, false);

  if (nss < 32) b.expect_commit(nss, good, scope::kCommitIndex);
  b.expect_commit(31, good, nss == 32 ? scope::kCommitOk : scope::kCommitIndex);
  if (b.command(true, 31, Stage{}) != (nss == 32 ? scope::kCommitOk : scope::kCommitIndex)) {
    fail("%s: disable of ns 31", b.name());
  }

  // A committed entry must be disabled before it is written again
  if (b.command(false, 1, good) != scope::kCommitOk) fail("%s: first commit", b.name());
  if (b.command(false, 1, good) != scope::kCommitEnabled) fail("%s: commit over an enabled entry", b.name());
  if (b.command(true, 1, Stage{}) != scope::kCommitOk) fail("%s: disable", b.name());
  if (b.command(true, 1, Stage{}) != scope::kCommitOk) fail("%s: second disable", b.name());
  if (b.command(false, 1, good) != scope::kCommitOk) fail("%s: commit after disable", b.name());
  if (b.model().entry(1).epoch != 2) fail("%s: epoch after two commits", b.name());
  b.command(true, 1, Stage{});

  // Unit size, with or without a tail
  for (uint32_t bytes : {0u, 1u, 8u, 15u, (1u << 24) + 1, (1u << 24) + 16, (1u << 25) - 16, (1u << 25) - 1}) {
    b.expect_commit(2, linear(0, 10, bytes, 0, 10, false), scope::kCommitUnitSize);
    b.expect_commit(2, rotation(0, 4, bytes, 0, 10, true), scope::kCommitUnitSize);
  }
  for (uint32_t bytes : {16u, 17u, 24u, 31u, 32u, 520u, 528u, 4095u, 4096u, 4097u, (1u << 24) - 1, 1u << 24}) {
    b.expect_commit(2, linear(0, 10, bytes, 0, 10, false), scope::kCommitOk);
    b.expect_commit(2, rotation(0, 4, bytes, 0, 10, true), scope::kCommitOk);
  }

  // Range
  b.expect_commit(2, linear(0, 10, 512, 101, 100, false), scope::kCommitRange);
  b.expect_commit(2, linear(0, 10, 512, t, 0, false), scope::kCommitRange);
  b.expect_commit(2, linear(0, 10, 512, uint64_t(1) << 32, (uint64_t(1) << 32) - 1, false), scope::kCommitRange);
  b.expect_commit(2, linear(0, 10, 512, t, t, false), scope::kCommitOk);
  b.expect_commit(2, linear(0, 0, 512, 0, 0, false), scope::kCommitOk);

  // Linear slot reach: base + (last >> s) - (first >> s)
  uint64_t first = (uint64_t(5) << 10) + 7;
  b.expect_commit(3, linear(slots - 3, 10, 512, first, (uint64_t(7) << 10) + 3, false), scope::kCommitOk);
  b.expect_commit(3, linear(slots - 3, 10, 512, first, uint64_t(8) << 10, false), scope::kCommitSlots);
  b.expect_commit(3, linear(slots - 1, 10, 512, first, (uint64_t(6) << 10) - 1, false), scope::kCommitOk);
  if (slots < 256) b.expect_commit(3, linear(slots, 10, 512, first, first, false), scope::kCommitSlots);
  b.expect_commit(3, linear(255, 10, 512, first, first, false), slots < 256 ? scope::kCommitSlots : scope::kCommitOk);
  b.expect_commit(3, linear(0, 0, 16, 0, uint64_t(1) << 32, false), scope::kCommitSlots);
  b.expect_commit(3, linear(0, 0, 16, 0, 257, false), scope::kCommitSlots);
  b.expect_commit(3, linear(0, 0, 16, t - (slots - 1), t, false), scope::kCommitOk);
  b.expect_commit(3, linear(0, 0, 16, t - slots, t, false), scope::kCommitSlots);
  b.expect_commit(3, linear(0, 32, 16, 0, t, false), scope::kCommitSlots);

  // Rotation slot reach: base + m - 1
  b.expect_commit(4, rotation(slots - 16, 16, 512, 0, 1000, false), scope::kCommitOk);
  b.expect_commit(4, rotation(slots - 15, 16, 512, 0, 1000, false), scope::kCommitSlots);
  b.expect_commit(4, rotation(slots - 3, 3, 512, 0, 1000, false), scope::kCommitOk);
  b.expect_commit(4, rotation(slots - 2, 3, 512, 0, 1000, false), scope::kCommitSlots);
  b.expect_commit(4, rotation(slots - 1, 1, 512, 0, 1000, false), scope::kCommitOk);
  b.expect_commit(4, rotation(255, 1, 512, 0, 1000, false), slots < 256 ? scope::kCommitSlots : scope::kCommitOk);
  b.expect_commit(4, rotation(255, 2, 512, 0, 1000, false), scope::kCommitSlots);

  // Check order: every later check also fails in these
  b.expect_commit(5, linear(255, 0, 8, 10, 0, false), scope::kCommitUnitSize);
  b.expect_commit(5, linear(255, 0, 16, 10, 0, false), scope::kCommitRange);
  b.expect_commit(5, linear(255, 0, 16, 0, t, false), scope::kCommitSlots);
  b.expect_commit(5, linear(255, 0, 16, 0, 1, false), scope::kCommitSlots);
}

// Blocks per key exactly at and one past 2^36 and 2^44
void test_commit_limits(Bench& b) {
  const uint64_t t = kTop;
  const uint64_t l36 = uint64_t(1) << 36;
  const uint64_t l44 = uint64_t(1) << 44;
  const int ok = scope::kCommitOk;
  const int over = scope::kCommitLimit;

  // One key, 16-byte units
  b.expect_commit(0, linear(0, 40, 16, 0, l36 - 1, false), ok);
  b.expect_commit(0, linear(0, 40, 16, 0, l36, false), over);
  b.expect_commit(0, linear(0, 50, 16, 5, 5 + l44 - 1, true), ok);
  b.expect_commit(0, linear(0, 50, 16, 5, 5 + l44, true), over);
  b.expect_commit(0, linear(0, 63, 16, t - l36 + 1, t, false), ok);
  b.expect_commit(0, linear(0, 63, 16, t - l36, t, false), over);

  // Largest unit: 2^20 blocks a unit
  b.expect_commit(0, linear(0, 20, 1u << 24, 0, (uint64_t(1) << 16) - 1, false), ok);
  b.expect_commit(0, linear(0, 20, 1u << 24, 0, uint64_t(1) << 16, false), over);
  b.expect_commit(0, linear(0, 30, 1u << 24, 0, (uint64_t(1) << 24) - 1, true), ok);
  b.expect_commit(0, linear(0, 30, 1u << 24, 0, uint64_t(1) << 24, true), over);

  // Three blocks a unit: the limit falls between two units
  uint64_t units36 = l36 / 3;
  b.expect_commit(0, linear(0, 40, 48, 0, units36 - 1, false), ok);
  b.expect_commit(0, linear(0, 40, 48, 0, units36, false), over);
  uint64_t units44 = l44 / 3;
  b.expect_commit(0, linear(0, 50, 48, 0, units44 - 1, true), ok);
  b.expect_commit(0, linear(0, 50, 48, 0, units44, true), over);

  // Two keys: the larger partial span counts
  uint64_t boundary = uint64_t(1) << 45;
  b.expect_commit(0, linear(0, 45, 16, boundary - 5, boundary + l44 - 1, true), ok);
  b.expect_commit(0, linear(0, 45, 16, boundary - 5, boundary + l44, true), over);
  b.expect_commit(0, linear(0, 45, 16, boundary - l44, boundary + 3, true), ok);
  b.expect_commit(0, linear(0, 45, 16, boundary - l44 - 1, boundary + 3, true), over);
  b.expect_commit(0, linear(0, 37, 16, (uint64_t(1) << 37) - l36, (uint64_t(1) << 37) + l36 - 1, false), ok);
  b.expect_commit(0, linear(0, 37, 16, (uint64_t(1) << 37) - l36, (uint64_t(1) << 37) + l36, false), over);

  // Three or more keys: a full 2^s
  b.expect_commit(0, linear(0, 36, 16, 100, (uint64_t(3) << 36) + 7, false), ok);
  b.expect_commit(0, linear(0, 37, 16, 100, (uint64_t(3) << 37) + 7, false), over);
  b.expect_commit(0, linear(0, 44, 16, 100, (uint64_t(5) << 44), true), ok);
  b.expect_commit(0, linear(0, 45, 16, 100, (uint64_t(5) << 45), true), over);
  b.expect_commit(0, linear(0, 32, 256, 0, (uint64_t(7) << 32) - 1, false), ok);
  b.expect_commit(0, linear(0, 33, 256, 0, (uint64_t(7) << 33) - 1, false), over);
  b.expect_commit(0, linear(0, 63, 16, 0, t, true), over);

  // Rotation: ceil((last - first + 1) / m) units a key
  uint64_t span = 3 * l36;
  b.expect_commit(0, rotation(0, 3, 16, t - span + 1, t, false), ok);
  b.expect_commit(0, rotation(0, 3, 16, t - span, t, false), over);
  b.expect_commit(0, rotation(0, 3, 16, t - span + 3, t, false), ok);
  b.expect_commit(0, rotation(0, 3, 16, t - 15, t, false), ok);
  b.expect_commit(0, rotation(0, 7, 16, 0, 7 * l44 - 1, true), ok);
  b.expect_commit(0, rotation(0, 7, 16, 0, 7 * l44, true), over);
  b.expect_commit(0, rotation(0, 7, 16, 0, 7 * l44 - 7, true), ok);
  b.expect_commit(0, rotation(0, 1, 16, 0, l36 - 1, false), ok);
  b.expect_commit(0, rotation(0, 1, 16, 0, l36, false), over);
  b.expect_commit(0, rotation(0, 16, 16, 0, t, true), over);
  b.expect_commit(0, rotation(0, 16, 1u << 24, 0, 16 * (uint64_t(1) << 24) - 1, true), ok);
  b.expect_commit(0, rotation(0, 16, 1u << 24, 0, 16 * (uint64_t(1) << 24), true), over);
  b.expect_commit(0, rotation(0, 11, 48, 1, 11 * units36, false), ok);
  b.expect_commit(0, rotation(0, 11, 48, 1, 11 * units36 + 1, false), over);

  // Units with a tail count it as a block: 17 and 31 bytes are 2 blocks,
  // 520 bytes 33, 4095 bytes 256 and 4097 bytes 257
  for (uint32_t bytes : {17u, 31u}) {
    b.expect_commit(0, linear(0, 40, bytes, 0, l36 / 2 - 1, false), ok);
    b.expect_commit(0, linear(0, 40, bytes, 0, l36 / 2, false), over);
    b.expect_commit(0, linear(0, 50, bytes, 9, 9 + l44 / 2 - 1, true), ok);
    b.expect_commit(0, linear(0, 50, bytes, 9, 9 + l44 / 2, true), over);
    b.expect_commit(0, rotation(0, 3, bytes, 0, 3 * (l36 / 2) - 1, false), ok);
    b.expect_commit(0, rotation(0, 3, bytes, 0, 3 * (l36 / 2), false), over);
    b.expect_commit(0, rotation(0, 7, bytes, 0, 7 * (l44 / 2) - 1, true), ok);
    b.expect_commit(0, rotation(0, 7, bytes, 0, 7 * (l44 / 2), true), over);
  }
  b.expect_commit(0, linear(0, 30, 4095, 0, l36 / 256 - 1, false), ok);
  b.expect_commit(0, linear(0, 30, 4095, 0, l36 / 256, false), over);
  b.expect_commit(0, rotation(0, 16, 4095, 0, 16 * (l44 / 256) - 1, true), ok);
  b.expect_commit(0, rotation(0, 16, 4095, 0, 16 * (l44 / 256), true), over);
  for (uint32_t blocks : {33u, 257u}) {
    uint32_t bytes = blocks == 33 ? 520 : 4097;
    uint64_t fit36 = l36 / blocks;
    uint64_t fit44 = l44 / blocks;
    b.expect_commit(0, linear(0, 40, bytes, 0, fit36 - 1, false), ok);
    b.expect_commit(0, linear(0, 40, bytes, 0, fit36, false), over);
    b.expect_commit(0, linear(0, 50, bytes, 0, fit44 - 1, true), ok);
    b.expect_commit(0, linear(0, 50, bytes, 0, fit44, true), over);
    b.expect_commit(0, rotation(0, 5, bytes, 0, 5 * fit36 - 1, false), ok);
    b.expect_commit(0, rotation(0, 5, bytes, 0, 5 * fit36, false), over);
    b.expect_commit(0, rotation(0, 5, bytes, 0, 5 * fit44 - 1, true), ok);
    b.expect_commit(0, rotation(0, 5, bytes, 0, 5 * fit44, true), over);
    // Whole blocks alone would still fit one unit past the limit
    b.expect_commit(0, linear(0, 40, bytes - bytes % 16, 0, fit36, false), ok);
  }
}

void test_random_commits(Bench& b, int count) {
  for (int i = 0; i < count; ++i) {
    int ns = b.random_ns();
    if (b.chance(0.3)) {
      b.command(true, ns, Stage{});
    } else {
      b.command(false, ns, b.random_stage());
    }
  }
}

// Every N of the top rotation range, and a linear scope across key boundaries
void test_directed_resolution(Sim& sim, Bench& b, Port& port) {
  const uint64_t t = kTop;
  const int slots = b.model().num_slots();
  b.command(true, 0, Stage{});
  b.command(true, 1, Stage{});
  if (b.command(false, 0, rotation(slots - 3, 3, 4096, t - 15, t, false)) != scope::kCommitOk) {
    fail("%s: top rotation scope refused", b.name());
  }
  if (b.command(false, 1, linear(2, 8, 512, 1000, 1000 + 5 * 256, false)) != scope::kCommitOk) {
    fail("%s: linear scope refused", b.name());
  }
  uint16_t epoch0 = b.model().entry(0).epoch;
  uint16_t epoch1 = b.model().entry(1).epoch;
  std::vector<std::pair<int, uint64_t>> requests;
  for (uint64_t n = t - 18; n != 2; ++n) requests.push_back({0, n});
  for (uint64_t key = 3; key <= 10; ++key) {
    for (uint64_t offset : {uint64_t(0) - 1, uint64_t(0), uint64_t(1)}) requests.push_back({1, (key << 8) + offset});
  }
  for (uint64_t n : {uint64_t(999), uint64_t(1000), uint64_t(2280), uint64_t(2281)}) requests.push_back({1, n});
  for (auto& request : requests) {
    b.send_request(request.first, request.first == 0 ? epoch0 : epoch1, request.second);
    sim.tick();
  }
  *port.req_valid = 0;
  // Stale epoch, then a disabled namespace
  b.send_request(0, static_cast<uint16_t>(epoch0 - 1), t);
  sim.tick();
  b.send_request(0, static_cast<uint16_t>(epoch0 + 1), t);
  sim.tick();
  *port.req_valid = 0;
  b.command(true, 0, Stage{});
  b.send_request(0, epoch0, t);
  sim.tick();
  *port.req_valid = 0;
  idle(sim, kScopeLatency + 2);
  b.command(true, 1, Stage{});
}

// Random requests while commits and disables change the table underneath
void test_random_resolution(Sim& sim, Bench& b, int cycles) {
  for (int ns = 0; ns < b.model().num_ns(); ++ns) {
    b.command(true, ns, Stage{});
    b.command(false, ns, b.random_valid_stage());
  }
  b.request_rate = 0.85;
  b.command_rate = 0.02;
  b.busy_poke_rate = 0.05;
  for (int i = 0; i < cycles; ++i) {
    // Keep most namespaces usable so the range checks get exercised
    if (!b.command_pending() && b.chance(0.01)) {
      int ns = static_cast<int>(b.below(b.model().num_ns()));
      if (!b.model().entry(ns).enable) {
        b.command_rate = 0.0;
        b.request_rate = 0.0;
        b.idle_inputs();
        while (b.command_pending()) sim.tick();
        b.command(false, ns, b.random_valid_stage());
        b.request_rate = 0.85;
        b.command_rate = 0.02;
      }
    }
    sim.tick();
  }
  b.request_rate = 0.0;
  b.command_rate = 0.0;
  b.busy_poke_rate = 0.0;
  b.idle_inputs();
  while (b.command_pending() || b.requests_pending()) sim.tick();
}

void test_reset_in_traffic(Sim& sim, Bench& small, Bench& large) {
  for (Bench* b : {&small, &large}) {
    b->request_rate = 0.9;
    b->command_rate = 0.05;
  }
  idle(sim, 300);
  sim.reset_pulse(3);
  for (Bench* b : {&small, &large}) {
    b->request_rate = 0.0;
    b->command_rate = 0.0;
    b->idle_inputs();
  }
  // A command in the first cycle after reset
  int got = small.command(false, 2, linear(1, 12, 4096, 77, 77 + 4096, false));
  if (got != scope::kCommitOk) fail("small: commit right after reset gave %s", commit_name(got));
  idle(sim, 10);
}

}  // namespace

int main(int argc, char** argv) {
  sj_unit::unit_name = "scope";
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Sim sim(context.get());
  Vsj_scope_tb* top = sim.top();

  Port small_port;
  Port large_port;
  SJ_BIND_PORT(small_port, top, sm);
  SJ_BIND_PORT(large_port, top, lg);
  Bench small(sim, "small", small_port, 32, 8, 11);
  Bench large(sim, "large", large_port, 256, 32, 12);
  sim.add(&small);
  sim.add(&large);

  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  sim.reset_pulse(4);

  for (Bench* b : {&small, &large}) {
    test_commit_checks(*b);
    test_commit_limits(*b);
    test_random_commits(*b, 3000);
  }
  test_directed_resolution(sim, small, small_port);
  test_directed_resolution(sim, large, large_port);
  test_random_resolution(sim, small, 60000);
  test_random_resolution(sim, large, 60000);
  test_reset_in_traffic(sim, small, large);
  test_random_resolution(sim, small, 5000);

  for (Bench* b : {&small, &large}) {
    std::printf("%s: commit latency %llu to %llu cycles, %llu commands while busy ignored\n", b->name(),
                static_cast<unsigned long long>(b->min_latency()), static_cast<unsigned long long>(b->max_latency()),
                static_cast<unsigned long long>(b->ignored()));
    std::printf("%s: results", b->name());
    for (int r = 1; r < 8; ++r) std::printf(" %s %d", commit_name(r), b->results(r));
    std::printf("\n%s: resolutions ok %d, disabled %d, epoch %d, scope %d\n", b->name(), b->codes(0), b->codes(1),
                b->codes(12), b->codes(11));
    std::printf("%s: %llu intake lookups in the cycle of their entry's write\n", b->name(),
                static_cast<unsigned long long>(b->lookups_at_write()));
    if (b->lookups_at_write() < 5) fail("%s: too few intake lookups met a table write", b->name());
    for (int r = 1; r < 8; ++r) {
      if (r == scope::kCommitIndex && b->model().num_ns() == 32) continue;
      if (b->results(r) < 20) fail("%s: only %d commits gave %s", b->name(), b->results(r), commit_name(r));
    }
    for (int code : {0, 1, 11, 12}) {
      if (b->codes(code) < 200) fail("%s: only %d resolutions with code %d", b->name(), b->codes(code), code);
    }
  }
  std::printf("PASS scope (%llu checks)\n", static_cast<unsigned long long>(sim.checks()));
  return 0;
}
