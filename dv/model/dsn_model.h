// Transaction-level reference model of the FEC subsystem
#pragma once

#include <algorithm>
#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

namespace dsn {

// Line and frame geometry
constexpr int kWordBits = 512;
constexpr int kWordBytes = 64;
constexpr int kFrameRows = 4;
constexpr int kRowBytes = 4080;
constexpr int kRowBits = kRowBytes * 8;
constexpr int kFrameBits = kFrameRows * kRowBits;
constexpr int kFrameWords = kFrameBits / kWordBits;
constexpr int kFrameBytes = kFrameRows * kRowBytes;
constexpr int kOhBytes = 16;
constexpr int kInfoBytes = 3824;
constexpr int kInfoBits = kInfoBytes * 8;
constexpr int kPayloadWords = 238;
constexpr int kMfFrames = 255;
constexpr int kSlotsPerRow = 64;
constexpr int kSlotsPerFrame = kSlotsPerRow * kFrameRows;
constexpr int kSlotInfoBits = 478;
constexpr int kSlotParityBits = 32;
constexpr int kBlockSize = 510;
constexpr int kBlocksPerMf = 128;
constexpr int kLanes = 16;

// RS(255,239)
constexpr int kRsN = 255;
constexpr int kRsK = 239;
constexpr int kRsParity = kRsN - kRsK;
constexpr int kRsInterleave = 16;

enum class Mode : uint8_t { kStaircase = 0, kRs = 1 };

// tuser bits of a client word
constexpr uint8_t kUserUncorrectable = 1u << 0;
constexpr uint8_t kUserUnprotected = 1u << 1;
constexpr uint8_t kUserRsMode = 1u << 2;
constexpr uint8_t kUserFrameStart = 1u << 3;

struct Word {
  uint64_t w[8] = {0, 0, 0, 0, 0, 0, 0, 0};

  bool bit(int n) const { return (w[n >> 6] >> (n & 63)) & 1u; }
  void set_bit(int n, bool v) {
    const uint64_t mask = uint64_t{1} << (n & 63);
    w[n >> 6] = v ? (w[n >> 6] | mask) : (w[n >> 6] & ~mask);
  }
  void flip_bit(int n) { w[n >> 6] ^= uint64_t{1} << (n & 63); }
  uint8_t byte(int b) const { return static_cast<uint8_t>(w[b >> 3] >> (8 * (b & 7))); }
  void set_byte(int b, uint8_t v) {
    const int shift = 8 * (b & 7);
    w[b >> 3] = (w[b >> 3] & ~(uint64_t{0xff} << shift)) | (uint64_t{v} << shift);
  }
  bool operator==(const Word& o) const {
    for (int i = 0; i < 8; ++i)
      if (w[i] != o.w[i]) return false;
    return true;
  }
  bool operator!=(const Word& o) const { return !(*this == o); }
  Word& operator^=(const Word& o) {
    for (int i = 0; i < 8; ++i) w[i] ^= o.w[i];
    return *this;
  }
  int popcount() const;
  std::string hex() const;  // tdata[511:0], most significant digit first
};

using FrameWords = std::array<Word, kFrameWords>;

// Frame bytes in line order (byte j of a frame is frame bits 8j..8j+7)
std::vector<uint8_t> frame_to_bytes(const FrameWords& frame);
FrameWords bytes_to_frame(const std::vector<uint8_t>& bytes);

// Frame bit position of column `column` of row slot `slot` (0..255) of a frame
int slot_bit_position(int slot, int column);

// ---------------------------------------------------------------------------
// Galois fields

class GaloisField {
 public:
  GaloisField(int degree, uint32_t poly);
  int degree() const { return degree_; }
  int order() const { return order_; }  // 2^m - 1
  uint32_t exp(int e) const;            // alpha^e, any integer e
  int log(uint32_t a) const;            // a != 0
  uint32_t mul(uint32_t a, uint32_t b) const;
  uint32_t div(uint32_t a, uint32_t b) const;
  uint32_t inv(uint32_t a) const;
  uint32_t pow(uint32_t a, int e) const;

