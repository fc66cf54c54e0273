// Unit testbench of the staircase decode core (syndrome store, scheduler, decoders)
#include <verilated.h>

#include <algorithm>
#include <chrono>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vdsn_sc_decode_core.h"
#include "Vdsn_sc_decode_core___024root.h"
#include "core_store_access.h"
#include "dsn_model.h"
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

namespace {

using dsn::BchCodec;
using dsn::BitMatrix;
using dsn::StaircaseWindow;

constexpr int kN = dsn::kBlockSize;
constexpr int kFrameWords = dsn::kFrameWords;
constexpr int kWindowWords = 2560;
constexpr int kArrivalLatency = 3;
constexpr int kTSched = 496;
constexpr int kTIssue = 456;
constexpr int kCWait = 96;
constexpr int kCLate = 64;
constexpr int kGMax = 384;
constexpr int kFLead = 6;
constexpr int kTStop = 256;
constexpr int kTags = 8;
// Sizes of the core's queues
constexpr int kOutstanding = 32;
constexpr int kRouteDepth = 32;
constexpr int kNearDepth = 16;
constexpr int kArrivingDepth = 32;

// Packed layouts of the package structs, least significant field first
constexpr int kRowSynW = 45;
constexpr int kFlipW = 22;
constexpr int kFlipGroup = 48;

template <typename W>
void put_bits(W& wide, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int n = lsb + i;
    const uint32_t mask = 1u << (n & 31);
    if ((value >> i) & 1u)
      wide[n >> 5] |= mask;
    else
      wide[n >> 5] &= ~mask;
  }
}

template <typename W>
uint64_t get_bits(const W& wide, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; ++i) {
    const int n = lsb + i;
    v |= static_cast<uint64_t>((wide[n >> 5] >> (n & 31)) & 1u) << i;
  }
  return v;
}

// Where every frame bit lives: slot and column
struct Place {
  int slot;
  int column;
};

const std::vector<Place>& frame_places() {
  static std::vector<Place> places;
  if (places.empty()) {
    places.resize(dsn::kFrameBits);
    for (int slot = 0; slot < dsn::kSlotsPerFrame; ++slot)
      for (int col = 0; col < kN; ++col) places[dsn::slot_bit_position(slot, col)] = {slot, col};
  }
  return places;
}

struct CaseConfig {
  std::string name;
  int blocks = 12;                 // staircase blocks sent after the RS frame
  int passes = 4;
  int veto_passes = 2;
  int latency = 2541;
  double valid_rate = 1.0;         // share of cycles with a word
  double ready_rate = 0.8;         // window memory takes a flip group
  uint64_t seed = 1;
  std::function<void(int64_t, BitMatrix&, dsn::Xoshiro256&)> errors;
  std::function<int(int64_t)> passes_for;  // by set k of the period, else `passes`
  int first_frame = 0;             // MFAS of the first staircase frame
  // Line gap after the start word or the completing word of a block
  int64_t gap_after_start = -1;
  int64_t gap_after_complete = -1;
  bool gap_after_every_start = false;
  int gap_cycles = 0;
  // The word that completes set k is held back to s + newest_at in every period
  int newest_at = -1;
  // Flush pulse or receive reset, some cycles after the start of a block; the stream then
  // resumes at word 0 of a later frame
  int64_t flush_block = -1;
  int64_t reset_block = -1;
  int disrupt_delay = 0;
  int reset_cycles = 8;
  int skip_frames = 1;
  // flip_ready_i held low in the period of set `hold_set`, from s + hold_from to s + hold_to
  int64_t hold_set = -1;
  int hold_from = 0;
  int hold_to = 0;
  // Lane ready of the store held low as the router sees it, from s + lane_hold_from to
  // s + lane_hold_to of every period, over all lanes and a random half of them in turn
  int lane_hold_from = -1;
  int lane_hold_to = -1;
  // Expectations beyond bit-exactness
  bool expect_veto_frozen = false;
  bool expect_veto_crossing = false;
  bool expect_flags = false;
  bool expect_budget = false;
  bool expect_late_newest = false;  // set k of some period completes after C_WAIT
  bool expect_short_period = false; // some period runs P - 1 passes after C_LATE
  bool expect_full_late_period = false;  // some period keeps its P of 1 or 2 after C_LATE
  bool expect_early_load = false;   // some column load comes before its period start
  bool expect_overrun = false;
  bool report_gating = false;
  double min_gated = 0.0;
  bool expect_router_full = false;  // the router holds OUTSTANDING groups at some point
  int min_near_peak = 0;            // some near queue reaches this level
  // A line stop before the end of the stream takes protection away, and a later block gets
  // it back; or the longest quiet run before the end is exactly this long and stops nothing
  bool expect_stop_recovery = false;
  int expect_quiet_run = -1;
  int min_revokes = 0;
  // Known failure: the case counts as known only when its failure contains this text, and
  // it fails the run once it passes
  std::string known_failure;
  std::string known_reason;
};

struct CaseResult {
  bool pass = true;
  std::string why;
  uint64_t cycles = 0;
  uint64_t dec_active = 0;
  uint64_t flips = 0;
  uint64_t flagged_rows = 0;
  int near_peak = 0;
  int arriving_peak = 0;
  int router_peak = 0;
  uint64_t held_cycles = 0;
  int overruns = 0;
  int latest_issue = 0;  // cycles after the period start
  int late_flips = 0;     // flips into flushed blocks after the flush
  int late_newest = 0;
  int edge_periods = 0;         // newest block at s + newest_at
  int edge_budget_periods = 0;  // of those, periods that counted G_MAX groups
  int short_periods = 0;      // live set k after C_LATE, P of 3 or more
  int full_late_periods = 0;  // live set k after C_LATE, P of 1 or 2
  int early_loads = 0;
  int stopped_blocks = 0;       // decoded blocks left unprotected by a line stop
  int short_blocks = 0;         // decoded blocks short of four live periods, not stopped
  int revokes = 0;
  int restored_blocks = 0;      // protected blocks that arrived after a line stop
  uint64_t stream_stopped = 0;  // stopped cycles before the end of the stream
  int stream_quiet_peak = 0;    // longest quiet run before the end of the stream
  int repeats = 0;              // second flags after first flags that a stop had already cut
  int64_t repeat_block = -1;
  dsn::PeriodStats totals;
};

// Folder for the coverage data of each case, from +coverage_dir=
std::string coverage_dir;

class CoreBench {
 public:
  explicit CoreBench(const CaseConfig& cfg)
      : cfg_(cfg),
        code_(BchCodec::production()),
        window_(std::make_unique<StaircaseWindow>(code_, window_config(cfg))),
        rng_(cfg.seed),
        dut_(std::make_unique<Vdsn_sc_decode_core>(&context_)) {}

  // Coverage of each case goes to its own file in +coverage_dir=
  ~CoreBench() {
#if VM_COVERAGE
    static int index = 0;
    if (!coverage_dir.empty())
      context_.coveragep()->write((coverage_dir + "/case" + std::to_string(index++) + ".dat").c_str());
#endif
  }

  CaseResult run();

 private:
  static dsn::WindowConfig window_config(const CaseConfig& cfg) {
    dsn::WindowConfig w;
    w.passes = std::max(1, cfg.passes);
    w.veto_passes = cfg.veto_passes;
    w.g_max = kGMax;
    return w;
  }

  static constexpr uint64_t kNever = UINT64_MAX;

  struct Block {
    BitMatrix received;   // error pattern as it arrived
    BitMatrix stored;     // with every flip the core sent
    uint64_t first_cycle = 0;
    uint64_t complete_cycle = 0;
    bool started = false;
    bool partial = false;     // lock gained after its start word, so its record is never whole
    bool complete = false;
    bool in_model = false;
    bool frozen = false;
    bool flags_seen = false;
    std::vector<uint8_t> expected_flags;
    bool flags_known = false;
    bool flushed = false;     // a flush or reset came after its first word
    bool is_protected = false;  // decoded: takes flips and has a live set
    bool settled = false;       // protected, or decoded and clean when its flags are taken
    // first flags pulse, and whether a line stop since then took them back
    uint64_t flags_cycle = kNever;
    bool flagged_protected = false;
    bool clean = false;
    bool revoked = false;
    uint8_t live_periods = 0;  // bit d: its set was live in the period with the block at d
  };

  struct Period {
    int64_t newest;       // set k
    uint64_t start;
    bool executed = false;
    bool at_edge = false;  // set k completed at s + newest_at
    bool budget_hit = false;
  };

  struct Event {
    // row states and column loads that the arrival unit delivers at a cycle
    std::vector<std::pair<int64_t, int>> rows;  // block, row
    int64_t complete = -1;
  };

  void fail(const std::string& why) {
    if (result_.pass) {
      result_.pass = false;
      result_.why = why + " (cycle " + std::to_string(cycle_) + ")";
    }
  }

