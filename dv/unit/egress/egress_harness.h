// Egress packing test against a byte-stream model, for either lane count
#pragma once

#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vsj_egress.h"

namespace egress_tb {

constexpr int kEgressDepth = 80;
constexpr int kHeaderDepth = 16;
constexpr int kBlockBytes = 16;
constexpr int kMaxChunkBytes = 4111;
constexpr uint64_t kLatencyBudget = 3;
constexpr uint64_t kWatchdog = 5000;
constexpr uint64_t kNone = UINT64_MAX;

// seq_piece_t, least significant field first
constexpr int kPieceBits = 146;
constexpr int kPieceRecombBit = 0;
constexpr int kPieceTailBit = 1;
constexpr int kPieceHoldBit = 2;
constexpr int kPieceLastBit = 3;
constexpr int kPieceFailBit = 4;
constexpr int kPieceCtxLsb = 5;
constexpr int kPieceBytesLsb = 13;
constexpr int kPieceDataLsb = 18;

// out_piece_t of the stealing unit's C_m
constexpr int kFrontBits = 143;
constexpr int kFrontLastBit = 0;
constexpr int kFrontFailBit = 1;
constexpr int kFrontCtxLsb = 2;
constexpr int kFrontBytesLsb = 10;
constexpr int kFrontDataLsb = 15;

// eg_hdr_t
constexpr int kHdrBytesLsb = 1;
constexpr int kHdrCtxLsb = 14;

inline void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

inline int get_byte(const uint32_t* words, int index) {
  return int((words[index / 4] >> (8 * (index % 4))) & 0xff);
}

struct Piece {
  uint64_t index = 0;  // global, in send order
  int bytes = 0;
  bool fail = false;
  bool last = false;
  int ctx = 0;
  uint8_t data[kBlockBytes] = {};
};

struct Chunk {
  int ctx = 0;
  int bytes = 0;
  bool io_end = false;
  uint64_t release = 0;  // first cycle its pieces may be sent
  bool early = false;    // pieces may go before the header, as for a stealing chunk
  std::deque<Piece> pieces;
};

struct Beat {
  std::vector<uint8_t> data;
  bool last = false;
  bool error = false;
  int ctx = 0;
  int bytes = 0;
  bool io_end = false;
  uint64_t last_piece = 0;  // the last piece with a byte in this beat
};

enum class Ready { kAlways, kRandom, kBursty, kStallThenHigh };

struct Phase {
  std::string name;
  int chunks = 100;
  int max_bytes = kMaxChunkBytes;
  bool full_pieces = false;   // 16-byte pieces only
  bool single_piece = false;  // chunks of one piece
  double short_prob = 0.1;    // a piece is short
  double fail_prob = 0.1;
  double gap_prob = 0.2;      // no piece this cycle
  double partial_prob = 0.3;  // fewer pieces than could be sent
  double lane_skip_prob = 0.2;
  double steal_prob = 0.0;    // a full piece goes as C_{m-1}, the next as C_m
  double stray_prob = 0.0;    // an idle lane carries a held block or a tail
  double hdr_prob = 0.7;      // a header is offered
  double early_prob = 0.0;    // per cycle, the next chunk's pieces stop waiting for its header
  double io_end_prob = 0.3;
  Ready ready = Ready::kRandom;
  double ready_prob = 0.7;
  uint64_t stall_cycles = 0;
  bool serial = false;        // next chunk once the previous one has left
  bool no_bubbles = false;    // m_tvalid high from the first beat to the last
  bool check_timing = false;  // beats due within the latency budget, tready high
  uint64_t hold_pieces = 0;   // cycles with headers only, at the phase start
  int reset_after_beats = -1;
};

struct Stats {
  uint64_t samples = 0;
  uint64_t sum = 0;
  uint64_t min = kNone;
  uint64_t max = 0;
  void add(uint64_t value) {
    samples++;
    sum += value;
    min = std::min(min, value);
    max = std::max(max, value);
  }
};

class Harness {
 public:
  Harness(const char* name, int argc, char** argv) : name_(name) {
    context_ = new VerilatedContext;
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    phase_.name = "start";
    const char* arg = context_->commandArgsPlusMatch("seed=");
    uint64_t seed = 1;
    if (arg && std::strlen(arg) > 6) seed = std::strtoull(arg + 6, nullptr, 10);
    rng_.seed(seed);
    top_ = new Vsj_egress{context_};
    lanes_ = int(sizeof(std::remove_reference_t<decltype(top_->m_tdata)>) / kBlockBytes);
    beat_bytes_ = lanes_ * kBlockBytes;
  }

