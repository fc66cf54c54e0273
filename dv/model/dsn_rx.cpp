// Receive path: aligner, multiframe lock, window schedule, RS, deframer
#include <algorithm>
#include <bitset>
#include <cstdio>
#include <cstdlib>
#include <iterator>
#include <set>
#include <stdexcept>

#include "dsn_model.h"

namespace dsn {

namespace {

constexpr int kFasBits = 48;
constexpr uint64_t kFasValue = 0x282828F6F6F6ull;  // bytes F6 F6 F6 28 28 28 from bit 0
constexpr uint64_t kFasMask = (uint64_t{1} << kFasBits) - 1;
constexpr int kBlockBits = kBlockSize * kBlockSize;
constexpr int kPayloadRowBytes = kInfoBytes - kOhBytes;
// FRAME_CORR shows a period's update this long after s + T_SCHED, and a frame
// start or a flush this long after the arrival that carries it
constexpr uint64_t kCounterDelay = 16;
constexpr uint64_t kFrameStartDelay = 9;

// Frame bit -> (slot, column)
struct BitPlace {
  uint16_t slot;
  uint16_t column;
};

const std::vector<BitPlace>& frame_places() {
  static const std::vector<BitPlace> places = [] {
    std::vector<BitPlace> p(kFrameBits);
    for (int slot = 0; slot < kSlotsPerFrame; ++slot)
      for (int col = 0; col < kBlockSize; ++col)
        p[slot_bit_position(slot, col)] = {static_cast<uint16_t>(slot), static_cast<uint16_t>(col)};
    return p;
  }();
  return places;
}

// Frame byte of payload byte q
int payload_frame_byte(int q) { return (q / kPayloadRowBytes) * kRowBytes + kOhBytes + q % kPayloadRowBytes; }

// Slots and frame rows touched by each payload word
struct PayloadWordMap {
  std::vector<int> slots;
  int first_row;
  int last_row;
  int first_line_word;
  int last_line_word;
};

const std::vector<PayloadWordMap>& payload_maps() {
  static const std::vector<PayloadWordMap> maps = [] {
    std::vector<PayloadWordMap> m(kPayloadWords);
    const auto& places = frame_places();
    for (int i = 0; i < kPayloadWords; ++i) {
      std::set<int> slots;
      const int first = payload_frame_byte(i * kWordBytes);
      const int last = payload_frame_byte(i * kWordBytes + kWordBytes - 1);
      for (int b = 0; b < kWordBytes; ++b) {
        const int j = payload_frame_byte(i * kWordBytes + b);
        for (int k = 0; k < 8; ++k) slots.insert(places[8 * j + k].slot);
      }
      m[i].slots.assign(slots.begin(), slots.end());
      m[i].first_row = first / kRowBytes;
      m[i].last_row = last / kRowBytes;
      m[i].first_line_word = first / kWordBytes;
      m[i].last_line_word = last / kWordBytes;
    }
    return m;
  }();
  return maps;
}

uint64_t extract_bits(const Word& lo, const Word& hi, int offset, int count) {
  // bits offset..offset+count-1 of the 1,024-bit value hi:lo, count <= 64
  uint64_t v = 0;
  for (int k = 0; k < count; ++k) {
    const int n = offset + k;
    const bool b = n < kWordBits ? lo.bit(n) : hi.bit(n - kWordBits);
    v |= uint64_t{b} << k;
  }
  return v;
}

Word shifted_word(const Word& lo, const Word& hi, int offset) {
  if (offset == 0) return lo;
  Word out;
  const int limb = offset / 64, bit = offset % 64;
  uint64_t all[16];
  for (int i = 0; i < 8; ++i) {
    all[i] = lo.w[i];
    all[8 + i] = hi.w[i];
  }
  for (int i = 0; i < 8; ++i) {
    const uint64_t a = all[i + limb];
    const uint64_t b = (i + limb + 1 < 16) ? all[i + limb + 1] : 0;
    out.w[i] = bit ? (a >> bit) | (b << (64 - bit)) : a;
  }
  return out;
}

const FrameWords& keystream() {
  static const FrameWords key = [] {
    FrameWords k = bytes_to_frame(scrambler_keystream_bytes());
    for (int n = 0; n < kFasBits; ++n) k[0].set_bit(n, false);
    return k;
  }();
  return key;
}

}  // namespace

struct RxModel::Impl {
  RxConfig cfg;
  uint64_t latency;
  StaircaseWindow window{BchCodec::production(), WindowConfig{}};
  Counters counters;
  uint64_t now = 0;
  uint64_t last_push = 0;
  bool started = false;

  // Line stops, each from its first stopped cycle to the arrival that ends it
  struct Stop {
    uint64_t begin;
    uint64_t end;
  };
  std::deque<Stop> stops;
  bool any_aligned = false;
  uint64_t last_aligned = 0;
  // Set while push() lets time pass up to an arrival that has not been taken yet
  bool arrival_pending = false;
  uint64_t pending_cycle = 0;

  // Registers as written, taken at their boundaries
  int passes_reg;
  int veto_reg;
  int force_reg = 0;  // 0 vote, 2 staircase, 3 RS

  // Raw line stream
  std::deque<Word> raw;  // last few line words
  std::deque<uint64_t> raw_cycle;
  uint64_t raw_base = 0;  // stream word index of raw.front()
  uint64_t raw_count = 0;

  // Aligner
  bool have_position = false;
  bool in_frame = false;
  bool lof = true;  // set from reset until 16 frames in frame
  uint64_t frame_bit = 0;      // stream bit of the current frame start
  uint64_t next_word_bit = 0;  // stream bit of the next aligned word
  int word_in_frame = 0;
  int bad_fas = 0;
  uint64_t search_from = 0;  // first stream bit offset to search
  bool has_candidate = false;
  uint64_t candidate = 0;  // stream bit of the candidate FAS
  uint64_t oof_words = 0;
  uint64_t in_frame_words = 0;

  // Decode results since the failure count was last cleared, by counting cycle
  struct DecodeResult {
    uint64_t cycle;
    int lag;  // the design may count it up to this many cycles later
    bool fail;
    bool rs;
  };
  std::vector<DecodeResult> results;
  int carried_failures = 0;  // from before the clear, which the design may count after it
  bool lanes_released = false;
  bool release_pending = false;

  // Watchdog: word 0s counted in frame since the confirming FAS, and the decoded
  // blocks and RS frames that may still set the count back, with the cycles in
  // which they count
  struct WatchdogRestart {
    uint64_t cycle;
    int lag;
  };
  std::vector<uint64_t> watchdog_starts;
  std::vector<WatchdogRestart> watchdog_restarts;
  bool confirming_start = false;  // the next word 0 is that of the confirming FAS

  // Multiframe lock
  bool mf_locked = false;
  bool last_mfas_valid = false;
  int last_mfas = 0;
  int expected_mfas = 0;
  int mismatches = 0;
  int64_t frame_number = -1;  // global frame index of the current frame when locked
  int64_t frame_base = 0;

