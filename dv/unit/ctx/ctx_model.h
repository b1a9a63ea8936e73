// Reference model of descriptor intake and chunk planning for sj_ctx
#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "sj_desc_check.h"
#include "sj_plan_seg.h"

namespace ctxtb {

using u64 = uint64_t;

constexpr u64 kMaxUnit = ~0ull;

enum ErrCode {
  kErrNone = 0,
  kErrNsDisabled = 1,
  kErrBlockRange = 2,
  kErrStealSplit = 3,
  kErrUnitRange = 4,
  kErrUnaligned = 5,
  kErrIdleChunk = 7,
  kErrWrongDir = 8,
  kErrOverrun = 9,
  kErrUnitWrap = 15,
};

enum Refuse { kRefuseNone = 0, kRefuseBusy = 1, kRefuseZero = 2, kRefuseCtxId = 3 };

struct NsEntry {
  bool enable = false;
  bool rotate = false;
  bool limit44 = false;
  unsigned base = 0;
  unsigned modulus_m1 = 0;
  unsigned shift = 0;
  uint32_t unit_bytes = 0;
  u64 first_unit = 0;
  u64 last_unit = 0;
  unsigned epoch = 0;
};

struct Desc {
  unsigned ctx = 0;
  unsigned ns = 0;
  unsigned dir = 0;
  u64 unit = 0;
  uint32_t block = 0;
  uint32_t bytes = 0;
};

struct ChunkHdr {
  unsigned ctx = 0;
  unsigned bytes = 0;
  bool bad = false;
};

// Expected segment with the model's own bookkeeping beside the port fields
struct Seg : sj_plan::PlanSeg {
  // Ordering against the other outputs of the same direction. A stealing
  // chunk's egress header may follow its first segment.
  long eg_index = -1;
  bool eg_late = false;
  long twk_index = -1;
  // Last segment of the chunk that ends the I/O
  bool ends_io = false;
  // Carries bytes of the next unit that complete no block in this chunk
  bool folded = false;
  // Segment of the first unit of an I/O that starts at a block above 0, and
  // whether the chunk goes on past that unit's end
  bool jump_unit = false;
  bool jump_unit_end = false;
};

struct EgHdr {
  unsigned ctx = 0;
  unsigned bytes = 0;
  bool io_end = false;
  bool operator==(const EgHdr& o) const {
    return ctx == o.ctx && bytes == o.bytes && io_end == o.io_end;
  }
};

struct TwkReq {
  bool first = false;
  unsigned dir = 0;
  unsigned ctx = 0;
  unsigned ns = 0;
  unsigned epoch = 0;
  u64 unit = 0;
  uint32_t block = 0;
  bool fail = false;
  bool operator==(const TwkReq& o) const {
    return first == o.first && dir == o.dir && ctx == o.ctx && ns == o.ns && epoch == o.epoch &&
           unit == o.unit && block == o.block && fail == o.fail;
  }
};

struct ErrRpt {
  unsigned ctx = 0;
  unsigned code = 0;
  bool operator==(const ErrRpt& o) const { return ctx == o.ctx && code == o.code; }
};

struct RefuseRpt {
  unsigned ctx = 0;
  unsigned cause = 0;
  bool operator==(const RefuseRpt& o) const { return ctx == o.ctx && cause == o.cause; }
};

// Expected output streams
struct Expect {
  std::deque<Seg> seg[2];
  std::deque<EgHdr> eg[2];
  std::deque<TwkReq> twk[3];
  std::deque<ErrRpt> err[3];
  std::deque<RefuseRpt> refuse;
  long eg_made[2] = {0, 0};
  long twk_made[3] = {0, 0, 0};
  bool empty() const {
    for (int d = 0; d < 2; d++) {
      if (!seg[d].empty() || !eg[d].empty()) return false;
    }
    for (int p = 0; p < 3; p++) {
      if (!twk[p].empty() || !err[p].empty()) return false;
    }
    return refuse.empty();
  }
  void clear() { *this = Expect(); }
};

// One I/O as seen from its byte position. Positions count bytes of the I/O
// from its first byte, so unit u of the I/O (relative to N) starts at
// u * unit_bytes - 16 * j, and its first block ends 16 bytes later.
struct Io {
  bool failed = false;
  // Units have a tail and the descriptor passed its checks
  bool steal = false;
  u64 fail_unit = 0;
  unsigned ns = 0;
  unsigned epoch = 0;
  uint32_t unit_bytes = 0;
  u64 n = 0;
  uint32_t j = 0;
  uint32_t bytes = 0;
  uint32_t pos = 0;
};

class Model {
 public:
  Model(unsigned num_ctx, unsigned num_ns, const NsEntry* table)
      : num_ctx_(num_ctx), num_ns_(num_ns), table_(table), busy_(num_ctx), dir_(num_ctx),
        pending_(num_ctx), io_(num_ctx) {}

