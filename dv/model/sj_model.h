// Transaction-level reference model of sj_top, written from the interface specification
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "../common/sj_desc_check.h"
#include "sj_crypto.h"

namespace sj {

using u128 = unsigned __int128;

constexpr uint32_t kMaxChunkBytes = 4096;
constexpr uint32_t kBlockBytes = 16;
constexpr uint32_t kIdValue = 0x534A4943;

// Context error codes
enum : uint32_t {
  kErrNone = 0,
  kErrNsDisabled = 1,
  kErrBlockRange = 2,
  kErrSplitPair = 3,
  kErrUnitRange = 4,
  kErrUnaligned = 5,
  kErrJumpMissing = 6,
  kErrIdleChunk = 7,
  kErrWrongDir = 8,
  kErrOverrun = 9,
  kErrFraming = 10,
  kErrScope = 11,
  kErrEpoch = 12,
  kErrSlot = 13,
  kErrUnitWrap = 15
};

// Key load results
enum : uint32_t {
  kLoadOk = 1,
  kLoadIntegrity = 2,
  kLoadSameKeys = 3,
  kLoadSize = 4,
  kLoadOccupied = 5,
  kLoadNoKek = 6,
  kLoadAborted = 7,
  kLoadSlotRange = 8
};

// Namespace command results
enum : uint32_t {
  kCommitOk = 1,
  kCommitEnabled = 2,
  kCommitUnitSize = 3,
  kCommitSlots = 4,
  kCommitLimit = 5,
  kCommitRange = 6,
  kCommitIndex = 7
};

// Descriptor refusal causes
enum : uint32_t { kRefuseNone = 0, kRefuseBusy = 1, kRefuseZero = 2, kRefuseCtx = 3 };

// Interrupt bits
enum : uint32_t {
  kIrqCtxErr = 1u << 0,
  kIrqDescRefused = 1u << 1,
  kIrqLoadDone = 1u << 2,
  kIrqZeroDone = 1u << 3,
  kIrqNsDone = 1u << 4
};

namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kBuild = 0x004;
constexpr uint32_t kStatus = 0x008;
constexpr uint32_t kIrqStatus = 0x010;
constexpr uint32_t kIrqEnable = 0x014;
constexpr uint32_t kNsSel = 0x020;
constexpr uint32_t kNsCfg = 0x024;
constexpr uint32_t kNsUnit = 0x028;
constexpr uint32_t kNsFirstLo = 0x02C;
constexpr uint32_t kNsFirstHi = 0x030;
constexpr uint32_t kNsLastLo = 0x034;
constexpr uint32_t kNsLastHi = 0x038;
constexpr uint32_t kNsCmd = 0x03C;
constexpr uint32_t kNsState = 0x040;
constexpr uint32_t kKeyWrap0 = 0x080;
constexpr uint32_t kKeyWrapWords = 18;
constexpr uint32_t kKeyLen = 0x0C8;
constexpr uint32_t kSlotCmd = 0x0CC;
constexpr uint32_t kLoadStatus = 0x0D0;
constexpr uint32_t kZeroStatus = 0x0D4;
constexpr uint32_t kSlotSel = 0x0D8;
constexpr uint32_t kSlotState = 0x0DC;
constexpr uint32_t kCtxSel = 0x100;
constexpr uint32_t kCtxState = 0x104;
constexpr uint32_t kDescErr = 0x110;
constexpr uint32_t kGlobalErr = 0x114;
constexpr uint32_t kCtxErrPend0 = 0x180;
constexpr uint32_t kCtxErrPendWords = 8;
}  // namespace reg

struct BuildConfig {
  int lanes = 1;
  uint32_t beat_bytes = 16;
  uint32_t num_slots = 32;
  uint32_t num_ctx = 64;
  uint32_t num_ns = 8;

  static BuildConfig from_lanes(int lanes) {
    BuildConfig build;
    build.lanes = lanes;
    build.beat_bytes = 16u * static_cast<uint32_t>(lanes);
    if (lanes > 1) {
      build.num_slots = 256;
      build.num_ctx = 256;
      build.num_ns = 32;
    }
    return build;
  }
};

struct Descriptor {
  uint32_t ctx = 0;
  uint32_t ns = 0;
  int dir = 0;
  uint64_t unit = 0;
  uint32_t block = 0;
  uint32_t bytes = 0;
};

struct DescOutcome {
  bool accepted = false;
  uint32_t refuse = kRefuseNone;
  uint32_t fail_code = kErrNone;
};

// One ingress chunk as the block sees it at its first beat
struct ChunkIn {
  int dir = 0;
  uint32_t ctx = 0;
  uint32_t bytes = 0;   // tuser_bytes of the first beat
  Bytes data;           // chunk bytes, with zeros where the ingress fills missing beats
  int fault_beat = -1;  // beat that broke framing, or -1
};

