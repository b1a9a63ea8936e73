// Top-level testbench environment
#include "tb_env.h"

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <set>

namespace tb {

namespace {

constexpr uint64_t kWatchdogCycles = 20000;
constexpr uint64_t kApbTimeout = 64;
// Descriptor intake reads the namespace up to about 44 cycles before the handshake, so an I/O
// accepted this soon after a command finished may still have seen the old state
constexpr uint64_t kExposeMargin = 64;
// No command runs longer than this, which bounds the search for commands that meet an I/O
constexpr uint64_t kCommandSpan = 100000;

template <typename Wide>
void put_bytes(Wide& port, const uint8_t* bytes, size_t n) {
  for (size_t w = 0; w < n / 4; w++) {
    port[w] = static_cast<uint32_t>(bytes[4 * w]) | static_cast<uint32_t>(bytes[4 * w + 1]) << 8 |
              static_cast<uint32_t>(bytes[4 * w + 2]) << 16 |
              static_cast<uint32_t>(bytes[4 * w + 3]) << 24;
  }
}

template <typename Wide>
void get_bytes(const Wide& port, uint8_t* bytes, size_t n) {
  for (size_t w = 0; w < n / 4; w++) {
    uint32_t word = port[w];
    for (int b = 0; b < 4; b++) bytes[4 * w + b] = static_cast<uint8_t>(word >> (8 * b));
  }
}

}  // namespace

// Port selection by direction
#define IN_PORT(dir, field) ((dir) == kEnc ? top_->enc_in_##field : top_->dec_in_##field)
#define OUT_PORT(dir, field) ((dir) == kEnc ? top_->enc_out_##field : top_->dec_out_##field)

const char* dir_name(int dir) { return dir == kEnc ? "enc" : "dec"; }

std::string format(const char* fmt, ...) {
  char text[768];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof(text), fmt, args);
  va_end(args);
  return text;
}

sj::Descriptor make_desc(uint32_t ctx, int dir, uint32_t ns, uint64_t unit, uint32_t bytes,
                         uint32_t block) {
  sj::Descriptor d;
  d.ctx = ctx;
  d.dir = dir;
  d.ns = ns;
  d.unit = unit;
  d.bytes = bytes;
  d.block = block;
  return d;
}

std::string hex(const uint8_t* data, size_t n) {
  std::string text;
  char byte[4];
  for (size_t i = 0; i < n; i++) {
    std::snprintf(byte, sizeof(byte), "%02x", data[i]);
    text += byte;
  }
  return text;
}

sj::NsConfig linear_ns(uint32_t base, uint32_t unit_bytes, uint64_t first, uint64_t last) {
  sj::NsConfig cfg;
  cfg.base = base;
  cfg.unit_bytes = unit_bytes;
  cfg.first = first;
  cfg.last = last;
  cfg.limit44 = true;
  // One key for the whole range within the 2^44-block limit
  uint32_t blocks_log2 = 0;
  while ((1u << blocks_log2) < unit_bytes / 16) blocks_log2++;
  cfg.shift = 44 - blocks_log2;
  return cfg;
}

sj::NsConfig rotation_ns(uint32_t base, uint32_t modulus, uint32_t unit_bytes, uint64_t first,
                         uint64_t last, bool limit44) {
  sj::NsConfig cfg;
  cfg.rotate = true;
  cfg.base = base;
  cfg.modulus = modulus;
  cfg.unit_bytes = unit_bytes;
  cfg.first = first;
  cfg.last = last;
  cfg.limit44 = limit44;
  return cfg;
}

uint32_t random_io_bytes(Env& env, uint32_t unit_bytes, uint32_t block, uint32_t units,
                         int end_chance) {
  const uint32_t full = unit_bytes / 16;
  const uint32_t last_free = unit_bytes % 16 != 0 ? full - 1 : full;
  const uint32_t low = units > 1 ? 1 : block + 1;
  uint32_t end = unit_bytes;
  if (env.chance(end_chance) && low <= last_free) {
    end = 16 * static_cast<uint32_t>(env.rand_range(low, last_free));
  }
  return (units - 1) * unit_bytes + end - 16 * block;
}

RoundtripScopes start_roundtrip(Env& env, uint32_t rotation_unit_bytes,
                                uint32_t linear_unit_bytes) {
  env.start();
  env.set_gap(15);
  env.set_ready(Ready::Bursty);
  env.load_slots(0, 8);

  RoundtripScopes scopes;
  const uint64_t rotation_first = env.rand_range(0, UINT64_MAX >> 1);
  scopes.rotation =
      rotation_ns(0, 4, rotation_unit_bytes, rotation_first, rotation_first + (1ull << 32));
  env.commit_ns(0, scopes.rotation);
  scopes.linear = linear_ns(4, linear_unit_bytes, 1000, 1015);
  scopes.linear.shift = 2;
  scopes.linear.limit44 = false;
  env.commit_ns(1, scopes.linear);
  return scopes;
}

Env::Env(VerilatedContext* context, const std::string& test, uint64_t seed)
    : test_(test),
      context_(context),
      top_(std::make_unique<Vsj_top>(context, "top")),
      build_(sj::BuildConfig::from_lanes(kLanes)),
      model_(build_),
      rng_(seed) {
  ctx_free_cycle_.assign(build_.num_ctx, 0);
  tracks_.resize(build_.num_ctx);
  ctx_codes_.resize(build_.num_ctx);
  slot_keys_.resize(build_.num_slots);
  ns_known_.assign(build_.num_ns, false);
  ns_cfg_.resize(build_.num_ns);
  ns_history_.resize(build_.num_ns);
  trace_ = context->commandArgsPlusMatch("trace")[0] != '\0';
  keep_going_ = context->commandArgsPlusMatch("keep_going")[0] != '\0';
  Vsj_top& t = *top_;
  // Start with reset released so that the first reset is a falling edge, as an
  // event-driven simulator needs one to fire the asynchronous reset
  t.clk = 0;
  t.rst_n = 1;
  t.enc_in_tvalid = 0;
  t.dec_in_tvalid = 0;
  t.enc_out_tready = 0;
  t.dec_out_tready = 0;
  t.desc_valid = 0;
  t.psel = 0;
  t.penable = 0;
  t.rot_kek_valid = 0;
  t.eval();
}

Env::~Env() { top_->final(); }

void Env::fail(const std::string& message) {
  std::fflush(stdout);
  std::printf("FAIL %s: %s (cycle %" PRIu64 ")\n", test_.c_str(), message.c_str(), cycle_);
  std::fflush(stdout);
  std::exit(1);
}

// With +keep_going a mismatch is printed and the test goes on, for triage
void Env::mismatch(const std::string& message) {
  if (!keep_going_) fail(message);
  std::printf("MISMATCH %s: %s (cycle %" PRIu64 ")\n", test_.c_str(), message.c_str(), cycle_);
  if (mismatches_++ == 0) first_mismatch_ = message;
}

void Env::check(bool condition, const std::string& message) {
  if (!condition) mismatch(message);
  checks_++;
}

void Env::note(const std::string& message) {
  std::printf("%s: %s\n", test_.c_str(), message.c_str());
}

uint64_t Env::rand_range(uint64_t low, uint64_t high) {
  if (high <= low) return low;
  return low + rng_() % (high - low + 1);
}

bool Env::chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }

// One clock cycle: drive, settle, sample the handshakes, rising edge
void Env::step() {
  top_->rst_n = rst_n_ ? 1 : 0;
  drive_ingress(kEnc);
  drive_ingress(kDec);
  drive_desc();
  drive_apb();
  drive_egress(kEnc);
  drive_egress(kDec);

  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);

  if (!rst_n_) {
    check_reset_outputs();
  } else {
    sample_egress(kEnc);
    sample_egress(kDec);
    sample_desc();
    sample_ingress(kEnc);
    sample_ingress(kDec);
    sample_apb();
  }
  if (irq_watch_ && top_->irq && irq_seen_ == UINT64_MAX) irq_seen_ = cycle_;
  if (apb_phase_ == 1 && rst_n_) apb_phase_ = 2;

  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  cycle_++;

  if (context_->gotError() || context_->gotFinish()) {
    fail("assertion failed, see the message above");
  }
  if (pending() && cycle_ - last_progress_ > kWatchdogCycles) {
    if (trace_) {
      for (int dir = 0; dir < 2; dir++) {
        if (ingress_[dir].queue.empty()) continue;
        const ChunkTx& chunk = ingress_[dir].queue.front();
        std::printf("%s ingress head: ctx %u, waits for descriptor %" PRId64 " (%s), tvalid %d\n",
                    dir_name(dir), chunk.in.ctx, chunk.wait_desc,
                    desc_accepted_.count(chunk.wait_desc) != 0 ? "accepted" : "not accepted",
                    ingress_[dir].valid ? 1 : 0);
      }
      if (desc_valid_) {
        std::printf("descriptor %" PRId64 " on the port: ctx %u ns %u\n", desc_current_.id,
                    desc_current_.desc.ctx, desc_current_.desc.ns);
      }
      for (const DescTx& tx : desc_queue_) {
        std::printf("descriptor %" PRId64 " queued: ctx %u ns %u wait_free %d busy %d\n", tx.id,
                    tx.desc.ctx, tx.desc.ns, tx.wait_free ? 1 : 0,
                    tx.desc.ctx < build_.num_ctx && model_.ctx_busy(tx.desc.ctx) ? 1 : 0);
      }
    }
    fail(format("watchdog: no transfer for %" PRIu64 " cycles with work pending "
                "(enc in %zu, dec in %zu, desc %zu, enc out %zu, dec out %zu chunks)",
                kWatchdogCycles, ingress_[kEnc].queue.size(), ingress_[kDec].queue.size(),
                desc_queue_.size(), egress_[kEnc].expected.size(),
                egress_[kDec].expected.size()));
  }
  if (!pending()) last_progress_ = cycle_;
  if (cycle_hook_) cycle_hook_();
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) step();
}

void Env::wait_until(const std::function<bool()>& done, uint64_t max_cycles,
                     const std::string& what) {
  uint64_t start = cycle_;
  while (!done()) {
    if (cycle_ - start >= max_cycles) {
      fail(format("timeout after %" PRIu64 " cycles waiting for %s", max_cycles, what.c_str()));
    }
    step();
  }
}

