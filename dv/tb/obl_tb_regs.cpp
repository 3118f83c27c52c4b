// Register header values by name, for the register_header test

#include <cstdint>
#include <cstring>

#include "obl_regs.h"

namespace {

struct HeaderValue {
  const char* name;
  uint64_t value;
};

const HeaderValue header_values[] = {
    {"OBL_CTRL", OBL_CTRL},
    {"OBL_STATUS", OBL_STATUS},
    {"OBL_LOADS_RETIRED", OBL_LOADS_RETIRED},
    {"OBL_STORES_RETIRED", OBL_STORES_RETIRED},
    {"OBL_LOADS_REEXEC", OBL_LOADS_REEXEC},
    {"OBL_MISSPEC", OBL_MISSPEC},
    {"OBL_REEXEC_MISS", OBL_REEXEC_MISS},
    {"OBL_FLUSHES", OBL_FLUSHES},
    {"OBL_SB_FULL_CYCLES", OBL_SB_FULL_CYCLES},
    {"OBL_LOAD_REPLAYS", OBL_LOAD_REPLAYS},
    {"OBL_BYPASS_DIRECT", OBL_BYPASS_DIRECT},
    {"OBL_BYPASS_EXTRACT", OBL_BYPASS_EXTRACT},
    {"OBL_DELAYED", OBL_DELAYED},
    {"OBL_RENAME_STALLS", OBL_RENAME_STALLS},
    {"OBL_REEXEC_SSBF", OBL_REEXEC_SSBF},
    {"OBL_REEXEC_STAMP", OBL_REEXEC_STAMP},
    {"OBL_REEXEC_BYPASS", OBL_REEXEC_BYPASS},
    {"OBL_REEXEC_AGED", OBL_REEXEC_AGED},
    {"OBL_CTRL_REEXEC_ALL", OBL_CTRL_REEXEC_ALL},
    {"OBL_CTRL_PRED_ENABLE", OBL_CTRL_PRED_ENABLE},
    {"OBL_CTRL_COUNT_ENABLE", OBL_CTRL_COUNT_ENABLE},
    {"OBL_CTRL_RESET_VALUE", OBL_CTRL_RESET_VALUE},
    {"OBL_STATUS_SSN_COMMIT_SHIFT", OBL_STATUS_SSN_COMMIT_SHIFT},
    {"OBL_STATUS_SSN_DRAINED_SHIFT", OBL_STATUS_SSN_DRAINED_SHIFT},
    {"OBL_STATUS_EVENT_COUNT_SHIFT", OBL_STATUS_EVENT_COUNT_SHIFT},
    {"OBL_STATUS_FIELD_MASK", OBL_STATUS_FIELD_MASK},
};

}  // namespace

extern "C" int obl_tb_regs_header(const char* name, unsigned long long* value) {
  for (const HeaderValue& entry : header_values) {
    if (std::strcmp(entry.name, name) == 0) {
      *value = entry.value;
      return 1;
    }
  }
  return 0;
}

// An unknown field reads as all ones, which no 16-bit field can be
extern "C" unsigned long long obl_tb_regs_status_field(int field, unsigned long long status) {
  switch (field) {
    case 0: return OBL_STATUS_SSN_COMMIT(status);
    case 1: return OBL_STATUS_SSN_DRAINED(status);
    case 2: return OBL_STATUS_EVENT_COUNT(status);
    default: return ~0ull;
  }
}