  // Mode, unknown after a flush or a reset until a vote or FORCE gives it
  Mode mode = Mode::kStaircase;
  bool mode_known = false;
  int votes_rs = 0;
  int votes_sc = 0;
  int64_t chain_start_block = -1;

  // Stored words
  struct StoredWord {
    uint64_t seq;
    uint64_t arrival;
    uint64_t departure;
    Word data;  // descrambled
    int64_t frame;  // global frame index, -1 when not in lock
    int index;      // word of the frame
    // Bits that a period cut by a flush flips at least once, and those it
    // flips an odd number of times
    Word free;
    Word cut_flips;
    bool flushed = false;
    bool early = false;
    bool departed = false;
  };
  std::deque<StoredWord> words;
  uint64_t word_seq = 0;

  struct FrameRec {
    uint64_t first_seq;
    bool in_lock;
    Mode mode;
    bool mode_known = false;
    int count = -1;  // payload count, read at departure of word 0
    bool bad_count = false;
    // Counts that the free bits of a cut period allow, and whether only some
    // of them are above 238
    std::bitset<kPayloadWords + 1> counts;
    int count_min = -1;
    bool bad_free = false;
    bool row_decoded[kFrameRows] = {false, false, false, false};
    bool row_uncorrectable[kFrameRows] = {false, false, false, false};
    int uncorrectable_codewords = 0;
    int next_client = 0;
    uint64_t departed_words = 0;
    uint64_t last_departure[kFrameWords];
    bool word_early[kFrameWords];
    Word data[kFrameWords];  // departed words
    Word start[kFrameWords];
    Word free[kFrameWords];
  };
  std::map<int64_t, FrameRec> frames;

  struct BlockRec {
    BitMatrix bits{kBlockSize};
    int filled = 0;
    bool started = false;  // bit (0, 0) arrived after the last flush
    uint64_t first_arrival = 0;
    uint64_t complete_arrival = 0;
    bool complete = false;
    Mode mode = Mode::kStaircase;
    bool in_window = false;
    bool decoded = false;            // takes flips and has a live set
    bool is_protected = false;       // decided when its flags are taken
    bool settled = false;
    bool flags_ready = false;
    bool stopped = false;            // the line stopped before its flags were taken
    bool rows_taken = false;         // row-set state read at the freeze
    uint64_t freeze_cycle = 0;
    bool clean = false;
    std::vector<uint8_t> rows;
    uint64_t first_departure = UINT64_MAX;  // known once its first word has left
    std::vector<uint8_t> flags;
    bool chain_start = false;
    bool gives_result = false;       // decoded after a decoded block or a chain start
    bool unknown_mode = false;       // a word arrived while the mode was unknown
    bool departed_early = false;     // a word departed before the block was complete
    bool frozen = false;
    bool retired = false;            // dropped from the window by a flush
    uint8_t live_periods = 0;        // bit d: its set was live in the period with the block at d
  };
  std::map<int64_t, BlockRec> blocks;
  int64_t newest_added = -1;
  bool freezes_done = false;      // some period has done its freezes
  uint64_t last_freeze_start = 0;  // start of the latest such period

  struct Period {
    uint64_t start;
    int64_t newest;  // k
    int passes;
    int veto;
    bool frozen = false;  // its freezes are done
  };
  std::deque<Period> periods;

  // Flips of the last period run, by stored word, until a flush may cut it
  struct LandedFlip {
    uint64_t seq;
    int bit;
    bool old_value;
  };
  std::vector<LandedFlip> period_flips;
  uint64_t period_flips_start = 0;
  bool have_period_flips = false;

  std::deque<ClientOut> out;

  // FRAME_CORR is a staircase part, set once a period, plus an RS part, set at
  // each frame start. Both change some cycles after the model knows them, so the
  // changes wait here with the cycle from which they show.
  struct Change {
    uint64_t cycle;
    enum Kind { kStaircase, kRs, kDegrade } kind;
    uint32_t value;
  };
  std::deque<Change> changes;
  uint32_t staircase_part = 0;
  uint32_t rs_part = 0;
  uint64_t rs_corrected = 0;  // bits RS corrections changed in this frame time
  int degraded_run = 0;
  int good_run = 0;
  bool signal_degrade = false;
  bool degrade_judged = false;  // the value of the last judgement, which may not show yet

  bool trace = std::getenv("DSN_RX_TRACE") != nullptr;

  explicit Impl(const RxConfig& c) : cfg(c) {
    latency = std::max<uint64_t>(c.latency, 1024);
    passes_reg = c.passes;
    veto_reg = c.veto_passes;
    if (c.force_mode) force_reg = c.forced_mode == Mode::kRs ? 3 : 2;
    window.set_record_flips(true);
  }

  // -------------------------------------------------------------------------

  // Frozen blocks keep their protection and row flags. Every other block loses
  // its protection, and the records stay so that their words still find them.
  void flush() {
    ++counters.flushes;
    // A period that waits for its newest block has started, so the design may
    // have landed flips of it. It runs now without set k, which never completes.
    if (!periods.empty() && periods.front().start <= now) execute(periods.front(), false);
    cut_period();
    // No period that started before the flush updates the staircase part, which
    // reads 0 from a + 9
    for (auto it = changes.begin(); it != changes.end();)
      it = it->kind == Change::kStaircase ? changes.erase(it) : std::next(it);
    changes.push_back({now + kFrameStartDelay, Change::kStaircase, 0});
    if (frame_number >= 0) frame_base = (frame_number / kMfFrames + 2) * kMfFrames;
    for (auto& kv : blocks) {
      BlockRec& b = kv.second;
      if (b.retired) continue;
      b.retired = true;
      if (b.frozen || (b.started && now + cfg.f_lead >= b.first_arrival + latency)) {
        // Its flags are final, so take them before the window goes
        if (b.in_window) take_rows(kv.first, lead_cycle(b));
        continue;
      }
      b.decoded = false;
      b.flags_ready = true;
      b.flags.assign(kBlockSize, 0);
    }
    window.clear();
    periods.clear();
    newest_added = -1;
    freezes_done = false;
    last_freeze_start = 0;
    for (StoredWord& w : words) w.flushed = true;
    mf_locked = false;
    last_mfas_valid = false;
    mismatches = 0;
    frame_number = -1;
    mode = Mode::kStaircase;
    mode_known = false;
    votes_rs = votes_sc = 0;
    chain_start_block = -1;
    clear_failures();
  }

  // Every flip of a period lands by s + T_SCHED - F_LEAD. A flush before that
  // cuts the period, and the design keeps only the flips that have landed, in
  // order for each bit, so the released words are held to the rule of the
  // specification instead of bit for bit.
  void cut_period() {
    if (!have_period_flips) return;
    have_period_flips = false;
    if (now >= period_flips_start + static_cast<uint64_t>(cfg.t_sched - cfg.f_lead)) return;
    ++counters.cut_periods;
    for (const LandedFlip& flip : period_flips) {
      if (flip.old_value)
        ++counters.cut_ones;
      else
        ++counters.cut_zeros;
      if (words.empty() || flip.seq < words.front().seq || flip.seq > words.back().seq)
        throw std::runtime_error("flip of a cut period into a departed word");
      StoredWord& w = words[flip.seq - words.front().seq];
      w.free.set_bit(flip.bit, true);
      w.cut_flips.flip_bit(flip.bit);
    }
    if (trace)
      std::printf("cut period s=%llu at %llu: %zu flips\n", static_cast<unsigned long long>(period_flips_start),
                  static_cast<unsigned long long>(now), period_flips.size());
  }