bool Env::pending() const {
  return !ingress_[kEnc].queue.empty() || !ingress_[kDec].queue.empty() ||
         !desc_queue_.empty() || desc_valid_ || !egress_[kEnc].expected.empty() ||
         !egress_[kDec].expected.empty() || !choices_[kEnc].empty() || !choices_[kDec].empty() ||
         apb_phase_ != 0;
}

void Env::drain(uint64_t max_cycles) {
  wait_until([this] { return !pending(); }, max_cycles, "all traffic to drain");
  // Nothing may follow the last expected beat
  run(64);
}

// Reset
void Env::reset(int cycles) {
  assert_reset();
  run(static_cast<uint64_t>(cycles));
  release_reset();
}

void Env::assert_reset() {
  rst_n_ = false;
  timing_data_[kEnc].clear();
  timing_data_[kDec].clear();
  ended_timing_.clear();
  clear_agents();
  model_.reset();
  for (auto& io : tracks_) io = IoTrack{};
  for (auto& codes : ctx_codes_) codes.clear();
  for (auto& keys : slot_keys_) keys.clear();
  std::fill(ns_known_.begin(), ns_known_.end(), false);
  for (auto& history : ns_history_) history.clear();
  commands_.clear();
  model_.set_kek(kek_.empty() ? Bytes(32, 0).data() : kek_.data(), kek_valid_);
}

void Env::release_reset() { rst_n_ = true; }

void Env::clear_agents() {
  for (int dir = 0; dir < 2; dir++) {
    ingress_[dir].queue.clear();
    ingress_[dir].beat = 0;
    ingress_[dir].valid = false;
    egress_[dir].expected.clear();
    egress_[dir].tracked.clear();
    egress_[dir].beat = 0;
    egress_[dir].open_choice = false;
    last_egress_beat_[dir] = EgressBeat{};
    choices_[dir].clear();
  }
  desc_queue_.clear();
  desc_valid_ = false;
  apb_phase_ = 0;
  std::fill(ctx_free_cycle_.begin(), ctx_free_cycle_.end(), cycle_);
}

void Env::check_reset_outputs() {
  Vsj_top& t = *top_;
  if (t.enc_in_tready || t.dec_in_tready || t.desc_ready || t.pready) {
    fail(format("a port accepts transfers in reset (enc_in_tready %d, dec_in_tready %d, "
                "desc_ready %d, pready %d)",
                t.enc_in_tready, t.dec_in_tready, t.desc_ready, t.pready));
  }
  if (t.enc_out_tvalid || t.dec_out_tvalid || t.irq) {
    fail(format("output active in reset (enc_out_tvalid %d, dec_out_tvalid %d, irq %d)",
                t.enc_out_tvalid, t.dec_out_tvalid, t.irq));
  }
  checks_++;
}

void Env::set_kek(const Bytes& kek, bool valid) {
  kek_ = kek;
  kek_valid_ = valid;
  put_bytes(top_->rot_kek, kek_.data(), 32);
  top_->rot_kek_valid = valid ? 1 : 0;
  model_.set_kek(kek_.data(), valid);
}

// Ingress driver
void Env::drive_ingress(int dir) {
  Ingress& ing = ingress_[dir];
  if (!rst_n_) ing.valid = false;
  if (rst_n_ && !ing.valid && !ing.queue.empty()) {
    ChunkTx& chunk = ing.queue.front();
    bool gate = true;
    if (ing.beat == 0 && chunk.wait_desc >= 0) {
      auto it = desc_accepted_.find(chunk.wait_desc);
      gate = it != desc_accepted_.end() && it->second < cycle_;
    }
    if (gate) {
      bool no_gap = ing.beat == 0 && chunk.no_gap;
      if (no_gap || !chance(gap_percent_)) ing.valid = true;
    } else {
      ingress_gated_[dir]++;
    }
  }
  IN_PORT(dir, tvalid) = ing.valid ? 1 : 0;
  if (ing.valid) {
    const BeatTx& beat = ing.queue.front().beats[ing.beat];
    put_bytes(IN_PORT(dir, tdata), beat.data.data(), kBeatBytes);
    IN_PORT(dir, tlast) = beat.last ? 1 : 0;
    IN_PORT(dir, tuser_ctx) = static_cast<uint8_t>(beat.ctx);
    IN_PORT(dir, tuser_bytes) = static_cast<uint16_t>(beat.bytes);
  } else {
    Bytes junk = random_bytes(kBeatBytes);
    put_bytes(IN_PORT(dir, tdata), junk.data(), kBeatBytes);
    IN_PORT(dir, tlast) = rng_() & 1;
    IN_PORT(dir, tuser_ctx) = rng_() & 0xFF;
    IN_PORT(dir, tuser_bytes) = rng_() & 0x1FFF;
  }
}

void Env::sample_ingress(int dir) {
  Ingress& ing = ingress_[dir];
  if (ing.valid && !IN_PORT(dir, tready)) ingress_stalled_[dir]++;
  if (!ing.valid || !IN_PORT(dir, tready)) return;
  ChunkTx& chunk = ing.queue.front();
  if (ing.beat == 0) {
    if (chunk.wait_desc >= 0) first_beat_[chunk.wait_desc] = cycle_;
    sj::ExpectedChunk expected = model_.chunk(chunk.in);
    ing.serial = expected.serial;
    ing.tracked = false;
    const uint32_t ctx = chunk.in.ctx;
    if (ctx < build_.num_ctx && chunk.in.bytes >= 1 && chunk.in.bytes <= sj::kMaxChunkBytes) {
      IoTrack& io = tracks_[ctx];
      if (io.active && io.desc.dir == dir && io.in.size() + chunk.in.bytes <= io.desc.bytes) {
        ing.tracked = true;
        ing.track_base = io.in.size();
        io.in.insert(io.in.end(), chunk.in.data.begin(),
                     chunk.in.data.begin() + static_cast<long>(chunk.in.bytes));
        io.in_cycle.resize(io.in.size(), 0);
      }
    }
    if (trace_) {
      std::printf("%" PRIu64 " %s in  chunk %" PRIu64 " ctx %u bytes %u -> egress %u%s\n", cycle_,
                  dir_name(dir), expected.serial, chunk.in.ctx, chunk.in.bytes, expected.bytes,
                  expected.io_end ? " io_end" : "");
    }
    const bool choice = ctx < build_.num_ctx && tracks_[ctx].active &&
                        !tracks_[ctx].outcomes.empty() && tracks_[ctx].desc.dir == dir;
    if (choice) {
      if (!ing.tracked || chunk.in.fault_beat >= 0) {
        fail(format("test setup: context %u sent an overrun or a framing fault while its "
                    "descriptor has two outcomes, which the scoreboard cannot follow",
                    ctx));
      }
      add_choice_chunk(tracks_[ctx], chunk.in.bytes, expected);
    } else if (expected.bytes > 0) {
      egress_[dir].expected.push_back(std::move(expected));
      egress_[dir].tracked.push_back(ing.tracked);
    }
  }
  if (ing.tracked) {
    IoTrack& io = tracks_[chunk.in.ctx];
    size_t from = ing.track_base + ing.beat * kBeatBytes;
    size_t to = std::min(ing.track_base + chunk.in.bytes, from + kBeatBytes);
    for (size_t i = from; i < to && i < io.in_cycle.size(); i++) io.in_cycle[i] = cycle_;
  }
  if (timing_) timing_data_[dir][ing.serial].in_cycles.push_back(cycle_);
  ingress_beats_[dir]++;
  last_progress_ = cycle_;
  ing.valid = false;
  ing.beat++;
  if (ing.beat == chunk.beats.size()) {
    ing.queue.pop_front();
    ing.beat = 0;
  }
}

// Egress receiver and scoreboard
void Env::drive_egress(int dir) {
  Egress& eg = egress_[dir];
  switch (ready_mode_) {
    case Ready::Always:
      eg.ready = true;
      break;
    case Ready::Random:
      eg.ready = chance(ready_percent_);
      break;
    case Ready::Bursty:
      if (eg.burst_left <= 0) {
        eg.burst_on = !eg.burst_on;
        eg.burst_left = static_cast<int>(eg.burst_on ? rand_range(1, 64) : rand_range(1, 24));
      }
      eg.burst_left--;
      eg.ready = eg.burst_on;
      break;
    case Ready::Trickle:
      eg.ready = false;
      if (eg.burst_left > 0) {
        eg.burst_left--;
      } else if (eg.releases_left > 0) {
        eg.ready = true;
        eg.releases_left--;
        eg.burst_left = eg.releases_left > 0 ? static_cast<int>(rand_range(1, 6))
                                             : static_cast<int>(rand_range(100, 1500));
      } else {
        eg.releases_left = static_cast<int>(rand_range(16, 96));
      }
      break;
  }
  OUT_PORT(dir, tready) = eg.ready ? 1 : 0;
}

