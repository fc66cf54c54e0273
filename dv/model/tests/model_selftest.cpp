// Self-tests of the reference model
#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "dsn_model.h"

using namespace dsn;

namespace {

int g_passed = 0;
int g_failed = 0;

void check(bool ok, const std::string& what) {
  if (ok) {
    ++g_passed;
  } else {
    ++g_failed;
    std::printf("FAIL %s\n", what.c_str());
  }
}

bool same(const BchResult& a, const BchResult& b) {
  if (a.status != b.status || a.count != b.count) return false;
  for (int i = 0; i < a.count; ++i)
    if (a.position[i] != b.position[i]) return false;
  return true;
}

std::string describe(const BchResult& r) {
  std::string s = to_string(r.status);
  for (int i = 0; i < r.count; ++i) s += " " + std::to_string(r.position[i]);
  return s;
}

// Random codeword of the component code
std::vector<uint8_t> random_codeword(const BchCodec& code, Xoshiro256& rng) {
  std::vector<uint8_t> bits(code.length(), 0);
  for (int p = 0; p < code.info_bits(); ++p) bits[p] = rng.next() & 1;
  code.encode(bits);
  return bits;
}

// ---------------------------------------------------------------------------

void test_fields() {
  for (auto [m, poly] : {std::pair<int, uint32_t>{10, 0x409}, {5, 0x25}, {8, 0x11d}}) {
    GaloisField f(m, poly);
    bool ok = true;
    for (uint32_t a = 1; a <= static_cast<uint32_t>(f.order()); ++a) {
      ok &= f.mul(a, f.inv(a)) == 1;
      ok &= f.exp(f.log(a)) == a;
    }
    Xoshiro256 rng(named_seed("fields"));
    for (int i = 0; i < 2000; ++i) {
      const uint32_t a = rng.below(f.order() + 1), b = rng.below(f.order() + 1), c = rng.below(f.order() + 1);
      ok &= f.mul(a, b ^ c) == (f.mul(a, b) ^ f.mul(a, c));
      ok &= f.mul(f.mul(a, b), c) == f.mul(a, f.mul(b, c));
    }
    check(ok, "GF(2^" + std::to_string(m) + ") axioms");
  }
}

void test_bch_encode(const BchCodec& code, const char* name) {
  Xoshiro256 rng(named_seed(std::string("bch encode ") + name));
  bool ok = true;
  for (int i = 0; i < 200; ++i) ok &= code.state(random_codeword(code, rng)) == 0;
  check(ok, std::string(name) + ": LFSR codewords have zero state");

  // The syndrome-to-parity map and the LFSR agree
  ok = true;
  for (int i = 0; i < 200; ++i) {
    std::vector<uint8_t> bits = random_codeword(code, rng);
    std::vector<uint8_t> info(bits.begin(), bits.begin() + code.info_bits());
    info.resize(code.length(), 0);
    const uint32_t parity = code.parity_for(code.state(info));
    for (int b = 0; b < code.parity_bits(); ++b) ok &= bits[code.info_bits() + b] == ((parity >> b) & 1u);
  }
  check(ok, std::string(name) + ": parity map matches LFSR");
}

void test_bch_decode_patterns(const BchCodec& code, const char* name) {
  Xoshiro256 rng(named_seed(std::string("bch patterns ") + name));
  const int n = code.length();
  const int t = code.t();
  bool ok = true;
  int tried = 0;
  std::string first;
  for (int weight = 0; weight <= t; ++weight) {
    for (int i = 0; i < 3000; ++i) {
      std::vector<uint8_t> bits = random_codeword(code, rng);
      std::vector<int> pos;
      while (static_cast<int>(pos.size()) < weight) {
        const int p = static_cast<int>(rng.below(n));
        bool dup = false;
        for (int q : pos) dup |= q == p;
        if (!dup) pos.push_back(p);
      }
      for (int p : pos) bits[p] ^= 1;
      const BchResult r = code.decode(code.state(bits));
      std::sort(pos.begin(), pos.end());
      bool good = weight == 0 ? r.status == DecStatus::kZero : r.status == DecStatus::kCorrected;
      good &= r.count == weight;
      for (int j = 0; good && j < weight; ++j) good &= r.position[j] == pos[j];
      if (!good && first.empty()) first = describe(r);
      ok &= good;
      ++tried;
    }
  }
  check(ok, std::string(name) + ": every pattern of up to t errors corrected (" + std::to_string(tried) + ")" +
                (first.empty() ? "" : " first bad: " + first));

  // t + 1 errors: a BCH miscorrection with t flips would leave an odd-weight
  // codeword, so the check bits must refuse every such pattern
  int corrected = 0, failed = 0;
  for (int i = 0; i < 5000; ++i) {
    std::vector<uint8_t> bits(n, 0);
    int placed = 0;
    while (placed < t + 1) {
      const int p = static_cast<int>(rng.below(n));
      if (!bits[p]) {
        bits[p] = 1;
        ++placed;
      }
    }
    const BchResult r = code.decode(code.state(bits));
    if (r.status == DecStatus::kCorrected)
      ++corrected;
    else
      ++failed;
  }
  check(corrected == 0, std::string(name) + ": t+1 random errors are never corrected (" + std::to_string(corrected) +
                            " of 5000 were)");
}

void test_bch_vs_search(const BchCodec& code, const char* name, int count) {
  Xoshiro256 rng(named_seed(std::string("bch search ") + name));
  const uint32_t mask = (code.state_bits() >= 32) ? 0xffffffffu : ((1u << code.state_bits()) - 1);
  bool ok = true;
  int statuses[5] = {0};
  std::string first;
  for (int i = 0; i < count; ++i) {
    uint32_t st;
    if (i % 2 == 0) {
      st = static_cast<uint32_t>(rng.next()) & mask;
    } else {
      // near the decoding spheres: a random set of up to t exponents plus noise bits
      const int nu = static_cast<int>(rng.below(code.t() + 1));
      int e[3];
      for (int j = 0; j < nu; ++j) e[j] = static_cast<int>(rng.below(code.field().order()));
      st = code.syndrome_of_exponents(e, nu) | ((static_cast<uint32_t>(rng.below(4))) << (code.t() * code.field().degree()));
    }
    const BchResult a = code.decode(st);
    const BchResult b = code.decode_search(st);
    ++statuses[static_cast<int>(a.status)];
    if (!same(a, b)) {
      ok = false;
      if (first.empty()) first = "state " + std::to_string(st) + ": " + describe(a) + " vs " + describe(b);
    }
  }
  check(ok, std::string(name) + ": decoder equals exhaustive search on " + std::to_string(count) + " states" +
                (first.empty() ? "" : " first: " + first));
  std::printf("  %s statuses: zero %d corrected %d locator %d range %d check %d\n", name, statuses[0], statuses[1],
              statuses[2], statuses[3], statuses[4]);
}

void test_bch_exhaustive_formal() {
  const BchCodec& code = BchCodec::formal();
  bool ok = true;
  std::string first;
  for (uint32_t st = 0; st < (1u << code.state_bits()); ++st) {
    const BchResult a = code.decode(st), b = code.decode_search(st);
    if (!same(a, b)) {
      ok = false;
      if (first.empty()) first = std::to_string(st) + ": " + describe(a) + " vs " + describe(b);
    }
  }
  check(ok, "formal code: decoder equals search on all 4096 states" + (first.empty() ? "" : " first: " + first));
}

void test_bch_edges() {
  const BchCodec& code = BchCodec::production();
  // Check bits alone
  check(code.decode(code.position_state(1018)).status == DecStatus::kCorrected &&
            code.decode(code.position_state(1018)).position[0] == 1018,
        "lone check bit 1018 corrected");
  const uint32_t both = code.position_state(1018) ^ code.position_state(1019);
  const BchResult r = code.decode(both);
  check(r.status == DecStatus::kCorrected && r.count == 2 && r.position[0] == 1018 && r.position[1] == 1019,
        "both check bits corrected");
  // An exponent outside the shortened code
  int e[1] = {1020};
  uint32_t st = code.syndrome_of_exponents(e, 1);
  check(code.decode(st).status == DecStatus::kFailRange, "exponent 1020 gives FAIL_RANGE");
  check(code.decode(st | (1u << 30)).status == DecStatus::kFailRange, "FAIL_RANGE before the check bits");
  // Three BCH errors in the column half with P0 clear: residual r0 = 1 makes four
  int e3[3] = {1017 - 3, 1017 - 100, 1017 - 400};
  st = code.syndrome_of_exponents(e3, 3);
  check(code.decode(st).status == DecStatus::kFailCheck, "three column errors with even P0 give FAIL_CHECK");
  check(code.decode(st | (1u << 30)).status == DecStatus::kCorrected, "three column errors with odd P0 corrected");
  // Boundary positions
  for (int p : {0, 509, 510, 987, 988, 1017}) {
    const BchResult x = code.decode(code.position_state(p));
    check(x.status == DecStatus::kCorrected && x.count == 1 && x.position[0] == p,
          "single error at position " + std::to_string(p));
  }
}

void test_rs() {
  const RsCodec& rs = RsCodec::instance();
  Xoshiro256 rng(named_seed("rs self"));
  bool ok_zero = true, ok_fix = true, ok_nine = true;
  int nine_fixed = 0;
  for (int i = 0; i < 600; ++i) {
    uint8_t cw[kRsN];
    for (int n = 0; n < kRsK; ++n) cw[n] = static_cast<uint8_t>(rng.next());
    rs.encode(cw);
    uint8_t copy[kRsN];
    std::memcpy(copy, cw, kRsN);
    ok_zero &= rs.decode(copy).ok && std::memcmp(copy, cw, kRsN) == 0;
    const int nerr = i < 500 ? 1 + i % 8 : 9;
    int placed = 0;
    std::vector<uint8_t> hit(kRsN, 0);
    while (placed < nerr) {
      const int n = static_cast<int>(rng.below(kRsN));
      if (hit[n]) continue;
      hit[n] = 1;
      copy[n] ^= static_cast<uint8_t>(1 + rng.below(255));
      ++placed;
    }
    uint8_t received[kRsN];
    std::memcpy(received, copy, kRsN);
    const RsResult r = rs.decode(copy);
    if (nerr <= 8) {
      ok_fix &= r.ok && r.count == nerr && std::memcmp(copy, cw, kRsN) == 0;
    } else {
      // Either refused and unchanged, or a codeword within 8 symbols
      if (r.ok) {
        ++nine_fixed;
        int dist = 0;
        for (int n = 0; n < kRsN; ++n) dist += copy[n] != received[n];
        ok_nine &= dist <= 8 && dist == r.count;
      } else {
        ok_nine &= std::memcmp(copy, received, kRsN) == 0;
      }
    }
  }
  check(ok_zero, "RS: codewords decode unchanged");
  check(ok_fix, "RS: 1 to 8 symbol errors corrected");
  check(ok_nine, "RS: 9 symbol errors refused unchanged or decoded within 8");
  std::printf("  RS: 9-error patterns decoded to another codeword: %d of 100\n", nine_fixed);

  // Interleaved row
  std::vector<uint8_t> row(kRowBytes);
  for (int j = 0; j < kInfoBytes; ++j) row[j] = static_cast<uint8_t>(rng.next());
  rs.encode_row(row.data());
  std::vector<uint8_t> good = row;
  for (int j = 0; j < 128; ++j) row[j] ^= 0xff;  // 8 symbols in each codeword
  const int fixed = rs.decode_row(row.data());
  check(fixed == 128 && row == good, "RS: a 128-byte burst in a row is corrected");
}

// Staircase window on a block stream

struct StreamResult {
  uint64_t payload_errors = 0;
  uint64_t flagged_rows = 0;
  uint64_t wrong_rows = 0;
  uint64_t unflagged_wrong = 0;
  int blocks = 0;
  bool invariant = true;
};

StreamResult run_stream(const BchCodec& code, const WindowConfig& wc, int blocks, double ber, uint64_t seed,
                        const std::function<void(int64_t, BitMatrix&)>& inject = nullptr) {
  BlockPipeline pipe(code, wc);
  BlockEncoder enc(code);
  Xoshiro256 rng(seed);
  const int n = code.half();
  std::map<int64_t, BitMatrix> sent;
  StreamResult out;
  BitMatrix prev(n);
  auto score = [&](const DepartedBlock& d) {
    if (d.index >= blocks) return;
    for (int r = 0; r < n; ++r) {
      bool wrong = false;
      for (int c = 0; c < n; ++c)
        if (d.bits.get(r, c) != sent[d.index].get(r, c)) {
          wrong = true;
          if (c < code.row_info_bits()) ++out.payload_errors;
        }
      out.flagged_rows += d.flags[r];
      out.wrong_rows += wrong;
      out.unflagged_wrong += wrong && !d.flags[r];
    }
    ++out.blocks;
  };
  for (int64_t k = 0; k < blocks + 5; ++k) {
    BitMatrix b(n);
    for (int r = 0; r < n; ++r)
      for (int c = 0; c < code.row_info_bits(); ++c) b.set(r, c, rng.next() & 1);
    enc.encode(k == 0 ? nullptr : &prev, b);
    prev = b;
    sent[k] = b;
    BitMatrix rx = b;
    if (ber > 0)
      for (int r = 0; r < n; ++r)
        for (int c = 0; c < n; ++c)
          if (rng.uniform() < ber) rx.flip(r, c);
    if (inject) inject(k, rx);
    for (const DepartedBlock& d : pipe.push(rx)) score(d);
    if (k % 7 == 3) {
      std::string why;
      if (!pipe.window().check_invariant(&why)) {
        out.invariant = false;
        std::printf("  invariant broken at block %lld: %s\n", static_cast<long long>(k), why.c_str());
      }
    }
  }
  return out;
}

void test_window() {
  const BchCodec& code = BchCodec::production();
  WindowConfig wc;

  // Clean stream: nothing flips
  StreamResult clean = run_stream(code, wc, 4, 0.0, named_seed("window clean"));
  check(clean.payload_errors == 0 && clean.flagged_rows == 0 && clean.invariant, "window: clean stream untouched");

  // Moderate BER: everything corrected and the invariant holds
  StreamResult mid = run_stream(code, wc, 8, 2e-3, named_seed("window 2e-3"));
  check(mid.payload_errors == 0 && mid.flagged_rows == 0 && mid.invariant,
        "window: BER 2e-3 corrected, invariant holds (" + std::to_string(mid.payload_errors) + " errors)");

  // Stall pattern: 4 x 4 crossings of rows and columns in one block. The
  // rows are flagged through their row set, and the row flags of the next
  // block also mark the four rows whose components hold the stuck columns.
  auto stall = [&](int64_t k, BitMatrix& b) {
    if (k != 3) return;
    for (int r : {10, 80, 200, 333})
      for (int c : {20, 90, 210, 340}) b.flip(r, c);
  };
  StreamResult st = run_stream(code, wc, 6, 0.0, named_seed("window stall"), stall);
  check(st.payload_errors == 16 && st.flagged_rows == 8 && st.unflagged_wrong == 0 && st.invariant,
        "window: 16-error stall pattern flagged on its 4 rows (errors " + std::to_string(st.payload_errors) +
            ", flagged " + std::to_string(st.flagged_rows) + ")");

  // 1,000-bit burst along two rows of one block is corrected through the columns
  auto burst = [&](int64_t k, BitMatrix& b) {
    if (k != 3) return;
    for (int i = 0; i < 1000; ++i) b.flip(100 + i / 510, i % 510);
  };
  StreamResult bu = run_stream(code, wc, 6, 0.0, named_seed("window burst"), burst);
  check(bu.payload_errors == 0 && bu.flagged_rows == 0 && bu.invariant, "window: 1,000-bit burst corrected");

  // Formal size
  StreamResult fo = run_stream(BchCodec::formal(), wc, 30, 0.01, named_seed("window formal"));
  check(fo.invariant, "window: formal size keeps the invariant at BER 1e-2");
}


// ---------------------------------------------------------------------------
// Transmit to receive through the frame path

struct Link {
  TxModel tx;
  RxModel rx;
  Channel channel;
  Xoshiro256 data;
  std::vector<std::vector<Word>> sent;  // client words of each frame
  std::vector<ClientOut> got;
  std::vector<uint64_t> arrivals;  // cycle of every line word pushed
  uint64_t cycle = 1;
  double ber = 0;
  int offset = 0;  // line bits dropped ahead of the first frame
  std::vector<Word> carry;  // line bits not yet pushed
  Word partial;
  int partial_bits = 0;
  std::function<bool(uint64_t)> valid = [](uint64_t) { return true; };

