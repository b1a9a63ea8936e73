// Top-level testbench environment: drivers, receivers, scoreboard and register helpers
#pragma once

#include <verilated.h>

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "../model/sj_model.h"
#include "Vsj_top.h"

namespace tb {

using sj::Bytes;

constexpr int kEnc = 0;
constexpr int kDec = 1;

using BeatPort = decltype(Vsj_top::enc_in_tdata);
constexpr int kBeatBytes = static_cast<int>(sizeof(BeatPort));
constexpr int kLanes = kBeatBytes / 16;

const char* dir_name(int dir);
std::string format(const char* fmt, ...);

sj::Descriptor make_desc(uint32_t ctx, int dir, uint32_t ns, uint64_t unit, uint32_t bytes,
                         uint32_t block = 0);

struct BeatTx {
  Bytes data;
  bool last = false;
  uint32_t ctx = 0;
  uint32_t bytes = 0;
};

struct ChunkTx {
  sj::ChunkIn in;
  std::vector<BeatTx> beats;
  int64_t wait_desc = -1;  // descriptor that must be accepted before the first beat
  bool no_gap = false;     // first beat in the first cycle the gate allows
};

struct DescTx {
  sj::Descriptor desc;
  int64_t id = 0;
  bool wait_free = true;  // hold until the context is free
};

struct IoSpec {
  uint32_t ctx = 0;
  int dir = kEnc;
  uint32_t ns = 0;
  uint64_t unit = 0;
  uint32_t block = 0;
  uint32_t bytes = 0;
  std::vector<uint32_t> chunks;
  Bytes payload;
};

// Trickle holds tready low for long stretches and then raises it for single cycles
enum class Ready { Always, Random, Bursty, Trickle };

struct ApbOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint32_t strb = 0xF;
  bool done = false;
  uint32_t rdata = 0;
  bool slverr = false;
};

// A key held by a slot, from the write of its load to its zeroize
struct SlotKey {
  Bytes key;
  bool key256 = false;
  uint64_t loaded = 0;
  uint64_t zeroized = UINT64_MAX;
  uint64_t zero_done = UINT64_MAX;
};

// A slot or namespace command as the APB saw it. `done` is the sampling cycle of the read
// that first showed it finished.
struct Command {
  enum Kind { Load, Zeroize, Disable, Commit };
  Kind kind = Load;
  uint32_t target = 0;
  uint64_t write = 0;
  uint64_t done = UINT64_MAX;
};

struct ZeroizeTiming {
  uint64_t write = 0;
  uint64_t irq = UINT64_MAX;        // first cycle irq was seen high
  uint64_t done_read = 0;           // first read showing done
  uint64_t busy_read = 0;           // last read still showing busy, 0 if none
  uint32_t status = 0;
};

// The latest beat taken on an egress port, as the port showed it. `first` marks the first beat
// after a tlast beat, or after reset.
struct EgressBeat {
  uint64_t cycle = UINT64_MAX;
  uint32_t ctx = 0;
  bool error = false;
  bool last = false;
  bool first = false;
};

// Totals of the scoreboard for I/Os that met a command
struct TrafficStats {
  uint64_t exposed_ios = 0;
  uint64_t failed_ios = 0;
  uint64_t good_pieces = 0;
  uint64_t failed_pieces = 0;
  uint64_t units_old_key = 0;
  uint64_t units_new_key = 0;
  uint64_t old_key_to_new = 0;            // I/Os that moved from one key to a later one
  uint64_t good_after_zeroize = 0;        // correct pieces of a slot leaving after its zeroize
  uint64_t certain_fail_pieces = 0;       // failed pieces that had to fail by timing
  std::map<uint64_t, uint64_t> good_after_zeroize_at;  // by the write cycle of the zeroize
  // Descriptors of a namespace with tails whose checks overlapped a disable or commit of it
  uint64_t tailed_met = 0;
  // Descriptors that may have failed or run with different egress byte counts, and how each
  // turned out: failed, ran, or either one fits every beat
  uint64_t two_outcomes = 0;
  uint64_t two_failed = 0;
  uint64_t two_ran = 0;
  uint64_t two_either = 0;
  uint64_t two_decided_by_count = 0;
  uint64_t longest_desc_wait = 0;  // cycles from desc_valid to the handshake
};

