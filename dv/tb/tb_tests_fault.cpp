// Top-level tests: tests aimed at single faults
#include <algorithm>
#include <cstdio>
#include <memory>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "tb_test_util.h"

#include "Vdsn_fec.h"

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

// The far end's client places, after scrambling, the FAS and a byte that counts like the
// MFAS at payload word 10 of every frame, which is frame byte 656 of row 0. Frame 0 takes
// no client word, because the client starts after the framer has begun it, and every
// later frame takes 238, so client word n lands in frame 1 + n / 238 as payload word
// n mod 238. The receiver leaves its reset a few words into a frame, after the true FAS
// and before the image, so it goes in frame on the image.
//
// The image's frames do not decode. With the receiver in frame on the image from the
// start frame s0 + 1 and locked at s0 + 2, the first whole block is not decoded, the
// next gives no result because the block before it was not decoded, and the four after
// it fail. The fourth of them starts by s0 + 14 and freezes about five periods later,
// by s0 + 24. The aligner leaves at the next FAS of the image, and the true FAS follows
// within a frame and confirms a frame later, so the receiver is in frame on the true
// position by s0 + 27. Its first payload word is then delivered L + D_RX cycles after
// the arrival of its last byte.
// An exact FAS at payload word 10 of every frame, placed after scrambling
constexpr int kImageWord = 10;
constexpr int kImageByte = dsn::kOhBytes + kImageWord * dsn::kWordBytes;
constexpr uint8_t kFasImage[6] = {0xF6, 0xF6, 0xF6, 0x28, 0x28, 0x28};

// Frames on the line from frame 1 on, and those whose word 10 carries the image
struct ImageCount {
  uint64_t images = 0;
  uint64_t line_frames = 0;
};

// The image, and after it a byte that the receiver descrambles as an MFAS that counts on,
// with the scrambler byte of frame byte 6
void place_counting_image(Bench& b) {
  const std::vector<uint8_t>* key = &dsn::scrambler_keystream_bytes();
  b.client.shape = [&b, key](Word& word) {
    const uint64_t sequence = b.history.size();
    if (sequence % dsn::kPayloadWords != kImageWord) return;
    const uint64_t frame = 1 + sequence / dsn::kPayloadWords;
    for (int i = 0; i < 6; ++i) word.set_byte(i, (*key)[kImageByte + i] ^ kFasImage[i]);
    word.set_byte(6, (*key)[kImageByte + 6] ^ (*key)[6] ^ static_cast<uint8_t>((frame + 37) % dsn::kMfFrames));
  };
}

// Counts the image on the line, and with an mfas of 0 or more the byte after it as well
void count_images(Bench& b, ImageCount& count, int mfas = -1) {
  const std::vector<uint8_t>* key = &dsn::scrambler_keystream_bytes();
  b.line.corrupt = [&count, key, mfas](uint64_t word, Word& data) {
    if (word % kFrame != kImageWord || word < kFrame) return;
    ++count.line_frames;
    bool image = mfas < 0 || (data.byte(kImageByte % dsn::kWordBytes + 6) ^ (*key)[6]) == mfas;
    for (int i = 0; i < 6; ++i) image &= data.byte(kImageByte % dsn::kWordBytes + i) == kFasImage[i];
    count.images += image;
  };
}