  int64_t block_of(int64_t frame, int slot, int* row) const {
    // frame numbers count from the first staircase frame, MFAS 0
    const int64_t mf = frame >= 0 ? frame / dsn::kMfFrames : -1;
    const int f = static_cast<int>(frame - mf * dsn::kMfFrames);
    const int u = dsn::kSlotsPerFrame * f + slot;
    *row = u % kN;
    return mf * dsn::kBlocksPerMf + u / kN;
  }

  Block& block(int64_t index) {
    Block& b = blocks_[index];
    if (b.received.size() == 0) {
      b.received = BitMatrix(kN);
      if (index >= 0 && cfg_.errors) cfg_.errors(index, b.received, rng_);
      b.stored = b.received;
    }
    return b;
  }

  uint32_t row_state(const BitMatrix& m, int row) const {
    uint32_t s = 0;
    for (int col = 0; col < kN; ++col)
      if (m.get(row, col)) s ^= code_.position_state(kN + col);
    return s;
  }

  // Nonzero components of set j, from the stored bits of B_j and B_(j-1)
  std::vector<uint8_t> stored_state(int64_t index) {
    std::vector<uint8_t> nonzero(kN);
    auto previous = blocks_.find(index - 1);
    const bool has_previous = index != chain_block_ && previous != blocks_.end() && previous->second.received.size();
    for (int r = 0; r < kN; ++r) {
      uint32_t s = row_state(blocks_[index].stored, r);
      if (has_previous) s ^= column_state(previous->second.stored, r);
      nonzero[r] = s != 0;
    }
    return nonzero;
  }

  uint32_t column_state(const BitMatrix& m, int col) const {
    uint32_t s = 0;
    for (int row = 0; row < kN; ++row)
      if (m.get(row, col)) s ^= code_.position_state(row);
    return s;
  }

  void drive_word();
  bool held_back(int64_t frame, int index) const;
  void drive_arrival();
  void disrupt(bool reset);
  void resync_model();
  bool has_record(const Block& b) const { return b.started || b.partial; }
  bool usable(int64_t index) const {
    auto it = blocks_.find(index);
    return it != blocks_.end() && it->second.started && !it->second.flushed && it->second.complete;
  }
  void run_model(uint64_t now);
  void execute_period(Period& p);
  void check_period_flips(int64_t k);
  void take_flips();
  void note_line();
  bool stopped_between(uint64_t from, uint64_t to) const;
  uint64_t take_cycle(const Block& b) const { return b.first_cycle + cfg_.latency - kFLead; }
  void take_revoke(int64_t index, bool prot);
  template <typename W>
  static bool no_rows(const W& flags) {
    for (int r = 0; r < kN; ++r)
      if (get_bits(flags, r, 1)) return false;
    return true;
  }
  void take_flags();
  void shadow_check(const char* when);
  void tick();
  int passes_for(int64_t k) const { return cfg_.passes_for ? cfg_.passes_for(k) : cfg_.passes; }

  CaseConfig cfg_;
  const BchCodec& code_;
  std::unique_ptr<StaircaseWindow> window_;
  dsn::Xoshiro256 rng_;
  VerilatedContext context_;
  std::unique_ptr<Vdsn_sc_decode_core> dut_;
  CaseResult result_;

  uint64_t cycle_ = 0;
  uint64_t seq_ = 0;            // words sent, so the window address is seq mod 2560
  int64_t frame_ = -1;          // current frame, first_frame - 1 is an RS frame
  int word_index_ = 0;
  bool stream_done_ = false;
  int64_t last_block_ = 0;
  std::map<int64_t, Block> blocks_;
  std::map<int64_t, uint64_t> frame_seq_;      // sequence number of word 0
  std::map<uint64_t, Event> events_;
  std::vector<Period> periods_;
  std::map<int, std::pair<int64_t, int>> addr_word_;  // window address -> frame, word

  // flips
  std::set<std::pair<int, int>> rtl_flips_;        // (addr, bit), XOR set
  std::set<std::pair<int, int>> model_flips_;
  std::vector<std::pair<uint64_t, int>> landing_;   // cycle, count
  bool trace_ = std::getenv("CORE_TRACE") != nullptr;
  int state_cycles_[8] = {};
  int issued_ = 0, stalled_ = 0, deep_route_ = 0, deep_flip_ = 0;

  // gaps, flush, reset and held backpressure
  int64_t chain_block_ = INT64_MIN;
  bool lock_pending_ = true;  // no word in lock since the reset
  std::set<std::pair<int64_t, int>> open_rows_;  // rows whose column 0 came since the last flush
  uint64_t gap_until_ = 0;
  int64_t load_block_ = -1;  // column load due in this cycle, a cycle after its completion
  uint64_t flush_cycle_ = UINT64_MAX;
  uint64_t reset_cycle_ = UINT64_MAX;
  uint64_t resume_cycle_ = 0;
  bool hold_known_ = false;
  uint64_t hold_start_ = 0;
  uint64_t hold_last_land_ = 0;
  bool hold_overrun_ = false;
  uint16_t lane_hold_mask_ = 0;
  int lane_hold_count_ = 0;

  // line stops, from the words the bench drives
  bool word_driven_ = false;
  int quiet_run_ = 0;
  std::vector<uint32_t> stopped_before_{0};  // stopped cycles before each cycle
  uint64_t last_stopped_ = kNever;
};

void CoreBench::tick() {
  dut_->clk = 0;
  dut_->eval();
  context_.timeInc(1);
  dut_->clk = 1;
  dut_->eval();
  context_.timeInc(1);
}

// One frame-aligned word a cycle, or a gap
void CoreBench::drive_word() {
  auto& w = dut_->word_i;
  word_driven_ = false;
  for (int i = 0; i < static_cast<int>(w.Words); ++i) w[i] = 0;
  // the flush pulse comes without a word
  if (cycle_ == flush_cycle_) {
    put_bits(w, 0, 1, 1);
    disrupt(false);
    return;
  }
  if (cycle_ < gap_until_ || cycle_ < resume_cycle_) return;
  const bool gap = cfg_.valid_rate < 1.0 && rng_.uniform() >= cfg_.valid_rate;
  if (stream_done_ || gap) return;
  if (cfg_.newest_at >= 0 && frame_ >= cfg_.first_frame && held_back(frame_, word_index_)) return;

  const int64_t frame = frame_;
  const int index = word_index_;
  const int mfas = static_cast<int>((frame + dsn::kMfFrames) % dsn::kMfFrames);
  const bool staircase = frame >= cfg_.first_frame;
  const int addr = static_cast<int>(seq_ % kWindowWords);
  if (index == 0) frame_seq_[frame] = seq_;
  addr_word_[addr] = {frame, index};

  put_bits(w, 544, 1, 0);
  put_bits(w, 543, 1, 1);
  word_driven_ = true;
  put_bits(w, 19, 12, addr);
  put_bits(w, 11, 8, index);
  put_bits(w, 3, 8, mfas);
  put_bits(w, 2, 1, 1);
  put_bits(w, 1, 1, staircase ? 0 : 1);

  // The first word in lock makes a record for the block it lies in, unless it starts a
  // block or lies in frame 0. Word 0 of frame f > 0 lies in block f div 2.
  if (lock_pending_) {
    lock_pending_ = false;
    bool starts = false;
    const auto& places = frame_places();
    for (int b = 0; b < 512 && !starts; ++b) {
      const Place pl = places[index * 512 + b];
      int row = 0;
      block_of(frame, pl.slot, &row);
      starts = row == 0 && pl.column == 0;
    }
    if (!starts && mfas != 0) {
      const int64_t mf = frame >= 0 ? frame / dsn::kMfFrames : -1;
      Block& bl = block(mf * dsn::kBlocksPerMf + mfas / 2);
      bl.partial = true;
      bl.flags_seen = false;
      bl.first_cycle = cycle_;
    }
  }

  // arrival events of the bits this word completes
  if (staircase) {
    const auto& places = frame_places();
    for (int b = 0; b < 512; ++b) {
      const Place pl = places[index * 512 + b];
      int row = 0;
      const int64_t blk = block_of(frame, pl.slot, &row);
      if (row == 0 && pl.column == 0) {
        Block& bl = block(blk);
        bl.started = true;
        bl.first_cycle = cycle_;
        if (blk >= 1) {
          periods_.push_back({blk - 1, cycle_});
          dut_->passes_i = passes_for(blk - 1);
          if (blk - 1 == cfg_.hold_set) {
            hold_known_ = true;
            hold_start_ = cycle_;
          }
        }
        if (blk == cfg_.gap_after_start || cfg_.gap_after_every_start) gap_until_ = cycle_ + 1 + cfg_.gap_cycles;
        if (blk == cfg_.flush_block) flush_cycle_ = cycle_ + cfg_.disrupt_delay;
        if (blk == cfg_.reset_block) reset_cycle_ = cycle_ + cfg_.disrupt_delay;
      }
      // the arrival unit gives a row only when its whole info half came since the last flush,
      // and a column load only for a block whose every word did
      if (pl.column == 0) open_rows_.insert({blk, row});
      if (pl.column == kN - 1 && open_rows_.erase({blk, row})) {
        Event& ev = events_[cycle_ + kArrivalLatency];
        ev.rows.push_back({blk, row});
        Block& bl = block(blk);
        if (row == kN - 1 && bl.started && !bl.flushed) {
          bl.complete = true;
          bl.complete_cycle = cycle_;
          ev.complete = blk;
          for (Period& p : periods_)
            if (p.newest == blk && cfg_.newest_at >= 0 && cycle_ == p.start + cfg_.newest_at) {
              p.at_edge = true;
              ++result_.edge_periods;
              if (p.executed && p.budget_hit) ++result_.edge_budget_periods;
            }
          if (blk == cfg_.gap_after_complete) gap_until_ = cycle_ + 1 + cfg_.gap_cycles;
        }
      }
    }
  }

  ++seq_;
  if (++word_index_ == kFrameWords) {
    word_index_ = 0;
    ++frame_;
    int row = 0;
    if (block_of(frame_, 0, &row) > last_block_) stream_done_ = true;
  }
}

