// Top-level tests: receive lock, flags, modes and the operating point
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "tb_test_util.h"

#include "tb_probe.h"
#include "Vdsn_fec.h"

namespace tb {

namespace {

constexpr uint32_t kForceVote = 0;
constexpr uint32_t kForceStaircase = 2;
constexpr uint32_t kForceRs = 3;
constexpr uint32_t kFlags = dsn::kUserUncorrectable | dsn::kUserUnprotected;

// Client words by what reached the client, over a whole run
struct WordTally {
  uint64_t words = 0;
  uint64_t unflagged_wrong = 0;  // neither flag and data differ from what was sent
  uint64_t unflagged_bits = 0;
  uint64_t unprotected = 0;
  uint64_t rs_words = 0;
  uint64_t wrong = 0;
  std::vector<std::string> unflagged_examples;
};

void count_word(const Bench& b, WordTally& tally, const ClientOut& out, const PayloadPlace& place) {
  const int errors = bit_errors(out.data, b.history.word(place.sequence));
  ++tally.words;
  tally.wrong += errors != 0;
  tally.unprotected += (out.user & dsn::kUserUnprotected) != 0;
  tally.rs_words += (out.user & dsn::kUserRsMode) != 0;
  if (errors && !(out.user & kFlags)) {
    ++tally.unflagged_wrong;
    tally.unflagged_bits += errors;
    if (tally.unflagged_examples.size() < 64) {
      char text[160];
      std::snprintf(text, sizeof text, "cycle %llu, transmit frame %llu payload word %d, %d bits",
                    static_cast<unsigned long long>(out.cycle),
                    static_cast<unsigned long long>(place.frame_word / kFrame), place.index, errors);
      tally.unflagged_examples.emplace_back(text);
    }
  }
}

void tally_words(Bench& b, WordTally& tally) {
  b.rule.on_word = [&b, &tally](const ClientOut& out, const PayloadPlace& place) { count_word(b, tally, out, place); };
}

void note_tally(Result& r, const WordTally& t) {
  r.note("client words %llu, %llu with payload errors, %llu flagged unprotected, %llu in RS mode, "
         "%llu unflagged with errors (%llu bits)",
         static_cast<unsigned long long>(t.words), static_cast<unsigned long long>(t.wrong),
         static_cast<unsigned long long>(t.unprotected), static_cast<unsigned long long>(t.rs_words),
         static_cast<unsigned long long>(t.unflagged_wrong), static_cast<unsigned long long>(t.unflagged_bits));
}

// The transmitter restarts in RS mode from its soft reset, at MFAS 0
void start_tx_in_rs(Bench& b) {
  b.write(DSN_REG_CTRL, DSN_CTRL_TX_RESET_MASK);
  b.write(DSN_REG_TX_MODE, 1);
  b.write(DSN_REG_CTRL, 0);
  b.run(8);
  b.tx.datapath_reset();
  b.tx.set_mode_register(Mode::kRs);
}

// Powers on with the transmitter in `mode`, a vote or a forced receive mode, and
// the model running
void cold_start(Bench& b, Mode mode, uint32_t rx_force, double ber) {
  b.tx_ready = Pattern::never();
  b.power_on();
  b.read_build();
  if (mode == Mode::kRs) require_rs(b);
  b.set_rx_force(rx_force);
  if (mode == Mode::kRs) start_tx_in_rs(b);
  b.client.set_pattern(Pattern::always());
  b.tx_ready = Pattern::always();
  b.line.set_ber(ber);
  b.start_rx_model(b.rx_config());
}

// MFAS of the transmit frame on the line now
int tx_mfas(const Bench& b) { return static_cast<int>(b.tx.line_words() / kFrame % dsn::kMfFrames); }

// Runs to the middle of the transmit frame with MFAS `mfas`, at most one multiframe on
void run_to_mfas(Bench& b, int mfas) {
  b.run_until([&] { return tx_mfas(b) == mfas && b.tx.line_words() % kFrame == kFrame / 2; },
              2 * kMultiframe, "multiframe position");
}

// ---------------------------------------------------------------------------
// Lock from cold

// The receive mode is unknown until the first multiframe boundary after the lock,
// so the rest of multiframe 0 is delivered undecoded and flagged. Words are told
// apart by the transmit frame they came from, which counts from MFAS 0.
void lock_cold(Result& r, const RunOptions& o, Mode mode, double ber) {
  Bench b(r, o, 3 * kMultiframe);
  cold_start(b, mode, kForceVote, ber);
  b.rule.set_warmup_frames(dsn::kMfFrames + 8);
  const bool rs = mode == Mode::kRs;
  // In staircase mode the first block of multiframe 1 is not decoded either, and
  // protection starts after the first decoded block that freezes clean, at 1e-3 a
  // few blocks on. Six blocks leave room for that.
  const uint64_t first_protected = dsn::kMfFrames + (rs ? 0 : 12);
  WordTally before;
  WordTally after;
  // The drain stops the line. The block in mid-arrival then leaves unprotected, and
  // so do the blocks whose row flags are taken after the stop, those that began to
  // arrive less than L - F_LEAD - T_STOP cycles before it, in all about 11 frames
  uint64_t tail_frame = UINT64_MAX;
  b.rule.on_word = [&](const ClientOut& out, const PayloadPlace& place) {
    const uint64_t frame = place.frame_word / kFrame;
    if (frame >= dsn::kMfFrames && frame < first_protected) return;
    if (frame >= tail_frame) return;
    WordTally& tally = frame < dsn::kMfFrames ? before : after;
    const int errors = bit_errors(out.data, b.history.word(place.sequence));
    ++tally.words;
    tally.wrong += errors != 0;
    tally.unprotected += (out.user & dsn::kUserUnprotected) != 0;
    tally.rs_words += (out.user & dsn::kUserRsMode) != 0;
    if (errors && !(out.user & kFlags)) {
      ++tally.unflagged_wrong;
      tally.unflagged_bits += errors;
    }
  };

  // Before the boundary: unknown mode, nothing decoded
  run_to_mfas(b, 200);
  uint32_t status = b.read(DSN_REG_STATUS);
  r.check((status & kLocked) == kLocked, "not locked in multiframe 0: STATUS 0x%02x", status);
  r.check(!(status & DSN_STATUS_RX_RS_MASK) && !(b.read(DSN_REG_RX_MODE) & 0x100),
          "receive mode reads RS before the first vote: STATUS 0x%02x", status);
  r.check(!b.model->status().mode_known, "model knows the mode before the first vote");

  // Protection starts a few blocks into multiframe 1, so the run goes on long enough
  // to tally more than 20 protected frames after it
  run_to_mfas(b, 20);
  run_frames(b, 26);
  status = b.read(DSN_REG_STATUS);
  r.check(((status & DSN_STATUS_RX_RS_MASK) != 0) == rs, "receive mode after the vote: STATUS 0x%02x", status);
  r.check(((b.read(DSN_REG_RX_MODE) >> 8) & 1) == static_cast<uint32_t>(rs), "RX_MODE bit 8 after the vote");
  r.check(b.read(DSN_REG_IRQ_STATUS) & DSN_IRQ_RX_MODE_MASK || !rs, "IRQ_STATUS bit 8 not set by the change to RS");
  tail_frame = b.tx.line_words() / kFrame - 12;
  finish_loop(r, b, false);

  r.note("multiframe 0, before the first vote:");
  note_tally(r, before);
  r.note("multiframe 1 from transmit frame %llu:", static_cast<unsigned long long>(first_protected));
  note_tally(r, after);
  r.check(before.words > 150 * dsn::kPayloadWords, "only %llu words before the vote",
          static_cast<unsigned long long>(before.words));
  r.check(before.unprotected == before.words && before.rs_words == 0,
          "before the vote %llu of %llu words flagged unprotected and %llu in RS mode",
          static_cast<unsigned long long>(before.unprotected), static_cast<unsigned long long>(before.words),
          static_cast<unsigned long long>(before.rs_words));
  r.check(before.wrong > 0, "no payload error before the vote, so the flags were not tested");
  r.check(after.words > 20 * dsn::kPayloadWords, "only %llu words after the vote",
          static_cast<unsigned long long>(after.words));
  r.check(after.unflagged_wrong == 0 && before.unflagged_wrong == 0, "%llu and %llu unflagged wrong words before "
          "and after the vote", static_cast<unsigned long long>(before.unflagged_wrong),
          static_cast<unsigned long long>(after.unflagged_wrong));
  r.check(after.unprotected == 0, "%llu words flagged unprotected after the vote",
          static_cast<unsigned long long>(after.unprotected));
  r.check(!rs || after.rs_words == after.words, "%llu of %llu words in RS mode after the vote",
          static_cast<unsigned long long>(after.rs_words), static_cast<unsigned long long>(after.words));
}

void test_lock_cold_staircase(Result& r, const RunOptions& o) { lock_cold(r, o, Mode::kStaircase, 1e-3); }
void test_lock_cold_rs(Result& r, const RunOptions& o) { lock_cold(r, o, Mode::kRs, 1e-3); }

// ---------------------------------------------------------------------------
// Loss of frame with a half-decoded window at the operating point

void test_lof_half_decoded_window(Result& r, const RunOptions& o) {
  Bench b(r, o, 140 * kFrame * 4);
  loop_start(b, 4.5e-3);
  WordTally tally;
  tally_words(b, tally);
  run_frames(b, 30);

  // Noise from just after a period start, so the newest sets are in mid-decode
  const uint64_t block = b.line.words_out() * dsn::kWordBits / (dsn::kBlockSize * dsn::kBlockSize) + 1;
  const uint64_t from = period_start_word(b, static_cast<int64_t>(block)) + 40;
  bool noise = false;
  dsn::Xoshiro256 rng(o.seed + 91);
  b.line.corrupt = [&](uint64_t word, Word& data) {
    if (word >= from && noise) data = random_word(rng);
  };
  noise = true;
  b.write(DSN_REG_IRQ_STATUS, DSN_IRQ_ALL_MASK);
  b.run_until([&] { return b.line.words_out() >= from + 26 * kFrame; }, 30 * kFrame * 2, "26 frames of noise");
  uint32_t status = b.read(DSN_REG_STATUS);
  r.check((status & (DSN_STATUS_LOF_MASK | DSN_STATUS_IN_FRAME_MASK)) == DSN_STATUS_LOF_MASK,
          "no LOF after 26 frames of noise: STATUS 0x%02x", status);
  const uint32_t irq = b.read(DSN_REG_IRQ_STATUS);
  r.check((irq & (DSN_IRQ_OOF_MASK | DSN_IRQ_LOF_MASK | DSN_IRQ_MF_LOST_MASK)) ==
              (DSN_IRQ_OOF_MASK | DSN_IRQ_LOF_MASK | DSN_IRQ_MF_LOST_MASK),
          "IRQ_STATUS 0x%03x after the loss of frame", irq);
  noise = false;

  // The same stream again: relock, LOF clears after 16 frames in frame
  run_frames(b, 40);
  status = b.read(DSN_REG_STATUS);
  r.check((status & (kLocked | DSN_STATUS_LOF_MASK)) == kLocked, "not locked again: STATUS 0x%02x", status);
  b.rule.set_warmup_frames(UINT64_MAX);
  finish_loop(r, b, false);
  note_tally(r, tally);
  const dsn::Counters c = b.model->counters();
  r.note("model: %llu flushes, %llu OOF events, %llu LOF events", static_cast<unsigned long long>(c.flushes),
         static_cast<unsigned long long>(c.oof_events), static_cast<unsigned long long>(c.lof_events));
  r.check(c.flushes >= 1 && c.oof_events == 1, "model: %llu flushes and %llu OOF events",
          static_cast<unsigned long long>(c.flushes), static_cast<unsigned long long>(c.oof_events));
  for (const std::string& text : tally.unflagged_examples) r.note("unflagged wrong word: %s", text.c_str());
  r.check(tally.unflagged_wrong == 0, "%llu unflagged wrong words", static_cast<unsigned long long>(tally.unflagged_wrong));
  r.check(b.rx.mismatched() == 0 && b.rx.matched() > 40 * dsn::kPayloadWords, "%llu words matched, %llu differ",
          static_cast<unsigned long long>(b.rx.matched()), static_cast<unsigned long long>(b.rx.mismatched()));
}

// ---------------------------------------------------------------------------
// Row flags at two valid words in three

constexpr uint64_t kStopCycles = 256;  // T_STOP
constexpr uint64_t kFlagLead = 6;      // F_LEAD
constexpr uint64_t kSchedCycles = 496;  // T_SCHED
constexpr uint64_t kNewestWait = 96;    // C_WAIT

struct RowSpan {
  uint64_t first;
  uint64_t last;
};

// Period start of the period in which block `block` freezes, as a cycle
uint64_t freeze_cycle(const Bench& b, int64_t block, uint64_t latency) {
  const uint64_t departure = b.line.arrival_of_bit(stream_bit(b, block, 0, 0)) + latency;
  for (int64_t k = block;; ++k) {
    const uint64_t bit = stream_bit(b, k + 1, 0, 0);
    if (!b.line.has_arrived(bit)) return UINT64_MAX;
    const uint64_t start = b.line.arrival_of_bit(bit);
    if (k >= block + 4 || departure < start + kSchedCycles) return start;
  }
}

// Cycle in which the row flags of `block` are taken, F_LEAD before its first word leaves
uint64_t flags_cycle(const Bench& b, int64_t block) {
  return b.line.arrival_of_bit(stream_bit(b, block, 0, 0)) + b.latency - kFlagLead;
}

// Whether the set of `block` is live at d = 0, 1, 2 and 3, from the arrivals: the
// block completes by s + C_WAIT of the period that the next block starts, and its
// first word departs no earlier than s + T_SCHED of the period that the fourth block
// after it starts. A fourth period that has not started when asked counts as missed,
// so it is asked once the line has run well past the block or has stopped for good.
bool keeps_four_periods(const Bench& b, int64_t block) {
  const uint64_t fourth = stream_bit(b, block + 4, 0, 0);
  if (!b.line.has_arrived(fourth)) return false;
  const uint64_t first = b.line.arrival_of_bit(stream_bit(b, block, 0, 0));
  const uint64_t next = b.line.arrival_of_bit(stream_bit(b, block + 1, 0, 0));
  const uint64_t complete =
      b.line.arrival_of_bit(stream_bit(b, block, dsn::kBlockSize - 1, dsn::kBlockSize - 1));
  return complete <= next + kNewestWait && first + b.latency >= b.line.arrival_of_bit(fourth) + kSchedCycles;
}

// Staircase block that holds bit `bit` of transmit frame `frame`
int64_t block_of_frame_bit(uint64_t frame, int bit) {
  const int row = bit / dsn::kRowBits;
  const int q = bit % dsn::kRowBits;
  const int slot = q < dsn::kInfoBits ? q / dsn::kSlotInfoBits : (q - dsn::kInfoBits) / dsn::kSlotParityBits;
  return static_cast<int64_t>((dsn::kSlotsPerFrame * frame + dsn::kSlotsPerRow * row + slot) / dsn::kBlockSize);
}

// Protection of every block that began to arrive before the final line stop
struct BlockProtection {
  std::vector<bool> is_protected;  // by block, from block 0
  int64_t first_whole = 0;
  int64_t first_protected = -1;
  int64_t decoded = 0;       // decoded blocks that no line stop reaches
  int64_t short_blocks = 0;  // of them, blocks short of four periods
  uint64_t stop_begin = UINT64_MAX;  // the last line stop
  uint64_t margin = UINT64_MAX;      // cycles from there to the nearest taking of row flags
};

// Which blocks leave protected, from the frame that completed the lock and the arrival
// cycles alone, for a staircase run that keeps its lock and whose line has no frame
// offset. Blocks in `errored` took line errors. A decoded block settles with a zero
// row set when no block up to the fourth after it, where it freezes at the latest,
// took an error, because then no component that reaches it holds anything but a
// codeword. The test fails where the outcome would need a decode result.
BlockProtection block_protection(Result& r, const Bench& b, uint64_t lock_frame, const std::vector<int64_t>& errored,
                                 uint64_t words_before_stop) {
  BlockProtection p;
  p.first_whole = (dsn::kSlotsPerFrame * static_cast<int64_t>(lock_frame) + dsn::kBlockSize - 1) / dsn::kBlockSize;
  const int64_t first_error = errored.empty() ? INT64_MAX : *std::min_element(errored.begin(), errored.end());

  // Stopped from the T_STOP-th cycle in a row without an arrival to the cycle before the next one
  std::vector<std::pair<uint64_t, uint64_t>> stops;
  const uint64_t words = b.line.words_out();
  for (uint64_t word = lock_frame * kFrame; word < words_before_stop; ++word) {
    const uint64_t arrival = b.line.arrival_of_bit(word * dsn::kWordBits);
    const uint64_t next = word + 1 < words ? b.line.arrival_of_bit((word + 1) * dsn::kWordBits) : UINT64_MAX;
    if (next - arrival > kStopCycles) {
      stops.emplace_back(arrival + kStopCycles, next - 1);
      p.stop_begin = arrival + kStopCycles;
    }
  }

  // Chain rule from the partial block on
  bool previous_whole = false;
  int previous_settled = 0;  // 1 settled, 0 not, -1 open
  bool open = false;
  for (int64_t block = 0;; ++block) {
    const uint64_t first_bit = stream_bit(b, block, 0, 0);
    if (first_bit / dsn::kWordBits >= words_before_stop) break;
    if (block < p.first_whole) {
      p.is_protected.push_back(false);
      continue;
    }
    const uint64_t first = b.line.arrival_of_bit(first_bit);
    const uint64_t taken = flags_cycle(b, block);
    const uint64_t last_bit = stream_bit(b, block, dsn::kBlockSize - 1, dsn::kBlockSize - 1);
    const bool whole = b.line.has_arrived(last_bit);
    const bool decoded = whole && b.line.arrival_of_bit(last_bit) < taken && previous_whole;
    bool stopped = false;
    for (const auto& stop : stops) stopped |= stop.first <= taken && stop.second >= first;
    const bool four_periods = keeps_four_periods(b, block);
    p.decoded += decoded && !stopped;
    p.short_blocks += decoded && !stopped && !four_periods;
    if (decoded && !stopped && four_periods && previous_settled < 0 && !open) {
      open = true;
      r.fail("the protection of block %lld depends on a decode result of block %lld, which the line errors "
             "leave open", static_cast<long long>(block), static_cast<long long>(block - 1));
    }
    const bool protects = decoded && !stopped && four_periods && previous_settled == 1;
    if (p.stop_begin != UINT64_MAX)
      p.margin = std::min(p.margin, taken > p.stop_begin ? taken - p.stop_begin : p.stop_begin - taken);
    p.is_protected.push_back(protects);
    if (protects && p.first_protected < 0) p.first_protected = block;
    previous_settled = protects ? 1 : !decoded ? 0 : block + 4 < first_error ? 1 : -1;
    previous_whole = whole;
  }
  return p;
}

// A client word leaves unprotected when a frame-aligned word that holds one of its
// bytes has a bit in a block that is not protected. Gives that block, or -1.
int64_t unprotected_block(const BlockProtection& p, uint64_t frame, int index) {
  const int per_row = dsn::kInfoBytes - dsn::kOhBytes;
  int previous = -1;
  for (int byte = 0; byte < dsn::kWordBytes; ++byte) {
    const int q = index * dsn::kWordBytes + byte;
    const int aligned = ((q / per_row) * dsn::kRowBytes + dsn::kOhBytes + q % per_row) / dsn::kWordBytes;
    if (aligned == previous) continue;
    previous = aligned;
    for (int bit = aligned * dsn::kWordBits; bit < (aligned + 1) * dsn::kWordBits; ++bit) {
      const int64_t block = block_of_frame_bit(frame, bit);
      if (block >= static_cast<int64_t>(p.is_protected.size()) || !p.is_protected[block]) return block;
    }
  }
  return -1;
}

void row_flags_gapped(Result& r, const RunOptions& o, uint32_t latency) {
  Bench b(r, o, 70 * kFrame * 6);
  b.tx_ready = Pattern::never();
  b.power_on();
  b.set_rx_force(kForceStaircase);
  b.write(DSN_REG_LATENCY, latency);
  b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);
  b.write(DSN_REG_CTRL, 0);
  b.run(4);
  b.read_build();
  r.check(b.latency == latency, "L in use %u, %u written", b.latency, latency);
  b.client.set_pattern(Pattern::always());
  b.tx_ready = Pattern::always();
  b.line.set_pattern(Pattern::periodic(2, 3));
  b.start_rx_model(b.rx_config());

