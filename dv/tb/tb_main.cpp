// Top-level test runner
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <string>
#include <vector>

#include "tb_tests.h"

using namespace tb;

namespace {

void usage() {
  std::printf("usage: Vdsn_fec [--ci] [--long] [--list] [--seed N] [--scale X] [--coverage-dir DIR]\n"
              "                [--known FILE] [--assertions-off] [--d-rx N] [test ...] [+verilator+...]\n");
}

// Known-issue list: one test a line, its name then the reason, # starts a comment
bool read_known(const std::string& path, std::map<std::string, std::string>& known) {
  std::ifstream in(path);
  if (!in) return false;
  std::string line;
  while (std::getline(in, line)) {
    const size_t hash = line.find('#');
    if (hash != std::string::npos) line.erase(hash);
    const size_t first = line.find_first_not_of(" \t");
    if (first == std::string::npos) continue;
    const size_t end = line.find_first_of(" \t", first);
    const std::string name = line.substr(first, end - first);
    std::string reason;
    if (end != std::string::npos) {
      const size_t text = line.find_first_not_of(" \t", end);
      if (text != std::string::npos) reason = line.substr(text);
    }
    while (!reason.empty() && (reason.back() == ' ' || reason.back() == '\t' || reason.back() == '\r'))
      reason.pop_back();
    known[name] = reason.empty() ? "no reason given" : reason;
  }
  return true;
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
  std::string known_path;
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
    } else if (arg == "--known" && i + 1 < argc) {
      known_path = argv[++i];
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
  std::map<std::string, std::string> known;
  if (!known_path.empty() && !read_known(known_path, known)) {
    std::printf("cannot read the known-issue list %s\n", known_path.c_str());
    return 2;
  }
  for (const auto& entry : known) {
    bool exists = false;
    for (const TestCase& test : test_cases()) exists |= entry.first == test.name;
    if (!exists) {
      std::printf("known-issue list names unknown test %s\n", entry.first.c_str());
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
  int known_failed = 0;
  std::vector<std::string> fixed;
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
    const auto listed = known.find(test->name);
    if (skip) {
      ++skipped;
    } else if (result.failures() == 0) {
      ++passed;
      std::printf("PASS %s (%.1f s)\n", test->name, seconds);
      if (listed != known.end()) fixed.push_back(test->name);
    } else if (listed != known.end()) {
      ++known_failed;
      std::printf("FAIL %s: %d failures (%.1f s)\n", test->name, result.failures(), seconds);
      std::printf("KNOWN %s: %s\n", test->name, listed->second.c_str());
    } else {
      ++failed;
      std::printf("FAIL %s: %d failures (%.1f s)\n", test->name, result.failures(), seconds);
    }
    std::fflush(stdout);
  }
  if (skipped) std::printf("%d skipped\n", skipped);
  for (const std::string& name : fixed) std::printf("FIXED %s: remove it from the known-issue list\n", name.c_str());
  if (!known_path.empty()) std::printf("%d known issues failed as listed\n", known_failed);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
