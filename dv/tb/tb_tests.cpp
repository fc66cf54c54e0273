// Top-level test cases
#include "tb_tests.h"
#include "tb_test_util.h"

#include <cmath>
#include <cstdio>
#include <map>

namespace tb {



uint64_t frames_scaled(const RunOptions& options, uint64_t frames) {
  return static_cast<uint64_t>(std::ceil(frames * options.scale));
}

Pattern client_pattern(double rate, uint64_t seed) {
  if (rate >= 1.0) return Pattern::always();
  if (rate <= 0.0) return Pattern::never();
  return Pattern::random(rate, seed);
}

void start(Bench& b, const Setup& s) {
  b.tx_ready = Pattern::never();
  b.power_on();
  b.read_build();
  b.set_rx_force(s.rx_force);
  b.client.set_pattern(client_pattern(s.client_rate, b.options.seed + 101));
  b.tx_ready = s.tx_ready;
  b.line.set_pattern(s.rx_line);
  b.line.set_ber(s.ber);
  b.line.set_offset(s.offset);
  if (s.model) b.start_rx_model(b.rx_config());
}

// Runs until `count` more transmit frames have been checked
void run_frames(Bench& b, uint64_t count) {
  const uint64_t target = b.tx.frames() + count;
  b.run_until([&] { return b.tx.frames() >= target; }, (count + 4) * kFrame * 8, "transmit frames");
}

void stop_tx_at_frame_boundary(Bench& b) {
  b.run_until([&] { return b.tx.line_words() % kFrame == 0 && b.tx.line_words() > 0; }, 64 * kFrame,
              "frame boundary on the transmit line");
  b.tx_ready = Pattern::never();
}

// Bounds on TX_FILL for a transmitter that has had no client data since reset, so every
// payload word is fill. The framer may have placed any word up to 32 ahead of those the
// DSP took, and a payload word that straddles line words may be counted at either end.
struct FillBounds {
  uint64_t low = 0;
  uint64_t high = 0;
};

FillBounds fill_bounds_no_client(uint64_t taken) {
  auto line_word = [](int payload_byte) {
    const int row = payload_byte / (dsn::kInfoBytes - dsn::kOhBytes);
    const int column = dsn::kOhBytes + payload_byte % (dsn::kInfoBytes - dsn::kOhBytes);
    return static_cast<uint64_t>((row * dsn::kRowBytes + column) / dsn::kWordBytes);
  };
  const uint64_t reach = taken + 32;
  FillBounds bounds;
  for (uint64_t frame = 0; frame * kFrame <= reach; ++frame) {
    for (int word = 0; word < dsn::kPayloadWords; ++word) {
      const uint64_t first = frame * kFrame + line_word(word * dsn::kWordBytes);
      const uint64_t last = frame * kFrame + line_word(word * dsn::kWordBytes + dsn::kWordBytes - 1);
      if (last < taken) ++bounds.low;
      if (first <= reach) ++bounds.high;
    }
  }
  return bounds;
}

// Acquisition transient, from the model: errors die out within 6 delivered frames up to
// BER 1e-3 and within about 27 at 4.5e-3
uint64_t warmup_for(double ber) { return ber > 2e-3 ? 32 : 8; }

void check_clean(Result& r, Bench& b) {
  r.note("payload bit errors: %llu in the warm-up, %llu in the last five blocks, %llu between in %llu words "
         "(%llu in unflagged words); %llu flagged words between, %llu of them with no payload error in their rows",
         static_cast<unsigned long long>(b.rule.warmup_bit_errors()),
         static_cast<unsigned long long>(b.rule.tail_bit_errors()),
         static_cast<unsigned long long>(b.rule.steady_bit_errors()),
         static_cast<unsigned long long>(b.rule.steady_words()),
         static_cast<unsigned long long>(b.rule.unflagged_bit_errors()),
         static_cast<unsigned long long>(b.rule.flagged_words()),
         static_cast<unsigned long long>(b.rule.flagged_without_residual()));
  r.check(b.rule.steady_words() > 0, "no client word after the warm-up");
  r.check(b.rule.steady_bit_errors() == 0, "%llu payload bit errors after the warm-up and before the tail",
          static_cast<unsigned long long>(b.rule.steady_bit_errors()));
  r.check(b.rule.flagged_without_residual() == 0, "%llu flagged words with no payload error in their rows",
          static_cast<unsigned long long>(b.rule.flagged_without_residual()));
}

void print_rx_summary(Result& r, Bench& b) {
  r.note("rx: %llu words matched the model, %llu differed, %llu frames, flags uncorrectable %llu unprotected %llu rs %llu; "
         "latency rule checked %llu words (min %llu, max %llu cycles); %llu line bits flipped; "
         "payload bit errors %llu (%llu in protected words)",
         static_cast<unsigned long long>(b.rx.matched()), static_cast<unsigned long long>(b.rx.mismatched()),
         static_cast<unsigned long long>(b.rx.frames()),
         static_cast<unsigned long long>(b.rx.flagged(0)), static_cast<unsigned long long>(b.rx.flagged(1)),
         static_cast<unsigned long long>(b.rx.flagged(2)),
         static_cast<unsigned long long>(b.rule.latency_checked()),
         static_cast<unsigned long long>(b.rule.latency_checked() ? b.rule.min_latency() : 0),
         static_cast<unsigned long long>(b.rule.max_latency()),
         static_cast<unsigned long long>(b.line.bits_flipped()),
         static_cast<unsigned long long>(b.rule.payload_bit_errors()),
         static_cast<unsigned long long>(b.rule.protected_bit_errors()));
}

// Counters against the model once the window has drained
void check_counters(Result& r, Bench& b) {
  if (!b.model) return;
  const dsn::Counters c = b.model->counters();
  const struct {
    const char* name;
    uint32_t address;
    uint64_t expected;
    uint64_t cut;  // flips of periods that a flush cut, which the design may lack
  } counters[] = {
      {"CORR_ONES", DSN_REG_CORR_ONES, c.corrected_ones, c.cut_ones},
      {"CORR_ZEROS", DSN_REG_CORR_ZEROS, c.corrected_zeros, c.cut_zeros},
      {"UNCORR_ROWS", DSN_REG_UNCORR_ROWS, c.uncorrectable_rows, 0},
      {"UNCORR_CW", DSN_REG_UNCORR_CW, c.uncorrectable_codewords, 0},
      {"EARLY_DEP", DSN_REG_EARLY_DEP, c.early_departures, 0},
      {"OOF_EVENTS", DSN_REG_OOF_EVENTS, c.oof_events, 0},
  };
  const dsn::Counters& before = b.counters_before;
  const uint64_t earlier[] = {before.corrected_ones,          before.corrected_zeros, before.uncorrectable_rows,
                              before.uncorrectable_codewords, before.early_departures, before.oof_events};
  int index = 0;
  for (const auto& counter : counters) {
    const uint32_t seen = b.read(counter.address);
    const uint64_t expected = std::min<uint64_t>(counter.expected - counter.cut, 0xFFFFFFFFu);
    // Across a receive reset the count of the period it cut is not defined, so the
    // counter lies between the new model's count and that plus the old model's
    const uint64_t high = std::min<uint64_t>(counter.expected + earlier[index++], 0xFFFFFFFFu);
    r.check(seen >= expected && seen <= high, "%s reads %u, model %llu to %llu", counter.name, seen,
            static_cast<unsigned long long>(expected), static_cast<unsigned long long>(high));
  }
  r.check(b.read(DSN_REG_OVERRUNS) == 0, "OVERRUNS is not zero");
}

uint64_t stream_bit(const Bench& b, int64_t block, int row, int column) {
  return block_bit(b.line, block, row, column);
}

// Receive line word that starts period `block`
uint64_t period_start_word(const Bench& b, int64_t block) { return stream_bit(b, block, 0, 0) / dsn::kWordBits; }

// Period lengths seen on the receive line, in cycles between period starts
std::map<uint64_t, int> period_lengths(const Bench& b) {
  std::map<uint64_t, int> lengths;
  for (int64_t block = 1;; ++block) {
    const uint64_t next = period_start_word(b, block + 1);
    if (next >= b.line.words_out()) break;
    const uint64_t bit = period_start_word(b, block) * dsn::kWordBits;
    ++lengths[b.line.arrival_of_bit(next * dsn::kWordBits) - b.line.arrival_of_bit(bit)];
  }
  return lengths;
}

void loop_start(Bench& b, double ber, const Pattern& line, uint32_t rx_force) {
  Setup s;
  s.ber = ber;
  s.rx_line = line;
  s.rx_force = rx_force;
  start(b, s);
  b.rule.set_warmup_frames(warmup_for(ber));
}

void finish_loop(Result& r, Bench& b, bool require_clean) {
  b.drain();
  print_rx_summary(r, b);
  check_counters(r, b);
  r.check(b.rx.matched() > 0, "no client word compared");
  if (require_clean) check_clean(r, b);
}

void require_rs(const Bench& b) {
  if (!b.rs_built) throw Skip{"the RS codec is not in this build (BUILD bit 0 is 0)"};
}

// Writes TX_MODE in the middle of the frame with MFAS `frame` of the next multiframe it can
void write_mode_at(Bench& b, int frame, uint32_t mode) {
  b.run_until(
      [&] {
        const auto& log = b.tx.frame_log();
        return !log.empty() && (log.size() % dsn::kMfFrames) == static_cast<size_t>(frame) &&
               b.tx.line_words() % kFrame == kFrame / 2;
      },
      2 * kMultiframe, "multiframe position");
  b.write(DSN_REG_TX_MODE, mode);
  b.tx.set_mode_register(mode ? Mode::kRs : Mode::kStaircase);
}

namespace {

// ---------------------------------------------------------------------------
// 1. Transmit

void tx_common(Result& r, const RunOptions& o, const Setup& s, uint64_t frames) {
  Bench b(r, o, (frames + 40) * kFrame * 6);
  b.feed_rx_line = false;
  Setup setup = s;
  setup.model = false;
  start(b, setup);
  run_frames(b, frames);

  // Fill the FIFO, stop at a frame boundary, and compare the fill counter
  b.client.set_pattern(Pattern::always());
  run_frames(b, 4);
  stop_tx_at_frame_boundary(b);
  b.run(32);
  const uint32_t fill = b.read(DSN_REG_TX_FILL);
  r.check(fill == b.tx.fill_words(), "TX_FILL reads %u, fill words on the line %llu", fill,
          static_cast<unsigned long long>(b.tx.fill_words()));
  r.check(b.tx.frames() >= frames, "only %llu frames checked", static_cast<unsigned long long>(b.tx.frames()));
  r.note("tx: %llu frames bit-exact checks, %llu payload words, %llu fill words, %llu full-frame rule checks",
         static_cast<unsigned long long>(b.tx.frames()), static_cast<unsigned long long>(b.tx.payload_words()),
         static_cast<unsigned long long>(b.tx.fill_words()),
         static_cast<unsigned long long>(b.tx.full_rule_checks()));
}

void test_tx_full_rate(Result& r, const RunOptions& o) {
  Setup s;
  tx_common(r, o, s, frames_scaled(o, 12));
}

void test_tx_backpressure(Result& r, const RunOptions& o) {
  Setup s;
  s.client_rate = 0.85;
  s.tx_ready = Pattern::random(0.6, o.seed + 7);
  tx_common(r, o, s, frames_scaled(o, 12));
}

void test_tx_underrun(Result& r, const RunOptions& o) {
  const uint64_t frames = frames_scaled(o, 10);
  Bench b(r, o, (frames + 40) * kFrame * 6);
  b.feed_rx_line = false;
  Setup s;
  s.client_rate = 0.0;
  s.model = false;
  s.tx_ready = Pattern::periodic(3, 4);
  start(b, s);
  run_frames(b, 3);
  b.client.set_pattern(Pattern::always());
  run_frames(b, 3);
  b.client.set_pattern(Pattern::random(0.3, o.seed + 3));
  run_frames(b, frames - 6);
  b.client.set_pattern(Pattern::always());
  run_frames(b, 4);
  stop_tx_at_frame_boundary(b);
  b.run(32);
  const uint32_t fill = b.read(DSN_REG_TX_FILL);
  r.check(fill == b.tx.fill_words(), "TX_FILL reads %u, fill words on the line %llu", fill,
          static_cast<unsigned long long>(b.tx.fill_words()));
  r.check(b.tx.fill_words() >= 3 * dsn::kPayloadWords, "underrun frames missing: %llu fill words",
          static_cast<unsigned long long>(b.tx.fill_words()));
  r.check((b.read(DSN_REG_IRQ_STATUS) & DSN_IRQ_TX_FILL_MASK) != 0, "IRQ_STATUS.TX_FILL not set after fill words");
  r.note("tx: %llu frames, %llu payload words, %llu fill words", static_cast<unsigned long long>(b.tx.frames()),
         static_cast<unsigned long long>(b.tx.payload_words()), static_cast<unsigned long long>(b.tx.fill_words()));
}

// ---------------------------------------------------------------------------
// 2. Loopback through the channel

struct LoopResult {
  uint64_t payload_bits = 0;
};

LoopResult loopback(Result& r, const RunOptions& o, double ber, const Pattern& line, uint64_t frames,
                    bool require_clean, uint32_t latency = 0) {
  Bench b(r, o, (frames + 60) * kFrame * 4);
  Setup s;
  s.ber = ber;
  s.rx_line = line;
  b.tx_ready = Pattern::never();
  b.power_on();
  b.set_rx_force(2);
  if (latency) {
    b.write(DSN_REG_LATENCY, latency);
    b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);
    b.write(DSN_REG_CTRL, 0);
    b.run(4);
  }
  b.read_build();
  b.client.set_pattern(Pattern::always());
  b.tx_ready = Pattern::always();
  b.line.set_pattern(line);
  b.line.set_ber(ber);
  b.start_rx_model(b.rx_config());
  b.rule.set_warmup_frames(warmup_for(ber));

