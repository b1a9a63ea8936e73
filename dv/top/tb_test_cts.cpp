// Ciphertext stealing tests: units with a tail, held blocks, stealing pairs and their errors
#include <algorithm>
#include <cinttypes>
#include <memory>
#include <set>

#include "tb_env.h"

namespace tb {
namespace {

using sj::Descriptor;

std::string format(const char* fmt, uint64_t a, uint64_t b = 0, uint64_t c = 0, uint64_t d = 0) {
  char text[200];
  std::snprintf(text, sizeof(text), fmt, a, b, c, d);
  return text;
}

// Chunk sizes that cut the I/O at the given offsets and keep every chunk within 4096 bytes
std::vector<uint32_t> cut(uint32_t bytes, std::vector<uint64_t> points) {
  points.push_back(bytes);
  std::sort(points.begin(), points.end());
  std::vector<uint32_t> chunks;
  uint64_t done = 0;
  for (uint64_t point : points) {
    if (point <= done || point > bytes) continue;
    while (done < point) {
      uint64_t size = std::min<uint64_t>(point - done, sj::kMaxChunkBytes);
      chunks.push_back(static_cast<uint32_t>(size));
      done += size;
    }
  }
  return chunks;
}

// Offsets of an I/O where each held block ends, and with unit_ends where each unit ends too,
// so that each tail arrives in its own chunk
std::vector<uint64_t> held_ends(uint32_t unit_bytes, uint32_t block, uint32_t bytes,
                                bool unit_ends) {
  std::vector<uint64_t> points;
  const uint64_t start = 16ull * block;
  for (uint64_t unit_start = 0; unit_start < start + bytes; unit_start += unit_bytes) {
    const uint64_t held_end = unit_start + unit_bytes / 16 * 16;
    const uint64_t unit_end = unit_start + unit_bytes;
    if (held_end > start) points.push_back(held_end - start);
    if (unit_ends && unit_end > start) points.push_back(unit_end - start);
  }
  return points;
}

// A random I/O that starts at any full block of a unit and ends at a unit end, or on a block
// boundary that does not split a stealing pair
IoSpec random_io(Env& env, uint32_t ctx, int dir, uint32_t ns, uint32_t unit_bytes, uint64_t unit,
                 uint32_t max_units, bool mid_start) {
  const uint32_t units = static_cast<uint32_t>(env.rand_range(1, max_units));
  const uint32_t block =
      mid_start ? static_cast<uint32_t>(env.rand_range(0, unit_bytes / 16 - 1)) : 0;
  const uint32_t bytes = random_io_bytes(env, unit_bytes, block, units, 25);
  IoSpec io = env.make_io(ctx, dir, ns, unit, bytes,
                          [&env](uint32_t left) { return env.random_chunk_size(left); });
  io.block = block;
  return io;
}

void expect_clean(Env& env, const std::vector<IoSpec>& ios) {
  for (const IoSpec& io : ios) env.expect_ctx_error(io.ctx, sj::kErrNone);
}

// Units of 17, 31, 520, 4095 and 4097 bytes with both key sizes and both directions
void cts_units(Env& env) {
  env.start();
  env.set_gap(10);
  env.set_ready(Ready::Random, 85);
  env.load_key(0, false, env.random_key(false));
  env.load_key(1, true, env.random_key(true));
  const uint32_t sizes[] = {17, 31, 520, 4095, 4097};
  for (uint32_t size : sizes) {
    env.commit_ns(0, linear_ns(0, size));
    env.commit_ns(1, linear_ns(1, size));
    std::vector<IoSpec> ios;
    uint32_t ctx = 0;
    for (int dir = 0; dir < 2; dir++) {
      for (uint32_t ns = 0; ns < 2; ns++) {
        const uint32_t units = size < 64 ? 40 : 4;
        // Random chunks
        ios.push_back(env.make_io(ctx++, dir, ns, env.rand_range(0, 100000), units * size,
                                  [&env](uint32_t left) { return env.random_chunk_size(left); }));
        // Each tail in its own chunk
        IoSpec io = env.make_io(ctx++, dir, ns, env.rand_range(0, 100000), 3 * size,
                                [](uint32_t left) { return left; });
        io.chunks = cut(io.bytes, held_ends(size, 0, io.bytes, true));
        ios.push_back(io);
        // Each tail with the next unit's blocks
        io = env.make_io(ctx++, dir, ns, env.rand_range(0, 100000), 3 * size,
                         [](uint32_t left) { return left; });
        io.chunks = cut(io.bytes, held_ends(size, 0, io.bytes, false));
        ios.push_back(io);
        // One unit a chunk
        io = env.make_io(ctx++, dir, ns, env.rand_range(0, 100000), 3 * size,
                         [](uint32_t left) { return left; });
        io.chunks = cut(io.bytes, {size, 2ull * size});
        ios.push_back(io);
        // Several units a chunk
        io = env.make_io(ctx++, dir, ns, env.rand_range(0, 100000), 3 * size,
                         [](uint32_t left) { return left; });
        io.chunks = cut(io.bytes, {});
        ios.push_back(io);
      }
    }
    env.post_interleaved(ios, 8);
    env.drain();
    expect_clean(env, ios);
    env.disable_ns(0);
    env.disable_ns(1);
    env.note(format("unit of %" PRIu64 " bytes: %" PRIu64 " I/Os", size, ios.size()));
  }
  env.check_status_regs();
}

// Every tail length, a start at the last full block and mid-unit starts that end at the tail
void cts_tails(Env& env) {
  env.start();
  env.set_gap(10);
  env.set_ready(Ready::Random, 85);
  env.load_key(0, false, env.random_key(false));
  env.load_key(1, true, env.random_key(true));
  for (uint32_t tail = 1; tail <= 15; tail++) {
    const uint32_t full = static_cast<uint32_t>(tail < 4 ? tail : env.rand_range(2, 80));
    const uint32_t size = 16 * full + tail;
    const uint32_t slot = tail % 2;
    env.commit_ns(0, linear_ns(slot, size));
    std::vector<IoSpec> ios;
    uint32_t ctx = 0;
    for (int dir = 0; dir < 2; dir++) {
      // Two units, each tail in its own chunk
      IoSpec io = env.make_io(ctx++, dir, 0, env.rand_range(0, 100000), 2 * size,
                              [](uint32_t left) { return left; });
      io.chunks = cut(io.bytes, held_ends(size, 0, io.bytes, true));
      ios.push_back(io);
      // A start at the held block, alone and running on into the next unit
      for (uint32_t units = 1; units <= 2; units++) {
        io = env.make_io(ctx++, dir, 0, env.rand_range(0, 100000), 16 + tail + (units - 1) * size,
                         [&env](uint32_t left) { return env.random_chunk_size(left); });
        io.block = full - 1;
        ios.push_back(io);
      }
      // A mid-unit start whose I/O ends at the tail
      if (full > 2) {
        uint32_t block = static_cast<uint32_t>(env.rand_range(1, full - 2));
        io = env.make_io(ctx++, dir, 0, env.rand_range(0, 100000), size - 16 * block,
                         [&env](uint32_t left) { return env.random_chunk_size(left); });
        io.block = block;
        ios.push_back(io);
      }
      // Random chunks that may end anywhere, the tail split over two chunks among them
      io = env.make_io(ctx++, dir, 0, env.rand_range(0, 100000), 5 * size, [&env](uint32_t left) {
        return std::min<uint32_t>(left, env.rand_range(1, 40));
      });
      ios.push_back(io);
    }
    env.post_interleaved(ios, 4);
    env.drain();
    expect_clean(env, ios);
    env.disable_ns(0);
  }

  // The largest unit, 2^24 - 1 bytes, ends in a 15-byte tail at block 2^20 - 1
  const uint32_t largest = (1u << 24) - 1;
  env.commit_ns(0, linear_ns(1, largest));
  std::vector<IoSpec> ios;
  for (int dir = 0; dir < 2; dir++) {
    for (uint32_t back = 1; back <= 3; back += 2) {
      IoSpec io = env.make_io(static_cast<uint32_t>(dir) * 2 + back / 2, dir, 0,
                              env.rand_range(0, 100000), 16 * back + 15,
                              [&env](uint32_t left) { return env.random_chunk_size(left); });
      io.block = largest / 16 - back;
      ios.push_back(io);
    }
  }
  env.post_interleaved(ios, 4);
  env.drain();
  expect_clean(env, ios);
  env.check_status_regs();
}

// Contexts that each hold a block and wait for their tail while every other context sends a
// chunk, then all finish
void waiting_tails(Env& env, uint32_t contexts, int dir) {
  const uint32_t sizes[] = {520, 31, 4097};
  std::vector<Bytes> payload(contexts);
  std::vector<uint32_t> sent(contexts);
  std::vector<uint32_t> bytes(contexts);
  for (uint32_t ctx = 0; ctx < contexts; ctx++) {
    const uint32_t ns = ctx % 3;
    const uint32_t size = sizes[ns];
    const uint32_t held_end = size / 16 * 16;
    bytes[ctx] = 2 * size;
    payload[ctx] = env.random_bytes(bytes[ctx]);
    int64_t id = env.post_desc(make_desc(ctx, dir, ns, env.rand_range(0, 100000), bytes[ctx]));
    // Stop at the end of the held block, inside the tail, or inside the held block
    int kind = static_cast<int>(ctx / 3 % 3);
    const uint32_t tail = size - held_end;
    uint32_t first = kind == 0   ? held_end
                     : kind == 1 ? held_end + static_cast<uint32_t>(env.rand_range(0, tail - 1))
                                 : held_end - static_cast<uint32_t>(env.rand_range(1, 15));
    first = std::min(first, sj::kMaxChunkBytes);
    env.post_chunk(dir, ctx, Bytes(payload[ctx].begin(), payload[ctx].begin() + first), id);
    sent[ctx] = first;
  }
  for (uint32_t ctx = 0; ctx < contexts; ctx++) {
    while (sent[ctx] < bytes[ctx]) {
      uint32_t size = std::min(bytes[ctx] - sent[ctx], sj::kMaxChunkBytes);
      env.post_chunk(dir, ctx, Bytes(payload[ctx].begin() + sent[ctx],
                                     payload[ctx].begin() + sent[ctx] + size));
      sent[ctx] += size;
    }
  }
  env.drain(2000000);
  for (uint32_t ctx = 0; ctx < contexts; ctx++) env.expect_ctx_error(ctx, sj::kErrNone);
}

void cts_interleave(Env& env) {
  env.start();
  env.set_gap(5);
  env.set_ready(Ready::Bursty);
  env.load_key(0, false, env.random_key(false));
  env.load_key(1, true, env.random_key(true));
  env.load_key(2, true, env.random_key(true));
  env.commit_ns(0, linear_ns(0, 520));
  env.commit_ns(1, linear_ns(1, 31));
  env.commit_ns(2, linear_ns(2, 4097));
  // Each tail arrives after chunks of 63 other contexts
  for (int dir = 0; dir < 2; dir++) waiting_tails(env, 64, dir);
  // Every context of the large build waits for its tail at once
  if (env.build().num_ctx > 64) {
    for (int dir = 0; dir < 2; dir++) waiting_tails(env, env.build().num_ctx, dir);
  }

  // Random tailed I/Os over many contexts, both directions at once
  std::vector<IoSpec> ios;
  const uint32_t contexts = std::min<uint32_t>(64, env.build().num_ctx);
  const uint32_t sizes[] = {520, 31, 4097};
  for (uint32_t i = 0; i < 120; i++) {
    uint32_t ns = static_cast<uint32_t>(env.rand_range(0, 2));
    ios.push_back(random_io(env, static_cast<uint32_t>(env.rand_range(0, contexts - 1)),
                            env.chance(50) ? kEnc : kDec, ns, sizes[ns], env.rand_range(0, 100000),
                            ns == 2 ? 2 : 6, env.chance(30)));
  }
  env.post_interleaved(ios, contexts);
  env.drain(2000000);
  expect_clean(env, ios);
  env.check_status_regs();
}

// Encrypt at random offsets, decrypt the engine's own ciphertext and compare with the plaintext
void cts_roundtrip(Env& env) {
  const RoundtripScopes scopes = start_roundtrip(env, 520, 4095);
  const sj::NsConfig small = linear_ns(3, 23);
  env.commit_ns(2, small);

  const sj::NsConfig* configs[] = {&scopes.rotation, &scopes.linear, &small};
  std::vector<IoSpec> writes;
  for (uint32_t i = 0; i < 30; i++) {
    const uint32_t ns = i % 3;
    const sj::NsConfig& cfg = *configs[ns];
    const uint32_t max_units = ns == 0 ? 12 : ns == 1 ? 3 : 40;
    IoSpec io = random_io(env, i, kEnc, ns, cfg.unit_bytes, 0, max_units, env.chance(60));
    io.unit = env.rand_range(cfg.first, cfg.last - max_units);
    writes.push_back(io);
  }
  env.set_capture(true);
  env.post_interleaved(writes, 8);
  env.drain();

  env.read_back(writes, 8);
  expect_clean(env, writes);
  env.check_status_regs();
}

// Descriptor codes 2, 3 and 5, failed pairs, overrun with a held block
void cts_errors(Env& env) {
  env.start();
  env.set_gap(10);
  env.set_ready(Ready::Random, 80);
  env.load_key(0, false, env.random_key(false));
  env.load_key(1, true, env.random_key(true));
  env.commit_ns(0, linear_ns(0, 520));
  env.commit_ns(1, linear_ns(1, 520));
  env.commit_ns(2, linear_ns(0, 31));
  auto sizer = [&env](uint32_t left) { return env.random_chunk_size(left); };

  // Failed descriptors hold no block and count 16-byte pieces of the stream
  struct FailCase {
    uint32_t ns;
    uint32_t block;
    uint32_t bytes;
    std::vector<uint32_t> chunks;
    uint32_t code;
  };
  const std::vector<FailCase> fail_cases = {
      {0, 32, 8, {8}, sj::kErrSplitPair},              // start at a tail
      {0, 32, 528, {3, 525}, sj::kErrSplitPair},       // start at a tail, into the next unit
      {0, 0, 512, {512}, sj::kErrSplitPair},           // end right after the held block
      {0, 0, 1032, {512, 520}, sj::kErrSplitPair},     // the same one unit later
      {0, 0, 515, {500, 15}, sj::kErrSplitPair},       // end inside the tail
      {0, 20, 512 - 320 + 4, {196}, sj::kErrSplitPair},  // mid-unit start, end inside the tail
      {2, 1, 13, {13}, sj::kErrSplitPair},             // 31-byte unit, start at its tail
      {2, 0, 16, {16}, sj::kErrSplitPair},             // 31-byte unit, end after its held block
      {0, 33, 16, {16}, sj::kErrBlockRange},
      {2, 2, 16, {16}, sj::kErrBlockRange},
      {0, 0, 100, {7, 93}, sj::kErrUnaligned},
      {0, 0, 520 + 100, {516, 104}, sj::kErrUnaligned},
      {0, 5, 520 - 80 + 17, {400, 57}, sj::kErrUnaligned},
  };
  uint32_t ctx = 1;
  for (int dir = 0; dir < 2; dir++) {
    for (const FailCase& f : fail_cases) {
      IoSpec io = env.make_io(ctx, dir, f.ns, env.rand_range(0, 100000), f.bytes, sizer);
      io.block = f.block;
      io.chunks = f.chunks;
      env.post_io(io);
      env.drain();
      env.expect_ctx_error(ctx, f.code);
      ctx++;
    }
  }
  env.check_status_regs();
  env.clear_errors();

  for (int dir = 0; dir < 2; dir++) {
    // A slot zeroized between a held block and its tail fails the pair and the rest of the I/O
    const uint32_t base = 40 + 8 * static_cast<uint32_t>(dir);
    int64_t id = env.post_desc(make_desc(base, dir, 1, 300, 2 * 520));
    env.post_chunk(dir, base, env.random_bytes(512), id);
    env.drain();
    env.zeroize(1);
    env.post_chunk(dir, base, env.random_bytes(8 + 520));
    env.drain();
    env.expect_ctx_error(base, sj::kErrSlot);
    env.load_key(1, true, env.random_key(true));
    // The same context runs clean afterwards, so no block was left held
    env.post_io(env.make_io(base, dir, 1, 301, 3 * 520, sizer));
    env.drain();
    env.clear_errors();

    // Namespace disabled between a held block and its tail: the started unit finishes with
    // its key, and the next unit's tweak is made from the disabled entry
    id = env.post_desc(make_desc(base + 1, dir, 0, 400, 2 * 520));
    env.post_chunk(dir, base + 1, env.random_bytes(512), id);
    env.drain();
    env.disable_ns(0);
    env.post_chunk(dir, base + 1, env.random_bytes(8 + 520));
    env.drain();
    env.expect_ctx_error(base + 1, sj::kErrNsDisabled);
    env.commit_ns(0, linear_ns(0, 520));
    env.clear_errors();

    // Overrun with a held block, with and without open bytes
    id = env.post_desc(make_desc(base + 2, dir, 0, 500, 520));
    env.post_chunk(dir, base + 2, env.random_bytes(512), id);
    env.post_chunk(dir, base + 2, env.random_bytes(20));
    env.drain();
    env.expect_ctx_error(base + 2, sj::kErrOverrun);
    id = env.post_desc(make_desc(base + 3, dir, 2, 500, 2 * 31));
    env.post_chunk(dir, base + 3, env.random_bytes(31 + 19), id);
    env.post_chunk(dir, base + 3, env.random_bytes(300));
    env.drain();
    env.expect_ctx_error(base + 3, sj::kErrOverrun);
    env.post_io(env.make_io(base + 2, dir, 0, 501, 2 * 520, sizer));
    env.post_io(env.make_io(base + 3, dir, 2, 501, 5 * 31, sizer));
    env.drain();
    env.expect_ctx_error(base + 2, sj::kErrOverrun);
    env.clear_errors();

    // Framing fault in the beat that carries a tail fails the whole pair
    id = env.post_desc(make_desc(base + 4, dir, 0, 600, 2 * 520));
    ChunkTx chunk = env.make_chunk(dir, base + 4, env.random_bytes(520));
    const size_t tail_beat = 512 / kBeatBytes;
    chunk.beats[tail_beat].ctx ^= 1;
    chunk.in.fault_beat = static_cast<int>(tail_beat);
    chunk.wait_desc = id;
    env.post_chunk_tx(dir, std::move(chunk));
    env.post_chunk(dir, base + 4, env.random_bytes(520));
    env.drain();
    env.expect_ctx_error(base + 4, sj::kErrFraming);
    env.clear_errors();
  }
  env.check_status_regs();
}

// 300 units of 520 bytes per direction against a slow egress, then the directions go idle
void cts_long_run(Env& env) {
  env.start();
  env.set_gap(2);
  env.set_ready(Ready::Random, 40);
  env.load_key(0, false, env.random_key(false));
  env.load_key(1, true, env.random_key(true));
  env.commit_ns(0, linear_ns(0, 520));
  env.commit_ns(1, linear_ns(1, 520));
  const uint32_t units = 300;
  IoSpec write = env.make_io(1, kEnc, 0, 1000, units * 520,
                             [&env](uint32_t left) { return env.random_chunk_size(left); });
  IoSpec read = env.make_io(2, kDec, 1, 2000, units * 520, [](uint32_t left) { return left; });
  read.chunks = cut(read.bytes, held_ends(520, 0, read.bytes, false));
  env.post_io(write);
  env.post_io(read);
  env.drain(4000000);
  env.run(2000);
  env.set_ready(Ready::Bursty);
  IoSpec again = env.make_io(3, kEnc, 1, 3000, units * 520,
                             [](uint32_t left) { return std::min(left, 520u); });
  env.post_io(again);
  env.drain(4000000);
  env.run(2000);
  env.expect_ctx_error(1, sj::kErrNone);
  env.expect_ctx_error(2, sj::kErrNone);
  env.expect_ctx_error(3, sj::kErrNone);
  env.check_status_regs();
}

// Egress bytes per cycle with 520-byte units in 520-byte chunks, both directions busy
void cts_throughput(Env& env) {
  const uint32_t contexts = env.build().lanes > 1 ? 64 : 32;
  const uint32_t unit_bytes = 520;
  env.start();
  env.set_gap(0);
  env.set_ready(Ready::Always);
  env.set_capture(true);
  env.load_slots(0, 8);
  env.commit_ns(0, rotation_ns(0, 8, unit_bytes, 0, 1ull << 26));

  const uint64_t bytes_per_dir = 24000ull * kBeatBytes;
  const uint32_t io_bytes = 8 * unit_bytes;
  const uint64_t ios_per_dir = bytes_per_dir / io_bytes;
  std::vector<IoSpec> ios;
  for (uint64_t i = 0; i < 2 * ios_per_dir; i++) {
    int dir = static_cast<int>(i % 2);
    uint32_t ctx = static_cast<uint32_t>((i / 2) % (contexts / 2) * 2 + static_cast<uint64_t>(dir));
    ios.push_back(env.make_io(ctx, dir, 0, env.rand_range(0, 1ull << 25), io_bytes,
                              [unit_bytes](uint32_t left) { return std::min(unit_bytes, left); }));
  }
  env.post_interleaved(ios, contexts, true);

  auto egress_bytes = [&env, contexts](int dir) {
    uint64_t total = 0;
    for (uint32_t ctx = 0; ctx < contexts; ctx++) total += env.captured(dir, ctx).size();
    return total;
  };
  env.wait_until([&] { return env.egress_beats(kEnc) >= 2000 && env.egress_beats(kDec) >= 2000; },
                 400000, "traffic to start");
  const uint64_t t0 = env.cycle();
  const uint64_t b0[2] = {egress_bytes(kEnc), egress_bytes(kDec)};
  const size_t total[2] = {env.ingress_queued(kEnc), env.ingress_queued(kDec)};
  env.wait_until([&] {
    return env.ingress_queued(kEnc) < total[kEnc] / 10 ||
           env.ingress_queued(kDec) < total[kDec] / 10;
  }, 4000000, "the measurement window");
  const uint64_t t1 = env.cycle();
  double rate[2];
  for (int dir = 0; dir < 2; dir++) {
    rate[dir] = static_cast<double>(egress_bytes(dir) - b0[dir]) /
                static_cast<double>((t1 - t0) * kBeatBytes);
  }
  char text[200];
  std::snprintf(text, sizeof(text),
                "throughput of 520-byte units over %" PRIu64 " cycles: enc %.2f%%, dec %.2f%% of "
                "%d bits per cycle (no target)",
                t1 - t0, 100.0 * rate[kEnc], 100.0 * rate[kDec], 8 * kBeatBytes);
  env.note(text);
  env.drain(4000000);
  env.check(t1 > t0 && rate[kEnc] > 0 && rate[kDec] > 0, "throughput measured");
  for (int dir = 0; dir < 2; dir++) {
    uint64_t captured = egress_bytes(dir);
    std::snprintf(text, sizeof(text), "%s egress carried %" PRIu64 " bytes of %" PRIu64,
                  dir_name(dir), captured, ios_per_dir * io_bytes);
    env.check(captured == ios_per_dir * io_bytes, text);
  }
}

// Reset while held blocks wait for their tails in both directions, then clean I/Os on the
// same contexts
void cts_reset_held(Env& env) {
  env.start();
  env.set_gap(0);
  env.set_ready(Ready::Always);
  for (int round = 0; round < 2; round++) {
    env.load_key(0, round == 1, env.random_key(round == 1));
    env.commit_ns(0, linear_ns(0, 520));
    for (uint32_t ctx = 0; ctx < 8; ctx++) {
      const int dir = static_cast<int>(ctx % 2);
      int64_t id = env.post_desc(make_desc(ctx, dir, 0, env.rand_range(0, 100000), 1040));
      env.post_chunk(dir, ctx, env.random_bytes(512), id);
    }
    env.drain();
    env.reset(static_cast<int>(env.rand_range(1, 3)));
    env.wait_km_ready();
    env.wr(sj::reg::kIrqEnable, 0x1F);
  }
  env.load_key(0, false, env.random_key(false));
  env.commit_ns(0, linear_ns(0, 520));
  std::vector<IoSpec> ios;
  for (uint32_t ctx = 0; ctx < 8; ctx++) {
    ios.push_back(env.make_io(ctx, static_cast<int>(ctx % 2), 0, env.rand_range(0, 100000), 1040,
                              [](uint32_t left) { return std::min(512u, left); }));
  }
  env.post_interleaved(ios, 8);
  env.drain();
  expect_clean(env, ios);
  env.check_status_regs();
}

// Tailed units on both directions against an egress that stalls for hundreds of cycles and then
// takes single beats. The ingress keeps offering meanwhile, so the stealing units run out of room
// toward the egress with held blocks waiting and pairs half recombined.
void cts_stall_release(Env& env) {
  env.start();
  env.set_gap(0);
  env.load_key(0, false, env.random_key(false));
  env.load_key(1, true, env.random_key(true));
  env.load_key(2, true, env.random_key(true));
  env.load_key(3, false, env.random_key(false));
  const uint32_t sizes[] = {520, 31, 4097, 24};
  for (uint32_t ns = 0; ns < 4; ns++) env.commit_ns(ns, linear_ns(ns, sizes[ns]));
  const uint32_t contexts = std::min<uint32_t>(48, env.build().num_ctx);

  for (int round = 0; round < 2; round++) {
    env.set_ready(round == 0 ? Ready::Trickle : Ready::Random, 5);
    std::vector<IoSpec> ios;
    for (uint32_t i = 0; i < 64; i++) {
      const uint32_t ns = static_cast<uint32_t>(env.rand_range(0, 3));
      const uint32_t ctx = static_cast<uint32_t>(env.rand_range(0, contexts - 1));
      const int dir = env.chance(50) ? kEnc : kDec;
      IoSpec io = random_io(env, ctx, dir, ns, sizes[ns], env.rand_range(0, 100000),
                            ns == 2 ? 1 : 4, env.chance(30));
      // Half of the I/Os stop every chunk at a held block, so each tail waits for a later chunk
      if (env.chance(50)) io.chunks = cut(io.bytes, held_ends(sizes[ns], io.block, io.bytes, true));
      ios.push_back(io);
    }
    env.post_interleaved(ios, contexts);
    env.drain(4000000);
    expect_clean(env, ios);
  }
  env.check_status_regs();
}

// Tailed I/Os in chunks of one or two blocks against an egress that is closed for long
// stretches. Egress's header queue fills before its piece buffer does, so the pieces of a
// later chunk reach egress ahead of the chunk's header, which the planner sends late.
void cts_header_stall(Env& env) {
  env.start();
  env.set_gap(0);
  env.load_key(0, false, env.random_key(false));
  env.load_key(1, true, env.random_key(true));
  const uint32_t sizes[] = {520, 100};
  env.commit_ns(0, linear_ns(0, sizes[0]));
  env.commit_ns(1, linear_ns(1, sizes[1]));
  const uint32_t contexts = std::min<uint32_t>(32, env.build().num_ctx);
  std::vector<IoSpec> ios;
  for (uint32_t i = 0; i < 96; i++) {
    const uint32_t ns = i % 2;
    const int dir = (i / 2) % 2 == 0 ? kEnc : kDec;
    ios.push_back(env.make_io(i % contexts, dir, ns, env.rand_range(0, 100000), 2 * sizes[ns],
                              [&env](uint32_t left) {
                                return std::min<uint32_t>(
                                    left, 16 * static_cast<uint32_t>(env.rand_range(1, 2)));
                              }));
  }
  env.post_interleaved(ios, contexts);
  for (int round = 0; round < 4; round++) {
    env.set_ready(Ready::Random, 0);
    env.run(1500);
    env.set_ready(Ready::Always);
    env.run(env.rand_range(20, 200));
  }
  env.drain(4000000);
  expect_clean(env, ios);
  env.check_status_regs();
}

// Slots of the four traffic namespaces, AES-128 on even slots and AES-256 on odd ones. The
// rotations give every unit another slot than the one before it, and the linear scope changes
// slot at every unit over its four units.
constexpr uint32_t kTrafficSlots = 13;
constexpr uint32_t kLinearFirst = 5000;
constexpr uint32_t kVictimNs = 4;
constexpr uint32_t kVictimSlot = 13;
constexpr uint32_t kSpareSlot = 20;
constexpr uint32_t kSpareSlots = 4;
constexpr uint64_t kZeroizeLimit = 96;

sj::NsConfig contention_ns(uint32_t ns, uint32_t unit_bytes) {
  if (ns == 3) {
    sj::NsConfig cfg;
    cfg.unit_bytes = unit_bytes;
    cfg.limit44 = true;
    cfg.base = 9;
    cfg.first = kLinearFirst;
    cfg.last = kLinearFirst + 3;
    return cfg;
  }
  const uint32_t bases[] = {0, 4, 7};
  const uint32_t moduli[] = {4, 3, 2};
  return rotation_ns(bases[ns], moduli[ns], unit_bytes, 0, 1ull << 30, true);
}

// Whole tailed units from any full block of the first unit, cut at every held block so that
// each tail comes in a later chunk, and sometimes at a few random bytes as well
IoSpec contention_io(Env& env, uint32_t ctx, uint32_t ns, const sj::NsConfig& cfg) {
  const uint32_t unit_bytes = cfg.unit_bytes;
  const uint32_t full = unit_bytes / 16;
  const uint32_t max_units = std::min<uint32_t>(4, 4096 / unit_bytes + 1);
  const uint32_t units = static_cast<uint32_t>(env.rand_range(1, max_units));
  const uint32_t block =
      full > 1 && env.chance(20) ? static_cast<uint32_t>(env.rand_range(1, full - 1)) : 0;
  const uint64_t unit = cfg.rotate ? env.rand_range(0, 1ull << 20)
                                   : env.rand_range(cfg.first, cfg.last + 1 - units);
  const uint32_t bytes = units * unit_bytes - 16 * block;
  IoSpec io = env.make_io(ctx, env.chance(50) ? kEnc : kDec, ns, unit, bytes,
                          [](uint32_t left) { return left; });
  io.block = block;
  std::vector<uint64_t> points = held_ends(unit_bytes, block, bytes, env.chance(50));
  const int extra = static_cast<int>(env.rand_range(0, 2));
  for (int i = 0; i < extra; i++) points.push_back(env.rand_range(1, bytes - 1));
  io.chunks = cut(bytes, points);
  return io;
}

struct TailCount {
  uint64_t units = 0;
  uint64_t split = 0;
};

// Counts the tails of an I/O and stops the test if one shares a chunk with its held block
void count_tails(Env& env, const IoSpec& io, uint32_t unit_bytes, TailCount& count) {
  std::set<uint64_t> ends;
  uint64_t offset = 0;
  for (uint32_t size : io.chunks) {
    offset += size;
    ends.insert(offset);
  }
  const uint64_t start = 16ull * io.block;
  for (uint64_t unit_start = 0; unit_start < start + io.bytes; unit_start += unit_bytes) {
    const uint64_t held_end = unit_start + unit_bytes / 16 * 16 - start;
    const uint64_t unit_end = unit_start + unit_bytes - start;
    if (ends.count(held_end) == 0) env.fail("test setup: a tail shares a chunk with its held block");
    count.units++;
    auto inside = ends.upper_bound(held_end);
    if (inside != ends.end() && *inside < unit_end) count.split++;
  }
}

// An I/O on the victim slot that stops after a held block until the slot has been zeroized.
// The chunks up to that held block are sent first, the rest after the zeroize.
struct Victim {
  IoSpec io;
  uint32_t unit_bytes = 0;
  uint32_t prefix_in = 0;
  uint32_t prefix_out = 0;
  size_t prefix_chunks = 0;
};

Victim make_victim(Env& env, uint32_t ctx, uint32_t unit_bytes) {
  Victim v;
  v.unit_bytes = unit_bytes;
  const uint32_t units = static_cast<uint32_t>(env.rand_range(2, 3));
  const uint32_t before = static_cast<uint32_t>(env.rand_range(0, units - 2));
  const uint32_t full = unit_bytes / 16;
  v.io = env.make_io(ctx, env.chance(50) ? kEnc : kDec, kVictimNs, env.rand_range(0, 100000),
                     units * unit_bytes, [](uint32_t left) { return left; });
  v.prefix_in = before * unit_bytes + 16 * full;
  v.prefix_out = before * unit_bytes + 16 * (full - 1);
  std::vector<uint64_t> points = held_ends(unit_bytes, 0, v.io.bytes, env.chance(50));
  points.push_back(env.rand_range(1, v.io.bytes - 1));
  v.io.chunks = cut(v.io.bytes, points);
  uint64_t offset = 0;
  while (offset < v.prefix_in) offset += v.io.chunks[v.prefix_chunks++];
  return v;
}

void post_victim_chunks(Env& env, const Victim& v, size_t first, size_t last) {
  uint64_t offset = 0;
  for (size_t k = 0; k < first; k++) offset += v.io.chunks[k];
  for (size_t k = first; k < last; k++) {
    const uint32_t size = v.io.chunks[k];
    env.post_chunk(v.io.dir, v.io.ctx,
                   Bytes(v.io.payload.begin() + static_cast<long>(offset),
                         v.io.payload.begin() + static_cast<long>(offset + size)));
    offset += size;
  }
}

// Tailed units on many contexts and both directions, with the slot and key size changing at
// every unit and between neighbouring contexts, against an egress that closes for hundreds of
// cycles at a time. Loads and zeroizes of unused slots run beside the traffic, and a few I/Os
// have their slot zeroized between a held block and its tail.
void cts_key_contention(Env& env) {
  env.start();
  env.set_gap(3);
  env.set_capture(true);

  // Egress bursts
  struct Bursts {
    bool open = true;
    uint64_t until = 0;
    uint64_t stalled = 0;
    uint64_t closed = 0;
    uint64_t closed_stalling = 0;
  } bursts;
  env.set_ready(Ready::Bursty);
  env.set_cycle_hook([&env, &bursts] {
    if (env.cycle() < bursts.until) return;
    const uint64_t stalled = env.ingress_stalled(kEnc) + env.ingress_stalled(kDec);
    if (bursts.open) {
      env.set_ready(Ready::Random, 0);
      bursts.until = env.cycle() + env.rand_range(400, 1500);
      bursts.stalled = stalled;
    } else {
      env.set_ready(Ready::Bursty);
      bursts.until = env.cycle() + env.rand_range(50, 400);
      bursts.closed++;
      if (stalled > bursts.stalled) bursts.closed_stalling++;
    }
    bursts.open = !bursts.open;
  });

  // Keys
  for (uint32_t slot = 0; slot < kTrafficSlots; slot++) {
    env.load_key(slot, slot % 2 == 1, env.random_key(slot % 2 == 1));
  }
  bool victim_key256 = false;
  env.load_key(kVictimSlot, victim_key256, env.random_key(victim_key256));
  std::vector<bool> spare_loaded(kSpareSlots, false);
  for (uint32_t k = 0; k < 2; k++) {
    env.load_key(kSpareSlot + k, k == 1, env.random_key(k == 1));
    spare_loaded[k] = true;
  }

  const uint32_t half = env.build().num_ctx > 64 ? 48 : 24;
  const uint32_t victim_ctx = env.build().num_ctx - 8;
  const int rounds = 4;
  const uint32_t victims_per_round = 2;
  std::vector<uint32_t> tails;
  for (uint32_t tail = 1; tail <= 15; tail++) tails.push_back(tail);
  std::shuffle(tails.begin(), tails.end(), env.rng());
  tails.push_back(static_cast<uint32_t>(env.rand_range(1, 15)));
  const uint32_t full_choices[] = {1, 2, 3, 4, 7, 33};

  TailCount tail_count;
  uint64_t io_count = 0;
  uint64_t victims = 0;
  uint64_t beside = 0;
  uint64_t worst_zeroize = 0;
  std::vector<bool> clean(env.build().num_ctx, false);

  auto zeroize_checked = [&](uint32_t slot) {
    ZeroizeTiming t = env.zeroize_timed(slot);
    env.check((t.status & 2u) != 0 && ((t.status >> 8) & 0xFFu) == slot,
              format("ZERO_STATUS 0x%" PRIx64 " after the zeroize of slot %" PRIu64, t.status,
                     slot));
    env.check(t.busy_read <= t.write + kZeroizeLimit,
              format("zeroize of slot %" PRIu64 " still busy %" PRIu64 " cycles after its write",
                     slot, t.busy_read - t.write));
    worst_zeroize = std::max(worst_zeroize, t.done_read - t.write);
  };

  for (int round = 0; round < rounds; round++) {
    // Namespaces with this round's unit sizes
    std::vector<sj::NsConfig> cfgs;
    for (uint32_t ns = 0; ns < 4; ns++) {
      const uint32_t full = full_choices[env.rand_range(0, 5)];
      cfgs.push_back(contention_ns(ns, 16 * full + tails[4 * static_cast<size_t>(round) + ns]));
    }
    const uint32_t victim_unit =
        16 * full_choices[env.rand_range(1, 4)] + static_cast<uint32_t>(env.rand_range(1, 15));
    for (uint32_t ns = 0; ns <= kVictimNs; ns++) {
      if (round > 0) env.disable_ns(ns);
      env.commit_ns(ns, ns < 4 ? cfgs[ns] : linear_ns(kVictimSlot, victim_unit));
    }
    // The commands age past the exposure margin, so every traffic I/O is compared exactly
    env.run(200);

    // Traffic and victims
    std::vector<IoSpec> first_half;
    std::vector<IoSpec> second_half;
    for (uint32_t pass = 0; pass < 2; pass++) {
      for (uint32_t ctx = 0; ctx < 2 * half; ctx++) {
        const uint32_t ns = ctx % 4;
        IoSpec io = contention_io(env, ctx, ns, cfgs[ns]);
        count_tails(env, io, cfgs[ns].unit_bytes, tail_count);
        (ctx < half ? first_half : second_half).push_back(io);
        clean[ctx] = true;
        io_count++;
      }
    }
    std::vector<Victim> round_victims;
    for (uint32_t k = 0; k < victims_per_round; k++) {
      const uint32_t ctx = victim_ctx + victims_per_round * static_cast<uint32_t>(round) + k;
      round_victims.push_back(make_victim(env, ctx, victim_unit));
      count_tails(env, round_victims.back().io, victim_unit, tail_count);
      env.captured(round_victims.back().io.dir, ctx).clear();
    }
    env.post_interleaved(first_half, half);
    for (const Victim& v : round_victims) {
      const IoSpec& io = v.io;
      const int64_t id = env.post_desc(make_desc(io.ctx, io.dir, io.ns, io.unit, io.bytes));
      env.post_chunk(io.dir, io.ctx,
                     Bytes(io.payload.begin(), io.payload.begin() + io.chunks[0]), id);
      post_victim_chunks(env, v, 1, v.prefix_chunks);
    }
    env.post_interleaved(second_half, half);

    // Load beside the traffic
    env.run(env.rand_range(200, 1500));
    uint32_t spare = 0;
    while (spare_loaded[spare]) spare++;
    env.check(env.ingress_queued(kEnc) + env.ingress_queued(kDec) > 0,
              format("traffic queued at the load of slot %" PRIu64, kSpareSlot + spare));
    const bool spare_key256 = round % 2 == 0;
    env.load_key(kSpareSlot + spare, spare_key256, env.random_key(spare_key256));
    spare_loaded[spare] = true;
    env.check(env.pending(), "traffic still running after the load beside it");
    beside++;

    // Zeroize under the victims once everything before their held blocks has left. A victim
    // unit has at least two full blocks, so some block comes out ahead of each held block, and
    // the held block follows it through the lane within the extra cycles.
    for (const Victim& v : round_victims) {
      env.wait_until([&] { return env.captured(v.io.dir, v.io.ctx).size() >= v.prefix_out; },
                     400000, "the victims' blocks before their held block");
    }
    env.run(64);
    env.check(env.ingress_queued(kEnc) + env.ingress_queued(kDec) > 0,
              "traffic queued at the zeroize of the victim slot");
    const SlotKey victim_key = env.slot_keys(kVictimSlot).back();
    zeroize_checked(kVictimSlot);
    for (const Victim& v : round_victims) {
      post_victim_chunks(env, v, v.prefix_chunks, v.io.chunks.size());
    }

    // Zeroize beside the traffic
    env.run(env.rand_range(0, 800));
    uint32_t loaded = 0;
    while (!spare_loaded[loaded] || loaded == spare) loaded++;
    env.check(env.ingress_queued(kEnc) + env.ingress_queued(kDec) > 0,
              format("traffic queued at the zeroize of slot %" PRIu64, kSpareSlot + loaded));
    zeroize_checked(kSpareSlot + loaded);
    spare_loaded[loaded] = false;
    env.check(env.pending(), "traffic still running after the zeroize beside it");
    beside++;

    env.drain(4000000);

    // The victims' blocks before the held block left before the zeroize and are correct, and
    // the stealing pair has its last beat after the zeroize was done, so it and every later
    // piece fail with code 13
    for (const Victim& v : round_victims) {
      const IoSpec& io = v.io;
      const Bytes& out = env.captured(io.dir, io.ctx);
      Bytes want(io.bytes, 0);
      for (uint32_t at = 0; at + v.unit_bytes <= v.prefix_in + 16; at += v.unit_bytes) {
        if (!sj::xts_unit(victim_key.key256, victim_key.key.data(), io.unit + at / v.unit_bytes,
                          io.dir == kDec, io.payload.data() + at, want.data() + at,
                          v.unit_bytes)) {
          env.fail("OpenSSL XTS failed");
        }
      }
      std::fill(want.begin() + v.prefix_out, want.end(), 0);
      env.check(out == want,
                std::string(dir_name(io.dir)) +
                    format(" victim ctx %" PRIu64 " with %" PRIu64 "-byte units: %" PRIu64
                           " bytes correct before the held block and zeros after it",
                           io.ctx, v.unit_bytes, v.prefix_out));
      env.wr(sj::reg::kCtxSel, io.ctx);
      const uint32_t code = (env.rd_raw(sj::reg::kCtxState) >> 8) & 0x1Fu;
      env.check(code == sj::kErrSlot,
                format("victim ctx %" PRIu64 " holds code %" PRIu64 ", expected 13", io.ctx, code));
      env.check_ctx_code(io.ctx);
      victims++;
    }
    env.check(env.stats().exposed_ios == victims && env.stats().failed_ios == victims,
              format("%" PRIu64 " I/Os met a command and %" PRIu64 " failed, expected the %" PRIu64
                     " victims",
                     env.stats().exposed_ios, env.stats().failed_ios, victims));
    for (uint32_t ctx = 0; ctx < 2 * half; ctx++) {
      if (clean[ctx]) env.expect_ctx_error(ctx, sj::kErrNone);
    }

    // Victim slot back with the other key size
    victim_key256 = !victim_key256;
    env.load_key(kVictimSlot, victim_key256, env.random_key(victim_key256));
    for (int dir = 0; dir < 2; dir++) {
      for (uint32_t ctx = 0; ctx < env.build().num_ctx; ctx++) env.captured(dir, ctx).clear();
    }
  }
  env.set_cycle_hook(nullptr);

  env.check(env.stats().certain_fail_pieces >= victims,
            format("%" PRIu64 " pieces failed by the zeroize timing, expected at least %" PRIu64,
                   env.stats().certain_fail_pieces, victims));
  env.check(bursts.closed_stalling > 0, "no closed egress burst stalled the ingress");
  env.check_ctx_codes();
  env.check_status_regs();
  char text[512];
  std::snprintf(text, sizeof(text),
                "%" PRIu64 " I/Os, %" PRIu64 " units each with its tail in a later chunk than "
                "its held block (%" PRIu64 " tails split over more than one chunk), %" PRIu64
                " victims zeroized between held block and tail, "
                "%" PRIu64 " slot commands beside traffic, %" PRIu64 " of %" PRIu64
                " closed egress bursts stalled ingress, worst zeroize %" PRIu64 " cycles, %" PRIu64
                " checks",
                io_count + victims, tail_count.units, tail_count.split, victims, beside,
                bursts.closed_stalling, bursts.closed, worst_zeroize, env.checks());
  env.note(text);
}

// Egress chunks as the ports showed them, collected from the cycle hook
struct SeenChunk {
  uint32_t ctx = 0;
  uint32_t bytes = 0;
  bool io_end = false;
  Bytes data;
  std::vector<bool> error;  // per beat
};

class EgressLog {
 public:
  explicit EgressLog(Env& env) : env_(env) {
    for (int dir = 0; dir < 2; dir++) counted_[dir] = env.egress_beats(dir);
    env.set_cycle_hook([this]() { sample(); });
  }
  ~EgressLog() { env_.set_cycle_hook(nullptr); }