  // Two stall patterns and a burst over the parity bytes of a frame row
  struct Stall {
    int64_t block;
    std::vector<int> rows;
    std::vector<int> columns;
  };
  const Stall stalls[] = {{8, {10, 101, 250, 409}, {3, 120, 333, 470}},
                          {12, {40, 41, 300, 477}, {7, 99, 200, 301, 402}}};
  std::vector<RowSpan> rows;
  std::vector<std::pair<uint64_t, int>> bursts;
  for (const Stall& stall : stalls) {
    for (int row : stall.rows) {
      for (int column : stall.columns) bursts.emplace_back(stream_bit(b, stall.block, row, column), 1);
      rows.push_back({stream_bit(b, stall.block, row, 0), stream_bit(b, stall.block, row, 477)});
    }
  }
  bursts.emplace_back(24 * dsn::kFrameBits + 1 * dsn::kRowBits + 30800, 600);
  for (const auto& burst : bursts) b.line.add_burst(burst.first, burst.second);

  // The stream starts at the first bit of frame 0 and no error touches FAS, MFAS or
  // the mode byte. So frame 0 gives the candidate, frame 1 confirms it and is the
  // first frame in frame, and frames 1 and 2 make the MFAS pair. Frame 2 is the first
  // frame in lock, and with FORCE at staircase the mode is known from it on.
  constexpr uint64_t kLockFrame = 2;
  std::vector<int64_t> errored;
  uint64_t injected = 0;
  bool overhead_hit = false;
  for (const auto& burst : bursts) {
    for (uint64_t bit = burst.first; bit < burst.first + burst.second; ++bit) {
      const int frame_bit = static_cast<int>(bit % dsn::kFrameBits);
      errored.push_back(block_of_frame_bit(bit / dsn::kFrameBits, frame_bit));
      overhead_hit |= frame_bit < 8 * 8;
      ++injected;
    }
  }
  r.check(b.line.stream_bit_of_tx_word(0) == 0 && !overhead_hit,
          "the line has a frame offset or an error in the FAS, MFAS or mode byte, so the lock frame does not hold");

  // Every word of a stall row must be flagged, also those that leave before the freeze
  const int64_t stall_blocks[] = {stalls[0].block, stalls[1].block};
  struct StallWord {
    uint64_t departure;
    int64_t block;
    uint8_t user;
  };
  std::vector<StallWord> stall_words;
  struct Delivered {
    uint64_t frame;
    int index;
    bool unprotected;
  };
  std::vector<Delivered> delivered;
  b.rule.on_word = [&](const ClientOut& out, const PayloadPlace& place) {
    delivered.push_back({place.frame_word / kFrame, place.index, (out.user & dsn::kUserUnprotected) != 0});
    for (size_t i = 0; i < rows.size(); ++i) {
      if (!payload_overlaps(b.line, place, rows[i].first, rows[i].last)) continue;
      stall_words.push_back({out.cycle - b.d_rx, stall_blocks[i / 4], out.user});
      break;
    }
  };
  run_frames(b, 40);
  uint64_t before_freeze = 0;
  for (const StallWord& word : stall_words) before_freeze += word.departure < freeze_cycle(b, word.block, b.latency);
  // The drain stops the line at once
  const uint64_t words_before_stop = b.line.words_out();
  finish_loop(r, b, false);

  // Unprotected words by the chain rule after the lock, the four periods and the line-stop rule
  r.check(b.line.bits_flipped() == injected, "%llu line bits flipped, %llu injected",
          static_cast<unsigned long long>(b.line.bits_flipped()), static_cast<unsigned long long>(injected));
  const BlockProtection p = block_protection(r, b, kLockFrame, errored, words_before_stop);

  // A stall row carries its row flag in a protected block and the unprotected flag in any other
  uint64_t in_rows_flagged = 0;
  bool stalls_protected = true;
  for (const int64_t block : stall_blocks)
    stalls_protected &= block < static_cast<int64_t>(p.is_protected.size()) && p.is_protected[block];
  for (const StallWord& word : stall_words) {
    const bool is_protected = word.block < static_cast<int64_t>(p.is_protected.size()) && p.is_protected[word.block];
    in_rows_flagged += (word.user & (is_protected ? dsn::kUserUncorrectable : dsn::kUserUnprotected)) != 0;
  }
  r.note("stall rows: %llu words, %llu flagged as their protection asks, %llu of them left before their block "
         "froze; stall blocks %s; UNCORR_ROWS in the model %llu",
         static_cast<unsigned long long>(stall_words.size()), static_cast<unsigned long long>(in_rows_flagged),
         static_cast<unsigned long long>(before_freeze), stalls_protected ? "protected" : "not both protected",
         static_cast<unsigned long long>(b.model->counters().uncorrectable_rows));
  r.check(stall_words.size() >= 8, "only %zu words in the stall rows", stall_words.size());
  r.check(in_rows_flagged == stall_words.size(), "%llu of %zu stall-row words not flagged",
          static_cast<unsigned long long>(stall_words.size() - in_rows_flagged), stall_words.size());
  // At the default L every block freezes about 250 cycles before its first word leaves
  r.check(before_freeze > 0 || latency == 2541, "no stall-row word left before its block froze, so that case was "
          "not tested");

  std::string lock_blocks;
  std::string stop_blocks;
  for (size_t block = 0; block < p.is_protected.size(); ++block) {
    if (p.is_protected[block]) continue;
    std::string& list = static_cast<int64_t>(block) < p.first_protected ? lock_blocks : stop_blocks;
    list += " " + std::to_string(block);
  }
  uint64_t expected = 0, expected_at_lock = 0, flagged = 0, missing = 0, extra = 0;
  for (const Delivered& word : delivered) {
    const int64_t block = unprotected_block(p, word.frame, word.index);
    expected += block >= 0;
    expected_at_lock += block >= 0 && block < p.first_protected;
    flagged += word.unprotected;
    missing += block >= 0 && !word.unprotected;
    extra += block < 0 && word.unprotected;
  }
  r.note("lock in frame %llu, first whole block %lld, first protected block %lld, line stopped from cycle %llu; "
         "blocks not protected:%s at the lock and%s at the stop; %lld of %lld decoded blocks before the stop short "
         "of four periods; %llu words expected unprotected (%llu at the lock), %llu flagged, of %zu delivered; row flags "
         "taken %llu cycles or more from the stop",
         static_cast<unsigned long long>(kLockFrame), static_cast<long long>(p.first_whole),
         static_cast<long long>(p.first_protected), static_cast<unsigned long long>(p.stop_begin),
         lock_blocks.c_str(), stop_blocks.empty() ? " none" : stop_blocks.c_str(),
         static_cast<long long>(p.short_blocks), static_cast<long long>(p.decoded),
         static_cast<unsigned long long>(expected), static_cast<unsigned long long>(expected_at_lock),
         static_cast<unsigned long long>(flagged), delivered.size(), static_cast<unsigned long long>(p.margin));
  r.check(!delivered.empty() && delivered.front().frame == kLockFrame && delivered.front().index == 0,
          "the first client word is not payload word 0 of frame %llu", static_cast<unsigned long long>(kLockFrame));
  r.check(delivered.size() == b.rx.matched() + b.rx.mismatched(), "%zu client words placed, %llu delivered",
          delivered.size(), static_cast<unsigned long long>(b.rx.matched() + b.rx.mismatched()));
  if (latency == 2541) {
    // Two valid words in three stretch every period to about 762 cycles, so at the
    // default L no block keeps its four periods and none is protected
    r.check(p.decoded >= 10 && p.short_blocks == p.decoded && p.first_protected < 0 && expected == delivered.size(),
            "%lld of %lld decoded blocks short of four periods, first protected block %lld, %llu of %zu words "
            "expected unprotected", static_cast<long long>(p.short_blocks), static_cast<long long>(p.decoded),
            static_cast<long long>(p.first_protected), static_cast<unsigned long long>(expected), delivered.size());
    r.check(b.model->counters().uncorrectable_rows == 0, "model flagged %llu rows in blocks that are not protected",
            static_cast<unsigned long long>(b.model->counters().uncorrectable_rows));
  } else {
    r.check(p.short_blocks == 0 && stalls_protected, "%lld decoded blocks short of four periods, stall blocks %s",
            static_cast<long long>(p.short_blocks), stalls_protected ? "protected" : "not both protected");
    r.check(p.first_protected > p.first_whole && !stop_blocks.empty() && expected_at_lock > 0 &&
                expected > expected_at_lock,
            "the rule leaves no unprotected block at the lock or at the stop, so the flag was not tested there");
    r.check(b.model->counters().uncorrectable_rows >= 8 + 20, "model flagged only %llu rows",
            static_cast<unsigned long long>(b.model->counters().uncorrectable_rows));
  }
  r.check(missing == 0 && extra == 0,
          "%llu words flagged unprotected that the rule leaves protected and %llu words that it leaves unprotected "
          "not flagged (%llu expected, %llu flagged)",
          static_cast<unsigned long long>(extra), static_cast<unsigned long long>(missing),
          static_cast<unsigned long long>(expected), static_cast<unsigned long long>(flagged));
}

void test_row_flags_gapped(Result& r, const RunOptions& o) { row_flags_gapped(r, o, 2541); }
void test_row_flags_gapped_l3561(Result& r, const RunOptions& o) { row_flags_gapped(r, o, 3561); }

// ---------------------------------------------------------------------------
// Short line stops at the operating point

// Blocks of the first and last byte of a client word, counted from transmit frame 0
struct BlockSpan {
  int64_t low;
  int64_t high;
};

BlockSpan payload_blocks(const PayloadPlace& place) {
  auto block_of = [&](int byte) {
    const int q = place.index * dsn::kWordBytes + byte;
    const int per_row = dsn::kInfoBytes - dsn::kOhBytes;
    const int slot = (8 * (dsn::kOhBytes + q % per_row)) / dsn::kSlotInfoBits;
    const int64_t frame = static_cast<int64_t>(place.frame_word / kFrame);
    return (dsn::kSlotsPerFrame * frame + dsn::kSlotsPerRow * (q / per_row) + slot) / dsn::kBlockSize;
  };
  return {block_of(0), block_of(dsn::kWordBytes - 1)};
}

// The line stops for `idle` cycles in the middle of a block, after the warm-up. Every
// block whose flags are taken while the line is stopped must leave unprotected, and
// after the stop protection must return. The idle cycles also stretch the periods,
// so a gap below T_STOP still takes the protection of the blocks that lose their
// fourth period, and of none before them.
void line_stop_short(Result& r, const RunOptions& o, uint64_t idle) {
  Bench b(r, o, 130 * kFrame * 4);
  loop_start(b, 4.5e-3);
  WordTally tally;
  tally_words(b, tally);
  struct Seen {
    BlockSpan span;
    uint8_t user;
  };
  std::vector<Seen> seen;
  const auto tallied = b.rule.on_word;
  b.rule.on_word = [&](const ClientOut& out, const PayloadPlace& place) {
    tallied(out, place);
    seen.push_back({payload_blocks(place), out.user});
  };
  run_frames(b, 60);

  // Middle of the block now arriving
  const int64_t block =
      static_cast<int64_t>(b.line.words_out() * dsn::kWordBits / (dsn::kBlockSize * dsn::kBlockSize)) + 2;
  const uint64_t middle = period_start_word(b, block) + 254;
  b.run_until([&] { return b.line.words_out() >= middle; }, 8 * kFrame, "middle of a block");
  const uint64_t stop_word = b.line.words_out();
  b.line_stopped = true;
  b.run(idle);
  b.line_stopped = false;
  b.run_until([&] { return b.line.words_out() > stop_word; }, 64, "line resumed");
  const uint64_t last = b.line.arrival_of_bit((stop_word - 1) * dsn::kWordBits);
  const uint64_t next = b.line.arrival_of_bit(stop_word * dsn::kWordBits);
  r.check(next - last - 1 == idle, "the line was idle for %llu cycles, %llu intended",
          static_cast<unsigned long long>(next - last - 1), static_cast<unsigned long long>(idle));
  run_frames(b, 44);

  // Blocks whose flags are taken from the first stopped cycle to the arrival that
  // ends the stop, which is not stopped itself, and blocks short of four periods
  const bool stopped = next - last - 1 >= kStopCycles;
  const uint64_t stop_begin = last + kStopCycles;
  std::vector<int64_t> hit;
  std::vector<int64_t> short_blocks;
  bool on_edge = false;
  for (int64_t j = block - 8; j <= block + 2; ++j) {
    if (!keeps_four_periods(b, j)) short_blocks.push_back(j);
    if (!stopped) continue;
    const uint64_t first = b.line.arrival_of_bit(stream_bit(b, j, 0, 0));
    const uint64_t taken = flags_cycle(b, j);
    on_edge |= taken == stop_begin || first == next;
    if (first < next && taken >= stop_begin) hit.push_back(j);
  }
  r.check(!on_edge, "a block takes its flags in the first stopped cycle or arrives as the stop ends, "
          "so the test sits on an edge that it does not mean to test");
  std::vector<int64_t> lost = hit;
  lost.insert(lost.end(), short_blocks.begin(), short_blocks.end());
  std::sort(lost.begin(), lost.end());
  lost.erase(std::unique(lost.begin(), lost.end()), lost.end());
  const int64_t first_lost = lost.empty() ? block : lost.front();
  const int64_t last_hit = lost.empty() ? block : lost.back();

  finish_loop(r, b, false);
  note_tally(r, tally);

  // Words by block
  uint64_t hit_words = 0, hit_unprotected = 0, near_words = 0, near_unprotected = 0;
  uint64_t after_words = 0, after_unprotected = 0;
  int64_t first_protected = -1;
  for (const Seen& word : seen) {
    const bool unprotected = word.user & dsn::kUserUnprotected;
    bool in_hit = false;
    for (int64_t j : lost) in_hit |= word.span.low <= j && word.span.high >= j;
    if (in_hit) {
      ++hit_words;
      hit_unprotected += unprotected;
    }
    if (word.span.low >= block - 8 && word.span.high < first_lost) {
      ++near_words;
      near_unprotected += unprotected;
    }
    if (word.span.low > last_hit && !unprotected && first_protected < 0) first_protected = word.span.low;
    if (word.span.low >= last_hit + 6 && word.span.high <= last_hit + 14) {
      ++after_words;
      after_unprotected += unprotected;
    }
  }

  std::string blocks;
  for (int64_t j : hit) blocks += " " + std::to_string(j);
  std::string shortened;
  for (int64_t j : short_blocks) shortened += " " + std::to_string(j);
  r.note("line idle %llu cycles from cycle %llu in block %lld; blocks whose flags were taken while stopped:%s; "
         "blocks short of four periods:%s; %llu of their %llu words unprotected; %llu of %llu words of the blocks "
         "before them unprotected; first protected block after them %lld; "
         "%llu of %llu words of blocks %lld to %lld unprotected; UNCORR_ROWS in the model %llu",
         static_cast<unsigned long long>(next - last - 1), static_cast<unsigned long long>(last + 1),
         static_cast<long long>(block), blocks.empty() ? " none" : blocks.c_str(),
         shortened.empty() ? " none" : shortened.c_str(), static_cast<unsigned long long>(hit_unprotected),
         static_cast<unsigned long long>(hit_words), static_cast<unsigned long long>(near_unprotected),
         static_cast<unsigned long long>(near_words),
         static_cast<long long>(first_protected), static_cast<unsigned long long>(after_unprotected),
         static_cast<unsigned long long>(after_words), static_cast<long long>(last_hit + 6),
         static_cast<long long>(last_hit + 14), static_cast<unsigned long long>(b.model->counters().uncorrectable_rows));
  for (const std::string& text : tally.unflagged_examples) r.note("unflagged wrong word: %s", text.c_str());

  r.check(b.rx.mismatched() == 0 && b.rx.matched() > 80 * dsn::kPayloadWords, "%llu words matched, %llu differ",
          static_cast<unsigned long long>(b.rx.matched()), static_cast<unsigned long long>(b.rx.mismatched()));
  r.check(tally.unflagged_wrong == 0, "%llu unflagged wrong words", static_cast<unsigned long long>(tally.unflagged_wrong));
  if (stopped) {
    r.check(hit.size() >= 4 && std::find(hit.begin(), hit.end(), block) != hit.end(),
            "only %zu blocks take their flags during the stop", hit.size());
  } else {
    r.check(hit.empty(), "the line stopped");
  }
  r.check(std::find(short_blocks.begin(), short_blocks.end(), block) != short_blocks.end(),
          "block %lld keeps its four periods, so the idle cycles did not stretch them", static_cast<long long>(block));
  r.check(hit_words > 3 * 2 * dsn::kPayloadWords && hit_unprotected == hit_words,
          "%llu of %llu words of the blocks stopped or short of four periods left protected",
          static_cast<unsigned long long>(hit_words - hit_unprotected), static_cast<unsigned long long>(hit_words));
  r.check(near_words > 2 * 2 * dsn::kPayloadWords && near_unprotected == 0,
          "%llu of %llu words of the blocks before the gap left unprotected",
          static_cast<unsigned long long>(near_unprotected), static_cast<unsigned long long>(near_words));
  r.check(after_words > 6 * 2 * dsn::kPayloadWords && after_unprotected == 0,
          "protection has not returned: %llu of %llu words of blocks %lld to %lld unprotected",
          static_cast<unsigned long long>(after_unprotected), static_cast<unsigned long long>(after_words),
          static_cast<long long>(last_hit + 6), static_cast<long long>(last_hit + 14));
}

void test_line_stop_short(Result& r, const RunOptions& o) { line_stop_short(r, o, 400); }
void test_line_stop_at_t_stop(Result& r, const RunOptions& o) { line_stop_short(r, o, kStopCycles); }
void test_line_stop_below_t_stop(Result& r, const RunOptions& o) { line_stop_short(r, o, kStopCycles - 1); }

// At L = 2,900 a block that keeps its four periods freezes at the start of the period
// of the block five after it, some 350 cycles before its row flags are taken. The line
// runs at one word a cycle up to word 10 of block 13, so that block 8 keeps its four
// periods, and a stop of 400 cycles begins in between. After it the line carries seven
// words in eight, so that no word of block 8 or later leaves early (the words before
// leave early, flagged). The stall rows of block 8 stay counted from the freeze, while
// its words and those of blocks 9 to 13 leave unprotected and without row flags.
void test_line_stop_after_freeze(Result& r, const RunOptions& o) {
  constexpr uint32_t kLatency = 2900;
  constexpr int64_t kStall = 8;
  Bench b(r, o, 70 * kFrame * 6);
  b.tx_ready = Pattern::never();
  b.power_on();
  b.set_rx_force(kForceStaircase);
  b.write(DSN_REG_LATENCY, kLatency);
  b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);
  b.write(DSN_REG_CTRL, 0);
  b.run(4);
  b.read_build();
  r.check(b.latency == kLatency, "L in use %u, %u written", b.latency, kLatency);
  b.client.set_pattern(Pattern::always());
  b.tx_ready = Pattern::always();
  b.start_rx_model(b.rx_config());
  for (int row : {20, 30, 40, 50})
    for (int column : {100, 150, 200, 250}) b.line.add_burst(stream_bit(b, kStall, row, column), 1);