  // Aligner ------------------------------------------------------------------

  bool stream_has(uint64_t bit_end) const { return bit_end <= raw_count * kWordBits; }

  const Word& raw_word(uint64_t index) const { return raw[index - raw_base]; }

  uint64_t fas_at(uint64_t bit) const {
    const uint64_t wi = bit / kWordBits;
    const Word& lo = raw_word(wi);
    const Word& hi = (wi + 1 < raw_count) ? raw_word(wi + 1) : lo;
    return extract_bits(lo, hi, static_cast<int>(bit % kWordBits), kFasBits);
  }

  // The search looks only at bits that arrive after it starts, so a FAS seen
  // before the aligner went out of frame is no candidate. It follows one
  // candidate, the earliest match, until the FAS one frame on confirms it or
  // fails, and then goes on from the line word of that check. Returns the
  // stream bit of a confirming FAS, or UINT64_MAX.
  uint64_t search() {
    const uint64_t end = raw_count * kWordBits;
    for (uint64_t b = search_from; b + kFasBits <= end; ++b) {
      if (has_candidate) {
        const uint64_t check = candidate + kFrameBits;
        if (check + kFasBits > end) break;
        b = check;
        has_candidate = false;
        if (fas_at(b) == kFasValue) {
          search_from = b + 1;
          return b;
        }
        search_from = b / kWordBits * kWordBits;
        b = search_from - 1;
        continue;
      }
      if (fas_at(b) != kFasValue) continue;
      has_candidate = true;
      candidate = b;
      search_from = b + 1;
    }
    if (has_candidate) return UINT64_MAX;
    const uint64_t next = end >= kFasBits ? end - kFasBits + 1 : 0;
    search_from = std::max(search_from, next);
    return UINT64_MAX;
  }

  // The deskew unit lost its lock: the position goes, so the next frame found
  // is a new one and flushes the window
  void force_out_of_frame() {
    if (in_frame) ++counters.oof_events;
    clear_failures();
    restart_watchdog();
    in_frame = false;
    have_position = false;
    bad_fas = 0;
    has_candidate = false;
    search_from = raw_count * kWordBits;
  }

  // The confirming FAS starts the first aligned frame; the candidate one
  // frame earlier has passed and is not delivered.
  void adopt(uint64_t b) {
    has_candidate = false;
    const bool same = have_position && b >= frame_bit && (b - frame_bit) % kFrameBits == 0;
    in_frame = true;
    bad_fas = 0;
    restart_watchdog();
    confirming_start = true;
    if (same) {
      clear_failures();
      return;
    }
    // The new frame starts at b; words already built at the old place stay
    flush();
    have_position = true;
    frame_bit = b;
    next_word_bit = b;
    word_in_frame = 0;
  }

  void line_word(uint64_t cycle, const Word& w) {
    raw.push_back(w);
    raw_cycle.push_back(cycle);
    ++raw_count;
    while (raw.size() > 4) {
      raw.pop_front();
      raw_cycle.pop_front();
      ++raw_base;
    }

    // The count in frame starts with the word after the confirming FAS, so LOF clears
    // with the word that completes the FAS ending the 16th frame in frame
    if (in_frame) {
      ++in_frame_words;
      oof_words = 0;
      if (lof && in_frame_words >= static_cast<uint64_t>(cfg.lof_frames) * kFrameWords) lof = false;
    } else {
      ++oof_words;
      in_frame_words = 0;
      if (!lof && oof_words >= static_cast<uint64_t>(cfg.lof_frames) * kFrameWords) {
        lof = true;
        ++counters.lof_events;
      }
    }

    // A new position's word 0 takes the place of the old word that completes in the
    // same line word. When the confirming FAS completes a line word earlier, the old
    // word of this line word is still built.
    const uint64_t confirmed = in_frame ? UINT64_MAX : search();
    if (confirmed != UINT64_MAX) {
      const uint64_t first_word_end = (confirmed + kWordBits - 1) / kWordBits;
      while (have_position && stream_has(next_word_bit + kWordBits) &&
             (next_word_bit + kWordBits - 1) / kWordBits < first_word_end)
        next_aligned_word(cycle);
      adopt(confirmed);
    }

    // Aligned words complete in this cycle
    while (have_position && stream_has(next_word_bit + kWordBits)) next_aligned_word(cycle);
  }

  void next_aligned_word(uint64_t cycle) {
    const uint64_t wi = next_word_bit / kWordBits;
    const int offset = static_cast<int>(next_word_bit % kWordBits);
    const Word& lo = raw_word(wi);
    const Word aligned = offset ? shifted_word(lo, raw_word(wi + 1), offset) : lo;
    aligned_word(cycle, aligned);
    next_word_bit += kWordBits;
    if (++word_in_frame == kFrameWords) {
      word_in_frame = 0;
      frame_bit = next_word_bit;
    }
  }

  // One frame-aligned word ---------------------------------------------------

  void aligned_word(uint64_t cycle, const Word& raw_aligned) {
    const int i = word_in_frame;
    note_arrival(cycle);
    Word plain = raw_aligned;
    plain ^= keystream()[i];

    if (i == 0) frame_start(cycle, raw_aligned, plain);

    // Window memory: a word still stored 2,560 words back leaves early
    StoredWord sw;
    sw.seq = word_seq++;
    sw.arrival = cycle;
    sw.departure = cycle + latency;
    sw.data = plain;
    sw.frame = mf_locked ? frame_number : -1;
    sw.index = i;
    words.push_back(sw);
    if (words.size() > static_cast<size_t>(cfg.window_words)) {
      // The arriving word takes the place of one that has not left yet, which
      // leaves in this cycle
      StoredWord& old = words.front();
      old.early = true;
      old.departure = cycle;
      ++counters.early_departures;
      leave(old);
      words.pop_front();
    }

    if (sw.frame >= 0) {
      FrameRec& fr = frames[sw.frame];
      if (i == 0) {
        fr.first_seq = sw.seq;
        fr.in_lock = true;
        fr.mode = mode;
        fr.mode_known = mode_known;
        for (int k = 0; k < kFrameWords; ++k) {
          fr.last_departure[k] = 0;
          fr.word_early[k] = false;
        }
      }
      place_bits(cycle, sw.frame, i, plain);
      // RS: a frame row is decoded when its last word has arrived
      for (int r = 0; r < kFrameRows; ++r) {
        const int last = ((r + 1) * kRowBytes - 1) / kWordBytes;
        if (i == last && fr.mode_known && fr.mode == Mode::kRs) decode_rs_row(cycle, sw.frame, r);
      }
    }
  }

