// Stealing unit test against a model of the stealing rule, for either lane count
#pragma once

#include <verilated.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "Vtb_cts.h"
#include "sj_port_bits.h"
#include "sj_unit_clock.h"

namespace cts_tb {

using Block = std::array<uint8_t, 16>;

using sj_port::get_bits;
using sj_port::set_bits;

template <typename T>
void set_block(T& sig, int lsb, const Block& block) {
  sj_port::set_bytes(sig, lsb, block.data(), 16);
}

template <typename T>
Block get_block(const T& sig, int lsb) {
  Block block{};
  sj_port::get_bytes(sig, lsb, block.data(), 16);
  return block;
}

enum class Kind { kNormal, kHold, kTail, kRecomb };

struct Piece {
  Kind kind = Kind::kNormal;
  Block data{};
  int bytes = 16;
  int ctx = 0;
  bool fail = false;
  bool chunk_last = false;
};

struct Out {
  Block data{};
  int bytes = 16;
  int ctx = 0;
  bool fail = false;
  bool chunk_last = false;
  bool operator==(const Out& other) const {
    return data == other.data && bytes == other.bytes && ctx == other.ctx && fail == other.fail &&
           chunk_last == other.chunk_last;
  }
};

struct Held {
  bool valid = false;
  Block data{};
  bool fail = false;
};

// The pair whose tail has been sent and whose C_m has not left yet
struct Pair {
  bool active = false;
  long tail_cycle = 0;
  bool offer_seen = false;
  bool taken = false;
  long taken_cycle = 0;
  int delay = 0;
  Block offer{};
  bool offer_fail = false;
  Out front;
};

struct Phase {
  const char* name;
  long cycles;
  int idle;         // chance in 100 of an empty cycle
  int hold;         // chance in 100 that a group ends with a held block
  int tail;         // chance in 100 of a tail when none is out
  int ready;        // chance in 100 that the sequencer takes an offer
  int delay;        // largest wait from take to the recombined piece
  int contexts;     // contexts in use
};

class Harness {
 public:
  Harness(const char* name, int lanes, int num_ctx, int argc, char** argv)
      : name_(name), lanes_(lanes), num_ctx_(num_ctx), rng_(1) {
    Verilated::commandArgs(argc, argv);
    held_.resize(static_cast<size_t>(num_ctx_));
    dropped_.assign(static_cast<size_t>(num_ctx_), false);
  }

  int run() {
    VerilatedContext* context = sj_unit::report_assertions();
    const Phase phases[] = {
        {"dense", 40000, 0, 30, 40, 60, 4, 16},
        {"many held", 40000, 10, 60, 5, 50, 30, 256},
        {"slow sequencer", 30000, 30, 30, 30, 10, 40, 64},
        {"few contexts", 30000, 5, 40, 60, 90, 0, 3},
    };
    sj_unit::power_up(top_);
    reset(3);
    for (const Phase& phase : phases) {
      phase_ = phase;
      for (long i = 0; i < phase.cycles; i++) {
        if (i == phase.cycles / 2) reset(1 + pick(3));
        if (!step()) return report_fail(context);
      }
    }

    // Drain the pair still out, then nothing may remain
    phase_ = {"drain", 0, 100, 0, 0, 100, 0, 1};
    for (int i = 0; i < 200 && pair_.active; i++)
      if (!step()) return report_fail(context);
    if (pair_.active) return fail("a stealing pair never finished");

    std::printf(
        "  lanes %d: %ld pieces passed, %ld held blocks, %ld tails (%ld beside their held block, "
        "%ld in the cycle after it, %ld after a reset dropped the block), %ld failed pairs, "
        "%ld offers waited, most contexts holding at once %d\n",
        lanes_, stat_normal_, stat_hold_, stat_tail_, stat_same_cycle_, stat_next_cycle_,
        stat_dropped_, stat_failed_pairs_, stat_offer_waits_, stat_most_held_);
    if (stat_same_cycle_ == 0 && lanes_ > 1) return fail("no tail beside its held block");
    if (stat_next_cycle_ == 0 || stat_dropped_ == 0 || stat_failed_pairs_ == 0)
      return fail("a stealing case was never reached");
    std::printf("PASS %s (%llu checks)\n", name_, static_cast<unsigned long long>(checks_));
    return 0;
  }