  // Words that leave early are off the checker's latency rule, so the client words are
  // taken at the port. The scoreboard still compares every one with the model. A word
  // that no sent word matches takes the place after the last one placed.
  b.check_latency_rule = false;
  struct Seen {
    BlockSpan span;
    uint8_t user;
  };
  std::vector<Seen> seen;
  uint64_t unflagged_wrong = 0, unplaced = 0, next_sequence = 0;
  const auto take = [&](const Word& data, uint8_t user) {
    const PayloadPlace* place = b.history.find(data);
    if (!place && next_sequence > 0) place = b.history.place_of(next_sequence);
    if (!place) {
      ++unplaced;
      return;
    }
    next_sequence = place->sequence + 1;
    seen.push_back({payload_blocks(*place), user});
    unflagged_wrong += !(user & kFlags) && bit_errors(data, b.history.word(place->sequence)) != 0;
  };
  b.each_cycle = [&] {
    if (!b.rx_valid) return;
    const Vdsn_fec* top = b.top();
    Word data;
    for (int i = 0; i < 8; ++i)
      data.w[i] = uint64_t{top->rx_client_tdata_o[2 * i]} | uint64_t{top->rx_client_tdata_o[2 * i + 1]} << 32;
    take(data, top->rx_client_tuser_o);
  };

  const uint64_t stop_word = period_start_word(b, kStall + 5) + 10;
  b.run_until([&] { return b.line.words_out() >= stop_word; }, 40 * kFrame, "stop point");
  b.line_stopped = true;
  b.run(400);
  b.line_stopped = false;
  b.line.set_pattern(Pattern::periodic(7, 8));
  run_frames(b, 28);

  // Freeze, stop and flag-taking of block 8, from the arrivals
  const uint64_t last = b.line.arrival_of_bit((stop_word - 1) * dsn::kWordBits);
  const uint64_t next = b.line.arrival_of_bit(stop_word * dsn::kWordBits);
  const uint64_t stop_begin = last + kStopCycles;
  const uint64_t first_word = period_start_word(b, kStall);
  const uint64_t first = b.line.arrival_of_bit(first_word * dsn::kWordBits);
  const uint64_t departure = first + kLatency;
  const uint64_t freeze = freeze_cycle(b, kStall, kLatency);
  const uint64_t window_end = b.line.arrival_of_bit((first_word + 2560) * dsn::kWordBits);
  r.note("block 8: freeze at cycle %llu, line stopped from %llu to %llu, row flags taken at %llu, the 2,560th word "
         "after its first arrives at %llu",
         static_cast<unsigned long long>(freeze), static_cast<unsigned long long>(stop_begin),
         static_cast<unsigned long long>(next), static_cast<unsigned long long>(departure - kFlagLead),
         static_cast<unsigned long long>(window_end));
  r.check(next - last - 1 >= kStopCycles && freeze < stop_begin && stop_begin <= departure - kFlagLead,
          "the stop does not begin between the freeze of block 8 and its row flags");
  r.check(keeps_four_periods(b, kStall) && window_end >= departure,
          "block 8 loses its fourth period or its first word leaves early, so it is never protected");

  finish_loop(r, b, false);
  uint64_t stopped_words = 0, stopped_unprotected = 0, after_words = 0, after_unprotected = 0, uncorrectable = 0;
  for (const Seen& word : seen) {
    const bool unprotected = word.user & dsn::kUserUnprotected;
    if (word.span.high >= kStall && word.span.low <= kStall + 5) {
      ++stopped_words;
      stopped_unprotected += unprotected;
    } else if (word.span.low > kStall + 5 && word.span.high <= kStall + 10) {
      ++after_words;
      after_unprotected += unprotected;
    }
    uncorrectable += (word.user & dsn::kUserUncorrectable) != 0;
  }
  const uint32_t rows = b.read(DSN_REG_UNCORR_ROWS);
  r.note("%zu client words placed, %llu not; blocks 8 to 13: %llu of %llu words unprotected; blocks 14 to 18: %llu "
         "of %llu; %llu words flagged uncorrectable; UNCORR_ROWS %u, model %llu; EARLY_DEP in the model %llu",
         seen.size(), static_cast<unsigned long long>(unplaced), static_cast<unsigned long long>(stopped_unprotected),
         static_cast<unsigned long long>(stopped_words), static_cast<unsigned long long>(after_unprotected),
         static_cast<unsigned long long>(after_words), static_cast<unsigned long long>(uncorrectable), rows,
         static_cast<unsigned long long>(b.model->counters().uncorrectable_rows),
         static_cast<unsigned long long>(b.model->counters().early_departures));
  r.check(b.rx.mismatched() == 0 && b.rx.matched() > 20 * dsn::kPayloadWords, "%llu words matched, %llu differ",
          static_cast<unsigned long long>(b.rx.matched()), static_cast<unsigned long long>(b.rx.mismatched()));
  r.check(unplaced == 0 && seen.size() == b.rx.matched() + b.rx.mismatched(), "%llu client words not placed, %zu "
          "placed of %llu", static_cast<unsigned long long>(unplaced), seen.size(),
          static_cast<unsigned long long>(b.rx.matched() + b.rx.mismatched()));
  r.check(unflagged_wrong == 0, "%llu unflagged wrong words", static_cast<unsigned long long>(unflagged_wrong));
  // The four stall rows of block 8 count at its freeze; those of block 9, which the
  // stall columns leave nonzero, would count only in a protected block
  r.check(rows == 4, "UNCORR_ROWS reads %u, the four rows of block 8 expected", rows);
  r.check(stopped_words > 6 * 2 * 200 && stopped_unprotected == stopped_words && uncorrectable == 0,
          "%llu of %llu words of blocks 8 to 13 left protected, %llu words flagged uncorrectable",
          static_cast<unsigned long long>(stopped_words - stopped_unprotected),
          static_cast<unsigned long long>(stopped_words), static_cast<unsigned long long>(uncorrectable));
  r.check(after_words > 4 * 2 * 200 && after_unprotected == 0,
          "protection has not returned: %llu of %llu words of blocks 14 to 18 unprotected",
          static_cast<unsigned long long>(after_unprotected), static_cast<unsigned long long>(after_words));
}

// ---------------------------------------------------------------------------
// Mode switch under traffic

// TX_MODE goes to RS in frame `mfas` of multiframe 0 and back in the same frame of
// multiframe 1, so multiframe 2 is RS and multiframe 3 staircase again
void mode_switch(Result& r, const RunOptions& o, int mfas) {
  Bench b(r, o, 5 * kMultiframe);
  cold_start(b, Mode::kStaircase, kForceVote, 1e-4);
  require_rs(b);
  b.rule.set_warmup_frames(dsn::kMfFrames + 8);
  WordTally tally;
  tally_words(b, tally);

  // Multiframe 0, the first vote keeps staircase
  if (tx_mfas(b) > mfas || (tx_mfas(b) == mfas && b.tx.line_words() % kFrame > kFrame / 2))
    r.fail("frame %d of multiframe 0 has passed before the test could write TX_MODE", mfas);
  run_to_mfas(b, mfas);
  b.write(DSN_REG_TX_MODE, 1);
  b.tx.set_mode_register(Mode::kRs);
  b.run_until([&] { return b.tx.line_words() >= kMultiframe; }, 2 * kMultiframe, "multiframe 1");
  run_to_mfas(b, mfas);
  b.write(DSN_REG_TX_MODE, 0);
  b.tx.set_mode_register(Mode::kStaircase);

  // Multiframe 2 in RS
  b.run_until([&] { return b.tx.line_words() >= 2 * kMultiframe + 100 * kFrame; }, 2 * kMultiframe,
              "multiframe 2");
  uint32_t status = b.read(DSN_REG_STATUS);
  r.check((status & (DSN_STATUS_RX_RS_MASK | DSN_STATUS_TX_RS_MASK)) == (DSN_STATUS_RX_RS_MASK | DSN_STATUS_TX_RS_MASK),
          "not in RS mode in multiframe 2: STATUS 0x%02x", status);
  const uint32_t tx_mode = b.read(DSN_REG_TX_MODE);
  r.check(((tx_mode >> 8) & 3) == 2, "TX_MODE 0x%03x, announced staircase and applied RS expected", tx_mode);

  // Multiframe 3 back in staircase, from a chain start
  b.run_until([&] { return b.tx.line_words() >= 3 * kMultiframe + 16 * kFrame; }, 2 * kMultiframe,
              "multiframe 3");
  status = b.read(DSN_REG_STATUS);
  r.check((status & (DSN_STATUS_RX_RS_MASK | DSN_STATUS_TX_RS_MASK)) == 0, "not back in staircase: STATUS 0x%02x",
          status);
  r.check(b.read(DSN_REG_IRQ_STATUS) & DSN_IRQ_RX_MODE_MASK, "IRQ_STATUS bit 8 not set by the mode changes");
  finish_loop(r, b, false);
  note_tally(r, tally);
  r.check(tally.rs_words >= 250 * dsn::kPayloadWords, "only %llu words in RS mode",
          static_cast<unsigned long long>(tally.rs_words));
  r.check(tally.unflagged_wrong == 0, "%llu unflagged wrong words", static_cast<unsigned long long>(tally.unflagged_wrong));
  r.check(b.rx.mismatched() == 0, "%llu words differ from the model", static_cast<unsigned long long>(b.rx.mismatched()));
  r.check(b.model->counters().uncorrectable_codewords == 0, "RS codewords found uncorrectable at BER 1e-4");
}

void test_mode_switch_start(Result& r, const RunOptions& o) { mode_switch(r, o, 0); }
void test_mode_switch_middle(Result& r, const RunOptions& o) { mode_switch(r, o, 127); }
void test_mode_switch_last(Result& r, const RunOptions& o) { mode_switch(r, o, 254); }

// ---------------------------------------------------------------------------
// RS mode, every pattern of up to 8 byte errors

// Byte errors per RS codeword: 0 to 8 by codeword, 9 in one codeword of frame
// `nine_frame`, and none in the alignment word, MFAS and mode bytes, which are read
// before decoding
struct RsErrors {
  uint64_t first_frame = 0;
  uint64_t last_frame = 0;
  uint64_t nine_frame = 0;
  uint64_t codewords[10] = {};  // codewords sent with each error count
  uint64_t overhead_errors = 0;
  uint64_t parity_errors = 0;

  int count(uint64_t frame, int row, int codeword) const {
    if (frame == nine_frame && row == 2 && codeword == 5) return 9;
    const uint64_t key = (frame * 4 + row) * 16 + codeword;
    return static_cast<int>((key * 0x9E3779B97F4A7C15ull >> 40) % 9);
  }

  void corrupt(uint64_t word, Word& data) {
    const uint64_t frame = word / kFrame;
    if (frame < first_frame || frame > last_frame) return;
    for (int byte = 0; byte < dsn::kWordBytes; ++byte) {
      const int frame_byte = static_cast<int>(word % kFrame) * dsn::kWordBytes + byte;
      const int row = frame_byte / dsn::kRowBytes;
      const int row_byte = frame_byte % dsn::kRowBytes;
      const int codeword = row_byte % 16;
      const int symbol = row_byte / 16;
      const int errors = count(frame, row, codeword);
      if (symbol == 0) ++codewords[errors];
      // Symbols spread over the codeword with a shift drawn per codeword, so that
      // overhead (symbol 0) and parity (239 to 254) are hit too
      const uint64_t key = (frame * 4 + row) * 16 + codeword;
      const int shift = static_cast<int>(key * 2654435761u % 31);
      const int spacing = errors == 9 ? 28 : 31;
      const int from_first = symbol - shift;
      if (errors == 0 || from_first < 0 || from_first % spacing != 0 || from_first / spacing >= errors) continue;
      if (row == 0 && row_byte < 8) continue;
      data.set_byte(byte, data.byte(byte) ^ static_cast<uint8_t>(1 + (key + symbol) % 255));
      overhead_errors += symbol == 0;
      parity_errors += symbol >= dsn::kRsK;
    }
  }
};

