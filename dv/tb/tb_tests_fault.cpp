// Top-level tests: tests aimed at single faults
#include "tb_test_util.h"

namespace tb {

const std::vector<TestCase>& fault_test_cases() {
  static const std::vector<TestCase> cases = {};
  return cases;
}

}  // namespace tb