struct ExpectedChunk {
  int dir = 0;
  uint32_t ctx = 0;
  uint32_t bytes = 0;
  bool io_end = false;
  Bytes data;
  std::vector<uint8_t> fail;  // per byte, set for bytes of a failed piece
  uint64_t serial = 0;        // ingress chunk number of its direction
};

struct ApbExpect {
  uint32_t data = 0;
  uint32_t mask = 0xFFFFFFFFu;
  bool slverr = false;
  bool slverr_known = true;
};

struct NsConfig {
  bool rotate = false;
  bool limit44 = false;
  uint32_t base = 0;
  uint32_t modulus = 1;
  uint32_t shift = 0;
  uint32_t unit_bytes = 512;
  uint64_t first = 0;
  uint64_t last = 0;

  uint32_t cfg_word() const {
    return (rotate ? 1u : 0u) | (limit44 ? 2u : 0u) | ((base & 0xFFu) << 8) |
           (((modulus - 1) & 0xFu) << 16) | ((shift & 0x3Fu) << 24);
  }

  void set_cfg_word(uint32_t word) {
    rotate = (word & 1u) != 0;
    limit44 = (word & 2u) != 0;
    base = (word >> 8) & 0xFFu;
    modulus = ((word >> 16) & 0xFu) + 1;
    shift = (word >> 24) & 0x3Fu;
  }

  // Wide, so that no result wraps into the slot range
  u128 slot_of(uint64_t unit) const {
    if (rotate) return u128(base) + unit % modulus;
    return u128(base) + (unit >> shift) - (first >> shift);
  }
};

class Model {
 public:
  explicit Model(const BuildConfig& build) : build_(build) {
    ctx_.resize(build_.num_ctx);
    err_.resize(build_.num_ctx);
    ns_.resize(build_.num_ns);
    slots_.resize(build_.num_slots);
    reset();
  }

  // The alpha jump is not built; with this set the model expects the finished behaviour
  bool jump_built = true;

  const BuildConfig& build() const { return build_; }

  void reset() {
    for (auto& c : ctx_) c = CtxState{};
    for (auto& e : err_) e = kErrNone;
    for (auto& n : ns_) n = NsEntry{};
    for (auto& s : slots_) s = Slot{};
    stage_ = Staging{};
    irq_status_ = 0;
    irq_enable_ = 0;
    desc_err_ = false;
    desc_err_cause_ = 0;
    desc_err_ctx_ = 0;
    global_err_ = false;
    ns_busy_ = false;
    ns_result_ = 0;
    load_busy_ = false;
    load_result_ = 0;
    load_slot_ = 0;
    zero_busy_ = false;
    zero_done_ = false;
    zero_slot_ = 0;
    km_ready_ = false;
    serial_[0] = 0;
    serial_[1] = 0;
  }

  void set_kek(const uint8_t* kek, bool valid) {
    std::memcpy(kek_.data(), kek, kek_.size());
    kek_valid_ = valid;
  }
  void set_km_ready() { km_ready_ = true; }
  bool km_ready() const { return km_ready_; }

  // Command completion as observed by the testbench through the busy bits
  void ns_command_finished() { ns_busy_ = false; }
  void load_finished() { load_busy_ = false; }
  void zeroize_finished() {
    if (zero_busy_ && zero_slot_ < build_.num_slots) slots_[zero_slot_].closing = false;
    zero_busy_ = false;
    zero_done_ = true;
  }
  bool load_busy() const { return load_busy_; }
  bool zeroize_busy() const { return zero_busy_; }

  // Context view for tests
  bool ctx_busy(uint32_t ctx) const { return ctx < build_.num_ctx && ctx_[ctx].busy; }
  uint32_t ctx_error(uint32_t ctx) const { return ctx < build_.num_ctx ? err_[ctx] : 0; }
  uint32_t slot_changes(uint32_t slot) const { return slots_[slot].changes; }
  bool slot_valid(uint32_t slot) const { return slots_[slot].valid; }
  bool global_error() const { return global_err_; }

  bool irq() const { return (irq_status() & irq_enable_) != 0; }
  bool irq_known() const { return stage_.irq_enable_known || irq_status() == 0; }

