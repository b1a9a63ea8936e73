// Ingress unit harness shared by the one- and two-lane builds
#pragma once

#include <verilated.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vsj_ingress.h"
#include "sj_plan_seg.h"

namespace ingress_tb {

constexpr int kBeatWords = sizeof(std::declval<Vsj_ingress&>().s_tdata) / 4;
constexpr int kLanes = kBeatWords / 4;
constexpr int kBeatBytes = kLanes * 16;
#ifndef INGRESS_TB_NUM_CTX
#define INGRESS_TB_NUM_CTX 64
#endif
constexpr int kNumCtx = INGRESS_TB_NUM_CTX;
// The one-lane build is the small build's write port, which makes the tweak
// generator's bubbles
#ifndef INGRESS_TB_TWEAK_SLOT
#define INGRESS_TB_TWEAK_SLOT 1
#endif
constexpr bool kTweakSlot = INGRESS_TB_TWEAK_SLOT;
constexpr int kCtxIds = 256;
constexpr int kMaxChunkBytes = 4096;
constexpr int kErrFraming = 10;
constexpr int kPieceW = 137;
constexpr uint64_t kWatchdogCycles = 5000;

// Packed field positions, LSB first
namespace seg_f {
constexpr int kIdle = 0, kFail = 1, kUnit = 2, kTqPop = 66, kUnitBegin = 67, kLastPiece = 68,
              kOutLast = 69, kTail = 70, kHold = 71, kFlush = 72, kSegBytes = 73, kOpen = 86,
              kChunkLast = 90, kChunkFirst = 91, kCtx = 92;
}
namespace piece_f {
constexpr int kOutLast = 0, kTail = 1, kHold = 2, kFail = 3, kBytes = 4, kData = 9;
}
namespace grp_f {
constexpr int kIdle = 0, kFail = 1, kUnit = 2, kTqPop = 66, kUnitBegin = 67, kChunkLast = 68,
              kChunkFirst = 69, kCtx = 70;
}

inline uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  int got = 0;
  while (got < width) {
    int bit = lsb + got;
    int offset = bit & 31;
    int count = std::min(32 - offset, width - got);
    uint64_t mask = (count == 32) ? 0xffffffffull : ((1ull << count) - 1);
    value |= ((static_cast<uint64_t>(words[bit >> 5]) >> offset) & mask) << got;
    got += count;
  }
  return value;
}

inline void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit & 31);
    if ((value >> i) & 1) {
      words[bit >> 5] |= mask;
    } else {
      words[bit >> 5] &= ~mask;
    }
  }
}

struct StreamByte {
  uint8_t value;
  bool fail;
};

// Chunk as the repacker must see it, with the host beats that make it
struct Chunk {
  uint64_t id = 0;
  int ctx = 0;
  int bytes = 0;
  bool bad = false;
  bool error = false;
  std::vector<uint8_t> data;
  std::vector<bool> beat_fail;
};

struct HostBeat {
  std::vector<uint32_t> words;
  bool last = false;
  int ctx = 0;
  int bytes = 0;
  uint64_t chunk_id = 0;
  bool chunk_end = false;
};

struct Segment : sj_plan::PlanSeg {
  uint64_t ready_cycle = 0;
};

struct Piece {
  std::array<uint8_t, 16> data{};
  int bytes = 0;
  bool fail = false;
  uint64_t seg_id = 0;
  uint64_t chunk_id = 0;
  bool seg_first = false;
  bool chunk_first = false;
  bool chunk_last = false;
  bool hold = false;
  bool tail = false;
  bool out_last = false;
  Segment seg;
};

enum class Framing { kNormal, kBadBytes, kEarlyLast, kMissingLast, kSideband, kSidebandEarly };

struct Options {
  int valid_percent = 70;
  int hdr_ready_percent = 70;
  int seg_valid_percent = 70;
  int out_ready_percent = 70;
  int plan_delay_max = 6;
  size_t plan_ahead = 1000;
  uint64_t out_stall_until = 0;
  bool simple_plan = false;
  int unit_bytes = 0;
  int bubble_percent = 0;
};

class Harness {
 public:
  explicit Harness(uint32_t seed) : rng_(seed) {}

  int run();

 private:
  Vsj_ingress top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t last_progress_ = 0;
  Options opt_;
  std::string failure_;

  // Host side
  std::deque<HostBeat> host_beats_;
  bool host_presenting_ = false;
  bool after_reset_ = false;
  uint64_t beats_after_reset_ = 0;
  bool bubble_last_ = false;
  uint64_t next_chunk_id_ = 1;

  // Planner side
  std::deque<Chunk> chunks_;
  std::deque<Segment> segments_;
  bool seg_presenting_ = false;
  std::vector<std::vector<StreamByte>> carry_ = std::vector<std::vector<StreamByte>>(kCtxIds);
  // A held block waits for its tail before the context's next unit begins
  std::vector<bool> held_ = std::vector<bool>(kCtxIds, false);
  uint64_t next_seg_id_ = 1;

  // Expected outputs
  std::deque<Piece> pieces_;
  std::deque<int> errors_;

  // Stability of held outputs
  bool hdr_held_ = false;
  uint32_t hdr_prev_ = 0;
  bool out_held_ = false;
  std::vector<uint32_t> out_prev_;