 private:
  int pick(int count) { return static_cast<int>(rng_() % static_cast<uint64_t>(count)); }
  bool coin(int percent) { return pick(100) < percent; }
  Block random_block() {
    Block block;
    for (auto& byte : block) byte = static_cast<uint8_t>(rng_());
    return block;
  }

  int report_fail(VerilatedContext* context) {
    if (context->gotError() && error_.empty()) error_ = "assertion failed";
    std::printf("FAIL %s: cycle %ld: %s\n", name_, cycle_, error_.c_str());
    return 1;
  }

  bool fail(const std::string& what) {
    error_ = what;
    return false;
  }

  void clear_inputs() {
    top_.in_valid = 0;
    top_.in_hold = 0;
    top_.in_tail = 0;
    top_.in_recomb = 0;
    top_.recomb_ready = 0;
  }

  // Reset drops every held block and the pair that is out
  void reset(int cycles) {
    for (int c = 0; c < num_ctx_; c++) {
      if (held_[static_cast<size_t>(c)].valid) dropped_[static_cast<size_t>(c)] = true;
      held_[static_cast<size_t>(c)] = Held{};
    }
    pair_ = Pair{};
    front_due_ = false;
    credit_due_ = false;
    clear_inputs();
    top_.rst_n = 0;
    for (int i = 0; i < cycles; i++) {
      sj_unit::clock_low(top_);
      if (top_.recomb_valid || top_.eg_valid || top_.credit) {
        std::printf("FAIL %s: an output is valid in reset\n", name_);
        std::exit(1);
      }
      sj_unit::clock_high(top_);
      cycle_++;
    }
    top_.rst_n = 1;
  }

  Piece normal_piece() {
    Piece piece;
    piece.ctx = pick(256);
    piece.bytes = coin(85) ? 16 : 1 + pick(15);
    piece.fail = coin(10);
    piece.data = piece.fail ? Block{} : random_block();
    piece.chunk_last = coin(20);
    return piece;
  }

  int free_ctx() {
    for (int attempt = 0; attempt < 8; attempt++) {
      int ctx = pick(std::min(phase_.contexts, num_ctx_));
      if (!held_[static_cast<size_t>(ctx)].valid && !(pair_.active && pair_.front.ctx == ctx))
        return ctx;
    }
    return -1;
  }

  Piece hold_piece(int ctx) {
    Piece piece;
    piece.kind = Kind::kHold;
    piece.ctx = ctx;
    piece.fail = coin(8);
    piece.data = piece.fail ? Block{} : random_block();
    return piece;
  }

  Piece tail_piece(int ctx) {
    Piece piece;
    piece.kind = Kind::kTail;
    piece.ctx = ctx;
    piece.bytes = 1 + pick(15);
    piece.fail = coin(6);
    piece.data = piece.fail ? Block{} : random_block();
    piece.chunk_last = coin(60);
    return piece;
  }

  // A tail for a context with a held block, now and then the one parked
  // last cycle, or one whose block a reset dropped
  int tail_ctx() {
    if (last_hold_ctx_ >= 0 && last_hold_cycle_ == cycle_ - 1 && coin(30)) return last_hold_ctx_;
    if (coin(10)) {
      for (int attempt = 0; attempt < 8; attempt++) {
        int ctx = pick(num_ctx_);
        if (dropped_[static_cast<size_t>(ctx)] && !held_[static_cast<size_t>(ctx)].valid)
          return ctx;
      }
    }
    for (int attempt = 0; attempt < 16; attempt++) {
      int ctx = pick(std::min(phase_.contexts, num_ctx_));
      if (held_[static_cast<size_t>(ctx)].valid) return ctx;
    }
    return -1;
  }