void test_rs_8_errors(Result& r, const RunOptions& o) {
  Bench b(r, o, 2 * kMultiframe);
  // RX_MODE.FORCE = 3 makes the mode known at lock, so decoding starts in frame 2
  cold_start(b, Mode::kRs, kForceRs, 0.0);
  RsErrors errors;
  errors.first_frame = 4;
  errors.last_frame = errors.first_frame + dsn::kMfFrames + 4;
  errors.nine_frame = errors.first_frame + 100;
  b.line.corrupt = [&](uint64_t word, Word& data) { errors.corrupt(word, data); };
  WordTally tally;
  uint64_t nine_words = 0;
  uint64_t nine_flagged = 0;
  b.rule.on_word = [&](const ClientOut& out, const PayloadPlace& place) {
    const int wrong = bit_errors(out.data, b.history.word(place.sequence));
    const int per_row = dsn::kInfoBytes - dsn::kOhBytes;
    const int first_row = place.index * dsn::kWordBytes / per_row;
    const int last_row = payload_last_frame_byte(place.index) / dsn::kRowBytes;
    const bool in_nine = place.frame_word / kFrame == errors.nine_frame && first_row <= 2 && last_row >= 2;
    if (in_nine) {
      ++nine_words;
      nine_flagged += (out.user & dsn::kUserUncorrectable) != 0;
      return;
    }
    ++tally.words;
    tally.wrong += wrong != 0;
    tally.rs_words += (out.user & dsn::kUserRsMode) != 0;
    tally.unprotected += (out.user & dsn::kUserUnprotected) != 0;
    if (wrong && !(out.user & kFlags)) ++tally.unflagged_wrong;
  };
  run_frames(b, errors.last_frame + 6);
  const uint32_t status = b.read(DSN_REG_STATUS);
  r.check(status & DSN_STATUS_RX_RS_MASK, "receiver not in RS mode: STATUS 0x%02x", status);
  finish_loop(r, b, false);
  note_tally(r, tally);
  std::string counts;
  for (int n = 0; n <= 9; ++n) counts += " " + std::to_string(errors.codewords[n]);
  r.note("codewords sent with 0 to 9 byte errors:%s; %llu errors in overhead and %llu in parity symbols",
         counts.c_str(), static_cast<unsigned long long>(errors.overhead_errors),
         static_cast<unsigned long long>(errors.parity_errors));
  r.note("frame row with 9 errors in one codeword: %llu words, %llu flagged uncorrectable",
         static_cast<unsigned long long>(nine_words), static_cast<unsigned long long>(nine_flagged));
  r.check(tally.rs_words == tally.words && tally.words >= (dsn::kMfFrames + 4) * dsn::kPayloadWords,
          "%llu of %llu words in RS mode", static_cast<unsigned long long>(tally.rs_words),
          static_cast<unsigned long long>(tally.words));
  r.check(tally.wrong == 0 && tally.unprotected == 0, "%llu words with errors and %llu unprotected outside the "
          "9-error row", static_cast<unsigned long long>(tally.wrong), static_cast<unsigned long long>(tally.unprotected));
  r.check(errors.codewords[8] > 1000 && errors.overhead_errors > 0 && errors.parity_errors > 0,
          "error patterns do not cover 8 errors, overhead and parity");
  r.check(nine_words > 0 && nine_flagged == nine_words, "%llu of %llu words of the 9-error row flagged",
          static_cast<unsigned long long>(nine_flagged), static_cast<unsigned long long>(nine_words));
  const uint32_t uncorrectable = b.read(DSN_REG_UNCORR_CW);
  r.check(uncorrectable == 1 && b.model->counters().uncorrectable_codewords == 1,
          "UNCORR_CW reads %u, model %llu, one 9-error codeword sent", uncorrectable,
          static_cast<unsigned long long>(b.model->counters().uncorrectable_codewords));
}

// ---------------------------------------------------------------------------
// Post-FEC target on the RTL

// DEC_ACTIVE lies between the groups that any design must decode and CYCLES
void check_decoder_activity(Result& r, Bench& b) {
  const uint32_t active = b.read(DSN_REG_DEC_ACTIVE);
  const uint32_t cycles = b.read(DSN_REG_CYCLES);
  const uint64_t floor = b.model->counters().fresh_groups;
  r.note("DEC_ACTIVE %u, CYCLES %u, groups the model decoded with a state not yet failed %llu", active, cycles,
         static_cast<unsigned long long>(floor));
  r.check(active >= floor && active <= cycles, "DEC_ACTIVE reads %u, outside %llu to CYCLES %u", active,
          static_cast<unsigned long long>(floor), cycles);
}


void test_post_fec_4p5e3(Result& r, const RunOptions& o) {
  const uint64_t frames = frames_scaled(o, 880);
  Bench b(r, o, (frames + 60) * kFrame * 2);
  loop_start(b, 4.5e-3);
  QueueProbe probe(b.top());
  b.each_cycle = [&probe] { probe.sample(); };

  // The first payload errors after the warm-up, for the report
  uint64_t frame_starts = 0;
  std::vector<std::string> wrong_words;
  b.rule.on_word = [&](const ClientOut& out, const PayloadPlace& place) {
    frame_starts += (out.user & dsn::kUserFrameStart) != 0;
    const int errors = bit_errors(out.data, b.history.word(place.sequence));
    if (!errors || frame_starts + 2 <= warmup_for(4.5e-3) || wrong_words.size() >= 8) return;
    char text[200];
    const uint64_t line_word = b.line.stream_bit_of_tx_word(place.frame_word) / dsn::kWordBits +
                               payload_last_frame_byte(place.index) / dsn::kWordBytes;
    std::snprintf(text, sizeof text,
                  "delivered frame %llu, cycle %llu, transmit frame %llu payload word %d, line word %llu of %llu, "
                  "tuser 0x%x, %d bits",
                  static_cast<unsigned long long>(frame_starts), static_cast<unsigned long long>(out.cycle),
                  static_cast<unsigned long long>(place.frame_word / kFrame), place.index,
                  static_cast<unsigned long long>(line_word), static_cast<unsigned long long>(b.line.words_out()),
                  out.user, errors);
    wrong_words.emplace_back(text);
  };
  // At T_SCHED + 16 after a period start the counters hold every flip of that
  // period and none of the next. The model has run the period by T_SCHED and may
  // run the next one early, so its count is taken at T_SCHED.
  const uint64_t target = b.tx.frames() + frames;
  uint64_t periods = 0;
  uint64_t counter_reports = 0;
  int64_t last_ones_off = 0;
  int64_t last_zeros_off = 0;
  for (int64_t block = 2; b.tx.frames() < target; ++block) {
    const uint64_t bit = stream_bit(b, block, 0, 0);
    if (!b.run_until([&] { return b.line.has_arrived(bit); }, 16 * kFrame, "period start")) break;
    const uint64_t start = b.line.arrival_of_bit(bit);
    if (b.cycle() > start + 496) continue;
    b.run(start + 496 - b.cycle());
    const dsn::Counters c = b.model->counters();
    b.run(start + 512 - b.cycle());
    const uint32_t ones = b.read(DSN_REG_CORR_ONES);
    const uint32_t zeros = b.read(DSN_REG_CORR_ZEROS);
    ++periods;
    const int64_t ones_off = static_cast<int64_t>(ones) - static_cast<int64_t>(c.corrected_ones);
    const int64_t zeros_off = static_cast<int64_t>(zeros) - static_cast<int64_t>(c.corrected_zeros);
    if (ones_off == last_ones_off && zeros_off == last_zeros_off) continue;
    last_ones_off = ones_off;
    last_zeros_off = zeros_off;
    if (counter_reports++ < 4)
      r.fail("CORR_ONES and CORR_ZEROS at period start + T_SCHED + 16 of block %lld (period start cycle %llu) read %u "
             "and %u, model %llu and %llu", static_cast<long long>(block), static_cast<unsigned long long>(start),
             ones, zeros, static_cast<unsigned long long>(c.corrected_ones),
             static_cast<unsigned long long>(c.corrected_zeros));
  }
  r.note("correction counters compared with the model in %llu periods, the difference changed in %llu",
         static_cast<unsigned long long>(periods), static_cast<unsigned long long>(counter_reports));
  const uint32_t overruns = b.read(DSN_REG_OVERRUNS);
  const uint32_t early = b.read(DSN_REG_EARLY_DEP);
  b.drain();
  check_decoder_activity(r, b);
  print_rx_summary(r, b);
  check_counters(r, b);
  const double payload_bits = static_cast<double>(b.rule.steady_words()) * dsn::kWordBits;
  r.note("%.4g payload bits after the warm-up of %llu frames, %llu post-FEC payload bit errors, %llu flagged words, "
         "%u overruns, %u early departures",
         payload_bits, static_cast<unsigned long long>(warmup_for(4.5e-3)),
         static_cast<unsigned long long>(b.rule.steady_bit_errors()),
         static_cast<unsigned long long>(b.rule.flagged_words()), overruns, early);
  for (const std::string& text : wrong_words) r.note("payload error after the warm-up: %s", text.c_str());
  for (const QueueLevel& level : probe.peaks()) {
    r.note("queue %s: peak %u of %u", level.name.c_str(), level.peak, level.depth);
    r.check(level.peak <= level.depth, "queue %s above its depth", level.name.c_str());
  }
  check_clean(r, b);
  r.check(payload_bits >= 1e8 || o.scale < 1.0, "%.4g payload bits, at least 1e8 required", payload_bits);
  r.check(b.rx.mismatched() == 0, "%llu words differ from the model", static_cast<unsigned long long>(b.rx.mismatched()));
  r.check(overruns == 0, "%u overruns", overruns);
}

// ---------------------------------------------------------------------------
// Correction counters from a known error pattern

// Sixteen errors in one block at BER 0, at most three in a row and one in a column, so
// the row set corrects all of them in its first period. The counts follow from the
// stimulus: each corrected bit counts by the descrambled value it was received with.
void test_corr_counts_directed(Result& r, const RunOptions& o) {
  Bench b(r, o, 60 * kFrame * 4);
  loop_start(b, 0.0);
  const int64_t block = 12;
  struct Error {
    int row;
    int column;
  };
  std::vector<Error> errors = {{100, 10}, {100, 200}, {100, 400}, {300, 50}, {300, 477}, {300, 490}};
  for (int i = 0; i < 10; ++i) errors.push_back({160 + i, 20 + 37 * i});
  std::map<uint64_t, bool> targets;  // stream bit, received as 1 after descrambling
  for (const Error& e : errors) targets[stream_bit(b, block, e.row, e.column)] = false;
  const std::vector<uint8_t>& key = dsn::scrambler_keystream_bytes();
  uint64_t ones = 0;
  uint64_t zeros = 0;
  b.line.corrupt = [&](uint64_t word, Word& data) {
    for (auto it = targets.lower_bound(word * dsn::kWordBits);
         it != targets.end() && it->first < (word + 1) * dsn::kWordBits; ++it) {
      const int bit = static_cast<int>(it->first % dsn::kWordBits);
      const int n = static_cast<int>(it->first % dsn::kFrameBits);
      const bool scrambled = n >= 48 && ((key[n >> 3] >> (n & 7)) & 1);
      data.flip_bit(bit);
      it->second = data.bit(bit) != scrambled;
      ++(it->second ? ones : zeros);
    }
  };

  // Every flip of the period that starts with the next block is counted by T_SCHED + 16
  const uint64_t next = stream_bit(b, block + 1, 0, 0);
  b.run_until([&] { return b.line.has_arrived(next); }, 40 * kFrame * 2, "the block after the errors");
  const uint64_t start = b.line.arrival_of_bit(next);
  r.check(ones + zeros == errors.size(), "%llu of %zu errors placed",
          static_cast<unsigned long long>(ones + zeros), errors.size());
  b.run(start + 512 - std::min(b.cycle(), start + 512));
  const uint32_t early_ones = b.read(DSN_REG_CORR_ONES);
  const uint32_t early_zeros = b.read(DSN_REG_CORR_ZEROS);
  r.note("errors received as 1: %llu, as 0: %llu; counters read at period start + %llu: %u and %u",
         static_cast<unsigned long long>(ones), static_cast<unsigned long long>(zeros),
         static_cast<unsigned long long>(b.cycle() - start), early_ones, early_zeros);
  r.check(early_ones == ones && early_zeros == zeros,
          "CORR_ONES and CORR_ZEROS read %u and %u at period start + T_SCHED + 16, the errors give %llu and %llu",
          early_ones, early_zeros, static_cast<unsigned long long>(ones), static_cast<unsigned long long>(zeros));

  // A read leaves the count, and the drain adds nothing at BER 0
  run_frames(b, 12);
  finish_loop(r, b, true);
  const dsn::Counters c = b.model->counters();
  r.check(c.corrected_ones == ones && c.corrected_zeros == zeros, "model counted %llu and %llu, the errors give "
          "%llu and %llu", static_cast<unsigned long long>(c.corrected_ones),
          static_cast<unsigned long long>(c.corrected_zeros), static_cast<unsigned long long>(ones),
          static_cast<unsigned long long>(zeros));
  const uint32_t final_ones = b.read(DSN_REG_CORR_ONES);
  const uint32_t final_zeros = b.read(DSN_REG_CORR_ZEROS);
  r.check(final_ones == ones && final_zeros == zeros, "CORR_ONES and CORR_ZEROS read %u and %u after the drain, "
          "the errors give %llu and %llu", final_ones, final_zeros, static_cast<unsigned long long>(ones),
          static_cast<unsigned long long>(zeros));
  check_decoder_activity(r, b);
  b.write(DSN_REG_CORR_ONES, 0);
  b.write(DSN_REG_CORR_ZEROS, 0x5A5A5A5A);
  r.check(b.read(DSN_REG_CORR_ONES) == 0 && b.read(DSN_REG_CORR_ZEROS) == 0, "a write does not clear the counters");
}

// ---------------------------------------------------------------------------
// Early departure at the edge of the window

// At two valid words in three the 2,560th word after a word arrives about 3,840
// cycles after it, so L = 3,840 and 3,841 sit at the edge of the window. Each client
// word must be presented D_RX after min(t + L, a), where t is the arrival of the word
// with its last byte and a that of the 2,560th word after it, both taken from the line.
void early_departure_edge(Result& r, const RunOptions& o, uint32_t latency) {
  Bench b(r, o, 40 * kFrame * 6);
  b.tx_ready = Pattern::never();
  b.power_on();
  b.set_rx_force(kForceStaircase);
  b.write(DSN_REG_LATENCY, latency);
  b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);
  b.write(DSN_REG_CTRL, 0);
  b.run(4);
  b.read_build();
  r.check(b.latency == latency, "L in use %u, %u written", b.latency, latency);
  b.client.set_pattern(Pattern::always());
  b.tx_ready = Pattern::always();
  b.line.set_pattern(Pattern::periodic(2, 3));
  b.line.set_ber(1e-4);
  b.check_latency_rule = false;
  b.start_rx_model(b.rx_config());

  uint64_t words = 0;
  uint64_t unplaced = 0;
  uint64_t early = 0;
  uint64_t early_unprotected = 0;
  uint64_t off_rule = 0;
  uint64_t irregular = 0;
  b.each_cycle = [&] {
    if (!b.rx_valid) return;
    const Vdsn_fec* top = b.top();
    Word data;
    for (int i = 0; i < 8; ++i)
      data.w[i] = uint64_t{top->rx_client_tdata_o[2 * i]} | uint64_t{top->rx_client_tdata_o[2 * i + 1]} << 32;
    const PayloadPlace* place = b.history.find(data);
    if (!place) {
      ++unplaced;
      return;
    }
    const int aligned = payload_last_frame_byte(place->index) / dsn::kWordBytes;
    const uint64_t word = b.line.stream_bit_of_tx_word(place->frame_word + aligned) / dsn::kWordBits;
    const uint64_t t = b.line.arrival_of_bit(word * dsn::kWordBits);
    const uint64_t later = (word + 2560) * dsn::kWordBits;
    const uint64_t a = b.line.has_arrived(later) ? b.line.arrival_of_bit(later) : UINT64_MAX;
    const bool leaves_early = a < t + b.latency;
    ++words;
    irregular += a != UINT64_MAX && a - t != 3840;
    early += leaves_early;
    early_unprotected += leaves_early && (top->rx_client_tuser_o & dsn::kUserUnprotected);
    off_rule += b.cycle() != std::min(t + b.latency, a) + b.d_rx;
  };
  run_frames(b, frames_scaled(o, 16));
  const uint32_t count = b.read(DSN_REG_EARLY_DEP);
  finish_loop(r, b, false);
  r.note("L %u: %llu client words placed (%llu not), %llu of them early, %llu with the 2,560th word after them "
         "not 3,840 cycles later; EARLY_DEP %u, model %llu",
         latency, static_cast<unsigned long long>(words), static_cast<unsigned long long>(unplaced),
         static_cast<unsigned long long>(early), static_cast<unsigned long long>(irregular), count,
         static_cast<unsigned long long>(b.model->counters().early_departures));
  r.check(words > 8 * dsn::kPayloadWords, "only %llu client words", static_cast<unsigned long long>(words));
  r.check(off_rule == 0, "%llu client words not presented D_RX after min(t + L, a)",
          static_cast<unsigned long long>(off_rule));
  r.check(early_unprotected == early, "%llu of %llu early words flagged unprotected",
          static_cast<unsigned long long>(early_unprotected), static_cast<unsigned long long>(early));
  if (latency > 3840)
    r.check(early > 0 && count > 0, "no early departure at L %u: EARLY_DEP reads %u", latency, count);
  else
    r.check(early == 0 && count == 0, "EARLY_DEP reads %u at L 3,840, %llu words early", count,
            static_cast<unsigned long long>(early));
}

void test_early_departure_edge_3840(Result& r, const RunOptions& o) { early_departure_edge(r, o, 3840); }
void test_early_departure_edge_3841(Result& r, const RunOptions& o) { early_departure_edge(r, o, 3841); }