void test_fas_image_payload(Result& r, const RunOptions& o) {
  constexpr uint64_t kRecoverFrames = 27;
  constexpr uint64_t kFrames = 44;
  Bench b(r, o, (kFrames + 60) * kFrame * 4);
  b.tx_ready = Pattern::never();
  b.power_on();
  b.read_build();
  b.set_rx_force(2);
  b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);

  place_counting_image(b);
  ImageCount count;
  count_images(b, count);
  b.client.set_pattern(Pattern::always());
  b.run(300);
  b.tx_ready = Pattern::always();
  b.run_until([&] { return b.line.words_out() >= 2 * kFrame + 1; }, 4 * kFrame, "frame 2 on the line");
  b.write(DSN_REG_CTRL, 0);
  b.run(2);
  const uint64_t start_word = b.line.words_out();
  const uint64_t start_cycle = b.cycle();
  b.start_rx_model(b.rx_config());
  r.check(start_word % kFrame < static_cast<uint64_t>(kImageWord),
          "the receiver started at word %llu of a frame, after the image", static_cast<unsigned long long>(start_word % kFrame));

  // Client words that carry the far end's data, and the first of them
  uint64_t words = 0;
  uint64_t far_end = 0;
  uint64_t other_after = 0;
  uint64_t first_far_end = UINT64_MAX;
  b.each_cycle = [&] {
    if (!b.rx_valid) return;
    Word data;
    for (int i = 0; i < 8; ++i)
      data.w[i] = uint64_t{b.top()->rx_client_tdata_o[2 * i]} | uint64_t{b.top()->rx_client_tdata_o[2 * i + 1]} << 32;
    ++words;
    if (b.history.find(data)) {
      ++far_end;
      first_far_end = std::min(first_far_end, b.cycle());
    } else if (first_far_end != UINT64_MAX) {
      ++other_after;
    }
  };
  run_frames(b, kFrames);
  const uint32_t status = b.read(DSN_REG_STATUS);
  b.each_cycle = nullptr;
  const dsn::RxStatus model = b.model->status();
  const dsn::Counters counters = b.model->counters();
  const uint64_t bound = start_cycle + kRecoverFrames * kFrame + b.latency + b.d_rx + kFrame;
  r.note("receiver started at line word %llu in cycle %llu; %llu client words, %llu of them the far end's data, the "
         "first in cycle %llu (bound %llu), %llu others after it; STATUS 0x%02x; model in frame %d at bit offset %d, "
         "%llu failed and %llu passed decode results, %llu exits",
         static_cast<unsigned long long>(start_word), static_cast<unsigned long long>(start_cycle),
         static_cast<unsigned long long>(words), static_cast<unsigned long long>(far_end),
         static_cast<unsigned long long>(first_far_end), static_cast<unsigned long long>(bound),
         static_cast<unsigned long long>(other_after), status, model.in_frame, model.bit_offset,
         static_cast<unsigned long long>(counters.decode_failures),
         static_cast<unsigned long long>(counters.decode_passes),
         static_cast<unsigned long long>(counters.decode_exits));
  r.check(count.images == count.line_frames && count.images >= kFrames, "%llu of %llu frames carry the image at word 10",
          static_cast<unsigned long long>(count.images), static_cast<unsigned long long>(count.line_frames));
  r.check(model.in_frame && model.mf_locked && model.bit_offset == 0 && counters.decode_exits == 1,
          "model ends in frame %d, multiframe lock %d, at bit offset %d after %llu exits, the true frame at offset 0 "
          "after one exit expected", model.in_frame, model.mf_locked, model.bit_offset,
          static_cast<unsigned long long>(counters.decode_exits));
  // The model places the exit exactly only when no result falls near a frame start
  r.check(counters.decode_unsure == 0, "the model cannot place the exit: %llu frame starts unsure",
          static_cast<unsigned long long>(counters.decode_unsure));
  r.check((status & kLocked) == kLocked, "STATUS 0x%02x at the end, in frame and multiframe lock expected", status);
  r.check(first_far_end <= bound && other_after == 0,
          "first client word of the far end's data in cycle %llu, by cycle %llu expected; %llu of %llu client words "
          "carry the far end's data, %llu other words after the first of them",
          static_cast<unsigned long long>(first_far_end), static_cast<unsigned long long>(bound),
          static_cast<unsigned long long>(far_end), static_cast<unsigned long long>(words),
          static_cast<unsigned long long>(other_after));
  finish_loop(r, b, false);
  r.check(b.rx.mismatched() == 0, "%llu client words differ from the model",
          static_cast<unsigned long long>(b.rx.mismatched()));
}

