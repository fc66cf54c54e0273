// Peak level of every queue in the window memory, the flip router and the syndrome store
#pragma once

#include <cstdint>
#include <string>
#include <vector>

class Vdsn_fec;

namespace tb {

struct QueueLevel {
  std::string name;
  uint32_t peak;
  uint32_t depth;
};

// Finds the queues by their instance names in the design's scope table, which holds only
// the registers that tb_probe.vlt makes public. A queue kind that is missing, or found a
// different number of times than the design has, stops the constructor with an exception,
// so a renamed queue can never drop out of the report unseen.
class QueueProbe {
 public:
  explicit QueueProbe(Vdsn_fec* top);
  void sample();  // once a cycle, cheap
  std::vector<QueueLevel> peaks() const;

 private:
  struct Queue {
    std::string name;
    const void* level;
    int bytes;
    uint32_t depth;
    uint32_t peak;
  };
  std::vector<Queue> queues_;
};

}  // namespace tb
