// Words, frames, PRNG and channels
#include <cmath>
#include <cstdio>

#include "dsn_model.h"

namespace dsn {

int Word::popcount() const {
  int n = 0;
  for (uint64_t x : w) n += __builtin_popcountll(x);
  return n;
}

std::string Word::hex() const {
  std::string s;
  char buf[17];
  for (int i = 7; i >= 0; --i) {
    std::snprintf(buf, sizeof(buf), "%016llx", static_cast<unsigned long long>(w[i]));
    s += buf;
  }
  return s;
}

std::vector<uint8_t> frame_to_bytes(const FrameWords& frame) {
  std::vector<uint8_t> bytes(kFrameBytes);
  for (int i = 0; i < kFrameWords; ++i)
    for (int b = 0; b < kWordBytes; ++b) bytes[i * kWordBytes + b] = frame[i].byte(b);
  return bytes;
}

FrameWords bytes_to_frame(const std::vector<uint8_t>& bytes) {
  FrameWords frame{};
  for (int i = 0; i < kFrameWords; ++i)
    for (int b = 0; b < kWordBytes; ++b) frame[i].set_byte(b, bytes[i * kWordBytes + b]);
  return frame;
}

int slot_bit_position(int slot, int column) {
  const int frame_row = slot / kSlotsPerRow;
  const int in_row = slot % kSlotsPerRow;
  if (column < kSlotInfoBits) return frame_row * kRowBits + in_row * kSlotInfoBits + column;
  return frame_row * kRowBits + kInfoBits + in_row * kSlotParityBits + (column - kSlotInfoBits);
}

int BitMatrix::popcount() const {
  int n = 0;
  for (uint64_t x : bits_) n += __builtin_popcountll(x);
  return n;
}

// ---------------------------------------------------------------------------
// xoshiro256**, seeded through splitmix64

Xoshiro256::Xoshiro256(uint64_t seed) {
  for (auto& s : s_) {
    seed += 0x9e3779b97f4a7c15ull;
    uint64_t z = seed;
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    s = z ^ (z >> 31);
  }
}

uint64_t Xoshiro256::next() {
  auto rotl = [](uint64_t x, int k) { return (x << k) | (x >> (64 - k)); };
  const uint64_t result = rotl(s_[1] * 5, 7) * 9;
  const uint64_t t = s_[1] << 17;
  s_[2] ^= s_[0];
  s_[3] ^= s_[1];
  s_[1] ^= s_[2];
  s_[0] ^= s_[3];
  s_[2] ^= t;
  s_[3] = rotl(s_[3], 45);
  return result;
}

double Xoshiro256::uniform() { return static_cast<double>(next() >> 11) * 0x1.0p-53; }

uint64_t Xoshiro256::below(uint64_t bound) {
  if (bound <= 1) return 0;
  return static_cast<uint64_t>((static_cast<unsigned __int128>(next()) * bound) >> 64);
}

uint64_t named_seed(const std::string& name) {
  uint64_t h = 0xcbf29ce484222325ull;  // FNV-1a
  for (unsigned char c : name) {
    h ^= c;
    h *= 0x100000001b3ull;
  }
  return h;
}

// ---------------------------------------------------------------------------
// Channels

void Channel::reset_gap(double ber) {
  ber_ = ber;
  log_keep_ = std::log1p(-ber);
  const double u = 1.0 - rng_.uniform();
  skip_ = static_cast<uint64_t>(std::floor(std::log(u) / log_keep_));
}

int Channel::bsc(Word& word, double ber) {
  if (ber <= 0) return 0;
  if (ber != ber_) reset_gap(ber);
  int flipped = 0;
  uint64_t bit = 0;
  while (true) {
    if (skip_ >= static_cast<uint64_t>(kWordBits) - bit) {
      skip_ -= kWordBits - bit;
      return flipped;
    }
    bit += skip_;
    word.flip_bit(static_cast<int>(bit));
    ++flipped;
    ++bit;
    const double u = 1.0 - rng_.uniform();
    skip_ = static_cast<uint64_t>(std::floor(std::log(u) / log_keep_));
  }
}

int Channel::bsc(FrameWords& frame, double ber) {
  int n = 0;
  for (Word& w : frame) n += bsc(w, ber);
  return n;
}

int Channel::burst(std::vector<Word>& words, uint64_t start, int length) {
  int n = 0;
  for (uint64_t b = start; b < start + static_cast<uint64_t>(length); ++b) {
    const uint64_t wi = b / kWordBits;
    if (wi >= words.size()) break;
    words[wi].flip_bit(static_cast<int>(b % kWordBits));
    ++n;
  }
  return n;
}

}  // namespace dsn
