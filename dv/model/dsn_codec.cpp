// Galois fields, component BCH code and RS(255,239)
#include <algorithm>
#include <cassert>
#include <cstring>
#include <stdexcept>
#include <unordered_map>

#include "dsn_model.h"

namespace dsn {

// ---------------------------------------------------------------------------
// GF(2^m)

GaloisField::GaloisField(int degree, uint32_t poly)
    : degree_(degree), order_((1 << degree) - 1), exp_(2 * ((1 << degree) - 1)), log_(1 << degree, -1) {
  uint32_t x = 1;
  for (int i = 0; i < order_; ++i) {
    exp_[i] = x;
    exp_[i + order_] = x;
    if (log_[x] != -1) throw std::runtime_error("field polynomial is not primitive");
    log_[x] = i;
    x <<= 1;
    if (x >> degree_) x ^= poly;
  }
}

uint32_t GaloisField::exp(int e) const {
  e %= order_;
  if (e < 0) e += order_;
  return exp_[e];
}

int GaloisField::log(uint32_t a) const { return log_[a]; }

uint32_t GaloisField::mul(uint32_t a, uint32_t b) const {
  if (a == 0 || b == 0) return 0;
  return exp_[log_[a] + log_[b]];
}

uint32_t GaloisField::div(uint32_t a, uint32_t b) const {
  if (b == 0) throw std::runtime_error("field division by zero");
  if (a == 0) return 0;
  return exp_[log_[a] + order_ - log_[b]];
}

uint32_t GaloisField::inv(uint32_t a) const { return div(1, a); }

uint32_t GaloisField::pow(uint32_t a, int e) const {
  if (a == 0) return e == 0 ? 1 : 0;
  long long x = static_cast<long long>(log_[a]) * e % order_;
  if (x < 0) x += order_;
  return exp_[x];
}

// ---------------------------------------------------------------------------
// Component BCH code

namespace {

// Binary polynomials as bit vectors (bit i = coefficient of x^i)
std::vector<uint8_t> poly_mul_binary(const std::vector<uint8_t>& a, const std::vector<uint8_t>& b) {
  std::vector<uint8_t> r(a.size() + b.size() - 1, 0);
  for (size_t i = 0; i < a.size(); ++i)
    if (a[i])
      for (size_t j = 0; j < b.size(); ++j) r[i + j] ^= b[j];
  return r;
}

// Minimal polynomial of alpha^e, binary coefficients
std::vector<uint8_t> minimal_polynomial(const GaloisField& f, int e) {
  std::vector<int> coset;
  int x = e % f.order();
  do {
    coset.push_back(x);
    x = (2 * x) % f.order();
  } while (x != coset[0]);
  std::vector<uint32_t> p{1};
  for (int c : coset) {
    std::vector<uint32_t> q(p.size() + 1, 0);
    const uint32_t root = f.exp(c);
    for (size_t i = 0; i < p.size(); ++i) {
      q[i + 1] ^= p[i];
      q[i] ^= f.mul(p[i], root);
    }
    p = q;
  }
  std::vector<uint8_t> r(p.size());
  for (size_t i = 0; i < p.size(); ++i) {
    if (p[i] > 1) throw std::runtime_error("minimal polynomial not binary");
    r[i] = static_cast<uint8_t>(p[i]);
  }
  return r;
}

}  // namespace

BchCodec::BchCodec(int degree, uint32_t poly, int t, int half)
    : field_(degree, poly), degree_(degree), t_(t), half_(half), mask_((1u << degree) - 1) {
  if (t < 1 || t > 3) throw std::runtime_error("component t must be 1 to 3");
  if (bch_length() > field_.order()) throw std::runtime_error("component longer than the code");

  position_state_.assign(length(), 0);
  for (int p = 0; p < bch_length(); ++p) {
    const int e = exponent(p);
    uint32_t s = 0;
    for (int j = 0; j < t_; ++j) s |= field_.exp((2 * j + 1) * e) << (j * degree_);
    s |= (p < half_ ? 1u : 2u) << (t_ * degree_);
    position_state_[p] = s;
  }
  position_state_[2 * half_ - 2] = 1u << (t_ * degree_);
  position_state_[2 * half_ - 1] = 2u << (t_ * degree_);

  // g = lcm of the minimal polynomials of alpha, alpha^3, alpha^5
  std::vector<uint8_t> g{1};
  std::vector<int> used;
  for (int j = 0; j < t_; ++j) {
    int e = 2 * j + 1;
    bool seen = false;
    for (int u : used) {
      int x = u;
      do {
        if (x == e) seen = true;
        x = (2 * x) % field_.order();
      } while (x != u);
    }
    if (seen) continue;
    used.push_back(e);
    g = poly_mul_binary(g, minimal_polynomial(field_, e));
  }
  if (static_cast<int>(g.size()) - 1 != parity_bits()) throw std::runtime_error("generator degree");
  gen_.assign(g.begin(), g.end());

  // Invert the map from parity bits to syndromes
  const int r = parity_bits();
  const uint32_t syn_mask = (1u << r) - 1;
  std::vector<uint32_t> rows(r), inverse(r);
  for (int i = 0; i < r; ++i) {
    rows[i] = position_state_[info_bits() + i] & syn_mask;
    inverse[i] = 1u << i;
  }
  // Gaussian elimination on the r columns: find for each syndrome bit the
  // combination of parity bits that produces exactly that bit
  for (int bit = 0; bit < r; ++bit) {
    int pivot = -1;
    for (int i = bit; i < r; ++i)
      if ((rows[i] >> bit) & 1u) {
        pivot = i;
        break;
      }
    if (pivot < 0) throw std::runtime_error("parity map is singular");
    std::swap(rows[bit], rows[pivot]);
    std::swap(inverse[bit], inverse[pivot]);
    for (int i = 0; i < r; ++i)
      if (i != bit && ((rows[i] >> bit) & 1u)) {
        rows[i] ^= rows[bit];
        inverse[i] ^= inverse[bit];
      }
  }
  parity_solve_ = inverse;
}

uint32_t BchCodec::parity_for(uint32_t state) const {
  const uint32_t syn = state & ((1u << parity_bits()) - 1);
  uint32_t parity = 0;
  for (int bit = 0; bit < parity_bits(); ++bit)
    if ((syn >> bit) & 1u) parity ^= parity_solve_[bit];
  return parity;
}

const BchCodec& BchCodec::production() {
  static const BchCodec code(10, 0x409, 3, kBlockSize);  // x^10 + x^3 + 1
  return code;
}

const BchCodec& BchCodec::formal() {
  static const BchCodec code(5, 0x25, 2, 16);  // x^5 + x^2 + 1
  return code;
}

uint32_t BchCodec::state(const std::vector<uint8_t>& bits) const {
  uint32_t s = 0;
  for (int p = 0; p < length(); ++p)
    if (bits[p]) s ^= position_state_[p];
  return s;
}

void BchCodec::encode(std::vector<uint8_t>& bits) const {
  const int r = parity_bits();
  std::vector<uint8_t> rem(r, 0);  // rem[i] coefficient of x^i
  for (int p = 0; p < info_bits(); ++p) {
    const uint8_t feedback = bits[p] ^ rem[r - 1];
    for (int i = r - 1; i > 0; --i) rem[i] = rem[i - 1] ^ (feedback & gen_[i]);
    rem[0] = feedback & gen_[0];
  }
  for (int i = 0; i < r; ++i) bits[info_bits() + i] = rem[r - 1 - i];
  uint8_t column = 0, row = 0;
  for (int p = 0; p < half_; ++p) column ^= bits[p];
  for (int p = half_; p < bch_length(); ++p) row ^= bits[p];
  bits[2 * half_ - 2] = column;
  bits[2 * half_ - 1] = row;
}

uint32_t BchCodec::syndrome_of_exponents(const int* exponents, int count) const {
  uint32_t s = 0;
  for (int i = 0; i < count; ++i)
    for (int j = 0; j < t_; ++j) s ^= field_.exp((2 * j + 1) * exponents[i]) << (j * degree_);
  return s;
}

namespace {

// Root tables: quadratic y^2 + y = c and the cubics y^3 = c, y^3 + y = c
struct RootTables {
  std::vector<int16_t> quad;                 // one root y (the other is y + 1), or -1
  std::vector<std::array<int16_t, 3>> cube;  // roots of y^3 = c
  std::vector<uint8_t> cube_count;
  std::vector<std::array<int16_t, 3>> cubic;  // roots of y^3 + y = c
  std::vector<uint8_t> cubic_count;
};

const RootTables& root_tables(const GaloisField& f) {
  static std::map<int, RootTables> cache;
  auto it = cache.find(f.degree());
  if (it != cache.end()) return it->second;
  RootTables t;
  const int size = f.order() + 1;
  t.quad.assign(size, -1);
  t.cube.assign(size, {0, 0, 0});
  t.cube_count.assign(size, 0);
  t.cubic.assign(size, {0, 0, 0});
  t.cubic_count.assign(size, 0);
  for (int y = 0; y < size; ++y) {
    const uint32_t y2 = f.mul(y, y);
    const uint32_t y3 = f.mul(y2, y);
    const uint32_t q = y2 ^ y;
    if (t.quad[q] < 0) t.quad[q] = static_cast<int16_t>(y);
    if (t.cube_count[y3] < 3) t.cube[y3][t.cube_count[y3]++] = static_cast<int16_t>(y);
    const uint32_t c = y3 ^ y;
    if (t.cubic_count[c] < 3) t.cubic[c][t.cubic_count[c]++] = static_cast<int16_t>(y);
  }
  return cache.emplace(f.degree(), std::move(t)).first->second;
}

}  // namespace

// Distinct nonzero roots of the monic polynomial x^deg + sigma[1] x^(deg-1)
// + ... + sigma[deg]; returns the number found, as exponents of the roots
int BchCodec::roots(const uint32_t* sigma, int deg, int* exps) const {
  const GaloisField& f = field_;
  const RootTables& tab = root_tables(f);
  uint32_t r[3];
  int n = 0;
  if (deg == 1) {
    r[n++] = sigma[1];
  } else if (deg == 2) {
    const uint32_t a = sigma[1], b = sigma[2];
    if (a == 0) return 0;  // double root
    const uint32_t c = f.div(b, f.mul(a, a));
    if (tab.quad[c] < 0) return 0;
    const uint32_t y = static_cast<uint32_t>(tab.quad[c]);
    r[n++] = f.mul(a, y);
    r[n++] = f.mul(a, y ^ 1);
  } else if (deg == 3) {
    const uint32_t a = sigma[1], b = sigma[2], c = sigma[3];
    const uint32_t p = f.mul(a, a) ^ b;
    const uint32_t q = f.mul(a, b) ^ c;
    if (p == 0) {
      for (int i = 0; i < tab.cube_count[q]; ++i) r[n++] = static_cast<uint32_t>(tab.cube[q][i]) ^ a;
    } else {
      // y = s z with s^2 = p turns y^3 + p y + q into z^3 + z + q / s^3
      const uint32_t s = f.exp((f.log(p) * ((f.order() + 1) / 2)) % f.order());
      const uint32_t w = f.div(q, f.mul(s, f.mul(s, s)));
      for (int i = 0; i < tab.cubic_count[w]; ++i)
        r[n++] = f.mul(s, static_cast<uint32_t>(tab.cubic[w][i])) ^ a;
    }
  }
  if (n != deg) return 0;
  for (int i = 0; i < n; ++i) {
    if (r[i] == 0) return 0;
    for (int j = 0; j < i; ++j)
      if (r[i] == r[j]) return 0;
  }
  // Roots of the locator polynomial in this form are the error locators X
  for (int i = 0; i < n; ++i) exps[i] = f.log(r[i]);
  return n;
}

// Berlekamp-Massey on S1..S2t, then roots, then a check that the found set
// reproduces the syndromes. A set of at most t errors is unique, so a check
// failure means that no such set exists.
bool BchCodec::locate(uint32_t s1, uint32_t s3, uint32_t s5, int* exps, int* count) const {
  const GaloisField& f = field_;
  *count = 0;
  if (s1 == 0 && s3 == 0 && s5 == 0) return true;
  const int n2t = 2 * t_;
  uint32_t s[7] = {0};
  s[1] = s1;
  s[2] = f.mul(s1, s1);
  s[3] = s3;
  s[4] = f.mul(s[2], s[2]);
  s[5] = s5;
  s[6] = f.mul(s3, s3);

  // Lambda(x) = 1 + l1 x + ..., connection polynomial
  uint32_t lambda[8] = {1}, prev[8] = {1}, tmp[8];
  int len = 0, shift = 1;
  uint32_t prev_disc = 1;
  for (int k = 1; k <= n2t; ++k) {
    uint32_t d = s[k];
    for (int i = 1; i <= len; ++i) d ^= f.mul(lambda[i], s[k - i]);
    if (d == 0) {
      ++shift;
      continue;
    }
    const uint32_t coef = f.div(d, prev_disc);
    std::memcpy(tmp, lambda, sizeof(tmp));
    for (int i = 0; i + shift < 8; ++i) lambda[i + shift] ^= f.mul(coef, prev[i]);
    if (2 * len <= k - 1) {
      len = k - len;
      std::memcpy(prev, tmp, sizeof(prev));
      prev_disc = d;
      shift = 1;
    } else {
      ++shift;
    }
  }
  if (len > t_) return false;
  for (int i = len + 1; i < 8; ++i)
    if (lambda[i] != 0) return false;
  if (lambda[len] == 0) return false;

  // Lambda has roots X^-1, so its reverse x^len Lambda(1/x) has roots X
  uint32_t sigma[4] = {1, 0, 0, 0};
  for (int i = 0; i <= len; ++i) sigma[i] = lambda[i];
  int found = roots(sigma, len, exps);
  if (found != len) return false;

  // The rule asks for a set whose syndromes equal the state
  uint32_t want = s1 | (s3 << degree_);
  if (t_ >= 3) want |= s5 << (2 * degree_);
  if (syndrome_of_exponents(exps, found) != want) return false;
  *count = found;
  return true;
}

BchResult BchCodec::decode(uint32_t state) const {
  BchResult r;
  if (state == 0) return r;
  int exps[3];
  int nu = 0;
  if (!locate(s1(state), s3(state), s5(state), exps, &nu)) {
    r.status = DecStatus::kFailLocator;
    return r;
  }
  for (int i = 0; i < nu; ++i) {
    if (exps[i] > bch_length() - 1) {
      r.status = DecStatus::kFailRange;
      return r;
    }
  }
  int column_flips = 0, row_flips = 0;
  int pos[4];
  for (int i = 0; i < nu; ++i) {
    pos[i] = bch_length() - 1 - exps[i];
    if (pos[i] < half_)
      ++column_flips;
    else
      ++row_flips;
  }
  const int r0 = p0(state) ^ (column_flips & 1);
  const int r1 = p1(state) ^ (row_flips & 1);
  if (nu + r0 + r1 > t_) {
    r.status = DecStatus::kFailCheck;
    return r;
  }
  int n = nu;
  if (r0) pos[n++] = 2 * half_ - 2;
  if (r1) pos[n++] = 2 * half_ - 1;
  for (int i = 1; i < n; ++i)
    for (int j = i; j > 0 && pos[j - 1] > pos[j]; --j) std::swap(pos[j - 1], pos[j]);
  r.status = DecStatus::kCorrected;
  r.count = n;
  for (int i = 0; i < n; ++i) r.position[i] = pos[i];
  return r;
}

BchResult BchCodec::decode_search(uint32_t state) const {
  // Tables of the syndromes of every set of one or two exponents
  struct Tables {
    std::unordered_map<uint32_t, std::pair<int, int>> sets;  // (-1, e) for one
  };
  static std::map<const BchCodec*, Tables> cache;
  Tables& tab = cache[this];
  const int n = field_.order();
  const uint32_t syn_mask = (1u << (t_ * degree_)) - 1;
  if (tab.sets.empty()) {
    tab.sets.reserve(n * n / 2 + n);
    for (int a = 0; a < n; ++a) {
      int e[2] = {a, 0};
      tab.sets[syndrome_of_exponents(e, 1)] = {-1, a};
      for (int b = a + 1; b < n; ++b) {
        e[1] = b;
        tab.sets[syndrome_of_exponents(e, 2)] = {a, b};
      }
    }
  }
  BchResult r;
  if (state == 0) return r;
  const uint32_t s = state & syn_mask;
  std::vector<int> found;
  bool ok = false;
  if (s == 0) {
    ok = true;
  } else {
    auto it = tab.sets.find(s);
    if (it != tab.sets.end()) {
      ok = true;
      if (it->second.first >= 0) found.push_back(it->second.first);
      found.push_back(it->second.second);
    } else if (t_ >= 3) {
      for (int a = 0; a < n && !ok; ++a) {
        int e[1] = {a};
        auto jt = tab.sets.find(s ^ syndrome_of_exponents(e, 1));
        if (jt != tab.sets.end() && jt->second.first >= 0 && jt->second.first != a && jt->second.second != a) {
          ok = true;
          found = {a, jt->second.first, jt->second.second};
        }
      }
    }
  }
  if (!ok) {
    r.status = DecStatus::kFailLocator;
    return r;
  }
  for (int e : found)
    if (e > bch_length() - 1) {
      r.status = DecStatus::kFailRange;
      return r;
    }
  std::vector<int> pos;
  int c = 0, w = 0;
  for (int e : found) {
    int p = bch_length() - 1 - e;
    pos.push_back(p);
    (p < half_ ? c : w) ^= 1;
  }
  const int r0 = p0(state) ^ c, r1 = p1(state) ^ w;
  if (static_cast<int>(found.size()) + r0 + r1 > t_) {
    r.status = DecStatus::kFailCheck;
    return r;
  }
  if (r0) pos.push_back(2 * half_ - 2);
  if (r1) pos.push_back(2 * half_ - 1);
  std::sort(pos.begin(), pos.end());
  r.status = DecStatus::kCorrected;
  r.count = static_cast<int>(pos.size());
  for (int i = 0; i < r.count; ++i) r.position[i] = pos[i];
  return r;
}

const char* to_string(DecStatus s) {
  switch (s) {
    case DecStatus::kZero: return "ZERO";
    case DecStatus::kCorrected: return "CORRECTED";
    case DecStatus::kFailLocator: return "FAIL_LOCATOR";
    case DecStatus::kFailRange: return "FAIL_RANGE";
    case DecStatus::kFailCheck: return "FAIL_CHECK";
  }
  return "?";
}

// ---------------------------------------------------------------------------
// RS(255,239)

RsCodec::RsCodec() : field_(8, 0x11d) {
  std::array<uint8_t, kRsParity + 1> g{};
  g[0] = 1;
  for (int i = 0; i < kRsParity; ++i) {
    // multiply by (x + alpha^i)
    const uint32_t root = field_.exp(i);
    for (int j = i + 1; j > 0; --j) g[j] = static_cast<uint8_t>(g[j - 1] ^ field_.mul(g[j], root));
    g[0] = static_cast<uint8_t>(field_.mul(g[0], root));
  }
  gen_ = g;
}

const RsCodec& RsCodec::instance() {
  static const RsCodec codec;
  return codec;
}

void RsCodec::encode(uint8_t* cw) const {
  uint8_t rem[kRsParity] = {0};  // rem[i] coefficient of x^i
  for (int n = 0; n < kRsK; ++n) {
    const uint8_t feedback = cw[n] ^ rem[kRsParity - 1];
    for (int i = kRsParity - 1; i > 0; --i) rem[i] = static_cast<uint8_t>(rem[i - 1] ^ field_.mul(feedback, gen_[i]));
    rem[0] = static_cast<uint8_t>(field_.mul(feedback, gen_[0]));
  }
  for (int i = 0; i < kRsParity; ++i) cw[kRsK + i] = rem[kRsParity - 1 - i];
}

RsResult RsCodec::decode(uint8_t* cw) const {
  const GaloisField& f = field_;
  RsResult res;
  uint32_t s[kRsParity];
  bool zero = true;
  for (int i = 0; i < kRsParity; ++i) {
    const uint32_t a = f.exp(i);
    uint32_t v = 0;
    for (int n = 0; n < kRsN; ++n) v = f.mul(v, a) ^ cw[n];
    s[i] = v;
    if (v) zero = false;
  }
  if (zero) return res;

  // Berlekamp-Massey
  uint32_t lambda[kRsParity + 1] = {1}, prev[kRsParity + 1] = {1}, tmp[kRsParity + 1];
  int len = 0, shift = 1;
  uint32_t prev_disc = 1;
  for (int k = 0; k < kRsParity; ++k) {
    uint32_t d = s[k];
    for (int i = 1; i <= len; ++i) d ^= f.mul(lambda[i], s[k - i]);
    if (d == 0) {
      ++shift;
      continue;
    }
    const uint32_t coef = f.div(d, prev_disc);
    std::memcpy(tmp, lambda, sizeof(tmp));
    for (int i = 0; i + shift <= kRsParity; ++i) lambda[i + shift] ^= f.mul(coef, prev[i]);
    if (2 * len <= k) {
      len = k + 1 - len;
      std::memcpy(prev, tmp, sizeof(prev));
      prev_disc = d;
      shift = 1;
    } else {
      ++shift;
    }
  }
  res.ok = false;
  if (len > kRsParity / 2) return res;
  for (int i = len + 1; i <= kRsParity; ++i)
    if (lambda[i]) return res;

  // Chien: symbol n has locator X = alpha^(254 - n)
  int positions[kRsParity / 2];
  int found = 0;
  for (int n = 0; n < kRsN; ++n) {
    const uint32_t xinv = f.exp(-(254 - n));
    uint32_t v = 0;
    for (int i = len; i >= 0; --i) v = f.mul(v, xinv) ^ lambda[i];
    if (v == 0) {
      if (found == kRsParity / 2) return res;
      positions[found++] = n;
    }
  }
  if (found != len) return res;

  // Forney, first consecutive root alpha^0: e = X * Omega(X^-1) / Lambda'(X^-1)
  uint32_t omega[kRsParity] = {0};
  for (int i = 0; i < kRsParity; ++i)
    for (int j = 0; j <= len && j <= i; ++j) omega[i] ^= f.mul(lambda[j], s[i - j]);
  uint8_t fixed[kRsN];
  std::memcpy(fixed, cw, kRsN);
  for (int k = 0; k < found; ++k) {
    const uint32_t x = f.exp(254 - positions[k]);
    const uint32_t xinv = f.inv(x);
    uint32_t num = 0;
    for (int i = kRsParity - 1; i >= 0; --i) num = f.mul(num, xinv) ^ omega[i];
    uint32_t den = 0;
    for (int i = 1; i <= len; i += 2) den ^= f.mul(lambda[i], f.pow(xinv, i - 1));
    if (den == 0) return res;
    const uint32_t e = f.mul(x, f.div(num, den));
    if (e == 0) return res;
    fixed[positions[k]] ^= static_cast<uint8_t>(e);
  }

  // Accept only a pattern that leaves every syndrome zero
  for (int i = 0; i < kRsParity; ++i) {
    const uint32_t a = f.exp(i);
    uint32_t v = 0;
    for (int n = 0; n < kRsN; ++n) v = f.mul(v, a) ^ fixed[n];
    if (v) return res;
  }
  std::memcpy(cw, fixed, kRsN);
  res.ok = true;
  res.count = found;
  for (int k = 0; k < found; ++k) res.position[k] = positions[k];
  return res;
}

void RsCodec::encode_row(uint8_t* row) const {
  uint8_t cw[kRsN];
  for (int i = 0; i < kRsInterleave; ++i) {
    for (int n = 0; n < kRsN; ++n) cw[n] = row[16 * n + i];
    encode(cw);
    for (int n = kRsK; n < kRsN; ++n) row[16 * n + i] = cw[n];
  }
}

int RsCodec::decode_row(uint8_t* row, RsResult* results) const {
  uint8_t cw[kRsN];
  int corrected = 0;
  for (int i = 0; i < kRsInterleave; ++i) {
    for (int n = 0; n < kRsN; ++n) cw[n] = row[16 * n + i];
    RsResult r = decode(cw);
    if (r.ok && r.count)
      for (int n = 0; n < kRsN; ++n) row[16 * n + i] = cw[n];
    corrected += r.ok ? r.count : 0;
    if (results) results[i] = r;
  }
  return corrected;
}

}  // namespace dsn