  void frame_start(uint64_t cycle, const Word& raw_aligned, const Word& plain) {
    ++counters.frames_in;

    // Alignment word in frame. A position whose frames do not decode is left at
    // this FAS too, and the search then goes on from the bit after it, also when
    // the FAS is the fifth bad one.
    if (in_frame) {
      const bool undecodable = !cfg.four_lane && failures_reached(cycle);
      const bool no_pass = watchdog_expired(cycle);
      if (no_pass) {
        ++counters.watchdog_exits;
        restart_watchdog();
        if (cfg.four_lane && !lanes_released) {
          lanes_released = true;
          release_pending = true;
        }
      }
      const int errors = __builtin_popcountll((extract_bits(raw_aligned, raw_aligned, 0, kFasBits)) ^ kFasValue);
      const bool exit_by_decoding = undecodable || (no_pass && !cfg.four_lane);
      bool leave = exit_by_decoding;
      if (errors <= cfg.fas_tolerance) {
        bad_fas = 0;
      } else if (++bad_fas >= cfg.oof_frames) {
        leave = true;
      }
      if (leave) {
        in_frame = false;
        ++counters.oof_events;
        if (undecodable) ++counters.decode_exits;
        clear_failures();
        restart_watchdog();
        has_candidate = false;
        search_from = exit_by_decoding ? frame_bit + kFasBits : raw_count * kWordBits;
      }
    }

    // Multiframe lock
    const int mfas = plain.byte(6);
    const Mode announced = __builtin_popcount(plain.byte(7)) >= 4 ? Mode::kRs : Mode::kStaircase;
    if (!mf_locked) {
      if (in_frame && last_mfas_valid && mfas == (last_mfas + 1) % kMfFrames) {
        mf_locked = true;
        expected_mfas = mfas;
        mismatches = 0;
        // A new lock starts a fresh range of frame numbers
        frame_number = frame_base + mfas;
        votes_rs = votes_sc = 0;
        mode_boundary(true);
      }
      last_mfas_valid = in_frame;
      last_mfas = mfas;
    } else {
      // The expected MFAS runs on from the previous expected value, so one
      // bad MFAS costs one mismatch, and the frame keeps its expected number.
      // The frame that completes the lock pair is in lock; the frame whose
      // mismatch loses the lock is not.
      expected_mfas = (expected_mfas + 1) % kMfFrames;
      ++frame_number;
      if (mfas == expected_mfas) {
        mismatches = 0;
      } else if (++mismatches >= cfg.mf_unlock_frames) {
        flush();
        last_mfas_valid = in_frame;
        last_mfas = mfas;
        frame_time_ends();
        return;
      }
      if (expected_mfas == 0) mode_boundary(false);
    }
    if (mf_locked) {
      if (announced == Mode::kRs)
        ++votes_rs;
      else
        ++votes_sc;
    }
    frame_time_ends();
  }

  // The RS part and the signal-degrade judgement show from a + 9, after any flush
  // that the same word carries
  void frame_time_ends() {
    const uint64_t shows = now + kFrameStartDelay;
    changes.push_back({shows, Change::kRs, static_cast<uint32_t>(std::min<uint64_t>(rs_corrected, 0xffffffffu))});
    rs_corrected = 0;
    const bool degraded = frame_corr_at(shows) > cfg.sd_threshold;
    const int need = std::max(1, cfg.sd_frames);
    if (degraded) {
      good_run = 0;
      if (++degraded_run >= need) degrade_judged = true;
    } else {
      degraded_run = 0;
      if (++good_run >= need) degrade_judged = false;
    }
    changes.push_back({shows, Change::kDegrade, degrade_judged});
  }

  // Mode decision at the start of a multiframe, and at lock where only FORCE
  // can make the mode known. A tie keeps the mode, known or not.
  void mode_boundary(bool at_lock) {
    const Mode before = mode;
    const bool known_before = mode_known;
    if (force_reg == 2 || force_reg == 3) {
      mode = force_reg == 3 ? Mode::kRs : Mode::kStaircase;
      mode_known = true;
    } else if (!at_lock && votes_rs != votes_sc) {
      mode = votes_rs > votes_sc ? Mode::kRs : Mode::kStaircase;
      mode_known = true;
    }
    if (!at_lock) votes_rs = votes_sc = 0;
    // A switch between known modes starts a chain, a mode that becomes known does not
    if (known_before && mode == Mode::kStaircase && before == Mode::kRs && expected_mfas == 0)
      chain_start_block = (frame_number / kMfFrames) * kBlocksPerMf;
  }

  // Block assembly -------------------------------------------------------------

  void place_bits(uint64_t cycle, int64_t frame, int index, const Word& plain) {
    const auto& places = frame_places();
    const int64_t mf = frame / kMfFrames;
    const int f = static_cast<int>(frame % kMfFrames);
    const FrameRec& fr = frames[frame];
    int64_t last_block = -1;
    BlockRec* rec = nullptr;
    for (int b = 0; b < kWordBits; ++b) {
      const int n = index * kWordBits + b;
      const BitPlace pl = places[n];
      const int u = kSlotsPerFrame * f + pl.slot;
      const int64_t g = mf * kBlocksPerMf + u / kBlockSize;
      const int row = u % kBlockSize;
      if (g != last_block) {
        last_block = g;
        rec = &blocks[g];
        rec->mode = fr.mode;
        if (!fr.mode_known) rec->unknown_mode = true;
      }
      if (row == 0 && pl.column == 0) {
        rec->started = true;
        rec->first_arrival = cycle;
        period_start(cycle, g);
      }
      if (!rec->started) continue;
      if (plain.bit(b)) rec->bits.set(row, pl.column, true);
      ++rec->filled;
      if (row == kBlockSize - 1 && pl.column == kBlockSize - 1) {
        rec->complete = true;
        rec->complete_arrival = cycle;
      }
    }
    // Blocks completed by this word join the window in order
    for (auto& kv : blocks) {
      if (kv.second.retired || !kv.second.complete || kv.second.in_window) continue;
      if (kv.first == newest_added + 1 || newest_added < 0) add_block(kv.first);
    }
  }

  // Whole blocks: every word in lock while the mode was known to be staircase
  bool whole(int64_t g) const {
    auto it = blocks.find(g);
    if (it == blocks.end()) return false;
    const BlockRec& b = it->second;
    return b.complete && b.filled == kBlockBits && !b.unknown_mode && b.mode == Mode::kStaircase;
  }

