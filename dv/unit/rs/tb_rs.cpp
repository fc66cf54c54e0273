// RS codec unit testbench: encoder against reedsolo parity, decoder against the
// transmitted data and reedsolo's bounded-distance results.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vrs_unit_top.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr int kN = 255;
constexpr int kK = 239;
constexpr int kParity = kN - kK;
constexpr int kCodewords = 16;
constexpr int kRows = 4;
constexpr int kRowBytes = 4080;
constexpr int kWordBytes = 64;
constexpr int kFrameWords = 255;
constexpr int kFrameBytes = kRows * kRowBytes;
constexpr int kWindowWords = 2560;
constexpr int kFlips = 48;
constexpr int kEncoderLatency = 4;
constexpr int kRowDeadline = 512;
constexpr uint64_t kWatchdog = 100000;

int passed = 0;
int failed = 0;

void check(bool ok, const char* what, long a = 0, long b = 0) {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    if (failed <= 20) std::printf("FAIL: %s (%ld, %ld)\n", what, a, b);
  }
}

// GF(2^8) with x^8 + x^4 + x^3 + x^2 + 1, alpha = 2
uint8_t gf_exp[512];
int gf_log[256];

void gf_init() {
  int x = 1;
  for (int i = 0; i < 255; ++i) {
    gf_exp[i] = static_cast<uint8_t>(x);
    gf_log[x] = i;
    x <<= 1;
    if (x & 0x100) x ^= 0x11D;
  }
  for (int i = 255; i < 512; ++i) gf_exp[i] = gf_exp[i - 255];
}

uint8_t gf_mul(uint8_t a, uint8_t b) {
  if (a == 0 || b == 0) return 0;
  return gf_exp[gf_log[a] + gf_log[b]];
}

// Systematic encoder, g(x) = prod (x - alpha^i), i = 0..15, highest symbol first
std::vector<uint8_t> rs_generator() {
  std::vector<uint8_t> g{1};  // g[i] is the coefficient of x^i
  for (int i = 0; i < kParity; ++i) {
    std::vector<uint8_t> next(g.size() + 1, 0);
    for (size_t j = 0; j < g.size(); ++j) {
      next[j + 1] ^= g[j];
      next[j] ^= gf_mul(g[j], gf_exp[i]);
    }
    g = next;
  }
  return g;
}

std::vector<uint8_t> rs_parity(const std::vector<uint8_t>& gen, const uint8_t* message) {
  std::vector<uint8_t> reg(kParity, 0);  // reg[i] is the coefficient of x^i
  for (int n = 0; n < kK; ++n) {
    uint8_t feedback = message[n] ^ reg[kParity - 1];
    for (int i = kParity - 1; i > 0; --i) reg[i] = reg[i - 1] ^ gf_mul(gen[i], feedback);
    reg[0] = gf_mul(gen[0], feedback);
  }
  std::vector<uint8_t> parity(kParity);
  for (int k = 0; k < kParity; ++k) parity[k] = reg[kParity - 1 - k];
  return parity;
}

struct Vector {
  std::vector<uint8_t> codeword;  // as sent
  std::vector<uint8_t> received;  // with the error pattern
  std::vector<uint8_t> decoded;   // reedsolo result, or received when it fails
  int errors = 0;
  bool fail = false;
};

std::vector<uint8_t> from_hex(const std::string& text) {
  std::vector<uint8_t> bytes(text.size() / 2);
  for (size_t i = 0; i < bytes.size(); ++i) {
    bytes[i] = static_cast<uint8_t>(std::stoi(text.substr(2 * i, 2), nullptr, 16));
  }
  return bytes;
}

std::vector<Vector> load_vectors(const char* path) {
  std::ifstream in(path);
  std::vector<Vector> vectors;
  std::string line;
  if (!std::getline(in, line)) return vectors;
  while (std::getline(in, line)) {
    std::istringstream fields(line);
    std::string tag, codeword, errors, status, decoded;
    int count = 0;
    fields >> tag >> codeword >> count >> errors >> status >> decoded;
    Vector v;
    v.codeword = from_hex(codeword);
    v.received = v.codeword;
    v.errors = count;
    if (errors != "-") {
      std::istringstream list(errors);
      std::string item;
      while (std::getline(list, item, ',')) {
        size_t colon = item.find(':');
        int position = std::stoi(item.substr(0, colon));
        int value = std::stoi(item.substr(colon + 1), nullptr, 16);
        v.received[position] ^= static_cast<uint8_t>(value);
      }
    }
    v.fail = (status == "fail");
    v.decoded = from_hex(decoded);
    vectors.push_back(v);
  }
  return vectors;
}