// The far end's client repeats one pattern of 238 words, whose word 10 carries, after
// scrambling, the FAS and a constant byte in place of the MFAS at payload word 10 of
// every frame. The receiver leaves its reset after the true FAS of frame 2 and goes in
// frame on the image, whose MFAS never locks, so nothing is decoded and no result
// comes. The watchdog leaves the image at its 1,024th word 0 after the confirming FAS
// (frame 3 + 1,024), the true FAS follows within the frame and confirms a frame later,
// and the far end's data is then delivered as the model gives it.
void test_fas_image_constant_mfas(Result& r, const RunOptions& o) {
  constexpr uint64_t kWatchdogFrames = 1024;
  constexpr uint64_t kRecoverFrames = 3 + kWatchdogFrames + 4;
  const uint64_t frames = kRecoverFrames + 40;
  Bench b(r, o, (frames + 60) * kFrame * 2);
  b.tx_ready = Pattern::never();
  b.power_on();
  b.read_build();
  b.set_rx_force(2);
  b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);

  const std::vector<uint8_t>& key = dsn::scrambler_keystream_bytes();
  constexpr uint8_t kImageMfas = 0x5A;
  std::vector<Word> pattern(dsn::kPayloadWords);
  dsn::Xoshiro256 rng(dsn::named_seed("fas image constant mfas"));
  for (Word& word : pattern) word = random_word(rng);
  for (int i = 0; i < 6; ++i) pattern[kImageWord].set_byte(i, key[kImageByte + i] ^ kFasImage[i]);
  pattern[kImageWord].set_byte(6, key[kImageByte + 6] ^ key[6] ^ kImageMfas);
  b.client.shape = [&](Word& word) { word = pattern[b.history.size() % dsn::kPayloadWords]; };
  // Every client word recurs once a frame, so the latency rule cannot tell which copy
  // a delivered word is. The scoreboard still holds every word to the model's cycle.
  b.check_latency_rule = false;

  // Frames whose line word 10 carries the image and the constant byte, from frame 1 on
  ImageCount count;
  count_images(b, count, kImageMfas);
  b.client.set_pattern(Pattern::always());
  b.run(300);
  b.tx_ready = Pattern::always();
  b.run_until([&] { return b.line.words_out() >= 2 * kFrame + 1; }, 4 * kFrame, "frame 2 on the line");
  b.write(DSN_REG_CTRL, 0);
  b.run(2);
  const uint64_t start_word = b.line.words_out();
  const uint64_t start_cycle = b.cycle();
  b.start_rx_model(b.rx_config());
  r.check(start_word % kFrame < static_cast<uint64_t>(kImageWord),
          "the receiver started at word %llu of a frame, after the image",
          static_cast<unsigned long long>(start_word % kFrame));

  // Client words and the first of the far end's data
  uint64_t words = 0;
  uint64_t far_end = 0;
  uint64_t other_after = 0;
  uint64_t first_far_end = UINT64_MAX;
  b.each_cycle = [&] {
    if (!b.rx_valid) return;
    Word data;
    for (int i = 0; i < 8; ++i)
      data.w[i] = uint64_t{b.top()->rx_client_tdata_o[2 * i]} | uint64_t{b.top()->rx_client_tdata_o[2 * i + 1]} << 32;
    ++words;
    if (b.history.find(data)) {
      ++far_end;
      first_far_end = std::min(first_far_end, b.cycle());
    } else if (first_far_end != UINT64_MAX) {
      ++other_after;
    }
  };

  // In frame on the image, and still there just before the watchdog's limit
  run_frames(b, 20);
  const uint32_t early_status = b.read(DSN_REG_STATUS);
  const dsn::RxStatus early = b.model->status();
  r.check(early.in_frame && !early.mf_locked && early.bit_offset != 0 && (early_status & kLocked) ==
              DSN_STATUS_IN_FRAME_MASK,
          "20 frames in: model in frame %d, multiframe lock %d, bit offset %d, STATUS 0x%02x; in frame on the image "
          "without multiframe lock expected", early.in_frame, early.mf_locked, early.bit_offset, early_status);
  run_frames(b, kWatchdogFrames - 20 - 8);
  const uint32_t before_oof = b.read(DSN_REG_OOF_EVENTS);
  r.check(before_oof == 0 && b.model->counters().oof_events == 0,
          "OOF_EVENTS reads %u, model %llu, some frames before the watchdog's limit, 0 expected", before_oof,
          static_cast<unsigned long long>(b.model->counters().oof_events));
  run_frames(b, frames - kWatchdogFrames + 8);
  const uint32_t status = b.read(DSN_REG_STATUS);
  const uint32_t oof_events = b.read(DSN_REG_OOF_EVENTS);
  b.each_cycle = nullptr;
  const dsn::RxStatus model = b.model->status();
  const dsn::Counters counters = b.model->counters();
  const uint64_t bound = start_cycle + (kRecoverFrames + 1) * kFrame + b.latency + b.d_rx + kFrame;
  r.note("receiver started at line word %llu in cycle %llu; %llu client words, %llu of them the far end's data, the "
         "first in cycle %llu (bound %llu), %llu others after it; STATUS 0x%02x, OOF_EVENTS %u; model in frame %d at "
         "bit offset %d, %llu watchdog exits, %llu decode exits, %llu results, %llu unsure",
         static_cast<unsigned long long>(start_word), static_cast<unsigned long long>(start_cycle),
         static_cast<unsigned long long>(words), static_cast<unsigned long long>(far_end),
         static_cast<unsigned long long>(first_far_end), static_cast<unsigned long long>(bound),
         static_cast<unsigned long long>(other_after), status, oof_events, model.in_frame, model.bit_offset,
         static_cast<unsigned long long>(counters.watchdog_exits), static_cast<unsigned long long>(counters.decode_exits),
         static_cast<unsigned long long>(counters.decode_passes + counters.decode_failures),
         static_cast<unsigned long long>(counters.decode_unsure));
  r.check(count.images == count.line_frames && count.images >= frames, "%llu of %llu frames carry the image at word 10",
          static_cast<unsigned long long>(count.images), static_cast<unsigned long long>(count.line_frames));
  r.check(model.in_frame && model.mf_locked && model.bit_offset == 0 && counters.watchdog_exits == 1 &&
              counters.decode_exits == 0 && counters.oof_events == 1,
          "model ends in frame %d, multiframe lock %d, at bit offset %d after %llu watchdog exits, %llu decode exits "
          "and %llu OOF entries; the true frame at offset 0 after one watchdog exit expected",
          model.in_frame, model.mf_locked, model.bit_offset, static_cast<unsigned long long>(counters.watchdog_exits),
          static_cast<unsigned long long>(counters.decode_exits), static_cast<unsigned long long>(counters.oof_events));
  r.check(counters.decode_unsure == 0, "the model cannot place the exit: %llu frame starts unsure",
          static_cast<unsigned long long>(counters.decode_unsure));
  r.check(oof_events == 1, "OOF_EVENTS reads %u, 1 expected", oof_events);
  r.check((status & kLocked) == kLocked, "STATUS 0x%02x at the end, in frame and multiframe lock expected", status);
  r.check(first_far_end <= bound && far_end > 20 * dsn::kPayloadWords && other_after == 0,
          "first client word of the far end's data in cycle %llu, by cycle %llu expected; %llu of %llu client words "
          "carry the far end's data, %llu other words after the first of them",
          static_cast<unsigned long long>(first_far_end), static_cast<unsigned long long>(bound),
          static_cast<unsigned long long>(far_end), static_cast<unsigned long long>(words),
          static_cast<unsigned long long>(other_after));
  finish_loop(r, b, false);
  r.check(b.rx.mismatched() == 0, "%llu client words differ from the model",
          static_cast<unsigned long long>(b.rx.mismatched()));
}

