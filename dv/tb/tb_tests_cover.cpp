// Top-level tests: cover-point tests
#include <cstdio>
#include <map>

#include "dsn_irq.h"
#include "tb_test_util.h"

namespace tb {

namespace {

// A latency longer than the 2,560-word window at one word a cycle, so every word is
// overwritten before its departure time and leaves early, flagged unprotected
void test_early_departure(Result& r, const RunOptions& o) {
  Bench b(r, o, 60 * kFrame * 4);
  b.tx_ready = Pattern::never();
  b.power_on();
  b.write(DSN_REG_LATENCY, 4000);
  b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);
  b.write(DSN_REG_CTRL, 0);
  b.run(4);
  b.read_build();
  r.check(b.latency == 4000, "L in use %u, 4000 written", b.latency);
  b.client.set_pattern(Pattern::always());
  b.tx_ready = Pattern::always();
  b.line.set_ber(1e-4);
  b.check_latency_rule = false;
  b.start_rx_model(b.rx_config());
  b.write(DSN_REG_IRQ_ENABLE, DSN_IRQ_EARLY_MASK);

  run_frames(b, frames_scaled(o, 20));
  const uint32_t irq = b.read(DSN_REG_IRQ_STATUS);
  r.check(irq & DSN_IRQ_EARLY_MASK, "IRQ_STATUS 0x%03x without the early-departure bit", irq);
  r.check(b.irq, "irq_o low with early departures enabled");
  finish_loop(r, b, false);
  const uint32_t early = b.read(DSN_REG_EARLY_DEP);
  r.note("EARLY_DEP %u, model %llu; %llu words flagged unprotected", early,
         static_cast<unsigned long long>(b.model->counters().early_departures),
         static_cast<unsigned long long>(b.rx.flagged(1)));
  r.check(b.model->counters().early_departures > 0, "the model saw no early departure");
  r.check(b.rx.flagged(1) > 0, "no word flagged unprotected");
}

// Signal degrade raised at BER 1e-3 against a low threshold, and cleared at BER 0, with
// one frame start deciding each way
void test_signal_degrade(Result& r, const RunOptions& o) {
  const uint32_t threshold = 40;
  const int frames = 1;
  Bench b(r, o, 80 * kFrame * 4);
  b.tx_ready = Pattern::never();
  b.power_on();
  b.write(DSN_REG_SD_THRESHOLD, threshold);
  b.write(DSN_REG_SD_FRAMES, frames);
  b.write(DSN_REG_IRQ_ENABLE, DSN_IRQ_SD_MASK);
  b.read_build();
  b.set_rx_force(2);
  dsn::RxConfig config = b.rx_config();
  config.sd_threshold = threshold;
  config.sd_frames = frames;
  b.client.set_pattern(Pattern::always());
  b.tx_ready = Pattern::always();
  b.line.set_ber(1e-3);
  b.start_rx_model(config);
  b.rule.set_warmup_frames(warmup_for(1e-3));

  run_frames(b, 24);
  uint32_t status = b.read(DSN_REG_STATUS);
  r.check(b.model->status().signal_degrade, "model has no signal degrade at BER 1e-3 and threshold %u", threshold);
  r.check(status & DSN_STATUS_SD_MASK, "STATUS 0x%02x without signal degrade at BER 1e-3", status);
  const uint32_t irq = b.read(DSN_REG_IRQ_STATUS);
  r.check(irq & DSN_IRQ_SD_MASK, "IRQ_STATUS 0x%03x without the signal-degrade bit", irq);
  r.check(b.irq, "irq_o low with signal degrade enabled");

  // Errors are mostly corrected in the first period after their block arrives, so degrade
  // clears within about three frame times of the change and eight frames leave five to spare
  b.line.set_ber(0);
  run_frames(b, 8);
  status = b.read(DSN_REG_STATUS);
  r.check(!b.model->status().signal_degrade, "model still in signal degrade at BER 0");
  r.check(!(status & DSN_STATUS_SD_MASK), "STATUS 0x%02x still in signal degrade at BER 0", status);
  finish_loop(r, b, false);
}

// The client stops after a burst, so the FIFO drains to empty and the frames after it carry
// fill. Every frame is checked against the transmit model.
void test_tx_client_stop(Result& r, const RunOptions& o) {
  Bench b(r, o, 40 * kFrame * 6);
  b.feed_rx_line = false;
  Setup s;
  s.model = false;
  start(b, s);
  run_frames(b, 3);
  b.client.set_pattern(Pattern::never());
  run_frames(b, 4);
  const uint64_t fill_before = b.tx.fill_words();
  run_frames(b, 2);
  r.check(b.tx.fill_words() >= fill_before + 2 * dsn::kPayloadWords, "frames after the stop carry %llu fill words",
          static_cast<unsigned long long>(b.tx.fill_words() - fill_before));
  b.client.set_pattern(Pattern::always());
  run_frames(b, 3);
  stop_tx_at_frame_boundary(b);
  b.run(32);
  const uint32_t fill = b.read(DSN_REG_TX_FILL);
  r.check(fill == b.tx.fill_words(), "TX_FILL reads %u, fill words on the line %llu", fill,
          static_cast<unsigned long long>(b.tx.fill_words()));
  r.note("tx: %llu frames, %llu payload words, %llu fill words", static_cast<unsigned long long>(b.tx.frames()),
         static_cast<unsigned long long>(b.tx.payload_words()), static_cast<unsigned long long>(b.tx.fill_words()));
}

// Transmit mode writes in the first, a middle and the last frame of one multiframe. The
// last one is announced at the next multiframe and applied at the one after, and every
// frame is checked against the transmit model.
void test_tx_mode_positions(Result& r, const RunOptions& o) {
  Bench b(r, o, 4 * kMultiframe);
  b.feed_rx_line = false;
  Setup s;
  s.model = false;
  start(b, s);
  require_rs(b);
  const uint64_t frames_before = b.tx.frames();
  // The first frame after reset has no frame before it in the log, so it is found by its words
  b.run_until([&] { return b.tx.line_words() >= kFrame / 2; }, 4 * kFrame, "middle of the first frame");
  b.write(DSN_REG_TX_MODE, 1);
  b.tx.set_mode_register(Mode::kRs);
  write_mode_at(b, dsn::kMfFrames / 2, 0);
  write_mode_at(b, dsn::kMfFrames - 1, 1);
  run_frames(b, dsn::kMfFrames + 6);
  const uint32_t mode = b.read(DSN_REG_TX_MODE);
  r.check(mode == 0x301, "TX_MODE 0x%03x a multiframe after the last write, 0x301 expected", mode);
  const uint32_t status = b.read(DSN_REG_STATUS);
  r.check(status & DSN_STATUS_TX_RS_MASK, "STATUS 0x%02x not in RS mode on transmit", status);
  r.check(b.tx.frames() >= frames_before + 2 * dsn::kMfFrames, "only %llu frames checked",
          static_cast<unsigned long long>(b.tx.frames() - frames_before));
  r.note("tx: %llu frames bit-exact", static_cast<unsigned long long>(b.tx.frames()));
}

// Eight passes with no crossing veto at BER 7e-3, above the operating point, to make the
// sequence run past T_ISSUE. No overrun came of it, so the test is kept out of CI, and
// overrun_one_lane reaches the overrun instead. The design may differ from the model in an
// overrun period, so client words are held to the latency rule only.
void test_overrun(Result& r, const RunOptions& o) {
  const double ber = 7e-3;
  Bench b(r, o, 60 * kFrame * 4);
  b.tx_ready = Pattern::never();
  b.power_on();
  b.write(DSN_REG_DEC_CFG, 0x08);
  b.write(DSN_REG_IRQ_ENABLE, DSN_IRQ_OVERRUN_MASK);
  b.read_build();
  b.client.set_pattern(Pattern::always());
  b.tx_ready = Pattern::always();
  b.line.set_ber(ber);
  b.rule.set_delay(b.latency + b.d_rx);
  uint64_t client_words = 0;
  b.each_cycle = [&] { client_words += b.rx_valid; };

  const uint64_t frames = frames_scaled(o, 24);
  run_frames(b, frames);
  const uint32_t overruns = b.read(DSN_REG_OVERRUNS);
  const uint32_t irq = b.read(DSN_REG_IRQ_STATUS);
  const uint32_t status = b.read(DSN_REG_STATUS);
  r.note("OVERRUNS %u, IRQ_STATUS 0x%03x, STATUS 0x%02x, %llu client words", overruns, irq, status,
         static_cast<unsigned long long>(client_words));
  r.check(overruns > 0, "no overrun with eight passes at BER %g", ber);
  r.check(irq & DSN_IRQ_OVERRUN_MASK, "IRQ_STATUS 0x%03x without the overrun bit", irq);
  r.check(b.irq, "irq_o low with overruns enabled");
  r.check((status & kLocked) == kLocked, "receiver not locked: STATUS 0x%02x", status);
  b.drain();
  r.check(b.rule.latency_errors() == 0, "%llu words off the latency rule",
          static_cast<unsigned long long>(b.rule.latency_errors()));
}

// TX_RESET and RX_RESET written together under traffic reset both datapaths and nothing
// else. The client holds a word across the release, so it is taken in the first ready
// cycle, and the first APB access follows the release write at once.
void test_reset_soft_both(Result& r, const RunOptions& o) {
  Bench b(r, o, 90 * kFrame * 4);
  loop_start(b, 1e-4);
  b.write(DSN_REG_DEC_CFG, 0x33);
  b.model->write_passes(3);
  b.model->write_veto_passes(3);
  b.write(DSN_REG_SD_THRESHOLD, 500);
  b.write(DSN_REG_IRQ_ENABLE, 0x1FF);
  run_frames(b, 14);
  b.run(77);
  const uint32_t cycles_before = b.read(DSN_REG_CYCLES);
  const uint32_t fill_before = b.read(DSN_REG_TX_FILL);

  bool in_reset = false;
  uint64_t since = 0;
  int open = 0;
  b.each_cycle = [&] {
    if (in_reset && b.cycle() >= since + 4) open += b.tready || b.tx_valid || b.rx_valid;
  };
  b.write(DSN_REG_CTRL, DSN_CTRL_TX_RESET_MASK | DSN_CTRL_RX_RESET_MASK);
  in_reset = true;
  since = b.cycle();
  b.rx.cut(since);
  b.counters_before = b.model->counters();
  b.model.reset();
  b.run(40);
  r.check(b.client.valid(), "the client holds no word across the release");

  // The new transmit stream reaches the line only after the receive model has started, so
  // both sides search from the same first word
  b.tx_ready = Pattern::never();
  b.tx.datapath_reset();
  const size_t frames_before = b.tx.frame_log().size();
  b.write(DSN_REG_CTRL, 0);
  const uint32_t ctrl = b.read(DSN_REG_CTRL);
  in_reset = false;
  b.each_cycle = nullptr;
  r.check(ctrl == 0, "CTRL right after the release 0x%08x", ctrl);
  r.check(open == 0, "%d port-cycles with tready, tx_line_valid or rx_client_tvalid high in reset", open);
  b.run(2);
  b.start_rx_model(b.rx_config());
  b.model->write_passes(3);
  b.model->write_veto_passes(3);
  b.rule.restart_warmup();
  b.tx_ready = Pattern::always();

  // Registers and counters are kept
  r.check(b.read(DSN_REG_DEC_CFG) == 0x33, "DEC_CFG changed by the soft resets");
  r.check(b.read(DSN_REG_SD_THRESHOLD) == 500, "SD_THRESHOLD changed by the soft resets");
  r.check(b.read(DSN_REG_IRQ_ENABLE) == 0x1FF, "IRQ_ENABLE changed by the soft resets");
  r.check(b.read(DSN_REG_CYCLES) > cycles_before, "CYCLES cleared by the soft resets");
  r.check(b.read(DSN_REG_TX_FILL) >= fill_before, "TX_FILL cleared by the soft resets");
  const uint32_t status = b.read(DSN_REG_STATUS);
  r.check((status & kLocked) == 0, "STATUS 0x%02x locked right after a receive reset", status);

  // Both sides start again: MFAS 0 and a chain start on transmit, out of frame on receive
  run_frames(b, 26);
  const auto& log = b.tx.frame_log();
  r.check(log.size() > frames_before && log[frames_before].mfas == 0, "first transmit frame after the release has MFAS %d",
          log.size() > frames_before ? log[frames_before].mfas : -1);
  const uint32_t locked = b.read(DSN_REG_STATUS);
  r.check((locked & kLocked) == kLocked, "receiver not locked 26 frames after the release: STATUS 0x%02x", locked);
  finish_loop(r, b, true);
}

// Three errors in every `row_step`-th row of a block, all in columns that are multiples
// of 16. Each of these row components is corrected in its first pass and every flip of it
// crosses into lane 0 of the next set, so the crossing updates of the set queue on one
// store lane and hold up the rest of the sequence.
std::map<uint64_t, std::vector<int>> one_lane_errors(const Bench& b, int64_t block, int row_step) {
  std::map<uint64_t, std::vector<int>> errors;
  const int columns = 512 / 16;
  for (int row = 0; row < dsn::kBlockSize; row += row_step) {
    for (int i = 0; i < 3; ++i) {
      const int column = 16 * ((row + 11 * i) % columns);
      if (column >= dsn::kBlockSize) continue;
      const uint64_t bit = stream_bit(b, block, row, column);
      errors[bit / dsn::kWordBits].push_back(static_cast<int>(bit % dsn::kWordBits));
    }
  }
  return errors;
}

// The one-lane pattern in block 12 over a random line. The design either finishes every
// sequence, and then data, flags and counters equal the model's, or abandons one at
// T_ISSUE, counts it in OVERRUNS and raises IRQ_STATUS.OVERRUN, which drives irq_o while
// enabled. Both clear by the register rules and stay clear on the line that follows. The
// model has no overrun, so the client words are still compared with it. That is stricter
// than the specification, which lets an overrun period decode differently, and holds here
// because the block's later periods finish what was abandoned.
void one_lane_test(Result& r, const RunOptions& o, double ber, int row_step, bool overrun_expected) {
  const int64_t block = 12;
  Bench b(r, o, 80 * kFrame * 4);
  loop_start(b, ber);
  dsn::InterruptRegisters irq;
  b.write(DSN_REG_IRQ_ENABLE, DSN_IRQ_OVERRUN_MASK);
  irq.cycle(0, 0, true, DSN_IRQ_OVERRUN_MASK);
  const auto errors = one_lane_errors(b, block, row_step);
  uint64_t planted = 0;
  for (const auto& word : errors) planted += word.second.size();
  b.line.corrupt = [&](uint64_t word, Word& data) {
    const auto it = errors.find(word);
    if (it == errors.end()) return;
    for (int bit : it->second) data.flip_bit(bit);
  };

  // Quiet before the pattern
  b.run_until([&] { return b.line.words_out() + 4 * kFrame >= period_start_word(b, block); }, 40 * kFrame * 2,
              "words before the pattern");
  const uint32_t overruns_before = b.read(DSN_REG_OVERRUNS);
  uint32_t status = b.read(DSN_REG_IRQ_STATUS) & DSN_IRQ_OVERRUN_MASK;
  r.check(overruns_before == 0 && status == 0, "OVERRUNS %u and overrun bit %u before the pattern", overruns_before,
          status);
  r.check(!b.irq, "irq_o high before the pattern");

  // The pattern and the four periods after it
  b.run_until([&] { return b.line.words_out() >= period_start_word(b, block + 5); }, 40 * kFrame * 2,
              "words after the pattern");
  const uint32_t overruns = b.read(DSN_REG_OVERRUNS);
  irq.cycle(dsn::overrun_cause(overruns_before, overruns), 0, false, 0);
  status = b.read(DSN_REG_IRQ_STATUS);
  r.note("%llu errors planted in block %lld, OVERRUNS %u, IRQ_STATUS 0x%03x", static_cast<unsigned long long>(planted),
         static_cast<long long>(block), overruns, status);
  if (overrun_expected) r.check(overruns > 0, "no overrun from the one-lane pattern at BER %g", ber);
  r.check((status & DSN_IRQ_OVERRUN_MASK) == (irq.status() & DSN_IRQ_OVERRUN_MASK),
          "OVERRUNS %u with IRQ_STATUS 0x%03x", overruns, status);
  r.check(b.irq == irq.irq_settled(), "irq_o %d with IRQ_STATUS 0x%03x and IRQ_ENABLE 0x%03x", b.irq, status,
          irq.enable());

  // Write-one-to-clear and the counter clear, with no overrun left to meet them
  b.write(DSN_REG_IRQ_STATUS, DSN_IRQ_OVERRUN_MASK);
  irq.cycle(0, DSN_IRQ_OVERRUN_MASK, false, 0);
  status = b.read(DSN_REG_IRQ_STATUS);
  irq.cycle(0, 0, false, 0);
  r.check((status & DSN_IRQ_OVERRUN_MASK) == (irq.status() & DSN_IRQ_OVERRUN_MASK),
          "IRQ_STATUS 0x%03x after a write-one-to-clear of the overrun bit", status);
  r.check(b.irq == irq.irq(), "irq_o %d after the overrun bit was cleared", b.irq);
  r.check(b.read(DSN_REG_OVERRUNS) == overruns, "OVERRUNS changed by the write-one-to-clear");
  b.write(DSN_REG_OVERRUNS, 0);
  r.check(b.read(DSN_REG_OVERRUNS) == 0, "OVERRUNS not cleared by a write");

  // The line after the pattern brings no overrun
  run_frames(b, 6);
  r.check((b.read(DSN_REG_IRQ_STATUS) & DSN_IRQ_OVERRUN_MASK) == 0, "overrun bit set again after the pattern");
  r.check(!b.irq, "irq_o high after the pattern");
  finish_loop(r, b, ber == 0);
}

// Every second row at BER 2e-3, which leaves a few hundred updates on the lane and groups
// still to issue at T_ISSUE
void test_overrun_one_lane(Result& r, const RunOptions& o) { one_lane_test(r, o, 2e-3, 2, true); }

// Every third row on a clean line. The queue is not drained by the next period start.
void test_one_lane_clean(Result& r, const RunOptions& o) { one_lane_test(r, o, 0.0, 3, false); }

// The smallest L that LATENCY takes (1,024) on a line with two valid words in three at BER
// 1e-3. A block then starts to depart less than a period after it is complete, so it is
// frozen from the period start at which its set would first be live and is never decoded.
// Data, flags and counters are compared with the model.
void test_latency_min_gapped(Result& r, const RunOptions& o) {
  Bench b(r, o, 60 * kFrame * 6);
  Setup s;
  s.rx_line = Pattern::periodic(2, 3);
  s.ber = 1e-3;
  s.model = false;
  start(b, s);
  b.write(DSN_REG_LATENCY, 1000);
  b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);
  // Release in mid-frame so that the model and the design find the same first FAS
  b.run_until([&] { return b.line.words_out() % kFrame == 100; }, 2 * kFrame, "mid-frame point");
  b.write(DSN_REG_CTRL, 0);
  b.run(2);
  b.read_build();
  r.check(b.latency == 1024, "L in use %u with 1000 written, 1024 expected", b.latency);
  b.start_rx_model(b.rx_config());
  b.rule.set_warmup_frames(warmup_for(1e-3));
  // Every block is frozen the same way, and 16 frames bring six whole blocks after the lock
  run_frames(b, frames_scaled(o, 16));
  finish_loop(r, b, false);
  r.note("model: %llu rows flagged, %llu early departures",
         static_cast<unsigned long long>(b.model->counters().uncorrectable_rows),
         static_cast<unsigned long long>(b.model->counters().early_departures));
}

}  // namespace

const std::vector<TestCase>& cover_test_cases() {
  static const std::vector<TestCase> cases = {
      {"early_departure", test_early_departure, Set::kCi},
      {"signal_degrade", test_signal_degrade, Set::kCi},
      {"tx_client_stop", test_tx_client_stop, Set::kCi},
      {"tx_mode_positions", test_tx_mode_positions, Set::kCi},
      {"reset_soft_both", test_reset_soft_both, Set::kCi},
      {"overrun_one_lane", test_overrun_one_lane, Set::kCi},
      {"one_lane_clean", test_one_lane_clean, Set::kCi},
      {"latency_min_gapped", test_latency_min_gapped, Set::kCi},
      {"overrun", test_overrun, Set::kExtra},
  };
  return cases;
}

}  // namespace tb