  Link(const RxConfig& rc, const std::string& seed)
      : rx(rc), channel(named_seed(seed + "/channel")), data(named_seed(seed + "/data")) {}

  void push_word(const Word& w) {
    while (!valid(cycle)) rx.advance(cycle++);
    arrivals.push_back(cycle);
    rx.push(cycle++, w);
    ClientOut c;
    while (rx.pop(c)) got.push_back(c);
  }

  // Line bits as a stream, with a leading offset of junk bits
  void push_bits(const FrameWords& line) {
    for (const Word& w : line) {
      if (offset == 0) {
        push_word(w);
        continue;
      }
      // shift the stream down by `offset` bits: word = previous high bits, new low bits
      Word out;
      for (int b = 0; b < kWordBits; ++b) {
        const int from = b - offset;
        out.set_bit(b, from < 0 ? partial.bit(kWordBits + from) : w.bit(from));
      }
      partial = w;
      push_word(out);
    }
  }

  void send(int count, Mode mode, int fill = 0) {
    std::vector<Word> payload(count);
    for (Word& w : payload)
      for (uint64_t& x : w.w) x = data.next();
    (void)fill;
    sent.push_back(payload);
    FrameWords line = tx.build_frame(payload, mode);
    if (ber > 0) channel.bsc(line, ber);
    push_bits(line);
  }