  // Descriptor handshake
  DescOutcome descriptor(const Descriptor& d) {
    DescOutcome outcome;
    uint32_t refuse = kRefuseNone;
    if (d.ctx >= build_.num_ctx) {
      refuse = kRefuseCtx;
    } else if (ctx_[d.ctx].busy) {
      refuse = kRefuseBusy;
    } else if (d.bytes == 0) {
      refuse = kRefuseZero;
    }
    if (refuse != kRefuseNone) {
      if (!desc_err_) {
        desc_err_ = true;
        desc_err_cause_ = refuse;
        desc_err_ctx_ = d.ctx & 0xFFu;
      }
      irq_status_ |= kIrqDescRefused;
      outcome.refuse = refuse;
      return outcome;
    }

    CtxState& c = ctx_[d.ctx];
    c = CtxState{};
    c.busy = true;
    c.dir = d.dir;
    c.ns = d.ns;
    c.unit = d.unit;
    c.block = d.block;
    c.left = d.bytes;

    const uint32_t code = descriptor_code(d);
    if (code != kErrNone) {
      c.failed = true;
      c.desc_failed = true;
      record_error(d.ctx, code);
    } else {
      const NsEntry& e = ns_[d.ns];
      c.epoch = e.epoch;
      c.full_blocks = e.unit_bytes / kBlockBytes;
      c.tail_bytes = e.unit_bytes % kBlockBytes;
      c.first = make_tweak(c.ns, c.epoch, c.unit, false);
    }
    outcome.accepted = true;
    outcome.fail_code = code;
    return outcome;
  }

  // Ingress chunk, taken at its first beat
  ExpectedChunk chunk(const ChunkIn& in) {
    ExpectedChunk out;
    out.dir = in.dir;
    out.ctx = in.ctx;
    out.serial = serial_[in.dir & 1]++;

    if (in.bytes == 0 || in.bytes > kMaxChunkBytes) {
      fill_failed(out, build_.beat_bytes, false);
      if (in.ctx < build_.num_ctx) {
        CtxState& c = ctx_[in.ctx];
        if (c.busy && c.dir == in.dir) c.failed = true;
        record_error(in.ctx, kErrFraming);
      } else {
        global_err_ = true;
      }
      return out;
    }
    if (in.ctx >= build_.num_ctx) {
      global_err_ = true;
      fill_failed(out, in.bytes, false);
      return out;
    }
    CtxState& c = ctx_[in.ctx];
    if (!c.busy) {
      record_error(in.ctx, kErrIdleChunk);
      fill_failed(out, in.bytes, false);
      return out;
    }
    if (c.dir != in.dir) {
      record_error(in.ctx, kErrWrongDir);
      fill_failed(out, in.bytes, false);
      return out;
    }
    // Past the last chunk the context stays busy until its io_end beat leaves, but a chunk
    // there counts as one for an idle context
    if (c.io_done) {
      record_error(in.ctx, kErrIdleChunk);
      fill_failed(out, in.bytes, false);
      return out;
    }
    if (in.bytes > c.left) {
      record_error(in.ctx, kErrOverrun);
      const uint32_t held = c.held ? kBlockBytes : 0;
      fill_failed(out, static_cast<uint32_t>(c.open.size()) + in.bytes + held, true);
      c.open.clear();
      c.held = false;
      c.left = 0;
      c.io_done = true;
      c.failed = true;
      return out;
    }

    Bytes buffer = c.open;
    buffer.insert(buffer.end(), in.data.begin(), in.data.begin() + in.bytes);
    c.left -= in.bytes;
    const bool last = c.left == 0;
    out.io_end = last;
    if (last) c.io_done = true;

    // A failed descriptor's I/O holds no block and counts 16-byte pieces of the stream
    if (c.desc_failed) {
      const size_t emit = last ? buffer.size() : buffer.size() / kBlockBytes * kBlockBytes;
      fill_failed(out, static_cast<uint32_t>(emit), last);
      c.open.assign(buffer.begin() + static_cast<long>(emit), buffer.end());
      return out;
    }

    const size_t fail_from = in.fault_beat >= 0
                                 ? c.open.size() + static_cast<size_t>(in.fault_beat) *
                                                       build_.beat_bytes
                                 : SIZE_MAX;
    auto append = [&out](const uint8_t* data, size_t n, bool fail) {
      for (size_t i = 0; i < n; i++) {
        out.data.push_back(data != nullptr ? data[i] : 0);
        out.fail.push_back(fail ? 1 : 0);
      }
    };

    // Whole blocks whose output comes from one OpenSSL call over a prefix of the current unit
    std::vector<std::pair<size_t, uint32_t>> pending;
    auto flush = [&]() {
      if (pending.empty()) return;
      const size_t len = (static_cast<size_t>(pending.back().second) + 1) * kBlockBytes;
      const Bytes result = unit_output(c.cur, c.dir != 0, len);
      for (auto& p : pending) {
        std::memcpy(&out.data[p.first], &result[static_cast<size_t>(p.second) * kBlockBytes],
                    kBlockBytes);
      }
      pending.clear();
    };

    size_t pos = 0;
    while (true) {
      const bool tail = c.tail_bytes != 0 && c.block == c.full_blocks;
      const bool held = c.tail_bytes != 0 && c.block + 1 == c.full_blocks;
      const size_t len = tail ? c.tail_bytes : kBlockBytes;
      if (buffer.size() - pos < len) break;
      const size_t start = pos;
      pos += len;

      bool fail = c.failed;
      if (!fail && pos > fail_from) {
        c.failed = true;
        record_error(in.ctx, kErrFraming);
        fail = true;
      }
      if (!fail && (c.first_piece || c.block == 0)) {
        flush();
        uint32_t code = begin_unit(c);
        if (code != kErrNone) {
          c.failed = true;
          record_error(in.ctx, code);
          fail = true;
        }
      }
      c.first_piece = false;
      // Every piece, the recombined block included, reads its slot again
      if (!fail && !slot_still_good(c.cur)) {
        c.failed = true;
        record_error(in.ctx, kErrSlot);
        fail = true;
      }

      UnitState& u = c.cur;
      if (!fail) {
        size_t at = static_cast<size_t>(c.block) * kBlockBytes;
        if (u.in.size() < at + len) u.in.resize(at + len, 0);
        std::memcpy(&u.in[at], &buffer[start], len);
      }
      if (held) {
        c.held = true;
      } else if (tail) {
        // The stealing pair leaves as the held block's place, then the tail
        const size_t unit_bytes = static_cast<size_t>(c.full_blocks) * kBlockBytes + len;
        if (fail) {
          append(nullptr, kBlockBytes + len, true);
        } else {
          const Bytes result = unit_output(u, c.dir != 0, unit_bytes);
          append(&result[unit_bytes - kBlockBytes - len], kBlockBytes + len, false);
        }
        c.held = false;
      } else if (fail) {
        append(nullptr, kBlockBytes, true);
      } else {
        pending.emplace_back(out.data.size(), c.block);
        append(nullptr, kBlockBytes, false);
      }

      // Position of the next piece
      c.block++;
      if (c.block >= c.full_blocks + (c.tail_bytes != 0 ? 1u : 0u)) {
        flush();
        c.block = 0;
        if (c.unit == UINT64_MAX) c.unit_wrapped = true;
        c.unit++;
        c.cur = UnitState{};
      }
    }
    flush();
    if (!c.failed && fail_from != SIZE_MAX && fail_from < buffer.size()) {
      c.failed = true;
      record_error(in.ctx, kErrFraming);
    }
    c.open.assign(buffer.begin() + static_cast<long>(pos), buffer.end());
    if (last && (!c.open.empty() || c.held)) {
      // The descriptor checks keep a clean I/O from ending inside a piece
      std::fprintf(stderr, "model: context %u ends its I/O inside a piece\n", in.ctx);
      append(nullptr, c.open.size() + (c.held ? kBlockBytes : 0), true);
      c.open.clear();
      c.held = false;
    }
    out.bytes = static_cast<uint32_t>(out.data.size());
    return out;
  }