// lof_half_decoded_window as run with --seed 41. The loss of multiframe lock flushes the
// window 38 cycles into a period whose 146 flips the model applies at its start, and the
// design lands none of them.
void test_lof_half_decoded_window_seed41(Result& r, const RunOptions& o) {
  RunOptions local = o;
  local.seed = 41;
  local.seed_name = "lof_half_decoded_window";
  test_lof_half_decoded_window(r, local);
}

// ---------------------------------------------------------------------------
// RS rows decoded just before a flush

// One to eight symbol errors in every RS codeword from frame `first_frame` on, none in
// symbol 0, which holds the overhead bytes of row 0. The MFAS of frames `mfas_from` to
// `mfas_from` + 4 is altered on the line, which adds one symbol error to codeword 6 of
// row 0, so that codeword gets at most seven others there.
struct RsFlushErrors {
  uint64_t first_frame = 4;
  uint64_t mfas_from = 0;
  uint64_t symbols = 0;

  int count(uint64_t frame, int row, int codeword) const {
    const uint64_t key = (frame * 4 + row) * 16 + codeword;
    const int errors = 1 + static_cast<int>((key * 0x9E3779B97F4A7C15ull >> 40) % 8);
    const bool altered = frame >= mfas_from && frame < mfas_from + 5 && row == 0 && codeword == 6;
    return altered ? std::min(errors, 7) : errors;
  }

  void corrupt(uint64_t word, Word& data) {
    const uint64_t frame = word / kFrame;
    if (frame >= mfas_from && frame < mfas_from + 5 && word % kFrame == 0) data.set_byte(6, data.byte(6) ^ 0x5A);
    if (frame < first_frame) return;
    for (int byte = 0; byte < dsn::kWordBytes; ++byte) {
      const int frame_byte = static_cast<int>(word % kFrame) * dsn::kWordBytes + byte;
      const int row = frame_byte / dsn::kRowBytes;
      const int codeword = (frame_byte % dsn::kRowBytes) % 16;
      const int symbol = (frame_byte % dsn::kRowBytes) / 16;
      const uint64_t key = (frame * 4 + row) * 16 + codeword;
      const int shift = 1 + static_cast<int>(key * 2654435761u % 30);
      const int from_first = symbol - shift;
      if (from_first < 0 || from_first % 31 != 0 || from_first / 31 >= count(frame, row, codeword)) continue;
      data.set_byte(byte, data.byte(byte) ^ static_cast<uint8_t>(1 + (key + symbol) % 255));
      ++symbols;
    }
  }
};

// RS mode at one word a cycle with errors in every codeword. Five altered MFAS in a row
// take the multiframe lock away, and the window is flushed at word 0 of the fifth frame.
// The last word of row 3 of the frame before arrives one cycle before that, so the row is
// decoded before the flush and keeps its corrections and flags.
void test_rs_flush_last_row(Result& r, const RunOptions& o) {
  constexpr uint64_t kFlushFrame = 14;
  Bench b(r, o, 50 * kFrame * 4);
  cold_start(b, Mode::kRs, kForceRs, 0.0);
  RsFlushErrors errors;
  errors.mfas_from = kFlushFrame - 4;
  b.line.corrupt = [&](uint64_t word, Word& data) { errors.corrupt(word, data); };
  uint64_t row_words = 0;
  uint64_t row_wrong = 0;
  uint64_t row_unprotected = 0;
  uint64_t row_not_rs = 0;
  std::string example;
  b.rule.on_word = [&](const ClientOut& out, const PayloadPlace& place) {
    if (place.frame_word / kFrame != kFlushFrame - 1) return;
    if (payload_last_frame_byte(place.index) / dsn::kRowBytes != 3) return;
    const int wrong = bit_errors(out.data, b.history.word(place.sequence));
    ++row_words;
    row_wrong += wrong != 0;
    row_unprotected += (out.user & dsn::kUserUnprotected) != 0;
    row_not_rs += !(out.user & dsn::kUserRsMode);
    if ((wrong || (out.user & kFlags)) && example.empty()) {
      char text[120];
      std::snprintf(text, sizeof text, "payload word %d, %d bits wrong, tuser 0x%x", place.index, wrong, out.user);
      example = text;
    }
  };
  run_frames(b, kFlushFrame + 12);
  const uint64_t flush_word = kFlushFrame * kFrame;
  const uint64_t row_end = b.line.arrival_of_bit((flush_word - 1) * dsn::kWordBits);
  const uint64_t flush = b.line.arrival_of_bit(flush_word * dsn::kWordBits);
  finish_loop(r, b, false);
  r.note("%llu symbol errors; row 3 of frame %llu complete in cycle %llu, flush in cycle %llu; %llu client words "
         "end in that row, %llu wrong, %llu unprotected, %llu without the RS flag",
         static_cast<unsigned long long>(errors.symbols), static_cast<unsigned long long>(kFlushFrame - 1),
         static_cast<unsigned long long>(row_end), static_cast<unsigned long long>(flush),
         static_cast<unsigned long long>(row_words), static_cast<unsigned long long>(row_wrong),
         static_cast<unsigned long long>(row_unprotected), static_cast<unsigned long long>(row_not_rs));
  const dsn::Counters c = b.model->counters();
  r.check(flush == row_end + 1 && c.flushes >= 2 && c.oof_events == 0,
          "the flush is not the word after row 3: row complete in cycle %llu, flushing word in cycle %llu, model "
          "flushes %llu, OOF events %llu", static_cast<unsigned long long>(row_end),
          static_cast<unsigned long long>(flush), static_cast<unsigned long long>(c.flushes),
          static_cast<unsigned long long>(c.oof_events));
  r.check(row_words > 50 && row_wrong == 0 && row_unprotected == 0 && row_not_rs == 0,
          "row 3 of the frame before the flush: %llu of %llu client words wrong, %llu unprotected, %llu without the "
          "RS flag, first %s", static_cast<unsigned long long>(row_wrong), static_cast<unsigned long long>(row_words),
          static_cast<unsigned long long>(row_unprotected), static_cast<unsigned long long>(row_not_rs),
          example.c_str());
  r.check(b.rx.mismatched() == 0, "%llu client words differ from the model",
          static_cast<unsigned long long>(b.rx.mismatched()));
}

// ---------------------------------------------------------------------------
// DEC_CFG writes around a period start

// DEC_CFG is taken at each period start s, the arrival of the word that holds bit 0 of
// row 0 of a new block. A write whose access phase is in cycle s leaves the old value for
// that period. Each of 18 periods in a row gets a write with its access phase at s - 3 to
// s + 14, alternately 0x02 and 0x01 (two passes and one, no veto). VETO_PASSES is kept
// at 0 because it acts as at most PASSES - 1, so with one pass a change of it would not
// show. The model takes each write after its access cycle, so a word that arrives in that
// cycle still sees the old value. Counters are read at s + T_SCHED + 16 where no write of the
// next period needs the bus then.
void test_dec_cfg_write_offsets(Result& r, const RunOptions& o) {
  constexpr int kFirstOffset = -3;
  constexpr int kLastOffset = 14;
  Bench b(r, o, 60 * kFrame * 4);
  loop_start(b, 4.5e-3);
  b.write(DSN_REG_DEC_CFG, 0x01);
  b.model->write_passes(1);
  b.model->write_veto_passes(0);
  run_frames(b, 8);

  const int64_t first_block =
      static_cast<int64_t>(b.line.words_out() * dsn::kWordBits / (dsn::kBlockSize * dsn::kBlockSize)) + 2;
  uint32_t value = 0x02;
  uint64_t previous_start = 0;
  uint64_t compared = 0;
  int counter_reports = 0;
  int misplaced = 0;
  dsn::Counters snapshot;
  for (int offset = kFirstOffset; offset <= kLastOffset; ++offset) {
    const int64_t block = first_block + (offset - kFirstOffset);
    const uint64_t word = period_start_word(b, block);
    if (!b.run_until([&] { return b.line.words_out() + 64 >= word; }, 4 * kFrame, "period start")) return;
    const uint64_t seen = b.line.words_out() - 1;
    const uint64_t predicted = b.line.arrival_of_bit(seen * dsn::kWordBits) + (word - seen);

    // Model counters of the previous period at T_SCHED, before this write
    const bool have_previous = offset > kFirstOffset;
    if (have_previous) {
      b.run(previous_start + 496 - std::min(b.cycle(), previous_start + 496));
      snapshot = b.model->counters();
    }
    // The two reads take cycles s' + 511 to s' + 514 of the previous period start s'
    const int64_t read_from = static_cast<int64_t>(previous_start + 511) - static_cast<int64_t>(predicted);
    const bool read_first = offset - 1 > read_from + 3;
    const bool read_counters = have_previous && (read_first || offset < read_from);
    auto read_previous = [&] {
      b.run(previous_start + 511 - std::min(b.cycle(), previous_start + 511));
      const uint32_t ones = b.read(DSN_REG_CORR_ONES);
      const uint32_t zeros = b.read(DSN_REG_CORR_ZEROS);
      ++compared;
      if ((ones != snapshot.corrected_ones || zeros != snapshot.corrected_zeros) && counter_reports++ < 4)
        r.fail("CORR_ONES and CORR_ZEROS read %u and %u at s + T_SCHED + 16 of the period at cycle %llu (write at "
               "s %+d), model %llu and %llu", ones, zeros, static_cast<unsigned long long>(previous_start), offset - 1,
               static_cast<unsigned long long>(snapshot.corrected_ones),
               static_cast<unsigned long long>(snapshot.corrected_zeros));
    };
    if (read_counters && read_first) read_previous();

    // Access phase in cycle s + offset
    const uint64_t access = predicted + offset;
    if (b.cycle() + 1 > access) {
      r.fail("offset %d: the bench reached cycle %llu, past the setup cycle of the write", offset,
             static_cast<unsigned long long>(b.cycle()));
      return;
    }
    b.run(access - 1 - b.cycle());
    b.write(DSN_REG_DEC_CFG, value);
    b.model->write_passes(static_cast<int>(value & 0xF));
    b.model->write_veto_passes(static_cast<int>(value >> 4));
    value ^= 0x03;
    if (read_counters && !read_first) read_previous();

    b.run_until([&] { return b.line.words_out() > word; }, 64, "period start word");
    const uint64_t start = b.line.arrival_of_bit(word * dsn::kWordBits);
    if (start != predicted && misplaced++ < 4)
      r.fail("offset %d: the period start came in cycle %llu, %llu predicted", offset,
             static_cast<unsigned long long>(start), static_cast<unsigned long long>(predicted));
    previous_start = start;
  }
  r.note("18 writes at offsets %d to %d from their period start, counters compared in %llu periods", kFirstOffset,
         kLastOffset, static_cast<unsigned long long>(compared));
  run_frames(b, 8);
  finish_loop(r, b, false);
  r.check(b.rx.mismatched() == 0, "%llu client words differ from the model",
          static_cast<unsigned long long>(b.rx.mismatched()));
}

// ---------------------------------------------------------------------------
// Decode periods against the model, period by period

// Correction counters compared once a period, by how far they lie from the model
struct PeriodCounters {
  uint64_t periods = 0;
  uint64_t outside = 0;
  int reports = 0;
};

// Runs through the period that block `block` starts and compares CORR_ONES and
// CORR_ZEROS at s + T_SCHED + 16 with the model's count at s + T_SCHED, which holds
// every flip of that period and none of the next. Flips of a period that a flush
// cut may be missing, so the design may lie below the model by the cut flips.
// Returns the period start, or UINT64_MAX when it was not reached.
uint64_t check_period(Result& r, Bench& b, int64_t block, PeriodCounters& counters) {
  const uint64_t bit = stream_bit(b, block, 0, 0);
  if (!b.run_until([&] { return b.line.has_arrived(bit); }, 16 * kFrame, "period start")) return UINT64_MAX;
  const uint64_t start = b.line.arrival_of_bit(bit);
  const uint64_t t_sched = static_cast<uint64_t>(b.model->config().t_sched);
  if (b.cycle() > start + t_sched) return start;
  b.run(start + t_sched - b.cycle());
  const dsn::Counters c = b.model->counters();
  b.run(start + t_sched + 16 - b.cycle());
  const uint32_t ones = b.read(DSN_REG_CORR_ONES);
  const uint32_t zeros = b.read(DSN_REG_CORR_ZEROS);
  ++counters.periods;
  const bool ones_in = ones <= c.corrected_ones && ones + c.cut_ones >= c.corrected_ones;
  const bool zeros_in = zeros <= c.corrected_zeros && zeros + c.cut_zeros >= c.corrected_zeros;
  if (ones_in && zeros_in) return start;
  ++counters.outside;
  if (counters.reports++ < 4)
    r.fail("CORR_ONES and CORR_ZEROS at period start + T_SCHED + 16 of block %lld (period start cycle %llu) read %u "
           "and %u, model %llu and %llu (%llu and %llu of them in cut periods)",
           static_cast<long long>(block), static_cast<unsigned long long>(start), ones, zeros,
           static_cast<unsigned long long>(c.corrected_ones), static_cast<unsigned long long>(c.corrected_zeros),
           static_cast<unsigned long long>(c.cut_ones), static_cast<unsigned long long>(c.cut_zeros));
  return start;
}

void note_periods(Result& r, const PeriodCounters& counters) {
  r.note("correction counters compared with the model in %llu periods, outside its count in %llu",
         static_cast<unsigned long long>(counters.periods), static_cast<unsigned long long>(counters.outside));
}

// First block whose period has not started yet
int64_t next_block(const Bench& b) {
  int64_t block = static_cast<int64_t>(b.line.words_out() * dsn::kWordBits / (dsn::kBlockSize * dsn::kBlockSize));
  while (b.line.has_arrived(stream_bit(b, block, 0, 0))) ++block;
  return block;
}

// Runs period by period until `frames` more transmit frames are checked
void run_periods(Result& r, Bench& b, uint64_t frames, PeriodCounters& counters) {
  const uint64_t target = b.tx.frames() + frames;
  for (int64_t block = next_block(b); b.tx.frames() < target; ++block)
    if (check_period(r, b, block, counters) == UINT64_MAX) break;
}

// The model's own client words, placed and tallied like the design's, so that a wrong
// word without a flag can be laid to the specified decoding or to the design
struct ModelWords {
  Bench& bench;
  ClientRule rule;
  WordTally tally;
  ModelWords(Result& r, Bench& b) : bench(b), rule(r, b.history, b.line) {
    const dsn::RxConfig& config = b.model->config();
    rule.set_delay(std::max<uint64_t>(config.latency, 1024) + config.d_rx);
    rule.on_word = [this](const ClientOut& out, const PayloadPlace& place) { count_word(bench, tally, out, place); };
    b.on_expected = [this](const ClientOut& out) { rule.seen(out); };
  }
  ~ModelWords() { bench.on_expected = nullptr; }
  ModelWords(const ModelWords&) = delete;
  ModelWords& operator=(const ModelWords&) = delete;
};

// Every client word, flag and per-period count equal to the model, and no wrong word
// without a flag
void finish_exact(Result& r, Bench& b, const WordTally& tally, const ModelWords& model,
                  const PeriodCounters& counters) {
  finish_loop(r, b, false);
  note_tally(r, tally);
  note_periods(r, counters);
  for (const std::string& text : tally.unflagged_examples) r.note("unflagged wrong word: %s", text.c_str());
  r.note("model: %llu client words, %llu with payload errors, %llu unflagged with errors (%llu bits)",
         static_cast<unsigned long long>(model.tally.words), static_cast<unsigned long long>(model.tally.wrong),
         static_cast<unsigned long long>(model.tally.unflagged_wrong),
         static_cast<unsigned long long>(model.tally.unflagged_bits));
  for (const std::string& text : model.tally.unflagged_examples)
    r.note("unflagged wrong word of the model: %s", text.c_str());
  // Where the specified decoding itself leaves wrong words unflagged, only a design that
  // departs from it is held to account here
  r.check(tally.unflagged_wrong <= model.tally.unflagged_wrong, "%llu unflagged wrong words (%llu bits), model %llu",
          static_cast<unsigned long long>(tally.unflagged_wrong), static_cast<unsigned long long>(tally.unflagged_bits),
          static_cast<unsigned long long>(model.tally.unflagged_wrong));
  r.check(b.rx.mismatched() == 0, "%llu client words differ from the model",
          static_cast<unsigned long long>(b.rx.mismatched()));
  r.check(counters.periods > 0, "no period compared");
}

// Powers on with DEC_CFG written before any traffic, RX_MODE.FORCE at staircase
void start_with_dec_cfg(Bench& b, double ber, uint32_t dec_cfg) {
  b.tx_ready = Pattern::never();
  b.power_on();
  b.write(DSN_REG_DEC_CFG, dec_cfg);
  b.read_build();
  b.set_rx_force(kForceStaircase);
  dsn::RxConfig config = b.rx_config();
  config.passes = static_cast<int>(dec_cfg & 0xF);
  config.veto_passes = static_cast<int>(dec_cfg >> 4 & 0xF);
  b.client.set_pattern(Pattern::always());
  b.tx_ready = Pattern::always();
  b.line.set_ber(ber);
  b.start_rx_model(config);
  b.rule.set_warmup_frames(warmup_for(ber));
}

// ---------------------------------------------------------------------------
// VETO_PASSES at or above PASSES

