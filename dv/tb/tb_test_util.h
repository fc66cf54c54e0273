// Helpers shared by the top-level test files
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <vector>

#include "tb_tests.h"

namespace tb {

constexpr uint64_t kFrame = dsn::kFrameWords;
constexpr uint64_t kMultiframe = dsn::kFrameWords * dsn::kMfFrames;
constexpr uint32_t kLatencyBudget = 2540 + 400;
constexpr uint32_t kLocked = DSN_STATUS_IN_FRAME_MASK | DSN_STATUS_MF_LOCKED_MASK;

struct Setup {
  double client_rate = 1.0;
  Pattern tx_ready = Pattern::always();
  Pattern rx_line = Pattern::always();
  double ber = 0;
  int offset = 0;
  bool model = true;
  // RX_MODE.FORCE, staircase so that decoding starts at lock; 0 leaves the mode to the vote
  uint32_t rx_force = 2;
};

using Order = std::array<int, 4>;
using Skews = std::array<uint64_t, 4>;

struct LaneSetup {
  Order order = {0, 1, 2, 3};
  Skews skew = {0, 0, 0, 0};  // bits
  std::vector<Pattern> valid;  // one per physical lane, every cycle when empty
  double ber = 0;
  bool model = true;
  uint32_t latency = 0;  // LATENCY.L to write, the default when 0
};

uint64_t frames_scaled(const RunOptions& options, uint64_t frames);
Pattern client_pattern(double rate, uint64_t seed);
void start(Bench& b, const Setup& s);
void run_frames(Bench& b, uint64_t count);
void stop_tx_at_frame_boundary(Bench& b);
uint64_t warmup_for(double ber);
void check_clean(Result& r, Bench& b);
void print_rx_summary(Result& r, Bench& b);
void check_counters(Result& r, Bench& b);
uint64_t stream_bit(const Bench& b, int64_t block, int row, int column);
uint64_t period_start_word(const Bench& b, int64_t block);
std::map<uint64_t, int> period_lengths(const Bench& b);
void loop_start(Bench& b, double ber, const Pattern& line = Pattern::always(), uint32_t rx_force = 2);
void finish_loop(Result& r, Bench& b, bool require_clean);
void require_rs(const Bench& b);
void write_mode_at(Bench& b, int frame, uint32_t mode);
void lanes_start(Bench& b, const LaneSetup& s);

}  // namespace tb