  // The last beat of an egress chunk with io_end was accepted
  void io_end_accepted(uint32_t ctx) {
    if (ctx < build_.num_ctx) ctx_[ctx] = CtxState{};
  }

  // Register read, expected response
  ApbExpect read(uint32_t addr) const {
    ApbExpect e;
    const uint32_t ns_sel = stage_.ns_sel & 0x1Fu;
    const uint32_t slot_sel = stage_.slot_sel & 0xFFu;
    const uint32_t ctx_sel = stage_.ctx_sel & 0xFFu;
    switch (addr) {
      case reg::kId:
        e.data = kIdValue;
        break;
      case reg::kBuild:
        e.data = static_cast<uint32_t>(build_.lanes) | (build_.num_slots << 4) |
                 (build_.num_ctx << 13) | (build_.num_ns << 22);
        break;
      case reg::kStatus:
        e.data = (kek_valid_ ? 1u : 0u) | (km_ready_ ? 2u : 0u);
        if (!km_ready_) e.mask &= ~2u;
        break;
      case reg::kIrqStatus:
        e.data = irq_status();
        if (load_busy_) e.mask &= ~kIrqLoadDone;
        if (zero_busy_) e.mask &= ~kIrqZeroDone;
        if (ns_busy_) e.mask &= ~kIrqNsDone;
        break;
      case reg::kIrqEnable:
        e.data = irq_enable_;
        if (!stage_.irq_enable_known) e.mask = 0;
        break;
      case reg::kNsSel:
        read_staged(e, ns_sel, 0);
        break;
      case reg::kNsCfg:
        read_staged(e, stage_.cfg & 0x3F0FFF03u, 1);
        break;
      case reg::kNsUnit:
        read_staged(e, stage_.unit & 0x1FFFFFFu, 2);
        break;
      case reg::kNsFirstLo:
      case reg::kNsFirstHi:
      case reg::kNsLastLo:
      case reg::kNsLastHi: {
        const uint32_t index = (addr - reg::kNsFirstLo) / 4;
        read_staged(e, stage_.range[index], 3 + index);
        break;
      }
      case reg::kNsCmd:
        e.data = (ns_busy_ ? 1u : 0u) | (ns_result_ << 4);
        e.mask = ns_busy_ ? 0u : 0xFFFFFFFEu;
        break;
      case reg::kNsState:
        if (ns_sel < build_.num_ns) {
          e.data = (ns_[ns_sel].enable ? 1u : 0u) | (ns_[ns_sel].epoch << 16);
          if (ns_busy_) e.mask = 0;
        } else {
          e.mask = 0;
        }
        break;
      case reg::kKeyLen:
        read_staged(e, stage_.key_len & 0x7Fu, 7);
        break;
      case reg::kSlotCmd:
        e.mask = 0;
        e.slverr_known = false;
        break;
      case reg::kLoadStatus:
        e.data = (load_busy_ ? 1u : 0u) | (load_result_ << 4) | (load_slot_ << 8);
        e.mask = load_busy_ ? 0u : 0xFFFFFFFEu;
        break;
      case reg::kZeroStatus:
        e.data = (zero_busy_ ? 1u : 0u) | (zero_done_ ? 2u : 0u) | (zero_slot_ << 8);
        e.mask = zero_busy_ ? ~3u : ~1u;
        break;
      case reg::kSlotSel:
        read_staged(e, slot_sel, 8);
        break;
      case reg::kSlotState:
        if (slot_sel < build_.num_slots) {
          const Slot& s = slots_[slot_sel];
          e.data = (s.valid ? 1u : 0u) | (s.closing ? 2u : 0u) | (s.key256 ? 4u : 0u);
          e.mask = 0x0000FFFFu;
          if (!s.valid) e.mask &= ~4u;
          if (s.closing || (load_busy_ && load_slot_ == slot_sel)) e.mask &= ~7u;
        } else {
          e.mask = 0;
        }
        break;
      case reg::kCtxSel:
        read_staged(e, ctx_sel, 9);
        break;
      case reg::kCtxState:
        if (ctx_sel < build_.num_ctx) {
          const CtxState& c = ctx_[ctx_sel];
          e.data = (c.busy ? 1u : 0u) | (c.dir != 0 ? 2u : 0u) | (err_[ctx_sel] << 8);
          e.mask = ~4u;
          if (!c.busy) e.mask &= ~2u;
        } else {
          e.mask = 0;
        }
        break;
      case reg::kDescErr:
        e.data = (desc_err_ ? 1u : 0u) | (desc_err_cause_ << 1) | (desc_err_ctx_ << 8);
        if (!desc_err_) e.mask = ~0xFF06u;
        break;
      case reg::kGlobalErr:
        e.data = global_err_ ? 1u : 0u;
        break;
      default:
        if (in_array(addr, reg::kKeyWrap0, reg::kKeyWrapWords)) {
          e.data = 0;
        } else if (in_array(addr, reg::kCtxErrPend0, reg::kCtxErrPendWords)) {
          e.data = pend_word((addr - reg::kCtxErrPend0) / 4);
        } else {
          e.mask = 0;
          e.slverr = true;
        }
        break;
    }
    return e;
  }

