// Queue probe over the design's public scope table
#include "tb_probe.h"

#include <cstring>
#include <stdexcept>

#include "Vdsn_fec.h"
#include "verilated.h"

// A build without the scope table (TB_NO_SCOPE_TABLE) has no probe, and a test that asks
// for one fails
#ifndef TB_NO_SCOPE_TABLE
#include "verilated_syms.h"
#endif

namespace tb {

#ifdef TB_NO_SCOPE_TABLE

QueueProbe::QueueProbe(Vdsn_fec*) {
  throw std::runtime_error("queue probe: this build has no scope table");
}

void QueueProbe::sample() {}

std::vector<QueueLevel> QueueProbe::peaks() const { return {}; }

#else

namespace {

// Each queue kind: the last part of its instance name, its level and depth names, and how
// many instances the design holds
struct QueueKind {
  const char* instance;
  const char* level;
  const char* depth;
  int count;
};

constexpr QueueKind kKinds[] = {
    {"u_flip_in", "fifo_used", "GROUPS", 1},       // window memory, flip groups
    {"u_rmw", "used", "DEPTH", 20},                // window memory, flips of each macro
    {"u_route", "level_q", "DEPTH", 1},            // flip router, crossing updates
    {"u_addr", "level_q", "DEPTH", 1},             // flip router, data flips
    {"u_near_queue", "level_q", "DEPTH", 16},      // syndrome store, each lane
    {"u_arriving_queue", "level_q", "DEPTH", 16},  // syndrome store, each lane
};

const char kTopPrefix[] = "TOP.dsn_fec.";

bool ends_with(const std::string& text, const std::string& tail) {
  return text.size() > tail.size() && text.compare(text.size() - tail.size(), tail.size(), tail) == 0 &&
         text[text.size() - tail.size() - 1] == '.';
}

int var_bytes(const VerilatedVar& var) {
  switch (var.vltype()) {
    case VLVT_UINT8: return 1;
    case VLVT_UINT16: return 2;
    case VLVT_UINT32: return 4;
    default: return 0;
  }
}

uint32_t read_value(const void* data, int bytes) {
  switch (bytes) {
    case 1: return *static_cast<const uint8_t*>(data);
    case 2: return *static_cast<const uint16_t*>(data);
    default: return *static_cast<const uint32_t*>(data);
  }
}

}  // namespace

QueueProbe::QueueProbe(Vdsn_fec* top) {
  const VerilatedScopeNameMap* scopes = top->contextp()->scopeNameMap();
  if (scopes == nullptr) throw std::runtime_error("queue probe: the design has no scope table");
  for (const QueueKind& kind : kKinds) {
    int found = 0;
    for (const auto& entry : *scopes) {
      const std::string scope_name = entry.first;
      if (!ends_with(scope_name, kind.instance)) continue;
      VerilatedVarNameMap* vars = entry.second->varsp();
      if (vars == nullptr) continue;
      auto level = vars->find(kind.level);
      auto depth = vars->find(kind.depth);
      if (level == vars->end() || depth == vars->end()) continue;
      const int bytes = var_bytes(level->second);
      if (bytes == 0 || var_bytes(depth->second) != 4) {
        throw std::runtime_error("queue probe: unexpected type of " + scope_name + "." + kind.level);
      }
      std::string name = scope_name;
      if (name.rfind(kTopPrefix, 0) == 0) name = name.substr(std::strlen(kTopPrefix));
      queues_.push_back({name, level->second.datap(), bytes, read_value(depth->second.datap(), 4), 0});
      ++found;
    }
    if (found != kind.count) {
      throw std::runtime_error(std::string("queue probe: found ") + std::to_string(found) + " of " +
                               std::to_string(kind.count) + " queues " + kind.instance + "." + kind.level);
    }
  }
}

void QueueProbe::sample() {
  for (Queue& queue : queues_) {
    const uint32_t level = read_value(queue.level, queue.bytes);
    if (level > queue.peak) queue.peak = level;
  }
}

std::vector<QueueLevel> QueueProbe::peaks() const {
  std::vector<QueueLevel> result;
  result.reserve(queues_.size());
  for (const Queue& queue : queues_) result.push_back({queue.name, queue.peak, queue.depth});
  return result;
}

#endif

}  // namespace tb
