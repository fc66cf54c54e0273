// Top-level tests: cover-point tests
#include "tb_test_util.h"

namespace tb {

const std::vector<TestCase>& cover_test_cases() {
  static const std::vector<TestCase> cases = {};
  return cases;
}

}  // namespace tb