  // Measurements
  uint64_t hdr_cycle_ = 0;
  uint64_t last_beat_cycle_ = 0;
  uint64_t last_out_cycle_ = 0;
  uint64_t pieces_out_ = 0;
  uint64_t groups_out_ = 0;
  uint64_t first_out_cycle_ = 0;
  bool header_seen_ = false;
  uint64_t error_count_ = 0;
  uint64_t framing_chunks_ = 0;
  uint64_t carried_pieces_ = 0;
  uint64_t failed_pieces_ = 0;
  uint64_t short_pieces_ = 0;
  uint64_t held_cycles_ = 0;
  uint64_t hold_pieces_ = 0;
  uint64_t tail_pieces_ = 0;
  uint64_t out_last_pieces_ = 0;
  uint64_t carry_only_segments_ = 0;
  uint64_t bubble_stalls_ = 0;

  uint64_t rand(uint64_t bound) { return bound ? rng_() % bound : 0; }
  bool coin(int percent) { return static_cast<int>(rng_() % 100) < percent; }

  void fail(const std::string& message) {
    if (failure_.empty()) {
      failure_ = "cycle " + std::to_string(cycle_) + ": " + message;
    }
  }

  void reset(int cycles);
  void add_chunk(int ctx, int bytes, Framing framing);
  void add_random_chunk(const std::vector<int>& contexts);
  void plan_chunk(const Chunk& chunk);
  void check_group();
  void check_header(uint32_t raw);
  bool idle() const {
    return host_beats_.empty() && !host_presenting_ && chunks_.empty() && segments_.empty() &&
           !seg_presenting_ && pieces_.empty() && errors_.empty();
  }
  bool step();
  bool drain(uint64_t limit);

  int phase_header_bypass();
  int phase_throughput(int chunk_bytes, int unit_bytes, double floor, const char* label,
                       uint64_t stall);
  int phase_carry_interleave();
  int phase_framing();
  int phase_random(int chunks, const std::vector<int>& contexts);
  int phase_reset_in_traffic();
};

inline void Harness::reset(int cycles) {
  top_.clk = 0;
  top_.rst_n = 0;
  top_.eval();
  for (int i = 0; i < cycles; i++) {
    top_.clk = 0;
    top_.s_tvalid = coin(50);
    top_.ctx_ing_hdr_ready = coin(50);
    top_.ctx_ing_seg_valid = coin(50);
    top_.seq_ing_ready = coin(50);
    top_.twk_ing_bubble = coin(50);
    top_.eval();
    if (top_.s_tready || top_.ing_ctx_seg_ready || top_.ing_ctx_hdr_valid || top_.ing_seq_valid ||
        top_.ing_reg_err_valid) {
      fail("handshake signal active in reset");
    }
    checks_++;
    Verilated::defaultContextp()->timeInc(1);
    top_.clk = 1;
    top_.eval();
    Verilated::defaultContextp()->timeInc(1);
    cycle_++;
  }
  top_.rst_n = 1;

  // Everything in flight is gone, and every context starts a new I/O
  host_beats_.clear();
  host_presenting_ = false;
  chunks_.clear();
  segments_.clear();
  seg_presenting_ = false;
  pieces_.clear();
  errors_.clear();
  for (auto& bytes : carry_) bytes.clear();
  std::fill(held_.begin(), held_.end(), false);
  hdr_held_ = false;
  out_held_ = false;
  bubble_last_ = false;
  top_.s_tvalid = 0;
  top_.twk_ing_bubble = 0;
  top_.ctx_ing_seg_valid = 0;
  last_progress_ = cycle_;
  after_reset_ = true;
}

// Host beats for one chunk and the chunk the repacker must see
inline void Harness::add_chunk(int ctx, int bytes, Framing framing) {
  Chunk chunk;
  chunk.id = next_chunk_id_++;
  chunk.ctx = ctx;
  bool bad = bytes == 0 || bytes > kMaxChunkBytes;
  int beats = bad ? 1 : (bytes + kBeatBytes - 1) / kBeatBytes;
  chunk.bad = bad;
  chunk.bytes = bad ? kBeatBytes : bytes;

  int send_beats = beats;
  int early_at = -1;
  int side_at = -1;
  bool missing_last = false;
  if (framing == Framing::kEarlyLast || framing == Framing::kSidebandEarly) {
    early_at = static_cast<int>(rand(beats - 1));
    send_beats = early_at + 1;
  }
  if (framing == Framing::kSideband || framing == Framing::kSidebandEarly) {
    int limit = (early_at >= 0) ? early_at : beats - 1;
    side_at = 1 + static_cast<int>(rand(limit));
  }
  if (framing == Framing::kMissingLast) missing_last = true;
  chunk.error = bad || early_at >= 0 || side_at >= 0 || missing_last;

  for (int b = 0; b < beats; b++) {
    bool failed = false;
    std::vector<uint8_t> beat_bytes(kBeatBytes, 0);
    if (b < send_beats) {
      HostBeat host;
      host.words.assign(kBeatWords, 0);
      for (auto& word : host.words) word = static_cast<uint32_t>(rng_());
      host.ctx = ctx;
      host.bytes = bytes;
      host.last = (b == send_beats - 1) && !missing_last && (!bad || coin(50));
      host.chunk_id = chunk.id;
      host.chunk_end = (b == send_beats - 1);
      if (b == side_at) {
        if (coin(50)) {
          host.ctx = (ctx + 1 + static_cast<int>(rand(255))) & 0xff;
        } else {
          host.bytes = (bytes + 1 + static_cast<int>(rand(8190))) & 0x1fff;
        }
        failed = true;
      }
      if (bad || b == early_at || (missing_last && b == beats - 1)) failed = true;
      for (int i = 0; i < kBeatBytes; i++) {
        beat_bytes[i] = static_cast<uint8_t>(host.words[i / 4] >> (8 * (i % 4)));
      }
      host_beats_.push_back(std::move(host));
    } else {
      failed = true;
    }
    chunk.data.insert(chunk.data.end(), beat_bytes.begin(), beat_bytes.end());
    chunk.beat_fail.push_back(failed);
  }
  if (chunk.error) {
    errors_.push_back(ctx);
    framing_chunks_++;
  }
  chunks_.push_back(std::move(chunk));
}

