// Random soak: random units, I/Os, chunking, flow control and commands at random cycles
#include <algorithm>
#include <cinttypes>
#include <cstdlib>
#include <functional>

#include "tb_env.h"

namespace tb {
namespace {

constexpr uint32_t kNamespaces = 4;
constexpr uint32_t kSlotsPerNs = 4;
constexpr uint32_t kSpareFirst = 16;
constexpr uint32_t kSpareCount = 8;
// Descriptors come in bursts as each batch starts, so a toggle may wait this long for one
constexpr uint64_t kMeetWait = 20000;

uint64_t plusarg(Env& env, const char* name, uint64_t fallback) {
  std::string match = std::string(name) + "=";
  const char* arg = env.context().commandArgsPlusMatch(match.c_str());
  if (arg == nullptr || arg[0] == '\0') return fallback;
  return std::strtoull(arg + match.size() + 1, nullptr, 0);
}

// Runs until the condition holds or the limit passes
bool wait_for(Env& env, const std::function<bool()>& condition, uint64_t limit) {
  for (uint64_t i = 0; i < limit; i++) {
    if (condition()) return true;
    env.step();
  }
  return condition();
}

struct SoakNs {
  sj::NsConfig cfg;
};

uint32_t random_unit_size(Env& env, bool tails) {
  if (!tails) return 16 * static_cast<uint32_t>(env.rand_range(1, 512));
  switch (env.rand_range(0, 3)) {
    case 0:
      return static_cast<uint32_t>(env.rand_range(16, 63));
    case 1:
      return 16 * static_cast<uint32_t>(env.rand_range(1, 512));
    default:
      return static_cast<uint32_t>(env.rand_range(16, 8192));
  }
}

// Namespace k owns slots 4k to 4k + 3: one linear key, rotation, four linear keys, and
// rotation at the top of N
sj::NsConfig random_ns(Env& env, uint32_t k, bool tails) {
  sj::NsConfig cfg;
  cfg.unit_bytes = random_unit_size(env, tails);
  cfg.base = kSlotsPerNs * k;
  switch (k) {
    case 0:
      cfg.first = env.rand_range(0, 1ull << 30);
      cfg.last = cfg.first + (1ull << 20);
      cfg.shift = 40;
      break;
    case 1:
      cfg.rotate = true;
      cfg.modulus = static_cast<uint32_t>(env.rand_range(1, kSlotsPerNs));
      cfg.first = 0;
      cfg.last = 1ull << 24;
      break;
    case 2:
      cfg.shift = static_cast<uint32_t>(env.rand_range(1, 8));
      cfg.first = 0;
      cfg.last = (uint64_t{kSlotsPerNs} << cfg.shift) - 1;
      break;
    default:
      cfg.rotate = true;
      cfg.modulus = static_cast<uint32_t>(env.rand_range(1, kSlotsPerNs));
      cfg.first = ~0ull - (1ull << 20);
      cfg.last = ~0ull;
      break;
  }
  return cfg;
}

// A valid I/O: it starts at any block before the held block's pair is split and ends on a
// block boundary that does not split a stealing pair, or at a unit end
IoSpec random_io(Env& env, uint32_t ctx, uint32_t ns, const sj::NsConfig& cfg) {
  const uint32_t u = cfg.unit_bytes;
  const uint32_t m = u / 16;
  const bool tail = u % 16 != 0;
  const uint32_t block = env.chance(40) ? 0 : static_cast<uint32_t>(env.rand_range(0, m - 1));
  const uint64_t max_units = std::max<uint64_t>(1, 24576 / u);
  const uint64_t units = env.rand_range(1, std::min<uint64_t>(max_units, cfg.last - cfg.first + 1));

  std::vector<uint32_t> ends;
  const uint32_t top = tail ? m - 1 : m;
  for (uint32_t i = 1; i <= top; i++) {
    if (units > 1 || 16 * i > 16 * block) ends.push_back(16 * i);
  }
  if (tail) ends.push_back(u);
  uint32_t end = u;
  if (!ends.empty() && env.chance(70)) {
    end = ends[env.rand_range(0, ends.size() - 1)];
  }
  uint64_t bytes = units == 1 ? end - 16ull * block : (u - 16ull * block) + (units - 2) * u + end;

  const uint64_t unit = env.rand_range(cfg.first, cfg.last - (units - 1));
  IoSpec io = env.make_io(ctx, env.chance(50) ? kEnc : kDec, ns, unit,
                          static_cast<uint32_t>(bytes),
                          [&env](uint32_t left) { return env.random_chunk_size(left); });
  io.block = block;
  return io;
}

void soak(Env& env, uint64_t default_cycles) {
  const uint64_t cycles = plusarg(env, "cycles", default_cycles);
  const bool tails = plusarg(env, "tails", 1) != 0;
  env.start();
  env.note(std::string("units that are not whole blocks ") + (tails ? "on" : "off") +
           ", cycle budget " + std::to_string(cycles));

  // Keys and namespaces
  for (uint32_t slot = 0; slot < kNamespaces * kSlotsPerNs; slot++) {
    bool key256 = env.chance(50);
    env.load_key(slot, key256, env.random_key(key256));
  }
  SoakNs spaces[kNamespaces];
  for (uint32_t k = 0; k < kNamespaces; k++) {
    spaces[k].cfg = random_ns(env, k, tails);
    env.commit_ns(k, spaces[k].cfg);
  }

  const uint32_t contexts = env.build().num_ctx;
  auto post_batch = [&] {
    std::vector<IoSpec> ios;
    for (int i = 0; i < 48; i++) {
      uint32_t ns = static_cast<uint32_t>(env.rand_range(0, kNamespaces - 1));
      ios.push_back(random_io(env, static_cast<uint32_t>(env.rand_range(0, contexts - 1)), ns,
                              spaces[ns].cfg));
    }
    env.post_interleaved(ios, static_cast<size_t>(env.rand_range(1, contexts)));
  };
  auto shuffle_flow = [&] {
    env.set_gap(static_cast<int>(env.rand_range(0, 40)));
    switch (env.rand_range(0, 2)) {
      case 0:
        env.set_ready(Ready::Always);
        break;
      case 1:
        env.set_ready(Ready::Random, static_cast<int>(env.rand_range(30, 95)));
        break;
      default:
        env.set_ready(Ready::Bursty);
        break;
    }
  };

  std::vector<bool> spare_loaded(kSpareCount, false);
  uint64_t counts[5] = {};
  uint64_t meet_tries = 0;
  shuffle_flow();
  post_batch();
  const uint64_t start = env.cycle();
  while (env.cycle() - start < cycles) {
    env.run(env.rand_range(50, 3000));
    if (env.ingress_queued(kEnc) + env.ingress_queued(kDec) < 64) post_batch();
    // Namespace toggles are drawn twice as often as the other actions
    int action = static_cast<int>(env.rand_range(0, 5));
    if (action == 5) action = 1;
    counts[action]++;
    switch (action) {
      case 0: {
        // Zeroize a slot in use, then load it again
        uint32_t slot = static_cast<uint32_t>(env.rand_range(0, kNamespaces * kSlotsPerNs - 1));
        env.zeroize(slot);
        env.run(env.rand_range(0, 300));
        bool key256 = env.chance(50);
        env.load_key(slot, key256, env.random_key(key256));
        break;
      }
      case 1: {
        // Most toggles are written soon after a descriptor of a namespace with tails reaches
        // the port, and most commits soon after one of the toggled namespace does, so that
        // the descriptor checks meet the command
        uint32_t ns = static_cast<uint32_t>(env.rand_range(0, kNamespaces - 1));
        auto fresh = [&env](const std::function<bool(uint32_t)>& want) {
          const sj::Descriptor* d = env.desc_on_port();
          return d != nullptr && env.desc_presented() + 1 >= env.cycle() && want(d->ns);
        };
        auto tailed = [&](uint32_t n) {
          return n < kNamespaces && spaces[n].cfg.unit_bytes % 16 != 0;
        };
        if (tails && env.chance(75) &&
            wait_for(env, [&] { return fresh(tailed); }, kMeetWait)) {
          ns = env.desc_on_port()->ns;
          env.run(env.rand_range(0, 32));
          meet_tries++;
        }
        env.disable_ns(ns);
        env.run(env.rand_range(0, 500));
        auto same = [ns](uint32_t n) { return n == ns; };
        if (tails && tailed(ns) && env.chance(75) &&
            wait_for(env, [&] { return fresh(same); }, kMeetWait)) {
          env.run(env.rand_range(0, 16));
          meet_tries++;
        }
        env.commit_ns(ns, spaces[ns].cfg);
        break;
      }
      case 2: {
        uint32_t k = static_cast<uint32_t>(env.rand_range(0, kSpareCount - 1));
        if (spare_loaded[k]) {
          env.zeroize(kSpareFirst + k);
        } else {
          bool key256 = env.chance(50);
          env.load_key(kSpareFirst + k, key256, env.random_key(key256));
        }
        spare_loaded[k] = !spare_loaded[k];
        break;
      }
      case 3:
        env.rd(sj::reg::kId);
        env.rd(sj::reg::kStatus);
        env.rd(sj::reg::kLoadStatus);
        env.rd(sj::reg::kZeroStatus);
        env.rd(sj::reg::kNsCmd);
        env.wr(sj::reg::kSlotSel, kSpareFirst + static_cast<uint32_t>(env.rand_range(0, 7)));
        env.rd(sj::reg::kSlotState);
        env.wr(sj::reg::kNsSel, static_cast<uint32_t>(env.rand_range(0, kNamespaces - 1)));
        env.rd(sj::reg::kNsState);
        break;
      default:
        shuffle_flow();
        break;
    }
  }
  env.drain(20000000);

  const TrafficStats& s = env.stats();
  char line[400];
  std::snprintf(line, sizeof(line),
                "%" PRIu64 " cycles, %" PRIu64 " enc and %" PRIu64 " dec beats out; commands: %" PRIu64
                " zeroize and reload, %" PRIu64 " namespace toggles, %" PRIu64
                " spare slot, %" PRIu64 " reads",
                env.cycle(), env.egress_beats(kEnc), env.egress_beats(kDec), counts[0], counts[1],
                counts[2], counts[3]);
  env.note(line);
  std::snprintf(line, sizeof(line),
                "%" PRIu64 " I/Os met a command, %" PRIu64 " of them failed; %" PRIu64
                " correct and %" PRIu64 " failed pieces; units under a reloaded key %" PRIu64,
                s.exposed_ios, s.failed_ios, s.good_pieces, s.failed_pieces, s.units_new_key);
  env.note(line);
  std::snprintf(line, sizeof(line),
                "%" PRIu64 " commands timed against a descriptor on the port; "
                "%" PRIu64 " descriptors of a namespace with tails met a disable or commit of it; "
                "%" PRIu64 " descriptors had two outcomes: %" PRIu64 " failed, %" PRIu64
                " ran, %" PRIu64 " fit both (%" PRIu64
                " decided by byte counts); longest descriptor wait %" PRIu64 " cycles",
                meet_tries, s.tailed_met, s.two_outcomes, s.two_failed, s.two_ran, s.two_either,
                s.two_decided_by_count, s.longest_desc_wait);
  env.note(line);
  env.check_ctx_codes();
  env.check_status_regs();
  env.clear_errors();
}

const int registered[] = {
    register_test("soak", 500, [](Env& env) { soak(env, 400000); }),
    register_test("soak_1", 501, [](Env& env) { soak(env, 150000); }),
    register_test("soak_2", 502, [](Env& env) { soak(env, 150000); }),
    register_test("soak_3", 503, [](Env& env) { soak(env, 150000); }),
};

}  // namespace
}  // namespace tb
