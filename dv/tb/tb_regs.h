// Register map as the testbench uses it
#pragma once

#include <cstdint>

#include "dsn_fec_regs.h"

namespace tb {

struct CounterReg {
  const char* name;
  uint32_t address;
};

constexpr CounterReg kCounterRegs[] = {
    {"CORR_ONES", DSN_REG_CORR_ONES},     {"CORR_ZEROS", DSN_REG_CORR_ZEROS}, {"UNCORR_ROWS", DSN_REG_UNCORR_ROWS},
    {"UNCORR_CW", DSN_REG_UNCORR_CW},     {"OVERRUNS", DSN_REG_OVERRUNS},     {"EARLY_DEP", DSN_REG_EARLY_DEP},
    {"TX_FILL", DSN_REG_TX_FILL},         {"OOF_EVENTS", DSN_REG_OOF_EVENTS}, {"DEC_ACTIVE", DSN_REG_DEC_ACTIVE},
    {"CYCLES", DSN_REG_CYCLES},
};

}  // namespace tb