void Env::sample_egress(int dir) {
  Egress& eg = egress_[dir];
  if (!eg.ready || !OUT_PORT(dir, tvalid)) return;
  last_progress_ = cycle_;
  egress_beats_[dir]++;

  const uint32_t ctx = OUT_PORT(dir, tuser_ctx);
  const uint32_t bytes = OUT_PORT(dir, tuser_bytes);
  const bool last = OUT_PORT(dir, tlast) != 0;
  const bool error = OUT_PORT(dir, tuser_error) != 0;
  const bool io_end = OUT_PORT(dir, tuser_io_end) != 0;
  Bytes data(kBeatBytes);
  get_bytes(OUT_PORT(dir, tdata), data.data(), kBeatBytes);

  EgressBeat& seen = last_egress_beat_[dir];
  seen.first = seen.cycle == UINT64_MAX || seen.last;
  seen.cycle = cycle_;
  seen.ctx = ctx;
  seen.error = error;
  seen.last = last;

  if (eg.beat == 0 && !eg.open_choice) start_choice_chunk(dir, ctx, bytes, io_end);
  if (eg.open_choice) {
    sample_choice_beat(dir, ctx, bytes, last, error, io_end, data);
    return;
  }
  if (eg.expected.empty()) {
    fail(format("%s egress: unexpected beat (ctx %u, bytes %u, tlast %d, error %d, io_end %d)",
                dir_name(dir), ctx, bytes, last, error, io_end));
  }
  const sj::ExpectedChunk& e = eg.expected.front();
  if (eg.beat == 0) {
    // Chunks of I/Os with two outcomes that come before this one must be empty
    for (uint32_t other : choices_[dir]) settle_before(dir, other, e.serial);
  }
  IoTrack* io = eg.tracked.front() ? &tracks_[e.ctx] : nullptr;
  if (io != nullptr) update_exposure(*io);
  // Data and error flags of an I/O that met a command are judged by the command rule at io_end
  const bool relaxed = io != nullptr && io->exposed;
  const size_t k = eg.beat;
  const size_t beats = (e.bytes + kBeatBytes - 1) / kBeatBytes;
  const std::string where = format("%s egress ctx %u chunk %" PRIu64 " beat %zu of %zu",
                                   dir_name(dir), e.ctx, e.serial, k, beats);
  auto differs = [&](const char* field, uint64_t expected, uint64_t seen) {
    mismatch(where + format(": %s expected %" PRIu64 " seen %" PRIu64, field, expected, seen));
  };
  if (ctx != e.ctx) differs("tuser_ctx", e.ctx, ctx);
  if (bytes != e.bytes) differs("tuser_bytes", e.bytes, bytes);
  if (io_end != e.io_end) differs("tuser_io_end", e.io_end, io_end);
  if (last != (k + 1 == beats)) differs("tlast", k + 1 == beats, last);

  Bytes want(kBeatBytes, 0);
  bool want_error = false;
  for (size_t i = 0; i < static_cast<size_t>(kBeatBytes); i++) {
    size_t pos = k * kBeatBytes + i;
    if (pos < e.bytes) {
      want[i] = e.data[pos];
      want_error = want_error || e.fail[pos] != 0;
    }
  }
  if (relaxed) {
    for (size_t i = 0; i < static_cast<size_t>(kBeatBytes); i++) {
      if (k * kBeatBytes + i >= e.bytes && data[i] != 0) {
        mismatch(where + format(": byte %zu past the end of the chunk is 0x%02x", i, data[i]));
        break;
      }
    }
  } else if (error != want_error) {
    differs("tuser_error", want_error, error);
  }
  if (!relaxed && data != want) {
    size_t first = 0;
    while (data[first] == want[first]) first++;
    mismatch(where + format(": tdata byte %zu expected %s seen %s", first,
                        hex(want.data(), want.size()).c_str(),
                        hex(data.data(), data.size()).c_str()));
  }
  checks_++;

  if (capture_) {
    size_t valid = std::min<size_t>(kBeatBytes, e.bytes - k * kBeatBytes);
    Bytes& sink = capture_data_[dir][e.ctx];
    sink.insert(sink.end(), data.begin(), data.begin() + static_cast<long>(valid));
  }
  if (timing_) timing_data_[dir][e.serial].out_cycles.push_back(cycle_);
  if (io != nullptr) {
    size_t valid = std::min<size_t>(kBeatBytes, e.bytes - k * kBeatBytes);
    io->out.insert(io->out.end(), data.begin(), data.begin() + static_cast<long>(valid));
    io->out_cycle.resize(io->out.size(), cycle_);
    io->out_beat.resize(io->out.size(), egress_beats_[dir]);
    io->out_error.resize(io->out.size(), error ? 1 : 0);
  }

  eg.beat++;
  if (eg.beat == beats && trace_) {
    std::printf("%" PRIu64 " %s out chunk %" PRIu64 " ctx %u bytes %u%s\n", cycle_, dir_name(dir),
                e.serial, e.ctx, e.bytes, e.io_end ? " io_end" : "");
  }
  if (eg.beat == beats) {
    if (e.io_end) {
      if (io != nullptr) close_track(e.ctx);
      model_.io_end_accepted(e.ctx);
      if (e.ctx < build_.num_ctx) ctx_free_cycle_[e.ctx] = cycle_;
    }
    eg.expected.pop_front();
    eg.tracked.pop_front();
    eg.beat = 0;
  }
}

// The first beat of a chunk from a context whose I/O has two outcomes. Under each outcome still
// open the beat can only be the I/O's next chunk with egress bytes, and only if no chunk of the
// exact queue came in before it. Outcomes under which the beat does not fit are dropped.
bool Env::start_choice_chunk(int dir, uint32_t ctx, uint32_t bytes, bool io_end) {
  Egress& eg = egress_[dir];
  if (choices_[dir].count(ctx) == 0) return false;
  IoTrack& io = tracks_[ctx];
  const uint64_t exact = eg.expected.empty() ? UINT64_MAX : eg.expected.front().serial;
  std::vector<size_t> next(io.outcomes.size(), SIZE_MAX);
  bool any = false;
  for (size_t k = 0; k < io.outcomes.size(); k++) {
    const IoOutcome& o = io.outcomes[k];
    if (!o.alive) continue;
    size_t g = o.next;
    while (g < io.chunks.size() && io.chunks[g].bytes[k] == 0) g++;
    if (g < io.chunks.size() && io.chunks[g].serial < exact) {
      next[k] = g;
      any = true;
    }
  }
  if (!any) return false;

  std::string allowed;
  uint64_t first_serial = UINT64_MAX;
  bool kept = false;
  for (size_t k = 0; k < io.outcomes.size(); k++) {
    IoOutcome& o = io.outcomes[k];
    if (!o.alive) continue;
    if (next[k] == SIZE_MAX) {
      o.alive = false;
      continue;
    }
    const OutChunk& chunk = io.chunks[next[k]];
    allowed += format(" %u%s", chunk.bytes[k], chunk.last ? " with io_end" : "");
    if (chunk.bytes[k] == bytes && chunk.last == io_end) {
      kept = true;
      first_serial = std::min(first_serial, chunk.serial);
    } else {
      o.alive = false;
      next[k] = SIZE_MAX;
    }
  }
  if (!kept) {
    fail(format("%s egress ctx %u: a chunk of %u bytes%s, where the outcomes its descriptor may "
                "have had allow%s",
                dir_name(dir), ctx, bytes, io_end ? " with io_end" : "", allowed.c_str()));
  }
  for (uint32_t other : choices_[dir]) {
    if (other != ctx) settle_before(dir, other, first_serial);
  }
  eg.open_choice = true;
  eg.choice_ctx = ctx;
  eg.choice_bytes = bytes;
  eg.choice_io_end = io_end;
  eg.choice_chunk = next;
  return true;
}

// A chunk that came in before `serial` has left. Under every outcome still open, the I/O of
// this context must have no chunk with egress bytes left before it.
void Env::settle_before(int dir, uint32_t ctx, uint64_t serial) {
  IoTrack& io = tracks_[ctx];
  bool any = false;
  uint64_t missing = 0;
  for (size_t k = 0; k < io.outcomes.size(); k++) {
    IoOutcome& o = io.outcomes[k];
    if (!o.alive) continue;
    while (o.next < io.chunks.size() && io.chunks[o.next].serial < serial &&
           io.chunks[o.next].bytes[k] == 0) {
      o.next++;
    }
    if (o.next < io.chunks.size() && io.chunks[o.next].serial < serial) {
      missing = io.chunks[o.next].serial;
      o.alive = false;
    } else {
      any = true;
    }
  }
  if (!any) {
    fail(format("%s egress: chunk %" PRIu64 " of ctx %u has not left, but a chunk that came in "
                "after it (%" PRIu64 ") is leaving",
                dir_name(dir), missing, ctx, serial));
  }
}

// A beat of a chunk whose I/O has two outcomes. Its data and error flags are judged at io_end.
void Env::sample_choice_beat(int dir, uint32_t ctx, uint32_t bytes, bool last, bool error,
                             bool io_end, const Bytes& data) {
  Egress& eg = egress_[dir];
  IoTrack& io = tracks_[eg.choice_ctx];
  const size_t k = eg.beat;
  const size_t beats = (eg.choice_bytes + kBeatBytes - 1) / kBeatBytes;
  const std::string where =
      format("%s egress ctx %u beat %zu of %zu (descriptor with two outcomes)", dir_name(dir),
             eg.choice_ctx, k, beats);
  auto differs = [&](const char* field, uint64_t expected, uint64_t seen) {
    mismatch(where + format(": %s expected %" PRIu64 " seen %" PRIu64, field, expected, seen));
  };
  if (ctx != eg.choice_ctx) differs("tuser_ctx", eg.choice_ctx, ctx);
  if (bytes != eg.choice_bytes) differs("tuser_bytes", eg.choice_bytes, bytes);
  if (io_end != eg.choice_io_end) differs("tuser_io_end", eg.choice_io_end, io_end);
  if (last != (k + 1 == beats)) differs("tlast", k + 1 == beats, last);
  const size_t valid = std::min<size_t>(kBeatBytes, eg.choice_bytes - k * kBeatBytes);
  for (size_t i = valid; i < static_cast<size_t>(kBeatBytes); i++) {
    if (data[i] != 0) {
      mismatch(where + format(": byte %zu past the end of the chunk is 0x%02x", i, data[i]));
      break;
    }
  }
  checks_++;

  if (capture_) {
    Bytes& sink = capture_data_[dir][eg.choice_ctx];
    sink.insert(sink.end(), data.begin(), data.begin() + static_cast<long>(valid));
  }
  io.out.insert(io.out.end(), data.begin(), data.begin() + static_cast<long>(valid));
  io.out_cycle.resize(io.out.size(), cycle_);
  io.out_beat.resize(io.out.size(), egress_beats_[dir]);
  io.out_error.resize(io.out.size(), error ? 1 : 0);

  eg.beat++;
  if (eg.beat < beats) return;
  for (size_t n = 0; n < io.outcomes.size(); n++) {
    if (io.outcomes[n].alive) io.outcomes[n].next = eg.choice_chunk[n] + 1;
  }
  eg.open_choice = false;
  eg.beat = 0;
  if (trace_) {
    std::printf("%" PRIu64 " %s out chunk of ctx %u bytes %u%s (two outcomes)\n", cycle_,
                dir_name(dir), eg.choice_ctx, eg.choice_bytes, eg.choice_io_end ? " io_end" : "");
  }
  if (eg.choice_io_end) {
    const uint32_t done = eg.choice_ctx;
    choices_[dir].erase(done);
    close_track(done);
    model_.io_end_accepted(done);
    ctx_free_cycle_[done] = cycle_;
  }
}

