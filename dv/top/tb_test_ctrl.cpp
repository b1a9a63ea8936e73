// Control tests: scopes, namespace changes, errors, key slots, reset and registers
#include <algorithm>
#include <cinttypes>

#include "tb_env.h"

namespace tb {
namespace {

using sj::Descriptor;

uint32_t fixed(uint32_t size, uint32_t left) { return std::min(size, left); }

void wait_accepted(Env& env, int64_t id) {
  env.wait_until([&] { return env.desc_accept_cycle(id) != UINT64_MAX; }, 5000,
                 "the descriptor handshake");
}

// Rewrites a namespace, which must be disabled before a commit
void recommit(Env& env, uint32_t ns, const sj::NsConfig& cfg) {
  env.disable_ns(ns);
  env.commit_ns(ns, cfg);
}

// Linear boundaries, rotation near the top of N, units out of scope and commit checks
void scopes(Env& env) {
  env.start();
  env.set_gap(10);
  env.set_ready(Ready::Random, 85);
  env.load_slots(0, 16);

  sj::NsConfig linear = linear_ns(2, 512, 5, 40);
  linear.shift = 3;
  linear.limit44 = false;
  env.commit_ns(0, linear);
  const sj::NsConfig top = rotation_ns(8, 3, 512, UINT64_MAX - 15, UINT64_MAX);
  env.commit_ns(1, top);
  env.commit_ns(2, linear_ns(0, 512, 100, 103));
  sj::NsConfig wrap = top;
  wrap.modulus = 2;
  wrap.base = 0;
  wrap.first = UINT64_MAX - 3;
  env.commit_ns(3, wrap);

  auto sizer = [&env](uint32_t left) { return env.random_chunk_size(left); };
  // Linear boundaries at N = 8, 16, 24 and 32
  env.post_io(env.make_io(1, kEnc, 0, 6, 12 * 512, sizer));
  env.post_io(env.make_io(2, kDec, 0, 7, 2 * 512, sizer));
  env.post_io(env.make_io(3, kEnc, 0, 31, 10 * 512, sizer));
  env.post_io(env.make_io(4, kDec, 0, 15, 3 * 512, [](uint32_t left) { return fixed(512, left); }));
  env.drain();
  // Rotation with m = 3 up to the last unit N = 2^64 - 1
  env.post_io(env.make_io(5, kEnc, 1, UINT64_MAX - 7, 8 * 512, sizer));
  env.post_io(env.make_io(6, kDec, 1, UINT64_MAX - 15, 16 * 512, sizer));
  env.drain();
  for (uint32_t ctx = 1; ctx <= 6; ctx++) env.expect_ctx_error(ctx, sj::kErrNone);

  // A unit past the last N of its namespace
  env.post_io(env.make_io(7, kEnc, 2, 102, 4 * 512, sizer));
  env.post_io(env.make_io(8, kDec, 2, 103, 2 * 512, [](uint32_t left) { return fixed(512, left); }));
  env.drain();
  env.expect_ctx_error(7, sj::kErrScope);
  env.expect_ctx_error(8, sj::kErrScope);
  // Running off N = 2^64 - 1
  env.post_io(env.make_io(9, kEnc, 3, UINT64_MAX - 1, 4 * 512, sizer));
  env.post_io(env.make_io(10, kDec, 3, UINT64_MAX, 2 * 512, sizer));
  env.drain();
  env.expect_ctx_error(9, sj::kErrUnitWrap);
  env.expect_ctx_error(10, sj::kErrUnitWrap);

  // Descriptor checks against the namespace
  struct DescCase {
    uint32_t ns;
    uint64_t unit;
    uint32_t block;
    uint32_t code;
  };
  const DescCase desc_cases[] = {{2, 99, 0, sj::kErrUnitRange},
                                 {2, 104, 0, sj::kErrUnitRange},
                                 {0, 10, 32, sj::kErrBlockRange},
                                 {1, 0, 0, sj::kErrUnitRange}};
  uint32_t ctx = 11;
  for (const DescCase& c : desc_cases) {
    IoSpec io = env.make_io(ctx, ctx % 2, c.ns, c.unit, 1024, sizer);
    io.block = c.block;
    env.post_io(io);
    env.drain();
    env.expect_ctx_error(ctx, c.code);
    ctx++;
  }
  env.clear_errors();
  env.check_status_regs();

  // Commit checks in their order; a failed commit leaves the entry as it was
  sj::NsConfig good = linear_ns(0, 4096);
  sj::NsConfig c = good;
  if (env.build().num_ns < 32) env.commit_ns(env.build().num_ns, c, sj::kCommitIndex);
  env.commit_ns(0, c, sj::kCommitEnabled);
  for (uint32_t unit : {0u, 8u, 15u, (1u << 24) + 1, (1u << 24) + 16}) {
    c.unit_bytes = unit;
    env.commit_ns(4, c, sj::kCommitUnitSize);
  }
  c = good;
  c.first = 1000;
  c.last = 999;
  env.commit_ns(4, c, sj::kCommitRange);
  c = good;
  c.shift = 0;
  c.last = env.build().num_slots;
  env.commit_ns(4, c, sj::kCommitSlots);
  c = good;
  c.rotate = true;
  c.modulus = 16;
  c.base = env.build().num_slots - 15;
  env.commit_ns(4, c, sj::kCommitSlots);
  // Ranges of two keys, so each key is full whether the check counts 2^s or the range
  c = good;
  c.limit44 = false;
  c.shift = 29;
  c.last = 1ull << 29;
  env.commit_ns(4, c, sj::kCommitLimit);
  c.limit44 = true;
  c.shift = 37;
  c.last = 1ull << 37;
  env.commit_ns(4, c, sj::kCommitLimit);
  c = good;
  c.rotate = true;
  c.modulus = 3;
  c.unit_bytes = 16;
  c.limit44 = false;
  c.first = 0;
  c.last = 3ull << 36;
  env.commit_ns(4, c, sj::kCommitLimit);
  c.last -= 1;
  env.commit_ns(4, c, sj::kCommitOk);
  env.disable_ns(4);
  c = good;
  c.limit44 = false;
  c.shift = 28;
  c.last = 1ull << 28;
  env.commit_ns(4, c, sj::kCommitOk);
  env.disable_ns(4);
  c = linear_ns(0, 1u << 24);
  c.shift = 20;
  env.commit_ns(4, c, sj::kCommitOk);
  env.post_io(env.make_io(20, kEnc, 4, 3, 8192, sizer));
  env.drain();
  env.disable_ns(4);

  // Rotation over every modulus
  for (uint32_t m = 1; m <= 16; m++) {
    const uint64_t first = env.rand_range(0, UINT64_MAX - 5000);
    const sj::NsConfig r = rotation_ns(0, m, 512, first, first + 4000);
    env.commit_ns(5, r);
    env.post_io(env.make_io(21, m % 2, 5, env.rand_range(r.first, r.last - 20), 20 * 512, sizer));
    env.drain();
    env.disable_ns(5);
  }
  env.expect_ctx_error(20, sj::kErrNone);
  env.expect_ctx_error(21, sj::kErrNone);
  env.check_status_regs();
}

// Disable, rewrite and commit a namespace with an I/O in flight
void recommit_in_flight(Env& env) {
  env.start();
  env.set_gap(10);
  env.set_ready(Ready::Random, 85);
  env.load_slots(0, 6);
  const sj::NsConfig old_cfg = linear_ns(0, 512);
  const sj::NsConfig new_cfg = rotation_ns(4, 2, 512, 0, (1ull << 20) - 1);
  env.commit_ns(0, old_cfg);

  for (int dir = 0; dir < 2; dir++) {
    const uint32_t ctx = 1 + 10 * static_cast<uint32_t>(dir);
    // Between two units
    int64_t id = env.post_desc(make_desc(ctx, dir, 0, 100, 2048));
    env.post_chunk(dir, ctx, env.random_bytes(1024), id);
    env.drain();
    recommit(env, 0, new_cfg);
    env.post_chunk(dir, ctx, env.random_bytes(1024));
    env.drain();
    env.expect_ctx_error(ctx, sj::kErrEpoch);
    env.clear_errors();

    // Inside a unit: the started unit finishes with its key
    recommit(env, 0, old_cfg);
    id = env.post_desc(make_desc(ctx, dir, 0, 200, 2048));
    env.post_chunk(dir, ctx, env.random_bytes(768), id);
    env.drain();
    recommit(env, 0, new_cfg);
    env.post_chunk(dir, ctx, env.random_bytes(1280));
    env.drain();
    env.expect_ctx_error(ctx, sj::kErrEpoch);
    env.clear_errors();

    // Descriptor accepted, no data yet
    recommit(env, 0, old_cfg);
    id = env.post_desc(make_desc(ctx, dir, 0, 300, 1024));
    wait_accepted(env, id);
    env.run(200);
    recommit(env, 0, new_cfg);
    env.post_chunk(dir, ctx, env.random_bytes(1024));
    env.drain();
    env.expect_ctx_error(ctx, sj::kErrEpoch);
    env.clear_errors();

    // Disabled between two units: the next tweak is made from a disabled entry
    recommit(env, 0, old_cfg);
    id = env.post_desc(make_desc(ctx, dir, 0, 400, 2048));
    env.post_chunk(dir, ctx, env.random_bytes(1024), id);
    env.drain();
    env.disable_ns(0);
    env.post_chunk(dir, ctx, env.random_bytes(1024));
    env.drain();
    env.expect_ctx_error(ctx, sj::kErrNsDisabled);
    env.clear_errors();

    // Disabled after the descriptor, before any data
    env.commit_ns(0, old_cfg);
    id = env.post_desc(make_desc(ctx, dir, 0, 500, 1024));
    wait_accepted(env, id);
    env.run(200);
    env.disable_ns(0);
    env.post_chunk(dir, ctx, env.random_bytes(1024));
    env.drain();
    env.expect_ctx_error(ctx, sj::kErrEpoch);
    env.clear_errors();

    // A fresh I/O uses the rewritten entry
    env.commit_ns(0, new_cfg);
    env.post_io(env.make_io(ctx, dir, 0, 600, 4096,
                            [&env](uint32_t left) { return env.random_chunk_size(left); }));
    env.drain();
    env.expect_ctx_error(ctx, sj::kErrNone);
    env.disable_ns(0);
    env.commit_ns(0, old_cfg);
  }
  env.check_status_regs();
}

enum class Fault { EarlyLast, MissingLast, CtxChange, BytesChange };

// A chunk whose beat `beat` breaks the framing rules
ChunkTx faulty_chunk(Env& env, int dir, uint32_t ctx, const Bytes& data, Fault fault, size_t beat) {
  ChunkTx chunk = env.make_chunk(dir, ctx, data);
  chunk.in.fault_beat = static_cast<int>(beat);
  switch (fault) {
    case Fault::EarlyLast:
      chunk.beats.resize(beat + 1);
      chunk.beats[beat].last = true;
      // The ingress fills the missing beats with zeros
      for (size_t i = (beat + 1) * kBeatBytes; i < chunk.in.data.size(); i++) chunk.in.data[i] = 0;
      break;
    case Fault::MissingLast:
      chunk.in.fault_beat = static_cast<int>(chunk.beats.size() - 1);
      chunk.beats.back().last = false;
      break;
    case Fault::CtxChange:
      chunk.beats[beat].ctx = ctx ^ 1;
      break;
    case Fault::BytesChange:
      chunk.beats[beat].bytes = static_cast<uint32_t>(data.size()) + 16;
      break;
  }
  return chunk;
}

// One beat with a byte count outside 1 to 4096
ChunkTx bad_count_chunk(Env& env, int dir, uint32_t ctx, uint32_t count, bool last) {
  ChunkTx chunk;
  BeatTx beat;
  beat.data = env.random_bytes(kBeatBytes);
  beat.last = last;
  beat.ctx = ctx;
  beat.bytes = count;
  chunk.beats.push_back(beat);
  chunk.in.dir = dir;
  chunk.in.ctx = ctx;
  chunk.in.bytes = count;
  chunk.in.data = beat.data;
  return chunk;
}

void errors(Env& env) {
  env.start();
  env.set_gap(10);
  env.set_ready(Ready::Random, 80);
  env.load_key(0, false, env.random_key(false));
  env.commit_ns(0, linear_ns(0, 512));
  env.commit_ns(1, linear_ns(0, 512, 100, 103));
  env.commit_ns(2, linear_ns(5, 512));
  const auto sizer = [&env](uint32_t left) { return env.random_chunk_size(left); };
  const bool ctx_out_of_range = env.build().num_ctx < 256;

  // Refusals: context out of range, busy context, zero length
  if (ctx_out_of_range) {
    env.post_desc(make_desc(env.build().num_ctx, kEnc, 0, 0, 512), false);
    env.drain();
    env.check_status_regs();
  }
  int64_t first = env.post_desc(make_desc(3, kEnc, 0, 10, 512));
  wait_accepted(env, first);
  int64_t again = env.post_desc(make_desc(3, kDec, 0, 10, 512), false);
  wait_accepted(env, again);
  env.check(env.desc_outcome(again).refuse == sj::kRefuseBusy, "test setup: busy refusal");
  env.post_chunk(kEnc, 3, env.random_bytes(512));
  env.drain();
  env.check_status_regs();
  env.check_ctx_state(3);
  env.clear_errors();
  env.check_status_regs();
  env.post_desc(make_desc(4, kDec, 0, 10, 0), false);
  env.drain();
  env.check_status_regs();
  env.clear_errors();

  // Failed descriptors still consume and emit every byte
  struct FailCase {
    uint32_t ns;
    uint64_t unit;
    uint32_t block;
    uint32_t bytes;
    uint32_t code;
  };
  std::vector<FailCase> fail_cases = {{3, 0, 0, 1024, sj::kErrNsDisabled},
                                      {0, 0, 32, 1024, sj::kErrBlockRange},
                                      {1, 99, 0, 1024, sj::kErrUnitRange},
                                      {1, 104, 0, 1024, sj::kErrUnitRange},
                                      {0, 7, 0, 1000, sj::kErrUnaligned},
                                      {0, 7, 3, 1024,
                                       env.model().jump_built ? sj::kErrNone : sj::kErrJumpMissing},
                                      {2, 7, 0, 1024, sj::kErrSlot}};
  if (env.build().num_ns < 32) fail_cases.push_back({env.build().num_ns, 0, 0, 512, sj::kErrNsDisabled});
  uint32_t ctx = 20;
  for (const FailCase& f : fail_cases) {
    IoSpec io = env.make_io(ctx, ctx % 2, f.ns, f.unit, f.bytes, sizer);
    io.block = f.block;
    env.post_io(io);
    env.drain();
    env.expect_ctx_error(ctx, f.code);
    ctx++;
  }
  env.check_status_regs();
  env.clear_errors();

  // Idle context, other direction's port, context out of range
  env.post_chunk(kEnc, 30, env.random_bytes(100));
  env.post_chunk(kDec, 29, env.random_bytes(4096));
  env.drain();
  env.expect_ctx_error(30, sj::kErrIdleChunk);
  env.expect_ctx_error(29, sj::kErrIdleChunk);
  int64_t id = env.post_desc(make_desc(31, kEnc, 0, 50, 1024));
  env.post_chunk(kEnc, 31, env.random_bytes(512), id);
  env.drain();
  env.post_chunk(kDec, 31, env.random_bytes(48));
  env.drain();
  env.post_chunk(kEnc, 31, env.random_bytes(512));
  env.drain();
  env.expect_ctx_error(31, sj::kErrWrongDir);
  if (ctx_out_of_range) {
    env.post_chunk(kEnc, 200, env.random_bytes(77));
    env.post_chunk(kDec, env.build().num_ctx, env.random_bytes(16));
    env.drain();
    env.check(env.model().global_error(), "test setup: GLOBAL_ERR expected");
  }
  env.check_status_regs();
  env.clear_errors();

  // Overrun with held bytes
  id = env.post_desc(make_desc(32, kDec, 0, 60, 512));
  env.post_chunk(kDec, 32, env.random_bytes(100), id);
  env.post_chunk(kDec, 32, env.random_bytes(500));
  env.drain();
  env.expect_ctx_error(32, sj::kErrOverrun);
  env.post_io(env.make_io(32, kDec, 0, 61, 512, sizer));
  env.drain();
  env.clear_errors();

  // Framing faults: pieces before the offending beat leave normally, the rest fail
  ctx = 40;
  for (int dir = 0; dir < 2; dir++) {
    for (int kind = 0; kind < 6; kind++) {
      const uint32_t io_ctx = ctx;
      ctx += 2;
      id = env.post_desc(make_desc(io_ctx, dir, 0, 70 + io_ctx, 2048));
      env.post_chunk(dir, io_ctx, env.random_bytes(300), id);
      uint32_t rest = 2048 - 300;
      if (kind == 0 || kind == 1) {
        env.post_chunk_tx(dir, bad_count_chunk(env, dir, io_ctx, kind == 0 ? 0 : 4097, kind == 0));
      } else {
        Fault fault = kind == 2   ? Fault::EarlyLast
                      : kind == 3 ? Fault::MissingLast
                      : kind == 4 ? Fault::CtxChange
                                  : Fault::BytesChange;
        env.post_chunk_tx(dir, faulty_chunk(env, dir, io_ctx, env.random_bytes(700), fault,
                                            kind == 2 ? 2 : kind == 4 ? 5 : 3));
        rest -= 700;
      }
      env.post_chunk(dir, io_ctx, env.random_bytes(rest));
      env.drain();
      env.expect_ctx_error(io_ctx, sj::kErrFraming);
    }
  }
  env.check_status_regs();
  env.clear_errors();
  env.check_status_regs();

  // A read I/O's chunk on the write port. It comes last so that the cases above keep their
  // random data.
  id = env.post_desc(make_desc(33, kDec, 0, 80, 1024));
  env.post_chunk(kDec, 33, env.random_bytes(512), id);
  env.drain();
  env.post_chunk(kEnc, 33, env.random_bytes(48));
  env.drain();
  env.post_chunk(kDec, 33, env.random_bytes(512));
  env.drain();
  env.expect_ctx_error(33, sj::kErrWrongDir);
  env.check_status_regs();
  env.clear_errors();
  env.check_status_regs();
}

// A chunk sent right after the last chunk of an I/O, before the I/O's io_end beat has left
// egress. On the I/O's own port it counts as a chunk for an idle context, on the other port as
// one for the other direction, and the context stays busy until the io_end beat is taken.
void chunk_after_last(Env& env) {
  env.start();
  env.set_gap(0);
  env.set_ready(Ready::Always);
  env.load_key(0, false, env.random_key(false));
  env.load_key(1, true, env.random_key(true));
  env.commit_ns(0, linear_ns(0, 512));
  env.commit_ns(1, linear_ns(1, 4096));

  struct Case {
    bool other_port;
    bool hold;
    uint32_t ns;
    uint32_t io_bytes;
    uint32_t late_bytes;
  };
  // A held case must fit the egress buffer, or the ingress stalls before the late chunk
  const Case cases[] = {{false, true, 0, 512, 48},   {true, true, 0, 512, 48},
                        {false, true, 1, 64, 1},     {true, true, 1, 64, 100},
                        {false, false, 1, 4096, 512}};
  uint32_t ctx = 10;
  for (int dir = 0; dir < 2; dir++) {
    for (const Case& c : cases) {
      const int late_dir = c.other_port ? 1 - dir : dir;
      const uint32_t code = c.other_port ? sj::kErrWrongDir : sj::kErrIdleChunk;
      const uint64_t unit = env.rand_range(0, 10000);
      const std::string what =
          format("context %u, %s I/O of %u bytes, %u bytes on the %s port%s", ctx, dir_name(dir),
                 c.io_bytes, c.late_bytes, c.other_port ? "other" : "same",
                 c.hold ? " with egress held" : "");

      // Whole I/O in one chunk, then the late chunk in the next free cycle
      if (c.hold) env.set_ready(Ready::Random, 0);
      const int64_t id = env.post_desc(make_desc(ctx, dir, c.ns, unit, c.io_bytes));
      env.post_chunk(dir, ctx, env.random_bytes(c.io_bytes), id);
      env.wait_until([&] { return env.ingress_queued(dir) == 0; }, 5000, "the I/O's chunk");
      env.post_chunk(late_dir, ctx, env.random_bytes(c.late_bytes));

      if (c.hold) {
        env.wait_until([&] { return env.ingress_queued(late_dir) == 0; }, 5000,
                       "the late chunk with egress held, " + what);
        env.check(env.model().ctx_busy(ctx) && env.model().ctx_error(ctx) == code,
                  "test setup: model busy with code " + std::to_string(code) + ", " + what);
        env.wr(sj::reg::kCtxSel, ctx);
        env.poll(sj::reg::kCtxState, 0x1F00, code << 8, 2000, "the code of " + what);
        env.rd(sj::reg::kCtxState);
        env.check_status_regs();
        env.set_ready(Ready::Always);
      }
      env.drain();
      env.expect_ctx_error(ctx, code);
      env.check_status_regs();
      env.clear_errors();

      // The context is free again and runs clean
      env.post_io(env.make_io(ctx, dir, c.ns, unit + 1, 1024,
                              [](uint32_t left) { return std::min(512u, left); }));
      env.drain();
      env.expect_ctx_error(ctx, sj::kErrNone);
      ctx++;
    }
  }
  env.check_status_regs();
}

// Key loading through the staging registers and the root-of-trust KEK
void key_load(Env& env) {
  env.set_kek(env.random_bytes(32), true);
  env.reset(4);
  // Before the key manager is ready a slot command answers PSLVERR
  env.wr(sj::reg::kSlotCmd, 1u << 12);
  env.wait_km_ready();
  env.wr(sj::reg::kIrqEnable, 0x1F);
  env.set_gap(10);
  env.set_ready(Ready::Random, 85);

  // RFC 3394, section 4.6: 256 bits of key data wrapped with a 256-bit KEK
  auto from_hex = [](const char* text) {
    Bytes bytes;
    for (size_t i = 0; text[i] != '\0' && text[i + 1] != '\0'; i += 2) {
      bytes.push_back(static_cast<uint8_t>(std::stoul(std::string(text + i, 2), nullptr, 16)));
    }
    return bytes;
  };
  env.set_kek(from_hex("000102030405060708090A0B0C0D0E0F101112131415161718191A1B1C1D1E1F"), true);
  Bytes wrapped = from_hex("28C9F404C4B810F4CBCCB35CFB87F8263F5786E2D80ED326CBC7F0E71A99F43BFB988B9B7A02DD21");
  env.check(env.load_wrapped(0, false, wrapped, 40) == sj::kLoadOk, "RFC 3394 4.6 key loads");
  env.check(env.model().slot_key(0) ==
                from_hex("00112233445566778899AABBCCDDEEFF000102030405060708090A0B0C0D0E0F"),
            "RFC 3394 4.6 key data");
  env.commit_ns(0, linear_ns(0, 512));
  auto sizer = [&env](uint32_t left) { return env.random_chunk_size(left); };
  env.post_io(env.make_io(1, kEnc, 0, 9, 2048, sizer));
  env.post_io(env.make_io(2, kDec, 0, 9, 2048, sizer));
  env.drain();

  // Random keys of both sizes under a random KEK
  env.set_kek(env.random_bytes(32), true);
  env.load_slots(1, 6);

  // Integrity failures
  Bytes key = env.random_key(false);
  sj::key_wrap(env.kek().data(), key, wrapped);
  wrapped[13] ^= 0x08;
  env.check(env.load_wrapped(7, false, wrapped, 40) == sj::kLoadIntegrity, "flipped bit");
  Bytes other = env.random_bytes(32);
  sj::key_wrap(other.data(), env.random_key(true), wrapped);
  env.check(env.load_wrapped(7, true, wrapped, 72) == sj::kLoadIntegrity, "wrong KEK");

  // K equal to K_T
  for (bool key256 : {false, true}) {
    Bytes half = env.random_bytes(key256 ? 32 : 16);
    Bytes same = half;
    same.insert(same.end(), half.begin(), half.end());
    env.load_key(8, key256, same, sj::kLoadSameKeys);
  }

  // Size mismatches
  sj::key_wrap(env.kek().data(), env.random_key(false), wrapped);
  env.check(env.load_wrapped(9, true, wrapped, 40) == sj::kLoadSize, "40 bytes for XTS-AES-256");
  sj::key_wrap(env.kek().data(), env.random_key(true), wrapped);
  env.check(env.load_wrapped(9, false, wrapped, 72) == sj::kLoadSize, "72 bytes for XTS-AES-128");
  env.check(env.load_wrapped(9, false, wrapped, 48) == sj::kLoadSize, "48 bytes");

  // Load into a valid slot, without a KEK, and past the last slot
  env.load_key(1, false, env.random_key(false), sj::kLoadOccupied);
  env.set_kek(env.kek(), false);
  env.rd(sj::reg::kStatus);
  env.load_key(9, false, env.random_key(false), sj::kLoadNoKek);
  env.set_kek(env.kek(), true);
  env.rd(sj::reg::kStatus);
  if (env.build().num_slots < 256) {
    env.load_key(env.build().num_slots, false, env.random_key(false), sj::kLoadSlotRange);
  }

  // A second load while one runs answers PSLVERR
  sj::key_wrap(env.kek().data(), env.random_key(true), wrapped);
  for (uint32_t w = 0; w < sj::reg::kKeyWrapWords; w++) {
    uint32_t word = 0;
    for (uint32_t b = 0; b < 4; b++) word |= static_cast<uint32_t>(wrapped[4 * w + b]) << (8 * b);
    env.wr(sj::reg::kKeyWrap0 + 4 * w, word);
  }
  env.wr(sj::reg::kKeyLen, 72);
  env.wr(sj::reg::kSlotCmd, 10 | (1u << 8) | (1u << 12));
  env.wr(sj::reg::kSlotCmd, 11 | (1u << 8) | (1u << 12));
  env.poll(sj::reg::kLoadStatus, 1, 0, 20000, "the key load");
  env.model().load_finished();
  env.rd(sj::reg::kLoadStatus);
  env.wr(sj::reg::kSlotSel, 10);
  env.rd(sj::reg::kSlotState);
  env.wr(sj::reg::kSlotSel, 11);
  env.rd(sj::reg::kSlotState);

  // Staging registers read as zero
  for (uint32_t w = 0; w < sj::reg::kKeyWrapWords; w++) env.rd(sj::reg::kKeyWrap0 + 4 * w);

  // Zeroize a valid slot
  uint64_t cycles = 0;
  env.zeroize(2, &cycles);
  env.check(cycles <= 96 + 2, "zeroize finished within 96 cycles");

  // A zeroize of a slot that is being loaded aborts the load
  sj::key_wrap(env.kek().data(), env.random_key(false), wrapped);
  for (uint32_t w = 0; w < sj::reg::kKeyWrapWords; w++) {
    uint32_t word = 0;
    for (uint32_t b = 0; b < 4 && 4 * w + b < wrapped.size(); b++) {
      word |= static_cast<uint32_t>(wrapped[4 * w + b]) << (8 * b);
    }
    env.wr(sj::reg::kKeyWrap0 + 4 * w, word);
  }
  env.wr(sj::reg::kKeyLen, 40);
  env.wr(sj::reg::kSlotCmd, 12 | (1u << 12));
  env.wr(sj::reg::kSlotCmd, 12 | (2u << 12));
  env.poll(sj::reg::kLoadStatus, 1, 0, 20000, "the aborted load");
  env.model().load_finished();
  env.poll(sj::reg::kZeroStatus, 1, 0, 2000, "the zeroize");
  env.model().zeroize_finished();
  uint32_t result = (env.rd_raw(sj::reg::kLoadStatus) >> 4) & 0xF;
  env.check(result == sj::kLoadAborted || result == sj::kLoadOk,
            "load result after a zeroize of its slot: " + std::to_string(result));
  env.note(result == sj::kLoadAborted ? "the zeroize aborted the running load"
                                      : "the load finished before the zeroize (result 1)");
  env.wr(sj::reg::kSlotSel, 12);
  env.rd(sj::reg::kSlotState);

  // A load into a closing slot is refused; either order ends with the slot empty
  env.wr(sj::reg::kSlotCmd, 3 | (2u << 12));
  env.wr(sj::reg::kSlotCmd, 3 | (1u << 12));
  env.poll(sj::reg::kZeroStatus, 1, 0, 2000, "the zeroize");
  env.model().zeroize_finished();
  env.poll(sj::reg::kLoadStatus, 1, 0, 20000, "the load");
  env.model().load_finished();
  result = (env.rd_raw(sj::reg::kLoadStatus) >> 4) & 0xF;
  env.check(result == sj::kLoadOccupied || result == sj::kLoadOk,
            "load into a zeroized slot: " + std::to_string(result));
  env.note(result == sj::kLoadOccupied ? "the load found the slot closing"
                                       : "the zeroize finished before the load (result 1)");
  env.zeroize(3);

  // Keys in use: good slots cipher, the zeroized slot fails its units
  for (uint32_t slot = 1; slot <= 4; slot++) {
    uint32_t ns = slot;
    env.commit_ns(ns, linear_ns(slot, 4096));
    env.post_io(env.make_io(10 + slot, kEnc, ns, 100, 8192, sizer));
    env.post_io(env.make_io(20 + slot, kDec, ns, 100, 8192, sizer));
  }
  env.drain();
  env.expect_ctx_error(11, sj::kErrNone);
  env.expect_ctx_error(12, sj::kErrSlot);
  env.expect_ctx_error(13, sj::kErrSlot);
  env.expect_ctx_error(14, sj::kErrNone);
  env.check_status_regs();
}

// Starts random traffic over 32 contexts and both namespaces
void random_traffic(Env& env, uint32_t ios) {
  std::vector<IoSpec> list;
  for (uint32_t i = 0; i < ios; i++) {
    uint32_t ns = static_cast<uint32_t>(env.rand_range(0, 1));
    uint32_t bytes = 16 * static_cast<uint32_t>(env.rand_range(1, 512));
    list.push_back(env.make_io(static_cast<uint32_t>(env.rand_range(0, 31)),
                               env.chance(50) ? kEnc : kDec, ns, env.rand_range(0, 100000), bytes,
                               [&env](uint32_t left) { return env.random_chunk_size(left); }));
  }
  env.post_interleaved(list, 32);
}

void setup_traffic(Env& env) {
  env.load_slots(0, 8);
  env.commit_ns(0, rotation_ns(0, 8, 512));
  env.commit_ns(1, linear_ns(1, 4096));
}

// Reset alone in mid-traffic, then a transfer on every port in the first cycle after it
void reset_mid_traffic(Env& env) {
  env.start();
  for (int round = 0; round < 4; round++) {
    env.set_gap(10);
    env.set_ready(Ready::Bursty);
    setup_traffic(env);
    random_traffic(env, 60);
    env.run(env.rand_range(200, 4000));
    if (round == 1) {
      // Reset between the setup and access phases of a write
      env.apb_start(ApbOp{true, sj::reg::kIrqEnable, 0x3, 0xF});
      env.step();
    }
    if (round == 2) {
      // Reset in the middle of a key load
      Bytes wrapped;
      sj::key_wrap(env.kek().data(), env.random_key(true), wrapped);
      for (uint32_t w = 0; w < sj::reg::kKeyWrapWords; w++) {
        uint32_t word = 0;
        for (uint32_t b = 0; b < 4; b++) word |= static_cast<uint32_t>(wrapped[4 * w + b]) << (8 * b);
        env.wr(sj::reg::kKeyWrap0 + 4 * w, word);
      }
      env.wr(sj::reg::kKeyLen, 72);
      env.wr(sj::reg::kSlotCmd, 20 | (1u << 8) | (1u << 12));
    }
    env.reset(static_cast<int>(env.rand_range(1, 4)));

    // First cycle after reset: a descriptor, a beat on each ingress port and an APB setup phase
    env.set_gap(0);
    int64_t id = env.post_desc(make_desc(1, kEnc, 0, 5, 512));
    env.post_chunk(kEnc, 2, env.random_bytes(64), -1, true);
    env.post_chunk(kDec, 3, env.random_bytes(16), -1, true);
    env.apb_start(ApbOp{false, sj::reg::kId, 0, 0});
    const uint64_t first_cycle = env.cycle();
    const uint64_t beats[2] = {env.ingress_beats(kEnc), env.ingress_beats(kDec)};
    env.step();
    env.check(env.ingress_beats(kEnc) == beats[kEnc] + 1 && env.ingress_beats(kDec) == beats[kDec] + 1,
              "ingress beats accepted in the first cycle");
    env.step();
    env.step();
    env.check(env.apb_idle(), "APB access done in the third cycle");
    // Descriptor intake takes five cycles at the earliest; the descriptor presented in the
    // first cycle must be taken in, and its I/O below checks that it was
    wait_accepted(env, id);
    if (round == 0) {
      env.note("descriptor presented in the first cycle after reset accepted " +
               std::to_string(env.desc_accept_cycle(id) - first_cycle) + " cycles later");
    }

    env.wait_km_ready();
    env.wr(sj::reg::kIrqEnable, 0x1F);
    setup_traffic(env);
    env.post_chunk(kEnc, 1, env.random_bytes(512));
    env.drain();
    env.expect_ctx_error(1, sj::kErrNsDisabled);
    env.expect_ctx_error(2, sj::kErrIdleChunk);
    env.expect_ctx_error(3, sj::kErrIdleChunk);
    env.clear_errors();
    // Slots are reloaded by the next round's setup after a reset
    env.reset(2);
    env.wait_km_ready();
    env.wr(sj::reg::kIrqEnable, 0x1F);
  }
  env.set_gap(10);
  setup_traffic(env);
  random_traffic(env, 60);
  env.drain(2000000);
  env.check_status_regs();
}

// Every register and record starts clean from random flop and RAM contents
void random_start(Env& env) {
  env.set_kek(env.random_bytes(32), true);
  env.reset(4);
  env.wait_km_ready();
  env.rd(sj::reg::kLoadStatus);
  env.rd(sj::reg::kZeroStatus);
  env.rd(sj::reg::kNsCmd);
  env.check_status_regs();
  env.check(env.top().irq == 0, "irq low after reset");
  for (uint32_t ns = 0; ns < env.build().num_ns; ns++) {
    env.wr(sj::reg::kNsSel, ns);
    env.rd(sj::reg::kNsState);
  }
  for (uint32_t slot = 0; slot < env.build().num_slots; slot++) {
    env.wr(sj::reg::kSlotSel, slot);
    env.rd(sj::reg::kSlotState);
  }
  for (uint32_t ctx = 0; ctx < env.build().num_ctx; ctx++) env.check_ctx_state(ctx);

  env.wr(sj::reg::kIrqEnable, 0x1F);
  env.set_gap(10);
  env.set_ready(Ready::Random, 80);
  setup_traffic(env);
  std::vector<IoSpec> ios;
  const uint32_t contexts = std::min<uint32_t>(64, env.build().num_ctx);
  for (uint32_t ctx = 0; ctx < contexts; ctx++) {
    uint32_t first = static_cast<uint32_t>(env.rand_range(1, 15));
    uint32_t index = 0;
    ios.push_back(env.make_io(ctx, ctx % 2, ctx % 2, env.rand_range(0, 100000), 2048,
                              [first, index](uint32_t left) mutable {
                                return index++ == 0 ? first : std::min(left, 700u);
                              }));
  }
  env.post_interleaved(ios, contexts);
  env.drain();
  env.check_status_regs();
}

// Zeroize under full traffic with AES-128 and AES-256 contexts alternating
void zeroize_traffic(Env& env) {
  env.start();
  env.set_gap(0);
  env.set_ready(Ready::Always);
  env.load_key(0, false, env.random_key(false));
  env.load_key(1, true, env.random_key(true));
  env.load_key(5, false, env.random_key(false));
  env.commit_ns(0, linear_ns(0, 512));
  env.commit_ns(1, linear_ns(1, 512));

  std::vector<IoSpec> ios;
  for (uint32_t i = 0; i < 160; i++) {
    uint32_t ctx = i % 16;
    ios.push_back(env.make_io(ctx, (i / 16) % 2 == 0 ? kEnc : kDec, ctx % 2,
                              env.rand_range(0, 100000), 4096,
                              [](uint32_t left) { return fixed(512, left); }));
  }
  env.post_interleaved(ios, 16);
  env.run(1500);
  uint64_t worst = 0;
  for (int round = 0; round < 3; round++) {
    uint64_t cycles = 0;
    env.zeroize(5, &cycles);
    worst = std::max(worst, cycles);
    env.load_key(5, round % 2 == 0, env.random_key(round % 2 == 0));
  }
  char text[120];
  std::snprintf(text, sizeof(text), "zeroize under traffic done after at most %" PRIu64
                " cycles (limit 96, polling adds up to 3)", worst);
  env.note(text);
  env.check(worst <= 96 + 3, text);
  env.drain(2000000);

  // Zeroize a slot in use between two units of an I/O
  int64_t id = env.post_desc(make_desc(40, kEnc, 1, 70, 2048));
  env.post_chunk(kEnc, 40, env.random_bytes(1024), id);
  env.drain();
  env.zeroize(1);
  env.post_chunk(kEnc, 40, env.random_bytes(1024));
  env.drain();
  env.expect_ctx_error(40, sj::kErrSlot);
  env.load_key(1, true, env.random_key(true));
  env.post_io(env.make_io(41, kDec, 1, 80, 2048, [](uint32_t left) { return fixed(1000, left); }));
  env.drain();
  env.expect_ctx_error(41, sj::kErrNone);
  env.check_status_regs();
}

// Register map: reset values, strobes, reserved bits, error responses and the interrupt
void regs(Env& env) {
  env.start();
  env.rd(sj::reg::kId);
  env.rd(sj::reg::kBuild);
  env.rd(sj::reg::kStatus);

  // Read-write registers with every strobe pattern
  const uint32_t rw[] = {sj::reg::kIrqEnable, sj::reg::kNsSel,    sj::reg::kNsCfg,
                         sj::reg::kNsUnit,    sj::reg::kNsFirstLo, sj::reg::kNsFirstHi,
                         sj::reg::kNsLastLo,  sj::reg::kNsLastHi,  sj::reg::kKeyLen,
                         sj::reg::kSlotSel,   sj::reg::kCtxSel};
  for (uint32_t addr : rw) {
    env.wr(addr, 0xFFFFFFFFu);
    env.rd(addr);
    env.wr(addr, 0);
    env.rd(addr);
    for (uint32_t strb = 1; strb < 16; strb++) {
      env.wr(addr, static_cast<uint32_t>(env.rng()()), strb);
      env.rd(addr);
    }
  }
  env.wr(sj::reg::kIrqEnable, 0x1F);

  // Writes to read-only registers answer PSLVERR and change nothing
  const uint32_t ro[] = {sj::reg::kId,         sj::reg::kBuild,      sj::reg::kStatus,
                         sj::reg::kNsState,    sj::reg::kLoadStatus, sj::reg::kZeroStatus,
                         sj::reg::kSlotState,  sj::reg::kCtxState};
  for (uint32_t addr : ro) {
    env.wr(addr, 0xFFFFFFFFu);
    env.rd(addr);
  }

  // Addresses without a register
  const uint32_t holes[] = {0x00C, 0x018, 0x01C, 0x044, 0x07C, 0x0E0, 0x108,
                            0x10C, 0x118, 0x17C, 0x1A0, 0x200, 0xFFC};
  for (uint32_t addr : holes) {
    env.rd(addr);
    env.wr(addr, 0x12345678);
  }

  // Staging registers read as zero
  for (uint32_t w = 0; w < sj::reg::kKeyWrapWords; w++) {
    env.wr(sj::reg::kKeyWrap0 + 4 * w, 0xDEADBEEF);
    env.rd(sj::reg::kKeyWrap0 + 4 * w);
  }

  // A command register needs all four strobes
  env.write_ns_staging(0, linear_ns(0, 512));
  env.wr(sj::reg::kNsCmd, 1, 0x7);
  env.run(20);
  env.rd(sj::reg::kNsCmd);
  env.rd(sj::reg::kNsState);
  env.wr(sj::reg::kSlotCmd, 1u << 12, 0xE);
  env.run(20);
  env.rd(sj::reg::kLoadStatus);

  // An unknown slot operation answers PSLVERR. A zeroize is taken while the
  // zeroize engine is idle, and a second one while it runs answers PSLVERR.
  env.wr(sj::reg::kSlotCmd, 3u << 12);
  env.wr(sj::reg::kSlotCmd, 2u << 12);
  env.wr(sj::reg::kSlotCmd, 2u << 12);
  env.poll(sj::reg::kZeroStatus, 1, 0, 2000, "the zeroize");
  env.model().zeroize_finished();
  env.rd(sj::reg::kZeroStatus);

  // The interrupt follows IRQ_STATUS and IRQ_ENABLE
  env.wr(sj::reg::kIrqEnable, 0);
  env.post_desc(make_desc(0, kEnc, 0, 0, 0), false);
  env.drain();
  env.check_status_regs();
  env.check(env.top().irq == 0, "irq low while disabled");
  env.wr(sj::reg::kIrqEnable, 0x2);
  env.check_status_regs();
  env.check(env.top().irq == 1, "irq high once enabled");
  env.wr(sj::reg::kIrqStatus, 0x1);
  env.check_status_regs();
  env.wr(sj::reg::kIrqStatus, 0x2);
  env.check_status_regs();
  env.check(env.top().irq == 0, "irq low after the status is cleared");
  env.wr(sj::reg::kDescErr, 1);

  // Context error interrupt, cleared only through CTX_ERR_PEND
  env.wr(sj::reg::kIrqEnable, 0x1);
  env.post_chunk(kEnc, 7, env.random_bytes(20));
  env.drain();
  env.check_status_regs();
  env.wr(sj::reg::kIrqStatus, 0x1F);
  env.check_status_regs();
  env.check(env.top().irq == 1, "context error interrupt stays until CTX_ERR_PEND is cleared");
  env.wr(sj::reg::kCtxErrPend0, 1u << 7);
  env.check_status_regs();
  env.check_ctx_state(7);
  env.check(env.top().irq == 0, "irq low after CTX_ERR_PEND is cleared");

  // Namespace command done interrupt
  env.wr(sj::reg::kIrqEnable, 0x10);
  env.commit_ns(0, linear_ns(0, 512));
  env.check_status_regs();
  env.wr(sj::reg::kIrqStatus, 0x10);
  env.check_status_regs();
}

// Starts inside a unit through the alpha jump, not built yet
void alpha_jump(Env& env) {
  env.model().jump_built = true;
  env.start();
  env.set_gap(10);
  env.set_ready(Ready::Random, 85);
  env.load_key(0, false, env.random_key(false));
  env.load_key(1, true, env.random_key(true));
  env.commit_ns(0, linear_ns(0, 512));
  env.commit_ns(1, linear_ns(1, 4096));
  sj::NsConfig big = linear_ns(0, 1u << 24);
  big.shift = 20;
  env.commit_ns(2, big);
  auto sizer = [&env](uint32_t left) { return env.random_chunk_size(left); };
  uint32_t ctx = 0;
  for (int dir = 0; dir < 2; dir++) {
    for (int i = 0; i < 6; i++) {
      IoSpec io = env.make_io(ctx++, dir, 0, env.rand_range(0, 10000),
                              16 * static_cast<uint32_t>(env.rand_range(1, 100)), sizer);
      io.block = static_cast<uint32_t>(env.rand_range(1, 31));
      env.post_io(io);
      io = env.make_io(ctx++, dir, 1, env.rand_range(0, 10000),
                       16 * static_cast<uint32_t>(env.rand_range(1, 600)), sizer);
      io.block = static_cast<uint32_t>(env.rand_range(1, 255));
      env.post_io(io);
    }
    IoSpec io = env.make_io(ctx++, dir, 2, 5, 32, sizer);
    io.block = (1u << 20) - 1;
    env.post_io(io);
  }
  env.drain();
  for (uint32_t c = 0; c < ctx; c++) env.expect_ctx_error(c, sj::kErrNone);
}

const int registered[] = {
    register_test("scopes", 201, scopes),
    register_test("recommit_in_flight", 202, recommit_in_flight),
    register_test("errors", 203, errors),
    register_test("chunk_after_last", 211, chunk_after_last),
    register_test("key_load", 204, key_load),
    register_test("reset_mid_traffic", 205, reset_mid_traffic),
    register_test("random_start", 206, random_start, 7919),
    register_test("zeroize_traffic", 207, zeroize_traffic),
    register_test("regs", 208, regs),
    register_test("alpha_jump", 209, alpha_jump),
};

}  // namespace
}  // namespace tb