inline void Harness::add_random_chunk(const std::vector<int>& contexts) {
  int ctx = contexts[rand(contexts.size())];
  if (kNumCtx < kCtxIds && coin(2)) ctx = kNumCtx + static_cast<int>(rand(kCtxIds - kNumCtx));
  int bytes;
  int pick = static_cast<int>(rand(100));
  if (pick < 30) {
    bytes = 1 + static_cast<int>(rand(48));
  } else if (pick < 50) {
    bytes = 512 * (1 + static_cast<int>(rand(8)));
  } else {
    bytes = 1 + static_cast<int>(rand(kMaxChunkBytes));
  }
  Framing framing = Framing::kNormal;
  int kind = static_cast<int>(rand(100));
  if (kind < 3) {
    framing = Framing::kBadBytes;
    bytes = coin(50) ? 0 : kMaxChunkBytes + 1 + static_cast<int>(rand(8191 - kMaxChunkBytes));
  } else if (kind < 6) {
    framing = Framing::kMissingLast;
  } else if (kind < 9 && bytes > kBeatBytes) {
    framing = Framing::kEarlyLast;
  } else if (kind < 12 && bytes > kBeatBytes) {
    framing = Framing::kSideband;
  } else if (kind < 13 && bytes > 2 * kBeatBytes) {
    framing = Framing::kSidebandEarly;
  }
  add_chunk(ctx, bytes, framing);
}

// Planner model: segments of a chunk and the pieces they must produce
inline void Harness::plan_chunk(const Chunk& chunk) {
  int ctx = chunk.ctx;
  // A context outside the build is idle to the planner
  bool idle = (!opt_.simple_plan && coin(6)) || ctx >= kNumCtx;
  int open = 0;
  if (!idle) {
    open = static_cast<int>(carry_[ctx].size());
    if (open != 0 && !opt_.simple_plan && coin(10)) open = 0;
  }
  std::vector<StreamByte> stream;
  for (int i = 0; i < open; i++) stream.push_back(carry_[ctx][i]);
  for (int i = 0; i < chunk.bytes; i++) {
    stream.push_back({chunk.data[i], static_cast<bool>(chunk.beat_fail[i / kBeatBytes])});
  }
  int total = static_cast<int>(stream.size());

  // Cut the stream into segments of (length, flush). A flushed short piece
  // is a unit's tail in about half the segments.
  std::vector<std::pair<int, bool>> cuts;
  std::vector<bool> tails;
  int pos = 0;
  while (pos < total) {
    int rest = total - pos;
    int len = rest;
    bool flush = false;
    if (opt_.simple_plan) {
      if (opt_.unit_bytes > 0 && rest > opt_.unit_bytes) len = opt_.unit_bytes;
    } else if (rest > 16 && !coin(35)) {
      if (coin(15)) {
        len = 1 + static_cast<int>(rand(rest - 1));
        flush = true;
      } else {
        len = 16 * (1 + static_cast<int>(rand((rest - 1) / 16)));
      }
    }
    if (pos == 0 && len <= open) {
      len = rest;
      flush = false;
    }
    if (pos + len == total) flush = !opt_.simple_plan && coin(15);
    int seg_rem = len % 16;
    cuts.push_back({len, flush});
    tails.push_back(!idle && flush && seg_rem != 0 && coin(50));
    pos += len;
  }

  // A short carry-only tail is folded into the segment before it, except
  // after a unit's tail, where it stays a segment of its own
  bool carry_only = false;
  while (cuts.size() > 1 && !cuts.back().second && cuts.back().first < 16) {
    if (tails[cuts.size() - 2]) {
      carry_only = true;
      break;
    }
    int len = cuts.back().first;
    cuts.pop_back();
    tails.pop_back();
    cuts.back().first += len;
    cuts.back().second = false;
    tails.back() = false;
  }
  if (carry_only) carry_only_segments_++;

  // Stealing flags: a held block on some segments with a full piece, and
  // out_last on one segment of the chunk at most
  std::vector<bool> holds(cuts.size(), false);
  std::vector<int> out_target(cuts.size(), -1);
  for (size_t s = 0; s < cuts.size(); s++) {
    int full = cuts[s].first / 16;
    bool short_piece = cuts[s].second && cuts[s].first % 16 != 0;
    holds[s] = !idle && full >= 1 && coin(20);
    if (tails[s]) {
      out_target[s] = full;
    } else if (holds[s]) {
      out_target[s] = full >= 2 ? full - 2 : -1;
    } else if (full + (short_piece ? 1 : 0) > 0) {
      out_target[s] = full + (short_piece ? 1 : 0) - 1;
    }
  }
  int out_seg = -1;
  if (!idle) {
    for (size_t s = cuts.size(); s-- > 0;) {
      if (out_target[s] >= 0 && (out_seg < 0 || coin(20))) out_seg = static_cast<int>(s);
      if (out_seg >= 0 && coin(60)) break;
    }
  }

  pos = 0;
  bool chunk_first_piece = true;
  std::vector<size_t> chunk_pieces;
  for (size_t s = 0; s < cuts.size(); s++) {
    int len = cuts[s].first;
    bool flush = cuts[s].second;
    bool first = (s == 0);
    bool last = (s + 1 == cuts.size());
    int full = len / 16;
    int rem = len % 16;
    int emitted = full + ((flush && rem != 0) ? 1 : 0);

    Segment seg;
    seg.ctx = ctx;
    seg.chunk_first = first;
    seg.chunk_last = last;
    seg.open_bytes = first ? open : 0;
    seg.seg_bytes = len - seg.open_bytes;
    seg.flush = flush;
    seg.hold = holds[s];
    seg.tail = tails[s];
    seg.out_last = static_cast<int>(s) == out_seg;
    seg.last_piece = carry_only ? s + 2 == cuts.size() : last;
    seg.unit_begin = emitted != 0 && !(held_[ctx] && !idle) && coin(50);
    if (!idle && seg.tail) {
      held_[ctx] = false;
    } else if (!idle && seg.hold) {
      held_[ctx] = true;
    }
    seg.tq_pop = emitted != 0 && coin(50);
    seg.unit = rng_();
    seg.fail = !opt_.simple_plan && coin(10);
    seg.idle = idle;
    uint64_t delay = opt_.plan_delay_max ? rand(opt_.plan_delay_max + 1) : 0;
    seg.ready_cycle = cycle_ + delay;
    segments_.push_back(seg);
    uint64_t seg_id = next_seg_id_++;

    for (int p = 0; p < emitted; p++) {
      Piece piece;
      piece.bytes = (p < full) ? 16 : rem;
      for (int i = 0; i < piece.bytes; i++) {
        const StreamByte& byte = stream[pos + 16 * p + i];
        piece.data[i] = byte.value;
        piece.fail = piece.fail || byte.fail;
      }
      piece.seg_id = seg_id;
      piece.chunk_id = chunk.id;
      piece.seg_first = (p == 0);
      piece.chunk_first = chunk_first_piece;
      chunk_first_piece = false;
      piece.seg = seg;
      piece.hold = seg.hold && p == full - 1;
      piece.tail = seg.tail && p == full;
      piece.out_last = seg.out_last && p == out_target[s];
      hold_pieces_ += piece.hold;
      tail_pieces_ += piece.tail;
      out_last_pieces_ += piece.out_last;
      if (open != 0 && pos + 16 * p < open) carried_pieces_++;
      if (piece.fail) failed_pieces_++;
      if (piece.bytes < 16) short_pieces_++;
      chunk_pieces.push_back(pieces_.size());
      pieces_.push_back(piece);
    }
    if (last && !idle) {
      carry_[ctx].clear();
      if (!flush) {
        for (int i = pos + len - rem; i < pos + len; i++) carry_[ctx].push_back(stream[i]);
      }
    }
    pos += len;
  }
  if (!chunk_pieces.empty()) pieces_[chunk_pieces.back()].chunk_last = true;
}

