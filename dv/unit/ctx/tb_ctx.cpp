// Verilator harness for sj_ctx
#include <verilated.h>

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vtb_ctx.h"
#include "ctx_model.h"

using namespace ctxtb;

namespace {

// Packed struct layouts, widths listed from the most significant field
struct Layout {
  std::vector<int> lsb;
  std::vector<int> width;
  int total = 0;
  Layout(std::initializer_list<int> widths) {
    for (int w : widths) total += w;
    int top = total;
    for (int w : widths) {
      top -= w;
      lsb.push_back(top);
      width.push_back(w);
    }
  }
};

const Layout kDesc{8, 5, 1, 64, 20, 32};
const Layout kEntry{1, 1, 1, 8, 4, 6, 25, 64, 64, 16};
const Layout kHdr{8, 13, 1};
const Layout kSeg{8, 1, 1, 4, 13, 1, 1, 1, 1, 1, 1, 1, 64, 1, 1};
const Layout kEg{8, 13, 1};
const Layout kTwk{1, 1, 8, 5, 16, 64, 20, 1};
const Layout kErr{8, 5};

// Earliest descriptor handshake after desc_valid, whole-block and tailed units
constexpr long kIntakeCycles = 5;
constexpr long kIntakeTailedCycles = 39;
// Cycles from a stealing chunk's first segment until the port shows a header
constexpr long kLateHeaderCycles = 10;

u64 get_bits(const uint32_t* w, int lsb, int width) {
  u64 v = 0;
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    if ((w[b / 32] >> (b % 32)) & 1u) v |= 1ull << i;
  }
  return v;
}

void set_bits(uint32_t* w, int lsb, int width, u64 v) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    uint32_t m = 1u << (b % 32);
    if ((v >> i) & 1ull) {
      w[b / 32] |= m;
    } else {
      w[b / 32] &= ~m;
    }
  }
}

u64 field(const uint32_t* w, const Layout& l, int base, int f) {
  return get_bits(w, base + l.lsb[f], l.width[f]);
}

void put(uint32_t* w, const Layout& l, int base, int f, u64 v) {
  set_bits(w, base + l.lsb[f], l.width[f], v);
}

struct Failure {
  std::string what;
};

[[noreturn]] void fail(const std::string& what) { throw Failure{what}; }

std::string fmt(const char* f, ...) __attribute__((format(printf, 1, 2)));
std::string fmt(const char* f, ...) {
  char buf[512];
  va_list ap;
  va_start(ap, f);
  vsnprintf(buf, sizeof buf, f, ap);
  va_end(ap);
  return buf;
}

std::string show(const Seg& s) {
  return fmt("seg{ctx %u first %d last %d open %u bytes %u flush %d hold %d tail %d out %d lp %d"
             " ub %d tq %d unit %016" PRIx64 " fail %d idle %d}",
             s.ctx, s.chunk_first, s.chunk_last, s.open_bytes, s.seg_bytes, s.flush, s.hold, s.tail,
             s.out_last, s.last_piece, s.unit_begin, s.tq_pop, s.unit, s.fail, s.idle);
}
std::string show(const EgHdr& e) {
  return fmt("eg{ctx %u bytes %u io_end %d}", e.ctx, e.bytes, e.io_end);
}
std::string show(const TwkReq& t) {
  return fmt("twk{first %d dir %u ctx %u ns %u epoch %u unit %016" PRIx64 " block %u fail %d}",
             t.first, t.dir, t.ctx, t.ns, t.epoch, t.unit, t.block, t.fail);
}
std::string show(const ErrRpt& e) { return fmt("err{ctx %u code %u}", e.ctx, e.code); }
std::string show(const RefuseRpt& r) { return fmt("refuse{ctx %u cause %u}", r.ctx, r.cause); }

// Traffic settings of one test phase
struct Phase {
  std::string name;
  int descriptors = 100;
  double p_desc = 0.2;
  double p_hdr = 0.7;
  double p_seg_ready = 0.8;
  double p_eg_ready = 0.8;
  double p_twk_ready[3] = {0.8, 0.8, 0.8};
  int setup_min = 1;
  int setup_max = 40;
  int free_min = 1;
  int free_max = 30;
  // Descriptor mix
  double p_refuse = 0.1;
  double p_fail = 0.15;
  std::vector<unsigned> ns_choice = {0, 1, 2, 3, 7};
  unsigned max_blocks = 256;
  // Chunk mix
  int chunk_mode = 0;  // 0 random, 1 mostly 4096, 2 block multiples, 3 short middle chunks
  double p_overrun = 0.05;
  double p_bad = 0.02;
  double p_extra = 0.05;
  double p_idle = 0.03;
  double p_wrong_dir = 0.03;
  double p_high_ctx = 0.01;
  bool immediate = false;
  bool reset_midway = false;
  bool measure = false;
  bool hold_chunks = false;  // chunks wait until every descriptor is set up
  int max_desc_wait = 0;     // cycles from showing a descriptor to its handshake
  unsigned ctx_limit = 0;  // 0 means every context
  // Share of healthy descriptors that start inside their first unit
  double p_jump = 0.4;
  // Descriptors jump_from to jump_from + jump_count - 1 of the phase start
  // near the end of a 16 MiB unit of namespace jump_ns
  int jump_from = -1;
  int jump_count = 0;
  unsigned jump_ns = 7;
  // Unit sizes that replace table entries for the phase
  std::vector<std::pair<unsigned, uint32_t>> unit_sizes;
  // First tweaks come back in order with the tweak generator's timing, and
  // at most four are outstanding
  bool generator_timing = false;
};

// Every ready held high and no faulty descriptors or chunks
Phase saturated_phase(const char* name, int descriptors, std::vector<unsigned> ns_choice,
                      unsigned max_blocks, int chunk_mode) {
  Phase p;
  p.name = name;
  p.descriptors = descriptors;
  p.p_desc = 1.0;
  p.p_hdr = 1.0;
  p.p_seg_ready = 1.0;
  p.p_eg_ready = 1.0;
  for (double& r : p.p_twk_ready) r = 1.0;
  p.ns_choice = std::move(ns_choice);
  p.max_blocks = max_blocks;
  p.chunk_mode = chunk_mode;
  p.p_refuse = 0;
  p.p_fail = 0;
  p.p_overrun = 0;
  p.p_bad = 0;
  p.p_idle = 0;
  p.p_wrong_dir = 0;
  p.p_high_ctx = 0;
  return p;
}

// Tweak generator timing: cycles from the grant to the first-tweak queue head,
// first tweaks outstanding at most, and the jump
constexpr long kFirstHead = 36;
constexpr long kFirstLimit = 4;
long jump_cycles(uint32_t block) { return 3 + 5 * __builtin_popcount(block); }

struct CtxState {
  int dir = -1;            // direction of the chunks still to send
  std::deque<ChunkHdr> chunks;
  int inflight = 0;        // headers shown but not yet planned
  bool desc_shown = false;
};

struct Pending {
  unsigned ctx;
  long due;
};

