// Interrupt registers and the overrun cause, as the register map defines them
#pragma once

#include <cstdint>

namespace dsn {

// Bits of IRQ_STATUS and IRQ_ENABLE
enum IrqCause : int {
  kIrqOof = 0,
  kIrqLof = 1,
  kIrqMfLost = 2,
  kIrqUncorrectable = 3,
  kIrqSignalDegrade = 4,
  kIrqOverrun = 5,
  kIrqEarlyDeparture = 6,
  kIrqTxFill = 7,
  kIrqRxMode = 8,
};

constexpr int kIrqCauses = 9;
constexpr uint32_t kIrqMask = (1u << kIrqCauses) - 1;

// IRQ_STATUS, IRQ_ENABLE and irq_o, one call a cycle with the causes that fire in it and
// the register writes of it. A write-one-to-clear loses to a cause of the same cycle, and
// irq_o follows the registers by one cycle.
class InterruptRegisters {
 public:
  void cycle(uint32_t causes, uint32_t clear_mask, bool enable_write, uint32_t enable_value) {
    irq_ = (status_ & enable_) != 0;
    status_ = ((status_ & ~clear_mask) | causes) & kIrqMask;
    if (enable_write) enable_ = enable_value & kIrqMask;
  }
  uint32_t status() const { return status_; }
  uint32_t enable() const { return enable_; }
  // irq_o in the cycle after the last call
  bool irq() const { return irq_; }
  // irq_o once the registers have held their values for a cycle
  bool irq_settled() const { return (status_ & enable_) != 0; }

 private:
  uint32_t status_ = 0;
  uint32_t enable_ = 0;
  bool irq_ = false;
};

// Every abandoned sequence adds one to OVERRUNS and raises IRQ_STATUS.OVERRUN. The model has
// no cycle-level schedule, so it takes the number of overruns from the counter and gives
// the cause that an interval with that many must have raised.
inline uint32_t overrun_cause(uint32_t counter_before, uint32_t counter_after) {
  return counter_after != counter_before ? 1u << kIrqOverrun : 0u;
}

}  // namespace dsn