  run_frames(b, frames);
  const std::map<uint64_t, int> lengths = period_lengths(b);
  b.drain();
  print_rx_summary(r, b);
  check_counters(r, b);
  std::string text;
  for (const auto& length : lengths) text += " " + std::to_string(length.first) + " x" + std::to_string(length.second);
  r.note("period lengths in cycles:%s", text.c_str());
  if (line.describe() == "every cycle") {
    // Word boundaries make some periods 509 cycles long as well. The short period comes
    // once in 32 blocks, first after block 32.
    const bool short_due = period_start_word(b, 34) < b.line.words_out();
    r.check(lengths.count(508) && (!short_due || lengths.count(504)) && lengths.begin()->first >= 504 &&
                lengths.rbegin()->first <= 509,
            "periods at one word a cycle are not 504 and 508 cycles long, within 504 to 509:%s", text.c_str());
  }

  const uint64_t delivered_min = frames > 16 ? (frames - 16) * dsn::kPayloadWords : 1;
  r.check(b.rx.matched() >= delivered_min, "only %llu client words compared, expected at least %llu",
          static_cast<unsigned long long>(b.rx.matched()), static_cast<unsigned long long>(delivered_min));
  r.check(b.rule.latency_checked() >= delivered_min / 2, "latency rule checked only %llu words",
          static_cast<unsigned long long>(b.rule.latency_checked()));
  if (require_clean) check_clean(r, b);
  LoopResult result;
  result.payload_bits = b.rule.steady_words() * dsn::kWordBits;
  r.note("%.4g payload bits after the warm-up, line valid %s", static_cast<double>(result.payload_bits),
         line.describe().c_str());
  return result;
}

void test_loop_ber0_full(Result& r, const RunOptions& o) {
  loopback(r, o, 0.0, Pattern::always(), frames_scaled(o, 30), true);
}

void test_loop_ber0_gapped(Result& r, const RunOptions& o) {
  loopback(r, o, 0.0, Pattern::periodic(2, 3), frames_scaled(o, 24), true);
}

void test_loop_ber0_random_gaps(Result& r, const RunOptions& o) {
  loopback(r, o, 0.0, Pattern::random(0.8, o.seed + 5), frames_scaled(o, 24), true);
}

void test_loop_ber1e4_full(Result& r, const RunOptions& o) {
  loopback(r, o, 1e-4, Pattern::always(), frames_scaled(o, 30), true);
}

void test_loop_ber1e4_gapped(Result& r, const RunOptions& o) {
  loopback(r, o, 1e-4, Pattern::periodic(2, 3), frames_scaled(o, 24), false);
}

void test_loop_ber1e3_full(Result& r, const RunOptions& o) {
  loopback(r, o, 1e-3, Pattern::always(), frames_scaled(o, 30), true);
}

// L = 3561 keeps four decode periods at two valid words in three
void test_loop_ber1e3_gapped(Result& r, const RunOptions& o) {
  loopback(r, o, 1e-3, Pattern::periodic(2, 3), frames_scaled(o, 30), true, 3561);
}

// Long enough to pass block 32, so a 504-cycle period is in it
void test_loop_ber4p5e3_full(Result& r, const RunOptions& o) {
  loopback(r, o, 4.5e-3, Pattern::always(), frames_scaled(o, 72), true);
}

void test_loop_ber4p5e3_gapped(Result& r, const RunOptions& o) {
  loopback(r, o, 4.5e-3, Pattern::periodic(2, 3), frames_scaled(o, 60), true, 3561);
}

void test_long_operating_point(Result& r, const RunOptions& o) {
  const LoopResult result = loopback(r, o, 4.5e-3, Pattern::always(), frames_scaled(o, 900), true);
  r.check(result.payload_bits >= 100000000ull, "operating point run covered %.4g payload bits, below 1e8",
          static_cast<double>(result.payload_bits));
}

// A stream of make model-ber-streams through the design. The channel takes the stream's
// named seed from the first transmit word on, so the line errors are those of the model
// run, and the run has its length: 5e7 payload bits after 60 delivered frames, 24 frames
// of margin and 12 more before the line stops.
void operating_point_stream(Result& r, const RunOptions& o, const std::string& stream) {
  constexpr double kBer = 4.5e-3;
  constexpr uint64_t kWarmup = 60;
  constexpr uint64_t kBits = 50000000;
  const uint64_t frames = (kBits + 237 * 512) / (dsn::kPayloadWords * dsn::kWordBits) + kWarmup + 24 + 12;
  Bench b(r, o, (frames + 60) * kFrame * 4);
  b.tx_ready = Pattern::never();
  b.power_on();
  b.set_rx_force(2);
  b.read_build();
  b.client.set_pattern(Pattern::always());
  b.tx_ready = Pattern::always();
  b.line.set_channel_seed(dsn::named_seed(stream + "/channel"));
  b.line.set_ber(kBer);
  b.start_rx_model(b.rx_config());
  b.rule.set_warmup_frames(kWarmup);

  // Wrong payload words after the warm-up, for the report
  std::vector<std::string> wrong_words;
  uint64_t frame_starts = 0;
  b.rule.on_word = [&](const ClientOut& out, const PayloadPlace& place) {
    frame_starts += (out.user & dsn::kUserFrameStart) != 0;
    const int errors = bit_errors(out.data, b.history.word(place.sequence));
    if (!errors || frame_starts <= kWarmup || b.rule.in_tail(place) || wrong_words.size() >= 8) return;
    char text[160];
    std::snprintf(text, sizeof text, "delivered frame %llu, transmit frame %llu payload word %d, tuser 0x%x, %d bits",
                  static_cast<unsigned long long>(frame_starts),
                  static_cast<unsigned long long>(place.frame_word / kFrame), place.index, out.user, errors);
    wrong_words.emplace_back(text);
  };

  run_frames(b, frames);
  b.drain();
  print_rx_summary(r, b);
  check_counters(r, b);

  // The replay holds only if transmit frame 0 starts the receive stream
  const auto& log = b.tx.frame_log();
  r.check(!log.empty() && log.front().first_word == 0 && log.front().mfas == 0,
          "the first transmit frame is not line word 0 with MFAS 0, so the line errors differ from the model run");
  const uint64_t payload_bits = b.rule.steady_words() * dsn::kWordBits;
  r.note("stream %s: %llu payload bits after %llu delivered frames", stream.c_str(),
         static_cast<unsigned long long>(payload_bits), static_cast<unsigned long long>(kWarmup));
  for (const std::string& text : wrong_words) r.note("payload error after the warm-up: %s", text.c_str());
  r.check(b.rx.mismatched() == 0, "%llu client words differ from the model",
          static_cast<unsigned long long>(b.rx.mismatched()));
  check_clean(r, b);
  r.check(payload_bits >= kBits, "%llu payload bits after the warm-up, below %llu",
          static_cast<unsigned long long>(payload_bits), static_cast<unsigned long long>(kBits));
}

// At G_MAX 320 the model leaves two wrong payload words in a flagged row, and none at 384
void test_operating_point_stream_s30(Result& r, const RunOptions& o) { operating_point_stream(r, o, "s30"); }

// Wrong payload words that the model leaves in flagged rows at both G_MAX values. At 384
// the group count never ends a period early in this stream.
void test_operating_point_stream_s122(Result& r, const RunOptions& o) { operating_point_stream(r, o, "s122"); }

// ---------------------------------------------------------------------------
// 3. Latency

void latency_common(Result& r, const RunOptions& o, const Pattern& line, bool stop) {
  const uint64_t frames = frames_scaled(o, 24);
  Bench b(r, o, (frames + 80) * kFrame * 4);
  Setup s;
  s.rx_line = line;
  s.ber = 1e-4;
  start(b, s);
  r.check(b.latency == 2541, "LATENCY reads L in use %u, default 2541", b.latency);
  r.check(b.latency + b.d_rx <= kLatencyBudget, "L + D_RX = %u above %u", b.latency + b.d_rx, kLatencyBudget);
  run_frames(b, frames / 2);
  if (stop) {
    // Stop the line in mid-window, longer than the whole window
    b.run_until([&] { return b.tx.line_words() % kFrame == 100; }, 4 * kFrame, "mid-frame point");
    b.line_stopped = true;
    b.run(3000);
    b.line_stopped = false;
  }
  run_frames(b, frames - frames / 2);
  b.drain();
  print_rx_summary(r, b);
  r.check(b.rule.latency_checked() > (frames - 16) * 200, "latency rule checked only %llu words",
          static_cast<unsigned long long>(b.rule.latency_checked()));
  r.check(b.rule.latency_errors() == 0, "%llu words off the latency rule",
          static_cast<unsigned long long>(b.rule.latency_errors()));
  r.check(b.rule.max_latency() == b.rule.min_latency(), "latency varies from %llu to %llu",
          static_cast<unsigned long long>(b.rule.min_latency()),
          static_cast<unsigned long long>(b.rule.max_latency()));
}

void test_latency_full(Result& r, const RunOptions& o) { latency_common(r, o, Pattern::always(), false); }
void test_latency_periodic(Result& r, const RunOptions& o) {
  latency_common(r, o, Pattern::periodic(2, 3), false);
}
void test_latency_random(Result& r, const RunOptions& o) {
  latency_common(r, o, Pattern::random(0.7, o.seed + 13), false);
}
void test_latency_line_stop(Result& r, const RunOptions& o) { latency_common(r, o, Pattern::always(), true); }

// ---------------------------------------------------------------------------
// 4. Registers

struct RegReset {
  const char* name;
  uint32_t address;
  uint32_t value;
};

void test_regs_reset(Result& r, const RunOptions& o) {
  Bench b(r, o, 20000);
  b.power_on();
  // First access in the cycle after the block leaves reset
  const uint32_t id = b.read(DSN_REG_ID);
  r.check(id == DSN_ID_VALUE, "ID reads 0x%08x", id);
  b.read_build();
#ifdef DSN_LITE
  const uint32_t options = 0;
#else
  const uint32_t options = 3;
#endif
  r.check((b.build & 0xFFFF) == (options | (16u << 8)), "BUILD reads 0x%08x, options %u, 16 decoders expected",
          b.build, options);
  r.note("BUILD 0x%08x", b.build);
  r.check(b.d_rx + 2541 <= kLatencyBudget, "BUILD.D_RX %u puts the default latency above %u", b.d_rx,
          kLatencyBudget);
  const RegReset values[] = {
      {"CTRL", DSN_REG_CTRL, 0},
      {"TX_MODE", DSN_REG_TX_MODE, 0},
      {"RX_MODE", DSN_REG_RX_MODE, 0},
      {"DEC_CFG", DSN_REG_DEC_CFG, 0x24},
      {"LATENCY", DSN_REG_LATENCY, 2541u | (2541u << 16)},
      {"SD_THRESHOLD", DSN_REG_SD_THRESHOLD, 1024},
      {"SD_FRAMES", DSN_REG_SD_FRAMES, 8},
      {"ERRINS", DSN_REG_ERRINS, 0},
      {"IRQ_ENABLE", DSN_REG_IRQ_ENABLE, 0},
      {"STATUS", DSN_REG_STATUS, DSN_STATUS_LOF_MASK},
      {"CORR_ONES", DSN_REG_CORR_ONES, 0},
      {"CORR_ZEROS", DSN_REG_CORR_ZEROS, 0},
      {"UNCORR_ROWS", DSN_REG_UNCORR_ROWS, 0},
      {"UNCORR_CW", DSN_REG_UNCORR_CW, 0},
      {"FRAME_CORR", DSN_REG_FRAME_CORR, 0},
      {"OVERRUNS", DSN_REG_OVERRUNS, 0},
      {"EARLY_DEP", DSN_REG_EARLY_DEP, 0},
      {"OOF_EVENTS", DSN_REG_OOF_EVENTS, 0},
      {"LANE_MODE", DSN_REG_LANE_MODE, DSN_LANE_MODE_RESET | (7u << DSN_LANE_MODE_DELAY_SHIFT)},
      {"DESKEW_STATUS", DSN_REG_DESKEW_STATUS, 0},
      {"LANE_MAP", DSN_REG_LANE_MAP, 0},
      {"DESKEW_SKEW", DSN_REG_DESKEW_SKEW, 0},
  };
  for (const auto& v : values) {
    const uint32_t seen = b.read(v.address);
    r.check(seen == v.value, "%s reset value 0x%08x, expected 0x%08x", v.name, seen, v.value);
  }

  // The framer builds frames from reset with no client data, so fill is counted at once
  const uint32_t irq_status = b.read(DSN_REG_IRQ_STATUS);
  const uint32_t fill = b.read(DSN_REG_TX_FILL);
  const FillBounds bounds = fill_bounds_no_client(b.tx.line_words());
  r.check((irq_status & ~DSN_IRQ_TX_FILL_MASK) == 0, "IRQ_STATUS 0x%08x after reset, only bit 7 may be set",
          irq_status);
  r.check(fill >= bounds.low && fill <= bounds.high, "TX_FILL %u after reset, %llu to %llu expected", fill,
          static_cast<unsigned long long>(bounds.low), static_cast<unsigned long long>(bounds.high));
  r.check(!(irq_status & DSN_IRQ_TX_FILL_MASK) || fill > 0, "IRQ_STATUS bit 7 set but TX_FILL reads 0");
  r.note("TX_FILL %u after reset, bounds %llu to %llu", fill, static_cast<unsigned long long>(bounds.low),
         static_cast<unsigned long long>(bounds.high));
  b.run(64);
  r.check(b.read(DSN_REG_IRQ_STATUS) & DSN_IRQ_TX_FILL_MASK, "IRQ_STATUS bit 7 clear 64 cycles after reset");
  const uint32_t cycles_a = b.read(DSN_REG_CYCLES);
  const uint32_t cycles_b = b.read(DSN_REG_CYCLES);
  r.check(cycles_a > 0 && cycles_b == cycles_a + 2, "CYCLES reads %u then %u, two cycles apart", cycles_a,
          cycles_b);
  r.check(!b.irq, "irq_o high after reset");
  r.check(!b.apb_wait_state(), "wait states seen");
}

struct RegField {
  const char* name;
  uint32_t address;
  uint32_t writable;   // bits that read back what was written
  uint32_t read_only;  // bits that are status, excluded
};

void test_regs_read_write(Result& r, const RunOptions& o) {
  Bench b(r, o, 40000);
  b.power_on();
  b.read_build();
  const uint32_t tx_mode_mask = b.rs_built ? 0x1u : 0u;
  const uint32_t errins_mask = b.errins_built ? 0x8000FFFFu : 0u;
  const RegField fields[] = {
      {"TX_MODE", DSN_REG_TX_MODE, tx_mode_mask, 0x300},
      {"RX_MODE", DSN_REG_RX_MODE, 0x3, 0x100},
      {"DEC_CFG", DSN_REG_DEC_CFG, 0xFF, 0},
      {"LATENCY", DSN_REG_LATENCY, 0x1FFF, 0x1FFF0000},
      {"SD_THRESHOLD", DSN_REG_SD_THRESHOLD, 0xFFFFF, 0},
      {"SD_FRAMES", DSN_REG_SD_FRAMES, 0xFF, 0},
      {"ERRINS", DSN_REG_ERRINS, errins_mask, 0},
      {"IRQ_ENABLE", DSN_REG_IRQ_ENABLE, DSN_IRQ_ALL_MASK, 0},
      {"CTRL", DSN_REG_CTRL, 0x7, 0},
      {"LANE_MODE", DSN_REG_LANE_MODE, DSN_LANE_MODE_WRITE_MASK, DSN_LANE_MODE_ACTIVE_MASK | DSN_LANE_MODE_DELAY_MASK},
  };
  const uint32_t patterns[] = {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, 0x5A5A5A5Au, 0x12345678u};
  for (const auto& f : fields) {
    for (uint32_t p : patterns) {
      b.write(f.address, p);
      const uint32_t seen = b.read(f.address) & ~f.read_only;
      r.check(seen == (p & f.writable), "%s: wrote 0x%08x, read 0x%08x, expected 0x%08x", f.name, p, seen,
              p & f.writable);
    }
    b.write(f.address, 0);
  }

  // Byte strobes
  b.write(DSN_REG_SD_THRESHOLD, 0);
  b.write(DSN_REG_SD_THRESHOLD, 0xFFFFFFFF, 0x1);
  uint32_t seen = b.read(DSN_REG_SD_THRESHOLD);
  r.check(seen == 0xFF, "SD_THRESHOLD strobe 0001: 0x%08x", seen);
  b.write(DSN_REG_SD_THRESHOLD, 0xFFFFFFFF, 0x4);
  seen = b.read(DSN_REG_SD_THRESHOLD);
  r.check(seen == 0xF00FF, "SD_THRESHOLD strobe 0100: 0x%08x", seen);
  b.write(DSN_REG_SD_THRESHOLD, 0, 0x0);
  seen = b.read(DSN_REG_SD_THRESHOLD);
  r.check(seen == 0xF00FF, "SD_THRESHOLD strobe 0000 changed it: 0x%08x", seen);
  b.write(DSN_REG_SD_THRESHOLD, 0x00001200, 0x2);
  seen = b.read(DSN_REG_SD_THRESHOLD);
  r.check(seen == 0xF12FF, "SD_THRESHOLD strobe 0010: 0x%08x", seen);

  // Address bits 1:0 are ignored
  b.write(DSN_REG_SD_FRAMES + 3, 0x5C);
  seen = b.read(DSN_REG_SD_FRAMES + 1);
  r.check(seen == 0x5C, "SD_FRAMES through an unaligned address: 0x%08x", seen);

  // Read-only registers ignore writes
  for (uint32_t address : {DSN_REG_ID, DSN_REG_BUILD, DSN_REG_STATUS, DSN_REG_FRAME_CORR}) {
    const uint32_t before = b.read(address);
    bool error = false;
    b.write(address, ~before, 0xF, &error);
    r.check(!error, "write to read-only 0x%03x gave pslverr", address);
    const uint32_t after = b.read(address);
    r.check(after == before, "read-only 0x%03x changed from 0x%08x to 0x%08x", address, before, after);
  }

  // L in use follows LATENCY.L only when the receive datapath leaves reset
  b.write(DSN_REG_LATENCY, 2541);
  b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);
  b.write(DSN_REG_CTRL, 0);
  b.run(16);
  b.write(DSN_REG_LATENCY, 700);
  uint32_t latency = b.read(DSN_REG_LATENCY);
  r.check(((latency >> 16) & 0x1FFF) == 2541, "L in use changed without a receive reset: 0x%08x", latency);
  b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);
  b.write(DSN_REG_CTRL, 0);
  b.run(16);
  latency = b.read(DSN_REG_LATENCY);
  r.check(((latency >> 16) & 0x1FFF) == 1024, "L 700 should act as 1024 after a receive reset: 0x%08x", latency);
  b.write(DSN_REG_LATENCY, 3561);
  b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);
  b.write(DSN_REG_CTRL, 0);
  b.run(16);
  latency = b.read(DSN_REG_LATENCY);
  r.check(latency == (3561u | (3561u << 16)), "LATENCY after setting 3561 and a receive reset: 0x%08x", latency);
}