// Cases the run must have produced at least once
enum Cover {
  kCovRefuseBusy,
  kCovRefuseZero,
  kCovRefuseCtxId,
  kCovErrNsDisabled,
  kCovErrBlockRange,
  kCovErrUnitRange,
  kCovErrUnaligned,
  kCovErrIdleChunk,
  kCovErrWrongDir,
  kCovErrOverrun,
  kCovErrUnitWrap,
  kCovIdleSeg,
  kCovFailSeg,
  kCovTqPop,
  kCovFirstUnitBegin,
  kCovMultiSeg,
  kCovOpenBytes,
  kCovShortFlush,
  kCovFold,
  kCovWrapTail,
  kCovNoEgHeader,
  kCovBadChunk,
  kCovHighCtx,
  kCovHeldPending,
  kCovHeaderNextCycle,
  kCovSameCtxBackToBack,
  kCovXyx,
  kCovResetInFlight,
  kCovFreeRace,
  kCovJumpStart,
  kCovJumpLastBlock,
  kCovJumpTop,
  kCovJumpUnitEnd,
  kCovErrStealSplit,
  kCovHold,
  kCovTailSeg,
  kCovHoldAndTail,
  kCovTailOwnChunk,
  kCovTailSplit,
  kCovChunkEndsAtHeld,
  kCovHeldOnlyLast,
  kCovCarryOnly,
  kCovOverrunHeld,
  kCovStartAtHeld,
  kCovStartMidEndTail,
  kCovSplitStart,
  kCovSplitAfterHeld,
  kCovSplitInTail,
  kCovUnalignedTail,
  kCovBlockTail,
  kCovLateEgHeader,
  kCovCount
};