inline void Harness::check_header(uint32_t raw) {
  if (chunks_.empty()) {
    fail("header with no chunk expected");
    return;
  }
  const Chunk& chunk = chunks_.front();
  int bad = raw & 1;
  int bytes = (raw >> 1) & 0x1fff;
  int ctx = (raw >> 14) & 0xff;
  if (ctx != chunk.ctx || bytes != chunk.bytes || bad != static_cast<int>(chunk.bad)) {
    char text[160];
    std::snprintf(text, sizeof(text), "header ctx %d bytes %d bad %d, expected %d %d %d", ctx,
                  bytes, bad, chunk.ctx, chunk.bytes, static_cast<int>(chunk.bad));
    fail(text);
  }
  checks_++;
}

inline void Harness::check_group() {
  const uint32_t* group = &top_.ing_seq_group[0];
  const uint32_t* lanes = &top_.ing_seq_piece[0];
  uint32_t lane_valid = top_.ing_seq_lane_valid;
  int count = 0;
  while (count < kLanes && ((lane_valid >> count) & 1)) count++;
  if (count == 0 || (lane_valid >> count) != 0) {
    fail("lane valid bits do not fill from lane 0");
    return;
  }
  bool has_chunk_first = false;
  bool has_chunk_last = false;
  uint64_t seg_id = 0;
  for (int lane = 0; lane < count; lane++) {
    if (pieces_.empty()) {
      fail("piece with none expected");
      return;
    }
    Piece expect = pieces_.front();
    pieces_.pop_front();
    int base = lane * kPieceW;
    bool fail_bit = get_bits(lanes, base + piece_f::kFail, 1);
    int bytes = static_cast<int>(get_bits(lanes, base + piece_f::kBytes, 5));
    bool hold = get_bits(lanes, base + piece_f::kHold, 1);
    bool tail = get_bits(lanes, base + piece_f::kTail, 1);
    bool out_last = get_bits(lanes, base + piece_f::kOutLast, 1);
    if (hold != expect.hold || tail != expect.tail || out_last != expect.out_last) {
      char text[200];
      std::snprintf(text, sizeof(text),
                    "chunk %llu lane %d piece hold %d tail %d out_last %d, expected %d %d %d",
                    static_cast<unsigned long long>(expect.chunk_id), lane, hold, tail, out_last,
                    expect.hold, expect.tail, expect.out_last);
      fail(text);
      return;
    }
    bool data_ok = true;
    for (int i = 0; i < 16; i++) {
      uint8_t value = static_cast<uint8_t>(get_bits(lanes, base + piece_f::kData + 8 * i, 8));
      uint8_t want = (i < expect.bytes) ? expect.data[i] : 0;
      if (value != want) data_ok = false;
    }
    if (!data_ok || bytes != expect.bytes || fail_bit != expect.fail) {
      char text[200];
      std::snprintf(text, sizeof(text),
                    "chunk %llu lane %d piece bytes %d fail %d data %s, expected bytes %d fail %d",
                    static_cast<unsigned long long>(expect.chunk_id), lane, bytes,
                    static_cast<int>(fail_bit), data_ok ? "ok" : "wrong", expect.bytes,
                    static_cast<int>(expect.fail));
      fail(text);
      return;
    }
    if (lane == 0) {
      seg_id = expect.seg_id;
      const Segment& seg = expect.seg;
      bool want_begin = expect.seg_first && seg.unit_begin;
      bool want_pop = expect.seg_first && seg.tq_pop;
      if (get_bits(group, grp_f::kCtx, 8) != static_cast<uint64_t>(seg.ctx) ||
          get_bits(group, grp_f::kUnit, 64) != seg.unit ||
          get_bits(group, grp_f::kFail, 1) != seg.fail ||
          get_bits(group, grp_f::kIdle, 1) != seg.idle ||
          get_bits(group, grp_f::kUnitBegin, 1) != want_begin ||
          get_bits(group, grp_f::kTqPop, 1) != want_pop) {
        fail("group flags differ from the segment (chunk " + std::to_string(expect.chunk_id) +
             ")");
        return;
      }
    } else if (expect.seg_id != seg_id || expect.seg_first) {
      fail("group mixes segments");
      return;
    }
    has_chunk_first = has_chunk_first || expect.chunk_first;
    has_chunk_last = has_chunk_last || expect.chunk_last;
    checks_++;
  }
  if (get_bits(group, grp_f::kChunkFirst, 1) != has_chunk_first ||
      get_bits(group, grp_f::kChunkLast, 1) != has_chunk_last) {
    fail("chunk_first or chunk_last on the wrong group");
  }
  pieces_out_ += count;
  groups_out_++;
  checks_++;
}

