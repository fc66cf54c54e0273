// Unit testbench of the component decoder
#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <optional>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "bch_reference.h"

#ifdef BCH_FORMAL
#include "Vdsn_bch_decoder_formal_tb.h"
using Dut = Vdsn_bch_decoder_formal_tb;
static const bch::CodeParams& kParams = bch::kFormal;
static const char* kName = "bch t=2";
#else
#include "Vdsn_bch_decoder.h"
using Dut = Vdsn_bch_decoder;
static const bch::CodeParams& kParams = bch::kProduction;
static const char* kName = "bch t=3";
#endif

namespace {

// Request and response layout of bch_req_t and bch_resp_t
constexpr int kTagW = 16;
constexpr int kSyndromeW = 30;
constexpr int kParityW = 2;
constexpr int kPositionW = 11;
constexpr int kSlots = 3;
constexpr int kStatusW = 3;
constexpr int kLatency = 10;

constexpr int kReqParityLsb = 0;
constexpr int kReqSyndromeLsb = kReqParityLsb + kParityW;
constexpr int kReqTagLsb = kReqSyndromeLsb + kSyndromeW;
constexpr int kReqValidLsb = kReqTagLsb + kTagW;

constexpr int kRespPositionLsb = 0;
constexpr int kRespFlipValidLsb = kRespPositionLsb + kSlots * kPositionW;
constexpr int kRespStatusLsb = kRespFlipValidLsb + kSlots;
constexpr int kRespTagLsb = kRespStatusLsb + kStatusW;
constexpr int kRespValidLsb = kRespTagLsb + kTagW;

uint64_t field(uint64_t word, int lsb, int width) {
    return (word >> lsb) & ((uint64_t{1} << width) - 1);
}

struct Vector {
    bch::State state;
    std::optional<std::vector<int>> known_flips;
    std::optional<bch::Status> known_status;
    int kind;
};

enum Kind { kWeight1, kWeight2, kRandomErrors, kRandomState, kMiscorrection, kOutOfRange,
            kCubeRoots, kExhaustiveState, kKinds };
const char* kKindNames[kKinds] = {"weight 1", "weight 2", "random errors", "random state",
                                   "miscorrection", "out of range", "cube roots",
                                   "every state"};

struct Options {
    uint64_t seed = 1;
    int random_errors = 0;
    int random_states = 0;
    int pairs_per_stratum = 0;
    bool all_pairs = false;
    int miscorrections = 0;
    int out_of_range = 0;
    int cube_roots = 0;
};

class Plan {
  public:
    Plan(const bch::Decoder& decoder, const Options& options)
        : decoder_(decoder), params_(decoder.params()), options_(options), rng_(options.seed) {}

    std::vector<Vector> build() {
        weight_one();
        weight_two();
        random_errors();
        random_states();
        miscorrections();
        out_of_range();
        cube_roots();
        if (params_.degree <= 6) every_state();
        std::shuffle(vectors_.begin(), vectors_.end(), rng_);
        return std::move(vectors_);
    }

  private:
    void add_errors(std::vector<int> positions, int kind) {
        Vector vector;
        vector.state = decoder_.state_of_errors(positions);
        vector.kind = kind;
        if (static_cast<int>(positions.size()) <= params_.t) {
            std::sort(positions.begin(), positions.end());
            vector.known_flips = positions;
            vector.known_status = positions.empty() ? bch::Status::kZero : bch::Status::kCorrected;
        }
        vectors_.push_back(vector);
    }

    std::vector<int> distinct_positions(int count, int low, int high) {
        std::uniform_int_distribution<int> pick(low, high);
        std::set<int> chosen;
        while (static_cast<int>(chosen.size()) < count) chosen.insert(pick(rng_));
        return std::vector<int>(chosen.begin(), chosen.end());
    }

    void weight_one() {
        add_errors({}, kWeight1);
        for (int p = 0; p < params_.comp_len(); ++p) add_errors({p}, kWeight1);
    }