// Whether the word completes set k of a period that started less than newest_at cycles ago
bool CoreBench::held_back(int64_t frame, int index) const {
  const auto& places = frame_places();
  for (int b = 0; b < 512; ++b) {
    const Place pl = places[index * 512 + b];
    if (pl.column != kN - 1) continue;
    int row = 0;
    const int64_t blk = block_of(frame, pl.slot, &row);
    if (row != kN - 1) continue;
    for (const Period& p : periods_)
      if (p.newest == blk) return cycle_ < p.start + cfg_.newest_at;
  }
  return false;
}

// A flush or a receive reset: every block so far becomes unprotected, the model starts
// again empty, and the stream resumes at word 0 of a later frame
void CoreBench::disrupt(bool reset) {
  for (auto& kv : blocks_) {
    kv.second.flushed = true;
    kv.second.in_model = false;
    if (reset) {
      // the reset drops their records, so no flags follow
      kv.second.flags_seen = true;
      kv.second.flags_cycle = kNever;
    }
  }
  window_->clear();
  open_rows_.clear();
  for (auto& p : periods_) p.executed = true;
  rtl_flips_.clear();
  model_flips_.clear();
  if (reset) {
    lock_pending_ = true;
    events_.clear();
    landing_.clear();
    seq_ = 0;
  }
  frame_ += 1 + cfg_.skip_frames;
  word_index_ = 0;
  int row = 0;
  if (block_of(frame_, 0, &row) > last_block_) stream_done_ = true;
}

// After an overrun the model takes the stored bits, which hold the core's own flips
void CoreBench::resync_model() {
  auto fresh = std::make_unique<StaircaseWindow>(code_, window_->config());
  for (auto& kv : blocks_) {
    const Block& b = kv.second;
    if (kv.first < 0 || !b.in_model || !window_->has(kv.first)) continue;
    fresh->add_block(kv.first, b.stored, kv.first == chain_block_, b.is_protected);
    if (window_->frozen(kv.first)) fresh->freeze(kv.first);
  }
  window_ = std::move(fresh);
}

void CoreBench::drive_arrival() {
  auto& rows = dut_->row_syn_i;
  for (int i = 0; i < static_cast<int>(rows.Words); ++i) rows[i] = 0;
  auto& col = dut_->col_load_i;
  put_bits(col, 16323, 1, 0);
  dut_->complete_i = 0;
  if (load_block_ >= 0) {
    const int64_t blk = load_block_;
    const BitMatrix& m = block(blk).received;
    for (int c = 0; c < kN; ++c) put_bits(col, 32 * c, 32, column_state(m, c));
    put_bits(col, 16320, 3, static_cast<uint64_t>(blk & 127) & 7);
    put_bits(col, 16323, 1, 1);
    load_block_ = -1;
  }
  auto it = events_.find(cycle_);
  if (it == events_.end()) return;
  const Event& ev = it->second;
  if (ev.rows.size() > 16) fail("more than 16 rows in a word");
  for (size_t i = 0; i < ev.rows.size() && i < 16; ++i) {
    const int64_t blk = ev.rows[i].first;
    const int row = ev.rows[i].second;
    const int lsb = static_cast<int>(i) * kRowSynW;
    put_bits(rows, lsb, 32, row_state(block(blk).received, row));
    put_bits(rows, lsb + 32, 9, row);
    put_bits(rows, lsb + 41, 3, static_cast<uint64_t>(blk & 127) & 7);
    put_bits(rows, lsb + 44, 1, 1);
  }
  if (ev.complete >= 0) {
    const int64_t blk = ev.complete;
    auto next = blocks_.find(blk + 1);
    if (next == blocks_.end() || !next->second.started) ++result_.early_loads;
    load_block_ = blk;
    dut_->complete_i = static_cast<uint8_t>(0x8 | ((blk & 127) & 7));
  }
  events_.erase(it);
}

// The reference window runs each period once set k is complete or C_WAIT has passed
void CoreBench::run_model(uint64_t now) {
  // blocks join the model when they complete, in order
  for (auto& kv : blocks_) {
    Block& b = kv.second;
    if (kv.first < 0 || b.in_model || !b.started || b.flushed || !b.complete || b.complete_cycle > now) continue;
    bool ready = true;
    for (auto& p : periods_)
      if (!p.executed && p.newest < kv.first) ready = false;  // an older period first
    if (!ready) continue;
    // whole since the last flush, after a whole block or the known-zero block of a chain
    const bool chain = kv.first == chain_block_;
    b.is_protected = chain || usable(kv.first - 1);
    window_->add_block(kv.first, b.received, chain, b.is_protected);
    b.in_model = true;
  }
  for (auto& p : periods_) {
    if (p.executed) continue;
    // set k can be complete before its period starts, at a multiframe boundary
    if (p.start > now) break;
    auto it = blocks_.find(p.newest);
    const bool complete = usable(p.newest) && it->second.complete_cycle <= p.start + kCWait;
    if (!complete && now < p.start + kCWait) break;
    if (complete && !it->second.in_model) break;
    execute_period(p);
  }
}

void CoreBench::execute_period(Period& p) {
  const int64_t k = p.newest;
  for (auto& kv : blocks_) {
    Block& b = kv.second;
    if (kv.first < 0 || !b.in_model || b.frozen) continue;
    const bool by_time = b.first_cycle + cfg_.latency < p.start + kTSched;
    if (kv.first <= k - 4 || by_time) {
      window_->freeze(kv.first);
      b.frozen = true;
      if (trace_)
        std::printf("  freeze block %lld at the period of set %lld\n", static_cast<long long>(kv.first),
                    static_cast<long long>(k));
      b.expected_flags = window_->nonzero_components(kv.first);
      b.flags_known = true;
    }
  }
  auto it = blocks_.find(k);
  const bool newest_live = usable(k) && it->second.complete_cycle <= p.start + kCWait;
  if (!newest_live && it != blocks_.end() && it->second.started && !it->second.flushed) ++result_.late_newest;
  dsn::WindowConfig wc = window_->config();
  wc.passes = std::max(1, passes_for(k));
  wc.one_pass_fewer = newest_live && it->second.complete_cycle > p.start + kCLate;
  if (wc.one_pass_fewer) ++(wc.passes >= 3 ? result_.short_periods : result_.full_late_periods);
  window_->set_config(wc);
  const dsn::PeriodStats st = window_->run_period(k, newest_live);
  for (int d = 0; d < 4; ++d) {
    auto live = blocks_.find(k - d);
    if (live == blocks_.end() || !live->second.in_model || !live->second.is_protected || live->second.frozen) continue;
    if (d == 0 && !newest_live) continue;
    live->second.live_periods |= static_cast<uint8_t>(1u << d);
  }
  p.budget_hit = st.budget_hit;
  if (p.at_edge && st.budget_hit) ++result_.edge_budget_periods;
  result_.totals.groups_issued += st.groups_issued;
  result_.totals.corrected += st.corrected;
  result_.totals.flips += st.flips;
  result_.totals.veto_status += st.veto_status;
  result_.totals.veto_frozen += st.veto_frozen;
  result_.totals.veto_chain += st.veto_chain;
  result_.totals.veto_crossing += st.veto_crossing;
  if (st.budget_hit) result_.totals.budget_hit = true;
  if (trace_)
    std::printf("  model period of set %lld: newest complete at s%+lld, passes %d, groups %d, corrected %d, "
                "budget %s\n",
                static_cast<long long>(k),
                it != blocks_.end() && it->second.complete
                    ? static_cast<long long>(it->second.complete_cycle) - static_cast<long long>(p.start)
                    : -1ll,
                st.passes_run, st.groups_issued, st.corrected, st.budget_hit ? "hit" : "left");
  for (const dsn::FlipRecord& fl : window_->take_flips()) {
    const int64_t mf = fl.block / dsn::kBlocksPerMf;
    const int u = static_cast<int>(fl.block % dsn::kBlocksPerMf) * kN + fl.row;
    const int64_t frame = mf * dsn::kMfFrames + u / dsn::kSlotsPerFrame;
    const int n = dsn::slot_bit_position(u % dsn::kSlotsPerFrame, fl.column);
    const uint64_t seq = frame_seq_.at(frame) + n / 512;
    const std::pair<int, int> key{static_cast<int>(seq % kWindowWords), n % 512};
    if (!model_flips_.erase(key)) model_flips_.insert(key);
  }
  p.executed = true;
  // old blocks leave the model
  for (auto& kv : blocks_)
    if (kv.second.in_model && kv.first <= k - 7 && window_->has(kv.first)) window_->release(kv.first);
}