void test_regs_pslverr(Result& r, const RunOptions& o) {
  Bench b(r, o, 40000);
  b.power_on();
  const uint32_t map[] = {DSN_REG_CTRL,        DSN_REG_TX_MODE,   DSN_REG_RX_MODE,    DSN_REG_DEC_CFG,     DSN_REG_LATENCY,
                          DSN_REG_SD_THRESHOLD, DSN_REG_SD_FRAMES, DSN_REG_ERRINS,    DSN_REG_IRQ_ENABLE,
                          DSN_REG_ID,          DSN_REG_BUILD,    DSN_REG_OOF_EVENTS,  DSN_REG_OVERRUNS,
                          DSN_REG_LANE_MODE,   DSN_REG_DESKEW_STATUS, DSN_REG_LANE_MAP, DSN_REG_DESKEW_SKEW};
  std::vector<uint32_t> before;
  for (uint32_t a : map) before.push_back(b.read(a));
  const uint32_t outside[] = {0x070, 0x074, 0x100, 0x400, 0x800, 0xFFC};
  for (uint32_t a : outside) {
    bool error = false;
    b.read(a, &error);
    r.check(error, "read of 0x%03x outside the map: no pslverr", a);
    error = false;
    b.write(a, 0xFFFFFFFF, 0xF, &error);
    r.check(error, "write of 0x%03x outside the map: no pslverr", a);
  }
  for (size_t i = 0; i < before.size(); ++i) {
    const uint32_t now = b.read(map[i]);
    r.check(now == before[i], "0x%03x changed from 0x%08x to 0x%08x after writes outside the map", map[i],
            before[i], now);
  }
  bool error = true;
  b.read(DSN_REG_ID, &error);
  r.check(!error, "pslverr on a mapped read after errors");
}