    // Pairs by the halves they hit, every pair that touches a check bit
    void weight_two() {
        const int n = params_.comp_len();
        if (options_.all_pairs || n <= 64) {
            for (int p = 0; p < n; ++p) {
                for (int q = p + 1; q < n; ++q) add_errors({p, q}, kWeight2);
            }
            return;
        }
        const int column_last = params_.block - 1;
        const int row_first = params_.block;
        const int row_last = params_.bch_len - 1;
        const int strata[3][4] = {{0, column_last, 0, column_last},
                                  {0, column_last, row_first, row_last},
                                  {row_first, row_last, row_first, row_last}};
        for (const auto& stratum : strata) {
            std::uniform_int_distribution<int> first(stratum[0], stratum[1]);
            std::uniform_int_distribution<int> second(stratum[2], stratum[3]);
            for (int i = 0; i < options_.pairs_per_stratum; ++i) {
                int p = first(rng_);
                int q = second(rng_);
                if (p == q) continue;
                add_errors({p, q}, kWeight2);
            }
        }
        for (int p = 0; p < params_.bch_len; ++p) {
            add_errors({p, params_.bch_len}, kWeight2);
            add_errors({p, params_.bch_len + 1}, kWeight2);
        }
        add_errors({params_.bch_len, params_.bch_len + 1}, kWeight2);
    }

    void random_errors() {
        const int max_weight = 2 * params_.t;
        std::uniform_int_distribution<int> weight(0, max_weight);
        for (int i = 0; i < options_.random_errors; ++i) {
            add_errors(distinct_positions(weight(rng_), 0, params_.comp_len() - 1), kRandomErrors);
        }
    }

    void random_states() {
        const int state_bits = params_.degree * params_.t + 2;
        for (int i = 0; i < options_.random_states; ++i) {
            uint64_t word = rng_() & ((uint64_t{1} << state_bits) - 1);
            Vector vector;
            vector.state = decoder_.unpack(word >> 2, static_cast<unsigned>(word & 3));
            vector.kind = kRandomState;
            vectors_.push_back(vector);
        }
    }

    // t + 1 errors in the BCH part whose syndromes match t other positions
    void miscorrections() {
        int found = 0;
        long tries = 0;
        while (found < options_.miscorrections) {
            if (++tries > 1000L * options_.miscorrections + 100000) {
                std::fprintf(stderr, "no miscorrection patterns found\n");
                std::exit(2);
            }
            std::vector<int> errors = distinct_positions(params_.t + 1, 0, params_.bch_len - 1);
            std::vector<int> exponents;
            for (int p : errors) exponents.push_back(params_.bch_len - 1 - p);
            auto decoded = decoder_.error_exponents(decoder_.syndromes_of_exponents(exponents));
            if (!decoded || static_cast<int>(decoded->size()) != params_.t) continue;
            bool inside = std::all_of(decoded->begin(), decoded->end(),
                                      [&](int e) { return e <= params_.bch_len - 1; });
            if (!inside) continue;
            Vector vector;
            vector.state = decoder_.state_of_errors(errors);
            vector.known_status = bch::Status::kFailCheck;
            vector.kind = kMiscorrection;
            vectors_.push_back(vector);
            ++found;
        }
    }

    // At least one exponent of the unshortened code past the shortened one
    void out_of_range() {
        std::uniform_int_distribution<int> outside(params_.bch_len, params_.order() - 1);
        std::uniform_int_distribution<int> extra(0, params_.t - 1);
        std::uniform_int_distribution<unsigned> bit(0, 1);
        for (int i = 0; i < options_.out_of_range; ++i) {
            std::set<int> exponents = {outside(rng_)};
            int total = 1 + extra(rng_);
            std::uniform_int_distribution<int> any(0, params_.order() - 1);
            while (static_cast<int>(exponents.size()) < total) exponents.insert(any(rng_));
            Vector vector;
            std::vector<int> listed(exponents.begin(), exponents.end());
            vector.state.syndrome = decoder_.syndromes_of_exponents(listed);
            vector.state.parity_column = bit(rng_);
            vector.state.parity_row = bit(rng_);
            vector.known_status = bch::Status::kFailRange;
            vector.kind = kOutOfRange;
            vectors_.push_back(vector);
        }
    }