// Descriptor driver. The first descriptor whose context is free goes next, as a front end
// would post it; one that may find its context busy goes only from the head of the queue.
void Env::drive_desc() {
  if (!rst_n_) desc_valid_ = false;
  if (rst_n_ && !desc_valid_ && !desc_queue_.empty() && !chance(gap_percent_)) {
    // A descriptor held back keeps later ones of its context behind it
    std::set<uint32_t> passed;
    for (auto it = desc_queue_.begin(); it != desc_queue_.end(); ++it) {
      bool head = it == desc_queue_.begin();
      bool ready = head;
      if (it->wait_free) {
        ready = it->desc.ctx >= build_.num_ctx ||
                (!model_.ctx_busy(it->desc.ctx) && ctx_free_cycle_[it->desc.ctx] < cycle_);
      }
      ready = ready && passed.count(it->desc.ctx) == 0;
      if (!ready) passed.insert(it->desc.ctx);
      if (ready) {
        desc_current_ = *it;
        desc_queue_.erase(it);
        desc_valid_ = true;
        desc_presented_ = cycle_;
        break;
      }
      if (!it->wait_free) break;
    }
  }
  Vsj_top& t = *top_;
  t.desc_valid = desc_valid_ ? 1 : 0;
  if (desc_valid_) {
    const sj::Descriptor& d = desc_current_.desc;
    t.desc_ctx = static_cast<uint8_t>(d.ctx);
    t.desc_ns = static_cast<uint8_t>(d.ns);
    t.desc_dir = static_cast<uint8_t>(d.dir);
    t.desc_unit = d.unit;
    t.desc_block = d.block;
    t.desc_bytes = d.bytes;
  } else {
    t.desc_ctx = rng_() & 0xFF;
    t.desc_ns = rng_() & 0x1F;
    t.desc_dir = rng_() & 1;
    t.desc_unit = rng_();
    t.desc_block = rng_() & 0xFFFFF;
    t.desc_bytes = static_cast<uint32_t>(rng_());
  }
}

void Env::sample_desc() {
  if (!desc_valid_ || !top_->desc_ready) return;
  const DescTx tx = desc_current_;
  desc_valid_ = false;
  desc_accepted_[tx.id] = cycle_;
  const uint32_t code_before = model_.ctx_error(tx.desc.ctx);
  desc_outcomes_[tx.id] = model_.descriptor(tx.desc);
  if (desc_outcomes_[tx.id].accepted) {
    open_track(tx.desc.ctx, tx.desc, desc_outcomes_[tx.id]);
    tracks_[tx.desc.ctx].code_before = code_before;
  }
  if (trace_) {
    const sj::DescOutcome& o = desc_outcomes_[tx.id];
    std::printf("%" PRIu64 " desc ctx %u %s ns %u unit 0x%" PRIx64 " block %u bytes %u: %s %u\n",
                cycle_, tx.desc.ctx, dir_name(tx.desc.dir), tx.desc.ns, tx.desc.unit,
                tx.desc.block, tx.desc.bytes, o.accepted ? "accepted, code" : "refused, cause",
                o.accepted ? o.fail_code : o.refuse);
  }
  last_progress_ = cycle_;
}

uint64_t Env::desc_accept_cycle(int64_t id) const {
  auto it = desc_accepted_.find(id);
  return it == desc_accepted_.end() ? UINT64_MAX : it->second;
}

sj::DescOutcome Env::desc_outcome(int64_t id) const {
  auto it = desc_outcomes_.find(id);
  return it == desc_outcomes_.end() ? sj::DescOutcome{} : it->second;
}

uint64_t Env::first_beat_cycle(int64_t id) const {
  auto it = first_beat_.find(id);
  return it == first_beat_.end() ? UINT64_MAX : it->second;
}

uint64_t Env::io_end_cycle(uint32_t ctx) const { return ctx_free_cycle_.at(ctx); }

ByteTiming Env::byte_timing(uint32_t ctx) const {
  const IoTrack& io = tracks_.at(ctx);
  if (io.active) return ByteTiming{io.in_cycle, io.out_cycle, io.out_beat};
  auto it = ended_timing_.find(ctx);
  return it != ended_timing_.end() ? it->second : ByteTiming{};
}

// APB master
void Env::drive_apb() {
  Vsj_top& t = *top_;
  if (!rst_n_) apb_phase_ = 0;
  if (apb_phase_ == 0) {
    t.psel = 0;
    t.penable = 0;
    t.paddr = rng_() & 0xFFF;
    t.pwrite = rng_() & 1;
    t.pwdata = static_cast<uint32_t>(rng_());
    t.pstrb = rng_() & 0xF;
    return;
  }
  t.psel = 1;
  t.penable = apb_phase_ >= 2 ? 1 : 0;
  t.paddr = apb_op_.addr;
  t.pwrite = apb_op_.write ? 1 : 0;
  t.pwdata = apb_op_.write ? apb_op_.data : static_cast<uint32_t>(rng_());
  t.pstrb = apb_op_.write ? apb_op_.strb : 0;
  if (apb_phase_ == 1) t.pprot = rng_() & 7;
}

// Phase 1 is the setup phase, 2 and 3 the access phase with its one wait state
void Env::sample_apb() {
  if (apb_phase_ < 2) return;
  if (apb_phase_ == 2) {
    if (top_->pready) {
      fail(format("APB access to 0x%03x has no wait state (pready high in its first access cycle)",
                  apb_op_.addr));
    }
    apb_phase_ = 3;
    return;
  }
  if (!top_->pready) {
    fail(format("APB access to 0x%03x has more than one wait state (pready low in its second "
                "access cycle)",
                apb_op_.addr));
  }
  apb_op_.done = true;
  apb_op_.rdata = top_->prdata;
  apb_op_.slverr = top_->pslverr != 0;
  apb_phase_ = 0;
  last_progress_ = cycle_;
}

void Env::apb_start(const ApbOp& op) {
  apb_op_ = op;
  apb_op_.done = false;
  apb_phase_ = 1;
}

ApbOp Env::apb(bool write, uint32_t addr, uint32_t data, uint32_t strb) {
  ApbOp op;
  op.write = write;
  op.addr = addr;
  op.data = data;
  op.strb = strb;
  apb_start(op);
  uint64_t start = cycle_;
  while (apb_phase_ != 0) {
    if (cycle_ - start > kApbTimeout) fail(format("APB access to 0x%03x never completed", addr));
    step();
  }
  if (!apb_op_.done) fail(format("APB access to 0x%03x was lost in reset", addr));
  return apb_op_;
}

uint32_t Env::rd_raw(uint32_t addr) { return apb(false, addr).rdata; }

uint32_t Env::rd(uint32_t addr) {
  ApbOp op = apb(false, addr);
  sj::ApbExpect e = model_.read(addr);
  if (e.slverr_known && op.slverr != e.slverr) {
    mismatch(format("read of 0x%03x: pslverr expected %d seen %d", addr, e.slverr, op.slverr));
  }
  if (((op.rdata ^ e.data) & e.mask) != 0) {
    mismatch(format("read of 0x%03x: expected 0x%08x seen 0x%08x (checked bits 0x%08x)", addr,
                e.data & e.mask, op.rdata & e.mask, e.mask));
  }
  std::string message = model_.observe(addr, op.rdata);
  if (!message.empty()) mismatch(message);
  checks_++;
  return op.rdata;
}

void Env::wr(uint32_t addr, uint32_t data, uint32_t strb) {
  ApbOp op = apb(true, addr, data, strb);
  sj::ApbExpect e = model_.write(addr, data, strb);
  if (e.slverr_known && op.slverr != e.slverr) {
    mismatch(format("write of 0x%08x to 0x%03x (strobes %x): pslverr expected %d seen %d", data, addr,
                strb, e.slverr, op.slverr));
  }
  checks_++;
}

uint32_t Env::poll(uint32_t addr, uint32_t mask, uint32_t value, uint64_t max_cycles,
                   const std::string& what) {
  uint64_t start = cycle_;
  while (true) {
    uint32_t v = rd_raw(addr);
    if ((v & mask) == value) return v;
    if (cycle_ - start > max_cycles) {
      fail(format("timeout after %" PRIu64 " cycles waiting for %s (0x%03x reads 0x%08x)",
                  max_cycles, what.c_str(), addr, v));
    }
  }
}

// Setup
void Env::start(bool kek_valid) {
  set_kek(random_bytes(32), kek_valid);
  reset(4);
  wait_km_ready();
  wr(sj::reg::kIrqEnable, 0x1F);
}

void Env::wait_km_ready() {
  poll(sj::reg::kStatus, 2, 2, 4 * build_.num_slots + 200, "STATUS.km_ready");
  model_.set_km_ready();
}

Bytes Env::random_key(bool key256) {
  Bytes key = random_bytes(key256 ? 64 : 32);
  size_t half = key.size() / 2;
  if (std::equal(key.begin(), key.begin() + static_cast<long>(half),
                 key.begin() + static_cast<long>(half))) {
    key[0] ^= 1;
  }
  return key;
}

uint32_t Env::load_wrapped(uint32_t slot, bool key256, const Bytes& wrapped, uint32_t key_len) {
  for (uint32_t w = 0; w < sj::reg::kKeyWrapWords; w++) {
    uint32_t word = 0;
    for (uint32_t b = 0; b < 4; b++) {
      size_t i = 4 * w + b;
      if (i < wrapped.size()) word |= static_cast<uint32_t>(wrapped[i]) << (8 * b);
    }
    wr(sj::reg::kKeyWrap0 + 4 * w, word);
  }
  wr(sj::reg::kKeyLen, key_len);
  const bool refused = model_.load_busy() || !model_.km_ready();
  wr(sj::reg::kSlotCmd, (slot & 0xFF) | (key256 ? 1u << 8 : 0u) | (1u << 12));
  const uint64_t index = refused ? UINT64_MAX : record_command(Command::Load, slot);
  poll(sj::reg::kLoadStatus, 1, 0, 20000, "the key load");
  if (index != UINT64_MAX) command_done(index);
  model_.load_finished();
  uint32_t status = rd(sj::reg::kLoadStatus);
  if (index != UINT64_MAX && ((status >> 4) & 0xF) == sj::kLoadOk && slot < build_.num_slots &&
      model_.slot_valid(slot)) {
    SlotKey key;
    key.key = model_.slot_key(slot);
    key.key256 = key.key.size() == 64;
    key.loaded = commands_[index].write;
    slot_keys_[slot].push_back(key);
  }
  if (slot < build_.num_slots) {
    wr(sj::reg::kSlotSel, slot);
    rd(sj::reg::kSlotState);
  }
  return (status >> 4) & 0xF;
}