// DEC_CFG 0x44 asks for the veto in all four passes. It reads back as written, and
// the period decodes with the veto in the first two only, so the last passes can
// undo a miscorrection.
void test_veto_passes_cap(Result& r, const RunOptions& o) {
  constexpr uint32_t kDecCfg = 0x44;
  const double ber = 3e-3;
  const uint64_t frames = frames_scaled(o, 122);
  Bench b(r, o, (frames + 60) * kFrame * 2);
  start_with_dec_cfg(b, ber, kDecCfg);
  const uint32_t dec_cfg = b.read(DSN_REG_DEC_CFG);
  r.check(dec_cfg == kDecCfg, "DEC_CFG reads 0x%02x, 0x%02x written", dec_cfg, kDecCfg);
  WordTally tally;
  tally_words(b, tally);
  ModelWords model_words(r, b);
  PeriodCounters counters;
  run_periods(r, b, frames, counters);
  finish_exact(r, b, tally, model_words, counters);
  const dsn::Counters c = b.model->counters();
  r.note("model: %llu crossing vetoes", static_cast<unsigned long long>(c.vetoes_crossing));
  r.check(tally.words > 100 * dsn::kPayloadWords, "only %llu client words", static_cast<unsigned long long>(tally.words));
}

// ---------------------------------------------------------------------------
// A line held inside every other block

// At BER 4.5e-3 the line is held for 2,100 cycles from the middle of every other
// block, so that those blocks complete after their first words depart and are not
// decoded. The decoded blocks between them follow a block that is not decoded and
// give no result, so the failure count never moves and the aligner stays in frame.
// The run stays far below the watchdog's 1,024 frames.
void test_leave_held_line(Result& r, const RunOptions& o) {
  constexpr uint64_t kHold = 2100;
  const int holds = static_cast<int>(std::max<uint64_t>(12, frames_scaled(o, 16)));
  Bench b(r, o, static_cast<uint64_t>(holds + 60) * (kHold + 2 * 2 * kFrame) * 2);
  loop_start(b, 4.5e-3);
  WordTally tally;
  tally_words(b, tally);
  run_frames(b, 40);
  r.check(b.read(DSN_REG_STATUS) & DSN_STATUS_IN_FRAME_MASK, "not in frame before the first hold");
  const dsn::Counters before = b.model->counters();

  int64_t block = static_cast<int64_t>(b.line.words_out() * dsn::kWordBits / (dsn::kBlockSize * dsn::kBlockSize)) + 2;
  uint64_t short_holds = 0;
  for (int hold = 0; hold < holds; ++hold, block += 2) {
    const uint64_t middle = period_start_word(b, block) + 254;
    if (!b.run_until([&] { return b.line.words_out() >= middle; }, 8 * kFrame, "middle of a block")) return;
    const uint64_t stop_word = b.line.words_out();
    b.line_stopped = true;
    b.run(kHold);
    b.line_stopped = false;
    if (!b.run_until([&] { return b.line.words_out() > stop_word; }, 64, "line resumed")) return;
    const uint64_t idle =
        b.line.arrival_of_bit(stop_word * dsn::kWordBits) - b.line.arrival_of_bit((stop_word - 1) * dsn::kWordBits) - 1;
    short_holds += idle < kHold;
  }
  run_frames(b, 12);
  const uint32_t oof_events = b.read(DSN_REG_OOF_EVENTS);
  const uint32_t status = b.read(DSN_REG_STATUS);
  finish_loop(r, b, false);
  note_tally(r, tally);

  const dsn::Counters c = b.model->counters();
  r.note("%d holds of %llu cycles; model from the first hold on: %llu decoded blocks without a result, %llu passes, "
         "%llu failures, %llu OOF entries, %llu watchdog exits; OOF_EVENTS %u, STATUS 0x%02x",
         holds, static_cast<unsigned long long>(kHold),
         static_cast<unsigned long long>(c.decode_no_result - before.decode_no_result),
         static_cast<unsigned long long>(c.decode_passes - before.decode_passes),
         static_cast<unsigned long long>(c.decode_failures - before.decode_failures),
         static_cast<unsigned long long>(c.oof_events), static_cast<unsigned long long>(c.watchdog_exits), oof_events,
         status);
  r.check(short_holds == 0, "%llu holds shorter than %llu cycles", static_cast<unsigned long long>(short_holds),
          static_cast<unsigned long long>(kHold));
  r.check(c.decode_no_result - before.decode_no_result >= static_cast<uint64_t>(holds) - 2,
          "only %llu decoded blocks without a result in the model for %d holds, so the case was not built",
          static_cast<unsigned long long>(c.decode_no_result - before.decode_no_result), holds);
  r.check(c.oof_events == 0 && c.watchdog_exits == 0, "the model went out of frame %llu times",
          static_cast<unsigned long long>(c.oof_events));
  r.check(oof_events == 0, "OOF_EVENTS reads %u, 0 expected", oof_events);
  r.check((status & kLocked) == kLocked, "STATUS 0x%02x at the end, in frame and multiframe lock expected", status);
  r.check(b.rx.mismatched() == 0, "%llu client words differ from the model",
          static_cast<unsigned long long>(b.rx.mismatched()));
}

// ---------------------------------------------------------------------------
// VETO_PASSES above 2 with G_MAX ending the period after pass 3

// Every block from block 8 on carries eight stall patterns of 4 rows and 4 columns,
// one stall row (offset 7) and one stall column (offset 11) in each of the 32
// groups, so that every group of every live set stays nonzero. A pass then counts 128 groups and
// G_MAX ends each period at the start of pass 4. Every fourth block also has five errors of
// a weight-8 codeword in row 158, which pass 1 miscorrects to zero while the block
// is newest. With DEC_CFG 0x34 only passes 1 and 2 are vetoed, so pass 3 of the
// next period undoes the miscorrection.
constexpr int kStallRowOffset = 7;
constexpr int kStallColumnOffset = 11;
constexpr int kMiscorrectedRow = 16 * 9 + 14;
constexpr int kRowErrors[] = {228, 275, 338, 353, 372};
// A block that freezes with every row component zero must come first, or no block
// is ever protected and every word is flagged
constexpr int64_t kFirstStallBlock = 8;

void test_veto_cap_stall(Result& r, const RunOptions& o) {
  constexpr uint32_t kDecCfg = 0x34;
  const uint64_t frames = frames_scaled(o, 100);
  Bench b(r, o, (frames + 60) * kFrame * 2);
  start_with_dec_cfg(b, 0.0, kDecCfg);

  // Line bit flips by receive line word
  std::map<uint64_t, std::vector<int>> flips;
  auto flip = [&](int64_t block, int row, int column) {
    const uint64_t bit = stream_bit(b, block, row, column);
    flips[bit / dsn::kWordBits].push_back(static_cast<int>(bit % dsn::kWordBits));
  };
  const int64_t blocks = static_cast<int64_t>((frames + 60) / 2);
  std::vector<int64_t> miscorrected;
  for (int64_t block = kFirstStallBlock; block < blocks; ++block) {
    for (int group = 0; group < 32; ++group)
      for (int other = group & ~3; other < (group & ~3) + 4; ++other)
        flip(block, 16 * group + kStallRowOffset, 16 * other + kStallColumnOffset);
    if (block >= kFirstStallBlock + 8 && block % 4 == 0 && block + 8 < static_cast<int64_t>(frames / 2)) {
      for (int column : kRowErrors) flip(block, kMiscorrectedRow, column);
      miscorrected.push_back(block);
    }
  }
  uint64_t injected = 0;
  b.line.corrupt = [&](uint64_t word, Word& data) {
    auto it = flips.find(word);
    if (it == flips.end()) return;
    for (int bit : it->second) data.flip_bit(bit);
    injected += it->second.size();
  };

  // Words that hold a bit of a miscorrected row
  std::vector<std::pair<uint64_t, uint64_t>> rows;
  for (int64_t block : miscorrected)
    rows.emplace_back(stream_bit(b, block, kMiscorrectedRow, 0), stream_bit(b, block, kMiscorrectedRow, 477));
  uint64_t row_words = 0, row_words_wrong = 0, row_words_flagged = 0;
  WordTally tally;
  b.rule.on_word = [&](const ClientOut& out, const PayloadPlace& place) {
    count_word(b, tally, out, place);
    for (const auto& row : rows) {
      if (!payload_overlaps(b.line, place, row.first, row.second)) continue;
      ++row_words;
      row_words_wrong += bit_errors(out.data, b.history.word(place.sequence)) != 0;
      row_words_flagged += (out.user & kFlags) != 0;
      break;
    }
  };
  ModelWords model_words(r, b);
  PeriodCounters counters;
  run_periods(r, b, frames, counters);
  finish_exact(r, b, tally, model_words, counters);

  const dsn::Counters c = b.model->counters();
  r.note("%llu line bits flipped, %zu rows miscorrected in pass 1; model: %llu periods ended by G_MAX, %llu crossing "
         "vetoes; %llu words in those rows, %llu wrong, %llu flagged",
         static_cast<unsigned long long>(injected), miscorrected.size(), static_cast<unsigned long long>(c.budget_hits),
         static_cast<unsigned long long>(c.vetoes_crossing), static_cast<unsigned long long>(row_words),
         static_cast<unsigned long long>(row_words_wrong), static_cast<unsigned long long>(row_words_flagged));
  r.check(b.read(DSN_REG_DEC_CFG) == kDecCfg, "DEC_CFG does not read back 0x%02x", kDecCfg);
  r.check(tally.unflagged_wrong == 0, "%llu client words wrong without a flag (%llu bits)",
          static_cast<unsigned long long>(tally.unflagged_wrong), static_cast<unsigned long long>(tally.unflagged_bits));
  r.check(tally.unprotected * 4 < tally.words, "%llu of %llu client words flagged unprotected, so the check of "
          "unflagged words means little", static_cast<unsigned long long>(tally.unprotected),
          static_cast<unsigned long long>(tally.words));
  r.check(model_words.tally.unflagged_wrong == 0, "the model leaves %llu client words wrong without a flag",
          static_cast<unsigned long long>(model_words.tally.unflagged_wrong));
  r.check(c.budget_hits >= frames / 2 - 16, "G_MAX ended only %llu periods, so the stall patterns did not fill the "
          "window", static_cast<unsigned long long>(c.budget_hits));
  r.check(c.vetoes_crossing >= 16 * miscorrected.size(), "only %llu crossing vetoes in the model",
          static_cast<unsigned long long>(c.vetoes_crossing));
  r.check(miscorrected.size() >= 6 && row_words >= miscorrected.size() && row_words_wrong == 0 &&
              row_words_flagged == 0,
          "words of the miscorrected rows: %llu, %llu wrong, %llu flagged (none wrong or flagged expected)",
          static_cast<unsigned long long>(row_words), static_cast<unsigned long long>(row_words_wrong),
          static_cast<unsigned long long>(row_words_flagged));
}

// ---------------------------------------------------------------------------
// Overrun at the operating point

// The line carries noise from the word `from` on until `noise` is cleared. The
// stream keeps its place, so blocks keep their line positions.
struct LineNoise {
  bool on = false;
  uint64_t until = 0;  // receive line word where noise ends, when set
  dsn::Xoshiro256 rng;
  explicit LineNoise(uint64_t seed) : rng(seed) {}
  void attach(Bench& b) {
    b.line.corrupt = [this](uint64_t word, Word& data) {
      if (on || word < until) data = random_word(rng);
    };
  }
};

// Runs until the model has the multiframe lock and returns the lock cycle
uint64_t wait_lock(Bench& b, uint64_t frames) {
  b.run_until([&] { return b.model->status().mf_locked; }, frames * kFrame, "multiframe lock");
  return b.cycle();
}

// After a lock the first periods in which all four sets are live carry the errors
// that built up while the window filled. The far end starts at MFAS `first_mfas`
// (the line carries noise before), and later the lock is lost to noise and
// recovered at BERs below the operating point. No lock may add to OVERRUNS.
void overrun_after_lock(Result& r, const RunOptions& o, int first_mfas, WordTally& tally, PeriodCounters& counters) {
  Bench b(r, o, 260 * kFrame * 2);
  loop_start(b, 4.5e-3);
  b.rule.set_warmup_frames(UINT64_MAX);
  tally_words(b, tally);
  LineNoise noise(o.seed + 313 + first_mfas);
  noise.until = static_cast<uint64_t>(first_mfas) * kFrame;
  noise.attach(b);

  const double relock_ber[] = {4.5e-3, 3.2e-3, 3.5e-3, 3.9e-3};
  for (double ber : relock_ber) {
    b.line.set_ber(ber);
    const uint64_t lock = wait_lock(b, 48);
    const uint32_t before = b.read(DSN_REG_OVERRUNS);
    // Twelve block periods cover the first with all four sets live, about 2,250 cycles on
    uint64_t start = 0;
    for (int64_t block = next_block(b), end = block + 12; block < end; ++block)
      start = check_period(r, b, block, counters);
    const uint32_t after = b.read(DSN_REG_OVERRUNS);
    r.note("far end from MFAS %d, BER %g: multiframe lock in cycle %llu, OVERRUNS %u before and %u up to cycle %llu",
           first_mfas, ber, static_cast<unsigned long long>(lock), before, after,
           static_cast<unsigned long long>(start));
    r.check(after == before, "OVERRUNS goes from %u to %u after the multiframe lock in cycle %llu at BER %g", before,
            after, static_cast<unsigned long long>(lock), ber);

    // Noise until the multiframe lock is lost, which flushes the window
    noise.on = true;
    b.run_until([&] { return !b.model->status().mf_locked; }, 12 * kFrame, "loss of multiframe lock");
    b.run(kFrame);
    noise.on = false;
  }
  b.line.set_ber(4.5e-3);
  wait_lock(b, 16);
  run_periods(r, b, 16, counters);
  finish_loop(r, b, false);
  r.check(b.rx.mismatched() == 0, "far end from MFAS %d: %llu client words differ from the model", first_mfas,
          static_cast<unsigned long long>(b.rx.mismatched()));
  r.check(b.model->counters().flushes >= 5, "model saw %llu flushes, five locks expected",
          static_cast<unsigned long long>(b.model->counters().flushes));
}

void test_overrun_lock_4p5e3(Result& r, const RunOptions& o) {
  WordTally tally;
  PeriodCounters counters;
  for (int mfas : {28, 1}) overrun_after_lock(r, o, mfas, tally, counters);
  note_tally(r, tally);
  note_periods(r, counters);
  for (const std::string& text : tally.unflagged_examples) r.note("unflagged wrong word: %s", text.c_str());
  r.check(tally.unflagged_wrong == 0, "%llu unflagged wrong words (%llu bits)",
          static_cast<unsigned long long>(tally.unflagged_wrong), static_cast<unsigned long long>(tally.unflagged_bits));
}

// Holds the line without valid words just after each of `periods` period starts, so
// that the newest block B_k completes exactly `completion` cycles after the start.
// Periods where B_k is already complete, or would complete later than that without a
// hold, are passed over. Gives the held periods' blocks.
std::vector<int64_t> hold_periods(Result& r, Bench& b, int periods, uint64_t completion) {
  std::vector<int64_t> held;
  std::vector<uint64_t> holds;
  int passed_over = 0;
  for (int64_t block = next_block(b); static_cast<int>(held.size()) < periods; ++block) {
    const uint64_t bit = stream_bit(b, block, 0, 0);
    if (!b.run_until([&] { return b.line.has_arrived(bit); }, 16 * kFrame, "period start")) break;
    const uint64_t start = b.line.arrival_of_bit(bit);

    // B_k is block - 1. Once the hold ends, the words up to its last one follow
    // one a cycle.
    const uint64_t last_bit = stream_bit(b, block - 1, dsn::kBlockSize - 1, dsn::kBlockSize - 1);
    const uint64_t last_word = last_bit / dsn::kWordBits;
    const uint64_t next_word = b.line.words_out();
    const uint64_t unheld = b.cycle() + (last_word - next_word);
    if (last_word < next_word || unheld > start + completion) {
      ++passed_over;
      continue;
    }
    const uint64_t hold = start + completion - unheld;
    b.line_stopped = true;
    b.run(hold);
    b.line_stopped = false;

    b.run_until([&] { return b.line.has_arrived(last_bit); }, 4 * kFrame, "newest block complete");
    const uint64_t complete = b.line.arrival_of_bit(last_bit);
    r.check(complete == start + completion, "block %lld completes %llu cycles after its period start, %llu intended",
            static_cast<long long>(block - 1), static_cast<unsigned long long>(complete - start),
            static_cast<unsigned long long>(completion));
    held.push_back(block);
    holds.push_back(hold);
  }
  if (!holds.empty())
    r.note("%zu periods held from block %lld on, for %llu to %llu cycles, %d passed over", held.size(),
           static_cast<long long>(held.front()),
           static_cast<unsigned long long>(*std::min_element(holds.begin(), holds.end())),
           static_cast<unsigned long long>(*std::max_element(holds.begin(), holds.end())), passed_over);
  return held;
}

// In steady state at the operating point, twelve periods whose newest block
// completes exactly at s + C_WAIT, the latest that keeps set k live. Such a period
// runs one pass fewer, and no overrun may occur.
void test_overrun_c_wait(Result& r, const RunOptions& o) {
  Bench b(r, o, 120 * kFrame * 2);
  loop_start(b, 4.5e-3);
  WordTally tally;
  tally_words(b, tally);
  ModelWords model_words(r, b);
  PeriodCounters counters;
  run_periods(r, b, 40, counters);
  const uint32_t before = b.read(DSN_REG_OVERRUNS);
  const uint64_t c_wait = static_cast<uint64_t>(b.model->config().c_wait);
  hold_periods(r, b, 12, c_wait);
  const uint32_t after = b.read(DSN_REG_OVERRUNS);
  r.note("OVERRUNS %u before the held periods and %u after them", before, after);
  r.check(after == 0, "OVERRUNS reads %u after twelve periods whose newest block completes at s + C_WAIT", after);
  run_periods(r, b, 20, counters);
  finish_exact(r, b, tally, model_words, counters);
}