  void finish() {
    rx.advance(cycle + rx.config().latency + 2 * kFrameWords + 100);
    ClientOut c;
    while (rx.pop(c)) got.push_back(c);
  }
};

struct Delivery {
  int frames = 0;
  int first_frame = -1;
  uint64_t words = 0;
  uint64_t bit_errors = 0;
  uint64_t unflagged_errors = 0;
  uint64_t flagged = 0;
  uint64_t unprotected = 0;
  uint64_t rs = 0;
  bool order_ok = true;   // frame start, tlast and counts as sent
  bool cycles_ok = true;  // strictly increasing client cycles
};

// Matches delivered frames to sent ones, from the first delivered frame start
// Frames after lock up to skip_frames and the last tail_frames sent are not
// counted: the window starts from an unprotected block after lock, and the
// last blocks get no further periods once the line stops.
// from_frame leaves out sent frames before it as well.
Delivery compare(const Link& link, int skip_frames = 0, int tail_frames = 0, int from_frame = 0) {
  Delivery d;
  size_t i = 0;
  while (i < link.got.size() && !(link.got[i].user & kUserFrameStart)) ++i;
  if (i != 0) d.order_ok = false;
  if (i >= link.got.size()) return d;
  for (size_t f = 0; f < link.sent.size(); ++f) {
    if (link.sent[f].empty()) continue;
    Word diff = link.sent[f][0];
    diff ^= link.got[i].data;
    if (diff.popcount() < 40) {
      d.first_frame = static_cast<int>(f);
      break;
    }
  }
  if (d.first_frame < 0) return d;
  int frame = d.first_frame - 1;
  size_t word = 0;
  uint64_t last_cycle = 0;
  // An undecoded frame can carry a wrong payload count, so order is judged
  // only on the counted frames
  auto counted = [&](int f) {
    return d.frames > skip_frames && f >= from_frame && f < static_cast<int>(link.sent.size()) - tail_frames;
  };
  for (; i < link.got.size(); ++i) {
    const ClientOut& g = link.got[i];
    if (g.user & kUserFrameStart) {
      if (d.frames > 0 && word != link.sent[frame].size() && counted(frame)) d.order_ok = false;
      // frames with no payload deliver nothing
      do {
        ++frame;
      } while (frame < static_cast<int>(link.sent.size()) && link.sent[frame].empty());
      word = 0;
      ++d.frames;
    }
    if (frame >= static_cast<int>(link.sent.size()) || word >= link.sent[frame].size()) {
      d.order_ok = false;
      break;
    }
    if (g.cycle <= last_cycle) d.cycles_ok = false;
    last_cycle = g.cycle;
    if (g.last != (word + 1 == link.sent[frame].size()) && counted(frame)) d.order_ok = false;
    if (counted(frame)) {
      Word diff = link.sent[frame][word];
      diff ^= g.data;
      ++d.words;
      d.bit_errors += diff.popcount();
      if (!(g.user & kUserUncorrectable)) d.unflagged_errors += diff.popcount();
      d.flagged += (g.user & kUserUncorrectable) != 0;
      d.unprotected += (g.user & kUserUnprotected) != 0;
      d.rs += (g.user & kUserRsMode) != 0;
    }
    ++word;
  }
  return d;
}

std::string describe(const Delivery& d) {
  char buf[256];
  std::snprintf(buf, sizeof(buf), "frames %d from %d, words %llu, errors %llu (unflagged %llu), flagged %llu, "
                "unprotected %llu, rs %llu, order %d, cycles %d",
                d.frames, d.first_frame, static_cast<unsigned long long>(d.words),
                static_cast<unsigned long long>(d.bit_errors), static_cast<unsigned long long>(d.unflagged_errors),
                static_cast<unsigned long long>(d.flagged), static_cast<unsigned long long>(d.unprotected),
                static_cast<unsigned long long>(d.rs), d.order_ok, d.cycles_ok);
  return buf;
}


// Directed vetoes on the formal size, where patterns can be found by search
void test_window_vetoes() {
  const BchCodec& code = BchCodec::formal();
  const int n = code.half();
  BlockEncoder enc(code);

  // A nonzero codeword whose support lies in the column half
  std::vector<int> column_word;
  for (uint32_t m = 1; m < (1u << n) && column_word.empty(); ++m) {
    std::vector<uint8_t> bits(code.length(), 0);
    for (int p = 0; p < n; ++p) bits[p] = (m >> p) & 1;
    if (code.state(bits) == 0)
      for (int p = 0; p < n; ++p)
        if ((m >> p) & 1) column_word.push_back(p);
  }
  check(!column_word.empty(), "formal code has a codeword inside the column half");

  auto blocks = [&](int count) {
    std::vector<BitMatrix> v;
    Xoshiro256 rng(named_seed("vetoes"));
    for (int k = 0; k < count; ++k) {
      BitMatrix b(n);
      for (int r = 0; r < n; ++r)
        for (int c = 0; c < code.row_info_bits(); ++c) b.set(r, c, rng.next() & 1);
      enc.encode(k ? &v.back() : nullptr, b);
      v.push_back(b);
    }
    return v;
  };
  const std::vector<BitMatrix> clean = blocks(5);

  // The codeword in column x of B_1: set 2 component x stays zero while set 1
  // components see one error each, whose fixes cross into it
  const int x = 5;
  struct Case {
    int passes;
    int veto;
    bool fewer;
    bool fixed;
  };
  // VETO_PASSES acts as at most 2 and at most one below the passes the period runs,
  // so pass 3 or the last pass fixes the codeword. A late newest block takes a pass
  // off only at P of 3 or more (P = 2 keeps two passes and one veto pass), and then
  // the cap is P - 2.
  for (const Case& cs : {Case{1, 1, false, true}, Case{1, 0, false, true}, Case{2, 1, false, true},
                         Case{2, 2, false, true}, Case{3, 8, false, true}, Case{3, 1, true, true},
                         Case{3, 2, true, true}, Case{1, 1, true, true}, Case{2, 1, true, true},
                         Case{2, 8, true, true}, Case{4, 2, true, true}, Case{4, 8, true, true},
                         Case{4, 3, false, true}, Case{4, 4, false, true}, Case{5, 3, true, true},
                         Case{8, 8, false, true}, Case{8, 15, true, true}}) {
    WindowConfig wc;
    wc.passes = cs.passes;
    wc.veto_passes = cs.veto;
    wc.one_pass_fewer = cs.fewer;
    wc.lanes = 4;
    StaircaseWindow win(code, wc);
    for (int k = 0; k < 4; ++k) {
      BitMatrix b = clean[k];
      if (k == 1)
        for (int p : column_word) b.flip(p, x);
      win.add_block(k, b, k == 0);
    }
    const bool zero_before = win.state(2, x) == 0;
    const PeriodStats st = win.run_period(3);
    const bool fixed = win.bits(1) == clean[1];
    std::string why;
    const bool inv = win.check_invariant(&why);
    const int run = cs.fewer && cs.passes >= 3 ? cs.passes - 1 : cs.passes;
    const int vetoed = std::min({cs.veto, 2, run - 1});
    check(zero_before && fixed == cs.fixed && inv && st.passes_run == vetoed + 1 &&
              st.veto_crossing == static_cast<int>(column_word.size()) * vetoed,
          "crossing veto, P = " + std::to_string(cs.passes) + (cs.fewer ? " less one" : "") + ", veto passes " +
              std::to_string(cs.veto) + ": fixed " + std::to_string(fixed) + ", passes " +
              std::to_string(st.passes_run) + ", crossing vetoes " + std::to_string(st.veto_crossing));
  }

  // A flip into the frozen B_0 is vetoed whole
  {
    WindowConfig wc;
    wc.lanes = 4;
    StaircaseWindow win(code, wc);
    for (int k = 0; k < 5; ++k) {
      BitMatrix b = clean[k];
      if (k == 0) b.flip(7, 9);
      win.add_block(k, b, k == 0);
    }
    win.freeze(0);
    const PeriodStats st = win.run_period(4);
    check(st.veto_frozen >= 1 && win.bits(0).get(7, 9) != clean[0].get(7, 9) && win.check_invariant(),
          "flip into a frozen block vetoed (" + std::to_string(st.veto_frozen) + ")");
  }

  // A decode at a chain start that points into the known-zero block is vetoed.
  // The chain start B_0 sits at d = 2 of period k = 2, so its set runs first
  // in the pass. Its column set (d = 1) runs last and would otherwise clear
  // the row errors before the set is reached.
  {
    // row-half pattern whose syndrome is that of column position 3
    std::vector<int> row_bits;
    const uint32_t want = code.position_state(3);
    for (uint32_t m = 1; m < (1u << n) && row_bits.empty(); ++m) {
      std::vector<uint8_t> bits(code.length(), 0);
      for (int p = 0; p < n; ++p) bits[n + p] = (m >> p) & 1;
      if (code.state(bits) == want)
        for (int p = 0; p < n; ++p)
          if ((m >> p) & 1) row_bits.push_back(p);
    }
    WindowConfig wc;
    wc.lanes = 4;
    StaircaseWindow win(code, wc);
    for (int k = 0; k < 3; ++k) {
      BitMatrix b = clean[k];
      if (k == 0)
        for (int col : row_bits) b.flip(2, col);
      win.add_block(k, b, k == 0);
    }
    const bool reached = code.decode(win.state(0, 2)).status == DecStatus::kCorrected;
    const PeriodStats st = win.run_period(2);
    // the column set then removes the errors through single-error decodes
    check(!row_bits.empty() && reached && st.veto_chain == 1 && win.bits(0) == clean[0] && win.check_invariant(),
          "chain start: a flip into the known-zero block is vetoed (" + std::to_string(row_bits.size()) + " errors, " +
              std::to_string(st.veto_chain) + " vetoes)");

    // The same errors on the receiver's own sequence: B_0 alone in its first
    // period, where the veto must hold, then its column set in the next
    StaircaseWindow seq(code, wc);
    BitMatrix first = clean[0];
    for (int col : row_bits) first.flip(2, col);
    seq.add_block(0, first, true);
    const PeriodStats alone = seq.run_period(0);
    const bool held = seq.bits(0) == first && seq.state(0, 2) == want;
    seq.add_block(1, clean[1], false);
    seq.run_period(1);
    check(alone.veto_chain >= 1 && alone.corrected == 0 && held && seq.bits(0) == clean[0] && seq.check_invariant(),
          "chain start: first period vetoes, next period's column set corrects (" + std::to_string(alone.veto_chain) +
              " vetoes)");
  }

  // Budget. The two errors sit in B_1, so set 1 (d = 2, the first set of a
  // pass) has two nonzero groups and set 2 one component with both. A budget
  // of one group decodes the first group of set 1 and nothing after it.
  {
    auto two_errors = [&](int g_max, PeriodStats& st) {
      WindowConfig wc;
      wc.lanes = 4;
      wc.g_max = g_max;
      StaircaseWindow win(code, wc);
      for (int k = 0; k < 4; ++k) {
        BitMatrix b = clean[k];
        if (k == 1) {
          b.flip(0, 3);
          b.flip(9, 3);
        }
        win.add_block(k, b, k == 0);
      }
      st = win.run_period(3);
      std::vector<bool> fixed = {win.bits(1).get(0, 3) == clean[1].get(0, 3), win.bits(1).get(9, 3) == clean[1].get(9, 3)};
      fixed.push_back(win.check_invariant());
      return fixed;
    };
    PeriodStats st;
    std::vector<bool> fixed = two_errors(1, st);
    check(st.budget_hit && st.groups_issued == 1 && st.corrected == 1 && fixed[0] && !fixed[1] && fixed[2],
          "group budget binds after one group");

    fixed = two_errors(0, st);
    check(st.budget_hit && st.groups_issued == 0 && st.decodes == 0 && !fixed[0] && !fixed[1] && fixed[2],
          "G_MAX = 0 decodes nothing");

    fixed = two_errors(384, st);
    check(!st.budget_hit && st.corrected >= 1 && fixed[0] && fixed[1] && fixed[2],
          "the same errors are corrected when the budget does not bind");
  }
}

// PASSES 0 acts as 1 and 9 to 15 act as 8. A stall pattern in B_1 never decodes,
// so every period runs all its passes.
void test_passes_clamp() {
  const BchCodec& code = BchCodec::formal();
  const int n = code.half();
  BlockEncoder enc(code);
  std::vector<BitMatrix> blocks;
  Xoshiro256 rng(named_seed("passes clamp"));
  for (int k = 0; k < 4; ++k) {
    BitMatrix b(n);
    for (int r = 0; r < n; ++r)
      for (int c = 0; c < code.row_info_bits(); ++c) b.set(r, c, rng.next() & 1);
    enc.encode(k ? &blocks.back() : nullptr, b);
    blocks.push_back(b);
  }
  for (int r : {2, 5, 9})
    for (int c : {1, 6, 12}) blocks[1].flip(r, c);
  for (auto [passes, fewer, expected] : {std::tuple{0, false, 1}, {1, false, 1}, {8, false, 8}, {9, false, 8},
                                         {15, false, 8}, {9, true, 7}, {15, true, 7}}) {
    WindowConfig wc;
    wc.passes = passes;
    wc.one_pass_fewer = fewer;
    wc.lanes = 4;
    StaircaseWindow win(code, wc);
    for (int k = 0; k < 4; ++k) win.add_block(k, blocks[k], k == 0);
    const PeriodStats st = win.run_period(3);
    check(st.passes_run == expected && !st.budget_hit && !st.early_stop,
          "PASSES " + std::to_string(passes) + (fewer ? " less one" : "") + " runs " +
              std::to_string(st.passes_run) + " passes, " + std::to_string(expected) + " expected");
  }

  // Three live sets, because set k is not live, take a pass off as a late newest block does
  for (auto [passes, expected] : {std::pair{4, 3}, {3, 2}, {2, 2}, {1, 1}, {9, 7}}) {
    WindowConfig wc;
    wc.passes = passes;
    wc.lanes = 4;
    StaircaseWindow win(code, wc);
    for (int k = 0; k < 4; ++k) win.add_block(k, blocks[k], k == 0);
    const PeriodStats st = win.run_period(3, false);
    check(st.passes_run == expected && !st.budget_hit && !st.early_stop,
          "PASSES " + std::to_string(passes) + " with three live sets runs " + std::to_string(st.passes_run) +
              " passes, " + std::to_string(expected) + " expected");
  }
}

// Stall patterns of 4 rows and 4 columns, one stall row and one stall column in
// each of the 32 groups of every block, so that every group of every live set
// stays nonzero. A pass then counts 128 groups, so G_MAX = 384 lets three passes
// run in full and ends the period at the start of pass 4. With DEC_CFG 0x34 a row
// of the newest block that pass 1 miscorrects to zero must be undone by pass 3 of
// the next period.
constexpr int kStallRowOffset = 7;
constexpr int kStallColumnOffset = 11;
constexpr int kMiscorrectedRow = 16 * 9 + 14;
// Five errors of a weight-8 codeword in the row half; the decoder adds the other three
const std::vector<int> kRowErrors = {228, 275, 338, 353, 372};
const std::vector<int> kRowMiscorrection = {446, 474, 509};

void add_stall_patterns(BitMatrix& block) {
  for (int group = 0; group < 32; ++group)
    for (int other = group & ~3; other < (group & ~3) + 4; ++other)
      block.flip(16 * group + kStallRowOffset, 16 * other + kStallColumnOffset);
}

void test_veto_cap_stall() {
  const BchCodec& code = BchCodec::production();
  const int n = code.half();

  // The eight row bits form a codeword of the component code, extra checks included
  std::vector<uint8_t> word(code.length(), 0);
  for (int column : kRowErrors) word[n + column] = 1;
  const uint32_t five = code.state(word);
  for (int column : kRowMiscorrection) word[n + column] = 1;
  const BchResult miscorrection = code.decode(five);
  bool three_flips = miscorrection.status == DecStatus::kCorrected && miscorrection.count == 3;
  for (int i = 0; three_flips && i < 3; ++i) three_flips &= miscorrection.position[i] == n + kRowMiscorrection[i];
  check(code.state(word) == 0 && three_flips,
        "row bits 228, 275, 338, 353, 372, 446, 474, 509 form a codeword and five of them decode to the other three (" +
            describe(miscorrection) + ")");

  // Four errors of a stall component always fail
  std::vector<uint8_t> stall(code.length(), 0);
  for (int other = 0; other < 4; ++other) stall[n + 16 * other + kStallColumnOffset] = 1;
  const BchResult stall_result = code.decode(code.state(stall));
  check(stall_result.status != DecStatus::kCorrected, "a stall row of four errors does not decode (" +
                                                          describe(stall_result) + ")");

  WindowConfig wc;
  wc.passes = 4;
  wc.veto_passes = 3;
  BlockPipeline pipe(code, wc);
  BlockEncoder enc(code);
  Xoshiro256 rng(named_seed("veto cap stall"));
  constexpr int kBlocks = 16;
  constexpr int64_t kMiscorrectedBlock = 7;
  std::map<int64_t, BitMatrix> sent;
  BitMatrix previous(n);
  bool budget_after_pass_3 = true;
  bool miscorrected = false;
  bool undone = false;
  int crossing_vetoes = 0;
  uint64_t stall_rows_flagged = 0, unflagged_wrong = 0, wrong_rows = 0;
  bool flags_valid = true;
  auto score = [&](const DepartedBlock& d) {
    if (d.index >= kBlocks) return;
    flags_valid &= d.flags_valid;
    for (int r = 0; r < n; ++r) {
      bool wrong = false;
      for (int c = 0; c < n && !wrong; ++c) wrong = d.bits.get(r, c) != sent[d.index].get(r, c);
      wrong_rows += wrong;
      unflagged_wrong += wrong && !d.flags[r];
      stall_rows_flagged += r % 16 == kStallRowOffset && d.flags[r];
    }
  };
  for (int64_t k = 0; k < kBlocks + 5; ++k) {
    BitMatrix block(n);
    for (int r = 0; r < n; ++r)
      for (int c = 0; c < code.row_info_bits(); ++c) block.set(r, c, rng.next() & 1);
    enc.encode(k == 0 ? nullptr : &previous, block);
    previous = block;
    sent[k] = block;
    BitMatrix received = block;
    if (k < kBlocks) add_stall_patterns(received);
    if (k == kMiscorrectedBlock)
      for (int column : kRowErrors) received.flip(kMiscorrectedRow, column);
    for (const DepartedBlock& d : pipe.push(received)) score(d);

    const PeriodStats& st = pipe.last_period();
    const StaircaseWindow& window = pipe.window();
    auto row_wrong = [&] {
      for (int c = 0; c < n; ++c)
        if (window.bits(kMiscorrectedBlock).get(kMiscorrectedRow, c) != sent[kMiscorrectedBlock].get(kMiscorrectedRow, c))
          return true;
      return false;
    };
    if (k >= 4 && k < kBlocks)
      budget_after_pass_3 &= st.budget_hit && st.passes_run == 4 && st.groups_issued == 3 * 128;
    if (k == kMiscorrectedBlock)
      miscorrected = window.state(kMiscorrectedBlock, kMiscorrectedRow) == 0 && row_wrong();
    if (k == kMiscorrectedBlock + 1) {
      undone = !row_wrong() && window.state(kMiscorrectedBlock, kMiscorrectedRow) == 0;
      crossing_vetoes = st.veto_crossing;
    }
  }
  for (const DepartedBlock& d : pipe.drain()) score(d);
  check(budget_after_pass_3, "stall patterns in every group: G_MAX ends every full period at the start of pass 4");
  check(miscorrected, "DEC_CFG 0x34: pass 1 miscorrects the row of the newest block to zero");
  check(undone && crossing_vetoes >= 2 * 8,
        "DEC_CFG 0x34: pass 3 of the next period undoes the miscorrection (" + std::to_string(crossing_vetoes) +
            " crossing vetoes in that period)");
  check(flags_valid && unflagged_wrong == 0 && stall_rows_flagged == 32u * kBlocks,
        "stall patterns at DEC_CFG 0x34: " + std::to_string(wrong_rows) + " wrong rows, " +
            std::to_string(unflagged_wrong) + " without a flag, " + std::to_string(stall_rows_flagged) +
            " stall rows flagged");
}

// Skipping groups that only hold failed states must leave every period's
// result as it was. Two pipelines run the same received blocks, one with the
// skip, and are compared after every period.
void test_group_skip(const BchCodec& code, const char* name, int blocks, double ber, int g_max) {
  WindowConfig plain;
  plain.g_max = g_max;
  plain.lanes = std::min(kLanes, code.half() / 4);
  WindowConfig skip = plain;
  skip.skip_failed_groups = true;
  BlockPipeline a(code, plain), b(code, skip);
  BlockEncoder enc(code);
  Xoshiro256 rng(named_seed(std::string("group skip ") + name));
  const int n = code.half();
  BitMatrix prev(n);
  bool same_result = true;
  int skipped = 0, budget_hits = 0;
  auto same_departures = [&](const std::vector<DepartedBlock>& x, const std::vector<DepartedBlock>& y) {
    if (x.size() != y.size()) return false;
    for (size_t i = 0; i < x.size(); ++i)
      if (x[i].index != y[i].index || !(x[i].bits == y[i].bits) || x[i].flags != y[i].flags) return false;
    return true;
  };
  for (int64_t k = 0; k < blocks; ++k) {
    BitMatrix block(n);
    for (int r = 0; r < n; ++r)
      for (int c = 0; c < code.row_info_bits(); ++c) block.set(r, c, rng.next() & 1);
    enc.encode(k == 0 ? nullptr : &prev, block);
    prev = block;
    for (int r = 0; r < n; ++r)
      for (int c = 0; c < n; ++c)
        if (rng.uniform() < ber) block.flip(r, c);
    same_result &= same_departures(a.push(block), b.push(block));

    const PeriodStats& x = a.last_period();
    const PeriodStats& y = b.last_period();
    same_result &= x.passes_run == y.passes_run && x.groups_issued == y.groups_issued && x.corrected == y.corrected &&
                   x.flips == y.flips && x.veto_frozen == y.veto_frozen && x.veto_chain == y.veto_chain &&
                   x.veto_crossing == y.veto_crossing && x.budget_hit == y.budget_hit && x.early_stop == y.early_stop;
    skipped += y.groups_skipped;
    budget_hits += y.budget_hit;
    for (int64_t set = std::max<int64_t>(0, k - 4); set <= k + 1; ++set) {
      if (set <= k && !a.window().has(set)) continue;
      for (int c = 0; c < n; ++c) same_result &= a.window().state(set, c) == b.window().state(set, c);
    }
  }
  same_result &= same_departures(a.drain(), b.drain());
  check(same_result && skipped > 0 && (g_max >= 384 || budget_hits > 0),
        std::string("group skip, ") + name + ": same blocks, states and counts (" + std::to_string(skipped) +
            " groups skipped, budget bound in " + std::to_string(budget_hits) + " periods)");
}

void test_scrambler_and_overhead() {
  // A 23-bit shift register, z(n) = z(n - 23) ^ z(n - 18), from all ones
  FrameWords zero{};
  scramble(zero);
  uint32_t reg = (1u << 23) - 1;  // bit i holds z(n - 23 + i)
  bool ok = true;
  for (int n = 0; n < kFrameBits; ++n) {
    const int z = n < 23 ? 1 : static_cast<int>((reg ^ (reg >> 5)) & 1u);
    if (n >= 23) reg = (reg >> 1) | (static_cast<uint32_t>(z) << 22);
    const int want = n < 48 ? 0 : z;
    ok &= zero[n / kWordBits].bit(n % kWordBits) == want;
  }
  check(ok, "scrambler: x^23 + x^18 + 1 from all ones, alignment word in clear");

  TxModel tx;
  std::vector<Word> payload(200);
  Xoshiro256 rng(named_seed("overhead"));
  for (Word& w : payload)
    for (uint64_t& x : w.w) x = rng.next();
  FrameWords line = tx.build_frame(payload, Mode::kStaircase);
  const FrameWords& plain = tx.last_unscrambled();
  const uint8_t fas[6] = {0xF6, 0xF6, 0xF6, 0x28, 0x28, 0x28};
  ok = true;
  for (int b = 0; b < 6; ++b) ok &= line[0].byte(b) == fas[b] && plain[0].byte(b) == fas[b];
  check(ok, "alignment word sent in clear");
  const Overhead oh = read_overhead(plain);
  check(oh.mfas == 0 && oh.mode_byte == 0 && plain[0].byte(8) == 200 && oh.fill == 38, "overhead of frame 0");
  // payload word 0 starts at row byte 16, fill bytes are zero
  ok = true;
  std::vector<uint8_t> bytes = frame_to_bytes(plain);
  for (int b = 0; b < 64; ++b) ok &= bytes[16 + b] == payload[0].byte(b);
  // payload byte 3808 is row 1 byte 16
  ok &= bytes[kRowBytes + 16] == payload[3808 / 64].byte(3808 % 64);
  for (int q = 200 * 64; q < 238 * 64; ++q) {
    const int j = (q / 3808) * kRowBytes + 16 + q % 3808;
    ok &= bytes[j] == 0;
  }
  check(ok, "payload placement and zero fill");

  // every component of every full block is a codeword: rebuild two blocks
  TxModel tx2;
  std::vector<BitMatrix> blocks(4, BitMatrix(kBlockSize));
  for (int f = 0; f < 6; ++f) {
    std::vector<Word> pay(kPayloadWords);
    for (Word& w : pay)
      for (uint64_t& x : w.w) x = rng.next();
    tx2.build_frame(pay, Mode::kStaircase);
    const FrameWords& p = tx2.last_unscrambled();
    for (int slot = 0; slot < kSlotsPerFrame; ++slot) {
      const int u = kSlotsPerFrame * f + slot;
      if (u / kBlockSize >= 3) continue;
      for (int c = 0; c < kBlockSize; ++c) {
        const int n = slot_bit_position(slot, c);
        blocks[u / kBlockSize].set(u % kBlockSize, c, p[n / kWordBits].bit(n % kWordBits));
      }
    }
  }
  const BchCodec& code = BchCodec::production();
  ok = true;
  for (int k = 0; k < 3; ++k)
    for (int c = 0; c < kBlockSize; ++c) {
      std::vector<uint8_t> bits(2 * kBlockSize);
      for (int r = 0; r < kBlockSize; ++r) bits[r] = k > 0 ? blocks[k - 1].get(r, c) : 0;
      for (int j = 0; j < kBlockSize; ++j) bits[kBlockSize + j] = blocks[k].get(c, j);
      ok &= code.state(bits) == 0;
    }
  check(ok, "transmitted blocks: every component of sets 0 to 2 is a codeword");

  // RS frames: every interleaved codeword of every row has zero syndromes
  TxModel tx3;
  std::vector<Word> pay(kPayloadWords);
  for (Word& w : pay)
    for (uint64_t& x : w.w) x = rng.next();
  tx3.build_frame(pay, Mode::kRs);
  std::vector<uint8_t> rb = frame_to_bytes(tx3.last_unscrambled());
  ok = true;
  for (int r = 0; r < kFrameRows; ++r) {
    std::vector<uint8_t> row(rb.begin() + r * kRowBytes, rb.begin() + (r + 1) * kRowBytes);
    RsResult res[kRsInterleave];
    ok &= RsCodec::instance().decode_row(row.data(), res) == 0;
    for (auto& x : res) ok &= x.ok && x.count == 0;
  }
  check(ok && tx3.last_unscrambled()[0].byte(7) == 0xFF, "RS frame: codewords and announced mode");
}


void test_tx_mode_shadow() {
  // A register value seen at the start of multiframe 1 is announced in it
  // and applied in multiframe 2; one that arrives later in multiframe 1 (a
  // middle or the last frame) is announced in 2 and applied in 3
  for (int at : {0, 100, 254}) {
    TxModel tx;
    bool ok = true;
    const std::vector<Word> payload(10);
    for (int f = 0; f < 4 * kMfFrames; ++f) {
      const Mode reg = f >= kMfFrames + at ? Mode::kRs : Mode::kStaircase;
      tx.build_frame(payload, reg);
      const int mf = f / kMfFrames;
      const bool announced_rs = mf >= 2 || (mf == 1 && at == 0);
      const bool applied_rs = mf >= 3 || (mf == 2 && at == 0);
      ok &= (tx.announced_mode() == Mode::kRs) == announced_rs;
      ok &= (tx.applied_mode() == Mode::kRs) == applied_rs;
      ok &= tx.last_unscrambled()[0].byte(7) == (announced_rs ? 0xFF : 0x00);
      ok &= tx.last_unscrambled()[0].byte(6) == f % kMfFrames;
    }
    check(ok, "transmit mode written at frame " + std::to_string(at) + " of a multiframe: two-stage shadow");
  }
}

// RX_MODE.FORCE = 2, so that a staircase link decodes from the lock on
RxConfig staircase_config() {
  RxConfig rc;
  rc.force_mode = true;
  rc.forced_mode = Mode::kStaircase;
  return rc;
}

void test_link_clean() {
  RxConfig rc = staircase_config();
  for (int offset : {0, 1, 137, 511}) {
    Link link(rc, "clean " + std::to_string(offset));
    link.offset = offset;
    for (int f = 0; f < 16; ++f) link.send(f == 9 ? 100 : (f == 11 ? 0 : kPayloadWords), Mode::kStaircase);
    link.finish();
    const Delivery d = compare(link);
    const RxStatus st = link.rx.status();
    check(d.first_frame >= 0 && d.first_frame <= 3 && d.frames >= 11 && d.bit_errors == 0 && d.flagged == 0 &&
              d.order_ok && d.cycles_ok && st.in_frame && st.mf_locked && st.bit_offset == offset,
          "clean link at bit offset " + std::to_string(offset) + ": " + describe(d));
  }

  // Client cycle = arrival of the line word with the last byte + L + D_RX
  RxConfig rl = staircase_config();
  rl.d_rx = 7;
  Link link(rl, "latency");
  for (int f = 0; f < 8; ++f) link.send(kPayloadWords, Mode::kStaircase);
  link.finish();
  bool ok = !link.got.empty();
  size_t i = 0;
  while (i < link.got.size() && !(link.got[i].user & kUserFrameStart)) ++i;
  const Delivery d = compare(link);
  // frame d.first_frame starts at line word 255 * first_frame
  for (size_t k = i, m = 0; k < link.got.size(); ++k, ++m) {
    const uint64_t frame = d.first_frame + m / kPayloadWords;
    const int word = static_cast<int>(m % kPayloadWords);
    const int q = word * 64 + 63;
    const int j = (q / 3808) * kRowBytes + 16 + q % 3808;
    const uint64_t arrival = link.arrivals[frame * kFrameWords + j / 64];
    ok &= link.got[k].cycle == arrival + 2541 + 7;
  }
  check(ok, "client cycle is the arrival of its last byte plus L plus D_RX");
}

void test_link_gapped() {
  // Two valid words in three with L = 3561 keeps four periods and corrects
  RxConfig rc = staircase_config();
  rc.latency = 3561;
  Link link(rc, "gapped");
  link.valid = [](uint64_t c) { return c % 3 != 0; };
  link.ber = 2e-3;
  for (int f = 0; f < 40; ++f) link.send(kPayloadWords, Mode::kStaircase);
  link.finish();
  const Delivery d = compare(link, 12, 4);
  check(d.frames >= 30 && d.bit_errors == 0 && d.order_ok && d.cycles_ok,
        "two words in three, L = 3561, BER 2e-3: " + describe(d));

  // Random gaps: every client word still leaves L + D_RX after its last line word
  RxConfig rr = staircase_config();
  Link random_link(rr, "random gaps");
  Xoshiro256 gaps(named_seed("random gaps"));
  random_link.valid = [&gaps](uint64_t) { return gaps.below(10) < 7; };
  for (int f = 0; f < 10; ++f) random_link.send(kPayloadWords, Mode::kStaircase);
  random_link.finish();
  const Delivery r = compare(random_link);
  check(r.frames >= 7 && r.bit_errors == 0 && r.order_ok && r.cycles_ok, "random valid gaps: " + describe(r));
}

void test_link_errors() {
  RxConfig rc = staircase_config();
  Link link(rc, "ber 2e-3");
  link.ber = 2e-3;
  for (int f = 0; f < 40; ++f) link.send(kPayloadWords, Mode::kStaircase);
  link.finish();
  const Delivery d = compare(link, 12, 4);
  const Counters k = link.rx.counters();
  check(d.frames >= 30 && d.bit_errors == 0 && d.flagged == 0 && k.corrected_ones + k.corrected_zeros > 5000,
        "BER 2e-3 corrected after the warm-up: " + describe(d));

  // 1,000-bit burst on the line, well after lock
  Link burst(rc, "burst");
  for (int f = 0; f < 24; ++f) {
    std::vector<Word> payload(kPayloadWords);
    for (Word& w : payload)
      for (uint64_t& x : w.w) x = burst.data.next();
    burst.sent.push_back(payload);
    FrameWords line = burst.tx.build_frame(payload, Mode::kStaircase);
    if (f == 12) {
      std::vector<Word> v(line.begin(), line.end());
      Channel::burst(v, 70000, 1000);
      for (int i = 0; i < kFrameWords; ++i) line[i] = v[i];
    }
    burst.push_bits(line);
  }
  burst.finish();
  const Delivery b = compare(burst);
  check(b.frames >= 18 && b.bit_errors == 0 && b.flagged == 0, "1,000-bit line burst corrected: " + describe(b));

  // Stall: 4 x 4 crossings in one block are flagged, never delivered silently
  Link stall(rc, "stall");
  for (int f = 0; f < 24; ++f) {
    std::vector<Word> payload(kPayloadWords);
    for (Word& w : payload)
      for (uint64_t& x : w.w) x = stall.data.next();
    stall.sent.push_back(payload);
    FrameWords line = stall.tx.build_frame(payload, Mode::kStaircase);
    // block 5 starts at slot 2550, frame 9 slot 246; put the pattern in block 6 rows 20.. of frame 12
    if (f == 12) {
      const int base = 12 * kSlotsPerFrame;
      for (int r : {20, 30, 40, 50})
        for (int c : {100, 150, 200, 250}) {
          const int u = 6 * kBlockSize + r;
          const int n = slot_bit_position(u - base, c);
          line[n / kWordBits].flip_bit(n % kWordBits);
        }
    }
    stall.push_bits(line);
  }
  stall.finish();
  const Delivery s = compare(stall);
  check(s.bit_errors == 16 && s.unflagged_errors == 0 && s.flagged > 0 && stall.rx.counters().uncorrectable_rows == 8,
        "stall pattern flagged: " + describe(s) + ", rows " + std::to_string(stall.rx.counters().uncorrectable_rows));
}

// At a steady BER, FRAME_CORR reads about half the errors of a block in every frame
// time once the decoding has caught up, signal degrade rises, and both fall back
// after the errors stop
void test_link_frame_corr() {
  RxConfig rc = staircase_config();
  rc.sd_threshold = 40;
  rc.sd_frames = 8;
  Link link(rc, "frame corr");
  link.ber = 1.5e-3;
  bool sampling = false;
  uint32_t low = UINT32_MAX;
  uint32_t high = 0;
  bool degraded = false;
  link.valid = [&](uint64_t cycle) {
    if (sampling) {
      const uint32_t value = link.rx.frame_corr(cycle);
      low = std::min(low, value);
      high = std::max(high, value);
      degraded |= link.rx.signal_degrade(cycle);
    }
    return true;
  };
  for (int f = 0; f < 50; ++f) {
    sampling = f >= 24;
    link.send(kPayloadWords, Mode::kStaircase);
  }
  sampling = false;
  link.ber = 0;
  for (int f = 0; f < 20; ++f) link.send(kPayloadWords, Mode::kStaircase);
  link.finish();
  const RxStatus st = link.rx.status();
  const double expected = 1.5e-3 * kBlockSize * kBlockSize / 2;
  check(low >= 0.5 * expected && high <= 1.5 * expected && degraded && st.frame_corr == 0 && !st.signal_degrade,
        "FRAME_CORR at BER 1.5e-3 reads " + std::to_string(low) + " to " + std::to_string(high) +
            ", signal degrade " + std::to_string(degraded) + ", after the errors " + std::to_string(st.frame_corr) +
            " and " + std::to_string(st.signal_degrade));
}

void test_link_realign() {
  RxConfig rc = staircase_config();
  Link link(rc, "realign");
  for (int f = 0; f < 16; ++f) link.send(kPayloadWords, Mode::kStaircase);
  // the line slips by 200 bits
  link.offset = 200;
  uint64_t flush_cycle = 0;
  for (int f = 0; f < 24; ++f) {
    link.send(kPayloadWords, Mode::kStaircase);
    if (!flush_cycle && link.rx.counters().flushes >= 2) flush_cycle = link.cycle;
  }
  link.finish();

  // Words sent before the slip that leave after the lock-loss flush: those of
  // frozen blocks leave unflagged, those of the blocks still in decode are flagged.
  // Delivery starts with frame 2.
  int kept = 0, dropped = 0, delivered = 0;
  for (const ClientOut& c : link.got) {
    if (c.user & kUserFrameStart) ++delivered;
    if (delivered > 14 || c.cycle <= flush_cycle) continue;
    ++((c.user & kUserUnprotected) ? dropped : kept);
  }
  check(flush_cycle > 0 && kept > 0 && dropped > 0,
        "flush: frozen blocks keep their protection (" + std::to_string(kept) + " words unflagged, " +
            std::to_string(dropped) + " flagged after the flush)");
  const Counters k = link.rx.counters();
  const RxStatus st = link.rx.status();
  // flushes: first lock, multiframe lock lost at the old place, new place
  check(k.oof_events == 1 && k.flushes == 3 && st.in_frame && st.mf_locked && st.bit_offset == 200,
        "bit slip: out of frame, new position adopted with a flush (oof " + std::to_string(k.oof_events) +
            ", flushes " + std::to_string(k.flushes) + ")");
  // after the slip the delivered payload is right again
  size_t last_start = 0;
  int starts = 0;
  for (size_t i = 0; i < link.got.size(); ++i)
    if (link.got[i].user & kUserFrameStart) {
      last_start = i;
      ++starts;
    }
  bool found = false;
  for (int f = 0; f < static_cast<int>(link.sent.size()); ++f) {
    Word diff = link.sent[f][0];
    diff ^= link.got[last_start].data;
    if (diff.popcount() == 0 && f >= 28) found = true;
  }
  check(found && starts > 20, "delivery resumes after the slip");
}


// An exact FAS in the junk ahead of the first frame is the only candidate until
// it fails one frame on, so the true FAS that follows it within that frame is
// ignored and the aligner goes in frame at the true chain's third FAS.
void test_link_one_candidate() {
  constexpr uint64_t kDecoy = 1000;
  constexpr uint64_t kFirst = 70000;
  TxModel tx;
  std::vector<uint8_t> stream;
  Xoshiro256 junk(named_seed("one candidate"));
  for (uint64_t n = 0; n < kFirst; ++n) stream.push_back(junk.next() & 1);
  for (int f = 0; f < 5; ++f) {
    const FrameWords line = tx.build_frame(std::vector<Word>{}, Mode::kStaircase);
    for (const Word& w : line)
      for (int b = 0; b < kWordBits; ++b) stream.push_back(w.bit(b));
  }
  for (int i = 0; i < 48; ++i) stream[kDecoy + i] = stream[kFirst + i];

  // The decoy and the true chain must be the only exact FAS before the chain
  auto exact_at = [&](uint64_t n) {
    for (int i = 0; i < 48; ++i)
      if (stream[n + i] != stream[kFirst + i]) return false;
    return true;
  };
  bool clean_junk = true;
  for (uint64_t n = 0; n < kFirst + kFrameBits; ++n)
    if (n != kDecoy && n != kFirst && exact_at(n)) clean_junk = false;
  check(clean_junk, "one candidate: the stream has no exact FAS besides the decoy and the chain");

  RxModel rx(staircase_config());
  const uint64_t words = stream.size() / kWordBits;
  int64_t in_frame_word = -1;
  for (uint64_t k = 0; k < words; ++k) {
    Word w;
    for (int b = 0; b < kWordBits; ++b) w.set_bit(b, stream[k * kWordBits + b]);
    rx.push(k + 1, w);
    if (in_frame_word < 0 && rx.status().in_frame) in_frame_word = static_cast<int64_t>(k);
  }
  const int64_t expected = static_cast<int64_t>((kFirst + 2 * kFrameBits + 47) / kWordBits);
  check(in_frame_word == expected && rx.status().bit_offset == static_cast<int>(kFirst % kWordBits),
        "one candidate: a decoy FAS holds the search for a frame (in frame at line word " +
            std::to_string(in_frame_word) + ", expected " + std::to_string(expected) + ")");
}

// After lock the first whole block is not decoded: no flip lands in it and its
// words are flagged. The blocks after it are decoded, and protection starts after
// the first of them that freezes clean, a few blocks on at 1e-3.
void test_link_first_block() {
  RxConfig rc = staircase_config();
  Link link(rc, "first block");
  link.ber = 1e-3;
  const int frames = 32;
  // The final line stop takes the protection from the blocks whose row flags are
  // taken after it, about the last 2,300 line words, so the last 11 frames are left out
  const int tail = 11;
  for (int f = 0; f < frames; ++f) link.send(kPayloadWords, Mode::kStaircase);
  link.finish();
  const Delivery d = compare(link);

  // Blocks of the first and last byte of a payload word, by the frame's MFAS
  auto block_of = [](int frame, int byte) {
    const int row = byte / (kInfoBytes - kOhBytes);
    const int slot = (8 * (kOhBytes + byte % (kInfoBytes - kOhBytes))) / kSlotInfoBits;
    return (kSlotsPerFrame * frame + kSlotsPerRow * row + slot) / kBlockSize;
  };
  const int first_whole = d.first_frame < 0 ? -1 : (kSlotsPerFrame * d.first_frame + kBlockSize - 1) / kBlockSize;

  // The first block with an unflagged word; every word before it is flagged
  int first_protected = -1;
  {
    int frame = d.first_frame - 1, word = 0;
    for (const ClientOut& g : link.got) {
      if (g.user & kUserFrameStart) {
        ++frame;
        word = 0;
      }
      if (frame < 0 || frame >= frames - tail) break;
      if (!(g.user & kUserUnprotected)) {
        first_protected = block_of(frame, kWordBytes * word);
        break;
      }
      ++word;
    }
  }

  bool flags_ok = d.first_frame >= 0 && d.order_ok && first_protected >= first_whole + 2 &&
                  first_protected <= first_whole + 5;
  uint64_t first_errors = 0, later_errors = 0, later_words = 0, unflagged_wrong = 0;
  int frame = d.first_frame - 1, word = 0;
  for (const ClientOut& g : link.got) {
    if (g.user & kUserFrameStart) {
      ++frame;
      word = 0;
    }
    if (frame < 0 || frame >= frames - tail) break;
    const int low = block_of(frame, kWordBytes * word);
    const int high = block_of(frame, kWordBytes * word + kWordBytes - 1);
    Word diff = link.sent[frame][word];
    diff ^= g.data;
    flags_ok &= ((g.user & kUserUnprotected) != 0) == (low < first_protected);
    unflagged_wrong += diff.popcount() && !(g.user & (kUserUnprotected | kUserUncorrectable));
    if (low == first_whole && high == first_whole) first_errors += diff.popcount();
    if (low >= first_whole + 2) {
      later_errors += diff.popcount();
      ++later_words;
    }
    ++word;
  }
  const Counters k = link.rx.counters();
  check(flags_ok && first_errors > 0 && later_errors == 0 && later_words > 2000 && k.vetoes_frozen > 0 &&
            unflagged_wrong == 0,
        "first whole block after lock: not decoded, flips into it vetoed (block " + std::to_string(first_whole) +
            ", errors left in it " + std::to_string(first_errors) + ", errors after it " +
            std::to_string(later_errors) + ", vetoes " + std::to_string(k.vetoes_frozen) +
            ", first protected block " + std::to_string(first_protected) + ", unflagged wrong words " +
            std::to_string(unflagged_wrong) + ")");
}

// Loss of frame with a half-decoded window at 4.5e-3: random words from the middle
// of frame 30 for 26 frames, then the same stream again. No wrong word may reach the
// client without a flag, before the flush, around it, after the relock or in the
// last blocks, whose protection the final line stop takes.
void test_link_lof_half_decoded() {
  RxConfig rc = staircase_config();
  Link link(rc, "lof half decoded");
  link.ber = 4.5e-3;
  Xoshiro256 noise(named_seed("lof half decoded/noise"));
  for (int f = 0; f < 130; ++f) {
    std::vector<Word> payload(kPayloadWords);
    for (Word& w : payload)
      for (uint64_t& x : w.w) x = link.data.next();
    link.sent.push_back(payload);
    FrameWords line = link.tx.build_frame(payload, Mode::kStaircase);
    link.channel.bsc(line, link.ber);
    for (int i = 0; i < kFrameWords; ++i) {
      if ((f == 30 && i >= 100) || (f > 30 && f < 56))
        for (uint64_t& x : line[i].w) x = noise.next();
    }
    link.push_bits(line);
  }
  link.finish();

  // Frames are found by their first word, words of a frame follow in order
  int frame = -1;
  size_t word = 0;
  int next_frame = 0;
  uint64_t matched = 0, unknown = 0, unknown_unflagged = 0, unflagged_wrong = 0, protected_after = 0;
  uint64_t tail_unflagged_wrong = 0;
  for (const ClientOut& g : link.got) {
    if (g.user & kUserFrameStart) {
      frame = -1;
      word = 0;
      for (int f = next_frame; f < static_cast<int>(link.sent.size()); ++f) {
        Word diff = link.sent[f][0];
        diff ^= g.data;
        if (diff.popcount() < 40) {
          frame = f;
          next_frame = f + 1;
          break;
        }
      }
    }
    const bool flagged = g.user & (kUserUnprotected | kUserUncorrectable);
    if (frame < 0 || word >= link.sent[frame].size()) {
      ++unknown;
      unknown_unflagged += !flagged;
      continue;
    }
    Word diff = link.sent[frame][word];
    diff ^= g.data;
    ++matched;
    // The line stops after the last frame, which cuts the decoding of the last
    // complete blocks short; their words are counted apart, and flagged too
    if (frame >= 124)
      tail_unflagged_wrong += diff.popcount() && !flagged;
    else
      unflagged_wrong += diff.popcount() && !flagged;
    protected_after += frame >= 56 && !(g.user & kUserUnprotected);
    ++word;
  }
  const Counters k = link.rx.counters();
  check(k.flushes >= 2 && k.oof_events == 1 && matched > 60 * kPayloadWords && unflagged_wrong == 0 &&
            tail_unflagged_wrong == 0 && unknown_unflagged == 0 && protected_after > 0,
        "loss of frame with a half-decoded window: " + std::to_string(matched) + " words matched, " +
            std::to_string(unflagged_wrong) + " unflagged wrong, " + std::to_string(unknown) + " noise words (" +
            std::to_string(unknown_unflagged) + " unflagged), " + std::to_string(protected_after) +
            " protected after the relock, flushes " + std::to_string(k.flushes) + "; " +
            std::to_string(tail_unflagged_wrong) + " unflagged wrong in the last six frames");
}

void test_link_stop_and_overflow() {
  // The line stops for 20,000 cycles in the middle of frame 12
  RxConfig rc = staircase_config();
  Link link(rc, "stop");
  for (int f = 0; f < 30; ++f) {
    std::vector<Word> payload(kPayloadWords);
    for (Word& w : payload)
      for (uint64_t& x : w.w) x = link.data.next();
    link.sent.push_back(payload);
    const FrameWords line = link.tx.build_frame(payload, Mode::kStaircase);
    for (int i = 0; i < kFrameWords; ++i) {
      if (f == 12 && i == 100) {
        const uint64_t resume = link.cycle + 20000;
        while (link.cycle < resume) link.rx.advance(link.cycle++);
        ClientOut c;
        while (link.rx.pop(c)) link.got.push_back(c);
      }
      link.push_word(line[i]);
    }
  }
  link.finish();
  const Delivery d = compare(link);
  bool latency_ok = true;
  for (const ClientOut& c : link.got) latency_ok &= c.cycle > 0;
  check(d.bit_errors == 0 && d.order_ok && d.cycles_ok && latency_ok && d.frames >= 26,
        "line stopped for 20,000 cycles mid-frame: " + describe(d));

  // The block in mid-arrival at the stop (block 6, frame 11 slot 244 to frame 13 slot
  // 241) starts to leave before it is complete, so every word of it is flagged, also
  // after the stop. Blocks 4 and 5 take their row flags during the stop, so they lose
  // their protection. Block 7 is decoded but pairs with block 6, so it is flagged too,
  // and at BER 0 it freezes clean and block 8 is protected again. After the lock,
  // block 2 is the first whole block and block 4 the first protected one.
  auto block_of = [](int frame, int byte) {
    const int row = byte / (kInfoBytes - kOhBytes);
    const int slot = (8 * (kOhBytes + byte % (kInfoBytes - kOhBytes))) / kSlotInfoBits;
    return (kSlotsPerFrame * frame + kSlotsPerRow * row + slot) / kBlockSize;
  };
  int frame = d.first_frame - 1, word = 0;
  int in_stopped = 0, stopped_flagged = 0, around = 0, around_flagged = 0, next = 0, next_flagged = 0;
  for (const ClientOut& g : link.got) {
    if (g.user & kUserFrameStart) {
      ++frame;
      word = 0;
    }
    const int low = block_of(frame, kWordBytes * word);
    const int high = block_of(frame, kWordBytes * word + kWordBytes - 1);
    const bool flagged = (g.user & kUserUnprotected) != 0;
    if (low <= 6 && high >= 4) {
      ++in_stopped;
      stopped_flagged += flagged;
    } else if (low <= 7 && high >= 7) {
      ++next;
      next_flagged += flagged;
    } else if (low >= 8 && high <= 9) {
      ++around;
      around_flagged += flagged;
    }
    ++word;
  }
  check(in_stopped > 1200 && stopped_flagged == in_stopped && next > 400 && next_flagged == next && around > 600 &&
            around_flagged == 0,
        "line stop: blocks 4 to 6 and the block after them are flagged whole (" +
            std::to_string(stopped_flagged) + " of " + std::to_string(in_stopped) + ", " +
            std::to_string(next_flagged) + " of " + std::to_string(next) + "), blocks 8 and 9 are not (" +
            std::to_string(around_flagged) + " of " + std::to_string(around) + ")");

  // L above the memory at one word a cycle: words leave early, flagged
  RxConfig rl = staircase_config();
  rl.latency = 3000;
  Link over(rl, "overflow");
  for (int f = 0; f < 24; ++f) over.send(kPayloadWords, Mode::kStaircase);
  const uint64_t stream_end = over.cycle - 1;
  over.finish();
  const Delivery o = compare(over);
  const Counters k = over.rx.counters();
  // every word that leaves while the line still runs is pushed out early
  int during = 0, unflagged = 0;
  for (const ClientOut& c : over.got)
    if (c.cycle <= stream_end) {
      ++during;
      unflagged += !(c.user & kUserUnprotected);
    }
  const uint64_t aligned_words = 23 * kFrameWords;  // from the confirming frame on
  check(k.early_departures == aligned_words - 2560 && during > 0 && unflagged == 0 && o.bit_errors == 0 && o.cycles_ok,
        "L = 3000 at one word a cycle: early departures " + std::to_string(k.early_departures) + ", words out " +
            std::to_string(during) + " during the stream, " + std::to_string(unflagged) + " not flagged");
}


// Payload word 10 of every frame carries, on the line, the FAS and a byte that
// counts like the MFAS. The receiver starts after the true FAS of frame 0, so it
// takes the image first. Its frames do not decode, so it leaves the image after
// four failed blocks, finds the true FAS and holds it to the end.
void test_link_fas_image() {
  constexpr int kImageWord = 10;
  constexpr int kImageByte = kOhBytes + kImageWord * kWordBytes;
  const uint8_t fas[6] = {0xF6, 0xF6, 0xF6, 0x28, 0x28, 0x28};
  const std::vector<uint8_t>& key = scrambler_keystream_bytes();
  Link link(staircase_config(), "fas image");
  int image_frames = 0;
  int true_from = -1;
  for (int f = 0; f < 60; ++f) {
    std::vector<Word> payload(kPayloadWords);
    for (Word& w : payload)
      for (uint64_t& x : w.w) x = link.data.next();
    for (int i = 0; i < 6; ++i) payload[kImageWord].set_byte(i, key[kImageByte + i] ^ fas[i]);
    payload[kImageWord].set_byte(6, key[kImageByte + 6] ^ key[6] ^ static_cast<uint8_t>((f + 37) % kMfFrames));
    link.sent.push_back(payload);
    const FrameWords line = link.tx.build_frame(payload, Mode::kStaircase);
    for (int i = f == 0 ? 2 : 0; i < kFrameWords; ++i) link.push_word(line[i]);
    const RxStatus st = link.rx.status();
    if (st.in_frame && st.mf_locked && st.bit_offset == 128) image_frames = f;
    if (st.in_frame && st.mf_locked && st.bit_offset == 0 && true_from < 0) true_from = f;
  }
  link.finish();
  const Counters k = link.rx.counters();
  const RxStatus st = link.rx.status();
  int far_end = 0;
  for (const ClientOut& c : link.got)
    for (const auto& frame : link.sent)
      if (std::find(frame.begin(), frame.end(), c.data) != frame.end()) {
        ++far_end;
        break;
      }
  check(image_frames > 0 && true_from > image_frames && true_from <= 30 && st.in_frame && st.mf_locked &&
            st.bit_offset == 0 && k.decode_exits == 1 && k.decode_unsure == 0 && k.oof_events == 1 &&
            k.flushes == 2 && far_end > 25 * kPayloadWords,
        "FAS image in the payload: locked on it up to frame " + std::to_string(image_frames) +
            ", on the true FAS from frame " + std::to_string(true_from) + ", " + std::to_string(k.decode_failures) +
            " failed and " + std::to_string(k.decode_passes) + " passed results, exits " +
            std::to_string(k.decode_exits) + ", unsure " + std::to_string(k.decode_unsure) + ", OOF " +
            std::to_string(k.oof_events) + ", flushes " + std::to_string(k.flushes) + ", " +
            std::to_string(far_end) + " client words of the far end");
}

// The same image with a constant byte in place of the MFAS never locks the multiframe,
// so nothing is decoded and the failure count never moves. The watchdog leaves the
// image at its limit-th word 0 after the confirming FAS. The limit is cut from 1,024
// to 40 here to keep the run short.
void test_link_fas_image_watchdog() {
  constexpr int kImageWord = 10;
  constexpr int kImageByte = kOhBytes + kImageWord * kWordBytes;
  constexpr int kLimit = 40;
  const uint8_t fas[6] = {0xF6, 0xF6, 0xF6, 0x28, 0x28, 0x28};
  const std::vector<uint8_t>& key = scrambler_keystream_bytes();
  RxConfig rc = staircase_config();
  rc.watchdog_frames = kLimit;
  Link link(rc, "fas image watchdog");
  int last_on_image = -1;
  int true_from = -1;
  for (int f = 0; f < kLimit + 30; ++f) {
    std::vector<Word> payload(kPayloadWords);
    for (Word& w : payload)
      for (uint64_t& x : w.w) x = link.data.next();
    for (int i = 0; i < 6; ++i) payload[kImageWord].set_byte(i, key[kImageByte + i] ^ fas[i]);
    payload[kImageWord].set_byte(6, key[kImageByte + 6] ^ key[6] ^ 0x5A);
    link.sent.push_back(payload);
    const FrameWords line = link.tx.build_frame(payload, Mode::kStaircase);
    for (int i = f == 0 ? 2 : 0; i < kFrameWords; ++i) link.push_word(line[i]);
    const RxStatus st = link.rx.status();
    if (st.in_frame && st.bit_offset == 128) last_on_image = f;
    if (st.in_frame && st.mf_locked && st.bit_offset == 0 && true_from < 0) true_from = f;
  }
  link.finish();
  const Counters k = link.rx.counters();
  const RxStatus st = link.rx.status();
  // Image confirmed in frame 1, its word 0s counted from frame 2, the limit-th in frame
  // kLimit + 1. The true FAS is a candidate in the next frame, confirms in the one
  // after, and that frame and the next lock the multiframe.
  check(last_on_image == kLimit && true_from == kLimit + 4 && st.in_frame && st.mf_locked && st.bit_offset == 0 &&
            k.watchdog_exits == 1 && k.decode_exits == 0 && k.decode_passes + k.decode_failures > 0 &&
            k.oof_events == 1 && k.decode_unsure == 0,
        "FAS image with a constant MFAS byte: in frame on it up to frame " + std::to_string(last_on_image) +
            ", locked on the true FAS from frame " + std::to_string(true_from) + ", watchdog exits " +
            std::to_string(k.watchdog_exits) + ", decode exits " + std::to_string(k.decode_exits) + ", OOF " +
            std::to_string(k.oof_events) + ", unsure " + std::to_string(k.decode_unsure));

  // A pass sets the count back: the true frames at the same limit never leave
  Link clean(rc, "watchdog clean");
  for (int f = 0; f < kLimit * 3; ++f) clean.send(kPayloadWords, Mode::kStaircase);
  clean.finish();
  const Counters c = clean.rx.counters();
  check(c.watchdog_exits == 0 && c.oof_events == 0 && c.decode_passes > 10,
        "watchdog at 40 frames on true frames: " + std::to_string(c.decode_passes) + " passes, " +
            std::to_string(c.watchdog_exits) + " watchdog exits");
}

// The line is held for 2,100 cycles from the middle of every other block, so those
// blocks are not decoded, and the decoded blocks between them give no result. They
// still set the watchdog back, so a limit of 20 frames, which the stretch without a
// pass exceeds twice over, does not leave the position either.
void test_link_held_line(int watchdog_frames) {
  RxConfig rc = staircase_config();
  rc.watchdog_frames = watchdog_frames;
  Link link(rc, "held line");
  link.ber = 4.5e-3;
  // Line word of the middle of each held block
  std::set<uint64_t> hold_words;
  for (int64_t block = 10; block <= 36; block += 2) {
    const int64_t slot = static_cast<int64_t>(kBlockSize) * block + kBlockSize / 2;
    const int64_t frame = slot / kSlotsPerFrame;
    hold_words.insert((static_cast<uint64_t>(frame) * kFrameWords * kWordBits +
                       slot_bit_position(static_cast<int>(slot % kSlotsPerFrame), 0)) / kWordBits);
  }
  uint64_t hold_until = 0;
  link.valid = [&](uint64_t cycle) {
    if (hold_words.count(link.arrivals.size()) && hold_until == 0) hold_until = cycle + 2100;
    if (cycle < hold_until) return false;
    if (hold_until) {
      hold_words.erase(link.arrivals.size());
      hold_until = 0;
    }
    return true;
  };
  for (int f = 0; f < 84; ++f) link.send(kPayloadWords, Mode::kStaircase);
  link.finish();
  const Counters k = link.rx.counters();
  check(hold_words.empty() && k.decode_no_result >= 13 && k.oof_events == 0 && k.watchdog_exits == 0,
        "line held inside every other block, watchdog at " + std::to_string(watchdog_frames) + " frames: " +
            std::to_string(k.decode_no_result) + " decoded blocks without a result, " +
            std::to_string(k.decode_failures) + " failures, OOF " + std::to_string(k.oof_events) +
            ", watchdog exits " + std::to_string(k.watchdog_exits));
}

// A receiver forced to RS on a staircase stream finds every codeword uncorrectable, so
// every frame fails. It leaves the position after four, finds the same FAS again with no
// flush, and goes on so. The 600 cycles in which an RS result may be counted span
// several frame starts, so the model cannot place these exits exactly.
void test_link_rs_undecodable() {
  RxConfig rc = staircase_config();
  rc.forced_mode = Mode::kRs;
  Link link(rc, "rs undecodable");
  for (int f = 0; f < 40; ++f) link.send(kPayloadWords, Mode::kStaircase);
  link.finish();
  const Counters k = link.rx.counters();
  const RxStatus st = link.rx.status();
  check(k.decode_exits >= 3 && k.oof_events == k.decode_exits && k.flushes == 1 && k.decode_passes == 0 &&
            k.decode_failures >= 12 && k.decode_unsure > 0 && st.bit_offset == 0,
        "RS decoding of a staircase stream: " + std::to_string(k.decode_failures) + " failed and " +
            std::to_string(k.decode_passes) + " passed frames, exits " + std::to_string(k.decode_exits) +
            ", OOF " + std::to_string(k.oof_events) + ", flushes " + std::to_string(k.flushes) + ", unsure " +
            std::to_string(k.decode_unsure));
}

// The same stream with the failure count out of reach: every frame fails, with all
// four rows decoded, and so sets the watchdog back, which at 20 frames never leaves
void test_link_rs_failures_watchdog() {
  RxConfig rc = staircase_config();
  rc.forced_mode = Mode::kRs;
  rc.fail_limit = 1000;
  rc.watchdog_frames = 20;
  Link link(rc, "rs undecodable");
  for (int f = 0; f < 60; ++f) link.send(kPayloadWords, Mode::kStaircase);
  link.finish();
  const Counters k = link.rx.counters();
  check(k.decode_failures >= 50 && k.decode_passes == 0 && k.watchdog_exits == 0 && k.oof_events == 0,
        "RS decoding of a staircase stream, watchdog at 20 frames: " + std::to_string(k.decode_failures) +
            " failed frames, watchdog exits " + std::to_string(k.watchdog_exits) + ", OOF " +
            std::to_string(k.oof_events));
}

void test_link_fas_loss() {
  // The FAS is damaged in frames 20 to 44; the position never changes
  RxConfig rc = staircase_config();
  Link link(rc, "fas loss");
  bool oof_seen = false;
  bool lof_before = true;  // set from reset
  int lof_raised_at = -1;
  int lof_cleared_at = -1;
  for (int f = 0; f < 70; ++f) {
    std::vector<Word> payload(kPayloadWords);
    for (Word& w : payload)
      for (uint64_t& x : w.w) x = link.data.next();
    link.sent.push_back(payload);
    FrameWords line = link.tx.build_frame(payload, Mode::kStaircase);
    if (f >= 20 && f < 45) line[0].w[0] ^= 0xFFull;  // 8 bit errors in the FAS
    link.push_bits(line);
    const RxStatus st = link.rx.status();
    oof_seen |= !st.in_frame;
    if (st.lof && !lof_before && lof_raised_at < 0) lof_raised_at = f;
    if (!st.lof && lof_before && lof_cleared_at < 0) lof_cleared_at = f;
    lof_before = st.lof;
  }
  link.finish();
  const Counters k = link.rx.counters();
  const RxStatus st = link.rx.status();
  const Delivery d = compare(link);
  // LOF from reset clears with the FAS of frame 17, which ends the 16th frame in frame. OOF
  // comes at the fifth bad FAS (frame 24), LOF 16 frame times later (frame 40).
  check(lof_cleared_at == 17 && oof_seen && k.oof_events == 1 && k.flushes == 1 && lof_raised_at == 40 &&
            st.in_frame && !st.lof && d.bit_errors == 0 && d.frames >= 66,
        "FAS lost for 25 frames: LOF from reset clear at frame " + std::to_string(lof_cleared_at) + ", OOF, LOF at frame " +
            std::to_string(lof_raised_at) + ", same position kept (" +
            describe(d) + ")");
}

void test_link_modes() {
  // Staircase to RS and back under traffic, with errors
  RxConfig rc;
  Link link(rc, "modes");
  link.ber = 5e-4;
  const int total = 3 * kMfFrames + 40;
  for (int f = 0; f < total; ++f) {
    // the register goes to RS in frame 100 of multiframe 0 and back in frame 30 of multiframe 2
    const Mode reg = (f >= 100 && f < 2 * kMfFrames + 30) ? Mode::kRs : Mode::kStaircase;
    link.send(kPayloadWords, reg);
  }
  link.finish();
  // The mode is unknown until the vote at the start of multiframe 1, so the
  // first multiframe is delivered undecoded and flagged
  const Delivery first = compare(link, 0, total - kMfFrames + 2);
  check(first.words > 200 * kPayloadWords && first.unprotected == first.words && first.rs == 0,
        "first multiframe, mode unknown: every word flagged unprotected, none in RS mode: " + describe(first));
  const Delivery d = compare(link, 0, 4, kMfFrames + 2);
  // RS is applied from multiframe 2 (announced in 1); back to staircase from multiframe 4, beyond this run
  check(d.bit_errors == 0 && d.rs > 0 && d.order_ok && d.cycles_ok, "mode switch to RS under traffic: " + describe(d));
  check(link.rx.status().mode == Mode::kRs && link.rx.counters().uncorrectable_codewords == 0,
        "receiver follows the majority announcement");

  // RS from reset, then back to staircase: the register changes in frame 260
  // (multiframe 1), staircase is announced in multiframe 2 and applied from
  // frame 765, where the first block pairs with a known-zero block
  Link back(rc, "modes back");
  back.ber = 5e-4;
  const int sent_back = 3 * kMfFrames + 60;
  for (int f = 0; f < sent_back; ++f) back.send(kPayloadWords, f < 260 ? Mode::kRs : Mode::kStaircase);
  back.finish();
  // Until its first vote the receiver decodes nothing and flags every word
  const Delivery first_mf = compare(back, 0, sent_back - kMfFrames + 2, 0);
  check(first_mf.words > 200 * kPayloadWords && first_mf.unprotected == first_mf.words && first_mf.rs == 0,
        "RS stream before the first vote: undecoded and flagged unprotected: " + describe(first_mf));
  // The last 11 frames lose their protection to the final line stop
  const Delivery all_after = compare(back, 0, 11, kMfFrames + 5);
  check(back.rx.status().mode == Mode::kStaircase && all_after.bit_errors == 0 && all_after.flagged == 0 &&
            all_after.unprotected == 0 && all_after.rs > 0 && all_after.rs < all_after.words,
        "RS to staircase under traffic, chain start protected: " + describe(all_after));
}

}  // namespace