void CoreBench::take_flips() {
  if (!(dut_->flip_valid_o && dut_->flip_ready_i)) return;
  const auto& flips = dut_->flip_o;
  int count = 0;
  const auto& places = frame_places();
  for (int i = 0; i < kFlipGroup; ++i) {
    const uint64_t f = get_bits(flips, i * kFlipW, kFlipW);
    if (!((f >> 21) & 1)) continue;
    const int addr = static_cast<int>((f >> 9) & 0xfff);
    const int bit = static_cast<int>(f & 0x1ff);
    ++count;
    ++result_.flips;
    // the testbench's copy of the stored bits
    auto aw = addr_word_.find(addr);
    if (aw == addr_word_.end()) {
      fail("flip to an address never written");
      continue;
    }
    const Place pl = places[aw->second.second * 512 + bit];
    int row = 0;
    const int64_t blk = block_of(aw->second.first, pl.slot, &row);
    auto bi = blocks_.find(blk);
    if (bi == blocks_.end()) {
      fail("flip into an unknown block");
      continue;
    }
    if (bi->second.frozen) fail("flip into a frozen block " + std::to_string(blk));
    bi->second.stored.flip(row, pl.column);
    // decodes in flight at a flush may still write flushed words, which depart flagged
    if (bi->second.flushed) {
      ++result_.late_flips;
      continue;
    }
    const std::pair<int, int> key{addr, bit};
    if (!rtl_flips_.erase(key)) rtl_flips_.insert(key);
  }
  if (count == 0) fail("flip group offered with no flip");
  const uint64_t land = cycle_ + 1 + rng_.below(12);
  landing_.push_back({land, count});
  if (hold_known_ && cycle_ >= hold_start_) hold_last_land_ = std::max(hold_last_land_, land);
}

// The line is stopped from the T_STOP-th quiet cycle in a row until the next word
void CoreBench::note_line() {
  if (stopped_before_.size() != cycle_ + 1) fail("line stop record out of step");
  const bool stopped = !word_driven_ && quiet_run_ + 1 >= kTStop;
  quiet_run_ = word_driven_ ? 0 : quiet_run_ + 1;
  stopped_before_.push_back(stopped_before_.back() + stopped);
  if (stopped) last_stopped_ = cycle_;
  if (!stream_done_) {
    result_.stream_stopped += stopped;
    result_.stream_quiet_peak = std::max(result_.stream_quiet_peak, quiet_run_);
  }
}

// Any stopped cycle from `from` to `to`, both included, as far as the line is known
bool CoreBench::stopped_between(uint64_t from, uint64_t to) const {
  to = std::min(to, cycle_);
  if (from > to) return false;
  return stopped_before_[to + 1] != stopped_before_[from];
}

// Flags sent before a stop that began ahead of the flag-taking cycle are taken back
void CoreBench::take_revoke(int64_t index, bool prot) {
  Block& b = blocks_[index];
  const std::string what = "revoke of block " + std::to_string(index);
  b.revoked = true;
  ++result_.revokes;
  if (cycle_ > b.first_cycle + cfg_.latency) fail(what + " after its first departure");
  if (prot) fail(what + " flagged protected");
  for (int r = 0; r < kN; ++r)
    if (get_bits(dut_->flags_o, r, 1)) {
      fail(what + " has row flag " + std::to_string(r));
      break;
    }
  // the rows of the first flags stay counted
  if (dut_->uncorr_rows_o != 0) fail(what + " counts rows");
  if (b.flagged_protected) ++result_.stopped_blocks;
  b.settled = b.settled && b.clean;
}

void CoreBench::take_flags() {
  const auto& fl = dut_->flags_o;
  if (!get_bits(fl, 514, 1)) return;
  const int tag = static_cast<int>(get_bits(fl, 511, 3));
  const bool prot = get_bits(fl, 510, 1);

  // A block with this tag whose flags went out, a stop having begun since then, is revoked
  for (auto& kv : blocks_) {
    const Block& d = kv.second;
    if (!has_record(d) || d.flags_cycle == kNever || d.revoked || (kv.first & 7) != tag) continue;
    if (cycle_ > d.first_cycle + cfg_.latency + 8) continue;
    if (stopped_between(d.flags_cycle + 1, take_cycle(d))) {
      take_revoke(kv.first, prot);
      return;
    }
  }

  // the oldest block with a record, this tag and no flags yet
  int64_t blk = INT64_MIN;
  for (auto& kv : blocks_) {
    if (!has_record(kv.second) || kv.second.flags_seen) continue;
    if ((kv.first & 127 & 7) != tag) continue;
    blk = kv.first;
    break;
  }
  if (blk == INT64_MIN) {
    int64_t again = INT64_MIN;
    for (auto& kv : blocks_)
      if (has_record(kv.second) && kv.second.flags_cycle != kNever && (kv.first & 7) == tag) again = kv.first;
    // A repeat of flags that a stop had already taken away changes nothing that the deframer
    // keeps, so it is noted and the case goes on to check the rest. It still fails the case.
    const Block* first = again != INT64_MIN ? &blocks_[again] : nullptr;
    if (first && !first->flagged_protected && stopped_between(first->first_cycle, first->flags_cycle) &&
        !first->revoked && !prot && dut_->uncorr_rows_o == 0 && no_rows(fl)) {
      blocks_[again].revoked = true;
      if (result_.repeat_block < 0) result_.repeat_block = again;
      ++result_.repeats;
    } else if (first)
      fail("second flags for block " + std::to_string(again) + " with no line stop since its first");
    else
      fail("flags for no block, tag " + std::to_string(tag));
    return;
  }
  Block& b = blocks_[blk];
  b.flags_seen = true;
  b.flags_cycle = cycle_;
  b.flagged_protected = prot;
  if (cycle_ > b.first_cycle + cfg_.latency) fail("flags after the first departure of block " + std::to_string(blk));
  if (!prot && dut_->uncorr_rows_o != 0) fail("unprotected block " + std::to_string(blk) + " counts rows");

  // A record that a newer block with the same tag replaced goes out as an orphan, and a
  // record made in mid-block is never whole. Both are unprotected and have no rows.
  bool replaced = false;
  for (auto& kv : blocks_)
    if (kv.first > blk && (kv.first & 7) == (blk & 7) && has_record(kv.second)) replaced = true;
  if (b.partial || replaced) {
    const std::string what = (b.partial ? "never-whole block " : "orphan block ") + std::to_string(blk);
    if (prot) fail(what + " flagged protected");
    for (int r = 0; r < kN; ++r)
      if (get_bits(fl, r, 1)) {
        fail(what + " has row flag " + std::to_string(r));
        break;
      }
    return;
  }
  // a block cut off by the end of the stream never completes
  if (blk > last_block_) return;
  if (b.flushed) {
    if (prot) fail("flushed block " + std::to_string(blk) + " flagged protected");
    return;
  }
  if (!b.in_model) {
    fail("flags of block " + std::to_string(blk) + " before it was complete");
    return;
  }
  // A decoded block is protected after a chain start or a settled block, unless the line
  // stopped between its first word and now (or its flag-taking cycle, if that came first),
  // or its set was not live at d = 0, 1, 2 and 3
  // The row set of the block at d = 3 in an overrun period last ran in that period, so its
  // flags follow the stored bits instead of the model.
  const bool overrun_last = cfg_.expect_overrun && hold_overrun_ && blk == cfg_.hold_set - 3;
  const std::vector<uint8_t> state = overrun_last   ? stored_state(blk)
                                     : b.flags_known ? b.expected_flags
                                                     : window_->nonzero_components(blk);
  bool clean = true;
  for (uint8_t f : state) clean &= f == 0;
  auto previous = blocks_.find(blk - 1);
  const bool after_settled = blk == chain_block_ || (previous != blocks_.end() && previous->second.settled);
  const bool stopped = stopped_between(b.first_cycle, take_cycle(b));
  const bool four_periods = b.live_periods == 0xf;
  const bool expect_protected = b.is_protected && after_settled && !stopped && four_periods;
  b.clean = b.is_protected && clean;
  b.settled = expect_protected || b.clean;
  if (b.is_protected && after_settled && stopped) ++result_.stopped_blocks;
  if (b.is_protected && !stopped && !four_periods) ++result_.short_blocks;
  if (expect_protected && last_stopped_ != kNever && b.first_cycle > last_stopped_) ++result_.restored_blocks;
  if (prot != expect_protected) {
    fail("block " + std::to_string(blk) + (prot ? " flagged protected" : " flagged unprotected") +
         (stopped ? " after a line stop" : !four_periods ? " short of four live periods" : ""));
    return;
  }
  if (!prot) return;
  // set final: the model's state of the block's own set
  int rows = 0;
  for (int r = 0; r < kN; ++r) {
    const bool got = get_bits(fl, r, 1);
    rows += got;
    if (got != (state[r] != 0)) {
      fail("row flag " + std::to_string(r) + " of block " + std::to_string(blk) +
           (overrun_last ? " after the overrun" : ""));
      break;
    }
  }
  if (dut_->uncorr_rows_o != rows) fail("uncorrectable row count");
  result_.flagged_rows += rows;
}

