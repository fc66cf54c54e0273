// Stimulus sources, line channel and checkers of the top-level testbench
#pragma once

#include <cstdarg>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "dsn_model.h"

namespace tb {

using dsn::ClientOut;
using dsn::FrameWords;
using dsn::Mode;
using dsn::Word;

// Failures and notes of one test
class Result {
 public:
  explicit Result(std::string test) : test_(std::move(test)) {}
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));
  bool check(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4)));
  int failures() const { return failures_; }
  const std::string& test() const { return test_; }
  // Text of every failure, also those past the report limit
  const std::vector<std::string>& messages() const { return messages_; }

 private:
  void record(const char* format, va_list args);
  std::string test_;
  int failures_ = 0;
  std::vector<std::string> messages_;
};

// Thrown by the watchdog and by fatal harness errors
struct Abort {
  std::string why;
};

Word random_word(dsn::Xoshiro256& rng);
uint64_t word_key(const Word& word);
int bit_errors(const Word& a, const Word& b);
// Word shifted by `n` bits (0 to 511) towards higher or lower bit numbers, zeros shifted in
Word shift_up(const Word& w, int n);
Word shift_down(const Word& w, int n);

// Cycle patterns for valid and ready signals
class Pattern {
 public:
  enum class Kind { kAlways, kNever, kPeriodic, kRandom };
  static Pattern always() { return Pattern(Kind::kAlways, 1, 1, 1.0, 0); }
  static Pattern never() { return Pattern(Kind::kNever, 1, 0, 0.0, 0); }
  // `on` cycles high in every `period`
  static Pattern periodic(int on, int period) { return Pattern(Kind::kPeriodic, period, on, 0.0, 0); }
  static Pattern random(double probability, uint64_t seed) {
    return Pattern(Kind::kRandom, 1, 1, probability, seed);
  }
  bool next(uint64_t cycle);
  std::string describe() const;

 private:
  Pattern(Kind kind, int period, int on, double probability, uint64_t seed)
      : kind_(kind), period_(period), on_(on), probability_(probability), rng_(seed) {}
  Kind kind_;
  int period_;
  int on_;
  double probability_;
  dsn::Xoshiro256 rng_;
};

// Every client word the testbench gave, with where it went on the line
struct PayloadPlace {
  uint64_t sequence;     // client word number since the start of the test
  uint64_t frame_word;   // transmit line word number of its frame's first word
  int index;             // payload word index in the frame
};

class ClientHistory {
 public:
  uint64_t add(const Word& word);
  void place(uint64_t sequence, uint64_t frame_word, int index);
  const PayloadPlace* find(const Word& word) const;
  // Place of a client word by number, null if it was never sent
  const PayloadPlace* place_of(uint64_t sequence) const;
  const Word& word(uint64_t sequence) const { return words_[sequence]; }
  uint64_t size() const { return words_.size(); }

 private:
  std::vector<Word> words_;
  std::unordered_map<uint64_t, PayloadPlace> places_;
  std::vector<PayloadPlace> by_sequence_;
};

// Transmit client source: random valid, data held until taken
class ClientSource {
 public:
  ClientSource(uint64_t seed) : rng_(seed), pattern_(Pattern::never()) {}
  void set_pattern(const Pattern& p) { pattern_ = p; }
  // Inputs for this cycle
  void drive(uint64_t cycle, bool& valid, Word& data);
  // Changes each new word before it is presented
  std::function<void(Word&)> shape;
  // The DUT took the word presented this cycle
  void taken() { holding_ = false; }
  bool valid() const { return holding_; }

 private:
  dsn::Xoshiro256 rng_;
  Pattern pattern_;
  bool holding_ = false;
  Word current_;
};

// Per frame record of the transmit line
struct TxFrame {
  uint64_t first_word;   // line word number of word 0
  uint64_t first_cycle;  // cycle in which word 0 was taken
  int count;             // payload count N
  int mfas;
};

// Checks transmit line words against the transmit model, frame by frame
class TxChecker {
 public:
  TxChecker(Result& result, ClientHistory& history);
  // Order within a cycle: line_word, then client_valid and client_word
  void line_word(uint64_t cycle, const Word& word);
  void client_valid(uint64_t cycle, bool valid);
  void client_word(uint64_t sequence);
  // Transmit datapath reset took effect: FIFO words and the partial frame are lost
  void datapath_reset();
  void set_mode_register(Mode mode) { mode_register_ = mode; }
  void set_check_full_frames(bool on) { check_full_frames_ = on; }
  // With the error inserter on: N is taken as given and differing bits are counted, not failed
  void set_line_errors_expected(int count) { forced_count_ = count; }
  uint64_t error_bits() const { return error_bits_; }
  uint64_t compared_bits() const { return compared_bits_; }