  // Chunks of one context and direction since the last call
  std::vector<SeenChunk> take(int dir, uint32_t ctx) {
    std::vector<SeenChunk> picked;
    std::vector<SeenChunk> kept;
    for (SeenChunk& chunk : done_[dir]) {
      (chunk.ctx == ctx ? picked : kept).push_back(std::move(chunk));
    }
    done_[dir] = std::move(kept);
    return picked;
  }

 private:
  struct Beat {
    bool valid = false;
    uint32_t ctx = 0;
    uint32_t bytes = 0;
    bool last = false;
    bool error = false;
    bool io_end = false;
    Bytes data;
  };

  // The hook runs after the rising edge, so the beat a receiver took in this cycle is the one
  // the port showed after the previous edge. The scoreboard's own record of it cross-checks that.
  void sample() {
    Vsj_top& top = env_.top();
    for (int dir = 0; dir < 2; dir++) {
      if (env_.egress_beats(dir) != counted_[dir]) {
        counted_[dir] = env_.egress_beats(dir);
        const EgressBeat& seen = env_.last_egress_beat(dir);
        const Beat& beat = shown_[dir];
        env_.check(beat.valid && seen.ctx == beat.ctx && seen.error == beat.error &&
                       seen.last == beat.last,
                   "egress log follows the scoreboard's beats");
        if (open_[dir].data.empty()) {
          open_[dir].ctx = beat.ctx;
          open_[dir].bytes = beat.bytes;
          open_[dir].io_end = beat.io_end;
        }
        open_[dir].data.insert(open_[dir].data.end(), beat.data.begin(), beat.data.end());
        open_[dir].error.push_back(beat.error);
        if (beat.last) {
          open_[dir].data.resize(open_[dir].bytes);
          done_[dir].push_back(std::move(open_[dir]));
          open_[dir] = SeenChunk();
        }
      }
      Beat& now = shown_[dir];
      now.valid = dir == kEnc ? top.enc_out_tvalid : top.dec_out_tvalid;
      now.ctx = dir == kEnc ? top.enc_out_tuser_ctx : top.dec_out_tuser_ctx;
      now.bytes = dir == kEnc ? top.enc_out_tuser_bytes : top.dec_out_tuser_bytes;
      now.last = dir == kEnc ? top.enc_out_tlast : top.dec_out_tlast;
      now.error = dir == kEnc ? top.enc_out_tuser_error : top.dec_out_tuser_error;
      now.io_end = dir == kEnc ? top.enc_out_tuser_io_end : top.dec_out_tuser_io_end;
      const BeatPort& port = dir == kEnc ? top.enc_out_tdata : top.dec_out_tdata;
      now.data.assign(kBeatBytes, 0);
      for (int i = 0; i < kBeatBytes; i++) {
        now.data[i] = static_cast<uint8_t>(port[i / 4] >> (8 * (i % 4)));
      }
    }
  }