// Lines with stall rows in block 8, so that it never freezes clean, and neither
// does block 9, whose row set holds their columns. Before line word `hold_word`
// the line is held idle up to the arrival of `from_word` plus `offset`, and from
// then on `valid_after` gives the valid cycles.
struct HeldLine {
  RxConfig rc = staircase_config();
  std::string seed = "line stop";
  int frames = 40;
  std::function<bool(uint64_t)> valid = [](uint64_t) { return true; };
  std::function<bool(uint64_t)> valid_after;
  int hold_word = -1;
  int from_word = 0;
  uint64_t offset = 0;
};

struct GapRun {
  std::vector<ClientOut> got;
  std::vector<uint64_t> arrivals;
  Counters counters;
  int first_frame = -1;
};

constexpr int kGapBlock = 8;

// First line word of a block, and the word that completes it, at bit offset 0 from frame 0
int block_first_word(int64_t block) {
  const int64_t u = block * kBlockSize;
  return static_cast<int>((u / kSlotsPerFrame) * kFrameWords +
                          slot_bit_position(static_cast<int>(u % kSlotsPerFrame), 0) / kWordBits);
}

int block_last_word(int64_t block) {
  const int64_t u = block * kBlockSize + kBlockSize - 1;
  return static_cast<int>((u / kSlotsPerFrame) * kFrameWords +
                          slot_bit_position(static_cast<int>(u % kSlotsPerFrame), kBlockSize - 1) / kWordBits);
}