uint32_t Env::load_key(uint32_t slot, bool key256, const Bytes& key, uint32_t expect) {
  Bytes wrapped;
  if (!sj::key_wrap(kek_.data(), key, wrapped)) fail("OpenSSL key wrap failed");
  uint32_t result = load_wrapped(slot, key256, wrapped, static_cast<uint32_t>(wrapped.size()));
  check(result == expect, format("load of slot %u: result %u, expected %u", slot, result, expect));
  return result;
}

uint32_t Env::zeroize(uint32_t slot, uint64_t* cycles_taken) {
  start_zeroize(slot);
  uint64_t start = cycle_;
  poll(sj::reg::kZeroStatus, 1, 0, 2000, "the zeroize");
  if (cycles_taken != nullptr) *cycles_taken = cycle_ - start;
  finish_zeroize(slot);
  uint32_t status = rd(sj::reg::kZeroStatus);
  if (slot < build_.num_slots) {
    wr(sj::reg::kSlotSel, slot);
    rd(sj::reg::kSlotState);
  }
  return status;
}

void Env::start_zeroize(uint32_t slot) {
  if (model_.zeroize_busy() || !model_.km_ready()) fail("test setup: zeroize while one runs");
  wr(sj::reg::kSlotCmd, (slot & 0xFF) | (2u << 12));
  const uint64_t index = record_command(Command::Zeroize, slot);
  if (slot < build_.num_slots && !slot_keys_[slot].empty() &&
      slot_keys_[slot].back().zeroized == UINT64_MAX) {
    slot_keys_[slot].back().zeroized = commands_[index].write;
  }
}

// Called right after the read that showed the zeroize done
void Env::finish_zeroize(uint32_t slot) {
  for (size_t i = commands_.size(); i-- > 0;) {
    if (commands_[i].kind == Command::Zeroize) {
      command_done(i);
      break;
    }
  }
  if (slot < build_.num_slots && !slot_keys_[slot].empty() &&
      slot_keys_[slot].back().zero_done == UINT64_MAX &&
      slot_keys_[slot].back().zeroized != UINT64_MAX) {
    slot_keys_[slot].back().zero_done = cycle_ - 1;
  }
  model_.zeroize_finished();
}

// The acknowledgement is measured twice: by the zeroize-done interrupt, which is exact to the
// cycle when only that interrupt is enabled, and by polling ZERO_STATUS
ZeroizeTiming Env::zeroize_timed(uint32_t slot) {
  ZeroizeTiming timing;
  irq_seen_ = UINT64_MAX;
  irq_watch_ = true;
  start_zeroize(slot);
  timing.write = commands_.back().write;
  while (true) {
    ApbOp op = apb(false, sj::reg::kZeroStatus);
    if ((op.rdata & 1u) == 0) {
      timing.done_read = cycle_ - 1;
      timing.status = op.rdata;
      break;
    }
    timing.busy_read = cycle_ - 1;
    if (cycle_ - timing.write > 2000) fail("timeout waiting for the zeroize");
  }
  finish_zeroize(slot);
  irq_watch_ = false;
  timing.irq = irq_seen_;
  rd(sj::reg::kZeroStatus);
  if (slot < build_.num_slots) {
    wr(sj::reg::kSlotSel, slot);
    rd(sj::reg::kSlotState);
  }
  return timing;
}

void Env::write_ns_staging(uint32_t ns, const sj::NsConfig& cfg) {
  wr(sj::reg::kNsSel, ns);
  wr(sj::reg::kNsCfg, cfg.cfg_word());
  wr(sj::reg::kNsUnit, cfg.unit_bytes);
  wr(sj::reg::kNsFirstLo, static_cast<uint32_t>(cfg.first));
  wr(sj::reg::kNsFirstHi, static_cast<uint32_t>(cfg.first >> 32));
  wr(sj::reg::kNsLastLo, static_cast<uint32_t>(cfg.last));
  wr(sj::reg::kNsLastHi, static_cast<uint32_t>(cfg.last >> 32));
}

uint32_t Env::commit_ns(uint32_t ns, const sj::NsConfig& cfg, uint32_t expect) {
  write_ns_staging(ns, cfg);
  if (trace_) {
    std::printf("%" PRIu64 " commit ns %u unit_bytes %u first 0x%" PRIx64 " last 0x%" PRIx64
                " rotate %u modulus %u shift %u base %u\n",
                cycle_, ns, cfg.unit_bytes, cfg.first, cfg.last, cfg.rotate ? 1u : 0u,
                cfg.modulus, cfg.shift, cfg.base);
  }
  wr(sj::reg::kNsCmd, 1);
  const uint64_t index = record_command(Command::Commit, ns);
  // The entry applies from the write, for descriptors taken in while the commit runs
  const bool changed =
      ((model_.read(sj::reg::kNsCmd).data >> 4) & 7) == sj::kCommitOk && ns < build_.num_ns;
  if (changed) {
    ns_cfg_[ns] = cfg;
    ns_known_[ns] = true;
    ns_history_[ns].push_back(NsChange{commands_[index].write, UINT64_MAX, true, cfg});
  }
  return finish_ns_command(ns, index, changed, expect, "commit");
}

uint32_t Env::disable_ns(uint32_t ns, uint32_t expect) {
  wr(sj::reg::kNsSel, ns);
  wr(sj::reg::kNsCmd, 2);
  const uint64_t index = record_command(Command::Disable, ns);
  const bool changed =
      ((model_.read(sj::reg::kNsCmd).data >> 4) & 7) == sj::kCommitOk && ns < build_.num_ns;
  if (changed) {
    ns_history_[ns].push_back(NsChange{commands_[index].write, UINT64_MAX, false, ns_cfg_[ns]});
  }
  return finish_ns_command(ns, index, changed, expect, "disable");
}

uint32_t Env::finish_ns_command(uint32_t ns, uint64_t index, bool changed, uint32_t expect,
                                const char* what) {
  poll(sj::reg::kNsCmd, 1, 0, 2000, std::string("the namespace ") + what);
  command_done(index);
  if (changed) ns_history_[ns].back().done = commands_[index].done;
  model_.ns_command_finished();
  uint32_t result = (rd(sj::reg::kNsCmd) >> 4) & 7;
  rd(sj::reg::kNsState);
  check(result == expect,
        format("%s of namespace %u: result %u, expected %u", what, ns, result, expect));
  return result;
}

void Env::check_status_regs() {
  rd(sj::reg::kStatus);
  rd(sj::reg::kIrqStatus);
  rd(sj::reg::kDescErr);
  rd(sj::reg::kGlobalErr);
  for (uint32_t w = 0; w < sj::reg::kCtxErrPendWords; w++) rd(sj::reg::kCtxErrPend0 + 4 * w);
  if (model_.irq_known()) {
    check(top_->irq == (model_.irq() ? 1 : 0),
          format("irq pin %d, expected %d", top_->irq, model_.irq()));
  }
}

void Env::check_ctx_state(uint32_t ctx) {
  wr(sj::reg::kCtxSel, ctx);
  rd(sj::reg::kCtxState);
}

void Env::expect_ctx_error(uint32_t ctx, uint32_t code) {
  // The model must agree with the test's intent before the design is compared with it
  check(model_.ctx_error(ctx) == code, format("test setup: model holds error %u for context %u, "
                                              "the test expects %u",
                                              model_.ctx_error(ctx), ctx, code));
  check_ctx_state(ctx);
}

std::vector<bool> Env::load_slots(uint32_t first, uint32_t count) {
  std::vector<bool> sizes;
  for (uint32_t slot = first; slot < first + count; slot++) {
    bool key256 = chance(50);
    load_key(slot, key256, random_key(key256));
    sizes.push_back(key256);
  }
  return sizes;
}

void Env::clear_errors() {
  for (uint32_t w = 0; w < sj::reg::kCtxErrPendWords; w++) {
    wr(sj::reg::kCtxErrPend0 + 4 * w, 0xFFFFFFFFu);
  }
  wr(sj::reg::kDescErr, 1);
  wr(sj::reg::kGlobalErr, 1);
  wr(sj::reg::kIrqStatus, 0x1E);
  for (auto& codes : ctx_codes_) codes.clear();
  for (auto& io : tracks_) {
    if (io.active) io.cleared = true;
  }
}

// Context codes after the traffic has drained; a context whose code came from an I/O that met
// a command holds one of the codes the command rule allows
void Env::check_ctx_codes() {
  for (uint32_t ctx = 0; ctx < build_.num_ctx; ctx++) check_ctx_code(ctx);
}

void Env::check_ctx_code(uint32_t ctx) {
  wr(sj::reg::kCtxSel, ctx);
  if (ctx_codes_[ctx].empty()) {
    rd(sj::reg::kCtxState);
    return;
  }
  uint32_t code = (rd_raw(sj::reg::kCtxState) >> 8) & 0x1F;
  std::string allowed;
  for (uint32_t c : ctx_codes_[ctx]) allowed += " " + std::to_string(c);
  check(ctx_codes_[ctx].count(code) != 0,
        format("context %u holds error code %u, the command rule allows%s", ctx, code,
               allowed.c_str()));
}

// Traffic
Bytes Env::random_bytes(size_t n) {
  Bytes bytes(n);
  for (size_t i = 0; i < n; i += 8) {
    uint64_t word = rng_();
    for (size_t b = 0; b < 8 && i + b < n; b++) bytes[i + b] = static_cast<uint8_t>(word >> (8 * b));
  }
  return bytes;
}

int64_t Env::post_desc(const sj::Descriptor& desc, bool wait_free) {
  DescTx tx;
  tx.desc = desc;
  tx.id = next_desc_id_++;
  tx.wait_free = wait_free;
  desc_queue_.push_back(tx);
  return tx.id;
}