// Frame byte of row r, row byte j is symbol j / 16 of codeword j mod 16
using Frame = std::vector<uint8_t>;

Frame build_frame(const std::vector<Vector>& vectors, int frame,
                  std::vector<uint8_t> Vector::*field) {
  Frame bytes(kFrameBytes);
  for (int r = 0; r < kRows; ++r) {
    for (int j = 0; j < kRowBytes; ++j) {
      const Vector& v = vectors[(frame * kRows + r) * kCodewords + j % kCodewords];
      bytes[r * kRowBytes + j] = (v.*field)[j / kCodewords];
    }
  }
  return bytes;
}

int row_of_byte(int frame_byte) { return frame_byte / kRowBytes; }

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vrs_unit_top> top;
  uint64_t cycle = 0;

  Bench(int argc, char** argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    top.reset(new Vrs_unit_top(context.get()));
  }

  void tick() {
    top->clk = 0;
    top->eval();
    context->timeInc(1);
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    ++cycle;
    if (cycle > kWatchdog) {
      std::printf("FAIL: watchdog at cycle %llu\n", static_cast<unsigned long long>(cycle));
      ++failed;
      std::printf("%d passed, %d failed\n", passed, failed);
      std::exit(1);
    }
  }
};

void set_word(VlWide<16>& port, const uint8_t* bytes) {
  for (int i = 0; i < 16; ++i) {
    port[i] = static_cast<uint32_t>(bytes[4 * i]) | (static_cast<uint32_t>(bytes[4 * i + 1]) << 8) |
              (static_cast<uint32_t>(bytes[4 * i + 2]) << 16) |
              (static_cast<uint32_t>(bytes[4 * i + 3]) << 24);
  }
}

void get_word(const VlWide<16>& port, uint8_t* bytes) {
  for (int i = 0; i < 16; ++i) {
    for (int b = 0; b < 4; ++b) bytes[4 * i + b] = static_cast<uint8_t>(port[i] >> (8 * b));
  }
}

uint32_t get_bits(uint64_t port, int low, int width) {
  return static_cast<uint32_t>((port >> low) & ((1ull << width) - 1));
}