// Block of a payload byte of a frame
int64_t payload_block(int frame, int byte) {
  const int row = byte / (kInfoBytes - kOhBytes);
  const int slot = (8 * (kOhBytes + byte % (kInfoBytes - kOhBytes))) / kSlotInfoBits;
  return static_cast<int64_t>(kSlotsPerFrame * frame + kSlotsPerRow * row + slot) / kBlockSize;
}

GapRun run_held(const HeldLine& h) {
  Link link(h.rc, h.seed);
  bool held = false;
  uint64_t resume = 0;
  link.valid = [&](uint64_t c) {
    if (!held) return h.valid(c);
    return c == resume || (c > resume && (h.valid_after ? h.valid_after(c) : h.valid(c)));
  };
  for (int f = 0; f < h.frames; ++f) {
    std::vector<Word> payload(kPayloadWords);
    for (Word& w : payload)
      for (uint64_t& x : w.w) x = link.data.next();
    link.sent.push_back(payload);
    FrameWords line = link.tx.build_frame(payload, Mode::kStaircase);
    for (int r : {20, 30, 40, 50})
      for (int c : {100, 150, 200, 250}) {
        const int u = kGapBlock * kBlockSize + r;
        if (u / kSlotsPerFrame != f) continue;
        const int n = slot_bit_position(u % kSlotsPerFrame, c);
        line[n / kWordBits].flip_bit(n % kWordBits);
      }
    for (int i = 0; i < kFrameWords; ++i) {
      if (f * kFrameWords + i == h.hold_word) {
        resume = link.arrivals[h.from_word] + h.offset;
        held = true;
        while (link.cycle < resume) link.rx.advance(link.cycle++);
      }
      link.push_word(line[i]);
    }
  }
  link.finish();
  GapRun run;
  run.got = link.got;
  run.arrivals = link.arrivals;
  run.counters = link.rx.counters();
  run.first_frame = compare(link).first_frame;
  return run;
}

