// Top-level tests: cover-point tests
#include <cstdio>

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

// Signal degrade raised at BER 1e-3 against a low threshold, and cleared at BER 0. Flips
// land once a period, about every second frame time, so one frame time decides.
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

  b.line.set_ber(0);
  run_frames(b, 24);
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
// sequence run past T_ISSUE. No overrun came of it, so the test is kept out of CI as a probe
// for the overrun cover points. The design may differ from the model in an overrun period,
// so client words are held to the latency rule only.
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

}  // namespace

const std::vector<TestCase>& cover_test_cases() {
  static const std::vector<TestCase> cases = {
      {"early_departure", test_early_departure, Set::kCi},
      {"signal_degrade", test_signal_degrade, Set::kCi},
      {"tx_client_stop", test_tx_client_stop, Set::kCi},
      {"tx_mode_positions", test_tx_mode_positions, Set::kCi},
      {"overrun", test_overrun, Set::kExtra},
  };
  return cases;
}

}  // namespace tb