    // Error locators whose depressed cubic is w^3 = c, from the cube roots of unity:
    // pairs x, x w and triples b + a, b + a w, b + a w^2
    void cube_roots() {
        const int n = params_.order();
        if (n % 3 != 0) return;
        const bch::Field& field = decoder_.field();
        const unsigned omega = field.antilog(n / 3);
        const int last = params_.bch_len - 1;
        for (int e = 0; e <= last; ++e) {
            for (int step : {n / 3, 2 * n / 3}) {
                int other = e + step;
                if (other <= last) add_errors({last - e, last - other}, kCubeRoots);
            }
        }
        std::uniform_int_distribution<unsigned> element(1, n);
        int made = 0;
        while (made < options_.cube_roots) {
            unsigned a = element(rng_);
            unsigned b = element(rng_);
            unsigned aw = field.mul(a, omega);
            unsigned aww = field.mul(aw, omega);
            std::vector<unsigned> roots = {a ^ b, aw ^ b, aww ^ b};
            if (std::find(roots.begin(), roots.end(), 0u) != roots.end()) continue;
            std::vector<int> positions;
            for (unsigned root : roots) positions.push_back(last - field.log(root));
            if (*std::min_element(positions.begin(), positions.end()) < 0) continue;
            add_errors(positions, kCubeRoots);
            ++made;
        }
    }

    void every_state() {
        const int state_bits = params_.degree * params_.t + 2;
        for (uint64_t word = 0; word < (uint64_t{1} << state_bits); ++word) {
            Vector vector;
            vector.state = decoder_.unpack(word >> 2, static_cast<unsigned>(word & 3));
            vector.kind = kExhaustiveState;
            vectors_.push_back(vector);
        }
    }

    const bch::Decoder& decoder_;
    const bch::CodeParams& params_;
    Options options_;
    std::mt19937_64 rng_;
    std::vector<Vector> vectors_;
};

// Decoder of the formal code by lookup over every set of up to t exponents
bool check_reference_against_lookup(const bch::Decoder& decoder) {
    const bch::CodeParams& params = decoder.params();
    const int n = params.order();
    const int syndrome_bits = params.degree * params.t;
    std::vector<int> owner(size_t{1} << syndrome_bits, -1);
    std::vector<std::vector<int>> sets;
    std::vector<int> current;
    std::function<void(int)> walk = [&](int start) {
        uint64_t key = 0;
        auto syndrome = decoder.syndromes_of_exponents(current);
        for (int j = 0; j < params.t; ++j) key |= uint64_t{syndrome[j]} << (j * params.degree);
        if (owner[key] >= 0) {
            std::fprintf(stderr, "two sets share a syndrome\n");
            std::exit(2);
        }
        owner[key] = static_cast<int>(sets.size());
        sets.push_back(current);
        if (static_cast<int>(current.size()) == params.t) return;
        for (int e = start; e < n; ++e) {
            current.push_back(e);
            walk(e + 1);
            current.pop_back();
        }
    };
    walk(0);
    int mismatches = 0;
    for (uint64_t key = 0; key < owner.size(); ++key) {
        bch::State state = decoder.unpack(key, 0);
        auto decoded = decoder.error_exponents(state.syndrome);
        bool expected = owner[key] >= 0;
        if (expected != decoded.has_value() || (expected && *decoded != sets[owner[key]])) {
            ++mismatches;
        }
    }
    std::printf("%s: reference against lookup over %zu syndromes, %d mismatches\n", kName,
                owner.size(), mismatches);
    return mismatches == 0;
}

struct Pending {
    size_t index;
    uint64_t due;
    unsigned tag;
};

uint64_t arg_value(const char* plusarg, uint64_t fallback) {
    const char* text = Verilated::commandArgsPlusMatch(plusarg);
    if (!text || !*text) return fallback;
    const char* equals = std::strchr(text, '=');
    return equals ? std::strtoull(equals + 1, nullptr, 0) : fallback;
}

}  // namespace

