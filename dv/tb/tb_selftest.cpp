// Checks of the top-level checkers and stimulus against the reference model alone
#include <cstdio>
#include <cstring>
#include <functional>
#include <memory>
#include <string>

#include "tb_check.h"

using namespace tb;

namespace {

const uint64_t kInfoBursts[] = {34 * dsn::kFrameBits + 5000, 38 * dsn::kFrameBits + 40000,
                                 42 * dsn::kFrameBits + 70000, 46 * dsn::kFrameBits + 110000};

int g_passed = 0;
int g_failed = 0;

struct StandIn {
  // Planted faults
  bool short_count = false;       // takes one word fewer than the FIFO holds
  uint64_t flip_tx_word = UINT64_MAX;
  uint64_t flip_rx_word = UINT64_MAX;
  int64_t rx_cycle_skew = 0;
  int offset = 137;

  // Stimulus
  std::function<Mode(uint64_t)> mode_of_frame;  // mode register at each frame start
  std::function<void(LinePath&)> line_setup;
  std::function<void(const ClientOut&, const PayloadPlace&)> on_word;
  std::function<void(ClientHistory&)> on_history;

  std::deque<Word> fifo;
  dsn::TxModel model;
  FrameWords frame;
  int frame_word = dsn::kFrameWords;
  uint64_t words_sent = 0;
};

struct Counts {
  uint64_t tx_frames = 0;
  uint64_t rx_matched = 0;
  uint64_t rx_mismatched = 0;
  uint64_t latency_checked = 0;
  uint64_t latency_errors = 0;
  uint64_t full_rule_checks = 0;
  uint64_t payload_errors = 0;
  uint64_t flagged = 0;
  uint64_t rs_words = 0;
  uint64_t flagged_clean = 0;
  uint64_t steady_flagged = 0;
  uint64_t unprotected = 0;
  dsn::Counters model;
  int failures = 0;
};

Counts run(const std::string& name, StandIn& dut, double ber, const Pattern& line_pattern, uint64_t cycles,
           double client_rate) {
  Result result(name);
  ClientHistory history;
  if (dut.on_history) dut.on_history(history);
  ClientSource client(dsn::named_seed(name));
  client.set_pattern(client_rate >= 1.0 ? Pattern::always()
                                         : Pattern::random(client_rate, dsn::named_seed(name) + 1));
  LinePath line(dsn::named_seed(name) + 2);
  line.set_pattern(line_pattern);
  line.set_ber(ber);
  line.set_offset(dut.offset);
  if (dut.line_setup) dut.line_setup(line);
  TxChecker tx(result, history);
  RxScoreboard rx(result);
  ClientRule rule(result, history, line);
  rule.on_word = dut.on_word;
  dsn::RxConfig config;
  config.d_rx = 7;
  // RX_MODE.FORCE = 2 on a staircase-only link, so that decoding starts at lock
  config.force_mode = !dut.mode_of_frame;
  rule.set_delay(config.latency + config.d_rx);
  dsn::RxModel reference(config);
  dsn::RxModel receiver(config);

  uint64_t seen_words = 0;
  for (uint64_t t = 0; t < cycles; ++t) {
    bool valid = false;
    Word data;
    client.drive(t, valid, data);
    const bool ready = line.queued() < 8;

    // Transmit stand-in: a frame starts with the words in the FIFO
    if (ready) {
      if (dut.frame_word == dsn::kFrameWords) {
        int count = static_cast<int>(std::min<size_t>(dut.fifo.size(), dsn::kPayloadWords));
        if (dut.short_count && count > 0 && dut.model.frame_count() == 3) --count;
        std::vector<Word> payload(dut.fifo.begin(), dut.fifo.begin() + count);
        dut.fifo.erase(dut.fifo.begin(), dut.fifo.begin() + count);
        const Mode mode = dut.mode_of_frame ? dut.mode_of_frame(dut.model.frame_count()) : Mode::kStaircase;
        dut.frame = dut.model.build_frame(payload, mode);
        dut.frame_word = 0;
      }
      if (dut.frame_word == 0 && dut.mode_of_frame)
        tx.set_mode_register(dut.mode_of_frame(dut.model.frame_count() - 1));
      Word out = dut.frame[dut.frame_word++];
      if (dut.words_sent++ == dut.flip_tx_word) out.flip_bit(5);
      tx.line_word(t, out);
      line.push(out);
    }
    tx.client_valid(t, valid);
    if (valid && dut.fifo.size() < 256) {
      dut.fifo.push_back(data);
      tx.client_word(history.add(data));
      client.taken();
    }

    Word rx_word;
    if (line.drive(t, rx_word)) {
      reference.push(t, rx_word);
      receiver.push(t, rx_word);
    } else {
      reference.advance(t);
      receiver.advance(t);
    }
    ClientOut out;
    while (reference.pop(out)) rx.expect(out);
    while (receiver.pop(out)) {
      if (seen_words++ == dut.flip_rx_word) out.data.flip_bit(100);
      out.cycle += dut.rx_cycle_skew;
      rx.seen(out);
      rule.seen(out);
    }
    if ((t & 255) == 0) rx.compare();
  }
  rx.finish();

  Counts c;
  c.tx_frames = tx.frames();
  c.rx_matched = rx.matched();
  c.rx_mismatched = rx.mismatched();
  c.latency_checked = rule.latency_checked();
  c.latency_errors = rule.latency_errors();
  c.full_rule_checks = tx.full_rule_checks();
  c.flagged = rx.flagged(0);
  c.rs_words = rx.flagged(2);
  c.unprotected = rx.flagged(1);
  c.model = reference.counters();
  c.payload_errors = rule.steady_bit_errors();
  std::printf("  %s: payload bit errors %llu in the first 32 frames, %llu after in %llu words (%llu unflagged)\n",
              name.c_str(), static_cast<unsigned long long>(rule.warmup_bit_errors()),
              static_cast<unsigned long long>(rule.steady_bit_errors()),
              static_cast<unsigned long long>(rule.steady_words()),
              static_cast<unsigned long long>(rule.unflagged_bit_errors()));
  c.failures = result.failures();
  c.flagged_clean = rule.flagged_without_residual();
  c.steady_flagged = rule.flagged_words();
  std::printf("  %s: after the warm-up %llu flagged words, %llu of them with no payload error in their rows\n", name.c_str(),
              static_cast<unsigned long long>(rule.flagged_words()),
              static_cast<unsigned long long>(c.flagged_clean));
  std::printf("  %s: %llu tx frames, %llu rx words matched, %llu latency checks, %llu full-frame rule checks, "
              "%llu protected payload bit errors, %d failures\n",
              name.c_str(), static_cast<unsigned long long>(c.tx_frames),
              static_cast<unsigned long long>(c.rx_matched), static_cast<unsigned long long>(c.latency_checked),
              static_cast<unsigned long long>(c.full_rule_checks),
              static_cast<unsigned long long>(c.payload_errors), c.failures);
  return c;
}

void expect(bool ok, const char* what) {
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", what);
  (ok ? g_passed : g_failed)++;
}

// Flush rule on hand-made words: a frame of four words whose count may be 2, 3 or 4,
// with a bit flipped once and one flipped and back by the cut period, then a frame
// of two words held exactly
std::vector<ClientOut> cut_frames() {
  std::vector<ClientOut> words;
  for (int m = 0; m < 6; ++m) {
    ClientOut w;
    w.cycle = 100 + m;
    w.data.w[0] = 0x1000 + m;
    w.start = w.data;
    w.user = m == 0 || m == 4 ? dsn::kUserFrameStart : 0;
    if (m < 4) {
      w.user |= dsn::kUserUnprotected;
      w.free.w[1] = 0x3;
      w.start.w[1] = 0x1;
      w.optional = m >= 2;
      w.last = m >= 1;
      w.last_free = m == 1 || m == 2;
    } else {
      w.last = m == 5;
    }
    words.push_back(w);
  }
  return words;
}

// Runs the scoreboard over the hand-made frames as seen after `change`
Counts flush_rule_case(const char* name, const std::function<void(std::vector<ClientOut>&)>& change,
                       uint64_t* ruled = nullptr, uint64_t* left_out = nullptr) {
  Result result(name);
  RxScoreboard rx(result);
  const std::vector<ClientOut> expected = cut_frames();
  std::vector<ClientOut> seen = expected;
  // The design as seen keeps the start values and delivers all four words
  for (ClientOut& w : seen) {
    w.data = w.start;
    w.last = w.last && !w.last_free;
  }
  change(seen);
  for (const ClientOut& w : expected) rx.expect(w);
  for (const ClientOut& w : seen) rx.seen(w);
  rx.finish();
  if (ruled) *ruled = rx.ruled();
  if (left_out) *left_out = rx.left_out();
  Counts c;
  c.rx_matched = rx.matched();
  c.rx_mismatched = rx.mismatched();
  c.failures = result.failures();
  return c;
}

}  // namespace