  void add_block(int64_t g) {
    BlockRec& b = blocks[g];
    const bool staircase = b.mode == Mode::kStaircase && !b.unknown_mode;
    const bool chain = staircase && g == chain_start_block;
    const bool previous_ok = chain || whole(g - 1);
    // A block whose words started leaving before it was complete was never
    // decodable through its row set, so it is not decoded
    b.decoded = whole(g) && previous_ok && !b.departed_early &&
                b.complete_arrival + cfg.f_lead < b.first_arrival + latency;
    auto previous = blocks.find(g - 1);
    b.gives_result = b.decoded && (chain || (previous != blocks.end() && previous->second.decoded));
    b.chain_start = chain;
    if (newest_added >= 0 && g != newest_added + 1) throw std::runtime_error("block order");
    window.add_block(g, b.bits, chain, b.decoded);
    bool flips = b.decoded;
    window.set_flips_allowed(g, flips);
    // Study option only: the first whole block after a flush takes flips
    if (whole(g) && !previous_ok && cfg.first_block_column_flips) window.set_flips_allowed(g, true);
    b.in_window = true;
    newest_added = g;

    // The newest block of a period completes after its start, so the freezes done
    // there could not see it. It is frozen from that start on all the same when its
    // first word departs before s + T_SCHED, which a short L brings about.
    if (freezes_done && b.started &&
        b.first_arrival + latency < last_freeze_start + static_cast<uint64_t>(cfg.t_sched))
      freeze_block(g, last_freeze_start);
  }

  void period_start(uint64_t cycle, int64_t new_block) {
    Period p;
    p.start = cycle;
    p.newest = new_block - 1;
    p.passes = passes_reg;
    p.veto = veto_reg;
    periods.push_back(p);
  }

  // A pending period runs once set k is complete or C_WAIT has passed. The wait
  // includes cycle s + C_WAIT, because push() lets time pass up to an arrival
  // before it takes the word, and B_k completing in that cycle keeps set k live.
  void run_periods(uint64_t t) {
    while (!periods.empty()) {
      Period& p = periods.front();
      auto it = blocks.find(p.newest);
      const bool complete = it != blocks.end() && it->second.complete && it->second.complete_arrival <= p.start + cfg.c_wait;
      if (!complete && t <= p.start + cfg.c_wait) return;
      execute(p, complete);
      periods.pop_front();
    }
  }

  // Freezes of a period, done at its start so that the results of the blocks are
  // known at the frame starts that follow
  void freeze_for(Period& p) {
    if (p.frozen) return;
    p.frozen = true;
    freezes_done = true;
    last_freeze_start = std::max(last_freeze_start, p.start);
    for (auto& kv : blocks) {
      if (!kv.second.in_window || kv.second.retired || kv.second.frozen) continue;
      const bool by_time = kv.second.first_arrival + latency < p.start + static_cast<uint64_t>(cfg.t_sched);
      if (kv.first <= p.newest - 4 || by_time) freeze_block(kv.first, p.start);
    }
  }

  // Freezes due by `t`: period starts, then blocks whose row flags are taken. A
  // block that passes its F_LEAD point takes no flip after it, and every period
  // that could land one before it has run.
  void settle_freezes(uint64_t t) {
    for (Period& p : periods) {
      if (p.start > t) break;
      freeze_for(p);
    }
    for (auto& kv : blocks) {
      BlockRec& b = kv.second;
      if (!b.in_window || b.retired || b.frozen || b.rows_taken || !b.decoded) continue;
      if (lead_cycle(b) <= t) take_rows(kv.first, lead_cycle(b));
    }
  }

  void execute(Period& p, bool newest_complete) {
    const int64_t k = p.newest;
    freeze_for(p);
    WindowConfig wc = window.config();
    wc.passes = p.passes;
    wc.veto_passes = p.veto;
    // Set k live but complete after C_LATE
    auto newest = blocks.find(k);
    wc.one_pass_fewer = newest_complete && newest != blocks.end() && newest->second.in_window &&
                        newest->second.decoded && !newest->second.frozen &&
                        newest->second.complete_arrival > p.start + static_cast<uint64_t>(cfg.c_late);
    wc.g_max = cfg.g_max;
    for (int i = 0; i < 4; ++i) wc.order[i] = cfg.pass_order[i];
    window.set_config(wc);
    const PeriodStats st = window.run_period(k, newest_complete);
    note_live_sets(k, newest_complete);
    if (trace) {
      std::printf("period s=%llu k=%lld newest_complete=%d live:", static_cast<unsigned long long>(p.start),
                  static_cast<long long>(k), newest_complete);
      for (int d = 0; d < 4; ++d) {
        auto it = blocks.find(k - d);
        std::printf(" %d", it != blocks.end() && ((it->second.live_periods >> d) & 1));
      }
      std::printf(" passes=%d groups=%d flips=%d xveto=%d fveto=%d budget=%d\n", st.passes_run, st.groups_issued,
                  st.flips, st.veto_crossing, st.veto_frozen, st.budget_hit);
    }
    counters.vetoes_crossing += st.veto_crossing;
    counters.vetoes_frozen += st.veto_frozen;
    counters.vetoes_chain += st.veto_chain;
    counters.vetoes_status += st.veto_status;
    if (st.budget_hit) ++counters.budget_hits;
    counters.fresh_groups += st.groups_fresh;
    period_flips.clear();
    period_flips_start = p.start;
    have_period_flips = true;
    apply_flips();
    // The staircase part takes half the period's flips once they are all counted
    const uint64_t shows = p.start + static_cast<uint64_t>(cfg.t_sched) + kCounterDelay;
    changes.push_back({shows, Change::kStaircase, static_cast<uint32_t>(period_flips.size() / 2)});
  }

  // Live sets of the period with newest set k, as run_period takes them
  void note_live_sets(int64_t k, bool newest_complete) {
    for (int d = 0; d < 4; ++d) {
      auto it = blocks.find(k - d);
      if (it == blocks.end() || !it->second.in_window || !it->second.decoded || window.frozen(k - d)) continue;
      if (d == 0 && !newest_complete) continue;
      it->second.live_periods |= static_cast<uint8_t>(1u << d);
    }
  }

  // FRAME_CORR as it reads in `cycle`, which lies at most a few cycles past the
  // model's time
  uint32_t frame_corr_at(uint64_t cycle) const {
    refuse_past(cycle);
    uint32_t staircase = staircase_part;
    uint32_t rs = rs_part;
    for (const Change& c : changes) {
      if (c.cycle > cycle) continue;
      if (c.kind == Change::kStaircase) staircase = c.value;
      if (c.kind == Change::kRs) rs = c.value;
    }
    return staircase + rs;
  }

  bool degrade_at(uint64_t cycle) const {
    refuse_past(cycle);
    bool degrade = signal_degrade;
    for (const Change& c : changes)
      if (c.cycle <= cycle && c.kind == Change::kDegrade) degrade = c.value != 0;
    return degrade;
  }

  // A change is dropped from the list once the model's time reaches it, so a cycle
  // before that time could read a value it did not yet hold. Such a query is refused.
  void refuse_past(uint64_t cycle) const {
    if (cycle < now) throw std::logic_error("register value asked for a cycle before the receive model's time");
  }

  // Changes that show by `cycle` take effect, in the order they were made
  void apply_changes(uint64_t cycle) {
    for (auto it = changes.begin(); it != changes.end();) {
      if (it->cycle > cycle) {
        ++it;
        continue;
      }
      if (it->kind == Change::kStaircase) staircase_part = it->value;
      if (it->kind == Change::kRs) rs_part = it->value;
      if (it->kind == Change::kDegrade) signal_degrade = it->value != 0;
      it = changes.erase(it);
    }
  }

