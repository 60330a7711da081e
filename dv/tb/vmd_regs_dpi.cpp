// Register offsets from the software header

#include <cstring>

#include "../../sw/vmd_regs.h"

namespace {

struct Offset {
  const char *name;
  unsigned value;
};

const Offset offsets[] = {
    {"ID", VMD_REG_ID},
    {"VERSION", VMD_REG_VERSION},
    {"CTRL", VMD_REG_CTRL},
    {"STATUS", VMD_REG_STATUS},
    {"DESC_BASE_LO", VMD_REG_DESC_BASE_LO},
    {"DESC_BASE_HI", VMD_REG_DESC_BASE_HI},
    {"DESC_SIZE", VMD_REG_DESC_SIZE},
    {"DESC_PROD", VMD_REG_DESC_PROD},
    {"DESC_CONS", VMD_REG_DESC_CONS},
    {"CPL_BASE_LO", VMD_REG_CPL_BASE_LO},
    {"CPL_BASE_HI", VMD_REG_CPL_BASE_HI},
    {"CPL_SIZE", VMD_REG_CPL_SIZE},
    {"CPL_PROD", VMD_REG_CPL_PROD},
    {"CPL_CONS", VMD_REG_CPL_CONS},
    {"IRQ_STATUS", VMD_REG_IRQ_STATUS},
    {"IRQ_ENABLE", VMD_REG_IRQ_ENABLE},
    {"LAST_TAG", VMD_REG_LAST_TAG},
    {"LAST_STATUS", VMD_REG_LAST_STATUS},
    {"CNT_JOBS", VMD_REG_CNT_JOBS},
    {"CNT_DESC_INV", VMD_REG_CNT_DESC_INV},
    {"CNT_READ_ERR", VMD_REG_CNT_READ_ERR},
    {"CNT_WRITE_ERR", VMD_REG_CNT_WRITE_ERR},
    {"CNT_ABORTED", VMD_REG_CNT_ABORTED},
    {"CNT_PIVOT", VMD_REG_CNT_PIVOT},
    {"CNT_CLEAR", VMD_REG_CNT_CLEAR},
    {"AXI_ATTR", VMD_REG_AXI_ATTR},
    {"ID_VALUE", VMD_ID_VALUE},
    {"VERSION_VALUE", VMD_VERSION_VALUE},
    {"ATTR_RESET", VMD_ATTR_RESET},
#ifdef VMD_CTX_PAGE_BYTES
    {"SLICE_PRBS", VMD_REG_SLICE_PRBS},
    {"WEIGHT", VMD_REG_WEIGHT},
    {"CTX_PAGE_BYTES", VMD_CTX_PAGE_BYTES},
#endif
};

}  // namespace

// Return the header value of a name, or -1 for an unknown name
extern "C" long long vmd_header_value(const char *name) {
  for (const Offset &entry : offsets) {
    if (std::strcmp(entry.name, name) == 0) return entry.value;
  }
  return -1;
}