  Env& env_;
  uint64_t counted_[2] = {0, 0};
  Beat shown_[2];
  SeenChunk open_[2];
  std::vector<SeenChunk> done_[2];
};

// Bytes an I/O from block 0 has emitted once `taken` of its `bytes` have arrived, when every
// stealing pair leaves with the chunk that completes its tail
uint64_t emitted(uint32_t unit_bytes, uint64_t taken, uint64_t bytes) {
  if (taken == bytes) return bytes;
  const uint64_t unit_start = taken / unit_bytes * unit_bytes;
  const uint64_t into = taken - unit_start;
  const uint64_t full = unit_bytes / 16 * 16;
  if (unit_bytes % 16 != 0 && into >= full) return unit_start + full - 16;
  return unit_start + into / 16 * 16;
}

enum class BadChunk { CountZero, CountOver, EarlyLast };

// A two-unit I/O on `ctx` whose held block is followed by a chunk that fails framing, and then by
// the rest of the I/O. With `other` set, a one-unit I/O of that context runs in between.
void held_then_bad_chunk(Env& env, int dir, uint32_t ns, uint32_t unit_bytes, uint32_t ctx,
                         BadChunk kind, int64_t other, uint64_t unit) {
  EgressLog log(env);
  const uint32_t bytes = 2 * unit_bytes;
  const uint32_t held_end = unit_bytes / 16 * 16;
  const char* kind_names[] = {"byte count 0", "byte count 4097", "early tlast"};
  const std::string name = std::string(dir_name(dir)) + ", " +
                           kind_names[static_cast<int>(kind)] +
                           format(", %" PRIu64 "-byte units, context %" PRIu64, unit_bytes, ctx);

  // Held block
  int64_t id = env.post_desc(make_desc(ctx, dir, ns, unit, bytes));
  env.post_chunk(dir, ctx, env.random_bytes(held_end), id);
  std::vector<uint32_t> chunks = {held_end};
  std::vector<uint32_t> fault_egress;

  // Another context between the held block and the fault
  if (other >= 0) {
    const uint32_t b = static_cast<uint32_t>(other);
    int64_t other_id = env.post_desc(make_desc(b, dir, ns, unit + 10, unit_bytes));
    env.post_chunk(dir, b, env.random_bytes(unit_bytes), other_id);
  }

  // Chunk that fails framing
  if (kind == BadChunk::EarlyLast) {
    const uint32_t size = unit_bytes % 16 + 32;
    ChunkTx chunk = env.make_chunk(dir, ctx, env.random_bytes(size));
    chunk.beats.resize(1);
    chunk.beats[0].last = true;
    chunk.in.fault_beat = 0;
    std::fill(chunk.in.data.begin() + kBeatBytes, chunk.in.data.end(), 0);
    env.post_chunk_tx(dir, std::move(chunk));
    chunks.push_back(size);
  } else {
    ChunkTx chunk = env.make_chunk(dir, ctx, env.random_bytes(kBeatBytes));
    const uint32_t count = kind == BadChunk::CountZero ? 0 : sj::kMaxChunkBytes + 1;
    chunk.beats[0].bytes = count;
    chunk.in.bytes = count;
    env.post_chunk_tx(dir, std::move(chunk));
    fault_egress.push_back(kBeatBytes);
  }

  // Tail and the rest
  uint32_t sent = 0;
  for (uint32_t size : chunks) sent += size;
  const uint32_t rest = bytes - sent;
  const uint32_t split = rest > 24 ? 24 : rest;
  env.post_chunk(dir, ctx, env.random_bytes(split));
  chunks.push_back(split);
  if (rest > split) {
    env.post_chunk(dir, ctx, env.random_bytes(rest - split));
    chunks.push_back(rest - split);
  }
  env.drain();

  // Byte counts from the egress table and the stealing rule
  std::vector<uint32_t> want;
  uint64_t taken = 0;
  for (size_t k = 0; k < chunks.size(); k++) {
    const uint64_t before = emitted(unit_bytes, taken, bytes);
    taken += chunks[k];
    const uint32_t count = static_cast<uint32_t>(emitted(unit_bytes, taken, bytes) - before);
    if (count > 0) want.push_back(count);
    if (k == 0) want.insert(want.end(), fault_egress.begin(), fault_egress.end());
  }
  std::vector<SeenChunk> seen = log.take(dir, ctx);
  env.check(seen.size() == want.size(),
            name + format(": %" PRIu64 " egress chunks, expected %" PRIu64, seen.size(),
                          want.size()));
  for (size_t k = 0; k < std::min(seen.size(), want.size()); k++) {
    const SeenChunk& chunk = seen[k];
    const std::string where = name + format(": egress chunk %" PRIu64, k);
    env.check(chunk.bytes == want[k],
              where + format(" has %" PRIu64 " bytes, expected %" PRIu64, chunk.bytes, want[k]));
    env.check(chunk.io_end == (k + 1 == want.size()), where + " io_end");

    // Everything after the held block's chunk is failed
    const bool failed = k > 0;
    const bool any_set = std::any_of(chunk.data.begin(), chunk.data.end(),
                                     [](uint8_t byte) { return byte != 0; });
    if (failed) {
      env.check(!any_set, where + " leaves as zeros");
      env.check(std::all_of(chunk.error.begin(), chunk.error.end(), [](bool e) { return e; }),
                where + " has the error flag on every beat");
    } else {
      env.check(std::none_of(chunk.error.begin(), chunk.error.end(), [](bool e) { return e; }),
                where + " has no error flag");
    }
  }
  env.expect_ctx_error(ctx, sj::kErrFraming);

  // The other context ran clean
  if (other >= 0) {
    const uint32_t b = static_cast<uint32_t>(other);
    std::vector<SeenChunk> beside = log.take(dir, b);
    env.check(beside.size() == 1 && beside[0].bytes == unit_bytes && beside[0].io_end &&
                  std::none_of(beside[0].error.begin(), beside[0].error.end(),
                               [](bool e) { return e; }),
              name + format(": context %" PRIu64 " leaves one clean chunk", b));
    env.expect_ctx_error(b, sj::kErrNone);
  }
  env.clear_errors();

  // The context is free and a new I/O on it runs clean
  env.check_ctx_state(ctx);
  IoSpec again = env.make_io(ctx, dir, ns, unit + 20, 3 * unit_bytes,
                             [&env](uint32_t left) { return env.random_chunk_size(left); });
  again.chunks = cut(again.bytes, held_ends(unit_bytes, 0, again.bytes, true));
  env.post_io(again);
  env.drain();
  env.expect_ctx_error(ctx, sj::kErrNone);
  std::vector<SeenChunk> after = log.take(dir, ctx);
  uint64_t after_bytes = 0;
  for (const SeenChunk& chunk : after) after_bytes += chunk.bytes;
  env.check(after_bytes == again.bytes, name + ": the next I/O emits every byte");
  for (const SeenChunk& chunk : after) {
    env.check(std::none_of(chunk.error.begin(), chunk.error.end(), [](bool e) { return e; }),
              name + ": the next I/O has no error flag");
  }
}

// A framing fault on a context between its held block and its tail
void bad_chunk_in_steal(Env& env) {
  env.start();
  env.set_gap(10);
  env.set_ready(Ready::Random, 80);
  env.set_capture(true);
  env.load_key(0, false, env.random_key(false));
  env.load_key(1, true, env.random_key(true));
  env.commit_ns(0, linear_ns(0, 520));
  env.commit_ns(1, linear_ns(1, 40));

  const BadChunk kinds[] = {BadChunk::CountZero, BadChunk::CountOver, BadChunk::EarlyLast};
  uint32_t ctx = 1;
  for (int dir = 0; dir < 2; dir++) {
    for (uint32_t ns = 0; ns < 2; ns++) {
      const uint32_t unit_bytes = ns == 0 ? 520 : 40;
      for (BadChunk kind : kinds) {
        for (bool beside : {false, true}) {
          const int64_t other = beside ? static_cast<int64_t>(ctx + 1) : -1;
          held_then_bad_chunk(env, dir, ns, unit_bytes, ctx, kind, other,
                              env.rand_range(0, 100000));
          ctx += 2;
        }
      }
    }
  }
  env.check_status_regs();
}

const int registered[] = {
    register_test("cts_units", 301, cts_units),
    register_test("cts_tails", 302, cts_tails),
    register_test("cts_interleave", 303, cts_interleave),
    register_test("cts_roundtrip", 304, cts_roundtrip),
    register_test("cts_errors", 305, cts_errors),
    register_test("cts_long_run", 306, cts_long_run),
    register_test("cts_throughput", 307, cts_throughput),
    register_test("cts_reset_held", 308, cts_reset_held),
    register_test("cts_stall_release", 309, cts_stall_release),
    register_test("cts_key_contention", 310, cts_key_contention),
    register_test("bad_chunk_in_steal", 311, bad_chunk_in_steal),
    register_test("cts_header_stall", 312, cts_header_stall),
};

}  // namespace
}  // namespace tb