// The image of fas_image_payload on an RS far end, with RX_MODE.FORCE 3. The mode is
// known from the frame that completes the lock on the image, so its rows are decoded,
// and every codeword of such a frame is uncorrectable. The fourth failed frame counts
// by about s0 + 6, the aligner leaves at the next FAS of the image, and the true FAS
// follows within a frame and confirms a frame later. Two frames in sequence give the
// lock again, so the far end's data is delivered from about s0 + 10 on.
//
// An RS frame result counts up to 600 cycles after the last word of its row 3, which
// spans the next two frame starts, so the frame at which the aligner leaves is open
// and no model can follow the words exactly. The run has no model, and every word is
// held to the rules that do not depend on that frame.
void test_rs_image_leave(Result& r, const RunOptions& o) {
  constexpr uint64_t kRecoverFrames = 13;
  constexpr uint64_t kFrames = 30;
  constexpr uint32_t kRsCodewords = 4 * 16;
  Bench b(r, o, (kFrames + 60) * kFrame * 4);
  b.tx_ready = Pattern::never();
  b.power_on();
  b.read_build();
  require_rs(b);
  b.set_rx_force(3);

  // Far end in RS from its own reset, at MFAS 0, with the receive datapath held in reset
  b.write(DSN_REG_CTRL, DSN_CTRL_TX_RESET_MASK);
  b.write(DSN_REG_TX_MODE, 1);
  b.write(DSN_REG_CTRL, DSN_CTRL_RX_RESET_MASK);
  b.run(8);
  b.tx.datapath_reset();
  b.tx.set_mode_register(Mode::kRs);

  place_counting_image(b);
  ImageCount count;
  count_images(b, count);
  b.client.set_pattern(Pattern::always());
  b.run(300);
  b.tx_ready = Pattern::always();
  b.run_until([&] { return b.line.words_out() >= 2 * kFrame + 1; }, 4 * kFrame, "frame 2 on the line");
  b.write(DSN_REG_CTRL, 0);
  b.run(2);
  const uint64_t start_word = b.line.words_out();
  const uint64_t start_cycle = b.cycle();
  b.rule.set_delay(b.latency + b.d_rx);
  r.check(start_word % kFrame < static_cast<uint64_t>(kImageWord),
          "the receiver started at word %llu of a frame, after the image", static_cast<unsigned long long>(start_word % kFrame));

  // Client words: the far end's data, and before its first word the image frames' words,
  // which must be flagged in RS mode
  uint64_t words = 0;
  uint64_t far_end = 0;
  uint64_t far_end_flagged = 0;
  uint64_t other_after = 0;
  uint64_t image_words = 0;
  uint64_t image_unflagged = 0;
  uint64_t image_uncorrectable = 0;
  uint64_t first_far_end = UINT64_MAX;
  std::vector<std::pair<uint64_t, uint64_t>> image_frames;  // words and uncorrectable words
  const ClientHistory& history = b.history;
  b.each_cycle = [&] {
    if (!b.rx_valid) return;
    Word data;
    for (int i = 0; i < 8; ++i)
      data.w[i] = uint64_t{b.top()->rx_client_tdata_o[2 * i]} | uint64_t{b.top()->rx_client_tdata_o[2 * i + 1]} << 32;
    const uint8_t user = b.top()->rx_client_tuser_o;
    ++words;
    if (history.find(data)) {
      ++far_end;
      far_end_flagged += (user & (dsn::kUserUncorrectable | dsn::kUserUnprotected)) != 0;
      first_far_end = std::min(first_far_end, b.cycle());
    } else if (first_far_end != UINT64_MAX) {
      ++other_after;
    } else {
      ++image_words;
      if ((user & dsn::kUserFrameStart) || image_frames.empty()) image_frames.emplace_back(0, 0);
      ++image_frames.back().first;
      image_frames.back().second += (user & dsn::kUserUncorrectable) != 0;
      image_unflagged += (user & dsn::kUserRsMode) == 0 ||
                         (user & (dsn::kUserUncorrectable | dsn::kUserUnprotected)) == 0;
      image_uncorrectable += (user & dsn::kUserUncorrectable) != 0;
    }
  };
  run_frames(b, kFrames);
  const uint32_t status = b.read(DSN_REG_STATUS);
  const uint32_t mode = b.read(DSN_REG_RX_MODE);
  const uint32_t oof_events = b.read(DSN_REG_OOF_EVENTS);
  const uint32_t uncorrectable = b.read(DSN_REG_UNCORR_CW);
  const uint32_t corrected = b.read(DSN_REG_CORR_ONES) + b.read(DSN_REG_CORR_ZEROS);
  b.each_cycle = nullptr;
  const uint64_t bound = start_cycle + kRecoverFrames * kFrame + b.latency + b.d_rx + kFrame;
  r.note("receiver started at line word %llu in cycle %llu; %llu client words, %llu of the image frames (%llu "
         "uncorrectable, %llu unflagged or not in RS mode) before the first of the far end's %llu (%llu flagged) in "
         "cycle %llu, bound %llu, %llu others after it; STATUS 0x%02x, RX_MODE 0x%03x, OOF_EVENTS %u, UNCORR_CW %u, "
         "corrected bits %u",
         static_cast<unsigned long long>(start_word), static_cast<unsigned long long>(start_cycle),
         static_cast<unsigned long long>(words), static_cast<unsigned long long>(image_words),
         static_cast<unsigned long long>(image_uncorrectable), static_cast<unsigned long long>(image_unflagged),
         static_cast<unsigned long long>(far_end), static_cast<unsigned long long>(far_end_flagged),
         static_cast<unsigned long long>(first_far_end), static_cast<unsigned long long>(bound),
         static_cast<unsigned long long>(other_after), status, mode, oof_events, uncorrectable, corrected);
  r.check(count.images == count.line_frames && count.images >= kFrames, "%llu of %llu frames carry the image at word 10",
          static_cast<unsigned long long>(count.images), static_cast<unsigned long long>(count.line_frames));
  r.check(image_words > 0 && image_unflagged == 0 && image_uncorrectable > 0,
          "%llu words of the image frames, %llu of them unflagged or not in RS mode and %llu uncorrectable",
          static_cast<unsigned long long>(image_words), static_cast<unsigned long long>(image_unflagged),
          static_cast<unsigned long long>(image_uncorrectable));
  // Every image frame that arrived whole in lock was decoded and keeps its flags across
  // the flush, so only the last one, which the new position may cut, can have words
  // without the uncorrectable flag
  std::string per_frame;
  uint64_t short_frames = 0;
  for (size_t i = 0; i < image_frames.size(); ++i) {
    per_frame += " " + std::to_string(image_frames[i].second) + "/" + std::to_string(image_frames[i].first);
    short_frames += i + 1 < image_frames.size() && image_frames[i].second != image_frames[i].first;
  }
  r.note("uncorrectable words of the delivered image frames:%s", per_frame.c_str());
  r.check(image_frames.size() >= 2 && short_frames == 0,
          "%llu of %zu delivered image frames before the last have words without the uncorrectable flag:%s",
          static_cast<unsigned long long>(short_frames), image_frames.size(), per_frame.c_str());
  // Every codeword of a decoded image frame fails and the far end's frames are clean, so
  // at least the four failed frames count in whole
  r.check(uncorrectable >= 4 * kRsCodewords, "UNCORR_CW reads %u, at least %u expected", uncorrectable,
          4 * kRsCodewords);
  r.check(oof_events == 1, "OOF_EVENTS reads %u, one exit expected", oof_events);
  r.check((status & kLocked) == kLocked, "STATUS 0x%02x at the end, in frame and multiframe lock expected", status);
  r.check(mode == (3 | DSN_RX_MODE_CURRENT_MASK), "RX_MODE 0x%03x at the end, RS forced and in use expected", mode);
  r.check(first_far_end <= bound && other_after == 0,
          "first client word of the far end's data in cycle %llu, by cycle %llu expected; %llu of %llu client words "
          "carry the far end's data, %llu other words after the first of them",
          static_cast<unsigned long long>(first_far_end), static_cast<unsigned long long>(bound),
          static_cast<unsigned long long>(far_end), static_cast<unsigned long long>(words),
          static_cast<unsigned long long>(other_after));
  // The first far-end words leave L + D_RX after their arrival, about ten frame times
  r.check(far_end >= (kFrames - kRecoverFrames - 11) * dsn::kPayloadWords && far_end_flagged == 0,
          "%llu client words of the far end's data, %llu of them flagged", static_cast<unsigned long long>(far_end),
          static_cast<unsigned long long>(far_end_flagged));
  b.drain();
  print_rx_summary(r, b);
  r.check(b.rule.latency_errors() == 0, "%llu client words off the latency rule",
          static_cast<unsigned long long>(b.rule.latency_errors()));
}