// One clock cycle. Returns false once a check has failed.
inline bool Harness::step() {
  top_.clk = 0;

  // Host beat, always offered in the first cycle after reset
  bool first_after_reset = after_reset_;
  after_reset_ = false;
  if (!host_presenting_ && !host_beats_.empty() &&
      (first_after_reset || coin(opt_.valid_percent))) {
    host_presenting_ = true;
  }
  top_.s_tvalid = host_presenting_;
  if (host_presenting_) {
    const HostBeat& beat = host_beats_.front();
    for (int w = 0; w < kBeatWords; w++) top_.s_tdata[w] = beat.words[w];
    top_.s_tlast = beat.last;
    top_.s_tuser_ctx = beat.ctx;
    top_.s_tuser_bytes = beat.bytes;
  } else {
    for (int w = 0; w < kBeatWords; w++) top_.s_tdata[w] = static_cast<uint32_t>(rng_());
    top_.s_tlast = coin(50);
    top_.s_tuser_ctx = static_cast<uint32_t>(rand(256));
    top_.s_tuser_bytes = static_cast<uint32_t>(rand(8192));
  }

  // Planner
  // The planner takes a header only when it has few segments left to send
  top_.ctx_ing_hdr_ready = coin(opt_.hdr_ready_percent) && segments_.size() <= opt_.plan_ahead;
  if (!seg_presenting_ && !segments_.empty() && segments_.front().ready_cycle <= cycle_ &&
      coin(opt_.seg_valid_percent)) {
    seg_presenting_ = true;
  }
  top_.ctx_ing_seg_valid = seg_presenting_;
  uint32_t* seg_words = &top_.ctx_ing_seg[0];
  if (seg_presenting_) {
    const Segment& seg = segments_.front();
    set_bits(seg_words, seg_f::kIdle, 1, seg.idle);
    set_bits(seg_words, seg_f::kFail, 1, seg.fail);
    set_bits(seg_words, seg_f::kUnit, 64, seg.unit);
    set_bits(seg_words, seg_f::kTqPop, 1, seg.tq_pop);
    set_bits(seg_words, seg_f::kUnitBegin, 1, seg.unit_begin);
    set_bits(seg_words, seg_f::kFlush, 1, seg.flush);
    set_bits(seg_words, seg_f::kHold, 1, seg.hold);
    set_bits(seg_words, seg_f::kTail, 1, seg.tail);
    set_bits(seg_words, seg_f::kOutLast, 1, seg.out_last);
    set_bits(seg_words, seg_f::kLastPiece, 1, seg.last_piece);
    set_bits(seg_words, seg_f::kSegBytes, 13, seg.seg_bytes);
    set_bits(seg_words, seg_f::kOpen, 4, seg.open_bytes);
    set_bits(seg_words, seg_f::kChunkLast, 1, seg.chunk_last);
    set_bits(seg_words, seg_f::kChunkFirst, 1, seg.chunk_first);
    set_bits(seg_words, seg_f::kCtx, 8, seg.ctx);
  } else {
    for (int w = 0; w < 4; w++) seg_words[w] = static_cast<uint32_t>(rng_());
  }

  // Sequencer
  top_.seq_ing_ready = cycle_ >= opt_.out_stall_until && coin(opt_.out_ready_percent);

  // Tweak generator
  const bool bubble = coin(opt_.bubble_percent);
  top_.twk_ing_bubble = bubble;
  top_.eval();

  if (first_after_reset) {
    if (!top_.s_tready) fail("s_tready low in the first cycle after reset");
    if (top_.s_tvalid) beats_after_reset_++;
    checks_++;
  }

  // A bubble asked for last cycle closes the port in this one
  if (kTweakSlot && bubble_last_) {
    if (top_.s_tready) fail("s_tready high in a tweak bubble");
    if (top_.s_tvalid) bubble_stalls_++;
    checks_++;
  }
  bubble_last_ = bubble;

  // Held outputs must not change
  uint32_t hdr_now = top_.ing_ctx_hdr;
  if (hdr_held_) {
    if (!top_.ing_ctx_hdr_valid || hdr_now != hdr_prev_) fail("header changed while stalled");
    checks_++;
  }
  std::vector<uint32_t> out_now;
  for (size_t w = 0; w < sizeof(top_.ing_seq_group) / 4; w++) out_now.push_back(top_.ing_seq_group[w]);
  for (size_t w = 0; w < sizeof(top_.ing_seq_piece) / 4; w++) out_now.push_back(top_.ing_seq_piece[w]);
  out_now.push_back(top_.ing_seq_lane_valid);
  if (out_held_) {
    if (!top_.ing_seq_valid || out_now != out_prev_) fail("group changed while stalled");
    held_cycles_++;
    checks_++;
  }

  // Handshakes of this cycle
  bool beat_fire = top_.s_tvalid && top_.s_tready;
  bool hdr_fire = top_.ing_ctx_hdr_valid && top_.ctx_ing_hdr_ready;
  bool seg_fire = top_.ctx_ing_seg_valid && top_.ing_ctx_seg_ready;
  bool out_fire = top_.ing_seq_valid && top_.seq_ing_ready;

  if (beat_fire) {
    if (host_beats_.front().chunk_end) last_beat_cycle_ = cycle_;
    host_beats_.pop_front();
    host_presenting_ = false;
  }
  if (hdr_fire) {
    check_header(hdr_now);
    if (!chunks_.empty()) {
      hdr_cycle_ = cycle_;
      header_seen_ = true;
      plan_chunk(chunks_.front());
      chunks_.pop_front();
    }
  }
  if (top_.ing_ctx_hdr_valid && !header_seen_) {
    hdr_cycle_ = cycle_;
    header_seen_ = true;
  }
  if (seg_fire) {
    segments_.pop_front();
    seg_presenting_ = false;
  }
  if (out_fire) {
    if (groups_out_ == 0) first_out_cycle_ = cycle_;
    last_out_cycle_ = cycle_;
    check_group();
  }
  if (top_.ing_reg_err_valid) {
    int ctx = (top_.ing_reg_err >> 5) & 0xff;
    int code = top_.ing_reg_err & 0x1f;
    if (errors_.empty()) {
      fail("framing error reported with none expected");
    } else if (ctx != errors_.front() || code != kErrFraming) {
      fail("framing error ctx " + std::to_string(ctx) + " code " + std::to_string(code) +
           ", expected ctx " + std::to_string(errors_.front()));
    } else {
      errors_.pop_front();
    }
    error_count_++;
    checks_++;
  }
  hdr_held_ = top_.ing_ctx_hdr_valid && !top_.ctx_ing_hdr_ready;
  hdr_prev_ = hdr_now;
  out_held_ = top_.ing_seq_valid && !top_.seq_ing_ready;
  out_prev_ = out_now;

  if (beat_fire || hdr_fire || seg_fire || out_fire) last_progress_ = cycle_;
  if (!idle() && cycle_ - last_progress_ > kWatchdogCycles) fail("watchdog: no progress");

  Verilated::defaultContextp()->timeInc(1);
  top_.clk = 1;
  top_.eval();
  Verilated::defaultContextp()->timeInc(1);
  cycle_++;
  return failure_.empty();
}

