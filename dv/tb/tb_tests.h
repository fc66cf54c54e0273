// Top-level test cases
#pragma once

#include <string>
#include <vector>

#include "tb_bench.h"

namespace tb {

// Thrown by a test that cannot run on this build
struct Skip {
  std::string why;
};

// kCiFull and kCiLite are in the CI set of that build alone and in the long set of the other
enum class Set { kCi, kLong, kExtra, kCiFull, kCiLite };

struct TestCase {
  const char* name;
  void (*run)(Result&, const RunOptions&);
  Set set;
};

const std::vector<TestCase>& test_cases();

// Lists of the test files, joined by test_cases()
const std::vector<TestCase>& rx_test_cases();
const std::vector<TestCase>& cover_test_cases();
const std::vector<TestCase>& fault_test_cases();
const std::vector<TestCase>& lane_test_cases();

}  // namespace tb
