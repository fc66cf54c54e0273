// Reference decoder of the staircase component code
#pragma once

#include <cstdint>
#include <optional>
#include <vector>

namespace bch {

struct CodeParams {
    int degree;          // m of GF(2^m)
    unsigned poly;       // primitive polynomial with its leading term
    int t;               // correctable errors
    int block;           // positions of the column half
    int bch_len;         // shortened BCH length, check bits follow
    int comp_len() const { return bch_len + 2; }
    int order() const { return (1 << degree) - 1; }
};

// Production code and the small formal code
extern const CodeParams kProduction;
extern const CodeParams kFormal;

enum class Status : int {
    kZero = 0,
    kCorrected = 1,
    kFailLocator = 2,
    kFailRange = 3,
    kFailCheck = 4,
};

const char* status_name(Status status);

// Component state: odd syndromes S1, S3, ... and the two half parities
struct State {
    std::vector<unsigned> syndrome;
    unsigned parity_column = 0;
    unsigned parity_row = 0;
};

struct Result {
    Status status = Status::kZero;
    std::vector<int> flips;  // sorted positions
};

class Field {
  public:
    explicit Field(const CodeParams& params);
    unsigned mul(unsigned a, unsigned b) const;
    unsigned inv(unsigned a) const;
    unsigned pow_alpha(long exponent) const;
    int order() const { return order_; }
    int log(unsigned a) const { return log_[a]; }
    unsigned antilog(int exponent) const { return antilog_[exponent]; }

  private:
    int order_;
    std::vector<unsigned> antilog_;
    std::vector<int> log_;
};

class Decoder {
  public:
    explicit Decoder(const CodeParams& params);

    const CodeParams& params() const { return params_; }
    const Field& field() const { return field_; }

    // State that a set of error positions (0 to comp_len - 1) leaves
    State state_of_errors(const std::vector<int>& positions) const;

    // Syndromes of a set of exponents of the unshortened code
    std::vector<unsigned> syndromes_of_exponents(const std::vector<int>& exponents) const;

    // Step 1 of the rule: the exponents that explain the syndromes, if any
    std::optional<std::vector<int>> error_exponents(const std::vector<unsigned>& syndrome) const;

    Result decode(const State& state) const;

    // Packing into the request fields
    uint64_t pack_syndrome(const State& state) const;
    unsigned pack_parity(const State& state) const;
    State unpack(uint64_t syndrome, unsigned parity) const;

  private:
    CodeParams params_;
    Field field_;
};

}  // namespace bch