  void freeze_block(int64_t g, uint64_t period_start) {
    window.freeze(g);
    BlockRec& b = blocks[g];
    take_rows(g, std::min(period_start, lead_cycle(b)));
    b.frozen = true;
  }

  // Positions that do not decode -----------------------------------------------------

  void add_result(uint64_t cycle, int lag, bool fail, bool rs) {
    ++(fail ? counters.decode_failures : counters.decode_passes);
    if (!in_frame) return;
    auto at = results.end();
    while (at != results.begin() && (at - 1)->cycle > cycle) --at;
    // A block and an RS frame counted in one cycle, around a mode switch, are one
    // result that fails only when both fail
    if (at != results.begin() && (at - 1)->cycle == cycle && (at - 1)->rs != rs) {
      (at - 1)->fail &= fail;
    } else {
      results.insert(at, DecodeResult{cycle, lag, fail, rs});
    }
    if (cfg.four_lane && !lanes_released && failures_reached(UINT64_MAX)) {
      lanes_released = true;
      release_pending = true;
    }
  }

  // The design may count a result before the clear or after it, so the failures
  // at the end of the results that it may still count are carried
  void clear_failures() {
    int carried = 0;
    for (const DecodeResult& result : results) {
      if (result.cycle + result.lag < now) continue;
      carried = result.fail ? carried + 1 : 0;
    }
    carried_failures = carried;
    results.clear();
    lanes_released = false;
  }

  // Whether the count has reached its limit at cycle t. The model counts every
  // result in its own cycle. When a result that the design may count later,
  // or a failure carried over a clear, would change the answer, the frame start
  // is counted as unsure.
  bool failures_reached(uint64_t t) {
    size_t sure = 0;
    while (sure < results.size() && results[sure].cycle + results[sure].lag < t) ++sure;
    size_t possible = sure;
    while (possible < results.size() && results[possible].cycle <= t) ++possible;
    bool any_reached = false;
    bool any_short = false;
    for (size_t n = sure; n <= possible; ++n) {
      int run = 0;
      while (run < static_cast<int>(n) && results[n - 1 - run].fail) ++run;
      const int most = run == static_cast<int>(n) ? run + carried_failures : run;
      (run >= cfg.fail_limit ? any_reached : any_short) = true;
      (most >= cfg.fail_limit ? any_reached : any_short) = true;
    }
    if (any_reached && any_short && t != UINT64_MAX) ++counters.decode_unsure;
    int run = 0;
    while (run < static_cast<int>(possible) && results[possible - 1 - run].fail) ++run;
    return run >= cfg.fail_limit;
  }

  void restart_watchdog() {
    watchdog_starts.clear();
    watchdog_restarts.clear();
    confirming_start = false;
  }

  // Every decoded block and every RS frame with all four rows decoded, whatever
  // its result, counted in `cycle` or up to `lag` cycles later
  void decoded_for_watchdog(uint64_t cycle, int lag) {
    if (in_frame) watchdog_restarts.push_back(WatchdogRestart{cycle, lag});
  }

  // Counts the word 0 that arrives in cycle t and tells whether it is the limit-th
  // since the last restart. A restart in cycle t is counted first. The model counts
  // each restart in its own cycle; where one counted as late as its bound allows
  // would change the answer, the frame start is counted as unsure.
  bool watchdog_expired(uint64_t t) {
    if (confirming_start) {
      confirming_start = false;
      return false;
    }
    watchdog_starts.push_back(t);
    uint64_t own = 0, sure = 0;
    bool have_own = false, have_sure = false;
    for (const WatchdogRestart& restart : watchdog_restarts) {
      if (restart.cycle <= t && (!have_own || restart.cycle > own)) {
        own = restart.cycle;
        have_own = true;
      }
      if (restart.cycle + restart.lag < t && (!have_sure || restart.cycle > sure)) {
        sure = restart.cycle;
        have_sure = true;
      }
    }
    auto since = [&](bool have, uint64_t cycle) {
      if (!have) return watchdog_starts.size();
      return static_cast<size_t>(std::count_if(watchdog_starts.begin(), watchdog_starts.end(),
                                               [cycle](uint64_t start) { return start > cycle; }));
    };
    const size_t limit = static_cast<size_t>(cfg.watchdog_frames);
    const bool expired = since(have_own, own) >= limit;
    if (expired != (since(have_sure, sure) >= limit)) ++counters.decode_unsure;

    // Word 0s before a restart that is sure by now no longer count
    if (have_sure) {
      watchdog_starts.erase(std::remove_if(watchdog_starts.begin(), watchdog_starts.end(),
                                           [sure](uint64_t start) { return start <= sure; }),
                            watchdog_starts.end());
      watchdog_restarts.erase(std::remove_if(watchdog_restarts.begin(), watchdog_restarts.end(),
                                             [sure](const WatchdogRestart& restart) { return restart.cycle < sure; }),
                              watchdog_restarts.end());
    }
    return expired;
  }

  // Line stops -------------------------------------------------------------------

  // The line is stopped from the T_STOP-th cycle in a row without an aligned
  // arrival up to the next arrival, which is not stopped itself
  void note_arrival(uint64_t cycle) {
    const uint64_t t_stop = static_cast<uint64_t>(std::max(1, cfg.t_stop));
    if (any_aligned && cycle >= last_aligned + t_stop + 1) stops.push_back({last_aligned + t_stop, cycle});
    while (stops.size() > 64) stops.pop_front();
    any_aligned = true;
    last_aligned = cycle;
  }

  // Whether the line was stopped in any cycle from `from` to `to`, both included.
  // Callers ask only about cycles up to the model's time.
  bool stopped_between(uint64_t from, uint64_t to) const {
    for (const Stop& s : stops)
      if (s.begin <= to && s.end > from) return true;
    if (!any_aligned) return false;
    const uint64_t begin = last_aligned + static_cast<uint64_t>(std::max(1, cfg.t_stop));
    const uint64_t end = arrival_pending ? pending_cycle : UINT64_MAX;
    return begin < end && begin <= to && end > from;
  }

  // F_LEAD cycles before the first word of the block leaves
  uint64_t lead_cycle(const BlockRec& b) const {
    const uint64_t departure = std::min(b.first_departure, b.first_arrival + latency);
    return departure - static_cast<uint64_t>(cfg.f_lead);
  }

  // The row set cannot change once the block freezes, so its state is read
  // then, also for a block that a flush keeps. A block that is not frozen at a
  // period start freezes F_LEAD cycles before its first word leaves.
  void take_rows(int64_t g, uint64_t freeze_cycle) {
    BlockRec& b = blocks[g];
    if (b.rows_taken || !b.in_window || !b.decoded) return;
    b.rows_taken = true;
    b.freeze_cycle = freeze_cycle;
    b.rows = window.nonzero_components(g);
    b.clean = true;
    int nonzero = 0;
    for (uint8_t f : b.rows) {
      b.clean &= f == 0;
      nonzero += f != 0;
    }
    decoded_for_watchdog(freeze_cycle, cfg.block_result_lag);
    if (b.gives_result)
      add_result(freeze_cycle, cfg.block_result_lag, nonzero >= cfg.fail_rows, false);
    else
      ++counters.decode_no_result;
  }