uint64_t block_arrival(const GapRun& run, int64_t block) {
  const size_t w = static_cast<size_t>(block_first_word(block));
  return w < run.arrivals.size() ? run.arrivals[w] : UINT64_MAX;
}

// Blocks that the gap reaches between the arrival of their first word and the
// taking of their row flags, F_LEAD cycles before that word leaves
std::set<int64_t> blocks_stopped(const GapRun& run, const RxConfig& rc) {
  std::set<int64_t> hit;
  uint64_t stop_begin = 0, stop_end = 0;
  for (size_t i = 1; i < run.arrivals.size(); ++i) {
    if (run.arrivals[i] - run.arrivals[i - 1] - 1 < static_cast<uint64_t>(rc.t_stop)) continue;
    stop_begin = run.arrivals[i - 1] + rc.t_stop;
    stop_end = run.arrivals[i];
  }
  if (stop_end == 0) return hit;
  for (int64_t j = 1; block_arrival(run, j + 5) != UINT64_MAX; ++j) {
    const uint64_t first = block_arrival(run, j);
    const uint64_t taken = first + rc.latency - rc.f_lead;
    if (first < stop_end && taken >= stop_begin) hit.insert(j);
  }
  return hit;
}

// Blocks that miss one of their four live periods: B_j completes after s + C_WAIT
// of the period that B_(j+1) starts, or its first word departs before s + T_SCHED
// of the period that B_(j+4) starts, so that it is frozen there. The runs leave
// no word of these blocks early.
std::set<int64_t> blocks_short(const GapRun& run, const RxConfig& rc) {
  std::set<int64_t> short_blocks;
  for (int64_t j = 1; block_arrival(run, j + 5) != UINT64_MAX; ++j) {
    const uint64_t complete = run.arrivals[static_cast<size_t>(block_last_word(j))];
    const bool late = complete > block_arrival(run, j + 1) + static_cast<uint64_t>(rc.c_wait);
    const bool frozen = block_arrival(run, j) + rc.latency < block_arrival(run, j + 4) + static_cast<uint64_t>(rc.t_sched);
    if (late || frozen) short_blocks.insert(j);
  }
  return short_blocks;
}