// ---------------------------------------------------------------------------
// A new lock whose blocks take the numbers of blocks still departing

// Receive line words from a far end of the testbench's own. Its chain starts at MFAS 0
// like that of any far end after a reset, and the line carries it from frame `first_mfas`
// on, so that a test chooses which block numbers the receiver sees first. The first
// frame starts at line bit `first_bit`, which need not fall on a word boundary.
class FarEnd {
 public:
  FarEnd(uint64_t seed, int first_mfas, uint64_t first_bit)
      : first_mfas_(first_mfas), first_bit_(first_bit), rng_(seed) {
    for (int f = 0; f < first_mfas; ++f) build();
    index_ = dsn::kFrameWords;
  }

  uint64_t first_word() const { return first_bit_ / dsn::kWordBits; }
  int first_mfas() const { return first_mfas_; }

  // Line bit of frame `frame` of the chain, counted from its MFAS 0
  uint64_t frame_bit(int64_t frame) const {
    return first_bit_ + static_cast<uint64_t>(frame - first_mfas_) * dsn::kFrameBits;
  }

  // Next line word, with the bits below the first frame taken from `before`
  Word next(const Word& before) {
    if (index_ == dsn::kFrameWords) build();
    const Word current = frame_[index_++];
    const int shift = static_cast<int>(first_bit_ % dsn::kWordBits);
    Word out = current;
    if (shift) {
      const Word low = started_ ? shift_down(previous_, dsn::kWordBits - shift)
                                : shift_down(shift_up(before, dsn::kWordBits - shift), dsn::kWordBits - shift);
      out = shift_up(current, shift);
      for (int i = 0; i < 8; ++i) out.w[i] |= low.w[i];
    }
    previous_ = current;
    started_ = true;
    return out;
  }