void test_regs_irq_w1c(Result& r, const RunOptions& o) {
  Bench b(r, o, 60000);
  Setup s;
  s.client_rate = 0.0;
  s.model = false;
  s.tx_ready = Pattern::never();
  start(b, s);

  // The framer places fill from reset and stops 32 words ahead of the stalled DSP, so
  // after that a clear sticks
  b.run(64);
  uint32_t status = b.read(DSN_REG_IRQ_STATUS);
  r.check(status == DSN_IRQ_TX_FILL_MASK, "IRQ_STATUS 0x%03x with the line stalled, bit 7 alone expected", status);
  b.write(DSN_REG_IRQ_STATUS, DSN_IRQ_TX_FILL_MASK);
  b.run(16);
  status = b.read(DSN_REG_IRQ_STATUS);
  r.check(status == 0, "IRQ_STATUS 0x%03x after a clear with the line stalled", status);

  // Fill words set bit 7
  b.tx_ready = Pattern::always();
  run_frames(b, 1);
  b.tx_ready = Pattern::never();
  b.run(64);
  status = b.read(DSN_REG_IRQ_STATUS);
  r.check(status & DSN_IRQ_TX_FILL_MASK, "fill words sent but IRQ_STATUS is 0x%03x", status);
  r.check(!b.irq, "irq_o high with no cause enabled");

  // Writing 0 leaves it, writing 1 to another bit leaves it
  b.write(DSN_REG_IRQ_STATUS, 0);
  b.write(DSN_REG_IRQ_STATUS, DSN_IRQ_ALL_MASK & ~DSN_IRQ_TX_FILL_MASK);
  status = b.read(DSN_REG_IRQ_STATUS);
  r.check(status & DSN_IRQ_TX_FILL_MASK, "IRQ_STATUS bit 7 cleared by a write without bit 7: 0x%03x", status);

  // Enable drives irq_o
  b.write(DSN_REG_IRQ_ENABLE, DSN_IRQ_TX_FILL_MASK);
  b.run(2);
  r.check(b.irq, "irq_o low with bit 7 set and enabled");
  b.write(DSN_REG_IRQ_ENABLE, DSN_IRQ_ALL_MASK & ~DSN_IRQ_TX_FILL_MASK);
  b.run(2);
  r.check(!b.irq || (b.read(DSN_REG_IRQ_STATUS) & ~DSN_IRQ_TX_FILL_MASK & DSN_IRQ_ALL_MASK), "irq_o high with bit 7 disabled");
  b.write(DSN_REG_IRQ_ENABLE, DSN_IRQ_TX_FILL_MASK);
  b.run(2);

  // Clear
  b.write(DSN_REG_IRQ_STATUS, DSN_IRQ_TX_FILL_MASK);
  status = b.read(DSN_REG_IRQ_STATUS);
  r.check(!(status & DSN_IRQ_TX_FILL_MASK), "IRQ_STATUS bit 7 not cleared by W1C: 0x%03x", status);
  b.run(2);
  r.check(!b.irq, "irq_o still high after W1C");

  // A clear while fill words keep coming leaves the bit set
  b.tx_ready = Pattern::always();
  b.run(8);
  b.write(DSN_REG_IRQ_STATUS, DSN_IRQ_TX_FILL_MASK);
  status = b.read(DSN_REG_IRQ_STATUS);
  r.check(status & DSN_IRQ_TX_FILL_MASK, "bit 7 clear although fill words are sent in every cycle: 0x%03x", status);
  r.check(b.irq, "irq_o low with fill traffic and bit 7 enabled");
}

