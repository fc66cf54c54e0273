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

// One line of the known-issue list
struct KnownIssue {
  std::string builds;                // full, lite or both
  std::vector<std::string> matches;  // failure texts that the issue covers
  std::string reason;
};

#ifdef DSN_LITE
const char* const kBuild = "lite";
const Set kOtherBuildCi = Set::kCiFull;
#else
const char* const kBuild = "full";
const Set kOtherBuildCi = Set::kCiLite;
#endif

// Set of a test on this build
Set build_set(Set set) {
  if (set == kOtherBuildCi) return Set::kLong;
  if (set == Set::kCiFull || set == Set::kCiLite) return Set::kCi;
  return set;
}

// Line format: name, builds (full, lite or both), one or more quoted failure texts,
// then the reason. # starts a comment. Returns false with `error` set on a bad line.
bool read_known(const std::string& path, std::map<std::string, KnownIssue>& known, std::string& error) {
  std::ifstream in(path);
  if (!in) {
    error = "cannot read the known-issue list " + path;
    return false;
  }
  std::string line;
  int number = 0;
  while (std::getline(in, line)) {
    ++number;
    if (!line.empty() && line[0] == '#') continue;
    size_t at = line.find_first_not_of(" \t\r");
    if (at == std::string::npos) continue;
    auto word = [&]() {
      const size_t end = line.find_first_of(" \t", at);
      const std::string text = line.substr(at, end == std::string::npos ? std::string::npos : end - at);
      at = end == std::string::npos ? line.size() : line.find_first_not_of(" \t", end);
      if (at == std::string::npos) at = line.size();
      return text;
    };
    const std::string name = word();
    KnownIssue issue;
    issue.builds = word();
    if (issue.builds != "full" && issue.builds != "lite" && issue.builds != "both") {
      error = path + ":" + std::to_string(number) + ": builds must be full, lite or both";
      return false;
    }
    while (at < line.size() && line[at] == '"') {
      const size_t close = line.find('"', at + 1);
      if (close == std::string::npos || close == at + 1) {
        error = path + ":" + std::to_string(number) + ": empty or unclosed failure text";
        return false;
      }
      issue.matches.push_back(line.substr(at + 1, close - at - 1));
      at = line.find_first_not_of(" \t", close + 1);
      if (at == std::string::npos) at = line.size();
    }
    issue.reason = line.substr(at);
    while (!issue.reason.empty() && (issue.reason.back() == ' ' || issue.reason.back() == '\r'))
      issue.reason.pop_back();
    if (issue.matches.empty() || issue.reason.empty()) {
      error = path + ":" + std::to_string(number) + ": a line needs a quoted failure text and a reason";
      return false;
    }
    if (known.count(name)) {
      error = path + ":" + std::to_string(number) + ": " + name + " is listed twice";
      return false;
    }
    known[name] = issue;
  }
  return true;
}

bool applies(const KnownIssue& issue) { return issue.builds == "both" || issue.builds == kBuild; }

// The first failure that no listed text covers, empty if all are covered
std::string unlisted_failure(const Result& result, const KnownIssue& issue) {
  for (const std::string& message : result.messages()) {
    bool covered = false;
    for (const std::string& match : issue.matches) covered |= message.find(match) != std::string::npos;
    if (!covered) return message;
  }
  return std::string();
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
    const Set set = build_set(test.set);
    bool take = (ci && set == Set::kCi) || (long_set && set == Set::kLong);
    for (const std::string& name : names) take |= name == test.name;
    if (list) std::printf("%-28s %s\n", test.name,
                          set == Set::kCi ? "ci" : set == Set::kLong ? "long" : "extra");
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
  std::map<std::string, KnownIssue> known;
  std::string known_error;
  if (!known_path.empty() && !read_known(known_path, known, known_error)) {
    std::printf("%s\n", known_error.c_str());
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
    const auto found = known.find(test->name);
    const KnownIssue* listed = found != known.end() && applies(found->second) ? &found->second : nullptr;
    if (skip) {
      ++skipped;
    } else if (result.failures() == 0) {
      ++passed;
      std::printf("PASS %s (%.1f s)\n", test->name, seconds);
      if (listed) fixed.push_back(test->name);
    } else if (listed && unlisted_failure(result, *listed).empty()) {
      ++known_failed;
      std::printf("FAIL %s: %d failures (%.1f s)\n", test->name, result.failures(), seconds);
      std::printf("KNOWN %s: %s\n", test->name, listed->reason.c_str());
    } else {
      ++failed;
      std::printf("FAIL %s: %d failures (%.1f s)\n", test->name, result.failures(), seconds);
      if (listed) {
        std::printf("NEW %s: listed as known, but this failure is not the listed one: %s\n", test->name,
                    unlisted_failure(result, *listed).c_str());
      }
    }
    std::fflush(stdout);
  }
  if (skipped) std::printf("%d skipped\n", skipped);
  // A listed test that passes makes the list untrue, so it fails the run
  for (const std::string& name : fixed) {
    std::printf("FIXED %s: passes on the %s build, remove it from the known-issue list\n", name.c_str(), kBuild);
  }
  failed += static_cast<int>(fixed.size());
  if (!known_path.empty()) std::printf("%d known issues failed as listed\n", known_failed);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