  // Pieces of this cycle, as the sequencer may send them
  std::vector<Piece> choose() {
    std::vector<Piece> pieces;
    if (front_due_) return pieces;
    if (pair_.taken && cycle_ >= pair_.taken_cycle + 1 + pair_.delay && coin(70)) {
      Piece piece;
      piece.kind = Kind::kRecomb;
      piece.ctx = pair_.front.ctx;
      piece.fail = pair_.offer_fail || coin(10);
      piece.data = piece.fail ? Block{} : random_block();
      pieces.push_back(piece);
      return pieces;
    }
    if (coin(phase_.idle)) return pieces;
    if (!pair_.active && coin(phase_.tail)) {
      if (lanes_ > 1 && coin(30)) {
        int ctx = free_ctx();
        if (ctx >= 0) {
          pieces.push_back(hold_piece(ctx));
          pieces.push_back(tail_piece(ctx));
          return pieces;
        }
      }
      int ctx = tail_ctx();
      if (ctx >= 0) {
        pieces.push_back(tail_piece(ctx));
        return pieces;
      }
    }
    int count = 1 + pick(lanes_);
    for (int l = 0; l < count; l++) {
      if (l == count - 1 && coin(phase_.hold)) {
        int ctx = free_ctx();
        if (ctx >= 0) {
          pieces.push_back(hold_piece(ctx));
          break;
        }
      }
      pieces.push_back(normal_piece());
    }
    return pieces;
  }

  void drive(const std::vector<Piece>& pieces) {
    clear_inputs();
    for (size_t l = 0; l < pieces.size(); l++) {
      const Piece& piece = pieces[l];
      int lane = static_cast<int>(l);
      set_bits(top_.in_valid, lane, 1, 1);
      set_block(top_.in_data, 128 * lane, piece.data);
      set_bits(top_.in_bytes, 5 * lane, 5, piece.bytes);
      set_bits(top_.in_ctx, 8 * lane, 8, piece.ctx);
      set_bits(top_.in_fail, lane, 1, piece.fail);
      set_bits(top_.in_chunk_last, lane, 1, piece.chunk_last);
      set_bits(top_.in_hold, lane, 1, piece.kind == Kind::kHold);
      set_bits(top_.in_tail, lane, 1, piece.kind == Kind::kTail);
      set_bits(top_.in_recomb, lane, 1, piece.kind == Kind::kRecomb);
    }
  }

  Out front_out(bool fail) const {
    Out out = pair_.front;
    out.fail = fail;
    if (fail) out.data = Block{};
    return out;
  }