// Cycle stamps of one chunk for the latency measurement
struct ChunkTiming {
  std::vector<uint64_t> in_cycles;
  std::vector<uint64_t> out_cycles;
};

// Cycle stamps of every byte of an I/O in stream order. `out_beat` counts the egress beats of
// the direction, so two bytes with the same count left in one beat.
struct ByteTiming {
  std::vector<uint64_t> in_cycle;
  std::vector<uint64_t> out_cycle;
  std::vector<uint64_t> out_beat;
};

class Env {
 public:
  Env(VerilatedContext* context, const std::string& test, uint64_t seed);
  ~Env();

  // Test outcome
  [[noreturn]] void fail(const std::string& message);
  void mismatch(const std::string& message);
  void check(bool condition, const std::string& message);
  const std::string& first_mismatch() const { return first_mismatch_; }
  uint64_t mismatches() const { return mismatches_; }
  void count_check(uint64_t n = 1) { checks_ += n; }
  uint64_t checks() const { return checks_; }
  void note(const std::string& message);
  std::mt19937_64& rng() { return rng_; }
  uint64_t rand_range(uint64_t low, uint64_t high);
  bool chance(int percent);

  // Clocking
  void step();
  void run(uint64_t cycles);
  void wait_until(const std::function<bool()>& done, uint64_t max_cycles, const std::string& what);
  bool pending() const;
  void drain(uint64_t max_cycles = 400000);
  uint64_t cycle() const { return cycle_; }

  // Reset
  void reset(int cycles);
  void assert_reset();
  void release_reset();
  bool in_reset() const { return !rst_n_; }

  // Root of trust
  void set_kek(const Bytes& kek, bool valid);
  const Bytes& kek() const { return kek_; }