void test_regs_counters(Result& r, const RunOptions& o) {
  Bench b(r, o, 60000);
  Setup s;
  s.client_rate = 0.0;
  s.model = false;
  s.tx_ready = Pattern::never();
  start(b, s);

  b.tx_ready = Pattern::always();
  run_frames(b, 2);
  stop_tx_at_frame_boundary(b);
  b.run(64);
  uint32_t fill = b.read(DSN_REG_TX_FILL);
  const FillBounds bounds = fill_bounds_no_client(b.tx.line_words());
  r.check(fill >= bounds.low && fill <= bounds.high && fill >= b.tx.fill_words(),
          "TX_FILL %u, %llu to %llu expected, %llu fill words in whole frames on the line", fill,
          static_cast<unsigned long long>(bounds.low), static_cast<unsigned long long>(bounds.high),
          static_cast<unsigned long long>(b.tx.fill_words()));
  r.check(b.read(DSN_REG_TX_FILL) == fill, "TX_FILL still counting with the line stalled");
  r.note("TX_FILL %u with the line stalled, bounds %llu to %llu", fill, static_cast<unsigned long long>(bounds.low),
         static_cast<unsigned long long>(bounds.high));
  b.write(DSN_REG_TX_FILL, 0x12345678);
  fill = b.read(DSN_REG_TX_FILL);
  r.check(fill == 0, "TX_FILL %u after a clear", fill);

  // CYCLES and DEC_ACTIVE clear on a write of any value
  b.run(100);
  b.write(DSN_REG_CYCLES, 0xFFFFFFFF);
  const uint32_t cycles = b.read(DSN_REG_CYCLES);
  r.check(cycles >= 1 && cycles <= 4, "CYCLES %u right after a clear", cycles);
  b.run(50);
  const uint32_t later = b.read(DSN_REG_CYCLES);
  r.check(later == cycles + 52, "CYCLES %u, 52 cycles after %u", later, cycles);
  b.write(DSN_REG_DEC_ACTIVE, 0);
  const uint32_t active = b.read(DSN_REG_DEC_ACTIVE);
  r.check(active <= 4, "DEC_ACTIVE %u right after a clear with no traffic", active);

  // A clear in a cycle that counts keeps that cycle's count
  b.tx_ready = Pattern::always();
  b.run(300);
  b.write(DSN_REG_TX_FILL, 0);
  fill = b.read(DSN_REG_TX_FILL);
  r.check(fill <= 3, "TX_FILL %u right after a clear under fill traffic", fill);
  for (const auto& counter : kCounterRegs) {
    b.write(counter.address, 0);
  }
  b.tx_ready = Pattern::never();
  b.run(8);
  for (const auto& counter : kCounterRegs) {
    if (counter.address == DSN_REG_CYCLES || counter.address == DSN_REG_TX_FILL || counter.address == DSN_REG_DEC_ACTIVE)
      continue;
    const uint32_t v = b.read(counter.address);
    r.check(v == 0, "%s reads %u after a clear with no receive traffic", counter.name, v);
  }
}