inline bool Harness::drain(uint64_t limit) {
  uint64_t start = cycle_;
  while (!idle()) {
    if (!step()) return false;
    if (cycle_ - start > limit) {
      fail("did not drain");
      return false;
    }
  }
  // Nothing more may come out
  for (int i = 0; i < 50; i++) {
    if (!step()) return false;
  }
  return true;
}

// Header one cycle after an idle engine accepts a first beat, and the depth
// from the last beat to its group
inline int Harness::phase_header_bypass() {
  opt_ = Options{};
  opt_.valid_percent = 100;
  opt_.hdr_ready_percent = 100;
  opt_.seg_valid_percent = 100;
  opt_.out_ready_percent = 100;
  opt_.simple_plan = true;
  opt_.plan_delay_max = 0;
  for (int delay = 1; delay <= 2; delay++) {
    for (int bytes : {16, kBeatBytes, 3 * kBeatBytes, 100}) {
      for (int i = 0; i < 20; i++) step();
      if (!idle()) return 1;
      header_seen_ = false;
      groups_out_ = 0;
      add_chunk(5, bytes, Framing::kNormal);
      uint64_t first_beat = cycle_;
      while (!header_seen_) {
        if (!step()) return 1;
      }
      if (hdr_cycle_ != first_beat + 1) {
        fail("header came " + std::to_string(hdr_cycle_ - first_beat) + " cycles after the beat");
        return 1;
      }
      // The planner answers delay cycles after it takes the header
      for (auto& seg : segments_) seg.ready_cycle = hdr_cycle_ + delay;
      if (!drain(1000)) return 1;
      uint64_t depth = last_out_cycle_ - last_beat_cycle_;
      uint64_t limit = 3 + static_cast<uint64_t>(delay);
      if (bytes <= kBeatBytes) {
        if (depth != limit) {
          fail("single-beat chunk took " + std::to_string(depth) + " cycles with plan delay " +
               std::to_string(delay));
          return 1;
        }
      } else if (depth > limit) {
        fail("last beat took " + std::to_string(depth) + " cycles");
        return 1;
      }
      checks_++;
      if (bytes == kBeatBytes) {
        std::printf("depth: header %llu cycle, last beat to group %llu cycles (plan delay %d)\n",
                    static_cast<unsigned long long>(hdr_cycle_ - first_beat),
                    static_cast<unsigned long long>(depth), delay);
      }
    }
  }
  return 0;
}