  // APB
  void apb_start(const ApbOp& op);
  bool apb_idle() const { return apb_phase_ == 0; }
  ApbOp apb(bool write, uint32_t addr, uint32_t data = 0, uint32_t strb = 0xF);
  uint32_t rd(uint32_t addr);
  uint32_t rd_raw(uint32_t addr);
  void wr(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  uint32_t poll(uint32_t addr, uint32_t mask, uint32_t value, uint64_t max_cycles,
                const std::string& what);

  // Setup helpers
  void start(bool kek_valid = true);
  void wait_km_ready();
  Bytes random_key(bool key256);
  uint32_t load_wrapped(uint32_t slot, bool key256, const Bytes& wrapped, uint32_t key_len);
  uint32_t load_key(uint32_t slot, bool key256, const Bytes& key, uint32_t expect = sj::kLoadOk);
  uint32_t zeroize(uint32_t slot, uint64_t* cycles_taken = nullptr);
  ZeroizeTiming zeroize_timed(uint32_t slot);
  void start_zeroize(uint32_t slot);
  void finish_zeroize(uint32_t slot);
  uint32_t commit_ns(uint32_t ns, const sj::NsConfig& cfg, uint32_t expect = sj::kCommitOk);
  uint32_t disable_ns(uint32_t ns, uint32_t expect = sj::kCommitOk);
  void write_ns_staging(uint32_t ns, const sj::NsConfig& cfg);
  void check_status_regs();
  void check_ctx_state(uint32_t ctx);
  void expect_ctx_error(uint32_t ctx, uint32_t code);
  void clear_errors();
  std::vector<bool> load_slots(uint32_t first, uint32_t count);

  // Commands that meet traffic
  const TrafficStats& stats() const { return stats_; }
  const std::vector<Command>& commands() const { return commands_; }
  const std::vector<SlotKey>& slot_keys(uint32_t slot) const { return slot_keys_.at(slot); }
  void check_ctx_codes();
  void check_ctx_code(uint32_t ctx);
  bool ctx_code_exact(uint32_t ctx) const { return ctx_codes_.at(ctx).empty(); }

  // Traffic
  Bytes random_bytes(size_t n);
  int64_t post_desc(const sj::Descriptor& desc, bool wait_free = true);
  void post_chunk(int dir, uint32_t ctx, const Bytes& data, int64_t wait_desc = -1,
                  bool no_gap = false);
  void post_chunk_tx(int dir, ChunkTx chunk);
  ChunkTx make_chunk(int dir, uint32_t ctx, const Bytes& data) const;
  IoSpec make_io(uint32_t ctx, int dir, uint32_t ns, uint64_t unit, uint32_t bytes,
                 const std::function<uint32_t(uint32_t)>& sizer);
  int64_t post_io(const IoSpec& io, bool no_gap = false);
  void post_interleaved(std::vector<IoSpec> ios, size_t max_active, bool round_robin = false);
  // Decrypts the captured ciphertext of each write in new chunks and checks the plaintext
  void read_back(const std::vector<IoSpec>& writes, size_t max_active);
  uint32_t random_chunk_size(uint32_t left);

  // Agent settings
  void set_gap(int percent) { gap_percent_ = percent; }
  void set_ready(Ready mode, int percent = 70) {
    ready_mode_ = mode;
    ready_percent_ = percent;
  }
  void set_capture(bool on) { capture_ = on; }
  // Called at the end of every cycle, after the rising edge
  void set_cycle_hook(std::function<void()> hook) { cycle_hook_ = std::move(hook); }
  Bytes& captured(int dir, uint32_t ctx) { return capture_data_[dir][ctx]; }
  void set_timing(bool on) { timing_ = on; }
  std::map<uint64_t, ChunkTiming>& timing(int dir) { return timing_data_[dir]; }
  // The running I/O of a context, or its last one when it has ended with timing on
  ByteTiming byte_timing(uint32_t ctx) const;
  uint64_t egress_beats(int dir) const { return egress_beats_[dir]; }
  const EgressBeat& last_egress_beat(int dir) const { return last_egress_beat_[dir]; }
  // Ingress cycles lost to the testbench (head chunk waiting for its descriptor) and to the
  // design (beat offered, tready low)
  uint64_t ingress_gated(int dir) const { return ingress_gated_[dir]; }
  uint64_t ingress_stalled(int dir) const { return ingress_stalled_[dir]; }
  uint64_t ingress_beats(int dir) const { return ingress_beats_[dir]; }
  size_t ingress_queued(int dir) const { return ingress_[dir].queue.size(); }
  // The descriptor on the port, while it waits for its handshake, and its first cycle there
  const sj::Descriptor* desc_on_port() const { return desc_valid_ ? &desc_current_.desc : nullptr; }
  uint64_t desc_presented() const { return desc_presented_; }
  uint64_t desc_accept_cycle(int64_t id) const;
  uint64_t first_beat_cycle(int64_t id) const;
  uint64_t io_end_cycle(uint32_t ctx) const;
  sj::DescOutcome desc_outcome(int64_t id) const;

  VerilatedContext& context() { return *context_; }
  Vsj_top& top() { return *top_; }
  sj::Model& model() { return model_; }
  const sj::BuildConfig& build() const { return build_; }
  const std::string& test_name() const { return test_; }

 private:
  struct Ingress {
    std::deque<ChunkTx> queue;
    size_t beat = 0;
    bool valid = false;
    uint64_t serial = 0;
    bool tracked = false;
    size_t track_base = 0;
  };
  struct Egress {
    std::deque<sj::ExpectedChunk> expected;
    std::deque<bool> tracked;
    size_t beat = 0;
    bool ready = false;
    int burst_left = 0;
    bool burst_on = true;
    int releases_left = 0;
    // Chunk in progress of an I/O with two outcomes, and its chunk index under each outcome
    bool open_choice = false;
    uint32_t choice_ctx = 0;
    uint32_t choice_bytes = 0;
    bool choice_io_end = false;
    std::vector<size_t> choice_chunk;
  };

  void drive_ingress(int dir);
  void sample_ingress(int dir);
  void drive_egress(int dir);
  void sample_egress(int dir);
  void drive_desc();
  void sample_desc();
  void drive_apb();
  void sample_apb();
  void check_reset_outputs();
  void clear_agents();

  // One way a descriptor may have gone when its checks met a namespace command. Outcomes with
  // the same egress byte counts are merged: a failed descriptor or a unit size that is a whole
  // number of blocks counts flat 16-byte pieces, a unit with a tail holds its held block.
  struct IoOutcome {
    bool alive = true;
    bool stealing = false;
    bool may_fail = false;
    std::set<uint32_t> codes;
    bool may_run = false;
    sj::NsConfig cfg;
    size_t next = 0;  // first chunk not yet seen on egress
  };
  struct OutChunk {
    uint64_t serial = 0;
    bool last = false;
    std::vector<uint32_t> bytes;  // egress bytes under each outcome
  };
  // A namespace entry from a disable or commit, with the cycles of its write and done read
  struct NsChange {
    uint64_t write = 0;
    uint64_t done = UINT64_MAX;
    bool enable = false;
    sj::NsConfig cfg;
  };

  // Every accepted I/O, kept until its io_end beat for the command rule
  struct IoTrack {
    bool active = false;
    bool cfg_known = false;
    bool exposed = false;
    bool cleared = false;
    sj::Descriptor desc;
    sj::NsConfig cfg;
    uint64_t presented = 0;
    uint64_t accepted = 0;
    uint32_t code_before = 0;
    std::vector<uint32_t> unit_slots;
    Bytes in;
    std::vector<uint64_t> in_cycle;
    Bytes out;
    std::vector<uint64_t> out_cycle;
    std::vector<uint64_t> out_beat;
    std::vector<uint8_t> out_error;
    std::vector<IoOutcome> outcomes;  // empty unless the descriptor has two outcomes
    size_t model_outcome = 0;
    std::vector<OutChunk> chunks;
  };
  void open_track(uint32_t ctx, const sj::Descriptor& desc, const sj::DescOutcome& outcome);
  void resolve_units(IoTrack& io);
  void follow_outcomes(uint32_t ctx, IoTrack& io, const sj::DescOutcome& outcome);
  uint64_t completed_bytes(const IoTrack& io, const IoOutcome& outcome, uint64_t in_bytes) const;
  void add_choice_chunk(IoTrack& io, uint32_t in_bytes, const sj::ExpectedChunk& expected);
  bool start_choice_chunk(int dir, uint32_t ctx, uint32_t bytes, bool io_end);
  void sample_choice_beat(int dir, uint32_t ctx, uint32_t bytes, bool last, bool error,
                          bool io_end, const Bytes& data);
  void settle_before(int dir, uint32_t ctx, uint64_t serial);
  void judge_outcomes(uint32_t ctx, IoTrack& io, bool& failed, std::set<uint32_t>& codes);
  bool relevant(const IoTrack& io, const Command& command) const;
  void update_exposure(IoTrack& io);
  void close_track(uint32_t ctx);
  void check_exposed(uint32_t ctx, IoTrack& io, bool& failed, std::set<uint32_t>& codes);
  uint64_t record_command(Command::Kind kind, uint32_t target);
  void command_done(uint64_t index);
  uint32_t finish_ns_command(uint32_t ns, uint64_t index, bool changed, uint32_t expect,
                             const char* what);

  std::string test_;
  VerilatedContext* context_;
  std::unique_ptr<Vsj_top> top_;
  sj::BuildConfig build_;
  sj::Model model_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t last_progress_ = 0;
  bool rst_n_ = false;

  Ingress ingress_[2];
  Egress egress_[2];
  std::deque<DescTx> desc_queue_;
  bool desc_valid_ = false;
  DescTx desc_current_;
  uint64_t desc_presented_ = 0;
  int64_t next_desc_id_ = 0;
  std::map<int64_t, uint64_t> desc_accepted_;
  std::map<int64_t, sj::DescOutcome> desc_outcomes_;
  std::map<int64_t, uint64_t> first_beat_;
  std::vector<uint64_t> ctx_free_cycle_;

  int apb_phase_ = 0;
  ApbOp apb_op_;

  int gap_percent_ = 20;
  Ready ready_mode_ = Ready::Random;
  int ready_percent_ = 70;
  bool trace_ = false;
  bool keep_going_ = false;
  uint64_t mismatches_ = 0;
  std::string first_mismatch_;
  bool capture_ = false;
  std::map<uint32_t, Bytes> capture_data_[2];
  bool timing_ = false;
  std::map<uint64_t, ChunkTiming> timing_data_[2];
  std::map<uint32_t, ByteTiming> ended_timing_;
  uint64_t egress_beats_[2] = {0, 0};
  EgressBeat last_egress_beat_[2];
  uint64_t ingress_beats_[2] = {0, 0};
  uint64_t ingress_gated_[2] = {0, 0};
  uint64_t ingress_stalled_[2] = {0, 0};
  Bytes kek_;
  bool kek_valid_ = false;

  std::vector<IoTrack> tracks_;
  std::vector<Command> commands_;
  std::vector<std::vector<SlotKey>> slot_keys_;
  std::vector<bool> ns_known_;
  std::vector<sj::NsConfig> ns_cfg_;
  std::vector<std::vector<NsChange>> ns_history_;
  // Contexts of each direction whose I/O has two outcomes
  std::set<uint32_t> choices_[2];
  // Codes the design may hold per context; empty while the model's code is exact
  std::vector<std::set<uint32_t>> ctx_codes_;
  TrafficStats stats_;
  uint64_t irq_seen_ = UINT64_MAX;
  bool irq_watch_ = false;
  std::function<void()> cycle_hook_;
};

// Test registry
using TestFn = std::function<void(Env&)>;
struct TestEntry {
  TestFn fn;
  uint64_t seed;
  int verilator_seed;  // nonzero to draw a fresh random initial state
};
std::map<std::string, TestEntry>& tests();
int register_test(const std::string& name, uint64_t seed, TestFn fn, int verilator_seed = 0);

// Shared helpers for tests
sj::NsConfig linear_ns(uint32_t base, uint32_t unit_bytes, uint64_t first = 0,
                       uint64_t last = (1ull << 20) - 1);
sj::NsConfig rotation_ns(uint32_t base, uint32_t modulus, uint32_t unit_bytes, uint64_t first = 0,
                         uint64_t last = 1ull << 30, bool limit44 = false);

// Bytes of an I/O over units units from block j. It ends at the end of its last unit or, with
// end_chance percent, on a block boundary that does not split a stealing pair.
uint32_t random_io_bytes(Env& env, uint32_t unit_bytes, uint32_t block, uint32_t units,
                         int end_chance);

// Bursty readies, eight slots, a rotation from a random unit (ns 0) and 16 linear units (ns 1)
struct RoundtripScopes {
  sj::NsConfig rotation;
  sj::NsConfig linear;
};
RoundtripScopes start_roundtrip(Env& env, uint32_t rotation_unit_bytes,
                                uint32_t linear_unit_bytes);
std::string hex(const uint8_t* data, size_t n);

}  // namespace tb