ChunkTx Env::make_chunk(int dir, uint32_t ctx, const Bytes& data) const {
  ChunkTx chunk;
  chunk.in.dir = dir;
  chunk.in.ctx = ctx;
  chunk.in.bytes = static_cast<uint32_t>(data.size());
  chunk.in.data = data;
  size_t beats = (data.size() + kBeatBytes - 1) / kBeatBytes;
  for (size_t k = 0; k < beats; k++) {
    BeatTx beat;
    // Bytes past the end of the chunk carry junk that must be ignored
    beat.data.resize(kBeatBytes);
    for (size_t i = 0; i < static_cast<size_t>(kBeatBytes); i++) {
      size_t pos = k * kBeatBytes + i;
      beat.data[i] = pos < data.size() ? data[pos] : static_cast<uint8_t>(0xA5 ^ (pos * 7));
    }
    beat.last = k + 1 == beats;
    beat.ctx = ctx;
    beat.bytes = static_cast<uint32_t>(data.size());
    chunk.beats.push_back(beat);
  }
  return chunk;
}

void Env::post_chunk_tx(int dir, ChunkTx chunk) { ingress_[dir].queue.push_back(std::move(chunk)); }

void Env::post_chunk(int dir, uint32_t ctx, const Bytes& data, int64_t wait_desc, bool no_gap) {
  ChunkTx chunk = make_chunk(dir, ctx, data);
  chunk.wait_desc = wait_desc;
  chunk.no_gap = no_gap;
  post_chunk_tx(dir, std::move(chunk));
}

uint32_t Env::random_chunk_size(uint32_t left) {
  uint32_t size;
  int kind = static_cast<int>(rng_() % 10);
  if (kind < 3) {
    size = static_cast<uint32_t>(rand_range(1, 64));
  } else if (kind < 7) {
    size = static_cast<uint32_t>(rand_range(65, 1024));
  } else {
    size = static_cast<uint32_t>(rand_range(1025, sj::kMaxChunkBytes));
  }
  return std::min(size, left);
}

void Env::read_back(const std::vector<IoSpec>& writes, size_t max_active) {
  std::vector<IoSpec> reads;
  for (const IoSpec& w : writes) {
    IoSpec r = w;
    r.dir = kDec;
    r.payload = captured(kEnc, w.ctx);
    check(r.payload.size() == w.bytes, "captured ciphertext length");
    r.chunks.clear();
    for (uint32_t left = r.bytes; left > 0;) {
      uint32_t size = random_chunk_size(left);
      r.chunks.push_back(size);
      left -= size;
    }
    reads.push_back(r);
  }
  post_interleaved(reads, max_active);
  drain();
  for (const IoSpec& w : writes) {
    check(captured(kDec, w.ctx) == w.payload,
          "decryption of context " + std::to_string(w.ctx) + " (N " + std::to_string(w.unit) +
              ", block " + std::to_string(w.block) + ", " + std::to_string(w.bytes) +
              " bytes) returns the plaintext");
  }
}

IoSpec Env::make_io(uint32_t ctx, int dir, uint32_t ns, uint64_t unit, uint32_t bytes,
                    const std::function<uint32_t(uint32_t)>& sizer) {
  IoSpec io;
  io.ctx = ctx;
  io.dir = dir;
  io.ns = ns;
  io.unit = unit;
  io.bytes = bytes;
  io.payload = random_bytes(bytes);
  uint32_t left = bytes;
  while (left > 0) {
    uint32_t size = std::max<uint32_t>(1, std::min({sizer(left), left, sj::kMaxChunkBytes}));
    io.chunks.push_back(size);
    left -= size;
  }
  return io;
}

int64_t Env::post_io(const IoSpec& io, bool no_gap) {
  sj::Descriptor d;
  d.ctx = io.ctx;
  d.ns = io.ns;
  d.dir = io.dir;
  d.unit = io.unit;
  d.block = io.block;
  d.bytes = io.bytes;
  int64_t id = post_desc(d);
  size_t offset = 0;
  for (size_t k = 0; k < io.chunks.size(); k++) {
    Bytes data(io.payload.begin() + static_cast<long>(offset),
               io.payload.begin() + static_cast<long>(offset + io.chunks[k]));
    post_chunk(io.dir, io.ctx, data, k == 0 ? id : -1, k == 0 && no_gap);
    offset += io.chunks[k];
  }
  return id;
}

// Interleaves the chunks of many I/Os. A context takes a new I/O only after the last chunk of
// its previous one, so the descriptor and both streams stay in one global order.
void Env::post_interleaved(std::vector<IoSpec> ios, size_t max_active, bool round_robin) {
  struct Active {
    IoSpec io;
    size_t next = 0;
    size_t offset = 0;
    int64_t desc_id = -1;
  };
  std::deque<IoSpec> waiting(ios.begin(), ios.end());
  std::vector<Active> active;
  std::set<uint32_t> busy;
  size_t turn = 0;
  while (!waiting.empty() || !active.empty()) {
    for (auto it = waiting.begin(); it != waiting.end() && active.size() < max_active;) {
      if (busy.count(it->ctx) != 0) {
        ++it;
        continue;
      }
      Active a;
      a.io = *it;
      sj::Descriptor d;
      d.ctx = a.io.ctx;
      d.ns = a.io.ns;
      d.dir = a.io.dir;
      d.unit = a.io.unit;
      d.block = a.io.block;
      d.bytes = a.io.bytes;
      a.desc_id = post_desc(d);
      busy.insert(a.io.ctx);
      active.push_back(std::move(a));
      it = waiting.erase(it);
    }
    if (active.empty()) break;
    size_t pick = round_robin ? turn++ % active.size() : rng_() % active.size();
    Active& a = active[pick];
    uint32_t size = a.io.chunks[a.next];
    Bytes data(a.io.payload.begin() + static_cast<long>(a.offset),
               a.io.payload.begin() + static_cast<long>(a.offset + size));
    post_chunk(a.io.dir, a.io.ctx, data, a.next == 0 ? a.desc_id : -1);
    a.offset += size;
    a.next++;
    if (a.next == a.io.chunks.size()) {
      busy.erase(a.io.ctx);
      active.erase(active.begin() + static_cast<long>(pick));
    }
  }
}

// Commands that meet traffic
uint64_t Env::record_command(Command::Kind kind, uint32_t target) {
  Command command;
  command.kind = kind;
  command.target = target;
  // apb() returns in the cycle after the access completed
  command.write = cycle_ - 1;
  commands_.push_back(command);
  return commands_.size() - 1;
}

void Env::command_done(uint64_t index) { commands_.at(index).done = cycle_ - 1; }

void Env::open_track(uint32_t ctx, const sj::Descriptor& desc, const sj::DescOutcome& outcome) {
  IoTrack& io = tracks_[ctx];
  io = IoTrack{};
  io.active = true;
  io.desc = desc;
  io.presented = desc_presented_;
  io.accepted = cycle_;
  stats_.longest_desc_wait = std::max(stats_.longest_desc_wait, io.accepted - io.presented);
  if (desc.ns >= build_.num_ns || !ns_known_[desc.ns]) return;
  io.cfg_known = true;
  io.cfg = ns_cfg_[desc.ns];
  follow_outcomes(ctx, io, outcome);
  resolve_units(io);
}

// Slot of every unit the I/O touches, from the entry it was accepted under
void Env::resolve_units(IoTrack& io) {
  const sj::Descriptor& desc = io.desc;
  io.unit_slots.clear();
  const uint64_t unit_bytes = io.cfg.unit_bytes;
  const uint64_t first_len = unit_bytes - std::min<uint64_t>(unit_bytes, 16ull * desc.block);
  uint64_t units = 1;
  if (desc.bytes > first_len) units += (desc.bytes - first_len + unit_bytes - 1) / unit_bytes;
  units = std::min<uint64_t>(units, 1u << 20);
  for (uint64_t k = 0; k < units; k++) {
    const sj::u128 slot = io.cfg.slot_of(desc.unit + k);
    io.unit_slots.push_back(slot < build_.num_slots ? static_cast<uint32_t>(slot) : UINT32_MAX);
  }
}

// The checks start somewhere between the cycle the descriptor was first presented and its
// handshake, and a disable or commit changes the entry somewhere between its write and the read
// that showed it done, so the checks may have seen every entry that held in that span. A
// disabled entry, or one the descriptor breaks, gives a failed descriptor that holds no block.
// When the entries give different egress byte counts the scoreboard follows each outcome until
// the egress shows which one it was.
void Env::follow_outcomes(uint32_t ctx, IoTrack& io, const sj::DescOutcome& outcome) {
  const sj::Descriptor& d = io.desc;
  const std::vector<NsChange>& history = ns_history_[d.ns];
  bool met = false;
  bool two_scopes = false;
  std::vector<IoOutcome> outcomes;
  auto add = [&](bool stealing, bool run, const sj::NsConfig& cfg, uint32_t code) {
    IoOutcome* same = nullptr;
    for (IoOutcome& o : outcomes) {
      if (o.stealing == stealing && (!stealing || o.cfg.unit_bytes == cfg.unit_bytes)) same = &o;
    }
    if (same == nullptr) {
      outcomes.emplace_back();
      same = &outcomes.back();
      same->stealing = stealing;
    }
    if (!run) {
      same->may_fail = true;
      same->codes.insert(code);
      return;
    }
    if (same->may_run && (same->cfg.cfg_word() != cfg.cfg_word() ||
                          same->cfg.unit_bytes != cfg.unit_bytes ||
                          same->cfg.first != cfg.first || same->cfg.last != cfg.last)) {
      two_scopes = true;
    }
    same->may_run = true;
    same->cfg = cfg;
  };
  // Entry i + 1 follows change i; entry 0 is the disabled entry after reset
  for (size_t i = history.size() + 1; i-- > 0;) {
    const uint64_t from = i == 0 ? 0 : history[i - 1].write;
    const uint64_t until = i == history.size() ? UINT64_MAX : history[i].done;
    if (until < io.presented) break;
    if (i < history.size() && history[i].write <= io.accepted) met = true;
    if (from > io.accepted) continue;
    if (i == 0 || !history[i - 1].enable) {
      add(false, false, sj::NsConfig{}, sj::kErrNsDisabled);
      continue;
    }
    const sj::NsConfig& cfg = history[i - 1].cfg;
    uint32_t code =
        sj_desc::entry_code(d.unit, d.block, d.bytes, cfg.unit_bytes, cfg.first, cfg.last);
    if (code == sj::kErrNone && d.block != 0 && !model_.jump_built) code = sj::kErrJumpMissing;
    add(code == sj::kErrNone && cfg.unit_bytes % 16 != 0, code == sj::kErrNone, cfg, code);
  }
  if (met && io.cfg.unit_bytes % 16 != 0) stats_.tailed_met++;
  if (outcomes.size() < 2) return;
  if (two_scopes) {
    fail(format("test setup: a descriptor for context %u may have run under two namespace "
                "entries with the same byte counts, which the scoreboard cannot tell apart",
                ctx));
  }

  // The model took one of these at the handshake
  const bool model_steals = outcome.fail_code == sj::kErrNone && io.cfg.unit_bytes % 16 != 0;
  io.model_outcome = SIZE_MAX;
  for (size_t k = 0; k < outcomes.size(); k++) {
    const IoOutcome& o = outcomes[k];
    if (o.stealing == model_steals && (!model_steals || o.cfg.unit_bytes == io.cfg.unit_bytes)) {
      io.model_outcome = k;
    }
  }
  if (io.model_outcome == SIZE_MAX) {
    fail(format("testbench: the model's outcome for context %u is not among those the "
                "namespace history allows",
                ctx));
  }
  for (const IoOutcome& o : outcomes) {
    if (o.may_run) {
      io.cfg = o.cfg;
      break;
    }
  }
  io.outcomes = std::move(outcomes);
  io.exposed = true;
  stats_.exposed_ios++;
  stats_.two_outcomes++;
  choices_[d.dir].insert(ctx);
}