  Expect exp;

  bool busy(unsigned ctx) const { return ctx < num_ctx_ && busy_[ctx]; }
  unsigned dir(unsigned ctx) const { return ctx < num_ctx_ ? dir_[ctx] : 0; }
  bool pending(unsigned ctx) const { return ctx < num_ctx_ && pending_[ctx]; }
  const Io& io(unsigned ctx) const { return io_[ctx]; }

  void reset() {
    std::fill(busy_.begin(), busy_.end(), false);
    std::fill(dir_.begin(), dir_.end(), 0);
    std::fill(pending_.begin(), pending_.end(), false);
    exp.clear();
  }

  // Descriptor handshake. freed_now lists the contexts freed in the same
  // cycle. Returns the refusal cause, or kRefuseNone when accepted.
  unsigned descriptor(const Desc& d, const std::vector<unsigned>& freed_now) {
    bool freed = false;
    for (unsigned f : freed_now) freed |= f == d.ctx;
    unsigned cause = kRefuseNone;
    if (d.ctx >= num_ctx_) {
      cause = kRefuseCtxId;
    } else if (busy_[d.ctx] && !freed) {
      cause = kRefuseBusy;
    } else if (d.bytes == 0) {
      cause = kRefuseZero;
    }
    if (cause != kRefuseNone) {
      exp.refuse.push_back({d.ctx, cause});
      return cause;
    }

    const NsEntry& e = table_[d.ns];
    const bool tailed = e.unit_bytes % 16 != 0;
    unsigned code = kErrNsDisabled;
    if (d.ns < num_ns_ && e.enable) {
      code = sj_desc::entry_code(d.unit, d.block, d.bytes, e.unit_bytes, e.first_unit, e.last_unit);
    }

    Io& io = io_[d.ctx];
    io = Io();
    io.failed = code != kErrNone;
    io.steal = tailed && !io.failed;
    io.fail_unit = d.unit;
    io.ns = d.ns;
    io.epoch = e.epoch;
    io.unit_bytes = e.unit_bytes;
    io.n = d.unit;
    io.j = d.block;
    io.bytes = d.bytes;
    accepted_.push_back({d.ctx, d.dir});

    TwkReq t;
    t.first = true;
    t.dir = d.dir;
    t.ctx = d.ctx;
    t.ns = d.ns;
    t.epoch = e.epoch;
    t.unit = d.unit;
    t.block = d.block;
    t.fail = io.failed;
    exp.twk[2].push_back(t);
    exp.twk_made[2]++;
    if (code != kErrNone) exp.err[2].push_back({d.ctx, code});
    return kRefuseNone;
  }

  // Context bit updates at the end of a cycle: clears first, then sets
  void free_ctx(unsigned ctx) {
    if (ctx < num_ctx_) busy_[ctx] = false;
  }
  void setup_done(unsigned ctx) {
    if (ctx < num_ctx_) pending_[ctx] = false;
  }
  void end_cycle() {
    for (auto& a : accepted_) {
      busy_[a.first] = true;
      dir_[a.first] = a.second;
      pending_[a.first] = true;
    }
    accepted_.clear();
  }