  uint64_t frames() const { return frames_checked_; }
  uint64_t fill_words() const { return fill_words_; }
  uint64_t payload_words() const { return payload_words_; }
  uint64_t full_rule_checks() const { return full_rule_checks_; }
  uint64_t line_words() const { return line_words_; }
  uint64_t pending_client_words() const { return pending_.size(); }
  const std::vector<TxFrame>& frame_log() const { return log_; }
  // Frames that have completed since the last call
  std::function<void(const TxFrame&)> on_frame;

 private:
  void finish_frame();

  Result& result_;
  ClientHistory& history_;
  dsn::TxModel model_;
  std::deque<uint64_t> pending_;  // client words given and not yet sent
  std::vector<Word> frame_;
  uint64_t frame_first_word_ = 0;
  uint64_t frame_first_cycle_ = 0;
  uint64_t previous_first_cycle_ = 0;
  bool have_previous_ = false;
  uint64_t last_invalid_cycle_ = 0;
  bool any_invalid_ = false;
  uint64_t invalid_at_start_ = 0;
  bool any_invalid_at_start_ = true;
  Mode mode_register_ = Mode::kStaircase;
  Mode mode_at_start_ = Mode::kStaircase;
  bool check_full_frames_ = true;
  int forced_count_ = -1;
  uint64_t error_bits_ = 0;
  uint64_t compared_bits_ = 0;
  uint64_t line_words_ = 0;
  uint64_t frames_checked_ = 0;
  uint64_t fill_words_ = 0;
  uint64_t payload_words_ = 0;
  uint64_t full_rule_checks_ = 0;
  int mismatch_reports_ = 0;
  std::vector<TxFrame> log_;
};

// The coherent DSP: transmit words through a channel into the receive line
class LinePath {
 public:
  LinePath(uint64_t seed);
  void set_pattern(const Pattern& p) { pattern_ = p; }
  void set_ber(double ber) { ber_ = ber; }
  // Before traffic: a channel seed of its own, to replay the line errors of a model run
  void set_channel_seed(uint64_t seed) { channel_ = dsn::Channel(seed); }
  // Receive stream starts with `bits` random bits, so the frame sits at that offset
  void set_offset(int bits);
  // Called on every receive line word before it goes out, with its stream number. With
  // four lanes it gets every transmit word before the split, ahead of the lanes' errors.
  std::function<void(uint64_t, Word&)> corrupt;
  // Flips `length` stream bits from receive stream bit `start`
  void add_burst(uint64_t start, int length);

  // A transmit line word taken this cycle
  void push(const Word& word);
  // Receive line inputs for this cycle; returns true with the word when valid
  bool drive(uint64_t cycle, Word& word);
  size_t queued() const { return four_lanes_ ? lane_backlog() : queue_.size(); }
  void clear_queue() { queue_.clear(); }

  // Receive line word holding stream bit `bit`, and when it arrived
  uint64_t arrival_of_bit(uint64_t bit) const;
  bool has_arrived(uint64_t bit) const { return bit / dsn::kWordBits < arrivals_.size(); }
  uint64_t stream_bit_of_tx_word(uint64_t tx_word) const { return prefix_bits_ + 512 * tx_word; }
  uint64_t words_out() const { return arrivals_.size(); }
  uint64_t bits_flipped() const { return bits_flipped_; }

