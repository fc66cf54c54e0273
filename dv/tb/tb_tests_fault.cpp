// Top-level tests: tests aimed at single faults
#include <algorithm>
#include <cstdio>
#include <utility>
#include <vector>

#include "tb_test_util.h"

namespace tb {

namespace {

// Transmit line across the multiframe boundary, bit-exact against the transmit model. After
// reset only the first block is a chain start, so a second multiframe must not start one.
void test_tx_multiframe(Result& r, const RunOptions& o) {
  const uint64_t frames = dsn::kMfFrames + 6;
  Bench b(r, o, (frames + 40) * kFrame * 3);
  b.feed_rx_line = false;
  Setup s;
  s.model = false;
  s.client_rate = 0.9;
  start(b, s);
  run_frames(b, frames);

  const auto& log = b.tx.frame_log();
  r.check(b.tx.frames() >= frames, "only %llu frames checked", static_cast<unsigned long long>(b.tx.frames()));
  int wrong = 0;
  for (size_t i = 0; i < log.size(); ++i) wrong += log[i].mfas != static_cast<int>(i % dsn::kMfFrames);
  r.check(wrong == 0, "%d frames with MFAS out of sequence", wrong);
  r.note("tx: %llu frames bit-exact, %llu payload words, %llu fill words",
         static_cast<unsigned long long>(b.tx.frames()), static_cast<unsigned long long>(b.tx.payload_words()),
         static_cast<unsigned long long>(b.tx.fill_words()));
}

// Far-end restart at MFAS 0 with the frame where the old one was. The receiver stays in
// frame, so only the MFAS mismatches can take the multiframe lock away. Only the status and
// interrupt registers are checked here.
void test_mf_lock_loss(Result& r, const RunOptions& o) {
  Bench b(r, o, 90 * kFrame * 4);
  b.check_latency_rule = false;
  Setup s;
  s.model = false;
  start(b, s);
  run_frames(b, 12);
  uint32_t status = b.read(DSN_REG_STATUS);
  r.check((status & kLocked) == kLocked, "not locked before the restart: STATUS 0x%02x", status);
  b.write(DSN_REG_IRQ_STATUS, DSN_IRQ_ALL_MASK);

  stop_tx_at_frame_boundary(b);
  b.run(20);
  b.write(DSN_REG_CTRL, DSN_CTRL_TX_RESET_MASK);
  b.run(8);
  b.tx.datapath_reset();
  b.write(DSN_REG_CTRL, 0);
  b.run(8);
  b.tx_ready = Pattern::always();

  // Five mismatches take the lock away, and two frames in sequence bring it back
  bool lost = false;
  for (uint64_t waited = 0; waited < 12 * kFrame && !lost; waited += 64) {
    b.run(64);
    lost = !(b.read(DSN_REG_STATUS) & DSN_STATUS_MF_LOCKED_MASK);
  }
  r.check(lost, "multiframe lock not lost within 12 frames of the restart");
  run_frames(b, 8);
  const uint32_t irq = b.read(DSN_REG_IRQ_STATUS);
  r.check(irq & DSN_IRQ_MF_LOST_MASK, "IRQ_STATUS.MF_LOST not set: 0x%03x", irq);
  r.check(!(irq & DSN_IRQ_OOF_MASK), "OOF raised although the frame position did not change: 0x%03x", irq);
  status = b.read(DSN_REG_STATUS);
  r.check((status & kLocked) == kLocked, "not locked again: STATUS 0x%02x", status);
}

// The far end restarts at MFAS 0 where MFAS 20 was due, with its frame where the old one
// was. The receiver stays in frame, loses the multiframe lock after five mismatches,
// flushes and locks again. Data, flags and counters are compared with the model.
void mf_restart(Result& r, const RunOptions& o, double ber) {
  Bench b(r, o, 90 * kFrame * 4);
  loop_start(b, ber);
  run_frames(b, 20);
  stop_tx_at_frame_boundary(b);
  r.check(b.tx.line_words() == 20 * kFrame, "transmit line stopped after %llu words, not at MFAS 20",
          static_cast<unsigned long long>(b.tx.line_words()));
  b.write(DSN_REG_CTRL, DSN_CTRL_TX_RESET_MASK);
  b.run(8);
  b.tx.datapath_reset();
  b.write(DSN_REG_CTRL, 0);
  b.tx_ready = Pattern::always();
  run_frames(b, 34);
  const uint32_t status = b.read(DSN_REG_STATUS);
  r.check((status & kLocked) == kLocked, "not locked again 34 frames after the restart: STATUS 0x%02x", status);
  r.check(b.model->counters().flushes >= 2 && b.model->counters().oof_events == 0,
          "model saw %llu flushes and %llu OOF events, a flush at the restart and none out of frame expected",
          static_cast<unsigned long long>(b.model->counters().flushes),
          static_cast<unsigned long long>(b.model->counters().oof_events));
  finish_loop(r, b, false);
  r.check(b.rx.mismatched() == 0, "%llu client words differ from the model",
          static_cast<unsigned long long>(b.rx.mismatched()));
}

void test_mf_restart_ber0(Result& r, const RunOptions& o) { mf_restart(r, o, 0.0); }
void test_mf_restart_ber2e3(Result& r, const RunOptions& o) { mf_restart(r, o, 2e-3); }

// LOF from reset on a clean stream that starts at a frame boundary. The FAS of frame 1
// confirms, so frames 1 to 16 are the first 16 frames in frame and the FAS of frame 17
// ends them. STATUS.LOF must read 1 up to the arrival of the line word that completes
// that FAS and 0 from a few cycles after it.
void test_lof_clear_cycle(Result& r, const RunOptions& o) {
  constexpr uint64_t kClearFrame = 17;
  constexpr uint64_t kSettle = 16;
  Bench b(r, o, 30 * kFrame * 4);
  loop_start(b, 0.0);
  const uint64_t fas_end = b.line.stream_bit_of_tx_word(kClearFrame * kFrame) + 47;
  r.check((b.read(DSN_REG_STATUS) & DSN_STATUS_LOF_MASK) != 0, "STATUS.LOF clear after reset");

  // The model's own clear, by arrival cycle
  uint64_t model_clear = UINT64_MAX;
  b.each_cycle = [&] {
    if (model_clear == UINT64_MAX && !b.model->status().lof) model_clear = b.cycle();
  };

  // Back-to-back reads from two frames before the FAS to 64 words after it
  std::vector<std::pair<uint64_t, bool>> reads;
  b.run_until([&] { return b.line.words_out() + 2 * kFrame >= fas_end / dsn::kWordBits; }, 24 * kFrame * 2,
              "two frames before the FAS of frame 17");
  while (!b.line.has_arrived(fas_end + 64 * dsn::kWordBits)) {
    const uint32_t status = b.read(DSN_REG_STATUS);
    reads.emplace_back(b.cycle() - 1, (status & DSN_STATUS_LOF_MASK) != 0);
  }
  b.each_cycle = nullptr;
  const uint64_t arrival = b.line.arrival_of_bit(fas_end);

  uint64_t last_set = 0;
  uint64_t first_clear = UINT64_MAX;
  uint64_t early = 0;
  uint64_t late = 0;
  for (const auto& read : reads) {
    if (read.second) last_set = std::max(last_set, read.first);
    if (!read.second) first_clear = std::min(first_clear, read.first);
    early += !read.second && read.first < arrival;
    late += read.second && read.first >= arrival + kSettle;
  }
  r.note("FAS of frame %llu arrived in cycle %llu; model cleared LOF in cycle %llu; STATUS.LOF read 1 last in cycle "
         "%llu and 0 first in cycle %llu, over %zu reads",
         static_cast<unsigned long long>(kClearFrame), static_cast<unsigned long long>(arrival),
         static_cast<unsigned long long>(model_clear), static_cast<unsigned long long>(last_set),
         static_cast<unsigned long long>(first_clear), reads.size());
  r.check(model_clear == arrival, "model cleared LOF in cycle %llu, the FAS that ends frame 16 arrived in cycle %llu",
          static_cast<unsigned long long>(model_clear), static_cast<unsigned long long>(arrival));
  r.check(early == 0, "STATUS.LOF read 0 in %llu reads before the FAS that ends the 16th frame in frame arrived, "
          "first in cycle %llu, %lld cycles before it", static_cast<unsigned long long>(early),
          static_cast<unsigned long long>(first_clear),
          static_cast<long long>(arrival) - static_cast<long long>(first_clear));
  r.check(late == 0, "STATUS.LOF read 1 in %llu reads %llu or more cycles after that FAS arrived, last in cycle %llu",
          static_cast<unsigned long long>(late), static_cast<unsigned long long>(kSettle),
          static_cast<unsigned long long>(last_set));
  r.check(first_clear != UINT64_MAX && last_set > 0, "STATUS.LOF did not change over the reads");
  finish_loop(r, b, false);
}

// A build without the RS codec never sends RS frames. TX_MODE.MODE reads 0 and ignores
// writes, as ERRINS does without the error inserter, so a transmit reset after a write of
// 1 starts a staircase stream that announces staircase in overhead byte 7.
void test_tx_mode_without_codec(Result& r, const RunOptions& o) {
  Bench b(r, o, 40 * kFrame * 4);
  b.tx_ready = Pattern::never();
  b.power_on();
  b.read_build();
  if (b.rs_built) throw Skip{"the RS codec is in this build (BUILD bit 0 is 1)"};
  b.set_rx_force(2);
  b.write(DSN_REG_TX_MODE, DSN_TX_MODE_MODE_MASK);
  b.write(DSN_REG_CTRL, DSN_CTRL_TX_RESET_MASK);
  b.run(8);
  b.tx.datapath_reset();
  b.write(DSN_REG_CTRL, 0);
  uint32_t mode = b.read(DSN_REG_TX_MODE);
  r.check(mode == 0, "TX_MODE reads 0x%03x after a write of 1 and a transmit reset, 0 expected", mode);

  // Mode byte of every frame on the line, descrambled
  const uint8_t key = dsn::scrambler_keystream_bytes()[7];
  uint64_t frames = 0;
  uint64_t rs_bytes = 0;
  b.line.corrupt = [&](uint64_t word, Word& data) {
    if (word % kFrame) return;
    ++frames;
    rs_bytes += (data.byte(7) ^ key) != 0;
  };
  b.client.set_pattern(Pattern::always());
  b.tx_ready = Pattern::always();
  b.start_rx_model(b.rx_config());
  run_frames(b, 8);
  mode = b.read(DSN_REG_TX_MODE);
  const uint32_t status = b.read(DSN_REG_STATUS);
  r.check(mode == 0, "TX_MODE reads 0x%03x eight frames after the reset, 0 expected", mode);
  r.check(!(status & DSN_STATUS_TX_RS_MASK), "STATUS 0x%02x shows transmit mode RS", status);
  run_frames(b, 16);
  // The run is too short for the steady-state rule, so every word is held to BER 0
  finish_loop(r, b, false);
  r.check(b.rule.payload_bit_errors() == 0, "%llu payload bit errors in the client words, 0 expected",
          static_cast<unsigned long long>(b.rule.payload_bit_errors()));
  r.note("%llu frames on the line, %llu with a mode byte other than 00", static_cast<unsigned long long>(frames),
         static_cast<unsigned long long>(rs_bytes));
  r.check(frames >= 24 && rs_bytes == 0, "%llu of %llu frames announce a mode other than staircase",
          static_cast<unsigned long long>(rs_bytes), static_cast<unsigned long long>(frames));
  r.check(b.rx.mismatched() == 0, "%llu client words differ from the model",
          static_cast<unsigned long long>(b.rx.mismatched()));
}

}  // namespace

const std::vector<TestCase>& fault_test_cases() {
  static const std::vector<TestCase> cases = {
      {"tx_multiframe", test_tx_multiframe, Set::kCiLite},
      {"mf_lock_loss", test_mf_lock_loss, Set::kCi},
      {"mf_restart_ber0", test_mf_restart_ber0, Set::kCi},
      {"mf_restart_ber2e-3", test_mf_restart_ber2e3, Set::kCi},
      {"lof_clear_cycle", test_lof_clear_cycle, Set::kCi},
      {"tx_mode_without_codec", test_tx_mode_without_codec, Set::kCiLite},
  };
  return cases;
}

}  // namespace tb
