// Status readback, descriptor intake, tweak set-up and egress cases at the edges between units
#include <algorithm>
#include <cinttypes>
#include <map>

#include "tb_env.h"

namespace tb {
namespace {

std::string text(const char* fmt, uint64_t a, uint64_t b = 0, uint64_t c = 0, uint64_t d = 0) {
  char buffer[240];
  std::snprintf(buffer, sizeof(buffer), fmt, a, b, c, d);
  return buffer;
}

uint32_t pick_other(Env& env, uint32_t count, uint32_t avoid) {
  uint32_t value = static_cast<uint32_t>(env.rand_range(0, count - 2));
  return value >= avoid ? value + 1 : value;
}

// Slots with different histories, so that their generations and sizes differ
std::vector<uint32_t> prepare_slots(Env& env) {
  const uint32_t count = std::min<uint32_t>(24, env.build().num_slots);
  std::vector<uint32_t> slots;
  for (uint32_t slot = 0; slot < count; slot++) slots.push_back(slot);
  if (env.build().num_slots / 2 >= count) slots.push_back(env.build().num_slots / 2);
  if (env.build().num_slots > count) slots.push_back(env.build().num_slots - 1);
  for (size_t i = 0; i < slots.size(); i++) {
    const uint32_t slot = slots[i];
    for (size_t turn = 0; turn < i % 3; turn++) {
      env.load_key(slot, turn % 2 == 0, env.random_key(turn % 2 == 0));
      env.zeroize(slot);
    }
    if (i % 4 != 3) {
      const bool key256 = i % 2 == 1;
      env.load_key(slot, key256, env.random_key(key256));
    }
  }
  return slots;
}

// Namespaces with different epochs, every other one left disabled
void prepare_namespaces(Env& env, uint32_t base_slot) {
  std::vector<uint32_t> list;
  for (uint32_t ns = 0; ns < std::min<uint32_t>(12, env.build().num_ns); ns++) list.push_back(ns);
  if (env.build().num_ns > 12) list.push_back(env.build().num_ns - 2);
  for (size_t position = 0; position < list.size(); position++) {
    const uint32_t ns = list[position];
    const uint32_t commits = 1 + static_cast<uint32_t>(position);
    for (uint32_t k = 0; k < commits; k++) {
      env.commit_ns(ns, linear_ns(base_slot, 512 + 16 * ns));
      if (k + 1 < commits || ns % 2 == 1) env.disable_ns(ns);
    }
  }
}

// Contexts idle, busy in either direction, or holding codes 7 and 8
void prepare_contexts(Env& env, uint32_t count, std::vector<IoSpec>& parked) {
  for (uint32_t ctx = 0; ctx < count; ctx++) {
    switch (ctx % 5) {
      case 1:
      case 2: {
        const int dir = ctx % 5 == 1 ? kEnc : kDec;
        IoSpec io = env.make_io(ctx, dir, 0, env.rand_range(0, 1000), 1024,
                                [](uint32_t left) { return std::min(512u, left); });
        env.post_desc(make_desc(ctx, dir, 0, io.unit, io.bytes));
        parked.push_back(io);
        break;
      }
      case 3:
        env.post_chunk(env.chance(50) ? kEnc : kDec, ctx, env.random_bytes(20));
        break;
      case 4: {
        IoSpec io = env.make_io(ctx, kEnc, 0, env.rand_range(0, 1000), 512,
                                [](uint32_t left) { return left; });
        env.post_desc(make_desc(ctx, kEnc, 0, io.unit, io.bytes));
        env.drain();
        env.post_chunk(kDec, ctx, env.random_bytes(32));
        parked.push_back(io);
        break;
      }
      default:
        break;
    }
  }
  env.drain();
}

void send_parked(Env& env, const std::vector<IoSpec>& parked) {
  for (const IoSpec& io : parked) {
    size_t offset = 0;
    for (uint32_t size : io.chunks) {
      env.post_chunk(io.dir, io.ctx,
                     Bytes(io.payload.begin() + static_cast<long>(offset),
                           io.payload.begin() + static_cast<long>(offset + size)));
      offset += size;
    }
  }
  env.drain();
}

// A select register written and its state register read in the very next transfer, with the
// select moving to a different index every time
void select_sweep(Env& env, const std::vector<uint32_t>& slots, uint32_t contexts, int reads) {
  uint32_t ns = 0;
  uint32_t slot_index = 0;
  uint32_t ctx = 0;
  for (int i = 0; i < reads; i++) {
    switch (env.rand_range(0, 5)) {
      case 0:
        ns = pick_other(env, env.build().num_ns, ns);
        env.wr(sj::reg::kNsSel, ns);
        env.rd(sj::reg::kNsState);
        break;
      case 1:
        slot_index = pick_other(env, static_cast<uint32_t>(slots.size()), slot_index);
        env.wr(sj::reg::kSlotSel, slots[slot_index]);
        env.rd(sj::reg::kSlotState);
        break;
      case 2:
        ctx = pick_other(env, contexts, ctx);
        env.wr(sj::reg::kCtxSel, ctx);
        env.rd(sj::reg::kCtxState);
        break;
      case 3:
        // All three selects first, then the three states
        ns = pick_other(env, env.build().num_ns, ns);
        slot_index = pick_other(env, static_cast<uint32_t>(slots.size()), slot_index);
        ctx = pick_other(env, contexts, ctx);
        env.wr(sj::reg::kNsSel, ns);
        env.wr(sj::reg::kSlotSel, slots[slot_index]);
        env.wr(sj::reg::kCtxSel, ctx);
        env.rd(sj::reg::kCtxState);
        env.rd(sj::reg::kSlotState);
        env.rd(sj::reg::kNsState);
        break;
      case 4:
        // A select out of range reads back its own value
        env.wr(sj::reg::kNsSel, static_cast<uint32_t>(env.rand_range(0, 31)));
        env.rd(sj::reg::kNsSel);
        env.wr(sj::reg::kSlotSel, static_cast<uint32_t>(env.rand_range(0, 255)));
        env.rd(sj::reg::kSlotSel);
        env.wr(sj::reg::kNsSel, ns);
        env.wr(sj::reg::kSlotSel, slots[slot_index]);
        break;
      default:
        env.rd(sj::reg::kNsState);
        env.rd(sj::reg::kSlotState);
        env.rd(sj::reg::kCtxState);
        break;
    }
  }
}

void select_readback(Env& env) {
  env.start();
  env.set_gap(0);
  env.set_ready(Ready::Always);
  const std::vector<uint32_t> slots = prepare_slots(env);
  prepare_namespaces(env, 0);
  const uint32_t contexts = std::min<uint32_t>(40, env.build().num_ctx);
  std::vector<IoSpec> parked;
  prepare_contexts(env, contexts, parked);
  select_sweep(env, slots, contexts, 600);

  // The same with the other direction's traffic running on contexts whose state does not change
  std::vector<IoSpec> ios;
  for (uint32_t i = 0; i < 24; i++) {
    const uint32_t ctx = contexts + i % 8;
    ios.push_back(env.make_io(ctx, i % 2 == 0 ? kEnc : kDec, 0, env.rand_range(0, 100000), 4096,
                              [](uint32_t left) { return std::min(512u, left); }));
  }
  env.post_interleaved(ios, 8);
  select_sweep(env, slots, contexts, 200);
  env.drain();

  send_parked(env, parked);
  select_sweep(env, slots, contexts, 100);
  env.check_ctx_codes();
  env.check_status_regs();
}

// NS_STATE of the target while its command runs reads its old or its new value, never goes back,
// and reads the new value once NS_CMD shows idle. Other namespaces read their own entry.
void poll_ns_command(Env& env, uint32_t ns, bool commit, const sj::NsConfig& cfg,
                     bool move_select) {
  if (commit) {
    env.write_ns_staging(ns, cfg);
  } else {
    env.wr(sj::reg::kNsSel, ns);
  }
  const uint32_t before = env.model().read(sj::reg::kNsState).data;
  env.wr(sj::reg::kNsCmd, commit ? 1u : 2u);
  const uint32_t after = env.model().read(sj::reg::kNsState).data;
  env.check(before != after, "test setup: the command changes NS_STATE");
  const uint64_t start = env.cycle();
  bool seen_new = false;
  bool first = true;
  while (true) {
    const uint32_t command = env.rd_raw(sj::reg::kNsCmd);
    if (first && commit) {
      env.check((command & 1u) != 0, text("NS_CMD busy in the transfer after the commit of "
                                          "namespace %" PRIu64, ns));
    }
    first = false;
    if ((command & 1u) == 0) break;
    if (env.cycle() - start > 2000) env.fail("NS_CMD stays busy");
    if (move_select) {
      const uint32_t other = pick_other(env, env.build().num_ns, ns);
      env.wr(sj::reg::kNsSel, other);
      const uint32_t value = env.rd_raw(sj::reg::kNsState);
      const uint32_t expect = env.model().read(sj::reg::kNsState).data;
      env.check(value == expect,
                text("NS_STATE of namespace %" PRIu64 " reads 0x%08" PRIx64 " while namespace %" PRIu64
                     " runs a command, expected 0x%08" PRIx64,
                     other, value, ns, expect));
      env.wr(sj::reg::kNsSel, ns);
    }
    const uint32_t value = env.rd_raw(sj::reg::kNsState);
    if (value == after) seen_new = true;
    env.check(value == after || (value == before && !seen_new),
              text("NS_STATE of namespace %" PRIu64 " reads 0x%08" PRIx64
                   " during its command, old 0x%08" PRIx64 " new 0x%08" PRIx64,
                   ns, value, before, after));
  }
  env.model().ns_command_finished();
  env.rd(sj::reg::kNsState);
  env.rd(sj::reg::kNsCmd);
  env.rd(sj::reg::kIrqStatus);
  env.wr(sj::reg::kIrqStatus, sj::kIrqNsDone);
}

// SLOT_STATE of a slot being loaded reads empty or loaded, never goes back, and reads loaded
// once LOAD_STATUS shows idle
void poll_load(Env& env, uint32_t slot, bool key256, bool move_select,
               const std::vector<uint32_t>& others) {
  Bytes wrapped;
  if (!sj::key_wrap(env.kek().data(), env.random_key(key256), wrapped)) env.fail("key wrap");
  for (uint32_t w = 0; w < sj::reg::kKeyWrapWords; w++) {
    uint32_t word = 0;
    for (uint32_t b = 0; b < 4 && 4 * w + b < wrapped.size(); b++) {
      word |= static_cast<uint32_t>(wrapped[4 * w + b]) << (8 * b);
    }
    env.wr(sj::reg::kKeyWrap0 + 4 * w, word);
  }
  env.wr(sj::reg::kKeyLen, static_cast<uint32_t>(wrapped.size()));
  env.wr(sj::reg::kSlotSel, slot);
  const uint32_t before = env.rd(sj::reg::kSlotState);
  env.check((before & 3u) == 0, "test setup: the loaded slot starts empty");
  env.wr(sj::reg::kSlotCmd, slot | (key256 ? 1u << 8 : 0u) | (1u << 12));
  const uint32_t loaded = 1u | (key256 ? 4u : 0u);
  const uint64_t start = env.cycle();
  bool seen_new = false;
  bool first = true;
  while (true) {
    const uint32_t status = env.rd_raw(sj::reg::kLoadStatus);
    if (first) env.check((status & 1u) != 0, "LOAD_STATUS busy in the transfer after the load");
    first = false;
    if ((status & 1u) == 0) break;
    if (env.cycle() - start > 20000) env.fail("LOAD_STATUS stays busy");
    if (move_select) {
      env.wr(sj::reg::kSlotSel, others[env.rand_range(0, others.size() - 1)]);
      env.rd(sj::reg::kSlotState);
      env.wr(sj::reg::kSlotSel, slot);
    }
    const uint32_t value = env.rd_raw(sj::reg::kSlotState);
    const bool is_new = (value & 0xFFFFu) == loaded && (value >> 16) != (before >> 16);
    // The size bit of an empty slot has no meaning
    const bool is_old = ((value ^ before) & ~4u) == 0;
    if (is_new) seen_new = true;
    env.check(is_new || (is_old && !seen_new),
              text("SLOT_STATE of slot %" PRIu64 " reads 0x%08" PRIx64
                   " during its load, before 0x%08" PRIx64,
                   slot, value, before));
  }
  env.model().load_finished();
  env.rd(sj::reg::kLoadStatus);
  env.rd(sj::reg::kSlotState);
  env.check(env.model().slot_valid(slot), "test setup: the model loaded the slot");
}

// SLOT_STATE of a slot being zeroized shows it closing from the first read after the write, and
// empty with a new generation once ZERO_STATUS shows done
void poll_zeroize(Env& env, uint32_t slot, bool move_select, const std::vector<uint32_t>& others) {
  env.wr(sj::reg::kSlotSel, slot);
  const uint32_t before = env.rd(sj::reg::kSlotState);
  env.check((before & 1u) != 0, "test setup: the zeroized slot starts valid");
  env.wr(sj::reg::kSlotCmd, slot | (2u << 12));
  const uint64_t start = env.cycle();
  bool seen_empty = false;
  while (true) {
    const uint32_t value = env.rd_raw(sj::reg::kSlotState);
    const bool closing = (value & 0xFFFAu) == 2u;
    const bool empty = (value & 0xFFFBu) == 0u && (value >> 16) != (before >> 16);
    if (empty) seen_empty = true;
    env.check((closing && !seen_empty) || empty,
              text("SLOT_STATE of slot %" PRIu64 " reads 0x%08" PRIx64
                   " after its zeroize was written, before 0x%08" PRIx64,
                   slot, value, before));
    const uint32_t status = env.rd_raw(sj::reg::kZeroStatus);
    if ((status & 1u) == 0) break;
    if (env.cycle() - start > 2000) env.fail("ZERO_STATUS stays busy");
    if (move_select) {
      env.wr(sj::reg::kSlotSel, others[env.rand_range(0, others.size() - 1)]);
      env.rd(sj::reg::kSlotState);
      env.wr(sj::reg::kSlotSel, slot);
    }
  }
  env.model().zeroize_finished();
  env.rd(sj::reg::kZeroStatus);
  env.rd(sj::reg::kSlotState);
}

void status_polling(Env& env) {
  env.start();
  env.set_gap(0);
  env.set_ready(Ready::Always);
  const std::vector<uint32_t> slots = prepare_slots(env);
  std::vector<uint32_t> others(slots.begin() + 4, slots.end());
  for (uint32_t ns = 0; ns < std::min<uint32_t>(8, env.build().num_ns); ns++) {
    env.commit_ns(ns, linear_ns(0, 512));
    if (ns % 2 == 1) env.disable_ns(ns);
  }

  // Slots 0 to 3 are loaded and zeroized over and over, the rest stay as prepared
  for (int round = 0; round < 8; round++) {
    const bool move_select = round % 2 == 1;
    for (uint32_t slot = 0; slot < 4; slot++) {
      if (env.model().slot_valid(slot)) {
        poll_zeroize(env, slot, move_select, others);
      } else {
        poll_load(env, slot, env.chance(50), move_select, others);
      }
    }
  }

  // Each namespace disabled and committed again with another unit size
  for (int round = 0; round < 3; round++) {
    for (uint32_t ns = 0; ns < std::min<uint32_t>(8, env.build().num_ns); ns++) {
      const bool move_select = (ns + static_cast<uint32_t>(round)) % 2 == 1;
      env.wr(sj::reg::kNsSel, ns);
      const bool enabled = (env.model().read(sj::reg::kNsState).data & 1u) != 0;
      if (enabled) poll_ns_command(env, ns, false, sj::NsConfig{}, move_select);
      const uint32_t unit = env.chance(50) ? 4096 : static_cast<uint32_t>(env.rand_range(16, 9000));
      poll_ns_command(env, ns, true, linear_ns(static_cast<uint32_t>(env.rand_range(0, 3)), unit),
                      move_select);
    }
  }
  env.check_status_regs();
}

// Descriptors presented around the cycle in which a disable or commit of their namespace
// completes. The completion is taken from the namespace interrupt, the only one enabled, which
// rises one cycle after it.
struct Meeting {
  bool armed = false;
  bool waiting = false;
  size_t commands_seen = 0;
  int64_t offset = 0;
  uint64_t post_at = 0;
  IoSpec io;
  int64_t desc_id = -1;
  uint64_t presented = UINT64_MAX;
  uint64_t irq_rise = UINT64_MAX;
  int64_t lead = INT64_MIN;  // cycles from the start of the command sequence, when set
};

void desc_meets_command(Env& env) {
  env.start();
  env.set_gap(0);
  env.set_ready(Ready::Random, 80);
  env.load_slots(0, 4);
  env.wr(sj::reg::kIrqEnable, sj::kIrqNsDone);

  Meeting meeting;
  env.set_cycle_hook([&env, &meeting] {
    if (meeting.armed && env.commands().size() > meeting.commands_seen) {
      meeting.armed = false;
      meeting.waiting = true;
      meeting.post_at = static_cast<uint64_t>(static_cast<int64_t>(env.commands().back().write) +
                                              meeting.offset);
    }
    if (meeting.waiting && env.cycle() + 1 >= meeting.post_at) {
      meeting.waiting = false;
      meeting.desc_id = env.post_io(meeting.io);
    }
    if (meeting.desc_id >= 0 && meeting.presented == UINT64_MAX && env.desc_on_port() != nullptr) {
      meeting.presented = env.desc_presented();
    }
    if (meeting.irq_rise == UINT64_MAX && env.top().irq) meeting.irq_rise = env.cycle();
  });

  // Linear scopes of whole blocks and of units with a tail, which take 34 cycles longer at intake
  const sj::NsConfig configs[2][2] = {
      {linear_ns(0, 512), linear_ns(1, 4096)},
      {linear_ns(2, 520), linear_ns(3, 31)},
  };
  // A descriptor due before the hook can see the write is placed from the cycle the command
  // sequence starts, which is a fixed number of cycles ahead of the write
  uint64_t started = 0;
  auto command = [&env, &meeting, &started](uint32_t ns, bool commit, const sj::NsConfig& cfg) {
    // irq follows IRQ_STATUS one cycle later, so the level of the last command is gone after two
    env.wr(sj::reg::kIrqStatus, sj::kIrqNsDone);
    env.run(2);
    meeting.irq_rise = UINT64_MAX;
    if (meeting.armed && meeting.lead != INT64_MIN) {
      meeting.armed = false;
      meeting.waiting = true;
      meeting.post_at = env.cycle();
      if (meeting.lead < 1) {
        env.run(static_cast<uint64_t>(1 - meeting.lead));
      } else {
        meeting.post_at += static_cast<uint64_t>(meeting.lead);
      }
    }
    started = env.cycle();
    if (commit) {
      env.commit_ns(ns, cfg);
    } else {
      env.disable_ns(ns);
    }
  };

  // Cycles from the write of NS_CMD to the completion, for each kind of command
  std::map<std::pair<uint32_t, int>, int64_t> span;
  std::map<int, int64_t> write_lag;
  for (uint32_t ns = 0; ns < 2; ns++) {
    for (int k = 0; k < 2; k++) {
      meeting = Meeting{};
      command(ns, true, configs[ns][k]);
      span[{ns, k}] = static_cast<int64_t>(meeting.irq_rise - 1 - env.commands().back().write);
      write_lag[1] = static_cast<int64_t>(env.commands().back().write - started);
      meeting = Meeting{};
      command(ns, false, configs[ns][k]);
      span[{ns, 2}] = static_cast<int64_t>(meeting.irq_rise - 1 - env.commands().back().write);
      write_lag[0] = static_cast<int64_t>(env.commands().back().write - started);
    }
    env.note(text("namespace %" PRIu64 ": commit takes %" PRIu64 " and %" PRIu64
                  " cycles, disable %" PRIu64,
                  ns, static_cast<uint64_t>(span[{ns, 0}]), static_cast<uint64_t>(span[{ns, 1}]),
                  static_cast<uint64_t>(span[{ns, 2}])));
    meeting = Meeting{};
    command(ns, true, configs[ns][1]);
  }

  std::vector<int64_t> deltas;
  for (int64_t d = -12; d <= 6; d++) deltas.push_back(d);
  for (int64_t d : {-20, -30, -36, -38, -40, -44}) deltas.push_back(d);
  // Presentation cycle minus completion cycle, counted by namespace and command
  std::map<std::pair<uint32_t, int>, std::map<int64_t, int>> hits;
  uint32_t ctx = 0;
  int version[2] = {1, 1};
  for (int64_t delta : deltas) {
    for (uint32_t ns = 0; ns < 2; ns++) {
      for (int kind = 0; kind < 2; kind++) {
        const bool commit = kind == 1;
        const int next = version[ns] ^ 1;
        const sj::NsConfig& cfg = configs[ns][commit ? next : version[ns]];
        const int64_t length = span[{ns, commit ? next : 2}];
        meeting = Meeting{};
        meeting.armed = true;
        meeting.commands_seen = env.commands().size();
        meeting.offset = length + delta;
        if (meeting.offset < 4) meeting.lead = write_lag[kind] + meeting.offset;
        const uint32_t unit_bytes = cfg.unit_bytes;
        const uint32_t units = unit_bytes < 64 ? 8 : 2;
        meeting.io = env.make_io(ctx, env.chance(50) ? kEnc : kDec, ns, env.rand_range(0, 100000),
                                 units * unit_bytes,
                                 [&env](uint32_t left) { return env.random_chunk_size(left); });
        ctx = (ctx + 1) % env.build().num_ctx;
        command(ns, commit, cfg);
        if (commit) version[ns] = next;
        env.drain();
        env.check_ctx_code(meeting.io.ctx);
        env.clear_errors();
        env.check(meeting.presented != UINT64_MAX && meeting.irq_rise != UINT64_MAX,
                  "test setup: descriptor presented and command completed");
        const int64_t seen = static_cast<int64_t>(meeting.presented) -
                             static_cast<int64_t>(meeting.irq_rise - 1);
        hits[{ns, kind}][seen]++;
      }
    }
  }
  env.set_cycle_hook(nullptr);

  for (uint32_t ns = 0; ns < 2; ns++) {
    for (int kind = 0; kind < 2; kind++) {
      auto& counts = hits[{ns, kind}];
      std::string seen;
      for (const auto& entry : counts) {
        seen += " " + std::to_string(entry.first) + ":" + std::to_string(entry.second);
      }
      env.note(text("namespace %" PRIu64 ", ", ns) + (kind == 1 ? "commit" : "disable") +
               ", descriptors by cycle from the completion:" + seen);
      for (int64_t d = -1; d <= 1; d++) {
        env.check(counts[d] > 0, text("namespace %" PRIu64 ": a descriptor presented at cycle "
                                      "%" PRIu64 " (of -1, 0, 1) from the completion of a command",
                                      ns, static_cast<uint64_t>(d + 1)));
      }
    }
  }
  const TrafficStats& s = env.stats();
  env.note(text("%" PRIu64 " descriptors could go either way: %" PRIu64 " failed, %" PRIu64
                " ran, %" PRIu64 " fit both",
                s.two_outcomes, s.two_failed, s.two_ran, s.two_either));
  env.note(text("%" PRIu64 " I/Os met a command, %" PRIu64 " failed", s.exposed_ios,
                s.failed_ios));
  env.check_ctx_codes();
  env.clear_errors();
  env.check_status_regs();
}

// Many contexts on both directions, each sending one block or one beat a chunk, on units of one
// and two blocks, so that a tweak is set up for almost every beat
void tweak_rate(Env& env) {
  env.start();
  env.set_gap(0);
  env.load_slots(0, 8);
  env.commit_ns(0, linear_ns(0, 16));
  env.commit_ns(1, rotation_ns(1, 4, 32, 0, 1ull << 30, true));
  env.commit_ns(2, linear_ns(5, 512));
  const uint32_t contexts = std::min<uint32_t>(env.build().lanes > 1 ? 128 : 48,
                                               env.build().num_ctx);
  const uint32_t beat = static_cast<uint32_t>(kBeatBytes);

  // Egress ready 70% and 30% of cycles with back-to-back ingress, then ingress gaps
  const int percents[] = {70, 30, 90};
  for (int percent : percents) {
    env.set_ready(Ready::Random, percent);
    env.set_gap(percent == 90 ? 40 : 0);
    std::vector<IoSpec> ios;
    for (uint32_t i = 0; i < 4 * contexts; i++) {
      const uint32_t ns = i % 3;
      const uint32_t chunk = env.chance(50) ? 16u : beat;
      ios.push_back(env.make_io(i % contexts, (i / contexts + i) % 2 == 0 ? kEnc : kDec, ns,
                                env.rand_range(0, 1ull << 19),
                                16 * static_cast<uint32_t>(env.rand_range(2, 32)),
                                [chunk](uint32_t left) { return std::min(chunk, left); }));
    }
    env.post_interleaved(ios, contexts, true);
    env.drain(2000000);
    for (uint32_t ctx = 0; ctx < contexts; ctx++) env.expect_ctx_error(ctx, sj::kErrNone);
    env.note(text("egress %" PRIu64 "%% ready: ingress stalled %" PRIu64 " and %" PRIu64
                  " cycles of %" PRIu64 " beats",
                  static_cast<uint64_t>(percent), env.ingress_stalled(kEnc),
                  env.ingress_stalled(kDec), env.ingress_beats(kEnc) + env.ingress_beats(kDec)));
  }

  // One-block I/Os, a descriptor for every block
  env.set_ready(Ready::Random, 70);
  env.set_gap(0);
  std::vector<IoSpec> ios;
  for (uint32_t i = 0; i < 3 * contexts; i++) {
    ios.push_back(env.make_io(i % contexts, i % 2 == 0 ? kEnc : kDec, 0,
                              env.rand_range(0, 1ull << 19), 16,
                              [](uint32_t left) { return left; }));
  }
  env.post_interleaved(ios, contexts, true);
  env.drain();
  for (uint32_t ctx = 0; ctx < contexts; ctx++) env.expect_ctx_error(ctx, sj::kErrNone);
  env.check_status_regs();
}

// Zeroize and reload of a slot while one-block chunks of many contexts read keys of four slots
// in turn, so that the zeroize meets key reads in every cycle
void zeroize_short_units(Env& env) {
  env.start();
  env.set_gap(0);
  env.set_ready(Ready::Random, 80);
  env.load_slots(0, 8);
  env.commit_ns(0, rotation_ns(0, 4, 16, 0, 1ull << 30, true));
  env.commit_ns(1, linear_ns(4, 32));
  const uint32_t contexts = std::min<uint32_t>(env.build().lanes > 1 ? 64 : 48,
                                               env.build().num_ctx);
  const int rounds = env.build().lanes > 1 ? 4 : 6;
  const uint32_t beat = static_cast<uint32_t>(kBeatBytes);

  auto post_batch = [&](int round, uint32_t max_blocks) {
    std::vector<IoSpec> ios;
    for (uint32_t i = 0; i < 2 * contexts; i++) {
      const uint32_t chunk = env.chance(50) ? 16u : beat;
      ios.push_back(env.make_io(i % contexts, (i + static_cast<uint32_t>(round)) % 2 == 0 ? kEnc
                                                                                     : kDec,
                                i % 2, env.rand_range(0, 1ull << 19),
                                16 * static_cast<uint32_t>(env.rand_range(4, max_blocks)),
                                [chunk](uint32_t left) { return std::min(chunk, left); }));
    }
    env.post_interleaved(ios, contexts, true);
  };

  for (int round = 0; round < rounds; round++) {
    post_batch(round, 24);
    env.run(env.rand_range(200, 1500));
    const uint32_t slot = round % 2 == 0 ? static_cast<uint32_t>(env.rand_range(0, 3)) : 4;
    env.zeroize(slot);
    // I/Os taken in while the slot is empty, which run into its reload
    post_batch(round, 48);
    env.run(env.rand_range(0, 50));
    const bool key256 = env.chance(50);
    env.load_key(slot, key256, env.random_key(key256));
    env.drain(2000000);
  }
  const TrafficStats& s = env.stats();
  env.note(text("%" PRIu64 " I/Os met a command, %" PRIu64 " failed; %" PRIu64
                " correct and %" PRIu64 " failed pieces",
                s.exposed_ios, s.failed_ios, s.good_pieces, s.failed_pieces));
  env.note(text("correct pieces leaving after the zeroize %" PRIu64, s.good_after_zeroize));
  env.check(s.failed_ios > 0, "some I/O failed on a zeroize");
  env.check_ctx_codes();
  env.clear_errors();
  env.check_status_regs();
}

const int registered[] = {
    register_test("select_readback", 601, select_readback),
    register_test("status_polling", 602, status_polling),
    register_test("desc_meets_command", 603, desc_meets_command),
    register_test("tweak_rate", 604, tweak_rate),
    register_test("zeroize_short_units", 605, zeroize_short_units),
};

}  // namespace
}  // namespace tb