// Protection from block `first` on, when block first - 1 is settled and the blocks
// of `lost` lose theirs. Only the stall block and the one after it never freeze
// clean. Returns the blocks that are not protected.
std::set<int64_t> unprotected_chain(const std::set<int64_t>& lost, int64_t first, int64_t last) {
  std::set<int64_t> out;
  bool settled = true;
  for (int64_t j = first; j <= last; ++j) {
    const bool is_protected = settled && !lost.count(j);
    if (!is_protected) out.insert(j);
    settled = is_protected || (j != kGapBlock && j != kGapBlock + 1);
  }
  return out;
}

// A run against its reference, word by word. Words that touch a block of
// `unprotected` must carry the unprotected flag and no row flag, the other words
// the reference's flags, and every word the reference's data.
struct FlagCompare {
  bool same_length = false;
  uint64_t data_differ = 0;
  uint64_t flags_differ = 0;
  uint64_t touched = 0;
  uint64_t uncorrectable = 0;
  std::string first_differ;
};

FlagCompare compare_flags(const GapRun& run, const GapRun& reference, const std::set<int64_t>& unprotected) {
  FlagCompare out;
  out.same_length = run.got.size() == reference.got.size() && run.first_frame == reference.first_frame;
  int frame = reference.first_frame - 1, word = 0;
  for (size_t i = 0; out.same_length && i < run.got.size(); ++i) {
    const ClientOut& g = run.got[i];
    const ClientOut& e = reference.got[i];
    if (g.user & kUserFrameStart) {
      ++frame;
      word = 0;
    }
    const int64_t low = payload_block(frame, kWordBytes * word);
    const int64_t high = payload_block(frame, kWordBytes * word + kWordBytes - 1);
    bool touched = false;
    for (int64_t j = low; j <= high; ++j) touched |= unprotected.count(j) != 0;
    const uint8_t expected = touched ? static_cast<uint8_t>((e.user & ~kUserUncorrectable) | kUserUnprotected) : e.user;
    out.data_differ += g.data != e.data;
    if (g.user != expected) {
      if (!out.flags_differ)
        out.first_differ = ", first at frame " + std::to_string(frame) + " word " + std::to_string(word) + " tuser " +
                           std::to_string(g.user) + " expected " + std::to_string(expected);
      ++out.flags_differ;
    }
    out.touched += touched;
    out.uncorrectable += (g.user & kUserUncorrectable) != 0;
    ++word;
  }
  return out;
}

// Words of blocks `first` to `last` alone, and how many of them are unprotected
std::pair<uint64_t, uint64_t> words_of_blocks(const GapRun& run, int64_t first, int64_t last) {
  uint64_t words = 0, unprotected = 0;
  int frame = run.first_frame - 1, word = 0;
  for (const ClientOut& g : run.got) {
    if (g.user & kUserFrameStart) {
      ++frame;
      word = 0;
    }
    if (payload_block(frame, kWordBytes * word) >= first && payload_block(frame, kWordBytes * word + kWordBytes - 1) <= last) {
      ++words;
      unprotected += (g.user & kUserUnprotected) != 0;
    }
    ++word;
  }
  return {words, unprotected};
}

std::string block_list(const std::set<int64_t>& blocks) {
  std::string s;
  for (int64_t j : blocks) s += " " + std::to_string(j);
  return s.empty() ? " none" : s;
}

// Rows of blocks 8 and 9 in UNCORR_ROWS: four each, when protected
uint64_t stall_rows(const std::set<int64_t>& unprotected) {
  return 4 * (!unprotected.count(kGapBlock) + !unprotected.count(kGapBlock + 1));
}

// At L = 2,900 a block that keeps its four periods freezes at the start of the
// period of the block five after it, some 350 cycles before its row flags are
// taken. The line runs at one word a cycle up to word 10 of block 13, so that
// block 8 keeps its four periods, and is held there. After the hold it carries
// seven words in eight, so that no word of the blocks from 8 on leaves early (the
// words before leave early, flagged). A stop that begins after the freeze of block
// 8 takes its protection and row flags, but its stall rows were counted at the
// freeze and stay in UNCORR_ROWS.
struct FreezeStop {
  RxConfig rc;
  GapRun run;
  uint64_t freeze = 0;
  uint64_t flags_taken = 0;
  uint64_t stop_begin = 0;
  bool four_periods = false;
  bool not_early = false;
};

FreezeStop run_freeze_stop(int idle_cycles) {
  HeldLine h;
  h.rc.latency = 2900;
  h.seed = "freeze then stop";
  h.frames = 50;
  h.valid_after = [](uint64_t c) { return c % 8 != 7; };
  h.hold_word = block_first_word(kGapBlock + 5) + 10;
  h.from_word = h.hold_word - 1;
  h.offset = static_cast<uint64_t>(idle_cycles) + 1;
  FreezeStop fs;
  fs.rc = h.rc;
  fs.run = run_held(h);
  const std::vector<uint64_t>& a = fs.run.arrivals;
  const uint64_t first = a[block_first_word(kGapBlock)];
  fs.freeze = a[block_first_word(kGapBlock + 5)];
  fs.flags_taken = first + h.rc.latency - h.rc.f_lead;
  fs.stop_begin = a[h.from_word] + h.rc.t_stop;
  fs.four_periods = a[block_first_word(kGapBlock + 4)] + h.rc.t_sched <= first + h.rc.latency;
  fs.not_early = a[block_first_word(kGapBlock) + 2560] >= first + h.rc.latency;
  return fs;
}

void test_link_freeze_then_stop() {
  const FreezeStop reference = run_freeze_stop(0);
  const FreezeStop fs = run_freeze_stop(400);
  const RxConfig& rc = fs.rc;
  const std::set<int64_t> stopped = blocks_stopped(fs.run, rc);
  std::set<int64_t> lost = stopped;
  for (int64_t j : blocks_short(fs.run, rc)) lost.insert(j);
  // Blocks 8 to 13 lose their protection to the stop, which comes while block 13
  // arrives. Block 13 freezes clean, so block 14 is protected again.
  const auto [stopped_words, stopped_unprotected] = words_of_blocks(fs.run, kGapBlock, kGapBlock + 5);
  const auto [after_words, after_unprotected] = words_of_blocks(fs.run, kGapBlock + 6, kGapBlock + 10);
  uint64_t uncorrectable = 0;
  for (const ClientOut& g : fs.run.got) uncorrectable += (g.user & kUserUncorrectable) != 0;
  const bool timing = fs.four_periods && fs.not_early && fs.freeze < fs.stop_begin && fs.stop_begin <= fs.flags_taken;
  check(timing && !lost.count(kGapBlock - 1) && stopped.count(kGapBlock) && stopped.count(kGapBlock + 5) &&
            !lost.count(kGapBlock + 6) && reference.run.counters.uncorrectable_rows == 8 &&
            fs.run.counters.uncorrectable_rows == 4 && stopped_words > 2800 && stopped_unprotected == stopped_words &&
            after_words > 2000 && after_unprotected == 0 && uncorrectable == 0,
        "stop between a period-start freeze and the row flags: freeze " + std::to_string(fs.freeze) + ", stop " +
            std::to_string(fs.stop_begin) + ", flags " + std::to_string(fs.flags_taken) + ", four periods " +
            std::to_string(fs.four_periods) + ", not early " + std::to_string(fs.not_early) + "; blocks stopped" +
            block_list(stopped) + "; rows counted " + std::to_string(fs.run.counters.uncorrectable_rows) +
            " (running line " + std::to_string(reference.run.counters.uncorrectable_rows) + "); blocks 8 to 13: " +
            std::to_string(stopped_unprotected) + " of " + std::to_string(stopped_words) +
            " words unprotected; blocks 14 to 18: " + std::to_string(after_unprotected) + " of " +
            std::to_string(after_words) + "; " + std::to_string(uncorrectable) + " words flagged uncorrectable");
}

void test_link_line_stop() {
  const RxConfig rc = staircase_config();
  const GapRun reference = run_held(HeldLine{});

  // Blocks 8 and 9 carry the stall rows, and with the line running all are protected
  uint64_t ref_uncorrectable = 0;
  for (const ClientOut& c : reference.got) ref_uncorrectable += (c.user & kUserUncorrectable) != 0;
  check(reference.counters.uncorrectable_rows == 8 && ref_uncorrectable > 0 && reference.first_frame >= 0 &&
            blocks_short(reference, rc).empty(),
        "line stop reference: " + std::to_string(reference.counters.uncorrectable_rows) + " rows counted, " +
            std::to_string(ref_uncorrectable) + " words flagged uncorrectable, blocks short of four periods" +
            block_list(blocks_short(reference, rc)));

  // The idle cycles also stretch the four periods of blocks 5 to 8 past L - T_SCHED
  for (int idle : {rc.t_stop - 1, rc.t_stop, 400}) {
    HeldLine h;
    h.hold_word = block_first_word(kGapBlock) + 101;
    h.from_word = h.hold_word - 1;
    h.offset = static_cast<uint64_t>(idle) + 1;
    const GapRun run = run_held(h);
    const std::set<int64_t> hit = blocks_stopped(run, rc);
    const std::set<int64_t> short_blocks = blocks_short(run, rc);
    std::set<int64_t> lost = hit;
    lost.insert(short_blocks.begin(), short_blocks.end());
    // Block 8 cannot settle, block 9 follows it and has the stall columns, so block
    // 10 is the first that freezes clean and block 11 the first protected one
    const std::set<int64_t> unprotected = unprotected_chain(lost, kGapBlock - 5, kGapBlock + 6);
    const FlagCompare cmp = compare_flags(run, reference, unprotected);
    const auto [after, after_unprotected] = words_of_blocks(run, kGapBlock + 3, kGapBlock + 6);
    const bool stopped = idle >= rc.t_stop;
    const bool hit_ok = stopped ? hit.size() >= 4 && hit.count(kGapBlock) : hit.empty();
    const bool short_ok = short_blocks == std::set<int64_t>{kGapBlock - 3, kGapBlock - 2, kGapBlock - 1, kGapBlock};
    check(cmp.same_length && hit_ok && short_ok && !lost.count(kGapBlock - 6) && cmp.data_differ == 0 &&
              cmp.flags_differ == 0 && run.counters.uncorrectable_rows == stall_rows(unprotected) &&
              cmp.uncorrectable == 0 && cmp.touched > 2000 && after > 1000 && after_unprotected == 0,
          "line idle for " + std::to_string(idle) + " cycles in block 8: blocks stopped" + block_list(hit) +
              ", short of four periods" + block_list(short_blocks) + ", " + std::to_string(cmp.touched) +
              " words expected unprotected, " + std::to_string(cmp.flags_differ) + " flags and " +
              std::to_string(cmp.data_differ) + " data differ from the expectation" + cmp.first_differ +
              ", rows counted " + std::to_string(run.counters.uncorrectable_rows) + ", " +
              std::to_string(after_unprotected) + " of " + std::to_string(after) +
              " words of blocks 11 to 14 unprotected");
  }
}