// Full-rate stream of aligned chunks, pieces per cycle at the output
inline int Harness::phase_throughput(int chunk_bytes, int unit_bytes, double floor,
                                     const char* label, uint64_t stall) {
  opt_ = Options{};
  opt_.valid_percent = 100;
  opt_.hdr_ready_percent = 100;
  opt_.seg_valid_percent = 100;
  opt_.out_ready_percent = 100;
  opt_.plan_delay_max = 2;
  opt_.simple_plan = true;
  opt_.unit_bytes = unit_bytes;
  // A stalled output fills the chunk buffer, so the rate below is read from the RAM
  opt_.out_stall_until = cycle_ + stall;
  groups_out_ = 0;
  pieces_out_ = 0;
  for (auto& bytes : carry_) bytes.clear();
  for (int i = 0; i < 200; i++) add_chunk(static_cast<int>(rand(kNumCtx)), chunk_bytes, Framing::kNormal);
  if (!drain(200000)) return 1;
  double cycles = static_cast<double>(last_out_cycle_ - first_out_cycle_ + 1);
  double rate = static_cast<double>(pieces_out_) / (cycles * kLanes);
  std::printf("throughput %s: %.4f of %d pieces per cycle\n", label, rate, kLanes);
  if (rate < floor) {
    fail(std::string("throughput ") + label + " below floor");
    return 1;
  }
  checks_++;
  return 0;
}

// Carry of one context across chunks of others, read before the write lands
inline int Harness::phase_carry_interleave() {
  opt_ = Options{};
  opt_.valid_percent = 100;
  opt_.hdr_ready_percent = 100;
  opt_.seg_valid_percent = 100;
  opt_.out_ready_percent = 100;
  opt_.plan_delay_max = 0;
  opt_.simple_plan = true;
  for (int round = 0; round < 40; round++) {
    int x = static_cast<int>(rand(kNumCtx));
    int y = (x + 1 + static_cast<int>(rand(kNumCtx - 1))) % kNumCtx;
    int z = (y + 1 + static_cast<int>(rand(kNumCtx - 1))) % kNumCtx;
    if (z == x) z = (z + 1) % kNumCtx;
    add_chunk(x, 16 * static_cast<int>(rand(40)) + 1 + static_cast<int>(rand(15)), Framing::kNormal);
    add_chunk(y, 1, Framing::kNormal);
    add_chunk(x, 1 + static_cast<int>(rand(40)), Framing::kNormal);
    add_chunk(x, 1, Framing::kNormal);
    add_chunk(y, 32, Framing::kNormal);
    add_chunk(z, 3, Framing::kNormal);
    add_chunk(x, 16 * static_cast<int>(rand(8)) + 7, Framing::kNormal);
    if (round % 2) opt_.out_ready_percent = 60;
    if (!drain(100000)) return 1;
  }
  return 0;
}

// Each framing case alone, with its failed beats and one report per chunk
inline int Harness::phase_framing() {
  opt_ = Options{};
  opt_.plan_delay_max = 2;
  opt_.bubble_percent = 20;
  const Framing cases[] = {Framing::kBadBytes,    Framing::kEarlyLast, Framing::kMissingLast,
                           Framing::kSideband,    Framing::kSidebandEarly, Framing::kNormal};
  uint64_t errors_before = error_count_;
  int expected = 0;
  for (int round = 0; round < 30; round++) {
    for (Framing framing : cases) {
      int ctx = static_cast<int>(rand(8));
      int bytes = 3 * kBeatBytes + 1 + static_cast<int>(rand(400));
      if (framing == Framing::kBadBytes) bytes = (round % 2) ? 0 : 4097 + round;
      if (framing == Framing::kMissingLast && round % 3 == 0) bytes = 1 + static_cast<int>(rand(kBeatBytes));
      add_chunk(ctx, bytes, framing);
      if (framing != Framing::kNormal) expected++;
      add_chunk(ctx, 1 + static_cast<int>(rand(100)), Framing::kNormal);
    }
  }
  if (!drain(200000)) return 1;
  if (error_count_ - errors_before != static_cast<uint64_t>(expected)) {
    fail("framing reports " + std::to_string(error_count_ - errors_before) + ", expected " +
         std::to_string(expected));
    return 1;
  }
  checks_++;
  return 0;
}

