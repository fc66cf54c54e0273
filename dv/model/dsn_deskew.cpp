// Four-lane line side: lane markers, lane aligners and reassembly
#include <utility>

#include "dsn_model.h"

namespace dsn {

namespace {

constexpr uint64_t kMarkerMask = (uint64_t{1} << kMarkerBits) - 1;

struct LaneWord {
  uint64_t w[2] = {0, 0};
  bool bit(int n) const { return (w[n >> 6] >> (n & 63)) & 1u; }
};

// Scrambler bits z(n) to z(n + 7) of a frame as a byte, bit i = z(n + i)
uint8_t keystream_byte_at(int n) {
  const std::vector<uint8_t>& bytes = scrambler_keystream_bytes();
  uint8_t v = 0;
  for (int i = 0; i < 8; ++i) v |= static_cast<uint8_t>(((bytes[(n + i) >> 3] >> ((n + i) & 7)) & 1u) << i);
  return v;
}

}  // namespace

int lane_marker_row(int lane) { return (kFrameRows - lane) % kFrameRows; }

int lane_marker_position(int lane) { return lane_marker_row(lane) * kRowBits / kWordBits; }

// ---------------------------------------------------------------------------

struct DeskewModel::Impl {
  DeskewConfig cfg;
  uint64_t images[kLineLanes];

  struct Lane {
    // Lane stream, the last few lane words
    std::deque<LaneWord> raw;
    uint64_t raw_base = 0;
    uint64_t raw_count = 0;

    // Search
    uint64_t scan_next = 0;  // next stream bit into the window
    uint64_t window = 0;     // the last 48 bits, the oldest in bit 0
    int window_bits = 0;
    bool has_candidate = false;
    uint64_t candidate = 0;  // stream bit of the candidate's first bit
    int candidate_lane = 0;

    // Alignment
    LaneState state;
    uint64_t next_bit = 0;  // stream bit of the next aligned lane word
    uint64_t frames = 0;    // lane frames begun since the position was taken
    int bad = 0;
    bool leave = false;  // leaves its position at its next mark
    uint64_t oof_words = 0;
    uint64_t in_frame_words = 0;
    bool slipped = false;
    // Aligned lane words of this cycle
    std::vector<std::pair<int, LaneWord>> delivered;
    int last_position = -1;  // of the last aligned lane word

    // FIFO from the start position on
    bool accepting = false;
    uint64_t received = 0;
    std::deque<std::pair<int, LaneWord>> fifo;
  };
  Lane lanes[kLineLanes];

  DeskewStatus status;
  bool lost = false;
  std::deque<Word> out;

  // Reassembly, from the start position on
  bool active = false;
  int start_position = 0;
  bool frame_from_start = false;  // position 0 of this lane frame was read
  int copies[kLineLanes] = {-1, -1, -1, -1};
  int mfas_mismatches = 0;
  // While locked, the multiframe number and each lane's misses in a row
  int multiframe = 0;
  int misses[kLineLanes] = {0, 0, 0, 0};

  explicit Impl(const DeskewConfig& config) : cfg(config) {
    for (int q = 0; q < kLineLanes; ++q) images[q] = lane_marker_image(q);
  }

  static bool stream_bit(const Lane& lane, uint64_t n) {
    return lane.raw[n / kLaneBits - lane.raw_base].bit(static_cast<int>(n % kLaneBits));
  }

  static uint64_t stream_bits(const Lane& lane, uint64_t from, int count) {
    uint64_t v = 0;
    for (int k = 0; k < count; ++k) v |= uint64_t{stream_bit(lane, from + k)} << k;
    return v;
  }

  // Lane aligner ---------------------------------------------------------------