  // Register write, applied as the access completes
  ApbExpect write(uint32_t addr, uint32_t data, uint32_t strb) {
    ApbExpect e;
    e.mask = 0;
    switch (addr) {
      case reg::kId:
      case reg::kBuild:
      case reg::kStatus:
      case reg::kNsState:
      case reg::kLoadStatus:
      case reg::kZeroStatus:
      case reg::kSlotState:
      case reg::kCtxState:
        e.slverr = true;
        break;
      case reg::kIrqStatus:
        if (strb == 0xFu) irq_status_ &= ~(data & 0x1Eu);
        break;
      case reg::kIrqEnable:
        irq_enable_ = merge(stage_.irq_enable_known ? irq_enable_ : 0, data, strb) & 0x1Fu;
        if (strb == 0xFu) stage_.irq_enable_known = true;
        break;
      case reg::kNsSel:
        write_staged(stage_.ns_sel, data, strb, 0x1Fu, 0);
        break;
      case reg::kNsCfg:
        write_staged(stage_.cfg, data, strb, 0x3F0FFF03u, 1);
        break;
      case reg::kNsUnit:
        write_staged(stage_.unit, data, strb, 0x1FFFFFFu, 2);
        break;
      case reg::kNsFirstLo:
      case reg::kNsFirstHi:
      case reg::kNsLastLo:
      case reg::kNsLastHi: {
        const uint32_t index = (addr - reg::kNsFirstLo) / 4;
        write_staged(stage_.range[index], data, strb, 0xFFFFFFFFu, 3 + index);
        break;
      }
      case reg::kNsCmd:
        if (strb != 0xFu || ns_busy_) {
          e.slverr = true;
        } else if (data & 1u) {
          ns_result_ = commit();
          ns_busy_ = true;
          irq_status_ |= kIrqNsDone;
        } else if (data & 2u) {
          ns_result_ = disable();
          ns_busy_ = true;
          irq_status_ |= kIrqNsDone;
        }
        break;
      case reg::kKeyLen:
        write_staged(stage_.key_len, data, strb, 0x7Fu, 7);
        break;
      case reg::kSlotCmd:
        e.slverr = slot_command(data, strb);
        break;
      case reg::kSlotSel:
        write_staged(stage_.slot_sel, data, strb, 0xFFu, 8);
        break;
      case reg::kCtxSel:
        write_staged(stage_.ctx_sel, data, strb, 0xFFu, 9);
        break;
      case reg::kDescErr:
        if ((data & 1u) && strb == 0xFu) {
          desc_err_ = false;
          desc_err_cause_ = 0;
          desc_err_ctx_ = 0;
        }
        break;
      case reg::kGlobalErr:
        if ((data & 1u) && strb == 0xFu) global_err_ = false;
        break;
      default:
        if (in_array(addr, reg::kKeyWrap0, reg::kKeyWrapWords)) {
          stage_.wrap[(addr - reg::kKeyWrap0) / 4] = data;
        } else if (in_array(addr, reg::kCtxErrPend0, reg::kCtxErrPendWords)) {
          if (strb == 0xFu) {
            uint32_t word = (addr - reg::kCtxErrPend0) / 4;
            for (uint32_t b = 0; b < 32; b++) {
              uint32_t ctx = 32 * word + b;
              if ((data >> b & 1u) && ctx < build_.num_ctx) err_[ctx] = kErrNone;
            }
          }
        } else {
          e.slverr = true;
        }
        break;
    }
    return e;
  }