 private:
  int degree_;
  int order_;
  std::vector<uint32_t> exp_;
  std::vector<int> log_;
};

// ---------------------------------------------------------------------------
// Component code

enum class DecStatus : uint8_t {
  kZero = 0,
  kCorrected = 1,
  kFailLocator = 2,
  kFailRange = 3,
  kFailCheck = 4,
};
const char* to_string(DecStatus s);

struct BchResult {
  DecStatus status = DecStatus::kZero;
  int count = 0;           // flips, check bits included
  int position[4] = {0, 0, 0, 0};  // component positions, ascending
};

// The staircase component: a shortened t-error BCH code on positions
// 0..2N-3 plus two check bits at 2N-2 (column half) and 2N-1 (row half).
// The state packs S1, S3, S5 (m bits each), P0 and P1.
class BchCodec {
 public:
  BchCodec(int degree, uint32_t poly, int t, int half);
  static const BchCodec& production();  // GF(2^10), t = 3, 510
  static const BchCodec& formal();      // GF(2^5), t = 2, 16

  const GaloisField& field() const { return field_; }
  int t() const { return t_; }
  int half() const { return half_; }          // N, block rows and columns
  int length() const { return 2 * half_; }    // component bits
  int bch_length() const { return 2 * half_ - 2; }
  int parity_bits() const { return degree_ * t_; }
  int info_bits() const { return bch_length() - parity_bits(); }
  int row_info_bits() const { return half_ - parity_bits() - 2; }
  int state_bits() const { return degree_ * t_ + 2; }
  int exponent(int position) const { return bch_length() - 1 - position; }

  // State contribution of a single set bit at `position` (0..2N-1)
  uint32_t position_state(int position) const { return position_state_[position]; }
  // State of a whole component word, bits[p] for p = 0..2N-1
  uint32_t state(const std::vector<uint8_t>& bits) const;
  // Fills BCH parity and check bits from positions 0..info_bits()-1
  void encode(std::vector<uint8_t>& bits) const;
  // Syndromes of a set of exponents (no check bits)
  uint32_t syndrome_of_exponents(const int* exponents, int count) const;
  // BCH parity bits (bit i at position info_bits() + i) that cancel the
  // syndromes of `state`
  uint32_t parity_for(uint32_t state) const;

  uint32_t s1(uint32_t state) const { return state & mask_; }
  uint32_t s3(uint32_t state) const { return (state >> degree_) & mask_; }
  uint32_t s5(uint32_t state) const { return t_ >= 3 ? (state >> (2 * degree_)) & mask_ : 0; }
  int p0(uint32_t state) const { return (state >> (t_ * degree_)) & 1; }
  int p1(uint32_t state) const { return (state >> (t_ * degree_ + 1)) & 1; }

  // The decoding rule
  BchResult decode(uint32_t state) const;
  // Same rule by exhaustive search of the error set (slow, self-test only)
  BchResult decode_search(uint32_t state) const;

 private:
  // Bounded-distance locator: error exponents for syndromes, false if none
  bool locate(uint32_t s1, uint32_t s3, uint32_t s5, int* exps, int* count) const;
  int roots(const uint32_t* sigma, int deg, int* exps) const;

  GaloisField field_;
  int degree_;
  int t_;
  int half_;
  uint32_t mask_;
  std::vector<uint32_t> position_state_;
  std::vector<uint32_t> gen_;  // generator coefficient bits, gen_[i] of x^i
  std::vector<uint32_t> parity_solve_;  // syndrome basis bit -> parity bits
};

// ---------------------------------------------------------------------------
// RS(255,239), GF(2^8) with 0x11D, alpha = 2, roots alpha^0..alpha^15

struct RsResult {
  bool ok = true;  // false: uncorrectable, codeword unchanged
  int count = 0;   // symbols corrected
  int position[kRsParity / 2] = {};  // symbol indices n (coefficient of x^(254-n))
};

class RsCodec {
 public:
  RsCodec();
  static const RsCodec& instance();
  const GaloisField& field() const { return field_; }
  // codeword[0..238] in, codeword[239..254] parity out
  void encode(uint8_t* codeword) const;
  RsResult decode(uint8_t* codeword) const;
  // Frame row of 4,080 bytes with 16 interleaved codewords
  void encode_row(uint8_t* row) const;
  // Returns corrected symbols; results[i] for codeword i if not null
  int decode_row(uint8_t* row, RsResult* results = nullptr) const;