// Every stored state equals the state of the stored bits, and the model's state
void CoreBench::shadow_check(const char* when) {
  auto* root = dut_->rootp;
  for (int tag = 0; tag < kTags; ++tag) {
    if (!core_tag_mapped(root, tag)) continue;
    const int slot = core_tag_slot(root, tag);
    // newest block with this tag that the model holds whole
    int64_t set = INT64_MIN;
    for (auto& kv : blocks_)
      if (kv.first >= 0 && (kv.first & 7) == tag && kv.second.in_model && window_->has(kv.first)) set = kv.first;
    if (set == INT64_MIN) continue;
    if (set > 0 && !window_->has(set - 1)) continue;  // dead set
    for (int c = 0; c < kN; ++c) {
      const uint32_t rtl = core_store_state(root, slot, c);
      uint32_t bits = row_state(blocks_[set].stored, c);
      if (set > 0) bits ^= column_state(blocks_[set - 1].stored, c);
      const uint32_t model = window_->state(set, c);
      if (rtl != bits) {
        char buf[160];
        std::snprintf(buf, sizeof buf, "%s: set %lld component %d stores %08x, bits give %08x", when,
                      static_cast<long long>(set), c, rtl, bits);
        fail(buf);
        return;
      }
      if (rtl != model) {
        char buf[160];
        std::snprintf(buf, sizeof buf, "%s: set %lld component %d stores %08x, model %08x", when,
                      static_cast<long long>(set), c, rtl, model);
        fail(buf);
        return;
      }
    }
  }
}

void CoreBench::check_period_flips(int64_t k) {
  if (rtl_flips_ != model_flips_) {
    char buf[200];
    std::snprintf(buf, sizeof buf, "period of set %lld: %zu flip bits from the core, %zu from the model",
                  static_cast<long long>(k), rtl_flips_.size(), model_flips_.size());
    fail(buf);
    if (trace_) {
      auto where = [this](const std::pair<int, int>& f) {
        auto aw = addr_word_.find(f.first);
        if (aw == addr_word_.end()) return std::string("?");
        const Place pl = frame_places()[aw->second.second * 512 + f.second];
        int row = 0;
        const int64_t blk = block_of(aw->second.first, pl.slot, &row);
        return "block " + std::to_string(blk) + " row " + std::to_string(row) + " column " +
               std::to_string(pl.column);
      };
      for (const auto& f : rtl_flips_)
        if (!model_flips_.count(f)) std::printf("  core only: %s\n", where(f).c_str());
      for (const auto& f : model_flips_)
        if (!rtl_flips_.count(f)) std::printf("  model only: %s\n", where(f).c_str());
    }
  }
  rtl_flips_.clear();
  model_flips_.clear();
}

CaseResult CoreBench::run() {
  // frame geometry tells when the stream ends; a block starts in frame 0 and in odd frames
  frame_ = cfg_.first_frame - 1;
  const int64_t first_block = (cfg_.first_frame + 1) / 2;
  last_block_ = first_block + cfg_.blocks - 1;
  if (cfg_.first_frame == 0) chain_block_ = 0;

  dut_->rst_n = 0;
  dut_->test_mode_i = 0;
  dut_->latency_i = cfg_.latency;
  dut_->passes_i = cfg_.passes;
  dut_->veto_passes_i = cfg_.veto_passes;
  dut_->flip_ready_i = 0;
  dut_->flips_idle_i = 1;
  core_hold_lanes(dut_->rootp, 0);
  for (int i = 0; i < 4; ++i) tick();
  dut_->rst_n = 1;
  tick();

  // run until every block has departed
  const uint64_t watchdog = 600ull * (cfg_.blocks + 8) * 2 + static_cast<uint64_t>(cfg_.latency) * 2;
  uint64_t gated_from = 0;
  int64_t last_period_checked = -1;
  while (result_.pass) {
    if (cycle_ > watchdog) {
      fail("watchdog");
      break;
    }
    dut_->clk = 0;
    if (cycle_ == reset_cycle_) {
      disrupt(true);
      resume_cycle_ = cycle_ + cfg_.reset_cycles;
    }
    const bool in_reset = cycle_ >= reset_cycle_ && cycle_ < resume_cycle_;
    dut_->rst_n = !in_reset;
    drive_word();
    note_line();
    if (!in_reset) drive_arrival();
    else load_block_ = -1;
    dut_->flip_ready_i = !in_reset && rng_.uniform() < cfg_.ready_rate;
    if (hold_known_ && cycle_ >= hold_start_ + cfg_.hold_from && cycle_ <= hold_start_ + cfg_.hold_to)
      dut_->flip_ready_i = 0;
    int pending = 0;
    for (auto& l : landing_)
      if (l.first > cycle_) pending += l.second;
    dut_->flips_idle_i = pending == 0 && !(dut_->flip_valid_o && dut_->flip_ready_i);
    if (cfg_.lane_hold_from >= 0 && !periods_.empty()) {
      const uint64_t phase = cycle_ - periods_.back().start;
      if (phase == static_cast<uint64_t>(cfg_.lane_hold_from)) {
        lane_hold_mask_ = 0xffff;
        if (lane_hold_count_++ % 2) {
          while (__builtin_popcount(lane_hold_mask_) != 8) lane_hold_mask_ = static_cast<uint16_t>(rng_.below(65536));
        }
      }
      const bool hold = phase >= static_cast<uint64_t>(cfg_.lane_hold_from) && phase < static_cast<uint64_t>(cfg_.lane_hold_to);
      core_hold_lanes(dut_->rootp, hold ? lane_hold_mask_ : 0);
      result_.held_cycles += hold;
    }
    dut_->eval();

    take_flips();
    take_flags();
    if (trace_) {
      auto* r = dut_->rootp;
      const int st = r->dsn_sc_decode_core__DOT__u_scheduler__DOT__u_issue__DOT__state_q;
      ++state_cycles_[st & 7];
      if (r->dsn_sc_decode_core__DOT__u_scheduler__DOT__u_issue__DOT__issue_now) {
        ++issued_;
        if (std::getenv("CORE_TRACE_ISSUE"))
          std::printf("  [%llu] issue pass %d group %d\n", static_cast<unsigned long long>(cycle_),
                      r->dsn_sc_decode_core__DOT__u_scheduler__DOT__u_issue__DOT__pass_q,
                      r->dsn_sc_decode_core__DOT__u_scheduler__DOT__u_issue__DOT__group_pick);
      }
      if (std::getenv("CORE_TRACE_ISSUE") && r->dsn_sc_decode_core__DOT__u_scheduler__DOT__u_veto__DOT__accepted)
        std::printf("  [%llu] result accepted %04x\n", static_cast<unsigned long long>(cycle_),
                    r->dsn_sc_decode_core__DOT__u_scheduler__DOT__u_veto__DOT__accepted);
      else if (st == 4) ++stalled_;
      if (r->dsn_sc_decode_core__DOT__u_scheduler__DOT__u_issue__DOT__route_out_q > 24) ++deep_route_;
      if (r->dsn_sc_decode_core__DOT__u_scheduler__DOT__u_issue__DOT__flip_out_q > 24) ++deep_flip_;
    }
    if (dut_->overrun_o) {
      ++result_.overruns;
      const bool held = cfg_.expect_overrun && hold_known_ && !hold_overrun_ &&
                        cycle_ >= hold_start_ + kTIssue && cycle_ < hold_start_ + kTSched;
      if (held)
        hold_overrun_ = true;
      else
        fail("overrun");
    }
    if (dut_->rootp->dsn_sc_decode_core__DOT__u_scheduler__DOT__u_issue__DOT__issue_now && !periods_.empty()) {
      const int after = static_cast<int>(cycle_ - periods_.back().start);
      result_.latest_issue = std::max(result_.latest_issue, after);
      if (after > kTIssue) fail("a decode issued after s + T_ISSUE");
    }
    if (cycle_ >= gated_from) {
      ++result_.cycles;
      result_.dec_active += dut_->dec_active_o;
    }

    // a period start: the previous sequence has landed
    for (auto& p : periods_) {
      if (p.start == cycle_ && p.newest > last_period_checked) {
        if (trace_) {
          std::printf("  [%llu] period of set %lld: issued %d, issue stalls %d (route deep %d, flip deep %d), "
                      "cycles drain %d select %d wait %d issue %d end %d\n",
                      static_cast<unsigned long long>(cycle_), static_cast<long long>(p.newest - 1), issued_,
                      stalled_, deep_route_, deep_flip_, state_cycles_[1], state_cycles_[2], state_cycles_[3],
                      state_cycles_[4], state_cycles_[5]);
          issued_ = stalled_ = deep_route_ = deep_flip_ = 0;
          for (int& x : state_cycles_) x = 0;
        }
        if (p.newest >= 1 && p.newest - 1 == cfg_.hold_set && cfg_.expect_overrun) {
          // The overrun period is the one place where the core may differ from the model, so
          // its flips are not compared. They must all land by s + T_SCHED, and the model then
          // goes on from the stored bits.
          run_model(cycle_ - 1);
          if (!hold_overrun_) fail("no overrun in the held period");
          if (hold_last_land_ > hold_start_ + kTSched) fail("flips of the overrun period landed late");
          rtl_flips_.clear();
          model_flips_.clear();
          resync_model();
          shadow_check("after the overrun");
        } else if (p.newest >= 1) {
          run_model(cycle_ - 1);
          check_period_flips(p.newest - 1);
          shadow_check("period start");
        }
        last_period_checked = p.newest;
        if (p.newest == 1 && gated_from == 0) gated_from = cycle_;
      }
    }
    run_model(cycle_);

    // the router holds no more groups than the issue credit, and its buffer stays within depth
    const int route_level = core_route_level(dut_->rootp);
    const int route_groups = route_level + core_route_picking(dut_->rootp);
    result_.router_peak = std::max(result_.router_peak, route_groups);
    if (route_level > kRouteDepth || route_groups > kOutstanding) fail("router over its depth");

    context_.timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_.timeInc(1);
    ++cycle_;

    // Protected flags that went out before a stop must be revoked by the departure
    for (auto& kv : blocks_) {
      const Block& b = kv.second;
      if (!has_record(b) || !b.flagged_protected || b.revoked || b.flags_cycle == kNever) continue;
      if (cycle_ == b.first_cycle + cfg_.latency + 1 && stopped_between(b.flags_cycle + 1, take_cycle(b)))
        fail("no revoke of block " + std::to_string(kv.first) + " after a line stop");
    }

    // done once the last block has departed and its flags are out, or taken back
    bool all = stream_done_ && events_.empty();
    for (auto& kv : blocks_) {
      const Block& b = kv.second;
      if (kv.first <= last_block_ && has_record(b) && !b.flags_seen && cycle_ <= b.first_cycle + cfg_.latency + 8)
        all = false;
      if (has_record(b) && b.flags_cycle != kNever && b.flags_cycle < take_cycle(b) &&
          cycle_ <= b.first_cycle + cfg_.latency + 1)
        all = false;
    }
    if (all && cycle_ > 20) break;
  }
  // the last period's flips
  if (result_.pass) {
    run_model(cycle_ + 1000);
    check_period_flips(-1);
  }
  for (auto& kv : blocks_)
    if (result_.pass && kv.first <= last_block_ - 1 && has_record(kv.second) && !kv.second.flags_seen)
      fail("no flags for block " + std::to_string(kv.first));
  if (result_.pass && cfg_.expect_overrun && !hold_overrun_) fail("no overrun");
  if (result_.pass && result_.repeats)
    fail(std::to_string(result_.repeats) + " second flags for blocks whose first flags came after a line stop, first block " +
         std::to_string(result_.repeat_block));
  result_.near_peak = core_near_peak(dut_->rootp);
  result_.arriving_peak = core_arriving_peak(dut_->rootp);
  if (result_.near_peak > kNearDepth || result_.arriving_peak > kArrivingDepth) fail("store queue over its depth");
  if (result_.pass && cfg_.expect_router_full && result_.router_peak < kOutstanding) fail("the router never filled");
  if (result_.pass && result_.near_peak < cfg_.min_near_peak) fail("the near queues stayed low");
  dut_->final();
  return result_;
}