  // Checks a read value beyond the mask; returns an empty string when it is consistent
  std::string observe(uint32_t addr, uint32_t value) {
    if (addr != reg::kSlotState) return "";
    uint32_t slot = stage_.slot_sel & 0xFFu;
    if (slot >= build_.num_slots) return "";
    Slot& s = slots_[slot];
    if (s.closing || (load_busy_ && load_slot_ == slot)) return "";
    uint32_t gen = value >> 16;
    std::string message;
    if (s.gen_seen) {
      bool changed = gen != s.gen_value;
      bool expect_changed = s.changes != s.changes_seen;
      if (changed != expect_changed) {
        char text[160];
        std::snprintf(text, sizeof(text),
                      "slot %u generation %s (was 0x%04x, now 0x%04x, %u changes since)", slot,
                      changed ? "changed unexpectedly" : "did not change", s.gen_value, gen,
                      s.changes - s.changes_seen);
        message = text;
      }
    }
    s.gen_seen = true;
    s.gen_value = gen;
    s.changes_seen = s.changes;
    return message;
  }

  // Key material of a valid slot, for tests that check a slot by traffic
  const Bytes& slot_key(uint32_t slot) const { return slots_[slot].key; }

  // Scoreboard hook for commands that meet traffic. Which pieces a command fails depends on the
  // cycle, so after such an I/O the testbench sets the code it decided the context holds.
  void set_ctx_error(uint32_t ctx, uint32_t code) {
    if (ctx < build_.num_ctx) err_[ctx] = code;
  }

 private:
  struct TweakSnap {
    bool ok = false;
    uint32_t code = kErrNone;
    uint32_t slot = 0;
    uint32_t changes = 0;
  };

  struct UnitState {
    uint64_t n = 0;
    bool key256 = false;
    Bytes key;
    Bytes in;
    uint32_t slot = 0;
    uint32_t changes = 0;
  };

  struct CtxState {
    bool busy = false;
    int dir = 0;
    bool io_done = false;
    bool failed = false;
    bool desc_failed = false;
    bool held = false;
    bool first_piece = true;
    uint32_t ns = 0;
    uint32_t epoch = 0;
    uint32_t full_blocks = 1;
    uint32_t tail_bytes = 0;
    uint64_t unit = 0;
    bool unit_wrapped = false;
    uint32_t block = 0;
    uint64_t left = 0;
    Bytes open;
    TweakSnap first;
    UnitState cur;
  };

  struct NsEntry : NsConfig {
    bool enable = false;
    uint32_t epoch = 0;
  };

  struct Slot {
    bool valid = false;
    bool closing = false;
    bool key256 = false;
    Bytes key;
    uint32_t changes = 0;
    bool gen_seen = false;
    uint32_t gen_value = 0;
    uint32_t changes_seen = 0;
  };

  struct Staging {
    uint32_t ns_sel = 0;
    uint32_t cfg = 0;
    uint32_t unit = 0;
    std::array<uint32_t, 4> range{};
    uint32_t key_len = 0;
    uint32_t slot_sel = 0;
    uint32_t ctx_sel = 0;
    std::array<uint32_t, reg::kKeyWrapWords> wrap{};
    std::array<bool, 10> known{};
    bool irq_enable_known = false;
  };