  // Chunk header handshake on direction dir
  void chunk(unsigned dir, const ChunkHdr& h) {
    unsigned c = h.bytes;
    if (h.ctx >= num_ctx_ || !busy_[h.ctx]) {
      idle_chunk(dir, h, kErrIdleChunk);
      return;
    }
    if (dir_[h.ctx] != dir) {
      idle_chunk(dir, h, kErrWrongDir);
      return;
    }
    Io& io = io_[h.ctx];
    if (h.bad) {
      if (!io.failed) {
        io.fail_unit = unit_at(io, io.pos);
        io.failed = true;
      }
      idle_chunk(dir, h, kErrNone);
      return;
    }
    if (io.pos == io.bytes) {
      idle_chunk(dir, h, kErrIdleChunk);
      return;
    }

    uint32_t left = io.bytes - io.pos;
    unsigned open = io.steal ? unsigned(offset(io, io.pos) % 16) : io.pos % 16;
    bool ends = c == left;
    if (c > left && io.steal && offset(io, io.pos) >= io.unit_bytes / 16 * 16) {
      // A block is held: its tail first, so the pair leaves failed, then the rest
      u64 unit_end = unit_start(io, rel_unit(io, io.pos) + 1);
      Seg t = base_seg(h.ctx, open, unsigned(unit_end - io.pos));
      t.chunk_last = false;
      t.last_piece = false;
      t.flush = true;
      t.tail = true;
      t.fail = true;
      t.unit = unit_at(io, io.pos);
      Seg r = base_seg(h.ctx, 0, unsigned(c - (unit_end - io.pos)));
      r.chunk_first = false;
      r.flush = true;
      r.fail = true;
      r.unit = t.unit;
      r.out_last = true;
      r.last_piece = true;
      r.ends_io = true;
      push_eg(dir, {h.ctx, open + c + 16, true}, t);
      exp.seg[dir].push_back(t);
      exp.seg[dir].push_back(r);
      exp.err[dir].push_back({h.ctx, kErrOverrun});
      io.failed = true;
      io.pos = io.bytes;
      return;
    }
    if (c > left) {
      Seg s = base_seg(h.ctx, open, c);
      s.flush = true;
      s.fail = true;
      s.unit = io.failed && !io.steal ? io.fail_unit : unit_at(io, io.pos);
      push_eg(dir, {h.ctx, open + c, true}, s);
      s.ends_io = true;
      s.out_last = true;
      exp.seg[dir].push_back(s);
      exp.err[dir].push_back({h.ctx, kErrOverrun});
      io.failed = true;
      io.pos = io.bytes;
      return;
    }
    if (io.steal) {
      cut_steal(dir, h.ctx, io, c, ends);
      return;
    }
    unsigned eg_bytes = ends ? open + c : (open + c) / 16 * 16;
    if (io.failed) {
      Seg s = base_seg(h.ctx, open, c);
      s.flush = ends;
      s.fail = true;
      s.unit = io.fail_unit;
      push_eg(dir, {h.ctx, eg_bytes, ends}, s);
      s.ends_io = ends;
      s.out_last = eg_bytes != 0;
      exp.seg[dir].push_back(s);
      io.pos += c;
      return;
    }
    cut(dir, h.ctx, io, c, ends, eg_bytes);
  }

 private:
  unsigned num_ctx_;
  unsigned num_ns_;
  const NsEntry* table_;
  std::vector<bool> busy_;
  std::vector<unsigned> dir_;
  std::vector<bool> pending_;
  std::vector<Io> io_;
  std::vector<std::pair<unsigned, unsigned>> accepted_;

  static Seg base_seg(unsigned ctx, unsigned open, unsigned bytes) {
    Seg s;
    s.ctx = ctx;
    s.chunk_first = true;
    s.chunk_last = true;
    s.last_piece = true;
    s.open_bytes = open;
    s.seg_bytes = bytes;
    return s;
  }

