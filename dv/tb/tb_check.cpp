// Stimulus sources, line channel and checkers of the top-level testbench
#include "tb_check.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

namespace tb {

namespace {

constexpr int kReportLimit = 20;

void vreport(const std::string& test, const char* tag, const char* format, va_list args) {
  std::printf("  %s %s: ", tag, test.c_str());
  std::vprintf(format, args);
  std::printf("\n");
}

// Bits of `seen` that differ from the start of a cut period outside the bits it flips
int bits_outside_flips(const ClientOut& expected, const ClientOut& seen) {
  int n = 0;
  for (int i = 0; i < 8; ++i) n += __builtin_popcountll((expected.start.w[i] ^ seen.data.w[i]) & ~expected.free.w[i]);
  return n;
}

}  // namespace

Word shift_up(const Word& w, int n) {
  Word out;
  const int limbs = n / 64;
  const int bits = n % 64;
  for (int i = 7; i >= 0; --i) {
    const int from = i - limbs;
    if (from < 0) continue;
    uint64_t v = w.w[from] << bits;
    if (bits && from > 0) v |= w.w[from - 1] >> (64 - bits);
    out.w[i] = v;
  }
  return out;
}

Word shift_down(const Word& w, int n) {
  Word out;
  const int limbs = n / 64;
  const int bits = n % 64;
  for (int i = 0; i < 8; ++i) {
    const int from = i + limbs;
    if (from > 7) continue;
    uint64_t v = w.w[from] >> bits;
    if (bits && from < 7) v |= w.w[from + 1] << (64 - bits);
    out.w[i] = v;
  }
  return out;
}

// ---------------------------------------------------------------------------

void Result::record(const char* format, va_list args) {
  char text[512];
  std::vsnprintf(text, sizeof text, format, args);
  messages_.emplace_back(text);
  ++failures_;
  if (failures_ <= kReportLimit) {
    std::printf("  FAIL %s: %s\n", test_.c_str(), text);
  } else if (failures_ == kReportLimit + 1) {
    std::printf("  FAIL %s: further failures not shown\n", test_.c_str());
  }
}

void Result::fail(const char* format, ...) {
  va_list args;
  va_start(args, format);
  record(format, args);
  va_end(args);
}

void Result::note(const char* format, ...) {
  va_list args;
  va_start(args, format);
  vreport(test_, "note", format, args);
  va_end(args);
}

bool Result::check(bool condition, const char* format, ...) {
  if (condition) return true;
  va_list args;
  va_start(args, format);
  record(format, args);
  va_end(args);
  return false;
}

Word random_word(dsn::Xoshiro256& rng) {
  Word w;
  for (auto& limb : w.w) limb = rng.next();
  return w;
}

uint64_t word_key(const Word& word) {
  uint64_t key = 0x9E3779B97F4A7C15ull;
  for (uint64_t limb : word.w) key = (key ^ limb) * 0x100000001B3ull + (key >> 29);
  return key;
}

int bit_errors(const Word& a, const Word& b) {
  int n = 0;
  for (int i = 0; i < 8; ++i) n += __builtin_popcountll(a.w[i] ^ b.w[i]);
  return n;
}

int payload_last_frame_byte(int index) {
  const int per_row = dsn::kInfoBytes - dsn::kOhBytes;
  const int q = index * dsn::kWordBytes + dsn::kWordBytes - 1;
  return (q / per_row) * dsn::kRowBytes + dsn::kOhBytes + q % per_row;
}

uint64_t block_bit(const LinePath& line, int64_t block, int row, int column) {
  const int64_t slot = static_cast<int64_t>(dsn::kBlockSize) * block + row;
  const int64_t frame = slot / dsn::kSlotsPerFrame;
  const int sigma = static_cast<int>(slot % dsn::kSlotsPerFrame);
  return line.stream_bit_of_tx_word(frame * dsn::kFrameWords) + dsn::slot_bit_position(sigma, column);
}

void rs_symbol_errors(uint64_t word, Word& data, uint64_t first_frame) {
  const uint64_t frame = word / dsn::kFrameWords;
  if (frame < first_frame) return;
  for (int byte = 0; byte < dsn::kWordBytes; ++byte) {
    const int frame_byte = static_cast<int>(word % dsn::kFrameWords) * dsn::kWordBytes + byte;
    const int row = frame_byte / dsn::kRowBytes;
    const int row_byte = frame_byte % dsn::kRowBytes;
    // The overhead stays clean so that alignment holds
    if (row_byte < 16) continue;
    const int codeword = row_byte % 16;
    const int symbol = row_byte / 16;
    // Symbols 1 + shift + 31 m for m = 0 to 7, the shift drawn per codeword
    const uint64_t key = (frame * 4 + row) * 16 + codeword;
    const int shift = static_cast<int>((key * 2654435761u) % 31);
    const int from_first = symbol - 1 - shift;
    if (from_first >= 0 && from_first % 31 == 0 && from_first / 31 < 8)
      data.set_byte(byte, data.byte(byte) ^ static_cast<uint8_t>(1 + (key + symbol) % 255));
  }
}

bool payload_overlaps(const LinePath& line, const PayloadPlace& place, uint64_t first, uint64_t last) {
  const int per_row = dsn::kInfoBytes - dsn::kOhBytes;
  for (int byte = 0; byte < dsn::kWordBytes; ++byte) {
    const int q = place.index * dsn::kWordBytes + byte;
    const uint64_t frame_byte = (q / per_row) * dsn::kRowBytes + dsn::kOhBytes + q % per_row;
    const uint64_t bit = line.stream_bit_of_tx_word(place.frame_word) + 8 * frame_byte;
    if (bit + 7 >= first && bit <= last) return true;
  }
  return false;
}

// ---------------------------------------------------------------------------

bool Pattern::next(uint64_t cycle) {
  switch (kind_) {
    case Kind::kAlways:
      return true;
    case Kind::kNever:
      return false;
    case Kind::kPeriodic:
      return static_cast<int>(cycle % period_) < on_;
    case Kind::kRandom:
      return rng_.uniform() < probability_;
  }
  return false;
}

std::string Pattern::describe() const {
  char text[64];
  switch (kind_) {
    case Kind::kAlways:
      return "every cycle";
    case Kind::kNever:
      return "never";
    case Kind::kPeriodic:
      std::snprintf(text, sizeof text, "%d in %d", on_, period_);
      return text;
    case Kind::kRandom:
      std::snprintf(text, sizeof text, "random %.2f", probability_);
      return text;
  }
  return "?";
}

// ---------------------------------------------------------------------------

uint64_t ClientHistory::add(const Word& word) {
  words_.push_back(word);
  return words_.size() - 1;
}

void ClientHistory::place(uint64_t sequence, uint64_t frame_word, int index) {
  const PayloadPlace place{sequence, frame_word, index};
  places_[word_key(words_[sequence])] = place;
  if (by_sequence_.size() <= sequence) by_sequence_.resize(sequence + 1, PayloadPlace{UINT64_MAX, 0, 0});
  by_sequence_[sequence] = place;
}

const PayloadPlace* ClientHistory::place_of(uint64_t sequence) const {
  if (sequence >= by_sequence_.size() || by_sequence_[sequence].sequence == UINT64_MAX) return nullptr;
  return &by_sequence_[sequence];
}

const PayloadPlace* ClientHistory::find(const Word& word) const {
  auto it = places_.find(word_key(word));
  if (it == places_.end() || words_[it->second.sequence] != word) return nullptr;
  return &it->second;
}

void ClientSource::drive(uint64_t cycle, bool& valid, Word& data) {
  if (!holding_ && pattern_.next(cycle)) {
    current_ = random_word(rng_);
    if (shape) shape(current_);
    holding_ = true;
  }
  valid = holding_;
  data = current_;
}

// ---------------------------------------------------------------------------

TxChecker::TxChecker(Result& result, ClientHistory& history) : result_(result), history_(history) {
  frame_.reserve(dsn::kFrameWords);
}

void TxChecker::line_word(uint64_t cycle, const Word& word) {
  if (frame_.empty()) {
    frame_first_word_ = line_words_;
    frame_first_cycle_ = cycle;
    any_invalid_at_start_ = any_invalid_;
    invalid_at_start_ = last_invalid_cycle_;
    mode_at_start_ = mode_register_;
  }
  frame_.push_back(word);
  ++line_words_;
  if (frame_.size() == static_cast<size_t>(dsn::kFrameWords)) finish_frame();
}

void TxChecker::client_valid(uint64_t cycle, bool valid) {
  if (!valid) {
    any_invalid_ = true;
    last_invalid_cycle_ = cycle;
  }
}

void TxChecker::client_word(uint64_t sequence) { pending_.push_back(sequence); }

void TxChecker::datapath_reset() {
  pending_.clear();
  frame_.clear();
  model_ = dsn::TxModel();
  have_previous_ = false;
}

void TxChecker::finish_frame() {
  FrameWords line;
  for (int i = 0; i < dsn::kFrameWords; ++i) line[i] = frame_[i];
  FrameWords plain = line;
  dsn::scramble(plain);
  const int frame_number = static_cast<int>(frames_checked_);
  int count = forced_count_ >= 0 ? forced_count_ : plain[0].byte(8);

  // Payload count rules
  if (count > dsn::kPayloadWords) {
    result_.fail("tx frame %d: payload count %d above 238", frame_number, count);
    count = dsn::kPayloadWords;
  }
  if (static_cast<size_t>(count) > pending_.size()) {
    result_.fail("tx frame %d: payload count %d but only %zu client words given and not sent", frame_number,
                 count, pending_.size());
    count = static_cast<int>(pending_.size());
  }
  if (check_full_frames_ && have_previous_) {
    const bool held = !any_invalid_at_start_ || invalid_at_start_ < previous_first_cycle_;
    if (held) {
      ++full_rule_checks_;
      result_.check(count == dsn::kPayloadWords,
                    "tx frame %d: client valid for the whole previous frame (cycles %llu to %llu) but N = %d",
                    frame_number, static_cast<unsigned long long>(previous_first_cycle_),
                    static_cast<unsigned long long>(frame_first_cycle_), count);
    }
  }

  // Expected frame from the model
  std::vector<Word> payload(count);
  for (int i = 0; i < count; ++i) {
    payload[i] = history_.word(pending_[i]);
    history_.place(pending_[i], frame_first_word_, i);
  }
  const FrameWords expected = model_.build_frame(payload.data(), dsn::kPayloadWords - count, mode_at_start_);
  int bad_words = 0;
  int first_bad = -1;
  int bad_bits = 0;
  for (int i = 0; i < dsn::kFrameWords; ++i) {
    if (expected[i] != line[i]) {
      ++bad_words;
      bad_bits += bit_errors(expected[i], line[i]);
      if (first_bad < 0) first_bad = i;
    }
  }
  compared_bits_ += dsn::kFrameBits;
  if (forced_count_ >= 0) {
    error_bits_ += bad_bits;
  } else if (bad_words) {
    result_.fail("tx frame %d (MFAS %d, N %d, first word taken in cycle %llu): %d words differ from the model, "
                 "%d bits, first at word %d",
                 frame_number, plain[0].byte(6), count, static_cast<unsigned long long>(frame_first_cycle_),
                 bad_words, bad_bits, first_bad);
    if (mismatch_reports_++ < 2) {
      std::printf("    expected %s\n    seen     %s\n", expected[first_bad].hex().c_str(),
                  line[first_bad].hex().c_str());
    }
  }

  fill_words_ += dsn::kPayloadWords - count;
  payload_words_ += count;
  ++frames_checked_;
  pending_.erase(pending_.begin(), pending_.begin() + count);
  log_.push_back(TxFrame{frame_first_word_, frame_first_cycle_, count, plain[0].byte(6)});
  if (on_frame) on_frame(log_.back());
  have_previous_ = true;
  previous_first_cycle_ = frame_first_cycle_;
  frame_.clear();
}

// ---------------------------------------------------------------------------

LinePath::LinePath(uint64_t seed) : channel_(seed), rng_(seed ^ 0x5DEECE66Dull), pattern_(Pattern::always()) {}

void LinePath::set_offset(int bits) { prefix_bits_ = bits; }

void LinePath::add_burst(uint64_t start, int length) { bursts_.emplace_back(start, length); }

void LinePath::push(const Word& word) {
  static_cast<void>(carry_);
  if (four_lanes_) {
    Word shaped = word;
    if (corrupt) corrupt(lane_words_in_, shaped);
    ++lane_words_in_;
    for (int p = 0; p < 4; ++p) {
      Lane& lane = lanes_[p];
      uint8_t bits[128];
      for (int i = 0; i < 128; ++i)
        bits[i] = lane.noise ? static_cast<uint8_t>(rng_.next() & 1) : shaped.bit(128 * order_[p] + i);
      int from = 0;
      if (lane.drop > 0) {
        from = std::min(lane.drop, 128);
        lane.drop -= from;
        lane.delay_bits -= from;
      }
      lane_push(lane, bits + from, 128 - from);
      lane.quarter_ends.push_back(lane.pushed);
    }
    return;
  }
  // Previous transmit word, random before the first one
  if (queue_.empty() && arrivals_.empty() && carry_.empty()) {
    carry_.resize(sizeof(Word));
    const Word noise = random_word(rng_);
    std::memcpy(carry_.data(), &noise, sizeof(Word));
  }
  Word previous;
  std::memcpy(&previous, carry_.data(), sizeof(Word));
  std::memcpy(carry_.data(), &word, sizeof(Word));
  Word out = word;
  if (prefix_bits_) {
    out = shift_up(word, prefix_bits_);
    const Word high = shift_down(previous, dsn::kWordBits - prefix_bits_);
    for (int i = 0; i < 8; ++i) out.w[i] |= high.w[i];
  }
  queue_.push_back(out);
}

bool LinePath::drive(uint64_t cycle, Word& word) {
  if (!pattern_.next(cycle) || queue_.empty()) return false;
  word = queue_.front();
  queue_.pop_front();
  const uint64_t index = arrivals_.size();
  const uint64_t first = index * dsn::kWordBits;
  for (const auto& burst : bursts_) {
    const uint64_t end = burst.first + burst.second;
    for (uint64_t b = std::max(first, burst.first); b < std::min(first + dsn::kWordBits, end); ++b) {
      word.flip_bit(static_cast<int>(b - first));
      ++bits_flipped_;
    }
  }
  bits_flipped_ += channel_.bsc(word, ber_);
  if (corrupt) corrupt(index, word);
  arrivals_.push_back(cycle);
  return true;
}

uint64_t LinePath::arrival_of_bit(uint64_t bit) const { return arrivals_.at(bit / dsn::kWordBits); }

void LinePath::set_four_lanes(bool on) {
  four_lanes_ = on;
  prefix_bits_ = 0;
}

void LinePath::set_lane_order(const std::array<int, 4>& logical) { order_ = logical; }

void LinePath::lane_push(Lane& lane, const uint8_t* bits, int count) {
  if (lane.head > 65536) {
    lane.bits.erase(lane.bits.begin(), lane.bits.begin() + static_cast<std::ptrdiff_t>(lane.head));
    lane.head = 0;
  }
  lane.bits.insert(lane.bits.end(), bits, bits + count);
  lane.pushed += count;
}

void LinePath::set_lane_skew(int physical, uint64_t bits) {
  Lane& lane = lanes_[physical];
  std::vector<uint8_t> prefix(bits);
  for (auto& bit : prefix) bit = static_cast<uint8_t>(rng_.next() & 1);
  lane_push(lane, prefix.data(), static_cast<int>(prefix.size()));
  lane.delay_bits += bits;
}

void LinePath::slip_lane(int physical, int bits) {
  Lane& lane = lanes_[physical];
  if (bits < 0) {
    lane.drop += -bits;
    return;
  }
  std::vector<uint8_t> extra(bits);
  for (auto& bit : extra) bit = static_cast<uint8_t>(rng_.next() & 1);
  lane_push(lane, extra.data(), bits);
  lane.delay_bits += bits;
}

// Data lane words waiting on the slowest lane, beyond its skew, so that the transmit
// side follows the slowest lane and the lanes keep their skew
size_t LinePath::lane_backlog() const {
  size_t most = 0;
  for (const Lane& lane : lanes_) {
    const uint64_t waiting = (lane.bits.size() - lane.head) / 128;
    const uint64_t skew = lane.delay_bits / 128;
    if (waiting > skew) most = std::max<size_t>(most, waiting - skew);
  }
  return most;
}

uint64_t LinePath::quarter_arrival(int physical, uint64_t tx_word) const {
  const Lane& lane = lanes_[physical];
  return tx_word < lane.arrivals.size() ? lane.arrivals[tx_word] : UINT64_MAX;
}

void LinePath::complete_words() {
  while (true) {
    const uint64_t index = arrivals_.size();
    uint64_t latest = 0;
    for (const Lane& lane : lanes_) {
      if (index >= lane.arrivals.size()) return;
      latest = std::max(latest, lane.arrivals[index]);
    }
    arrivals_.push_back(latest);
  }
}

uint32_t LinePath::drive_lanes(uint64_t cycle, Word& word) {
  uint32_t valid = 0;
  // The lanes start together once every lane holds a word, so that a lane with a
  // skew does not send its first words while the others still wait for data
  if (!lanes_started_) {
    for (const Lane& lane : lanes_)
      if (lane.bits.size() - lane.head < 128) return 0;
    lanes_started_ = true;
  }
  Word errors;
  if (ber_ > 0) channel_.bsc(errors, ber_);
  for (int p = 0; p < 4; ++p) {
    Lane& lane = lanes_[p];
    if (!lane.pattern.next(cycle) || lane.bits.size() - lane.head < 128) continue;
    valid |= 1u << p;
    for (int i = 0; i < 128; ++i) {
      const bool error = errors.bit(128 * p + i);
      word.set_bit(128 * p + i, lane.bits[lane.head + i] ^ error);
      bits_flipped_ += error;
    }
    lane.head += 128;
    lane.popped += 128;
    ++lane.words_out;
    while (!lane.quarter_ends.empty() && lane.quarter_ends.front() <= lane.popped) {
      lane.quarter_ends.pop_front();
      lane.arrivals.push_back(cycle);
    }
  }
  complete_words();
  return valid;
}

// ---------------------------------------------------------------------------

RxScoreboard::RxScoreboard(Result& result) : result_(result) {
  const char* path = std::getenv("TB_RX_DUMP");
  if (path) dump_ = std::fopen(path, "w");
}

RxScoreboard::~RxScoreboard() {
  if (dump_) std::fclose(dump_);
}

void RxScoreboard::expect(const ClientOut& out) { expected_.push_back(out); }

void RxScoreboard::seen(const ClientOut& out) {
  seen_.push_back(out);
  for (int b = 0; b < 4; ++b)
    if (out.user & (1u << b)) ++flagged_[b];
  if (out.user & dsn::kUserFrameStart) ++frames_;
}

void RxScoreboard::drop_left_out(uint64_t before) {
  while (!expected_.empty() && expected_.front().optional && frame_ended_ && expected_.front().cycle < before) {
    ++left_out_;
    expected_.pop_front();
  }
}

void RxScoreboard::compare() {
  while (!expected_.empty() && !seen_.empty()) {
    drop_left_out(seen_.front().cycle);
    if (expected_.empty()) break;
    const ClientOut& e = expected_.front();
    const ClientOut& s = seen_.front();
    // A flagged word of a block that a flush released in mid-period keeps the
    // start value of the cut period in every bit that the period does not flip.
    // Every other word is held to the model exactly.
    const bool ruled = e.free != Word() && (s.user & dsn::kUserUnprotected);
    const int outside = ruled ? bits_outside_flips(e, s) : 0;
    const bool data_same = ruled ? outside == 0 : e.data == s.data;
    const bool last_same = e.last_free || e.last == s.last;
    const bool user_same = ((e.user ^ s.user) & ~e.user_free) == 0;
    const bool same = e.cycle == s.cycle && data_same && last_same && user_same;
    if (ruled) ++ruled_;
    if (outside) ++ruled_failed_;
    if (ruled && !outside && e.data != s.data) ++ruled_changed_;
    frame_ended_ = s.last;
    if (dump_) {
      const std::string where = describe ? describe(e) : std::string();
      std::fprintf(dump_, "%llu %x %x%s\n", static_cast<unsigned long long>(e.cycle), e.user, s.user, where.c_str());
    }
    if (same) {
      ++matched_;
    } else {
      ++mismatched_;
      const bool user_only = e.cycle == s.cycle && data_same && last_same;
      const bool first_of_kind = user_only && user_only_[{e.user, s.user}]++ == 0;
      const uint64_t index = matched_ + mismatched_ - 1;
      const std::string where = describe ? describe(e) : std::string();
      if (user_only && (reports_++ < 8 || first_of_kind)) {
        result_.fail("rx client word %llu: tuser 0x%x expected, 0x%x seen, data, cycle and tlast equal%s",
                     static_cast<unsigned long long>(index), e.user, s.user, where.c_str());
      } else if (ruled && reports_++ < 8) {
        result_.fail("rx client word %llu: expected cycle %llu last %d user 0x%x, seen cycle %llu last %d user 0x%x, "
                     "%d data bits outside the flips of the cut period%s",
                     static_cast<unsigned long long>(index), static_cast<unsigned long long>(e.cycle), e.last,
                     e.user, static_cast<unsigned long long>(s.cycle), s.last, s.user, outside, where.c_str());
      } else if (!user_only && (reports_++ < 8 || first_of_kind)) {
        result_.fail("rx client word %llu: expected cycle %llu last %d user 0x%x, seen cycle %llu last %d user 0x%x, "
                     "%d data bits differ%s",
                     static_cast<unsigned long long>(index), static_cast<unsigned long long>(e.cycle), e.last,
                     e.user, static_cast<unsigned long long>(s.cycle), s.last, s.user, bit_errors(e.data, s.data),
                     where.c_str());
      } else {
        // Counted in the totals that finish() reports
        ++unreported_;
      }
    }
    expected_.pop_front();
    seen_.pop_front();
  }
  // A side that runs far ahead means words are missing on the other
  const size_t limit = 4 * dsn::kFrameWords * 16;
  if (expected_.size() > limit || seen_.size() > limit) {
    result_.fail("rx client words: %zu expected and %zu seen are unmatched", expected_.size(), seen_.size());
    expected_.clear();
    seen_.clear();
  }
}

void RxScoreboard::finish() {
  compare();
  drop_left_out(UINT64_MAX);
  if (ruled_ || left_out_) {
    result_.note("rx client words held to the flush rule: %llu, %llu of them outside it, %llu within it and unlike "
                 "the model's data; left out by a free payload count: %llu",
                 static_cast<unsigned long long>(ruled_), static_cast<unsigned long long>(ruled_failed_),
                 static_cast<unsigned long long>(ruled_changed_), static_cast<unsigned long long>(left_out_));
  }
  for (const auto& pair : user_only_) {
    result_.note("rx client words with user 0x%x expected and 0x%x seen, data equal: %llu", pair.first.first,
                 pair.first.second, static_cast<unsigned long long>(pair.second));
  }
  if (unreported_) {
    result_.note("rx client words: %llu further mismatches not shown", static_cast<unsigned long long>(unreported_));
  }
  if (!expected_.empty()) {
    result_.fail("rx client words: %zu expected words never seen, first due in cycle %llu", expected_.size(),
                 static_cast<unsigned long long>(expected_.front().cycle));
  }
  if (!seen_.empty()) {
    result_.fail("rx client words: %zu words seen that the model does not give, first in cycle %llu",
                 seen_.size(), static_cast<unsigned long long>(seen_.front().cycle));
  }
  expected_.clear();
  seen_.clear();
}

void RxScoreboard::cut(uint64_t cycle) {
  std::deque<ClientOut> later;
  while (!expected_.empty() && expected_.back().cycle >= cycle) {
    later.push_front(expected_.back());
    expected_.pop_back();
  }
  compare();
  drop_left_out(cycle);
  if (!seen_.empty()) {
    result_.fail("rx client words: %zu words seen before cycle %llu that the model does not give", seen_.size(),
                 static_cast<unsigned long long>(cycle));
  }
  if (!expected_.empty()) {
    result_.fail("rx client words: %zu words due before cycle %llu never seen", expected_.size(),
                 static_cast<unsigned long long>(cycle));
  }
  expected_.clear();
  seen_.clear();
  frame_ended_ = true;
}

void RxScoreboard::clear() {
  expected_.clear();
  seen_.clear();
  frame_ended_ = true;
}

// ---------------------------------------------------------------------------

bool ClientRule::in_tail(const PayloadPlace& place) const {
  if (tail_from_ == UINT64_MAX) return false;
  const int aligned_word = payload_last_frame_byte(place.index) / dsn::kWordBytes;
  const uint64_t last_bit = line_.stream_bit_of_tx_word(place.frame_word + aligned_word) + dsn::kWordBits - 1;
  return last_bit / dsn::kWordBits >= tail_from_;
}

// Staircase rows are told apart by frame, frame row and slot
void ClientRule::track_rows(const ClientOut& out, const PayloadPlace& place) {
  const int per_row = dsn::kInfoBytes - dsn::kOhBytes;
  const Word& sent = history_.word(place.sequence);
  const bool flagged = out.user & dsn::kUserUncorrectable;
  std::vector<uint64_t> rows;
  for (int byte = 0; byte < dsn::kWordBytes; ++byte) {
    const int q = place.index * dsn::kWordBytes + byte;
    const int frame_row = q / per_row;
    const int row_byte = dsn::kOhBytes + q % per_row;
    const uint64_t frame = place.frame_word / dsn::kFrameWords;
    // A byte can straddle two slots
    for (int bit = 0; bit < 8; bit += 7) {
      const int slot = (row_byte * 8 + bit) / dsn::kSlotInfoBits;
      const uint64_t row = (frame * dsn::kFrameRows + frame_row) * dsn::kSlotsPerRow + slot;
      if (out.data.byte(byte) != sent.byte(byte)) error_rows_.insert(row);
      if (flagged && (rows.empty() || rows.back() != row)) rows.push_back(row);
    }
  }
  if (flagged && frames_seen_ > warmup_frames_ && !in_tail(place)) flagged_rows_.push_back(rows);
}

uint64_t ClientRule::flagged_without_residual() const {
  uint64_t count = 0;
  for (const auto& rows : flagged_rows_) {
    bool residual = false;
    for (uint64_t row : rows) residual |= error_rows_.count(row) != 0;
    if (!residual) ++count;
  }
  return count;
}

ClientRule::ClientRule(Result& result, const ClientHistory& history, const LinePath& line)
    : result_(result), history_(history), line_(line) {}

void ClientRule::seen(const ClientOut& out) {
  const PayloadPlace* place = history_.find(out.data);
  const bool is_protected = !(out.user & (dsn::kUserUnprotected));
  if (is_protected) ++protected_words_;
  if (out.user & dsn::kUserFrameStart) ++frames_seen_;
  const bool steady = frames_seen_ > warmup_frames_;
  if (!place) {
    ++unmatched_;
    if (have_previous_ && previous_sequence_ + 1 < history_.size()) {
      ++previous_sequence_;
      const PayloadPlace* guess = history_.place_of(previous_sequence_);
      const int errors = bit_errors(out.data, history_.word(previous_sequence_));
      payload_bit_errors_ += errors;
      if (is_protected) protected_bit_errors_ += errors;
      // A word with no place belongs to the transmit frame that the stopped line cut
      // short, since the checker places words when their frame is complete
      const bool tail = guess ? in_tail(*guess) : tail_from_ != UINT64_MAX;
      if (tail) {
        tail_bit_errors_ += errors;
      } else if (!steady) {
        warmup_bit_errors_ += errors;
      } else {
        ++steady_words_;
        steady_bit_errors_ += errors;
        if (!(out.user & (dsn::kUserUncorrectable | dsn::kUserUnprotected))) unflagged_bit_errors_ += errors;
      }
      if (guess) track_rows(out, *guess);
      if (on_word && guess) on_word(out, *guess);
    } else {
      have_previous_ = false;
    }
    return;
  }
  have_previous_ = true;
  previous_sequence_ = place->sequence;
  if (steady && !in_tail(*place)) ++steady_words_;
  if (out.user & dsn::kUserUncorrectable) ++flagged_clean_;
  track_rows(out, *place);
  if (on_word) on_word(out, *place);

  // Presented exactly L + D_RX after the arrival of the aligned word holding the last byte
  const int aligned_word = payload_last_frame_byte(place->index) / dsn::kWordBytes;
  const uint64_t last_bit = line_.stream_bit_of_tx_word(place->frame_word + aligned_word) + dsn::kWordBits - 1;
  if (!line_.has_arrived(last_bit)) {
    result_.fail("client word %llu in cycle %llu: its last line word has not arrived",
                 static_cast<unsigned long long>(place->sequence), static_cast<unsigned long long>(out.cycle));
    return;
  }
  const uint64_t arrival = line_.arrival_of_bit(last_bit);
  const uint64_t expected = arrival + delay_;
  const uint64_t latency = out.cycle - arrival;
  ++latency_checked_;
  if (latency > max_latency_) max_latency_ = latency;
  if (latency < min_latency_) min_latency_ = latency;
  if (out.cycle != expected) {
    ++latency_errors_;
    if (reports_++ < 8) {
      result_.fail("client word %llu (payload %d): presented in cycle %llu, arrival %llu, latency %lld, rule %llu",
                   static_cast<unsigned long long>(place->sequence), place->index,
                   static_cast<unsigned long long>(out.cycle), static_cast<unsigned long long>(arrival),
                   static_cast<long long>(out.cycle - arrival), static_cast<unsigned long long>(delay_));
    }
  }
}

}  // namespace tb