  uint32_t irq_status() const {
    uint32_t status = irq_status_ & 0x1Eu;
    for (uint32_t ctx = 0; ctx < build_.num_ctx; ctx++) {
      if (err_[ctx] != kErrNone) status |= kIrqCtxErr;
    }
    return status;
  }

  uint32_t pend_word(uint32_t word) const {
    uint32_t bits = 0;
    for (uint32_t b = 0; b < 32; b++) {
      uint32_t ctx = 32 * word + b;
      if (ctx < build_.num_ctx && err_[ctx] != kErrNone) bits |= 1u << b;
    }
    return bits;
  }

  void record_error(uint32_t ctx, uint32_t code) {
    if (ctx < build_.num_ctx && err_[ctx] == kErrNone) err_[ctx] = code;
  }

  static uint32_t merge(uint32_t old_value, uint32_t value, uint32_t strb) {
    uint32_t bytes = 0;
    for (int b = 0; b < 4; b++) {
      if (strb & (1u << b)) bytes |= 0xFFu << (8 * b);
    }
    return (old_value & ~bytes) | (value & bytes);
  }

  static bool in_array(uint32_t addr, uint32_t base, uint32_t words) {
    return addr >= base && addr < base + 4 * words && addr % 4 == 0;
  }

  // A staging register reads as unknown until a write with every strobe
  void read_staged(ApbExpect& e, uint32_t value, uint32_t known) const {
    e.data = value;
    if (!stage_.known[known]) e.mask = 0;
  }

  void write_staged(uint32_t& field, uint32_t data, uint32_t strb, uint32_t mask,
                    uint32_t known) {
    field = merge(field, data, strb) & mask;
    stage_.known[known] = stage_.known[known] || strb == 0xFu;
  }

  // OpenSSL XTS over the first len bytes of the unit
  static Bytes unit_output(const UnitState& u, bool decrypt, size_t len) {
    Bytes result(len);
    if (!xts_unit(u.key256, u.key.data(), u.n, decrypt, u.in.data(), result.data(), len)) {
      std::fprintf(stderr, "model: OpenSSL XTS failed\n");
    }
    return result;
  }

  static void fill_failed(ExpectedChunk& out, uint32_t bytes, bool io_end) {
    out.bytes = bytes;
    out.io_end = io_end;
    out.data.assign(bytes, 0);
    out.fail.assign(bytes, 1);
  }

  // Tweak for a unit as the tweak generator makes it
  TweakSnap make_tweak(uint32_t ns, uint32_t epoch, uint64_t unit, bool wrapped) const {
    TweakSnap snap;
    if (wrapped) {
      snap.code = kErrUnitWrap;
      return snap;
    }
    const NsEntry& e = ns_[ns];
    if (!e.enable) {
      snap.code = kErrNsDisabled;
      return snap;
    }
    if (e.epoch != epoch) {
      snap.code = kErrEpoch;
      return snap;
    }
    if (unit < e.first || unit > e.last) {
      snap.code = kErrScope;
      return snap;
    }
    const uint32_t slot = static_cast<uint32_t>(e.slot_of(unit));
    if (slot >= build_.num_slots || !slots_[slot].valid || slots_[slot].closing) {
      snap.code = kErrSlot;
      return snap;
    }
    snap.ok = true;
    snap.slot = slot;
    snap.changes = slots_[slot].changes;
    return snap;
  }

  // Checks at the first piece of a unit; loads the unit key on success
  uint32_t begin_unit(CtxState& c) {
    TweakSnap snap = c.first_piece ? c.first : make_tweak(c.ns, c.epoch, c.unit, c.unit_wrapped);
    if (!snap.ok) return snap.code;
    const NsEntry& e = ns_[c.ns];
    if (!e.enable || e.epoch != c.epoch) return kErrEpoch;
    const Slot& s = slots_[snap.slot];
    if (!s.valid || s.closing || s.changes != snap.changes) return kErrSlot;
    c.cur = UnitState{};
    c.cur.n = c.unit;
    c.cur.key256 = s.key256;
    c.cur.key = s.key;
    c.cur.slot = snap.slot;
    c.cur.changes = snap.changes;
    return kErrNone;
  }

  bool slot_still_good(const UnitState& u) const {
    const Slot& s = slots_[u.slot];
    return s.valid && !s.closing && s.changes == u.changes;
  }

  // Descriptor checks against the namespace, in the specification's order
  uint32_t descriptor_code(const Descriptor& d) const {
    if (d.ns >= build_.num_ns || !ns_[d.ns].enable) return kErrNsDisabled;
    const NsEntry& e = ns_[d.ns];
    const uint32_t code =
        sj_desc::entry_code(d.unit, d.block, d.bytes, e.unit_bytes, e.first, e.last);
    if (code != kErrNone) return code;
    if (d.block != 0 && !jump_built) return kErrJumpMissing;
    return kErrNone;
  }