  // The search looks only at bits that arrive after it starts. It follows one
  // candidate, the earliest match, until the same image one lane frame on
  // confirms it or fails, and then goes on from the lane word of that check.
  void search(Lane& lane) {
    const uint64_t end = lane.raw_count * kLaneBits;
    for (uint64_t n = lane.scan_next; n < end; ++n) {
      lane.window = (lane.window >> 1) | (uint64_t{stream_bit(lane, n)} << (kMarkerBits - 1));
      lane.scan_next = n + 1;
      if (lane.window_bits < kMarkerBits && ++lane.window_bits < kMarkerBits) continue;
      const uint64_t at = n + 1 - kMarkerBits;
      if (lane.has_candidate) {
        if (at != lane.candidate + kLaneFrameBits) continue;
        lane.has_candidate = false;
        if (lane.window == images[lane.candidate_lane]) {
          adopt(lane, at, lane.candidate_lane);
          return;
        }
        lane.scan_next = at / kLaneBits * kLaneBits;
        lane.window = 0;
        lane.window_bits = 0;
        n = lane.scan_next - 1;
        continue;
      }
      for (int q = 0; q < kLineLanes; ++q) {
        if (lane.window != images[q]) continue;
        lane.has_candidate = true;
        lane.candidate = at;
        lane.candidate_lane = q;
        break;
      }
    }
  }

  static void restart_search(Lane& lane) {
    lane.scan_next = lane.raw_count * kLaneBits;
    lane.window = 0;
    lane.window_bits = 0;
    lane.has_candidate = false;
  }

  // The confirming marker starts the lane's first aligned lane word
  void adopt(Lane& lane, uint64_t at, int logical) {
    lane.has_candidate = false;
    LaneState& s = lane.state;
    const int position = lane_marker_position(logical);
    const uint64_t expected =
        lane.next_bit + static_cast<uint64_t>((position - s.position + kFrameWords) % kFrameWords) * kLaneBits;
    const int64_t apart = static_cast<int64_t>(at) - static_cast<int64_t>(expected);
    const bool same = s.has_position && s.logical == logical && apart % kLaneFrameBits == 0;
    s.in_frame = true;
    lane.bad = 0;
    if (same) return;
    if (s.has_position) {
      lane.slipped = true;
      ++status.slips;
    }
    s.has_position = true;
    s.logical = logical;
    s.position = position;
    s.bit_offset = static_cast<int>(at % kLaneBits);
    s.mfas = -1;
    lane.next_bit = at;
    lane.frames = 0;
  }

  void lane_word(Lane& lane, const LaneWord& word) {
    lane.raw.push_back(word);
    ++lane.raw_count;
    while (lane.raw.size() > 4) {
      lane.raw.pop_front();
      ++lane.raw_base;
    }
    LaneState& s = lane.state;
    if (s.in_frame) {
      ++lane.in_frame_words;
      lane.oof_words = 0;
      if (s.lof && lane.in_frame_words >= static_cast<uint64_t>(cfg.lof_frames) * kFrameWords) s.lof = false;
    } else {
      ++lane.oof_words;
      lane.in_frame_words = 0;
      if (lane.oof_words >= static_cast<uint64_t>(cfg.lof_frames) * kFrameWords) s.lof = true;
    }

    if (!s.in_frame) search(lane);

    while (s.has_position && lane.next_bit + kLaneBits <= lane.raw_count * kLaneBits) {
      LaneWord aligned;
      for (int k = 0; k < kLaneBits; ++k)
        aligned.w[k >> 6] |= uint64_t{stream_bit(lane, lane.next_bit + k)} << (k & 63);
      aligned_word(lane, aligned);
      lane.next_bit += kLaneBits;
      if (++s.position == kFrameWords) {
        s.position = 0;
        ++lane.frames;
      }
    }
  }

