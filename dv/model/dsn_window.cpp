// Staircase block encoder and the decode window
#include <algorithm>
#include <cassert>
#include <stdexcept>

#include "dsn_model.h"

namespace dsn {

namespace {

// Component state of the column half of every component of a set, from the
// older block: bit c of row r goes to component c at position r
void column_states(const BchCodec& code, const BitMatrix& block, std::vector<uint32_t>& out) {
  const int n = code.half();
  out.assign(n, 0);
  for (int r = 0; r < n; ++r) {
    const uint32_t s = code.position_state(r);
    const uint64_t* row = block.row(r);
    for (int w = 0; w * 64 < n; ++w) {
      uint64_t x = row[w];
      while (x) {
        const int c = w * 64 + __builtin_ctzll(x);
        x &= x - 1;
        out[c] ^= s;
      }
    }
  }
}

// State of the row half of component `c`: row c of the newer block
uint32_t row_state(const BchCodec& code, const BitMatrix& block, int c) {
  const int n = code.half();
  uint32_t s = 0;
  const uint64_t* row = block.row(c);
  for (int w = 0; w * 64 < n; ++w) {
    uint64_t x = row[w];
    while (x) {
      const int col = w * 64 + __builtin_ctzll(x);
      x &= x - 1;
      s ^= code.position_state(n + col);
    }
  }
  return s;
}

// Passes of the period. Fewer than four live sets or a late newest block take a pass
// off only when P is 3 or more, because a shorter period fits T_ISSUE anyway.
int period_passes(const WindowConfig& config, bool fewer) {
  const int passes = std::clamp(config.passes, 1, kMaxPasses);
  return fewer && passes >= 3 ? passes - 1 : passes;
}

}  // namespace

void BlockEncoder::encode(const BitMatrix* previous, BitMatrix& block) const {
  const int n = code_.half();
  const int info = code_.row_info_bits();
  const int r = code_.parity_bits();
  std::vector<uint32_t> column(n, 0);
  if (previous) column_states(code_, *previous, column);
  for (int c = 0; c < n; ++c) {
    for (int col = info; col < n; ++col) block.set(c, col, false);
    const uint32_t s = column[c] ^ row_state(code_, block, c);
    const uint32_t parity = code_.parity_for(s);
    for (int i = 0; i < r; ++i) block.set(c, info + i, (parity >> i) & 1u);
    block.set(c, n - 2, code_.p0(s));
    block.set(c, n - 1, code_.p1(s) ^ (__builtin_popcount(parity) & 1));
  }
}

// ---------------------------------------------------------------------------

StaircaseWindow::StaircaseWindow(const BchCodec& code, const WindowConfig& config)
    : code_(code), config_(config) {}

StaircaseWindow::Slot* StaircaseWindow::find(int64_t index) {
  auto it = slots_.find(index);
  return it == slots_.end() ? nullptr : &it->second;
}

const StaircaseWindow::Slot* StaircaseWindow::find(int64_t index) const {
  auto it = slots_.find(index);
  return it == slots_.end() ? nullptr : &it->second;
}

void StaircaseWindow::clear() {
  slots_.clear();
  column_acc_.clear();
  capture_.clear();
  newest_ = -1;
}

void StaircaseWindow::add_block(int64_t index, const BitMatrix& bits, bool chain_start, bool set_valid) {
  if (newest_ >= 0 && index != newest_ + 1) throw std::runtime_error("blocks must be added in order");
  if (bits.size() != code_.half()) throw std::runtime_error("block size");
  const int n = code_.half();
  Slot slot;
  slot.bits = bits;
  slot.chain_start = chain_start || column_acc_.empty();
  slot.set_valid = set_valid;
  slot.flips_allowed = set_valid;
  if (slot.chain_start)
    slot.row_state.assign(n, 0);
  else
    slot.row_state = column_acc_;
  for (int c = 0; c < n; ++c) slot.row_state[c] ^= row_state(code_, bits, c);
  slot.failed_state.assign(n, 0);
  column_states(code_, bits, column_acc_);
  slots_[index] = std::move(slot);
  newest_ = index;
}

void StaircaseWindow::freeze(int64_t index) {
  Slot* s = find(index);
  if (s) s->frozen = true;
}

BitMatrix StaircaseWindow::release(int64_t index) {
  auto it = slots_.find(index);
  if (it == slots_.end()) throw std::runtime_error("release of a missing block");
  BitMatrix bits = std::move(it->second.bits);
  slots_.erase(it);
  capture_.erase(index);
  return bits;
}

void StaircaseWindow::set_flips_allowed(int64_t index, bool allowed) {
  Slot* s = find(index);
  if (s) s->flips_allowed = allowed;
}

bool StaircaseWindow::has(int64_t index) const { return find(index) != nullptr; }

bool StaircaseWindow::frozen(int64_t index) const {
  const Slot* s = find(index);
  return s && s->frozen;
}

int64_t StaircaseWindow::oldest() const { return slots_.empty() ? -1 : slots_.begin()->first; }

const BitMatrix& StaircaseWindow::bits(int64_t index) const {
  const Slot* s = find(index);
  if (!s) throw std::runtime_error("missing block");
  return s->bits;
}

uint32_t StaircaseWindow::state(int64_t set, int component) const {
  if (set == newest_ + 1) return column_acc_.empty() ? 0 : column_acc_[component];
  const Slot* s = find(set);
  if (!s) throw std::runtime_error("missing set");
  return s->row_state[component];
}

uint32_t StaircaseWindow::recompute_state(int64_t set, int component) const {
  const int n = code_.half();
  uint32_t st = 0;
  const Slot* row_block = find(set);
  const Slot* column_block = find(set - 1);
  const bool zero_column = row_block ? row_block->chain_start : false;
  if (column_block && !zero_column)
    for (int r = 0; r < n; ++r)
      if (column_block->bits.get(r, component)) st ^= code_.position_state(r);
  if (row_block) st ^= row_state(code_, row_block->bits, component);
  return st;
}

bool StaircaseWindow::check_invariant(std::string* why) const {
  for (const auto& kv : slots_) {
    // A set whose older block has left is dead and keeps its last state
    if (!kv.second.chain_start && !find(kv.first - 1)) continue;
    for (int c = 0; c < code_.half(); ++c) {
      if (kv.second.row_state[c] != recompute_state(kv.first, c)) {
        if (why) *why = "set " + std::to_string(kv.first) + " component " + std::to_string(c);
        return false;
      }
    }
  }
  if (!slots_.empty())
    for (int c = 0; c < code_.half(); ++c)
      if (column_acc_[c] != recompute_state(newest_ + 1, c)) {
        if (why) *why = "arriving set component " + std::to_string(c);
        return false;
      }
  return true;
}

std::vector<uint8_t> StaircaseWindow::nonzero_components(int64_t set) const {
  std::vector<uint8_t> out(code_.half(), 0);
  for (int c = 0; c < code_.half(); ++c) out[c] = state(set, c) != 0;
  return out;
}

std::vector<FlipRecord> StaircaseWindow::take_flips() {
  std::vector<FlipRecord> out;
  out.swap(flips_);
  return out;
}

// Decodes one set of the schedule. Components of a set share no bit, so
// decoding its groups in order from the state at issue equals decoding the
// whole set at once.
void StaircaseWindow::decode_set(int64_t set, int pass, PeriodStats& stats, bool& stop) {
  Slot* cur = find(set);
  Slot* older = find(set - 1);
  const int n = code_.half();
  const int lanes = config_.lanes;
  // At most two passes are vetoed, and never the last pass of the period, shortened
  // or not. Two passes count at most 256 groups, so G_MAX always lets pass 3 run in
  // full, and it can undo a miscorrection of set k in pass 1.
  const int vetoed = std::min({config_.veto_passes, kMaxVetoPasses, passes_ - 1});
  const bool veto_on = pass < vetoed;
  auto captured = [&](int64_t s, int comp, bool& zero) {
    auto it = capture_.find(s);
    if (it == capture_.end()) return false;
    zero = it->second[comp] == 0;
    return true;
  };

  for (int first = 0; first < n; first += lanes) {
    const int last = std::min(first + lanes, n);
    bool nonzero = false;
    for (int c = first; c < last; ++c) nonzero |= cur->row_state[c] != 0;
    if (!nonzero) continue;
    if (groups_left_ <= 0) {
      stats.budget_hit = true;
      stop = true;
      return;
    }
    --groups_left_;
    ++stats.groups_issued;

    // Decoding depends on the state alone, so a group that only holds states
    // which already failed changes nothing. It still counts toward G_MAX.
    bool stale = true;
    for (int c = first; c < last; ++c)
      stale &= cur->row_state[c] == 0 || cur->row_state[c] == cur->failed_state[c];
    if (!stale) ++stats.groups_fresh;
    if (config_.skip_failed_groups && stale) {
      ++stats.groups_skipped;
      continue;
    }

    for (int c = first; c < last; ++c) {
      ++stats.decodes;
      const uint32_t st = cur->row_state[c];
      if (st == 0) continue;
      const BchResult res = code_.decode(st);
      if (res.status != DecStatus::kCorrected) {
        cur->failed_state[c] = st;
        ++stats.veto_status;
        continue;
      }

      // Vetoes
      bool veto_frozen = false, veto_chain = false, veto_cross = false;
      for (int i = 0; i < res.count; ++i) {
        const int p = res.position[i];
        bool zero = false;
        if (p < n) {
          if (cur->chain_start) veto_chain = true;
          else if (!older || older->frozen || !older->flips_allowed) veto_frozen = true;
          else if (veto_on && captured(set - 1, p, zero) && zero) veto_cross = true;
        } else {
          if (cur->frozen || !cur->flips_allowed) veto_frozen = true;
          else if (veto_on && captured(set + 1, p - n, zero) && zero) veto_cross = true;
        }
      }
      if (veto_chain) {
        ++stats.veto_chain;
        continue;
      }
      if (veto_frozen) {
        ++stats.veto_frozen;
        continue;
      }
      if (veto_cross) {
        ++stats.veto_crossing;
        continue;
      }

      // Commit
      uint32_t own = 0;
      for (int i = 0; i < res.count; ++i) {
        const int p = res.position[i];
        own ^= code_.position_state(p);
        if (p < n) {
          const bool old = older->bits.get(p, c);
          older->bits.flip(p, c);
          older->row_state[p] ^= code_.position_state(n + c);
          if (record_flips_) flips_.push_back({set - 1, p, c, old});
        } else {
          const int col = p - n;
          const bool old = cur->bits.get(c, col);
          cur->bits.flip(c, col);
          Slot* newer = find(set + 1);
          const uint32_t delta = code_.position_state(c);
          if (newer)
            newer->row_state[col] ^= newer->chain_start ? 0 : delta;
          if (set == newest_) column_acc_[col] ^= delta;
          if (record_flips_) flips_.push_back({set, c, col, old});
        }
      }
      cur->row_state[c] ^= own;
      assert(cur->row_state[c] == 0);
      ++stats.corrected;
      stats.flips += res.count;
    }
  }
}

PeriodStats StaircaseWindow::run_period(int64_t k) { return run_period(k, true); }

PeriodStats StaircaseWindow::run_period(int64_t k, bool newest_live) {
  PeriodStats stats;
  groups_left_ = config_.g_max;

  auto live = [&](int64_t s) {
    if (s == k && !newest_live) return false;
    const Slot* slot = find(s);
    return slot && slot->set_valid && !slot->frozen;
  };

  int live_sets = 0;
  for (int d = 0; d < 4; ++d) live_sets += live(k - d);
  passes_ = period_passes(config_, config_.one_pass_fewer || live_sets < 4);
  const int passes = passes_;
  bool stop = false;
  for (int pass = 0; pass < passes && !stop; ++pass) {
    // Nonzero flags of the live sets at the pass start
    capture_.clear();
    bool any = false;
    for (int d = 0; d < 4; ++d) {
      const int64_t s = k - d;
      if (!live(s)) continue;
      const Slot* slot = find(s);
      std::vector<uint8_t> flags(code_.half());
      for (int c = 0; c < code_.half(); ++c) {
        flags[c] = slot->row_state[c] != 0;
        any |= flags[c] != 0;
      }
      if (d == 0 && pass == 0 && config_.newest_veto_from_second_pass) continue;
      capture_[s] = std::move(flags);
    }
    if (!any) {
      stats.early_stop = true;
      break;
    }
    ++stats.passes_run;
    for (int d : config_.order) {
      const int64_t s = k - d;
      if (!live(s)) continue;
      decode_set(s, pass, stats, stop);
      if (stop) break;
    }
  }
  capture_.clear();
  return stats;
}

// ---------------------------------------------------------------------------

BlockPipeline::BlockPipeline(const BchCodec& code, const WindowConfig& config) : window_(code, config) {}

DepartedBlock BlockPipeline::depart(int64_t index) {
  DepartedBlock d;
  d.index = index;
  window_.freeze(index);
  d.bits = window_.bits(index);
  d.flags = window_.nonzero_components(index);
  d.flags_valid = true;
  return d;
}

std::vector<DepartedBlock> BlockPipeline::push(const BitMatrix& block, bool chain_start) {
  std::vector<DepartedBlock> out;
  const int64_t k = next_++;
  window_.add_block(k, block, chain_start || k == 0);
  if (window_.has(k - 5)) window_.release(k - 5);
  if (window_.has(k - 4)) out.push_back(depart(k - 4));
  last_ = window_.run_period(k);
  return out;
}

std::vector<DepartedBlock> BlockPipeline::drain() {
  std::vector<DepartedBlock> out;
  for (int64_t i = next_ - 4; i < next_; ++i)
    if (i >= 0 && window_.has(i) && !window_.frozen(i)) out.push_back(depart(i));
  return out;
}

}  // namespace dsn