  uint32_t commit() {
    uint32_t ns = stage_.ns_sel & 0x1Fu;
    if (ns >= build_.num_ns) return kCommitIndex;
    if (ns_[ns].enable) return kCommitEnabled;
    NsEntry e;
    e.set_cfg_word(stage_.cfg);
    e.unit_bytes = stage_.unit & 0x1FFFFFFu;
    e.first = static_cast<uint64_t>(stage_.range[1]) << 32 | stage_.range[0];
    e.last = static_cast<uint64_t>(stage_.range[3]) << 32 | stage_.range[2];
    if (e.unit_bytes < kBlockBytes || e.unit_bytes > (1u << 24)) return kCommitUnitSize;
    if (e.first > e.last) return kCommitRange;
    u128 reach = e.rotate ? u128(e.base) + e.modulus - 1
                          : u128(e.base) + (e.last >> e.shift) - (e.first >> e.shift);
    if (reach >= build_.num_slots) return kCommitSlots;
    // Units of one key inside the range: at most 2^s for linear, and never more than the range
    u128 range = u128(e.last - e.first) + 1;
    u128 units_per_key = e.rotate ? (range + e.modulus - 1) / e.modulus
                                  : std::min(u128(1) << e.shift, range);
    u128 limit = u128(1) << (e.limit44 ? 44 : 36);
    // A tail counts as a block
    const u128 unit_blocks = (e.unit_bytes + kBlockBytes - 1) / kBlockBytes;
    if (units_per_key * unit_blocks > limit) return kCommitLimit;
    e.enable = true;
    e.epoch = (ns_[ns].epoch + 1) & 0xFFFFu;
    ns_[ns] = e;
    return kCommitOk;
  }

  uint32_t disable() {
    uint32_t ns = stage_.ns_sel & 0x1Fu;
    if (ns >= build_.num_ns) return kCommitIndex;
    ns_[ns].enable = false;
    return kCommitOk;
  }

  // Returns true for PSLVERR
  bool slot_command(uint32_t data, uint32_t strb) {
    if (strb != 0xFu || !km_ready_) return true;
    uint32_t slot = data & 0xFFu;
    bool key256 = (data >> 8 & 1u) != 0;
    uint32_t op = (data >> 12) & 3u;
    if (op == 1) {
      if (load_busy_) return true;
      load_busy_ = true;
      load_slot_ = slot;
      load_result_ = load(slot, key256);
      irq_status_ |= kIrqLoadDone;
      return false;
    }
    if (op == 2) {
      if (zero_busy_) return true;
      zero_busy_ = true;
      zero_done_ = false;
      zero_slot_ = slot;
      if (slot < build_.num_slots) {
        if (load_busy_ && load_slot_ == slot) load_result_ = kLoadAborted;
        Slot& s = slots_[slot];
        s.valid = false;
        s.closing = true;
        s.key256 = false;
        s.key.clear();
        s.changes++;
      }
      irq_status_ |= kIrqZeroDone;
      return false;
    }
    return true;
  }

  uint32_t load(uint32_t slot, bool key256) {
    if (!kek_valid_) return kLoadNoKek;
    if (slot >= build_.num_slots) return kLoadSlotRange;
    Slot& s = slots_[slot];
    if (s.valid || s.closing) return kLoadOccupied;
    uint32_t want = key256 ? 72u : 40u;
    if ((stage_.key_len & 0x7Fu) != want) return kLoadSize;
    Bytes wrapped(want);
    for (uint32_t i = 0; i < want; i++) {
      wrapped[i] = static_cast<uint8_t>(stage_.wrap[i / 4] >> (8 * (i % 4)));
    }
    Bytes key;
    if (!key_unwrap(kek_.data(), wrapped, key)) return kLoadIntegrity;
    size_t half = key.size() / 2;
    if (std::memcmp(key.data(), key.data() + half, half) == 0) return kLoadSameKeys;
    s.valid = true;
    s.key256 = key256;
    s.key = key;
    s.changes++;
    return kLoadOk;
  }

  BuildConfig build_;
  std::vector<CtxState> ctx_;
  std::vector<uint32_t> err_;
  std::vector<NsEntry> ns_;
  std::vector<Slot> slots_;
  Staging stage_;
  std::array<uint8_t, 32> kek_{};
  bool kek_valid_ = false;
  bool km_ready_ = false;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  bool desc_err_ = false;
  uint32_t desc_err_cause_ = 0;
  uint32_t desc_err_ctx_ = 0;
  bool global_err_ = false;
  bool ns_busy_ = false;
  uint32_t ns_result_ = 0;
  bool load_busy_ = false;
  uint32_t load_result_ = 0;
  uint32_t load_slot_ = 0;
  bool zero_busy_ = false;
  bool zero_done_ = false;
  uint32_t zero_slot_ = 0;
  std::array<uint64_t, 2> serial_{};
};

}  // namespace sj