  // Row flags and protection are taken F_LEAD cycles before the first word of
  // the block leaves. The model decides them when its first word leaves, or
  // later when a word or the next block asks, since only then is every stop up
  // to that cycle known. UNCORR_ROWS counts the rows at the freeze with the
  // protection as it stands then, so a block that a later stop leaves
  // unprotected keeps its rows in the count.
  void compute_flags(int64_t g) {
    BlockRec& b = blocks[g];
    if (b.flags_ready) return;
    take_rows(g, lead_cycle(b));
    b.flags_ready = true;
    b.flags.assign(kBlockSize, 0);
    if (!b.in_window || !b.decoded) return;

    // A decoded block is protected after a chain start or a settled block, and
    // settles when it is protected or freezes with every row component zero
    bool after_settled = b.chain_start;
    auto previous = blocks.find(g - 1);
    if (!after_settled && previous != blocks.end()) {
      compute_flags(g - 1);
      after_settled = previous->second.settled;
    }
    // A stop between its first arrival and its flags takes the protection,
    // whatever the block before it, and so does a set that was not live at
    // d = 0, 1, 2 and 3. The periods are all known at the freeze, so the count
    // of flagged rows follows them too.
    b.stopped = stopped_between(b.first_arrival, lead_cycle(b));
    const bool four_periods = b.live_periods == 0xf;
    b.is_protected = after_settled && four_periods && !b.stopped;
    b.settled = b.is_protected || b.clean;
    if (after_settled && four_periods && !stopped_between(b.first_arrival, b.freeze_cycle))
      for (uint8_t f : b.rows) counters.uncorrectable_rows += f;
    if (b.is_protected) b.flags = b.rows;
  }

  // Corrected ones and zeros go by the bit value just before each flip. The
  // model applies a period's flips when it runs the period, so a count read in
  // mid-period is not cycle exact; the totals after s + T_SCHED are.
  void apply_flips() {
    for (const FlipRecord& fl : window.take_flips()) {
      const int64_t mf = fl.block / kBlocksPerMf;
      const int u = static_cast<int>(fl.block % kBlocksPerMf) * kBlockSize + fl.row;
      const int64_t frame = mf * kMfFrames + u / kSlotsPerFrame;
      const int n = slot_bit_position(u % kSlotsPerFrame, fl.column);
      StoredWord* w = stored(frame, n / kWordBits);
      if (!w || w->departed) throw std::runtime_error("flip into a departed word");
      w->data.flip_bit(n % kWordBits);
      period_flips.push_back({w->seq, n % kWordBits, fl.old_value});
      if (fl.old_value)
        ++counters.corrected_ones;
      else
        ++counters.corrected_zeros;
    }
  }

  StoredWord* stored(int64_t frame, int index) {
    auto it = frames.find(frame);
    if (it == frames.end()) return nullptr;
    const uint64_t seq = it->second.first_seq + index;
    if (words.empty() || seq < words.front().seq || seq > words.back().seq) return nullptr;
    return &words[seq - words.front().seq];
  }

  // RS ---------------------------------------------------------------------------

  void decode_rs_row(uint64_t cycle, int64_t frame, int r) {
    if (!cfg.rs_codec) return;
    FrameRec& fr = frames[frame];
    std::vector<uint8_t> row(kRowBytes);
    for (int j = 0; j < kRowBytes; ++j) {
      const int fb = r * kRowBytes + j;
      StoredWord* w = stored(frame, fb / kWordBytes);
      if (!w || w->departed || w->flushed) return;  // not decoded
      row[j] = w->data.byte(fb % kWordBytes);
    }
    std::vector<uint8_t> before = row;
    RsResult res[kRsInterleave];
    RsCodec::instance().decode_row(row.data(), res);
    fr.row_decoded[r] = true;
    for (int i = 0; i < kRsInterleave; ++i)
      if (!res[i].ok) {
        fr.row_uncorrectable[r] = true;
        ++fr.uncorrectable_codewords;
        ++counters.uncorrectable_codewords;
      }
    bool all_rows = true;
    for (bool decoded : fr.row_decoded) all_rows &= decoded;
    if (r == kFrameRows - 1 && all_rows) {
      decoded_for_watchdog(cycle, cfg.rs_result_lag);
      add_result(cycle, cfg.rs_result_lag, fr.uncorrectable_codewords == kFrameRows * kRsInterleave, true);
    }
    for (int j = 0; j < kRowBytes; ++j) {
      const uint8_t diff = row[j] ^ before[j];
      if (!diff) continue;
      const int fb = r * kRowBytes + j;
      StoredWord* w = stored(frame, fb / kWordBytes);
      w->data.set_byte(fb % kWordBytes, row[j]);
      counters.corrected_ones += __builtin_popcount(diff & before[j]);
      counters.corrected_zeros += __builtin_popcount(diff & ~before[j]);
      rs_corrected += __builtin_popcount(diff);
    }
  }

  // Departures and the deframer ------------------------------------------------

  void depart(uint64_t t) {
    while (!words.empty() && words.front().departure <= t) {
      leave(words.front());
      words.pop_front();
    }
  }

  void leave(StoredWord& w) {
    w.departed = true;
    if (w.frame < 0) return;
    FrameRec& fr = frames[w.frame];
    fr.last_departure[w.index] = w.departure;
    fr.word_early[w.index] = w.early;
    fr.data[w.index] = w.data;
    fr.start[w.index] = w.data;
    fr.start[w.index] ^= w.cut_flips;
    fr.free[w.index] = w.free;
    if (w.index == 0) {
      read_count(fr);
      ++counters.frames_out;
    }
    // Row flags of every block this word touches are final now
    touch_blocks(w.frame, w.index, w.departure, w.arrival);
    fr.departed_words = std::max<uint64_t>(fr.departed_words, w.index + 1);

    // Client words whose last byte has left
    const auto& maps = payload_maps();
    while (fr.count >= 0 && fr.next_client < fr.count && maps[fr.next_client].last_line_word <= w.index) {
      emit_client(w.frame, fr, fr.next_client);
      ++fr.next_client;
    }
    if (w.index == kFrameWords - 1) frames.erase(w.frame);
  }

  // Payload count from the start value and any subset of its free bits
  void read_count(FrameRec& fr) {
    const int start = fr.start[0].byte(8);
    const int free = fr.free[0].byte(8);
    bool good = false;
    bool bad = false;
    fr.counts.reset();
    for (int subset = free;; subset = (subset - 1) & free) {
      const int count = start ^ subset;
      fr.counts.set(std::min(count, kPayloadWords));
      (count > kPayloadWords ? bad : good) = true;
      if (subset == 0) break;
    }
    fr.count_min = kPayloadWords;
    fr.count = 0;
    for (int n = 0; n <= kPayloadWords; ++n) {
      if (!fr.counts.test(n)) continue;
      fr.count_min = std::min(fr.count_min, n);
      fr.count = n;
    }
    fr.bad_count = bad && !good;
    fr.bad_free = bad && good;
  }