 private:
  GaloisField field_;
  std::array<uint8_t, kRsParity + 1> gen_;  // gen_[i] coefficient of x^i
};

// ---------------------------------------------------------------------------
// Deterministic PRNG and channels

class Xoshiro256 {
 public:
  explicit Xoshiro256(uint64_t seed);
  uint64_t next();
  double uniform();               // [0, 1)
  uint64_t below(uint64_t bound);  // [0, bound)

 private:
  uint64_t s_[4];
};

// Named seeds so that runs are reproducible and quotable
uint64_t named_seed(const std::string& name);

class Channel {
 public:
  explicit Channel(uint64_t seed) : rng_(seed) {}
  // Independent errors at `ber`; returns flipped bits
  int bsc(Word& word, double ber);
  int bsc(FrameWords& frame, double ber);
  // `length` consecutive flipped bits from stream bit `start` of `words`
  static int burst(std::vector<Word>& words, uint64_t start, int length);
  Xoshiro256& rng() { return rng_; }

 private:
  Xoshiro256 rng_;
  // geometric gap to the next error
  double ber_ = -1;
  uint64_t skip_ = 0;
  double log_keep_ = 0;
  void reset_gap(double ber);
};

// ---------------------------------------------------------------------------
// Scrambler and overhead

// Keystream of the frame-synchronous additive scrambler (one bit per frame bit)
const std::vector<uint8_t>& scrambler_keystream_bytes();
void scramble(FrameWords& frame);  // additive, so it also descrambles

struct Overhead {
  bool fas_ok = false;   // row 0 alignment word exact
  int fas_errors = 0;    // bit errors in the alignment word
  uint8_t mfas = 0;      // multiframe counter
  Mode mode = Mode::kStaircase;  // announced mode, by majority of the mode byte
  uint8_t mode_byte = 0;
  int fill = 0;          // fill words in this frame
};
Overhead read_overhead(const FrameWords& unscrambled);

// ---------------------------------------------------------------------------
// Block-level staircase window, the decoding "sequential semantics"

class BitMatrix {
 public:
  BitMatrix() = default;
  explicit BitMatrix(int size) : size_(size), stride_((size + 63) / 64), bits_(size * stride_, 0) {}
  int size() const { return size_; }
  bool get(int row, int col) const { return (bits_[row * stride_ + (col >> 6)] >> (col & 63)) & 1u; }
  void set(int row, int col, bool v) {
    uint64_t& x = bits_[row * stride_ + (col >> 6)];
    const uint64_t mask = uint64_t{1} << (col & 63);
    x = v ? (x | mask) : (x & ~mask);
  }
  void flip(int row, int col) { bits_[row * stride_ + (col >> 6)] ^= uint64_t{1} << (col & 63); }
  const uint64_t* row(int r) const { return &bits_[r * stride_]; }
  uint64_t* row(int r) { return &bits_[r * stride_]; }
  void clear() { std::fill(bits_.begin(), bits_.end(), 0); }
  bool operator==(const BitMatrix& o) const { return bits_ == o.bits_; }
  int popcount() const;

 private:
  int size_ = 0;
  int stride_ = 0;
  std::vector<uint64_t> bits_;
};

// Staircase encoder on blocks: fills the parity columns of `block` from its
// information columns and the previous block (all zero at a chain start)
class BlockEncoder {
 public:
  explicit BlockEncoder(const BchCodec& code) : code_(code) {}
  void encode(const BitMatrix* previous, BitMatrix& block) const;