  ~Harness() {
    top_->final();
    delete top_;
    delete context_;
  }

  int run(const std::vector<Phase>& phases) {
    // Start with rst_n high so that reset sees a falling edge
    top_->clk = 0;
    top_->rst_n = 1;
    top_->seq_eg_valid = 0;
    top_->cts_eg_valid = 0;
    top_->ctx_eg_hdr_valid = 0;
    top_->m_tready = 0;
    top_->eval();
    reset_cycles(3);
    for (const Phase& phase : phases) run_phase(phase);
    std::printf("lanes %d, %llu cycles, %llu beats, %llu pieces, %llu stealing pairs, "
                "%llu held blocks or tails dropped\n",
                lanes_, (unsigned long long)cycle_, (unsigned long long)beats_total_,
                (unsigned long long)pieces_total_, (unsigned long long)steals_,
                (unsigned long long)strays_);
    expect(steals_ > 0 && strays_ > 0, "stealing traffic never reached egress");
    report("idle latency, last piece of a beat to the beat (cycles)", idle_latency_);
    report("piece to the beat with its last byte, one chunk at a time", piece_latency_idle_);
    report("piece to the beat with its last byte, full rate", piece_latency_busy_);
#if VM_COVERAGE
    context_->coveragep()->write();
#endif
    std::printf("PASS %s (%llu checks)\n", name_, (unsigned long long)checks_);
    return 0;
  }

  // Named phases shared by both builds
  static std::vector<Phase> standard_phases();

 private:
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  int below(int limit) { return int(rng_() % uint64_t(limit)); }
  bool chance(double p) { return uniform() < p; }

  [[noreturn]] void fail(const std::string& what) {
    std::printf("FAIL %s: %s (phase %s, cycle %llu)\n", name_, what.c_str(), phase_.name.c_str(),
                (unsigned long long)cycle_);
    std::fflush(stdout);
    std::exit(1);
  }

  void expect(bool ok, const std::string& what) {
    checks_++;
    if (!ok) fail(what);
  }

  void report(const char* label, const Stats& stats) {
    if (stats.samples == 0) {
      std::printf("%s: no samples\n", label);
      return;
    }
    std::printf("%s: min %llu, mean %.2f, max %llu over %llu\n", label,
                (unsigned long long)stats.min, double(stats.sum) / double(stats.samples),
                (unsigned long long)stats.max, (unsigned long long)stats.samples);
  }

  int draw_chunk_bytes();
  void make_chunk();
  void drive();
  void sample();
  void step();
  void reset_cycles(int cycles);
  void clear_model();
  bool phase_done() const;
  void run_phase(const Phase& phase);
  uint64_t arrival(uint64_t piece) const { return arrival_.at(piece); }

  const char* name_;
  VerilatedContext* context_ = nullptr;
  Vsj_egress* top_ = nullptr;
  std::mt19937_64 rng_;
  int lanes_ = 1;
  int beat_bytes_ = 16;
  Phase phase_;
  uint64_t cycle_ = 0;
  uint64_t phase_start_ = 0;
  uint64_t reset_end_ = 0;  // first cycle after the last reset
  uint64_t checks_ = 0;
  uint64_t beats_total_ = 0;
  uint64_t pieces_total_ = 0;