 private:
  void build() {
    std::vector<Word> payload(dsn::kPayloadWords);
    for (Word& word : payload) word = random_word(rng_);
    frame_ = tx_.build_frame(payload, Mode::kStaircase);
    index_ = 0;
  }

  int first_mfas_;
  uint64_t first_bit_;
  dsn::Xoshiro256 rng_;
  dsn::TxModel tx_;
  FrameWords frame_{};
  int index_ = dsn::kFrameWords;
  Word previous_;
  bool started_ = false;
};

// One change of the far end: the running chain is at MFAS `old_mfas` when the new one
// takes the line at `delta` bits past that frame's start. With `fas_loss` the old chain's
// last five frames carry a bad FAS, so the receiver is out of frame but still in
// multiframe lock when it finds the new position.
struct Switch {
  int old_mfas;
  int new_mfas;
  uint64_t delta = 0;
  bool fas_loss = false;
};

// The line as the transmitter sends it up to the first switch, and the far ends after
// it. Stall patterns mark rows of the old chain that must leave flagged, and bad FAS
// take the old position away.
class Splice {
 public:
  Splice(Bench& b, double ber, bool own_errors)
      : bench_(b), ber_(ber), own_errors_(own_errors), channel_(b.options.seed + 7919) {}

  // Line bit of B[row][column] of block `block` of chain `chain` (-1 the transmitter's)
  uint64_t block_bit(int chain, int64_t block, int row, int column) const {
    if (chain < 0) return tb::block_bit(bench_.line, block, row, column);
    const int64_t slot = static_cast<int64_t>(dsn::kBlockSize) * block + row;
    const int64_t frame = slot / dsn::kSlotsPerFrame;
    return far_[chain]->frame_bit(frame) +
           dsn::slot_bit_position(static_cast<int>(slot % dsn::kSlotsPerFrame), column);
  }

  uint64_t chain_frame_bit(int chain, int64_t frame) const {
    return chain < 0 ? bench_.line.stream_bit_of_tx_word(frame * kFrame) : far_[chain]->frame_bit(frame);
  }

  // Adds the next far end, `old_mfas` counted in the chain that runs then
  void add(const Switch& change) {
    const int chain = static_cast<int>(far_.size()) - 1;
    const uint64_t bit = chain_frame_bit(chain, change.old_mfas) + change.delta;
    far_.push_back(std::make_unique<FarEnd>(bench_.options.seed * 977 + far_.size(), change.new_mfas, bit));
  }

  // Sixteen errors at the crossings of four rows and four columns of a block
  void add_stall(int chain, int64_t block) {
    const int rows[4] = {10, 101, 250, 409};
    const int columns[4] = {3, 120, 333, 470};
    for (int row : rows)
      for (int column : columns) flip_bits_.insert(block_bit(chain, block, row, column));
  }

  // Six errors in the FAS of a frame, three over the in-frame tolerance
  void add_bad_fas(int chain, int64_t frame) {
    for (int bit = 0; bit < 48; bit += 8) flip_bits_.insert(chain_frame_bit(chain, frame) + bit);
  }