// Short decoding. A block that completes after s + C_WAIT of the period in which
// it is newest, or whose fourth period starts too late, is not protected. With
// the stall rows of block 8 the chain then waits for block 10 to freeze clean.
void test_link_short_decoding() {
  // At three valid words in four and L = 3,350 four periods leave about 140
  // cycles to spare, so a late block 8 costs only its own set
  HeldLine slow;
  slow.rc.latency = 3350;
  slow.seed = "short decoding";
  slow.valid = [](uint64_t c) { return c % 4 != 3; };
  const GapRun slow_reference = run_held(slow);
  const int complete_word = block_last_word(kGapBlock);
  const int next_start = block_first_word(kGapBlock + 1);
  check(complete_word > next_start && blocks_short(slow_reference, slow.rc).empty() &&
            slow_reference.counters.uncorrectable_rows == 8,
        "short decoding reference: block 8 completes at line word " + std::to_string(complete_word) +
            ", after the first word of block 9 (" + std::to_string(next_start) + "), blocks short" +
            block_list(blocks_short(slow_reference, slow.rc)) + ", rows counted " +
            std::to_string(slow_reference.counters.uncorrectable_rows));

  struct Case {
    std::string name;
    HeldLine line;
    const GapRun* reference;
    std::set<int64_t> expect_short;
    uint64_t complete_at = 0;  // cycles after the start of block 9, or 0 to leave it free
  };
  std::vector<Case> cases;
  for (int late : {slow.rc.c_wait, slow.rc.c_wait + 2}) {
    Case c{"block 8 complete at s + " + std::to_string(late), slow, &slow_reference, {}};
    c.line.hold_word = complete_word;
    c.line.from_word = next_start;
    c.line.offset = static_cast<uint64_t>(late);
    c.complete_at = static_cast<uint64_t>(late);
    if (late > slow.rc.c_wait) c.expect_short = {kGapBlock};
    cases.push_back(c);
  }

  // At one word a cycle and the default L, 100 idle cycles while block 11 arrives
  // start the period of block 12 too late for blocks 8 to 11
  const GapRun full_reference = run_held(HeldLine{});
  {
    Case c{"100 idle cycles in block 11", HeldLine{}, &full_reference,
           {kGapBlock, kGapBlock + 1, kGapBlock + 2, kGapBlock + 3}};
    c.line.hold_word = block_first_word(kGapBlock + 3) + 100;
    c.line.from_word = c.line.hold_word - 1;
    c.line.offset = 101;
    cases.push_back(c);
  }

  for (const Case& c : cases) {
    const GapRun run = run_held(c.line);
    const std::set<int64_t> short_blocks = blocks_short(run, c.line.rc);
    const std::set<int64_t> unprotected = unprotected_chain(short_blocks, kGapBlock - 5, kGapBlock + 8);
    const FlagCompare cmp = compare_flags(run, *c.reference, unprotected);
    const int64_t next_protected = unprotected.empty() ? kGapBlock : *unprotected.rbegin() + 1;
    const auto [after, after_unprotected] = words_of_blocks(run, next_protected, next_protected + 2);
    const bool timing = c.complete_at == 0 || run.arrivals[static_cast<size_t>(complete_word)] ==
                                                  block_arrival(run, kGapBlock + 1) + c.complete_at;
    check(timing && cmp.same_length && short_blocks == c.expect_short && blocks_stopped(run, c.line.rc).empty() &&
              cmp.data_differ == 0 && cmp.flags_differ == 0 &&
              run.counters.uncorrectable_rows == stall_rows(unprotected) &&
              (unprotected.empty() || cmp.touched > 1000) && after > 1000 && after_unprotected == 0,
          "short decoding, " + c.name + ": blocks short" + block_list(short_blocks) + ", unprotected" +
              block_list(unprotected) + ", " + std::to_string(cmp.touched) + " words expected unprotected, " +
              std::to_string(cmp.flags_differ) + " flags and " + std::to_string(cmp.data_differ) +
              " data differ from the expectation" + cmp.first_differ + ", rows counted " +
              std::to_string(run.counters.uncorrectable_rows) + ", " + std::to_string(after_unprotected) + " of " +
              std::to_string(after) + " words of blocks " + std::to_string(next_protected) + " to " +
              std::to_string(next_protected + 2) + " unprotected");
  }
}

// ---------------------------------------------------------------------------
// Four-lane line side

void test_lane_markers() {
  TxModel tx;
  bool images = true;
  bool copies = true;
  bool reserved = true;
  for (int f = 0; f < 3; ++f) {
    const FrameWords line = tx.build_frame(std::vector<Word>{}, Mode::kStaircase);
    const FrameWords& plain = tx.last_unscrambled();
    for (int lane = 0; lane < kLineLanes; ++lane) {
      const int row = lane_marker_row(lane);
      // The marker is the first 48 bits of the lane's word at its position
      const Word& word = line[lane_marker_position(lane)];
      uint64_t seen = 0;
      for (int i = 0; i < kMarkerBits; ++i) seen |= uint64_t{word.bit(kLaneBits * lane + i)} << i;
      images &= seen == lane_marker_image(lane);
      const int first = row * kRowBytes;
      if (row == 0) continue;
      copies &= plain[(first + 6) / kWordBytes].byte((first + 6) % kWordBytes) == f;
      for (int b = 7; b < kOhBytes; ++b) reserved &= plain[(first + b) / kWordBytes].byte((first + b) % kWordBytes) == 0;
    }
  }
  check(images, "lane markers: line images at lane words 0, 191, 127 and 63 of lanes 0 to 3");
  check(copies, "lane markers: rows 1 to 3 repeat the MFAS in byte 6");
  check(reserved, "lane markers: bytes 7 to 15 of rows 1 to 3 are 00");
  bool distinct = true;
  for (int a = 0; a < kLineLanes; ++a)
    for (int b = a + 1; b < kLineLanes; ++b) distinct &= lane_marker_image(a) != lane_marker_image(b);
  check(distinct, "lane markers: four distinct line images");
}

// Transmit frames split into lanes with a skew in bits and an order of physical lanes
struct LaneRun {
  std::array<int, kLineLanes> order = {0, 1, 2, 3};
  std::array<uint64_t, kLineLanes> skew = {0, 0, 0, 0};
  int frames = 8;
  bool payload = false;  // random client words, so every line word is unique
  // Called before each transmit word goes into the lanes, with its number
  std::function<void(uint64_t, std::array<std::vector<uint8_t>, kLineLanes>&)> before;
};

struct LaneOutcome {
  bool ever_locked = false;
  uint64_t words = 0;
  uint64_t wrong = 0;        // words out that are not the transmit word they follow
  int64_t first_word = -1;   // transmit word number of the first word out
  DeskewStatus status;
};

LaneOutcome run_lanes(const LaneRun& run) {
  TxModel tx;
  DeskewModel deskew;
  std::vector<Word> sent;
  std::array<std::vector<uint8_t>, kLineLanes> bits;
  Xoshiro256 rng(named_seed("lanes"));
  for (int p = 0; p < kLineLanes; ++p)
    for (uint64_t i = 0; i < run.skew[p]; ++i) bits[p].push_back(rng.next() & 1);
  std::array<size_t, kLineLanes> head = {0, 0, 0, 0};
  LaneOutcome outcome;
  uint64_t cycle = 0;
  int64_t expect = -1;
  for (int f = 0; f < run.frames; ++f) {
    std::vector<Word> client(run.payload ? kPayloadWords : 0);
    for (Word& w : client)
      for (uint64_t& x : w.w) x = rng.next();
    const FrameWords line = tx.build_frame(client, Mode::kStaircase);
    for (const Word& w : line) {
      sent.push_back(w);
      std::array<std::vector<uint8_t>, kLineLanes> quarter;
      for (int p = 0; p < kLineLanes; ++p)
        for (int i = 0; i < kLaneBits; ++i) quarter[p].push_back(w.bit(kLaneBits * run.order[p] + i));
      if (run.before) run.before(sent.size() - 1, quarter);
      for (int p = 0; p < kLineLanes; ++p) bits[p].insert(bits[p].end(), quarter[p].begin(), quarter[p].end());
      Word in;
      uint32_t valid = 0;
      for (int p = 0; p < kLineLanes; ++p) {
        if (bits[p].size() - head[p] < static_cast<size_t>(kLaneBits)) continue;
        valid |= 1u << p;
        for (int i = 0; i < kLaneBits; ++i) in.set_bit(kLaneBits * p + i, bits[p][head[p] + i]);
        head[p] += kLaneBits;
      }
      deskew.push(cycle++, valid, in);
      outcome.ever_locked |= deskew.status().locked;
      Word out;
      while (deskew.pop(out)) {
        // Find the transmit word once, then follow on
        if (expect < 0 || expect >= static_cast<int64_t>(sent.size()) || sent[expect] != out) {
          int64_t found = -1;
          for (int64_t k = static_cast<int64_t>(sent.size()) - 1; k >= 0 && found < 0; --k)
            if (sent[k] == out) found = k;
          if (found < 0 || expect >= 0) ++outcome.wrong;
          expect = found;
          if (outcome.first_word < 0) outcome.first_word = found;
        }
        ++outcome.words;
        if (expect >= 0) ++expect;
      }
    }
  }
  outcome.status = deskew.status();
  return outcome;
}

std::string lane_text(const LaneOutcome& o) {
  const DeskewStatus& s = o.status;
  std::string text = " (locked " + std::to_string(s.locked) + ", words " + std::to_string(o.words) + ", wrong " +
                     std::to_string(o.wrong) + ", first " + std::to_string(o.first_word) + ", skew " +
                     std::to_string(s.skew) + ", lanes";
  for (const LaneState& lane : s.lanes)
    text += " " + std::to_string(lane.logical) + (lane.in_frame ? "" : "*");
  return text + ")";
}

void test_deskew() {
  Xoshiro256 rng(named_seed("deskew"));
  bool ok = true;
  std::string first_bad;
  for (int trial = 0; trial < 6; ++trial) {
    LaneRun run;
    for (int p = kLineLanes - 1; p > 0; --p) std::swap(run.order[p], run.order[rng.below(p + 1)]);
    for (uint64_t& s : run.skew) s = rng.below(64 * kLaneBits + 1);
    run.skew[rng.below(kLineLanes)] = 0;
    const LaneOutcome o = run_lanes(run);
    // The first word out is the one after the last MFAS copy of the frame that agreed
    const bool good = o.status.locked && o.wrong == 0 && o.words > 3 * kFrameWords &&
                      o.first_word % kFrameWords == lane_marker_position(1) + 1;
    if (!good && first_bad.empty()) first_bad = lane_text(o);
    ok &= good;
  }
  check(ok, "deskew: locks at random skews within the limit and orders, words in order" + first_bad);

  LaneRun limit;
  limit.skew = {0, 64 * kLaneBits, 5, 64 * kLaneBits};
  LaneOutcome o = run_lanes(limit);
  check(o.status.locked && o.wrong == 0 && o.status.skew == 64, "deskew: locks at a skew of exactly the limit" + lane_text(o));
  limit.skew = {0, 65 * kLaneBits, 5, 3};
  o = run_lanes(limit);
  check(!o.ever_locked && o.status.skew_errors > 0, "deskew: no lock one lane word past the limit" + lane_text(o));

  LaneRun lag;
  lag.skew = {0, 0, 255 * kLaneBits, 0};
  o = run_lanes(lag);
  check(!o.ever_locked && o.status.mfas_errors > 0, "deskew: no lock with a lane 255 lane words behind" + lane_text(o));
  lag.skew = {0, 0, 200 * kLaneBits, 0};
  lag.frames = 10;
  o = run_lanes(lag);
  check(!o.ever_locked && o.status.mfas_errors > 0, "deskew: no lock with a lane 200 lane words behind" + lane_text(o));

  LaneRun twice;
  twice.order = {0, 1, 2, 2};
  o = run_lanes(twice);
  check(!o.ever_locked && o.status.duplicate, "deskew: no lock with two physical lanes on one logical lane" + lane_text(o));

  for (int bits : {1, -1, 128}) {
    LaneRun slip;
    slip.skew = {7, 300, 0, 1000};
    slip.frames = 16;
    const uint64_t at = 6 * kFrameWords + 40;
    slip.before = [&](uint64_t word, std::array<std::vector<uint8_t>, kLineLanes>& quarter) {
      if (word != at) return;
      if (bits < 0)
        quarter[2].erase(quarter[2].begin());
      else
        quarter[2].insert(quarter[2].begin(), static_cast<size_t>(bits), 1);
    };
    o = run_lanes(slip);
    check(o.status.losses >= 1 && o.status.lost_oof && o.status.locked,
          "deskew: a slip of " + std::to_string(bits) + " bits on one lane loses the lock and locks again" +
              lane_text(o));
  }

  LaneRun noise;
  noise.frames = 10;
  Xoshiro256 noise_rng(named_seed("noise lane"));
  noise.before = [&](uint64_t word, std::array<std::vector<uint8_t>, kLineLanes>& quarter) {
    if (word < 5 * kFrameWords) return;
    for (auto& bit : quarter[1]) bit = noise_rng.next() & 1;
  };
  o = run_lanes(noise);
  check(o.status.losses == 1 && o.status.lost_oof && !o.status.locked && !o.status.lanes[1].in_frame,
        "deskew: a lane replaced by noise loses the lock" + lane_text(o));
}

// Locked, each lane's MFAS copy is compared as its word is read. Five wrong
// copies of one lane drop the lock at the word that carries the fifth, so the
// words of that frame from its start (lane 0) or from word 63 (lane 3) on are
// lost.
void test_deskew_copy_timing() {
  constexpr int kFirstWrong = 5;
  for (int logical : {0, 3}) {
    const int position = lane_marker_position(logical);
    LaneRun run;
    run.frames = 11;
    run.payload = true;
    run.before = [&](uint64_t word, std::array<std::vector<uint8_t>, kLineLanes>& quarter) {
      if (word < static_cast<uint64_t>(kFirstWrong) * kFrameWords || static_cast<int>(word % kFrameWords) != position)
        return;
      quarter[logical][kMarkerBits] ^= 1;
    };
    const LaneOutcome o = run_lanes(run);
    const int64_t last = static_cast<int64_t>(kFirstWrong + 4) * kFrameWords + position - 1;
    const bool locked_first = o.ever_locked && o.first_word >= 0 && o.first_word < kFirstWrong * kFrameWords &&
                              o.first_word % kFrameWords == lane_marker_position(1) + 1;
    // The four wrong copies before the fifth are delivered as they came
    check(locked_first && o.wrong == 4 && o.first_word + static_cast<int64_t>(o.words) - 1 == last &&
              o.status.lost_mfas && !o.status.locked,
          "deskew: the fifth wrong copy of logical lane " + std::to_string(logical) +
              " drops the lock at its own word (last word out " +
              std::to_string(o.first_word + static_cast<int64_t>(o.words) - 1) + ", expected " +
              std::to_string(last) + ")" + lane_text(o));
  }
}

int main() {
  test_fields();
  test_bch_encode(BchCodec::production(), "t=3");
  test_bch_encode(BchCodec::formal(), "t=2");
  test_bch_edges();
  test_bch_decode_patterns(BchCodec::production(), "t=3");
  test_bch_decode_patterns(BchCodec::formal(), "t=2");
  test_bch_exhaustive_formal();
  test_bch_vs_search(BchCodec::production(), "t=3", 20000);
  test_rs();
  test_window();
  test_window_vetoes();
  test_passes_clamp();
  test_veto_cap_stall();
  test_group_skip(BchCodec::production(), "t=3 at 4.5e-3", 12, 4.5e-3, 384);
  test_group_skip(BchCodec::production(), "t=3 at 4.5e-3, G_MAX 60", 12, 4.5e-3, 60);
  test_group_skip(BchCodec::formal(), "t=2 at 2e-2", 60, 2e-2, 384);
  test_scrambler_and_overhead();
  test_tx_mode_shadow();
  test_link_clean();
  test_link_gapped();
  test_link_errors();
  test_link_frame_corr();
  test_link_realign();
  test_link_one_candidate();
  test_link_first_block();
  test_link_lof_half_decoded();
  test_link_fas_loss();
  test_link_fas_image();
  test_link_fas_image_watchdog();
  test_link_held_line(1024);
  test_link_held_line(20);
  test_link_rs_undecodable();
  test_link_rs_failures_watchdog();
  test_link_stop_and_overflow();
  test_link_line_stop();
  test_link_freeze_then_stop();
  test_link_short_decoding();
  test_link_modes();
  test_lane_markers();
  test_deskew();
  test_deskew_copy_timing();
  std::printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed ? 1 : 0;
}
