// Operating-point run of the model: transmit, binary symmetric channel, receive
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "dsn_model.h"

using namespace dsn;

namespace {

struct Options {
  double ber = 4.5e-3;
  uint64_t min_bits = 100000000ull;
  std::vector<std::string> seeds = {"ber-a", "ber-b", "ber-c"};
  std::vector<int> passes = {3, 4};
  std::vector<int> veto = {0, 1, 2, 3};  // -1 stands for P, which acts as P - 1
  int g_max = RxConfig().g_max;
  int warmup = 40;  // delivered frames left out of the figures
  std::string order = "2031";
  bool first_block_flips = false;
  // The requirement is checked at the register defaults (DEC_CFG = 0x24)
  int target_passes = 4;
  int target_veto = 2;
};

struct RunResult {
  uint64_t payload_bits = 0;
  uint64_t bit_errors = 0;
  uint64_t wrong_words = 0;
  uint64_t flagged_words = 0;
  uint64_t flagged_rows = 0;
  uint64_t wrong_rows = 0;
  uint64_t unflagged_wrong_rows = 0;
  uint64_t channel_errors = 0;
  uint64_t line_bits = 0;
  uint64_t budget_hits = 0;
  uint64_t vetoes_crossing = 0;
  uint64_t frames = 0;
  uint64_t unprotected_words = 0;
  uint64_t warmup_errors = 0;
  bool lost = false;
  double seconds = 0;
};

constexpr int kPayloadRowBytes = kInfoBytes - kOhBytes;

int payload_frame_byte(int q) { return (q / kPayloadRowBytes) * kRowBytes + kOhBytes + q % kPayloadRowBytes; }

int slot_of_frame_bit(int n) {
  const int row = n / kRowBits, q = n % kRowBits;
  if (q < kInfoBits) return kSlotsPerRow * row + q / kSlotInfoBits;
  return kSlotsPerRow * row + (q - kInfoBits) / kSlotParityBits;
}

int column_of_frame_bit(int n) {
  const int q = n % kRowBits;
  if (q < kInfoBits) return q % kSlotInfoBits;
  return kSlotInfoBits + (q - kInfoBits) % kSlotParityBits;
}

RunResult run(const Options& o, const std::string& seed, int passes, int veto) {
  const auto t0 = std::chrono::steady_clock::now();
  RxConfig rc;
  // RX_MODE.FORCE = 2, so that decoding starts at lock
  rc.force_mode = true;
  rc.forced_mode = Mode::kStaircase;
  rc.passes = passes;
  rc.veto_passes = veto;
  rc.g_max = o.g_max;
  for (int i = 0; i < 4; ++i) rc.pass_order[i] = o.order[i] - '0';
  rc.first_block_column_flips = o.first_block_flips;
  RxModel rx(rc);
  TxModel tx;
  Channel channel(named_seed(seed + "/channel"));
  Xoshiro256 data(named_seed(seed + "/payload"));

  // Unprotected words after the warm-up are not counted, so 24 frames are added for
  // them. At G_MAX 320 one run needed about ten, and at 384 none of the three seeds did.
  const uint64_t frames = (o.min_bits + 237 * 512) / (kPayloadWords * kWordBits) + o.warmup + 24;
  std::vector<std::vector<Word>> sent;
  RunResult r;
  uint64_t cycle = 1;
  std::vector<ClientOut> got;
  uint64_t delivered = 0;
  int64_t first_sent = -1;
  Counters warm, end;
  bool have_end = false;
  auto take = [&](const ClientOut& c) {
    got.push_back(c);
    if (!(c.user & kUserFrameStart)) return;
    if (first_sent < 0)
      for (size_t f = 0; f < sent.size() && first_sent < 0; ++f) {
        Word d = sent[f][0];
        d ^= c.data;
        if (d.popcount() < 64) first_sent = static_cast<int64_t>(f);
      }
    ++delivered;
    // Counter snapshots bracket the counted frames
    if (delivered == static_cast<uint64_t>(o.warmup) + 1) warm = rx.counters();
    if (first_sent >= 0 && !have_end && first_sent + static_cast<int64_t>(delivered) - 1 >= static_cast<int64_t>(frames)) {
      end = rx.counters();
      have_end = true;
    }
  };

  // Twelve more frames give the last compared blocks their four periods and take
  // their row flags before the final line stop, which would leave them unprotected
  for (uint64_t f = 0; f < frames + 12; ++f) {
    std::vector<Word> payload(kPayloadWords);
    for (Word& w : payload)
      for (uint64_t& x : w.w) x = data.next();
    sent.push_back(payload);
    FrameWords line = tx.build_frame(payload, Mode::kStaircase);
    r.channel_errors += channel.bsc(line, o.ber);
    r.line_bits += kFrameBits;
    for (const Word& w : line) rx.push(cycle++, w);
    ClientOut c;
    while (rx.pop(c)) take(c);
  }
  for (uint64_t t = cycle; t < cycle + rc.latency + 4096; t += 64) {
    rx.advance(t);
    ClientOut c;
    while (rx.pop(c)) take(c);
  }
  if (!have_end) end = rx.counters();

  // Find the first delivered frame among the sent ones
  size_t first = 0;
  while (first < got.size() && !(got[first].user & kUserFrameStart)) ++first;
  int64_t base = -1;
  for (size_t f = 0; f < sent.size() && first < got.size(); ++f) {
    int diff = 0;
    for (int i = 0; i < 8; ++i) diff += __builtin_popcountll(sent[f][0].w[i] ^ got[first].data.w[i]);
    if (diff < 64) {
      base = static_cast<int64_t>(f);
      break;
    }
  }
  if (base < 0) {
    r.lost = true;
    return r;
  }

  std::set<std::pair<int64_t, int>> wrong_rows, unflagged_rows;
  int64_t frame = base - 1;
  int word = 0;
  for (size_t i = first; i < got.size(); ++i) {
    const ClientOut& g = got[i];
    if (g.user & kUserFrameStart) {
      ++frame;
      word = 0;
      ++r.frames;
    }
    if (frame >= static_cast<int64_t>(frames)) break;
    if (word >= kPayloadWords) {
      r.lost = true;
      break;
    }
    if (r.frames <= static_cast<uint64_t>(o.warmup)) {
      // Frames right after lock: the window starts from an unprotected block
      Word d = sent[frame][word];
      d ^= g.data;
      r.warmup_errors += d.popcount();
      ++word;
      continue;
    }
    if (g.user & kUserUnprotected) {
      // Warm-up words before the window holds protected blocks
      ++r.unprotected_words;
      ++word;
      continue;
    }
    const Word& want = sent[frame][word];
    Word diff = want;
    diff ^= g.data;
    const int errors = diff.popcount();
    r.payload_bits += kWordBits;
    r.bit_errors += errors;
    const bool flagged = g.user & kUserUncorrectable;
    r.flagged_words += flagged;
    if (errors) {
      ++r.wrong_words;
      for (int b = 0; b < kWordBits; ++b) {
        if (!diff.bit(b)) continue;
        const int n = 8 * payload_frame_byte(word * kWordBytes + b / 8) + b % 8;
        const int64_t u = (frame % kMfFrames) * kSlotsPerFrame + slot_of_frame_bit(n);
        const std::pair<int64_t, int> row{(frame / kMfFrames) * kBlocksPerMf + u / kBlockSize, static_cast<int>(u % kBlockSize)};
        wrong_rows.insert(row);
        if (std::getenv("DSN_BER_TRACE"))
          std::printf("  error: frame %lld word %d block %lld row %d column %d%s\n", static_cast<long long>(frame), word,
                      static_cast<long long>(row.first), row.second, column_of_frame_bit(n), flagged ? " flagged" : "");
        if (!flagged) unflagged_rows.insert(row);
      }
    }
    ++word;
  }
  const Counters k = end;
  // Counters from about the first counted frame on
  r.flagged_rows = k.uncorrectable_rows - warm.uncorrectable_rows;
  r.wrong_rows = wrong_rows.size();
  r.unflagged_wrong_rows = unflagged_rows.size();
  r.budget_hits = k.budget_hits - warm.budget_hits;
  r.vetoes_crossing = k.vetoes_crossing;
  r.seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - t0).count();
  return r;
}

}  // namespace