 private:
  const BchCodec& code_;
};

// DEC_CFG limits: PASSES 0 acts as 1 and above 8 as 8, VETO_PASSES acts as at most 2
constexpr int kMaxPasses = 8;
constexpr int kMaxVetoPasses = 2;

struct WindowConfig {
  int passes = 4;         // P, DEC_CFG.PASSES as written
  int veto_passes = 2;    // passes of a period with the crossing veto, at most 2 and one below the passes run
  // Newest block live but complete after C_LATE. With passes of 3 or more the
  // period runs passes - 1 passes and vetoes at most passes - 2 of them, and so
  // does a period with fewer than four live sets, which run_period counts itself.
  bool one_pass_fewer = false;
  int g_max = 384;        // counted groups a period
  int lanes = kLanes;     // components a group
  bool newest_veto_from_second_pass = true;
  // Skips a counted group whose nonzero components all failed to decode at
  // their present state, as a design may; the result must not change
  bool skip_failed_groups = false;
  // Offsets d in the order a pass decodes them; other orders are for study
  int order[4] = {2, 0, 3, 1};
};

// One committed data flip, for counters and the harness
struct FlipRecord {
  int64_t block;
  int row;
  int column;
  bool old_value;
};

struct PeriodStats {
  int passes_run = 0;
  int groups_issued = 0;      // nonzero groups
  int groups_skipped = 0;     // counted but not decoded (skip_failed_groups)
  int groups_fresh = 0;       // counted groups that hold a state not yet failed, which a design must decode
  int decodes = 0;            // components issued, zero ones included
  int corrected = 0;          // accepted decodes with flips
  int flips = 0;
  int veto_status = 0;        // FAIL_* results
  int veto_frozen = 0;
  int veto_chain = 0;
  int veto_crossing = 0;
  bool budget_hit = false;
  bool early_stop = false;    // every live syndrome zero
};

// Blocks are numbered by a running index. Set k pairs block k-1 (column half)
// with block k (row half). The caller adds blocks, marks them frozen and
// releases them; run_period() decodes the live sets of one period.
class StaircaseWindow {
 public:
  StaircaseWindow(const BchCodec& code, const WindowConfig& config);

  const WindowConfig& config() const { return config_; }
  void set_config(const WindowConfig& c) { config_ = c; }

  // Adds block `index` (must be newest + 1, or any index after a clear()).
  // chain_start: the previous block is known zero (its column half is zero
  // and flips into it are vetoed). valid = false: the set is never decoded.
  void add_block(int64_t index, const BitMatrix& bits, bool chain_start, bool set_valid = true);
  void freeze(int64_t index);
  // Flips into an unprotected block are vetoed; a block added with a valid
  // set takes flips unless this clears it
  void set_flips_allowed(int64_t index, bool allowed);
  // Removes the block and returns its bits; its row set dies with it
  BitMatrix release(int64_t index);
  void clear();

  bool has(int64_t index) const;
  bool frozen(int64_t index) const;
  int64_t newest() const { return newest_; }
  int64_t oldest() const;
  const BitMatrix& bits(int64_t index) const;
  uint32_t state(int64_t set, int component) const;
  // Stored state recomputed from the bits (invariant check)
  uint32_t recompute_state(int64_t set, int component) const;
  bool check_invariant(std::string* why = nullptr) const;

  // Live sets of a period with newest complete set k: the sets k-d for
  // d = 2, 0, 3, 1 whose row block is present, valid and not frozen
  PeriodStats run_period(int64_t newest_set);
  // newest_live = false leaves set k out of the period (not complete by C_WAIT)
  PeriodStats run_period(int64_t newest_set, bool newest_live);
  // Row flags of a set: rows whose row-set component is nonzero
  std::vector<uint8_t> nonzero_components(int64_t set) const;

  // Flips committed since the last take (in commit order)
  std::vector<FlipRecord> take_flips();
  void set_record_flips(bool on) { record_flips_ = on; }

 private:
  struct Slot {
    BitMatrix bits;
    std::vector<uint32_t> row_state;  // set `index`: the 2N-bit components
    std::vector<uint32_t> failed_state;  // state of the last failed decode, 0 if none
    bool chain_start = false;
    bool set_valid = true;
    bool flips_allowed = true;
    bool frozen = false;
  };
  Slot* find(int64_t index);
  const Slot* find(int64_t index) const;
  void decode_set(int64_t set, int pass, PeriodStats& stats, bool& stop);

