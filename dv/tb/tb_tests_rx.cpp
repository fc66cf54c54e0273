// Top-level tests: receive framing, flags and modes
#include "tb_test_util.h"

namespace tb {

const std::vector<TestCase>& rx_test_cases() {
  static const std::vector<TestCase> cases = {};
  return cases;
}

}  // namespace tb