// ---------------------------------------------------------------------------
// Newest block after C_WAIT

// Twelve periods in a row whose newest block completes two cycles after s + C_WAIT,
// so set k is not live in them and decodes first at d = 1 in the next period.
// Ordinary traffic follows, in whose first period the G_MAX count runs out.
void test_newest_after_c_wait(Result& r, const RunOptions& o) {
  Bench b(r, o, 120 * kFrame * 2);
  loop_start(b, 4.5e-3);
  WordTally tally;
  tally_words(b, tally);
  ModelWords model_words(r, b);
  PeriodCounters counters;
  run_periods(r, b, 40, counters);
  const uint64_t budget_before = b.model->counters().budget_hits;
  const uint64_t c_wait = static_cast<uint64_t>(b.model->config().c_wait);
  hold_periods(r, b, 12, c_wait + 2);
  run_periods(r, b, 20, counters);
  r.note("model: G_MAX reached in %llu periods from the held ones on",
         static_cast<unsigned long long>(b.model->counters().budget_hits - budget_before));
  finish_exact(r, b, tally, model_words, counters);
}

// ---------------------------------------------------------------------------
// Newest block held to s + T

// At the operating point, with DEC_CFG at reset and the default L, twelve periods
// whose newest block completes exactly at s + `completion`. At 65 and 96 set k is
// live and the period runs one pass fewer, at 98 it is not live. The holds stretch
// the periods, so the blocks that arrive then lose their fourth period and leave
// unprotected. No word without a flag may differ from what the far end sent.
void newest_at(Result& r, const RunOptions& o, uint64_t completion) {
  Bench b(r, o, 120 * kFrame * 2);
  loop_start(b, 4.5e-3);
  r.check(b.read(DSN_REG_DEC_CFG) == 0x24, "DEC_CFG reads 0x%02x, reset value 0x24 expected", b.read(DSN_REG_DEC_CFG));
  WordTally tally;
  tally_words(b, tally);
  ModelWords model_words(r, b);
  PeriodCounters counters;
  wait_lock(b, 48);
  run_periods(r, b, 60, counters);
  const uint32_t before = b.read(DSN_REG_OVERRUNS);
  const std::vector<int64_t> held = hold_periods(r, b, 12, completion);
  const uint32_t after = b.read(DSN_REG_OVERRUNS);
  r.note("OVERRUNS %u before the held periods and %u after them", before, after);
  r.check(held.size() == 12, "only %zu periods held", held.size());
  r.check(before == 0 && after == 0, "OVERRUNS reads %u before and %u after twelve periods whose newest block "
          "completes at s + %llu", before, after, static_cast<unsigned long long>(completion));
  run_periods(r, b, 16, counters);
  finish_exact(r, b, tally, model_words, counters);
  r.check(tally.unflagged_wrong == 0, "%llu client words without a flag differ from the far end (%llu bits)",
          static_cast<unsigned long long>(tally.unflagged_wrong), static_cast<unsigned long long>(tally.unflagged_bits));
  r.check(model_words.tally.unflagged_wrong == 0, "the model leaves %llu client words wrong without a flag",
          static_cast<unsigned long long>(model_words.tally.unflagged_wrong));
}

// The same on three more stream seeds, for the long set
void newest_at_more_seeds(Result& r, const RunOptions& o, uint64_t completion) {
  for (uint64_t stream = 1; stream <= 3; ++stream) {
    RunOptions local = o;
    local.seed = o.seed + 100 * stream;
    r.note("stream seed %llu", static_cast<unsigned long long>(local.seed));
    newest_at(r, local, completion);
  }
}

void test_newest_at_s65(Result& r, const RunOptions& o) { newest_at(r, o, 65); }
void test_newest_at_s96(Result& r, const RunOptions& o) { newest_at(r, o, 96); }
void test_newest_at_s98(Result& r, const RunOptions& o) { newest_at(r, o, 98); }
void test_newest_at_s65_more_seeds(Result& r, const RunOptions& o) { newest_at_more_seeds(r, o, 65); }
void test_newest_at_s96_more_seeds(Result& r, const RunOptions& o) { newest_at_more_seeds(r, o, 96); }
void test_newest_at_s98_more_seeds(Result& r, const RunOptions& o) { newest_at_more_seeds(r, o, 98); }

// ---------------------------------------------------------------------------
// Repeated far-end restarts

// The far end restarts at MFAS 0 with a new chain, at the bit position of the old
// frames, where MFAS 30, 13, 10, 7 and 8 of the running chain were due. The receiver
// loses the multiframe lock at the fifth mismatch and locks again two frames later,
// at MFAS 5 every time, so the same block numbers come back after each flush.
void far_end_restarts(Result& r, const RunOptions& o, double ber) {
  const int due[] = {30, 13, 10, 7, 8};
  Bench b(r, o, 160 * kFrame * 4);
  loop_start(b, ber);
  WordTally tally;
  tally_words(b, tally);
  ModelWords model_words(r, b);
  uint64_t chain_first_word = 0;  // transmit line word of frame 0 of the running chain
  uint64_t last_chain_words = 0;  // client words of the last chain that reached the client
  const auto tallied = b.rule.on_word;
  b.rule.on_word = [&](const ClientOut& out, const PayloadPlace& place) {
    tallied(out, place);
    last_chain_words += place.frame_word >= chain_first_word;
  };

  int locked_before = 0;  // restarts that found the receiver in multiframe lock
  for (int mfas : due) {
    b.run_until([&] { return b.tx.line_words() >= chain_first_word + mfas * kFrame; }, 40 * kFrame, "restart point");
    b.tx_ready = Pattern::never();
    locked_before += b.model->status().mf_locked;
    b.run(20);
    b.write(DSN_REG_CTRL, DSN_CTRL_TX_RESET_MASK);
    b.run(8);
    b.tx.datapath_reset();
    b.write(DSN_REG_CTRL, 0);
    b.run(8);
    chain_first_word = b.tx.line_words();
    b.tx_ready = Pattern::always();
  }
  run_frames(b, 30);
  const uint32_t status = b.read(DSN_REG_STATUS);
  const bool locked_after = b.model->status().mf_locked;
  r.check((status & kLocked) == kLocked, "not locked after the last restart: STATUS 0x%02x", status);
  finish_loop(r, b, false);
  note_tally(r, tally);
  for (const std::string& text : tally.unflagged_examples) r.note("unflagged wrong word: %s", text.c_str());
  const dsn::Counters c = b.model->counters();
  r.note("model: %llu flushes, %llu cut periods; locked before %d of the 5 restarts; %llu client words of the "
         "last chain",
         static_cast<unsigned long long>(c.flushes), static_cast<unsigned long long>(c.cut_periods), locked_before,
         static_cast<unsigned long long>(last_chain_words));
  r.check(c.flushes >= 6 && locked_before == 5 && locked_after,
          "model saw %llu flushes, was locked before %d of the 5 restarts and %s at the end",
          static_cast<unsigned long long>(c.flushes), locked_before, locked_after ? "locked" : "not locked");
  r.check(last_chain_words > 20 * dsn::kPayloadWords, "only %llu client words of the last chain",
          static_cast<unsigned long long>(last_chain_words));
  r.note("model: %llu client words, %llu unflagged with errors", static_cast<unsigned long long>(model_words.tally.words),
         static_cast<unsigned long long>(model_words.tally.unflagged_wrong));
  r.check(tally.unflagged_wrong <= model_words.tally.unflagged_wrong, "%llu unflagged wrong words (%llu bits), model %llu",
          static_cast<unsigned long long>(tally.unflagged_wrong), static_cast<unsigned long long>(tally.unflagged_bits),
          static_cast<unsigned long long>(model_words.tally.unflagged_wrong));
  r.check(b.rx.mismatched() == 0, "%llu client words differ from the model",
          static_cast<unsigned long long>(b.rx.mismatched()));
}

void test_far_end_restarts_ber0(Result& r, const RunOptions& o) { far_end_restarts(r, o, 0.0); }

// A far-end restart at MFAS 40 with L = 2,400, at which block 18 freezes by its
// departure time at the start of block 22. The receiver relocks at MFAS 5, in
// mid-block, so block 2 is recorded with tag 2 while block 18 is still departing.
// Block 18 was frozen at the flush and keeps its protection, so every client word
// is held to the model.
void test_far_end_restart_tag_reuse(Result& r, const RunOptions& o) {
  constexpr uint32_t kLatency = 2400;
  constexpr uint64_t kRestartMfas = 40;
  Bench b(r, o, 120 * kFrame * 4);
  b.tx_ready = Pattern::never();
  b.power_on();
  b.set_rx_force(kForceStaircase);
  b.write(DSN_REG_LATENCY, kLatency);
  b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);
  b.write(DSN_REG_CTRL, 0);
  b.run(4);
  b.read_build();
  r.check(b.latency == kLatency, "L in use %u, %u written", b.latency, kLatency);
  b.client.set_pattern(Pattern::always());
  b.tx_ready = Pattern::always();
  b.start_rx_model(b.rx_config());
  b.rule.set_warmup_frames(warmup_for(0.0));
  WordTally tally;
  tally_words(b, tally);

  b.run_until([&] { return b.tx.line_words() >= kRestartMfas * kFrame; }, 60 * kFrame, "restart point");
  b.tx_ready = Pattern::never();
  b.run(20);
  b.write(DSN_REG_CTRL, DSN_CTRL_TX_RESET_MASK);
  b.run(8);
  b.tx.datapath_reset();
  b.write(DSN_REG_CTRL, 0);
  b.run(8);
  b.tx_ready = Pattern::always();
  run_frames(b, 30);

  const uint32_t status = b.read(DSN_REG_STATUS);
  r.check((status & kLocked) == kLocked, "not locked after the restart: STATUS 0x%02x", status);
  finish_loop(r, b, false);
  note_tally(r, tally);
  const dsn::Counters c = b.model->counters();
  r.check(c.flushes >= 1, "the model saw no flush");
  r.check(b.rx.mismatched() == 0, "%llu client words differ from the model",
          static_cast<unsigned long long>(b.rx.mismatched()));
}

void test_far_end_restarts_1p5e3(Result& r, const RunOptions& o) { far_end_restarts(r, o, 1.5e-3); }

// ---------------------------------------------------------------------------
// FRAME_CORR and signal degrade at a steady BER

// FRAME_CORR and STATUS.SD read once a frame time and compared with the model in the
// cycle of each read's setup phase
struct FrameCorrReads {
  std::vector<uint32_t> values;
  std::vector<uint32_t> expected;
  std::vector<bool> degrade;
  uint64_t outside = 0;
  int reports = 0;
};

// Reads in the middle of the frame time that starts with receive frame `frame`, clear
// of the cycles in which a period update shows (s + T_SCHED + 16)
void read_frame_corr(Result& r, Bench& b, uint64_t frame, FrameCorrReads& reads) {
  const uint64_t bit = frame * dsn::kFrameBits;
  b.run_until([&] { return b.line.has_arrived(bit); }, 4 * kFrame, "frame start");
  uint64_t when = b.line.arrival_of_bit(bit) + kFrame / 2;
  const uint64_t shows_after = static_cast<uint64_t>(b.model->config().t_sched) + 16;
  for (int64_t block = next_block(b) - 3; block < next_block(b); ++block) {
    if (block < 0) continue;
    const uint64_t update = b.line.arrival_of_bit(stream_bit(b, block, 0, 0)) + shows_after;
    if (update + 4 >= when && update <= when + 8) when = update + 8;
  }
  b.run(when - std::min(when, b.cycle()));
  const uint64_t cycle = b.cycle();
  const uint32_t expected = b.model->frame_corr(cycle);
  const uint32_t value = b.read(DSN_REG_FRAME_CORR);
  const bool expected_sd = b.model->signal_degrade(b.cycle());
  const bool sd = (b.read(DSN_REG_STATUS) & DSN_STATUS_SD_MASK) != 0;
  reads.values.push_back(value);
  reads.expected.push_back(expected);
  reads.degrade.push_back(sd);
  if (value == expected && sd == expected_sd) return;
  ++reads.outside;
  if (reads.reports++ < 6)
    r.fail("receive frame %llu, cycle %llu: FRAME_CORR reads %u and STATUS.SD %d, model %u and %d",
           static_cast<unsigned long long>(frame), static_cast<unsigned long long>(cycle), value, sd, expected,
           expected_sd);
}

std::string list_values(const std::vector<uint32_t>& values, size_t from, size_t to) {
  std::string text;
  for (size_t i = from; i < std::min(to, values.size()); ++i) text += " " + std::to_string(values[i]);
  return text;
}

// At BER 1.5e-3 a block holds about 390 errors, so FRAME_CORR reads about 195 once the
// decoding has caught up, and stays near it from one frame time to the next. With
// SD_THRESHOLD 40 and SD_FRAMES at its reset value 8, signal degrade rises at the
// eighth degraded frame start, and clears at the eighth good one after the errors stop.
void test_frame_corr_steady(Result& r, const RunOptions& o) {
  constexpr uint32_t kThreshold = 40;
  constexpr uint64_t kNoisyFrames = 60;
  constexpr uint64_t kCleanFrames = 30;
  constexpr uint64_t kCaughtUp = 24;  // frames after the lock, from the model's acquisition transient
  const double ber = 1.5e-3;
  Bench b(r, o, (kNoisyFrames + kCleanFrames + 40) * kFrame * 2);
  b.tx_ready = Pattern::never();
  b.power_on();
  b.write(DSN_REG_SD_THRESHOLD, kThreshold);
  b.read_build();
  b.set_rx_force(kForceStaircase);
  const uint32_t sd_frames = b.read(DSN_REG_SD_FRAMES);
  r.check(sd_frames == 8, "SD_FRAMES reads %u, reset value 8", sd_frames);
  dsn::RxConfig config = b.rx_config();
  config.sd_threshold = kThreshold;
  config.sd_frames = static_cast<int>(sd_frames);
  b.client.set_pattern(Pattern::always());
  b.tx_ready = Pattern::always();
  b.line.set_ber(ber);
  b.start_rx_model(config);
  b.rule.set_warmup_frames(warmup_for(ber));

  FrameCorrReads reads;
  uint64_t frame = 1;
  for (; frame <= kNoisyFrames; ++frame) read_frame_corr(r, b, frame, reads);
  b.line.set_ber(0);
  const uint64_t clean_from = b.line.words_out() / kFrame + 1;
  for (; frame <= kNoisyFrames + kCleanFrames; ++frame) read_frame_corr(r, b, frame, reads);
  const uint32_t irq = b.read(DSN_REG_IRQ_STATUS);
  finish_loop(r, b, false);

  r.note("FRAME_CORR by frame time:%s", list_values(reads.values, 0, reads.values.size()).c_str());
  r.note("model:%s", list_values(reads.expected, 0, reads.expected.size()).c_str());
  std::string degrade;
  for (bool d : reads.degrade) degrade += d ? '1' : '0';
  r.note("STATUS.SD by frame time: %s; errors stop from receive frame %llu", degrade.c_str(),
         static_cast<unsigned long long>(clean_from));
  r.note("%llu of %zu reads differ from the model", static_cast<unsigned long long>(reads.outside),
         reads.values.size());

  // Steady within half of the expected value once the decoding has caught up
  const double expected = ber * dsn::kBlockSize * dsn::kBlockSize / 2;
  uint64_t unsteady = 0;
  for (uint64_t i = kCaughtUp; i + 1 < kNoisyFrames; ++i)
    unsteady += reads.values[i] < 0.5 * expected || reads.values[i] > 1.5 * expected;
  r.check(unsteady == 0, "%llu reads of FRAME_CORR from frame time %llu to %llu lie outside %.0f to %.0f:%s",
          static_cast<unsigned long long>(unsteady), static_cast<unsigned long long>(kCaughtUp + 1),
          static_cast<unsigned long long>(kNoisyFrames - 1), 0.5 * expected, 1.5 * expected,
          list_values(reads.values, kCaughtUp, kNoisyFrames - 1).c_str());
  r.check(reads.degrade[kNoisyFrames - 1], "STATUS.SD is 0 after %llu frame times at BER %g",
          static_cast<unsigned long long>(kNoisyFrames), ber);
  r.check(irq & DSN_IRQ_SD_MASK, "IRQ_STATUS 0x%03x without the signal-degrade bit", irq);
  r.check(!reads.degrade.back() && reads.values.back() == 0,
          "STATUS.SD %d and FRAME_CORR %u %llu frame times after the errors stopped", static_cast<int>(reads.degrade.back()),
          reads.values.back(), static_cast<unsigned long long>(kCleanFrames));
  r.check(b.rx.mismatched() == 0, "%llu client words differ from the model",
          static_cast<unsigned long long>(b.rx.mismatched()));
}