  const BchCodec& code_;
  WindowConfig config_;
  std::map<int64_t, Slot> slots_;
  std::vector<uint32_t> column_acc_;  // column half of set newest+1
  int64_t newest_ = -1;
  std::map<int64_t, std::vector<uint8_t>> capture_;  // nonzero at pass start
  std::vector<FlipRecord> flips_;
  bool record_flips_ = true;
  int groups_left_ = 0;
  int passes_ = 1;  // passes of the period being run
};

// The default schedule on a bare block stream, as at one word a cycle with
// the default L: adding B_k completes set k, freezes B_(k-4) and runs the
// period with newest set k. The frozen block leaves with its row flags.
struct DepartedBlock {
  int64_t index = -1;
  BitMatrix bits;
  std::vector<uint8_t> flags;  // nonzero row-set components at freeze
  bool flags_valid = false;    // false: the row set was never decodable
};

class BlockPipeline {
 public:
  BlockPipeline(const BchCodec& code, const WindowConfig& config);
  // chain_start: the block pairs with a known-zero block
  std::vector<DepartedBlock> push(const BitMatrix& block, bool chain_start = false);
  // Freezes and returns every block still held, with no further period
  std::vector<DepartedBlock> drain();
  StaircaseWindow& window() { return window_; }
  const PeriodStats& last_period() const { return last_; }

 private:
  DepartedBlock depart(int64_t index);
  StaircaseWindow window_;
  int64_t next_ = 0;
  PeriodStats last_;
};

// ---------------------------------------------------------------------------
// Transmit

// Nothing in the transmitter is configurable yet; the struct keeps the
// constructor stable
struct TxConfig {};

class TxModel {
 public:
  explicit TxModel(const TxConfig& config = {});
  // Client words of one frame (at most 238, the rest is fill), with the mode
  // register as it reads at the frame start. Returns the 255 line words.
  FrameWords build_frame(const std::vector<Word>& payload, Mode mode_register);
  FrameWords build_frame(const Word* payload, int fill, Mode mode_register);

  uint64_t frame_count() const { return frame_count_; }
  uint8_t mfas() const { return static_cast<uint8_t>(frame_count_ % kMfFrames); }
  Mode applied_mode() const { return applied_; }
  Mode announced_mode() const { return announced_; }
  // Fill pattern of one word
  static Word fill_word();
  // Unscrambled frame from the last build (for tests)
  const FrameWords& last_unscrambled() const { return last_plain_; }

 private:
  void place_payload(FrameWords& frame, const Word* payload, int count) const;
  void write_overhead(FrameWords& frame, int fill) const;
  void encode_staircase(FrameWords& frame);
  void encode_rs(FrameWords& frame) const;