  // Relative unit of the byte at I/O position x
  static u64 rel_unit(const Io& io, u64 x) { return (16ull * io.j + x) / io.unit_bytes; }
  static u64 unit_at(const Io& io, u64 x) { return io.n + rel_unit(io, x); }
  static u64 unit_start(const Io& io, u64 u) {
    return u == 0 ? 0 : u * io.unit_bytes - 16ull * io.j;
  }
  // Byte offset inside its unit of I/O position x
  static u64 offset(const Io& io, u64 x) { return (16ull * io.j + x) % io.unit_bytes; }

  void push_eg(unsigned dir, const EgHdr& e, Seg& first) {
    if (e.bytes == 0) return;
    exp.eg[dir].push_back(e);
    first.eg_index = exp.eg_made[dir]++;
  }

  // Egress header, then the segments with a tweak request for each tq_pop
  void push_chunk(unsigned dir, unsigned ctx, const Io& io, unsigned eg_bytes, bool ends,
                  std::vector<Seg>& segs) {
    push_eg(dir, {ctx, eg_bytes, ends}, segs.front());
    for (Seg& s : segs) {
      if (s.tq_pop) {
        TwkReq t;
        t.dir = dir;
        t.ctx = ctx;
        t.ns = io.ns;
        t.epoch = io.epoch;
        t.unit = s.unit;
        exp.twk[dir].push_back(t);
        s.twk_index = exp.twk_made[dir]++;
      }
      exp.seg[dir].push_back(s);
    }
  }

  void idle_chunk(unsigned dir, const ChunkHdr& h, unsigned code) {
    Seg s = base_seg(h.ctx, 0, h.bytes);
    s.flush = true;
    s.fail = true;
    s.idle = true;
    push_eg(dir, {h.ctx, h.bytes, false}, s);
    s.out_last = h.bytes != 0;
    exp.seg[dir].push_back(s);
    if (code != kErrNone) exp.err[dir].push_back({h.ctx, code});
  }

  // Segments of a chunk of a healthy I/O. A unit gets a segment when one of
  // its blocks completes in the chunk. Segment boundaries are the starts of
  // those units, so trailing bytes of a unit that completes no block here
  // stay with the previous segment.
  void cut(unsigned dir, unsigned ctx, Io& io, unsigned c, bool ends, unsigned eg_bytes) {
    u64 p = io.pos;
    u64 q = p + c;
    u64 max_rel = kMaxUnit - io.n;
    u64 wrap_pos = ~0ull;
    if (max_rel < (1ull << 40)) wrap_pos = unit_start(io, max_rel + 1);

    std::vector<u64> units;
    for (u64 u = rel_unit(io, p); u <= max_rel; u++) {
      u64 start = unit_start(io, u);
      if (start >= q) break;
      u64 from = std::max(p, start);
      u64 block_end = (from / 16 + 1) * 16;
      u64 unit_end = unit_start(io, u + 1);
      if (block_end <= std::min(q, unit_end)) units.push_back(u);
    }

    bool wrap_here = p < wrap_pos && wrap_pos <= q && (q > wrap_pos || !ends);
    bool wrap_tail = wrap_here && q - wrap_pos >= 16;
    u64 cut_end = wrap_tail ? wrap_pos : q;

    std::vector<Seg> segs;
    if (units.empty()) {
      Seg s = base_seg(ctx, p % 16, c);
      s.flush = ends;
      s.unit = unit_at(io, p);
      segs.push_back(s);
    } else {
      for (size_t i = 0; i < units.size(); i++) {
        u64 u = units[i];
        u64 from = i == 0 ? p : unit_start(io, u);
        u64 to = i + 1 < units.size() ? unit_start(io, units[i + 1]) : cut_end;
        u64 first_end = unit_start(io, u) + 16;
        Seg s = base_seg(ctx, i == 0 ? p % 16 : 0, unsigned(to - from));
        s.chunk_first = i == 0;
        s.chunk_last = false;
        s.unit = io.n + u;
        s.unit_begin = p < first_end && first_end <= q;
        s.folded = to > unit_start(io, u + 1);
        s.tq_pop = s.unit_begin && u != 0;
        s.jump_unit = u == 0 && io.j != 0;
        s.jump_unit_end = s.jump_unit && to == unit_start(io, 1);
        segs.push_back(s);
      }
      if (wrap_tail) {
        Seg s = base_seg(ctx, 0, unsigned(q - wrap_pos));
        s.chunk_first = false;
        s.fail = true;
        s.unit = kMaxUnit;
        segs.push_back(s);
      }
      segs.back().chunk_last = true;
      segs.back().flush = ends;
    }
    segs.back().ends_io = ends;
    for (Seg& s : segs) s.last_piece = s.chunk_last;
    segs.back().out_last = eg_bytes != 0;

    push_chunk(dir, ctx, io, eg_bytes, ends, segs);
    if (wrap_here) {
      exp.err[dir].push_back({ctx, kErrUnitWrap});
      io.failed = true;
      io.fail_unit = kMaxUnit;
    }
    io.pos = unsigned(q);
  }

