// Key commands that meet each other on one slot and on two slots
#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_env.h"

namespace tb {
namespace {

constexpr uint32_t kSlotA = 5;
constexpr uint32_t kSlotB = 9;
constexpr uint32_t kNsA = 0;
constexpr uint32_t kNsB = 1;
constexpr uint32_t kCtx = 3;

enum class Wrap { Good, Integrity, SameKeys, WrongSize };

// A wrapped key and the SLOT_CMD word that loads it. A wrong-size load keeps a good wrapped key
// and flips the size bit of the command, so that the same staging also serves a good load.
struct LoadCmd {
  uint32_t slot = 0;
  bool key256 = false;
  bool command256 = false;
  Bytes key;
  Bytes wrapped;
  uint32_t word() const { return (slot & 0xFFu) | (command256 ? 1u << 8 : 0u) | (1u << 12); }
};

struct KeyCmd {
  bool load = true;
  uint32_t slot = 0;
  uint32_t word = 0;
};

KeyCmd load_of(const LoadCmd& load) { return KeyCmd{true, load.slot, load.word()}; }
KeyCmd zeroize_of(uint32_t slot) { return KeyCmd{false, slot, (slot & 0xFFu) | (2u << 12)}; }

uint32_t ns_of(uint32_t slot) { return slot == kSlotA ? kNsA : kNsB; }

LoadCmd make_load(Env& env, uint32_t slot, bool key256, Wrap wrap) {
  LoadCmd cmd;
  cmd.slot = slot;
  cmd.key256 = key256;
  cmd.command256 = wrap == Wrap::WrongSize ? !key256 : key256;
  if (wrap == Wrap::SameKeys) {
    Bytes half = env.random_bytes(key256 ? 32 : 16);
    cmd.key = half;
    cmd.key.insert(cmd.key.end(), half.begin(), half.end());
  } else {
    cmd.key = env.random_key(key256);
  }
  if (!sj::key_wrap(env.kek().data(), cmd.key, cmd.wrapped)) env.fail("OpenSSL key wrap failed");
  if (wrap == Wrap::Integrity) {
    cmd.wrapped[env.rand_range(0, cmd.wrapped.size() - 1)] ^=
        static_cast<uint8_t>(1u << env.rand_range(0, 7));
  }
  return cmd;
}

void stage(Env& env, const LoadCmd& cmd) {
  for (uint32_t w = 0; w < sj::reg::kKeyWrapWords; w++) {
    uint32_t word = 0;
    for (uint32_t b = 0; b < 4 && 4 * w + b < cmd.wrapped.size(); b++) {
      word |= static_cast<uint32_t>(cmd.wrapped[4 * w + b]) << (8 * b);
    }
    env.wr(sj::reg::kKeyWrap0 + 4 * w, word);
  }
  env.wr(sj::reg::kKeyLen, static_cast<uint32_t>(cmd.wrapped.size()));
}

// The model under one assumption about the moment the second command met the first
struct Branch {
  std::string name;
  sj::Model model;
  std::string dropped;
};

void drop(Branch& branch, const std::string& why) {
  if (branch.dropped.empty()) branch.dropped = why;
}

struct PairResult {
  std::string outcome;
  bool fixed = false;  // the status reads or the outcomes themselves left one choice
  bool slverr = false;
  uint64_t done = UINT64_MAX;
};

// Only the first command's done interrupt is enabled, so the rise of irq times the first command
void arm_irq(Env& env, uint32_t bit) {
  env.wr(sj::reg::kIrqEnable, 0);
  env.wr(sj::reg::kIrqStatus, 0x1E);
  env.wr(sj::reg::kIrqEnable, bit);
}

void read_slots(Env& env, const std::vector<uint32_t>& slots) {
  for (uint32_t slot : slots) {
    env.wr(sj::reg::kSlotSel, slot);
    env.rd(sj::reg::kSlotState);
  }
}

// Settles both engines and keeps the branches whose status registers match the design
void judge(Env& env, std::vector<Branch>& branches, const std::vector<uint32_t>& slots,
           const std::string& what, PairResult& result) {
  env.poll(sj::reg::kLoadStatus, 1, 0, 20000, "the key load");
  env.poll(sj::reg::kZeroStatus, 1, 0, 2000, "the zeroize");
  for (Branch& b : branches) {
    b.model.load_finished();
    if (b.model.zeroize_busy()) b.model.zeroize_finished();
  }

  // Outcomes that agree on every register and key cannot be told apart, so either is fixed
  bool identical = branches.size() == 2;
  if (identical) {
    sj::Model one = branches[0].model;
    sj::Model two = branches[1].model;
    for (uint32_t addr : {sj::reg::kLoadStatus, sj::reg::kZeroStatus, sj::reg::kIrqStatus}) {
      identical = identical && one.read(addr).data == two.read(addr).data;
    }
    for (uint32_t slot : slots) {
      one.write(sj::reg::kSlotSel, slot, 0xF);
      two.write(sj::reg::kSlotSel, slot, 0xF);
      identical = identical &&
                  one.read(sj::reg::kSlotState).data == two.read(sj::reg::kSlotState).data &&
                  one.slot_key(slot) == two.slot_key(slot);
    }
  }
  size_t live = 0;
  for (const Branch& b : branches) live += b.dropped.empty() ? 1 : 0;
  result.fixed = live == 1 || identical;

  std::string seen;
  auto compare = [&](uint32_t addr, const char* name) {
    const uint32_t value = env.rd_raw(addr);
    seen += format(" %s 0x%08x", name, value);
    for (Branch& b : branches) {
      if (!b.dropped.empty()) continue;
      const sj::ApbExpect e = b.model.read(addr);
      if (((value ^ e.data) & e.mask) != 0) {
        drop(b, format("%s reads 0x%08x, expected 0x%08x in bits 0x%08x", name, value,
                       e.data & e.mask, e.mask));
      }
      const std::string message = b.model.observe(addr, value);
      if (!message.empty()) drop(b, message);
    }
  };
  compare(sj::reg::kLoadStatus, "LOAD_STATUS");
  compare(sj::reg::kZeroStatus, "ZERO_STATUS");
  compare(sj::reg::kIrqStatus, "IRQ_STATUS");
  for (uint32_t slot : slots) {
    env.apb(true, sj::reg::kSlotSel, slot);
    for (Branch& b : branches) b.model.write(sj::reg::kSlotSel, slot, 0xF);
    compare(sj::reg::kSlotState, format("SLOT_STATE(%u)", slot).c_str());
  }
  env.count_check();

  const Branch* kept = nullptr;
  for (const Branch& b : branches) {
    if (b.dropped.empty()) {
      kept = &b;
      break;
    }
  }
  if (kept == nullptr) {
    std::string reasons;
    for (const Branch& b : branches) reasons += "; " + b.name + ": " + b.dropped;
    env.mismatch(what + ": no outcome the specification allows fits, seen" + seen + reasons);
    kept = &branches.back();
  }
  result.outcome = kept->name;
  env.model() = kept->model;
}

// The second command's write completes `offset` cycles after the first one's. A status read
// directly before and after the second write, where there is room, tells whether the first
// command was still running at that write.
PairResult run_pair(Env& env, const KeyCmd& first, const KeyCmd& second, uint64_t offset,
                    const std::vector<uint32_t>& slots, const std::string& what,
                    bool at_ready = false) {
  if (!at_ready) read_slots(env, slots);
  env.wr(sj::reg::kSlotSel, first.slot);
  arm_irq(env, first.load ? sj::kIrqLoadDone : sj::kIrqZeroDone);
  if (at_ready) env.wait_km_ready();

  uint64_t rise = UINT64_MAX;
  env.set_cycle_hook([&env, &rise] {
    if (rise == UINT64_MAX && env.top().irq) rise = env.cycle() - 1;
  });
  env.wr(sj::reg::kSlotCmd, first.word);
  const uint64_t first_write = env.cycle() - 1;
  const bool early = offset >= 6;
  env.run(offset - 3 - (early ? 3 : 0));
  const uint32_t status_addr = first.load ? sj::reg::kLoadStatus : sj::reg::kSlotState;
  const uint32_t before = early ? env.rd_raw(status_addr) : 0;
  const ApbOp op = env.apb(true, sj::reg::kSlotCmd, second.word);
  const uint64_t second_write = env.cycle() - 1;
  if (second_write - first_write != offset) env.fail("test setup: second command off its cycle");
  const uint32_t after = env.rd_raw(status_addr);

  std::vector<Branch> branches = {{"running", env.model(), ""}, {"finished", env.model(), ""}};
  if (first.load) {
    branches[1].model.load_finished();
  } else {
    branches[1].model.zeroize_finished();
  }
  for (Branch& b : branches) {
    const sj::ApbExpect e = b.model.write(sj::reg::kSlotCmd, second.word, 0xF);
    if (e.slverr != op.slverr) drop(b, format("PSLVERR %d on the second command", op.slverr));
  }
  if (first.load) {
    if (early && (before & 1u) == 0) drop(branches[0], "LOAD_STATUS idle before the second write");
    if ((after & 1u) != 0 && (!second.load || op.slverr)) {
      drop(branches[1], "LOAD_STATUS still busy after the second write");
    }
  } else {
    if (early && (before & 2u) == 0) drop(branches[0], "slot not closing before the second write");
    if ((after & 2u) != 0) drop(branches[1], "slot still closing after the second write");
  }

  PairResult result;
  result.slverr = op.slverr;
  judge(env, branches, slots,
        format("%s, second write %" PRIu64 " cycles after the first (PSLVERR %d, status before "
               "0x%08x, after 0x%08x)",
               what.c_str(), offset, op.slverr, before, after),
        result);
  env.set_cycle_hook(nullptr);
  result.done = rise == UINT64_MAX ? UINT64_MAX : rise - first_write;
  env.wr(sj::reg::kIrqEnable, 0x1F);
  env.wr(sj::reg::kIrqStatus, 0x1E);
  return result;
}

// One command alone, for the cycles from its write to its done interrupt
uint64_t solo(Env& env, const KeyCmd& command) {
  arm_irq(env, command.load ? sj::kIrqLoadDone : sj::kIrqZeroDone);
  env.wr(sj::reg::kSlotCmd, command.word);
  const uint64_t write = env.cycle() - 1;
  env.wait_until([&env] { return env.top().irq != 0; }, 20000, "the done interrupt");
  const uint64_t done = env.cycle() - 1 - write;
  env.poll(sj::reg::kLoadStatus, 1, 0, 20000, "the key load");
  env.poll(sj::reg::kZeroStatus, 1, 0, 2000, "the zeroize");
  env.model().load_finished();
  if (env.model().zeroize_busy()) env.model().zeroize_finished();
  env.rd(sj::reg::kLoadStatus);
  env.rd(sj::reg::kZeroStatus);
  env.wr(sj::reg::kIrqEnable, 0x1F);
  env.wr(sj::reg::kIrqStatus, 0x1E);
  return done;
}

// A valid slot encrypts a unit as OpenSSL does with its key, an empty one fails it with code 13
void check_slot(Env& env, uint32_t slot) {
  env.wr(sj::reg::kSlotSel, slot);
  const bool valid = (env.rd(sj::reg::kSlotState) & 1u) != 0;
  const Bytes key = env.model().slot_key(slot);
  const uint64_t unit = env.rand_range(0, (1u << 20) - 1);
  IoSpec io = env.make_io(kCtx, kEnc, ns_of(slot), unit, 512,
                          [](uint32_t left) { return std::min(left, 512u); });
  env.captured(kEnc, kCtx).clear();
  env.post_io(io);
  env.drain();
  const Bytes& out = env.captured(kEnc, kCtx);
  if (valid) {
    Bytes want(512);
    if (key.empty() || !sj::xts_unit(key.size() == 64, key.data(), unit, false,
                                     io.payload.data(), want.data(), want.size())) {
      env.fail(format("slot %u reads valid but the model holds no key for it", slot));
    }
    env.check(out == want, format("slot %u does not encrypt unit %" PRIu64
                                  " as OpenSSL does with the key loaded last into it",
                                  slot, unit));
    env.expect_ctx_error(kCtx, sj::kErrNone);
    return;
  }
  const bool zeros = std::all_of(out.begin(), out.end(), [](uint8_t b) { return b == 0; });
  env.check(out.size() == 512 && zeros,
            format("unit of empty slot %u does not leave as zeros", slot));
  env.wr(sj::reg::kCtxSel, kCtx);
  const uint32_t code = (env.rd_raw(sj::reg::kCtxState) >> 8) & 0x1Fu;
  env.check(code == sj::kErrSlot, format("unit of empty slot %u leaves code %u", slot, code));
  env.expect_ctx_error(kCtx, sj::kErrSlot);
  env.clear_errors();
}

void check_and_empty(Env& env, const std::vector<uint32_t>& slots) {
  for (uint32_t slot : slots) check_slot(env, slot);
  for (uint32_t slot : slots) {
    if (env.model().slot_valid(slot)) env.zeroize(slot);
  }
  env.check_status_regs();
}

// Every cycle near the start and near the first command's end, a few points between
std::vector<uint64_t> offsets(uint64_t done) {
  std::set<uint64_t> list;
  if (done < 30) {
    for (uint64_t k = 3; k <= done + 8; k++) list.insert(k);
  } else {
    for (uint64_t k = 3; k <= 14; k++) list.insert(k);
    for (uint64_t k = done - 8; k <= done + 6; k++) list.insert(k);
    for (uint64_t part = 1; part < 4; part++) list.insert(done * part / 4);
  }
  return std::vector<uint64_t>(list.begin(), list.end());
}

// Which outcome each offset of a sweep took, for the log
class Sweep {
 public:
  Sweep(Env& env, std::string name, uint64_t done)
      : env_(env), name_(std::move(name)), done_(done) {}
  void add(uint64_t offset, const PairResult& result) {
    Span& span = spans_[result.outcome + (result.slverr ? " (PSLVERR)" : "")];
    span.first = std::min(span.first, offset);
    span.last = std::max(span.last, offset);
    span.count++;
    if (!result.fixed) free_.insert(offset);
  }
  ~Sweep() {
    std::string line =
        format("%s: first command done after %" PRIu64 " cycles;", name_.c_str(), done_);
    for (const auto& entry : spans_) {
      line += format(" %s at %" PRIu64 " offsets from %" PRIu64 " to %" PRIu64 ";",
                     entry.first.c_str(), entry.second.count, entry.second.first, entry.second.last);
    }
    if (free_.empty()) {
      line += " every outcome fixed by the status reads";
    } else {
      line += format(" open at offsets %" PRIu64 " to %" PRIu64, *free_.begin(), *free_.rbegin());
    }
    env_.note(line);
  }