// FRAME_CORR and STATUS.SD read in the cycles around their changes. A period's
// staircase part shows from s + T_SCHED + 16, and a frame start's judgement from a + 9.
// With SD_FRAMES 1 and SD_THRESHOLD near the steady value, signal degrade follows the
// staircase part from one frame start to the next, so many of the reads around a + 9
// see it change. Back-to-back reads take every second cycle, so the first read of a
// window alternates between an even and an odd offset.
void test_frame_corr_cycle(Result& r, const RunOptions& o) {
  constexpr uint32_t kThreshold = 130;  // about half the errors of a block at BER 1e-3
  constexpr uint64_t kCaughtUp = 24;
  constexpr int kPeriods = 16;
  constexpr int kReads = 5;
  const double ber = 1e-3;
  Bench b(r, o, (kCaughtUp + 2 * kPeriods + 40) * kFrame * 2);
  b.tx_ready = Pattern::never();
  b.power_on();
  b.write(DSN_REG_SD_THRESHOLD, kThreshold);
  b.write(DSN_REG_SD_FRAMES, 1);
  b.read_build();
  b.set_rx_force(kForceStaircase);
  dsn::RxConfig config = b.rx_config();
  config.sd_threshold = kThreshold;
  config.sd_frames = 1;
  b.client.set_pattern(Pattern::always());
  b.tx_ready = Pattern::always();
  b.line.set_ber(ber);
  b.start_rx_model(config);
  b.rule.set_warmup_frames(warmup_for(ber));
  run_frames(b, kCaughtUp);

  const uint64_t shows_after = static_cast<uint64_t>(b.model->config().t_sched) + 16;
  int64_t block = next_block(b);
  uint64_t frame = b.line.words_out() / kFrame + 1;
  uint64_t period_start = 0;
  uint64_t frame_start = 0;
  bool have_period = false;
  bool have_frame = false;
  int periods = 0;
  int frames = 0;
  int skipped = 0;
  int period_parity = 0;
  int frame_parity = 0;
  uint64_t sd_expected = 0;
  uint64_t reads = 0;
  uint64_t differ = 0;
  // Changes seen, by the parity of the read offsets. Reads at even offsets test the
  // change cycle itself, reads at odd offsets the cycle before it.
  uint64_t corr_changes[2] = {0, 0};
  uint64_t sd_changes[2] = {0, 0};

  auto read_window = [&](uint64_t first, uint32_t address, uint64_t mark) {
    uint32_t previous = 0;
    for (int i = 0; i < kReads; ++i) {
      b.run(first + 2 * i - std::min(first + 2 * i, b.cycle()));
      // The setup phase is in this cycle, and the model is asked before the read
      // moves its time past it
      const uint64_t cycle = b.cycle();
      const uint32_t expected =
          address == DSN_REG_FRAME_CORR ? b.model->frame_corr(cycle) : b.model->signal_degrade(cycle);
      uint32_t value = b.read(address);
      if (address != DSN_REG_FRAME_CORR) value = (value & DSN_STATUS_SD_MASK) != 0;
      ++reads;
      if (i > 0 && value != previous) ++(address == DSN_REG_FRAME_CORR ? corr_changes : sd_changes)[first + 4 - mark];
      previous = value;
      if (value == expected) continue;
      if (differ++ < 16)
        r.fail("%s reads %u in cycle %llu (%+lld from its change cycle), model %u",
               address == DSN_REG_FRAME_CORR ? "FRAME_CORR" : "STATUS.SD", value,
               static_cast<unsigned long long>(cycle), static_cast<long long>(cycle - mark), expected);
    }
  };

  while (periods < kPeriods) {
    b.run(1);
    if (!have_period && b.line.has_arrived(stream_bit(b, block, 0, 0))) {
      period_start = b.line.arrival_of_bit(stream_bit(b, block, 0, 0));
      have_period = true;
    }
    if (!have_frame && b.line.has_arrived(frame * dsn::kFrameBits)) {
      frame_start = b.line.arrival_of_bit(frame * dsn::kFrameBits);
      have_frame = true;

      // A period spans about two frame times, so STATUS.SD tends to change at frame
      // starts of one parity only. The offsets therefore alternate between the frame
      // starts at which the model changes it, so that both cycles around a + 9 are
      // read at a change.
      const uint64_t mark = frame_start + 9;
      if (b.cycle() + 4 <= mark) {
        frame_parity = static_cast<int>(sd_expected % 2);
        if (b.model->signal_degrade(mark) != b.model->signal_degrade(mark - 1)) ++sd_expected;
      }
    }

    // Staircase part around s + T_SCHED + 16
    if (have_period) {
      const uint64_t mark = period_start + shows_after;
      const uint64_t first = mark - 4 + period_parity;
      if (b.cycle() > first) {
        ++skipped;
      } else if (b.cycle() == first) {
        read_window(first, DSN_REG_FRAME_CORR, mark);
        period_parity ^= 1;
        ++periods;
      }
      if (b.cycle() >= first) {
        ++block;
        have_period = false;
      }
    }

    // Signal degrade around a + 9
    if (have_frame) {
      const uint64_t mark = frame_start + 9;
      const uint64_t first = mark - 4 + frame_parity;
      if (b.cycle() > first) {
        ++skipped;
      } else if (b.cycle() == first) {
        read_window(first, DSN_REG_STATUS, mark);
        ++frames;
      }
      if (b.cycle() >= first) {
        ++frame;
        have_frame = false;
      }
    }
  }
  finish_loop(r, b, false);

  r.note("%d periods and %d frame starts read around their change cycles, %d windows skipped where they met; "
         "%llu reads, %llu differ from the model; FRAME_CORR changed within %llu + %llu windows and STATUS.SD "
         "within %llu + %llu (reads at even + odd offsets)",
         periods, frames, skipped, static_cast<unsigned long long>(reads), static_cast<unsigned long long>(differ),
         static_cast<unsigned long long>(corr_changes[0]), static_cast<unsigned long long>(corr_changes[1]),
         static_cast<unsigned long long>(sd_changes[0]), static_cast<unsigned long long>(sd_changes[1]));
  r.check(frames >= kPeriods, "only %d frame starts read", frames);
  // A window in which nothing changes tests no cycle, so most must see a change, and
  // both the change cycle and the cycle before it must be read at a change
  r.check(corr_changes[0] + corr_changes[1] >= kPeriods / 2, "FRAME_CORR changed within only %llu of %d windows",
          static_cast<unsigned long long>(corr_changes[0] + corr_changes[1]), periods);
  r.check(corr_changes[0] > 0 && corr_changes[1] > 0, "FRAME_CORR changed within %llu windows read at even offsets "
          "and %llu at odd ones", static_cast<unsigned long long>(corr_changes[0]),
          static_cast<unsigned long long>(corr_changes[1]));
  r.check(sd_changes[0] > 0 && sd_changes[1] > 0, "STATUS.SD changed within %llu windows read at even offsets and "
          "%llu at odd ones", static_cast<unsigned long long>(sd_changes[0]),
          static_cast<unsigned long long>(sd_changes[1]));
  r.check(b.rx.mismatched() == 0, "%llu client words differ from the model",
          static_cast<unsigned long long>(b.rx.mismatched()));
}

// The RS part of FRAME_CORR read around a + 9 on an RS far end at BER 1e-3, where the
// staircase part stays 0. The hand-off of a row's corrections is the design's, anywhere
// from the arrival of its last word to the first departure, so each value is held to
// the rule that it changes only at a + 9, and the sum over a run of frame times to the
// model's corrections of the rows that can have been handed off in it. A departure
// comes L cycles after the arrival, and ten frame times cover L.
void test_frame_corr_rs_cycle(Result& r, const RunOptions& o) {
  constexpr int kFrames = 40;
  constexpr int kLag = 10;
  constexpr int kReads = 5;
  Bench b(r, o, (kFrames + 60) * kFrame * 4);
  cold_start(b, Mode::kRs, kForceRs, 1e-3);
  run_frames(b, 12);
  r.check(b.latency <= kLag * kFrame, "LATENCY.L %u is longer than %d frame times", b.latency, kLag);

  std::vector<uint64_t> model_total;  // RS corrections of the model at each frame start
  std::vector<uint32_t> shown;        // FRAME_CORR from a + 9
  uint64_t frame = b.line.words_out() / kFrame + 1;
  int unsteady = 0;
  for (int i = 0; i < kFrames; ++i, ++frame) {
    const uint64_t bit = frame * dsn::kFrameBits;
    if (!b.run_until([&] { return b.line.has_arrived(bit); }, 4 * kFrame, "frame start")) return;
    const uint64_t start = b.line.arrival_of_bit(bit);
    const dsn::Counters c = b.model->counters();
    model_total.push_back(c.corrected_ones + c.corrected_zeros);
    const uint64_t first = start + 5 + (i & 1);
    uint32_t before = UINT32_MAX;
    uint32_t after = UINT32_MAX;
    for (int k = 0; k < kReads; ++k) {
      b.run(first + 2 * k - std::min(first + 2 * k, b.cycle()));
      const uint64_t cycle = b.cycle();
      const uint32_t value = b.read(DSN_REG_FRAME_CORR);
      uint32_t& kept = cycle < start + 9 ? before : after;
      if (kept != UINT32_MAX && kept != value && unsteady++ < 6)
        r.fail("FRAME_CORR changes from %u to %u in cycle %llu, %+lld from a + 9 of the frame start in cycle %llu",
               kept, value, static_cast<unsigned long long>(cycle), static_cast<long long>(cycle - start - 9),
               static_cast<unsigned long long>(start));
      kept = value;
    }
    shown.push_back(after);
  }
  finish_loop(r, b, false);

  // Frame times kLag to kFrames - 1 end at frame starts kLag to kFrames - 1
  uint64_t sum = 0;
  for (int i = kLag + 1; i < kFrames; ++i) sum += shown[i];
  const uint64_t low = model_total[kFrames - 1 - kLag] - model_total[kLag];
  const uint64_t high = model_total[kFrames - 1] - model_total[0];
  std::string values;
  for (uint32_t v : shown) values += " " + std::to_string(v);
  r.note("FRAME_CORR from a + 9:%s", values.c_str());
  r.note("sum over frame times %d to %d: %llu, model bounds %llu to %llu", kLag + 1, kFrames - 1,
         static_cast<unsigned long long>(sum), static_cast<unsigned long long>(low),
         static_cast<unsigned long long>(high));
  r.check(sum >= low && sum <= high, "FRAME_CORR sums to %llu over %d frame times, model bounds %llu to %llu",
          static_cast<unsigned long long>(sum), kFrames - 1 - kLag, static_cast<unsigned long long>(low),
          static_cast<unsigned long long>(high));
  r.check(low > 0, "the model corrected nothing in RS mode at BER 1e-3");
  r.check(b.rx.mismatched() == 0, "%llu client words differ from the model",
          static_cast<unsigned long long>(b.rx.mismatched()));
}

// ---------------------------------------------------------------------------
// RS mode in a build without the RS codec

// RX_MODE.FORCE 3 on a clean staircase far end. The mode is known from the frame that
// completes the lock, no row is decoded, and every client word leaves flagged unprotected
// in RS mode. A build with the codec would find every codeword of these frames
// uncorrectable and leave the position after four frames, so a receiver that stays in
// frame shows that the frames give the aligner no result.
void test_rx_rs_without_codec(Result& r, const RunOptions& o) {
  constexpr uint64_t kFrames = 24;
  Bench b(r, o, (kFrames + 30) * kFrame * 4);
  b.tx_ready = Pattern::never();
  b.power_on();
  b.read_build();
  if (b.rs_built) throw Skip{"the RS codec is in this build (BUILD bit 0 is 1)"};
  b.set_rx_force(kForceRs);
  b.client.set_pattern(Pattern::always());
  b.tx_ready = Pattern::always();
  b.start_rx_model(b.rx_config());
  WordTally tally;
  tally_words(b, tally);

  // Lock, then one status read a frame
  if (!b.run_until([&] { return (b.read(DSN_REG_STATUS) & kLocked) == kLocked; }, 8 * kFrame, "receive lock"))
    return;
  uint32_t mode = b.read(DSN_REG_RX_MODE);
  r.check(mode == (kForceRs | DSN_RX_MODE_CURRENT_MASK), "RX_MODE reads 0x%03x after the lock, 0x%03x expected", mode,
          kForceRs | DSN_RX_MODE_CURRENT_MASK);
  int dropped = 0;
  for (uint64_t frame = 0; frame < kFrames; ++frame) {
    run_frames(b, 1);
    dropped += (b.read(DSN_REG_STATUS) & kLocked) != kLocked;
  }
  mode = b.read(DSN_REG_RX_MODE);
  const uint32_t oof = b.read(DSN_REG_OOF_EVENTS);
  const dsn::Counters counters = b.model->counters();
  finish_loop(r, b, false);
  note_tally(r, tally);

  r.check(dropped == 0, "STATUS left frame or multiframe lock in %d of %llu frame times", dropped,
          static_cast<unsigned long long>(kFrames));
  r.check(oof == 0, "OOF_EVENTS reads %u, 0 expected", oof);
  r.check(mode == (kForceRs | DSN_RX_MODE_CURRENT_MASK), "RX_MODE reads 0x%03x at the end", mode);
  r.check(counters.decode_failures == 0 && counters.decode_passes == 0,
          "the model counted %llu failed and %llu passed frames",
          static_cast<unsigned long long>(counters.decode_failures),
          static_cast<unsigned long long>(counters.decode_passes));
  r.check(tally.words >= (kFrames - 4) * dsn::kPayloadWords, "only %llu client words",
          static_cast<unsigned long long>(tally.words));
  r.check(tally.unprotected == tally.words && tally.rs_words == tally.words,
          "of %llu client words %llu flagged unprotected and %llu in RS mode, all expected",
          static_cast<unsigned long long>(tally.words), static_cast<unsigned long long>(tally.unprotected),
          static_cast<unsigned long long>(tally.rs_words));
  r.check(tally.wrong == 0, "%llu client words differ from the far end's data on a clean line",
          static_cast<unsigned long long>(tally.wrong));
  r.check(b.rx.mismatched() == 0, "%llu client words differ from the model",
          static_cast<unsigned long long>(b.rx.mismatched()));
}

}  // namespace

const std::vector<TestCase>& rx_test_cases() {
  static const std::vector<TestCase> cases = {
      {"lock_cold_staircase", test_lock_cold_staircase, Set::kCi},
      {"lock_cold_rs", test_lock_cold_rs, Set::kCi},
      {"lof_half_decoded_window", test_lof_half_decoded_window, Set::kCi},
      {"row_flags_gapped", test_row_flags_gapped, Set::kCi},
      {"row_flags_gapped_l3561", test_row_flags_gapped_l3561, Set::kCi},
      {"line_stop_short", test_line_stop_short, Set::kCi},
      {"line_stop_at_t_stop", test_line_stop_at_t_stop, Set::kCi},
      {"line_stop_below_t_stop", test_line_stop_below_t_stop, Set::kCi},
      {"line_stop_after_freeze", test_line_stop_after_freeze, Set::kCi},
      {"mode_switch_start", test_mode_switch_start, Set::kCi},
      {"mode_switch_middle", test_mode_switch_middle, Set::kCiFull},
      {"mode_switch_last", test_mode_switch_last, Set::kCiFull},
      {"rs_8_errors", test_rs_8_errors, Set::kCi},
      {"post_fec_4.5e-3", test_post_fec_4p5e3, Set::kCiFull},
      {"corr_counts_directed", test_corr_counts_directed, Set::kCi},
      {"early_departure_edge_3840", test_early_departure_edge_3840, Set::kCi},
      {"early_departure_edge_3841", test_early_departure_edge_3841, Set::kCi},
      {"lof_half_decoded_window_seed41", test_lof_half_decoded_window_seed41, Set::kLong},
      {"rs_flush_last_row", test_rs_flush_last_row, Set::kCiFull},
      {"dec_cfg_write_offsets", test_dec_cfg_write_offsets, Set::kCiFull},
      {"veto_passes_cap", test_veto_passes_cap, Set::kCiFull},
      {"veto_cap_stall", test_veto_cap_stall, Set::kCiFull},
      {"leave_held_line", test_leave_held_line, Set::kCiFull},
      {"overrun_lock_4.5e-3", test_overrun_lock_4p5e3, Set::kLong},
      {"overrun_c_wait", test_overrun_c_wait, Set::kCiFull},
      {"newest_after_c_wait", test_newest_after_c_wait, Set::kCiFull},
      {"newest_at_s65", test_newest_at_s65, Set::kCiFull},
      {"newest_at_s96", test_newest_at_s96, Set::kCiFull},
      {"newest_at_s98", test_newest_at_s98, Set::kCiFull},
      {"newest_at_s65_more_seeds", test_newest_at_s65_more_seeds, Set::kLong},
      {"newest_at_s96_more_seeds", test_newest_at_s96_more_seeds, Set::kLong},
      {"newest_at_s98_more_seeds", test_newest_at_s98_more_seeds, Set::kLong},
      {"far_end_restarts_ber0", test_far_end_restarts_ber0, Set::kCiLite},
      {"far_end_restart_tag_reuse", test_far_end_restart_tag_reuse, Set::kCiFull},
      {"far_end_restarts_1.5e-3", test_far_end_restarts_1p5e3, Set::kCiFull},
      {"frame_corr_steady", test_frame_corr_steady, Set::kCiFull},
      {"frame_corr_cycle", test_frame_corr_cycle, Set::kCiFull},
      {"rx_rs_without_codec", test_rx_rs_without_codec, Set::kCiLite},
      {"frame_corr_rs_cycle", test_frame_corr_rs_cycle, Set::kCiFull},
  };
  return cases;
}

}  // namespace tb