  TxConfig config_;
  uint64_t frame_count_ = 0;
  Mode requested_ = Mode::kStaircase;
  Mode announced_ = Mode::kStaircase;
  Mode applied_ = Mode::kStaircase;
  BitMatrix previous_;
  BitMatrix current_;
  bool have_previous_ = false;  // false: chain start
  FrameWords last_plain_{};
};

// ---------------------------------------------------------------------------
// Receive

struct RxConfig {
  uint64_t latency = 2541;    // LATENCY.L, values below 1,024 act as 1,024
  int t_sched = 496;          // T_SCHED
  int c_wait = 96;            // C_WAIT
  int c_late = 64;            // C_LATE
  int f_lead = 6;             // F_LEAD
  int t_stop = 256;           // T_STOP
  int passes = 4;             // DEC_CFG.PASSES, 0 acts as 1 and 9 to 15 as 8
  int veto_passes = 2;        // DEC_CFG.VETO_PASSES, acts as at most 2 and at most passes - 1 (passes - 2 shortened)
  int g_max = 384;            // G_MAX
  bool force_mode = false;    // RX_MODE.FORCE = 2 or 3
  Mode forced_mode = Mode::kStaircase;
  int fas_tolerance = 3;      // FAS bit errors still good in frame
  int oof_frames = 5;         // bad FAS in a row to go out of frame
  int lof_frames = 16;        // frame times out of frame to raise LOF
  int mf_lock_frames = 2;     // consecutive MFAS values to lock
  int mf_unlock_frames = 5;   // MFAS mismatches in a row to lose lock
  uint32_t sd_threshold = 1024;
  int sd_frames = 8;
  uint64_t d_rx = 0;          // BUILD.D_RX, added to every client cycle
  int window_words = 2560;
  // Lets the first whole block after a flush take flips from the set that
  // pairs it with the next block. The specification vetoes them, so this is
  // for study only and stays false in every check.
  bool first_block_column_flips = false;
  // Pass order by offset d; the specification's is 2, 0, 3, 1
  int pass_order[4] = {2, 0, 3, 1};
  // Positions that do not decode
  int fail_rows = 448;         // nonzero row components of a failed block
  int fail_limit = 4;          // failures in a row that leave the position
  int watchdog_frames = 1024;  // word 0s in frame with nothing decoded that leave the position
  int block_result_lag = 32;   // cycles after the freeze by which a block result counts
  int rs_result_lag = 600;     // cycles after the last word of row 3 for an RS frame
  // Four-lane mode: the failures send the lanes away instead of the aligner leaving
  bool four_lane = false;
  // BUILD bit 0. Without the codec, RS mode decodes no row and gives no frame result.
  bool rs_codec = true;
};

struct ClientOut {
  uint64_t cycle = 0;
  Word data;
  bool last = false;
  uint8_t user = 0;
  // Flush in mid-period: the data at the start of the cut period and the bits
  // that the period flips, which may hold either value. Without a cut, start
  // equals data and free is zero.
  Word start;
  Word free;
  // A payload count with free bits: the word may be missing, and tlast and
  // the uncorrectable flag may differ as `last_free` and `user_free` say
  bool optional = false;
  bool last_free = false;
  uint8_t user_free = 0;
};

struct Counters {
  uint64_t corrected_ones = 0;
  uint64_t corrected_zeros = 0;
  uint64_t uncorrectable_rows = 0;
  uint64_t uncorrectable_codewords = 0;
  uint64_t column_residual = 0;  // column components nonzero when their set dies
  uint64_t frames_in = 0;
  uint64_t frames_out = 0;
  uint64_t client_words = 0;
  uint64_t oof_events = 0;
  uint64_t lof_events = 0;
  uint64_t flushes = 0;
  uint64_t early_departures = 0;
  uint64_t budget_hits = 0;
  uint64_t fresh_groups = 0;     // groups that every design decodes, a floor for DEC_ACTIVE
  uint64_t vetoes_crossing = 0;
  uint64_t vetoes_frozen = 0;
  uint64_t vetoes_chain = 0;
  uint64_t vetoes_status = 0;
  // Flips of periods that a flush cut, by the bit value before each flip. A
  // design may lack any of them, so CORR_ONES lies between corrected_ones -
  // cut_ones and corrected_ones, and likewise for zeros.
  uint64_t cut_periods = 0;
  uint64_t cut_ones = 0;
  uint64_t cut_zeros = 0;
  // Decode results of blocks and RS frames, the OOF entries they caused, and the
  // frame starts at which the design may leave or stay, because a result whose
  // counting cycle is free decides it
  uint64_t decode_passes = 0;
  uint64_t decode_failures = 0;
  uint64_t decode_exits = 0;
  uint64_t decode_unsure = 0;
  // Decoded blocks that give no result, because the block before them was not decoded
  uint64_t decode_no_result = 0;
  // Positions left, or lanes sent away, after the watchdog's limit of word 0s with
  // no decoded block or RS frame
  uint64_t watchdog_exits = 0;
};

struct RxStatus {
  bool in_frame = false;
  bool lof = true;
  bool mf_locked = false;
  int bit_offset = 0;
  Mode mode = Mode::kStaircase;  // reads staircase while the mode is unknown
  bool mode_known = false;
  bool signal_degrade = false;
  uint32_t frame_corr = 0;  // FRAME_CORR
};

class RxModel {
 public:
  explicit RxModel(const RxConfig& config = {});
  ~RxModel();
  RxModel(const RxModel&) = delete;
  RxModel& operator=(const RxModel&) = delete;

  // One line word with its arrival cycle (strictly increasing)
  void push(uint64_t cycle, const Word& word);
  // Lets time pass with no arrival, so that words depart
  void advance(uint64_t cycle);
  bool pop(ClientOut& out);