const char* const kCoverName[kCovCount] = {
    "refuse-busy",  "refuse-zero",    "refuse-ctx",    "err-ns",         "err-block",
    "err-unit",     "err-unaligned",  "err-idle",      "err-wrong-dir",
    "err-overrun",  "err-wrap",       "idle-seg",      "fail-seg",       "tq-pop",
    "first-unit",   "multi-seg",      "open-bytes",    "short-flush",    "fold",
    "wrap-tail",    "no-eg-header",   "bad-chunk",     "high-ctx",       "held-pending",
    "hdr-next-cycle", "same-ctx-b2b", "x-y-x",         "reset-in-flight", "free-race",
    "jump-start",   "jump-last-block", "jump-top",     "jump-unit-end",
    "err-steal-split", "hold",         "tail",          "hold-and-tail",  "tail-own-chunk",
    "tail-split",   "chunk-ends-at-held", "held-only-last", "carry-only",  "overrun-held",
    "start-at-held", "mid-start-tail-end", "split-start", "split-after-held", "split-in-tail",
    "unaligned-tail", "block-tail", "late-eg-header"};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    dut_ = std::make_unique<Vtb_ctx>();
    dut_->eval();
    num_ctx_ = dut_->cfg_num_ctx;
    num_ns_ = dut_->cfg_num_ns;
    build_table();
    model_ = std::make_unique<Model>(num_ctx_, num_ns_, table_);
    ctx_.resize(num_ctx_);
  }

  int run() {
    try {
      reset(8);
      std::vector<Phase> phases = make_phases();
      for (const Phase& ph : phases) run_phase(ph);
      std::printf("cover");
      for (int i = 0; i < kCovCount; i++) std::printf(" %s=%ld", kCoverName[i], cover_[i]);
      std::printf("\n");
      for (int i = 0; i < kCovCount; i++) {
        // With 256 contexts every context number is in range
        bool impossible = num_ctx_ == 256 && (i == kCovRefuseCtxId || i == kCovHighCtx);
        if (cover_[i] == 0 && !impossible) fail(std::string("case never reached: ") + kCoverName[i]);
      }
      std::printf("shortest descriptor wait %ld cycles, %ld with a tail\n", min_wait_[0], min_wait_[1]);
      if (tails_seen_ != 0xfffeu) fail(fmt("tail lengths seen %04x, expected every one of 1 to 15", tails_seen_));
    } catch (const Failure& f) {
      std::printf("FAIL ctx: %s (cycle %ld)\n", f.what.c_str(), cycle_);
      return 1;
    }
    std::printf("PASS ctx (%ld checks)\n", checks_);
    return 0;
  }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<Vtb_ctx> dut_;
  unsigned num_ctx_ = 0;
  bool status_q_[3] = {false, false, false};
  unsigned status_sel_q_ = 0;
  unsigned num_ns_ = 0;
  NsEntry table_[32];
  NsEntry lookup_;
  std::unique_ptr<Model> model_;
  std::vector<CtxState> ctx_;
  const Phase* ph_ = nullptr;
  long cycle_ = 0;
  // Event trace with SJ_TRACE set
  bool trace_ = getenv("SJ_TRACE") != nullptr;
  long checks_ = 0;
  long last_progress_ = 0;

  // Port state
  bool desc_shown_ = false;
  Desc desc_;
  long desc_cycle_ = 0;
  int descs_left_ = 0;
  bool hdr_shown_[2] = {false, false};
  ChunkHdr hdr_[2];
  int urgent_[2] = {-1, -1};
  std::deque<Pending> setup_q_;
  std::deque<Pending> free_q_[2];
  std::deque<unsigned> planned_[2];
  long eg_seen_[2] = {0, 0};
  // Headers that follow their chunk's first segment: index and that cycle
  std::deque<std::pair<long, long>> late_eg_[2];
  long twk_seen_[3] = {0, 0, 0};
  long segs_seen_ = 0;
  long cover_[kCovCount] = {};
  long accept_cycle_[256] = {};
  unsigned tails_seen_ = 0;
  // Shortest wait from showing a descriptor to its handshake, for whole-block
  // unit sizes and for unit sizes with a tail
  long min_wait_[2] = {1L << 40, 1L << 40};
  std::deque<std::pair<unsigned, long>> recent_hdr_[2];
  long dir_segs_[2] = {0, 0};
  long dir_first_[2] = {-1, -1};
  long dir_last_[2] = {-1, -1};
  long last_setup_due_ = 0;

  // Random helpers
  double uni() { return std::uniform_real_distribution<double>(0, 1)(rng_); }
  bool chance(double p) { return uni() < p; }
  u64 range(u64 lo, u64 hi) { return std::uniform_int_distribution<u64>(lo, hi)(rng_); }

  // Namespace table. Entries from NumNs up hold enabled junk, so only the
  // range check can catch them.
  void build_table() {
    for (int i = 0; i < 32; i++) {
      NsEntry& e = table_[i];
      e.enable = true;
      e.rotate = chance(0.5);
      e.limit44 = chance(0.5);
      e.base = unsigned(range(0, 255));
      e.modulus_m1 = unsigned(range(0, 15));
      e.shift = unsigned(range(0, 63));
      e.unit_bytes = unsigned(range(1, 1024)) * 16;
      e.first_unit = 0;
      e.last_unit = kMaxUnit;
      e.epoch = unsigned(range(0, 65535));
    }
    table_[0].unit_bytes = 512;
    table_[1].unit_bytes = 4096;
    table_[2].unit_bytes = 16;
    table_[3].unit_bytes = 32;
    table_[4].unit_bytes = 48;
    table_[4].first_unit = 0x5ffffff00ull;
    table_[4].last_unit = 0x700000100ull;
    table_[5].enable = false;
    table_[5].unit_bytes = 512;
    table_[6].unit_bytes = 16;
    table_[6].first_unit = kMaxUnit - 15;
    table_[6].last_unit = kMaxUnit;
    table_[7].unit_bytes = 1008;
  }

  std::vector<Phase> make_phases() {
    std::vector<Phase> v;
    Phase p;

    p = Phase();
    p.name = "descriptors";
    p.descriptors = 400;
    p.p_refuse = 0.3;
    p.p_fail = 0.4;
    p.max_blocks = 64;
    v.push_back(p);

    p = Phase();
    p.name = "mixed";
    p.descriptors = 1500;
    p.ns_choice = {0, 1, 2, 3, 4, 7};
    v.push_back(p);

    p = Phase();
    p.name = "short-units";
    p.descriptors = 120;
    p.ns_choice = {2, 3};
    p.max_blocks = 2048;
    p.chunk_mode = 1;
    p.p_twk_ready[0] = 0.15;
    p.p_twk_ready[1] = 0.15;
    p.p_refuse = 0;
    p.p_fail = 0;
    v.push_back(p);

    p = Phase();
    p.name = "interleave";
    p.descriptors = 300;
    p.ctx_limit = 4;
    p.chunk_mode = 3;
    p.p_hdr = 1.0;
    p.p_seg_ready = 1.0;
    p.p_eg_ready = 1.0;
    p.p_twk_ready[0] = 1.0;
    p.p_twk_ready[1] = 1.0;
    p.ns_choice = {0, 1, 2, 7};
    p.p_refuse = 0.05;
    v.push_back(p);

    p = Phase();
    p.name = "immediate";
    p.descriptors = 200;
    p.immediate = true;
    p.setup_min = 1;
    p.setup_max = 6;
    p.p_fail = 0.3;
    p.max_blocks = 40;
    v.push_back(p);

    p = Phase();
    p.name = "wrap";
    p.descriptors = 120;
    p.ns_choice = {6};
    p.max_blocks = 40;
    p.ctx_limit = 8;
    p.p_refuse = 0;
    p.p_fail = 0;
    v.push_back(p);

    // Back-to-back chunks of few contexts, so write-backs near the top unit
    // are forwarded into the next header of the same context
    p.name = "wrap-b2b";
    p.descriptors = 200;
    p.ctx_limit = 2;
    p.chunk_mode = 2;
    p.p_hdr = 1.0;
    p.p_seg_ready = 1.0;
    p.p_eg_ready = 1.0;
    for (double& r : p.p_twk_ready) r = 1.0;
    v.push_back(p);

    p = Phase();
    p.name = "reset";
    p.descriptors = 200;
    p.reset_midway = true;
    v.push_back(p);

    p = Phase();
    p.name = "after-reset";
    p.descriptors = 300;
    p.ns_choice = {0, 2, 3};
    v.push_back(p);

    // Write-backs every cycle on both planners while descriptors arrive
    p = saturated_phase("busy-writes", 300, {0, 1}, 64, 4);
    p.max_desc_wait = 12;
    v.push_back(p);

    // Eight descriptors back to back that start near the end of 16 MiB units,
    // behind I/Os of 16-byte units that keep both planners asking for a unit
    // tweak every cycle
    p = saturated_phase("jump-burst", 40, {2}, 256, 1);
    p.p_extra = 0;
    p.jump_from = 8;
    p.jump_count = 8;
    p.generator_timing = true;
    v.push_back(p);
    v.push_back(p);

    p = saturated_phase("rate", 24, {2}, 2048, 2);
    p.p_extra = 0;
    p.measure = true;
    p.hold_chunks = true;
    v.push_back(p);

    // Units with a tail: 17, 31, 520, 4095 and 4097 bytes
    p = Phase();
    p.name = "steal";
    p.descriptors = 1500;
    p.ns_choice = {0, 1, 2, 3, 7};
    p.unit_sizes = {{0, 4095}, {1, 4097}, {2, 17}, {3, 31}, {7, 520}};
    p.p_fail = 0.25;
    v.push_back(p);

    p.name = "steal-short";
    p.descriptors = 800;
    p.chunk_mode = 3;
    p.ns_choice = {2, 3, 7};
    v.push_back(p);

    p.name = "steal-blocks";
    p.descriptors = 600;
    p.chunk_mode = 2;
    v.push_back(p);

    // Descriptors back to back, half of them for units with a tail
    p.name = "steal-b2b";
    p.descriptors = 400;
    p.chunk_mode = 0;
    p.p_desc = 1.0;
    p.p_refuse = 0.2;
    p.ns_choice = {0, 2, 4, 6, 7};
    p.unit_sizes = {{0, 4095}, {2, 17}};
    v.push_back(p);

    // Every tail length
    for (uint32_t b = 1; b < 16; b++) {
      p = Phase();
      p.name = fmt("tail-%u", b);
      p.descriptors = 80;
      p.ns_choice = {2, 3, 7};
      p.unit_sizes = {{2, 16 + b}, {3, 48 + b}, {7, 496 + b}};
      p.chunk_mode = b % 2 ? 3 : 0;
      p.p_fail = 0.2;
      v.push_back(p);
    }
    return v;
  }

  // Clocking
  // A falling edge on rst_n, so the asynchronous reset acts before any clock
  void reset(int cycles) {
    clear_inputs();
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    lookup_ = NsEntry();
    write_entry(lookup_);
    dut_->eval();
    for (int i = 0; i < cycles; i++) {
      dut_->clk = 0;
      dut_->eval();
      if (dut_->desc_ready) fail("desc_ready high in reset");
      dut_->clk = 1;
      dut_->eval();
    }
    dut_->clk = 0;
    dut_->eval();
    dut_->rst_n = 1;
    dut_->eval();
    status_q_[0] = status_q_[1] = status_q_[2] = false;
  }

  void clear_inputs() {
    dut_->desc_valid = 0;
    dut_->ing_ctx_hdr_valid = 0;
    dut_->ing_ctx_seg_ready = 0;
    dut_->eg_ctx_hdr_ready = 0;
    dut_->twk_ctx_req_ready = 0;
    dut_->twk_ctx_setup_done = 0;
    dut_->eg_ctx_free_valid = 0;
    dut_->reg_ctx_sel = 0;
  }

  // Every pending event and queue is dropped with the DUT state
  void reset_midway() {
    reset(5);
    model_->reset();
    for (auto& c : ctx_) c = CtxState();
    desc_shown_ = false;
    hdr_shown_[0] = hdr_shown_[1] = false;
    urgent_[0] = urgent_[1] = -1;
    setup_q_.clear();
    for (int d = 0; d < 2; d++) {
      free_q_[d].clear();
      planned_[d].clear();
      eg_seen_[d] = 0;
      late_eg_[d].clear();
    }
    for (long& t : twk_seen_) t = 0;
    recent_hdr_[0].clear();
    recent_hdr_[1].clear();
  }

  // Chunk sizes
  unsigned pick_chunk() {
    switch (ph_->chunk_mode) {
      case 1:
        return chance(0.8) ? 4096 : unsigned(range(1, 4096));
      case 2:
        return unsigned(range(1, 64)) * 16;
      case 4:
        return 16;
      case 3:
        // Short chunks between longer ones, some of them not block aligned
        if (chance(0.5)) return unsigned(range(1, 32));
        return unsigned(range(1, 40)) * 16 + (chance(0.5) ? unsigned(range(1, 15)) : 0);
      default:
        break;
    }
    double r = uni();
    if (r < 0.3) return unsigned(range(1, 4096));
    if (r < 0.5) return 512;
    if (r < 0.6) return 4096;
    if (r < 0.8) return unsigned(range(1, 32));
    return unsigned(range(1, 128)) * 16;
  }

  std::deque<ChunkHdr> make_chunks(unsigned ctx, uint32_t bytes) {
    std::deque<ChunkHdr> out;
    uint32_t left = bytes;
    while (left > 0) {
      if (chance(ph_->p_bad)) out.push_back({ctx, 16, true});
      unsigned c = pick_chunk();
      if (c >= left) {
        c = left;
        if (chance(ph_->p_overrun) && left < 4096) c = unsigned(range(left + 1, std::min(4096u, left + 300)));
        out.push_back({ctx, c, false});
        break;
      }
      out.push_back({ctx, c, false});
      left -= c;
    }
    if (chance(ph_->p_extra)) out.push_back({ctx, unsigned(range(1, 600)), chance(0.2)});
    return out;
  }

  unsigned ctx_span() const {
    return ph_->ctx_limit ? std::min(ph_->ctx_limit, num_ctx_) : num_ctx_;
  }

  // A context can take a descriptor only while nothing of it is in flight
  bool quiet(unsigned c) const {
    const CtxState& s = ctx_[c];
    return s.inflight == 0 && s.chunks.empty() && !s.desc_shown;
  }

  bool make_desc(Desc& d) {
    d = Desc();
    d.dir = unsigned(range(0, 1));
    double r = uni();
    if (r < ph_->p_refuse) {
      // Refusals: context out of range, busy context, zero length
      int kind = int(range(0, 2));
      d.ns = unsigned(range(0, 31));
      d.unit = rng_();
      d.block = unsigned(range(0, (1u << 20) - 1));
      d.bytes = unsigned(range(0, 100)) * 16;
      if (kind == 0 && num_ctx_ < 256) {
        d.ctx = unsigned(range(num_ctx_, 255));
        return true;
      }
      if (kind == 1) {
        for (int dir = 0; dir < 2; dir++) {
          for (auto& f : free_q_[dir]) {
            if (ctx_[f.ctx].inflight == 0 && !ctx_[f.ctx].desc_shown && ctx_[f.ctx].chunks.empty() && chance(0.5)) {
              d.ctx = f.ctx;
              return true;
            }
          }
        }
        for (int tries = 0; tries < 20; tries++) {
          unsigned c = unsigned(range(0, ctx_span() - 1));
          if (model_->busy(c) && ctx_[c].inflight == 0 && !ctx_[c].desc_shown) {
            d.ctx = c;
            return true;
          }
        }
      }
      for (int tries = 0; tries < 20; tries++) {
        unsigned c = unsigned(range(0, ctx_span() - 1));
        if (quiet(c) && !model_->busy(c)) {
          d.ctx = c;
          d.bytes = 0;
          return true;
        }
      }
      return false;
    }

    // A free context, quiet and not busy
    bool found = false;
    for (int tries = 0; tries < 40 && !found; tries++) {
      unsigned c = unsigned(range(0, ctx_span() - 1));
      if (quiet(c) && !model_->busy(c)) {
        d.ctx = c;
        found = true;
      }
    }
    if (!found) return false;

    const int index = ph_->descriptors - descs_left_;
    const bool jump_run = index >= ph_->jump_from && index < ph_->jump_from + ph_->jump_count;
    d.ns = jump_run ? ph_->jump_ns : ph_->ns_choice[range(0, ph_->ns_choice.size() - 1)];
    const NsEntry& e = table_[d.ns];
    d.bytes = unsigned(range(1, ph_->max_blocks)) * 16;
    const uint32_t blocks = e.unit_bytes / 16;
    const bool tailed = e.unit_bytes % 16 != 0;
    if (jump_run) {
      d.block = blocks - 1 - unsigned(range(0, std::min(63u, blocks - 1)));
      if (chance(0.3)) d.block = blocks - 1;
    } else if (blocks > 1 && chance(ph_->p_jump)) {
      double w = uni();
      if (w < 0.3) {
        d.block = blocks - 1 - unsigned(range(0, std::min(3u, blocks - 2)));
      } else if (w < 0.6) {
        d.block = unsigned(range(1, std::min(16u, blocks - 1)));
      } else {
        d.block = unsigned(range(1, blocks - 1));
      }
    }
    if (tailed) steal_length(d);
    if (d.ns == 4) {
      // Range edges of a namespace whose bounds differ in both halves
      double w = uni();
      if (w < 0.2) {
        d.unit = e.first_unit;
      } else if (w < 0.4) {
        d.unit = e.last_unit;
      } else if (w < 0.6) {
        d.unit = (e.first_unit | 0xffffffffull) + 1 + range(0, 0xffffffffull);
      } else {
        d.unit = range(e.first_unit, e.last_unit);
      }
    } else if (e.first_unit == 0 && e.last_unit == kMaxUnit) {
      double pick = uni();
      if (pick < 0.4) {
        d.unit = range(0, 1u << 20);
      } else if (pick < 0.6) {
        // Low bits about to carry, often across the two 32-bit halves
        unsigned k = chance(0.5) ? 32 : unsigned(range(8, 40));
        u64 ones = (1ull << k) - 1;
        d.unit = (rng_() & ~ones) | (ones - range(0, 40));
      } else {
        d.unit = rng_();
      }
    } else {
      d.unit = range(e.first_unit, e.last_unit);
    }
    if (chance(ph_->p_fail)) {
      // Each failure cause, sometimes several at once
      int kind = int(range(0, 4));
      if (kind == 0 || chance(0.1)) d.ns = chance(0.5) && num_ns_ < 32 ? unsigned(range(num_ns_, 31)) : 5;
      if (kind == 1 || chance(0.1)) {
        unsigned blocks = table_[d.ns].unit_bytes / 16;
        d.block = chance(0.5) ? blocks : unsigned(range(blocks, (1u << 20) - 1));
      }
      if (kind == 2 || chance(0.1)) {
        // Just outside the range of namespace 4, or anywhere outside it
        const NsEntry& r = table_[4];
        d.ns = 4;
        double w = uni();
        if (w < 0.25) {
          d.unit = r.first_unit - 1;
        } else if (w < 0.5) {
          d.unit = r.last_unit + 1;
        } else if (w < 0.75) {
          d.unit = range(0, r.first_unit - 1);
        } else {
          d.unit = range(r.last_unit + 1, kMaxUnit);
        }
      }
      if (kind == 3 || chance(0.1)) d.bytes += unsigned(range(1, 15));
      if (kind == 4 && table_[d.ns].unit_bytes % 16 != 0) steal_split(d);
    }
    return true;
  }

  // A healthy length for a unit with a tail: the I/O ends at the end of a
  // unit or on a block boundary before a unit's held block
  void steal_length(Desc& d) {
    const uint64_t ub = table_[d.ns].unit_bytes;
    const uint64_t m = ub / 16;
    const uint64_t start = 16ull * d.block;
    const uint64_t most = std::max<uint64_t>(1, uint64_t(ph_->max_blocks) * 16 / ub);
    uint64_t end = range(0, most) * ub;
    if (m >= 2 && chance(0.4)) {
      end += 16 * range(1, m - 1);
    } else {
      end += ub;
    }
    if (end <= start) end = ub;
    d.bytes = uint32_t(end - start);
  }

  // Descriptors that split a stealing pair: a start at the tail, or an end
  // right after a held block or inside a tail
  void steal_split(Desc& d) {
    const uint64_t ub = table_[d.ns].unit_bytes;
    const uint64_t m = ub / 16;
    const uint64_t b = ub % 16;
    int kind = int(range(0, 2));
    if (kind == 0) {
      d.block = uint32_t(m);
      d.bytes = uint32_t(range(1, 3)) * 16;
      return;
    }
    d.block = uint32_t(range(0, m - 1));
    uint64_t end = range(0, 2) * ub + 16 * m + (kind == 1 ? 0 : range(1, b - 1 + (b == 1)));
    if (kind == 2 && b == 1) end = range(0, 2) * ub + 16 * m;
    if (end <= 16ull * d.block) end += ub;
    d.bytes = uint32_t(end - 16ull * d.block);
  }

  // Inputs of one cycle
  void drive() {
    // Descriptor port
    if (!desc_shown_ && descs_left_ > 0 && chance(ph_->p_desc)) {
      Desc d;
      if (make_desc(d)) {
        desc_ = d;
        desc_shown_ = true;
        desc_cycle_ = cycle_;
        if (d.ctx < num_ctx_) ctx_[d.ctx].desc_shown = true;
        descs_left_--;
      }
    }
    dut_->desc_valid = desc_shown_;
    if (desc_shown_) {
      uint32_t* w = dut_->desc.data();
      put(w, kDesc, 0, 0, desc_.ctx);
      put(w, kDesc, 0, 1, desc_.ns);
      put(w, kDesc, 0, 2, desc_.dir);
      put(w, kDesc, 0, 3, desc_.unit);
      put(w, kDesc, 0, 4, desc_.block);
      put(w, kDesc, 0, 5, desc_.bytes);
    } else {
      for (int i = 0; i < 5; i++) dut_->desc[i] = uint32_t(rng_());
    }

    // Chunk headers
    uint32_t hdr_words[2] = {0, 0};
    for (int d = 0; d < 2; d++) {
      if (!hdr_shown_[d]) pick_header(d);
      if (hdr_shown_[d]) {
        put(hdr_words, kHdr, d * kHdr.total, 0, hdr_[d].ctx);
        put(hdr_words, kHdr, d * kHdr.total, 1, hdr_[d].bytes);
        put(hdr_words, kHdr, d * kHdr.total, 2, hdr_[d].bad);
      } else {
        set_bits(hdr_words, d * kHdr.total, kHdr.total, rng_());
      }
    }
    dut_->ing_ctx_hdr_valid = (hdr_shown_[0] ? 1 : 0) | (hdr_shown_[1] ? 2 : 0);
    dut_->ing_ctx_hdr = u64(hdr_words[0]) | u64(hdr_words[1]) << 32;

    // Readies
    unsigned seg_ready = 0;
    unsigned eg_ready = 0;
    unsigned twk_ready = 0;
    for (int d = 0; d < 2; d++) {
      seg_ready |= chance(ph_->p_seg_ready) << d;
      eg_ready |= chance(ph_->p_eg_ready) << d;
    }
    for (int p = 0; p < 3; p++) twk_ready |= chance(ph_->p_twk_ready[p]) << p;
    if (ph_->generator_timing && long(setup_q_.size()) >= kFirstLimit) twk_ready &= ~4u;
    dut_->ing_ctx_seg_ready = seg_ready;
    dut_->eg_ctx_hdr_ready = eg_ready;
    dut_->twk_ctx_req_ready = twk_ready;

    // Setup done, in request order
    dut_->twk_ctx_setup_done = 0;
    dut_->twk_ctx_setup_ctx = uint8_t(rng_());
    if (!setup_q_.empty() && setup_q_.front().due <= cycle_) {
      dut_->twk_ctx_setup_done = 1;
      dut_->twk_ctx_setup_ctx = setup_q_.front().ctx;
    }

    // Context free, held back while a header of the context is in flight.
    // A descriptor waiting on a context that is about to be freed gets the
    // free in its handshake cycle. desc_ready comes from a flop, so it
    // already shows whether this cycle is the handshake.
    unsigned free_valid = 0;
    uint32_t free_ctx = uint32_t(rng_()) & 0xffff;
    const bool handshake = desc_shown_ && dut_->desc_ready;
    for (int d = 0; d < 2; d++) {
      for (auto& f : free_q_[d]) {
        bool race = handshake && desc_.ctx == f.ctx;
        if ((f.due <= cycle_ || race) && ctx_[f.ctx].inflight == 0) {
          free_valid |= 1u << d;
          free_ctx = (free_ctx & ~(0xffu << (8 * d))) | (f.ctx << (8 * d));
          break;
        }
      }
    }
    dut_->eg_ctx_free_valid = free_valid;
    dut_->eg_ctx_free_ctx = free_ctx;

    dut_->reg_ctx_sel = uint8_t(range(0, std::min(255u, num_ctx_ + 3)));
  }

  void pick_header(int d) {
    ChunkHdr h;
    bool have = false;
    if (ph_->hold_chunks && (descs_left_ > 0 || desc_shown_ || !setup_q_.empty())) return;
    if (urgent_[d] < 0 && !chance(ph_->p_hdr)) return;
    if (urgent_[d] >= 0) {
      CtxState& s = ctx_[urgent_[d]];
      if (!s.chunks.empty() && s.dir == d) {
        h = s.chunks.front();
        s.chunks.pop_front();
        have = true;
      }
      urgent_[d] = -1;
    }
    double r = uni();
    if (!have && r < ph_->p_idle) {
      unsigned c = unsigned(range(0, ctx_span() - 1));
      if (quiet(c) && !model_->busy(c)) {
        h = {c, unsigned(range(1, 4096)), chance(0.1)};
        have = true;
      }
    } else if (!have && r < ph_->p_idle + ph_->p_wrong_dir) {
      unsigned c = unsigned(range(0, ctx_span() - 1));
      if (model_->busy(c) && model_->dir(c) != unsigned(d) && !ctx_[c].desc_shown) {
        h = {c, unsigned(range(1, 4096)), chance(0.1)};
        have = true;
      }
    } else if (!have && r < ph_->p_idle + ph_->p_wrong_dir + ph_->p_high_ctx && num_ctx_ < 256) {
      h = {unsigned(range(num_ctx_, 255)), unsigned(range(1, 4096)), chance(0.1)};
      have = true;
    }
    if (!have) {
      // A context with chunks to send in this direction
      unsigned span = ctx_span();
      unsigned start = unsigned(range(0, span - 1));
      for (unsigned i = 0; i < span && !have; i++) {
        unsigned c = (start + i) % span;
        CtxState& s = ctx_[c];
        if (s.dir == d && !s.chunks.empty() && !s.desc_shown) {
          h = s.chunks.front();
          s.chunks.pop_front();
          have = true;
        }
      }
    }
    if (!have) return;
    hdr_[d] = h;
    hdr_shown_[d] = true;
    if (h.ctx < num_ctx_) ctx_[h.ctx].inflight++;
  }

  // Outputs of one cycle, with the inputs applied
  void sample() {
    std::vector<unsigned> freed;
    for (int d = 0; d < 2; d++) {
      if ((dut_->eg_ctx_free_valid >> d) & 1) freed.push_back((dut_->eg_ctx_free_ctx >> (8 * d)) & 0xff);
    }

    // Context bits of the selected context, which leave from flops one cycle later
    unsigned sel = dut_->reg_ctx_sel;
    bool busy = model_->busy(sel);
    bool dir = sel < num_ctx_ && model_->dir(sel);
    bool pend = model_->pending(sel);
    if (dut_->ctx_reg_busy != status_q_[0] || dut_->ctx_reg_dir != status_q_[1] ||
        dut_->ctx_reg_pending != status_q_[2]) {
      fail(fmt("context %u bits busy %d dir %d pending %d, expected %d %d %d", status_sel_q_,
               dut_->ctx_reg_busy, dut_->ctx_reg_dir, dut_->ctx_reg_pending, status_q_[0],
               status_q_[1], status_q_[2]));
    }
    status_q_[0] = busy;
    status_q_[1] = dir;
    status_q_[2] = pend;
    status_sel_q_ = sel;
    checks_++;

    // Descriptor handshake
    if (dut_->desc_valid && dut_->desc_ready) {
      progress();
      for (unsigned f : freed) cover_[kCovFreeRace] += f == desc_.ctx && model_->busy(f);
      if (ph_->max_desc_wait && cycle_ - desc_cycle_ > ph_->max_desc_wait) {
        fail(fmt("descriptor waited %ld cycles for its handshake", cycle_ - desc_cycle_));
      }
      const bool tailed = table_[desc_.ns & 31].unit_bytes % 16 != 0;
      const long wait = cycle_ - desc_cycle_;
      min_wait_[tailed] = std::min(min_wait_[tailed], wait);
      if (wait < (tailed ? kIntakeTailedCycles : kIntakeCycles)) {
        fail(fmt("descriptor handshake after %ld cycles", wait));
      }
      unsigned cause = model_->descriptor(desc_, freed);
      if (cause == kRefuseNone && tailed && desc_.ns < num_ns_ && table_[desc_.ns].enable) {
        const uint64_t ub = table_[desc_.ns].unit_bytes;
        const uint64_t held_end = ub / 16 * 16;
        const uint64_t start = 16ull * desc_.block;
        const uint64_t end = (start + desc_.bytes - 1) % ub + 1;
        cover_[kCovBlockTail] += start > ub;
        if (start < ub) {
          cover_[kCovSplitStart] += start == held_end;
          cover_[kCovSplitAfterHeld] += start < held_end && end == held_end;
          cover_[kCovSplitInTail] += start < held_end && end > held_end && end < ub;
          cover_[kCovUnalignedTail] += start < held_end && end < held_end && end % 16 != 0;
        }
      }
      if (trace_) {
        std::printf("%ld desc ctx %u ns %u unit %016" PRIx64 " block %u bytes %u -> %u\n", cycle_, desc_.ctx,
                    desc_.ns, desc_.unit, desc_.block, desc_.bytes, cause);
      }
      desc_shown_ = false;
      if (desc_.ctx < num_ctx_) {
        CtxState& s = ctx_[desc_.ctx];
        s.desc_shown = false;
        if (cause == kRefuseNone) {
          accept_cycle_[desc_.ctx] = cycle_;
          const uint32_t blocks = model_->io(desc_.ctx).unit_bytes / 16;
          const Io& io = model_->io(desc_.ctx);
          if (io.steal) {
            const uint32_t ub = io.unit_bytes;
            cover_[kCovStartAtHeld] += desc_.block + 1 == ub / 16;
            cover_[kCovStartMidEndTail] += desc_.block != 0 && (16ull * desc_.block + desc_.bytes) % ub == 0;
          }
          if (!model_->io(desc_.ctx).failed && desc_.block != 0) {
            cover_[kCovJumpStart]++;
            cover_[kCovJumpLastBlock] += desc_.block + 1 == blocks;
            cover_[kCovJumpTop] += desc_.block == (1u << 20) - 1;
          }
          s.dir = int(desc_.dir);
          std::deque<ChunkHdr> more = make_chunks(desc_.ctx, desc_.bytes);
          for (auto& h : more) s.chunks.push_back(h);
          if (ph_->immediate && !hdr_shown_[desc_.dir]) urgent_[desc_.dir] = int(desc_.ctx);
        }
      }
    }

    // Header handshakes
    for (int d = 0; d < 2; d++) {
      if (hdr_shown_[d] && ((dut_->ctx_ing_hdr_ready >> d) & 1)) {
        progress();
        if (trace_) {
          unsigned c = hdr_[d].ctx;
          std::printf("%ld hdr dir %d ctx %u bytes %u bad %d busy %d dir %u", cycle_, d, c, hdr_[d].bytes, hdr_[d].bad, model_->busy(c), model_->dir(c));
          if (c < num_ctx_) std::printf(" pos %u of %u failed %d", model_->io(c).pos, model_->io(c).bytes, model_->io(c).failed);
          std::printf("\n");
        }
        cover_hdr(d, hdr_[d]);
        model_->chunk(d, hdr_[d]);
        planned_[d].push_back(hdr_[d].ctx);
        hdr_shown_[d] = false;
      }
    }

    Expect& exp = model_->exp;

    // Egress headers
    for (int d = 0; d < 2; d++) {
      if (((dut_->ctx_eg_hdr_valid >> d) & 1) && ((dut_->eg_ctx_hdr_ready >> d) & 1)) {
        progress();
        uint32_t w[2] = {uint32_t(dut_->ctx_eg_hdr), uint32_t(dut_->ctx_eg_hdr >> 32)};
        int b = d * kEg.total;
        EgHdr got{unsigned(field(w, kEg, b, 0)), unsigned(field(w, kEg, b, 1)), field(w, kEg, b, 2) != 0};
        if (exp.eg[d].empty()) fail(fmt("dir %d unexpected %s", d, show(got).c_str()));
        if (!(got == exp.eg[d].front())) {
          fail(fmt("dir %d %s, expected %s", d, show(got).c_str(), show(exp.eg[d].front()).c_str()));
        }
        exp.eg[d].pop_front();
        eg_seen_[d]++;
        checks_++;
      }
      // A late header is shown within kLateHeaderCycles of its first segment,
      // unless an earlier header waits at the port
      auto& late = late_eg_[d];
      while (!late.empty() && late.front().first < eg_seen_[d]) late.pop_front();
      if (!late.empty()) {
        const long age = cycle_ - late.front().second;
        if (age >= kLateHeaderCycles && !((dut_->ctx_eg_hdr_valid >> d) & 1)) {
          fail(fmt("dir %d no egress header %ld cycles after a stealing chunk's first segment", d, age));
        }
      }
    }

    // Tweak requests
    for (int p = 0; p < 3; p++) {
      if (((dut_->ctx_twk_req_valid >> p) & 1) && ((dut_->twk_ctx_req_ready >> p) & 1)) {
        progress();
        const uint32_t* w = dut_->ctx_twk_req.data();
        int b = p * kTwk.total;
        TwkReq got;
        got.first = field(w, kTwk, b, 0);
        got.dir = unsigned(field(w, kTwk, b, 1));
        got.ctx = unsigned(field(w, kTwk, b, 2));
        got.ns = unsigned(field(w, kTwk, b, 3));
        got.epoch = unsigned(field(w, kTwk, b, 4));
        got.unit = field(w, kTwk, b, 5);
        got.block = unsigned(field(w, kTwk, b, 6));
        got.fail = field(w, kTwk, b, 7);
        if (exp.twk[p].empty()) fail(fmt("port %d unexpected %s", p, show(got).c_str()));
        if (!(got == exp.twk[p].front())) {
          fail(fmt("port %d %s, expected %s", p, show(got).c_str(), show(exp.twk[p].front()).c_str()));
        }
        exp.twk[p].pop_front();
        twk_seen_[p]++;
        checks_++;
        if (p == 2) {
          long due = cycle_ + long(range(ph_->setup_min, ph_->setup_max));
          if (ph_->generator_timing) {
            // In order from the queue head, through the jump when j is above 0
            due = std::max(cycle_ + kFirstHead, last_setup_due_ + 1);
            if (!got.fail && got.block != 0) due += jump_cycles(got.block);
          }
          last_setup_due_ = due;
          setup_q_.push_back({got.ctx, due});
        }
      }
    }

    // Segments
    for (int d = 0; d < 2; d++) {
      if (((dut_->ctx_ing_seg_valid >> d) & 1) && ((dut_->ing_ctx_seg_ready >> d) & 1)) {
        progress();
        const uint32_t* w = dut_->ctx_ing_seg.data();
        int b = d * kSeg.total;
        Seg got;
        got.ctx = unsigned(field(w, kSeg, b, 0));
        got.chunk_first = field(w, kSeg, b, 1);
        got.chunk_last = field(w, kSeg, b, 2);
        got.open_bytes = unsigned(field(w, kSeg, b, 3));
        got.seg_bytes = unsigned(field(w, kSeg, b, 4));
        got.flush = field(w, kSeg, b, 5);
        got.hold = field(w, kSeg, b, 6);
        got.tail = field(w, kSeg, b, 7);
        got.out_last = field(w, kSeg, b, 8);
        got.last_piece = field(w, kSeg, b, 9);
        got.unit_begin = field(w, kSeg, b, 10);
        got.tq_pop = field(w, kSeg, b, 11);
        got.unit = field(w, kSeg, b, 12);
        got.fail = field(w, kSeg, b, 13);
        got.idle = field(w, kSeg, b, 14);
        if (exp.seg[d].empty()) fail(fmt("dir %d unexpected %s", d, show(got).c_str()));
        const Seg& want = exp.seg[d].front();
        if (!(got == want)) {
          fail(fmt("dir %d %s, expected %s", d, show(got).c_str(), show(want).c_str()));
        }
        cover_[kCovIdleSeg] += got.idle;
        cover_[kCovFailSeg] += got.fail && !got.idle;
        cover_[kCovTqPop] += got.tq_pop;
        cover_[kCovFirstUnitBegin] += got.unit_begin && !got.tq_pop;
        cover_[kCovMultiSeg] += got.chunk_first && !got.chunk_last;
        cover_[kCovOpenBytes] += got.open_bytes != 0 && !got.fail;
        cover_[kCovShortFlush] += got.flush && (got.open_bytes + got.seg_bytes) % 16 != 0;
        cover_[kCovFold] += want.folded;
        cover_[kCovJumpUnitEnd] += want.jump_unit_end;
        cover_[kCovWrapTail] += got.fail && !got.chunk_first && got.unit == kMaxUnit;
        cover_[kCovNoEgHeader] += got.chunk_first && want.eg_index < 0;
        cover_[kCovHold] += got.hold;
        cover_[kCovTailSeg] += got.tail;
        cover_[kCovHoldAndTail] += got.hold && got.tail;
        cover_[kCovTailOwnChunk] += got.chunk_first && got.chunk_last && got.tail && !got.hold &&
                                    got.open_bytes == 0;
        cover_[kCovTailSplit] += got.chunk_first && got.tail && !got.hold && got.open_bytes != 0;
        cover_[kCovChunkEndsAtHeld] += got.chunk_last && got.hold && !got.tail &&
                                       (got.open_bytes + got.seg_bytes) % 16 == 0;
        cover_[kCovHeldOnlyLast] += got.out_last && !got.chunk_last && !want.ends_io &&
                                    exp.seg[d].size() > 1 && exp.seg[d][1].hold &&
                                    exp.seg[d][1].chunk_last;
        cover_[kCovCarryOnly] += got.chunk_last && !got.last_piece;
        cover_[kCovOverrunHeld] += got.tail && got.fail && got.chunk_first && !got.chunk_last;
        if (got.tail && !got.fail && got.ctx < num_ctx_) tails_seen_ |= 1u << (model_->io(got.ctx).unit_bytes % 16);
        if (want.eg_index >= 0 && eg_seen_[d] <= want.eg_index) {
          if (!want.eg_late) fail(fmt("dir %d first segment of ctx %u before its egress header", d, got.ctx));
          late_eg_[d].push_back({want.eg_index, cycle_});
          cover_[kCovLateEgHeader]++;
        }
        if (want.twk_index >= 0 && twk_seen_[d] <= want.twk_index) {
          fail(fmt("dir %d tq_pop segment of ctx %u before its tweak request", d, got.ctx));
        }
        if (got.chunk_first) {
          if (planned_[d].empty() || planned_[d].front() != got.ctx) fail("segment of an unknown chunk");
          if (got.ctx < num_ctx_) ctx_[got.ctx].inflight--;
          planned_[d].pop_front();
        }
        if (trace_) std::printf("%ld dir %d %s\n", cycle_, d, show(got).c_str());
        // Egress frees the context once the chunk that ends the I/O is out
        if (want.ends_io) free_q_[d].push_back({got.ctx, cycle_ + long(range(ph_->free_min, ph_->free_max))});
        exp.seg[d].pop_front();
        segs_seen_++;
        dir_segs_[d]++;
        if (dir_first_[d] < 0) dir_first_[d] = cycle_;
        dir_last_[d] = cycle_;
        checks_++;
      }
    }

    // Reports
    for (int p = 0; p < 3; p++) {
      if ((dut_->ctx_reg_err_valid >> p) & 1) {
        uint32_t w[2] = {uint32_t(dut_->ctx_reg_err), uint32_t(dut_->ctx_reg_err >> 32)};
        int b = p * kErr.total;
        ErrRpt got{unsigned(field(w, kErr, b, 0)), unsigned(field(w, kErr, b, 1))};
        if (exp.err[p].empty()) fail(fmt("port %d unexpected %s", p, show(got).c_str()));
        if (!(got == exp.err[p].front())) {
          fail(fmt("port %d %s, expected %s", p, show(got).c_str(), show(exp.err[p].front()).c_str()));
        }
        exp.err[p].pop_front();
        checks_++;
        static const std::pair<unsigned, Cover> kErrCover[] = {
            {kErrNsDisabled, kCovErrNsDisabled}, {kErrBlockRange, kCovErrBlockRange},
            {kErrStealSplit, kCovErrStealSplit},
            {kErrUnitRange, kCovErrUnitRange},   {kErrUnaligned, kCovErrUnaligned},
            {kErrIdleChunk, kCovErrIdleChunk},
            {kErrWrongDir, kCovErrWrongDir},     {kErrOverrun, kCovErrOverrun},
            {kErrUnitWrap, kCovErrUnitWrap}};
        for (auto& e : kErrCover) {
          if (e.first == got.code) cover_[e.second]++;
        }
      }
    }
    if (dut_->ctx_reg_refuse_valid) {
      RefuseRpt got{dut_->ctx_reg_refuse_ctx, dut_->ctx_reg_refuse_cause};
      if (exp.refuse.empty()) fail("unexpected " + show(got));
      if (!(got == exp.refuse.front())) {
        fail(show(got) + ", expected " + show(exp.refuse.front()));
      }
      exp.refuse.pop_front();
      checks_++;
      cover_[got.cause == kRefuseBusy ? kCovRefuseBusy : got.cause == kRefuseZero ? kCovRefuseZero : kCovRefuseCtxId]++;
    }

    // Context bit events take effect at the clock edge
    for (int d = 0; d < 2; d++) {
      if ((dut_->eg_ctx_free_valid >> d) & 1) {
        unsigned c = (dut_->eg_ctx_free_ctx >> (8 * d)) & 0xff;
        if (trace_) std::printf("%ld free dir %d ctx %u\n", cycle_, d, c);
        model_->free_ctx(c);
        auto& q = free_q_[d];
        for (auto it = q.begin(); it != q.end(); ++it) {
          if (it->ctx == c) {
            q.erase(it);
            break;
          }
        }
      }
    }
    if (dut_->twk_ctx_setup_done) {
      model_->setup_done(dut_->twk_ctx_setup_ctx);
      setup_q_.pop_front();
    }
    model_->end_cycle();
  }

  void progress() { last_progress_ = cycle_; }

  void cover_hdr(int d, const ChunkHdr& h) {
    cover_[kCovBadChunk] += h.bad;
    cover_[kCovHighCtx] += h.ctx >= num_ctx_;
    if (h.ctx < num_ctx_) {
      cover_[kCovHeldPending] += model_->pending(h.ctx) && model_->dir(h.ctx) == unsigned(d);
      cover_[kCovHeaderNextCycle] += model_->busy(h.ctx) && accept_cycle_[h.ctx] == cycle_ - 1;
    }
    auto& r = recent_hdr_[d];
    if (!r.empty() && r.back().first == h.ctx && r.back().second == cycle_ - 1) cover_[kCovSameCtxBackToBack]++;
    if (r.size() >= 2 && r[r.size() - 2].first == h.ctx && r.back().first != h.ctx &&
        r[r.size() - 2].second >= cycle_ - 3) {
      cover_[kCovXyx]++;
    }
    r.push_back({h.ctx, cycle_});
    if (r.size() > 2) r.pop_front();
  }

  void step() {
    drive();
    dut_->clk = 0;
    dut_->eval();
    write_entry(lookup_);
    dut_->eval();
    sample();
    // The resolver registers the entry of the namespace shown in this cycle
    lookup_ = table_[dut_->ctx_scope_ns & 31];
    dut_->clk = 1;
    dut_->eval();
    cycle_++;
    if (cycle_ - last_progress_ > 5000) fail("no progress for 5000 cycles");
  }

  void write_entry(const NsEntry& e) {
    uint32_t* w = dut_->scope_ctx_entry.data();
    put(w, kEntry, 0, 0, e.enable);
    put(w, kEntry, 0, 1, e.rotate);
    put(w, kEntry, 0, 2, e.limit44);
    put(w, kEntry, 0, 3, e.base);
    put(w, kEntry, 0, 4, e.modulus_m1);
    put(w, kEntry, 0, 5, e.shift);
    put(w, kEntry, 0, 6, e.unit_bytes);
    put(w, kEntry, 0, 7, e.first_unit);
    put(w, kEntry, 0, 8, e.last_unit);
    put(w, kEntry, 0, 9, e.epoch);
  }

  bool drained() const {
    if (desc_shown_ || hdr_shown_[0] || hdr_shown_[1] || descs_left_ > 0) return false;
    if (!setup_q_.empty() || !free_q_[0].empty() || !free_q_[1].empty()) return false;
    for (const auto& c : ctx_) {
      if (!c.chunks.empty() || c.inflight != 0) return false;
    }
    for (unsigned c = 0; c < num_ctx_; c++) {
      if (model_->busy(c)) return false;
    }
    return model_->exp.empty();
  }

  void run_phase(const Phase& ph) {
    ph_ = &ph;
    descs_left_ = ph.descriptors;
    last_progress_ = cycle_;
    long start = cycle_;
    long segs_start = segs_seen_;
    for (int d = 0; d < 2; d++) {
      dir_segs_[d] = 0;
      dir_first_[d] = -1;
      dir_last_[d] = -1;
    }
    bool did_reset = false;
    NsEntry saved_table[32];
    std::copy(table_, table_ + 32, saved_table);
    if (ph.jump_count > 0) table_[ph.jump_ns].unit_bytes = 1u << 24;
    for (auto& size : ph.unit_sizes) table_[size.first].unit_bytes = size.second;
    while (!drained()) {
      step();
      if (ph.reset_midway && !did_reset && descs_left_ < ph.descriptors / 2) {
        did_reset = true;
        cover_[kCovResetInFlight] += !model_->exp.empty();
        reset_midway();
      }
      if (cycle_ - start > 4000000) fail("phase " + ph.name + " did not drain");
    }
    std::copy(saved_table, saved_table + 32, table_);
    long segs = segs_seen_ - segs_start;
    std::printf("phase %-12s %8ld cycles %8ld segments", ph.name.c_str(), cycle_ - start, segs);
    for (int d = 0; d < 2 && ph.measure; d++) {
      if (dir_segs_[d] == 0) fail("no segments to measure");
      double rate = double(dir_segs_[d]) / double(dir_last_[d] - dir_first_[d] + 1);
      std::printf("  dir %d %.3f per cycle", d, rate);
      if (rate < 0.98) fail(fmt("dir %d segment rate %.3f below 0.98 with every ready high", d, rate));
    }
    std::printf("\n");
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }
  Bench bench(seed);
  return bench.run();
}