 private:
  struct Span {
    uint64_t first = UINT64_MAX;
    uint64_t last = 0;
    uint64_t count = 0;
  };
  Env& env_;
  std::string name_;
  uint64_t done_;
  std::map<std::string, Span> spans_;
  std::set<uint64_t> free_;
};

const char* wrap_name(Wrap wrap) {
  switch (wrap) {
    case Wrap::Good:
      return "good";
    case Wrap::Integrity:
      return "integrity failure";
    case Wrap::SameKeys:
      return "K equal to K_T";
    case Wrap::WrongSize:
      return "wrong size";
  }
  return "";
}

// Load of an empty slot met by a zeroize of the same slot, or of a valid other slot
void load_then_zeroize(Env& env, bool key256, Wrap wrap, bool other) {
  const std::vector<uint32_t> slots = other ? std::vector<uint32_t>{kSlotA, kSlotB}
                                            : std::vector<uint32_t>{kSlotA};
  const uint32_t target = other ? kSlotB : kSlotA;
  auto prepare = [&] {
    if (other) env.load_key(kSlotB, !key256, env.random_key(!key256));
    LoadCmd load = make_load(env, kSlotA, key256, wrap);
    stage(env, load);
    return load;
  };
  uint64_t done = solo(env, load_of(prepare()));
  check_and_empty(env, slots);
  Sweep sweep(env, format("load (%s, XTS-AES-%d) then zeroize of %s", wrap_name(wrap),
                          key256 ? 256 : 128, other ? "another slot" : "its slot"),
              done);
  for (uint64_t offset : offsets(done)) {
    LoadCmd load = prepare();
    sweep.add(offset, run_pair(env, load_of(load), zeroize_of(target), offset, slots,
                               "load then zeroize"));
    check_and_empty(env, slots);
  }
}

// Zeroize of a valid (or empty) slot met by a load of the same slot, or of an empty other slot
void zeroize_then_load(Env& env, bool key256, bool valid_before, bool other) {
  const std::vector<uint32_t> slots = other ? std::vector<uint32_t>{kSlotA, kSlotB}
                                            : std::vector<uint32_t>{kSlotA};
  const uint32_t target = other ? kSlotB : kSlotA;
  auto prepare = [&] {
    if (valid_before) env.load_key(kSlotA, !key256, env.random_key(!key256));
    LoadCmd load = make_load(env, target, key256, Wrap::Good);
    stage(env, load);
    return load;
  };
  prepare();
  const uint64_t done = solo(env, zeroize_of(kSlotA));
  check_and_empty(env, slots);
  Sweep sweep(env, format("zeroize of %s slot then load (XTS-AES-%d) of %s",
                          valid_before ? "a valid" : "an empty", key256 ? 256 : 128,
                          other ? "another slot" : "its slot"),
              done);
  for (uint64_t offset : offsets(done)) {
    LoadCmd load = prepare();
    sweep.add(offset, run_pair(env, zeroize_of(kSlotA), load_of(load), offset, slots,
                               "zeroize then load"));
    check_and_empty(env, slots);
  }
}

// Two loads from the same staging, the first of which may be refused by its size bit. A
// `refused` other than Good first gives the same slot a settled load refused for that cause.
void load_then_load(Env& env, bool key256, Wrap first_wrap, bool other, Wrap refused) {
  const std::vector<uint32_t> slots = other ? std::vector<uint32_t>{kSlotA, kSlotB}
                                            : std::vector<uint32_t>{kSlotA};
  auto prepare = [&] {
    if (refused != Wrap::Good) {
      LoadCmd bad = make_load(env, kSlotA, key256, refused);
      const uint32_t want = refused == Wrap::Integrity  ? sj::kLoadIntegrity
                            : refused == Wrap::SameKeys ? sj::kLoadSameKeys
                                                        : sj::kLoadSize;
      const uint32_t got = env.load_wrapped(kSlotA, bad.command256, bad.wrapped,
                                            static_cast<uint32_t>(bad.wrapped.size()));
      env.check(got == want,
                format("refused load of slot %u: result %u, expected %u", kSlotA, got, want));
    }
    LoadCmd load = make_load(env, kSlotA, key256, first_wrap);
    stage(env, load);
    return load;
  };
  const uint64_t done = solo(env, load_of(prepare()));
  check_and_empty(env, slots);
  std::string name = format("load (%s, XTS-AES-%d) then load of %s", wrap_name(first_wrap),
                            key256 ? 256 : 128, other ? "another slot" : "the same slot");
  if (refused != Wrap::Good) {
    name += format(" after a settled load refused for %s", wrap_name(refused));
  }
  Sweep sweep(env, name, done);
  for (uint64_t offset : offsets(done)) {
    LoadCmd first = prepare();
    LoadCmd second = first;
    second.slot = other ? kSlotB : kSlotA;
    second.command256 = key256;
    sweep.add(offset, run_pair(env, load_of(first), load_of(second), offset, slots,
                               "load then load"));
    check_and_empty(env, slots);
  }
}

// rot_kek_valid changes `shift` cycles after the load's write takes effect. A change at or
// before the write fixes the outcome, and a later one leaves it open.
void kek_edge(Env& env, bool fall, int64_t shift, Sweep& sweep) {
  const std::vector<uint32_t> slots = {kSlotA};
  LoadCmd load = make_load(env, kSlotA, env.chance(50), Wrap::Good);
  stage(env, load);
  read_slots(env, slots);
  env.set_kek(env.kek(), fall);
  env.rd(sj::reg::kStatus);
  arm_irq(env, sj::kIrqLoadDone);

  const uint64_t write = env.cycle() + 6 + 2;
  const uint64_t edge = static_cast<uint64_t>(static_cast<int64_t>(write) + shift);
  env.set_cycle_hook([&env, edge, fall] {
    if (env.cycle() == edge) env.set_kek(env.kek(), !fall);
  });
  env.run(6);
  const sj::Model before = env.model();
  const ApbOp op = env.apb(true, sj::reg::kSlotCmd, load.word());
  if (env.cycle() - 1 != write) env.fail("test setup: load write off its cycle");
  env.run(std::max<int64_t>(shift, 0) + 1);
  env.set_cycle_hook(nullptr);

  std::vector<Branch> branches = {{"KEK valid", before, ""}, {"KEK not valid", before, ""}};
  for (size_t i = 0; i < 2; i++) {
    branches[i].model.set_kek(env.kek().data(), i == 0);
    const sj::ApbExpect e = branches[i].model.write(sj::reg::kSlotCmd, load.word(), 0xF);
    if (e.slverr != op.slverr) drop(branches[i], format("PSLVERR %d on the load", op.slverr));
    branches[i].model.set_kek(env.kek().data(), !fall);
  }
  if (shift <= 0) drop(branches[fall ? 0 : 1], "rot_kek_valid changed at or before the write");

  PairResult result;
  result.slverr = op.slverr;
  judge(env, branches, slots,
        format("rot_kek_valid %s %" PRId64 " cycles after the load write", fall ? "falls" : "rises",
               shift),
        result);
  env.rd(sj::reg::kStatus);
  sweep.add(static_cast<uint64_t>(shift + 8), result);
  env.set_kek(env.kek(), true);
  env.wr(sj::reg::kIrqEnable, 0x1F);
  env.wr(sj::reg::kIrqStatus, 0x1E);
  check_and_empty(env, slots);
}

void commit_namespaces(Env& env) {
  env.commit_ns(kNsA, linear_ns(kSlotA, 512));
  env.commit_ns(kNsB, linear_ns(kSlotB, 512));
}

// A slot command whose setup phase is driven in the first cycle after reset answers PSLVERR and
// leaves everything clean, also when reset cut a load short
void after_reset(Env& env, uint64_t load_done) {
  for (bool load : {true, false}) {
    for (bool cut : {false, true}) {
      LoadCmd staged = make_load(env, kSlotA, env.chance(50), Wrap::Good);
      stage(env, staged);
      if (cut) {
        env.wr(sj::reg::kSlotCmd, staged.word());
        env.run(env.rand_range(1, load_done - 4));
      }
      env.reset(static_cast<int>(env.rand_range(1, 3)));
      const uint64_t first_cycle = env.cycle();
      env.wr(sj::reg::kSlotCmd, load ? staged.word() : zeroize_of(kSlotA).word);
      env.check(env.cycle() == first_cycle + 3, "slot command in the first cycle after reset");
      env.wait_km_ready();
      env.wr(sj::reg::kIrqEnable, 0x1F);
      env.rd(sj::reg::kLoadStatus);
      env.rd(sj::reg::kZeroStatus);
      commit_namespaces(env);
      check_and_empty(env, {kSlotA, kSlotB});
    }
  }

  // Pairs back to back as the first slot commands after km_ready rises
  struct AtReady {
    bool zeroize_first;
    bool other;
  };
  for (AtReady pair : {AtReady{false, false}, AtReady{false, true}, AtReady{true, false}}) {
    env.reset(2);
    LoadCmd staged = make_load(env, kSlotA, env.chance(50), Wrap::Good);
    stage(env, staged);
    LoadCmd second = staged;
    second.slot = kSlotB;
    const std::vector<uint32_t> slots = {kSlotA, kSlotB};
    KeyCmd first_cmd = pair.zeroize_first ? zeroize_of(kSlotA) : load_of(staged);
    KeyCmd second_cmd = pair.zeroize_first ? load_of(staged)
                        : pair.other       ? load_of(second)
                                           : zeroize_of(kSlotA);
    PairResult result = run_pair(env, first_cmd, second_cmd, 3, slots,
                                 "first slot commands after km_ready", true);
    env.note(format("at km_ready, %s then %s of %s: %s%s", pair.zeroize_first ? "zeroize" : "load",
                    second_cmd.load ? "load" : "zeroize",
                    pair.other ? "another slot" : "the same slot", result.outcome.c_str(),
                    result.slverr ? " (PSLVERR)" : ""));
    commit_namespaces(env);
    check_and_empty(env, slots);
  }
}

void key_commands_meet(Env& env) {
  env.start();
  env.set_gap(0);
  env.set_ready(Ready::Always);
  env.set_capture(true);
  commit_namespaces(env);

  for (Wrap wrap : {Wrap::Good, Wrap::Integrity, Wrap::SameKeys, Wrap::WrongSize}) {
    for (bool key256 : {false, true}) {
      if (wrap != Wrap::Good && key256 == (wrap == Wrap::Integrity)) continue;
      load_then_zeroize(env, key256, wrap, false);
    }
  }
  load_then_zeroize(env, true, Wrap::Good, true);

  zeroize_then_load(env, false, true, false);
  zeroize_then_load(env, true, true, false);
  zeroize_then_load(env, true, false, false);
  zeroize_then_load(env, false, true, true);

  load_then_load(env, false, Wrap::Good, false, Wrap::Good);
  load_then_load(env, true, Wrap::Good, false, Wrap::Good);
  load_then_load(env, true, Wrap::Good, true, Wrap::Good);
  load_then_load(env, false, Wrap::WrongSize, false, Wrap::Good);
  load_then_load(env, false, Wrap::WrongSize, true, Wrap::Good);
  load_then_load(env, false, Wrap::Good, false, Wrap::Integrity);
  load_then_load(env, true, Wrap::Good, false, Wrap::SameKeys);
  load_then_load(env, false, Wrap::Good, true, Wrap::WrongSize);

  LoadCmd probe = make_load(env, kSlotA, false, Wrap::Good);
  stage(env, probe);
  const uint64_t load_done = solo(env, load_of(probe));
  check_and_empty(env, {kSlotA});
  for (bool fall : {true, false}) {
    Sweep sweep(env, format("rot_kek_valid %s around a load (offset 8 is the write)",
                            fall ? "falling" : "rising"),
                load_done);
    for (int64_t shift = -3; shift <= 3; shift++) kek_edge(env, fall, shift, sweep);
    kek_edge(env, fall, static_cast<int64_t>(load_done / 2), sweep);
  }

  after_reset(env, load_done);
  env.check_status_regs();
}

const int registered[] = {
    register_test("key_commands_meet", 701, key_commands_meet),
};

}  // namespace
}  // namespace tb