// Bytes of the I/O whose output is complete once its first in_bytes have come in
uint64_t Env::completed_bytes(const IoTrack& io, const IoOutcome& outcome,
                              uint64_t in_bytes) const {
  if (in_bytes >= io.desc.bytes) return io.desc.bytes;
  if (!outcome.stealing) return in_bytes / 16 * 16;
  // A held block completes with its tail
  const uint64_t unit_bytes = outcome.cfg.unit_bytes;
  const uint64_t held = (unit_bytes / 16 - 1) * 16;
  const uint64_t start = 16ull * io.desc.block;
  const uint64_t position = start + in_bytes;
  const uint64_t unit = position / unit_bytes;
  const uint64_t within = position % unit_bytes;
  const uint64_t done = within >= held ? held : within / 16 * 16;
  return unit * unit_bytes + done - start;
}

// The model's own count checks the accounting above on every chunk
void Env::add_choice_chunk(IoTrack& io, uint32_t in_bytes, const sj::ExpectedChunk& expected) {
  const uint64_t after = io.in.size();
  const uint64_t before = after - in_bytes;
  OutChunk chunk;
  chunk.serial = expected.serial;
  chunk.last = after == io.desc.bytes;
  for (const IoOutcome& o : io.outcomes) {
    chunk.bytes.push_back(
        static_cast<uint32_t>(completed_bytes(io, o, after) - completed_bytes(io, o, before)));
  }
  if (chunk.bytes[io.model_outcome] != expected.bytes || chunk.last != expected.io_end) {
    mismatch(format("testbench: %s ctx %u chunk %" PRIu64 " gives %u egress bytes%s under the "
                    "model's outcome, the model expects %u%s",
                    dir_name(io.desc.dir), expected.ctx, expected.serial,
                    chunk.bytes[io.model_outcome], chunk.last ? " with io_end" : "",
                    expected.bytes, expected.io_end ? " with io_end" : ""));
  }
  io.chunks.push_back(std::move(chunk));
}

// An I/O accepted under a namespace the testbench never committed fails at its descriptor
// whatever comes later
bool Env::relevant(const IoTrack& io, const Command& command) const {
  if (!io.cfg_known) return false;
  if (command.kind == Command::Disable || command.kind == Command::Commit) {
    return io.desc.ns == command.target;
  }
  return std::find(io.unit_slots.begin(), io.unit_slots.end(), command.target) !=
         io.unit_slots.end();
}

// An I/O is exposed once a command on its namespace or one of its slots has been written while
// the I/O runs, or finished too shortly before its descriptor for the model to be exact
void Env::update_exposure(IoTrack& io) {
  if (io.exposed) return;
  for (size_t i = commands_.size(); i-- > 0;) {
    const Command& command = commands_[i];
    if (command.write + kCommandSpan < io.accepted) break;
    if (command.done != UINT64_MAX && command.done + kExposeMargin < io.accepted &&
        command.done < io.presented) {
      continue;
    }
    if (relevant(io, command)) {
      io.exposed = true;
      stats_.exposed_ios++;
      return;
    }
  }
}

void Env::close_track(uint32_t ctx) {
  IoTrack& io = tracks_[ctx];
  if (timing_) ended_timing_[ctx] = ByteTiming{io.in_cycle, io.out_cycle, io.out_beat};
  if (io.exposed) {
    bool failed = false;
    std::set<uint32_t> codes;
    if (io.outcomes.empty()) {
      check_exposed(ctx, io, failed, codes);
    } else {
      judge_outcomes(ctx, io, failed, codes);
    }
    std::set<uint32_t> before = ctx_codes_[ctx];
    if (before.empty()) before.insert(io.cleared ? 0 : io.code_before);
    std::set<uint32_t> after;
    for (uint32_t code : before) {
      if (code != sj::kErrNone) {
        after.insert(code);
      } else if (failed) {
        after.insert(codes.begin(), codes.end());
        // A clear in the middle of the I/O may come after the failure was recorded
        if (io.cleared) after.insert(sj::kErrNone);
      } else {
        after.insert(sj::kErrNone);
      }
    }
    if (after.size() == 1 && *after.begin() == sj::kErrNone) {
      ctx_codes_[ctx].clear();
      model_.set_ctx_error(ctx, sj::kErrNone);
    } else {
      ctx_codes_[ctx] = after;
      // The model's own code stands when the rule allows it, so exact checks of older tests hold
      if (after.count(model_.ctx_error(ctx)) == 0) model_.set_ctx_error(ctx, *after.rbegin());
    }
  }
  io = IoTrack{};
}

// An I/O with two outcomes after its io_end. A failed descriptor leaves every byte as zeros
// with the error flag. A running I/O is judged by the command rule under the entry it ran
// with, and when it failed from its first piece it looks like a failed descriptor, so
// then both codes are allowed.
void Env::judge_outcomes(uint32_t ctx, IoTrack& io, bool& failed, std::set<uint32_t>& codes) {
  const sj::Descriptor& d = io.desc;
  const std::string who =
      format("%s ctx %u I/O accepted at cycle %" PRIu64 " (presented at %" PRIu64
             ", two outcomes)",
             dir_name(d.dir), ctx, io.accepted, io.presented);
  bool may_fail = false;
  std::set<uint32_t> fail_codes;
  const IoOutcome* run = nullptr;
  size_t alive = 0;
  for (const IoOutcome& o : io.outcomes) {
    if (!o.alive) continue;
    alive++;
    if (o.may_fail) {
      may_fail = true;
      fail_codes.insert(o.codes.begin(), o.codes.end());
    }
    if (o.may_run) {
      if (run != nullptr) {
        fail(who + ": runs under two unit sizes fit every beat, which the scoreboard cannot "
                   "judge");
      }
      run = &o;
    }
  }
  bool all_failed = io.out.size() == d.bytes;
  for (size_t i = 0; i < io.out.size() && all_failed; i++) {
    if (io.out[i] != 0 || io.out_error[i] == 0) all_failed = false;
  }
  if (alive == 1) stats_.two_decided_by_count++;

  if (run != nullptr) {
    if (run->cfg.cfg_word() != io.cfg.cfg_word() || run->cfg.unit_bytes != io.cfg.unit_bytes ||
        run->cfg.first != io.cfg.first || run->cfg.last != io.cfg.last) {
      io.cfg = run->cfg;
      resolve_units(io);
    }
  }
  if (may_fail && all_failed) {
    failed = true;
    codes = fail_codes;
    if (run != nullptr) {
      stats_.two_either++;
      bool run_failed = false;
      std::set<uint32_t> run_codes;
      check_exposed(ctx, io, run_failed, run_codes);
      codes.insert(run_codes.begin(), run_codes.end());
    } else {
      stats_.two_failed++;
      stats_.failed_ios++;
    }
    return;
  }
  if (run == nullptr) {
    mismatch(who + ": its egress byte counts are those of a failed descriptor, but not every "
                   "byte left as zero with the error flag");
    return;
  }
  stats_.two_ran++;
  check_exposed(ctx, io, failed, codes);
}