// An access in the first cycle after each reset ends
void test_regs_first_access(Result& r, const RunOptions& o) {
  Bench b(r, o, 200000);
  Setup s;
  s.model = false;
  start(b, s);

  // rst_n: power_on leaves the bench in the first cycle after reset
  b.assert_reset();
  b.run(3);
  b.release_reset();
  b.run(2);
  b.tx.datapath_reset();
  uint32_t value = b.read(DSN_REG_ID);
  r.check(value == DSN_ID_VALUE, "ID right after rst_n: 0x%08x", value);
  value = b.read(DSN_REG_DEC_CFG);
  r.check(value == 0x24, "DEC_CFG right after rst_n: 0x%08x", value);

  // TX_RESET: the port is closed while in reset and takes a word in its first ready cycle
  run_frames(b, 2);
  bool in_reset = false;
  uint64_t reset_since = 0;
  int open_in_reset = 0;
  b.each_cycle = [&] {
    if (in_reset && b.cycle() > reset_since + 4 && (b.tready || b.tx_valid)) ++open_in_reset;
  };
  b.write(DSN_REG_CTRL, DSN_CTRL_TX_RESET_MASK);
  in_reset = true;
  reset_since = b.cycle();
  b.run(8);
  b.tx.datapath_reset();
  b.write(DSN_REG_CTRL, 0);
  in_reset = false;
  value = b.read(DSN_REG_CTRL);
  r.check(value == 0, "CTRL right after TX_RESET: 0x%08x", value);
  // The client is valid throughout, so the word of the first ready cycle is taken, and
  // the transmit checker finds it as payload word 0 of the first frame after the reset
  b.run_until([&] { return b.tready; }, 64, "tready after TX_RESET");
  run_frames(b, 3);
  r.check(open_in_reset == 0, "%d cycles with tready or tx_line_valid high in TX_RESET", open_in_reset);

  // RX_RESET: the register block answers at once and the receiver locks again
  b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);
  b.run(8);
  b.write(DSN_REG_CTRL, 0);
  value = b.read(DSN_REG_STATUS);
  r.check((value & (DSN_STATUS_IN_FRAME_MASK | DSN_STATUS_MF_LOCKED_MASK)) == 0, "STATUS right after RX_RESET: 0x%08x", value);
  b.run_until([&] { return (b.read(DSN_REG_STATUS) & DSN_STATUS_MF_LOCKED_MASK) != 0; }, 12 * kFrame,
              "multiframe lock after RX_RESET");
  r.check(b.tx.frames() > 4, "transmit frames %llu", static_cast<unsigned long long>(b.tx.frames()));
}


// ---------------------------------------------------------------------------
// Stream positions, for a transmit line that started at MFAS 0 with no reset since


// ---------------------------------------------------------------------------
// 5. Resets in mid-traffic

void test_reset_rst_n_traffic(Result& r, const RunOptions& o) {
  Bench b(r, o, 80 * kFrame * 4);
  loop_start(b, 1e-4);
  b.write(DSN_REG_DEC_CFG, 0x23);
  b.write(DSN_REG_SD_THRESHOLD, 77);
  b.write(DSN_REG_IRQ_ENABLE, DSN_IRQ_TX_FILL_MASK);
  run_frames(b, 14);
  b.run(37);

  // Everything stops while rst_n is low
  const uint64_t reset_cycle = b.cycle();
  b.assert_reset();
  b.rx.cut(reset_cycle);
  b.model.reset();
  int open = 0;
  b.each_cycle = [&] { open += b.tready || b.tx_valid || b.rx_valid || b.pready || b.irq; };
  b.run(6);
  b.release_reset();
  b.run(2);
  b.each_cycle = nullptr;
  r.check(open == 0, "%d port-cycles active while rst_n was low", open);
  b.tx.datapath_reset();
  b.start_rx_model(b.rx_config());
  b.rule.restart_warmup();
  r.check((b.read(DSN_REG_RX_MODE) & 3) == 0, "RX_MODE.FORCE not reset by rst_n");
  b.set_rx_force(2);

  // Registers are back at their reset values
  r.check(b.read(DSN_REG_DEC_CFG) == 0x24, "DEC_CFG not reset by rst_n");
  r.check(b.read(DSN_REG_SD_THRESHOLD) == 1024, "SD_THRESHOLD not reset by rst_n");
  r.check(b.read(DSN_REG_IRQ_ENABLE) == 0, "IRQ_ENABLE not reset by rst_n");
  run_frames(b, 24);
  finish_loop(r, b, true);
}

void test_reset_tx_traffic(Result& r, const RunOptions& o) {
  Bench b(r, o, 90 * kFrame * 4);
  loop_start(b, 1e-4);
  b.write(DSN_REG_DEC_CFG, 0x34);
  b.model->write_passes(4);
  b.model->write_veto_passes(3);
  b.write(DSN_REG_IRQ_ENABLE, 0x1FF);
  run_frames(b, 12);
  b.run(91);
  const uint32_t fill_before = b.read(DSN_REG_TX_FILL);

  bool in_reset = false;
  uint64_t since = 0;
  int open = 0;
  b.each_cycle = [&] {
    if (in_reset && b.cycle() >= since + 4) open += b.tready || b.tx_valid;
  };
  b.write(DSN_REG_CTRL, DSN_CTRL_TX_RESET_MASK);
  in_reset = true;
  since = b.cycle();
  b.run(40);
  b.tx.datapath_reset();
  b.write(DSN_REG_CTRL, 0);
  in_reset = false;
  b.each_cycle = nullptr;
  r.check(open == 0, "%d cycles with tready or tx_line_valid high in TX_RESET", open);

  // Registers and counters keep their values
  r.check(b.read(DSN_REG_DEC_CFG) == 0x34, "DEC_CFG changed by TX_RESET");
  r.check(b.read(DSN_REG_IRQ_ENABLE) == 0x1FF, "IRQ_ENABLE changed by TX_RESET");
  r.check(b.read(DSN_REG_TX_FILL) >= fill_before, "TX_FILL cleared by TX_RESET");

  // The receiver keeps running, loses the frame and finds the new one
  run_frames(b, 30);
  const uint32_t status = b.read(DSN_REG_STATUS);
  r.check((status & kLocked) == kLocked,
          "receiver not locked 30 frames after TX_RESET: STATUS 0x%02x", status);
  finish_loop(r, b, false);
  r.note("model: %llu OOF events, %llu flushes", static_cast<unsigned long long>(b.model->counters().oof_events),
         static_cast<unsigned long long>(b.model->counters().flushes));
}

void test_reset_rx_traffic(Result& r, const RunOptions& o) {
  Bench b(r, o, 90 * kFrame * 4);
  loop_start(b, 1e-4);
  b.write(DSN_REG_IRQ_ENABLE, 0x0F0);
  run_frames(b, 14);
  b.run(45);

  bool in_reset = false;
  uint64_t since = 0;
  int open = 0;
  b.each_cycle = [&] {
    if (in_reset && b.cycle() >= since + 4) open += b.rx_valid;
  };
  const uint64_t tx_frames = b.tx.frames();
  b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);
  in_reset = true;
  since = b.cycle();
  // Words due in the cycles the soft reset needs to take hold are not compared
  b.rx.cut(since);
  b.counters_before = b.model->counters();
  b.model.reset();
  b.write(DSN_REG_LATENCY, 2531);
  // Release in mid-frame so that both sides find the same next FAS
  b.run_until([&] { return b.line.words_out() % kFrame == 100; }, 2 * kFrame, "mid-frame point");
  b.write(DSN_REG_CTRL, 0);
  in_reset = false;
  b.each_cycle = nullptr;
  b.run(2);
  dsn::RxConfig config = b.rx_config();
  config.latency = 2531;
  b.start_rx_model(config);
  b.rule.restart_warmup();
  r.check(open == 0, "%d cycles with rx_client_tvalid high in RX_RESET", open);

  b.run(16);
  const uint32_t latency = b.read(DSN_REG_LATENCY);
  r.check(latency == (2531u | (2531u << 16)), "LATENCY after RX_RESET 0x%08x, L 2531 expected in use", latency);
  r.check(b.read(DSN_REG_IRQ_ENABLE) == 0x0F0, "IRQ_ENABLE changed by RX_RESET");
  run_frames(b, 26);
  r.check(b.tx.frames() >= tx_frames + 26, "transmit stopped during RX_RESET");
  finish_loop(r, b, true);
}

// ---------------------------------------------------------------------------
// 6. Alignment

void test_align_offsets(Result& r, const RunOptions& o) {
  const int offsets[] = {1, 255, 257, 511};
  for (int offset : offsets) {
    RunOptions local = o;
    local.seed = o.seed * 131 + offset;
    Bench b(r, local, 40 * kFrame * 4);
    Setup s;
    s.offset = offset;
    s.ber = 1e-4;
    start(b, s);
    // Locked by frame 3, so about seven frames are compared, three more than the check needs
    run_frames(b, 10);
    const uint32_t status = b.read(DSN_REG_STATUS);
    r.check((status & kLocked) == kLocked, "offset %d: STATUS 0x%02x", offset, status);
    b.drain();
    r.check(b.rx.matched() > 4 * dsn::kPayloadWords, "offset %d: only %llu words compared", offset,
            static_cast<unsigned long long>(b.rx.matched()));
    r.note("offset %d: %llu words compared", offset, static_cast<unsigned long long>(b.rx.matched()));
  }
}