int main(int argc, char** argv) {
  Options o;
  for (int i = 1; i < argc; ++i) {
    const std::string a = argv[i];
    auto next = [&]() -> std::string {
      if (i + 1 >= argc) {
        std::fprintf(stderr, "missing value after %s\n", a.c_str());
        std::exit(2);
      }
      return argv[++i];
    };
    auto list = [](const std::string& s) {
      std::vector<std::string> v;
      size_t p = 0;
      while (p <= s.size()) {
        size_t q = s.find(',', p);
        if (q == std::string::npos) q = s.size();
        v.push_back(s.substr(p, q - p));
        p = q + 1;
      }
      return v;
    };
    if (a == "--ber") o.ber = std::atof(next().c_str());
    else if (a == "--bits") o.min_bits = std::strtoull(next().c_str(), nullptr, 10);
    else if (a == "--seeds") o.seeds = list(next());
    else if (a == "--passes") {
      o.passes.clear();
      for (auto& s : list(next())) o.passes.push_back(std::atoi(s.c_str()));
    } else if (a == "--veto") {
      o.veto.clear();
      for (auto& s : list(next())) o.veto.push_back(s == "P" ? -1 : std::atoi(s.c_str()));
    } else if (a == "--gmax" || a == "--g-max") {
      o.g_max = std::atoi(next().c_str());
    } else if (a == "--streams") {
      // Named seeds s1 to sN, the same streams for every G_MAX
      const int count = std::atoi(next().c_str());
      if (count < 1) {
        std::fprintf(stderr, "--streams takes a count of at least 1\n");
        return 2;
      }
      o.seeds.clear();
      for (int n = 1; n <= count; ++n) o.seeds.push_back("s" + std::to_string(n));
    } else if (a == "--order") {
      o.order = next();
      if (o.order.size() != 4) {
        std::fprintf(stderr, "--order takes four offsets, for example 1302\n");
        return 2;
      }
    } else if (a == "--first-block-flips") {
      o.first_block_flips = true;
    } else if (a == "--target") {
      const auto v = list(next());
      if (v.size() != 2) {
        std::fprintf(stderr, "--target takes P,VETO\n");
        return 2;
      }
      o.target_passes = std::atoi(v[0].c_str());
      o.target_veto = std::atoi(v[1].c_str());
    } else if (a == "--warmup") {
      o.warmup = std::atoi(next().c_str());
    } else {
      std::fprintf(stderr, "unknown option %s\n", a.c_str());
      return 2;
    }
  }

  std::printf("pre-FEC BER %.3g, at least %llu payload bits a run, G_MAX %d, pass order d = %c, %c, %c, %c\n", o.ber,
              static_cast<unsigned long long>(o.min_bits), o.g_max, o.order[0], o.order[1], o.order[2], o.order[3]);
  std::printf("%-6s %-2s %-5s %12s %10s %8s %9s %8s %8s %8s %8s %7s %8s %6s\n", "seed", "P", "veto", "payload",
              "line BER", "errors", "wrongWord", "flagWord", "flagRow", "wrongRow", "unflag", "budget", "warmErr", "s");
  std::printf("(errors, wrong rows and unflagged rows count payload bits after the first %d delivered frames)\n", o.warmup);
  int passed = 0, failed = 0;
  for (int p : o.passes) {
    std::set<int> vetoes;
    for (int v : o.veto) vetoes.insert(v < 0 ? p : v);
    for (int v : vetoes) {
      RunResult total;
      std::string wrong_seeds;
      for (const std::string& seed : o.seeds) {
        const RunResult r = run(o, seed, p, v);
        const bool enough = !r.lost && r.payload_bits >= o.min_bits;
        std::printf("%-6s %-2d %-5d %12llu %10.3e %8llu %9llu %8llu %8llu %8llu %8llu %7llu %8llu %6.1f%s\n",
                    seed.c_str(), p, v, static_cast<unsigned long long>(r.payload_bits),
                    static_cast<double>(r.channel_errors) / static_cast<double>(r.line_bits),
                    static_cast<unsigned long long>(r.bit_errors), static_cast<unsigned long long>(r.wrong_words),
                    static_cast<unsigned long long>(r.flagged_words),
                    static_cast<unsigned long long>(r.flagged_rows), static_cast<unsigned long long>(r.wrong_rows),
                    static_cast<unsigned long long>(r.unflagged_wrong_rows),
                    static_cast<unsigned long long>(r.budget_hits), static_cast<unsigned long long>(r.warmup_errors),
                    r.seconds, enough ? "" : "  RUN INCOMPLETE");
        std::fflush(stdout);
        // Every run must deliver its bits. At the default setting the run must
        // also meet the requirement of no post-FEC payload error.
        if (enough)
          ++passed;
        else
          ++failed;
        if (p == o.target_passes && v == o.target_veto) {
          const bool met = enough && r.bit_errors == 0 && r.unflagged_wrong_rows == 0;
          std::printf("target at P=%d veto=%d, seed %s: %llu post-FEC payload bit errors in %llu bits: %s\n", p, v,
                      seed.c_str(), static_cast<unsigned long long>(r.bit_errors),
                      static_cast<unsigned long long>(r.payload_bits), met ? "met" : "MISSED");
          if (met)
            ++passed;
          else
            ++failed;
        }
        total.payload_bits += r.payload_bits;
        total.bit_errors += r.bit_errors;
        total.wrong_words += r.wrong_words;
        total.wrong_rows += r.wrong_rows;
        total.unflagged_wrong_rows += r.unflagged_wrong_rows;
        total.unprotected_words += r.unprotected_words;
        if (r.bit_errors) wrong_seeds += " " + seed;
      }
      std::printf("P=%d veto=%d G_MAX=%d: %llu payload bit errors, %llu unflagged wrong rows over %zu seeds\n", p, v,
                  o.g_max, static_cast<unsigned long long>(total.bit_errors),
                  static_cast<unsigned long long>(total.unflagged_wrong_rows), o.seeds.size());
      std::printf("  %llu payload bits, %llu wrong words, %llu flagged and %llu unflagged wrong rows, %llu unprotected "
                  "words after the warm-up, seeds with errors:%s\n",
                  static_cast<unsigned long long>(total.payload_bits), static_cast<unsigned long long>(total.wrong_words),
                  static_cast<unsigned long long>(total.wrong_rows - total.unflagged_wrong_rows),
                  static_cast<unsigned long long>(total.unflagged_wrong_rows),
                  static_cast<unsigned long long>(total.unprotected_words),
                  wrong_seeds.empty() ? " none" : wrong_seeds.c_str());
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
