// Top-level test runner
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "tb_tests.h"

using namespace tb;

namespace {

void usage() {
  std::printf("usage: Vdsn_fec [--ci] [--long] [--list] [--seed N] [--scale X] [--coverage-dir DIR]\n"
              "                [--assertions-off] [--d-rx N] [test ...] [+verilator+...]\n");
}

}  // namespace

int main(int argc, char** argv) {
  RunOptions options;
  options.argc = argc;
  options.argv = argv;
  std::vector<std::string> names;
  bool ci = false;
  bool long_set = false;
  bool list = false;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg == "--ci") {
      ci = true;
    } else if (arg == "--long") {
      long_set = true;
    } else if (arg == "--list") {
      list = true;
    } else if (arg == "--seed" && i + 1 < argc) {
      options.seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (arg == "--d-rx" && i + 1 < argc) {
      options.d_rx_override = std::atoi(argv[++i]);
    } else if (arg == "--assertions-off") {
      options.assertions = false;
    } else if (arg == "--coverage-dir" && i + 1 < argc) {
      options.coverage_dir = argv[++i];
    } else if (arg == "--scale" && i + 1 < argc) {
      options.scale = std::strtod(argv[++i], nullptr);
    } else if (arg[0] == '+') {
      continue;
    } else if (arg[0] == '-') {
      usage();
      return 2;
    } else {
      names.push_back(arg);
    }
  }

  std::vector<const TestCase*> selected;
  for (const TestCase& test : test_cases()) {
    bool take = (ci && test.set == Set::kCi) || (long_set && test.set == Set::kLong);
    for (const std::string& name : names) take |= name == test.name;
    if (list) std::printf("%-28s %s\n", test.name,
                          test.set == Set::kCi ? "ci" : test.set == Set::kLong ? "long" : "extra");
    if (take) selected.push_back(&test);
  }
  if (list) return 0;
  for (const std::string& name : names) {
    bool known = false;
    for (const TestCase& test : test_cases()) known |= name == test.name;
    if (!known) {
      std::printf("unknown test %s\n", name.c_str());
      return 2;
    }
  }
  if (!options.assertions) std::printf("note: design assertions are off, for triage only\n");
  if (options.d_rx_override >= 0)
    std::printf("note: D_RX %d used in place of BUILD.D_RX, for triage only\n", options.d_rx_override);
  if (selected.empty()) {
    usage();
    return 2;
  }

  int passed = 0;
  int failed = 0;
  int skipped = 0;
  for (const TestCase* test : selected) {
    Result result(test->name);
    std::printf("RUN  %s\n", test->name);
    std::fflush(stdout);
    const auto start = std::chrono::steady_clock::now();
    bool skip = false;
    try {
      test->run(result, options);
    } catch (const Skip& s) {
      skip = true;
      std::printf("SKIP %s: %s\n", test->name, s.why.c_str());
    } catch (const Abort& a) {
      result.fail("%s", a.why.c_str());
    } catch (const std::exception& e) {
      result.fail("exception: %s", e.what());
    }
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    if (skip) {
      ++skipped;
    } else if (result.failures() == 0) {
      ++passed;
      std::printf("PASS %s (%.1f s)\n", test->name, seconds);
    } else {
      ++failed;
      std::printf("FAIL %s: %d failures (%.1f s)\n", test->name, result.failures(), seconds);
    }
    std::fflush(stdout);
  }
  if (skipped) std::printf("%d skipped\n", skipped);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