void test_fas_errors_operating_point(Result& r, const RunOptions& o) {
  Bench b(r, o, 60 * kFrame * 4);
  loop_start(b, 4.5e-3);
  // Two more errors in every FAS on top of the channel's, once in frame, since the
  // search wants the exact FAS
  b.line.corrupt = [&](uint64_t word, Word& data) {
    if (word % kFrame == 0 && word >= 8 * kFrame) {
      data.flip_bit(static_cast<int>((word / kFrame) % 24));
      data.flip_bit(24 + static_cast<int>((word / kFrame * 7) % 24));
    }
  };
  run_frames(b, frames_scaled(o, 36));
  const uint32_t oof = b.read(DSN_REG_OOF_EVENTS);
  r.check(oof == 0, "OOF_EVENTS %u with at most a few FAS errors", oof);
  r.check(b.model->counters().oof_events == 0, "model went out of frame");
  finish_loop(r, b, false);
}

void test_oof_lof_relock(Result& r, const RunOptions& o) {
  Bench b(r, o, 120 * kFrame * 4);
  loop_start(b, 1e-4);
  run_frames(b, 12);
  uint32_t status = b.read(DSN_REG_STATUS);
  r.check((status & kLocked) == kLocked, "not locked before the fault: 0x%02x", status);
  b.write(DSN_REG_IRQ_STATUS, DSN_IRQ_ALL_MASK);

  // Noise in place of the line for 24 frames
  bool noise = true;
  dsn::Xoshiro256 rng(o.seed + 77);
  b.line.corrupt = [&](uint64_t, Word& data) {
    if (noise) data = random_word(rng);
  };
  run_frames(b, 8);
  status = b.read(DSN_REG_STATUS);
  r.check(!(status & DSN_STATUS_IN_FRAME_MASK), "still in frame after 8 frames of noise: 0x%02x", status);
  run_frames(b, 16);
  status = b.read(DSN_REG_STATUS);
  r.check(status & DSN_STATUS_LOF_MASK, "no LOF after 24 frames of noise: 0x%02x", status);
  const uint32_t irq = b.read(DSN_REG_IRQ_STATUS);
  r.check((irq & (DSN_IRQ_OOF_MASK | DSN_IRQ_LOF_MASK | DSN_IRQ_MF_LOST_MASK)) == (DSN_IRQ_OOF_MASK | DSN_IRQ_LOF_MASK | DSN_IRQ_MF_LOST_MASK),
          "IRQ_STATUS 0x%03x after OOF, LOF and lock loss", irq);
  noise = false;

  // Re-lock at the old position, LOF clears after 16 frames in frame
  run_frames(b, 24);
  status = b.read(DSN_REG_STATUS);
  r.check((status & kLocked) == kLocked, "not locked again: 0x%02x", status);
  const dsn::RxStatus model_status = b.model->status();
  r.check(model_status.in_frame && !model_status.lof && model_status.mf_locked, "model status differs");
  finish_loop(r, b, false);
}

void test_mf_jump(Result& r, const RunOptions& o) {
  Bench b(r, o, 120 * kFrame * 4);
  loop_start(b, 1e-4);
  run_frames(b, 20);
  b.write(DSN_REG_IRQ_STATUS, DSN_IRQ_ALL_MASK);

  // The far end restarts at MFAS 0 with its frame where the old one was
  stop_tx_at_frame_boundary(b);
  b.run(20);
  b.write(DSN_REG_CTRL, DSN_CTRL_TX_RESET_MASK);
  b.run(8);
  b.tx.datapath_reset();
  b.write(DSN_REG_CTRL, 0);
  b.run(8);
  b.tx_ready = Pattern::always();
  run_frames(b, 30);
  const uint32_t irq = b.read(DSN_REG_IRQ_STATUS);
  r.check(irq & DSN_IRQ_MF_LOST_MASK, "multiframe lock loss not raised: IRQ_STATUS 0x%03x", irq);
  r.check(!(irq & DSN_IRQ_OOF_MASK), "OOF raised although the frame position did not change");
  const uint32_t status = b.read(DSN_REG_STATUS);
  r.check((status & kLocked) == kLocked, "not locked again: 0x%02x", status);
  r.check(b.model->counters().flushes >= 2, "model saw %llu flushes",
          static_cast<unsigned long long>(b.model->counters().flushes));
  finish_loop(r, b, false);
}

// ---------------------------------------------------------------------------
// 7. Corner cases

void test_stall_pattern(Result& r, const RunOptions& o) {
  Bench b(r, o, 60 * kFrame * 4);
  loop_start(b, 0.0);
  const int rows[4] = {10, 101, 250, 409};
  const int columns[4] = {3, 120, 333, 470};
  const int64_t block = 8;
  for (int row : rows)
    for (int column : columns) b.line.add_burst(stream_bit(b, block, row, column), 1);

  // The four rows are flagged. The row-flag rule also flags the rows of the next block
  // whose components hold the four columns, and nothing else.
  std::vector<std::pair<uint64_t, uint64_t>> spans;
  std::vector<std::pair<uint64_t, uint64_t>> next_spans;
  for (int row : rows) spans.emplace_back(stream_bit(b, block, row, 0), stream_bit(b, block, row, 477));
  for (int column : columns)
    next_spans.emplace_back(stream_bit(b, block + 1, column, 0), stream_bit(b, block + 1, column, 477));
  uint64_t inside = 0;
  uint64_t next_block = 0;
  uint64_t outside = 0;
  b.rule.on_word = [&](const ClientOut& out, const PayloadPlace& place) {
    if (!(out.user & dsn::kUserUncorrectable)) return;
    bool in = false;
    bool next = false;
    for (const auto& span : spans) in |= payload_overlaps(b.line, place, span.first, span.second);
    for (const auto& span : next_spans) next |= payload_overlaps(b.line, place, span.first, span.second);
    ++(in ? inside : next ? next_block : outside);
  };
  // Block 9, the last with flagged rows, takes its row flags near line frame 28, four
  // frames before the line stops
  run_frames(b, 32);
  finish_loop(r, b, false);
  r.note("flagged words: %llu in the four rows, %llu in the next block's crossing rows, %llu elsewhere",
         static_cast<unsigned long long>(inside), static_cast<unsigned long long>(next_block),
         static_cast<unsigned long long>(outside));
  r.check(inside > 0, "the stall rows were not flagged");
  r.check(outside == 0, "%llu flagged words outside the stall rows", static_cast<unsigned long long>(outside));
  r.check(b.model->counters().uncorrectable_rows >= 4, "model flagged %llu rows for the stall pattern",
          static_cast<unsigned long long>(b.model->counters().uncorrectable_rows));
  const uint32_t irq = b.read(DSN_REG_IRQ_STATUS);
  r.check(irq & DSN_IRQ_UNCORR_MASK, "IRQ_STATUS uncorrectable not set: 0x%03x", irq);
}

void test_burst_1000(Result& r, const RunOptions& o) {
  Bench b(r, o, 90 * kFrame * 4);
  loop_start(b, 1e-4);
  // Information region of each frame row, clear of the warm-up
  const uint64_t starts[] = {34 * dsn::kFrameBits + 5000, 38 * dsn::kFrameBits + 40000,
                             42 * dsn::kFrameBits + 70000, 46 * dsn::kFrameBits + 110000};
  for (uint64_t start_bit : starts) b.line.add_burst(start_bit, 1000);
  run_frames(b, 64);
  finish_loop(r, b, true);
  r.check(b.rule.flagged_words() == 0, "%llu words flagged after the warm-up",
          static_cast<unsigned long long>(b.rule.flagged_words()));
}

void test_passes_write(Result& r, const RunOptions& o) {
  Bench b(r, o, 80 * kFrame * 4);
  loop_start(b, 1e-3);
  dsn::Xoshiro256 rng(o.seed + 555);
  int writes = 0;
  const uint64_t end_frames = b.tx.frames() + 50;
  while (b.tx.frames() < end_frames) {
    b.run(200 + rng.below(700));
    // Keep clear of a period start on either side
    const uint64_t word = b.line.words_out();
    const int64_t block = static_cast<int64_t>(word * dsn::kWordBits / (dsn::kBlockSize * 510ull)) ;
    bool near = false;
    for (int64_t k = block - 1; k <= block + 2; ++k) {
      const int64_t start_word = static_cast<int64_t>(period_start_word(b, k));
      if (std::llabs(start_word - static_cast<int64_t>(word)) < 24) near = true;
    }
    if (near) continue;
    // Up to the default four passes, where no overrun is allowed
    const int passes = 1 + static_cast<int>(rng.below(4));
    const int veto = static_cast<int>(rng.below(5));
    b.write(DSN_REG_DEC_CFG, static_cast<uint32_t>(passes | (veto << 4)));
    b.model->write_passes(passes);
    b.model->write_veto_passes(veto);
    ++writes;
  }
  r.note("%d DEC_CFG writes", writes);
  finish_loop(r, b, false);
}