  size_t chains() const { return far_.size(); }
  uint64_t first_bit(int chain) const { return far_[chain]->frame_bit(far_[chain]->first_mfas()); }

  void apply(uint64_t index, Word& word) {
    int chain = -1;
    while (chain + 1 < static_cast<int>(far_.size()) && far_[chain + 1]->first_word() <= index) ++chain;
    if (chain >= 0) {
      Word before = word;
      if (far_[chain]->first_word() == index && chain > 0 && far_[chain - 1]->first_word() < index)
        before = far_[chain - 1]->next(word);
      word = far_[chain]->next(before);
      if (own_errors_) channel_.bsc(word, ber_);
    }
    const uint64_t first = index * dsn::kWordBits;
    for (auto it = flip_bits_.lower_bound(first); it != flip_bits_.end() && *it < first + dsn::kWordBits; ++it)
      word.flip_bit(static_cast<int>(*it - first));
  }

 private:
  Bench& bench_;
  double ber_;
  bool own_errors_;
  dsn::Channel channel_;
  std::vector<std::unique_ptr<FarEnd>> far_;
  std::set<uint64_t> flip_bits_;
};

// What the model delivers after each flush, for the seam counts
struct SeamLog {
  std::vector<uint64_t> flushes;
  std::vector<std::pair<uint64_t, uint8_t>> expected;  // cycle and tuser
};

void watch_seams(Bench& b, SeamLog& log) {
  b.each_cycle = [&b, &log] {
    const uint64_t flushes = b.model->counters().flushes;
    while (log.flushes.size() < flushes) log.flushes.push_back(b.cycle());
  };
  b.on_expected = [&log](const ClientOut& out) { log.expected.emplace_back(out.cycle, out.user); };
}

// The old chain's words that depart after the flush of a switch keep the protection and
// flags of their blocks, while the new chain's first blocks arrive with the same numbers.
// Each switch must have such words, or the test has missed its case.
void check_seams(Result& r, Bench& b, const Splice& splice, const SeamLog& log) {
  const uint64_t latency = b.model->config().latency + b.model->config().d_rx;
  for (size_t chain = 0; chain < splice.chains(); ++chain) {
    const uint64_t bit = splice.first_bit(static_cast<int>(chain));
    if (!b.line.has_arrived(bit)) {
      r.fail("switch %zu: its first line word never arrived", chain + 1);
      continue;
    }
    const uint64_t arrival = b.line.arrival_of_bit(bit);
    const auto flush = std::lower_bound(log.flushes.begin(), log.flushes.end(), arrival);
    if (flush == log.flushes.end() || *flush > arrival + 12 * kFrame) {
      r.fail("switch %zu: no flush in the model within 12 frames", chain + 1);
      continue;
    }
    uint64_t kept = 0;
    uint64_t kept_flagged = 0;
    uint64_t released = 0;
    for (const auto& word : log.expected) {
      if (word.first <= *flush + b.model->config().d_rx || word.first > arrival + latency) continue;
      if (word.second & dsn::kUserUnprotected) {
        ++released;
      } else {
        ++kept;
        kept_flagged += (word.second & dsn::kUserUncorrectable) != 0;
      }
    }
    r.note("switch %zu: flush %llu cycles after the first new word; old words after it: %llu kept their "
           "protection (%llu flagged uncorrectable), %llu unprotected",
           chain + 1, static_cast<unsigned long long>(*flush - arrival), static_cast<unsigned long long>(kept),
           static_cast<unsigned long long>(kept_flagged), static_cast<unsigned long long>(released));
    r.check(kept > 0, "switch %zu: no protected word of the old chain departs after the flush", chain + 1);
  }
}