  // Stimulus
  int chunks_made_ = 0;
  std::deque<Chunk> hdr_queue_;  // header not accepted yet
  std::deque<Chunk> sendable_;   // header accepted, pieces left to send
  bool hdr_offered_ = false;
  int credits_ = kEgressDepth;
  bool front_due_ = false;  // small build: C_m goes in the coming cycle
  Piece front_;
  uint64_t steals_ = 0;
  uint64_t strays_ = 0;
  uint64_t pieces_made_ = 0;
  uint64_t last_progress_ = 0;
  bool burst_level_ = true;
  int headers_in_ = 0;   // headers accepted in this phase
  int chunks_out_ = 0;   // chunks whose last beat was accepted, this phase

  // Expected output
  std::deque<Beat> beats_;
  uint64_t beats_made_ = 0;
  uint64_t beats_seen_ = 0;  // global index of beats_.front()
  std::deque<std::pair<uint64_t, int>> frees_;  // cycle and context
  std::vector<uint64_t> arrival_;               // by global piece index
  std::vector<uint64_t> piece_end_beat_;        // by global piece index
  std::deque<uint64_t> waiting_pieces_;         // sent, their last beat not yet out

  // Output tracking
  bool prev_valid_ = false;
  bool prev_ready_ = false;
  std::vector<uint8_t> prev_data_;
  int prev_fields_ = 0;
  bool shown_ = false;
  uint64_t shown_cycle_ = 0;
  uint64_t prev_accept_ = kNone;
  uint64_t last_not_ready_ = 0;
  bool counting_bubbles_ = false;
  uint64_t bubbles_ = 0;
  uint64_t phase_beats_ = 0;
  uint64_t first_beat_ = 0;
  uint64_t last_beat_ = 0;