  // Four lanes. Physical lane p carries the quarter of logical lane order[p] of every
  // transmit word, delayed by its own skew and sent on its own valid. In this mode a
  // receive word counts as arrived in the cycle its last quarter arrives, on any lane.
  void set_four_lanes(bool on);
  bool four_lanes() const { return four_lanes_; }
  // From the next transmit word on
  void set_lane_order(const std::array<int, 4>& logical);
  const std::array<int, 4>& lane_order() const { return order_; }
  void set_lane_pattern(int physical, const Pattern& p) { lanes_[physical].pattern = p; }
  // Before traffic: the lane starts with `bits` random bits
  void set_lane_skew(int physical, uint64_t bits);
  // From the next transmit word: `bits` > 0 inserts that many random bits into the
  // lane, `bits` < 0 drops that many of its data bits
  void slip_lane(int physical, int bits);
  // From the next transmit word the lane carries random bits in place of its quarters
  void set_lane_noise(int physical, bool on) { lanes_[physical].noise = on; }
  // Receive line inputs for this cycle in four-lane mode: the valid of each physical
  // lane in bits 3:0, and the word
  uint32_t drive_lanes(uint64_t cycle, Word& word);
  // Lane words delivered on a physical lane, and the lane's delay now in bits
  uint64_t lane_words_out(int physical) const { return lanes_[physical].words_out; }
  uint64_t lane_delay_bits(int physical) const { return lanes_[physical].delay_bits; }
  // Cycle in which the quarter of transmit word `tx_word` arrived on a physical lane,
  // UINT64_MAX while it has not
  uint64_t quarter_arrival(int physical, uint64_t tx_word) const;

 private:
  struct Lane {
    Pattern pattern = Pattern::always();
    std::vector<uint8_t> bits;  // lane stream, one bit a byte, from `head` on
    size_t head = 0;
    uint64_t pushed = 0;        // stream bits pushed, skew and slips included
    uint64_t popped = 0;
    uint64_t delay_bits = 0;    // stream bits ahead of the data of the next quarter
    uint64_t words_out = 0;
    int drop = 0;               // data bits still to drop
    bool noise = false;
    std::deque<uint64_t> quarter_ends;  // stream bit after each quarter not yet arrived
    uint64_t quarters_done = 0;
    std::vector<uint64_t> arrivals;     // by transmit word
  };
  void lane_push(Lane& lane, const uint8_t* bits, int count);
  size_t lane_backlog() const;
  void complete_words();

  bool four_lanes_ = false;
  bool lanes_started_ = false;
  uint64_t lane_words_in_ = 0;
  std::array<int, 4> order_ = {0, 1, 2, 3};
  std::array<Lane, 4> lanes_;

  dsn::Channel channel_;
  dsn::Xoshiro256 rng_;
  Pattern pattern_;
  double ber_ = 0;
  int prefix_bits_ = 0;
  std::vector<uint8_t> carry_;  // bits waiting to complete a receive word
  std::deque<Word> queue_;
  std::vector<uint64_t> arrivals_;
  std::vector<std::pair<uint64_t, int>> bursts_;
  uint64_t bits_flipped_ = 0;
};

// Receive client words against the receive model, in order, all fields
class RxScoreboard {
 public:
  // TB_RX_DUMP names a file that gets every compared word (triage)
  explicit RxScoreboard(Result& result);
  ~RxScoreboard();
  void expect(const ClientOut& out);
  void seen(const ClientOut& out);
  void compare();
  // End of a run: both sides must agree in count
  void finish();
  // Reset at `cycle`: compares what was due before, drops the rest
  void cut(uint64_t cycle);
  void clear();
  uint64_t matched() const { return matched_; }
  uint64_t mismatched() const { return mismatched_; }
  // Words held to the flush rule, and words that a free payload count left out
  uint64_t ruled() const { return ruled_; }
  uint64_t ruled_failed() const { return ruled_failed_; }
  uint64_t left_out() const { return left_out_; }
  uint64_t flagged(int bit) const { return flagged_[bit]; }
  uint64_t frames() const { return frames_; }
  size_t backlog() const { return expected_.size() + seen_.size(); }
  // Mismatches that differ in tuser alone, by expected and seen value
  const std::map<std::pair<int, int>, uint64_t>& user_only() const { return user_only_; }
  // Where an expected word came from, for mismatch reports
  std::function<std::string(const ClientOut&)> describe;

 private:
  Result& result_;
  std::deque<ClientOut> expected_;
  std::deque<ClientOut> seen_;
  // Drops the expected words that a free payload count lets the design leave out
  void drop_left_out(uint64_t before);
  uint64_t matched_ = 0;
  uint64_t mismatched_ = 0;
  uint64_t ruled_ = 0;
  uint64_t ruled_failed_ = 0;
  uint64_t ruled_changed_ = 0;  // within the rule but not equal to the model's data
  uint64_t left_out_ = 0;
  bool frame_ended_ = true;  // the last word seen had tlast
  uint64_t flagged_[4] = {0, 0, 0, 0};
  uint64_t frames_ = 0;
  int reports_ = 0;
  std::map<std::pair<int, int>, uint64_t> user_only_;
  uint64_t unreported_ = 0;
  FILE* dump_ = nullptr;
};