void Env::check_exposed(uint32_t ctx, IoTrack& io, bool& failed, std::set<uint32_t>& codes) {
  const sj::Descriptor& d = io.desc;
  const std::string who = format("%s ctx %u I/O accepted at cycle %" PRIu64, dir_name(d.dir), ctx,
                                 io.accepted);
  if (!io.cfg_known) {
    mismatch(who + ": met a command but its namespace entry is unknown to the testbench");
    return;
  }
  if (io.in.size() != d.bytes || io.out.size() != d.bytes) {
    mismatch(who + format(": %zu bytes in and %zu out for a %u-byte I/O", io.in.size(),
                          io.out.size(), d.bytes));
    return;
  }

  // Pieces in stream order; a stealing pair is one piece
  struct Piece {
    size_t offset = 0;
    size_t length = 0;
    size_t unit = 0;
    bool unit_first = false;
    uint64_t in_cycle = 0;
    uint64_t start_cycle = 0;  // arrival of the first block, the held one in a pair
    uint64_t out_cycle = 0;
    bool failed = false;
    int version = -1;
  };
  const uint32_t unit_bytes = io.cfg.unit_bytes;
  const uint32_t full_blocks = unit_bytes / 16;
  const uint32_t tail = unit_bytes % 16;
  std::vector<Piece> pieces;
  std::vector<size_t> unit_start;  // I/O offset where each unit's bytes begin
  {
    size_t offset = 0;
    uint32_t block = d.block;
    size_t unit = 0;
    bool first = true;
    unit_start.push_back(0);
    while (offset < d.bytes) {
      Piece p;
      p.offset = offset;
      p.length = (tail != 0 && block + 1 == full_blocks) ? 16 + tail : 16;
      p.length = std::min<size_t>(p.length, d.bytes - offset);
      p.unit = unit;
      p.unit_first = first;
      for (size_t i = offset; i < offset + p.length; i++) {
        p.in_cycle = std::max(p.in_cycle, io.in_cycle[i]);
        p.out_cycle = std::max(p.out_cycle, io.out_cycle[i]);
        if (i < offset + 16) p.start_cycle = p.in_cycle;
      }
      pieces.push_back(p);
      offset += p.length;
      first = false;
      block++;
      if (block >= full_blocks) {
        block = 0;
        unit++;
        first = true;
        unit_start.push_back(offset);
      }
    }
  }

  // Expected output of a unit under one of its slot's keys, cached
  std::map<std::pair<size_t, size_t>, Bytes> cache;
  auto expected = [&](size_t unit, size_t version) -> const Bytes& {
    auto key = std::make_pair(unit, version);
    auto it = cache.find(key);
    if (it != cache.end()) return it->second;
    const SlotKey& slot_key = slot_keys_[io.unit_slots[unit]][version];
    const size_t prefix = unit == 0 ? 16ull * d.block : 0;
    const size_t start = unit_start[unit];
    const size_t end = std::min<size_t>(d.bytes, unit + 1 < unit_start.size()
                                                     ? unit_start[unit + 1]
                                                     : d.bytes);
    Bytes in(prefix, 0);
    in.insert(in.end(), io.in.begin() + static_cast<long>(start),
              io.in.begin() + static_cast<long>(end));
    Bytes out(in.size());
    if (!sj::xts_unit(slot_key.key256, slot_key.key.data(), d.unit + unit, d.dir != 0, in.data(),
                      out.data(), in.size())) {
      fail("OpenSSL XTS failed");
    }
    out.erase(out.begin(), out.begin() + static_cast<long>(prefix));
    return cache.emplace(key, std::move(out)).first->second;
  };

  // Classify every piece
  size_t first_failed = SIZE_MAX;
  for (size_t index = 0; index < pieces.size(); index++) {
    Piece& p = pieces[index];
    bool zeros = true;
    for (size_t i = p.offset; i < p.offset + p.length; i++) {
      if (io.out[i] != 0 || io.out_error[i] == 0) zeros = false;
    }
    const uint32_t slot = p.unit < io.unit_slots.size() ? io.unit_slots[p.unit] : UINT32_MAX;
    if (slot != UINT32_MAX) {
      const std::vector<SlotKey>& keys = slot_keys_[slot];
      for (size_t v = 0; v < keys.size() && p.version < 0; v++) {
        if (keys[v].loaded >= p.out_cycle) continue;
        const Bytes& want = expected(p.unit, v);
        const size_t at = p.offset - unit_start[p.unit];
        if (std::equal(want.begin() + static_cast<long>(at),
                       want.begin() + static_cast<long>(at + p.length),
                       io.out.begin() + static_cast<long>(p.offset))) {
          p.version = static_cast<int>(v);
        }
      }
    }
    p.failed = zeros && p.version < 0;
    const std::string where =
        who + format(": piece at byte %zu (unit 0x%" PRIx64 ", slot %d, in at %" PRIu64
                     ", out at %" PRIu64 ")",
                     p.offset, d.unit + p.unit, slot == UINT32_MAX ? -1 : static_cast<int>(slot),
                     p.in_cycle, p.out_cycle);
    if (!p.failed && p.version < 0) {
      std::string want_text = "no key";
      if (slot != UINT32_MAX && !slot_keys_[slot].empty()) {
        const Bytes& want = expected(p.unit, slot_keys_[slot].size() - 1);
        want_text = hex(want.data() + (p.offset - unit_start[p.unit]), p.length);
      }
      mismatch(where + " is neither a correct output nor failed: latest key gives " + want_text +
               ", seen " + hex(io.out.data() + p.offset, p.length));
      continue;
    }
    if (p.failed) {
      stats_.failed_pieces++;
      if (first_failed == SIZE_MAX) first_failed = index;
    } else {
      stats_.good_pieces++;
      if (first_failed != SIZE_MAX) mismatch(where + " is correct after a failed piece");
      const SlotKey& key = slot_keys_[slot][static_cast<size_t>(p.version)];
      if (key.zero_done != UINT64_MAX && p.in_cycle > key.zero_done) {
        mismatch(where + format(" is correct under a key whose zeroize showed done at cycle %" PRIu64,
                                key.zero_done));
      }
      if (key.zeroized != UINT64_MAX && p.out_cycle >= key.zeroized) {
        stats_.good_after_zeroize++;
        stats_.good_after_zeroize_at[key.zeroized]++;
      }
    }
  }

  // One key per unit, and never back to an older key of the same slot
  std::map<uint32_t, int> slot_version;
  int unit_version = -1;
  size_t unit_now = SIZE_MAX;
  for (const Piece& p : pieces) {
    if (p.failed || p.version < 0) continue;
    const uint32_t slot = io.unit_slots[p.unit];
    if (p.unit != unit_now) {
      unit_now = p.unit;
      unit_version = p.version;
      auto it = slot_version.find(slot);
      if (it != slot_version.end() && p.version < it->second) {
        mismatch(who + format(": unit 0x%" PRIx64 " uses key %d of slot %u after an earlier unit "
                              "used key %d",
                              d.unit + p.unit, p.version, slot, it->second));
      }
      if (it != slot_version.end() && p.version > it->second) stats_.old_key_to_new++;
      slot_version[slot] = p.version;
      if (slot_keys_[slot][static_cast<size_t>(p.version)].loaded > io.accepted) {
        stats_.units_new_key++;
      } else {
        stats_.units_old_key++;
      }
    } else if (p.version != unit_version) {
      mismatch(who + format(": unit 0x%" PRIx64 " mixes keys %d and %d", d.unit + p.unit,
                            unit_version, p.version));
    }
  }

  // A unit whose first piece came in after a disable or commit of the namespace finished must
  // fail, when the I/O's descriptor was accepted before that command was written. In a unit of
  // one block and a tail the first piece is the held block, which goes to the cipher on its own
  // before the tail arrives, so its arrival starts the unit.
  for (const Piece& p : pieces) {
    if (!p.unit_first || p.failed) continue;
    for (const Command& command : commands_) {
      if ((command.kind == Command::Disable || command.kind == Command::Commit) &&
          command.target == d.ns && command.write > io.accepted && command.done != UINT64_MAX &&
          p.start_cycle > command.done) {
        mismatch(who + format(": unit 0x%" PRIx64 " came in at cycle %" PRIu64
                              " after namespace %u changed at cycle %" PRIu64 " but is correct",
                              d.unit + p.unit, p.start_cycle, d.ns, command.done));
        break;
      }
    }
  }

  // Error flags by beat
  std::map<uint64_t, bool> beat_failed;
  for (const Piece& p : pieces) {
    for (size_t i = p.offset; i < p.offset + p.length; i++) {
      beat_failed[io.out_beat[i]] = beat_failed[io.out_beat[i]] || p.failed;
    }
  }
  for (size_t i = 0; i < d.bytes; i++) {
    if ((io.out_error[i] != 0) != beat_failed[io.out_beat[i]]) {
      mismatch(who + format(": tuser_error %d on the beat with byte %zu, expected %d",
                            io.out_error[i], i, beat_failed[io.out_beat[i]] ? 1 : 0));
      break;
    }
  }

  if (first_failed == SIZE_MAX) return;
  failed = true;
  stats_.failed_ios++;

  // The first failure needs a command written no later than it left, and the code follows
  // the command. A namespace command alone fails a unit from its first piece.
  const Piece& p = pieces[first_failed];
  const uint32_t slot = io.unit_slots[p.unit];
  bool slot_command = false;
  bool ns_command = false;
  for (const Command& command : commands_) {
    if (command.write > p.out_cycle) continue;
    if (command.done != UINT64_MAX && command.done + kExposeMargin < io.accepted &&
        command.done < io.presented) {
      continue;
    }
    if ((command.kind == Command::Load || command.kind == Command::Zeroize) &&
        command.target == slot) {
      slot_command = true;
    }
    if ((command.kind == Command::Disable || command.kind == Command::Commit) &&
        command.target == d.ns) {
      ns_command = true;
    }
  }
  // A slot that was empty, or a namespace that was disabled, when the descriptor was accepted
  if (slot != UINT32_MAX) {
    bool held = false;
    for (const SlotKey& key : slot_keys_[slot]) {
      if (key.loaded < io.accepted && (key.zeroized == UINT64_MAX || key.zeroized > io.accepted)) {
        held = true;
      }
    }
    if (!held) slot_command = true;
  }
  for (size_t i = commands_.size(); i-- > 0;) {
    const Command& command = commands_[i];
    if ((command.kind == Command::Disable || command.kind == Command::Commit) &&
        command.target == d.ns && command.write < io.accepted) {
      if (command.kind == Command::Disable) ns_command = true;
      break;
    }
  }
  if (slot_command) codes.insert(sj::kErrSlot);
  if (ns_command) {
    codes.insert(sj::kErrEpoch);
    codes.insert(sj::kErrNsDisabled);
  }
  const std::string where = who + format(": first failed piece at byte %zu (unit 0x%" PRIx64
                                         ", in at %" PRIu64 ", out at %" PRIu64 ")",
                                         p.offset, d.unit + p.unit, p.in_cycle, p.out_cycle);
  if (!slot_command && !ns_command) {
    mismatch(where + " left before any command that could fail it was written");
  } else if (!slot_command && !p.unit_first) {
    mismatch(where + " is inside a unit that had started before the namespace command");
  }
  for (const Piece& q : pieces) {
    if (!q.failed) continue;
    const uint32_t s = io.unit_slots[q.unit];
    if (s != UINT32_MAX && !slot_keys_[s].empty() && slot_keys_[s].back().zero_done != UINT64_MAX &&
        q.in_cycle > slot_keys_[s].back().zero_done) {
      stats_.certain_fail_pieces++;
    }
  }
}

// Test registry
std::map<std::string, TestEntry>& tests() {
  static std::map<std::string, TestEntry> registry;
  return registry;
}

int register_test(const std::string& name, uint64_t seed, TestFn fn, int verilator_seed) {
  tests()[name] = TestEntry{std::move(fn), seed, verilator_seed};
  return 0;
}

}  // namespace tb