  Stats idle_latency_;
  Stats piece_latency_idle_;
  Stats piece_latency_busy_;
};

inline int Harness::draw_chunk_bytes() {
  if (phase_.single_piece) return phase_.full_pieces ? kBlockBytes : 1 + below(kBlockBytes);
  int bytes;
  switch (below(6)) {
    case 0: bytes = 1 + below(64); break;
    case 1: bytes = 512; break;
    case 2: bytes = 4096 + below(16); break;
    case 3: bytes = kBlockBytes * (1 + below(256)); break;
    default: bytes = 1 + below(phase_.max_bytes); break;
  }
  bytes = std::min(bytes, phase_.max_bytes);
  if (phase_.full_pieces) bytes = std::max(kBlockBytes, bytes & ~(kBlockBytes - 1));
  return bytes;
}

// Draws a chunk and extends the byte-stream model with its beats: piece bytes
// in order, failed pieces as zeros, cut from byte lane 0 and zero padded.
inline void Harness::make_chunk() {
  Chunk chunk;
  chunk.ctx = below(256);
  chunk.bytes = draw_chunk_bytes();
  chunk.io_end = chance(phase_.io_end_prob);
  int left = chunk.bytes;
  while (left > 0) {
    Piece piece;
    int length = kBlockBytes;
    if (!phase_.full_pieces && chance(phase_.short_prob)) length = 1 + below(kBlockBytes - 1);
    piece.index = pieces_made_++;
    piece.bytes = std::min(length, left);
    piece.fail = chance(phase_.fail_prob);
    piece.ctx = chunk.ctx;
    for (auto& byte : piece.data) byte = uint8_t(rng_());
    left -= piece.bytes;
    piece.last = left == 0;
    chunk.pieces.push_back(piece);
  }

  std::vector<uint8_t> stream;
  std::vector<bool> failed;
  std::vector<uint64_t> owner;
  for (const Piece& piece : chunk.pieces) {
    for (int i = 0; i < piece.bytes; i++) {
      stream.push_back(piece.fail ? 0 : piece.data[i]);
      failed.push_back(piece.fail);
      owner.push_back(piece.index);
    }
  }
  arrival_.resize(pieces_made_, kNone);
  piece_end_beat_.resize(pieces_made_, kNone);
  for (size_t start = 0; start < stream.size(); start += size_t(beat_bytes_)) {
    Beat beat;
    beat.data.assign(size_t(beat_bytes_), 0);
    const size_t end = std::min(stream.size(), start + size_t(beat_bytes_));
    for (size_t i = start; i < end; i++) {
      beat.data[i - start] = stream[i];
      beat.error = beat.error || failed[i];
      piece_end_beat_[owner[i]] = beats_made_;
    }
    beat.last = end == stream.size();
    beat.ctx = chunk.ctx;
    beat.bytes = chunk.bytes;
    beat.io_end = chunk.io_end;
    beat.last_piece = owner[end - 1];
    beats_.push_back(beat);
    beats_made_++;
  }
  hdr_queue_.push_back(chunk);
  chunks_made_++;
}

inline void Harness::drive() {
  const uint64_t phase_cycle = cycle_ - phase_start_;

  // Chunk supply
  if (phase_.serial) {
    if (chunks_made_ < phase_.chunks && beats_.empty()) make_chunk();
  } else {
    while (chunks_made_ < phase_.chunks && hdr_queue_.size() < 2 * kHeaderDepth) make_chunk();
  }

  // A chunk's pieces may go ahead of its header once every earlier chunk's
  // pieces may go, so that they stay in chunk order
  for (Chunk& chunk : hdr_queue_) {
    if (chunk.early) continue;
    if (chance(phase_.early_prob)) {
      chunk.early = true;
      chunk.release = cycle_ + 1;
      sendable_.push_back(chunk);
    }
    break;
  }

  // Header, held until accepted
  if (!hdr_offered_ && !hdr_queue_.empty()) hdr_offered_ = chance(phase_.hdr_prob);
  top_->ctx_eg_hdr_valid = hdr_offered_;
  if (hdr_offered_) {
    const Chunk& chunk = hdr_queue_.front();
    top_->ctx_eg_hdr = (uint32_t(chunk.ctx) << kHdrCtxLsb) |
                       (uint32_t(chunk.bytes) << kHdrBytesLsb) | (chunk.io_end ? 1u : 0u);
  } else {
    top_->ctx_eg_hdr = uint32_t(rng_()) & 0x3fffff;
  }

  // Pieces of chunks whose header went in earlier, within the credits
  uint32_t* words = top_->seq_eg_piece.data();
  for (int bit = 0; bit < lanes_ * kPieceBits; bit += 32) {
    set_bits(words, bit, std::min(32, lanes_ * kPieceBits - bit), rng_());
  }
  uint32_t* front_words = top_->cts_eg_piece.data();
  for (int bit = 0; bit < kFrontBits; bit += 32) {
    set_bits(front_words, bit, std::min(32, kFrontBits - bit), rng_());
  }
  top_->cts_eg_valid = 0;
  int available = 0;
  for (const Chunk& chunk : sendable_) {
    if (chunk.release > cycle_) break;
    available += int(chunk.pieces.size());
    if (available >= lanes_) break;
  }
  int count = 0;
  bool steal = false;
  if (front_due_) {
    // The small build's C_m has its cycle to itself
  } else if (phase_cycle >= phase_.hold_pieces && !chance(phase_.gap_prob)) {
    count = std::min({lanes_, credits_, available});
    if (count > 1 && chance(phase_.partial_prob)) count = 1 + below(count);
    if (count > 0 && credits_ >= 2 && chance(phase_.steal_prob)) {
      // C_{m-1} must be a whole piece with C_m after it in its chunk. In the
      // large build C_m also takes the fail flag of C_{m-1}.
      const Chunk& chunk = sendable_.front();
      const Piece& first = chunk.pieces[0];
      steal = first.bytes == kBlockBytes && !first.last &&
              (lanes_ == 1 || !first.fail || chunk.pieces[1].fail);
      if (steal) count = 1;
    }
  }

  auto take = [&]() {
    Chunk& chunk = sendable_.front();
    const Piece piece = chunk.pieces.front();
    chunk.pieces.pop_front();
    if (chunk.pieces.empty()) sendable_.pop_front();
    credits_--;
    return piece;
  };
  auto arrive = [&](const Piece& piece) {
    arrival_[piece.index] = cycle_;
    waiting_pieces_.push_back(piece.index);
    pieces_total_++;
    last_progress_ = cycle_;
  };
  auto drive_front = [&](const Piece& piece) {
    top_->cts_eg_valid = 1;
    set_bits(front_words, kFrontLastBit, 1, piece.last);
    set_bits(front_words, kFrontFailBit, 1, piece.fail);
    set_bits(front_words, kFrontCtxLsb, 8, uint64_t(piece.ctx));
    set_bits(front_words, kFrontBytesLsb, 5, uint64_t(piece.bytes));
    for (int i = 0; i < kBlockBytes; i++) {
      set_bits(front_words, kFrontDataLsb + 8 * i, 8, piece.fail ? 0 : piece.data[i]);
    }
    arrive(piece);
  };

  if (front_due_) {
    front_due_ = false;
    drive_front(front_);
  }

  int lane = 0;
  if (count == 1 && !steal && lanes_ > 1 && chance(phase_.lane_skip_prob)) {
    lane = 1 + below(lanes_ - 1);
  }
  uint32_t valid = 0;
  for (int sent = 0; sent < count; sent++, lane++) {
    const Piece piece = take();
    const int base = lane * kPieceBits;
    set_bits(words, base + kPieceRecombBit, 1, 0);
    set_bits(words, base + kPieceTailBit, 1, 0);
    set_bits(words, base + kPieceHoldBit, 1, 0);
    set_bits(words, base + kPieceLastBit, 1, piece.last);
    set_bits(words, base + kPieceFailBit, 1, piece.fail);
    set_bits(words, base + kPieceCtxLsb, 8, uint64_t(piece.ctx));
    set_bits(words, base + kPieceBytesLsb, 5, uint64_t(piece.bytes));
    for (int i = 0; i < kBlockBytes; i++) {
      set_bits(words, base + kPieceDataLsb + 8 * i, 8, piece.data[i]);
    }
    valid |= 1u << lane;
    arrive(piece);
  }

  // C_{m-1} carries the tail's byte count and may carry chunk_last, and egress
  // must send it as a whole block that does not end the chunk
  if (steal) {
    set_bits(words, kPieceRecombBit, 1, 1);
    set_bits(words, kPieceBytesLsb, 5, uint64_t(1 + below(kBlockBytes)));
    set_bits(words, kPieceLastBit, 1, uint64_t(rng_() & 1));
    const Piece front = take();
    if (lanes_ > 1) {
      drive_front(front);
    } else {
      front_ = front;
      front_due_ = true;
    }
    steals_++;
  }

  // A held block or a tail on an idle lane must leave no trace
  if (!steal && !top_->cts_eg_valid && chance(phase_.stray_prob)) {
    const int stray = below(lanes_);
    if (!(valid >> stray & 1u)) {
      const int base = stray * kPieceBits;
      const bool hold = rng_() & 1;
      set_bits(words, base + kPieceRecombBit, 1, 0);
      set_bits(words, base + kPieceTailBit, 1, !hold);
      set_bits(words, base + kPieceHoldBit, 1, hold);
      valid |= 1u << stray;
      strays_++;
    }
  }
  top_->seq_eg_valid = valid;

  // Output backpressure
  bool ready = true;
  switch (phase_.ready) {
    case Ready::kAlways: ready = true; break;
    case Ready::kRandom: ready = chance(phase_.ready_prob); break;
    case Ready::kBursty:
      if (chance(0.04)) burst_level_ = !burst_level_;
      ready = burst_level_ ? chance(0.95) : chance(0.05);
      break;
    case Ready::kStallThenHigh: ready = phase_cycle >= phase_.stall_cycles; break;
  }
  top_->m_tready = ready;
}

inline void Harness::sample() {
  const bool valid = top_->m_tvalid;
  const bool ready = top_->m_tready;
  const int fields = (top_->m_tlast ? 1 : 0) | (top_->m_tuser_error ? 2 : 0) |
                     (top_->m_tuser_io_end ? 4 : 0) | (int(top_->m_tuser_ctx) << 3) |
                     (int(top_->m_tuser_bytes) << 11);
  std::vector<uint8_t> data(static_cast<size_t>(beat_bytes_));
  for (int i = 0; i < beat_bytes_; i++) data[size_t(i)] = uint8_t(get_byte(top_->m_tdata.data(), i));

  // Held while stalled
  if (prev_valid_ && !prev_ready_) {
    expect(valid, "m_tvalid dropped while stalled");
    expect(data == prev_data_ && fields == prev_fields_, "beat changed while stalled");
  }
  if (!ready) last_not_ready_ = cycle_;

  // Header handshake
  if (top_->ctx_eg_hdr_valid && top_->eg_ctx_hdr_ready) {
    Chunk chunk = hdr_queue_.front();
    hdr_queue_.pop_front();
    if (!chunk.early) {
      chunk.release = cycle_ + 1;
      sendable_.push_back(chunk);
    }
    hdr_offered_ = false;
    headers_in_++;
    last_progress_ = cycle_;
  }
  expect(headers_in_ - chunks_out_ <= kHeaderDepth + 2, "header accepted into a full queue");
  if (!top_->eg_ctx_hdr_ready && cycle_ > reset_end_) {
    expect(headers_in_ - chunks_out_ >= kHeaderDepth, "header port closed with room");
  }

  // Beats
  if (valid) {
    expect(!beats_.empty(), "beat with none expected");
    if (!shown_) {
      shown_ = true;
      shown_cycle_ = cycle_;
    }
  }
  if (valid && ready) {
    const Beat& beat = beats_.front();
    const uint64_t index = beats_seen_;
    char where[96];
    std::snprintf(where, sizeof where, " in beat %llu (chunk ctx %d, %d bytes)",
                  (unsigned long long)index, beat.ctx, beat.bytes);
    for (int i = 0; i < beat_bytes_; i++) {
      if (data[size_t(i)] != beat.data[size_t(i)]) {
        char text[64];
        std::snprintf(text, sizeof text, "byte %d is %02x, expected %02x", i, data[size_t(i)],
                      beat.data[size_t(i)]);
        fail(text + std::string(where));
      }
    }
    checks_++;
    expect(bool(top_->m_tlast) == beat.last, "m_tlast" + std::string(where));
    expect(bool(top_->m_tuser_error) == beat.error, "m_tuser_error" + std::string(where));
    expect(int(top_->m_tuser_ctx) == beat.ctx, "m_tuser_ctx" + std::string(where));
    expect(int(top_->m_tuser_bytes) == beat.bytes, "m_tuser_bytes" + std::string(where));
    expect(bool(top_->m_tuser_io_end) == beat.io_end, "m_tuser_io_end" + std::string(where));

    // Timing with tready high: a beat shows within the budget of its last
    // piece, or right after the previous beat
    const uint64_t complete = arrival(beat.last_piece);
    if (phase_.check_timing && last_not_ready_ < complete &&
        (prev_accept_ == kNone || last_not_ready_ < prev_accept_)) {
      uint64_t bound = complete + kLatencyBudget;
      if (prev_accept_ != kNone) bound = std::max(bound, prev_accept_ + 1);
      char text[128];
      std::snprintf(text, sizeof text, "beat %llu shown at %llu, due by %llu (last piece at %llu)",
                    (unsigned long long)index, (unsigned long long)shown_cycle_,
                    (unsigned long long)bound, (unsigned long long)complete);
      expect(shown_cycle_ <= bound, text);
      if (prev_accept_ == kNone || prev_accept_ + 1 < shown_cycle_) {
        idle_latency_.add(shown_cycle_ - complete);
      }
    }
    while (!waiting_pieces_.empty() && piece_end_beat_[waiting_pieces_.front()] == index) {
      const uint64_t piece = waiting_pieces_.front();
      if (phase_.check_timing && last_not_ready_ < arrival(piece)) {
        (phase_.serial ? piece_latency_idle_ : piece_latency_busy_).add(shown_cycle_ - arrival(piece));
      }
      waiting_pieces_.pop_front();
    }

    if (beat.last) {
      chunks_out_++;
      if (beat.io_end) frees_.push_back({cycle_ + 1, beat.ctx});
    }
    if (phase_beats_ == 0) first_beat_ = cycle_;
    last_beat_ = cycle_;
    phase_beats_++;
    beats_total_++;
    beats_.pop_front();
    beats_seen_++;
    shown_ = false;
    prev_accept_ = cycle_;
    last_progress_ = cycle_;
    if (phase_.no_bubbles && cycle_ >= phase_start_ + phase_.stall_cycles) counting_bubbles_ = true;
  } else if (!valid && counting_bubbles_ && !beats_.empty()) {
    bubbles_++;
  }

  // Credits
  credits_ += int(top_->eg_seq_credit);
  expect(credits_ <= kEgressDepth, "more credits returned than pieces sent");

  // Context free
  if (top_->eg_ctx_free_valid) {
    expect(!frees_.empty() && frees_.front().first == cycle_, "unexpected context free");
    expect(int(top_->eg_ctx_free_ctx) == frees_.front().second, "wrong context freed");
    frees_.pop_front();
  } else {
    expect(frees_.empty() || frees_.front().first != cycle_, "missing context free");
  }

  prev_valid_ = valid;
  prev_ready_ = ready;
  prev_data_ = data;
  prev_fields_ = fields;
}

inline void Harness::step() {
  top_->clk = 0;
  drive();
  top_->eval();
  if (context_->gotError()) fail("assertion failed");
  sample();
  top_->clk = 1;
  top_->eval();
  if (context_->gotError()) fail("assertion failed");
  cycle_++;
  if (cycle_ - last_progress_ > kWatchdog) fail("no progress");
}

// Reset with random inputs. The ports must stay closed throughout.
inline void Harness::reset_cycles(int cycles) {
  top_->rst_n = 0;
  for (int i = 0; i < cycles; i++) {
    top_->clk = 0;
    top_->seq_eg_valid = 0;
    top_->cts_eg_valid = 0;
    top_->ctx_eg_hdr_valid = rng_() & 1;
    top_->ctx_eg_hdr = uint32_t(rng_()) & 0x3fffff;
    top_->m_tready = rng_() & 1;
    top_->eval();
    expect(!top_->m_tvalid, "m_tvalid in reset");
    expect(!top_->eg_ctx_hdr_ready, "header ready in reset");
    expect(top_->eg_seq_credit == 0, "credit in reset");
    expect(!top_->eg_ctx_free_valid, "context free in reset");
    top_->clk = 1;
    top_->eval();
    cycle_++;
  }
  top_->clk = 0;
  top_->rst_n = 1;
  top_->ctx_eg_hdr_valid = 0;
  top_->eval();
  clear_model();
  reset_end_ = cycle_;
  last_progress_ = cycle_;
}

inline void Harness::clear_model() {
  hdr_queue_.clear();
  sendable_.clear();
  hdr_offered_ = false;
  credits_ = kEgressDepth;
  front_due_ = false;
  beats_.clear();
  beats_seen_ = beats_made_;
  frees_.clear();
  waiting_pieces_.clear();
  prev_valid_ = false;
  prev_ready_ = false;
  shown_ = false;
  prev_accept_ = kNone;
  headers_in_ = 0;
  chunks_out_ = 0;
}

inline bool Harness::phase_done() const {
  return chunks_made_ == phase_.chunks && hdr_queue_.empty() && sendable_.empty() &&
         beats_.empty() && frees_.empty();
}

inline void Harness::run_phase(const Phase& phase) {
  phase_ = phase;
  phase_start_ = cycle_;
  chunks_made_ = 0;
  headers_in_ = 0;
  chunks_out_ = 0;
  phase_beats_ = 0;
  bubbles_ = 0;
  counting_bubbles_ = false;
  prev_accept_ = kNone;
  last_progress_ = cycle_;
  bool reset_done = false;

  while (!phase_done()) {
    step();
    if (phase_.hold_pieces && cycle_ == phase_start_ + phase_.hold_pieces) {
      expect(headers_in_ == kHeaderDepth && !top_->eg_ctx_hdr_ready,
             "header queue did not fill to " + std::to_string(kHeaderDepth));
    }
    if (!reset_done && phase_.reset_after_beats >= 0 &&
        phase_beats_ >= uint64_t(phase_.reset_after_beats)) {
      reset_done = true;
      reset_cycles(2 + below(3));
      // Traffic resumes with a header offered in the first cycle after reset
      chunks_made_ = std::min(chunks_made_, phase_.chunks / 2);
      make_chunk();
      hdr_offered_ = true;
    }
  }

  // Drain: every credit comes back and nothing else leaves
  for (int i = 0; i < 8; i++) {
    step();
    expect(!top_->m_tvalid, "beat after the phase drained");
  }
  expect(credits_ == kEgressDepth, "credits not all returned: " + std::to_string(credits_));
  if (phase_.no_bubbles) {
    expect(bubbles_ == 0, "output bubbles at full rate: " + std::to_string(bubbles_));
    std::printf("phase %s: %llu beats in %llu cycles, %llu bubbles\n", phase_.name.c_str(),
                (unsigned long long)phase_beats_, (unsigned long long)(last_beat_ - first_beat_ + 1),
                (unsigned long long)bubbles_);
  } else {
    std::printf("phase %s: %llu beats, %llu cycles\n", phase_.name.c_str(),
                (unsigned long long)phase_beats_, (unsigned long long)(cycle_ - phase_start_));
  }
}

inline std::vector<Phase> Harness::standard_phases() {
  std::vector<Phase> phases;

  Phase latency;
  latency.name = "idle_latency";
  latency.chunks = 400;
  latency.max_bytes = 96;
  latency.short_prob = 0.2;
  latency.gap_prob = 0.0;
  latency.partial_prob = 0.2;
  latency.hdr_prob = 1.0;
  latency.ready = Ready::kAlways;
  latency.serial = true;
  latency.check_timing = true;
  phases.push_back(latency);

  Phase single = latency;
  single.name = "single_pieces";
  single.single_piece = true;
  phases.push_back(single);

  Phase full;
  full.name = "full_rate";
  full.chunks = 300;
  full.full_pieces = true;
  full.gap_prob = 0.0;
  full.partial_prob = 0.0;
  full.lane_skip_prob = 0.0;
  full.hdr_prob = 1.0;
  full.ready = Ready::kAlways;
  full.no_bubbles = true;
  full.check_timing = true;
  phases.push_back(full);

  Phase small = full;
  small.name = "full_rate_small_chunks";
  small.max_bytes = 64;
  phases.push_back(small);

  Phase stall = full;
  stall.name = "stall_then_full_rate";
  stall.ready = Ready::kStallThenHigh;
  stall.stall_cycles = 200;
  phases.push_back(stall);

  Phase fill;
  fill.name = "header_queue_full";
  fill.chunks = 40;
  fill.max_bytes = 200;
  fill.hdr_prob = 1.0;
  fill.hold_pieces = 100;
  phases.push_back(fill);

  Phase random;
  random.name = "random";
  random.chunks = 1500;
  random.steal_prob = 0.1;
  random.stray_prob = 0.1;
  phases.push_back(random);

  Phase bursty;
  bursty.name = "bursty";
  bursty.chunks = 800;
  bursty.short_prob = 0.3;
  bursty.fail_prob = 0.3;
  bursty.gap_prob = 0.05;
  bursty.ready = Ready::kBursty;
  bursty.steal_prob = 0.2;
  bursty.stray_prob = 0.2;
  phases.push_back(bursty);

  Phase shorts;
  shorts.name = "short_pieces";
  shorts.chunks = 600;
  shorts.max_bytes = 300;
  shorts.short_prob = 0.8;
  shorts.ready_prob = 0.9;
  phases.push_back(shorts);

  Phase early = random;
  early.name = "pieces_before_headers";
  early.chunks = 800;
  early.max_bytes = 200;
  early.hdr_prob = 0.05;
  early.early_prob = 0.5;
  phases.push_back(early);

  Phase reset = random;
  reset.name = "reset_mid_traffic";
  reset.chunks = 300;
  reset.ready_prob = 0.3;
  reset.reset_after_beats = 500;
  phases.push_back(reset);

  Phase after = random;
  after.name = "after_reset";
  after.chunks = 300;
  phases.push_back(after);

  return phases;
}

}  // namespace egress_tb