template <size_t W>
uint32_t get_bits(const VlWide<W>& port, int low, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = low + i;
    value |= ((port[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

void reset(Bench& bench, std::mt19937& rng) {
  Vrs_unit_top* top = bench.top.get();
  top->rst_n = 0;
  top->enc_in_valid = 0;
  top->dec_in_valid = 0;
  top->fix_ready = 0;
  top->dec_in_flush = 0;
  int cycles = 3 + static_cast<int>(rng() % 4);
  for (int i = 0; i < cycles; ++i) bench.tick();
  top->rst_n = 1;
}

// Encoder: information bytes of each row in, parity region random, gaps anywhere
void test_encoder(Bench& bench, const std::vector<Vector>& vectors, int frames, int reset_word,
                  std::mt19937& rng) {
  Vrs_unit_top* top = bench.top.get();
  std::deque<std::pair<uint64_t, int>> sent;  // cycle and global word number
  std::vector<Frame> expected;
  for (int f = 0; f < frames; ++f) expected.push_back(build_frame(vectors, f, &Vector::codeword));
  const int total = frames * kFrameWords;
  const int resume_word = (reset_word / kFrameWords + 1) * kFrameWords;
  int next_in = 0;
  int received_words = 0;
  int driven = 0;
  int dropped = 0;
  bool force_drive = false;
  std::uniform_int_distribution<int> percent(0, 99);
  while (next_in < total || !sent.empty()) {
    // sample outputs of the previous edge
    if (top->enc_out_valid) {
      uint8_t word[kWordBytes];
      get_word(top->enc_out_data, word);
      bool have = !sent.empty();
      check(have, "encoder output without input");
      if (have) {
        auto [when, number] = sent.front();
        sent.pop_front();
        check(bench.cycle - when == kEncoderLatency, "encoder latency",
              static_cast<long>(bench.cycle - when), kEncoderLatency);
        check(top->enc_out_word_index == number % kFrameWords, "encoder word index",
              top->enc_out_word_index, number % kFrameWords);
        const uint8_t* want = &expected[number / kFrameWords][(number % kFrameWords) * kWordBytes];
        check(std::memcmp(word, want, kWordBytes) == 0, "encoder word", number, 0);
        ++received_words;
      }
    } else if (!sent.empty()) {
      check(bench.cycle - sent.front().first < kEncoderLatency, "encoder output missing",
            sent.front().second, 0);
    }
    // Words still in the delay line at a reset are lost
    if (next_in == reset_word) {
      reset(bench, rng);
      dropped += static_cast<int>(sent.size());
      sent.clear();
      next_in = resume_word;
      force_drive = true;
      continue;
    }

    // odd frames back to back, even frames with gaps
    const int rate = (next_in / kFrameWords) % 2 == 1 ? 100 : 70;
    bool drive = next_in < total && (force_drive || percent(rng) < rate);
    force_drive = false;
    top->enc_in_valid = drive;
    if (drive) {
      uint8_t word[kWordBytes];
      const uint8_t* source = &expected[next_in / kFrameWords][(next_in % kFrameWords) * kWordBytes];
      std::memcpy(word, source, kWordBytes);
      for (int b = 0; b < kWordBytes; ++b) {
        int frame_byte = (next_in % kFrameWords) * kWordBytes + b;
        if (frame_byte % kRowBytes >= kK * kCodewords) word[b] = static_cast<uint8_t>(rng());
      }
      set_word(top->enc_in_data, word);
      top->enc_in_word_index = next_in % kFrameWords;
      sent.emplace_back(bench.cycle, next_in);
      ++next_in;
      ++driven;
    } else {
      for (int i = 0; i < 16; ++i) top->enc_in_data[i] = rng();
      top->enc_in_word_index = rng() % kFrameWords;
    }
    bench.tick();
  }
  check(received_words == driven - dropped && received_words > 0, "encoder words out",
        received_words, driven - dropped);
  std::printf("encoder: %d words checked\n", received_words);
  top->enc_in_valid = 0;
}

// Decoder: received frames through a window memory model that applies the flips
struct RowState {
  bool decodable = true;
  bool abandoned = false;  // in flight at a flush or reset, so its outcome is open
  bool closed = false;     // flagged or abandoned, no flip may land in it later
  uint64_t last_word_cycle = 0;
};

struct Slot {
  int frame = -1;
  int word = 0;
};

struct DecoderRun {
  int frames = 0;
  int staircase_frame = -1;  // whole frame in staircase mode
  int unlocked_frame = -1;   // mf_locked low on three words of row 2
  int skipped_word = -1;     // global word number that is never sent
  int flush_word = -1;       // a flush pulse comes just before this word
  int flush_with_word = -1;  // a flush pulse comes together with this word
  int reset_word = -1;       // rst_n pulses just before this word, traffic resumes at the next frame
  int addr_start = 0;
};

int first_word_of_row(int row) { return (row % kRows) * kRowBytes / kWordBytes + (row / kRows) * kFrameWords; }
int last_word_of_row(int row) {
  return ((row % kRows) * kRowBytes + kRowBytes - 1) / kWordBytes + (row / kRows) * kFrameWords;
}

void test_decoder(Bench& bench, const std::vector<Vector>& vectors, DecoderRun run,
                  std::mt19937& rng) {
  Vrs_unit_top* top = bench.top.get();
  std::vector<Frame> received;
  for (int f = 0; f < run.frames; ++f) {
    received.push_back(build_frame(vectors, f, &Vector::received));
  }
  std::vector<Frame> corrected = received;
  const int total = run.frames * kFrameWords;
  const int row_count = run.frames * kRows;
  std::vector<RowState> rows(row_count);
  std::vector<Slot> window(kWindowWords);
  std::uniform_int_distribution<int> percent(0, 99);

  // Which words are sent, and in which mode
  const int resume_word =
      run.reset_word < 0 ? -1 : (run.reset_word / kFrameWords + 1) * kFrameWords;
  auto word_sent = [&](int n) {
    if (n == run.skipped_word) return false;
    return !(run.reset_word >= 0 && n >= run.reset_word && n < resume_word);
  };
  auto word_rs = [&](int n) { return n / kFrameWords != run.staircase_frame; };
  auto word_locked = [&](int n) {
    int w = n % kFrameWords;
    return !(n / kFrameWords == run.unlocked_frame && w >= 150 && w < 153);
  };
  for (int row = 0; row < row_count; ++row) {
    int first = first_word_of_row(row);
    int last = last_word_of_row(row);
    for (int n = first; n <= last; ++n) {
      if (!word_sent(n) || !word_rs(n) || !word_locked(n)) rows[row].decodable = false;
    }
    for (int event : {run.flush_word, run.flush_with_word, run.reset_word}) {
      if (event >= 0 && first < event && event <= last) rows[row].decodable = false;
    }
  }
  std::deque<int> expected_flags;
  for (int row = 0; row < row_count; ++row) {
    if (rows[row].decodable) expected_flags.push_back(row);
  }

  int next_in = 0;
  int addr = run.addr_start;
  int stall = 0;
  bool holding = false;
  bool close_pending = false;
  bool force_drive = false;
  std::vector<int> close_rows;
  std::vector<uint32_t> held_valid, held_addr, held_bit;
  int corrected_total = 0;
  int uncorrectable_total = 0;
  int expected_corrected_total = 0;
  int expected_uncorrectable_total = 0;
  uint64_t idle = 0;
  long max_age = 0;
  long min_age = kRowDeadline;

  // Rows whose last word came before an event and whose flag has not come are abandoned
  auto abandon = [&](int before_word) {
    close_rows.clear();
    for (auto it = expected_flags.begin(); it != expected_flags.end();) {
      if (last_word_of_row(*it) < before_word) {
        rows[*it].abandoned = true;
        close_rows.push_back(*it);
        it = expected_flags.erase(it);
      } else {
        ++it;
      }
    }
  };
  auto close_abandoned = [&]() {
    for (int row : close_rows) rows[row].closed = true;
    close_rows.clear();
  };

  while (true) {
    // fix_ready for this cycle, with random stalls and the odd long one
    if (stall > 0) {
      --stall;
      top->fix_ready = 0;
    } else if (percent(rng) < 2) {
      stall = 10 + static_cast<int>(rng() % 20);
      top->fix_ready = 0;
    } else {
      top->fix_ready = percent(rng) < 65;
    }

    // registered outputs, the handshake completes at the coming edge
    if (top->fix_valid) {
      std::vector<uint32_t> valid(kFlips), where(kFlips), bit(kFlips);
      for (int j = 0; j < kFlips; ++j) {
        valid[j] = get_bits(top->fix_valid_bits, j, 1);
        where[j] = get_bits(top->fix_addr_bits, 12 * j, 12);
        bit[j] = get_bits(top->fix_bit_bits, 9 * j, 9);
      }
      if (holding) {
        check(valid == held_valid && where == held_addr && bit == held_bit,
              "fix group changed while stalled");
      }
      if (top->fix_ready) {
        holding = false;
        for (int j = 0; j < kFlips; ++j) {
          if (!valid[j]) continue;
          bool in_range = where[j] < static_cast<uint32_t>(kWindowWords) &&
                          window[where[j]].frame >= 0;
          check(in_range, "flip address", where[j], 0);
          if (!in_range) continue;
          const Slot& slot = window[where[j]];
          int frame_byte = slot.word * kWordBytes + static_cast<int>(bit[j] / 8);
          int row = slot.frame * kRows + row_of_byte(frame_byte);
          check(rows[row].decodable && !rows[row].closed, "flip into a closed row", row, 0);
          corrected[slot.frame][frame_byte] ^= static_cast<uint8_t>(1u << (bit[j] % 8));
        }
        if (close_pending) {
          close_pending = false;
          close_abandoned();
        }
      } else {
        holding = true;
        held_valid = valid;
        held_addr = where;
        held_bit = bit;
      }
    }
    if (top->flag_valid) {
      bool expected = !expected_flags.empty();
      check(expected, "unexpected row flag");
      if (expected) {
        int row = expected_flags.front();
        expected_flags.pop_front();
        int frame = row / kRows;
        check(top->flag_frame_index == frame % 255, "flag frame index", top->flag_frame_index,
              frame % 255);
        check(top->flag_frame_row == row % kRows, "flag frame row", top->flag_frame_row,
              row % kRows);
        check(top->flag_decoded == 1, "flag decoded bit");
        uint32_t mask = 0;
        int bytes = 0;
        for (int c = 0; c < kCodewords; ++c) {
          const Vector& v = vectors[row * kCodewords + c];
          if (v.fail) {
            mask |= 1u << c;
          } else {
            for (int n = 0; n < kN; ++n) bytes += v.decoded[n] != v.received[n];
          }
        }
        check(top->flag_uncorrectable == mask, "uncorrectable mask", top->flag_uncorrectable,
              mask);
        check(top->corrected_bytes == static_cast<uint32_t>(bytes), "corrected byte count",
              top->corrected_bytes, bytes);
        check(top->uncorrectable_count == static_cast<uint32_t>(__builtin_popcount(mask)),
              "uncorrectable count", top->uncorrectable_count, __builtin_popcount(mask));
        long age = static_cast<long>(bench.cycle - rows[row].last_word_cycle);
        check(age <= kRowDeadline, "row flag deadline", age, kRowDeadline);
        max_age = std::max(max_age, age);
        min_age = std::min(min_age, age);
        rows[row].closed = true;
        expected_corrected_total += bytes;
        expected_uncorrectable_total += __builtin_popcount(mask);
      }
    } else {
      check(top->corrected_bytes == 0 && top->uncorrectable_count == 0,
            "counts without a flag");
    }
    corrected_total += top->corrected_bytes;
    uncorrectable_total += top->uncorrectable_count;

    while (next_in < total && !word_sent(next_in) && next_in != run.reset_word) ++next_in;
    if (next_in >= total) {
      if (expected_flags.empty() && !top->fix_valid) {
        if (++idle > 600) break;
      }
    }

    // Flush and reset events, each taking the cycle before their word
    top->dec_in_flush = 0;
    // A flush drops only the row in mid-arrival, which is not decodable anyway. Rows whose
    // last word came before it are still decoded, flagged and corrected.
    if (next_in == run.flush_word && next_in >= 0) {
      top->dec_in_flush = 1;
      top->dec_in_valid = 0;
      bench.tick();
      top->dec_in_flush = 0;
      run.flush_word = -2;
      continue;
    }
    if (next_in == run.reset_word && next_in >= 0) {
      abandon(run.reset_word);
      reset(bench, rng);
      close_abandoned();
      holding = false;
      stall = 0;
      next_in = resume_word;
      force_drive = true;
      run.reset_word = -2;
      continue;
    }

    // every fourth frame comes back to back, the others with gaps
    const int rate = (next_in / kFrameWords) % 4 == 1 ? 100 : 75;
    if (next_in == run.flush_with_word && next_in >= 0) {
      top->dec_in_flush = 1;
      force_drive = true;
      run.flush_with_word = -2;
    }
    bool drive = next_in < total && (force_drive || percent(rng) < rate);
    force_drive = false;
    top->dec_in_valid = drive;
    if (drive) {
      int frame = next_in / kFrameWords;
      int w = next_in % kFrameWords;
      set_word(top->dec_in_data, &received[frame][w * kWordBytes]);
      top->dec_in_word_index = w;
      top->dec_in_frame_index = frame % 255;
      top->dec_in_mf_locked = word_locked(next_in);
      top->dec_in_rs_mode = word_rs(next_in);
      top->dec_in_addr = addr;
      window[addr] = Slot{frame, w};
      addr = (addr + 1) % kWindowWords;
      int first_row = row_of_byte(w * kWordBytes);
      int last_row = row_of_byte(w * kWordBytes + kWordBytes - 1);
      if (last_row != first_row || (w * kWordBytes + kWordBytes) % kRowBytes == 0) {
        rows[frame * kRows + first_row].last_word_cycle = bench.cycle;
      }
      ++next_in;
    } else {
      for (int i = 0; i < 16; ++i) top->dec_in_data[i] = rng();
      top->dec_in_word_index = rng() % kFrameWords;
      top->dec_in_addr = rng() % kWindowWords;
      top->dec_in_mf_locked = rng() & 1;
      top->dec_in_rs_mode = rng() & 1;
    }
    bench.tick();
  }

  check(expected_flags.empty(), "row flags missing", static_cast<long>(expected_flags.size()), 0);
  check(corrected_total == expected_corrected_total, "corrected bytes total", corrected_total,
        expected_corrected_total);
  check(uncorrectable_total == expected_uncorrectable_total, "uncorrectable total",
        uncorrectable_total, expected_uncorrectable_total);

  // Codeword contents after all flips
  int by_count_pass[13] = {};
  int by_count_fail[13] = {};
  int undecoded = 0;
  int abandoned = 0;
  int miscorrected = 0;
  for (int row = 0; row < row_count; ++row) {
    const RowState& state = rows[row];
    if (state.abandoned) {
      ++abandoned;
      continue;
    }
    undecoded += !state.decodable;
    int f = row / kRows;
    int r = row % kRows;
    for (int c = 0; c < kCodewords; ++c) {
      const Vector& v = vectors[row * kCodewords + c];
      const std::vector<uint8_t>& want = state.decodable ? v.decoded : v.received;
      bool same = true;
      for (int n = 0; n < kN; ++n) {
        same = same && corrected[f][r * kRowBytes + n * kCodewords + c] == want[n];
      }
      check(same, "codeword after correction", row * kCodewords + c, v.errors);
      if (state.decodable) (same ? by_count_pass : by_count_fail)[v.errors]++;
      if (state.decodable && same && !v.fail && v.decoded != v.codeword) ++miscorrected;
    }
  }
  std::printf("decoder rows: %d decoded, %d not decoded, %d abandoned at a flush or reset\n",
              row_count - undecoded - abandoned, undecoded, abandoned);
  std::printf("decoder: time from a row's last word to its flag %ld to %ld cycles\n", min_age,
              max_age);
  std::printf("decoder codewords by error count (pass/fail):");
  for (int e = 0; e <= 12; ++e) std::printf(" %d:%d/%d", e, by_count_pass[e], by_count_fail[e]);
  std::printf("\n");
  std::printf("decoder: %d miscorrections matched the reference decoder\n", miscorrected);
  for (int e = 0; e <= 8; ++e) check(by_count_pass[e] > 0, "error count not covered", e, 0);
  check(undecoded >= 6, "too few rows left undecoded", undecoded, 6);
  top->dec_in_valid = 0;
  top->fix_ready = 0;
}

}  // namespace

int main(int argc, char** argv) {
  const char* vector_path = nullptr;
  unsigned seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+vectors=", 9) == 0) vector_path = argv[i] + 9;
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoul(argv[i] + 6, nullptr, 10);
  }
  if (vector_path == nullptr) {
    std::printf("FAIL: no +vectors= given\n0 passed, 1 failed\n");
    return 1;
  }
  gf_init();
  std::vector<Vector> vectors = load_vectors(vector_path);
  const int frames = static_cast<int>(vectors.size()) / (kRows * kCodewords);
  check(frames >= 16, "vector file holds too few frames", frames, 16);
  if (frames < 16) {
    std::printf("%d passed, %d failed\n", passed, failed);
    return 1;
  }

  // Own encoder against reedsolo parity
  std::vector<uint8_t> gen = rs_generator();
  for (const Vector& v : vectors) {
    std::vector<uint8_t> parity = rs_parity(gen, v.codeword.data());
    check(std::equal(parity.begin(), parity.end(), v.codeword.begin() + kK),
          "C++ encoder against reedsolo parity");
  }

  std::mt19937 rng(seed);
  Bench bench(argc, argv);
  reset(bench, rng);
  test_encoder(bench, vectors, 6, 3 * kFrameWords + 120, rng);

  DecoderRun run;
  run.frames = frames;
  run.staircase_frame = 3;
  run.unlocked_frame = 5;
  run.skipped_word = 7 * kFrameWords + 200;
  run.flush_word = 10 * kFrameWords + 100;
  run.flush_with_word = 12 * kFrameWords + 127;
  run.reset_word = 14 * kFrameWords + 170;
  // Both address wraps land in rows that hold eight errors in every codeword
  run.addr_start = kWindowWords - (kFrameWords + 192);
  test_decoder(bench, vectors, run, rng);

  bench.top->final();
#if VM_COVERAGE
  const std::string coverage_arg = Verilated::commandArgsPlusMatch("coverage_file=");
  bench.context->coveragep()->write(
      coverage_arg.empty() ? "coverage.dat" : coverage_arg.substr(coverage_arg.find('=') + 1).c_str());
#endif
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