  Counters counters() const;
  RxStatus status() const;
  const RxConfig& config() const;
  // FRAME_CORR and STATUS.SD as they read in `cycle`, from the model's time up to
  // the nine cycles by which a frame start shows
  uint32_t frame_corr(uint64_t cycle) const;
  bool signal_degrade(uint64_t cycle) const;
  // Register writes that the design shadows (passes at a period start,
  // thresholds at a frame boundary, mode at a multiframe boundary)
  void write_passes(int passes);
  void write_veto_passes(int passes);
  void write_forced_mode(bool force, Mode mode);
  // RX_MODE.FORCE as written: 0 or 1 vote, 2 staircase, 3 RS
  void write_rx_mode_force(int value);
  // The deskew unit lost its lock after the words pushed so far
  void force_out_of_frame();
  // Four-lane mode: the failure count reached its limit since the last call, so
  // the lane aligners must leave their positions
  bool take_lane_release();

  // Inner window, for the harness
  const StaircaseWindow& window() const;

 private:
  struct Impl;
  Impl* impl_;
};

// ---------------------------------------------------------------------------
// Four-lane line side

constexpr int kLineLanes = 4;
constexpr int kLaneBits = kWordBits / kLineLanes;
constexpr int kLaneFrameBits = kFrameWords * kLaneBits;
constexpr int kMarkerBits = 48;

// Frame row whose overhead logical lane `lane` carries, and the lane frame
// position (lane word) where that overhead starts
int lane_marker_row(int lane);
int lane_marker_position(int lane);
// Line image of the marker of logical lane `lane`, bit i of the value is the
// marker's first line bit plus i (the FAS for lane 0)
uint64_t lane_marker_image(int lane);

struct DeskewConfig {
  int marker_tolerance = 3;   // marker bit errors still good in frame
  int oof_frames = 5;         // bad markers in a row to go out of frame
  int lof_frames = 16;        // lane frame times out of frame to raise LOF
  int skew_limit = 64;        // lane words between the earliest and the latest lane
  int mfas_mismatch_frames = 5;
};

struct LaneState {
  bool in_frame = false;
  bool lof = true;
  bool has_position = false;
  int logical = -1;     // -1 until the lane has confirmed a marker
  int position = 0;     // lane frame position of the next aligned lane word
  int bit_offset = 0;   // stream bit offset of the aligned lane words in a lane word
  int mfas = -1;        // last MFAS copy, -1 before the first
};

struct DeskewStatus {
  bool locked = false;
  LaneState lanes[kLineLanes];
  // Conditions now
  bool lane_oof = false;   // a lane out of frame
  bool duplicate = false;  // all four lanes in frame, a logical lane twice or missing
  bool mfas_disagree = false;  // the last comparison of the MFAS copies failed
  bool skew_over = false;
  int skew = 0;            // lane words between the earliest and the latest lane, 0 when idle
  // Causes as DESKEW_STATUS keeps them, from the event until the next lock
  bool cause_oof = false;
  bool cause_slip = false;
  bool cause_duplicate = false;
  bool cause_mfas = false;
  bool cause_skew = false;
  // Causes of the last loss of lock
  bool lost_oof = false;
  bool lost_slip = false;
  bool lost_duplicate = false;
  bool lost_mfas = false;
  bool lost_skew = false;
  uint64_t losses = 0;
  uint64_t slips = 0;
  // Skew errors and five MFAS disagreements in a row, with or without lock
  uint64_t skew_errors = 0;
  uint64_t mfas_errors = 0;
};

// The deskew unit: a lane aligner on each physical lane, and reassembly of the
// four logical lanes into frame-aligned words
class DeskewModel {
 public:
  explicit DeskewModel(const DeskewConfig& config = {});
  ~DeskewModel();
  DeskewModel(const DeskewModel&) = delete;
  DeskewModel& operator=(const DeskewModel&) = delete;

  // Lane words of this cycle: bit p of `valid` for physical lane p, which is
  // bits 128p to 128p + 127 of `data`
  void push(uint64_t cycle, uint32_t valid, const Word& data);
  // The frame-aligned word completed in the last push, in logical lane order
  bool pop(Word& word);
  // Every lane in frame leaves its position at its next mark, after the receive
  // aligner counted too many frames that do not decode
  void release_lanes();
  // Lock was lost in the last push, so the receive aligner goes out of frame
  bool lost() const;
  DeskewStatus status() const;
  const DeskewConfig& config() const;

 private:
  struct Impl;
  Impl* impl_;
};

}  // namespace dsn