int main(int argc, char** argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->fatalOnError(false);
    auto dut = std::make_unique<Dut>(context.get());

    bch::Decoder decoder(kParams);
    const bool formal = kParams.degree < 10;
    Options options;
    options.seed = arg_value("seed=", 1);
    options.random_errors = static_cast<int>(arg_value("random_errors=", formal ? 20000 : 140000));
    options.random_states = static_cast<int>(arg_value("random_states=", formal ? 4000 : 60000));
    options.pairs_per_stratum = static_cast<int>(arg_value("pairs=", 10000));
    options.all_pairs = arg_value("all_pairs=", 0) != 0;
    options.miscorrections = static_cast<int>(arg_value("miscorrections=", 2000));
    options.out_of_range = static_cast<int>(arg_value("out_of_range=", formal ? 500 : 2000));
    options.cube_roots = static_cast<int>(arg_value("cube_roots=", 2000));

    long passed = 0;
    long failed = 0;
    int reported = 0;
    auto report = [&](const char* format, auto... values) {
        if (reported++ < 20) std::printf(format, values...);
    };

    if (formal && !check_reference_against_lookup(decoder)) ++failed;

    std::vector<Vector> vectors = Plan(decoder, options).build();
    long kind_count[kKinds] = {};
    long status_count[5] = {};

    // Reset in mid-traffic twice, then drain
    const size_t reset_points[2] = {vectors.size() / 3, 2 * vectors.size() / 3};
    int resets_done = 0;
    const int reset_cycles = 3;
    const uint64_t watchdog = 2 * vectors.size() + 10000;
    std::mt19937_64 traffic(options.seed ^ 0x5eed);
    std::uniform_int_distribution<int> percent(0, 99);

    std::deque<Pending> pending;
    size_t next = 0;
    uint64_t cycle = 0;
    int reset_left = 5;
    bool was_reset = true;

    // Reset needs an edge to act on the random start state
    dut->clk = 0;
    dut->rst_n = 1;
    dut->req_i = 0;
    dut->eval();
    dut->rst_n = 0;
    dut->eval();

    while (next < vectors.size() || !pending.empty()) {
        if (cycle >= watchdog) {
            std::printf("%s: watchdog at cycle %llu with %zu of %zu vectors issued\n", kName,
                        static_cast<unsigned long long>(cycle), next, vectors.size());
            ++failed;
            break;
        }

        // Response of this cycle
        uint64_t resp = dut->resp_o;
        bool resp_valid = field(resp, kRespValidLsb, 1);
        if (resp_valid) {
            if (pending.empty() || pending.front().due != cycle) {
                report("%s: cycle %llu unexpected response\n", kName,
                       static_cast<unsigned long long>(cycle));
                ++failed;
            } else {
                Pending entry = pending.front();
                pending.pop_front();
                const Vector& vector = vectors[entry.index];
                bch::Result expected = decoder.decode(vector.state);
                std::string problem;
                if (vector.known_status && *vector.known_status != expected.status) {
                    problem += " reference status differs from construction;";
                }
                if (vector.known_flips && *vector.known_flips != expected.flips) {
                    problem += " reference flips differ from construction;";
                }
                unsigned tag = static_cast<unsigned>(field(resp, kRespTagLsb, kTagW));
                auto status = static_cast<bch::Status>(field(resp, kRespStatusLsb, kStatusW));
                unsigned flip_valid = static_cast<unsigned>(field(resp, kRespFlipValidLsb, kSlots));
                std::vector<int> flips;
                for (int slot = 0; slot < kSlots; ++slot) {
                    if (flip_valid >> slot & 1) {
                        flips.push_back(static_cast<int>(
                            field(resp, kRespPositionLsb + slot * kPositionW, kPositionW)));
                    }
                }
                std::sort(flips.begin(), flips.end());
                if (tag != entry.tag) problem += " tag;";
                if (status != expected.status) problem += " status;";
                if ((flip_valid & (flip_valid + 1)) != 0) problem += " flip slots not packed;";
                if (flips != expected.flips) problem += " flips;";
                if (problem.empty()) {
                    ++passed;
                    ++kind_count[vector.kind];
                    ++status_count[static_cast<int>(expected.status)];
                } else {
                    ++failed;
                    std::string want;
                    std::string got;
                    for (int p : expected.flips) want += " " + std::to_string(p);
                    for (int p : flips) got += " " + std::to_string(p);
                    report("%s: vector %zu (%s) S=%llx P=%u:%s want %s [%s] got %s [%s]\n", kName,
                           entry.index, kKindNames[vector.kind],
                           static_cast<unsigned long long>(decoder.pack_syndrome(vector.state)),
                           decoder.pack_parity(vector.state), problem.c_str(),
                           bch::status_name(expected.status), want.c_str(),
                           bch::status_name(status), got.c_str());
                }
            }
        } else if (!pending.empty() && pending.front().due == cycle) {
            report("%s: cycle %llu missing response for vector %zu\n", kName,
                   static_cast<unsigned long long>(cycle), pending.front().index);
            pending.pop_front();
            ++failed;
        }

        // Reset in mid-traffic drops the requests in flight, which are issued again
        if (resets_done < 2 && next >= reset_points[resets_done] && reset_left == 0) {
            ++resets_done;
            reset_left = reset_cycles;
            if (!pending.empty()) next = pending.front().index;
            pending.clear();
        }
        if (reset_left > 0) {
            dut->rst_n = 0;
            --reset_left;
        } else {
            dut->rst_n = 1;
        }
        dut->eval();
        const bool first_after_reset = dut->rst_n && was_reset;
        was_reset = !dut->rst_n;

        // Request of this cycle, ignored while in reset
        uint64_t req = 0;
        if (!dut->rst_n) {
            req = traffic() & ((uint64_t{1} << (kReqValidLsb + 1)) - 1);
        } else if (next < vectors.size() && (first_after_reset || percent(traffic) >= 5)) {
            const Vector& vector = vectors[next];
            unsigned tag = static_cast<unsigned>(traffic() & 0xffff);
            req = uint64_t{1} << kReqValidLsb;
            req |= uint64_t{tag} << kReqTagLsb;
            req |= decoder.pack_syndrome(vector.state) << kReqSyndromeLsb;
            req |= uint64_t{decoder.pack_parity(vector.state)} << kReqParityLsb;
            pending.push_back({next, cycle + kLatency, tag});
            ++next;
        } else {
            // Idle cycles carry random data with valid low
            req = traffic() & ((uint64_t{1} << kReqValidLsb) - 1);
        }
        dut->req_i = req;
        dut->eval();

        dut->clk = 1;
        dut->eval();
        context->timeInc(1);
        dut->clk = 0;
        dut->eval();
        context->timeInc(1);
        ++cycle;
    }
    dut->final();
#if VM_COVERAGE
    const char* coverage_arg = Verilated::commandArgsPlusMatch("coverage_file=");
    const char* coverage_name = coverage_arg ? std::strchr(coverage_arg, '=') : nullptr;
    std::string coverage_file = coverage_name ? coverage_name + 1 : "coverage.dat";
    context->coveragep()->write(coverage_file.c_str());
#endif

    if (context->gotError()) {
        std::printf("%s: an assertion failed\n", kName);
        ++failed;
    }
    for (int kind = 0; kind < kKinds; ++kind) {
        if (kind_count[kind] == 0) continue;
        std::printf("%s: %-14s %ld\n", kName, kKindNames[kind], kind_count[kind]);
    }
    for (int status = 0; status < 5; ++status) {
        std::printf("%s: %-14s %ld\n", kName, bch::status_name(static_cast<bch::Status>(status)),
                    status_count[status]);
    }
    std::printf("%s: %llu cycles, %d resets in traffic\n", kName,
                static_cast<unsigned long long>(cycle), resets_done);
    std::printf("%ld passed, %ld failed\n", passed, failed);
    return failed == 0 ? 0 : 1;
}
