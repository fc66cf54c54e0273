// Scrambler, overhead and the transmit frame builder
#include <stdexcept>

#include "dsn_model.h"

namespace dsn {

namespace {

constexpr uint8_t kFas[6] = {0xF6, 0xF6, 0xF6, 0x28, 0x28, 0x28};
constexpr int kFasBits = 48;
constexpr int kMfasByte = 6;
constexpr int kModeByte = 7;
constexpr int kCountByte = 8;

// Line images of the lane markers of rows 1 to 3, bit i the marker's line bit i
constexpr uint64_t kMarkerImages[kFrameRows] = {0x282828F6F6F6ull, 0xB7D2D3B73BDFull, 0x9BB5FA23C77Full, 0x4563A9607D9Bull};

// Scrambler bits z(n) to z(n + count - 1), bit i = z(n + i)
uint64_t keystream_bits(int n, int count) {
  const std::vector<uint8_t>& bytes = scrambler_keystream_bytes();
  uint64_t v = 0;
  for (int i = 0; i < count; ++i) v |= uint64_t{(bytes[(n + i) >> 3] >> ((n + i) & 7)) & 1u} << i;
  return v;
}

const FrameWords& keystream_words() {
  static const FrameWords words = [] {
    const std::vector<uint8_t>& bytes = scrambler_keystream_bytes();
    FrameWords w = bytes_to_frame(bytes);
    // The alignment word goes out in clear
    for (int n = 0; n < kFasBits; ++n) w[0].set_bit(n, false);
    return w;
  }();
  return words;
}

}  // namespace

const std::vector<uint8_t>& scrambler_keystream_bytes() {
  static const std::vector<uint8_t> bytes = [] {
    std::vector<uint8_t> z(kFrameBits);
    for (int n = 0; n < kFrameBits; ++n) z[n] = n < 23 ? 1 : (z[n - 23] ^ z[n - 18]);
    std::vector<uint8_t> b(kFrameBytes, 0);
    for (int n = 0; n < kFrameBits; ++n) b[n >> 3] |= static_cast<uint8_t>(z[n] << (n & 7));
    return b;
  }();
  return bytes;
}

void scramble(FrameWords& frame) {
  const FrameWords& key = keystream_words();
  for (int i = 0; i < kFrameWords; ++i) frame[i] ^= key[i];
}

uint64_t lane_marker_image(int lane) { return kMarkerImages[lane_marker_row(lane)]; }

Overhead read_overhead(const FrameWords& plain) {
  Overhead oh;
  for (int b = 0; b < 6; ++b) oh.fas_errors += __builtin_popcount(plain[0].byte(b) ^ kFas[b]);
  oh.fas_ok = oh.fas_errors == 0;
  oh.mfas = plain[0].byte(kMfasByte);
  oh.mode_byte = plain[0].byte(kModeByte);
  oh.mode = __builtin_popcount(oh.mode_byte) >= 4 ? Mode::kRs : Mode::kStaircase;
  const int count = plain[0].byte(kCountByte);
  oh.fill = count > kPayloadWords ? 0 : kPayloadWords - count;
  return oh;
}

// ---------------------------------------------------------------------------
// Transmit

TxModel::TxModel(const TxConfig& config)
    : config_(config), previous_(kBlockSize), current_(kBlockSize) {}

Word TxModel::fill_word() { return Word{}; }

FrameWords TxModel::build_frame(const std::vector<Word>& payload, Mode mode_register) {
  if (payload.size() > static_cast<size_t>(kPayloadWords)) throw std::runtime_error("more than 238 payload words");
  return build_frame(payload.data(), kPayloadWords - static_cast<int>(payload.size()), mode_register);
}

void TxModel::place_payload(FrameWords& frame, const Word* payload, int count) const {
  // Payload byte q sits at row byte 16 + q mod 3808 of frame row q div 3808
  const int per_row = kInfoBytes - kOhBytes;
  for (int i = 0; i < count; ++i) {
    for (int b = 0; b < kWordBytes; ++b) {
      const int q = i * kWordBytes + b;
      const int j = (q / per_row) * kRowBytes + kOhBytes + q % per_row;
      frame[j / kWordBytes].set_byte(j % kWordBytes, payload[i].byte(b));
    }
  }
}

void TxModel::write_overhead(FrameWords& frame, int fill) const {
  for (int b = 0; b < 6; ++b) frame[0].set_byte(b, kFas[b]);
  frame[0].set_byte(kMfasByte, mfas());
  frame[0].set_byte(kModeByte, announced_ == Mode::kRs ? 0xFF : 0x00);
  frame[0].set_byte(kCountByte, static_cast<uint8_t>(kPayloadWords - fill));

  // Lane markers and MFAS copies, scrambled with the rest
  for (int row = 1; row < kFrameRows; ++row) {
    const int first = row * kRowBytes;
    const uint64_t marker = kMarkerImages[row] ^ keystream_bits(row * kRowBits, kFasBits);
    for (int b = 0; b < 6; ++b)
      frame[(first + b) / kWordBytes].set_byte((first + b) % kWordBytes, static_cast<uint8_t>(marker >> (8 * b)));
    frame[(first + kMfasByte) / kWordBytes].set_byte((first + kMfasByte) % kWordBytes, mfas());
  }
}

void TxModel::encode_staircase(FrameWords& frame) {
  const BchCodec& code = BchCodec::production();
  const int f = mfas();
  std::vector<uint32_t> column(kBlockSize, 0);
  auto load_columns = [&] {
    std::fill(column.begin(), column.end(), 0);
    if (!have_previous_) return;
    for (int r = 0; r < kBlockSize; ++r) {
      const uint32_t s = code.position_state(r);
      const uint64_t* bits = previous_.row(r);
      for (int w = 0; w * 64 < kBlockSize; ++w)
        for (uint64_t x = bits[w]; x; x &= x - 1) column[w * 64 + __builtin_ctzll(x)] ^= s;
    }
  };
  load_columns();

  for (int slot = 0; slot < kSlotsPerFrame; ++slot) {
    const int u = kSlotsPerFrame * f + slot;
    const int row = u % kBlockSize;
    uint32_t s = column[row];
    const int info_start = slot_bit_position(slot, 0);
    for (int col = 0; col < kSlotInfoBits; ++col) {
      const int n = info_start + col;
      const bool v = frame[n / kWordBits].bit(n % kWordBits);
      current_.set(row, col, v);
      if (v) s ^= code.position_state(kBlockSize + col);
    }
    const uint32_t parity = code.parity_for(s);
    for (int i = 0; i < code.parity_bits(); ++i) current_.set(row, kSlotInfoBits + i, (parity >> i) & 1u);
    current_.set(row, kBlockSize - 2, code.p0(s));
    current_.set(row, kBlockSize - 1, code.p1(s) ^ (__builtin_popcount(parity) & 1));
    const int parity_start = slot_bit_position(slot, kSlotInfoBits);
    for (int col = kSlotInfoBits; col < kBlockSize; ++col) {
      const int n = parity_start + col - kSlotInfoBits;
      frame[n / kWordBits].set_bit(n % kWordBits, current_.get(row, col));
    }
    if (row == kBlockSize - 1) {
      previous_ = current_;
      current_.clear();
      have_previous_ = true;
      load_columns();
    }
  }
}

void TxModel::encode_rs(FrameWords& frame) const {
  std::vector<uint8_t> bytes = frame_to_bytes(frame);
  for (int r = 0; r < kFrameRows; ++r) RsCodec::instance().encode_row(&bytes[r * kRowBytes]);
  frame = bytes_to_frame(bytes);
}

FrameWords TxModel::build_frame(const Word* payload, int fill, Mode mode_register) {
  if (fill < 0 || fill > kPayloadWords) throw std::runtime_error("fill count out of range");

  // Mode shadows at a multiframe start
  if (frame_count_ == 0) {
    announced_ = mode_register;
    applied_ = mode_register;
  } else if (mfas() == 0) {
    const Mode before = applied_;
    applied_ = announced_;
    announced_ = mode_register;
    if (applied_ == Mode::kStaircase && before == Mode::kRs) {
      // A switch to staircase starts a chain against a block of zeros
      have_previous_ = false;
      current_.clear();
    }
  }

  FrameWords frame{};
  place_payload(frame, payload, kPayloadWords - fill);
  write_overhead(frame, fill);
  if (applied_ == Mode::kStaircase)
    encode_staircase(frame);
  else
    encode_rs(frame);
  last_plain_ = frame;
  scramble(frame);
  ++frame_count_;
  return frame;
}

}  // namespace dsn