// Independent latency rule and post-FEC payload errors of receive client words
class ClientRule {
 public:
  ClientRule(Result& result, const ClientHistory& history, const LinePath& line);
  void set_delay(uint64_t delay) { delay_ = delay; }
  // Payload errors of the first `frames` delivered frames are counted apart (acquisition)
  void set_warmup_frames(uint64_t frames) { warmup_frames_ = frames; }
  // A new acquisition, after a reset of the receiver
  void restart_warmup() { frames_seen_ = 0; }
  // Words from this receive line word on are the tail of a run: the line stops after
  // them, so their blocks get fewer decode periods and their errors are counted apart
  void set_tail_from(uint64_t line_word) { tail_from_ = line_word; }
  bool in_tail(const PayloadPlace& place) const;
  uint64_t tail_bit_errors() const { return tail_bit_errors_; }
  void seen(const ClientOut& out);
  // Every client word with the place it was sent from, also when its data is wrong
  std::function<void(const ClientOut&, const PayloadPlace&)> on_word;
  uint64_t latency_checked() const { return latency_checked_; }
  uint64_t latency_errors() const { return latency_errors_; }
  uint64_t unmatched() const { return unmatched_; }
  uint64_t payload_bit_errors() const { return payload_bit_errors_; }
  uint64_t protected_words() const { return protected_words_; }
  uint64_t protected_bit_errors() const { return protected_bit_errors_; }
  uint64_t flagged_clean() const { return flagged_clean_; }
  uint64_t warmup_bit_errors() const { return warmup_bit_errors_; }
  // Errors after the warm-up, in all words and in words with neither flag
  uint64_t steady_bit_errors() const { return steady_bit_errors_; }
  uint64_t unflagged_bit_errors() const { return unflagged_bit_errors_; }
  uint64_t steady_words() const { return steady_words_; }
  // Flagged uncorrectable words after the warm-up, and those of them none of whose
  // staircase rows shows a payload error
  uint64_t flagged_without_residual() const;
  uint64_t flagged_words() const { return flagged_rows_.size(); }
  uint64_t max_latency() const { return max_latency_; }
  uint64_t min_latency() const { return min_latency_; }

 private:
  Result& result_;
  const ClientHistory& history_;
  const LinePath& line_;
  uint64_t delay_ = 0;
  bool have_previous_ = false;
  uint64_t previous_sequence_ = 0;
  uint64_t latency_checked_ = 0;
  uint64_t latency_errors_ = 0;
  uint64_t unmatched_ = 0;
  uint64_t payload_bit_errors_ = 0;
  uint64_t protected_words_ = 0;
  uint64_t protected_bit_errors_ = 0;
  uint64_t flagged_clean_ = 0;
  uint64_t warmup_frames_ = 32;
  uint64_t frames_seen_ = 0;
  uint64_t warmup_bit_errors_ = 0;
  uint64_t steady_bit_errors_ = 0;
  uint64_t unflagged_bit_errors_ = 0;
  uint64_t steady_words_ = 0;
  uint64_t tail_from_ = UINT64_MAX;
  uint64_t tail_bit_errors_ = 0;
  std::unordered_set<uint64_t> error_rows_;
  std::vector<std::vector<uint64_t>> flagged_rows_;
  void track_rows(const ClientOut& out, const PayloadPlace& place);
  uint64_t max_latency_ = 0;
  uint64_t min_latency_ = UINT64_MAX;
  int reports_ = 0;
};

// Frame byte of the last byte of payload word `index`
int payload_last_frame_byte(int index);

// Receive stream bit of B[row][column] of staircase block `block`, counted from the
// first transmit frame, for a transmit line that has run from MFAS 0 with no reset
uint64_t block_bit(const LinePath& line, int64_t block, int row, int column);

// Eight symbol errors in every RS codeword of every frame row from frame `first_frame` on.
// `word` counts receive line words, which must be frame-aligned.
void rs_symbol_errors(uint64_t word, Word& data, uint64_t first_frame);

// Whether payload word `place` has a byte in the stream bit range [first, last]
bool payload_overlaps(const LinePath& line, const PayloadPlace& place, uint64_t first, uint64_t last);

}  // namespace tb
