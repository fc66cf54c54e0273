// Reference decoder: Berlekamp-Massey and a full Chien search over the unshortened code
#include "bch_reference.h"

#include <algorithm>
#include <stdexcept>

namespace bch {

const CodeParams kProduction = {10, 0x409, 3, 510, 1018};
const CodeParams kFormal = {5, 0x25, 2, 16, 30};

const char* status_name(Status status) {
    switch (status) {
        case Status::kZero: return "ZERO";
        case Status::kCorrected: return "CORRECTED";
        case Status::kFailLocator: return "FAIL_LOCATOR";
        case Status::kFailRange: return "FAIL_RANGE";
        case Status::kFailCheck: return "FAIL_CHECK";
    }
    return "?";
}

Field::Field(const CodeParams& params)
    : order_(params.order()), antilog_(params.order()), log_(params.order() + 1, -1) {
    unsigned element = 1;
    for (int exponent = 0; exponent < order_; ++exponent) {
        antilog_[exponent] = element;
        if (log_[element] >= 0) throw std::runtime_error("polynomial is not primitive");
        log_[element] = exponent;
        element <<= 1;
        if (element >> params.degree) element ^= params.poly;
    }
    if (element != 1) throw std::runtime_error("polynomial is not primitive");
}

unsigned Field::mul(unsigned a, unsigned b) const {
    if (a == 0 || b == 0) return 0;
    int exponent = log_[a] + log_[b];
    return antilog_[exponent >= order_ ? exponent - order_ : exponent];
}

unsigned Field::inv(unsigned a) const {
    if (a == 0) throw std::runtime_error("inverse of zero");
    return antilog_[(order_ - log_[a]) % order_];
}

unsigned Field::pow_alpha(long exponent) const {
    long reduced = exponent % order_;
    if (reduced < 0) reduced += order_;
    return antilog_[reduced];
}

Decoder::Decoder(const CodeParams& params) : params_(params), field_(params) {}

std::vector<unsigned> Decoder::syndromes_of_exponents(const std::vector<int>& exponents) const {
    std::vector<unsigned> syndrome(params_.t, 0);
    for (int exponent : exponents) {
        for (int j = 0; j < params_.t; ++j) {
            syndrome[j] ^= field_.pow_alpha(static_cast<long>(2 * j + 1) * exponent);
        }
    }
    return syndrome;
}

State Decoder::state_of_errors(const std::vector<int>& positions) const {
    State state;
    std::vector<int> exponents;
    for (int position : positions) {
        if (position < 0 || position >= params_.comp_len()) {
            throw std::runtime_error("bad position");
        }
        if (position < params_.bch_len) exponents.push_back(params_.bch_len - 1 - position);
        bool column = position < params_.block || position == params_.bch_len;
        if (column) {
            state.parity_column ^= 1;
        } else {
            state.parity_row ^= 1;
        }
    }
    state.syndrome = syndromes_of_exponents(exponents);
    return state;
}

std::optional<std::vector<int>> Decoder::error_exponents(
    const std::vector<unsigned>& syndrome) const {
    const int t = params_.t;
    bool all_zero =
        std::all_of(syndrome.begin(), syndrome.end(), [](unsigned s) { return s == 0; });
    if (all_zero) return std::vector<int>{};

    // S_1 .. S_2t, even ones by squaring
    std::vector<unsigned> s(2 * t + 1, 0);
    for (int j = 1; j <= 2 * t; ++j) {
        if (j % 2 == 1) {
            s[j] = syndrome[(j - 1) / 2];
        } else {
            s[j] = field_.mul(s[j / 2], s[j / 2]);
        }
    }

    // Berlekamp-Massey
    std::vector<unsigned> locator(2 * t + 2, 0);
    std::vector<unsigned> previous(2 * t + 2, 0);
    locator[0] = 1;
    previous[0] = 1;
    int length = 0;
    int shift = 1;
    unsigned previous_discrepancy = 1;
    for (int n = 0; n < 2 * t; ++n) {
        unsigned discrepancy = s[n + 1];
        for (int i = 1; i <= length; ++i) discrepancy ^= field_.mul(locator[i], s[n + 1 - i]);
        if (discrepancy == 0) {
            ++shift;
            continue;
        }
        unsigned scale = field_.mul(discrepancy, field_.inv(previous_discrepancy));
        std::vector<unsigned> saved = locator;
        for (size_t i = 0; i + shift < locator.size(); ++i) {
            locator[i + shift] ^= field_.mul(scale, previous[i]);
        }
        if (2 * length <= n) {
            length = n + 1 - length;
            previous = saved;
            previous_discrepancy = discrepancy;
            shift = 1;
        } else {
            ++shift;
        }
    }
    if (length > t) return std::nullopt;
    for (size_t i = length + 1; i < locator.size(); ++i) {
        if (locator[i] != 0) return std::nullopt;
    }

    // Chien search over every nonzero element, terms kept as exponents
    const int n = field_.order();
    std::vector<int> term;
    std::vector<int> step;
    for (int i = 0; i <= length; ++i) {
        if (locator[i] != 0) {
            term.push_back(field_.log(locator[i]));
            step.push_back(i % n);
        }
    }
    std::vector<int> exponents;
    for (int e = 0; e < n; ++e) {
        unsigned value = 0;
        for (size_t k = 0; k < term.size(); ++k) {
            value ^= field_.antilog(term[k]);
            term[k] -= step[k];
            if (term[k] < 0) term[k] += n;
        }
        if (value == 0) exponents.push_back(e);
    }
    if (static_cast<int>(exponents.size()) != length) return std::nullopt;

    // The set must reproduce the syndromes exactly
    if (syndromes_of_exponents(exponents) != syndrome) return std::nullopt;
    return exponents;
}

Result Decoder::decode(const State& state) const {
    Result result;
    std::optional<std::vector<int>> exponents = error_exponents(state.syndrome);
    if (!exponents) {
        result.status = Status::kFailLocator;
        return result;
    }
    for (int e : *exponents) {
        if (e > params_.bch_len - 1) {
            result.status = Status::kFailRange;
            return result;
        }
    }
    unsigned residual_column = state.parity_column;
    unsigned residual_row = state.parity_row;
    std::vector<int> flips;
    for (int e : *exponents) {
        int position = params_.bch_len - 1 - e;
        flips.push_back(position);
        if (position < params_.block) {
            residual_column ^= 1;
        } else {
            residual_row ^= 1;
        }
    }
    int weight = static_cast<int>(flips.size()) + residual_column + residual_row;
    if (weight > params_.t) {
        result.status = Status::kFailCheck;
        return result;
    }
    if (residual_column) flips.push_back(params_.bch_len);
    if (residual_row) flips.push_back(params_.bch_len + 1);
    std::sort(flips.begin(), flips.end());
    bool zero_state = exponents->empty() && state.parity_column == 0 && state.parity_row == 0;
    result.status = zero_state ? Status::kZero : Status::kCorrected;
    result.flips = flips;
    return result;
}

uint64_t Decoder::pack_syndrome(const State& state) const {
    uint64_t packed = 0;
    for (int j = 0; j < params_.t; ++j) {
        packed |= static_cast<uint64_t>(state.syndrome[j]) << (j * params_.degree);
    }
    return packed;
}

unsigned Decoder::pack_parity(const State& state) const {
    return (state.parity_row << 1) | state.parity_column;
}

State Decoder::unpack(uint64_t syndrome, unsigned parity) const {
    State state;
    unsigned mask = (1u << params_.degree) - 1;
    for (int j = 0; j < params_.t; ++j) {
        state.syndrome.push_back(static_cast<unsigned>(syndrome >> (j * params_.degree)) & mask);
    }
    state.parity_column = parity & 1;
    state.parity_row = (parity >> 1) & 1;
    return state;
}

}  // namespace bch