  void touch_blocks(int64_t frame, int index, uint64_t departure, uint64_t arrival) {
    const auto& places = frame_places();
    const int64_t mf = frame / kMfFrames;
    const int f = static_cast<int>(frame % kMfFrames);
    const int first_slot = places[index * kWordBits].slot;
    const int last_slot = places[index * kWordBits + kWordBits - 1].slot;
    for (int s : {first_slot, last_slot}) {
      const int u = kSlotsPerFrame * f + s;
      const int64_t g = mf * kBlocksPerMf + u / kBlockSize;
      auto it = blocks.find(g);
      if (it == blocks.end()) continue;
      BlockRec& b = it->second;
      if (!b.complete) b.departed_early = true;
      if (b.started && b.first_arrival == arrival) b.first_departure = std::min(b.first_departure, departure);
      if (b.in_window) compute_flags(g);
    }
  }

  void emit_client(int64_t frame, FrameRec& fr, int m) {
    const auto& map = payload_maps()[m];
    ClientOut c;
    uint64_t leave_cycle = 0;
    bool early = false;
    for (int lw = map.first_line_word; lw <= map.last_line_word; ++lw) {
      leave_cycle = std::max(leave_cycle, fr.last_departure[lw]);
      early |= fr.word_early[lw];
    }
    for (int b = 0; b < kWordBytes; ++b) {
      const int j = payload_frame_byte(m * kWordBytes + b);
      c.data.set_byte(b, fr.data[j / kWordBytes].byte(j % kWordBytes));
      c.start.set_byte(b, fr.start[j / kWordBytes].byte(j % kWordBytes));
      c.free.set_byte(b, fr.free[j / kWordBytes].byte(j % kWordBytes));
    }
    c.cycle = leave_cycle + cfg.d_rx;
    c.last = fr.counts.test(m + 1);
    bool more = false;
    for (int n = m + 2; n <= kPayloadWords; ++n) more |= fr.counts.test(n);
    c.last_free = c.last && more;
    c.optional = m >= fr.count_min;
    uint8_t user = 0;
    if (m == 0) user |= kUserFrameStart;
    if (fr.bad_count) user |= kUserUncorrectable;
    if (fr.bad_free) {
      user |= kUserUncorrectable;
      c.user_free |= kUserUncorrectable;
    }
    if (early) user |= kUserUnprotected;
    if (!fr.mode_known) {
      user |= kUserUnprotected;
    } else if (fr.mode == Mode::kRs) {
      user |= kUserRsMode;
      for (int r = map.first_row; r <= map.last_row; ++r) {
        if (!fr.row_decoded[r]) user |= kUserUnprotected;
        if (fr.row_uncorrectable[r]) user |= kUserUncorrectable;
      }
    } else {
      const int64_t mf = frame / kMfFrames;
      const int f = static_cast<int>(frame % kMfFrames);
      for (int s : map.slots) {
        const int u = kSlotsPerFrame * f + s;
        const int64_t g = mf * kBlocksPerMf + u / kBlockSize;
        auto it = blocks.find(g);
        if (it == blocks.end() || !it->second.in_window || !it->second.decoded) {
          user |= kUserUnprotected;
          continue;
        }
        compute_flags(g);
        if (!it->second.is_protected) {
          user |= kUserUnprotected;
          continue;
        }
        if (it->second.flags[u % kBlockSize]) user |= kUserUncorrectable;
      }
    }
    c.user = user;
    ++counters.client_words;
    out.push_back(c);
  }

  // Time ---------------------------------------------------------------------------

  void advance(uint64_t t) {
    run_periods(t);
    settle_freezes(t);
    depart(t);
    release_blocks();
    now = t;
    apply_changes(t);
  }

  // Blocks two behind the oldest stored word are gone from the line side
  void release_blocks() {
    if (words.empty() || words.front().frame < 0) return;
    const StoredWord& w = words.front();
    const int u = kSlotsPerFrame * static_cast<int>(w.frame % kMfFrames) + frame_places()[w.index * kWordBits].slot;
    const int64_t oldest = (w.frame / kMfFrames) * kBlocksPerMf + u / kBlockSize;
    while (!blocks.empty() && blocks.begin()->first < oldest - 1) {
      const int64_t g = blocks.begin()->first;
      if (g >= newest_added) break;
      if (window.has(g)) window.release(g);
      blocks.erase(blocks.begin());
    }
  }
};

// ---------------------------------------------------------------------------

RxModel::RxModel(const RxConfig& config) : impl_(new Impl(config)) {}
RxModel::~RxModel() { delete impl_; }

void RxModel::push(uint64_t cycle, const Word& word) {
  if (impl_->started && cycle <= impl_->last_push) throw std::runtime_error("arrival cycles must increase");
  if (cycle < impl_->now) throw std::runtime_error("arrival before the model's time");
  impl_->started = true;
  impl_->last_push = cycle;
  impl_->arrival_pending = impl_->have_position;
  impl_->pending_cycle = cycle;
  impl_->advance(cycle);
  impl_->arrival_pending = false;
  impl_->line_word(cycle, word);
  impl_->advance(cycle);
}

void RxModel::advance(uint64_t cycle) {
  if (cycle >= impl_->now) impl_->advance(cycle);
}

bool RxModel::pop(ClientOut& out) {
  if (impl_->out.empty()) return false;
  out = impl_->out.front();
  impl_->out.pop_front();
  return true;
}

Counters RxModel::counters() const { return impl_->counters; }

RxStatus RxModel::status() const {
  RxStatus s;
  s.in_frame = impl_->in_frame;
  s.lof = impl_->lof;
  s.mf_locked = impl_->mf_locked;
  s.bit_offset = static_cast<int>(impl_->frame_bit % kWordBits);
  s.mode = impl_->mode_known ? impl_->mode : Mode::kStaircase;
  s.mode_known = impl_->mode_known;
  s.signal_degrade = impl_->signal_degrade;
  s.frame_corr = impl_->frame_corr_at(impl_->now);
  return s;
}

const RxConfig& RxModel::config() const { return impl_->cfg; }

uint32_t RxModel::frame_corr(uint64_t cycle) const { return impl_->frame_corr_at(cycle); }
bool RxModel::signal_degrade(uint64_t cycle) const { return impl_->degrade_at(cycle); }

void RxModel::force_out_of_frame() { impl_->force_out_of_frame(); }

bool RxModel::take_lane_release() {
  const bool pending = impl_->release_pending;
  impl_->release_pending = false;
  return pending;
}

void RxModel::write_passes(int passes) { impl_->passes_reg = passes; }
void RxModel::write_veto_passes(int passes) { impl_->veto_reg = passes; }
void RxModel::write_rx_mode_force(int value) { impl_->force_reg = value & 3; }

void RxModel::write_forced_mode(bool force, Mode mode) { impl_->force_reg = force ? (mode == Mode::kRs ? 3 : 2) : 0; }

const StaircaseWindow& RxModel::window() const { return impl_->window; }

}  // namespace dsn