  void aligned_word(Lane& lane, const LaneWord& word) {
    LaneState& s = lane.state;
    if (s.position == lane_marker_position(s.logical)) {
      uint64_t marker = word.w[0] & kMarkerMask;
      if (s.in_frame) {
        const int errors = __builtin_popcountll(marker ^ images[s.logical]);
        if (lane.leave) {
          // Sent away by the receive aligner: the search starts after this mark
          lane.leave = false;
          lane.bad = 0;
          s.in_frame = false;
          restart_search(lane);
          lane.scan_next = lane.next_bit + kMarkerBits;
        } else if (errors <= cfg.marker_tolerance) {
          lane.bad = 0;
        } else if (++lane.bad >= cfg.oof_frames) {
          s.in_frame = false;
          lane.leave = false;
          restart_search(lane);
        }
      }
      s.mfas = mfas_copy(s.logical, word);
    }
    lane.delivered.emplace_back(s.position, word);
    lane.last_position = s.position;
  }

  static int mfas_copy(int logical, const LaneWord& word) {
    const int row = lane_marker_row(logical);
    return static_cast<int>((word.w[0] >> kMarkerBits) & 0xFF) ^ keystream_byte_at(row * kRowBits + kMarkerBits);
  }

  // Deskew ---------------------------------------------------------------------

  // Output stops, the receive aligner is forced out of frame, the FIFOs are
  // flushed and the start is sought again
  void drop(bool oof, bool slip, bool duplicate, bool mfas, bool skew) {
    if (status.locked) {
      lost = true;
      ++status.losses;
      status.lost_oof = oof;
      status.lost_slip = slip;
      status.lost_duplicate = duplicate;
      status.lost_mfas = mfas;
      status.lost_skew = skew;
    }
    status.locked = false;
    active = false;
    for (Lane& lane : lanes) {
      lane.accepting = false;
      lane.received = 0;
      lane.fifo.clear();
    }
  }

  void lock(int copy) {
    status.locked = true;
    multiframe = copy;
    for (int& miss : misses) miss = 0;
    status.cause_oof = false;
    status.cause_slip = false;
    status.cause_duplicate = false;
    status.cause_mfas = false;
    status.cause_skew = false;
  }

  void start() {
    active = true;
    start_position = (lanes[0].last_position + cfg.skew_limit + 1) % kFrameWords;
    frame_from_start = false;
    mfas_mismatches = 0;
    for (int& copy : copies) copy = -1;
  }

  void evaluate() {
    bool all_in_frame = true;
    int seen[kLineLanes] = {0, 0, 0, 0};
    bool slip = false;
    for (Lane& lane : lanes) {
      all_in_frame &= lane.state.in_frame;
      if (lane.state.in_frame) ++seen[lane.state.logical];
      slip |= lane.slipped;
      lane.slipped = false;
    }
    bool distinct = true;
    for (int q = 0; q < kLineLanes; ++q) distinct &= seen[q] == 1;
    status.lane_oof = !all_in_frame;
    status.duplicate = all_in_frame && !distinct;
    status.cause_slip |= slip;
    status.cause_duplicate |= status.duplicate;
    if (active && !all_in_frame) status.cause_oof = true;

    if (active && (!all_in_frame || slip || !distinct)) drop(!all_in_frame, slip, !distinct, false, false);
    if (!active && all_in_frame && distinct) start();
    if (!active) {
      status.skew = 0;
      for (Lane& lane : lanes) lane.delivered.clear();
      return;
    }

    // Every FIFO takes its lane's words from the first one at the start position
    for (Lane& lane : lanes) {
      for (const auto& word : lane.delivered) {
        if (!lane.accepting && word.first == start_position) lane.accepting = true;
        if (!lane.accepting) continue;
        lane.fifo.push_back(word);
        ++lane.received;
      }
      lane.delivered.clear();
    }

    uint64_t most = 0;
    uint64_t least = UINT64_MAX;
    for (const Lane& lane : lanes) {
      most = std::max(most, lane.received);
      least = std::min(least, lane.received);
    }
    status.skew = static_cast<int>(most - least);
    status.skew_over = status.skew > cfg.skew_limit;
    if (status.skew_over) {
      ++status.skew_errors;
      status.cause_skew = true;
      drop(false, false, false, false, true);
      return;
    }
    read();
  }