int main(int argc, char** argv) {
  auto want = [&](const char* name) {
    if (argc < 2) return true;
    for (int i = 1; i < argc; ++i)
      if (std::strcmp(argv[i], name) == 0) return true;
    return false;
  };
  const uint64_t cycles = 40 * dsn::kFrameWords;
  if (want("clean")) {
    StandIn dut;
    const Counts c = run("clean", dut, 0.0, Pattern::always(), cycles, 1.0);
    expect(c.failures == 0 && c.tx_frames > 30 && c.rx_matched > 20 * 238 && c.latency_checked == c.rx_matched &&
               c.full_rule_checks > 30,
           "clean run passes every checker");
  }
  if (want("ber_1e-4_gapped")) {
    StandIn dut;
    const Counts c = run("ber_1e-4_gapped", dut, 1e-4, Pattern::periodic(2, 3), cycles, 0.9);
    expect(c.failures == 0 && c.rx_matched > 10 * 238 && c.latency_checked > 10 * 238 && c.payload_errors == 0,
           "BER 1e-4 with gaps passes, no payload error");
  }
  if (want("flush_rule")) {
    uint64_t ruled = 0;
    uint64_t left_out = 0;
    // Both free bits inverted, and the design stops the frame after word 1
    Counts c = flush_rule_case("flush_rule", [](std::vector<ClientOut>& seen) {
      for (ClientOut& w : seen) w.data.w[1] ^= w.free.w[1];
      seen[1].last = true;
      seen.erase(seen.begin() + 2, seen.begin() + 4);
    }, &ruled, &left_out);
    expect(c.failures == 0 && c.rx_matched == 4 && ruled == 2 && left_out == 2,
           "flush rule: free bits either way and a shorter free count pass");
    c = flush_rule_case("flush_rule_outside", [](std::vector<ClientOut>& seen) { seen[1].data.w[1] ^= 0x4; });
    expect(c.failures >= 1, "flush rule: a bit outside the flips of the cut period is caught");
    c = flush_rule_case("flush_rule_unflagged", [](std::vector<ClientOut>& seen) {
      seen[1].user &= static_cast<uint8_t>(~dsn::kUserUnprotected);
    });
    expect(c.failures >= 1, "flush rule: a word of the cut period without the unprotected flag is caught");
    c = flush_rule_case("flush_rule_lost", [](std::vector<ClientOut>& seen) { seen.erase(seen.begin() + 5); });
    expect(c.failures >= 1, "flush rule: a word lost after the next frame start is caught");
    c = flush_rule_case("flush_rule_no_tlast", [](std::vector<ClientOut>& seen) {
      seen.erase(seen.begin() + 2, seen.begin() + 4);
    });
    expect(c.failures >= 1, "flush rule: a shorter frame without tlast is caught");
    c = flush_rule_case("flush_rule_hole", [](std::vector<ClientOut>& seen) { seen.erase(seen.begin() + 2); });
    expect(c.failures >= 1, "flush rule: an optional word missing inside the frame is caught");
  }
  if (want("planted_tx_bit")) {
    StandIn dut;
    dut.flip_tx_word = 1000;
    const Counts c = run("planted_tx_bit", dut, 0.0, Pattern::always(), 10 * dsn::kFrameWords, 1.0);
    expect(c.failures >= 1, "a flipped transmit line bit is caught");
  }
  if (want("planted_short_count")) {
    StandIn dut;
    dut.short_count = true;
    const Counts c = run("planted_short_count", dut, 0.0, Pattern::always(), 10 * dsn::kFrameWords, 1.0);
    expect(c.failures >= 1, "a payload count below 238 with the client always valid is caught");
  }
  if (want("planted_rx_bit")) {
    StandIn dut;
    dut.flip_rx_word = 500;
    const Counts c = run("planted_rx_bit", dut, 0.0, Pattern::always(), cycles, 1.0);
    expect(c.rx_mismatched == 1 && c.failures >= 1, "a flipped receive client bit is caught");
  }
  if (want("planted_rx_cycle")) {
    StandIn dut;
    dut.rx_cycle_skew = 1;
    const Counts c = run("planted_rx_cycle", dut, 0.0, Pattern::always(), cycles, 1.0);
    expect(c.rx_mismatched > 0 && c.latency_errors == c.latency_checked && c.latency_checked > 0,
           "a receive client word one cycle late is caught by the model and the latency rule");
  }
  // Stimulus of the top-level corner tests, run through the model
  if (want("rs_8_errors")) {
    StandIn dut;
    dut.offset = 0;
    dut.mode_of_frame = [](uint64_t) { return Mode::kRs; };
    dut.line_setup = [](LinePath& line) {
      line.corrupt = [](uint64_t word, Word& data) { rs_symbol_errors(word, data, dsn::kMfFrames + 2); };
    };
    ClientHistory* history = nullptr;
    uint64_t rs_errors = 0;
    uint64_t rs_flagged = 0;
    dut.on_history = [&](ClientHistory& h) { history = &h; };
    dut.on_word = [&](const ClientOut& out, const PayloadPlace& place) {
      if (!(out.user & dsn::kUserRsMode)) return;
      rs_errors += bit_errors(out.data, history->word(place.sequence));
      rs_flagged += (out.user & (dsn::kUserUncorrectable | dsn::kUserUnprotected)) != 0;
    };
    const Counts c = run("rs_8_errors", dut, 0.0, Pattern::always(), (dsn::kMfFrames + 30) * dsn::kFrameWords, 1.0);
    std::printf("  rs_8_errors: %llu words in RS mode, %llu payload bit errors and %llu flagged among them\n",
                static_cast<unsigned long long>(c.rs_words), static_cast<unsigned long long>(rs_errors),
                static_cast<unsigned long long>(rs_flagged));
    expect(c.failures == 0 && c.rs_words > 12 * 238 && rs_errors == 0 && rs_flagged == 0 &&
               c.model.uncorrectable_codewords == 0,
           "the model corrects 8 symbol errors in every RS codeword");
  }
  if (want("stall_pattern")) {
    StandIn dut;
    const int rows[4] = {10, 101, 250, 409};
    const int columns[4] = {3, 120, 333, 470};
    std::vector<std::pair<uint64_t, uint64_t>> spans;
    std::vector<std::pair<uint64_t, uint64_t>> next_spans;
    uint64_t inside = 0;
    uint64_t next_block = 0;
    uint64_t outside = 0;
    LinePath* line_used = nullptr;
    dut.line_setup = [&](LinePath& line) {
      line_used = &line;
      for (int row : rows) {
        spans.emplace_back(block_bit(line, 8, row, 0), block_bit(line, 8, row, 477));
        for (int column : columns) line.add_burst(block_bit(line, 8, row, column), 1);
      }
      for (int column : columns) next_spans.emplace_back(block_bit(line, 9, column, 0), block_bit(line, 9, column, 477));
    };
    dut.on_word = [&](const ClientOut& out, const PayloadPlace& place) {
      if (!(out.user & dsn::kUserUncorrectable)) return;
      bool in = false;
      bool next = false;
      for (const auto& span : spans) in |= payload_overlaps(*line_used, place, span.first, span.second);
      for (const auto& span : next_spans) next |= payload_overlaps(*line_used, place, span.first, span.second);
      ++(in ? inside : next ? next_block : outside);
    };
    const Counts c = run("stall_pattern", dut, 0.0, Pattern::always(), 40 * dsn::kFrameWords, 1.0);
    std::printf("  stall_pattern: %llu flagged words in the rows, %llu in the next block's rows of the four columns, "
                "%llu elsewhere, %llu rows flagged\n",
                static_cast<unsigned long long>(inside), static_cast<unsigned long long>(next_block),
                static_cast<unsigned long long>(outside), static_cast<unsigned long long>(c.model.uncorrectable_rows));
    expect(c.failures == 0 && inside > 0 && outside == 0 && c.model.uncorrectable_rows >= 4,
           "the stall pattern is flagged in its rows and, by the row-flag rule, in the next block's crossing rows");
  }
  if (want("burst_1000")) {
    StandIn dut;
    dut.line_setup = [](LinePath& line) {
      for (uint64_t start : kInfoBursts) line.add_burst(start, 1000);
    };
    const Counts c = run("burst_1000", dut, 1e-4, Pattern::always(), 70 * dsn::kFrameWords, 1.0);
    expect(c.failures == 0 && c.payload_errors == 0 && c.steady_flagged == 0,
           "the model corrects four 1,000-bit bursts in the information region, with no flag");
  }
  if (want("ber_4.5e-3")) {
    StandIn dut;
    const Counts c = run("ber_4.5e-3", dut, 4.5e-3, Pattern::always(), 120 * dsn::kFrameWords, 1.0);
    expect(c.failures == 0 && c.payload_errors == 0, "no payload error at 4.5e-3 after 32 frames, 120 frames run");
  }
  std::printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed ? 1 : 0;
}
