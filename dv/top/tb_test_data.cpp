// Data-path tests: ciphering, chunking, interleaving, carry records, throughput and latency
#include <algorithm>
#include <cinttypes>
#include <set>

#include "tb_env.h"

namespace tb {
namespace {

uint32_t fixed(uint32_t size, uint32_t left) { return std::min(size, left); }

// One context, one I/O at a time, every combination of unit size and key size
void basic(Env& env, int dir) {
  env.start();
  env.set_gap(10);
  env.set_ready(Ready::Random, 85);
  env.load_key(1, false, env.random_key(false));
  env.load_key(2, true, env.random_key(true));
  env.commit_ns(0, linear_ns(1, 512));
  env.commit_ns(1, linear_ns(2, 4096));
  env.commit_ns(2, linear_ns(2, 512));
  env.commit_ns(3, linear_ns(1, 4096));

  struct Shape {
    uint32_t ns;
    uint32_t unit_bytes;
    uint32_t units;
    uint32_t chunk;
  };
  const Shape shapes[] = {{0, 512, 1, 512},  {0, 512, 8, 4096}, {0, 512, 3, 512},
                          {1, 4096, 1, 4096}, {1, 4096, 2, 512}, {1, 4096, 3, 4096},
                          {2, 512, 4, 512},  {2, 512, 8, 4096}, {3, 4096, 1, 4096},
                          {3, 4096, 2, 1024}};
  for (const Shape& s : shapes) {
    uint32_t chunk = s.chunk;
    IoSpec io = env.make_io(0, dir, s.ns, env.rand_range(0, 1000000), s.units * s.unit_bytes,
                            [chunk](uint32_t left) { return fixed(chunk, left); });
    env.post_io(io);
    env.drain();
  }
  env.check_ctx_state(0);
  env.check_status_regs();
}

void basic_enc(Env& env) { basic(env, kEnc); }
void basic_dec(Env& env) { basic(env, kDec); }

// Encrypt random I/Os, then decrypt the captured ciphertext and compare with the plaintext
void roundtrip(Env& env) {
  const RoundtripScopes scopes = start_roundtrip(env, 512, 4096);
  const sj::NsConfig& rotation = scopes.rotation;
  const sj::NsConfig& linear = scopes.linear;

  const uint32_t ios = 24;
  std::vector<IoSpec> writes;
  for (uint32_t i = 0; i < ios; i++) {
    uint32_t ns = i % 2;
    uint32_t unit_bytes = ns == 0 ? 512 : 4096;
    uint32_t units = static_cast<uint32_t>(env.rand_range(1, ns == 0 ? 24 : 4));
    uint64_t first = ns == 0 ? rotation.first : linear.first;
    uint64_t last = ns == 0 ? rotation.last : linear.last;
    uint64_t unit = env.rand_range(first, last - units + 1);
    writes.push_back(env.make_io(i, kEnc, ns, unit, units * unit_bytes,
                                 [&env](uint32_t left) { return env.random_chunk_size(left); }));
  }
  env.set_capture(true);
  env.post_interleaved(writes, 8);
  env.drain();

  env.read_back(writes, 8);
  env.check_status_regs();
}

// Chunk ends on every byte offset of a block and of a beat
void chunk_any_byte(Env& env) {
  env.start();
  env.set_gap(30);
  env.set_ready(Ready::Bursty);
  env.load_key(0, false, env.random_key(false));
  env.load_key(1, true, env.random_key(true));
  env.commit_ns(0, linear_ns(0, 512));
  env.commit_ns(1, linear_ns(1, 4096));

  std::vector<std::function<uint32_t(uint32_t, uint32_t)>> sizers = {
      [](uint32_t k, uint32_t) { return k + 1; },
      [](uint32_t, uint32_t) { return 17u; },
      [](uint32_t k, uint32_t) { return k % 2 == 0 ? 4095u : 1u; },
      [](uint32_t, uint32_t) { return 15u; },
      [](uint32_t k, uint32_t) { return static_cast<uint32_t>(k % 2 == 0 ? kBeatBytes - 1 : kBeatBytes + 1); },
      [](uint32_t k, uint32_t) { return 16u * (k % 5) + 1 + k % 16; },
  };
  std::set<uint32_t> block_ends;
  std::set<uint32_t> beat_ends;
  std::vector<IoSpec> ios;
  uint32_t ctx = 0;
  for (int dir = 0; dir < 2; dir++) {
    for (uint32_t ns = 0; ns < 2; ns++) {
      for (auto& sizer : sizers) {
        IoSpec io;
        io.ctx = ctx++;
        io.dir = dir;
        io.ns = ns;
        io.unit = env.rand_range(0, 100000);
        io.bytes = 8192;
        io.payload = env.random_bytes(io.bytes);
        uint32_t done = 0;
        for (uint32_t k = 0; done < io.bytes; k++) {
          uint32_t size = std::min(sizer(k, done), io.bytes - done);
          io.chunks.push_back(size);
          done += size;
          block_ends.insert(done % 16);
          beat_ends.insert(done % kBeatBytes);
        }
        ios.push_back(io);
      }
    }
  }
  env.check(block_ends.size() == 16 && beat_ends.size() == static_cast<size_t>(kBeatBytes),
            "chunk ends cover every byte offset");
  env.post_interleaved(ios, 6);
  env.drain();
  env.check_status_regs();
}

// The first beat of an I/O in the cycle right after its descriptor handshake
void first_beat_after_desc(Env& env) {
  env.start();
  env.set_gap(0);
  env.set_ready(Ready::Always);
  env.load_key(0, false, env.random_key(false));
  env.load_key(1, true, env.random_key(true));
  env.commit_ns(0, linear_ns(0, 512));
  env.commit_ns(1, linear_ns(1, 4096));

  const uint32_t first_sizes[] = {16, 512, 4096, 7, 1, 100};
  for (uint32_t i = 0; i < 24; i++) {
    uint32_t ctx = (i * 5) % env.build().num_ctx;
    int dir = static_cast<int>(i & 1);
    uint32_t ns = (i >> 1) & 1;
    uint32_t first = first_sizes[i % 6];
    uint32_t bytes = ns == 0 ? 1024 : 8192;
    uint32_t index = 0;
    IoSpec io = env.make_io(ctx, dir, ns, env.rand_range(0, 100000), bytes,
                            [&index, first](uint32_t left) {
                              return index++ == 0 ? std::min(first, left) : std::min(512u, left);
                            });
    int64_t id = env.post_io(io, true);
    env.drain();
    env.check(env.first_beat_cycle(id) == env.desc_accept_cycle(id) + 1,
              "first beat of I/O " + std::to_string(i) + " accepted in the cycle after its "
              "descriptor");
  }

  // A mid-unit start
  IoSpec io = env.make_io(3, kEnc, 1, 500, 1024, [](uint32_t left) { return fixed(512, left); });
  io.block = 1;
  int64_t id = env.post_io(io, true);
  env.drain();
  env.check(env.first_beat_cycle(id) == env.desc_accept_cycle(id) + 1,
            "first beat of the mid-unit I/O in the cycle after its descriptor");
  env.expect_ctx_error(3, env.model().jump_built ? sj::kErrNone : sj::kErrJumpMissing);
  env.clear_errors();

  // Many descriptors among streaming chunks
  std::vector<IoSpec> ios;
  for (uint32_t i = 0; i < 48; i++) {
    uint32_t ctx = i % 16;
    ios.push_back(env.make_io(ctx, (i / 16) % 2 == 0 ? kEnc : kDec, 0,
                              env.rand_range(0, 100000), 512,
                              [](uint32_t left) { return fixed(512, left); }));
  }
  env.post_interleaved(ios, 16);
  env.drain();
  env.check_status_regs();
}

// A new I/O never picks up bytes left in the carry record by an earlier one
void new_io_after_carry(Env& env) {
  env.start();
  env.set_gap(10);
  env.set_ready(Ready::Random, 80);
  env.load_key(0, false, env.random_key(false));
  env.commit_ns(0, linear_ns(0, 512));

  // An I/O ended by an overrun while 7 bytes are held
  for (int dir = 0; dir < 2; dir++) {
    uint32_t ctx = 5 + static_cast<uint32_t>(dir);
    sj::Descriptor d;
    d.ctx = ctx;
    d.dir = dir;
    d.unit = 40;
    d.bytes = 512;
    int64_t id = env.post_desc(d);
    env.post_chunk(dir, ctx, env.random_bytes(7), id);
    env.post_chunk(dir, ctx, env.random_bytes(600));
    env.drain();
    env.expect_ctx_error(ctx, sj::kErrOverrun);
    env.post_io(env.make_io(ctx, dir, 0, 41, 512, [](uint32_t left) { return fixed(100, left); }));
    env.drain();
  }

  // A failed I/O whose length is not a multiple of 16
  sj::Descriptor odd;
  odd.ctx = 8;
  odd.dir = kEnc;
  odd.unit = 3;
  odd.bytes = 100;
  int64_t odd_id = env.post_desc(odd);
  env.post_chunk(kEnc, 8, env.random_bytes(7), odd_id);
  env.post_chunk(kEnc, 8, env.random_bytes(93));
  env.drain();
  env.expect_ctx_error(8, sj::kErrUnaligned);
  env.post_io(env.make_io(8, kEnc, 0, 4, 1024, [](uint32_t left) { return fixed(333, left); }));
  env.drain();
  env.clear_errors();

  // Reset while contexts hold open bytes, then new I/Os on the same contexts
  for (uint32_t ctx = 10; ctx < 14; ctx++) {
    sj::Descriptor d;
    d.ctx = ctx;
    d.dir = ctx % 2;
    d.unit = ctx;
    d.bytes = 1024;
    int64_t id = env.post_desc(d);
    env.post_chunk(d.dir, ctx, env.random_bytes(7 + ctx - 10), id);
  }
  env.drain();
  env.reset(3);
  env.wait_km_ready();
  env.wr(sj::reg::kIrqEnable, 0x1F);
  env.load_key(0, true, env.random_key(true));
  env.commit_ns(0, linear_ns(0, 512));
  for (uint32_t ctx = 10; ctx < 14; ctx++) {
    uint32_t index = 0;
    env.post_io(env.make_io(ctx, ctx % 2, 0, 77, 1024, [&index](uint32_t left) {
      return index++ == 0 ? std::min(3u, left) : std::min(509u, left);
    }));
    env.drain();
    env.check_ctx_state(ctx);
  }
  env.check_status_regs();
}

// 4 KiB chunks of 16-byte and 32-byte units, so one chunk starts hundreds of units
void short_units(Env& env) {
  env.start();
  env.set_gap(5);
  env.set_ready(Ready::Random, 90);
  env.load_key(0, false, env.random_key(false));
  env.load_key(1, true, env.random_key(true));
  env.load_key(2, false, env.random_key(false));
  env.commit_ns(0, linear_ns(0, 16));
  env.commit_ns(1, rotation_ns(0, 3, 32, 0, (1ull << 20) - 1));
  env.commit_ns(2, rotation_ns(1, 2, 16, 0, (1ull << 20) - 1));

  auto from_list = [](std::vector<uint32_t> sizes) {
    auto index = std::make_shared<size_t>(0);
    return [sizes, index](uint32_t left) {
      uint32_t size = sizes[std::min(*index, sizes.size() - 1)];
      (*index)++;
      return std::min(size, left);
    };
  };
  std::vector<IoSpec> ios;
  ios.push_back(env.make_io(1, kEnc, 0, 100, 16384, from_list({4096})));
  ios.push_back(env.make_io(2, kDec, 1, 200, 16384, from_list({4096})));
  ios.push_back(env.make_io(3, kEnc, 2, 300, 16384, from_list({4095, 4096, 4096, 4096, 1})));
  ios.push_back(env.make_io(4, kDec, 0, 400, 16384, from_list({8, 4096, 4088, 4096, 4096})));
  ios.push_back(env.make_io(5, kDec, 2, 500, 16384, from_list({4096})));
  ios.push_back(env.make_io(6, kEnc, 1, 600, 16384, from_list({31, 4096, 4096, 4096, 4065})));
  env.post_interleaved(ios, 6);
  env.drain();
  env.check_status_regs();
}

// Interleaved contexts: X-Y-X and X-Y-Z-X with short middle chunks, then random traffic
void interleave(Env& env) {
  env.start();
  env.set_gap(10);
  env.set_ready(Ready::Bursty);
  env.load_slots(0, std::min<uint32_t>(env.build().num_slots, 32));
  const sj::NsConfig ns0 = rotation_ns(0, 8, 512);
  env.commit_ns(0, ns0);
  sj::NsConfig ns1 = linear_ns(8, 4096, 0, 16 * 24 - 1);
  ns1.shift = 4;
  ns1.limit44 = false;
  env.commit_ns(1, ns1);
  sj::NsConfig ns2 = ns0;
  ns2.modulus = 16;
  ns2.base = 16;
  ns2.unit_bytes = 4096;
  ns2.first = 1ull << 40;
  ns2.last = (1ull << 40) + (1ull << 20);
  env.commit_ns(2, ns2);

  for (int dir = 0; dir < 2; dir++) {
    const uint32_t a = 10;
    const uint32_t b = 11;
    const uint32_t c = 12;
    auto desc = [&](uint32_t ctx, uint32_t ns, uint64_t unit, uint32_t bytes) {
      sj::Descriptor d;
      d.ctx = ctx;
      d.ns = ns;
      d.dir = dir;
      d.unit = unit;
      d.bytes = bytes;
      return env.post_desc(d);
    };
    int64_t id_a = desc(a, 1, 20, 8192);
    int64_t id_b = desc(b, 0, 1000, 64);
    int64_t id_c = desc(c, 2, (1ull << 40) + 5, 64);
    Bytes pa = env.random_bytes(8192);
    Bytes pb = env.random_bytes(64);
    Bytes pc = env.random_bytes(64);
    size_t oa = 0;
    size_t ob = 0;
    size_t oc = 0;
    auto send = [&](uint32_t ctx, uint32_t size) {
      Bytes& p = ctx == a ? pa : ctx == b ? pb : pc;
      size_t& o = ctx == a ? oa : ctx == b ? ob : oc;
      int64_t id = o != 0 ? -1 : ctx == a ? id_a : ctx == b ? id_b : id_c;
      env.post_chunk(dir, ctx, Bytes(p.begin() + static_cast<long>(o),
                                     p.begin() + static_cast<long>(o + size)), id);
      o += size;
    };
    send(a, 512);
    send(b, 1);
    send(a, 512);
    send(c, 32);
    send(a, 512);
    send(b, 31);
    send(c, 32);
    send(a, 512);
    send(b, 32);
    send(a, 4096);
    send(a, 2048);
    env.drain();

    // A unit start whose first block completes in a later chunk of its own context
    const uint32_t x = 13;
    const uint32_t y = 14;
    int64_t id_x = desc(x, 1, 40, 8192);
    int64_t id_y = desc(y, 0, 2000, 64);
    Bytes px = env.random_bytes(8192);
    env.post_chunk(dir, x, Bytes(px.begin(), px.begin() + 8), id_x);
    env.post_chunk(dir, x, Bytes(px.begin() + 8, px.begin() + 4104));
    env.post_chunk(dir, y, env.random_bytes(64), id_y);
    env.post_chunk(dir, x, Bytes(px.begin() + 4104, px.end()));
    env.drain();
  }

  // Random traffic over 64 contexts
  std::vector<IoSpec> ios;
  const uint32_t contexts = std::min<uint32_t>(64, env.build().num_ctx);
  for (uint32_t i = 0; i < 160; i++) {
    uint32_t ns = static_cast<uint32_t>(env.rand_range(0, 2));
    const sj::NsConfig& cfg = ns == 0 ? ns0 : ns == 1 ? ns1 : ns2;
    uint32_t bytes = 16 * static_cast<uint32_t>(env.rand_range(1, 1024));
    uint32_t units = (bytes + cfg.unit_bytes - 1) / cfg.unit_bytes + 1;
    uint64_t unit = env.rand_range(cfg.first, cfg.last - units);
    ios.push_back(env.make_io(static_cast<uint32_t>(env.rand_range(0, contexts - 1)),
                              env.chance(50) ? kEnc : kDec, ns, unit, bytes,
                              [&env](uint32_t left) { return env.random_chunk_size(left); }));
  }
  env.post_interleaved(ios, contexts);
  env.drain(2000000);
  env.check_status_regs();
}

// Egress beats per cycle in each direction with both directions busy. A target of 0 only
// prints the figure.
void throughput(Env& env, uint32_t unit_bytes, uint32_t chunk, uint32_t contexts, double target,
                uint32_t units_per_io = 8) {
  env.start();
  env.set_gap(0);
  env.set_ready(Ready::Always);
  env.load_slots(0, 8);
  env.commit_ns(0, rotation_ns(0, 8, unit_bytes, 0, 1ull << 26));

  const uint64_t beats_per_dir = 24000;
  const uint32_t io_bytes = std::min(units_per_io * unit_bytes, 16384u);
  const uint64_t ios_per_dir = beats_per_dir * kBeatBytes / io_bytes;
  std::vector<IoSpec> ios;
  for (uint64_t i = 0; i < 2 * ios_per_dir; i++) {
    int dir = static_cast<int>(i % 2);
    uint32_t ctx = static_cast<uint32_t>((i / 2) % (contexts / 2) * 2 + static_cast<uint64_t>(dir));
    ios.push_back(env.make_io(ctx, dir, 0, env.rand_range(0, 1ull << 25), io_bytes,
                              [chunk](uint32_t left) { return fixed(chunk, left); }));
  }
  // Round robin, so that a context's next I/O never waits at the head of the stream for the
  // previous one to leave
  env.post_interleaved(ios, contexts, true);

  env.wait_until([&] { return env.egress_beats(kEnc) >= 2000 && env.egress_beats(kDec) >= 2000; },
                 200000, "traffic to start");
  uint64_t t0 = env.cycle();
  uint64_t b0[2] = {env.egress_beats(kEnc), env.egress_beats(kDec)};
  uint64_t g0[2] = {env.ingress_gated(kEnc), env.ingress_gated(kDec)};
  uint64_t s0[2] = {env.ingress_stalled(kEnc), env.ingress_stalled(kDec)};
  size_t total[2] = {env.ingress_queued(kEnc), env.ingress_queued(kDec)};
  env.wait_until([&] {
    return env.ingress_queued(kEnc) < total[kEnc] / 10 || env.ingress_queued(kDec) < total[kDec] / 10;
  }, 2000000, "the measurement window");
  uint64_t t1 = env.cycle();
  double rate[2];
  for (int dir = 0; dir < 2; dir++) {
    rate[dir] = static_cast<double>(env.egress_beats(dir) - b0[dir]) / static_cast<double>(t1 - t0);
  }
  char goal[40] = "no target";
  if (target > 0) std::snprintf(goal, sizeof(goal), "target %.0f%%", 100.0 * target);
  char text[200];
  std::snprintf(text, sizeof(text),
                "throughput over %" PRIu64 " cycles: enc %.2f%%, dec %.2f%% of %d bits per cycle "
                "(%s, %u-byte I/Os)",
                t1 - t0, 100.0 * rate[kEnc], 100.0 * rate[kDec], 8 * kBeatBytes, goal, io_bytes);
  env.note(text);
  for (int dir = 0; dir < 2; dir++) {
    char detail[160];
    std::snprintf(detail, sizeof(detail),
                  "%s ingress: %" PRIu64 " cycles with tready low, %" PRIu64
                  " cycles waiting for a descriptor",
                  dir_name(dir), env.ingress_stalled(dir) - s0[dir], env.ingress_gated(dir) - g0[dir]);
    env.note(detail);
  }
  env.drain(2000000);
  env.check_status_regs();
  for (int dir = 0; dir < 2; dir++) {
    env.check(rate[dir] > 0 && rate[dir] <= 1.0 && rate[dir] >= target,
              format("%s: ", dir_name(dir)) + text);
  }
}

void throughput_small(Env& env) { throughput(env, 512, 512, 32, 0.90); }
void throughput_large_4k(Env& env) { throughput(env, 4096, 512, 64, 0.95, 1); }
void throughput_large_512(Env& env) { throughput(env, 512, 512, 64, 0.88); }
void throughput_short_io(Env& env) { throughput(env, 512, 512, 64, 0, 1); }

// Cycles from a block's last ingress beat to its egress beat, idle engine, tweak ready
void latency(Env& env) {
  env.start();
  env.set_gap(0);
  env.set_ready(Ready::Always);
  env.set_timing(true);
  env.load_key(0, false, env.random_key(false));
  env.load_key(1, true, env.random_key(true));
  env.commit_ns(0, linear_ns(0, 4096));
  env.commit_ns(1, linear_ns(1, 4096));

  uint64_t worst_first = 0;
  uint64_t worst_later = 0;
  for (int dir = 0; dir < 2; dir++) {
    for (uint32_t ns = 0; ns < 2; ns++) {
      uint32_t ctx = static_cast<uint32_t>(2 * dir) + ns;
      sj::Descriptor d;
      d.ctx = ctx;
      d.ns = ns;
      d.dir = dir;
      d.unit = 1234 + ctx;
      d.bytes = 4096;
      int64_t id = env.post_desc(d);
      Bytes payload = env.random_bytes(4096);
      env.run(300);
      for (uint32_t k = 0; k < 8; k++) {
        env.post_chunk(dir, ctx, Bytes(payload.begin() + 512 * k, payload.begin() + 512 * (k + 1)),
                       k == 0 ? id : -1);
        env.drain();
        env.run(100);
      }
    }
    for (auto& entry : env.timing(dir)) {
      const ChunkTiming& t = entry.second;
      env.check(t.in_cycles.size() == t.out_cycles.size(), "one egress beat per ingress beat");
      for (size_t k = 0; k < t.in_cycles.size(); k++) {
        uint64_t cycles = t.out_cycles[k] - t.in_cycles[k];
        if (k == 0) {
          worst_first = std::max(worst_first, cycles);
        } else {
          worst_later = std::max(worst_later, cycles);
        }
      }
    }
  }
  char text[160];
  std::snprintf(text, sizeof(text),
                "latency: first block of a chunk %" PRIu64 " cycles, later blocks %" PRIu64
                " cycles (limit 40)",
                worst_first, worst_later);
  env.note(text);
  env.check(worst_first <= 40 && worst_later <= 40, text);
}

// A full block or a tail of an I/O, by byte offset in the I/O
struct Piece {
  uint32_t first = 0;
  uint32_t bytes = 0;
  uint32_t unit_first = 0;  // offset of its unit's first byte, 0 for the I/O's first unit
  uint32_t index = 0;       // block number in the unit
  bool held = false;        // C_{m-1} of a unit with a tail
  bool tail = false;
};

// Pieces of an I/O that starts at a unit's first block
std::vector<Piece> pieces_of(uint32_t unit_bytes, uint32_t io_bytes) {
  std::vector<Piece> pieces;
  const uint32_t full = unit_bytes / 16;
  const bool stealing = unit_bytes % 16 != 0;
  uint32_t offset = 0;
  uint32_t unit_first = 0;
  uint32_t index = 0;
  while (offset < io_bytes) {
    Piece piece;
    piece.first = offset;
    piece.unit_first = unit_first;
    piece.index = index;
    piece.tail = index == full;
    piece.held = stealing && index + 1 == full;
    piece.bytes = piece.tail ? unit_bytes % 16 : 16;
    pieces.push_back(piece);
    offset += piece.bytes;
    index++;
    if (index == full + (stealing ? 1 : 0)) {
      index = 0;
      unit_first = offset;
    }
  }
  return pieces;
}

// One I/O of a latency case. Blocks completed by bytes from..to of the I/O are measured.
struct Watch {
  std::string label;
  uint32_t ctx = 0;
  int dir = kEnc;
  uint32_t unit_bytes = 0;
  uint32_t io_bytes = 0;
  uint32_t from = 0;
  uint32_t to = 0;
  uint32_t expect_small = 0;  // blocks held to the limit, by build
  uint32_t expect_large = 0;
};

struct Figure {
  std::string text;
  uint32_t measured = 0;
  uint32_t expected = 0;
  uint64_t worst = 0;
};

constexpr uint64_t kLatencyLimit = 40;

uint64_t last_of(const std::vector<uint64_t>& cycles, const Piece& piece) {
  auto first = cycles.begin() + piece.first;
  return *std::max_element(first, first + piece.bytes);
}

// Worst latency over the blocks of each watched chunk that the 40-cycle limit holds. Left out
// are both pieces of a stealing pair, a block that follows a pair of its own direction in stream
// order until the pair has left, in the large build a block that shares an egress beat with
// C_{m-1}, and a block of a unit that no earlier chunk started, because that unit's tweak is
// made while the chunk streams.
std::vector<Figure> measure(Env& env, const std::vector<Watch>& watches) {
  struct Pair {
    int dir;
    size_t watch;
    uint32_t tail_first;
    uint64_t tail_in;
    uint64_t left;
  };
  std::vector<ByteTiming> timings;
  std::vector<std::vector<Piece>> layouts;
  std::vector<Pair> pairs;
  for (size_t w = 0; w < watches.size(); w++) {
    const Watch& watch = watches[w];
    timings.push_back(env.byte_timing(watch.ctx));
    const ByteTiming& t = timings.back();
    if (t.in_cycle.size() != watch.io_bytes || t.out_cycle.size() != watch.io_bytes ||
        t.out_beat.size() != watch.io_bytes) {
      env.fail(format("%s: cycle stamps of %zu bytes in and %zu out, the I/O has %u",
                      watch.label.c_str(), t.in_cycle.size(), t.out_cycle.size(), watch.io_bytes));
    }
    layouts.push_back(pieces_of(watch.unit_bytes, watch.io_bytes));
    const std::vector<Piece>& pieces = layouts.back();
    for (size_t k = 0; k + 1 < pieces.size(); k++) {
      if (!pieces[k].held) continue;
      const Piece& tail = pieces[k + 1];
      pairs.push_back(Pair{watch.dir, w, tail.first, last_of(t.in_cycle, tail),
                           std::max(last_of(t.out_cycle, pieces[k]), last_of(t.out_cycle, tail))});
    }
  }

  std::vector<Figure> figures;
  for (size_t w = 0; w < watches.size(); w++) {
    const Watch& watch = watches[w];
    const ByteTiming& t = timings[w];
    const std::vector<Piece>& pieces = layouts[w];
    std::set<uint64_t> held_beats;
    for (const Piece& piece : pieces) {
      if (!piece.held) continue;
      for (uint32_t i = piece.first; i < piece.first + piece.bytes; i++) {
        held_beats.insert(t.out_beat[i]);
      }
    }

    Figure figure;
    figure.expected = kLanes == 1 ? watch.expect_small : watch.expect_large;
    uint32_t worst_block = 0;
    for (const Piece& piece : pieces) {
      const uint32_t end = piece.first + piece.bytes;
      if (end <= watch.from || end > watch.to) continue;
      if (piece.held || piece.tail || piece.unit_first >= watch.from) continue;
      const uint64_t in = last_of(t.in_cycle, piece);
      const uint64_t out = last_of(t.out_cycle, piece);
      bool behind_pair = false;
      for (const Pair& pair : pairs) {
        if (pair.dir != watch.dir) continue;
        const bool follows = pair.watch == w ? piece.first > pair.tail_first : in > pair.tail_in;
        behind_pair = behind_pair || (follows && in <= pair.left);
      }
      if (behind_pair) continue;
      bool shares = false;
      for (uint32_t i = piece.first; kLanes > 1 && i < end; i++) {
        shares = shares || held_beats.count(t.out_beat[i]) != 0;
      }
      if (shares) continue;

      env.check(in != 0 && out > in,
                format("%s: block %u of the unit at byte %u has cycles %" PRIu64 " in and %" PRIu64
                       " out",
                       watch.label.c_str(), piece.index, piece.unit_first, in, out));
      if (out - in > figure.worst) {
        figure.worst = out - in;
        worst_block = piece.index;
      }
      figure.measured++;
    }
    figure.text = format("%s %s %s: worst %" PRIu64 " cycles (block %u) over %u blocks "
                         "(expected %u, limit %" PRIu64 ")",
                         kLanes == 1 ? "small" : "large", dir_name(watch.dir),
                         watch.label.c_str(), figure.worst, worst_block, figure.measured,
                         figure.expected, kLatencyLimit);
    figures.push_back(figure);
  }
  return figures;
}

void judge(Env& env, const std::vector<Figure>& figures) {
  for (const Figure& figure : figures) env.note(figure.text);
  for (const Figure& figure : figures) {
    env.check(figure.measured == figure.expected && figure.measured > 0,
              "blocks measured: " + figure.text);
    env.check(figure.worst <= kLatencyLimit, "latency: " + figure.text);
  }
}

void start_latency(Env& env) {
  env.start();
  env.set_gap(0);
  env.set_ready(Ready::Always);
  env.set_timing(true);
  env.load_key(0, false, env.random_key(false));
}

// Queues the next bytes of an I/O as chunks of the given sizes
void send_cut(Env& env, int dir, uint32_t ctx, const Bytes& payload, uint32_t& done,
              std::vector<uint32_t> sizes, int64_t desc = -1) {
  for (uint32_t size : sizes) {
    env.post_chunk(dir, ctx, Bytes(payload.begin() + done, payload.begin() + done + size),
                   done == 0 ? desc : -1);
    done += size;
  }
}

// Latency of a chunk that follows an idle engine inside a unit whose tweak is ready, in units of
// 520, 100 and 4104 bytes, which all end in a tail
void latency_units(Env& env) {
  start_latency(env);
  const uint32_t unit_sizes[] = {520, 100, 4104};
  for (uint32_t ns = 0; ns < 3; ns++) {
    env.commit_ns(ns, rotation_ns(0, 1, unit_sizes[ns], 0, 1u << 20));
  }

  // Measured chunk after a warm-up chunk, by unit size. A chunk inside the unit starts on a
  // block or inside one, and a chunk into the next unit ends at the next unit's end or at the
  // 4096-byte limit.
  struct Shape {
    const char* kind;
    uint32_t warm;
    uint32_t chunk;
    uint32_t expect_small;
    uint32_t expect_large;
  };
  struct UnitCase {
    uint32_t unit_bytes;
    Shape shapes[3];
  };
  // The large build leaves out C_{m-2}, which shares its egress beat with C_{m-1}
  const UnitCase cases[] = {
      {520, {{"chunk inside a unit", 32, 448, 28, 28},
             {"chunk from inside a block", 40, 440, 28, 28},
             {"chunk into the next unit", 32, 1008, 29, 28}}},
      {100, {{"chunk inside a unit", 32, 48, 3, 3},
             {"chunk from inside a block", 40, 40, 3, 3},
             {"chunk into the next unit", 32, 168, 3, 2}}},
      {4104, {{"chunk inside a unit", 32, 448, 28, 28},
              {"chunk from inside a block", 40, 440, 28, 28},
              {"chunk into the next unit", 32, 4096, 253, 252}}},
  };

  std::vector<Figure> figures;
  uint32_t ctx = 1;
  for (int dir = 0; dir < 2; dir++) {
    for (uint32_t ns = 0; ns < 3; ns++) {
      const UnitCase& unit_case = cases[ns];
      for (const Shape& shape : unit_case.shapes) {
        const uint32_t io_bytes = 2 * unit_case.unit_bytes;
        const uint64_t unit = env.rand_range(0, (1u << 20) - 2);
        int64_t id = env.post_desc(make_desc(ctx, dir, ns, unit, io_bytes));
        Bytes payload = env.random_bytes(io_bytes);
        uint32_t done = 0;
        send_cut(env, dir, ctx, payload, done, {shape.warm}, id);
        env.drain();
        env.run(300);

        send_cut(env, dir, ctx, payload, done, {shape.chunk});
        env.drain();
        std::vector<uint32_t> rest;
        for (uint32_t left = io_bytes - done; left > 0; left -= rest.back()) {
          rest.push_back(std::min(left, sj::kMaxChunkBytes));
        }
        send_cut(env, dir, ctx, payload, done, rest);
        env.drain();
        env.expect_ctx_error(ctx, sj::kErrNone);

        Watch watch;
        watch.label = format("%u-byte units, %s", unit_case.unit_bytes, shape.kind);
        watch.ctx = ctx;
        watch.dir = dir;
        watch.unit_bytes = unit_case.unit_bytes;
        watch.io_bytes = io_bytes;
        watch.from = shape.warm;
        watch.to = shape.warm + shape.chunk;
        watch.expect_small = shape.expect_small;
        watch.expect_large = shape.expect_large;
        std::vector<Figure> some = measure(env, {watch});
        figures.insert(figures.end(), some.begin(), some.end());
        ctx++;
      }
    }
  }
  env.check_status_regs();
  judge(env, figures);
}

// Latency of a chunk whose blocks stream while a unit starts, in the other direction or
// further on in the same chunk. 4096-byte units, so no block is in a stealing pair.
void latency_shared(Env& env) {
  start_latency(env);
  env.commit_ns(0, rotation_ns(0, 1, 4096, 0, 1u << 20));
  const uint32_t io_bytes = 8192;

  struct Stream {
    int dir;
    const char* kind;
    uint32_t warm;   // bytes before the idle stretch, as chunks of at most 4096 bytes
    uint32_t chunk;  // measured chunk
    uint32_t expect;
  };
  // A chunk that starts at byte 4032 has four blocks of a ready unit before the next unit starts
  const std::vector<Stream> cases[] = {
      {{kEnc, "chunk inside a unit beside a read unit start", 32, 448, 28},
       {kDec, "chunk into the next unit beside a write chunk", 4032, 2048, 4}},
      {{kDec, "chunk inside a unit beside a write unit start", 32, 448, 28},
       {kEnc, "chunk into the next unit beside a read chunk", 4032, 2048, 4}},
      {{kEnc, "chunk into the next unit", 3840, 1024, 16}},
      {{kDec, "chunk into the next unit", 3840, 1024, 16}},
  };

  std::vector<Figure> figures;
  uint32_t ctx = 1;
  for (const std::vector<Stream>& streams : cases) {
    std::vector<Watch> watches;
    std::vector<Bytes> payloads;
    std::vector<uint32_t> done;
    for (const Stream& stream : streams) {
      int64_t id = env.post_desc(
          make_desc(ctx, stream.dir, 0, env.rand_range(0, (1u << 20) - 2), io_bytes));
      payloads.push_back(env.random_bytes(io_bytes));
      done.push_back(0);
      std::vector<uint32_t> warm;
      for (uint32_t left = stream.warm; left > 0; left -= warm.back()) {
        warm.push_back(std::min(left, sj::kMaxChunkBytes));
      }
      send_cut(env, stream.dir, ctx, payloads.back(), done.back(), warm, id);

      Watch watch;
      watch.label = format("4096-byte units, %s", stream.kind);
      watch.ctx = ctx;
      watch.dir = stream.dir;
      watch.unit_bytes = 4096;
      watch.io_bytes = io_bytes;
      watch.from = stream.warm;
      watch.to = stream.warm + stream.chunk;
      watch.expect_small = stream.expect;
      watch.expect_large = stream.expect;
      watches.push_back(watch);
      ctx++;
    }
    env.drain();
    env.run(300);

    // Both measured chunks offered from the same cycle
    for (size_t k = 0; k < streams.size(); k++) {
      send_cut(env, streams[k].dir, watches[k].ctx, payloads[k], done[k], {streams[k].chunk});
    }
    env.drain();
    if (watches.size() == 2) {
      const uint64_t first[2] = {env.byte_timing(watches[0].ctx).in_cycle.at(watches[0].from),
                                 env.byte_timing(watches[1].ctx).in_cycle.at(watches[1].from)};
      env.check(first[0] == first[1],
                format("%s: measured chunks start in cycles %" PRIu64 " and %" PRIu64,
                       watches[0].label.c_str(), first[0], first[1]));
    }
    for (size_t k = 0; k < streams.size(); k++) {
      std::vector<uint32_t> rest;
      for (uint32_t left = io_bytes - done[k]; left > 0; left -= rest.back()) {
        rest.push_back(std::min(left, sj::kMaxChunkBytes));
      }
      send_cut(env, streams[k].dir, watches[k].ctx, payloads[k], done[k], rest);
    }
    env.drain();
    for (const Watch& watch : watches) env.expect_ctx_error(watch.ctx, sj::kErrNone);

    std::vector<Figure> some = measure(env, watches);
    figures.insert(figures.end(), some.begin(), some.end());
  }
  env.check_status_regs();
  judge(env, figures);
}

// A short chunk of an I/O in 520-byte units, and at once on the same port a chunk of an I/O in
// 4096-byte units. Both I/Os were started earlier and left idle, so both tweaks are ready.
void latency_after_short(Env& env) {
  start_latency(env);
  env.load_key(1, false, env.random_key(false));
  const uint32_t short_unit = 520;
  const uint32_t long_unit = 4096;
  env.commit_ns(0, rotation_ns(0, 1, short_unit, 0, 1u << 20));
  env.commit_ns(1, rotation_ns(1, 1, long_unit, 0, 1u << 20));

  const uint32_t short_ctx = 3;
  const uint32_t long_ctx = 5;
  const uint32_t warm = 32;
  const uint32_t long_chunk = 64;

  // Chunk of the 520-byte I/O from byte 32 and the blocks held to the limit, by build. An 8-byte
  // chunk completes no block, so its egress count is zero and it has no egress header. The
  // 500-byte chunk carries the stealing pair, and the 4096-byte chunk behind it enters before the
  // pair has left, so none of its blocks is held. The large build also leaves out C_30, which
  // shares its egress beat with C_31.
  struct Shape {
    uint32_t chunk;
    uint32_t short_small;
    uint32_t short_large;
    uint32_t long_blocks;
  };
  const Shape shapes[] = {
      {8, 0, 0, 4},  {16, 1, 1, 4}, {24, 1, 1, 4},   {32, 2, 2, 4},
      {48, 3, 3, 4}, {64, 4, 4, 4}, {500, 29, 28, 0},
  };

  std::vector<Figure> figures;
  for (int dir = 0; dir < 2; dir++) {
    for (const Shape& shape : shapes) {
      const uint32_t short_io = 2 * short_unit;
      const uint32_t long_io = long_unit;
      Bytes short_payload = env.random_bytes(short_io);
      Bytes long_payload = env.random_bytes(long_io);
      uint32_t short_done = 0;
      uint32_t long_done = 0;

      // Both I/Os started, then idle
      int64_t short_id = env.post_desc(
          make_desc(short_ctx, dir, 0, env.rand_range(0, (1u << 20) - 2), short_io));
      int64_t long_id =
          env.post_desc(make_desc(long_ctx, dir, 1, env.rand_range(0, (1u << 20) - 1), long_io));
      send_cut(env, dir, short_ctx, short_payload, short_done, {warm}, short_id);
      send_cut(env, dir, long_ctx, long_payload, long_done, {warm}, long_id);
      env.drain();
      env.run(300);

      // Measured chunks back to back
      const uint64_t stalled = env.ingress_stalled(dir);
      send_cut(env, dir, short_ctx, short_payload, short_done, {shape.chunk});
      send_cut(env, dir, long_ctx, long_payload, long_done, {long_chunk});
      env.drain();
      const uint64_t stalls = env.ingress_stalled(dir) - stalled;

      send_cut(env, dir, short_ctx, short_payload, short_done, {short_io - short_done});
      send_cut(env, dir, long_ctx, long_payload, long_done, {long_io - long_done});
      env.drain();
      env.expect_ctx_error(short_ctx, sj::kErrNone);
      env.expect_ctx_error(long_ctx, sj::kErrNone);

      // The testbench offers the second chunk right after the first, so every cycle between
      // them must be a stall
      const uint64_t short_last = env.byte_timing(short_ctx).in_cycle.at(warm + shape.chunk - 1);
      const uint64_t long_first = env.byte_timing(long_ctx).in_cycle.at(warm);
      env.check(long_first > short_last && long_first - short_last - 1 <= stalls,
                format("%s %u-byte chunk: last beat in cycle %" PRIu64 ", next chunk's first "
                       "beat in cycle %" PRIu64 " with %" PRIu64 " stalled cycles",
                       dir_name(dir), shape.chunk, short_last, long_first, stalls));

      Watch short_watch;
      short_watch.label = format("520-byte units, %u-byte chunk from byte %u", shape.chunk, warm);
      short_watch.ctx = short_ctx;
      short_watch.dir = dir;
      short_watch.unit_bytes = short_unit;
      short_watch.io_bytes = short_io;
      short_watch.from = warm;
      short_watch.to = warm + shape.chunk;
      short_watch.expect_small = shape.short_small;
      short_watch.expect_large = shape.short_large;

      Watch long_watch;
      long_watch.label = format("4096-byte units, %u-byte chunk after the %u-byte chunk",
                                long_chunk, shape.chunk);
      long_watch.ctx = long_ctx;
      long_watch.dir = dir;
      long_watch.unit_bytes = long_unit;
      long_watch.io_bytes = long_io;
      long_watch.from = warm;
      long_watch.to = warm + long_chunk;
      long_watch.expect_small = shape.long_blocks;
      long_watch.expect_large = shape.long_blocks;

      std::vector<Figure> some = measure(env, {short_watch, long_watch});
      figures.insert(figures.end(), some.begin(), some.end());
    }
  }
  env.check_status_regs();

  // A chunk behind the pair may have no block held to the limit
  for (const Figure& figure : figures) env.note(figure.text);
  for (const Figure& figure : figures) {
    env.check(figure.measured == figure.expected, "blocks measured: " + figure.text);
    env.check(figure.worst <= kLatencyLimit, "latency: " + figure.text);
  }
}

// Egress held off while both directions stream whole chunks, so that the egress buffers fill
// and every credit is out, then released
void egress_stall(Env& env) {
  env.start();
  env.set_gap(0);
  env.load_key(0, false, env.random_key(false));
  env.load_key(1, true, env.random_key(true));
  env.commit_ns(0, linear_ns(0, 512));
  env.commit_ns(1, linear_ns(1, 16));
  std::vector<IoSpec> ios;
  for (uint32_t i = 0; i < 32; i++) {
    ios.push_back(env.make_io(i % 16, static_cast<int>(i % 2), (i / 2) % 2,
                              env.rand_range(0, 100000), 8192,
                              [](uint32_t left) { return std::min(4096u, left); }));
  }
  env.post_interleaved(ios, 16);
  for (int round = 0; round < 3; round++) {
    env.set_ready(Ready::Random, 0);
    env.run(1200);
    env.set_ready(Ready::Always);
    env.run(env.rand_range(50, 400));
  }
  env.drain();
  for (const IoSpec& io : ios) env.expect_ctx_error(io.ctx, sj::kErrNone);
  env.check_status_regs();
}

const int registered[] = {
    register_test("basic_enc", 101, basic_enc),
    register_test("basic_dec", 102, basic_dec),
    register_test("roundtrip", 103, roundtrip),
    register_test("chunk_any_byte", 104, chunk_any_byte),
    register_test("first_beat_after_desc", 105, first_beat_after_desc),
    register_test("new_io_after_carry", 106, new_io_after_carry),
    register_test("short_units", 107, short_units),
    register_test("interleave", 108, interleave),
    register_test("throughput_small", 109, throughput_small),
    register_test("throughput_large_4k", 110, throughput_large_4k),
    register_test("throughput_large_512", 111, throughput_large_512),
    register_test("latency", 112, latency),
    register_test("latency_units", 114, latency_units),
    register_test("latency_shared", 115, latency_shared),
    register_test("latency_after_short", 116, latency_after_short),
    register_test("egress_stall", 113, egress_stall),
    register_test("throughput_short_io", 114, throughput_short_io),
};

}  // namespace
}  // namespace tb