  // Segments of a chunk of an I/O whose units have a tail: one per unit the
  // chunk touches. Pieces of unit u are its full blocks and its tail, and a
  // piece belongs to the segment holding its last byte. The held block (the
  // unit's last full block) and the tail leave with the chunk that completes
  // the tail.
  void cut_steal(unsigned dir, unsigned ctx, Io& io, unsigned c, bool ends) {
    const u64 p = io.pos;
    const u64 q = p + c;
    const u64 ub = io.unit_bytes;
    const u64 m = ub / 16;
    const u64 b = ub % 16;
    const long long shift = 16ll * io.j;

    std::vector<Seg> segs;
    std::vector<unsigned> pieces;
    std::vector<unsigned> outgoing;
    unsigned eg_bytes = 0;
    for (u64 u = rel_unit(io, p);; u++) {
      const long long start = (long long)(u * ub) - shift;
      const long long stop = start + (long long)ub;
      if (start >= (long long)q) break;
      const u64 from = std::max<long long>((long long)p, start);
      const u64 to = std::min<long long>((long long)q, stop);
      Seg s = base_seg(ctx, segs.empty() ? unsigned(offset(io, p) % 16) : 0, unsigned(to - from));
      s.chunk_first = segs.empty();
      s.chunk_last = false;
      s.last_piece = false;
      s.unit = io.n + u;
      s.fail = io.failed;
      unsigned full = 0;
      for (u64 k = 0; k < m; k++) {
        long long e = start + 16ll * (long long)(k + 1);
        if ((long long)from < e && e <= (long long)to) full++;
      }
      const long long held_end = start + 16ll * (long long)m;
      s.hold = (long long)from < held_end && held_end <= (long long)to;
      s.tail = (long long)to == stop;
      s.flush = s.tail;
      const long long first_end = u == 0 ? 16 : start + 16;
      s.unit_begin = (long long)p < first_end && first_end <= (long long)q;
      s.tq_pop = s.unit_begin && u != 0 && !io.failed;
      unsigned n = full + (s.tail ? 1 : 0);
      unsigned out = n - (s.hold ? 1 : 0);
      unsigned bytes = 16 * full + (s.tail ? unsigned(b) : 0);
      if (s.hold && !s.tail) bytes -= 16;
      if (s.tail && !s.hold) bytes += 16;
      eg_bytes += bytes;
      segs.push_back(s);
      pieces.push_back(n);
      outgoing.push_back(out);
    }
    segs.back().chunk_last = true;
    if (ends) segs.back().flush = true;
    segs.back().ends_io = ends;
    size_t last = segs.size() - 1;
    while (last > 0 && pieces[last] == 0) last--;
    segs[last].last_piece = true;
    for (size_t i = segs.size(); i-- > 0;) {
      if (outgoing[i] != 0) {
        segs[i].out_last = true;
        break;
      }
    }

    segs.front().eg_late = segs.size() > 1;
    push_chunk(dir, ctx, io, eg_bytes, ends, segs);
    io.pos = unsigned(q);
  }
};

}  // namespace ctxtb