  bool step() {
    std::vector<Piece> pieces = choose();
    drive(pieces);

    // Expected egress and credit of this cycle, from the model. A held
    // block's credit comes back in the cycle after it is parked.
    std::vector<Out> expect;
    bool expect_credit = credit_due_;
    bool parked = false;
    bool recomb_fail = false;
    bool recomb_sent = false;
    if (front_due_) {
      expect.push_back(front_out(front_fail_));
    }
    for (const Piece& piece : pieces) {
      if (piece.kind == Kind::kNormal) {
        expect.push_back({piece.data, piece.bytes, piece.ctx, piece.fail, piece.chunk_last});
        stat_normal_++;
      } else if (piece.kind == Kind::kHold) {
        parked = true;
      } else if (piece.kind == Kind::kRecomb) {
        expect.push_back({piece.data, 16, piece.ctx, piece.fail, false});
        recomb_fail = piece.fail;
        recomb_sent = true;
        if (lanes_ > 1) expect.push_back(front_out(piece.fail));
      }
    }

    sj_unit::clock_low(top_);

    // The offer, and the sequencer's answer to it
    bool valid = top_.recomb_valid;
    if (valid) {
      if (!pair_.active || pair_.taken) return fail("offer without a tail waiting for it");
      Block block = get_block(top_.recomb_block, 0);
      bool offer_fail = top_.recomb_fail;
      if (block != pair_.offer || offer_fail != pair_.offer_fail)
        return fail(pair_.offer_seen ? "offer changed while waiting" : "offer differs from the model");
      pair_.offer_seen = true;
      checks_++;
      if (coin(phase_.ready)) {
        top_.recomb_ready = 1;
        top_.eval();
      } else {
        stat_offer_waits_++;
      }
    } else if (pair_.active && !pair_.taken && cycle_ > pair_.tail_cycle + 3) {
      return fail("no offer three cycles after the tail");
    }

    // Egress, lane by lane, and the credit
    for (int lane = 0; lane < 2; lane++) {
      bool got = get_bits(top_.eg_valid, lane, 1);
      bool want = lane < static_cast<int>(expect.size());
      if (got != want) {
        char text[80];
        std::snprintf(text, sizeof text, "egress lane %d valid %d, expected %d", lane, got, want);
        return fail(text);
      }
      if (!got) continue;
      Out out;
      out.data = get_block(top_.eg_data, 128 * lane);
      out.bytes = static_cast<int>(get_bits(top_.eg_bytes, 5 * lane, 5));
      out.ctx = static_cast<int>(get_bits(top_.eg_ctx, 8 * lane, 8));
      out.fail = get_bits(top_.eg_fail, lane, 1);
      out.chunk_last = get_bits(top_.eg_chunk_last, lane, 1);
      const Out& want_out = expect[static_cast<size_t>(lane)];
      if (!(out == want_out)) {
        char text[200];
        std::snprintf(text, sizeof text,
                      "egress lane %d: ctx %d bytes %d fail %d last %d, expected ctx %d bytes %d "
                      "fail %d last %d%s",
                      lane, out.ctx, out.bytes, out.fail, out.chunk_last, want_out.ctx,
                      want_out.bytes, want_out.fail, want_out.chunk_last,
                      out.data == want_out.data ? "" : ", data differs");
        return fail(text);
      }
      checks_++;
    }
    if (static_cast<bool>(top_.credit) != expect_credit) return fail("credit does not match a held block");
    checks_++;

    bool taken = valid && top_.recomb_ready;
    if (!sj_unit::clock_high(top_)) return fail("assertion failed");

    // Model update after the edge
    credit_due_ = parked;
    if (taken) {
      pair_.taken = true;
      pair_.taken_cycle = cycle_;
      pair_.delay = pick(phase_.delay + 1);
    }
    if (front_due_) {
      front_due_ = false;
      pair_ = Pair{};
    }
    for (const Piece& piece : pieces) {
      if (piece.kind == Kind::kHold) {
        held_[static_cast<size_t>(piece.ctx)] = {true, piece.data, piece.fail};
        dropped_[static_cast<size_t>(piece.ctx)] = false;
        last_hold_ctx_ = piece.ctx;
        last_hold_cycle_ = cycle_;
        stat_hold_++;
      } else if (piece.kind == Kind::kTail) {
        Held& held = held_[static_cast<size_t>(piece.ctx)];
        stat_tail_++;
        if (pieces.size() > 1) stat_same_cycle_++;
        else if (last_hold_ctx_ == piece.ctx && last_hold_cycle_ == cycle_ - 1) stat_next_cycle_++;
        if (!held.valid) stat_dropped_++;
        pair_ = Pair{};
        pair_.active = true;
        pair_.tail_cycle = cycle_;
        pair_.offer_fail = !held.valid || held.fail || piece.fail;
        for (int i = 0; i < 16; i++) {
          size_t b = static_cast<size_t>(i);
          if (i < piece.bytes) {
            pair_.offer[b] = piece.data[b];
            pair_.front.data[b] = held.data[b];
          } else {
            pair_.offer[b] = held.data[b];
          }
        }
        if (pair_.offer_fail) pair_.offer = Block{};
        pair_.front.bytes = piece.bytes;
        pair_.front.ctx = piece.ctx;
        pair_.front.chunk_last = piece.chunk_last;
        held = Held{};
        dropped_[static_cast<size_t>(piece.ctx)] = false;
      }
    }
    if (recomb_sent) {
      stat_failed_pairs_ += recomb_fail;
      if (lanes_ > 1) {
        pair_ = Pair{};
      } else {
        front_due_ = true;
        front_fail_ = recomb_fail;
      }
    }
    int holding = 0;
    for (const Held& held : held_) holding += held.valid;
    stat_most_held_ = std::max(stat_most_held_, holding);
    cycle_++;
    return true;
  }

  const char* name_;
  const int lanes_;
  const int num_ctx_;
  std::mt19937_64 rng_;
  Vtb_cts top_;
  Phase phase_{"", 0, 0, 0, 0, 0, 0, 1};
  std::vector<Held> held_;
  std::vector<bool> dropped_;
  Pair pair_;
  bool front_due_ = false;
  bool front_fail_ = false;
  bool credit_due_ = false;
  int last_hold_ctx_ = -1;
  long last_hold_cycle_ = -10;
  long cycle_ = 0;
  std::string error_;
  uint64_t checks_ = 0;

  long stat_normal_ = 0;
  long stat_hold_ = 0;
  long stat_tail_ = 0;
  long stat_same_cycle_ = 0;
  long stat_next_cycle_ = 0;
  long stat_dropped_ = 0;
  long stat_failed_pairs_ = 0;
  long stat_offer_waits_ = 0;
  int stat_most_held_ = 0;
};

}  // namespace cts_tb