// ---------------------------------------------------------------------------
// Error patterns

void bsc(BitMatrix& m, double ber, dsn::Xoshiro256& rng) {
  for (int r = 0; r < kN; ++r)
    for (int c = 0; c < kN; ++c)
      if (rng.uniform() < ber) m.flip(r, c);
}

// A 5-error row pattern that the decoder miscorrects with flips in the column half only
std::vector<int> miscorrecting_row(dsn::Xoshiro256& rng) {
  const BchCodec& code = BchCodec::production();
  for (int attempt = 0; attempt < 2000000; ++attempt) {
    std::set<int> cols;
    while (cols.size() < 5) cols.insert(static_cast<int>(rng.below(kN)));
    uint32_t s = 0;
    for (int c : cols) s ^= code.position_state(kN + c);
    const dsn::BchResult r = code.decode(s);
    if (r.status != dsn::DecStatus::kCorrected) continue;
    bool column_only = true;
    for (int i = 0; i < r.count; ++i) column_only &= r.position[i] < kN;
    if (column_only) return std::vector<int>(cols.begin(), cols.end());
  }
  return {};
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const std::string coverage_arg = Verilated::commandArgsPlusMatch("coverage_dir=");
  if (!coverage_arg.empty()) coverage_dir = coverage_arg.substr(coverage_arg.find('=') + 1);
  std::vector<CaseConfig> cases;

  {
    // Set k-3 all zero, so the last group of set k (d = 0) is followed at once by set k-1
    // (d = 1), whose first group must see the crossing update. B_3 row 5 is stuck until set 4
    // clears its bit in column 500, and set 4 components 100, 200 and 300 stay stuck.
    CaseConfig c;
    c.name = "skipped d=3, last group of d=0 into an early group of d=1";
    c.blocks = 10;
    c.errors = [](int64_t b, BitMatrix& m, dsn::Xoshiro256&) {
      if (b == 3)
        for (int col : {500, 100, 200, 300}) m.flip(5, col);
      if (b == 4) {
        int col = 40;
        for (int row : {100, 200, 300})
          for (int i = 0; i < 3; ++i) m.flip(row, col++);
      }
    };
    cases.push_back(c);
  }
  {
    CaseConfig c;
    c.name = "BER 1e-4, only the newest set nonzero";
    c.blocks = 24;
    c.seed = 11;
    c.report_gating = true;
    c.min_gated = 0.90;
    c.errors = [](int64_t, BitMatrix& m, dsn::Xoshiro256& rng) { bsc(m, 1e-4, rng); };
    cases.push_back(c);
  }
  {
    // 16 components of one group each flip three bits of one lane in block j-1
    CaseConfig c;
    c.name = "four updates a cycle into one lane";
    c.blocks = 9;
    c.ready_rate = 0.5;
    c.errors = [](int64_t b, BitMatrix& m, dsn::Xoshiro256&) {
      if (b == 3) {
        for (int p : {7, 23, 39})
          for (int comp = 16 * 9; comp < 16 * 10; ++comp) m.flip(p, comp);
      }
    };
    cases.push_back(c);
  }
  {
    // A stall pattern keeps B_3 row 300 stuck, so its bit in column 77 is still wrong when B_3
    // freezes (L = 1800 freezes it at the period of set 5). Set 5 then clears two bits of set 4
    // component 77, which is left with one bit in frozen B_3 and one in B_4. At this L no block
    // keeps its four periods, so none is protected and no row is flagged.
    CaseConfig c;
    c.name = "decode with flips in a frozen and a live block";
    c.blocks = 10;
    c.latency = 1800;
    c.expect_veto_frozen = true;
    c.errors = [](int64_t b, BitMatrix& m, dsn::Xoshiro256&) {
      if (b == 3) {
        for (int row : {300, 310, 320, 330})
          for (int col : {150, 151, 152, 153}) m.flip(row, col);
        m.flip(300, 77);
      }
      if (b == 4)
        for (int col : {10, 200, 201}) m.flip(77, col);
    };
    cases.push_back(c);
  }
  {
    CaseConfig c;
    c.name = "stall pattern of 4 rows and 4 columns";
    c.blocks = 10;
    c.expect_flags = true;
    c.errors = [](int64_t b, BitMatrix& m, dsn::Xoshiro256&) {
      if (b == 3)
        for (int r : {20, 90, 250, 400})
          for (int col : {33, 120, 310, 470}) m.flip(r, col);
    };
    cases.push_back(c);
  }
  {
    CaseConfig c;
    c.name = "miscorrection stopped by the crossing veto";
    c.blocks = 9;
    c.expect_veto_crossing = true;
    dsn::Xoshiro256 search(dsn::named_seed("core miscorrection"));
    const std::vector<int> cols = miscorrecting_row(search);
    c.errors = [cols](int64_t b, BitMatrix& m, dsn::Xoshiro256&) {
      if (b == 4)
        for (int col : cols) m.flip(260, col);
    };
    if (cols.empty()) {
      std::printf("FAIL  %s: no miscorrecting pattern found\n", c.name.c_str());
      c.errors = nullptr;
      c.expect_veto_crossing = true;
    }
    cases.push_back(c);
  }
  {
    CaseConfig c;
    c.name = "BER 1e-3, gapped line, backpressure";
    c.blocks = 14;
    c.seed = 21;
    c.valid_rate = 0.9;
    c.latency = 2900;
    c.ready_rate = 0.6;
    c.errors = [](int64_t, BitMatrix& m, dsn::Xoshiro256& rng) { bsc(m, 1e-3, rng); };
    cases.push_back(c);
  }
  {
    CaseConfig c;
    c.name = "BER 4.5e-3";
    c.blocks = 16;
    c.seed = 45;
    c.ready_rate = 0.9;
    c.errors = [](int64_t, BitMatrix& m, dsn::Xoshiro256& rng) { bsc(m, 4.5e-3, rng); };
    cases.push_back(c);
  }

  {
    CaseConfig c;
    c.name = "BER 4.5e-3, second seed, long run";
    c.blocks = 40;
    c.seed = 4545;
    c.ready_rate = 0.9;
    c.errors = [](int64_t, BitMatrix& m, dsn::Xoshiro256& rng) { bsc(m, 4.5e-3, rng); };
    cases.push_back(c);
  }

  {
    // A realignment flush 30 cycles into the period of set 5, while its first pass issues
    CaseConfig c;
    c.name = "flush in mid-traffic";
    c.blocks = 14;
    c.seed = 31;
    c.flush_block = 6;
    c.disrupt_delay = 30;
    c.errors = [](int64_t, BitMatrix& m, dsn::Xoshiro256& rng) { bsc(m, 1e-3, rng); };
    cases.push_back(c);
  }
  {
    // Receive reset 80 cycles into the period of set 5, just after its first pass left the
    // decoders. The first word comes in the first cycle after the reset ends. A reset with
    // requests inside the decoders stops the simulator on the decoder's latency_a, whose
    // attempts outlive the reset there.
    CaseConfig c;
    c.name = "receive reset in mid-traffic";
    c.blocks = 14;
    c.seed = 32;
    c.reset_block = 6;
    c.disrupt_delay = 80;
    c.errors = [](int64_t, BitMatrix& m, dsn::Xoshiro256& rng) { bsc(m, 1e-3, rng); };
    cases.push_back(c);
  }
  {
    CaseConfig c;
    c.name = "G_MAX budget binding at BER 1e-2, P = 8";
    c.blocks = 7;
    c.seed = 33;
    c.passes = 8;
    c.ready_rate = 1.0;
    c.expect_budget = true;
    c.errors = [](int64_t, BitMatrix& m, dsn::Xoshiro256& rng) { bsc(m, 1e-2, rng); };
    cases.push_back(c);
  }
  {
    // Across a multiframe boundary block 127 completes in the last word of the multiframe,
    // and a line gap puts its column load well before the period start of block 128
    CaseConfig c;
    c.name = "column load before its period start";
    c.blocks = 17;
    c.seed = 34;
    c.first_frame = 229;
    c.gap_after_complete = 127;
    c.gap_cycles = 12;
    c.expect_early_load = true;
    c.errors = [](int64_t, BitMatrix& m, dsn::Xoshiro256& rng) { bsc(m, 1e-3, rng); };
    cases.push_back(c);
  }
  {
    // A 200-cycle line gap after the start of B_5 holds back the last parities of B_4
    CaseConfig c;
    c.name = "set k missing C_WAIT";
    c.blocks = 10;
    c.seed = 35;
    c.gap_after_start = 5;
    c.gap_cycles = 200;
    c.expect_late_newest = true;
    c.errors = [](int64_t, BitMatrix& m, dsn::Xoshiro256& rng) { bsc(m, 1e-3, rng); };
    cases.push_back(c);
  }
  {
    // At two valid words in three and a 50-cycle gap after every start word, the newest
    // block completes between s + 56 and about s + 93, mostly after C_LATE, so most
    // periods run three passes. VETO_PASSES 3 acts as 2 there, which leaves the third
    // pass free to undo a miscorrection of set k.
    CaseConfig c;
    c.name = "late newest blocks at two words in three, P = 4, VETO_PASSES 3";
    c.blocks = 12;
    c.seed = 48;
    c.valid_rate = 2.0 / 3.0;
    c.gap_after_every_start = true;
    c.gap_cycles = 50;
    c.latency = 4000;
    c.veto_passes = 3;
    c.expect_short_period = true;
    c.expect_veto_crossing = true;
    c.errors = [](int64_t, BitMatrix& m, dsn::Xoshiro256& rng) { bsc(m, 3e-3, rng); };
    cases.push_back(c);
  }
  {
    // With P = 2 a late newest block takes no pass off, and VETO_PASSES 2 acts as 1
    CaseConfig c;
    c.name = "late newest blocks at two words in three, P = 2, VETO_PASSES 2";
    c.blocks = 12;
    c.seed = 49;
    c.valid_rate = 2.0 / 3.0;
    c.gap_after_every_start = true;
    c.gap_cycles = 50;
    c.latency = 4000;
    c.passes = 2;
    c.expect_full_late_period = true;
    c.expect_veto_crossing = true;
    c.errors = [](int64_t, BitMatrix& m, dsn::Xoshiro256& rng) { bsc(m, 3e-3, rng); };
    cases.push_back(c);
  }
  {
    // flip_ready_i held low from s + 16 to s + 445 in the period of set 6, so issue runs into
    // T_ISSUE and the period overruns (at s + 462 with this seed). The model comparison is
    // suspended for that period only, and the row flags of B_3, whose row set last ran in
    // it, are held to the stored bits.
    CaseConfig c;
    c.name = "directed overrun, model comparison suspended for the period of set 6";
    c.blocks = 12;
    c.seed = 36;
    c.ready_rate = 0.9;
    c.hold_set = 6;
    c.hold_from = 16;
    c.hold_to = 445;
    c.expect_overrun = true;
    c.errors = [](int64_t, BitMatrix& m, dsn::Xoshiro256& rng) { bsc(m, 4.5e-3, rng); };
    cases.push_back(c);
  }

  {
    // The store's lane ready, as the router sees it, held low from s + 20 to s + 90 of every
    // period, over every lane and a random half of them in turn, while decodes keep arriving.
    // The router fills to the issue credit, and each release sends bursts into the store queues.
    CaseConfig c;
    c.name = "lane ready held low in long stretches";
    c.blocks = 14;
    c.seed = 47;
    c.ready_rate = 0.9;
    c.lane_hold_from = 20;
    c.lane_hold_to = 90;
    c.expect_router_full = true;
    c.errors = [](int64_t, BitMatrix& m, dsn::Xoshiro256& rng) { bsc(m, 4.5e-3, rng); };
    cases.push_back(c);
  }

  {
    // Ten groups of set 4 (columns 32 to 191 of B_3) each correct three bits in every column,
    // in rows that put 24 updates with distinct entries into lane 7 and 24 into lane 8 of set
    // 3. Each such group leaves the router in six waves of four updates a lane, so the near
    // queues of those lanes keep taking pushes after their ready falls. Lane ready is also
    // held low in every period from s + 20 to s + 120, which gathers the groups into bursts.
    CaseConfig c;
    c.name = "bursts of four distinct updates a cycle into two lanes";
    c.blocks = 9;
    c.lane_hold_from = 20;
    c.lane_hold_to = 120;
    c.min_near_peak = 9;
    c.errors = [](int64_t b, BitMatrix& m, dsn::Xoshiro256&) {
      if (b != 3) return;
      for (int group = 2; group < 12; ++group)
        for (int i = 0; i < 16; ++i)
          for (int k = 0; k < 3; ++k) {
            const int lane = i < 8 ? 7 : 8;
            m.flip(16 * (3 * (i % 8) + k) + lane, 16 * group + i);
          }
    };
    cases.push_back(c);
  }

  {
    // The line stops for 400 cycles after the start word of B_6, so the blocks in the window
    // take their flags with a stop behind them. B_6 is still decoded, and the block after it
    // is protected again once B_6 freezes clean.
    CaseConfig c;
    c.name = "line stop in mid-stream, protection lost and restored";
    c.blocks = 14;
    c.seed = 37;
    c.gap_after_start = 6;
    c.gap_cycles = 400;
    c.expect_stop_recovery = true;
    c.errors = [](int64_t, BitMatrix& m, dsn::Xoshiro256& rng) { bsc(m, 1e-3, rng); };
    cases.push_back(c);
  }
  {
    // At L = 2900 a block that keeps its four periods freezes at the fifth period start after
    // its own, about 350 cycles before its flag-taking cycle, so a stop 256 cycles after the
    // start word of B_8 takes back the flags that B_3 got at that period start
    CaseConfig c;
    c.name = "line stop after flags went out at a freeze";
    c.blocks = 14;
    c.seed = 38;
    c.latency = 2900;
    c.gap_after_start = 8;
    c.gap_cycles = 400;
    c.expect_stop_recovery = true;
    c.min_revokes = 1;
    c.errors = [](int64_t, BitMatrix& m, dsn::Xoshiro256& rng) { bsc(m, 1e-3, rng); };
    cases.push_back(c);
  }
  {
    // As above, with a stall pattern in B_3, whose flagged rows go out at its freeze and are
    // counted then. The stop takes the flags back, and the rows stay counted.
    CaseConfig c;
    c.name = "line stop after flagged rows went out at a freeze";
    c.blocks = 12;
    c.latency = 2900;
    c.gap_after_start = 8;
    c.gap_cycles = 400;
    c.expect_flags = true;
    c.min_revokes = 1;
    c.errors = [](int64_t b, BitMatrix& m, dsn::Xoshiro256&) {
      if (b == 3)
        for (int r : {20, 90, 250, 400})
          for (int col : {33, 120, 310, 470}) m.flip(r, col);
    };
    cases.push_back(c);
  }
  {
    // One quiet cycle short of a stop. No block loses its protection to a stop, but the gap
    // stretches the four periods of the blocks around it, which lose it for that.
    CaseConfig c;
    c.name = "line gap of T_STOP - 1 cycles";
    c.blocks = 12;
    c.seed = 39;
    c.gap_after_start = 6;
    c.gap_cycles = kTStop - 1;
    c.expect_quiet_run = kTStop - 1;
    c.errors = [](int64_t, BitMatrix& m, dsn::Xoshiro256& rng) { bsc(m, 1e-3, rng); };
    cases.push_back(c);
  }

  // The stream starts in frame 3, as after a lock, so B_2 is the first whole block and is not
  // decoded. At 4.5e-3 nearly every component of a live set is nonzero at the period start.
  // The word that completes set k is held back to s + C_WAIT + 1, where set k is not live, or
  // to s + C_WAIT, where it is live and the period runs P - 1 passes. Either way a period
  // counts at most 384 groups, four passes over three sets or three over four, so G_MAX must
  // not end it. L = 3000 keeps four periods a block at the longer periods, so only a block
  // held past C_WAIT loses its protection, for want of its period at d = 0.
  for (const int newest_at : {kCWait + 1, kCWait})
    for (const int dec_cfg : {0x24, 0x14, 0x34}) {
      CaseConfig c;
      char name[120];
      std::snprintf(name, sizeof name, "newest block at s + %s after a lock, BER 4.5e-3, DEC_CFG 0x%02x",
                    newest_at > kCWait ? "C_WAIT + 1" : "C_WAIT", dec_cfg);
      c.name = name;
      c.blocks = 12;
      c.seed = 60 + newest_at + dec_cfg;
      c.first_frame = 3;
      c.passes = dec_cfg & 0xf;
      c.veto_passes = dec_cfg >> 4;
      c.latency = 3000;
      c.ready_rate = 0.9;
      c.newest_at = newest_at;
      c.expect_late_newest = newest_at > kCWait;
      c.expect_short_period = newest_at == kCWait;
      c.errors = [](int64_t, BitMatrix& m, dsn::Xoshiro256& rng) { bsc(m, 4.5e-3, rng); };
      cases.push_back(c);
    }

  int passed = 0, failed = 0, known_failed = 0;
  const char* only = std::getenv("CORE_CASE");
  int index = 0;
  for (const CaseConfig& c : cases) {
    if (only && std::atoi(only) != index++) continue;
    const auto start = std::chrono::steady_clock::now();
    CoreBench bench(c);
    CaseResult r = bench.run();
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    if (r.pass && c.expect_veto_frozen && r.totals.veto_frozen == 0) {
      r.pass = false;
      r.why = "the model saw no frozen-block veto";
    }
    if (r.pass && c.expect_veto_crossing && r.totals.veto_crossing == 0) {
      r.pass = false;
      r.why = "the model saw no crossing veto";
    }
    if (r.pass && c.expect_budget && !r.totals.budget_hit) {
      r.pass = false;
      r.why = "the model's group budget did not bind";
    }
    if (r.pass && c.expect_late_newest && r.late_newest == 0) {
      r.pass = false;
      r.why = "set k was never late";
    }
    if (r.pass && c.expect_short_period && r.short_periods == 0) {
      r.pass = false;
      r.why = "no period ran one pass fewer";
    }
    if (r.pass && c.expect_full_late_period && r.full_late_periods == 0) {
      r.pass = false;
      r.why = "no period of one or two passes had a late newest block";
    }
    if (r.pass && c.expect_early_load && r.early_loads == 0) {
      r.pass = false;
      r.why = "no column load came before its period start";
    }
    if (r.pass && c.expect_stop_recovery && (r.stream_stopped == 0 || r.stopped_blocks == 0 || r.restored_blocks == 0)) {
      r.pass = false;
      r.why = "no line stop in the stream that took protection away and gave it back";
    }
    if (r.pass && r.revokes < c.min_revokes) {
      r.pass = false;
      r.why = "no flags taken back after a line stop";
    }
    if (r.pass && c.expect_quiet_run >= 0 && (r.stream_stopped != 0 || r.stream_quiet_peak != c.expect_quiet_run)) {
      r.pass = false;
      r.why = "longest quiet run in the stream " + std::to_string(r.stream_quiet_peak) + " cycles";
    }
    if (r.pass && c.newest_at >= 0 && (r.edge_periods == 0 || r.edge_budget_periods != 0)) {
      r.pass = false;
      r.why = std::to_string(r.edge_budget_periods) + " of " + std::to_string(r.edge_periods) +
              " periods with the newest block at s + " + std::to_string(c.newest_at) + " counted G_MAX groups";
    }
    if (r.pass && c.newest_at > kCWait && r.short_blocks == 0) {
      r.pass = false;
      r.why = "no block lost its protection for want of four live periods";
    }
    if (r.pass && c.expect_flags && r.flagged_rows == 0) {
      r.pass = false;
      r.why = "no row flagged";
    }
    const double gated = r.cycles ? 1.0 - static_cast<double>(r.dec_active) / r.cycles : 0.0;
    if (r.pass && c.report_gating && gated < c.min_gated) {
      r.pass = false;
      r.why = "decoders gated for only " + std::to_string(gated);
    }
    std::printf("%s  %s: %llu cycles, %llu flips, %d rows flagged, vetoes frozen %d crossing %d status %d, "
                "groups %d, gated %.1f%%, peak queues %d near %d arriving %d router, latest issue s+%d (%.1f s)\n",
                r.pass ? "PASS" : "FAIL", c.name.c_str(), static_cast<unsigned long long>(r.cycles),
                static_cast<unsigned long long>(r.flips), static_cast<int>(r.flagged_rows), r.totals.veto_frozen,
                r.totals.veto_crossing, r.totals.veto_status, r.totals.groups_issued, 100.0 * gated, r.near_peak,
                r.arriving_peak, r.router_peak, r.latest_issue, seconds);
    std::printf("      line stops: %d blocks unprotected, %d revokes, %d protected after a stop in the stream; "
                "%d blocks short of four live periods\n",
                r.stopped_blocks, r.revokes, r.restored_blocks, r.short_blocks);
    if (c.newest_at >= 0)
      std::printf("      newest block at s+%d in %d periods, %d of them with G_MAX groups counted\n", c.newest_at,
                  r.edge_periods, r.edge_budget_periods);
    if (c.lane_hold_from >= 0) std::printf("      lane ready held low in %llu cycles\n", static_cast<unsigned long long>(r.held_cycles));
    if (c.flush_block >= 0 || c.reset_block >= 0)
      std::printf("      %d flips of decodes in flight went to flushed blocks\n", r.late_flips);
    if (!r.pass) std::printf("      %s\n", r.why.c_str());
    const bool known = !c.known_failure.empty();
    if (known && r.pass) {
      ++failed;
      std::printf("FIXED  %s: passes, remove its known failure\n", c.name.c_str());
    } else if (known && r.why.find(c.known_failure) != std::string::npos) {
      ++known_failed;
      std::printf("KNOWN  %s: %s\n", c.name.c_str(), c.known_reason.c_str());
    } else {
      (r.pass ? passed : failed)++;
    }
  }
  if (known_failed) std::printf("known failures as listed: %d\n", known_failed);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