inline int Harness::phase_random(int chunks, const std::vector<int>& contexts) {
  opt_ = Options{};
  opt_.bubble_percent = static_cast<int>(rand(15));
  opt_.valid_percent = 40 + static_cast<int>(rand(61));
  opt_.hdr_ready_percent = 30 + static_cast<int>(rand(71));
  opt_.seg_valid_percent = 30 + static_cast<int>(rand(71));
  opt_.out_ready_percent = 20 + static_cast<int>(rand(81));
  opt_.plan_ahead = rand(4);
  for (int i = 0; i < chunks; i++) {
    add_random_chunk(contexts);
    while (host_beats_.size() > 600) {
      if (!step()) return 1;
    }
  }
  return drain(400000) ? 0 : 1;
}

// Reset with beats, segments and groups in flight, then traffic at once
inline int Harness::phase_reset_in_traffic() {
  for (int round = 0; round < 6; round++) {
    opt_ = Options{};
    opt_.bubble_percent = 10;
    std::vector<int> contexts = {1, 2, 3};
    for (int i = 0; i < 40; i++) add_random_chunk(contexts);
    int cycles = 50 + static_cast<int>(rand(400));
    for (int i = 0; i < cycles; i++) {
      if (!step()) return 1;
    }
    // Carry RAM contents survive reset, but every context restarts with none
    reset(1 + static_cast<int>(rand(4)));
    for (int i = 0; i < 30; i++) add_random_chunk(contexts);
    if (!drain(200000)) return 1;
  }
  return 0;
}

inline int Harness::run() {
  // Power up with reset released, then assert it so the flops see the edge
  top_.clk = 0;
  top_.rst_n = 1;
  top_.eval();
  reset(3);

  std::vector<int> few = {0, 1, 2, 3};
  std::vector<int> all;
  for (int i = 0; i < kNumCtx; i++) all.push_back(i);

  int bad = 0;
  auto run_phase = [&](const char* name, int result) {
    if (result != 0 || !failure_.empty()) {
      std::printf("FAIL ingress: %s: %s\n", name, failure_.c_str());
      bad = 1;
    }
    return bad == 0;
  };

  if (!run_phase("header bypass", phase_header_bypass())) return 1;
  if (!run_phase("carry interleave", phase_carry_interleave())) return 1;
  if (!run_phase("framing", phase_framing())) return 1;
  if (!run_phase("throughput", phase_throughput(512, 512, 0.95, "512-byte chunks", 0))) return 1;
  if (!run_phase("throughput", phase_throughput(4096, 512, 0.95, "4096-byte chunks, 512-byte units", 0))) return 1;
  if (!run_phase("throughput", phase_throughput(512, 512, 0.95, "512-byte chunks from a full buffer", 300))) return 1;
  if (!run_phase("throughput", phase_throughput(520, 0, 0.0, "520-byte chunks", 0))) return 1;
  if (!run_phase("throughput", phase_throughput(520, 0, 0.0, "520-byte chunks from a full buffer", 300))) return 1;
  for (int i = 0; i < 6; i++) {
    if (!run_phase("random few contexts", phase_random(400, few))) return 1;
    if (!run_phase("random all contexts", phase_random(400, all))) return 1;
  }
  if (!run_phase("reset in traffic", phase_reset_in_traffic())) return 1;
  if (!run_phase("random after reset", phase_random(300, few))) return 1;

  if (carried_pieces_ == 0 || failed_pieces_ == 0 || short_pieces_ == 0 || held_cycles_ == 0 ||
      framing_chunks_ == 0 || beats_after_reset_ == 0 || hold_pieces_ == 0 || tail_pieces_ == 0 ||
      out_last_pieces_ == 0 || carry_only_segments_ == 0 || (kTweakSlot && bubble_stalls_ == 0)) {
    std::printf("FAIL ingress: coverage hole (carried %llu failed %llu short %llu held %llu)\n",
                static_cast<unsigned long long>(carried_pieces_),
                static_cast<unsigned long long>(failed_pieces_),
                static_cast<unsigned long long>(short_pieces_),
                static_cast<unsigned long long>(held_cycles_));
    return 1;
  }
  top_.final();
  std::printf("cover: %llu carried pieces, %llu failed, %llu short, %llu framing chunks\n",
              static_cast<unsigned long long>(carried_pieces_),
              static_cast<unsigned long long>(failed_pieces_),
              static_cast<unsigned long long>(short_pieces_),
              static_cast<unsigned long long>(framing_chunks_));
  std::printf("cover: %llu held, %llu tails, %llu out_last, %llu carry-only segments, %llu beats held by a bubble\n",
              static_cast<unsigned long long>(hold_pieces_),
              static_cast<unsigned long long>(tail_pieces_),
              static_cast<unsigned long long>(out_last_pieces_),
              static_cast<unsigned long long>(carry_only_segments_),
              static_cast<unsigned long long>(bubble_stalls_));
  std::printf("PASS ingress%s (%llu checks)\n", kLanes == 2 ? "_l2" : "",
              static_cast<unsigned long long>(checks_));
  return 0;
}

// +tb_seed=N replaces the build's fixed seed for exploration runs
inline int run_main(int argc, char** argv, uint32_t fixed_seed) {
  Verilated::commandArgs(argc, argv);
  const char* arg = Verilated::commandArgsPlusMatch("tb_seed=");
  const uint32_t seed =
      (arg && arg[0]) ? static_cast<uint32_t>(std::strtoul(arg + 9, nullptr, 10)) : fixed_seed;
  Harness harness(seed);
  return harness.run();
}

}  // namespace ingress_tb