void test_clock_gating(Result& r, const RunOptions& o) {
  Bench b(r, o, 80 * kFrame * 4);
  loop_start(b, 1e-4);
  run_frames(b, 16);
  b.write(DSN_REG_DEC_ACTIVE, 0);
  b.write(DSN_REG_CYCLES, 0);
  run_frames(b, frames_scaled(o, 30));
  const uint32_t active = b.read(DSN_REG_DEC_ACTIVE);
  const uint32_t cycles = b.read(DSN_REG_CYCLES);
  const double share = cycles ? static_cast<double>(active) / cycles : 1.0;
  r.note("decoders enabled in %u of %u cycles (%.2f%%), gated %.2f%%", active, cycles, 100 * share,
         100 * (1 - share));
  r.check(cycles > 20 * kFrame, "CYCLES %u", cycles);
  r.check(share <= 0.10, "decoders gated only %.2f%% of cycles, at least 90%% required", 100 * (1 - share));
  finish_loop(r, b, true);
}

// CTRL.LOOPBACK, with the error inserter where it is built
void loop_register(Result& r, const RunOptions& o, bool insert_errors) {
  Bench b(r, o, 60 * kFrame * 4);
  b.tx_ready = Pattern::never();
  b.power_on();
  b.read_build();
  if (insert_errors && !b.errins_built)
    throw Skip{"the error inserter is not in this build (BUILD bit 1 is 0)"};
  const uint32_t rate = 66;  // about 1e-3
  b.write(DSN_REG_CTRL, DSN_CTRL_LOOPBACK_MASK);
  b.internal_loopback = true;
  b.check_latency_rule = false;
  b.set_rx_force(2);
  b.client.set_pattern(Pattern::always());
  b.tx_ready = Pattern::random(0.9, o.seed + 3);
  b.start_rx_model(b.rx_config());
  // Errors start once N is 238 in every frame, because N cannot be read through them
  run_frames(b, 3);
  if (insert_errors) {
    b.write(DSN_REG_ERRINS, rate | 0x80000000u);
    b.tx.set_line_errors_expected(dsn::kPayloadWords);
    run_frames(b, 1);
  }
  const uint64_t bits_before = b.tx.compared_bits();
  const uint64_t errors_before = b.tx.error_bits();
  run_frames(b, 40);
  if (insert_errors) {
    const double bits = static_cast<double>(b.tx.compared_bits() - bits_before);
    const double measured = static_cast<double>(b.tx.error_bits() - errors_before) / bits;
    const double programmed = rate / 65536.0;
    r.note("error inserter: %.3e measured over %.3g bits, %.3e programmed", measured, bits, programmed);
    r.check(bits >= 1e6, "rate measured over only %.3g bits", bits);
    r.check(std::fabs(measured - programmed) <= 0.1 * programmed, "inserted rate off by more than 10%%");
  }
  finish_loop(r, b, false);
  r.check(b.rx.matched() > 20 * dsn::kPayloadWords, "only %llu words compared",
          static_cast<unsigned long long>(b.rx.matched()));
}

void test_loop_register(Result& r, const RunOptions& o) { loop_register(r, o, false); }
void test_errins_loopback(Result& r, const RunOptions& o) { loop_register(r, o, true); }

void test_burst_1000_parity(Result& r, const RunOptions& o) {
  // A burst inside one frame row's parity bytes hits the 32 parity bits of about 31
  // consecutive rows, so every crossing column gets about 31 errors. Nothing can correct
  // it: the rows must be flagged, the run must not hang, and the output is bit-exact.
  Bench b(r, o, 70 * kFrame * 4);
  loop_start(b, 0.0);
  b.line.add_burst(30 * dsn::kFrameBits + 2 * dsn::kRowBits + 30800, 1000);
  run_frames(b, 50);
  finish_loop(r, b, false);
  r.check(b.rx.flagged(0) > 0, "no word flagged for a burst in the parity region");
  r.check(b.read(DSN_REG_OVERRUNS) == 0, "overrun");
}

// mf_jump as run with --seed 23. The far-end restart flushes the window 282 cycles into
// the period that starts with block 12, and the lite build lands 10 of its 228 flips
// fewer than the model, which the flush rule allows.
void test_mf_jump_seed23(Result& r, const RunOptions& o) {
  RunOptions local = o;
  local.seed = 23;
  local.seed_name = "mf_jump";
  test_mf_jump(r, local);
}

// reset_tx_traffic as run with --seed 41. The far-end reset flushes the window 116 cycles
// into the period that starts with block 9, and the full build lands 15 of its 72 flips
// fewer than the model, which the flush rule allows.
void test_reset_tx_traffic_seed41(Result& r, const RunOptions& o) {
  RunOptions local = o;
  local.seed = 41;
  local.seed_name = "reset_tx_traffic";
  test_reset_tx_traffic(r, local);
}

const std::vector<TestCase>& base_test_cases() {
  static const std::vector<TestCase> cases = {
      {"tx_full_rate", test_tx_full_rate, Set::kCi},
      {"tx_backpressure", test_tx_backpressure, Set::kCi},
      {"tx_underrun", test_tx_underrun, Set::kCi},
      {"loop_ber0_full", test_loop_ber0_full, Set::kCi},
      {"loop_ber0_gapped", test_loop_ber0_gapped, Set::kCi},
      {"loop_ber0_random_gaps", test_loop_ber0_random_gaps, Set::kCi},
      {"loop_ber1e-4_full", test_loop_ber1e4_full, Set::kCi},
      {"loop_ber1e-4_gapped", test_loop_ber1e4_gapped, Set::kCi},
      {"loop_ber1e-3_full", test_loop_ber1e3_full, Set::kCi},
      {"loop_ber1e-3_gapped", test_loop_ber1e3_gapped, Set::kCi},
      {"loop_ber4.5e-3_full", test_loop_ber4p5e3_full, Set::kCi},
      {"loop_ber4.5e-3_gapped", test_loop_ber4p5e3_gapped, Set::kCi},
      {"latency_full", test_latency_full, Set::kCi},
      {"latency_periodic", test_latency_periodic, Set::kCiLite},
      {"latency_random", test_latency_random, Set::kCiLite},
      {"latency_line_stop", test_latency_line_stop, Set::kCi},
      {"regs_reset", test_regs_reset, Set::kCi},
      {"regs_read_write", test_regs_read_write, Set::kCi},
      {"regs_pslverr", test_regs_pslverr, Set::kCi},
      {"regs_irq_w1c", test_regs_irq_w1c, Set::kCi},
      {"regs_counters", test_regs_counters, Set::kCi},
      {"regs_first_access", test_regs_first_access, Set::kCi},
      {"reset_rst_n_traffic", test_reset_rst_n_traffic, Set::kCi},
      {"reset_tx_traffic", test_reset_tx_traffic, Set::kCi},
      {"reset_rx_traffic", test_reset_rx_traffic, Set::kCi},
      {"align_offsets", test_align_offsets, Set::kCi},
      {"fas_errors_operating_point", test_fas_errors_operating_point, Set::kCi},
      {"oof_lof_relock", test_oof_lof_relock, Set::kCi},
      {"mf_jump", test_mf_jump, Set::kCi},
      {"stall_pattern", test_stall_pattern, Set::kCi},
      {"burst_1000", test_burst_1000, Set::kCi},
      {"passes_write", test_passes_write, Set::kCi},
      {"clock_gating_1e-4", test_clock_gating, Set::kCi},
      {"loop_register", test_loop_register, Set::kCi},
      {"errins_loopback", test_errins_loopback, Set::kCi},
      {"burst_1000_parity", test_burst_1000_parity, Set::kCi},
      {"long_operating_point", test_long_operating_point, Set::kLong},
      {"operating_point_stream_s30", test_operating_point_stream_s30, Set::kLong},
      {"operating_point_stream_s122", test_operating_point_stream_s122, Set::kLong},
      {"mf_jump_seed23", test_mf_jump_seed23, Set::kLong},
      {"reset_tx_traffic_seed41", test_reset_tx_traffic_seed41, Set::kCi},
  };
  return cases;
}

}  // namespace

// Every registered test, in the order of the lists
const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = [] {
    std::vector<TestCase> all;
    for (const auto* list : {&base_test_cases(), &rx_test_cases(), &cover_test_cases(), &fault_test_cases(),
                             &lane_test_cases()}) {
      all.insert(all.end(), list->begin(), list->end());
    }
    return all;
  }();
  return cases;
}

}  // namespace tb