// Far-end changes at one word a cycle. A new chain locks about six frames after it takes
// the line at the old position and two to seven at a new one, and its lock's first frame
// then carries the MFAS that the departing words had ten frames before (L = 2,541 cycles
// is 9.96 frame times). So a new chain that starts ten frames behind the old one brings
// its first blocks in while the old blocks of the same numbers depart. The stall
// patterns go into the two old blocks that hold the starts of the frames ten and eight
// before the flush, which are frozen when it comes.
void seam_run(Result& r, const RunOptions& o, double ber, const std::vector<Switch>& plan, int first_frames,
              bool four_lanes = false) {
  Bench b(r, o, (first_frames + 40 * plan.size() + 60) * kFrame * 4);
  if (four_lanes) {
    LaneSetup setup;
    setup.ber = ber;
    lanes_start(b, setup);
  } else {
    loop_start(b, ber);
  }
  // With four lanes the line takes its errors after the far end's words
  Splice splice(b, ber, !four_lanes);
  int chain = -1;
  for (const Switch& change : plan) {
    // The flush comes four frames after the switch, or one after five bad FAS
    const int flush_after = change.fas_loss ? 1 : 4;
    for (int back : {10 - flush_after, 8 - flush_after}) {
      const int64_t frame = change.old_mfas - back;
      splice.add_stall(chain, frame * dsn::kSlotsPerFrame / dsn::kBlockSize);
    }
    if (change.fas_loss)
      for (int back = 1; back <= 5; ++back) splice.add_bad_fas(chain, change.old_mfas - back);
    splice.add(change);
    ++chain;
  }
  b.line.corrupt = [&splice](uint64_t index, Word& word) { splice.apply(index, word); };
  SeamLog log;
  watch_seams(b, log);

  const uint64_t last_bit = splice.first_bit(chain) + 30ull * dsn::kFrameBits;
  b.run_until([&] { return b.line.has_arrived(last_bit); }, (first_frames + 40 * plan.size() + 40) * kFrame,
              "thirty frames of the last far end");
  const uint32_t status = b.read(DSN_REG_STATUS);
  r.check((status & kLocked) == kLocked, "not locked on the last far end: STATUS 0x%02x", status);
  const dsn::RxStatus model_status = b.model->status();
  r.check(model_status.in_frame && model_status.mf_locked, "model not locked on the last far end");
  b.each_cycle = nullptr;
  finish_loop(r, b, false);
  b.on_expected = nullptr;
  check_seams(r, b, splice, log);
  r.note("model: %llu flushes, %llu cut periods, %llu OOF events",
         static_cast<unsigned long long>(b.model->counters().flushes),
         static_cast<unsigned long long>(b.model->counters().cut_periods),
         static_cast<unsigned long long>(b.model->counters().oof_events));
  r.check(b.rx.mismatched() == 0, "%llu client words differ from the model",
          static_cast<unsigned long long>(b.rx.mismatched()));
}

// Restarts at the frame position of the old chain. The third one jumps to MFAS 232 so
// that the fourth comes at MFAS 8 of the next multiframe, where the new chain locks at
// MFAS 254 and 0 and its blocks 127, 0 and 1 meet the departing ones of the same numbers.
const std::vector<Switch> kRestarts = {{40, 30}, {54, 44}, {68, 232}, {263, 253}, {277, 12}};

// Realignments to a new bit position, each with a new chain. After five bad FAS the
// new position is confirmed one frame after the switch while the old frames are still in
// lock, so the old frame that the seam cuts is delivered up to the seam. In the last
// switch the old frames' MFAS take the lock away first.
const std::vector<Switch> kRealigns = {{40, 30, 1, true}, {54, 44, 4000, true}, {68, 58, 301, false}};

void test_seam_restarts_ber0(Result& r, const RunOptions& o) { seam_run(r, o, 0.0, kRestarts, 40); }
void test_seam_restarts_1p5e3(Result& r, const RunOptions& o) { seam_run(r, o, 1.5e-3, kRestarts, 40); }
void test_seam_realign_ber0(Result& r, const RunOptions& o) { seam_run(r, o, 0.0, kRealigns, 40); }
void test_seam_realign_1p5e3(Result& r, const RunOptions& o) { seam_run(r, o, 1.5e-3, kRealigns, 40); }
void test_seam_lanes_restarts_ber0(Result& r, const RunOptions& o) { seam_run(r, o, 0.0, kRestarts, 40, true); }
void test_seam_lanes_restarts_1p5e3(Result& r, const RunOptions& o) { seam_run(r, o, 1.5e-3, kRestarts, 40, true); }

}  // namespace

const std::vector<TestCase>& fault_test_cases() {
  static const std::vector<TestCase> cases = {
      {"tx_multiframe", test_tx_multiframe, Set::kCiLite},
      {"mf_lock_loss", test_mf_lock_loss, Set::kCi},
      {"mf_restart_ber0", test_mf_restart_ber0, Set::kCiFull},
      {"mf_restart_ber2e-3", test_mf_restart_ber2e3, Set::kCiFull},
      {"lof_clear_cycle", test_lof_clear_cycle, Set::kCiFull},
      {"tx_mode_without_codec", test_tx_mode_without_codec, Set::kCiLite},
      {"fas_image_payload", test_fas_image_payload, Set::kCiFull},
      {"fas_image_constant_mfas", test_fas_image_constant_mfas, Set::kLong},
      {"rs_image_leave", test_rs_image_leave, Set::kCiFull},
      {"seam_restarts_ber0", test_seam_restarts_ber0, Set::kCiLite},
      {"seam_restarts_1.5e-3", test_seam_restarts_1p5e3, Set::kCiFull},
      {"seam_realign_ber0", test_seam_realign_ber0, Set::kCiLite},
      {"seam_realign_1.5e-3", test_seam_realign_1p5e3, Set::kCiFull},
      {"seam_lanes_restarts_ber0", test_seam_lanes_restarts_ber0, Set::kLong},
      {"seam_lanes_restarts_1.5e-3", test_seam_lanes_restarts_1p5e3, Set::kLong},
  };
  return cases;
}

}  // namespace tb