  // One word of every lane, in a cycle in which all four hold one
  void read() {
    for (const Lane& lane : lanes)
      if (lane.fifo.empty()) return;
    const int position = lanes[0].fifo.front().first;
    int physical[kLineLanes] = {0, 0, 0, 0};
    for (int p = 0; p < kLineLanes; ++p) {
      if (lanes[p].fifo.front().first != position) {
        ++status.slips;
        status.cause_slip = true;
        drop(false, true, false, false, false);
        return;
      }
      physical[lanes[p].state.logical] = p;
    }
    Word word;
    for (int q = 0; q < kLineLanes; ++q) {
      const LaneWord& part = lanes[physical[q]].fifo.front().second;
      word.w[2 * q] = part.w[0];
      word.w[2 * q + 1] = part.w[1];
    }
    for (Lane& lane : lanes) lane.fifo.pop_front();

    // MFAS copies of one lane frame
    if (position == 0) {
      frame_from_start = true;
      for (int& copy : copies) copy = -1;
    }
    int carried = -1;  // logical lane whose copy this word carries
    for (int q = 0; q < kLineLanes; ++q) {
      if (position != lane_marker_position(q)) continue;
      LaneWord part;
      part.w[0] = word.w[2 * q];
      part.w[1] = word.w[2 * q + 1];
      copies[q] = mfas_copy(q, part);
      carried = q;
    }
    const bool was_locked = status.locked;
    bool lost_multiframe = false;
    if (position == lane_marker_position(1) && frame_from_start) {
      bool agree = true;
      for (int q = 1; q < kLineLanes; ++q) agree &= copies[q] == copies[0];
      status.mfas_disagree = !agree;
      if (!status.locked) {
        mfas_mismatches = agree ? 0 : mfas_mismatches + 1;
        lost_multiframe = mfas_mismatches >= cfg.mfas_mismatch_frames;
        if (agree) lock(copies[0]);
      }
    }

    // Locked: each copy against the multiframe number as its word is read
    if (was_locked && carried >= 0) {
      misses[carried] = copies[carried] == multiframe ? 0 : misses[carried] + 1;
      lost_multiframe = misses[carried] >= cfg.mfas_mismatch_frames;
    }
    if (lost_multiframe) {
      ++status.mfas_errors;
      status.cause_mfas = true;
      drop(false, false, false, true, false);
      return;
    }
    if (was_locked && position == kFrameWords - 1) multiframe = (multiframe + 1) % kMfFrames;
    if (was_locked) out.push_back(word);
  }

  void push(uint64_t cycle, uint32_t valid, const Word& data) {
    lost = false;
    for (int p = 0; p < kLineLanes; ++p) {
      if (!((valid >> p) & 1u)) continue;
      LaneWord word;
      word.w[0] = data.w[2 * p];
      word.w[1] = data.w[2 * p + 1];
      lane_word(lanes[p], word);
    }
    (void)cycle;
    evaluate();
    for (int p = 0; p < kLineLanes; ++p) status.lanes[p] = lanes[p].state;
  }
};

DeskewModel::DeskewModel(const DeskewConfig& config) : impl_(new Impl(config)) {}

DeskewModel::~DeskewModel() { delete impl_; }

void DeskewModel::push(uint64_t cycle, uint32_t valid, const Word& data) { impl_->push(cycle, valid, data); }

bool DeskewModel::pop(Word& word) {
  if (impl_->out.empty()) return false;
  word = impl_->out.front();
  impl_->out.pop_front();
  return true;
}

bool DeskewModel::lost() const { return impl_->lost; }

void DeskewModel::release_lanes() {
  for (auto& lane : impl_->lanes) lane.leave = lane.state.in_frame;
}

DeskewStatus DeskewModel::status() const { return impl_->status; }

const DeskewConfig& DeskewModel::config() const { return impl_->cfg; }

}  // namespace dsn
